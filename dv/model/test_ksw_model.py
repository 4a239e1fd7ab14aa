# =============================================================================
# test_ksw_model.py : checks of the key-switching model and the toy RLWE
# =============================================================================

import asyncio
import hashlib
import pathlib
import random
import struct
import sys

import pytest

import rp_ksw as ks
import rp_model as rm
import rp_tables as rt
from test_model import Bench

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

KEY_BASE = 0x0400_0000
IMAGE = 0x0200_0000
OUT = 0x0300_0000


def small_set(word_bits=64, log_n=10, q_count=3, p_count=2, seed=3):
    return rt.ParamSet.random(log_n, q_count, p_count, bits=60 if word_bits == 64 else 31,
                              word_bits=word_bits, seed=seed)


def toy_set(word_bits=64, q_count=3, p_count=2, seed=3, log_n=10):
    """Small Q primes under wide P primes, so P exceeds every digit and the noise stays small."""
    q_bits, p_bits = (30, 60) if word_bits == 64 else (24, 31)
    return rt.ParamSet.random(log_n, q_count, p_count, bits=[q_bits] * q_count + [p_bits] * p_count,
                              word_bits=word_bits, seed=seed)


def place(key, base=KEY_BASE):
    sizes = key.sizes()
    stream = base + 0x1000
    table = stream + ((sizes["stream"] + 0xFFFF) & ~0xFFFF)
    return key.place(base, stream, table)


# -----------------------------------------------------------------------------
# Layout of the key record, digits and tables
# -----------------------------------------------------------------------------

def test_digit_spans():
    assert [ks.digit_span(5, 2, j) for j in range(3)] == [(0, 2), (2, 2), (4, 1)]
    assert [ks.digit_span(3, 2, j) for j in range(2)] == [(0, 2), (2, 1)]
    assert ks.digit_count(5, 2) == 3 and ks.digit_count(4, 2) == 2 and ks.digit_count(1, 3) == 1
    assert ks.digit_targets(5, 6, 2, 2, 2) == [0, 1, 4, 6, 7]
    assert ks.block_stride(6, 2, 2) == 24
    assert ks.scratch_limbs(6, 2, 3, 24) == 6 + 24 + 16 + 48 + 4
    assert ks.scratch_limbs(2, 1, 1, 1, polys=2) == 2 + 3 + 6 + 2 + 2 + 4


def test_record_round_trip():
    seed = bytes(range(32))
    data = ks.record_bytes(0x1234_0000, seed, 3, 2, 6, 0x5678_0000)
    words = struct.unpack("<8Q", data)
    assert words[0] == 0x1234_0000 and words[6] == 0x5678_0000
    assert words[1] == int.from_bytes(seed[:8], "little")
    assert words[5] == 3 | (2 << 8) | (6 << 16)
    record = ks.parse_record(data)
    assert (record["dnum"], record["alpha"], record["level"], record["seed"]) == (3, 2, 6, seed)
    assert ks.record_well_formed(record, 6)
    assert not ks.record_well_formed(record, 5)
    assert not ks.record_well_formed(dict(record, dnum=2), 6)
    assert not ks.record_well_formed(dict(record, alpha=0), 6)


@pytest.mark.parametrize("word_bits", [64, 32])
def test_regenerated_words(word_bits):
    params = small_set(word_bits)
    seed = bytes(random.Random(2).randrange(256) for _ in range(32))
    prime = params.p[1]
    limb = ks.regenerate_limb(seed, 1, 4, prime, params.n, word_bits)
    assert len(limb) == params.n and all(0 <= v < prime for v in limb)

    # chunk 3 by hand: SHAKE128 over seed, j, m, c; masked words below q kept in order
    width = word_bits // 8
    stream = hashlib.shake_128(seed + bytes([1, 4]) + (3).to_bytes(4, "little")).digest(8192)
    mask = (1 << prime.bit_length()) - 1
    kept = []
    for offset in range(0, len(stream), width):
        word = int.from_bytes(stream[offset:offset + width], "little") & mask
        if word < prime:
            kept.append(word)
    assert limb[384:512] == kept[:128]
    assert limb != ks.regenerate_limb(seed, 0, 4, prime, params.n, word_bits)


