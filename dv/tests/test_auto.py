# =============================================================================
# test_auto.py : automorphisms at the top level against the model
# =============================================================================

import os
import random

import cocotb
from cocotb.triggers import ClockCycles

import rp_auto_model as ra
import rp_ksw
import rp_model as rm
from rp_env import RING_BASE, SLVERR, Env, TestFailure
from test_top import LONG, Rows, basis, first_cycle_write, load_image, store_line

KEY_BASE   = 0x0100_0000
KEY_ALIGN  = 0x10000
# the full-size builds simulate at under a hundred cycles per second
HUGE       = dict(timeout_time=100, timeout_unit="sec")


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

async def setup(dut, seed=1, **memory):
    env = Env(dut, seed)
    await env.start()
    for port in (env.ct, env.key):
        for key, value in memory.items():
            setattr(port, key, value)
    await env.setup_ring(8)
    # the model follows the specification of auto, not the UNSUPPORTED of the present build
    env.model.keyswitch_built = True
    env.key_next = KEY_BASE
    return env


def auto_scratch(level, p_count, polys, group, window):
    """Scratch limbs of auto: those of ksw and the permuted copy of src_a."""
    width = level + p_count
    return level + group * width + 2 * width + 2 * window + 2 * p_count + polys * level


def footprint(level, p_count, polys, group, window):
    return polys * level + 2 * level + auto_scratch(level, p_count, polys, group, window)


# (level, P primes, polynomials, g, w), largest first
SHAPES = [(2, 1, 2, 2, 2), (2, 1, 1, 2, 2), (1, 1, 2, 1, 1), (1, 1, 1, 1, 1)]


def shape_for(cfg, log_n):
    """The largest shape whose source, destination and scratch fit, or None."""
    for shape in SHAPES:
        if footprint(*shape) <= cfg.max_limbs(log_n):
            return shape
    return None


