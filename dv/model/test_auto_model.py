# =============================================================================
# test_auto_model.py : checks of the automorphism model
# =============================================================================

import random

import numpy as np
import pytest

import rp_auto_model as ra
import rp_ksw as ks
import rp_model as rm
import rp_tables as rt
from test_ksw_model import IMAGE, OUT, ksw_bench, place, put_key, toy_set
from test_model import Bench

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


# -----------------------------------------------------------------------------
# The command in the engine model
# -----------------------------------------------------------------------------

def limbwise(function, polys, params):
    return [[function(limb, q, params.psi[i]) for i, (limb, q) in enumerate(zip(poly, params.q))]
            for poly in polys]


@pytest.mark.parametrize("cfg_sel,word_bits", [(2, 64), (3, 32)])
@pytest.mark.parametrize("eval_domain", [False, True])
def test_model_auto_command(cfg_sel, word_bits, eval_domain):
    """The model's auto against the slot permutation of the evaluation-domain form, then ksw_expected."""
    bench, params = ksw_bench(cfg_sel, word_bits)
    rng = random.Random(cfg_sel * 2 + eval_domain)
    level, n, k = 2, params.n, 2 * rng.randrange(params.n) + 1
    s = ks.ternary_secret(n, rng)
    key = put_key(bench, place(ks.make_key(params, ra.substitute_signed(s, k), s, 3, rng)))
    polys = [[[rng.randrange(q) for _ in range(n)] for q in params.q[:level]] for _ in range(2)]
    bench.put(IMAGE, polys)
    domain = "eval" if eval_domain else "coef"
    results = bench.run(f"load h1 0x{IMAGE:x} set=0 level={level} polys=2 {domain} row=0",
                        f"auto h2 h1 key=0x{key.record_addr:x} dnum=3 g=2 w=2 k={k} row=256 scratch=h3@512",
                        f"store h2 0x{OUT:x}")
    assert results == [(rm.OK, 0)] * 3
    evaluation = polys if eval_domain else limbwise(rm.ntt_forward, polys, params)
    moved = [[ra.permute_eval(limb, params.log_n, k) for limb in poly] for poly in evaluation]
    coefficients = limbwise(rm.ntt_inverse, moved, params)
    o0, o1 = ks.ksw_expected(params, key, coefficients[1], level).outputs
    want = [[[(a + b) % q for a, b in zip(x, y)] for x, y, q in zip(coefficients[0], o0, params.q)], o1]
    if eval_domain:
        want = limbwise(rm.ntt_forward, want, params)
    assert bench.get(OUT, 2, level, n) == want
    assert bench.model.handles[3] is None
    assert bench.model.handles[2].eval == eval_domain


