# =============================================================================
# test_hoist_model.py : checks of the hoist and hrot model
# =============================================================================

import asyncio
import pathlib
import random
import sys

import pytest

import rp_auto_model as ra
import rp_hoist as rh
import rp_ksw as ks
import rp_model as rm
import rp_tables as rt
from test_ksw_model import IMAGE, OUT, KEY_BASE, place, put_key, toy_set
from test_model import Bench

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

SMALL_LOG_N = 7


def small_toy(q_count=3, p_count=2, seed=3, word_bits=64):
    return toy_set(word_bits, q_count=q_count, p_count=p_count, seed=seed, log_n=SMALL_LOG_N)


def rotation_key(params, secret, k, dnum, rng, key_level=None, polys=2):
    """The key of X -> X^k and the secret that decrypts the result."""
    image = ra.substitute_signed(secret, k)
    if polys == 3:
        return ks.make_key(params, ks.signed_product(image, image), image, dnum, rng, key_level=key_level), image
    return ks.make_key(params, image, secret, dnum, rng, key_level=key_level), secret


def random_polys(params, level, polys, rng):
    return [[[rng.randrange(q) for _ in range(params.n)] for q in params.q[:level]] for _ in range(polys)]


def auto_path(params, key, polys, level, k):
    """auto as the model defines it: X -> X^k on every polynomial, then ksw of the last one."""
    primes = params.q[:level]
    rotated = [[ra.substitute(limb, k, q) for limb, q in zip(poly, primes)] for poly in polys]
    outputs = [list(o) for o in ks.ksw_expected(params, key, rotated[-1], level).outputs]
    for h in range(min(2, len(polys) - 1)):
        outputs[h] = [[(a + b) % q for a, b in zip(x, y)] for x, y, q in zip(outputs[h], rotated[h], primes)]
    return outputs


# -----------------------------------------------------------------------------
# The hoisted form against big integers, auto and ksw
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("polys", [1, 2, 3])
@pytest.mark.parametrize("dnum,level", [(3, 3), (1, 2), (2, 3), (2, 1)])
def test_hoisted_form_is_exact_outside_the_band(polys, dnum, level):
    params = small_toy()
    rng = random.Random(10 * polys + dnum + level)
    secret = ks.ternary_secret(params.n, rng)
    for k in (5, 25, 2 * params.n - 1, 1):
        key, _ = rotation_key(params, secret, k, dnum, rng, polys=polys)
        x = random_polys(params, level, polys, rng)
        result = rh.hrot_expected(params, key, x, level, k)
        assert result.in_band == 0
        assert result.outputs == rh.hrot_exact(params, key, x, level, k), f"k = {k}"
        assert result.outputs == auto_path(params, key, x, level, k), f"k = {k}"


def test_k1_is_ksw():
    params = small_toy()
    rng = random.Random(2)
    key = ks.make_key(params, ks.ternary_secret(params.n, rng), ks.ternary_secret(params.n, rng), 2, rng)
    for level in (3, 2, 1):
        x = random_polys(params, level, 2, rng)
        got = rh.hrot_expected(params, key, x, level, 1).outputs
        switched = ks.ksw_expected(params, key, x[1], level).outputs
        want = [[[(a + b) % q for a, b in zip(s, o)] for s, o, q in zip(x[0], switched[0], params.q)], switched[1]]
        assert got == want


def test_naive_coefficients_invert_the_transform():
    params = small_toy()
    rng = random.Random(4)
    q = params.q[1]
    values = [rng.randrange(q) for _ in range(params.n)]
    assert rh.naive_coefficients(ks.forward(params, values, q), q, params.psi[1]) == values


