# =============================================================================
# test_klss_model.py : checks of the decomposed-key model
# =============================================================================

import asyncio
import pathlib
import random
import struct
import sys

import pytest

import rp_klss as kl
import rp_ksw as ks
import rp_model as rm
import rp_tables as rt
from test_model import Bench

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

SMALL_LOG_N = 7
KEY_BASE = 0x0400_0000
IMAGE = 0x0200_0000
OUT = 0x0300_0000


def klss_set(word_bits=64, q_count=3, p_count=2, a_count=5, seed=3, log_n=SMALL_LOG_N):
    """20-bit Q and P primes and T primes as wide as the word allows."""
    top = 60 if word_bits == 64 else 31
    return rt.ParamSet.random(log_n, q_count, p_count, bits=[20] * (q_count + p_count) + [top] * a_count,
                              word_bits=word_bits, seed=seed, a_count=a_count)


def decomposed(params, dnum, beta, rng, key_level=None, tprimes=None, source=None, target=None):
    n = params.n
    source = ks.ternary_secret(n, rng) if source is None else source
    target = ks.ternary_secret(n, rng) if target is None else target
    hybrid = ks.make_key(params, source, target, dnum, rng, key_level=key_level)
    if tprimes is None:
        tprimes = kl.tprimes_needed(params, hybrid.level, hybrid.alpha, beta)
    return kl.decompose(hybrid, beta, tprimes)


def place(key, base=KEY_BASE):
    sizes = key.sizes()
    image = base + 0x1_0000
    digits = image + ((sizes["image"] + 0xFFFF) & ~0xFFFF)
    groups = digits + sizes["table"]
    return key.place(base, image, digits, groups)


def random_x(params, level, rng):
    return [[rng.randrange(q) for _ in range(params.n)] for q in params.q[:level]]


# -----------------------------------------------------------------------------
# Layout of groups, positions, record and tables
# -----------------------------------------------------------------------------

def test_groups_and_positions():
    assert kl.group_spans(5, 2) == [(0, 2), (2, 2), (4, 1)]
    assert kl.group_spans(1, 3) == [(0, 1)]
    # L = 5, k = 3, beta = 2: three Q groups and two P groups of r' limbs each
    assert kl.positions(5, 3, 2, 4) == 20
    assert kl.image_position("q", 2, 3, 5, 2, 4) == 11
    assert kl.image_position("p", 0, 0, 5, 2, 4) == 12
    assert kl.image_position("p", 1, 3, 5, 2, 4) == 19
    # level 3 of that key: P groups first, then the Q groups below 3, the last cut at 3
    assert kl.active_groups(6, 3, 3, 2) == [("p", 0, [6, 7]), ("p", 1, [8]), ("q", 0, [0, 1]), ("q", 1, [2])]
    assert kl.active_groups(6, 1, 3, 4) == [("p", 0, [6, 7, 8]), ("q", 0, [0])]


def test_sizes_and_strides():
    assert kl.scratch_limbs(3, 2, 2, 4, 3) == 3 + 6 + 12 + 8 + 10
    assert kl.scratch_limbs(3, 2, 2, 4, 3, polys=2) == 3 + 6 + 12 + 8 + 10 + 6
    # a = min(alpha, L) = 2, r' = 3: 2 + 3 + 6 = 11 words, so 16
    assert kl.digit_stride(5, 2, 3) == 16
    assert kl.digit_stride(2, 4, 1) == 8
    # r' = 4, beta = 3: 4 + 3 + 12 = 19 words, so 24
    assert kl.group_stride(3, 4) == 24


def test_record_round_trip():
    data = kl.record_bytes(0x1234_0040, 3, 2, 6, 4, 5, 0x5678_0000, 0x9ABC_0000)
    words = struct.unpack("<8Q", data)
    assert words[5] == 3 | (2 << 8) | (6 << 16) | (4 << 24) | (5 << 32)
    assert words[1:5] == (0, 0, 0, 0)
    record = ks.parse_record(data)
    assert (record["dnum"], record["alpha"], record["level"], record["beta"], record["tprimes"]) == (3, 2, 6, 4, 5)
    assert record["stream"] == 0x1234_0040 and record["table"] == 0x5678_0000 and record["groups"] == 0x9ABC_0000
    assert kl.record_well_formed(record, 6, 2)
    # a hybrid record reads beta and r' as 0
    hybrid = ks.parse_record(ks.record_bytes(0x1000, bytes(range(32)), 3, 2, 6, 0x2000))
    assert hybrid["beta"] == 0 and hybrid["tprimes"] == 0 and hybrid["groups"] == 0


