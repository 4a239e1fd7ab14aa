# =============================================================================
# test_perf.py : full-size transform and key-switching figures
# =============================================================================

import os

import cocotb

import rp_ksw_cases as kc
from rp_env import TestFailure
from test_ksw import HUGE
from test_ksw import setup as ksw_setup
from test_top import Rows, busy_slot, setup

LIMB_CYCLES = 8192   # butterfly cycles of one limb at N = 2^16 on 64 lanes


# -----------------------------------------------------------------------------
# Transform at N = 2^16
# -----------------------------------------------------------------------------

@cocotb.test(**HUGE)
async def test_ntt_n16(dut):
    """ntt then intt of one handle at N = 2^16, back to back, RP_PERF_LIMBS limbs (2 unless set)."""
    env = await setup(dut)
    cfg = env.cfg
    log_n = 16
    limbs = int(os.environ.get("RP_PERF_LIMBS") or 2)
    ratio, bfly, ideal = await busy_slot(env, log_n, limbs, Rows(cfg))

    by_seq = {record["seq"]: record for record in env.captured}
    first = env.produced - 2
    elapsed = by_seq[first + 1]["retire"] - by_seq[first]["start"]
    ntt_cycles = by_seq[first]["retire"] - by_seq[first]["start"]
    transforms = 2 * limbs
    env.log.info("N = 2^%d, %s, %d limbs: %.1f cycles per limb back to back (%d for the ntt alone), "
                 "busy slots %.3f, PERF_BFLY %d per limb", log_n, cfg.name, limbs, elapsed / transforms,
                 ntt_cycles, ratio, bfly // transforms)

    problems = []
    if bfly != ideal:
        problems.append(f"PERF_BFLY {bfly}, the transforms need exactly {ideal}")
    if cfg.lanes == 64 and ideal != transforms * LIMB_CYCLES:
        problems.append(f"{ideal // transforms} butterfly cycles per limb, not {LIMB_CYCLES}")
    if problems:
        raise TestFailure("; ".join(problems))


# -----------------------------------------------------------------------------
# Key-switching shapes at the ksw target parameters
# -----------------------------------------------------------------------------
# N = 2^12, 6 Q and 2 P primes, dnum 3, 200 cycles of latency. The target of
# 19,968 cycles is checked on W64 full only.

async def ksw_shape(dut, group, window):
    env = await ksw_setup(dut, read_latency=200, write_latency=200)
    target = kc.TARGET_CYCLES if env.cfg_sel == 0 else None
    env.log.info("%s", await kc.case_timed(env, 12, 6, 2, 3, group, window, target=target))


@cocotb.test(**HUGE)
async def test_ksw_window_g(dut):
    """g = 3 with the smallest window, w = g' = 3."""
    await ksw_shape(dut, 3, 3)


@cocotb.test(**HUGE)
async def test_ksw_group_1(dut):
    """g = 1 < d with the whole key in the window (w = 24)."""
    await ksw_shape(dut, 1, 24)


@cocotb.test(**HUGE)
async def test_ksw_group_2(dut):
    """g = 2 < d with the whole key in the window (w = 24)."""
    await ksw_shape(dut, 2, 24)