def test_digit_in_the_band_still_decrypts():
    """Two coefficients of the last polynomial one closest to D/2 (dnum 1, so D = Q_l): the estimate
    may take either branch, so hrot and auto may differ there, and the result still decrypts."""
    params = small_toy(q_count=3, p_count=2, seed=5)
    rng = random.Random(5)
    secret = ks.ternary_secret(params.n, rng)
    level, k = 3, 5
    key, decrypt_secret = rotation_key(params, secret, k, 1, rng, polys=2)
    primes = params.q[:level]
    modulus = rt.product(primes)
    delta = modulus // 16
    message = [rng.randrange(16) for _ in range(params.n)]
    values = [rng.randrange(modulus) for _ in range(params.n)]
    values[3], values[8] = (modulus - 1) // 2, (modulus + 1) // 2
    c1 = [[v % q for v in values] for q in primes]
    errors = [rng.randint(-4, 4) for _ in range(params.n)]
    c1_s = [ks.ring_product(params, limb, ks.signed_limb(secret, q), q) for limb, q in zip(c1, primes)]
    c0 = [[(delta * m + e - p) % q for m, e, p in zip(message, errors, limb)] for limb, q in zip(c1_s, primes)]
    result = rh.hrot_expected(params, key, [c0, c1], level, k)
    assert result.band_digits == 2
    got = ks.decrypt(params, result.outputs, [decrypt_secret], level)
    want = ra.substitute_signed([delta * m for m in message], k)
    noise = max(abs(rm.centered(a - b, modulus)) for a, b in zip(got, want))
    assert noise <= ks.noise_bound(params, level, key.alpha) + 4


# -----------------------------------------------------------------------------
# Toy RLWE: the result decrypts to m(X^k)
# -----------------------------------------------------------------------------