@pytest.mark.parametrize("change,formed", [
    ({}, True),
    ({"beta": 6}, True),                 # beta = max(L, k)
    ({"beta": 7}, False),
    ({"tprimes": 0}, False),
    ({"beta": 1, "tprimes": 15}, True),   # K' = (6 + 2) 15 = 120
    ({"beta": 1, "tprimes": 16}, False),  # K' = 128
    ({"level": 7}, False),
    ({"dnum": 2}, False),
    ({"alpha": 0}, False),
])
def test_record_well_formed(change, formed):
    record = {"dnum": 3, "alpha": 2, "level": 6, "beta": 4, "tprimes": 5}
    record.update(change)
    assert kl.record_well_formed(record, 6, 2) == formed


def test_positions_limit():
    record = {"dnum": 32, "alpha": 1, "level": 32, "beta": 1, "tprimes": 4}
    # K' = (32 + 1) 4 = 132 with k = 1, and 31 Q groups give 128
    assert not kl.record_well_formed(record, 40, 1)
    assert kl.record_well_formed(dict(record, dnum=31, level=31), 40, 1) is False
    assert kl.positions(31, 1, 1, 4) == 128
    assert kl.positions(30, 1, 1, 4) == 124
    assert kl.record_well_formed(dict(record, dnum=30, level=30), 40, 1)


def test_record_detail_order():
    f = {"tprimes": 2, "dnum": 2, "group": 2, "window": 2}
    record = {"dnum": 2, "alpha": 1, "level": 2, "beta": 1, "tprimes": 2}
    assert kl.record_detail(record, f, 3, 1, 2) is None
    assert kl.record_detail(record, dict(f, tprimes=0), 3, 1, 2) == rm.INV_DNUM
    assert kl.record_detail(record, dict(f, tprimes=1), 3, 1, 2) == rm.INV_DNUM
    assert kl.record_detail(dict(record, beta=0), f, 3, 1, 2) == rm.INV_DNUM
    assert kl.record_detail(dict(record, beta=0, tprimes=0), dict(f, tprimes=0), 3, 1, 2) is None
    assert kl.record_detail(dict(record, tprimes=0), dict(f, tprimes=0), 3, 1, 2) == rm.INV_DNUM
    assert kl.record_detail(dict(record, beta=3), f, 3, 1, 2) == rm.INV_DNUM
    # DNUM first, then LEVEL, then WINDOW with g < d or w < d
    assert kl.record_detail(dict(record, beta=3), dict(f, group=1), 3, 1, 3) == rm.INV_DNUM
    assert kl.record_detail(record, dict(f, group=1), 3, 1, 3) == rm.INV_LEVEL
    assert kl.record_detail(record, dict(f, group=1), 3, 1, 2) == rm.INV_WINDOW
    assert kl.record_detail(record, dict(f, window=1), 3, 1, 2) == rm.INV_WINDOW
    # a hybrid record keeps w < min(g, d)
    hybrid = dict(record, beta=0, tprimes=0)
    assert kl.record_detail(hybrid, dict(f, tprimes=0, group=1, window=1), 3, 1, 2) is None
    assert kl.record_detail(hybrid, dict(f, tprimes=0, group=2, window=1), 3, 1, 2) == rm.INV_WINDOW


