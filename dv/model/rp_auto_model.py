# =============================================================================
# rp_auto_model.py : automorphism X -> X^k of the reference model
# =============================================================================

import numpy as np

from rp_tables import bit_reverse

_ORDERS = {}


def k_valid(k, log_n):
    return k % 2 == 1 and k < 2 << log_n


# -----------------------------------------------------------------------------
# Evaluation domain: a permutation of storage positions
# -----------------------------------------------------------------------------

def slot_order(log_n, k):
    """Source position of every storage position of the result."""
    key = (log_n, k)
    if key not in _ORDERS:
        n = 1 << log_n
        reverse = np.array([bit_reverse(p, log_n) for p in range(n)], dtype=np.int64)
        exponent = (k % (2 * n) * reverse + (k - 1) // 2) % n
        _ORDERS[key] = reverse[exponent]
    return _ORDERS[key]


def permute_eval(values, log_n, k):
    order = slot_order(log_n, k)
    return [values[int(p)] for p in order]


# -----------------------------------------------------------------------------
# Coefficient domain: a(X) -> a(X^k) modulo X^N + 1
# -----------------------------------------------------------------------------

def substitute(coefficients, k, q):
    """Coefficient i moves to i k mod 2N; a position at or above N wraps with a sign flip."""
    n = len(coefficients)
    out = [0] * n
    for index, value in enumerate(coefficients):
        power = index * k % (2 * n)
        if power < n:
            out[power] = value % q
        else:
            out[power - n] = -value % q
    return out


def automorphism(limbs, primes, log_n, k, eval_domain):
    """Every limb of one polynomial, in its own domain."""
    if eval_domain:
        return [permute_eval(values, log_n, k) for values in limbs]
    return [substitute(values, k, prime) for values, prime in zip(limbs, primes)]


def automorphism_known(known, log_n, k, eval_domain):
    """The known mask follows the values; coefficients move with their positions."""
    if eval_domain:
        return known[slot_order(log_n, k)]
    n = 1 << log_n
    out = np.zeros_like(known)
    power = np.arange(n, dtype=np.int64) * (k % (2 * n)) % (2 * n)
    out[power % n] = known
    return out


def substitute_signed(coefficients, k):
    """s(X^k) over the integers, for secrets and messages given as signed coefficients."""
    n = len(coefficients)
    out = [0] * n
    for index, value in enumerate(coefficients):
        power = index * k % (2 * n)
        if power < n:
            out[power] = value
        else:
            out[power - n] = -value
    return out


# -----------------------------------------------------------------------------
# Engine model hook
# -----------------------------------------------------------------------------

def model_hook(model, f):
    """auto: the AUTO_K check after HANDLE, X -> X^k on every polynomial, then the ksw core.

    The core hands over coefficient-domain limbs, so the substitution stands in for the
    permutation of the evaluation-domain form, which test_auto_model.py shows to be equal.
    """
    import rp_ksw
    import rp_model as rm

    k = f["k"]

    def check(source):
        if not k_valid(k, source.log_n):
            raise rm.CheckFailed(rm.INV_AUTO_K)

    def prepare(source, polys):
        return [[substitute(limb, k, prime) for limb, prime in zip(poly, source.primes)]
                for poly in polys]

    if not hasattr(model, "ksw_log"):
        model.ksw_log = []
    return rp_ksw.keyswitch_command(model, f, prepare=prepare, extra_check=check, extra_limbs=True)