def exponents(log_n, rng):
    """k = 1, 3, 5, several powers of 5, 2N - 1 and a random odd k."""
    two_n = 2 << log_n
    powers = [pow(5, r, two_n) for r in (2, 3, log_n - 2, log_n)]
    return [1, 3, 5] + powers + [two_n - 1, 2 * rng.randrange(two_n // 2) + 1]


def key_space(env, size):
    addr = env.key_next
    env.key_next += -(-size // KEY_ALIGN) * KEY_ALIGN
    return addr


def put_key(env, params, source, target, dnum):
    """Record, streamed half and digit table of a key on the key port; the record address."""
    key = rp_ksw.make_key(params, source, target, dnum, env.rng)
    sizes = key.sizes()
    key.place(key_space(env, sizes["record"]), key_space(env, sizes["stream"]), key_space(env, sizes["table"]))
    key.write(lambda addr, data: env.poke("key", addr, data))
    return key.record_addr, key


def auto_line(dst, src, row, scratch, scratch_row, key_addr, dnum, group, window, k):
    return (f"auto h{dst} h{src} row={row} key=0x{key_addr:x} dnum={dnum} g={group} w={window} k={k} "
            f"scratch=h{scratch}@{scratch_row}")


class AutoCase:
    """One parameter set, a source handle and the rows of dst and scratch."""

    def __init__(self, env, number, log_n, shape, eval_domain=True, seed=None, bits=None):
        self.env = env
        self.number = number
        self.level, self.p_count, self.polys, self.group, self.window = shape
        self.eval = eval_domain
        self.params = env.make_params(log_n, self.level, self.p_count, seed=seed, bits=bits)
        self.log_n = log_n
        self.secret = rp_ksw.ternary_secret(self.params.n, env.rng)
        self.dnum = self.level

    def scratch_size(self):
        return auto_scratch(self.level, self.p_count, self.polys, self.group, self.window)

    async def prepare(self, rows, src=1):
        self.src = src
        self.src_row = rows.take(self.polys * self.level, self.log_n)
        self.dst_row = rows.take(2 * self.level, self.log_n)
        self.scratch_row = rows.take(self.scratch_size(), self.log_n)
        return [await basis(self.env, self.number, self.params), await self.load()]

    async def load(self, image=None):
        line, self.image, _ = await load_image(self.env, self.src, self.number, self.params, self.level,
                                               self.src_row, self.polys, self.eval, image=image)
        return line

    def line(self, dst, k, scratch=9, key_addr=None):
        if key_addr is None:
            source = ra.substitute_signed(self.secret, k)
            key_addr, _ = put_key(self.env, self.params, source, self.secret, self.dnum)
        return auto_line(dst, self.src, self.dst_row, scratch, self.scratch_row, key_addr, self.dnum,
                         self.group, self.window, k)


def traffic(env):
    """Beats on both ports, except those of descriptors and completion records (ID 1 on ct)."""
    if env.ct.beat_log is None:
        env.ct.beat_log = []
    data = sum(1 for _, ident, _ in env.ct.beat_log if ident != 1)
    return data, env.key.read_beats, env.key.write_beats


# -----------------------------------------------------------------------------
# Exponents at every ring dimension that fits
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_auto_exponents(dut):
    env = await setup(dut)
    cfg = env.cfg
    rng = random.Random(11)
    skipped = []
    # RP_AUTO_LOG_N limits the run to some ring dimensions, e.g. "10" or "11,12"
    chosen = os.environ.get("RP_AUTO_LOG_N", "")
    sizes = [int(n) for n in chosen.split(",")] if chosen else range(10, cfg.log_n_max + 1)
    for log_n in sizes:
        shape = shape_for(cfg, log_n)
        if shape is None:
            skipped.append(log_n)
            continue
        case = AutoCase(env, log_n - 10, log_n, shape)
        rows = Rows(cfg)
        await env.run(await case.prepare(rows))
        lines = []
        for k in exponents(log_n, rng):
            lines += [case.line(3, k), store_line(env, 3)]
        env.log.info("N = 2^%d, shape %s, k = %s", log_n, shape,
                     [int(line.split("k=")[1].split()[0]) for line in lines[::2]])
        await env.run(lines, max_cycles=2_000_000)
    if skipped:
        env.log.info("no shape fits %s at N = %s", cfg.name, ", ".join(f"2^{n}" for n in skipped))
    if len(skipped) == len(sizes):
        raise TestFailure("no ring dimension ran")


# -----------------------------------------------------------------------------
# Ring dimension changing between adjacent commands
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_auto_n_changes(dut):
    env = await setup(dut)
    cfg = env.cfg
    small = AutoCase(env, 0, 10, SHAPES[-1])
    large = AutoCase(env, 1, 11, SHAPES[-1])
    small.src, large.src = 2, 1

    # W64 layout cannot hold both cases apart, so the small source and scratch lie in the large
    # scratch, and the small source is loaded again before every pair
    rows = Rows(cfg)
    large.src_row = rows.take(large.polys * large.level, 11)
    large.dst_row = rows.take(2 * large.level, 11)
    small.dst_row = rows.take(2 * small.level, 10)
    large.scratch_row = rows.take(large.scratch_size(), 11)
    end = rows.next
    rows = Rows(cfg, large.scratch_row)
    small.src_row = rows.take(small.polys * small.level, 10)
    small.scratch_row = rows.take(small.scratch_size(), 10)
    if max(end, rows.next) > cfg.rows or rows.next < small.scratch_row:
        raise TestFailure("the two cases do not fit the scratchpad")

    await env.run([await basis(env, 0, small.params), await basis(env, 1, large.params), await large.load()])
    for k in (3, 5, 25, 7):
        await env.run([await small.load(), small.line(3, k, scratch=9), large.line(4, k, scratch=10),
                       store_line(env, 3), store_line(env, 4)], max_cycles=2_000_000)


# -----------------------------------------------------------------------------
# Decryption in the toy RLWE gives m(X^k)
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_auto_decrypts(dut):
    """auto with the key from s(X^k) to s, then decryption under s.

    The result must decrypt to m(X^k) within 4 (the bound of the encryption error, which X -> X^k
    only permutes with signs) plus the key-switching bound of rp_ksw.noise_bound.
    """
    env = await setup(dut)
    cfg = env.cfg
    log_n = 10
    shape = (2, 1, 2, 2, 2) if footprint(2, 1, 2, 2, 2) <= cfg.max_limbs(log_n) else (1, 1, 2, 1, 1)
    # narrow Q primes under a wide P prime, so the key-switching noise stays far below Q
    wide = (30, 60) if cfg.word_bits == 64 else (24, 31)
    bits = [wide[0]] * shape[0] + [wide[1]] * shape[1]
    case = AutoCase(env, 0, log_n, shape, eval_domain=False, seed=7, bits=bits)
    params = case.params
    rows = Rows(cfg)
    case.src = 1
    case.src_row = rows.take(2 * case.level, log_n)
    case.dst_row = rows.take(2 * case.level, log_n)
    case.scratch_row = rows.take(auto_scratch(case.level, case.p_count, 2, case.group, case.window), log_n)
    await env.run([await basis(env, 0, params)])
    modulus = rm.Crt.of(params.q[:case.level]).modulus
    message = [env.rng.randrange(-modulus // 4, modulus // 4) for _ in range(params.n)]
    ciphertext, _ = rp_ksw.encrypt(params, case.secret, message, case.level, env.rng)
    bound = 4 + rp_ksw.noise_bound(params, case.level, 1)
    problems = []
    for k, eval_domain in ((5, False), (25, True), ((2 << log_n) - 1, False), (3, True)):
        line = await case.load(image=ciphertext)
        lines = [line] + (["ntt h1"] if eval_domain else []) + [case.line(3, k)]
        lines += (["intt h3"] if eval_domain else []) + [store_line(env, 3)]
        await env.run(lines, max_cycles=2_000_000)
        addr = int(lines[-1].split()[2], 16)
        result = env.get_image(addr, 2, case.level, params.n)
        decrypted = rp_ksw.decrypt(params, result, [case.secret], case.level)
        want = ra.substitute_signed(message, k)
        worst = max(abs(a - b) for a, b in zip(decrypted, want))
        env.log.info("k = %d, %s domain: largest error %d, bound %d", k, "evaluation" if eval_domain
                     else "coefficient", worst, bound)
        if worst > bound:
            problems.append(f"k = {k}: decryption differs from m(X^k) by {worst}, above {bound}")
    if problems:
        raise TestFailure("\n".join(problems))


# -----------------------------------------------------------------------------
# Coefficient-domain source
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_auto_coefficient_domain(dut):
    env = await setup(dut)
    cfg = env.cfg
    rows = Rows(cfg)
    shape = list(shape_for(cfg, 10))
    lines = []
    ran = 0
    for polys in (1, 2, 3):
        shape[2] = polys
        if footprint(*shape) > cfg.max_limbs(10):
            env.log.info("c = %d does not fit %s at N = 2^10", polys, cfg.name)
            continue
        ran += 1
        rows = Rows(cfg)
        case = AutoCase(env, 0, 10, tuple(shape), eval_domain=False, seed=3)
        lines = await case.prepare(rows)
        lines += [case.line(3, 3), store_line(env, 3), case.line(3, 2047), store_line(env, 3)]
        await env.run(lines, max_cycles=2_000_000)
    if ran == 0:
        raise TestFailure(f"no polynomial count fits {cfg.name} at N = 2^10")


# -----------------------------------------------------------------------------
# k even or not below 2N: INVALID (AUTO_K) with no traffic
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_auto_k_invalid(dut):
    env = await setup(dut)
    cfg = env.cfg
    rows = Rows(cfg)
    case = AutoCase(env, 0, 10, SHAPES[-1])
    await env.run(await case.prepare(rows))
    key_addr, _ = put_key(env, case.params, case.secret, case.secret, case.dnum)
    # a live destination, so the poison of the failed command shows in a store
    line, _, _ = await load_image(env, 3, 0, case.params, case.level, case.dst_row, 2)
    await env.run([line])
    problems = []
    for k in (0, 2, 4, 2046, 2048, 2049, 4095, 1 << 31):
        before = traffic(env)
        await env.run([case.line(3, k, key_addr=key_addr)])
        record = env.model.records[-1]
        if (record["status"], record["detail"]) != (rm.INVALID, rm.INV_AUTO_K):
            problems.append(f"k = {k}: the model expects {rm.record_text(record)}")
        if traffic(env) != before:
            problems.append(f"k = {k}: traffic {traffic(env)} after {before}")
    await env.run([store_line(env, 3)])
    if env.model.records[-1]["status"] != rm.POISONED:
        problems.append("the destination of a failed auto is not poisoned in the model")
    if problems:
        raise TestFailure("\n".join(problems))


# -----------------------------------------------------------------------------
# SLVERR in the key stream of an auto
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_auto_key_stream_error(dut):
    env = await setup(dut, read_latency=40)
    cfg = env.cfg
    rows = Rows(cfg)
    case = AutoCase(env, 0, 10, SHAPES[-1])
    lines = await case.prepare(rows)
    other, _, _ = await load_image(env, 5, 0, case.params, 1, rows.take(1, 10))
    await env.run(lines + [other])
    source = ra.substitute_signed(case.secret, 5)
    key_addr, key = put_key(env, case.params, source, case.secret, case.dnum)
    stream, size = key.stream_addr, key.sizes()["stream"]
    env.read_error("key", stream + (size // 2) // 64 * 64, 64)
    env.key.error_code = SLVERR
    await env.run([case.line(3, 5, key_addr=key_addr), "ntt h5", "intt h5",
                   store_line(env, 5), store_line(env, 3)], max_cycles=2_000_000)
    statuses = [rm.STATUS_NAMES[r["status"]] for r in env.model.records[-5:]]
    if statuses != ["MEM_ERROR", "OK", "OK", "OK", "POISONED"]:
        raise TestFailure(f"the model expects {statuses}")
    env.clear_errors()
    # the scratch handle is gone after the failure
    await env.run(["ntt h9"])
    if env.model.records[-1]["detail"] != rm.INV_HANDLE:
        raise TestFailure("the scratch handle of the failed auto is still resident in the model")


# -----------------------------------------------------------------------------
# Reset in the permutation step
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_auto_reset_mid_permutation(dut):
    """Reset while the automorphism unit permutes, a register write in the first cycle after reset,
    then an auto again to completion against the model."""
    env = await setup(dut)
    cfg = env.cfg
    case = AutoCase(env, 0, 10, shape_for(cfg, 10))
    await env.run(await case.prepare(Rows(cfg)))
    line = case.line(3, 5)
    await env.write("PERF_CTRL", 1)
    seq = env.produced
    await env.submit([line])
    waited = 0
    while await env.read64("PERF_AUTO_BUSY") == 0:
        await ClockCycles(dut.clk_i, 4)
        waited += 1
        if waited > 10_000:
            raise TestFailure("the automorphism unit did not start")
    busy = await env.read64("PERF_AUTO_BUSY")
    retired = [r for r in env.captured if r.get("seq") == seq]
    # one limb of N = 2^10 takes about 2 x rows cycles, so the whole step lasts far longer than this
    if retired or busy >= case.level * case.polys * cfg.rows_per_limb(10):
        raise TestFailure(f"the permutation step ended before the reset: PERF_AUTO_BUSY {busy}, "
                          f"retired {retired}")
    env.log.info("reset after %d busy cycles of the automorphism unit", busy)

    await first_cycle_write(env, rm.REG["CMD_BASE_LO"], RING_BASE)
    got = await env.read("CMD_BASE_LO")
    if got != RING_BASE:
        raise TestFailure(f"first-cycle write lost: CMD_BASE_LO 0x{got:x}")
    await env.setup_ring(8)
    await env.run(await case.prepare(Rows(cfg)))
    await env.run([case.line(3, 5), store_line(env, 3)], max_cycles=2_000_000)


# -----------------------------------------------------------------------------
# Full-size build at N = 2^16 (outside CI)
# -----------------------------------------------------------------------------

@cocotb.test(**HUGE)
async def test_auto_full_n16(dut):
    env = await setup(dut)
    cfg = env.cfg
    if cfg.log_n_max < 16:
        raise TestFailure(f"{cfg.name} holds no N = 2^16; the case runs on the full-size builds only")
    rows = Rows(cfg)
    case = AutoCase(env, 0, 16, shape_for(cfg, 16))
    await env.run(await case.prepare(rows))
    await env.run([case.line(3, 5), store_line(env, 3), case.line(3, (2 << 16) - 1), store_line(env, 3)],
                  max_cycles=200_000_000)
