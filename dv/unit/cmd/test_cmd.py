# =============================================================================
# test_cmd.py : rp_cmd unit tests
# =============================================================================

import copy
import os
import random

import cocotb
from cocotb.clock import Clock

from cmd_bench import AHEAD, UNIT_WALK, Bench, EngineWatch, check
from cmd_model import BOP_LIFT, UNIT_LINK_RX, UNIT_LINK_TX
from cmd_model import (BOP_EXT, BOP_EXT_PQ, BOP_IP, BOP_NOP, CFGS, LOP_FMS, LOP_INTT, LOP_SMUL, UNIT_NONE, Handle,
                       Model, ProgramHazards, SetInfo, conflict, ERR_ECC, ERR_MEM, INV_ALIGN, INV_AUTO_K, INV_BUILD, INV_DNUM, INV_DOMAIN,
                       INV_HANDLE, INV_LEVEL, INV_NONE, INV_OPCODE, INV_OVERLAP, INV_REGION, INV_SET,
                       INV_SHAPE, INV_T, INV_WINDOW, INV_EXP, EXT_A, UNIT_AUTO, UNIT_BCONV, UNIT_CSR, UNIT_DMA_KEY, UNIT_PRNG, Key, CONVERT_OPS, OP_ADD, OP_AUTO, OP_BASIS, OP_FENCE, OP_INTT, OP_KSW, OP_LOAD, OP_MAC,
                       OP_MODDOWN, OP_MODUP, OP_MUL, OP_NTT, OP_RESCALE, OP_STORE, OP_SUB,
                       OP_TQSCALE, ST_ECC_ERROR, ST_INVALID, ST_MEM_ERROR, ST_OK, ST_POISONED,
                       ST_UNSUPPORTED, UNIT_DMA_CT, UNIT_LANE, Cmd, OP_HOIST, OP_HROT, Result)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
ALL = range(4)


def clock(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())


async def start(dut, cfg_sel, seed):
    bench = Bench(dut, cfg_sel, seed)
    await bench.reset()
    return bench


def basis(set_, log_n, q, p, t=0, addr=None, a=0):
    return Cmd(OP_BASIS, set=set_, addr=0x40000 + 0x8000 * set_ if addr is None else addr), \
        ("ok", log_n, q, p, t, a)


def add_basis(bench, set_, log_n, q, p, t=0, outcome=None, a=0):
    cmd, ok = basis(set_, log_n, q, p, t, a=a)
    return bench.add(cmd, basis=outcome or ok)


def rows_of(bench, set_, level, p, polys):
    cfg = bench.cfg
    info = bench.model.sets[set_]
    return polys * (level + (info.p_count if p else 0)) * cfg.rows_per_limb(info.log_n)

# -----------------------------------------------------------------------------
# Directed: expansion of every command
# -----------------------------------------------------------------------------


def expansion_program(bench):
    cfg = bench.cfg
    small = 10
    large = cfg.log_n_max
    q0 = min(3, cfg.limbs_max - 1)
    add_basis(bench, 0, small, q0, 1, t=65537)
    add_basis(bench, 1, large, 2, 1, t=17)

    span0 = rows_of(bench, 0, q0, 1, 1)
    base = lambda k: (k * span0) % (cfg.rows - 3 * span0)

    bench.add(Cmd(OP_LOAD, dst=0, set=0, level=q0, p_present=1, polys=2, dst_row=base(0), addr=0x100000))
    bench.add(Cmd(OP_LOAD, dst=1, set=0, level=q0, p_present=1, polys=2, dst_row=base(2), addr=0x140000))
    bench.add(Cmd(OP_LOAD, dst=2, set=0, level=2, p_present=0, polys=1, eval=1, dst_row=base(4),
                  addr=0x180040))
    bench.add(Cmd(OP_ADD, dst=3, src_a=0, src_b=1, create=1, dst_row=base(5)))
    bench.add(Cmd(OP_SUB, dst=3, src_a=3, src_b=1))
    bench.add(Cmd(OP_NTT, dst=0, src_a=0))
    bench.add(Cmd(OP_NTT, dst=4, src_a=1, create=1, dst_row=base(7)))
    bench.add(Cmd(OP_MUL, dst=5, src_a=0, src_b=4, create=1, dst_row=base(9)))
    bench.add(Cmd(OP_MAC, dst=5, src_a=0, src_b=4))
    bench.add(Cmd(OP_MUL, dst=6, src_a=0, src_b=4, sel_a=1, sel_b=2, create=1, dst_row=base(11)))
    bench.add(Cmd(OP_MUL, dst=5, src_a=0, src_b=4, sel_d=2, sel_a=1, sel_b=2))
    bench.add(Cmd(OP_MAC, dst=5, src_a=0, src_b=6, sel_b=1))
    bench.add(Cmd(OP_SUB, dst=6, src_a=6, src_b=0, sel_b=2, sel_d=1))
    bench.add(Cmd(OP_INTT, dst=5, src_a=5))
    bench.add(Cmd(OP_INTT, dst=3, src_a=4))
    bench.add(Cmd(OP_STORE, src_a=5, addr=0x200000))
    bench.add(Cmd(OP_LOAD, dst=7, set=0, level=q0, p_present=1, polys=2, dst_row=base(1), addr=0x200000))
    bench.add(Cmd(OP_FENCE))
    big = rows_of(bench, 1, 2, 1, 1)
    bench.add(Cmd(OP_LOAD, dst=8, set=1, level=2, p_present=1, polys=1, dst_row=cfg.rows - big,
                  addr=0x400000))
    bench.add(Cmd(OP_NTT, dst=8, src_a=8))
    bench.add(Cmd(OP_ADD, dst=8, src_a=8, src_b=8))
    bench.add(Cmd(OP_STORE, src_a=8, addr=0x400000))


@cocotb.test()
async def test_expansion(dut):
    """Every built command expands into exactly the expected micro-operations."""
    clock(dut)
    for cfg_sel in ALL:
        bench = await start(dut, cfg_sel, SEED + cfg_sel)
        for unit in bench.units.values():
            unit.ready_prob = 0.7
        expansion_program(bench)
        check(all(r.status == ST_OK for r in bench.results), "program expected to run clean")
        await bench.run(timeout=40000)
        bench.finish()
        dut._log.info("%s: %d commands, %d lane and %d dma micro-operations",
                      bench.cfg.name, len(bench.results),
                      bench.units[UNIT_LANE].accepted, bench.units[UNIT_DMA_CT].accepted)

# -----------------------------------------------------------------------------
# Directed: invalid reasons and their poison
# -----------------------------------------------------------------------------


def invalid_program(bench):
    cfg = bench.cfg
    q = min(3, cfg.limbs_max - 2)
    add_basis(bench, 0, 10, q, 1, t=257)
    add_basis(bench, 1, 11, q, 1, t=65537)
    span = rows_of(bench, 0, q, 0, 1)
    expect = []

    def cmd(c, status=ST_INVALID, detail=INV_NONE):
        result = bench.add(c)
        check(result.status == status and result.detail == detail,
              f"program: command {result.index} gives {result.status}/{result.detail}, "
              f"wanted {status}/{detail}")
        expect.append(result)

    # handles: 0 coeff 2 polys, 1 coeff 2 polys, 2 eval 1 poly, 3 on set 1
    cmd(Cmd(OP_LOAD, dst=0, set=0, level=q, polys=2, dst_row=0, addr=0x1000), ST_OK)
    cmd(Cmd(OP_LOAD, dst=1, set=0, level=q, polys=2, dst_row=2 * span, addr=0x2000), ST_OK)
    cmd(Cmd(OP_LOAD, dst=2, set=0, level=q, polys=1, eval=1, dst_row=4 * span, addr=0x3000), ST_OK)
    cmd(Cmd(OP_LOAD, dst=3, set=1, level=q, polys=1, p_present=1, dst_row=5 * span, addr=0x4000), ST_OK)
    cmd(Cmd(OP_LOAD, dst=4, set=0, level=q, polys=2, dst_row=7 * span, addr=0x8000), ST_OK)
    cmd(Cmd(OP_LOAD, dst=5, set=0, level=q, polys=1, eval=1, dst_row=9 * span, addr=0x9000), ST_OK)

    cmd(Cmd(0x00), detail=INV_OPCODE)
    cmd(Cmd(0x11), detail=INV_OPCODE)
    cmd(Cmd(0xFF, dst=0), detail=INV_OPCODE)
    cmd(Cmd(OP_BASIS, set=2, addr=0x40010), detail=INV_ALIGN)
    cmd(Cmd(OP_LOAD, dst=9, set=5, level=1, polys=1, addr=0x5000), detail=INV_SET)
    cmd(Cmd(OP_LOAD, dst=9, set=0, level=0, polys=1, addr=0x5000), detail=INV_LEVEL)
    cmd(Cmd(OP_LOAD, dst=9, set=0, level=q + 1, polys=1, addr=0x5000), detail=INV_LEVEL)
    cmd(Cmd(OP_LOAD, dst=9, set=0, level=1, polys=0, addr=0x5000), detail=INV_LEVEL)
    cmd(Cmd(OP_LOAD, dst=9, set=0, level=1, polys=1, addr=0x5008), detail=INV_ALIGN)
    cmd(Cmd(OP_LOAD, dst=9, set=0, level=1, polys=1, addr=0x5000,
            dst_row=cfg.rows - cfg.rows_per_limb(10) + 1), detail=INV_REGION)
    cmd(Cmd(OP_LOAD, dst=9, set=0, level=1, polys=1, addr=0x5000,
            dst_row=cfg.rows - cfg.rows_per_limb(10)), ST_OK)
    cmd(Cmd(OP_STORE, src_a=20, addr=0x6000), detail=INV_HANDLE)
    cmd(Cmd(OP_STORE, src_a=0, addr=0x6020), detail=INV_ALIGN)
    cmd(Cmd(OP_NTT, dst=4, src_a=21), detail=INV_HANDLE)
    cmd(Cmd(OP_NTT, dst=5, src_a=5), detail=INV_DOMAIN)
    cmd(Cmd(OP_INTT, dst=4, src_a=4), detail=INV_DOMAIN)
    cmd(Cmd(OP_NTT, dst=10, src_a=0, create=1, dst_row=cfg.rows - span), detail=INV_REGION)
    cmd(Cmd(OP_NTT, dst=22, src_a=0), detail=INV_HANDLE)
    cmd(Cmd(OP_NTT, dst=5, src_a=0), detail=INV_SHAPE)
    cmd(Cmd(OP_ADD, dst=11, src_a=0, src_b=23, create=1), detail=INV_HANDLE)
    cmd(Cmd(OP_ADD, dst=11, src_a=0, src_b=3, create=1), detail=INV_SHAPE)
    cmd(Cmd(OP_ADD, dst=11, src_a=0, src_b=2, create=1), detail=INV_DOMAIN)
    cmd(Cmd(OP_MUL, dst=11, src_a=0, src_b=1, create=1), detail=INV_DOMAIN)
    cmd(Cmd(OP_ADD, dst=11, src_a=0, src_b=9, create=1), detail=INV_SHAPE)
    cmd(Cmd(OP_ADD, dst=11, src_a=0, src_b=1, sel_a=3, create=1), detail=INV_SHAPE)
    cmd(Cmd(OP_ADD, dst=11, src_a=0, src_b=1, sel_d=1, create=1), detail=INV_SHAPE)
    cmd(Cmd(OP_ADD, dst=11, src_a=0, src_b=1, create=1, dst_row=cfg.rows - span), detail=INV_REGION)
    cmd(Cmd(OP_MAC, dst=5, src_a=2, src_b=2, create=1), detail=INV_SHAPE)
    cmd(Cmd(OP_ADD, dst=24, src_a=0, src_b=1), detail=INV_HANDLE)
    cmd(Cmd(OP_ADD, dst=3, src_a=0, src_b=1), detail=INV_SHAPE)
    cmd(Cmd(OP_ADD, dst=5, src_a=0, src_b=1, sel_a=1, sel_b=1), detail=INV_DOMAIN)
    cmd(Cmd(OP_ADD, dst=9, src_a=0, src_b=1), detail=INV_SHAPE)
    cmd(Cmd(OP_ADD, dst=4, src_a=0, src_b=1, sel_d=1), detail=INV_SHAPE)
    cmd(Cmd(OP_ADD, dst=9, src_a=0, src_b=1, sel_a=1, sel_b=2, sel_d=2), detail=INV_SHAPE)
    cmd(Cmd(OP_ADD, dst=1, src_a=0, src_b=1, sel_a=1, sel_b=2, sel_d=2), ST_OK)
    cmd(Cmd(OP_KSW, dst=12, src_a=25), detail=INV_HANDLE)
    cmd(Cmd(OP_KSW, dst=12, src_a=0, scratch=13), detail=INV_WINDOW)
    cmd(Cmd(OP_RESCALE, dst=12, src_a=3), detail=INV_SHAPE if cfg.has_rescale else INV_BUILD)
    cmd(Cmd(OP_AUTO, dst=12, src_a=0, k=4), detail=INV_AUTO_K)
    cmd(Cmd(OP_AUTO, dst=12, src_a=0, k=2049), detail=INV_AUTO_K)
    cmd(Cmd(OP_AUTO, dst=12, src_a=0, k=2047), detail=INV_WINDOW)
    cmd(Cmd(OP_TQSCALE, dst=12, src_a=3, t=65536), detail=INV_T)
    cmd(Cmd(OP_TQSCALE, dst=12, src_a=0, t=257), detail=INV_SHAPE)
    cmd(Cmd(OP_TQSCALE, dst=12, src_a=3, t=65537, scratch=13), detail=INV_OVERLAP)
    cmd(Cmd(OP_MODUP, dst=12, src_a=0), detail=INV_OVERLAP)
    cmd(Cmd(OP_MODDOWN, dst=12, src_a=0), detail=INV_SHAPE)
    cmd(Cmd(OP_FENCE), ST_OK)

    # an invalid command poisons a resident destination
    cmd(Cmd(OP_NTT, dst=1, src_a=0, create=1, dst_row=cfg.rows), detail=INV_REGION)
    cmd(Cmd(OP_STORE, src_a=1, addr=0x7000), ST_POISONED)
    cmd(Cmd(OP_ADD, dst=0, src_a=0, src_b=1), ST_POISONED)
    cmd(Cmd(OP_STORE, src_a=0, addr=0x7000), ST_POISONED)
    # an invalid key switch also poisons its destination
    cmd(Cmd(OP_KSW, dst=2, src_a=3, scratch=13), detail=INV_SHAPE)
    cmd(Cmd(OP_NTT, dst=2, src_a=2), detail=INV_DOMAIN)
    cmd(Cmd(OP_INTT, dst=2, src_a=2), ST_POISONED)
    # a full rewrite clears it
    cmd(Cmd(OP_LOAD, dst=1, set=0, level=q, polys=2, dst_row=2 * span, addr=0x2000), ST_OK)
    cmd(Cmd(OP_STORE, src_a=1, addr=0x7000), ST_OK)
    return expect


@cocotb.test()
async def test_invalid(dut):
    """Every invalid reason of the first checks, and their poison."""
    clock(dut)
    for cfg_sel in range(4):
        bench = await start(dut, cfg_sel, SEED + 10 + cfg_sel)
        invalid_program(bench)
        await bench.run(timeout=40000)
        bench.finish()

# -----------------------------------------------------------------------------
# Directed: hoist and hrot up to their poison check, and the raised handle
# -----------------------------------------------------------------------------


def raised_program(bench):
    """Every check of hoist and hrot, the raised handle under the other commands, and its
    replacement. A hoist from a poisoned source creates r without running its program."""
    cfg = bench.cfg
    add_basis(bench, 0, 10, 3, 1)
    r = cfg.rows_per_limb(10)
    expect = []

    def cmd(c, status=ST_INVALID, detail=INV_NONE, error=None):
        result = bench.add(c, error=error)
        check(result.status == status and result.detail == detail,
              f"raised program: command {result.index} gives {result.status}/{result.detail}, "
              f"wanted {status}/{detail}")
        expect.append(result)

    # h0 poisoned, h1 clean, h2 with P, h3 at level 1; r (h5) at limb 8, six limbs for dnum 2
    cmd(Cmd(OP_LOAD, dst=0, set=0, level=2, polys=1, eval=1, dst_row=0, addr=0x1000), ST_MEM_ERROR,
        error=(0, ERR_MEM))
    cmd(Cmd(OP_LOAD, dst=1, set=0, level=2, polys=1, eval=1, dst_row=2 * r, addr=0x2000), ST_OK)
    cmd(Cmd(OP_LOAD, dst=2, set=0, level=2, p_present=1, polys=1, dst_row=4 * r, addr=0x3000), ST_OK)
    cmd(Cmd(OP_LOAD, dst=3, set=0, level=1, polys=1, eval=1, dst_row=7 * r, addr=0x4000), ST_OK)

    def hoist(**change):
        fields = dict(opcode=OP_HOIST, dst=5, src_a=0, scratch=9, dst_row=8 * r, scratch_row=14 * r,
                      dnum=2, addr=0x8000)
        fields.update(change)
        return Cmd(**fields)

    cmd(hoist(src_a=20), detail=INV_HANDLE)
    cmd(hoist(src_a=2), detail=INV_SHAPE)
    cmd(hoist(addr=0x8008), detail=INV_ALIGN)
    cmd(hoist(dst_row=cfg.rows - 5 * r), detail=INV_REGION)
    cmd(hoist(scratch_row=cfg.rows - r), detail=INV_REGION)
    cmd(hoist(dst_row=r), detail=INV_OVERLAP)
    cmd(hoist(scratch_row=r), detail=INV_OVERLAP)
    cmd(hoist(scratch_row=13 * r), detail=INV_OVERLAP)
    cmd(hoist(scratch=0), detail=INV_OVERLAP)
    cmd(hoist(scratch=5), detail=INV_OVERLAP)
    # a coefficient-domain source has no scratch, so its scratch fields are ignored
    cmd(Cmd(OP_LOAD, dst=4, set=0, level=2, polys=1, dst_row=28 * r, addr=0x5000), ST_MEM_ERROR,
        error=(0, ERR_MEM))
    cmd(hoist(src_a=4, scratch=4, scratch_row=cfg.rows), ST_POISONED)
    cmd(hoist(), ST_POISONED)

    def hrot(**change):
        fields = dict(opcode=OP_HROT, dst=6, src_a=1, src_b=5, scratch=10, dst_row=28 * r,
                      scratch_row=16 * r, group=1, window=1, k=5, addr=0x9000)
        fields.update(change)
        return Cmd(**fields)

    cmd(hrot(src_a=20), detail=INV_HANDLE)
    cmd(hrot(src_a=5), detail=INV_SHAPE)
    cmd(hrot(k=4), detail=INV_AUTO_K)
    cmd(hrot(k=2049), detail=INV_AUTO_K)
    cmd(hrot(src_a=2), detail=INV_SHAPE)
    cmd(hrot(src_b=21), detail=INV_SHAPE)
    cmd(hrot(src_b=1), detail=INV_SHAPE)
    cmd(hrot(src_a=3), detail=INV_LEVEL)
    cmd(hrot(group=0), detail=INV_WINDOW)
    cmd(hrot(group=cfg.group_max + 1), detail=INV_WINDOW)
    cmd(hrot(window=0), detail=INV_WINDOW)
    cmd(hrot(addr=0x9008), detail=INV_ALIGN)
    cmd(hrot(dst_row=cfg.rows - 3 * r), detail=INV_REGION)
    cmd(hrot(scratch_row=cfg.rows - 11 * r), detail=INV_REGION)
    cmd(hrot(dst_row=3 * r), detail=INV_OVERLAP)
    cmd(hrot(scratch_row=r), detail=INV_OVERLAP)
    cmd(hrot(dst_row=20 * r), detail=INV_OVERLAP)
    # the first limb of each digit and the last limb of r, each the only row range in common
    for limb in (0, 3, 5):
        cmd(hrot(dst_row=(8 + limb) * r, scratch_row=17 * r), detail=INV_OVERLAP)
        cmd(hrot(scratch_row=(8 + limb) * r), detail=INV_OVERLAP)
    cmd(hrot(scratch=1), detail=INV_OVERLAP)
    cmd(hrot(scratch=5), detail=INV_OVERLAP)
    cmd(hrot(scratch=6), detail=INV_OVERLAP)
    cmd(hrot(dst=5), detail=INV_OVERLAP)
    cmd(hrot(), ST_POISONED)
    cmd(hrot(src_a=0, dst=7, scratch=11), ST_POISONED)

    # r read only by hrot; a destination that is kept or read is refused and poisoned
    cmd(Cmd(OP_STORE, src_a=5, addr=0xA000), detail=INV_SHAPE)
    cmd(Cmd(OP_NTT, dst=5, src_a=5), detail=INV_SHAPE)
    cmd(Cmd(OP_INTT, dst=11, src_a=5, create=1, dst_row=28 * r), detail=INV_SHAPE)
    cmd(Cmd(OP_INTT, dst=5, src_a=3), detail=INV_SHAPE)
    cmd(Cmd(OP_ADD, dst=11, src_a=1, src_b=5, create=1, dst_row=28 * r), detail=INV_SHAPE)
    cmd(Cmd(OP_ADD, dst=11, src_a=5, src_b=22, create=1, dst_row=28 * r), detail=INV_SHAPE)
    cmd(Cmd(OP_ADD, dst=11, src_a=22, src_b=5, create=1, dst_row=28 * r), detail=INV_HANDLE)
    cmd(Cmd(OP_ADD, dst=5, src_a=1, src_b=1), detail=INV_SHAPE)
    cmd(Cmd(OP_MAC, dst=5, src_a=1, src_b=1), detail=INV_SHAPE)
    cmd(Cmd(OP_KSW, dst=11, src_a=5, scratch=12), detail=INV_SHAPE)
    cmd(Cmd(OP_AUTO, dst=11, src_a=5, scratch=12, k=4), detail=INV_SHAPE)
    cmd(Cmd(OP_MODUP, dst=11, src_a=5), detail=INV_SHAPE)
    cmd(Cmd(OP_HOIST, dst=11, src_a=5), detail=INV_SHAPE)

    # replaced by a creating command, dropped as a scratch handle, replaced by a load
    cmd(Cmd(OP_INTT, dst=5, src_a=1, create=1, dst_row=8 * r), ST_OK)
    cmd(hrot(), detail=INV_SHAPE)
    cmd(hoist(), ST_POISONED)
    cmd(hoist(dst=7, dst_row=16 * r, scratch=5, scratch_row=19 * r, dnum=1), ST_POISONED)
    cmd(hrot(), detail=INV_SHAPE)
    cmd(hoist(), ST_POISONED)
    cmd(Cmd(OP_LOAD, dst=5, set=0, level=2, polys=1, eval=1, dst_row=8 * r, addr=0x6000), ST_OK)
    cmd(hrot(), detail=INV_SHAPE)

    # r at the largest N and k, with dnum chosen so that a 16-bit or 22-bit row sum wraps
    log_n, p = cfg.log_n_max, cfg.limbs_max - 1
    add_basis(bench, 1, log_n, 1, p)
    rows_limb = cfg.rows_per_limb(log_n)
    cmd(Cmd(OP_LOAD, dst=12, set=1, level=1, polys=1, eval=1, dst_row=0, addr=0x10000), ST_MEM_ERROR,
        error=(0, ERR_MEM))
    for bits in (16, 22):
        dnum = (1 << bits) // (cfg.limbs_max * rows_limb)
        if 1 <= dnum <= 255:
            cmd(hoist(dst=13, src_a=12, dst_row=rows_limb, scratch_row=0, dnum=dnum, scratch=14),
                detail=INV_REGION)
    cmd(hoist(dst=13, src_a=12, dst_row=rows_limb, scratch_row=0, dnum=255, scratch=14), detail=INV_REGION)
    return expect


