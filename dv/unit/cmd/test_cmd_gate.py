# =============================================================================
# test_cmd_gate.py : rp_cmd netlist in lockstep with its RTL, from X
# =============================================================================
"""The synthesized rp_cmd of one build beside its RTL in tb_cmd.

The bench drives and checks the RTL instance. The netlist gets the same
inputs and starts from X; the harness asserts that its control outputs are
known and equal to those of the RTL at every clock edge after reset, and that
a descriptor request or ct micro-operation it offers is known.
"""

import os

import cocotb

from cmd_bench import check
from cmd_model import ST_OK
from test_cmd import (SEED, add_basis, add_part_basis, clock, conversion_program, expansion_program,
                      part_rescale_case, rescale_case, share, start)

GATE_CFG = int(os.environ.get("RP_CFG_SEL", "2"))


@cocotb.test()
async def test_gate_ring(dut):
    """Bases, loads, element-wise commands, transforms and stores from the ring."""
    clock(dut)
    bench = await start(dut, GATE_CFG, SEED + 70)
    expansion_program(bench)
    check(all(r.status == ST_OK for r in bench.results), "program expected to run clean")
    await bench.run(timeout=40000)
    bench.finish()
    dut._log.info("%s: %d commands retired", bench.cfg.name, len(bench.results))


@cocotb.test()
async def test_gate_conversions(dut):
    """modup, moddown, rescale and tqscale programs in both domains."""
    clock(dut)
    bench = await start(dut, GATE_CFG, SEED + 71)
    add_basis(bench, 0, 10, 2, 1, t=257)
    for tag, eval_ in enumerate((0, 1)):
        results = conversion_program(bench, 1, eval_, tag)
        check(all(r.status == ST_OK for r in results), "conversion program expected to run clean")
    await bench.run(timeout=100000)
    bench.finish()
    dut._log.info("%s: %d commands retired", bench.cfg.name, len(bench.results))


@cocotb.test()
async def test_gate_composite_rescale(dut):
    """Rescales by two and three primes in both domains, one and two polynomials."""
    clock(dut)
    bench = await start(dut, GATE_CFG, SEED + 72)
    if not bench.cfg.has_rescale:
        dut._log.info("%s builds no rescale, so the case has nothing to run", bench.cfg.name)
        return
    add_basis(bench, 0, 10, 4, 1)
    tag = 0
    for polys in (1, 2):
        for eval_ in (0, 1):
            for drop in (2, 3):
                rescale_case(bench, polys, eval_, 4, drop, tag)
                tag += 1
    await bench.run(timeout=100000)
    bench.finish()
    dut._log.info("%s: %d commands retired", bench.cfg.name, len(bench.results))


@cocotb.test()
async def test_gate_part_rescale(dut):
    """Partitioned rescales by one to three primes in both domains as the sender and as a receiver, with the
    link opens and sends, numbered from a SEQ_BASE, and a HALT_AT that stops and restarts issue."""
    clock(dut)
    bench = await start(dut, GATE_CFG, SEED + 73)
    if not bench.cfg.has_rescale:
        dut._log.info("%s builds no rescale, so the case has nothing to run", bench.cfg.name)
        return
    bench.link_enable = 1
    bench.seq_base = 0xFFFE
    add_part_basis(bench, 0, 10, 6, 0, share(2, 0, 3, 3))
    add_part_basis(bench, 1, 10, 6, 0, share(2, 3, 3, 3))
    tag = 0
    for set_ in (0, 1):
        for eval_ in (0, 1):
            for drop in (1, 2, 3):
                part_rescale_case(bench, set_, 1, eval_, 5, drop, tag)
                tag += 1
    bench.halt_at = 8
    await bench.run(until=lambda: bench.records_done >= 8, timeout=40000)
    await bench.idle_cycles(50)
    check(bench.records_done == 8, f"{bench.records_done} retired with HALT_AT 8")
    bench.halt_at = None
    await bench.run(timeout=100000)
    bench.finish()
    dut._log.info("%s: %d commands retired, %d opens", bench.cfg.name, len(bench.results), len(bench.opens))
