# =============================================================================
# rp_behz.py : integer-only basis extension and scaling in big integers
# =============================================================================

from rp_tables import CONV_AUX, CONV_CORR, CONV_MAC, CONV_SK_WORD, CONV_YINV, ParamSet, product


class BehzCheckError(AssertionError):
    pass


def centred(value, modulus):
    value %= modulus
    return value - modulus if 2 * value >= modulus else value


def crt_value(residues, primes):
    """The value in [0, M) with the given residues, M the product of the primes."""
    modulus = product(primes)
    total = 0
    for residue, prime in zip(residues, primes):
        part = modulus // prime
        total += residue * pow(part, -1, prime) % prime * part
    return total % modulus


# -----------------------------------------------------------------------------
# Results of the specification
# -----------------------------------------------------------------------------

def behz_modup_lift(x_residues, q, e):
    """c' of modup int for one coefficient with residues x_s over the primes q (level l = len(q))."""
    big_q = product(q)
    lift = 1 << e
    lifted = 0
    for x, prime in zip(x_residues, q):
        part = big_q // prime
        lifted += (x * lift * pow(part, -1, prime) % prime) * part
    r = centred(-lifted * pow(big_q, -1, lift), lift)
    total = lifted + r * big_q
    if total % lift:
        raise BehzCheckError("c'' + r Q_l is not a multiple of m~")
    return total // lift


def behz_modup(x_residues, q, a, e):
    """The auxiliary limbs [c']_{a_j} of modup int for one coefficient."""
    lifted = behz_modup_lift(x_residues, q, e)
    return [lifted % prime for prime in a]