@cocotb.test()
async def test_raised(dut):
    """hoist and hrot checks in the order of the specification, the raised handle under every other
    command, and its replacement, up to the poison check of both commands."""
    clock(dut)
    for cfg_sel in ALL:
        bench = await start(dut, cfg_sel, SEED + 60 + cfg_sel)
        raised_program(bench)
        await bench.run(timeout=40000)
        bench.finish()

# -----------------------------------------------------------------------------
# Directed: unit errors and poison
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_poison(dut):
    """Unit errors make MEM_ERROR / ECC_ERROR, skip later work and poison the writes."""
    clock(dut)
    skipped_total = 0
    for cfg_sel in ALL:
        bench = await start(dut, cfg_sel, SEED + 20 + cfg_sel)
        for unit in (UNIT_DMA_CT, UNIT_LANE):
            bench.units[unit].delay = (4, 20)
            bench.units[unit].ready_prob = 0.2
        cfg = bench.cfg
        q = 2
        add_basis(bench, 0, 10, q, 1)
        span = rows_of(bench, 0, q, 1, 1)
        r = lambda k: (k * span) % (cfg.rows - 4 * span)
        bench.add(Cmd(OP_LOAD, dst=0, set=0, level=q, p_present=1, polys=2, dst_row=r(0), addr=0x1000),
                  error=(5, ERR_MEM))
        bench.add(Cmd(OP_LOAD, dst=1, set=0, level=q, p_present=1, polys=2, dst_row=r(2), addr=0x9000))
        bench.add(Cmd(OP_STORE, src_a=0, addr=0x20000))
        bench.add(Cmd(OP_ADD, dst=2, src_a=1, src_b=0, create=1, dst_row=r(4)))
        bench.add(Cmd(OP_STORE, src_a=2, addr=0x20000))
        bench.add(Cmd(OP_NTT, dst=1, src_a=1), error=(1, ERR_ECC))
        bench.add(Cmd(OP_LOAD, dst=0, set=0, level=q, p_present=1, polys=2, dst_row=r(0), addr=0x1000))
        bench.add(Cmd(OP_NTT, dst=0, src_a=0))
        bench.add(Cmd(OP_MUL, dst=3, src_a=0, src_b=1, create=1, dst_row=r(6)))
        bench.add(Cmd(OP_LOAD, dst=1, set=0, level=q, p_present=1, polys=2, eval=1, dst_row=r(2), addr=0x9000))
        # selected polynomials: poison only polynomial 1 of handle 3
        bench.add(Cmd(OP_MUL, dst=3, src_a=0, src_b=1))
        bench.add(Cmd(OP_MUL, dst=3, src_a=0, src_b=1, sel_a=2, sel_b=2, sel_d=2), error=(0, ERR_MEM))
        bench.add(Cmd(OP_ADD, dst=4, src_a=3, src_b=0, sel_a=1, sel_b=1, create=1, dst_row=r(8)))
        bench.add(Cmd(OP_ADD, dst=5, src_a=3, src_b=0, sel_a=2, sel_b=1, create=1, dst_row=r(9)))
        bench.add(Cmd(OP_MAC, dst=3, src_a=0, src_b=1, sel_a=1, sel_b=1, sel_d=2))
        bench.add(Cmd(OP_MUL, dst=3, src_a=0, src_b=1))
        bench.add(Cmd(OP_STORE, src_a=3, addr=0x30000), error=(3, ERR_MEM))
        bench.add(Cmd(OP_STORE, src_a=3, addr=0x30000))
        add_basis(bench, 2, 10, 1, 0, outcome=("bad",))
        bench.add(Cmd(OP_LOAD, dst=6, set=2, level=1, polys=1, addr=0x5000))
        add_basis(bench, 2, 10, 1, 0, outcome=("mem",))
        add_basis(bench, 2, 11, 1, 0)
        bench.add(Cmd(OP_LOAD, dst=6, set=2, level=1, polys=1, dst_row=r(10), addr=0x5000))
        statuses = [r.status for r in bench.results]
        for want in (ST_MEM_ERROR, ST_ECC_ERROR, ST_POISONED, ST_INVALID):
            check(want in statuses, f"program lacks status {want}: {statuses}")
        await bench.run(timeout=60000)
        bench.finish()
        skipped = sum(1 for r in bench.results for c in [r.error_cycle] if c is not None
                      for t in r.offers if t > c)
        dut._log.info("%s: statuses %s, %d skipped micro-operations", cfg.name, statuses, skipped)
        skipped_total += skipped
    check(skipped_total > 0, "no micro-operation was skipped after an error")