@pytest.mark.parametrize("word_bits", [64, 32])
def test_packed_blocks(word_bits):
    params = klss_set(word_bits)
    radix = params.radix
    # a digit block with T targets has the layout of a hybrid digit block
    blocks = kl.digit_blocks(params, 2, 3, 3)
    assert len(blocks) == 2
    first, size = ks.digit_span(3, 2, 1)
    words = blocks[1]
    digit = params.q[first:first + size]
    modulus = rt.product(digit)
    assert len(words) == size + 3 + 3 * size
    assert words[0] == pow(modulus // digit[0], -1, digit[0]) * radix % digit[0]
    for t, target in enumerate(params.a[:3]):
        assert words[size + t] == -modulus * radix * radix % target
        assert words[size + 3 + t * size] == (modulus // digit[0]) * radix * radix % target
    # group blocks: the T primes as sources, the group's primes at the level as targets
    groups = kl.active_groups(3, 3, 2, 2)
    blocks = kl.group_blocks(params, 2, 3, 3)
    assert len(blocks) == len(groups) == 3
    big_t = rt.product(params.a[:3])
    for (_, _, indices), words in zip(groups, blocks):
        targets = [params.primes[i] for i in indices]
        count = len(targets)
        assert len(words) == 3 + count + 3 * count
        for s, t in enumerate(params.a[:3]):
            assert words[s] == pow(big_t // t, -1, t) * radix % t
        for b, target in enumerate(targets):
            assert words[3 + b] == -big_t * radix * radix % target
            for s, t in enumerate(params.a[:3]):
                assert words[3 + count + b * 3 + s] == (big_t // t) * radix * radix % target


def test_group_entries_fit():
    """With beta <= max(L, k) an entry holds at most 3,072 words, for r' up to 64 - L - k primes."""
    worst = 0
    for key_level in (1, 2, 5, 16, 31, 48, 63):
        for k in (1, 2, 7, 16):
            if key_level + k >= 64:
                continue
            for beta in range(1, max(key_level, k) + 1):
                for tprimes in (1, 8, 64 - key_level - k):
                    if tprimes < 1 or kl.positions(key_level, k, beta, tprimes) > kl.POSITIONS_MAX:
                        continue
                    groups = kl.p_groups(k, beta) + kl.q_groups(key_level, beta)
                    worst = max(worst, groups * kl.group_stride(beta, tprimes))
    assert worst <= kl.ENTRY_WORDS


# -----------------------------------------------------------------------------
# Decomposition
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("word_bits,dnum,beta", [(64, 3, 1), (64, 1, 2), (32, 3, 2), (32, 2, 3)])
def test_pieces_are_small_lifts(word_bits, dnum, beta):
    params = klss_set(word_bits)
    rng = random.Random(dnum + beta)
    key = decomposed(params, dnum, beta, rng)
    logical = key.logical()
    radix = params.radix
    for h in range(2):
        for j in range(dnum):
            for number, (_, _, indices) in enumerate(key.groups):
                piece = key.pieces[h][j][number]
                modulus = rt.product(params.primes[i] for i in indices)
                assert max(abs(c) for c in piece) <= modulus // 2
            for m in range(key.level + key.k):
                assert logical.value(h, j, m) == key.hybrid.value(h, j, m)
    for j in range(dnum):
        for h in range(2):
            for m in range(key.positions):
                prime = key.t_primes[m % key.tprimes]
                words = key.image[j][h][m]
                assert len(words) == params.n and all(0 <= w < prime for w in words)
    # the image words are the R^2-scaled transforms of the piece modulo each T prime
    kind, g, indices = key.groups[-1]
    prime = key.t_primes[-1]
    m = kl.image_position(kind, g, key.tprimes - 1, key.level, beta, key.tprimes)
    values = ks.forward(params, [c % prime for c in key.pieces[1][0][-1]], prime)
    assert key.image[0][1][m] == [v * radix * radix % prime for v in values]


def test_image_layout():
    params = klss_set(64)
    key = place(decomposed(params, 3, 2, random.Random(1)))
    memory = rm.SparseMemory()
    key.write(memory.write)
    n, width = params.n, 8
    count = key.positions
    assert count == (2 + 1) * key.tprimes
    for j, h, m in ((0, 0, 0), (1, 1, count - 1), (2, 0, 3)):
        addr = key.image_addr + ((2 * j + h) * count + m) * n * width
        assert addr == key.limb_addr(j, h, m)
        assert list(struct.unpack(f"<{n}Q", memory.read(addr, n * width))) == key.image[j][h][m]
    record = ks.parse_record(memory.read(key.record_addr, 64))
    assert (record["beta"], record["tprimes"], record["groups"]) == (2, key.tprimes, key.group_addr)
    level = 2
    blocks = kl.group_blocks(params, 2, level, key.tprimes)
    addr = key.group_block_addr(level, 1)
    assert addr == key.group_addr + ks.LEVEL_ENTRY_BYTES + 8 * kl.group_stride(2, key.tprimes)
    assert list(struct.unpack(f"<{len(blocks[1])}Q", memory.read(addr, 8 * len(blocks[1])))) == blocks[1]


# -----------------------------------------------------------------------------
# T condition and the result
# -----------------------------------------------------------------------------

def test_t_condition():
    params = klss_set(64, a_count=4)
    # alpha 1, beta 1: 2 d N q_max p_max; d = 3 at level 3
    bound = kl.t_bound(params, 3, 1, 1)
    assert bound == 2 * 3 * params.n * max(params.q) * max(params.q + params.p)
    needed = kl.tprimes_needed(params, 3, 1, 1)
    assert kl.t_holds(params, 3, 1, 1, needed)
    assert needed == 1 or not kl.t_holds(params, 3, 1, 1, needed - 1)
    wide = kl.tprimes_needed(params, 3, 3, 3)
    assert wide > needed and kl.t_holds(params, 3, 3, 3, wide)


def test_switch_below_the_t_condition_is_undefined():
    params = klss_set(64, a_count=3)
    rng = random.Random(3)
    key = decomposed(params, 1, 3, rng)
    assert key.tprimes >= 2
    small = kl.decompose(key.hybrid, 3, key.tprimes - 1)
    x = random_x(params, 3, rng)
    with pytest.raises(rm.UndefinedCase):
        kl.switch_expected(params, params.words(), x, 3, small.alpha, 3, small.tprimes, 3, small.stored)


@pytest.mark.parametrize("word_bits,q_count,p_count,dnum,beta,extra", [
    (64, 3, 2, 3, 1, 0), (64, 3, 2, 1, 2, 1), (64, 4, 1, 2, 3, 0), (64, 3, 2, 3, 2, 2),
    (32, 3, 2, 3, 2, 0), (32, 4, 2, 2, 3, 1), (32, 3, 1, 1, 1, 0), (32, 2, 2, 2, 1, 0)])
def test_switch_equals_hybrid_at_every_level(word_bits, q_count, p_count, dnum, beta, extra):
    """The result from the T sums, hybrid switching with the logical key, hybrid switching with the
    original key and the big-integer path agree at every level, for r' < k_a and r' = k_a."""
    params = klss_set(word_bits, q_count, p_count, a_count=6, seed=q_count + 7 * dnum)
    rng = random.Random(beta + 3 * dnum)
    key = decomposed(params, dnum, beta, rng)
    if extra:
        key = kl.decompose(key.hybrid, beta, key.tprimes + extra)
    table = params.words()
    for level in range(key.level, 0, -1):
        x = random_x(params, level, rng)
        direct = kl.switch_expected(params, table, x, level, key.alpha, beta, key.tprimes, key.level, key.stored)
        logical = kl.hybrid_expected(params, key, x, level, table)
        original = ks.ksw_expected(params, key.hybrid, x, level, table)
        assert direct.outputs == logical.outputs == original.outputs, f"level {level}"
        if direct.in_band == 0:
            assert direct.outputs == ks.ksw_exact(params, key.hybrid, x, level)


def test_switch_equals_hybrid_inside_the_band():
    """Digit values next to D / 2 take the estimate's branch in both paths alike."""
    params = klss_set(64, 3, 2, a_count=4)
    rng = random.Random(8)
    key = decomposed(params, 1, 2, rng)
    level = 3
    modulus = rt.product(params.q[:level])
    values = [rng.randrange(modulus) for _ in range(params.n)]
    values[3] = (modulus - 1) // 2
    values[5] = (modulus + 1) // 2
    x = [[v % q for v in values] for q in params.q[:level]]
    direct = kl.switch_expected(params, params.words(), x, level, key.alpha, 2, key.tprimes, key.level, key.stored)
    assert direct.band_digits == 2
    assert direct.outputs == ks.ksw_expected(params, key.hybrid, x, level).outputs


def test_toy_rlwe_switch():
    params = klss_set(64, 3, 2, a_count=4, seed=5)
    rng = random.Random(11)
    n = params.n
    s, target = ks.ternary_secret(n, rng), ks.ternary_secret(n, rng)
    key = decomposed(params, 3, 2, rng, source=s, target=target)
    for level in (3, 2, 1):
        modulus = rt.product(params.q[:level])
        message = [rng.randrange(16) for _ in range(n)]
        ciphertext, _ = ks.encrypt(params, s, [modulus // 16 * m for m in message], level, rng)
        o0, o1 = kl.switch_expected(params, params.words(), ciphertext[1], level, key.alpha, 2, key.tprimes,
                                    key.level, key.stored).outputs
        d0 = [[(a + b) % q for a, b in zip(x, y)] for x, y, q in zip(ciphertext[0], o0, params.q)]
        got = ks.decrypt(params, [d0, o1], [target], level)
        assert [round(g * 16 / modulus) % 16 for g in got] == message


# -----------------------------------------------------------------------------
# The command in the engine model
# -----------------------------------------------------------------------------

def klss_bench(cfg_sel=2, q_count=3, p_count=1, a_count=3, seed=3):
    bench = Bench(cfg_sel)
    bench.model.keyswitch_built = True
    params = klss_set(rm.CONFIGS[cfg_sel].word_bits, q_count, p_count, a_count, seed=seed, log_n=10)
    assert bench.basis(0, params) == (rm.OK, 0)
    return bench, params


@pytest.mark.parametrize("cfg_sel", [2, 3])
@pytest.mark.parametrize("eval_domain", [False, True])
def test_model_ksw_command(cfg_sel, eval_domain):
    bench, params = klss_bench(cfg_sel)
    rng = random.Random(cfg_sel)
    key = place(decomposed(params, 1, 1, rng, key_level=2))
    key.write(bench.model.key.write)
    level, n = 2, params.n
    polys = [random_x(params, level, rng) for _ in range(2)]
    bench.put(IMAGE, polys)
    domain = "eval" if eval_domain else "coef"
    results = bench.run(f"load h1 0x{IMAGE:x} set=0 level={level} polys=2 {domain} row=0",
                        f"ksw h2 h1 key=0x{key.record_addr:x} dnum=1 g=1 w=1 row=256 scratch=h3@512 "
                        f"tprimes={key.tprimes}",
                        f"store h2 0x{OUT:x}")
    assert results == [(rm.OK, 0)] * 3
    coefficients = polys
    if eval_domain:
        coefficients = [[rm.ntt_inverse(limb, q, params.psi[i]) for i, (limb, q) in enumerate(zip(poly, params.q))]
                        for poly in polys]
    o0, o1 = ks.ksw_expected(params, key.hybrid, coefficients[1], level).outputs
    want = [[[(a + b) % q for a, b in zip(x, y)] for x, y, q in zip(coefficients[0], o0, params.q)], o1]
    if eval_domain:
        want = [[rm.ntt_forward(limb, q, params.psi[i]) for i, (limb, q) in enumerate(zip(poly, params.q))]
                for poly in want]
    assert bench.get(OUT, 2, level, n) == want
    assert bench.model.handles[3] is None
    assert bench.model.ksw_log[-1]["tprimes"] == key.tprimes


def test_model_ksw_checks():
    bench, params = klss_bench()
    rng = random.Random(4)
    key = place(decomposed(params, 2, 1, rng, key_level=2))
    key.write(bench.model.key.write)
    assert key.tprimes == 1
    bench.put(IMAGE, [[[0] * params.n for _ in range(2)]])
    addr = key.record_addr
    # scratch at l = 2, k = 1, g = w = 2, r' = 1: 2 + 2 + 4 + 4 + 6 = 18 limbs of 64 rows
    ok = "dnum=2 g=2 w=2 row=128 scratch=h3@384"
    expect = [
        (f"load h1 0x{IMAGE:x} set=0 level=2 polys=1 row=0", "OK"),
        (f"ksw h2 h1 key=0x{addr:x} {ok} tprimes=4", rm.INV_SHAPE),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=128 row=128 scratch=h3@384 tprimes=4", rm.INV_SHAPE),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=128 row=128 scratch=h3@384 tprimes=1", rm.INV_WINDOW),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=0 w=2 row=128 scratch=h3@384 tprimes=1", rm.INV_WINDOW),
        (f"ksw h2 h1 key=0x{addr + 8:x} {ok} tprimes=1", rm.INV_ALIGN),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=2 row=128 scratch=h3@{2048 - 17 * 64} tprimes=1", rm.INV_REGION),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=2 row=128 scratch=h3@{2048 - 18 * 64} tprimes=1", "OK"),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=2 row={384 + 17 * 64} scratch=h3@384 tprimes=1", rm.INV_OVERLAP),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=2 row={384 + 18 * 64} scratch=h3@384 tprimes=1", "OK"),
        (f"auto h2 h1 key=0x{addr:x} {ok} k=4 tprimes=4", rm.INV_AUTO_K),
        (f"ksw h2 h1 key=0x{addr:x} {ok}", rm.INV_DNUM),
        (f"ksw h2 h1 key=0x{addr:x} {ok} tprimes=2", rm.INV_DNUM),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=1 w=2 row=128 scratch=h3@384 tprimes=1", rm.INV_WINDOW),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=1 row=128 scratch=h3@384 tprimes=1", rm.INV_WINDOW),
        (f"ksw h2 h1 key=0x{addr:x} {ok} tprimes=1", "OK"),
        # hybrid size of the same line: 2 + 2 x 3 + 6 + 4 + 2 = 20 limbs
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=2 row=128 scratch=h3@{2048 - 18 * 64}", rm.INV_REGION),
    ]
    for line, wanted in expect:
        wanted = (rm.OK, 0) if wanted == "OK" else (rm.INVALID, wanted)
        assert bench.run(line) == wanted, line


def test_model_ksw_read_errors():
    bench, params = klss_bench()
    rng = random.Random(6)
    key = place(decomposed(params, 3, 2, rng))
    key.write(bench.model.key.write)
    bench.put(IMAGE, [random_x(params, 2, rng) for _ in range(2)])
    line = f"ksw h2 h1 key=0x{key.record_addr:x} dnum=3 g=2 w=2 row=256 scratch=h3@512 tprimes={key.tprimes}"
    load = f"load h1 0x{IMAGE:x} set=0 level=2 polys=2 row=0"
    assert bench.run(load, line) == [(rm.OK, 0)] * 2
    level = 2
    groups = kl.active_groups(3, level, 1, 2)
    # the Q group of q_2 is not active at level 2, nor are digits above d
    unused = kl.image_position("q", 1, 0, 3, 2, key.tprimes)
    cases = [
        ((key.record_addr, 64), rm.MEM_ERROR),
        ((key.digit_block_addr(level, 1), 64), rm.MEM_ERROR),
        ((key.group_block_addr(level, len(groups) - 1), 64), rm.MEM_ERROR),
        ((key.limb_addr(1, 1, key.tprimes - 1) + 64, 64), rm.MEM_ERROR),
        ((key.limb_addr(0, 0, unused), 64), rm.OK),
        ((key.limb_addr(2, 0, 0), 64), rm.OK),
        ((key.group_block_addr(level, len(groups)), 64), rm.OK),
    ]
    for (start, length), status in cases:
        bench.model.key.read_errors.append((start, start + length))
        results = bench.run(line, f"store h2 0x{OUT:x}")
        assert results[0] == (status, 0), hex(start)
        assert results[1] == ((rm.POISONED, 0) if status != rm.OK else (rm.OK, 0))
        assert bench.model.handles[3] is None
        bench.model.key.read_errors.clear()


def test_model_hoist_rejects_decomposed_records():
    bench, params = klss_bench(q_count=2)
    rng = random.Random(7)
    key = place(decomposed(params, 2, 1, rng))
    key.write(bench.model.key.write)
    hybrid = ks.make_key(params, key.hybrid.source, key.hybrid.target, 2, rng)
    hybrid.place(KEY_BASE + 0x100_0000, KEY_BASE + 0x110_0000, KEY_BASE + 0x120_0000).write(bench.model.key.write)
    only = KEY_BASE + 0x180_0000
    bench.model.key.write(only, kl.record_bytes(hybrid.stream_addr, 2, 1, 2, 0, 1, hybrid.table_addr, 0, hybrid.seed))
    bench.put(IMAGE, [random_x(params, 2, rng)])
    hoist = "hoist h5 h1 key=0x{:x} dnum=2 row=256 scratch=h9@1024"
    hrot = "hrot h2 h1 h5 key=0x{:x} k=5 g=1 w=1 row=768 scratch=h9@1024"
    assert bench.run(f"load h1 0x{IMAGE:x} set=0 level=2 polys=1 row=0") == (rm.OK, 0)
    assert bench.run(hoist.format(key.record_addr)) == (rm.INVALID, rm.INV_DNUM)
    assert bench.run(hoist.format(only)) == (rm.INVALID, rm.INV_DNUM)
    assert bench.run(hoist.format(hybrid.record_addr) + " tprimes=1") == (rm.OK, 0)
    assert bench.run(hrot.format(key.record_addr)) == (rm.INVALID, rm.INV_DNUM)
    assert bench.run(hrot.format(only)) == (rm.INVALID, rm.INV_DNUM)
    assert bench.run(hrot.format(hybrid.record_addr) + " tprimes=3") == (rm.OK, 0)


def test_assembler_tprimes():
    import rp_asm
    fields = rp_asm.decode(rp_asm.assemble_bytes("ksw h2 h1 key=0x4000 dnum=2 g=2 w=3 tprimes=5 scratch=h3@64"))
    assert (fields["tprimes"], fields["group"], fields["window"]) == (5, 2, 3)
    assert "tprimes=5" in rp_asm.disassemble(rp_asm.assemble_bytes("auto h2 h1 k=5 tprimes=5"))
    assert "tprimes" not in rp_asm.disassemble(rp_asm.assemble_bytes("ksw h2 h1 key=0x4000"))


# -----------------------------------------------------------------------------
# The top-level cases, run on the model alone
# -----------------------------------------------------------------------------
# The cases of test_klss.py fail on the design until the decomposed-key datapath is built; here
# they run against the model, which checks their regions, statuses and decryption.

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "tests"))
import rp_ksw_cases as kc  # noqa: E402
import test_klss as tk  # noqa: E402