@pytest.mark.parametrize("word_bits", [64, 32])
def test_digit_block_of_one_digit_is_the_modup_table(word_bits):
    params = small_set(word_bits)
    level = 3
    block = ks.digit_blocks(params, 3, level)[0]
    conversion = params.conversion_words(level)
    k = len(params.p)
    assert block[:level] == conversion[rt.CONV_YINV:rt.CONV_YINV + level]
    assert block[level:level + k] == conversion[rt.CONV_CORR:rt.CONV_CORR + k]
    assert block[level + k:] == conversion[rt.CONV_MAC:rt.CONV_MAC + level * k]


def test_table_entries_fit_their_level():
    params = small_set(64, q_count=6, p_count=2)
    key = place(ks.make_key(params, [0] * params.n, [0] * params.n, 3, random.Random(1)))
    for offset, data in key.table_entries():
        level = offset // ks.LEVEL_ENTRY_BYTES + 1
        assert 1 <= level <= 6
        assert offset % ks.LEVEL_ENTRY_BYTES + len(data) <= ks.LEVEL_ENTRY_BYTES


# -----------------------------------------------------------------------------
# Key switching against big integers and in the toy RLWE
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("word_bits,dnum,level", [(64, 3, 3), (64, 2, 3), (64, 1, 2), (32, 3, 3), (32, 2, 2)])
def test_rns_path_is_exact_outside_the_band(word_bits, dnum, level):
    params = small_set(word_bits)
    rng = random.Random(word_bits + dnum)
    s = ks.ternary_secret(params.n, rng)
    target = ks.ternary_secret(params.n, rng)
    key = ks.make_key(params, s, target, dnum, rng)
    x = [[rng.randrange(q) for _ in range(params.n)] for q in params.q[:level]]
    result = ks.ksw_expected(params, key, x, level)
    assert result.in_band == 0
    assert result.outputs == ks.ksw_exact(params, key, x, level)


def test_estimate_moves_a_value_inside_the_band():
    """A digit value one closest to D/2 takes the estimate's branch, not the centered one."""
    params = small_set(64)
    rng = random.Random(5)
    key = ks.make_key(params, ks.ternary_secret(params.n, rng), ks.ternary_secret(params.n, rng), 1, rng)
    level = 3
    modulus = rt.product(params.q[:level])
    values = [rng.randrange(modulus) for _ in range(params.n)]
    values[7] = (modulus - 1) // 2
    values[9] = (modulus + 1) // 2
    x = [[v % q for v in values] for q in params.q[:level]]
    result = ks.ksw_expected(params, key, x, level)
    assert result.band_digits == 2
    table = params.words()
    raised = ks.raise_digit(params, table, x, level, key.alpha, 0)
    crt = rm.Crt.of(params.p)
    p_limbs = raised[level:]
    extended = crt.value([limb[9] for limb in p_limbs])
    assert extended in (values[9] % crt.modulus, (values[9] - modulus) % crt.modulus)


def check_decrypts(params, level, dnum, polys, rng, key_level=None):
    n = params.n
    s = ks.ternary_secret(n, rng)
    # relinearization switches s^2 back to s
    target = s if polys == 3 else ks.ternary_secret(n, rng)
    source = ks.signed_product(s, s) if polys == 3 else s
    key = ks.make_key(params, source, target, dnum, rng, key_level=key_level)
    modulus = rt.product(params.q[:level])
    t = 16
    delta = modulus // t
    message = [rng.randrange(t) for _ in range(n)]
    scaled = [delta * m for m in message]
    if polys == 1:
        x = [[rng.randrange(q) for _ in range(n)] for q in params.q[:level]]
        o0, o1 = ks.ksw_expected(params, key, x, level).outputs
        got = ks.decrypt(params, [o0, o1], [target], level)
        want = ks.decrypt(params, [[[0] * n for _ in x], x], [source], level)
        noise = max(abs(rm.centered(a - b, modulus)) for a, b in zip(got, want))
    else:
        extra = [ks.signed_product(s, s)] if polys == 3 else []
        ciphertext, _ = ks.encrypt(params, s, scaled, level, rng, polys=polys, extra_secrets=extra)
        o0, o1 = ks.ksw_expected(params, key, ciphertext[-1], level).outputs
        primes = params.q[:level]
        d0 = [[(a + b) % q for a, b in zip(x, y)] for x, y, q in zip(ciphertext[0], o0, primes)]
        if polys == 2:
            out = [d0, o1]
        else:
            out = [d0, [[(a + b) % q for a, b in zip(x, y)] for x, y, q in zip(ciphertext[1], o1, primes)]]
        got = ks.decrypt(params, out, [target], level)
        noise = max(abs(rm.centered(g - m, modulus)) for g, m in zip(got, scaled))
        assert [round(g * t / modulus) % t for g in got] == message
    bound = ks.noise_bound(params, level, key.alpha) + (4 if polys > 1 else 0)
    assert noise <= bound, (noise, bound)
    return noise, bound