def behz_tqscale_value(x_residues_q, x_residues_a, q, a, t):
    """Z - alpha B of tqscale int for one coefficient; q is every Q prime of the set."""
    big_q = product(q)
    ys = [x * t * pow(big_q // prime, -1, prime) % prime for x, prime in zip(x_residues_q, q)]
    floors = []
    for x, prime in zip(x_residues_a, a):
        value = t * pow(big_q, -1, prime) * x - sum(y * pow(qi, -1, prime) for y, qi in zip(ys, q))
        floors.append(value % prime)
    b_primes, m_sk = a[:-1], a[-1]
    big_b = product(b_primes)
    z_total = 0
    for e_b, prime in zip(floors, b_primes):
        part = big_b // prime
        z_total += (e_b * pow(part, -1, prime) % prime) * part
    alpha = centred((z_total - floors[-1]) * pow(big_b, -1, m_sk), m_sk)
    return z_total - alpha * big_b


def behz_tqscale(x_residues_q, x_residues_a, q, a, t):
    """The Q limbs [Z - alpha B]_{q_i} of tqscale int for one coefficient."""
    value = behz_tqscale_value(x_residues_q, x_residues_a, q, a, t)
    return [value % prime for prime in q]


# -----------------------------------------------------------------------------
# Bounds from reconstructed integers
# -----------------------------------------------------------------------------
# These read only the residues of the source and of the result, never the formulas above.

def behz_modup_check(x_residues, q, a, e, out_residues):
    """c' from the auxiliary limbs is x modulo Q_l, within Q_l (1/2 + l / 2^e) and x_c + {-Q_l, 0, Q_l}."""
    big_q = product(q)
    big_a = product(a)
    level = len(q)
    lift = 1 << e
    # c' < Q_l (1/2 + l / m~) must be recoverable from its residues modulo A
    if big_a * lift < big_q * (lift + 2 * level):
        raise BehzCheckError("the auxiliary base is too small to reconstruct c'")
    x_c = centred(crt_value(x_residues, q), big_q)
    lifted = centred(crt_value(out_residues, a), big_a)
    if (lifted - x_c) % big_q:
        raise BehzCheckError(f"c' = {lifted} is not congruent to x modulo Q_l")
    if 2 * abs(lifted) * lift >= big_q * (lift + 2 * level):
        raise BehzCheckError(f"|c'| = {abs(lifted)} reaches Q_l (1/2 + l / m~)")
    if lifted - x_c not in (-big_q, 0, big_q):
        raise BehzCheckError(f"c' - x_c = {lifted - x_c} is not -Q_l, 0 or Q_l")
    return (lifted - x_c) // big_q


def behz_tqscale_bound(q, a):
    """B (m_sk / 2 - k_a + 1), the bound on |E| below which the result is E."""
    b_primes, m_sk = a[:-1], a[-1]
    return product(b_primes) * (m_sk - 2 * len(a) + 2) / 2


def behz_tqscale_applies(x_residues_q, x_residues_a, q, a, t):
    """Whether every E = floor(t X / Q) - u, 0 <= u < L, lies inside the bound."""
    big_q = product(q)
    modulus = big_q * product(a)
    x = centred(crt_value(list(x_residues_q) + list(x_residues_a), list(q) + list(a)), modulus)
    floor = (t * x) // big_q
    limit = product(a[:-1]) * (a[-1] - 2 * len(a) + 2)
    return all(2 * abs(floor - u) < limit for u in (0, len(q) - 1))


def behz_tqscale_check(x_residues_q, x_residues_a, q, a, t, out_residues):
    """The result lies in [round(t X / Q) - L, round(t X / Q)] modulo Q, where |E| is inside the bound.

    Returns the offset from round(t X / Q), 0 down to -L, or None where the bound does not apply.
    """
    if not behz_tqscale_applies(x_residues_q, x_residues_a, q, a, t):
        return None
    big_q = product(q)
    modulus = big_q * product(a)
    x = centred(crt_value(list(x_residues_q) + list(x_residues_a), list(q) + list(a)), modulus)
    rounded = (2 * t * x + big_q) // (2 * big_q)
    offset = centred(crt_value(out_residues, q) - rounded, big_q)
    if not -len(q) <= offset <= 0:
        raise BehzCheckError(f"result - round(t X / Q) = {offset}, outside [-L, 0]")
    return offset


# -----------------------------------------------------------------------------
# The same results from the table words
# -----------------------------------------------------------------------------
# A second path through the integer tables, as the conversion passes read them: y by a
# Montgomery multiplier, sums of R^2 words reduced once, so the generators can be checked.

def _montgomery(value, word, prime, radix):
    return value * word * pow(radix, -1, prime) % prime


def _square(total, prime, radix):
    return total * pow(radix, -2, prime) % prime


def behz_modup_table(x_residues, q, a, e, words, word_bits):
    radix = 1 << word_bits
    level = len(q)
    lift = 1 << e
    ys = [_montgomery(x, words[CONV_YINV + s], prime, radix) for s, (x, prime) in enumerate(zip(x_residues, q))]
    r = centred(sum(y * words[CONV_MAC + s] for s, y in enumerate(ys)), lift)
    out = []
    for j, prime in enumerate(a):
        row = CONV_MAC + (j + 1) * level
        total = sum(y * words[row + s] for s, y in enumerate(ys)) + r * words[CONV_CORR + j + 1]
        out.append(_square(total, prime, radix))
    return out


def behz_tqscale_table(x_residues_q, x_residues_a, q, a, words, word_bits):
    radix = 1 << word_bits
    q_count = len(q)
    ys = [_montgomery(x, words[CONV_YINV + i], prime, radix) for i, (x, prime) in enumerate(zip(x_residues_q, q))]
    floors = []
    for b, (x, prime) in enumerate(zip(x_residues_a, a)):
        total = sum(y * words[CONV_MAC + b * q_count + i] for i, y in enumerate(ys)) + x * words[CONV_AUX + b]
        floors.append(_square(total, prime, radix))
    sk = CONV_SK_WORD
    b_primes, m_sk = a[:-1], a[-1]
    sources = len(b_primes)
    zs = [_montgomery(value, words[sk + CONV_YINV + s], prime, radix)
          for s, (value, prime) in enumerate(zip(floors, b_primes))]
    total = sum(z * words[sk + CONV_MAC + s] for s, z in enumerate(zs)) + floors[-1] * words[sk + CONV_AUX]
    alpha = centred(_square(total, m_sk, radix), m_sk)
    out = []
    for i, prime in enumerate(q):
        row = sk + CONV_MAC + (i + 1) * sources
        total = sum(z * words[row + s] for s, z in enumerate(zs)) + alpha * words[sk + CONV_CORR + i + 1]
        out.append(_square(total, prime, radix))
    return out


# -----------------------------------------------------------------------------
# Sets and directed inputs of the tests
# -----------------------------------------------------------------------------

def behz_set(q_count, a_count, word_bits=64, log_n=10, p_count=1, t=65537, seed=1):
    """Q primes two bits below the word's largest, P and A primes at the largest.

    The auxiliary base then exceeds Q_l (1 + 2 l / m~), so c' can be read back from its limbs.
    """
    top = 60 if word_bits == 64 else 31
    bits = [top - 2] * q_count + [top] * (p_count + a_count)
    return ParamSet.random(log_n, q_count, p_count, bits=bits, t=t, word_bits=word_bits, seed=seed,
                           a_count=a_count)


def modup_inputs(params, level, rng, count=40):
    """(label, x) with x in [0, Q_l): the edges at plus and minus Q_l / 2 first."""
    base = params.q[:level]
    big_q = product(base)
    cases = [("zero", 0), ("one", 1), ("minus one", big_q - 1), ("plus half", (big_q - 1) // 2),
             ("minus half", (big_q + 1) // 2),
             ("every residue q - 1", crt_value([q - 1 for q in base], base)),
             ("every residue (q - 1) / 2", crt_value([(q - 1) // 2 for q in base], base))]
    # c' = x_c + Q_l needs x_c within l Q_l / m~ of -Q_l / 2
    reach = max(1, level * big_q >> 16)
    cases += [("near minus half", (big_q + 1) // 2 + rng.randrange(reach)) for _ in range(4)]
    cases += [("random", rng.randrange(big_q)) for _ in range(count)]
    return cases


def tqscale_limit(params):
    """|X| below this keeps every E of the fast floor inside B (m_sk / 2 - k_a + 1)."""
    big_q = params.q_product
    big_b = product(params.b_primes)
    half = big_b * (params.m_sk - 2 * len(params.a) + 2) // 2
    return (half - len(params.q) - 1) * big_q // params.t


def tqscale_inputs(params, rng, count=40):
    """(label, X) with X centred modulo Q A and inside the bound of the fast floor."""
    big_q = params.q_product
    limit = tqscale_limit(params)
    cases = [("zero", 0), ("one", 1), ("minus one", -1), ("plus Q/2", (big_q - 1) // 2),
             ("minus Q/2", -(big_q + 1) // 2),
             ("t X / Q near one half", (big_q + 1) // 2 * pow(params.t, -1, big_q) % big_q),
             ("at the bound", limit - 1), ("at minus the bound", 1 - limit)]
    cases += [("random", rng.randrange(1 - limit, limit)) for _ in range(count)]
    return cases