def check_rotation(params, secret, key, decrypt_secret, polys, level, k, rng, raised_alpha=None):
    modulus = rt.product(params.q[:level])
    n = params.n
    if polys == 1:
        x = random_polys(params, level, 1, rng)
        out = rh.hrot_expected(params, key, x, level, k).outputs
        rotated = [ra.substitute(limb, k, q) for limb, q in zip(x[0], params.q)]
        want = ks.decrypt(params, [[[0] * n for _ in rotated], rotated], [ra.substitute_signed(secret, k)], level)
        bound = ks.noise_bound(params, level, key.alpha)
    else:
        message = [rng.randrange(16) for _ in range(n)]
        scaled = [modulus // 16 * m for m in message]
        extra = [ks.signed_product(secret, secret)] if polys == 3 else []
        ciphertext, _ = ks.encrypt(params, secret, scaled, level, rng, polys=polys, extra_secrets=extra)
        out = rh.hrot_expected(params, key, ciphertext, level, k).outputs
        want = ra.substitute_signed(scaled, k)
        bound = ks.noise_bound(params, level, key.alpha) + 4
    got = ks.decrypt(params, out, [decrypt_secret], level)
    noise = max(abs(rm.centered(a - b, modulus)) for a, b in zip(got, want))
    assert noise <= bound, (k, polys, level, noise, bound)


@pytest.mark.parametrize("polys", [1, 2, 3])
def test_toy_rlwe_rotations(polys):
    params = small_toy(seed=11)
    rng = random.Random(polys)
    secret = ks.ternary_secret(params.n, rng)
    for k in (5, 25, 2 * params.n - 1, 1):
        key, decrypt_secret = rotation_key(params, secret, k, 3, rng, polys=polys)
        check_rotation(params, secret, key, decrypt_secret, polys, 3, k, rng)


@pytest.mark.parametrize("dnum", [1, 2, 4])
def test_toy_rlwe_every_level(dnum):
    """L = 4 with dnum 1, 2 and L, and L = 5 with dnum 2 (not dividing); levels L down to 1."""
    params = small_toy(q_count=5, p_count=3, seed=12)
    rng = random.Random(dnum)
    secret = ks.ternary_secret(params.n, rng)
    for key_level in ((4, 5) if dnum == 2 else (4,)):
        key, decrypt_secret = rotation_key(params, secret, 25, dnum, rng, key_level=key_level)
        for level in range(key_level, 0, -1):
            check_rotation(params, secret, key, decrypt_secret, 2, level, 25, rng)


# -----------------------------------------------------------------------------
# The commands in the engine model
# -----------------------------------------------------------------------------

def hoist_bench(cfg_sel=2, word_bits=64, q_count=3, p_count=1, seed=3):
    bench = Bench(cfg_sel)
    params = rt.ParamSet.random(10, q_count, p_count, bits=60 if word_bits == 64 else 31, word_bits=word_bits,
                                seed=seed)
    assert bench.basis(0, params) == (rm.OK, 0)
    return bench, params


def hoist_line(raised, src, key, row, scratch_row, dnum=None, addr=None, scratch=9):
    dnum = key.dnum if dnum is None else dnum
    addr = key.record_addr if addr is None else addr
    return f"hoist h{raised} h{src} key=0x{addr:x} dnum={dnum} row={row} scratch=h{scratch}@{scratch_row}"


def hrot_line(dst, src, raised, key, k, row, scratch_row, g=1, w=1, addr=None, scratch=9):
    addr = key.record_addr if addr is None else addr
    return (f"hrot h{dst} h{src} h{raised} key=0x{addr:x} k={k} g={g} w={w} row={row} "
            f"scratch=h{scratch}@{scratch_row}")


@pytest.mark.parametrize("cfg_sel,word_bits", [(2, 64), (3, 32)])
@pytest.mark.parametrize("eval_domain", [False, True])
def test_model_hrot_against_auto_and_ksw(cfg_sel, word_bits, eval_domain):
    """hoist and hrot k = 5 against the hoisted form and the model's auto command; hrot k = 1 against ksw."""
    bench, params = hoist_bench(cfg_sel, word_bits)
    rng = random.Random(cfg_sel)
    secret = ks.ternary_secret(params.n, rng)
    key = put_key(bench, place(ks.make_key(params, ra.substitute_signed(secret, 5), secret, 2, rng)))
    plain = put_key(bench, place(ks.make_key(params, secret, ks.ternary_secret(params.n, rng), 2, rng),
                                 KEY_BASE + 0x80_0000))
    level, n = 2, params.n
    polys = random_polys(params, level, 2, rng)
    image = polys
    if eval_domain:
        image = [[ks.forward(params, limb, q) for limb, q in zip(poly, params.q)] for poly in polys]
    bench.put(IMAGE, image)
    domain = "eval" if eval_domain else "coef"
    rows = bench.cfg.rows_per_limb(10)
    # s at limbs 0-3, r (dnum 2) at 4-9, dst at 10-13, scratch from 14; auto and ksw over r's rows
    results = bench.run(f"load h1 0x{IMAGE:x} set=0 level={level} polys=2 {domain} row=0",
                        hoist_line(5, 1, key, 4 * rows, 10 * rows),
                        hrot_line(2, 1, 5, key, 5, 10 * rows, 14 * rows), f"store h2 0x{OUT:x}",
                        hrot_line(3, 1, 5, plain, 1, 10 * rows, 14 * rows), f"store h3 0x{OUT + 0x10_0000:x}",
                        f"auto h4 h1 key=0x{key.record_addr:x} dnum=2 k=5 g=1 w=1 row={4 * rows} "
                        f"scratch=h9@{8 * rows}", f"store h4 0x{OUT + 0x20_0000:x}",
                        f"ksw h6 h1 key=0x{plain.record_addr:x} dnum=2 g=1 w=1 row={4 * rows} "
                        f"scratch=h9@{8 * rows}", f"store h6 0x{OUT + 0x30_0000:x}")
    assert results == [(rm.OK, 0)] * 10
    hoisted = bench.get(OUT, 2, level, n)
    want = rh.hrot_expected(params, key, polys, level, 5).outputs
    if eval_domain:
        want = [[ks.forward(params, limb, q) for limb, q in zip(poly, params.q)] for poly in want]
    assert hoisted == want
    assert hoisted == bench.get(OUT + 0x20_0000, 2, level, n)
    assert bench.get(OUT + 0x10_0000, 2, level, n) == bench.get(OUT + 0x30_0000, 2, level, n)
    raised = bench.model.handles[5]
    assert raised.raised and raised.polys == 1 and raised.alpha == 2 and raised.dnum == 2


def checks_setup(cfg_sel=3):
    """W32 layout, 64 limbs at N = 2^10: a set of 4 Q primes and 1 P prime, and keys of several shapes."""
    bench, params = hoist_bench(cfg_sel, 32, q_count=4, p_count=1)
    rng = random.Random(7)
    zero = [0] * params.n
    key = put_key(bench, place(ks.make_key(params, zero, zero, 3, rng, key_level=3)))
    keys = {
        "key": key,
        "same": put_key(bench, place(ks.make_key(params, zero, zero, 3, rng, key_level=3), KEY_BASE + 0x40_0000)),
        "alpha2": put_key(bench, place(ks.make_key(params, zero, zero, 2, rng, key_level=3), KEY_BASE + 0x80_0000)),
        "low": put_key(bench, place(ks.make_key(params, zero, zero, 1, rng, key_level=1), KEY_BASE + 0xC0_0000)),
        "l4": put_key(bench, place(ks.make_key(params, zero, zero, 2, rng, key_level=4), KEY_BASE + 0x100_0000)),
        "l3a2": put_key(bench, place(ks.make_key(params, zero, zero, 2, rng, key_level=3), KEY_BASE + 0x140_0000)),
    }
    bad = KEY_BASE + 0x180_0000
    bench.model.key.write(bad, ks.record_bytes(key.stream_addr, key.seed, 2, 1, 3, key.table_addr))
    bench.put(IMAGE, [[[1] * params.n for _ in range(4)] for _ in range(2)])
    return bench, params, keys, bad


def expect(bench, cases):
    for line, wanted in cases:
        wanted = (rm.OK, 0) if wanted == "OK" else (rm.POISONED, 0) if wanted == "POISONED" else (rm.INVALID, wanted)
        assert bench.run(line) == wanted, line


def test_model_hoist_checks():
    bench, params, keys, bad = checks_setup()
    key = keys["key"]
    rows = bench.cfg.rows_per_limb(10)
    load = f"load h1 0x{IMAGE:x} set=0 level=2 polys=2 eval row=0"
    # r at limb 4: dnum 3, l = 2, k = 1 gives 9 limbs; scratch at limb 13
    ok = hoist_line(5, 1, key, 4 * rows, 13 * rows)
    top = bench.cfg.max_limbs(10)
    expect(bench, [
        (hoist_line(5, 1, key, 4 * rows, 13 * rows), rm.INV_HANDLE),
        (f"load h1 0x{IMAGE:x} set=0 level=2 polys=1 p row=0", "OK"),
        (ok, rm.INV_SHAPE),
        (load, "OK"),
        (hoist_line(5, 1, key, 4 * rows, 13 * rows, addr=key.record_addr + 8), rm.INV_ALIGN),
        (hoist_line(5, 1, key, (top - 8) * rows, 13 * rows), rm.INV_REGION),
        (hoist_line(5, 1, key, 4 * rows, (top - 1) * rows), rm.INV_REGION),
        (hoist_line(5, 1, key, 4 * rows, 13 * rows, dnum=200), rm.INV_REGION),
        (hoist_line(5, 1, key, 3 * rows, 13 * rows), rm.INV_OVERLAP),
        (hoist_line(5, 1, key, 4 * rows, 12 * rows), rm.INV_OVERLAP),
        (hoist_line(5, 1, key, 4 * rows, 3 * rows), rm.INV_OVERLAP),
        (hoist_line(5, 1, key, 4 * rows, 13 * rows, scratch=1), rm.INV_OVERLAP),
        (hoist_line(5, 1, key, 4 * rows, 13 * rows, scratch=5), rm.INV_OVERLAP),
        (hoist_line(5, 1, key, 4 * rows, 13 * rows, dnum=2), rm.INV_DNUM),
        (hoist_line(5, 1, key, 4 * rows, 13 * rows, addr=bad, dnum=2), rm.INV_DNUM),
        (hoist_line(5, 1, keys["low"], 4 * rows, 13 * rows), rm.INV_LEVEL),
        (ok, "OK"),
        # a coefficient-domain input needs no scratch, so its scratch fields are ignored
        (f"load h1 0x{IMAGE:x} set=0 level=2 polys=2 coef row=0", "OK"),
        (hoist_line(5, 1, key, 4 * rows, 5 * rows, scratch=1), "OK"),
        (hoist_line(5, 5, key, 4 * rows, 13 * rows), rm.INV_SHAPE),
    ])
    assert bench.model.handles[5].raised and bench.model.handles[5].polys == 2


def test_model_hoist_region_n16():
    """dnum (l + k) limbs at N = 2^16 pass 65,536 rows: a 16-bit sum would wrap to the base (H4)."""
    bench = Bench(0)
    params = rt.ParamSet.random(16, 16, 1, bits=[30] * 16 + [60], seed=4)
    assert bench.basis(0, params) == (rm.OK, 0)
    key_addr = KEY_BASE
    bench.model.key.write(key_addr, ks.record_bytes(KEY_BASE + 0x1000, bytes(32), 16, 1, 16, KEY_BASE + 0x10_0000))
    # l = 7, k = 1, dnum 16: 128 limbs of 512 rows, exactly 65,536 rows from row 512
    expect(bench, [
        (f"load h1 0x{IMAGE:x} set=0 level=7 polys=1 eval row=0", "OK"),
        (f"hoist h5 h1 key=0x{key_addr:x} dnum=16 row=512 scratch=h9@4096", rm.INV_REGION),
        (f"hoist h5 h1 key=0x{key_addr:x} dnum=1 row=4096 scratch=h9@0", rm.INV_OVERLAP),
    ])
    assert (512 + 16 * 8 * bench.cfg.rows_per_limb(16)) % (1 << 16) == 512


def test_model_hrot_checks():
    bench, params, keys, bad = checks_setup()
    key = keys["key"]
    rows = bench.cfg.rows_per_limb(10)
    # s at limbs 0-3, r at 4-12, dst at 13-16, scratch (14 limbs at g = w = 1, c = 2) at 17-30
    setup = [(f"load h1 0x{IMAGE:x} set=0 level=2 polys=2 eval row=0", "OK"),
             (hoist_line(5, 1, key, 4 * rows, 13 * rows), "OK")]
    expect(bench, setup)
    assert rh.hrot_scratch_limbs(2, 1, 1, 1, 2, True) == 14

    top = bench.cfg.max_limbs(10)

    def line(dst=2, src=1, raised=5, use=key, k=5, row=13, scratch_row=17, g=1, w=1, addr=None, scratch=9):
        return hrot_line(dst, src, raised, use, k, row * rows, scratch_row * rows, g, w, addr, scratch)

    cases = [
        (line(src=20), rm.INV_HANDLE),
        (line(src=5), rm.INV_SHAPE),
        (line(k=4), rm.INV_AUTO_K),
        (line(k=2 * params.n + 1), rm.INV_AUTO_K),
        (line(raised=21), rm.INV_SHAPE),
        (line(raised=1), rm.INV_SHAPE),
        (line(g=0), rm.INV_WINDOW),
        (line(g=5), rm.INV_WINDOW),
        (line(w=0), rm.INV_WINDOW),
        (line(addr=key.record_addr + 8), rm.INV_ALIGN),
        (line(row=top - 2), rm.INV_REGION),
        (line(scratch_row=top - 13), rm.INV_REGION),
        (line(row=2), rm.INV_OVERLAP),
        (line(row=16), rm.INV_OVERLAP),
        (line(scratch_row=3), rm.INV_OVERLAP),
        (line(scratch=1), rm.INV_OVERLAP),
        (line(scratch=2), rm.INV_OVERLAP),
        (line(scratch=5), rm.INV_OVERLAP),
        (line(use=keys["alpha2"]), rm.INV_DNUM),
        (line(addr=bad), rm.INV_DNUM),
        (line(g=2, w=1), rm.INV_WINDOW),
        (line(g=2, w=2, scratch_row=15), rm.INV_OVERLAP),
    ]
    # every part of r: digit 0, digit 1 (last used), its P limb, the unused third digit
    for part in (4, 7, 9, 10, 12):
        cases += [(line(row=part), rm.INV_OVERLAP), (line(scratch_row=part), rm.INV_OVERLAP)]
    cases += [
        (line(), "OK"),
        (line(use=keys["same"]), "OK"),
        (line(g=2, w=2, scratch_row=17), "OK"),
    ]
    expect(bench, cases)

    # r of another level, of another set, and a key below the level
    other = rt.ParamSet.random(10, 4, 1, bits=60, seed=9)
    assert bench.basis(1, other) == (rm.OK, 0)
    expect(bench, [
        (f"load h7 0x{IMAGE:x} set=0 level=1 polys=1 eval row={(top - 2) * rows}", "OK"),
        (hrot_line(2, 7, 5, key, 5, 13 * rows, 17 * rows), rm.INV_LEVEL),
        (f"load h7 0x{IMAGE:x} set=1 level=2 polys=2 eval row=0", "OK"),
        (hrot_line(2, 7, 5, key, 5, 13 * rows, 17 * rows), rm.INV_SHAPE),
        (f"load h1 0x{IMAGE:x} set=0 level=4 polys=1 eval row=0", "OK"),
        (hoist_line(5, 1, keys["l4"], 4 * rows, 14 * rows), "OK"),
        (hrot_line(2, 1, 5, keys["l3a2"], 5, 14 * rows, 22 * rows), rm.INV_LEVEL),
        (hrot_line(2, 1, 5, keys["l4"], 5, 14 * rows, 22 * rows), "OK"),
    ])


def test_model_raised_handle_only_for_hrot():
    """r named by any other command: INVALID (SHAPE); creating commands replace it (H6)."""
    bench, params, keys, bad = checks_setup()
    key = keys["key"]
    rows = bench.cfg.rows_per_limb(10)
    expect(bench, [
        (f"load h1 0x{IMAGE:x} set=0 level=2 polys=2 eval row=0", "OK"),
        (hoist_line(5, 1, key, 4 * rows, 13 * rows), "OK"),
        (f"intt h7 h5 row={13 * rows}", rm.INV_SHAPE),
        (f"add h7 h1 h5 row={13 * rows}", rm.INV_SHAPE),
        (f"add h7 h5 h1 row={13 * rows}", rm.INV_SHAPE),
        (f"mul h7 h1 h1 row={13 * rows}", "OK"),
        (f"store h5 0x{OUT:x}", rm.INV_SHAPE),
        (f"ksw h2 h5 key=0x{key.record_addr:x} dnum=3 g=1 w=1 row={13 * rows} scratch=h9@{17 * rows}",
         rm.INV_SHAPE),
        (f"auto h2 h5 key=0x{key.record_addr:x} dnum=3 k=5 g=1 w=1 row={13 * rows} scratch=h9@{17 * rows}",
         rm.INV_SHAPE),
        (f"modup h2 h5 row={13 * rows} tbl=0x0 scratch=h9@{17 * rows}", rm.INV_SHAPE),
        (hoist_line(6, 5, key, 13 * rows, 22 * rows), rm.INV_SHAPE),
        (hrot_line(2, 1, 5, key, 5, 13 * rows, 17 * rows), "OK"),
    ])
    # a destination that is kept or read: INVALID (SHAPE), and as the destination of a failed command r
    # is poisoned
    for line in ("ntt h5", "intt h5", "add h5 h7 h7", "intt h5 h1"):
        expect(bench, [(hoist_line(5, 1, key, 4 * rows, 13 * rows), "OK"), (line, rm.INV_SHAPE),
                       (hrot_line(2, 1, 5, key, 5, 13 * rows, 17 * rows), "POISONED")])
    expect(bench, [(hoist_line(5, 1, key, 4 * rows, 13 * rows), "OK"), ("mac h5 h7 h7", rm.INV_SHAPE),
                   (hrot_line(2, 1, 5, key, 5, 13 * rows, 17 * rows), "POISONED")])
    expect(bench, [(hoist_line(5, 1, key, 4 * rows, 13 * rows), "OK"),
                   (hrot_line(5, 1, 5, key, 5, 13 * rows, 17 * rows), rm.INV_OVERLAP),
                   (hrot_line(2, 1, 5, key, 5, 13 * rows, 17 * rows), "POISONED")])

    # every creating command at r's number replaces it: load, ntt with create, hoist again, scratch of ksw
    for creator in (f"load h5 0x{IMAGE:x} set=0 level=2 polys=1 eval row={4 * rows}",
                    f"intt h5 h7 row={4 * rows}",
                    f"ksw h2 h1 key=0x{key.record_addr:x} dnum=3 g=1 w=1 row={13 * rows} scratch=h5@{17 * rows}"):
        expect(bench, [(hoist_line(5, 1, key, 4 * rows, 13 * rows), "OK"), (creator, "OK")])
        handle = bench.model.handles[5]
        assert handle is None or not handle.raised
        expect(bench, [(hrot_line(2, 1, 5, key, 5, 13 * rows, 17 * rows), rm.INV_SHAPE)])
    expect(bench, [(hoist_line(5, 1, key, 4 * rows, 13 * rows), "OK"),
                   (hoist_line(5, 1, keys["alpha2"], 4 * rows, 13 * rows), "OK"),
                   (hrot_line(2, 1, 5, key, 5, 13 * rows, 17 * rows), rm.INV_DNUM),
                   (hrot_line(2, 1, 5, keys["l3a2"], 5, 13 * rows, 17 * rows), "OK")])


def test_model_errors_and_poison():
    bench, params, keys, bad = checks_setup()
    key = keys["key"]
    rows = bench.cfg.rows_per_limb(10)
    load = f"load h1 0x{IMAGE:x} set=0 level=2 polys=2 eval row=0"
    hoist = hoist_line(5, 1, key, 4 * rows, 13 * rows)
    hrot = hrot_line(2, 1, 5, key, 5, 13 * rows, 17 * rows)
    store = f"store h2 0x{OUT:x}"
    assert bench.run(load, hoist, hrot, store) == [(rm.OK, 0)] * 4

    # a failed hoist poisons r, whatever read failed
    for start in (key.record_addr, key.table_addr + ks.LEVEL_ENTRY_BYTES):
        bench.model.key.read_errors.append((start, start + 64))
        assert bench.run(hoist, hrot, hrot, store) == [(rm.MEM_ERROR, 0)] + [(rm.POISONED, 0)] * 3
        bench.model.key.read_errors.clear()
    assert bench.run(hoist, hrot) == [(rm.OK, 0)] * 2

    # a key-stream error in one hrot poisons its destination only
    other = hrot_line(3, 1, 5, keys["same"], 25, 31 * rows, 35 * rows, scratch=10)
    addr = keys["same"].stream_limb_addr(1, 3) + 64
    bench.model.key.read_errors.append((addr, addr + 64))
    results = bench.run(hrot, other, hrot, store, f"store h3 0x{OUT + 0x10_0000:x}")
    assert results == [(rm.OK, 0), (rm.MEM_ERROR, 0), (rm.OK, 0), (rm.OK, 0), (rm.POISONED, 0)]
    assert not bench.model.handles[5].poison[0]
    assert bench.model.handles[10] is None
    bench.model.key.read_errors.clear()

    # a poisoned polynomial of s: hoist and hrot POISONED, r and dst poisoned
    bench.model.ct.read_errors.append((IMAGE, IMAGE + 64))
    assert bench.run(load, hoist, hrot, store) == [(rm.MEM_ERROR, 0)] + [(rm.POISONED, 0)] * 3
    bench.model.ct.read_errors.clear()
    assert bench.run(load, hoist) == [(rm.OK, 0)] * 2
    bench.model.ct.read_errors.append((IMAGE, IMAGE + 64))
    assert bench.run(load, hrot) == [(rm.MEM_ERROR, 0), (rm.POISONED, 0)]
    bench.model.ct.read_errors.clear()


# -----------------------------------------------------------------------------
# The top-level cases, run on the model alone
# -----------------------------------------------------------------------------
# The cases of test_hoist.py cannot run on the design before hoist and hrot are built; here they
# run against the model, which checks their regions, statuses and decryption.

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "tests"))
import rp_ksw_cases as kc  # noqa: E402
import test_hoist as th  # noqa: E402