@pytest.mark.parametrize("word_bits", [64, 32])
@pytest.mark.parametrize("polys", [1, 2, 3])
def test_toy_rlwe_switch(word_bits, polys):
    params = toy_set(word_bits, q_count=3, p_count=2 if word_bits == 64 else 3, seed=11)
    check_decrypts(params, 3, 3 if word_bits == 64 else 2, polys, random.Random(polys))


@pytest.mark.parametrize("dnum", [1, 2, 4])
def test_toy_rlwe_every_level(dnum):
    """L = 4 with dnum 1, 2 and L; the level runs down to 1 (cut digits)."""
    params = toy_set(64, q_count=5, p_count=3, seed=12)
    rng = random.Random(dnum)
    for level in range(4, 0, -1):
        check_decrypts(params, level, dnum, 2, rng, key_level=4)


def test_toy_rlwe_dnum_not_dividing():
    params = toy_set(64, q_count=5, p_count=3, seed=13)
    rng = random.Random(9)
    for level in (5, 4, 3, 1):
        check_decrypts(params, level, 2, 2, rng)


# -----------------------------------------------------------------------------
# The command in the engine model
# -----------------------------------------------------------------------------

def ksw_bench(cfg_sel=2, word_bits=64, q_count=3, p_count=1, seed=3, log_n=10):
    bench = Bench(cfg_sel)
    bench.model.keyswitch_built = True
    params = rt.ParamSet.random(log_n, q_count, p_count, bits=60 if word_bits == 64 else 31,
                                word_bits=word_bits, seed=seed)
    assert bench.basis(0, params) == (rm.OK, 0)
    return bench, params


def put_key(bench, key):
    key.write(bench.model.key.write)
    return key


@pytest.mark.parametrize("cfg_sel,word_bits", [(2, 64), (3, 32)])
@pytest.mark.parametrize("eval_domain", [False, True])
def test_model_ksw_command(cfg_sel, word_bits, eval_domain):
    bench, params = ksw_bench(cfg_sel, word_bits)
    rng = random.Random(cfg_sel)
    s = ks.ternary_secret(params.n, rng)
    target = ks.ternary_secret(params.n, rng)
    key = put_key(bench, place(ks.make_key(params, s, target, 3, rng)))
    level, n = 2, params.n
    polys = [[[rng.randrange(q) for _ in range(n)] for q in params.q[:level]] for _ in range(2)]
    bench.put(IMAGE, polys)
    domain = "eval" if eval_domain else "coef"
    results = bench.run(f"load h1 0x{IMAGE:x} set=0 level={level} polys=2 {domain} row=0",
                        f"ksw h2 h1 key=0x{key.record_addr:x} dnum=3 g=2 w=2 row=256 scratch=h3@512",
                        f"store h2 0x{OUT:x}")
    assert results == [(rm.OK, 0)] * 3
    got = bench.get(OUT, 2, level, n)
    coefficients = polys
    if eval_domain:
        coefficients = [[rm.ntt_inverse(limb, q, params.psi[i]) for i, (limb, q) in enumerate(zip(poly, params.q))]
                        for poly in polys]
    o0, o1 = ks.ksw_expected(params, key, coefficients[1], level).outputs
    want = [[[(a + b) % q for a, b in zip(x, y)] for x, y, q in zip(coefficients[0], o0, params.q)], o1]
    if eval_domain:
        want = [[rm.ntt_forward(limb, q, params.psi[i]) for i, (limb, q) in enumerate(zip(poly, params.q))]
                for poly in want]
    assert got == want
    assert bench.model.handles[3] is None