# -----------------------------------------------------------------------------
# Directed: hazards
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_hazards(dut):
    """Each conflict kind orders the pair; independent commands overlap."""
    clock(dut)
    for cfg_sel in (0, 2):
        bench = await start(dut, cfg_sel, SEED + 30 + cfg_sel)
        bench.units[UNIT_DMA_CT].delay = (30, 60)
        bench.units[UNIT_LANE].delay = (30, 60)
        bench.cwr_ready_prob = 0.3
        add_basis(bench, 0, 10, 2, 0)
        add_basis(bench, 1, 10, 2, 0)
        span = rows_of(bench, 0, 1, 0, 1)
        pairs = []

        def load(dst, set_, row, addr):
            return Cmd(OP_LOAD, dst=dst, set=set_, level=1, polys=1, dst_row=row, addr=addr)

        def pair(first, second, ordered, outcome=None):
            if not ordered:
                bench.add(Cmd(OP_FENCE))
            a = bench.add(first)
            b = bench.add(second, basis=outcome) if outcome else bench.add(second)
            check(a.status == ST_OK and b.status in (ST_OK, ST_INVALID),
                  f"hazard program: commands {a.index}, {b.index} give {a.status}, {b.status}")
            if a.uops and b.uops:
                check(conflict(a, b) == ordered, f"hazard program: pair {a.index}, {b.index}")
            pairs.append((a, b, ordered))

        # independent loads; memory store-load, load-store, store-store
        pair(load(0, 0, 0, 0x10000), load(1, 1, span, 0x20000), False)
        pair(Cmd(OP_STORE, src_a=0, addr=0x30000), load(2, 1, 2 * span, 0x30000 + 64), True)
        pair(load(3, 0, 3 * span, 0x40000), Cmd(OP_STORE, src_a=1, addr=0x40000 + 4096 - 64), True)
        pair(Cmd(OP_STORE, src_a=1, addr=0x50000), Cmd(OP_STORE, src_a=2, addr=0x50000), True)
        pair(Cmd(OP_STORE, src_a=1, addr=0x60000), Cmd(OP_STORE, src_a=2, addr=0x70000), False)
        # handles: RAW, WAR, WAW
        pair(Cmd(OP_NTT, dst=0, src_a=0), Cmd(OP_STORE, src_a=0, addr=0x80000), True)
        pair(Cmd(OP_STORE, src_a=3, addr=0x90000), load(3, 0, 10 * span, 0xA0000), True)
        pair(load(4, 0, 11 * span, 0xB0000), load(4, 0, 12 * span, 0xC0000), True)
        # rows of different handles
        pair(load(5, 0, 13 * span, 0xD0000), load(6, 1, 13 * span + span // 2, 0xE0000), True)
        pair(Cmd(OP_NTT, dst=7, src_a=5, create=1, dst_row=15 * span),
             Cmd(OP_STORE, src_a=6, addr=0xF0000), False)
        pair(Cmd(OP_NTT, dst=8, src_a=1, create=1, dst_row=16 * span),
             load(9, 1, 17 * span - 1, 0x110000), True)
        pair(Cmd(OP_STORE, src_a=9, addr=0x120000), load(10, 0, 18 * span - 2, 0x130000), True)
        pair(Cmd(OP_ADD, dst=11, src_a=5, src_b=5, create=1, dst_row=19 * span),
             Cmd(OP_SUB, dst=12, src_a=5, src_b=5, create=1, dst_row=20 * span), False)
        # rows read through a second operand, written through another handle
        pair(Cmd(OP_ADD, dst=20, src_a=0, src_b=7, create=1, dst_row=25 * span),
             load(21, 1, 15 * span + span // 2, 0x190000), True)
        bench.add(Cmd(OP_LOAD, dst=24, set=0, level=1, polys=1, eval=1, dst_row=27 * span, addr=0x1A0000))
        bench.add(Cmd(OP_FENCE))
        pair(load(22, 0, 26 * span + span // 2, 0x1B0000),
             Cmd(OP_ADD, dst=23, src_a=0, src_b=24, create=1, dst_row=28 * span), True)
        # basis against a user of its set, both ways
        pair(Cmd(OP_NTT, dst=2, src_a=2), basis(1, 10, 2, 0)[0], True, outcome=("ok", 10, 2, 0, 0))
        a = bench.results[-1]
        b = bench.add(load(13, 1, 21 * span, 0x140000))
        pairs.append((a, b, True))
        # a user of another set does not wait for the basis
        bench.add(Cmd(OP_FENCE))
        a = bench.add(basis(1, 10, 2, 0)[0], basis=("ok", 10, 2, 0, 0))
        b = bench.add(load(14, 0, 22 * span, 0x150000))
        bench.units[3].delay = (200, 200)
        pairs.append((a, b, False))
        # fence
        pair(load(15, 0, 23 * span, 0x160000), Cmd(OP_FENCE), True)
        # scratch handle of a key switch against a writer of it; the key
        # switch fails its SHAPE check (set 1 has no P prime) and still waits
        pair(load(16, 0, 24 * span, 0x170000), Cmd(OP_KSW, dst=17, src_a=13, scratch=16), True)
        await bench.run(timeout=60000)
        bench.finish()
        for a, b, ordered in pairs:
            start_b = b.first_offer if b.uops else b.issue
            if ordered:
                check(start_b > a.last_done, f"{a.index}->{b.index} not ordered")
            else:
                check(start_b < a.last_done, f"independent commands {a.index} and {b.index} did not "
                                             f"overlap ({start_b} vs {a.last_done})")


# -----------------------------------------------------------------------------
# Random streams
# -----------------------------------------------------------------------------


class Generator:
    HANDLES = 12

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng
        cfg = bench.cfg
        self.rows = cfg.rows
        self.mem = [0x100000 + 0x800 * i for i in range(8)]
        self.params = {}
        self.transforms = 0.0         # extra share of transforms
        self.converts = 0.0           # extra share of basis conversions
        self.aux = False              # sets with an auxiliary base, A handles and int forms
        self.keyswitches = 0.0        # extra share of ksw and auto

    def row(self, region):
        rng = self.rng
        if rng.random() < 0.05:
            return rng.randrange(self.rows)
        top = max(1, self.rows - region)
        grid = max(1, top // 12)
        return min(top - 1, rng.randrange(12) * grid + (rng.randrange(grid) if rng.random() < 0.3 else 0))

    def addr(self):
        rng = self.rng
        base = rng.choice(self.mem)
        if rng.random() < 0.04:
            return base + rng.randrange(1, 64)
        return base + 64 * rng.randrange(4)

    def live(self, predicate=lambda h: True):
        m = self.bench.model
        return [i for i, h in m.handles.items() if m.sets[h.set].valid and predicate(h)]

    def handle_id(self):
        return self.rng.randrange(self.HANDLES)

    def next(self):
        rng, m, cfg = self.rng, self.bench.model, self.bench.cfg
        resident = [s for s in range(3) if m.sets[s].valid]
        live = self.live()
        error = (rng.randrange(64), rng.choice([ERR_MEM, ERR_ECC])) if rng.random() < 0.05 else None
        choice = rng.random()
        if live and rng.random() < self.transforms:
            choice = 0.4
        if self.converts and live and rng.random() < self.converts:
            return self.convert(live, error)
        if self.keyswitches and live and rng.random() < self.keyswitches:
            return self.keyswitch(rng.choice([OP_KSW, OP_AUTO]), live, error)

        if not resident or choice < 0.03:
            s = rng.randrange(3)
            log_n, q, p, a = (self.params[s] + (0,))[:4]
            outcome = rng.choice([("ok", log_n, q, p, rng.choice([0, 257, 65537]), a)] * 6 + [("bad",), ("mem",)])
            cmd = Cmd(OP_BASIS, set=s, addr=0x40000 + 0x8000 * s + (8 if rng.random() < 0.05 else 0))
            return self.bench.add(cmd, basis=outcome)
        if choice < 0.05:
            return self.bench.add(Cmd(OP_FENCE))
        if choice < 0.07:
            return self.bench.add(Cmd(rng.choice([0x00, 0x11, 0x7F, 0xFF]), dst=self.handle_id()))
        if choice < 0.30 or not live:
            s = rng.choice(resident) if rng.random() < 0.95 else rng.randrange(8)
            info = m.sets[s]
            level = rng.randint(1, max(1, info.q_count)) if rng.random() < 0.95 else rng.choice([0, info.q_count + 1])
            ext = rng.randrange(2)
            if self.aux and info.a_count and rng.random() < 0.3:
                ext = 2
            if self.aux and rng.random() < 0.02:
                ext = rng.choice([2, 3])
            polys = rng.randint(1, 3) if rng.random() < 0.97 else 0
            region = polys * (level + m.ext_limbs(ext, info)) * cfg.rows_per_limb(max(info.log_n, 10))
            cmd = Cmd(OP_LOAD, dst=self.handle_id(), set=s, level=level, p_present=ext & 1, ext_high=ext >> 1,
                      polys=polys, eval=rng.randrange(2), dst_row=self.row(region), addr=self.addr())
            return self.bench.add(cmd, error=error)
        if choice < 0.35:
            src = rng.choice(live) if rng.random() < 0.95 else self.handle_id()
            return self.bench.add(Cmd(OP_STORE, src_a=src, addr=self.addr()), error=error)
        if choice < 0.50:
            src = rng.choice(live)
            h = m.handles[src]
            op = (OP_INTT if h.eval else OP_NTT) if rng.random() < 0.85 else rng.choice([OP_NTT, OP_INTT])
            kind = rng.random()
            if kind < 0.4:
                cmd = Cmd(op, dst=src, src_a=src)
            elif kind < 0.7:
                region = h.polys * m.span(h)
                cmd = Cmd(op, dst=self.handle_id(), src_a=src, create=1, dst_row=self.row(region))
            else:
                same = self.live(lambda d: d.set == h.set and d.level == h.level and
                                 d.p_present == h.p_present and d.polys == h.polys)
                cmd = Cmd(op, dst=rng.choice(same) if same and rng.random() < 0.9 else self.handle_id(),
                          src_a=src)
            return self.bench.add(cmd, error=error)
        if choice < 0.88:
            src_a = rng.choice(live)
            a = m.handles[src_a]
            shaped = self.live(lambda d: d.set == a.set and d.level == a.level and
                               d.p_present == a.p_present and d.eval == a.eval)
            src_b = rng.choice(shaped) if shaped and rng.random() < 0.9 else self.handle_id()
            b = m.handles.get(src_b, a)
            op = rng.choice([OP_ADD, OP_SUB, OP_MUL, OP_MAC] if a.eval else [OP_ADD, OP_SUB] * 4 + [OP_MUL])
            sel_a = rng.randint(1, a.polys) if rng.random() < 0.25 else 0
            sel_b = rng.randint(1, b.polys) if rng.random() < 0.25 else 0
            if sel_a == 0 and sel_b == 0 and a.polys != b.polys and rng.random() < 0.8:
                sel_b = rng.randint(1, b.polys)
            count = a.polys if sel_a == 0 else (b.polys if sel_b == 0 else 1)
            create = int(op != OP_MAC and rng.random() < 0.5)
            if create:
                cmd = Cmd(op, dst=self.handle_id(), src_a=src_a, src_b=src_b, sel_a=sel_a, sel_b=sel_b,
                          create=1, dst_row=self.row(count * m.span(a)))
            else:
                dsts = self.live(lambda d: d.set == a.set and d.level == a.level and
                                 d.p_present == a.p_present and d.eval == a.eval)
                dst = rng.choice(dsts) if dsts else self.handle_id()
                d = m.handles.get(dst)
                sel_d = 0
                if d is not None and count == 1 and d.polys > 1:
                    sel_d = rng.randint(1, d.polys)
                cmd = Cmd(op, dst=dst, src_a=src_a, src_b=src_b, sel_a=sel_a, sel_b=sel_b, sel_d=sel_d)
            return self.bench.add(cmd, error=error)
        if self.converts and rng.random() < 0.6:
            return self.convert(live, error)
        op = rng.choice([OP_KSW, OP_AUTO, OP_RESCALE, OP_TQSCALE, OP_MODUP, OP_MODDOWN])
        if op in (OP_KSW, OP_AUTO) and rng.random() < 0.7:
            return self.keyswitch(op, live, error)
        src = rng.choice(live) if rng.random() < 0.9 else self.handle_id()
        h = m.handles.get(src)
        t = m.sets[h.set].t if h is not None and rng.random() < 0.7 else rng.getrandbits(17)
        return self.bench.add(Cmd(op, dst=self.handle_id(), src_a=src, scratch=self.handle_id(),
                                  k=rng.randrange(1 << 12), t=t))


    def keyswitch(self, op, live, error):
        """A ksw or auto that passes its first checks most of the time."""
        rng, m, cfg = self.rng, self.bench.model, self.bench.cfg
        fitting = self.live(lambda h: not h.p_present and m.sets[h.set].p_count > 0)
        src = rng.choice(fitting or live)
        h = m.handles[src]
        info = m.sets[h.set]
        l = h.level
        alpha = rng.randint(1, l + 1)
        key_level = min(info.q_count, l + rng.randrange(3)) if rng.random() < 0.9 else l - 1
        key_level = max(key_level, 0)
        dnum = -(-key_level // alpha) if key_level else 0
        key = Key(stream=0x2000000 + 0x1000 * rng.randrange(8), seed=rng.getrandbits(256), dnum=dnum,
                  alpha=alpha, level=key_level, table=0x3000000, err=rng.random() < 0.05)
        if rng.random() < 0.05:
            key.dnum += 1
        group = rng.randint(1, min(3, cfg.group_max))
        window = max(1, min(group, -(-l // alpha)) - (1 if rng.random() < 0.1 else 0)) + rng.randrange(2)
        cmd = Cmd(op, dst=self.handle_id(), src_a=src, scratch=self.handle_id(), group=group, window=window,
                  dnum=dnum, addr=0x50000 + 64 * rng.randrange(16), k=rng.randrange(1, 2 << info.log_n, 2))
        r = cfg.rows_per_limb(max(info.log_n, 10))
        cmd.dst_row = self.row(2 * l * r)
        cmd.scratch_row = self.row(m.ksw_scratch_limbs(cmd, h) * r)
        return self.bench.add(cmd, error=error, key=key)

    def convert(self, live, error):
        """A conversion that fits its source most of the time."""
        rng, m, cfg = self.rng, self.bench.model, self.bench.cfg
        src = rng.choice(live)
        h = m.handles[src]
        info = m.sets[h.set]
        fitting = []                # (opcode, int form)
        if h.ext == EXT_A:
            if h.level == info.q_count:
                fitting.append((OP_TQSCALE, 1))
        elif h.p_present:
            fitting.append((OP_MODDOWN, 0))
            if h.level == info.q_count:
                fitting.append((OP_TQSCALE, 0))
        else:
            if info.p_count:
                fitting.append((OP_MODUP, 0))
            if info.a_count:
                fitting.append((OP_MODUP, 1))
            if h.level >= 2:
                fitting.append((OP_RESCALE, 0))
        if not fitting or rng.random() < 0.1:
            fitting = [(op, 0) for op in (OP_MODUP, OP_MODDOWN, OP_RESCALE, OP_TQSCALE)]
            if self.aux:
                fitting += [(OP_MODUP, 1), (OP_TQSCALE, 1), (OP_MODDOWN, 1)]
        op, int_form = rng.choice(fitting)
        limb = cfg.limb_rows(info.log_n)
        cmd = Cmd(op, dst=self.handle_id(), src_a=src, scratch=self.handle_id(),
                  t=info.t if rng.random() < 0.95 else rng.getrandbits(17), addr=self.addr(),
                  int_form=int_form)
        if self.aux:
            cmd.lift_e = rng.randint(16, 32) if rng.random() < 0.95 else rng.choice([15, 33])
        level, ext = m.result_shape(cmd, h, info)
        cmd.dst_row = self.row(h.polys * (level + m.ext_limbs(ext, info)) * limb)
        cmd.scratch_row = self.row(h.polys * max(1, m.scratch_limbs(cmd, h)) * limb)
        return self.bench.add(cmd, error=error)


async def random_run(dut, cfg_sel, seed, count, transforms=0.0, converts=0.0, keyswitches=0.0, aux=False):
    bench = await start(dut, cfg_sel, seed)
    rng = random.Random(seed * 7919)
    cfg = bench.cfg
    gen = Generator(bench, rng)
    gen.transforms = transforms
    gen.converts = converts
    gen.keyswitches = keyswitches
    gen.aux = aux
    bench.log_size = 4 if seed % 2 else 6
    if seed % 2:
        bench.cmd_base = 0x10000 - 64 * 5
        bench.cpl_base = 0x8000 - 16 * 3
    else:
        # rings that straddle the 4 MiB and 1 MiB lines, high in the address space
        bench.cmd_base = (1 << 40) + (1 << 22) - 64 * 5
        bench.cpl_base = (3 << 36) + (1 << 20) - 16 * 3
    bench.drd_ready_prob = 0.6
    bench.cwr_ready_prob = 0.6
    bench.cwr_latency = (1, 30)
    bench.cwr_fail = {n for n in range(count + 3) if rng.random() < 0.03}
    for unit in bench.units.values():
        unit.ready_prob = rng.choice([0.3, 0.7, 1.0])
        unit.delay = (1, rng.choice([4, 16, 40]))
    for s in range(3):
        log_n = rng.randint(10, min(cfg.log_n_max, 11 + s))
        q = rng.randint(1, min(4, cfg.limbs_max - 2))
        p = rng.randint(0, 2)
        a = rng.choice([0, 2, 3]) if aux else 0
        gen.params[s] = (log_n, q, p, a)
        add_basis(bench, s, log_n, q, p, t=rng.choice([257, 65537]), a=a)
    while len(bench.results) < count:
        gen.next()
    await bench.run(timeout=400 * count)
    bench.finish()
    statuses = {}
    for r in bench.results:
        statuses[r.status] = statuses.get(r.status, 0) + 1
    dut._log.info("%s seed %d: %d commands, statuses %s, max in flight %d, %d uops, "
                  "%d transform pairs overlapped, %d poisoned transforms ran",
                  cfg.name, seed, len(bench.results), statuses, bench.max_in_flight,
                  sum(u.accepted for u in bench.units.values()), *bench.passes())
    return bench


@cocotb.test()
async def test_random(dut):
    """Random command streams on every configuration."""
    clock(dut)
    for index, cfg_sel in enumerate(ALL):
        await random_run(dut, cfg_sel, SEED * 100 + index, 150)

@cocotb.test()
async def test_random_converts(dut):
    """Random streams with many basis conversions mixed into the other commands."""
    clock(dut)
    ran = ran_int = waits = skipped = 0
    for index, cfg_sel in enumerate(ALL):
        bench = await random_run(dut, cfg_sel, SEED * 100 + 70 + index, 150, converts=0.35, aux=True)
        ran += sum(1 for r in bench.results if r.cmd.opcode in CONVERT_OPS and r.status == ST_OK)
        ran_int += sum(1 for r in bench.results
                       if r.cmd.opcode in CONVERT_OPS and r.cmd.int_form and r.status == ST_OK)
        waits += bench.waits_checked
        skipped += bench.skipped
    dut._log.info("%d conversions ran clean (%d int forms), %d micro-operations with waits, %d skipped",
                  ran, ran_int, waits, skipped)
    check(ran > 0 and waits > 0 and skipped > 0, "conversions, waits or skipped micro-operations missing")


@cocotb.test()
async def test_random_transforms(dut):
    """Random streams with most commands transforms, so that they queue behind each other."""
    clock(dut)
    overlaps = ran = 0
    for index, cfg_sel in enumerate(ALL):
        bench = await random_run(dut, cfg_sel, SEED * 100 + 50 + index, 120, transforms=0.6)
        more, shadows = bench.passes()
        overlaps += more
        ran += shadows
    check(overlaps > 0 and ran > 0, f"{overlaps} overlapped transform pairs, {ran} poisoned transforms ran")

# -----------------------------------------------------------------------------
# Contexts, latency, throughput
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_contexts(dut):
    """Sixteen commands in flight at most, as many as the fetch window holds; conversions take
    only the eight contexts with constant slots, and a ninth conversion waits for the first to free."""
    clock(dut)
    bench = await start(dut, 2, SEED + 40)
    bench.units[UNIT_DMA_CT].delay = (200, 200)
    add_basis(bench, 0, 10, 1, 0)
    span = rows_of(bench, 0, 1, 0, 1)
    for k in range(20):
        bench.add(Cmd(OP_LOAD, dst=k, set=0, level=1, polys=1, dst_row=k * span, addr=0x10000 * (k + 1)))
    await bench.run(timeout=20000)
    bench.finish()
    check(bench.max_in_flight == 16, f"at most {bench.max_in_flight} contexts in flight")

    bench = await start(dut, 2, SEED + 41)
    bench.units[UNIT_BCONV].delay = (400, 400)
    add_basis(bench, 0, 10, 2, 1)
    span = rows_of(bench, 0, 1, 0, 1)
    wide = rows_of(bench, 0, 1, 1, 1)
    for k in range(2):
        bench.add(Cmd(OP_LOAD, dst=k, set=0, level=1, polys=1, dst_row=k * span, addr=0x10000 * (k + 1)))
    ups = [bench.add(Cmd(OP_MODUP, dst=8 + k, src_a=k % 2, dst_row=2 * span + k * wide,
                         addr=0x300000 + 0x1000 * k)) for k in range(10)]
    await bench.run(timeout=40000)
    bench.finish()
    check(all(r.ctx < 8 for r in ups), f"conversion contexts {[r.ctx for r in ups]}")
    ninth = ups[8]
    first_free = min(r.free_cycle for r in ups[:8])
    check(ninth.issue > first_free, "ninth conversion issued before a conversion context freed")
    check(ninth.issue <= first_free + 4, f"ninth conversion issued {ninth.issue - first_free} "
                                         f"cycles after a conversion context freed")


@cocotb.test()
async def test_free_before_retire(dut):
    """Finished commands behind a slow add free their contexts and wait to retire;
    a command that reads a failed load issues before that load retires and is POISONED."""
    clock(dut)
    for cfg_sel in ALL:
        bench = await start(dut, cfg_sel, SEED + 45 + cfg_sel)
        bench.units[UNIT_DMA_CT].delay = (20, 40)
        bench.units[UNIT_LANE].delay = (3000, 3000)
        add_basis(bench, 0, 10, 1, 0)
        span = rows_of(bench, 0, 1, 0, 1)
        bench.add(Cmd(OP_LOAD, dst=0, set=0, level=1, polys=1, dst_row=0, addr=0x10000))
        slow = bench.add(Cmd(OP_ADD, dst=1, src_a=0, src_b=0, create=1, dst_row=span))
        loads = [bench.add(Cmd(OP_LOAD, dst=k, set=0, level=1, polys=1, dst_row=k * span,
                               addr=0x10000 * (k + 1))) for k in range(2, 11)]
        failed = bench.add(Cmd(OP_LOAD, dst=11, set=0, level=1, polys=1, dst_row=11 * span, addr=0xC0000),
                           error=(0, ERR_MEM))
        reader = bench.add(Cmd(OP_STORE, src_a=11, addr=0x100000))
        store = bench.add(Cmd(OP_STORE, src_a=2, addr=0x110000))
        await bench.run(timeout=40000)
        bench.finish()
        check(failed.status == ST_MEM_ERROR and reader.status == ST_POISONED,
              f"statuses {failed.status}, {reader.status}")
        for r in loads + [failed, reader, store]:
            check(r.issue < slow.record_cycle, f"command {r.index} issued at {r.issue}, after the add "
                                               f"ahead of it retired at {slow.record_cycle}")
            check(r.record_cycle > slow.record_cycle, f"command {r.index} retired before the add")
        check(reader.issue > failed.free_cycle, "the reader issued before the failed load freed")
        dut._log.info("%s: add retired at %d, last issue at %d", bench.cfg.name, slow.record_cycle,
                      max(r.issue for r in loads + [failed, reader, store]))


@cocotb.test()
async def test_latency(dut):
    """Descriptor to issue under 16 cycles, one micro-operation per cycle, 64-cycle set switch."""
    clock(dut)
    for cfg_sel in range(4):
        bench = await start(dut, cfg_sel, SEED + 50 + cfg_sel)
        cfg = bench.cfg
        add_basis(bench, 0, 10, 2, 1)
        add_basis(bench, 1, cfg.log_n_max, 2, 0)
        bench.batch = 1
        span0 = rows_of(bench, 0, 2, 1, 1)
        bench.add(Cmd(OP_LOAD, dst=0, set=0, level=2, p_present=1, polys=3, dst_row=0, addr=0x10000))
        bench.add(Cmd(OP_ADD, dst=1, src_a=0, src_b=0, create=1, dst_row=3 * span0))
        await bench.run(timeout=20000)
        for r in bench.results:
            latency = r.issue - bench.beat_arrival[r.index]
            check(latency < 16, f"command {r.index}: descriptor to issue {latency} cycles")
        # one micro-operation per cycle into the lane queue
        lane = bench.results[-1]
        gaps = [b - a for a, b in zip(lane.offers, lane.offers[1:])]
        check(all(g == 1 for g in gaps), f"lane micro-operations not back to back: {gaps}")
        dut._log.info("%s: descriptor to issue %s cycles", cfg.name,
                      [r.issue - bench.beat_arrival[r.index] for r in bench.results])

        # A long transform on set 1, then a load on set 0: the load starts within 64 cycles
        bench.batch = None
        bench.units[UNIT_LANE].delay = (400, 400)
        span1 = rows_of(bench, 1, 2, 0, 1)
        bench.add(Cmd(OP_LOAD, dst=2, set=1, level=2, polys=1, dst_row=cfg.rows - span1, addr=0x100000))
        await bench.run(timeout=20000)
        a = bench.add(Cmd(OP_NTT, dst=2, src_a=2))
        b = bench.add(Cmd(OP_LOAD, dst=3, set=0, level=2, polys=1, dst_row=0, addr=0x200000))
        await bench.run(timeout=40000)
        bench.finish()
        gap = b.first_offer - a.first_offer
        check(0 < gap <= 64, f"load on another set started {gap} cycles after the transform")

        # the same unit: a sum on set 0 follows the transform on set 1 within 64 cycles
        bench.units[UNIT_LANE].delay = (40, 40)
        a = bench.add(Cmd(OP_INTT, dst=2, src_a=2))
        c = bench.add(Cmd(OP_ADD, dst=4, src_a=3, src_b=3, create=1, dst_row=span1))
        await bench.run(timeout=40000)
        bench.finish()
        shared = c.first_offer - a.offers[-1]
        check(0 < shared <= 64, f"sum on another set began {shared} cycles after the transform's last "
                                f"micro-operation")
        dut._log.info("%s: set switch across units %d cycles, on one unit %d cycles", cfg.name, gap, shared)

# -----------------------------------------------------------------------------
# Fetch errors, halt, idle, reset
# -----------------------------------------------------------------------------


@cocotb.test()
async def test_fetch_error(dut):
    """A failed descriptor read stops issue there; RESUME fetches it again."""
    clock(dut)
    for cfg_sel in (2, 1):
        bench = await start(dut, cfg_sel, SEED + 60 + cfg_sel)
        bench.drd_latency = (10, 40)
        bench.units[UNIT_DMA_CT].delay = (20, 40)
        add_basis(bench, 0, 10, 1, 0)
        span = rows_of(bench, 0, 1, 0, 1)
        for k in range(14):
            bench.add(Cmd(OP_LOAD, dst=k % 6, set=0, level=1, polys=1, dst_row=k * span, addr=0x10000 * k))
        bad = 6
        bench.drd_fail.add(bench.cmd_base + 64 * bad)
        await bench.run(until=lambda: bench.fetch_errors and bench.records_done >= bad, timeout=20000)
        await bench.idle_cycles(200)
        check(bench.fetch_errors and bench.fetch_errors[0][1] == bad,
              f"fetch errors {bench.fetch_errors}, expected index {bad}")
        check(bench.records_done == bad, f"{bench.records_done} retired while stopped at {bad}")
        check(len(bench.issues) == bad, f"{len(bench.issues)} issued while stopped at {bad}")
        check(int(dut.st_fetch_error.value) == 1, "FETCH_ERROR cleared by itself")
        bench.resume = 1
        await bench.run(timeout=20000)
        check(int(dut.st_fetch_error.value) == 0, "FETCH_ERROR still set after RESUME")
        # a second error, on the first descriptor of a read burst
        bench.drd_fail.add(bench.cmd_base + 64 * (len(bench.results) % bench.ring_entries()))
        first = len(bench.results)
        for k in range(6):
            bench.add(Cmd(OP_STORE, src_a=k % 6, addr=0x200000 + 0x10000 * k))
        await bench.run(until=lambda: len(bench.fetch_errors) == 2 and bench.records_done >= first,
                        timeout=20000)
        check(bench.fetch_errors[1][1] == first, f"second error index {bench.fetch_errors[1]}")
        await bench.idle_cycles(50)
        bench.resume = 1
        await bench.run(timeout=20000)
        bench.finish()


@cocotb.test()
async def test_halt_idle(dut):
    """HALT stops issue, in-flight commands retire, IDLE rises and holds until HALT clears."""
    clock(dut)
    bench = await start(dut, 0, SEED + 70)
    bench.units[UNIT_DMA_CT].delay = (30, 60)
    add_basis(bench, 0, 10, 1, 0)
    span = rows_of(bench, 0, 1, 0, 1)
    for k in range(20):
        bench.add(Cmd(OP_LOAD, dst=k % 8, set=0, level=1, polys=1, dst_row=k * span, addr=0x10000 * k))
    await bench.run(until=lambda: len(bench.issues) >= 6, timeout=20000)
    bench.halt = 1
    halted_at = bench.t
    bench.dma_hold_until = bench.t + 800
    drained = []
    bench.watch.append(lambda t: drained.append(t) if not drained and int(dut.st_in_flight.value) == 0 else None)
    await bench.run(until=lambda: int(dut.st_idle.value) == 1, timeout=20000)
    check(int(dut.st_in_flight.value) == 0, "IDLE with contexts in flight")
    check(drained and drained[0] < bench.dma_hold_until, "contexts outlasted the DMA traffic")
    check(bench.t > bench.dma_hold_until, f"IDLE at {bench.t} while the DMA had traffic until "
                                          f"{bench.dma_hold_until}")
    issued = len(bench.issues)
    idle_from = len(bench.idle_history)
    await bench.idle_cycles(300)
    check(all(bench.idle_history[idle_from - 1:]), "IDLE dropped while halted")
    check(len(bench.issues) == issued, "issue while halted")
    check(bench.records_done == issued, "records outstanding while idle")
    dut._log.info("halted at %d, idle after %d commands", halted_at, issued)
    bench.halt = 0
    await bench.idle_cycles(3)
    check(int(dut.st_idle.value) == 0, "IDLE held after HALT cleared")
    await bench.run(timeout=20000)
    bench.finish()
    await bench.idle_cycles(3)
    check(int(dut.st_drained.value) == 1, "DRAINED not set with the ring empty")
    bench.enable = 0
    await bench.idle_cycles(3)
    check(int(dut.st_drained.value) == 0, "DRAINED set with ENABLE low")


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset in the middle of traffic, then a clean run from sequence 0."""
    clock(dut)
    bench = await random_run_partial(dut)
    again = await start(dut, 2, SEED + 81)
    expansion_program(again)
    await again.run(timeout=40000)
    again.finish()
    check(again.records == len(again.results), "records after reset")


@cocotb.test()
async def test_random_keyswitch(dut):
    """Random streams with a third of ksw and auto commands, most of them running."""
    clock(dut)
    ran = 0
    for cfg_sel in [int(c) for c in os.environ.get("KSW_CFGS", "0123")]:
        bench = await random_run(dut, cfg_sel, SEED + 300 + cfg_sel, 100, keyswitches=0.35)
        ran += sum(1 for r in bench.results if r.key is not None and r.uops)
    check(ran > 0, "no key switch ran")
    dut._log.info("%d key switches ran", ran)


async def random_run_partial(dut):
    bench = await start(dut, 2, SEED + 80)
    rng = random.Random(SEED + 80)
    gen = Generator(bench, rng)
    for s in range(3):
        gen.params[s] = (10, 2, 1)
        add_basis(bench, s, 10, 2, 1)
    while len(bench.results) < 60:
        gen.next()
    await bench.run(until=lambda: bench.records_done >= 20, timeout=20000)
    return bench

# -----------------------------------------------------------------------------
# Directed: transforms behind transforms
# -----------------------------------------------------------------------------


def overlapped(a, b):
    return b.first_offer is not None and b.first_offer <= a.last_done


@cocotb.test()
async def test_transform_chains(dut):
    """A transform starts behind the transforms it conflicts with; other pairs still wait."""
    clock(dut)
    for cfg_sel in (0, 3):
        bench = await start(dut, cfg_sel, SEED + 90 + cfg_sel)
        bench.units[UNIT_LANE].delay = (30, 60)
        cfg = bench.cfg
        add_basis(bench, 0, 10, 2, 0)
        add_basis(bench, 1, 11, 1, 0)
        span = rows_of(bench, 0, 2, 0, 1)
        r = lambda k: k * span

        def load(dst, row, level=2, set_=0, eval_=0, polys=1):
            return bench.add(Cmd(OP_LOAD, dst=dst, set=set_, level=level, polys=polys, eval=eval_,
                                 dst_row=row, addr=0x10000 * (dst + 1)))

        for k in range(8):
            load(k, r(2 * k), polys=2 if k == 0 else 1, level=1 if k == 1 else 2)
        load(8, r(16), set_=1, level=1)
        load(14, r(28), eval_=1)
        bench.add(Cmd(OP_FENCE))
        pairs = []   # (first, second, overlap wanted)

        # in place, two limbs and two polynomials; then one limb
        a = bench.add(Cmd(OP_NTT, dst=0, src_a=0))
        pairs.append((a, bench.add(Cmd(OP_INTT, dst=0, src_a=0)), True))
        a = bench.add(Cmd(OP_NTT, dst=1, src_a=1))
        pairs.append((a, bench.add(Cmd(OP_INTT, dst=1, src_a=1)), True))
        # created destination, then in place on it; another N on overlapping rows
        a = bench.add(Cmd(OP_NTT, dst=9, src_a=2, create=1, dst_row=r(20)))
        pairs.append((a, bench.add(Cmd(OP_INTT, dst=9, src_a=9)), True))
        a = bench.add(Cmd(OP_NTT, dst=8, src_a=8))
        pairs.append((a, bench.add(Cmd(OP_NTT, dst=10, src_a=3, create=1, dst_row=r(16) + 1)), True))
        # out of place behind the writer of the source waits
        a = bench.add(Cmd(OP_NTT, dst=3, src_a=3))
        pairs.append((a, bench.add(Cmd(OP_INTT, dst=11, src_a=3, create=1, dst_row=r(22))), False))
        # element-wise after a transform and a transform after element-wise wait
        a = bench.add(Cmd(OP_NTT, dst=4, src_a=4))
        pairs.append((a, bench.add(Cmd(OP_ADD, dst=12, src_a=4, src_b=4, create=1, dst_row=r(24))), False))
        a = bench.add(Cmd(OP_ADD, dst=5, src_a=5, src_b=5))
        pairs.append((a, bench.add(Cmd(OP_NTT, dst=5, src_a=5)), False))
        bench.add(Cmd(OP_FENCE))

        # A failed writer poisons the transform behind it. The next one has two
        # writers of its source in flight, so it waits for the first.
        a = bench.add(Cmd(OP_NTT, dst=6, src_a=6), error=(1, ERR_ECC))
        b = bench.add(Cmd(OP_INTT, dst=6, src_a=6))
        c = bench.add(Cmd(OP_NTT, dst=6, src_a=6))
        store = bench.add(Cmd(OP_STORE, src_a=6, addr=0x200000))
        check((b.status, c.status, store.status) == (ST_POISONED,) * 3, "failure program")
        pairs += [(a, b, True), (a, c, False)]
        tainted = (b,)
        # Two writers of the source in flight, the first failing: wait until the
        # first has freed its context, then pass the second in place and run clean.
        bench.add(Cmd(OP_FENCE))
        a = bench.add(Cmd(OP_NTT, dst=13, src_a=7, create=1, dst_row=r(26)), error=(0, ERR_ECC))
        b = bench.add(Cmd(OP_INTT, dst=13, src_a=14))
        c = bench.add(Cmd(OP_NTT, dst=13, src_a=13))
        check(c.status == ST_OK, "rewritten source")
        pairs += [(a, b, True)]
        behind_two = (a, c)

        await bench.run(timeout=60000)
        bench.finish()
        for a, b, wanted in pairs:
            got = overlapped(a, b)
            check(got == wanted, f"{cfg.name}: commands {a.index} and {b.index} "
                                 f"{'overlapped' if got else 'did not overlap'}")
        for result in tainted:
            check(result.shadow_ran, f"command {result.index} did not start behind its failed writer")
        first, later = behind_two
        check(later.issue > first.free_cycle, f"{cfg.name}: command {later.index} issued at {later.issue}, "
                                              f"before command {first.index} freed at {first.free_cycle}")
        dut._log.info("%s: %d pairs as wanted, %d poisoned transforms started behind their writer",
                      cfg.name, len(pairs), len(tainted))

# -----------------------------------------------------------------------------
# Directed: basis conversions
# -----------------------------------------------------------------------------


def add_checked(bench, c, status, detail):
    """Add a command of a program and check the status and detail that the model gives it."""
    result = bench.add(c)
    check(result.status == status and result.detail == detail,
          f"program: command {result.index} (opcode {c.opcode:#x}) gives {result.status}/"
          f"{result.detail}, wanted {status}/{detail}")
    return result


def conversion_program(bench, polys, eval_, tag):
    """Load, modup, moddown, rescale and tqscale on one shape, in limbs of rows.

    Regions in limbs: A 0, B 2c, scratch 5c, C 0, D 9c, E 0. Each source is
    apart from its destination and from the scratch rows.
    """
    cfg = bench.cfg
    c = polys
    limb = cfg.rows_per_limb(10)
    at = lambda limbs: limbs * limb
    scratch = 40 + tag % 8
    out = []
    out.append(bench.add(Cmd(OP_LOAD, dst=1, set=0, level=2, polys=c, eval=eval_, dst_row=at(0),
                             addr=0x100000 + 0x40000 * tag)))
    out.append(bench.add(Cmd(OP_MODUP, dst=2, src_a=1, dst_row=at(2 * c), scratch=scratch,
                             scratch_row=at(5 * c), addr=0x300000 + 0x1000 * tag)))
    out.append(bench.add(Cmd(OP_MODDOWN, dst=3, src_a=2, dst_row=at(0), scratch=scratch,
                             scratch_row=at(5 * c))))
    if cfg.has_rescale:
        out.append(bench.add(Cmd(OP_RESCALE, dst=4, src_a=3, dst_row=at(9 * c), scratch=scratch,
                                 scratch_row=at(5 * c))))
    out.append(bench.add(Cmd(OP_TQSCALE, dst=5, src_a=2, dst_row=at(0), scratch=scratch,
                             scratch_row=at(5 * c), t=257)))
    # results keep their shapes: a store of each reads them back
    for handle in (2, 3, 4, 5) if cfg.has_rescale else (2, 3, 5):
        out.append(bench.add(Cmd(OP_STORE, src_a=handle, addr=0x800000 + 0x40000 * handle)))
    return out


@cocotb.test()
async def test_convert_expansion(dut):
    """modup, moddown, rescale and tqscale expand into their programs, both domains, 1 to 3 polynomials."""
    clock(dut)
    for cfg_sel in ALL:
        bench = await start(dut, cfg_sel, SEED + 100 + cfg_sel)
        for unit in bench.units.values():
            unit.ready_prob = 0.6
            unit.delay = (1, 12)
        bench.units[UNIT_BCONV].delay = (5, 40)
        add_basis(bench, 0, 10, 2, 1, t=257)
        tag = 0
        for polys in (1, 2, 3):
            for eval_ in (0, 1):
                results = conversion_program(bench, polys, eval_, tag)
                tag += 1
                bad = [(r.index, r.status, r.detail) for r in results if r.status != ST_OK]
                check(not bad, f"conversion program: {bad}")
        await bench.run(timeout=100000)
        bench.finish()
        check(bench.waits_checked > 0, "no micro-operation carried a wait")
        dut._log.info("%s: %d commands, %d lane, %d bconv, %d csr micro-operations, %d with waits",
                      bench.cfg.name, len(bench.results), bench.units[UNIT_LANE].accepted,
                      bench.units[UNIT_BCONV].accepted, bench.units[UNIT_CSR].accepted,
                      bench.waits_checked)


def convert_checks_program(bench):
    cfg = bench.cfg
    limb = cfg.rows_per_limb(10)
    at = lambda limbs: limbs * limb
    add_basis(bench, 0, 10, 3, 2, t=257)
    add_basis(bench, 1, 10, 2, 0, t=0)
    expect = []

    def cmd(c, status=ST_INVALID, detail=INV_NONE):
        result = add_checked(bench, c, status, detail)
        expect.append(result)
        return result

    def load(dst, row, level=3, p=0, polys=1, set_=0, eval_=0):
        return cmd(Cmd(OP_LOAD, dst=dst, set=set_, level=level, p_present=p, polys=polys, eval=eval_,
                       dst_row=row, addr=0x10000 * (dst + 1)), ST_OK)

    # 0: level 3, 2 polys; 1: with P; 2: level 1; 3: set without P; 4: level 2 with P
    load(0, at(0), polys=2)
    load(1, at(6), p=1)
    load(2, at(11), level=1, eval_=1)
    load(3, at(12), level=2, set_=1)
    load(4, at(14), level=2, p=1)
    free = at(18)
    top = cfg.rows

    # HANDLE, BUILD
    cmd(Cmd(OP_MODUP, dst=10, src_a=30, dst_row=free), detail=INV_HANDLE)
    cmd(Cmd(OP_MODDOWN, dst=10, src_a=31, dst_row=free), detail=INV_HANDLE)
    cmd(Cmd(OP_RESCALE, dst=10, src_a=32, dst_row=free), detail=INV_HANDLE)
    cmd(Cmd(OP_TQSCALE, dst=10, src_a=33, dst_row=free, t=257), detail=INV_HANDLE)
    if not cfg.has_rescale:
        cmd(Cmd(OP_RESCALE, dst=10, src_a=0, dst_row=free, scratch=11, scratch_row=at(24)),
            detail=INV_BUILD)
        cmd(Cmd(OP_RESCALE, dst=10, src_a=1, dst_row=free), detail=INV_BUILD)
    # SHAPE, ALIGN, LEVEL, T
    cmd(Cmd(OP_MODUP, dst=10, src_a=1, dst_row=free), detail=INV_SHAPE)
    cmd(Cmd(OP_MODUP, dst=10, src_a=3, dst_row=free), detail=INV_SHAPE)
    cmd(Cmd(OP_MODUP, dst=10, src_a=0, dst_row=free, addr=0x1008), detail=INV_ALIGN)
    cmd(Cmd(OP_MODDOWN, dst=10, src_a=0, dst_row=free), detail=INV_SHAPE)
    if cfg.has_rescale:
        cmd(Cmd(OP_RESCALE, dst=10, src_a=1, dst_row=free), detail=INV_SHAPE)
        cmd(Cmd(OP_RESCALE, dst=10, src_a=2, dst_row=free), detail=INV_LEVEL)
    cmd(Cmd(OP_TQSCALE, dst=10, src_a=1, dst_row=free, t=256), detail=INV_T)
    cmd(Cmd(OP_TQSCALE, dst=10, src_a=0, dst_row=free, t=257), detail=INV_SHAPE)
    cmd(Cmd(OP_TQSCALE, dst=10, src_a=4, dst_row=free, t=257), detail=INV_LEVEL)
    # REGION of dst, then of the scratch rows
    cmd(Cmd(OP_MODUP, dst=10, src_a=0, dst_row=top - at(10) + 1), detail=INV_REGION)
    cmd(Cmd(OP_MODUP, dst=10, src_a=0, dst_row=top - at(10), scratch=0, scratch_row=top), ST_OK)
    cmd(Cmd(OP_MODDOWN, dst=11, src_a=1, dst_row=free, scratch=12, scratch_row=top - at(3) + 1),
        detail=INV_REGION)
    cmd(Cmd(OP_MODDOWN, dst=11, src_a=1, dst_row=free, scratch=12, scratch_row=top - at(3)), ST_OK)
    cmd(Cmd(OP_TQSCALE, dst=11, src_a=1, dst_row=free, scratch=12, scratch_row=top - at(2) + 1, t=257),
        detail=INV_REGION)
    if cfg.has_rescale:
        cmd(Cmd(OP_RESCALE, dst=13, src_a=2, dst_row=free), detail=INV_LEVEL)
        load(5, at(20), level=2, eval_=1)
        cmd(Cmd(OP_RESCALE, dst=13, src_a=5, dst_row=free, scratch=14, scratch_row=top - at(2) + 1),
            detail=INV_REGION)
    # OVERLAP: dst against src_a, scratch against both, the scratch handle
    cmd(Cmd(OP_MODDOWN, dst=11, src_a=1, dst_row=at(10), scratch=12, scratch_row=at(24)),
        detail=INV_OVERLAP)
    cmd(Cmd(OP_MODDOWN, dst=11, src_a=1, dst_row=at(11), scratch=12, scratch_row=at(10)),
        detail=INV_OVERLAP)
    cmd(Cmd(OP_MODDOWN, dst=11, src_a=1, dst_row=at(11), scratch=12, scratch_row=at(13)),
        detail=INV_OVERLAP)
    cmd(Cmd(OP_MODDOWN, dst=11, src_a=1, dst_row=at(11), scratch=1, scratch_row=at(24)),
        detail=INV_OVERLAP)
    cmd(Cmd(OP_MODDOWN, dst=11, src_a=1, dst_row=at(11), scratch=11, scratch_row=at(24)),
        detail=INV_OVERLAP)
    cmd(Cmd(OP_MODDOWN, dst=11, src_a=1, dst_row=at(11), scratch=12, scratch_row=at(14)), ST_OK)
    # the result is created with the shape of the result, the scratch handle is gone
    cmd(Cmd(OP_STORE, src_a=11, addr=0x200000), ST_OK)
    cmd(Cmd(OP_STORE, src_a=12, addr=0x200000), detail=INV_HANDLE)
    cmd(Cmd(OP_MODDOWN, dst=14, src_a=11, dst_row=free), detail=INV_SHAPE)
    cmd(Cmd(OP_MODUP, dst=14, src_a=11, dst_row=at(24), addr=0x300000), ST_OK)
    cmd(Cmd(OP_MODDOWN, dst=15, src_a=14, dst_row=at(11), scratch=16, scratch_row=at(20)), ST_OK)
    cmd(Cmd(OP_STORE, src_a=16, addr=0x200000), detail=INV_HANDLE)
    # modup in the coefficient domain ignores its scratch fields
    cmd(Cmd(OP_MODUP, dst=17, src_a=15, dst_row=at(0), scratch=15, scratch_row=at(11)), ST_OK)
    cmd(Cmd(OP_STORE, src_a=15, addr=0x200000), ST_OK)
    # an invalid conversion poisons a resident destination
    cmd(Cmd(OP_MODDOWN, dst=17, src_a=0, dst_row=free), detail=INV_SHAPE)
    cmd(Cmd(OP_STORE, src_a=17, addr=0x200000), ST_POISONED)
    return expect


@cocotb.test()
async def test_convert_checks(dut):
    """Every check of the four conversions in order, with its detail byte, metadata and scratch handle."""
    clock(dut)
    for cfg_sel in ALL:
        bench = await start(dut, cfg_sel, SEED + 110 + cfg_sel)
        convert_checks_program(bench)
        await bench.run(timeout=60000)
        bench.finish()


def convert_errors_program(bench):
    for unit in bench.units.values():
        unit.delay = (4, 20)
        unit.ready_prob = 0.3
    cfg = bench.cfg
    limb = cfg.rows_per_limb(10)
    at = lambda limbs: limbs * limb
    add_basis(bench, 0, 10, 2, 1, t=257)

    def load(dst, row, p=0, eval_=0, error=None):
        return bench.add(Cmd(OP_LOAD, dst=dst, set=0, level=2, p_present=p, polys=2, eval=eval_,
                             dst_row=row, addr=0x10000 * (dst + 1)), error=error)

    results = []
    # csr fetch error of modup
    load(0, at(0), eval_=1)
    results.append(bench.add(Cmd(OP_MODUP, dst=1, src_a=0, dst_row=at(4), scratch=20,
                                 scratch_row=at(10), addr=0x40000), error=(0, ERR_MEM)))
    results.append(bench.add(Cmd(OP_STORE, src_a=1, addr=0x50000)))
    # basis conversion error of moddown, coefficient and evaluation domain
    load(2, at(14), p=1)
    results.append(bench.add(Cmd(OP_MODDOWN, dst=3, src_a=2, dst_row=at(20), scratch=21,
                                 scratch_row=at(24)), error=(1, ERR_MEM)))
    load(4, at(14), p=1, eval_=1)
    results.append(bench.add(Cmd(OP_MODDOWN, dst=5, src_a=4, dst_row=at(20), scratch=22,
                                 scratch_row=at(24)), error=(2, ERR_ECC)))
    results.append(bench.add(Cmd(OP_STORE, src_a=5, addr=0x50000)))
    # lane error of tqscale
    results.append(bench.add(Cmd(OP_TQSCALE, dst=6, src_a=4, dst_row=at(0), scratch=23,
                                 scratch_row=at(4), t=257), error=(1, ERR_ECC)))
    # a poisoned source: no micro-operation, dst poisoned, scratch handle gone
    load(7, at(24), p=1, error=(1, ERR_MEM))
    load(8, at(20))
    results.append(bench.add(Cmd(OP_TQSCALE, dst=9, src_a=7, dst_row=at(0), scratch=8,
                                 scratch_row=at(4), t=257)))
    results.append(bench.add(Cmd(OP_STORE, src_a=9, addr=0x50000)))
    results.append(bench.add(Cmd(OP_STORE, src_a=8, addr=0x50000)))
    # rewritten by a conversion that runs clean
    results.append(bench.add(Cmd(OP_MODUP, dst=9, src_a=0, dst_row=at(4), scratch=24,
                                 scratch_row=at(10), addr=0x40000)))
    results.append(bench.add(Cmd(OP_STORE, src_a=9, addr=0x50000)))
    want = [ST_MEM_ERROR, ST_POISONED, ST_MEM_ERROR, ST_ECC_ERROR, ST_POISONED, ST_ECC_ERROR,
            ST_POISONED, ST_POISONED, ST_INVALID, ST_OK, ST_OK]
    got = [r.status for r in results]
    check(got == want, f"error program statuses {got}, wanted {want}")
    check(not results[6].uops, "poisoned conversion expanded")
    units = [results[k].uops[results[k].error[0]][0] for k in (0, 2, 3, 5)]
    check(units == [UNIT_CSR, UNIT_BCONV, UNIT_BCONV, UNIT_LANE], f"errors planned on units {units}")


@cocotb.test()
async def test_convert_errors(dut):
    """Poisoned sources, csr fetch, bconv and lane errors of conversions, and skipped work."""
    clock(dut)
    for cfg_sel in ALL:
        bench = await start(dut, cfg_sel, SEED + 120 + cfg_sel)
        convert_errors_program(bench)
        await bench.run(timeout=100000)
        bench.finish()
        check(bench.skipped > 0, "no micro-operation was offered skipped")
        dut._log.info("%s: %d micro-operations offered skipped", bench.cfg.name, bench.skipped)


@cocotb.test()
async def test_convert_hazards(dut):
    """Scratch rows and the scratch handle order conversions against other commands."""
    clock(dut)
    for cfg_sel in (0, 3):
        bench = await start(dut, cfg_sel, SEED + 130 + cfg_sel)
        bench.units[UNIT_DMA_CT].delay = (30, 60)
        bench.units[UNIT_LANE].delay = (20, 40)
        bench.units[UNIT_BCONV].delay = (30, 60)
        cfg = bench.cfg
        limb = cfg.rows_per_limb(10)
        at = lambda limbs: limbs * limb
        add_basis(bench, 0, 10, 2, 1, t=257)
        load = lambda dst, row, eval_=0, p=0: bench.add(
            Cmd(OP_LOAD, dst=dst, set=0, level=2, p_present=p, polys=1, eval=eval_, dst_row=row,
                addr=0x10000 * (dst + 1)))
        load(0, at(0), eval_=1)
        load(1, at(2), p=1)
        bench.add(Cmd(OP_FENCE))
        pairs = []
        # a load into the scratch rows of a modup waits for it, and the modup for an earlier one
        a = bench.add(Cmd(OP_MODUP, dst=2, src_a=0, dst_row=at(6), scratch=20, scratch_row=at(10)))
        pairs.append((a, load(3, at(11)), True))
        a = load(4, at(13))
        pairs.append((a, bench.add(Cmd(OP_MODUP, dst=5, src_a=0, dst_row=at(16), scratch=21,
                                       scratch_row=at(12))), True))
        # a writer of the scratch handle orders the conversion
        a = load(22, at(20))
        pairs.append((a, bench.add(Cmd(OP_MODDOWN, dst=6, src_a=1, dst_row=at(24), scratch=22,
                                       scratch_row=at(26))), True))
        # rows apart: no order
        bench.add(Cmd(OP_FENCE))
        a = bench.add(Cmd(OP_MODDOWN, dst=7, src_a=1, dst_row=at(30), scratch=23, scratch_row=at(32)))
        pairs.append((a, load(8, at(36)), False))
        # modup in the coefficient domain claims no scratch rows
        bench.add(Cmd(OP_FENCE))
        load(9, at(40))
        bench.add(Cmd(OP_FENCE))
        a = bench.add(Cmd(OP_MODUP, dst=10, src_a=9, dst_row=at(42), scratch=11, scratch_row=at(46)))
        pairs.append((a, load(11, at(46)), False))
        for x, y, _ in pairs:
            check(x.status == ST_OK and y.status == ST_OK, f"hazard program {x.index} {y.index}")
        await bench.run(timeout=60000)
        bench.finish()
        for a, b, ordered in pairs:
            if ordered:
                check(b.first_offer > a.last_done, f"{a.index}->{b.index} not ordered")
            else:
                check(b.first_offer < a.last_done, f"independent commands {a.index} and {b.index} did "
                                                   f"not overlap ({b.first_offer} vs {a.last_done})")


# -----------------------------------------------------------------------------
# Directed: rescale by several primes
# -----------------------------------------------------------------------------


def rescale_case(bench, polys, eval_, level, drop, tag):
    """Load, rescale by drop primes and store the result, all on the rows from 0.

    Regions in limbs: source 0, dst c l, scratch c (2 l - d). Each case reuses
    the rows of the one before, so the scoreboard orders them.
    """
    cfg = bench.cfg
    c = polys
    limb = cfg.rows_per_limb(10)
    at = lambda limbs: limbs * limb
    d = drop or 1
    source = bench.add(Cmd(OP_LOAD, dst=1, set=0, level=level, polys=c, eval=eval_, dst_row=at(0),
                           addr=0x100000 + 0x40000 * tag))
    rescale = bench.add(Cmd(OP_RESCALE, dst=2, src_a=1, dst_row=at(c * level), scratch=40 + tag % 8,
                            scratch_row=at(c * (2 * level - d)), drop=drop))
    store = bench.add(Cmd(OP_STORE, src_a=2, addr=0x800000 + 0x40000 * tag))
    bad = [(r.index, r.status, r.detail) for r in (source, rescale, store) if r.status != ST_OK]
    check(not bad, f"rescale case c {c}, eval {eval_}, l {level}, drop {drop}: {bad}")
    check(bench.model.handles[2].level == level - d, "rescale result level")
    return rescale


def rescale_reference(bench, rescale):
    """The single-prime program, per unit, for the rescale just added."""
    model = bench.model
    reference = Result(-1, rescale.cmd)
    model.expand_convert(reference, rescale.cmd, model.handles[1], model.handles[2], single=True)
    return reference.uops


def per_unit(uops):
    return {unit: [uop for u, uop in uops if u == unit] for unit in (UNIT_LANE, UNIT_BCONV, UNIT_CSR)}


def slow_units(bench):
    for unit in bench.units.values():
        unit.ready_prob = 0.6
        unit.delay = (1, 12)
    bench.units[UNIT_BCONV].delay = (5, 40)


def rescale_counts(bench, rescales):
    lanes = sum(1 for r in rescales for unit, _ in r.uops if unit == UNIT_LANE)
    bconvs = sum(1 for r in rescales for unit, _ in r.uops if unit == UNIT_BCONV)
    return f"{len(rescales)} rescales, {lanes} lane and {bconvs} bconv micro-operations, " \
           f"{bench.waits_checked} with waits"


@cocotb.test()
async def test_rescale_single(dut):
    """A rescale with drop 0 or 1 expands into the program of one prime, both domains, 1 to 3 polynomials."""
    clock(dut)
    for cfg_sel in (0, 2):
        bench = await start(dut, cfg_sel, SEED + 150 + cfg_sel)
        watch = EngineWatch(bench)
        bench.watch.append(watch)
        slow_units(bench)
        add_basis(bench, 0, 10, 3, 1)
        rescales = []
        tag = 0
        for polys in (1, 2, 3):
            for eval_ in (0, 1):
                for drop in (0, 1):
                    rescale = rescale_case(bench, polys, eval_, 3, drop, tag)
                    tag += 1
                    check(per_unit(rescale.uops) == per_unit(rescale_reference(bench, rescale)),
                          f"c {polys}, eval {eval_}, drop {drop}: model differs from the single-prime program")
                    rescales.append(rescale)
        await bench.run(timeout=100000)
        bench.finish()
        watch.finish()
        dut._log.info("%s: %s", bench.cfg.name, rescale_counts(bench, rescales))


@cocotb.test()
async def test_rescale_composite(dut):
    """Rescales by d = 2, 3 and l - 1 primes in both domains for 1 to 3 polynomials, against slow units."""
    clock(dut)
    # W64 layout holds 32 limbs at N = 2^10, and a case takes c (3 l - 1)
    shapes = {
        0: [(c, 6, d) for c in (1, 2, 3) for d in (2, 3, 5)],
        2: [(c, 4, d) for c in (1, 2) for d in (2, 3)] + [(3, 3, 2)],
    }
    for cfg_sel in (0, 2):
        bench = await start(dut, cfg_sel, SEED + 160 + cfg_sel)
        watch = EngineWatch(bench)
        bench.watch.append(watch)
        slow_units(bench)
        add_basis(bench, 0, 10, 6 if cfg_sel == 0 else 4, 1)
        rescales = []
        tag = 0
        for polys, level, drop in shapes[cfg_sel]:
            for eval_ in (0, 1):
                rescales.append(rescale_case(bench, polys, eval_, level, drop, tag))
                tag += 1
        await bench.run(timeout=200000)
        bench.finish()
        watch.finish()
        check(bench.waits_checked > 0, "no micro-operation carried a wait")
        dut._log.info("%s: %s", bench.cfg.name, rescale_counts(bench, rescales))


@cocotb.test()
async def test_rescale_largest(dut):
    """A rescale of 3 polynomials from level 64 by 63 primes, up to 12,285 lane micro-operations, both domains."""
    clock(dut)
    bench = await start(dut, 0, SEED + 165)
    watch = EngineWatch(bench)
    bench.watch.append(watch)
    add_basis(bench, 0, 10, 64, 0)
    rescales = [rescale_case(bench, 3, eval_, 64, 63, eval_) for eval_ in (0, 1)]
    await bench.run(timeout=200000)
    bench.finish()
    watch.finish()
    dut._log.info("%s: %s", bench.cfg.name, rescale_counts(bench, rescales))


@cocotb.test()
async def test_rescale_checks(dut):
    """LEVEL at level d and drop 255, the scratch span l + d - 2 or l + d - 1, and BUILD on W32."""
    clock(dut)
    for cfg_sel in (0, 2, 3):
        bench = await start(dut, cfg_sel, SEED + 170 + cfg_sel)
        cfg = bench.cfg
        limb = cfg.rows_per_limb(10)
        at = lambda limbs: limbs * limb
        add_basis(bench, 0, 10, 4, 1)
        top = cfg.rows
        expect = []

        def cmd(c, status=ST_INVALID, detail=INV_NONE):
            result = add_checked(bench, c, status, detail)
            expect.append(result)
            return result

        for eval_ in (0, 1):
            cmd(Cmd(OP_LOAD, dst=0, set=0, level=3, polys=1, eval=eval_, dst_row=at(0), addr=0x10000), ST_OK)
            # the drop field of other commands is ignored
            cmd(Cmd(OP_MODUP, dst=13, src_a=0, dst_row=at(24), scratch=14, scratch_row=at(28), addr=0x300000,
                    drop=3), ST_OK)
            rescale = lambda drop, **fields: Cmd(OP_RESCALE, dst=10, src_a=0, dst_row=at(4), scratch=11,
                                                 drop=drop, **fields)
            if not cfg.has_rescale:
                cmd(rescale(2, scratch_row=at(8)), detail=INV_BUILD)
                continue
            cmd(rescale(3, scratch_row=at(8)), detail=INV_LEVEL)
            cmd(rescale(255, scratch_row=at(8)), detail=INV_LEVEL)
            # span 3 + 2 - 2 or 3 + 2 - 1 limbs: the last fitting row and one beyond
            span = at(3 + eval_)
            cmd(rescale(2, scratch_row=top - span + 1), detail=INV_REGION)
            cmd(rescale(2, scratch_row=top - span), ST_OK)
            cmd(Cmd(OP_STORE, src_a=10, addr=0x200000), ST_OK)
            # a load into the last scratch limb waits for the rescale
            cmd(rescale(2, scratch_row=at(8)), ST_OK)
            cmd(Cmd(OP_LOAD, dst=12, set=0, level=1, polys=1, dst_row=at(8) + span - limb, addr=0x20000), ST_OK)
        await bench.run(timeout=60000)
        bench.finish()
        check(all(r.record_cycle is not None for r in expect), "records missing")


@cocotb.test()
async def test_rescale_beside_basis(dut):
    """A basis on another set is walked while a rescale of 15 primes runs its program, which then resumes."""
    clock(dut)
    bench = await start(dut, 0, SEED + 180)
    watch = EngineWatch(bench)
    bench.watch.append(watch)
    slow_units(bench)
    bench.units[UNIT_LANE].delay = (10, 30)
    add_basis(bench, 0, 10, 16, 1)
    limb = bench.cfg.rows_per_limb(10)
    bench.add(Cmd(OP_LOAD, dst=1, set=0, level=16, polys=3, eval=1, dst_row=0, addr=0x100000))
    rescale = bench.add(Cmd(OP_RESCALE, dst=2, src_a=1, dst_row=48 * limb, scratch=40, scratch_row=51 * limb,
                            drop=15))
    check(rescale.status == ST_OK, "rescale program")
    await bench.run(until=lambda: rescale.issue is not None and bench.t >= rescale.issue + 300, timeout=20000)
    late = add_basis(bench, 1, 10, 2, 1)
    store = bench.add(Cmd(OP_STORE, src_a=2, addr=0x800000))
    check(late.status == ST_OK and store.status == ST_OK, "basis and store")
    await bench.run(timeout=400000)
    bench.finish()
    watch.finish()
    last_lane = max(rescale.unit_offers[UNIT_LANE])
    check(late.first_offer < last_lane,
          f"basis offered at {late.first_offer}, after the last lane work of the rescale at {last_lane}")
    check(watch.walk_beside, "the walker never pushed while the program ran")
    walked = watch.walk_beside[0]
    before = [c for c in watch.program_cycles if c < walked]
    after = [c for c in watch.program_cycles if c > watch.walk_beside[-1]]
    check(before and after, f"walker pushed at {walked}, program pushes {len(before)} before and "
                            f"{len(after)} after")
    dut._log.info("%s: basis issued %d cycles after the rescale, walked at %d with %d of %d program pushes "
                  "before it, last rescale lane work at %d", bench.cfg.name, late.issue - rescale.issue, walked,
                  len(before), len(rescale.uops), last_lane)


def overlap_program(bench):
    cfg = bench.cfg
    limb = cfg.rows_per_limb(10)
    at = lambda limbs: limbs * limb
    add_basis(bench, 0, 10, 2, 0)

    def cmd(c, status=ST_INVALID, detail=INV_OVERLAP):
        add_checked(bench, c, status, detail)

    def load(dst, row, eval_=1, polys=2):
        cmd(Cmd(OP_LOAD, dst=dst, set=0, level=2, polys=polys, eval=eval_, dst_row=row,
                addr=0x10000 * (dst + 1)), ST_OK, INV_NONE)

    # 0 at 0..4, 1 at 4..8, 2 at 8..12 (limbs), two polynomials each
    load(0, at(0))
    load(1, at(4))
    load(2, at(8))
    for op in (OP_ADD, OP_SUB, OP_MUL):
        # created over a shifted operand a, then b
        cmd(Cmd(op, dst=10, src_a=0, src_b=1, create=1, dst_row=at(1)))
        cmd(Cmd(op, dst=10, src_a=0, src_b=1, create=1, dst_row=at(5)))
        # exact in place on either operand, and rows apart
        cmd(Cmd(op, dst=0, src_a=0, src_b=1), ST_OK, INV_NONE)
        cmd(Cmd(op, dst=1, src_a=0, src_b=1), ST_OK, INV_NONE)
        cmd(Cmd(op, dst=10, src_a=0, src_b=1, create=1, dst_row=at(12)), ST_OK, INV_NONE)
        # selected polynomials: one polynomial of a written over another of it
        cmd(Cmd(op, dst=0, src_a=0, src_b=1, sel_a=1, sel_b=1, sel_d=2), ST_OK, INV_NONE)
        cmd(Cmd(op, dst=0, src_a=0, src_b=1, sel_a=2, sel_b=1, sel_d=2), ST_OK, INV_NONE)
        # a resident destination whose rows straddle an operand
        load(11, at(2))
        cmd(Cmd(op, dst=11, src_a=0, src_b=2))
        load(11, at(6))
        cmd(Cmd(op, dst=11, src_a=2, src_b=1))
    # mac: the destination is read as well, each operand still checked
    cmd(Cmd(OP_MAC, dst=2, src_a=0, src_b=1), ST_OK, INV_NONE)
    cmd(Cmd(OP_MAC, dst=2, src_a=2, src_b=1), ST_OK, INV_NONE)
    load(12, at(1))
    cmd(Cmd(OP_MAC, dst=12, src_a=0, src_b=2))
    load(12, at(5))
    cmd(Cmd(OP_MAC, dst=12, src_a=2, src_b=1))
    # transforms with a separate destination
    load(3, at(16), eval_=0)
    cmd(Cmd(OP_NTT, dst=13, src_a=3, create=1, dst_row=at(17)))
    cmd(Cmd(OP_NTT, dst=13, src_a=3, create=1, dst_row=at(14)))
    cmd(Cmd(OP_NTT, dst=13, src_a=3, create=1, dst_row=at(20)), ST_OK, INV_NONE)
    load(14, at(18), eval_=1)
    cmd(Cmd(OP_INTT, dst=3, src_a=14))
    # a separate handle on the same rows, and in place
    load(3, at(16), eval_=0)
    load(15, at(16), eval_=0)
    cmd(Cmd(OP_NTT, dst=15, src_a=3), ST_OK, INV_NONE)
    cmd(Cmd(OP_NTT, dst=3, src_a=3), ST_OK, INV_NONE)


@cocotb.test()
async def test_overlap(dut):
    """OVERLAP of each operand of add, sub, mul and mac and of transforms; exact in place stays legal."""
    clock(dut)
    for cfg_sel in (0, 2):
        bench = await start(dut, cfg_sel, SEED + 140 + cfg_sel)
        overlap_program(bench)
        await bench.run(timeout=60000)
        bench.finish()

# -----------------------------------------------------------------------------
# Directed: key switching and automorphisms
# -----------------------------------------------------------------------------


def ksw_key(l_key, alpha, tag, **fields):
    """A well-formed key record of level l_key and digits of alpha primes."""
    key = Key(stream=0x4000000 + 0x100000 * tag, seed=random.Random(tag).getrandbits(256),
              dnum=-(-l_key // alpha), alpha=alpha, level=l_key, table=0x8000000 + 0x1000000 * tag)
    for name, value in fields.items():
        setattr(key, name, value)
    return key


class KswPlan:
    """Rows of a source, its dst and scratch, one after the other."""

    def __init__(self, bench, set_=0):
        self.bench = bench
        self.set = set_
        self.row = 0
        self.tag = 0

    def limbs(self, count):
        info = self.bench.model.sets[self.set]
        first = self.row
        self.row += count * self.bench.cfg.rows_per_limb(info.log_n)
        return first

    def run(self, op, level, polys, eval_, alpha, key_level, group, window, dnum=None, error=None,
            key=None, k=5, src=None, beta=0, tprimes=0, error_at=None):
        """Load a source, then switch it; returns the key-switching result. beta and tprimes
        ask for a decomposed key; error_at (predicate, code) plants a unit error on the
        first micro-operation (unit, uop) of the program that the predicate selects."""
        bench, m = self.bench, self.bench.model
        self.tag += 1
        tag = self.tag
        if src is None:
            src = 1 + tag % 20
            bench.add(Cmd(OP_LOAD, dst=src, set=self.set, level=level, polys=polys, eval=eval_,
                          dst_row=self.limbs(polys * level), addr=0x100000 * tag))
        a = m.handles[src]
        dst = 30 + tag % 10
        scratch = 50 + tag % 10
        groups = 0x40000000 + 0x1000000 * tag if beta else 0
        key = key or ksw_key(key_level, alpha, tag, beta=beta, tprimes=tprimes, groups=groups)
        cmd = Cmd(op, dst=dst, src_a=src, scratch=scratch, dst_row=self.limbs(2 * level), group=group,
                  window=window, dnum=key.dnum if dnum is None else dnum, addr=0x10000 + 64 * tag, k=k,
                  tprimes=tprimes)
        probe = Cmd(op, group=group, window=window, tprimes=tprimes)
        cmd.scratch_row = self.limbs(m.ksw_scratch_limbs(probe, a))
        if error_at is not None:
            trial = copy.deepcopy(m).run(cmd, key=key)
            picked = [i for i, (unit, uop) in enumerate(trial.uops) if error_at[0](unit, uop)]
            check(picked, f"command {cmd}: no micro-operation for the planted error")
            error = (picked[0], error_at[1])
        return bench.add(cmd, error=error, key=key)


def ksw_shapes(bench):
    """Several shapes of ksw and auto; (op, l, c, eval, alpha, L, g, w)."""
    add_basis(bench, 0, 10, 8, 2, t=257)
    plan = KswPlan(bench)
    shapes = [
        (OP_KSW, 4, 1, 0, 4, 4, 1, 1),     # dnum 1
        (OP_KSW, 5, 2, 1, 1, 5, 2, 2),     # dnum = L, g < d with partial sums
        (OP_KSW, 7, 3, 0, 3, 8, 4, 3),     # L not divisible by alpha, g > d
        (OP_KSW, 1, 1, 1, 1, 3, 1, 1),     # l = 1: moddown right after the first Q limb
        (OP_KSW, 6, 2, 1, 2, 6, 2, 5),     # w > g
        (OP_AUTO, 3, 2, 1, 2, 4, 1, 1),    # auto, evaluation domain
        (OP_AUTO, 2, 3, 0, 1, 2, 2, 2),    # auto, coefficient domain
        (OP_AUTO, 4, 1, 0, 2, 8, 3, 2),    # auto, c = 1, g > d
    ]
    results = []
    for op, level, polys, eval_, alpha, key_level, group, window in shapes:
        results.append(plan.run(op, level, polys, eval_, alpha, key_level, group, window,
                                k=2 * level + 1 if op == OP_AUTO else 0))
    # back to back: each job waits for the last micro-operation of the one before
    for first, (op, level, polys, eval_, alpha, key_level, group, window) in zip(results[:3], shapes[:3]):
        results.append(plan.run(op, level, polys, eval_, alpha, key_level, group, window,
                                src=first.cmd.src_a & 0x3F))
    return results


@cocotb.test()
async def test_ksw_expansion(dut):
    """ksw and auto expand into the key-switching program, its waits and its stream events."""
    clock(dut)
    for cfg_sel in (0, 1):
        bench = await start(dut, cfg_sel, SEED + 200 + cfg_sel)
        for unit in bench.units.values():
            unit.ready_prob = 0.7
            unit.delay = (1, 10)
        bench.units[UNIT_BCONV].delay = (3, 20)
        bench.rrd_ready_prob = 0.5
        results = ksw_shapes(bench)
        bad = [(r.index, r.status, r.detail) for r in results if r.status != ST_OK]
        check(not bad, f"key-switching program: {bad}")
        await bench.run(timeout=400000)
        bench.finish()
        for result in results:
            streams = [u for unit, u in result.uops if unit in (UNIT_DMA_KEY, UNIT_PRNG)]
            check(len(streams) == 2 and all(s["_events"] == len(result.done_cycles[UNIT_DMA_KEY])
                                            for s in streams[:1]),
                  f"command {result.index}: stream events {[s['_events'] for s in streams]}")
        check(bench.programs_checked == len(results), f"{bench.programs_checked} programs checked for hazards")
        dut._log.info("%s: %d lane, %d bconv, %d auto, %d csr micro-operations, %d with waits, %d programs "
                      "without hazards", bench.cfg.name, bench.units[UNIT_LANE].accepted,
                      bench.units[UNIT_BCONV].accepted, bench.units[UNIT_AUTO].accepted,
                      bench.units[UNIT_CSR].accepted, bench.waits_checked, bench.programs_checked)


@cocotb.test()
async def test_ksw_small(dut):
    """One key switch of each domain on the layout builds."""
    clock(dut)
    for cfg_sel in (2, 3):
        bench = await start(dut, cfg_sel, SEED + 210 + cfg_sel)
        add_basis(bench, 0, 10, 3, 1, t=257)
        plan = KswPlan(bench)
        results = [plan.run(OP_KSW, 2, 1, 1, 1, 3, 1, 1)]
        plan.row = 0
        results.append(plan.run(OP_AUTO, 1, 1, 0, 1, 1, 1, 1, k=3))
        bad = [(r.index, r.status, r.detail) for r in results if r.status != ST_OK]
        check(not bad, f"key-switching program: {bad}")
        await bench.run(timeout=100000)
        bench.finish()


def ksw_checks_program(bench):
    cfg = bench.cfg
    add_basis(bench, 0, 10, 4, 1, t=257)
    add_basis(bench, 1, 10, 2, 0, t=0)
    limb = cfg.rows_per_limb(10)
    at = lambda limbs: limbs * limb
    expect = []

    def cmd(c, status=ST_INVALID, detail=INV_NONE, key=None):
        result = bench.add(c, key=key)
        check(result.status == status and result.detail == detail,
              f"program: command {result.index} gives {result.status}/{result.detail}, "
              f"wanted {status}/{detail}")
        expect.append(result)
        return result

    # 0: coefficient 2 polynomials at level 2; 1: with P; 2: set without P primes
    cmd(Cmd(OP_LOAD, dst=0, set=0, level=2, polys=2, dst_row=at(0), addr=0x1000), ST_OK)
    cmd(Cmd(OP_LOAD, dst=1, set=0, level=2, polys=1, p_present=1, dst_row=at(4), addr=0x2000), ST_OK)
    cmd(Cmd(OP_LOAD, dst=2, set=1, level=1, polys=1, dst_row=at(7), addr=0x3000), ST_OK)
    good = dict(dst=10, src_a=0, scratch=11, dst_row=at(8), scratch_row=at(12), group=1, window=1, dnum=2,
                addr=0x40000)
    fits = lambda **kw: Cmd(OP_KSW, **{**good, **kw})

    # first checks, in order
    cmd(fits(src_a=20), detail=INV_HANDLE)
    cmd(fits(src_a=20, group=0), detail=INV_HANDLE)
    cmd(Cmd(OP_AUTO, **{**good, "k": 6}), detail=INV_AUTO_K)
    cmd(Cmd(OP_AUTO, **{**good, "k": 2049, "group": 0}), detail=INV_AUTO_K)
    cmd(fits(src_a=1), detail=INV_SHAPE)
    cmd(fits(src_a=2, group=0), detail=INV_SHAPE)
    cmd(fits(group=0), detail=INV_WINDOW)
    cmd(fits(group=cfg.group_max + 1), detail=INV_WINDOW)
    cmd(fits(window=0, addr=0x40010), detail=INV_WINDOW)
    cmd(fits(addr=0x40010, dst_row=cfg.rows), detail=INV_ALIGN)
    cmd(fits(dst_row=cfg.rows - at(3)), detail=INV_REGION)
    cmd(fits(scratch_row=cfg.rows - at(14)), detail=INV_REGION)
    cmd(Cmd(OP_AUTO, **{**good, "k": 5, "scratch_row": cfg.rows - at(17)}), detail=INV_REGION)
    cmd(fits(dst_row=at(3)), detail=INV_OVERLAP)
    cmd(fits(scratch_row=at(2)), detail=INV_OVERLAP)
    cmd(fits(scratch_row=at(11)), detail=INV_OVERLAP)
    cmd(fits(scratch=0), detail=INV_OVERLAP)
    cmd(fits(scratch=10), detail=INV_OVERLAP)

    # record checks: no traffic after the record, dst poisoned
    key = lambda **kw: Key(**{**dict(dnum=2, alpha=1, level=2), **kw})
    cmd(fits(), detail=INV_DNUM, key=key(alpha=0))
    cmd(fits(), detail=INV_DNUM, key=key(level=0, dnum=0))
    cmd(fits(), detail=INV_DNUM, key=key(level=5, dnum=5))
    cmd(fits(), detail=INV_DNUM, key=key(dnum=3))
    cmd(fits(dnum=1), detail=INV_DNUM, key=key())
    cmd(fits(dnum=1), detail=INV_LEVEL, key=key(level=1, dnum=1))
    cmd(fits(group=2, window=1), detail=INV_WINDOW, key=key())
    cmd(fits(), ST_MEM_ERROR, key=key(err=True))
    cmd(Cmd(OP_STORE, src_a=10, addr=0x9000), ST_POISONED)
    # the record passes and the command runs
    cmd(fits(group=2, window=2), ST_OK, key=key())
    cmd(Cmd(OP_STORE, src_a=10, addr=0x9000), ST_OK)
    return expect


@cocotb.test()
async def test_ksw_checks(dut):
    """The checks of ksw and auto in order, the record checks with late INVALID, the record read error."""
    clock(dut)
    for cfg_sel in (0, 3):
        bench = await start(dut, cfg_sel, SEED + 220 + cfg_sel)
        bench.rrd_ready_prob = 0.5
        ksw_checks_program(bench)
        await bench.run(timeout=200000)
        bench.finish()


@cocotb.test()
async def test_ksw_errors(dut):
    """Unit errors inside a key switch: remaining work skipped, events returned, ctx_abort, dst poisoned."""
    clock(dut)
    for cfg_sel in (0, 1):
        bench = await start(dut, cfg_sel, SEED + 230 + cfg_sel)
        for unit in bench.units.values():
            unit.ready_prob = 0.7
        add_basis(bench, 0, 10, 6, 2, t=257)
        plan = KswPlan(bench)
        results = [
            plan.run(OP_KSW, 4, 2, 1, 2, 4, 1, 1, error=(0, ERR_MEM)),        # streamed half
            plan.run(OP_KSW, 3, 1, 0, 1, 3, 2, 2, error=(1, ERR_ECC)),        # regenerated half
            plan.run(OP_AUTO, 3, 2, 1, 1, 3, 3, 3, error=(9, ERR_ECC), k=7),  # a permutation
            plan.run(OP_KSW, 5, 3, 0, 2, 6, 2, 2, error=(40, ERR_MEM)),       # deep in the groups
        ]
        stores = [bench.add(Cmd(OP_STORE, src_a=r.cmd.dst, addr=0x900000 + 0x10000 * i))
                  for i, r in enumerate(results)]
        for result in results:
            check(result.status in (ST_MEM_ERROR, ST_ECC_ERROR), f"command {result.index}: {result.status}")
        for store in stores:
            check(store.status == ST_POISONED, f"store {store.index}: {store.status}")
        # a poisoned source retires POISONED without a record read
        poisoned = plan.run(OP_KSW, 4, 2, 0, 1, 4, 1, 1, src=results[0].cmd.dst)
        check(poisoned.status == ST_POISONED and poisoned.key is None, "poisoned source")
        await bench.run(timeout=400000)
        bench.finish()
        check(bench.skipped > 0 and bench.abort_checks > 0,
              f"{bench.skipped} skipped, {bench.abort_checks} abort checks")
        dut._log.info("%s: %d skipped micro-operations, %d cycles with ctx_abort checked", bench.cfg.name,
                      bench.skipped, bench.abort_checks)


@cocotb.test()
async def test_ksw_beside(dut):
    """An unrelated command issues while a key switch waits for its record and streams, and retires after it."""
    clock(dut)
    for cfg_sel in (0,):
        bench = await start(dut, cfg_sel, SEED + 240)
        add_basis(bench, 0, 10, 4, 1, t=257)
        bench.rrd_latency = (200, 300)
        plan = KswPlan(bench)
        ksw = plan.run(OP_KSW, 3, 2, 1, 1, 3, 2, 2)
        other = bench.add(Cmd(OP_LOAD, dst=60, set=0, level=1, polys=1, dst_row=plan.limbs(1), addr=0x7000000))
        check(ksw.status == ST_OK and other.status == ST_OK, "program")
        await bench.run(timeout=200000)
        bench.finish()
        check(other.issue < ksw.record_cycle_in,
              f"load issued at {other.issue}, record returned at {ksw.record_cycle_in}")
        check(other.last_done < ksw.last_done, "the load did not run beside the key switch")
        check(other.record_cycle > ksw.record_cycle, "records out of order")


@cocotb.test()
async def test_ksw_mid_program(dut):
    """A sum on other handles that issues while a key switch emits its program is pushed before its end."""
    clock(dut)
    for cfg_sel in (0, 1):
        bench = await start(dut, cfg_sel, SEED + 245)
        add_basis(bench, 0, 10, 8, 1, t=257)
        bench.units[UNIT_BCONV].delay = (60, 60)
        plan = KswPlan(bench)
        bench.add(Cmd(OP_LOAD, dst=61, set=0, level=1, polys=1, dst_row=plan.limbs(1), addr=0x7000000))
        ksw = plan.run(OP_KSW, 6, 2, 0, 1, 6, 1, 1)
        await bench.run(until=lambda: ksw.issue is not None and bench.t >= ksw.issue + 400, timeout=20000)
        other = bench.add(Cmd(OP_ADD, dst=62, src_a=61, src_b=61, create=1, dst_row=plan.limbs(1)))
        check(ksw.status == ST_OK and other.status == ST_OK, "program")
        await bench.run(timeout=400000)
        bench.finish()
        ksw_lane = ksw.unit_offers.get(UNIT_LANE, [])
        ksw_bconv = ksw.unit_offers.get(UNIT_BCONV, [])
        check(other.issue > ksw.issue + 400 and other.issue < ksw_bconv[-1],
              f"sum issued at {other.issue}, key switch issued at {ksw.issue}, last conversion {ksw_bconv[-1]}")
        check(other.first_offer < ksw_lane[-1],
              f"sum on the lanes at {other.first_offer}, after the last lane work of the key switch at "
              f"{ksw_lane[-1]}")
        dut._log.info("%s: sum issued %d cycles after the key switch, on the lanes at %d, key switch lane work "
                      "until %d", bench.cfg.name, other.issue - ksw.issue, other.first_offer, ksw_lane[-1])


@cocotb.test()
async def test_ksw_scratch_after_invalid(dut):
    """The scratch handle of a key switch that fails a record check is not resident afterwards."""
    clock(dut)
    bench = await start(dut, 0, SEED + 250)
    add_basis(bench, 0, 10, 4, 1, t=257)
    limb = bench.cfg.rows_per_limb(10)
    bench.add(Cmd(OP_LOAD, dst=0, set=0, level=2, polys=1, dst_row=0, addr=0x1000))
    bench.add(Cmd(OP_LOAD, dst=11, set=0, level=1, polys=1, dst_row=40 * limb, addr=0x2000))
    late = bench.add(Cmd(OP_KSW, dst=10, src_a=0, scratch=11, dst_row=4 * limb, scratch_row=8 * limb, group=1,
                         window=1, dnum=1, addr=0x40000), key=Key(dnum=1, alpha=1, level=1))
    store = bench.add(Cmd(OP_STORE, src_a=11, addr=0x9000))
    check(late.status == ST_INVALID and late.detail == INV_LEVEL and store.status == ST_INVALID
          and store.detail == INV_HANDLE, "program")
    await bench.run(timeout=20000)
    bench.finish()

# -----------------------------------------------------------------------------
# Directed: decomposed keys
# -----------------------------------------------------------------------------

# (op, set, l, c, eval, alpha, L, g, w, beta, r', k of auto)
KLSS_SHAPES = [
    (OP_KSW, 0, 6, 2, 1, 2, 6, 3, 3, 2, 5, 0),     # d = g = w = 3, four key groups, P group first
    (OP_KSW, 1, 3, 1, 0, 2, 4, 2, 2, 2, 2, 0),     # cut digit and cut Q group, w = d, coefficient
    (OP_KSW, 1, 2, 3, 1, 2, 2, 1, 2, 1, 2, 0),     # dnum 1, three key groups, c = 3
    (OP_AUTO, 1, 2, 2, 0, 1, 2, 2, 2, 1, 2, 3),    # auto, coefficient domain
    (OP_AUTO, 0, 4, 1, 1, 2, 5, 2, 3, 3, 3, 9),    # auto, beta dividing neither k nor l, 2w = 6 slots
    (OP_KSW, 0, 5, 3, 0, 3, 7, 4, 5, 4, 4, 0),     # g > d, w > d, beta > k, c = 3
]


# the shapes of ksw_shapes in the same fields, hybrid keys on set 0
HYBRID_SHAPES = [
    (OP_KSW, 0, 4, 1, 0, 4, 4, 1, 1, 0, 0, 0),
    (OP_KSW, 0, 5, 2, 1, 1, 5, 2, 2, 0, 0, 0),
    (OP_KSW, 0, 7, 3, 0, 3, 8, 4, 3, 0, 0, 0),
    (OP_KSW, 0, 1, 1, 1, 1, 3, 1, 1, 0, 0, 0),
    (OP_KSW, 0, 6, 2, 1, 2, 6, 2, 5, 0, 0, 0),
    (OP_AUTO, 0, 3, 2, 1, 2, 4, 1, 1, 0, 0, 7),
    (OP_AUTO, 0, 2, 3, 0, 1, 2, 2, 2, 0, 0, 5),
    (OP_AUTO, 0, 4, 1, 0, 2, 8, 3, 2, 0, 0, 9),
]


def klss_sets(bench):
    add_basis(bench, 0, 10, 8, 2, t=257, a=5)
    add_basis(bench, 1, 10, 4, 1, t=257, a=2)


def klss_run(plan, shape, **extra):
    op, set_, level, polys, eval_, alpha, key_level, group, window, beta, tprimes, k = shape
    plan.set = set_
    return plan.run(op, level, polys, eval_, alpha, key_level, group, window, beta=beta, tprimes=tprimes,
                    k=k, **extra)


def klss_streams(result):
    """A decomposed key streams both halves from memory in one stream and runs no generator."""
    streams = [(unit, uop) for unit, uop in result.uops if unit in (UNIT_DMA_KEY, UNIT_PRNG)]
    check(len(streams) == 1 and streams[0][0] == UNIT_DMA_KEY, f"command {result.index}: streams {streams}")
    check(streams[0][1]["_events"] == len(result.done_cycles.get(UNIT_DMA_KEY, [])),
          f"command {result.index}: {len(result.done_cycles.get(UNIT_DMA_KEY, []))} of "
          f"{streams[0][1]['_events']} stream events")
    check(UNIT_PRNG not in result.done_cycles, f"command {result.index}: generator events")


@cocotb.test()
async def test_klss_expansion(dut):
    """ksw and auto with decomposed keys expand into their program, waits and stream events, with a
    hybrid ksw after them on the same set and one at N = 2^11."""
    clock(dut)
    for cfg_sel in (0, 1):
        bench = await start(dut, cfg_sel, SEED + 400 + cfg_sel)
        for unit in bench.units.values():
            unit.ready_prob = 0.7
            unit.delay = (1, 10)
        bench.units[UNIT_BCONV].delay = (3, 20)
        bench.rrd_ready_prob = 0.5
        klss_sets(bench)
        add_basis(bench, 2, 11, 4, 2, t=257)
        plan = KswPlan(bench)
        decomposed = [klss_run(plan, shape) for shape in KLSS_SHAPES]
        plan.set = 0
        hybrid = [plan.run(OP_KSW, 5, 2, 1, 1, 5, 2, 2)]
        decomposed.append(klss_run(plan, KLSS_SHAPES[0], src=decomposed[0].cmd.src_a & 0x3F))
        plan.set = 2
        hybrid.append(plan.run(OP_KSW, 3, 2, 0, 1, 3, 2, 2))
        results = decomposed + hybrid
        bad = [(r.index, r.status, r.detail) for r in results if r.status != ST_OK]
        check(not bad, f"decomposed-key programs: {bad}")
        await bench.run(timeout=400000)
        bench.finish()
        for result in decomposed:
            klss_streams(result)
        check(bench.programs_checked == len(results), f"{bench.programs_checked} programs checked for hazards")
        dut._log.info("%s: %d lane, %d bconv, %d auto, %d csr micro-operations, %d with waits, %d programs "
                      "without hazards", bench.cfg.name, bench.units[UNIT_LANE].accepted,
                      bench.units[UNIT_BCONV].accepted, bench.units[UNIT_AUTO].accepted,
                      bench.units[UNIT_CSR].accepted, bench.waits_checked, bench.programs_checked)


@cocotb.test()
async def test_klss_small(dut):
    """Decomposed keys on the layout builds: three key groups with dnum 1 and c = 3 fill the 32 limbs
    of W64 layout at N = 2^10; the cut digit and the coefficient auto run on W32 layout."""
    clock(dut)
    for cfg_sel in (2, 3):
        bench = await start(dut, cfg_sel, SEED + 410 + cfg_sel)
        add_basis(bench, 1, 10, 4, 1, t=257, a=2)
        plan = KswPlan(bench)
        results = [klss_run(plan, KLSS_SHAPES[2])]
        check(cfg_sel == 3 or plan.row == bench.cfg.rows, f"rows used {plan.row}")
        if cfg_sel == 3:
            for shape in (KLSS_SHAPES[1], KLSS_SHAPES[3]):
                plan.row = 0
                results.append(klss_run(plan, shape))
        bad = [(r.index, r.status, r.detail) for r in results if r.status != ST_OK]
        check(not bad, f"decomposed-key programs: {bad}")
        await bench.run(timeout=200000)
        bench.finish()
        for result in results:
            klss_streams(result)
        check(bench.programs_checked == len(results), f"{bench.programs_checked} programs checked for hazards")


@cocotb.test()
async def test_klss_largest(dut):
    """The widest fields of a decomposed-key program: 16 digits in one group (2d = 32 stream digits),
    r' = 14 and beta = 2 for 126 key positions, w = 127 (a window of 254 slots)."""
    clock(dut)
    bench = await start(dut, 0, SEED + 420)
    add_basis(bench, 0, 10, 16, 2, t=257, a=14)
    plan = KswPlan(bench)
    result = plan.run(OP_KSW, 16, 2, 1, 1, 16, 16, 127, beta=2, tprimes=14)
    check(result.status == ST_OK, f"program: {result.status}/{result.detail}")
    stream = result.uops[0][1]
    check((stream["level"], stream["key_level"], stream["p_count"], stream["digits"], stream["window"]) ==
          (112, 112, 14, 32, 254), f"stream fields {stream}")
    slots = [uop["slot"] for unit, uop in result.uops if unit == UNIT_BCONV and uop["op"] == BOP_IP]
    check(len(slots) == 126 and max(slots) == 252, f"{len(slots)} inner products, largest slot {max(slots)}")
    await bench.run(timeout=400000)
    bench.finish()
    klss_streams(result)
    check(bench.programs_checked == 1, "program not checked for hazards")


def klss_checks_program(bench):
    cfg = bench.cfg
    add_basis(bench, 0, 10, 4, 1, t=257, a=2)
    add_basis(bench, 1, 10, 2, 1, t=257)
    limb = cfg.rows_per_limb(10)
    at = lambda limbs: limbs * limb
    top = cfg.rows // limb
    expect = []

    def cmd(c, status=ST_INVALID, detail=INV_NONE, key=None, error=None):
        result = bench.add(c, key=key, error=error)
        check(result.status == status and result.detail == detail,
              f"program: command {result.index} gives {result.status}/{result.detail}, "
              f"wanted {status}/{detail}")
        expect.append(result)
        return result

    # 0: coefficient, 2 polynomials at level 2; 1: with P; 2: on a set without auxiliary primes;
    # 3: evaluation domain for hoist; 4: poisoned
    cmd(Cmd(OP_LOAD, dst=0, set=0, level=2, polys=2, dst_row=at(0), addr=0x1000), ST_OK)
    cmd(Cmd(OP_LOAD, dst=1, set=0, level=2, polys=1, p_present=1, dst_row=at(4), addr=0x2000), ST_OK)
    cmd(Cmd(OP_LOAD, dst=2, set=1, level=1, polys=1, dst_row=at(7), addr=0x3000), ST_OK)
    cmd(Cmd(OP_LOAD, dst=3, set=0, level=2, polys=1, eval=1, dst_row=at(36), addr=0x4000), ST_OK)
    cmd(Cmd(OP_LOAD, dst=4, set=0, level=2, polys=1, eval=1, dst_row=at(46), addr=0x5000), ST_MEM_ERROR,
        error=(0, ERR_MEM))
    # the decomposed scratch of l = 2, k = 1, g = w = r' = 2 is 24 limbs, the hybrid one 20
    good = dict(dst=10, src_a=0, scratch=11, dst_row=at(8), scratch_row=at(12), group=2, window=2, dnum=2,
                addr=0x40000, tprimes=2)
    fits = lambda **kw: Cmd(OP_KSW, **{**good, **kw})
    key = lambda **kw: Key(**{**dict(stream=0x80000, dnum=2, alpha=1, level=2, table=0x100000, beta=1,
                                     tprimes=2, groups=0x200000), **kw})
    stop = key(tprimes=1)

    # first checks, in order
    cmd(fits(src_a=20, tprimes=3), detail=INV_HANDLE)
    cmd(Cmd(OP_AUTO, **{**good, "k": 6, "tprimes": 3}), detail=INV_AUTO_K)
    cmd(fits(src_a=1, tprimes=1), detail=INV_SHAPE)
    cmd(fits(tprimes=3), detail=INV_SHAPE)
    cmd(fits(tprimes=3, group=0, window=128), detail=INV_SHAPE)
    cmd(fits(src_a=2, tprimes=1, dst_row=at(40), scratch_row=at(12)), detail=INV_SHAPE)
    cmd(fits(group=0), detail=INV_WINDOW)
    cmd(fits(window=128), detail=INV_WINDOW)
    cmd(fits(window=128, addr=0x40010), detail=INV_WINDOW)
    cmd(fits(window=127, addr=0x40010), detail=INV_ALIGN)
    hybrid_wide = Cmd(OP_KSW, **{**good, "tprimes": 0, "window": 128})
    wide = bench.model.ksw_scratch_limbs(hybrid_wide, bench.model.handles[0]) + 12 > top
    cmd(hybrid_wide, detail=INV_REGION if wide else INV_DNUM, key=key(beta=0, tprimes=0, dnum=3))
    cmd(fits(scratch_row=at(top - 23)), detail=INV_REGION)
    cmd(fits(scratch_row=at(top - 24)), detail=INV_DNUM, key=stop)
    cmd(Cmd(OP_AUTO, **{**good, "k": 5, "scratch_row": at(top - 27)}), detail=INV_REGION)
    cmd(Cmd(OP_AUTO, **{**good, "k": 5, "scratch_row": at(top - 28)}), detail=INV_DNUM, key=stop)
    cmd(fits(dst_row=at(35)), detail=INV_OVERLAP)
    cmd(fits(dst_row=at(36), scratch_row=at(12)), detail=INV_DNUM, key=stop)
    cmd(fits(scratch=0), detail=INV_OVERLAP)

    # record checks: no traffic after the record, dst poisoned
    cmd(fits(), detail=INV_DNUM, key=key(beta=0, tprimes=0))
    cmd(fits(tprimes=0), detail=INV_DNUM, key=key())
    cmd(fits(), detail=INV_DNUM, key=key(tprimes=1))
    cmd(fits(), detail=INV_DNUM, key=key(beta=0))
    cmd(fits(tprimes=0), detail=INV_DNUM, key=key(tprimes=0))
    cmd(fits(), detail=INV_DNUM, key=key(beta=3))
    cmd(fits(group=1), detail=INV_WINDOW, key=key(beta=2))
    cmd(fits(), detail=INV_DNUM, key=key(alpha=0))
    cmd(fits(), detail=INV_DNUM, key=key(dnum=3))
    cmd(fits(dnum=1), detail=INV_DNUM, key=key())
    cmd(fits(dnum=1), detail=INV_DNUM, key=key(level=1, dnum=1, tprimes=1))
    cmd(fits(dnum=1), detail=INV_LEVEL, key=key(level=1, dnum=1))
    cmd(fits(dnum=1, group=1, window=1), detail=INV_LEVEL, key=key(level=1, dnum=1))
    cmd(fits(group=1), detail=INV_WINDOW, key=key())
    cmd(fits(window=1), detail=INV_WINDOW, key=key())
    cmd(fits(), ST_MEM_ERROR, key=key(err=True))
    cmd(Cmd(OP_STORE, src_a=10, addr=0x9000), ST_POISONED)

    # hoist takes hybrid records only; its descriptor has no T-prime byte
    hoist = lambda **kw: Cmd(OP_HOIST, **{**dict(dst=12, src_a=3, scratch=13, dst_row=at(38), scratch_row=at(44),
                                                 dnum=2, addr=0x48000), **kw})
    hybrid_key = Key(stream=0x80000, dnum=2, alpha=1, level=2, table=0x100000)
    cmd(hoist(), detail=INV_DNUM, key=key())
    cmd(hoist(), detail=INV_DNUM, key=Key(**{**hybrid_key.__dict__, "tprimes": 1}))
    cmd(hoist(), detail=INV_DNUM, key=Key(**{**hybrid_key.__dict__, "beta": 1}))
    cmd(hoist(tprimes=3), detail=INV_DNUM, key=Key(**{**hybrid_key.__dict__, "groups": 0x200000, "beta": 2}))
    cmd(hoist(src_a=4, tprimes=3), ST_POISONED)
    cmd(Cmd(OP_HROT, dst=14, src_a=3, src_b=12, scratch=15, dst_row=at(48), scratch_row=at(52), group=1,
            window=1, k=5, addr=0x48000, tprimes=2), ST_POISONED)

    # the record passes and the command runs
    cmd(fits(), ST_OK, key=key())
    cmd(Cmd(OP_STORE, src_a=10, addr=0x9000), ST_OK)

    # K' = (ceil(L / beta) + ceil(k / beta)) r' above 127, and 122 with the largest key level
    if cfg.limbs_max >= 64:
        add_basis(bench, 2, 10, 59, 2, t=257, a=3)
        cmd(Cmd(OP_LOAD, dst=5, set=2, level=2, polys=1, dst_row=at(100), addr=0x6000), ST_OK)
        large = dict(dst=16, src_a=5, scratch=17, dst_row=at(102), scratch_row=at(106), group=1, window=1, dnum=2,
                     addr=0x50000)
        deep = lambda tprimes: Key(stream=0x80000, dnum=2, alpha=30, level=59, table=0x100000, beta=1,
                                   tprimes=tprimes, groups=0x200000)
        cmd(Cmd(OP_KSW, **large, tprimes=3), detail=INV_DNUM, key=deep(3))
        result = cmd(Cmd(OP_KSW, **large, tprimes=2), ST_OK, key=deep(2))
        stream = result.uops[0][1]
        check((stream["key_level"], stream["digit_bytes"]) == (118, 122 * 1024 * cfg.word_bytes),
              f"stream fields {stream}")
    return expect


@cocotb.test()
async def test_klss_checks(dut):
    """The checks of ksw and auto with a T-prime byte in order, the record checks of decomposed keys with
    late INVALID, the record read error, and hoist with decomposed records."""
    clock(dut)
    for cfg_sel in (0, 3):
        bench = await start(dut, cfg_sel, SEED + 430 + cfg_sel)
        bench.rrd_ready_prob = 0.5
        klss_checks_program(bench)
        await bench.run(timeout=200000)
        bench.finish()


def nth(predicate, index):
    """Selects the index-th micro-operation of a program that predicate accepts."""
    seen = []

    def select(unit, uop):
        if predicate(unit, uop):
            seen.append(uop)
            return len(seen) == index + 1
        return False
    return select


@cocotb.test()
async def test_klss_errors(dut):
    """Unit errors inside decomposed-key programs: a group block, the key image, a digit block and a
    scratchpad word; remaining work skipped, stream events returned, dst poisoned."""
    clock(dut)
    for cfg_sel in (0, 3):
        bench = await start(dut, cfg_sel, SEED + 440 + cfg_sel)
        for unit in bench.units.values():
            unit.ready_prob = 0.7
        klss_sets(bench)
        plan = KswPlan(bench)
        small = KLSS_SHAPES[2]
        shapes = [KLSS_SHAPES[1], small, small, KLSS_SHAPES[3]] if cfg_sel == 3 else \
            [KLSS_SHAPES[0], KLSS_SHAPES[1], KLSS_SHAPES[4], KLSS_SHAPES[3]]
        group_table = lambda unit, uop: unit == UNIT_CSR and uop["addr"] >= 0x40000000
        plans = [
            (nth(group_table, 1), ERR_MEM),                                                    # group block
            (lambda unit, uop: unit == UNIT_DMA_KEY, ERR_MEM),                                 # key image
            (lambda unit, uop: unit == UNIT_CSR and not group_table(unit, uop), ERR_MEM),      # digit block
            (nth(lambda unit, uop: unit == UNIT_BCONV and uop["op"] == BOP_IP, 4), ERR_ECC),   # inner product
        ]
        results = []
        for shape, error_at in zip(shapes, plans):
            if cfg_sel == 3:
                plan.row = 0
            results.append(klss_run(plan, shape, error_at=error_at))
        stores = [bench.add(Cmd(OP_STORE, src_a=r.cmd.dst, addr=0x900000 + 0x10000 * i))
                  for i, r in enumerate(results)]
        for result, (_, code) in zip(results, plans):
            want = ST_MEM_ERROR if code == ERR_MEM else ST_ECC_ERROR
            check(result.status == want, f"command {result.index}: {result.status}")
        for store in stores:
            check(store.status == ST_POISONED, f"store {store.index}: {store.status}")
        await bench.run(timeout=400000)
        bench.finish()
        check(bench.skipped > 0 and bench.abort_checks > 0,
              f"{bench.skipped} skipped, {bench.abort_checks} abort checks")
        dut._log.info("%s: %d skipped micro-operations, %d cycles with ctx_abort checked", bench.cfg.name,
                      bench.skipped, bench.abort_checks)


def planted_faults(result):
    """Copies of a decomposed-key program with one deliberate test fault each, for the
    hazard checker to find: (name, micro-operations)."""
    uops = result.uops
    faults = []

    def plant(name, select, change):
        copied = copy.deepcopy(uops)
        picked = [i for i, (unit, uop) in enumerate(copied) if select(unit, uop)]
        if picked:
            change(copied, picked)
            faults.append((name, copied))

    def no_wait(copied, picked):
        copied[picked[0]][1].update(wait_unit=UNIT_NONE, wait_count=0)

    def early(copied, picked):
        copied[picked[0]][1]["wait_count"] -= 1

    bconv = lambda op: lambda unit, uop: unit == UNIT_BCONV and uop["op"] == op
    lane = lambda op: lambda unit, uop: unit == UNIT_LANE and uop["op"] == op
    waits = lambda on: lambda unit, uop: uop["wait_unit"] == on
    both = lambda *tests: lambda unit, uop: all(test(unit, uop) for test in tests)

    def no_last_wait(copied, picked):
        no_wait(copied, picked[-1:])

    to_t = lambda unit, uop: uop["tgt_first"] == uop["q_count"] + uop["p_count"]
    plant("digit extension without its transform wait", both(bconv(BOP_EXT), waits(UNIT_LANE), to_t), no_wait)
    plant("digit extension without its fetch", bconv(BOP_NOP), no_wait)
    plant("fetch waiting one conversion early", both(lambda unit, uop: unit == UNIT_CSR, waits(UNIT_BCONV)), early)
    # the moddown of the last P group already waits for the extension that the first reuse waits for
    moddown = max(uop["wait_count"] for unit, uop in uops if unit == UNIT_BCONV and uop["op"] == BOP_EXT_PQ)
    plant("accumulator reuse without its wait", both(bconv(BOP_IP), waits(UNIT_BCONV),
                                                     lambda unit, uop: uop["wait_count"] != moddown), no_wait)
    plant("group transform without its wait", both(lane(LOP_INTT), waits(UNIT_BCONV)), no_wait)
    plant("inner product before its limb-digits", both(bconv(BOP_NOP), waits(UNIT_DMA_KEY)), no_last_wait)
    plant("group extension without its transforms", both(bconv(BOP_EXT), waits(UNIT_LANE)), no_last_wait)
    plant("moddown without its P sums", bconv(BOP_EXT_PQ), no_wait)
    plant("fused step without its sums", both(lambda unit, uop: unit == UNIT_LANE and uop["op"] in
                                              (LOP_SMUL, LOP_FMS), waits(UNIT_BCONV)), no_wait)
    plant("inner product one slot off", bconv(BOP_IP),
          lambda copied, picked: copied[picked[1]][1].update(slot=(copied[picked[1]][1]["slot"] + 1) %
                                                             copied[picked[1]][1]["window"]))
    plant("wait on a later conversion", lambda unit, uop: unit == UNIT_CSR,
          lambda copied, picked: copied[picked[0]][1].update(wait_unit=UNIT_BCONV, wait_count=1))
    plant("extension of half 0 onto half 1", both(bconv(BOP_EXT), lambda unit, uop: uop["tgt_first"] == 0),
          lambda copied, picked: copied[picked[0]][1].update(dst_row=copied[picked[1]][1]["dst_row"]))
    plant("extension on the other constant slot", bconv(BOP_EXT),
          lambda copied, picked: copied[picked[0]][1].update(slot=1))

    # a window of 2d - 2 slots: the key stream of a position waits for its own inner product
    copied = copy.deepcopy(uops)
    narrow = copied[0][1]["window"] - 2
    if narrow >= 1 and copied[0][1]["window"] == copied[0][1]["digits"]:
        copied[0][1]["window"] = narrow
        n = 0
        for unit, uop in copied:
            if unit == UNIT_BCONV and uop["op"] == BOP_IP:
                uop.update(window=narrow, slot=(2 * uop["count"] * n) % narrow)
                n += 1
        faults.append(("window of 2d - 2 slots", copied))
    return faults


@cocotb.test()
async def test_klss_program_hazards(dut):
    """The expected decomposed-key and hybrid programs have no hazard, and the checker finds each
    deliberate fault planted in a copy of a decomposed-key program. No simulation runs."""
    programs = planted = 0
    for cfg_sel in ALL:
        cfg = CFGS[cfg_sel]
        model = Model(cfg)
        model.sets[0] = SetInfo(True, 10, 8, 2, 257, 5)
        model.sets[1] = SetInfo(True, 10, 4, 1, 257, 2)
        for shape in KLSS_SHAPES + HYBRID_SHAPES:
            op, set_, level, polys, eval_, alpha, key_level, group, window, beta, tprimes, k = shape
            if group > cfg.group_max:
                continue
            rows = cfg.rows_per_limb(10)
            model.handles[1] = Handle(set_, level, 0, eval_, polys, 0)
            key = ksw_key(key_level, alpha, 1, beta=beta, tprimes=tprimes, groups=0x40000000 if beta else 0)
            cmd = Cmd(op, dst=2, src_a=1, scratch=3, dst_row=polys * level * rows, group=group, window=window,
                      dnum=key.dnum, addr=0x10000, k=k, tprimes=tprimes, scratch_row=(polys + 2) * level * rows)
            if model.check(cmd) != INV_NONE:
                continue
            result = model.run(cmd, key=key)
            check(result.status == ST_OK, f"{cfg.name} {shape}: {result.status}/{result.detail}")
            hazards = ProgramHazards(cfg, result.uops, result.reads, result.writes,
                                     conversion_reads_first=not beta)
            check(not hazards.problems, f"{cfg.name} {shape}: {hazards.problems}")
            programs += 1
            if not beta:
                continue
            faults = planted_faults(result)
            check(len(faults) >= 10, f"{cfg.name} {shape}: {len(faults)} faults planted")
            planted += len(faults)
            for name, uops in faults:
                found = ProgramHazards(cfg, uops, result.reads, result.writes).problems
                check(found, f"{cfg.name} {shape}: the checker missed the fault '{name}'")
    dut._log.info("%d programs without hazards, %d planted faults found", programs, planted)

# -----------------------------------------------------------------------------
# Full micro-operation queues
# -----------------------------------------------------------------------------

QUEUES = {UNIT_AUTO: "u_queue_auto", UNIT_BCONV: "u_queue_bconv", UNIT_CSR: "u_queue_csr",
          UNIT_LANE: "u_queue_lane", UNIT_DMA_KEY: "u_queue_key", UNIT_PRNG: "u_queue_prng",
          UNIT_WALK: "u_queue_walk"}


class QueueWatch:
    """Cycles in which a queue of rp_cmd refused pushes (its RAM part held its depth)."""

    def __init__(self, bench, units):
        queues = bench.dut.g_dut[bench.cfg_sel].u_cmd.u_queues
        self.ready = {unit: getattr(queues, QUEUES[unit]).u_fifo.push_ready_o for unit in units}
        self.full = {unit: 0 for unit in units}
        bench.watch.append(self.sample)

    def sample(self, t):
        for unit, ready in self.ready.items():
            if not int(ready.value):
                self.full[unit] += 1


async def hold_until_full(bench, held, watch, target, limit):
    """Hold the units in held off until the queue of target has been full for a few cycles,
    or for limit cycles, then let them go and run every command to its record."""
    for unit in held:
        bench.units[unit].ready_prob = 0.0
    start = bench.t
    await bench.run(until=lambda: watch.full[target] >= 8 or bench.t - start >= limit)
    for unit in held:
        bench.units[unit].ready_prob = 1.0
    await bench.run(timeout=400000)
    bench.finish()
    bad = [(r.index, r.status, r.detail) for r in bench.results if r.status != ST_OK]
    check(not bad, f"commands that did not run clean: {bad}")


@cocotb.test()
async def test_queue_full_auto(dut):
    """An auto of 3 polynomials at 8 limbs queues 24 permutations behind a held automorphism unit."""
    clock(dut)
    bench = await start(dut, 0, SEED + 300)
    watch = QueueWatch(bench, [UNIT_AUTO])
    add_basis(bench, 0, 10, 8, 2, t=257)
    KswPlan(bench).run(OP_AUTO, 8, 3, 1, 2, 8, 1, 1, k=17)
    await hold_until_full(bench, [UNIT_AUTO], watch, UNIT_AUTO, 20000)
    check(watch.full[UNIT_AUTO] > 0, "the auto queue never filled")


@cocotb.test()
async def test_queue_full_bconv(dut):
    """A ksw of 8 digits in groups of 4 queues its conversion steps behind a held conversion array."""
    clock(dut)
    bench = await start(dut, 0, SEED + 301)
    watch = QueueWatch(bench, [UNIT_BCONV])
    add_basis(bench, 0, 10, 8, 2, t=257)
    KswPlan(bench).run(OP_KSW, 8, 2, 0, 1, 8, 4, 4)
    await hold_until_full(bench, [UNIT_BCONV], watch, UNIT_BCONV, 20000)
    check(watch.full[UNIT_BCONV] > 0, "the conversion queue never filled")


@cocotb.test()
async def test_queue_full_csr(dut):
    """A ksw of 12 digits in one group queues 12 digit fetches behind a held register unit."""
    clock(dut)
    bench = await start(dut, 0, SEED + 302)
    watch = QueueWatch(bench, [UNIT_CSR])
    add_basis(bench, 0, 10, 12, 2, t=257)
    plan = KswPlan(bench)
    bench.add(Cmd(OP_LOAD, dst=1, set=0, level=12, polys=1, dst_row=plan.limbs(12), addr=0x100000))
    # the basis load needs the register unit itself
    await bench.run(timeout=20000)
    plan.run(OP_KSW, 12, 1, 0, 1, 12, 12, 12, src=1)
    await hold_until_full(bench, [UNIT_CSR], watch, UNIT_CSR, 20000)
    check(watch.full[UNIT_CSR] > 0, "the register-unit queue never filled")


@cocotb.test()
async def test_queue_full_lane(dut):
    """Five adds of 2 polynomials at 60 limbs queue 600 walked lane micro-operations behind held lanes."""
    clock(dut)
    bench = await start(dut, 0, SEED + 303)
    watch = QueueWatch(bench, [UNIT_WALK])
    add_basis(bench, 0, 10, 60, 2, t=257)
    span = rows_of(bench, 0, 60, 0, 2)
    bench.add(Cmd(OP_LOAD, dst=1, set=0, level=60, polys=2, dst_row=0, addr=0x100000))
    bench.add(Cmd(OP_LOAD, dst=2, set=0, level=60, polys=2, dst_row=span, addr=0x200000))
    for index in range(5):
        bench.add(Cmd(OP_ADD, dst=3 + index, src_a=1, src_b=2, create=1, dst_row=(2 + index) * span))
    await hold_until_full(bench, [UNIT_LANE], watch, UNIT_WALK, 20000)
    check(watch.full[UNIT_WALK] > 0, "the walked lane queue never filled")


@cocotb.test()
async def test_queue_full_program_lane(dut):
    """Eight modups of 50 evaluation-domain limbs, each with its own scratch handle, queue their
    transforms behind held lanes, which fills the program lane queue, since walked commands no
    longer pass through it."""
    clock(dut)
    bench = await start(dut, 0, SEED + 306)
    watch = QueueWatch(bench, [UNIT_LANE])
    add_basis(bench, 0, 10, 50, 2, t=257)
    span = rows_of(bench, 0, 50, 0, 1)
    wide = rows_of(bench, 0, 50, 1, 1)
    bench.add(Cmd(OP_LOAD, dst=1, set=0, level=50, polys=1, eval=1, dst_row=0, addr=0x100000))
    for index in range(8):
        bench.add(Cmd(OP_MODUP, dst=8 + index, src_a=1, dst_row=span + index * wide,
                      scratch=20 + index, scratch_row=span + 8 * wide + index * wide,
                      addr=0x300000 + 0x1000 * index))
    await hold_until_full(bench, [UNIT_LANE], watch, UNIT_LANE, 15000)
    check(watch.full[UNIT_LANE] > 0, "the program lane queue never filled")


async def stream_bound(dut, held, seed):
    """Seven small ksws behind a held key stream unit: the conversion queue fills first.

    The conversion steps of a ksw from its first wait on held stream events onwards cannot leave the
    conversion queue, so it takes its 36 entries before six stream micro-operations wait.
    """
    clock(dut)
    bench = await start(dut, 0, seed)
    watch = QueueWatch(bench, [held, UNIT_BCONV])
    add_basis(bench, 0, 10, 8, 2, t=257)
    plan = KswPlan(bench)
    first = plan.run(OP_KSW, 1, 1, 0, 1, 1, 1, 1)
    for _ in range(6):
        plan.run(OP_KSW, 1, 1, 0, 1, 1, 1, 1, src=first.cmd.src_a & 0x3F)
    await hold_until_full(bench, [held], watch, UNIT_BCONV, 20000)
    check(watch.full[UNIT_BCONV] > 0, "the conversion queue did not fill behind the held stream unit")
    check(watch.full[held] == 0, f"the {QUEUES[held]} queue filled behind the held stream unit")


@cocotb.test()
async def test_queue_bound_key(dut):
    """Seven ksws behind a held key port fill the conversion queue and never the key queue."""
    await stream_bound(dut, UNIT_DMA_KEY, SEED + 304)


@cocotb.test()
async def test_queue_bound_prng(dut):
    """Seven ksws behind a held key generator fill the conversion queue and never the generator queue."""
    await stream_bound(dut, UNIT_PRNG, SEED + 305)

# -----------------------------------------------------------------------------
# Extension field and the int forms of modup and tqscale
# -----------------------------------------------------------------------------


def int_shape(cfg):
    """Q, k and k_a of the set: the layout builds hold 16 limbs and few rows."""
    return (3, 2, 3) if cfg.rows >= 8192 else (2, 1, 2)


def int_program(bench, polys, eval_, tag):
    """modup int of a loaded handle, tqscale int of the result, a transform and
    an add of the A handle in place, and a load and store of an A image.

    Regions in limbs: X 0, Y q c, scratch (q + k_a) c; the tqscale result
    goes to 0 and its scratch follows Y.
    """
    cfg = bench.cfg
    q, _, ka = int_shape(cfg)
    c = polys
    limb = cfg.rows_per_limb(10)
    at = lambda limbs: limbs * limb
    y = q * c
    scratch_row = (q + ka) * c + y
    scratch = 40 + tag % 8
    out = []
    out.append(bench.add(Cmd(OP_LOAD, dst=1, set=0, level=q, polys=c, eval=eval_, dst_row=at(0),
                             addr=0x100000 + 0x40000 * tag)))
    out.append(bench.add(Cmd(OP_MODUP, dst=2, src_a=1, dst_row=at(y), scratch=scratch,
                             scratch_row=at(scratch_row), addr=0x300000 + 0x10000 * tag, int_form=1,
                             lift_e=16 + 4 * tag % 17)))
    out.append(bench.add(Cmd(OP_TQSCALE, dst=3, src_a=2, dst_row=at(0), scratch=scratch,
                             scratch_row=at(scratch_row), addr=0x500000 + 0x10000 * tag, int_form=1, t=257)))
    out.append(bench.add(Cmd(OP_INTT if eval_ else OP_NTT, dst=2, src_a=2)))
    out.append(bench.add(Cmd(OP_ADD, dst=2, src_a=2, src_b=2)))
    out.append(bench.add(Cmd(OP_STORE, src_a=2, addr=0x800000 + 0x40000 * tag)))
    out.append(bench.add(Cmd(OP_STORE, src_a=3, addr=0xA00000 + 0x40000 * tag)))
    out.append(bench.add(Cmd(OP_LOAD, dst=4, set=0, level=2, p_present=0, ext_high=1, polys=c, eval=eval_,
                             dst_row=at(scratch_row), addr=0xC00000 + 0x40000 * tag)))
    out.append(bench.add(Cmd(OP_STORE, src_a=4, addr=0xE00000 + 0x40000 * tag)))
    return out, scratch_row + (q + 2 * ka) * c


@cocotb.test()
async def test_int_expansion(dut):
    """modup int and tqscale int expand into their programs in both domains; A limbs take the A primes."""
    clock(dut)
    for cfg_sel in ALL:
        bench = await start(dut, cfg_sel, SEED + 200 + cfg_sel)
        for unit in bench.units.values():
            unit.ready_prob = 0.6
            unit.delay = (1, 12)
        bench.units[UNIT_BCONV].delay = (5, 40)
        cfg = bench.cfg
        q, k, ka = int_shape(cfg)
        add_basis(bench, 0, 10, q, k, t=257, a=ka)
        tag = 0
        skipped = []
        for polys in (1, 2, 3):
            for eval_ in (0, 1):
                need = (q + (q + ka) + (q + 2 * ka)) * polys * cfg.rows_per_limb(10)
                if need > cfg.rows:
                    skipped.append((polys, eval_))
                    continue
                results, _ = int_program(bench, polys, eval_, tag)
                tag += 1
                bad = [(r.index, r.status, r.detail) for r in results if r.status != ST_OK]
                check(not bad, f"int program: {bad}")
        # the A primes follow the P primes in every lane micro-operation
        primes = sorted({u["prime"] for r in bench.results for unit, u in r.uops if unit == UNIT_LANE})
        check(q + k + ka - 1 in primes and all(p < q or p >= q + k for p in primes),
              f"lane primes {primes}, A primes from {q + k}")
        await bench.run(timeout=150000)
        bench.finish()
        dut._log.info("%s: %d commands, %d lane, %d bconv, %d csr micro-operations, %d with waits; "
                      "shapes (polys, eval) left out for the rows: %s",
                      cfg.name, len(bench.results), bench.units[UNIT_LANE].accepted,
                      bench.units[UNIT_BCONV].accepted, bench.units[UNIT_CSR].accepted,
                      bench.waits_checked, skipped)


def int_checks_program(bench):
    cfg = bench.cfg
    q, k, ka = int_shape(cfg)
    limb = cfg.rows_per_limb(10)
    at = lambda limbs: limbs * limb
    top = cfg.rows
    add_basis(bench, 0, 10, q, k, t=257, a=ka)
    add_basis(bench, 1, 10, q, k, t=257, a=0)

    def cmd(c, status=ST_INVALID, detail=INV_NONE):
        result = add_checked(bench, c, status, detail)
        return result

    def load(dst, row, level=q, ext=0, polys=1, set_=0, eval_=0, addr=None, status=ST_OK, detail=INV_NONE):
        return cmd(Cmd(OP_LOAD, dst=dst, set=set_, level=level, p_present=ext & 1, ext_high=ext >> 1,
                       polys=polys, eval=eval_, dst_row=row,
                       addr=0x10000 * (dst + 1) if addr is None else addr), status, detail)

    # load: ext 3 and A without an auxiliary base after LEVEL, before ALIGN
    load(20, at(0), ext=3, status=ST_INVALID, detail=INV_SHAPE)
    load(20, at(0), ext=3, addr=0x1008, status=ST_INVALID, detail=INV_SHAPE)
    load(20, at(0), ext=3, level=0, status=ST_INVALID, detail=INV_LEVEL)
    load(20, at(0), ext=2, set_=1, status=ST_INVALID, detail=INV_SHAPE)
    load(20, at(0), ext=2, addr=0x1008, status=ST_INVALID, detail=INV_ALIGN)
    load(20, top - at(q + ka) + 1, ext=2, status=ST_INVALID, detail=INV_REGION)

    # handles: 0 none, 1 P, 2 A, 3 A level 1, 4 none on set 1, 5 A evaluation domain
    rows_a = q + ka
    load(0, at(0))
    load(1, at(q), ext=1)
    load(2, at(2 * q + k), ext=2)
    load(3, at(2 * q + k + rows_a), ext=2, level=1)
    load(4, at(3 * q + k + rows_a + ka), set_=1)
    load(5, at(4 * q + k + rows_a + ka), ext=2, eval_=1)
    free = 5 * q + k + 2 * rows_a + ka

    # the int flag on any other opcode
    for opcode in (OP_LOAD, OP_STORE, OP_NTT, OP_ADD, OP_MODDOWN, OP_RESCALE, OP_KSW, OP_AUTO, OP_FENCE,
                   OP_HOIST, OP_HROT, OP_BASIS):
        cmd(Cmd(opcode, dst=21, src_a=0, src_b=0, dst_row=at(free), int_form=1), detail=INV_OPCODE)

    # modup int: HANDLE, SHAPE, EXP, ALIGN, REGION, OVERLAP
    modup = lambda **f: Cmd(OP_MODUP, **{**dict(dst=21, src_a=0, dst_row=at(free), scratch=22,
                                                 scratch_row=at(free + 2 * rows_a), addr=0x40000,
                                                 int_form=1, lift_e=20), **f})
    cmd(modup(src_a=30), detail=INV_HANDLE)
    cmd(modup(src_a=1, lift_e=0), detail=INV_SHAPE)
    cmd(modup(src_a=2, lift_e=0), detail=INV_SHAPE)
    cmd(modup(src_a=4, lift_e=0), detail=INV_SHAPE)
    for e in (0, 15, 33, 63):
        cmd(modup(lift_e=e, addr=0x40008), detail=INV_EXP)
    cmd(modup(addr=0x40008), detail=INV_ALIGN)
    cmd(modup(dst_row=top - at(rows_a) + 1), detail=INV_REGION)
    cmd(modup(dst_row=at(1)), detail=INV_OVERLAP)
    # the HPS form of the same command still wants P
    cmd(Cmd(OP_MODUP, dst=21, src_a=2, dst_row=at(free), addr=0x40000), detail=INV_SHAPE)
    for e in (16, 32):
        cmd(modup(lift_e=e), ST_OK)
    # dst has extension A and level l: tqscale int takes it, moddown does not
    cmd(Cmd(OP_MODDOWN, dst=23, src_a=21, dst_row=at(free + rows_a)), detail=INV_SHAPE)

    # tqscale int: HANDLE, T, SHAPE, LEVEL, ALIGN, REGION, OVERLAP
    tq = lambda **f: Cmd(OP_TQSCALE, **{**dict(dst=23, src_a=2, dst_row=at(free + rows_a), scratch=24,
                                               scratch_row=at(free + rows_a + q), addr=0x80000,
                                               int_form=1, t=257), **f})
    cmd(tq(src_a=31), detail=INV_HANDLE)
    cmd(tq(t=256, src_a=1), detail=INV_T)
    cmd(tq(src_a=1), detail=INV_SHAPE)
    cmd(tq(src_a=0), detail=INV_SHAPE)
    cmd(tq(src_a=3, addr=0x80008), detail=INV_LEVEL)
    cmd(tq(addr=0x80008), detail=INV_ALIGN)
    cmd(tq(scratch_row=top - at(ka) + 1), detail=INV_REGION)
    cmd(tq(src_a=5, scratch_row=top - at(q + 2 * ka) + 1), detail=INV_REGION)
    cmd(tq(scratch_row=at(2 * q + k + 1)), detail=INV_OVERLAP)
    cmd(tq(scratch=2), detail=INV_OVERLAP)
    cmd(tq(scratch=23), detail=INV_OVERLAP)
    cmd(Cmd(OP_TQSCALE, dst=23, src_a=2, dst_row=at(free + rows_a), scratch=24,
            scratch_row=at(free + rows_a + q), t=257), detail=INV_SHAPE)
    cmd(tq(), ST_OK)
    cmd(Cmd(OP_STORE, src_a=24, addr=0x200000), detail=INV_HANDLE)
    # the result has extension none at level Q: it adds to a loaded handle
    cmd(Cmd(OP_ADD, dst=25, src_a=23, src_b=0, create=1, dst_row=at(free + 2 * rows_a)), ST_OK)

    # A is taken by no other conversion and by no key switch
    cmd(Cmd(OP_MODDOWN, dst=26, src_a=2, dst_row=at(free)), detail=INV_SHAPE)
    if cfg.has_rescale:
        cmd(Cmd(OP_RESCALE, dst=26, src_a=2, dst_row=at(free)), detail=INV_SHAPE)
    cmd(Cmd(OP_TQSCALE, dst=26, src_a=2, dst_row=at(free), t=257), detail=INV_SHAPE)
    cmd(Cmd(OP_KSW, dst=26, src_a=2, dst_row=at(free), group=1, window=1), detail=INV_SHAPE)
    cmd(Cmd(OP_AUTO, dst=26, src_a=2, dst_row=at(free), group=1, window=1, k=3), detail=INV_SHAPE)
    cmd(Cmd(OP_HOIST, dst=26, src_a=2, dst_row=at(free), dnum=1), detail=INV_SHAPE)
    cmd(Cmd(OP_HROT, dst=26, src_a=2, src_b=0, dst_row=at(free), group=1, window=1, k=3), detail=INV_SHAPE)

    # element-wise operands and destinations match in extension
    cmd(Cmd(OP_ADD, dst=26, src_a=2, src_b=0, create=1, dst_row=at(free)), detail=INV_SHAPE)
    cmd(Cmd(OP_SUB, dst=26, src_a=1, src_b=2, create=1, dst_row=at(free)), detail=INV_SHAPE)
    cmd(Cmd(OP_ADD, dst=0, src_a=2, src_b=2), detail=INV_SHAPE)
    cmd(Cmd(OP_ADD, dst=26, src_a=2, src_b=2, create=1, dst_row=at(free)), ST_OK)
    cmd(Cmd(OP_SUB, dst=26, src_a=26, src_b=2), ST_OK)
    # transforms: create keeps A, an existing dst must match
    cmd(Cmd(OP_NTT, dst=27, src_a=2, create=1, dst_row=at(free + rows_a)), ST_OK)
    cmd(Cmd(OP_INTT, dst=1, src_a=27), detail=INV_SHAPE)
    cmd(Cmd(OP_MUL, dst=28, src_a=27, src_b=5, create=1, dst_row=at(0)), ST_OK)
    cmd(Cmd(OP_INTT, dst=26, src_a=27), ST_OK)
    # an invalid int command poisons a resident destination
    cmd(modup(dst=26, src_a=2), detail=INV_SHAPE)
    cmd(Cmd(OP_STORE, src_a=26, addr=0x200000), ST_POISONED)
    cmd(Cmd(OP_STORE, src_a=21, addr=0x200000), ST_OK)


@cocotb.test()
async def test_int_checks(dut):
    """Extension and int-form checks of every command class, in order, with their detail bytes."""
    clock(dut)
    for cfg_sel in ALL:
        bench = await start(dut, cfg_sel, SEED + 210 + cfg_sel)
        int_checks_program(bench)
        await bench.run(timeout=80000)
        bench.finish()


@cocotb.test()
async def test_int_errors(dut):
    """Table read, conversion and lane errors of the int forms poison their destination."""
    clock(dut)
    for cfg_sel in ALL:
        bench = await start(dut, cfg_sel, SEED + 220 + cfg_sel)
        for unit in bench.units.values():
            unit.delay = (4, 20)
            unit.ready_prob = 0.3
        cfg = bench.cfg
        q, k, ka = int_shape(cfg)
        at = lambda limbs: limbs * cfg.rows_per_limb(10)
        add_basis(bench, 0, 10, q, k, t=257, a=ka)
        results = []
        bench.add(Cmd(OP_LOAD, dst=0, set=0, level=q, polys=1, eval=1, dst_row=at(0), addr=0x10000))
        results.append(bench.add(Cmd(OP_MODUP, dst=1, src_a=0, dst_row=at(q), scratch=20, scratch_row=at(3 * q + ka),
                                     addr=0x40000, int_form=1, lift_e=24), error=(0, ERR_MEM)))
        results.append(bench.add(Cmd(OP_STORE, src_a=1, addr=0x50000)))
        results.append(bench.add(Cmd(OP_MODUP, dst=1, src_a=0, dst_row=at(q), scratch=20, scratch_row=at(3 * q + ka),
                                     addr=0x40000, int_form=1, lift_e=24)))
        results.append(bench.add(Cmd(OP_TQSCALE, dst=2, src_a=1, dst_row=at(2 * q + ka), scratch=21,
                                     scratch_row=at(3 * q + ka), addr=0x60000, int_form=1, t=257),
                                 error=(1, ERR_MEM)))
        results.append(bench.add(Cmd(OP_TQSCALE, dst=2, src_a=1, dst_row=at(2 * q + ka), scratch=21,
                                     scratch_row=at(3 * q + ka), addr=0x60000, int_form=1, t=257),
                                 error=(3 + q + ka, ERR_ECC)))
        results.append(bench.add(Cmd(OP_STORE, src_a=2, addr=0x50000)))
        want = [ST_MEM_ERROR, ST_POISONED, ST_OK, ST_MEM_ERROR, ST_ECC_ERROR, ST_POISONED]
        got = [r.status for r in results]
        check(got == want, f"int error program statuses {got}, wanted {want}")
        units = [results[i].uops[results[i].error[0]][0] for i in (0, 3, 4)]
        check(units == [UNIT_CSR, UNIT_CSR, UNIT_BCONV], f"errors planned on units {units}")
        await bench.run(timeout=100000)
        bench.finish()

# -----------------------------------------------------------------------------
# Partitioned sets
# -----------------------------------------------------------------------------


def share(tiles, q_first, q_count, q_max, p_first=0, p_count=0, p_max=0):
    """Set information of a partitioned set as this tile holds it."""
    return dict(tiles=tiles, own_q_first=q_first, own_q_count=q_count, own_p_first=p_first,
                own_p_count=p_count, q_share_max=q_max, p_share_max=p_max)


def add_part_basis(bench, set_, log_n, q, p, part, a=0):
    return bench.add(Cmd(OP_BASIS, set=set_, addr=0x40000 + 0x8000 * set_), basis=("ok", log_n, q, p, 0, a, part))


@cocotb.test()
async def test_part_walks(dut):
    """Loads, stores, transforms and element-wise commands on partitioned sets walk own limbs with their own
    primes, with uneven Q and P shares, a handle with no own limb and an empty Q share."""
    clock(dut)
    for cfg_sel in ALL:
        bench = await start(dut, cfg_sel, SEED + 700 + cfg_sel)
        limb = bench.cfg.rows_per_limb(10)
        at = lambda limbs: limbs * limb
        # Q 7 as 3, 3, 1 with this tile the second; P 2 as 1, 1, 0
        add_part_basis(bench, 0, 10, 7, 2, share(3, 3, 3, 3, 1, 1, 1))
        # this tile holds Q primes 0 and 1 of 2, 5, 1 and no P prime
        add_part_basis(bench, 1, 10, 8, 1, share(3, 0, 2, 5, 1, 0, 1))
        # an empty Q share
        add_part_basis(bench, 2, 10, 4, 0, share(2, 4, 0, 4))
        # largest shares: 4 limbs per polynomial on set 0, 5 on set 1 and 4 on set 2
        cmds = [
            Cmd(OP_LOAD, dst=1, set=0, level=5, polys=2, p_present=1, dst_row=at(0), addr=0x100000),
            Cmd(OP_LOAD, dst=2, set=0, level=5, polys=2, p_present=1, dst_row=at(8), addr=0x140000),
            Cmd(OP_NTT, dst=3, src_a=1, create=1, dst_row=at(16)),
            Cmd(OP_NTT, dst=4, src_a=2, create=1, dst_row=at(24)),
            Cmd(OP_ADD, dst=3, src_a=3, src_b=4),
            Cmd(OP_STORE, src_a=3, addr=0x160000),
            Cmd(OP_LOAD, dst=5, set=0, level=2, polys=1, dst_row=at(0), addr=0x180000),
            Cmd(OP_NTT, dst=5, src_a=5),
            Cmd(OP_STORE, src_a=5, addr=0x1C0000),
            Cmd(OP_LOAD, dst=6, set=1, level=6, polys=2, eval=1, dst_row=at(0), addr=0x200000),
            Cmd(OP_LOAD, dst=7, set=1, level=6, polys=1, eval=1, dst_row=at(10), addr=0x240000),
            Cmd(OP_MUL, dst=8, src_a=6, src_b=7, sel_b=1, create=1, dst_row=at(16)),
            Cmd(OP_SUB, dst=8, src_a=8, src_b=6, sel_a=2, sel_b=1, sel_d=2),
            Cmd(OP_STORE, src_a=8, addr=0x280000),
            Cmd(OP_LOAD, dst=9, set=2, level=3, polys=2, dst_row=at(0), addr=0x2C0000),
            Cmd(OP_NTT, dst=9, src_a=9),
            Cmd(OP_STORE, src_a=9, addr=0x300000),
        ]
        for cmd in cmds:
            result = bench.add(cmd)
            check(result.status == ST_OK, f"{bench.cfg.name}: command {result.index} {result.status}/{result.detail}")
        walked = sum(len(r.uops) for r in bench.results)
        await bench.run(timeout=50000)
        bench.finish()
        dut._log.info("%s: %d own-limb micro-operations", bench.cfg.name, walked)


@cocotb.test()
async def test_part_checks(dut):
    """On a partitioned set the forms it does not run fail SHAPE in the place of their SHAPE check, and the
    region and footprint checks take the largest shares, not the own ones."""
    clock(dut)
    for cfg_sel in ALL:
        bench = await start(dut, cfg_sel, SEED + 710 + cfg_sel)
        cfg = bench.cfg
        limb = cfg.rows_per_limb(10)
        limbs_total = cfg.rows // limb
        add_part_basis(bench, 0, 10, 6, 2, share(2, 0, 2, 4, 0, 1, 1), a=2)
        bench.add(Cmd(OP_LOAD, dst=1, set=0, level=4, polys=1, dst_row=0, addr=0x100000))
        bench.add(Cmd(OP_LOAD, dst=2, set=0, level=4, polys=1, p_present=1, dst_row=8 * limb, addr=0x140000))
        cases = [
            (Cmd(OP_LOAD, dst=3, set=0, level=2, polys=1, ext_high=1, dst_row=16 * limb, addr=0x180000), INV_SHAPE),
            (Cmd(OP_MODUP, dst=3, src_a=1, dst_row=16 * limb, scratch=20, scratch_row=20 * limb, addr=0x1000),
             INV_SHAPE),
            (Cmd(OP_MODUP, dst=3, src_a=1, int_form=1, lift_e=20, dst_row=16 * limb, scratch=20,
                 scratch_row=20 * limb, addr=0x1000), INV_SHAPE),
            (Cmd(OP_MODDOWN, dst=3, src_a=2, dst_row=16 * limb, scratch=20, scratch_row=20 * limb), INV_SHAPE),
            (Cmd(OP_KSW, dst=3, src_a=1, dst_row=16 * limb, scratch=20, scratch_row=20 * limb, group=1, window=1,
                 addr=0x2000), INV_SHAPE),
            (Cmd(OP_AUTO, dst=3, src_a=1, k=3, dst_row=16 * limb, scratch=20, scratch_row=20 * limb, group=1,
                 window=1, addr=0x2000), INV_SHAPE),
            (Cmd(OP_AUTO, dst=3, src_a=1, k=2, dst_row=16 * limb, scratch=20, scratch_row=20 * limb, group=1,
                 window=1, addr=0x2000), INV_AUTO_K),
            (Cmd(OP_HOIST, dst=3, src_a=1, dnum=1, dst_row=16 * limb, scratch=20, scratch_row=20 * limb,
                 addr=0x2000), INV_SHAPE),
            # own limbs (2) fit below the last row, the largest share (4) does not
            (Cmd(OP_LOAD, dst=4, set=0, level=4, polys=1, dst_row=(limbs_total - 2) * limb, addr=0x1C0000),
             INV_REGION),
            (Cmd(OP_LOAD, dst=4, set=0, level=4, polys=1, dst_row=(limbs_total - 4) * limb, addr=0x1C0000),
             INV_NONE),
            (Cmd(OP_NTT, dst=5, src_a=1, create=1, dst_row=(limbs_total - 3) * limb), INV_REGION),
            (Cmd(OP_NTT, dst=5, src_a=1, create=1, dst_row=2 * limb), INV_OVERLAP),
        ]
        if cfg.has_rescale:
            # l' = 4: dst 3 limbs, a scratch span of 3 limbs and a receive limb
            cases.append((Cmd(OP_RESCALE, dst=3, src_a=1, dst_row=16 * limb, scratch=20,
                              scratch_row=(limbs_total - 3) * limb), INV_REGION))
            cases.append((Cmd(OP_RESCALE, dst=3, src_a=1, dst_row=16 * limb, scratch=20,
                              scratch_row=13 * limb), INV_OVERLAP))
        for cmd, reason in cases:
            result = bench.add(cmd)
            check(result.detail == reason, f"{cfg.name}: opcode {cmd.opcode:#x} gave {result.detail}, "
                                           f"expected {reason}")
        await bench.run(timeout=50000)
        bench.finish()


def part_rescale_case(bench, set_, polys, eval_, level, drop, tag, error=None, poison=False):
    limb = bench.cfg.rows_per_limb(10)
    at = lambda limbs: limbs * limb
    load = bench.add(Cmd(OP_LOAD, dst=1, set=set_, level=level, polys=polys, eval=eval_, dst_row=at(0),
                         addr=0x100000 + 0x40000 * tag), error=(0, ERR_MEM) if poison else None)
    rescale = bench.add(Cmd(OP_RESCALE, dst=2, src_a=1, dst_row=at(4 * polys), scratch=40 + tag % 8,
                            scratch_row=at(8 * polys), drop=drop), error=error)
    bench.add(Cmd(OP_STORE, src_a=2, addr=0x800000 + 0x40000 * tag))
    check(load.status == (ST_MEM_ERROR if poison else ST_OK) and rescale.open is not None,
          f"rescale case {tag}: load {load.status}, rescale {rescale.status}/{rescale.detail}")
    return rescale


def part_rescale_faults(result):
    """Copies of a partitioned rescale program, each with one wait on a link unit taken away."""
    faults = []
    for index, (unit, uop) in enumerate(result.uops):
        if uop["wait_unit"] not in (UNIT_LINK_RX, UNIT_LINK_TX):
            continue
        copied = copy.deepcopy(result.uops)
        copied[index][1].update(wait_unit=UNIT_NONE, wait_count=0)
        faults.append((f"uop {index} of unit {unit} without its wait on unit {uop['wait_unit']}", copied))
    # a receiver's first lift moved ahead of its exchange
    for index, (unit, uop) in enumerate(result.uops):
        if unit == UNIT_BCONV and uop["op"] == BOP_LIFT and uop["wait_unit"] == UNIT_LINK_RX:
            copied = copy.deepcopy(result.uops)
            copied[index][1].update(wait_count=uop["wait_count"] - 1)
            if uop["wait_count"] > 1:
                faults.append((f"lift {index} waiting for one exchange less", copied))
    return faults


def check_part_hazards(cfg, rescales):
    """Every partitioned rescale program has no hazard with its exchange events, and the checker
    finds the hazard of each copy that lacks one link wait. Returns programs and faults checked."""
    faults = planted = 0
    for result in rescales:
        hazards = ProgramHazards(cfg, result.uops, result.reads, result.writes, open=result.open)
        check(not hazards.problems, f"{cfg.name} rescale {result.index}: {hazards.problems}")
        for name, uops in part_rescale_faults(result):
            planted += 1
            found = ProgramHazards(cfg, uops, result.reads, result.writes, open=result.open).problems
            # a wait left out can be covered by another wait of the same step's queue
            if found:
                faults += 1
            else:
                check(not name.startswith("lift"), f"{cfg.name} rescale {result.index}: missed '{name}'")
    return faults, planted


@cocotb.test()
async def test_part_rescale(dut):
    """Rescale by d = 1 to 3 on partitioned sets, c = 1 to 3, both domains, as the sender and as a receiver of
    each exchange: the open, the sends, the receive waits and the lifts into own targets, with the exchange
    events driven by the bench, and the partition sequence numbers and tags of the opens."""
    clock(dut)
    for cfg_sel in (0, 2):
        bench = await start(dut, cfg_sel, SEED + 720 + cfg_sel)
        slow_units(bench)
        bench.link_enable = 1
        bench.seq_base = 0xFFF0 + cfg_sel
        # Q 6 held 3 and 3: set 0 is tile 0, set 1 tile 1. Set 2: 4 and 2 with this tile the first, whose
        # lift area meets its drop area in the first pass. Set 3: this tile holds Q 1 and 2 of 1, 2, 3.
        add_part_basis(bench, 0, 10, 6, 0, share(2, 0, 3, 3))
        add_part_basis(bench, 1, 10, 6, 0, share(2, 3, 3, 3))
        add_part_basis(bench, 2, 10, 6, 0, share(2, 0, 4, 4))
        add_part_basis(bench, 3, 10, 6, 0, share(3, 1, 2, 3))
        tag = 0
        rescales = []
        shapes = [(s, c, e, d) for s in range(4) for c in (1, 2, 3) for e in (0, 1) for d in (1, 2, 3)]
        if bench.cfg.limbs_max < 64:
            shapes = [x for x in shapes if x[1] == 1]
        for set_, polys, eval_, drop in shapes:
            rescales.append(part_rescale_case(bench, set_, polys, eval_, 5, drop, tag))
            tag += 1
        sends = sum(1 for r in rescales for unit, _ in r.uops if unit == UNIT_LINK_TX)
        faults, planted = check_part_hazards(bench.cfg, rescales)
        await bench.run(timeout=400000)
        bench.finish()
        check(len(bench.opens) == len(rescales), f"{len(bench.opens)} opens for {len(rescales)} rescales")
        check(int(dut.seq_next.value) == bench.seq_of(len(bench.results)), "SEQ_NEXT")
        dut._log.info("%s: %d rescales, %d sends, %d waits checked, %d programs without hazards, "
                      "%d of %d planted link faults found", bench.cfg.name, len(rescales), sends,
                      bench.waits_checked, len(rescales), faults, planted)


@cocotb.test()
async def test_part_rescale_errors(dut):
    """A partitioned rescale of a poisoned source opens FAILED and runs skipped to the end of its exchanges;
    ERR_POISON from the link retires POISONED and ERR_LINK retires LINK_ERROR, both poisoning dst."""
    clock(dut)
    from cmd_model import ERR_LINK, ERR_POISON, ST_LINK_ERROR
    for cfg_sel in (0, 2):
        bench = await start(dut, cfg_sel, SEED + 730 + cfg_sel)
        bench.link_enable = 1
        bench.seq_base = 0x1234
        add_part_basis(bench, 0, 10, 6, 0, share(2, 0, 3, 3))
        add_part_basis(bench, 1, 10, 6, 0, share(2, 3, 3, 3))
        tag = 0
        expect = []
        for set_ in (0, 1):
            for eval_ in (0, 1):
                for kind, status in (("failed", ST_POISONED), (ERR_POISON, ST_POISONED), (ERR_LINK, ST_LINK_ERROR)):
                    poison = kind == "failed"
                    rescale = part_rescale_case(bench, set_, 1, eval_, 5, 2, tag,
                                                error=None if poison else ("link", kind), poison=poison)
                    check(rescale.status == status, f"case {tag}: status {rescale.status}, expected {status}")
                    check(rescale.open["failed"] == int(poison), f"case {tag}: open failed")
                    expect.append(rescale)
                    tag += 1
        await bench.run(timeout=200000)
        bench.finish()
        dut._log.info("%s: %d failing rescales, %d abort checks", bench.cfg.name, len(expect), bench.abort_checks)


@cocotb.test()
async def test_halt_at(dut):
    """CTRL.HALT_AT stops the fetch ahead of descriptor HALT_AT: every command before it retires, no later
    descriptor is read, STATUS.IDLE rises, and clearing HALT_AT lets the rest run."""
    clock(dut)
    for cfg_sel in (0, 3):
        bench = await start(dut, cfg_sel, SEED + 740 + cfg_sel)
        limb = bench.cfg.rows_per_limb(10)
        add_basis(bench, 0, 10, 3, 1)
        for index in range(12):
            bench.add(Cmd(OP_LOAD, dst=1 + index % 4, set=0, level=2, polys=1, dst_row=(index % 4) * 4 * limb,
                          addr=0x100000 + 0x1000 * index))
        bench.halt_at = 7
        await bench.run(until=lambda: bench.records_done >= 7 and bench.t > 2000, timeout=20000)
        check(bench.records_done == 7, f"{bench.records_done} retired with HALT_AT 7")
        for _ in range(20):
            await bench.cycle()
        check(int(dut.st_idle.value) == 1, "STATUS.IDLE low at HALT_AT")
        bench.halt_at = None
        await bench.run(timeout=20000)
        bench.finish()


@cocotb.test()
async def test_part_sequence(dut):
    """The partition sequence number of a descriptor is SEQ_BASE + i - i_0 with i_0 the RETIRED count as
    LINK_CTRL.ENABLE rises, through a wrap of the 16-bit number, a fetch error on a rescale and RESUME;
    SEQ_NEXT gives the number of the next descriptor to issue."""
    clock(dut)
    for cfg_sel in (0, 2):
        bench = await start(dut, cfg_sel, SEED + 750 + cfg_sel)
        bench.drd_latency = (10, 40)
        limb = bench.cfg.rows_per_limb(10)
        add_basis(bench, 4, 10, 2, 0)
        for k in range(5):
            bench.add(Cmd(OP_LOAD, dst=10 + k, set=4, level=2, polys=1, dst_row=(40 + 2 * k) * limb,
                          addr=0x10000 * k))
        add_part_basis(bench, 0, 10, 6, 0, share(2, 0, 3, 3))
        add_part_basis(bench, 1, 10, 6, 0, share(2, 3, 3, 3))
        await bench.run(timeout=20000)
        await bench.idle_cycles(20)
        origin = bench.records_done
        check(origin == 8, f"{origin} retired before ENABLE")
        bench.seq_base = 0xFFFD
        bench.link_enable = 1
        await bench.idle_cycles(10)
        check(bench.seq_origin == origin, f"i_0 {bench.seq_origin}, RETIRED {origin}")
        check(int(dut.seq_next.value) == bench.seq_of(origin), f"SEQ_NEXT {int(dut.seq_next.value):#x} at ENABLE")
        rescales = []
        for tag in range(4):
            rescales.append(part_rescale_case(bench, tag % 2, 1, tag // 2, 5, 1 + tag % 2, tag))
        bad = rescales[2].index
        bench.drd_fail.add(bench.cmd_base + 64 * (bad % bench.ring_entries()))
        await bench.run(until=lambda: bench.fetch_errors and bench.records_done >= bad, timeout=40000)
        await bench.idle_cycles(100)
        check(bench.fetch_errors and bench.fetch_errors[0][1] == bad,
              f"fetch errors {bench.fetch_errors}, expected index {bad}")
        check(int(dut.seq_next.value) == bench.seq_of(bad),
              f"SEQ_NEXT {int(dut.seq_next.value):#x} stopped at {bad}, expected {bench.seq_of(bad):#x}")
        bench.resume = 1
        await bench.run(timeout=40000)
        bench.finish()
        check(len(bench.opens) == len(rescales), f"{len(bench.opens)} opens for {len(rescales)} rescales")
        seqs = [bench.seq_of(r.index) for r in rescales]
        check(seqs[0] > seqs[-1], f"numbers {[hex(s) for s in seqs]} do not wrap")
        check(int(dut.seq_next.value) == bench.seq_of(len(bench.results)), "SEQ_NEXT at the end")
        dut._log.info("%s: opens numbered %s from i_0 = %d", bench.cfg.name, [hex(s) for s in seqs], origin)


@cocotb.test()
async def test_halt_at_issue(dut):
    """HALT_AT acts at issue: lowered below descriptors already fetched, it lets exactly the commands below it
    issue and retire, STATUS.IDLE rises with the later ones held, a HALT_AT below the issue count keeps the
    engine stopped, and raising then clearing HALT_AT lets the rest run."""
    clock(dut)
    for cfg_sel in (0, 3):
        bench = await start(dut, cfg_sel, SEED + 760 + cfg_sel)
        limb = bench.cfg.rows_per_limb(10)
        bench.link_enable = 1
        bench.seq_base = 0x100
        add_basis(bench, 0, 10, 2, 0)
        # every load writes the same rows, so each waits for the one before it
        for index in range(12):
            bench.add(Cmd(OP_LOAD, dst=1, set=0, level=2, polys=1, dst_row=0, addr=0x100000 + 0x1000 * index))
        bench.units[UNIT_DMA_CT].ready_prob = 0.0
        await bench.run(until=lambda: bench.fetch_next == len(bench.results), timeout=20000)
        check(len(bench.issues) <= 2, f"{len(bench.issues)} issued behind a stopped DMA")
        bench.halt_at = 4
        await bench.idle_cycles(10)
        bench.units[UNIT_DMA_CT].ready_prob = 1.0
        await bench.run(until=lambda: bench.records_done >= 4, timeout=20000)
        await bench.idle_cycles(50)
        check(bench.records_done == 4 and len(bench.issues) == 4,
              f"{bench.records_done} retired, {len(bench.issues)} issued with HALT_AT 4")
        check(int(dut.st_idle.value) == 1, "STATUS.IDLE low at HALT_AT")
        check(int(dut.seq_next.value) == bench.seq_of(4), f"SEQ_NEXT {int(dut.seq_next.value):#x} at HALT_AT")
        bench.halt_at = 2
        await bench.idle_cycles(100)
        check(len(bench.issues) == 4 and int(dut.st_idle.value) == 1, "issue after HALT_AT fell below it")
        bench.halt_at = 9
        await bench.run(until=lambda: bench.records_done >= 9, timeout=20000)
        await bench.idle_cycles(50)
        check(bench.records_done == 9 and int(dut.st_idle.value) == 1,
              f"{bench.records_done} retired with HALT_AT raised to 9")
        bench.halt_at = None
        await bench.run(timeout=20000)
        bench.finish()


@cocotb.test()
async def test_halt_at_stream(dut):
    """HALT_AT lowered while independent loads wait behind a fence with the ring fetched ahead: the loads
    below it issue in a stream with the one at HALT_AT already buffered, exactly the commands below it issue
    and retire, and the same holds at each HALT_AT it is then raised to. A HALT_AT far ahead leaves every
    descriptor read, issue and retirement in the cycle it takes with CTRL.HALT_AT clear."""
    clock(dut)
    for cfg_sel, stops in ((0, (5, 9, 14)), (3, (7, 8, 16))):
        bench = await start(dut, cfg_sel, SEED + 780 + cfg_sel)
        limb = bench.cfg.rows_per_limb(10)
        bench.link_enable = 1
        bench.seq_base = 0x2F0
        add_basis(bench, 0, 10, 1, 0)
        bench.add(Cmd(OP_LOAD, dst=1, set=0, level=1, polys=1, dst_row=0, addr=0x100000))
        bench.add(Cmd(OP_FENCE))
        # distinct handles, rows and images, so only the fence orders them
        for index in range(16):
            bench.add(Cmd(OP_LOAD, dst=2 + index, set=0, level=1, polys=1, dst_row=(1 + index) * limb,
                          addr=0x200000 + 0x1000 * index))

        # the held load keeps the fence, and every load behind it, from issuing
        bench.units[UNIT_DMA_CT].ready_prob = 0.0
        await bench.run(until=lambda: (bench.records_done == 1 and bench.fetch_next == 1 + AHEAD
                                       and not bench.drd_outstanding), timeout=20000)
        await bench.idle_cycles(10)
        check(len(bench.issues) == 2, f"{len(bench.issues)} issued behind the held load")
        bench.halt_at = stops[0]
        await bench.idle_cycles(10)
        bench.units[UNIT_DMA_CT].ready_prob = 1.0

        for step, halt_at in enumerate(stops):
            if step:
                bench.halt_at = halt_at
            await bench.run(until=lambda: bench.records_done >= halt_at, timeout=20000)
            await bench.idle_cycles(60)
            check(len(bench.issues) == halt_at and bench.records_done == halt_at,
                  f"{len(bench.issues)} issued, {bench.records_done} retired with HALT_AT {halt_at}")
            check(int(dut.st_idle.value) == 1, f"STATUS.IDLE low at HALT_AT {halt_at}")
            check(int(dut.seq_next.value) == bench.seq_of(halt_at),
                  f"SEQ_NEXT {int(dut.seq_next.value):#x} at HALT_AT {halt_at}")
            # the descriptor at HALT_AT was buffered before the one below it issued
            last = bench.issues[halt_at - 1]
            check(bench.beat_arrival.get(halt_at, last) < last,
                  f"descriptor {halt_at} arrived at {bench.beat_arrival.get(halt_at)}, after the issue of "
                  f"{halt_at - 1} at {last}")
            gap = last - bench.issues[halt_at - 2]
            dut._log.info("%s: stopped at HALT_AT %d, the two loads below it issued %d cycles apart",
                          bench.cfg.name, halt_at, gap)

        bench.halt_at = None
        await bench.run(timeout=20000)
        bench.finish()

    # HALT_AT 2^31 - 1 ahead against the bit clear
    for cfg_sel in (0, 3):
        clear = await halt_at_trace(dut, cfg_sel, None)
        far = await halt_at_trace(dut, cfg_sel, 0x7FFFFFFF)
        for name, want, got in zip(("descriptor read", "issue", "retire"), clear, far):
            first = next((n for n, pair in enumerate(zip(want, got)) if pair[0] != pair[1]), None)
            check(first is None and len(want) == len(got),
                  f"{CFGS[cfg_sel].name}: {name} cycles with HALT_AT far ahead differ from the cleared bit "
                  f"at entry {first}: {got[first:first + 4] if first is not None else len(got)}, expected "
                  f"{want[first:first + 4] if first is not None else len(want)}")


async def halt_at_trace(dut, cfg_sel, halt_at):
    bench = await start(dut, cfg_sel, SEED + 790 + cfg_sel)
    limb = bench.cfg.rows_per_limb(10)
    reads = []
    bench.watch.append(lambda t: reads.append(t) if int(dut.drd_valid.value) else None)
    bench.halt_at = halt_at
    add_basis(bench, 0, 10, 1, 0)
    for index in range(40):
        bench.add(Cmd(OP_LOAD, dst=2 + index % 12, set=0, level=1, polys=1, dst_row=(1 + index % 12) * limb,
                      addr=0x200000 + 0x1000 * index))
    await bench.run(timeout=20000)
    bench.finish()
    return reads, bench.issues, [result.record_cycle for result in bench.results]


@cocotb.test()
async def test_part_rescale_one_prime(dut):
    """A rescale on four tiles of one Q prime each, where the one-tile span would be 0: the region of
    c s' + d c limbs is checked for REGION and OVERLAP up to its receive limbs, a load into the receive
    region waits for the rescale, and each program is free of hazards with its exchange events."""
    clock(dut)
    for cfg_sel in (0, 2):
        bench = await start(dut, cfg_sel, SEED + 770 + cfg_sel)
        slow_units(bench)
        bench.link_enable = 1
        cfg = bench.cfg
        limb = cfg.rows_per_limb(10)
        at = lambda limbs: limbs * limb
        total = cfg.rows // limb
        for set_, first in enumerate((3, 0, 1)):
            add_part_basis(bench, set_, 10, 4, 0, share(4, first, 1, 1))
        rescales = []
        tag = 0
        polys_list = (1, 2) if cfg.limbs_max >= 64 else (1,)
        for set_ in range(3):
            for polys in polys_list:
                for eval_ in (0, 1):
                    for drop in (1, 2, 3):
                        span = 1 + drop - 1 + eval_
                        region = polys * (span + drop)
                        # source at limb 16 and dst at 24; the second case overlaps the source with the
                        # last receive limb only
                        load = bench.add(Cmd(OP_LOAD, dst=1, set=set_, level=4, polys=polys, eval=eval_,
                                             dst_row=at(16), addr=0x100000 + 0x40000 * tag))
                        check(load.status == ST_OK, f"load {tag}: {load.status}/{load.detail}")
                        cases = [(total - region + 1, INV_REGION), (16 - region + 1, INV_OVERLAP),
                                 (total - region, INV_NONE)]
                        for row, reason in cases:
                            result = bench.add(Cmd(OP_RESCALE, dst=2, src_a=1, dst_row=at(24),
                                                   scratch=40 + tag % 8, scratch_row=at(row), drop=drop))
                            check(result.detail == reason, f"case {tag} at limb {row}: {result.detail}, "
                                                           f"expected {reason}")
                        rescales.append(result)
                        # a load over the receive region orders behind the rescale
                        bench.add(Cmd(OP_LOAD, dst=3, set=set_, level=1, polys=1,
                                      dst_row=at(total - polys * drop), addr=0x800000 + 0x40000 * tag))
                        bench.add(Cmd(OP_STORE, src_a=2, addr=0xC00000 + 0x40000 * tag))
                        tag += 1
        faults, planted = check_part_hazards(cfg, rescales)
        await bench.run(timeout=400000)
        bench.finish()
        check(len(bench.opens) == len(rescales), f"{len(bench.opens)} opens for {len(rescales)} rescales")
        dut._log.info("%s: %d rescales on single-prime shares, %d of %d planted link faults found", cfg.name,
                      len(rescales), faults, planted)
