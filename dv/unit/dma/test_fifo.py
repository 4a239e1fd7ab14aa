# =============================================================================
# test_fifo.py : rp_fifo against a queue model, both storage kinds
# =============================================================================
"""Random pushes and pops on rp_fifo with flop and RAM storage."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge


async def run_fifo(dut, seed, push_rate, pop_rate, cycles):
    rng = random.Random(seed)
    depth = int(dut.DEPTH.value)
    models = {"flop": deque(), "ram": deque()}
    counter = 0
    stats = {"flop": 0, "ram": 0}
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    for _ in range(cycles):
        valid = rng.random() < push_rate
        ready = rng.random() < pop_rate
        data = counter & 0xFFFF
        dut.in_valid.value = int(valid)
        dut.in_data.value = data
        dut.out_ready.value = int(ready)
        await RisingEdge(dut.clk)
        pushed = False
        for kind in ("flop", "ram"):
            model = models[kind]
            in_ready = int(getattr(dut, f"{kind}_in_ready").value)
            out_valid = int(getattr(dut, f"{kind}_out_valid").value)
            count = int(getattr(dut, f"{kind}_count").value)
            assert count == len(model), f"{kind}: count {count}, model {len(model)}"
            assert in_ready == int(len(model) < depth), f"{kind}: ready with {len(model)} held"
            if kind == "flop":
                assert out_valid == int(len(model) > 0), f"flop: valid with {len(model)} held"
            if out_valid:
                got = int(getattr(dut, f"{kind}_out_data").value)
                assert model, f"{kind}: valid while empty"
                assert got == model[0], f"{kind}: out {got:#x}, expected {model[0]:#x}"
                if ready:
                    model.popleft()
                    stats[kind] += 1
            if valid and in_ready:
                model.append(data)
                pushed = True
        if pushed:
            counter += 1
    dut.in_valid.value = 0
    return stats


@cocotb.test()
async def test_fifo_random(dut):
    """Random traffic at several fill levels; both FIFOs match a queue."""
    Clock(dut.clk, 10, unit="ns").start()
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    for seed, push, pop in ((1, 0.9, 0.3), (2, 0.3, 0.9), (3, 0.7, 0.7), (4, 1.0, 1.0)):
        stats = await run_fifo(dut, seed, push, pop, 3000)
        dut._log.info("push %.1f pop %.1f: %s words out", push, pop, stats)
        await ClockCycles(dut.clk, 20)
        dut.out_ready.value = 1
        await ClockCycles(dut.clk, 20)
        dut.out_ready.value = 0


@cocotb.test()
async def test_fifo_rate(dut):
    """With both sides always ready each FIFO moves one word per cycle."""
    Clock(dut.clk, 10, unit="ns").start()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    stats = await run_fifo(dut, 5, 1.0, 1.0, 2000)
    assert stats["flop"] >= 1990 and stats["ram"] >= 1990, stats