def test_model_ksw_checks():
    bench, params = ksw_bench()
    rng = random.Random(4)
    key = put_key(bench, place(ks.make_key(params, [0] * params.n, [0] * params.n, 2, rng, key_level=2)))
    other = put_key(bench, place(ks.make_key(params, [0] * params.n, [0] * params.n, 1, rng), KEY_BASE + 0x80_0000))
    bad = KEY_BASE + 0x100_0000
    bench.model.key.write(bad, ks.record_bytes(0, bytes(32), 3, 1, 2, 0))
    bench.model.key.write(bad + 64, ks.record_bytes(0, bytes(32), 1, 0, 2, 0))
    bench.put(IMAGE, [[[0] * params.n for _ in range(3)]])
    addr = key.record_addr
    ok = f"key=0x{addr:x} dnum=2 g=2 w=2 row=192 scratch=h3@448"
    expect = [
        ("ksw h2 h1", rm.INV_HANDLE),
        (f"load h1 0x{IMAGE:x} set=0 level=2 polys=1 p row=0", "OK"),
        ("ksw h2 h1 " + ok, rm.INV_SHAPE),
        (f"load h1 0x{IMAGE:x} set=0 level=2 polys=1 row=0", "OK"),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=0 w=2 row=192 scratch=h3@448", rm.INV_WINDOW),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=5 w=2 row=192 scratch=h3@448", rm.INV_WINDOW),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=0 row=192 scratch=h3@448", rm.INV_WINDOW),
        (f"ksw h2 h1 key=0x{addr + 8:x} dnum=2 g=2 w=2 row=192 scratch=h3@448", rm.INV_ALIGN),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=2 row=1984 scratch=h3@448", rm.INV_REGION),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=2 row=192 scratch=h3@1600", rm.INV_REGION),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=2 row=64 scratch=h3@448", rm.INV_OVERLAP),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=2 row=192 scratch=h3@256", rm.INV_OVERLAP),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=2 row=192 scratch=h1@384", rm.INV_OVERLAP),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=2 row=192 scratch=h2@384", rm.INV_OVERLAP),
        (f"ksw h2 h1 key=0x{addr:x} dnum=3 g=2 w=2 row=192 scratch=h3@448", rm.INV_DNUM),
        (f"ksw h2 h1 key=0x{bad:x} dnum=3 g=2 w=2 row=192 scratch=h3@448", rm.INV_DNUM),
        (f"ksw h2 h1 key=0x{bad + 64:x} dnum=1 g=2 w=2 row=192 scratch=h3@448", rm.INV_DNUM),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=2 w=1 row=192 scratch=h3@448", rm.INV_WINDOW),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=1 w=1 row=192 scratch=h3@448", "OK"),
        (f"load h1 0x{IMAGE:x} set=0 level=3 polys=1 row=0", "OK"),
        (f"ksw h2 h1 key=0x{addr:x} dnum=2 g=1 w=1 row=192 scratch=h3@640", rm.INV_LEVEL),
        (f"ksw h2 h1 key=0x{other.record_addr:x} dnum=1 g=1 w=1 row=192 scratch=h3@640", "OK"),
    ]
    for line, wanted in expect:
        wanted = (rm.OK, 0) if wanted == "OK" else (rm.INVALID, wanted)
        assert bench.run(line) == wanted, line


def test_model_ksw_errors_and_poison():
    bench, params = ksw_bench()
    rng = random.Random(6)
    key = put_key(bench, place(ks.make_key(params, [0] * params.n, [0] * params.n, 3, rng)))
    bench.put(IMAGE, [[[1] * params.n for _ in range(2)] for _ in range(2)])
    line = f"ksw h2 h1 key=0x{key.record_addr:x} dnum=3 g=2 w=2 row=256 scratch=h3@512"
    load = f"load h1 0x{IMAGE:x} set=0 level=2 polys=2 row=0"
    assert bench.run(load, line) == [(rm.OK, 0)] * 2

    # a read error in the streamed half: MEM_ERROR, dst poisoned, scratch dropped
    bench.model.key.read_errors.append((key.stream_limb_addr(1, 1) + 64, key.stream_limb_addr(1, 1) + 128))
    assert bench.run("load h3 0x%x set=0 level=1 row=1024" % IMAGE, line, f"store h2 0x{OUT:x}") == [
        (rm.OK, 0), (rm.MEM_ERROR, 0), (rm.POISONED, 0)]
    assert bench.model.handles[3] is None
    bench.model.key.read_errors.clear()

    # a read error in an unused streamed limb (key limb 2 at level 2) is not read
    bench.model.key.read_errors.append((key.stream_limb_addr(0, 2), key.stream_limb_addr(0, 2) + 64))
    assert bench.run(line) == (rm.OK, 0)
    bench.model.key.read_errors.clear()

    # record and digit block errors
    bench.model.key.read_errors.append((key.record_addr, key.record_addr + 64))
    assert bench.run(line) == (rm.MEM_ERROR, 0)
    bench.model.key.read_errors.clear()
    entry = key.table_addr + ks.LEVEL_ENTRY_BYTES
    bench.model.key.read_errors.append((entry, entry + 64))
    assert bench.run(line) == (rm.MEM_ERROR, 0)
    bench.model.key.read_errors.clear()

    # a poisoned source polynomial: POISONED, dst poisoned
    bench.model.ct.read_errors.append((IMAGE, IMAGE + 64))
    assert bench.run(load, line, f"store h2 0x{OUT:x}") == [(rm.MEM_ERROR, 0), (rm.POISONED, 0),
                                                            (rm.POISONED, 0)]