def run_case(cfg_sel, case, *args, shared=False):
    env = tk.SharedModelEnv(cfg_sel) if shared else kc.ModelEnv(cfg_sel)
    return asyncio.run(case(env, *args)), env


def all_ok(env):
    return all(r["status"] == rm.OK for r in env.model.records)


@pytest.mark.parametrize("cfg_sel", [2, 3])
@pytest.mark.parametrize("polys,eval_domain", [(1, False), (2, False), (3, False), (1, True), (2, True),
                                               (3, True)])
def test_case_switch(cfg_sel, polys, eval_domain):
    _, env = run_case(cfg_sel, tk.case_switch, polys, eval_domain)
    assert [r["status"] for r in env.model.records] == [rm.OK] * 4
    assert env.model.ksw_log[-1]["tprimes"] >= 1


@pytest.mark.parametrize("cfg_sel", [2, 3])
def test_case_unaligned_pointers(cfg_sel):
    _, env = run_case(cfg_sel, tk.case_switch, 2, True, 41, True)
    assert all_ok(env)


@pytest.mark.parametrize("cfg_sel,polys,eval_domain", [(2, 1, False), (3, 1, False), (2, 2, True), (3, 2, True),
                                                       (3, 3, False)])
def test_case_auto(cfg_sel, polys, eval_domain):
    _, env = run_case(cfg_sel, tk.case_auto, polys, eval_domain)
    assert all_ok(env)


