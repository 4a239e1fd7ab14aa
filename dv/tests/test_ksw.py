# =============================================================================
# test_ksw.py : key switching at the top level
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

import rp_ksw_cases as kc
import rp_model as rm
from rp_env import RING_BASE, Env, TestFailure
from rp_scale import patch_status
from test_top import LONG, first_cycle_write

HUGE = dict(timeout_time=5000, timeout_unit="ms")


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

class KswEnv(Env):
    """The top-level environment with the model's ksw turned on."""

    timing = True

    def __init__(self, dut, seed=1):
        super().__init__(dut, seed)
        self.model.keyswitch_built = True

    def patch(self, seq, status):
        patch_status(self, seq, status)

    async def read64_at(self, offset):
        low = await self.read(offset)
        high = await self.read(offset + 4)
        return low | (high << 32)

    async def wait_key_beats(self, beats, max_cycles=50_000):
        """Wait until the key port has carried the given read beats; fail after max_cycles."""
        start = self.key.cycle
        while self.key.read_beats < beats:
            if self.key.cycle - start >= max_cycles:
                raise kc.CaseFailure(f"key port carried {self.key.read_beats} read beats after {max_cycles} "
                                     f"cycles, waiting for {beats}")
            await ClockCycles(self.dut.clk_i, 8)


async def setup(dut, seed=1, **memory):
    env = KswEnv(dut, seed)
    await env.start()
    for port in (env.ct, env.key):
        for key, value in memory.items():
            setattr(port, key, value)
    await env.setup_ring(8)
    return env


async def run(dut, case, *args, **memory):
    env = await setup(dut, **memory)
    text = await case(env, *args)
    env.log.info("%s", text)


# -----------------------------------------------------------------------------
# Against the model, and decrypted in the toy RLWE
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_ksw_c1_coef(dut):
    await run(dut, kc.case_switch, 1, False)


@cocotb.test(**LONG)
async def test_ksw_c2_coef(dut):
    await run(dut, kc.case_switch, 2, False)


@cocotb.test(**LONG)
async def test_ksw_c3_coef(dut):
    await run(dut, kc.case_switch, 3, False)


@cocotb.test(**LONG)
async def test_ksw_c1_eval(dut):
    await run(dut, kc.case_switch, 1, True)


@cocotb.test(**LONG)
async def test_ksw_c2_eval(dut):
    await run(dut, kc.case_switch, 2, True)


@cocotb.test(**LONG)
async def test_ksw_c3_eval(dut):
    await run(dut, kc.case_switch, 3, True)


@cocotb.test(**LONG)
async def test_ksw_unaligned_pointers(dut):
    await run(dut, kc.case_switch, 2, True, 1, True)


@cocotb.test(**LONG)
async def test_ksw_relinearization(dut):
    await run(dut, kc.case_relinearization)


@cocotb.test(**LONG)
async def test_ksw_two_secrets(dut):
    await run(dut, kc.case_two_secrets)


# -----------------------------------------------------------------------------
# Levels, digits, groups and windows
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_ksw_every_level_dnum1(dut):
    await run(dut, kc.case_every_level, 1)


@cocotb.test(**LONG)
async def test_ksw_every_level_dnum_l(dut):
    await run(dut, kc.case_every_level, 3)


@cocotb.test(**LONG)
async def test_ksw_every_level_dnum2(dut):
    await run(dut, kc.case_every_level, 2)


@cocotb.test(**LONG)
async def test_ksw_window_1(dut):
    await run(dut, kc.case_small_window, 1)


@cocotb.test(**LONG)
async def test_ksw_window_2(dut):
    await run(dut, kc.case_small_window, 2)


@cocotb.test(**LONG)
async def test_ksw_partial_groups(dut):
    await run(dut, kc.case_partial_groups)


@cocotb.test(**LONG)
async def test_ksw_checks(dut):
    await run(dut, kc.case_checks)


# -----------------------------------------------------------------------------
# Ordering, overlap and errors
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_ksw_scratch_sharing(dut):
    await run(dut, kc.case_scratch_sharing)


@cocotb.test(**LONG)
async def test_ksw_key_error(dut):
    await run(dut, kc.case_key_error, read_latency=40)