# -----------------------------------------------------------------------------
# The top-level cases, run on the model alone
# -----------------------------------------------------------------------------
# The cases of test_ksw.py cannot run on the design before the key-switching units are
# built; here they run against the model, which checks their regions, statuses and decryption.

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "tests"))
import rp_ksw_cases as kc  # noqa: E402


def run_case(cfg_sel, case, *args):
    env = kc.ModelEnv(cfg_sel)
    return asyncio.run(case(env, *args)), env


LAYOUT = [2, 3]


@pytest.mark.parametrize("cfg_sel", LAYOUT)
@pytest.mark.parametrize("polys,eval_domain", [(1, False), (2, False), (3, False), (1, True), (2, True),
                                               (3, True)])
def test_case_switch(cfg_sel, polys, eval_domain):
    _, env = run_case(cfg_sel, kc.case_switch, polys, eval_domain)
    assert [r["status"] for r in env.model.records] == [rm.OK] * 4


@pytest.mark.parametrize("cfg_sel", LAYOUT)
@pytest.mark.parametrize("case", [kc.case_relinearization, kc.case_two_secrets, kc.case_partial_groups,
                                  kc.case_scratch_sharing])
def test_case_runs_ok(cfg_sel, case):
    _, env = run_case(cfg_sel, case)
    assert all(r["status"] == rm.OK for r in env.model.records)


@pytest.mark.parametrize("cfg_sel", LAYOUT)
@pytest.mark.parametrize("dnum", [1, 2, 3])
def test_case_every_level(cfg_sel, dnum):
    _, env = run_case(cfg_sel, kc.case_every_level, dnum)
    assert all(r["status"] == rm.OK for r in env.model.records)
    assert len(env.model.ksw_log) == 3


@pytest.mark.parametrize("cfg_sel", LAYOUT)
@pytest.mark.parametrize("window", [1, 2])
def test_case_small_window(cfg_sel, window):
    _, env = run_case(cfg_sel, kc.case_small_window, window)
    assert all(r["status"] == rm.OK for r in env.model.records)


@pytest.mark.parametrize("cfg_sel", LAYOUT)
def test_case_checks(cfg_sel):
    _, env = run_case(cfg_sel, kc.case_checks)
    got = [(r["status"], r["detail"]) for r in env.model.records[3:]]
    assert got == [(rm.INVALID, rm.INV_WINDOW)] * 3 + [(rm.INVALID, rm.INV_ALIGN), (rm.INVALID, rm.INV_WINDOW)] + [
        (rm.INVALID, rm.INV_DNUM)] * 3 + [(rm.INVALID, rm.INV_LEVEL)]


@pytest.mark.parametrize("cfg_sel", LAYOUT)
def test_case_errors(cfg_sel):
    _, env = run_case(cfg_sel, kc.case_key_error)
    assert [r["status"] for r in env.model.records[-4:]] == [rm.MEM_ERROR, rm.OK, rm.OK, rm.POISONED]
    _, env = run_case(cfg_sel, kc.case_ecc_error)
    assert [r["status"] for r in env.model.records[-3:]] == [rm.ECC_ERROR, rm.OK, rm.POISONED]


@pytest.mark.parametrize("cfg_sel", LAYOUT)
def test_case_timed_layout(cfg_sel):
    _, env = run_case(cfg_sel, kc.case_timed, 10, 3, None, 3, 1, 1)
    assert all(r["status"] == rm.OK for r in env.model.records)


def test_case_timed_shapes_fit():
    """The shapes of the full-size runs fit their scratchpads (the runs themselves are too slow here)."""
    for cfg_sel in (0, 1):
        cfg = rm.CONFIGS[cfg_sel]
        for window in (24, 9):
            kc.plan(cfg, 12, 6, 2, 2, 3, window)
        kc.plan(cfg, 14, 6, 2, 2, 1, 2)