@pytest.mark.parametrize("cfg_sel,kind", [(2, "dnum1"), (3, "dnum1"), (2, "dnum_l"), (3, "dnum_l"), (3, "dnum2")])
def test_case_every_level(cfg_sel, kind):
    _, env = run_case(cfg_sel, tk.case_every_level, kind)
    assert all_ok(env)
    shape = tk.LEVEL_SHAPES[(rm.CONFIGS[cfg_sel].word_bits, kind)]
    assert len(env.model.ksw_log) == shape.key_level


@pytest.mark.parametrize("cfg_sel", [2, 3])
@pytest.mark.parametrize("case", [tk.case_window, tk.case_groups, tk.case_busy_lanes, tk.case_n_change])
def test_case_runs_ok(cfg_sel, case):
    if case is tk.case_n_change and cfg_sel == 2:
        with pytest.raises(kc.CaseFailure):
            run_case(cfg_sel, case)
        return
    _, env = run_case(cfg_sel, case)
    assert all_ok(env)


@pytest.mark.parametrize("cfg_sel", [2, 3])
def test_case_checks(cfg_sel):
    _, env = run_case(cfg_sel, tk.case_checks)
    details = [rm.DETAIL_NAMES[r["detail"]] for r in env.model.records if r["status"] == rm.INVALID]
    assert details[:9] == ["SHAPE", "SHAPE", "WINDOW", "WINDOW", "WINDOW", "ALIGN", "REGION", "OVERLAP", "AUTO_K"]
    assert details[9:26] == ["DNUM"] * 13 + ["LEVEL", "LEVEL", "WINDOW", "WINDOW"]