def run_case(cfg_sel, case, *args):
    env = kc.ModelEnv(cfg_sel)
    return asyncio.run(case(env, *args)), env


@pytest.mark.parametrize("cfg_sel", [2, 3])
@pytest.mark.parametrize("polys,eval_domain", [(1, False), (2, True), (3, False), (3, True)])
def test_case_rotations(cfg_sel, polys, eval_domain):
    run_case(cfg_sel, th.case_rotations, polys, eval_domain)


@pytest.mark.parametrize("cfg_sel", [2, 3])
@pytest.mark.parametrize("dnum", [1, None, 2])
def test_case_every_level(cfg_sel, dnum):
    _, env = run_case(cfg_sel, th.case_every_level, dnum)
    assert all(r["status"] == rm.OK for r in env.model.records)


@pytest.mark.parametrize("case", [th.case_digits_above_group, th.case_in_flight])
def test_case_w32_layout(case):
    _, env = run_case(3, case)
    assert all(r["status"] == rm.OK for r in env.model.records)


def test_case_in_flight_rows():
    _, env = run_case(3, th.case_in_flight, 37, None, "rows")
    assert all(r["status"] == rm.OK for r in env.model.records)
    assert env.model.handles[th.RAISED].raised


@pytest.mark.parametrize("cfg_sel", [2, 3])
@pytest.mark.parametrize("case", [th.case_groups, th.case_n_change])
def test_case_both_layouts(cfg_sel, case):
    _, env = run_case(cfg_sel, case)
    assert all(r["status"] == rm.OK for r in env.model.records)


