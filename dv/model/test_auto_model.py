# =============================================================================
# test_auto_model.py : checks of the automorphism model
# =============================================================================

import random

import numpy as np
import pytest

import rp_auto_model as ra
import rp_model as rm
import rp_tables as rt

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------


def exponents(log_n, rng):
    """k = 1, 3, 5, powers of 5, 2N - 1 and random odd values below 2N."""
    two_n = 2 << log_n
    out = [1, 3, 5, two_n - 1]
    out += [pow(5, r, two_n) for r in (2, 3, 7, log_n - 1)]
    out += [2 * rng.randrange(two_n // 2) + 1 for _ in range(3)]
    return out


def prime_and_root(log_n, seed):
    rng = random.Random(seed)
    prime = rt.ntt_primes(40, log_n, 1, rng)[0]
    return prime, rt.primitive_root_2n(prime, log_n, rng)


def evaluate(coefficients, point, q):
    total = 0
    for value in reversed(coefficients):
        total = (total * point + value) % q
    return total


# -----------------------------------------------------------------------------
# Permutation against the naive substitution under the specification's transform
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("log_n", [4, 6, 10, 11, 12])
def test_permutation_matches_substitution(log_n):
    rng = random.Random(log_n)
    prime, psi = prime_and_root(log_n, log_n)
    values = [rng.randrange(prime) for _ in range(1 << log_n)]
    forward = rm.ntt_forward(values, prime, psi)
    for k in exponents(log_n, rng):
        want = rm.ntt_forward(ra.substitute(values, k, prime), prime, psi)
        assert ra.permute_eval(forward, log_n, k) == want, f"N = 2^{log_n}, k = {k}"


def test_permutation_literal_transform():
    log_n = 5
    rng = random.Random(7)
    prime, psi = prime_and_root(log_n, 2)
    values = [rng.randrange(prime) for _ in range(1 << log_n)]
    forward = rm.ntt_forward_literal(values, prime, psi)
    for k in range(1, 2 << log_n, 2):
        want = rm.ntt_forward_literal(ra.substitute(values, k, prime), prime, psi)
        assert ra.permute_eval(forward, log_n, k) == want, f"k = {k}"


def test_substitution_by_evaluation():
    """a(X^k) at every odd power of psi, by Horner's rule, against the substituted polynomial."""
    log_n = 4
    n = 1 << log_n
    rng = random.Random(3)
    prime, psi = prime_and_root(log_n, 3)
    values = [rng.randrange(prime) for _ in range(n)]
    for k in range(1, 2 * n, 2):
        substituted = ra.substitute(values, k, prime)
        for odd in range(1, 2 * n, 2):
            point = pow(psi, odd, prime)
            assert evaluate(substituted, point, prime) == evaluate(values, pow(point, k, prime), prime)


def test_transform_slot_map():
    """Storage position p of the forward transform holds the value at psi^(2 brv(p) + 1)."""
    log_n = 5
    rng = random.Random(4)
    prime, psi = prime_and_root(log_n, 4)
    values = [rng.randrange(prime) for _ in range(1 << log_n)]
    forward = rm.ntt_forward(values, prime, psi)
    for position, value in enumerate(forward):
        point = pow(psi, 2 * rt.bit_reverse(position, log_n) + 1, prime)
        assert value == evaluate(values, point, prime)


# -----------------------------------------------------------------------------
# Properties of the map
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("log_n", [10, 12, 16])
def test_identity_and_reversal(log_n):
    n = 1 << log_n
    assert list(ra.slot_order(log_n, 1)) == list(range(n))
    assert list(ra.slot_order(log_n, 2 * n - 1)) == list(range(n - 1, -1, -1))


@pytest.mark.parametrize("log_n", [10, 16])
def test_permutation_is_bijective(log_n):
    rng = random.Random(log_n)
    for k in exponents(log_n, rng):
        order = ra.slot_order(log_n, k)
        assert np.array_equal(np.sort(order), np.arange(1 << log_n))


def test_composition():
    log_n = 10
    two_n = 2 << log_n
    rng = random.Random(5)
    values = list(range(1 << log_n))
    for _ in range(20):
        first, second = (2 * rng.randrange(two_n // 2) + 1 for _ in range(2))
        twice = ra.permute_eval(ra.permute_eval(values, log_n, first), log_n, second)
        assert twice == ra.permute_eval(values, log_n, first * second % two_n)


def test_substitution_is_a_ring_map():
    log_n = 6
    rng = random.Random(6)
    prime, _ = prime_and_root(log_n, 6)
    a = [rng.randrange(prime) for _ in range(1 << log_n)]
    b = [rng.randrange(prime) for _ in range(1 << log_n)]
    for k in (3, 5, 25, 127):
        left = ra.substitute(rm.negacyclic_product(a, b, prime), k, prime)
        right = rm.negacyclic_product(ra.substitute(a, k, prime), ra.substitute(b, k, prime), prime)
        assert left == right


def test_known_mask_follows_values():
    log_n = 10
    rng = random.Random(8)
    prime, _ = prime_and_root(log_n, 8)
    known = np.ones(1 << log_n, dtype=bool)
    known[rng.randrange(1 << log_n)] = False
    values = [0 if flag else 1 for flag in known]
    for k in (3, 2047):
        for eval_domain in (False, True):
            moved = ra.automorphism([values], [prime], log_n, k, eval_domain)[0]
            mask = ra.automorphism_known(known, log_n, k, eval_domain)
            assert [int(value != 0) for value in moved] == [int(not flag) for flag in mask]


def test_k_checks():
    assert ra.k_valid(1, 10) and ra.k_valid(2047, 10)
    assert not ra.k_valid(2049, 10) and not ra.k_valid(2, 10) and not ra.k_valid(0, 10)
