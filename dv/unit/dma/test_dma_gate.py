# =============================================================================
# test_dma_gate.py : rp_dma netlist from X under top-level traffic
# =============================================================================
"""The synthesized rp_dma in the simulator from unknown values.

The harness asserts that every control output is known at each clock edge
after reset. The traffic follows the start of the top-level ntt and intt
round trip: the ring set-up leaves the block idle, the command unit fetches
the first descriptors from the ring, the register unit reads parameter-set
tables on the key port, and limbs are loaded and stored. As at the top level,
where these inputs come from queues and registers without a reset, every data
field of a request input is unknown while its valid is low.
"""

import cocotb
from cocotb.triggers import ClockCycles
from cocotb.types import LogicArray

from test_dma import HandshakeDriver, make_env, round_trip

RING_BASE = 0x0001_0000
TABLE_BASE = 0x0004_0000
CPL_BASE = 0x0002_0000
RING_SET_UP = 48
FIRST_FETCH = 6


class UnknownIdleDriver(HandshakeDriver):
    """A handshake driver that leaves its fields unknown between items."""

    def step(self):
        super().step()
        if not self.driving:
            for sig in self.fields.values():
                sig.value = LogicArray("X" * len(sig))


def unknown_when_idle(env):
    for group in (env.uop, env.reads):
        for name, driver in group.items():
            group[name] = UnknownIdleDriver(env.dut, driver.valid._name, driver.ready._name,
                                            {field: sig._name for field, sig in driver.fields.items()})
    env.cpl = UnknownIdleDriver(env.dut, "cpl_valid", "cpl_ready",
                                {"addr": "cpl_addr", "data": "cpl_data", "strb": "cpl_strb"})
    for name in ("credit_ctx", "credit_count"):
        sig = getattr(env.dut, name)
        sig.value = LogicArray("X" * len(sig))


async def client_reads(env, client, port, requests):
    """Issue reads of one client and compare every beat with memory."""
    start = len(env.read_data[client])
    for addr, beats in requests:
        env.reads[client].queue.append(dict(addr=addr, beats=beats))
    total = sum(beats for _, beats in requests)
    for _ in range(20_000):
        if len(env.read_data[client]) - start >= total:
            break
        await ClockCycles(env.clock, 1)
    got = env.read_data[client][start:]
    assert len(got) == total, f"{client}: {len(got)} of {total} beats"
    position = 0
    for addr, beats in requests:
        for beat in range(beats):
            data, last, err = got[position]
            position += 1
            want = int.from_bytes(env.mem[port].read(addr + 64 * beat, 64), "little")
            assert data == want, f"{client} {addr:#x} beat {beat} data"
            assert last == (beat == beats - 1), f"{client} {addr:#x}: last on beat {beat}"
            assert err == 0, f"{client} {addr:#x}: error on beat {beat}"


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_gate_ring_fetch(dut):
    """Ring fetch, table reads, then limb loads and stores on both ports."""
    env = await make_env(dut, seed=5)
    env.configure(latency=(4, 4), backpressure=0.0, stall=0)
    unknown_when_idle(env)
    env.mem["ct"].write(RING_BASE, bytes(env.rng.getrandbits(8) for _ in range(64 * 64)))
    env.mem["key"].write(TABLE_BASE, bytes(env.rng.getrandbits(8) for _ in range(16 * 1024)))

    # ring set-up, then the first fetch and the ones behind it
    await ClockCycles(env.clock, RING_SET_UP)
    await client_reads(env, "desc", "ct", [(RING_BASE, FIRST_FETCH)])
    await client_reads(env, "desc", "ct", [(RING_BASE + 64 * FIRST_FETCH, 3), (RING_BASE + 64 * 9, 16)])
    dut._log.info("descriptor reads done at cycle %d", env.cycle)

    # parameter-set tables
    await client_reads(env, "tbl", "key", [(TABLE_BASE + 1024 * index, 16) for index in range(4)])
    dut._log.info("table reads done at cycle %d", env.cycle)

    # limbs of each size through the scratchpad and back
    await round_trip(env, [("ct", 10, 0), ("ct", 11, 0), ("ct", 12, 0)], 0x100000, 0x700000, 0, 0)
    dut._log.info("limb round trip done at cycle %d", env.cycle)

    # completion records
    for index in range(4):
        env.cpl.queue.append(dict(addr=CPL_BASE, data=env.rng.getrandbits(512),
                                  strb=0xFFFF << (16 * index)))
    await env.wait_idle()
    assert env.cpl_done == [0] * 4, f"completion writes {env.cpl_done}"
    env.check_clean()