@pytest.mark.parametrize("cfg_sel", [0, 1])
def test_case_region_full(cfg_sel):
    text, _ = run_case(cfg_sel, th.case_region_full)
    assert "POISONED" in text


def test_case_key_error():
    text, _ = run_case(3, th.case_in_flight, 29, 1)
    assert "hrot 1: MEM_ERROR" in text


@pytest.mark.parametrize("cfg_sel", [2, 3])
@pytest.mark.parametrize("case", [th.case_checks, th.case_check_shapes, th.case_region, th.case_failed_hoist])
def test_case_layout(cfg_sel, case):
    run_case(cfg_sel, case)


def test_case_shapes_fit():
    """Which layout build holds each case, as tests_hoist.mk runs them."""
    w64, w32 = rm.CONFIGS[2], rm.CONFIGS[3]
    assert not th.HoistPlan.fits(w64, 10, 3, 1, 2, 3, 3, 3, True)
    assert th.HoistPlan.fits(w32, 10, 3, 1, 2, 3, 3, 3, True)
    assert not th.HoistPlan.fits(w64, 10, 1, 1, 2, 1, 1, 1, True, rotations=4)
    assert th.HoistPlan.fits(w32, 10, 1, 1, 2, 1, 1, 1, True, rotations=4)
    assert th.HoistPlan.fits(w32, 10, 5, 1, 1, 5, 1, 1, True)
    full = rm.CONFIGS[0]
    # the target shape: four destinations and scratch regions would need 260 limbs of 256
    assert th.HoistPlan(full, 12, 6, 2, 2, 3, 3, 6, True, rotations=4, shared_scratch=True).end <= full.rows
    assert not th.HoistPlan.fits(full, 12, 6, 2, 2, 3, 3, 6, True, rotations=4)