@pytest.mark.parametrize("cfg_sel", [2, 3])
def test_case_hoist_records(cfg_sel):
    run_case(cfg_sel, tk.case_hoist_records)


@pytest.mark.parametrize("cfg_sel", [0, 1])
def test_case_record_wide(cfg_sel):
    text, _ = run_case(cfg_sel, tk.case_record_wide)
    assert "WINDOW" in text and "DNUM" in text


@pytest.mark.parametrize("cfg_sel,tprimes", [(0, 3), (1, 4)])
def test_case_target(cfg_sel, tprimes):
    text, env = run_case(cfg_sel, tk.case_target)
    assert all_ok(env) and len(env.model.records) == 8
    assert text.startswith(f"r' = {tprimes} of {tprimes} T primes")


@pytest.mark.parametrize("cfg_sel", [2, 3])
def test_case_errors(cfg_sel):
    _, env = run_case(cfg_sel, tk.case_read_errors)
    assert [r["status"] for r in env.model.records[-2:]] == [rm.OK, rm.OK]
    _, env = run_case(cfg_sel, tk.case_ecc_source)
    assert [r["status"] for r in env.model.records[-5:]] == [rm.ECC_ERROR, rm.POISONED, rm.OK, rm.OK, rm.OK]


@pytest.mark.parametrize("cfg_sel", [2, 3])
def test_case_store_fence(cfg_sel):
    _, env = run_case(cfg_sel, tk.case_store_fence, shared=True)
    assert all_ok(env)


def test_case_shapes_fit():
    """The shapes of the top-level tests and the builds that hold them, as tests_klss.mk runs them."""
    for word_bits, cfg_sel in ((64, 2), (32, 3)):
        cfg = rm.CONFIGS[cfg_sel]
        for shape in (tk.SWITCH_SHAPES[word_bits], tk.AUTO_SHAPES[word_bits], tk.GROUP_SHAPES[word_bits]):
            assert shape.q_count + shape.k + shape.a_count <= cfg.limbs_max
    # c = 3 auto needs W32 layout
    w64 = rm.CONFIGS[2]
    shape = tk.AUTO_SHAPES[64]
    params = tk.klss_params(w64, 10, shape.q_count, shape.k, shape.a_count)
    tprimes = kl.tprimes_needed(params, shape.key_level, shape.alpha, shape.beta)
    with pytest.raises(kc.CaseFailure):
        tk.plan(w64, shape.key_level, shape.k, 3, 1, 1, tprimes, auto=True)