@pytest.mark.parametrize("word_bits", [64, 32])
def test_model_auto_decrypts(word_bits):
    """With the key from s(X^k) to s, the result decrypts under s to m(X^k)."""
    cfg_sel = 2 if word_bits == 64 else 3
    bench = Bench(cfg_sel)
    bench.model.keyswitch_built = True
    params = toy_set(word_bits, q_count=2, p_count=1 if word_bits == 64 else 2, seed=21)
    assert bench.basis(0, params) == (rm.OK, 0)
    rng = random.Random(word_bits)
    n, level = params.n, 2
    s = ks.ternary_secret(n, rng)
    modulus = rt.product(params.q[:level])
    message = [rng.randrange(-modulus // 4, modulus // 4) for _ in range(n)]
    ciphertext, _ = ks.encrypt(params, s, message, level, rng)
    bench.put(IMAGE, ciphertext)
    scratch = bench.cfg.rows_per_limb(params.log_n) * 8
    for k in (5, 25, 2 * n - 1):
        key = put_key(bench, place(ks.make_key(params, ra.substitute_signed(s, k), s, 2, rng)))
        results = bench.run(f"load h1 0x{IMAGE:x} set=0 level={level} polys=2 coef row=0",
                            f"auto h2 h1 key=0x{key.record_addr:x} dnum=2 g=2 w=2 k={k} row=256 "
                            f"scratch=h3@{scratch}",
                            f"store h2 0x{OUT:x}")
        assert results == [(rm.OK, 0)] * 3, k
        got = ks.decrypt(params, bench.get(OUT, 2, level, n), [s], level)
        want = ra.substitute_signed(message, k)
        bound = 4 + ks.noise_bound(params, level, key.alpha)
        assert max(abs(a - b) for a, b in zip(got, want)) <= bound, k


def test_model_auto_checks():
    bench, params = ksw_bench()
    rng = random.Random(4)
    key = put_key(bench, place(ks.make_key(params, [0] * params.n, [0] * params.n, 2, rng, key_level=2)))
    bench.put(IMAGE, [[[0] * params.n for _ in range(3)] for _ in range(2)])
    addr = key.record_addr
    # level 2, two polynomials: ksw needs 2 + 3 + 6 + 2 + 2 = 15 limbs, auto 4 more (64 rows each)
    fields = f"key=0x{addr:x} dnum=2 g=1 w=1 row=256"
    expect = [
        ("auto h2 h1 k=3 " + fields, rm.INV_HANDLE),
        (f"load h1 0x{IMAGE:x} set=0 level=2 polys=2 p row=0", "OK"),
        ("auto h2 h1 k=4 " + fields + " scratch=h3@512", rm.INV_AUTO_K),
        ("auto h2 h1 k=3 " + fields + " scratch=h3@512", rm.INV_SHAPE),
        (f"load h1 0x{IMAGE:x} set=0 level=2 polys=2 row=0", "OK"),
        ("auto h2 h1 k=0 " + fields + " scratch=h3@512", rm.INV_AUTO_K),
        ("auto h2 h1 k=2048 " + fields + " scratch=h3@512", rm.INV_AUTO_K),
        ("auto h2 h1 k=2049 " + fields + " scratch=h3@512", rm.INV_AUTO_K),
        ("auto h2 h1 k=3 " + fields.replace("g=1", "g=0") + " scratch=h3@512", rm.INV_WINDOW),
        ("auto h2 h1 k=3 " + fields + f" scratch=h3@{2048 - 15 * 64}", rm.INV_REGION),
        ("auto h2 h1 k=3 " + fields + f" scratch=h3@{2048 - 19 * 64}", "OK"),
        ("auto h2 h1 k=3 " + fields.replace("row=256", "row=128") + " scratch=h3@512", rm.INV_OVERLAP),
        ("auto h2 h1 k=3 " + fields + " scratch=h3@384", rm.INV_OVERLAP),
        ("auto h2 h1 k=3 " + fields + " scratch=h1@512", rm.INV_OVERLAP),
        ("auto h2 h1 k=3 " + fields.replace("dnum=2", "dnum=1") + " scratch=h3@512", rm.INV_DNUM),
        ("auto h2 h1 k=3 " + fields.replace("w=1", "w=1 g=2") + " scratch=h3@512", rm.INV_WINDOW),
        ("auto h2 h1 k=2047 " + fields + " scratch=h3@512", "OK"),
    ]
    for line, wanted in expect:
        wanted = (rm.OK, 0) if wanted == "OK" else (rm.INVALID, wanted)
        assert bench.run(line) == wanted, line


def test_model_auto_errors_and_poison():
    bench, params = ksw_bench()
    rng = random.Random(6)
    key = put_key(bench, place(ks.make_key(params, [0] * params.n, [0] * params.n, 3, rng)))
    bench.put(IMAGE, [[[1] * params.n for _ in range(2)] for _ in range(2)])
    line = f"auto h2 h1 key=0x{key.record_addr:x} dnum=3 g=2 w=2 k=5 row=256 scratch=h3@512"
    load = f"load h1 0x{IMAGE:x} set=0 level=2 polys=2 row=0"
    assert bench.run(load, line) == [(rm.OK, 0)] * 2

    # a read error in the streamed half: MEM_ERROR, dst poisoned, scratch dropped, other work runs
    start = key.stream_limb_addr(1, 0) + 128
    bench.model.key.read_errors.append((start, start + 64))
    assert bench.run(f"load h4 0x{IMAGE:x} set=0 level=1 row=1984", line, "ntt h4", f"store h2 0x{OUT:x}",
                     f"store h4 0x{OUT:x}") == [(rm.OK, 0), (rm.MEM_ERROR, 0), (rm.OK, 0), (rm.POISONED, 0),
                                               (rm.OK, 0)]
    assert bench.model.handles[3] is None
    bench.model.key.read_errors.clear()

    # a poisoned source: POISONED and dst poisoned
    bench.model.ct.read_errors.append((IMAGE, IMAGE + 64))
    assert bench.run(load, line, f"store h2 0x{OUT:x}") == [(rm.MEM_ERROR, 0), (rm.POISONED, 0),
                                                            (rm.POISONED, 0)]
    bench.model.ct.read_errors.clear()

    # as built: UNSUPPORTED after the AUTO_K check
    bench.model.keyswitch_built = False
    assert bench.run(load, line, line.replace("k=5", "k=6")) == [(rm.OK, 0), (rm.UNSUPPORTED, 0),
                                                                 (rm.INVALID, rm.INV_AUTO_K)]
