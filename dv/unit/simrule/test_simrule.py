# =============================================================================
# test_simrule.py : cases for the runner's assertion rule
# =============================================================================
"""A passing case, a listed known failure and a case that fires the assertion."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles


async def reset(dut):
    dut.fire.value = 0
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


async def pulse(dut):
    dut.fire.value = 1
    await ClockCycles(dut.clk, 1)
    dut.fire.value = 0
    await ClockCycles(dut.clk, 4)


@cocotb.test()
async def test_quiet(dut):
    await reset(dut)
    await ClockCycles(dut.clk, 10)


@cocotb.test()
async def test_listed(dut):
    await reset(dut)
    await pulse(dut)
    assert False, "this case fails by design and is listed in the testbench's known failures"


@cocotb.test()
async def test_fire(dut):
    await reset(dut)
    await pulse(dut)