# -----------------------------------------------------------------------------
# The hoisted units of the random error streams, on the model alone
# -----------------------------------------------------------------------------

class StreamModelEnv(kc.ModelEnv):
    """What the error-stream generator asks of its environment, on the model alone."""

    def __init__(self, cfg_sel, seed):
        import test_errors as te
        super().__init__(cfg_sel, seed)
        self.model = te.TrackingModel(cfg_sel)
        self.model.keyswitch_built = True
        self.ct_mem, self.key_mem = self.model.ct, self.model.key
        for name, value in (("CMD_BASE_LO", 0x1_0000), ("CMD_SIZE", 8), ("CPL_BASE_LO", 0x2_0000)):
            self.model.write_reg(rm.REG[name], value)
        self.model.write_reg(rm.REG["CTRL"], rm.CTRL_ENABLE)

    def random_image(self, params, level, polys=1, p_flag=False):
        primes = params.q[:level] + (params.p if p_flag else [])
        return [[[self.rng.randrange(q) for _ in range(params.n)] for q in primes] for _ in range(polys)]


@pytest.mark.parametrize("cfg_sel,seed", [(2, 8), (3, 9)])
def test_error_stream_hoisted_units(cfg_sel, seed):
    """The hoisted units of the error streams run on the model without an undefined case, and draw
    rotations that succeed, fail on a read error and fail their checks."""
    import test_errors as te
    from test_top import small_log_n
    env = StreamModelEnv(cfg_sel, seed)
    sizes = small_log_n(env.cfg)[:2] if env.cfg.rows < 4096 else small_log_n(env.cfg)
    env.params = [rt.ParamSet.random(log_n, 3, 1, t=te.DATA_T, word_bits=env.cfg.word_bits, seed=seed + log_n)
                  for log_n in sizes]
    lines = []
    for number, params in enumerate(env.params):
        addr = 0x0200_0000 + number * 0x10000
        env.poke("key", addr, params.to_bytes())
        lines.append(f"basis {number} tbl=0x{addr:x}")
    asyncio.run(env.submit(lines))
    generator = te.ErrorStream(env, seed, sizes, keyed=True, hoisted=True)
    for what in ["ok"] * 6 + ["hoist error", "hrot error", "invalid"] * 4:
        for action in generator.hoisted_unit(what):
            _, line, arms = action
            for port, _, start, length in arms:
                env.read_error(port, start, length)
            asyncio.run(env.submit([line]))
            env.clear_errors()
    counts = {}
    for record in env.model.records:
        if record["opcode"] in (0x12, 0x13):
            name = ("hoist", "hrot")[record["opcode"] - 0x12] + " " + rm.STATUS_NAMES[record["status"]]
            counts[name] = counts.get(name, 0) + 1
    assert counts.get("hoist OK", 0) >= 6 and counts.get("hrot OK", 0) >= 8, counts
    assert counts.get("hoist MEM_ERROR", 0) >= 2 and counts.get("hrot MEM_ERROR", 0) >= 2, counts
    assert counts.get("hrot INVALID", 0) + counts.get("hrot POISONED", 0) >= 2, counts