@cocotb.test(**LONG)
async def test_ksw_ecc_error(dut):
    await run(dut, kc.case_ecc_error)


# -----------------------------------------------------------------------------
# Reset in the middle of a key switch
# -----------------------------------------------------------------------------

async def wait_counter(env, name, max_cycles=50_000):
    """Poll a 64-bit performance counter until it moves; fail after max_cycles."""
    start = env.key.cycle
    while await env.read64(name) == 0:
        if env.key.cycle - start >= max_cycles:
            raise TestFailure(f"{name} still 0 after {max_cycles} cycles")
    return env.key.cycle - start


@cocotb.test(**LONG)
async def test_ksw_reset_mid_switch(dut):
    """Reset while the key stream and the key generator both run, a register write in the first
    cycle after reset, then the same ksw again to completion against the model and by decryption."""
    env = await setup(dut, read_latency=60)
    cfg = env.cfg
    level, key_level, dnum, group, window = kc.layout_shape(cfg)
    params = kc.toy_params(cfg, 10, key_level, seed=12)
    runner = kc.KswRunner(env, params, seed=12)
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, dnum)
    src, dst, scratch, _ = kc.plan(cfg, 10, level, len(params.p), 2, group, window)
    message = runner.message()
    ciphertext = runner.encrypt(s, message, level)
    await env.run([runner.basis(), runner.load(1, ciphertext, level, src)])

    await env.write("PERF_CTRL", 1)
    beats = env.key.read_beats
    seq = env.produced
    await env.submit([runner.ksw(2, 1, key, group, window, dst, 3, scratch)])
    await env.wait_key_beats(beats + 4)
    await wait_counter(env, "PERF_PRNG_BUSY")
    stream_beats = key.sizes()["stream"] // 64
    streamed = env.key.read_beats - beats
    if kc.record_of(env, seq) is not None or streamed >= stream_beats:
        raise TestFailure(f"the ksw left its key window before the reset: {streamed} of {stream_beats} "
                          f"stream beats read")
    env.log.info("reset after %d of %d beats of the streamed half", streamed, stream_beats)

    await first_cycle_write(env, rm.REG["CMD_BASE_LO"], RING_BASE)
    got = await env.read("CMD_BASE_LO")
    if got != RING_BASE:
        raise TestFailure(f"first-cycle write lost: CMD_BASE_LO 0x{got:x}")
    if env.ct.violations or env.key.violations:
        raise TestFailure("\n".join(env.ct.violations + env.key.violations))
    await env.setup_ring(8)
    store, addr = runner.store(2, level)
    await env.run([runner.basis(), runner.load(1, ciphertext, level, src),
                   runner.ksw(2, 1, key, group, window, dst, 3, scratch), store])
    env.log.info("%s", runner.check_decryption(runner.read_back(addr, level, False), target, level, message,
                                               runner.bound(level, key), "ksw after a reset mid-switch"))


# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_ksw_timed(dut):
    """Layout builds: N = 2^10, l = 3, dnum 3, g = 1, w = 1, 200 cycles of latency (a figure, no target)."""
    await run(dut, kc.case_timed, 10, 3, None, 3, 1, 1, read_latency=200, write_latency=200)


@cocotb.test(**HUGE)
async def test_ksw_target_w24(dut):
    """Full builds: N = 2^12, 6 Q and 2 P primes, dnum 3, g = 3, the whole key in the window.

    The target of 19,968 cycles applies to the W64 full build; W32 full reports its figure.
    """
    env = await setup(dut, read_latency=200, write_latency=200)
    target = kc.TARGET_CYCLES if env.cfg_sel == 0 else None
    env.log.info("%s", await kc.case_timed(env, 12, 6, 2, 3, 3, 24, target=target))


@cocotb.test(**HUGE)
async def test_ksw_target_w9(dut):
    """The same shape with w = 9, reported beside the target run."""
    await run(dut, kc.case_timed, 12, 6, 2, 3, 3, 9, read_latency=200, write_latency=200)


@cocotb.test(**HUGE)
async def test_ksw_n14(dut):
    """Full builds: N = 2^14 with g = 1 (R2), 6 Q and 2 P primes, dnum 3, w = 2."""
    await run(dut, kc.case_timed, 14, 6, 2, 3, 1, 2)
