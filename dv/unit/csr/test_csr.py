# =============================================================================
# test_csr.py : rp_csr registers, interrupts, counters and basis loading
# =============================================================================

import random

import cocotb
from cocotb.triggers import FallingEdge

from csr_env import (CONFIGS, CSR_CONV, CSR_DIGIT, CTRL_HALT_AT, ERR_INV, ERR_MEM, ID_VALUE, IRQ_LINK, LINK_DOWN,
                     LINK_PROTOCOL, LINK_UP, PART_FIELDS, PERF_INPUTS, PERF_REGS, REG, TBL_WORDS, VERSION_VALUE, CsrEnv,
                     TableMemory, build_value, expected_part, geometry_value, good_header, make_table, set_shares, val)

MASK32 = 0xFFFFFFFF


def pause_generator(rng, probability):
    while True:
        yield rng.random() < probability


# -----------------------------------------------------------------------------
# Register model
# -----------------------------------------------------------------------------

class RegModel:
    """Expected register contents while no event input toggles."""

    RW_MASKS = {
        "CTRL": 0xB,
        "CMD_BASE_LO": 0xFFFFFFC0,
        "CMD_BASE_HI": MASK32,
        "CMD_SIZE": 0x1F,
        "CMD_PROD": MASK32,
        "CPL_BASE_LO": 0xFFFFFFF0,
        "CPL_BASE_HI": MASK32,
        "IRQ_ENABLE": 0xF,
        "IRQ_THRESH": 0xFFFF,
        "ECC_INJECT": 0x3F03,
        "TILE": 0x7F3F,
        "LINK_CTRL": 0x1,
        "SEQ_BASE": 0xFFFF,
        "HALT_AT": MASK32,
    }
    FROZEN = {"CMD_BASE_LO", "CMD_BASE_HI", "CMD_SIZE", "CPL_BASE_LO", "CPL_BASE_HI"}
    VOLATILE = {"TIME_LO", "TIME_HI", "PERF_CYCLES_LO", "PERF_CYCLES_HI"}

    def __init__(self, cfg):
        self.cfg = cfg
        self.names = {addr: name for name, addr in REG.items()}
        self.values = {name: 0 for name in REG}
        self.values["ID"] = ID_VALUE
        self.values["VERSION"] = VERSION_VALUE
        self.values["BUILD"] = build_value(cfg)
        self.values["GEOMETRY"] = geometry_value(cfg)

    def write(self, addr, data, strb):
        name = self.names.get(addr & ~3)
        mask = 0
        for lane in range(4):
            if strb >> lane & 1:
                mask |= 0xFF << (8 * lane)
        if name is None or mask == 0:
            return
        if name in self.RW_MASKS:
            if name in self.FROZEN and self.values["CTRL"] & 1:
                return
            if name == "TILE" and self.values["LINK_CTRL"] & 1:
                return
            field = self.RW_MASKS[name]
            self.values[name] = (self.values[name] & ~mask | data & mask) & field
        elif name in ("ECC_CORR", "ECC_UNCORR"):
            self.values[name] = 0

    def read(self, addr):
        name = self.names.get(addr & ~3)
        return None if name in self.VOLATILE else self.values.get(name, 0)

    def ring(self):
        v = self.values
        size = min(max(v["CMD_SIZE"], 4), 16)
        return dict(enable=v["CTRL"] & 1, halt=v["CTRL"] >> 1 & 1,
                    cmd_base=v["CMD_BASE_HI"] << 32 | v["CMD_BASE_LO"], cmd_log_size=size,
                    cmd_prod=v["CMD_PROD"], cpl_base=v["CPL_BASE_HI"] << 32 | v["CPL_BASE_LO"])


    def link(self):
        v = self.values
        return dict(tile=v["TILE"] & 0x3F, tiles=min(v["TILE"] >> 8 & 0x7F, 64), enable=v["LINK_CTRL"] & 1,
                    seq_base=v["SEQ_BASE"], halt_at_en=v["CTRL"] >> 3 & 1, halt_at=v["HALT_AT"])


def link_outputs(dut):
    return dict(tile=val(dut.link_tile), tiles=val(dut.link_tiles), enable=val(dut.link_enable),
                seq_base=val(dut.link_seq_base), halt_at_en=val(dut.link_halt_at_en), halt_at=val(dut.link_halt_at))


def ring_outputs(dut):
    return dict(enable=val(dut.ring_enable), halt=val(dut.ring_halt), cmd_base=val(dut.ring_cmd_base),
                cmd_log_size=val(dut.ring_cmd_log_size), cmd_prod=val(dut.ring_cmd_prod),
                cpl_base=val(dut.ring_cpl_base))


# -----------------------------------------------------------------------------
# Raw AXI4-Lite driver for ordering, strobe and backpressure cases
# -----------------------------------------------------------------------------

class RawLite:
    """Drives the AXI4-Lite pins at falling edges; a transfer happens at the
    rising edge after a falling edge that sees valid and ready together."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut

    async def _address(self, prefix, addr, delay):
        dut = self.dut
        await self.env.cycles(delay)
        getattr(dut, f"csr_{prefix}addr").value = addr
        getattr(dut, f"csr_{prefix}valid").value = 1
        while not val(getattr(dut, f"csr_{prefix}ready")):
            await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        getattr(dut, f"csr_{prefix}valid").value = 0

    async def _data(self, data, strb, delay):
        dut = self.dut
        await self.env.cycles(delay)
        dut.csr_wdata.value = data
        dut.csr_wstrb.value = strb
        dut.csr_wvalid.value = 1
        while not val(dut.csr_wready):
            await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.csr_wvalid.value = 0

    async def write(self, addr, data, strb=0xF, aw_delay=0, w_delay=0, b_delay=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        aw = cocotb.start_soon(self._address("aw", addr, aw_delay))
        w = cocotb.start_soon(self._data(data, strb, w_delay))
        dut.csr_bready.value = 0
        while not val(dut.csr_bvalid):
            await FallingEdge(dut.clk)
        await aw
        await w
        # response held, and no new write taken, while BREADY is low
        for _ in range(b_delay):
            assert val(dut.csr_bvalid) == 1, "BVALID dropped before BREADY"
            assert val(dut.csr_awready) == 0 and val(dut.csr_wready) == 0, "write taken while B pending"
            await FallingEdge(dut.clk)
        assert val(dut.csr_bresp) == 0
        dut.csr_bready.value = 1
        await FallingEdge(dut.clk)
        dut.csr_bready.value = 0

    async def read(self, addr, ar_delay=0, r_delay=0):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.csr_rready.value = 0
        await self._address("ar", addr, ar_delay)
        while not val(dut.csr_rvalid):
            await FallingEdge(dut.clk)
        data = val(dut.csr_rdata)
        for _ in range(r_delay):
            assert val(dut.csr_rvalid) == 1 and val(dut.csr_rdata) == data, "R changed before RREADY"
            assert val(dut.csr_arready) == 0, "read taken while R pending"
            await FallingEdge(dut.clk)
        assert val(dut.csr_rresp) == 0
        dut.csr_rready.value = 1
        await FallingEdge(dut.clk)
        dut.csr_rready.value = 0
        return data


# -----------------------------------------------------------------------------
# Reset values and register behaviour
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_reset_values(dut):
    env = CsrEnv(dut, seed=11)
    await env.start()
    model = RegModel(env.cfg)
    for addr in range(0, 0x120, 4):
        got = await env.rd(addr)
        expect = model.read(addr)
        if expect is not None:
            assert got == expect, f"reset value at {addr:#05x}: {got:#x}, expected {expect:#x}"
    for addr in (0x120, 0x124, 0x3FC, 0x800, 0xFFC, 0x03C, 0x0C4, 0x0D0):
        assert await env.rd(addr) == 0, f"unmapped {addr:#x} not 0"
    assert ring_outputs(dut) == model.ring()
    assert link_outputs(dut) == model.link()
    assert val(dut.irq) == 0
    assert val(dut.inj_arm_single) == 0 and val(dut.inj_arm_double) == 0 and val(dut.inj_bank) == 0
    assert all(not info["valid"] for info in env.set_info())
    assert val(dut.uop_ready) == 1
    assert val(dut.tbl_req_data_ready) == 1


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_register_random(dut):
    """Random writes and reads with byte strobes and channel backpressure."""
    env = CsrEnv(dut, seed=12)
    await env.start()
    rng = env.rng
    model = RegModel(env.cfg)
    axil = env.axil
    axil.write_if.aw_channel.set_pause_generator(pause_generator(rng, 0.3))
    axil.write_if.w_channel.set_pause_generator(pause_generator(rng, 0.3))
    axil.write_if.b_channel.set_pause_generator(pause_generator(rng, 0.4))
    axil.read_if.ar_channel.set_pause_generator(pause_generator(rng, 0.3))
    axil.read_if.r_channel.set_pause_generator(pause_generator(rng, 0.4))

    addrs = list(REG.values()) + [0x038, 0x04C, 0x05C, 0x06C, 0x0A8, 0x0FC, 0x120, 0x400, 0xFFC]
    for step in range(600):
        addr = rng.choice(addrs)
        if rng.random() < 0.55:
            offset = rng.randrange(4)
            length = rng.randint(1, 4 - offset)
            data = rng.getrandbits(32)
            if rng.random() < 0.1 and addr == REG["CTRL"]:
                data &= ~1
            payload = (data >> (8 * offset) & ((1 << (8 * length)) - 1)).to_bytes(length, "little")
            await env.wr_bytes(addr + offset, payload)
            model.write(addr, data, ((1 << length) - 1) << offset)
        else:
            got = await env.rd(addr)
            expect = model.read(addr)
            if expect is not None:
                assert got == expect, f"step {step}: {addr:#05x} read {got:#x}, expected {expect:#x}"
        if step % 50 == 0:
            await env.cycles(2)
            assert ring_outputs(dut) == model.ring(), f"step {step}: ring {ring_outputs(dut)} {model.ring()}"
            assert link_outputs(dut) == model.link(), f"step {step}: link {link_outputs(dut)} {model.link()}"
            assert val(dut.inj_arm_single) == model.values["ECC_INJECT"] & 1

    # reads and writes on both channels at once
    tasks = []
    for k in range(40):
        addr = rng.choice([REG["CMD_PROD"], REG["IRQ_THRESH"], REG["ECC_INJECT"]])
        data = rng.getrandbits(32)
        tasks.append(cocotb.start_soon(env.wr(addr, data)))
        tasks.append(cocotb.start_soon(env.rd(REG["ID"])))
        model.write(addr, data, 0xF)
    for task in tasks:
        result = await task
        assert result is None or result == ID_VALUE
    for name in ("CMD_PROD", "IRQ_THRESH", "ECC_INJECT"):
        assert await env.rd(REG[name]) == model.values[name]


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_lite_handshakes(dut):
    """AW and W in either order, strobe patterns, held responses, reset mid-write."""
    env = CsrEnv(dut, seed=13)
    await env.start(axil=False)
    raw = RawLite(env)
    rng = env.rng
    prod = 0
    for trial in range(60):
        aw_delay = rng.choice([0, 0, 1, 2, 5])
        w_delay = rng.choice([0, 0, 1, 3, 6])
        strb = rng.randrange(16)
        data = rng.getrandbits(32)
        await raw.write(REG["CMD_PROD"], data, strb, aw_delay, w_delay, rng.choice([0, 1, 4]))
        for lane in range(4):
            if strb >> lane & 1:
                prod = prod & ~(0xFF << 8 * lane) | data & (0xFF << 8 * lane)
        got = await raw.read(REG["CMD_PROD"], rng.choice([0, 2]), rng.choice([0, 1, 5]))
        assert got == prod, f"trial {trial}: CMD_PROD {got:#x}, expected {prod:#x}"
        assert val(dut.ring_cmd_prod) == prod

    # read and write overlap
    write = cocotb.start_soon(raw.write(REG["IRQ_THRESH"], 0x1234, 0xF, 3, 0, 2))
    assert await raw.read(REG["ID"], 0, 3) == ID_VALUE
    await write
    assert await raw.read(REG["IRQ_THRESH"]) == 0x1234

    # an address without data is dropped by reset
    await FallingEdge(dut.clk)
    dut.csr_awaddr.value = REG["CMD_PROD"]
    dut.csr_awvalid.value = 1
    await FallingEdge(dut.clk)
    dut.csr_awvalid.value = 0
    await env.reset()
    dut.csr_wdata.value = 0xDEAD
    dut.csr_wstrb.value = 0xF
    dut.csr_wvalid.value = 1
    while not val(dut.csr_wready):
        await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.csr_wvalid.value = 0
    for _ in range(5):
        assert val(dut.csr_bvalid) == 0, "write completed without an address after reset"
        await FallingEdge(dut.clk)
    assert val(dut.ring_cmd_prod) == 0
    # a later address pairs with the data already taken
    dut.csr_bready.value = 0
    await raw._address("aw", REG["CMD_BASE_LO"], 2)
    while not val(dut.csr_bvalid):
        await FallingEdge(dut.clk)
    dut.csr_bready.value = 1
    await FallingEdge(dut.clk)
    dut.csr_bready.value = 0
    assert await raw.read(REG["CMD_BASE_LO"]) == 0xDEAD & 0xFFFFFFC0
    assert await raw.read(REG["CMD_PROD"]) == 0


# -----------------------------------------------------------------------------
# Ring configuration and status
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_ring_config(dut):
    env = CsrEnv(dut, seed=14)
    await env.start()
    rng = env.rng
    for size in range(32):
        await env.wr(REG["CMD_SIZE"], size)
        assert await env.rd(REG["CMD_SIZE"]) == size
        assert val(dut.ring_cmd_log_size) == min(max(size, 4), 16)
    base = rng.getrandbits(64)
    cpl = rng.getrandbits(64)
    await env.wr(REG["CMD_BASE_LO"], base & MASK32)
    await env.wr(REG["CMD_BASE_HI"], base >> 32)
    await env.wr(REG["CPL_BASE_LO"], cpl & MASK32)
    await env.wr(REG["CPL_BASE_HI"], cpl >> 32)
    await env.wr(REG["CMD_SIZE"], 9)
    base &= ~0x3F
    cpl &= ~0xF
    assert val(dut.ring_cmd_base) == base and val(dut.ring_cpl_base) == cpl
    assert await env.rd(REG["CMD_BASE_LO"]) == base & MASK32
    assert await env.rd(REG["CPL_BASE_LO"]) == cpl & MASK32

    # enabled: geometry writes are ignored, CMD_PROD and HALT still act
    await env.wr(REG["CTRL"], 1)
    assert val(dut.ring_enable) == 1 and val(dut.ring_halt) == 0
    for name in ("CMD_BASE_LO", "CMD_BASE_HI", "CPL_BASE_LO", "CPL_BASE_HI", "CMD_SIZE"):
        await env.wr(REG[name], rng.getrandbits(32))
    assert val(dut.ring_cmd_base) == base and val(dut.ring_cpl_base) == cpl
    assert val(dut.ring_cmd_log_size) == 9 and await env.rd(REG["CMD_SIZE"]) == 9
    await env.wr(REG["CMD_PROD"], 77)
    assert val(dut.ring_cmd_prod) == 77
    await env.wr(REG["CTRL"], 3)
    assert val(dut.ring_halt) == 1 and await env.rd(REG["CTRL"]) == 3
    await env.wr(REG["CTRL"], 0)
    await env.wr(REG["CMD_SIZE"], 2)
    assert val(dut.ring_cmd_log_size) == 4

    # RESUME: a one-cycle pulse, only while FETCH_ERROR is set, reads as 0
    pulses = []

    async def watch(count):
        for _ in range(count):
            await FallingEdge(dut.clk)
            pulses.append(val(dut.ring_resume))

    watcher = cocotb.start_soon(watch(40))
    await env.wr(REG["CTRL"], 4)
    await watcher
    assert sum(pulses) == 0, "RESUME acted without FETCH_ERROR"
    dut.st_fetch_error.value = 1
    pulses.clear()
    watcher = cocotb.start_soon(watch(40))
    await env.wr(REG["CTRL"], 5)
    await watcher
    assert sum(pulses) == 1, f"RESUME pulses {sum(pulses)}"
    assert await env.rd(REG["CTRL"]) == 1
    assert val(dut.ring_enable) == 1


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_status_inputs(dut):
    env = CsrEnv(dut, seed=15)
    await env.start()
    rng = env.rng
    for _ in range(40):
        idle, fetch_error, drained = rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(1)
        in_flight = rng.randrange(17)
        retired, index = rng.getrandbits(32), rng.getrandbits(32)
        await FallingEdge(dut.clk)
        dut.st_idle.value = idle
        dut.st_fetch_error.value = fetch_error
        dut.st_drained.value = drained
        dut.st_in_flight.value = in_flight
        dut.st_retired.value = retired
        dut.st_fetch_err_index.value = index
        status = idle | fetch_error << 1 | int(in_flight != 0) << 2 | drained << 3 | in_flight << 8
        assert await env.rd(REG["STATUS"]) == status
        assert await env.rd(REG["RETIRED"]) == retired
        assert await env.rd(REG["FETCH_ERR_INDEX"]) == index


# -----------------------------------------------------------------------------
# Interrupts
# -----------------------------------------------------------------------------

async def pulse(env, names, cycles=1):
    await FallingEdge(env.dut.clk)
    for name in names:
        getattr(env.dut, name).value = 1
    await env.cycles(cycles)
    for name in names:
        getattr(env.dut, name).value = 0


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_irq_threshold(dut):
    env = CsrEnv(dut, seed=16)
    await env.start()
    rng = env.rng
    await env.wr(REG["IRQ_ENABLE"], 0x1)

    # 0 disables the source
    for _ in range(20):
        await pulse(env, ["st_retire_pulse"])
    assert await env.rd(REG["IRQ_STATUS"]) == 0

    for thresh in (1, 3, 7, 20):
        await env.wr(REG["IRQ_THRESH"], thresh)
        total = 0
        for event in range(3):
            burst = thresh
            for k in range(burst):
                await FallingEdge(dut.clk)
                dut.st_retire_pulse.value = 1
                await FallingEdge(dut.clk)
                dut.st_retire_pulse.value = 0
                await env.cycles(rng.randrange(3))
                total += 1
                await env.cycles(2)
                status = val(dut.irq)
                if k < burst - 1:
                    assert status == 0, f"thresh {thresh}: irq after {k + 1} retirements"
                    assert await env.rd(REG["IRQ_STATUS"]) == 0
            assert val(dut.irq) == 1, f"thresh {thresh}: no irq after {burst}"
            assert await env.rd(REG["IRQ_STATUS"]) == 1
            await env.wr(REG["IRQ_STATUS"], 1)
            await env.cycles(2)
            assert val(dut.irq) == 0 and await env.rd(REG["IRQ_STATUS"]) == 0

    # back-to-back retirements, every cycle
    await env.wr(REG["IRQ_THRESH"], 4)
    await FallingEdge(dut.clk)
    dut.st_retire_pulse.value = 1
    await env.cycles(3)
    dut.st_retire_pulse.value = 0
    await env.cycles(2)
    assert await env.rd(REG["IRQ_STATUS"]) == 0
    await pulse(env, ["st_retire_pulse"])
    await env.cycles(2)
    assert await env.rd(REG["IRQ_STATUS"]) == 1


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_irq_sources(dut):
    env = CsrEnv(dut, seed=17)
    await env.start()

    # ERROR from a failed retirement; retire_error alone is not a retirement
    await pulse(env, ["st_retire_error"])
    await env.cycles(2)
    assert await env.rd(REG["IRQ_STATUS"]) == 0
    await pulse(env, ["st_retire_pulse", "st_retire_error"])
    await env.cycles(2)
    assert await env.rd(REG["IRQ_STATUS"]) == 2
    assert val(dut.irq) == 0, "irq without enable"
    await env.wr(REG["IRQ_ENABLE"], 0x2)
    await env.cycles(1)
    assert val(dut.irq) == 1
    await env.wr(REG["IRQ_STATUS"], 0x2)
    await env.cycles(1)
    assert val(dut.irq) == 0

    # ERROR on a rising fetch error only
    await FallingEdge(dut.clk)
    dut.st_fetch_error.value = 1
    await env.cycles(3)
    assert val(dut.irq) == 1
    await env.wr(REG["IRQ_STATUS"], 0x2)
    await env.cycles(20)
    assert await env.rd(REG["IRQ_STATUS"]) == 0, "fetch error level set ERROR again"
    dut.st_fetch_error.value = 0
    await env.cycles(3)
    assert await env.rd(REG["IRQ_STATUS"]) == 0
    dut.st_fetch_error.value = 1
    await env.cycles(3)
    assert await env.rd(REG["IRQ_STATUS"]) == 2
    dut.st_fetch_error.value = 0
    await env.wr(REG["IRQ_STATUS"], 0x7)

    # DRAINED on a rising drained only
    await env.wr(REG["IRQ_ENABLE"], 0x4)
    await FallingEdge(dut.clk)
    dut.st_drained.value = 1
    await env.cycles(3)
    assert await env.rd(REG["IRQ_STATUS"]) == 4 and val(dut.irq) == 1
    await env.wr(REG["IRQ_STATUS"], 0x4)
    await env.cycles(10)
    assert await env.rd(REG["IRQ_STATUS"]) == 0 and val(dut.irq) == 0
    dut.st_drained.value = 0
    await env.cycles(2)
    dut.st_drained.value = 1
    await env.cycles(2)
    assert await env.rd(REG["IRQ_STATUS"]) == 4

    # enables mask each source; W1C with strobes; writes of 0 change nothing
    await env.wr(REG["IRQ_THRESH"], 1)
    await pulse(env, ["st_retire_pulse", "st_retire_error"])
    await env.cycles(2)
    assert await env.rd(REG["IRQ_STATUS"]) == 7
    for enable in range(8):
        await env.wr(REG["IRQ_ENABLE"], enable)
        await env.cycles(1)
        assert val(dut.irq) == int(enable != 0)
    await env.wr(REG["IRQ_STATUS"], 0)
    assert await env.rd(REG["IRQ_STATUS"]) == 7
    await env.wr_bytes(REG["IRQ_STATUS"] + 1, b"\xff")
    assert await env.rd(REG["IRQ_STATUS"]) == 7, "W1C acted without its byte strobe"
    await env.wr(REG["IRQ_STATUS"], 0x5)
    assert await env.rd(REG["IRQ_STATUS"]) == 2
    # irq is registered with the status bit it reflects
    await env.wr(REG["IRQ_ENABLE"], 0x1)
    await env.cycles(1)
    assert val(dut.irq) == 0
    await pulse(env, ["st_retire_pulse"])
    assert val(dut.irq) == 1
    assert await env.rd(REG["IRQ_STATUS"]) == 3


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_irq_set_wins(dut):
    """An event in the cycle of a W1C clear leaves the bit set."""
    env = CsrEnv(dut, seed=18)
    await env.start(axil=False)
    raw = RawLite(env)

    # find the edge, counted from the falling edge that presents AW and W, at
    # which a write takes effect
    await FallingEdge(dut.clk)
    start = env.cycle
    task = cocotb.start_soon(raw.write(REG["CTRL"], 2, 0xF))
    while not val(dut.ring_halt):
        await FallingEdge(dut.clk)
    commit = env.cycle - start - 1
    await task

    results = {}
    for offset in range(-3, 4):
        await pulse(env, ["st_retire_pulse", "st_retire_error"])
        await env.cycles(2)
        assert await raw.read(REG["IRQ_STATUS"]) == 2

        async def event():
            await env.cycles(commit + offset)
            dut.st_retire_pulse.value = 1
            dut.st_retire_error.value = 1
            await FallingEdge(dut.clk)
            dut.st_retire_pulse.value = 0
            dut.st_retire_error.value = 0

        events = cocotb.start_soon(event())
        await raw.write(REG["IRQ_STATUS"], 0x2, 0xF)
        await events
        await env.cycles(2)
        results[offset] = await raw.read(REG["IRQ_STATUS"])
        await raw.write(REG["IRQ_STATUS"], 0x7, 0xF)
    expect = {offset: 0 if offset < 0 else 2 for offset in results}
    assert results == expect, f"IRQ_STATUS after clear, by event offset: {results}"


# -----------------------------------------------------------------------------
# ECC counters and injection
# -----------------------------------------------------------------------------

def preset_count(counter, value, width=32, seg_w=16):
    """Deposit a value into a segmented counter together with its all-ones flags."""
    mask = (1 << seg_w) - 1
    segs = -(-width // seg_w)
    counter.value_q.value = value
    counter.ones_q.value = sum(1 << seg for seg in range(segs) if (value >> (seg * seg_w)) & mask == mask)


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_ecc_counters(dut):
    env = CsrEnv(dut, seed=19)
    await env.start()
    rng = env.rng
    corr = uncorr = 0
    for _ in range(300):
        await FallingEdge(dut.clk)
        c, u = rng.random() < 0.4, rng.random() < 0.2
        dut.perf_ecc_corr.value = int(c)
        dut.perf_ecc_uncorr.value = int(u)
        corr += c
        uncorr += u
    await FallingEdge(dut.clk)
    dut.perf_ecc_corr.value = 0
    dut.perf_ecc_uncorr.value = 0
    await env.cycles(3)
    assert await env.rd(REG["ECC_CORR"]) == corr
    assert await env.rd(REG["ECC_UNCORR"]) == uncorr

    # a write clears only its own counter, whatever the data
    await env.wr(REG["ECC_CORR"], 0x1234)
    assert await env.rd(REG["ECC_CORR"]) == 0
    assert await env.rd(REG["ECC_UNCORR"]) == uncorr
    await env.wr_bytes(REG["ECC_UNCORR"] + 2, b"\x00")
    assert await env.rd(REG["ECC_UNCORR"]) == 0

    # saturation
    preset_count(dut.u_csr.u_regs.u_ecc_corr, MASK32 - 3)
    preset_count(dut.u_csr.u_regs.u_ecc_uncorr, MASK32 - 1)
    await FallingEdge(dut.clk)
    dut.perf_ecc_corr.value = 1
    dut.perf_ecc_uncorr.value = 1
    await env.cycles(10)
    dut.perf_ecc_corr.value = 0
    dut.perf_ecc_uncorr.value = 0
    await env.cycles(3)
    assert await env.rd(REG["ECC_CORR"]) == MASK32
    assert await env.rd(REG["ECC_UNCORR"]) == MASK32
    await env.wr(REG["ECC_CORR"], 0)
    await env.wr(REG["ECC_UNCORR"], 0)
    assert await env.rd(REG["ECC_CORR"]) == 0 and await env.rd(REG["ECC_UNCORR"]) == 0


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_ecc_inject(dut):
    env = CsrEnv(dut, seed=20)
    await env.start()
    for arm in (1, 2, 3):
        bank = env.rng.randrange(64)
        await env.wr(REG["ECC_INJECT"], arm | bank << 8)
        assert val(dut.inj_arm_single) == arm & 1 and val(dut.inj_arm_double) == arm >> 1
        assert val(dut.inj_bank) == bank
        assert await env.rd(REG["ECC_INJECT"]) == arm | bank << 8
        await env.cycles(5)
        assert val(dut.inj_arm_single) == arm & 1, "arm bit cleared without done"
        await pulse(env, ["inj_done"])
        await env.cycles(1)
        assert val(dut.inj_arm_single) == 0 and val(dut.inj_arm_double) == 0
        assert val(dut.inj_bank) == bank
        assert await env.rd(REG["ECC_INJECT"]) == bank << 8

    # BANK is six bits; a bank-only byte write keeps the arm bits
    await env.wr(REG["ECC_INJECT"], 0xFFFFFFFF)
    assert await env.rd(REG["ECC_INJECT"]) == 0x3F03
    await env.wr_bytes(REG["ECC_INJECT"] + 1, b"\x05")
    assert await env.rd(REG["ECC_INJECT"]) == 0x0503
    assert val(dut.inj_bank) == 5
    await env.wr_bytes(REG["ECC_INJECT"], b"\x00")
    assert await env.rd(REG["ECC_INJECT"]) == 0x0500


# -----------------------------------------------------------------------------
# Time and performance counters
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_perf_counters(dut):
    env = CsrEnv(dut, seed=21)
    await env.start()
    rng = env.rng
    for rounds in range(2):
        await env.wr(REG["PERF_CTRL"], 1)
        assert await env.rd(REG["PERF_CTRL"]) == 0
        counts = [0] * len(PERF_INPUTS)
        for _ in range(400):
            await FallingEdge(dut.clk)
            for k, name in enumerate(PERF_INPUTS):
                bit = rng.random() < (0.2 + 0.12 * k)
                getattr(dut, name).value = int(bit)
                counts[k] += bit
        await FallingEdge(dut.clk)
        for name in PERF_INPUTS:
            getattr(dut, name).value = 0
        await env.cycles(3)
        for k, name in enumerate(PERF_REGS):
            got = await env.rd64(name)
            assert got == counts[k], f"round {rounds}: {name} {got}, expected {counts[k]}"

    # PERF_CYCLES counts every cycle from the clear
    before = env.cycle
    await env.wr(REG["PERF_CTRL"], 1)
    after = env.cycle
    await env.cycles(50)
    first = env.cycle
    value = await env.rd(REG["PERF_CYCLES_LO"])
    last = env.cycle
    assert first - after <= value <= last - before, f"PERF_CYCLES {value} outside {first - after}..{last - before}"

    # a write without CLEAR keeps the counts
    held = await env.rd64("PERF_CYCLES")
    await env.wr(REG["PERF_CTRL"], 0xFFFFFFFE)
    assert await env.rd64("PERF_CYCLES") > held


def deposit_count(counter, value):
    """Set an rp_csr_count instance, keeping its all-ones segment flags."""
    counter.value_q.value = value
    counter.ones_q.value = sum(int((value >> (16 * seg)) & 0xFFFF == 0xFFFF) << seg for seg in range(4))


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_counter_latch(dut):
    """A LO read latches HI, per counter, across a carry out of LO."""
    env = CsrEnv(dut, seed=22)
    await env.start()
    cycles = dut.u_csr.u_perf.g_count[1].u_count
    busy = dut.u_csr.u_perf.g_count[2].u_count
    await FallingEdge(dut.clk)
    deposit_count(cycles, 2 << 32 | (MASK32 - 40))
    deposit_count(busy, 9 << 32 | 5)
    low = await env.rd(REG["PERF_CYCLES_LO"])
    assert MASK32 - 40 < low <= MASK32
    assert await env.rd(REG["PERF_LANE_BUSY_LO"]) == 5
    await env.cycles(60)
    assert await env.rd(REG["PERF_CYCLES_HI"]) == 2, "HI not the half latched with LO"
    assert await env.rd(REG["PERF_CYCLES_HI"]) == 2
    assert await env.rd(REG["PERF_LANE_BUSY_HI"]) == 9
    low = await env.rd(REG["PERF_CYCLES_LO"])
    assert low < 100
    assert await env.rd(REG["PERF_CYCLES_HI"]) == 3

    # clear zeroes the counter, the latched half stays until the next LO read
    await env.wr(REG["PERF_CTRL"], 1)
    assert await env.rd(REG["PERF_CYCLES_HI"]) == 3
    await env.rd(REG["PERF_CYCLES_LO"])
    assert await env.rd(REG["PERF_CYCLES_HI"]) == 0


@cocotb.test(timeout_time=100, timeout_unit="us")
async def test_time(dut):
    env = CsrEnv(dut, seed=23)
    await env.start(reset=False)
    await env.reset()
    released = env.cycle
    last = 0
    for _ in range(20):
        await env.cycles(env.rng.randrange(40))
        before = env.cycle
        value = await env.rd64("TIME")
        after = env.cycle
        assert value > last and before - released - 2 <= value <= after - released + 2
        last = value
    previous = val(dut.cycle)
    for _ in range(30):
        await FallingEdge(dut.clk)
        now = val(dut.cycle)
        assert now == previous + 1
        previous = now
    # TIME ignores PERF_CTRL.CLEAR
    await env.wr(REG["PERF_CTRL"], 1)
    assert await env.rd64("TIME") > last


# -----------------------------------------------------------------------------
# Basis loading
# -----------------------------------------------------------------------------

async def run_basis(env, mem, set_index, addr, ctx, words, expect, err_index=None, tile=(0, 0)):
    """Run one basis and check broadcast, events and set information.

    expect: "ok", "inv" or "mem"; err_index: beat of the first error beat, or for a failed share
    check the beat past the share words; tile: TILE.INDEX and TILE.COUNT that the registers hold.
    Returns the cycles from transfer to done.
    """
    dut = env.dut
    before = env.set_info()
    word_mark, done_mark, err_mark = len(env.const_words), len(env.dones), len(env.errs)
    request_mark = len(mem.requests)
    accept = await env.issue_basis(set_index, addr, ctx)
    info = env.set_info()
    assert info[set_index]["valid"] == 0, "set still valid after the basis was taken"
    for s in range(env.cfg["sets"]):
        if s != set_index:
            assert info[s] == before[s], f"set {s} changed"
    await env.wait_done(done_mark + 1)
    done_cycle = env.dones[done_mark][0]
    await env.cycles(20)
    assert len(env.dones) == done_mark + 1, "more than one done"
    assert env.dones[done_mark][1] == ctx

    broadcast = env.const_words[word_mark:]
    for position, (cycle, s, index, data) in enumerate(broadcast):
        assert s == set_index, f"word {index} on set {s}"
        assert index == position, f"word {position} broadcast as index {index}"
        assert data == words[index], f"word {index}: {data:#x}, expected {words[index]:#x}"
        assert cycle < done_cycle, "word after done"
    for a, b in zip(broadcast, broadcast[1:]):
        assert b[0] > a[0]

    errs = env.errs[err_mark:]
    info = env.set_info()[set_index]
    if expect == "ok":
        assert not errs, f"unexpected error {errs}"
        assert len(broadcast) == TBL_WORDS, f"{len(broadcast)} words broadcast"
        header = words[0]
        part = expected_part(words, *tile)
        assert part is not None, "the test expects a table whose share checks fail to load"
        assert info == dict(valid=1, log_n=header & 0x1F, q_count=header >> 8 & 0xFF,
                            p_count=header >> 16 & 0xFF, a_count=header >> 24 & 0xFF,
                            t=words[1], **part), f"set info {info}"
        # the set becomes valid no earlier than the cycle after the last word
        assert done_cycle > broadcast[-1][0]
    else:
        code = ERR_INV if expect == "inv" else ERR_MEM
        assert len(errs) == 1, f"errors {errs}"
        assert errs[0][1:] == (ctx, code), f"error {errs[0]}"
        assert errs[0][0] <= done_cycle
        assert info["valid"] == 0
        if err_index is not None:
            assert len(broadcast) <= 8 * err_index, "words broadcast from or past the failed beat"
    assert not mem.violations, mem.violations

    # requests cover the table contiguously from its base
    requests = mem.requests[request_mark:]
    position = addr
    for _, req_addr, beats in requests:
        assert req_addr == position, f"request at {req_addr:#x}, expected {position:#x}"
        position += 64 * beats
    if expect == "ok":
        assert position == addr + 8 * TBL_WORDS
    assert position <= addr + 8 * TBL_WORDS
    return done_cycle - accept


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_basis_random(dut):
    env = CsrEnv(dut, seed=31)
    await env.start()
    rng = env.rng
    mem = TableMemory(env, rng, latency=(1, 60), ready_prob=0.5, gap_prob=0.3)
    loaded = {}
    for trial in range(8):
        set_index = rng.randrange(env.cfg["sets"])
        page = rng.randrange(1, 256) * 4096
        addr = page + rng.choice([0, 64, 1024, 4096 - 64, 4096 - 15 * 64, 64 * rng.randrange(64)])
        words = make_table(rng, *good_header(rng, env.cfg))
        mem.place(addr, words)
        await run_basis(env, mem, set_index, addr, rng.randrange(8), words, "ok")
        loaded[set_index] = words
        del mem.tables[addr]

    # registers show what was loaded
    valid = sum(1 << s for s in loaded)
    assert await env.rd(REG["SET_VALID"]) == valid
    for s in range(env.cfg["sets"]):
        expect = loaded[s][0] & 0xFFFFFF1F if s in loaded else 0
        assert await env.rd(REG[f"SET_INFO{s}"]) == expect


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_basis_throughput(dut):
    """The broadcast, not the latency, sets the length of a basis."""
    env = CsrEnv(dut, seed=32)
    await env.start()
    rng = env.rng
    for latency in (20, 120, 300):
        mem = TableMemory(env, rng, latency=(latency, latency), ready_prob=1.0, gap_prob=0.0)
        words = make_table(rng, *good_header(rng, env.cfg))
        mem.place(0x40000, words)
        length = await run_basis(env, mem, 1, 0x40000, 2, words, "ok")
        assert length <= TBL_WORDS + latency + 16, f"latency {latency}: basis took {length} cycles"
        assert mem.max_outstanding_requests >= 2
        dut._log.info("latency %d: %d cycles, %d requests in flight at most", latency, length,
                      mem.max_outstanding_requests)
        mem.task.cancel()
        await env.cycles(2)


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_basis_bad_header(dut):
    env = CsrEnv(dut, seed=33)
    await env.start()
    rng = env.rng
    cfg = env.cfg
    top, limbs = cfg["log_n_max"], cfg["limbs"]
    cases = [
        ((9, 1, 0), "inv"),
        ((top + 1, 1, 0), "inv"),
        ((31, 4, 0), "inv"),
        ((0, 1, 0), "inv"),
        ((12, 0, 0), "inv"),
        ((12, 0, 3), "inv"),
        ((10, limbs, 1), "inv"),
        ((10, 1, limbs), "inv"),
        ((11, 255, 255), "inv"),
        ((10, 1, 0), "ok"),
        ((top, limbs, 0), "ok"),
        ((top, 1, limbs - 1), "ok"),
        # auxiliary base: one prime alone is refused, and Q + k + k_a is bounded
        ((12, 2, 1, 1), "inv"),
        ((12, 1, 0, 1), "inv"),
        ((12, limbs - 2, 1, 2), "inv"),
        ((12, 1, 0, limbs), "inv"),
        ((12, 3, 1, 255), "inv"),
        ((12, 200, 0, 56), "inv"),
        ((12, 2, 1, 2), "ok"),
        ((top, limbs - 3, 1, 2), "ok"),
        ((top, 1, 0, limbs - 1), "ok"),
        ((10, limbs // 2, 0, limbs // 2), "ok"),
    ]
    mem = TableMemory(env, rng, latency=(2, 30), ready_prob=0.8, gap_prob=0.1)
    for k, (header, expect) in enumerate(cases):
        words = make_table(rng, *header)
        addr = 0x100000 + 0x10000 * k
        mem.place(addr, words)
        await run_basis(env, mem, k % cfg["sets"], addr, k % 8, words, expect, err_index=0)
    # reserved header bits are ignored
    words = make_table(rng, 12, 2, 2, header_extra=0xFFFF_FFFF_0000_00E0)
    mem.place(0x900000, words)
    await run_basis(env, mem, 3, 0x900000, 1, words, "ok")


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_basis_read_error(dut):
    env = CsrEnv(dut, seed=34)
    await env.start()
    rng = env.rng
    mem = TableMemory(env, rng, latency=(2, 50), ready_prob=0.7, gap_prob=0.2)
    for k, beat in enumerate([0, 1, 37, 200, 511, 1023]):
        words = make_table(rng, *good_header(rng, env.cfg))
        addr = 0x200000 + 0x10000 * k
        mem.place(addr, words)
        mem.err_beats = {addr + 64 * beat}
        await run_basis(env, mem, 5, addr, 6, words, "mem", err_index=beat)
        # the set loads again once the memory answers
        mem.err_beats = set()
        await run_basis(env, mem, 5, addr, 7, words, "ok")
    # error on the header beat with a bad header reports the memory error
    words = make_table(rng, 3, 0, 0)
    mem.place(0x300000, words)
    mem.err_beats = {0x300000}
    await run_basis(env, mem, 0, 0x300000, 0, words, "mem", err_index=0)


@cocotb.test(timeout_time=12000, timeout_unit="us")
async def test_basis_bad_header_read_error(dut):
    """A bad header is judged only once the whole table has been read."""
    env = CsrEnv(dut, seed=37)
    await env.start()
    rng = env.rng
    cfg = env.cfg
    top, limbs = cfg["log_n_max"], cfg["limbs"]
    faults = {
        "log_n low": (9, 2, 1, 0),
        "log_n high": (top + 1, 2, 1, 0),
        "no Q prime": (12, 0, 2, 0),
        "one auxiliary prime": (12, 2, 1, 1),
        "too many primes": (10, limbs - 2, 2, 2),
    }
    mem = TableMemory(env, rng, latency=(1, 300), ready_prob=0.8, gap_prob=0.1)
    set_index = 1
    resident = make_table(rng, *good_header(rng, cfg))
    mem.place(0x10000, resident)

    for k, (name, header) in enumerate(faults.items()):
        for beat in (1, rng.randrange(2, 1023), 1023, None):
            # the set is resident before each bad table
            mem.err_beats = set()
            await run_basis(env, mem, set_index, 0x10000, 0, resident, "ok")
            before = env.set_info()[set_index]

            words = make_table(rng, *header)
            addr = 0x400000 + 0x10000 * k
            mem.place(addr, words)
            mem.err_beats = set() if beat is None else {addr + 64 * beat}
            word_mark, err_mark, request_mark = len(env.const_words), len(env.errs), len(mem.requests)
            await run_basis(env, mem, set_index, addr, k, words, "inv" if beat is None else "mem", err_index=0)
            case = f"{name}, error beat {beat}"

            info = env.set_info()[set_index]
            assert info["valid"] == 0, f"{case}: set resident"
            assert {key: info[key] for key in info if key != "valid"} == \
                   {key: before[key] for key in before if key != "valid"}, f"{case}: set info {info}"
            assert len(env.const_words) == word_mark, f"{case}: words of the table broadcast"
            assert (await env.rd(REG["SET_VALID"])) >> set_index & 1 == 0, f"{case}: SET_VALID set"

            # the table is requested whole, up to the error beat at least
            requested = sum(64 * beats for _, _, beats in mem.requests[request_mark:])
            if beat is None:
                assert requested == 8 * TBL_WORDS, f"{case}: {requested} bytes requested"
                last_request = mem.requests[-1][0]
                assert env.errs[err_mark][0] > last_request, f"{case}: INVALID before the last request"
            else:
                assert requested >= 64 * (beat + 1), f"{case}: error beat not requested"
            del mem.tables[addr]

    # reset in the middle of a table with a bad header
    mem.err_beats = set()
    words = make_table(rng, *faults["no Q prime"])
    mem.place(0x700000, words)
    await env.issue_basis(set_index, 0x700000, 5)
    await env.cycles(3000)
    await env.reset()
    marks = len(env.dones), len(env.errs)
    await env.cycles(100)
    assert (len(env.dones), len(env.errs)) == marks, "events after reset"
    assert val(dut.tbl_req_valid) == 0 and val(dut.uop_ready) == 1
    mem.flush()

    # a good table loads after the failures
    words = make_table(rng, *good_header(rng, cfg))
    mem.place(0x800000, words)
    await run_basis(env, mem, set_index, 0x800000, 3, words, "ok")


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_basis_skip(dut):
    env = CsrEnv(dut, seed=35)
    await env.start()
    rng = env.rng
    mem = TableMemory(env, rng)
    words = make_table(rng, *good_header(rng, env.cfg))
    mem.place(0x1000, words)
    await run_basis(env, mem, 4, 0x1000, 3, words, "ok")
    info = env.set_info()
    requests = len(mem.requests)
    words_seen = len(env.const_words)
    for k in range(6):
        done_mark = len(env.dones)
        accept = await env.issue_basis(4, 0x1000, k, skip=True)
        await env.wait_done(done_mark + 1, limit=4)
        assert env.dones[done_mark][1] == k
        assert env.dones[done_mark][0] - accept <= 1, "skip did not complete at once"
    # back to back, valid held high
    await FallingEdge(dut.clk)
    done_mark = len(env.dones)
    dut.uop_valid.value = 1
    dut.uop_skip.value = 1
    taken = 0
    for _ in range(10):
        taken += val(dut.uop_ready)
        await FallingEdge(dut.clk)
    dut.uop_valid.value = 0
    await env.cycles(3)
    assert len(env.dones) - done_mark == taken and taken >= 5
    assert len(mem.requests) == requests and len(env.const_words) == words_seen
    assert env.set_info() == info and not env.errs


@cocotb.test(timeout_time=3000, timeout_unit="us")
async def test_basis_reset_under_traffic(dut):
    env = CsrEnv(dut, seed=36)
    await env.start()
    rng = env.rng
    mem = TableMemory(env, rng, latency=(5, 80), ready_prob=0.6, gap_prob=0.2)
    words = make_table(rng, *good_header(rng, env.cfg))
    mem.place(0x8000, words)
    await run_basis(env, mem, 6, 0x8000, 1, words, "ok")
    for wait in (3, 150, 2500, 8000):
        await env.issue_basis(2, 0x8000, 2)
        await env.cycles(wait)
        await env.wr(REG["IRQ_ENABLE"], 7)
        await env.reset()
        marks = len(env.dones), len(env.errs)
        await env.cycles(100)
        assert (len(env.dones), len(env.errs)) == marks, "events after reset"
        assert all(not info["valid"] for info in env.set_info())
        assert val(dut.tbl_req_valid) == 0 and val(dut.cw_valid) == 0 and val(dut.uop_ready) == 1
        assert await env.rd(REG["IRQ_ENABLE"]) == 0
        mem.flush()
        await run_basis(env, mem, 2, 0x8000, 4, words, "ok")


# -----------------------------------------------------------------------------
# Conversion table fetch
# -----------------------------------------------------------------------------

def conv_table(rng, words):
    """Random words of a conversion table, padded to whole beats."""
    return [rng.getrandbits(64) for _ in range((words + 7) // 8 * 8)]


async def run_conv(env, mem, addr, ctx, words, table, expect="ok", err_index=None, slot=0):
    """Run one conversion fetch into constant slot `slot` and check its broadcast, events and requests."""
    set_mark = env.set_info()
    word_mark, conv_mark = len(env.const_words), len(env.conv_words)
    done_mark, err_mark, request_mark = len(env.dones), len(env.errs), len(mem.requests)
    set_index = env.rng.randrange(env.cfg["sets"])
    await env.issue_basis(set_index, addr, ctx, op=CSR_CONV, words=words, slot=slot)
    await env.wait_done(done_mark + 1)
    done_cycle = env.dones[done_mark][0]
    await env.cycles(20)
    assert len(env.dones) == done_mark + 1, "more than one done"
    assert env.dones[done_mark][1] == ctx
    assert len(env.const_words) == word_mark, "conversion words broadcast as table words"
    assert env.set_info() == set_mark, "a conversion fetch changed the set information"

    beats = (words + 7) // 8
    broadcast = env.conv_words[conv_mark:]
    for position, (cycle, got_ctx, index, data, got_slot) in enumerate(broadcast):
        assert got_ctx == ctx, f"word {index} for context {got_ctx}"
        assert got_slot == slot, f"word {index} for slot {got_slot}, expected {slot}"
        assert index == position, f"word {position} broadcast as index {index}"
        assert data == table[index], f"word {index}: {data:#x}, expected {table[index]:#x}"
        assert cycle < done_cycle, "word after done"
    errs = env.errs[err_mark:]
    if expect == "ok":
        assert not errs, f"unexpected error {errs}"
        assert len(broadcast) == 8 * beats, f"{len(broadcast)} words broadcast, expected {8 * beats}"
    else:
        assert errs and errs[0][1:] == (ctx, ERR_MEM) and len(errs) == 1, f"errors {errs}"
        assert len(broadcast) <= 8 * err_index, "words broadcast from or past the failed beat"
    assert not mem.violations, mem.violations

    position = addr
    for _, req_addr, req_beats in mem.requests[request_mark:]:
        assert req_addr == position, f"request at {req_addr:#x}, expected {position:#x}"
        position += 64 * req_beats
    assert position <= addr + 64 * beats
    if expect == "ok":
        assert position == addr + 64 * beats
    return done_cycle


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_conv_fetch(dut):
    """Conversion tables of several sizes reach the context's slot word by word, in order with bases."""
    env = CsrEnv(dut, seed=51)
    await env.start()
    rng = env.rng
    mem = TableMemory(env, rng, latency=(2, 60), ready_prob=0.6, gap_prob=0.2)
    # 1,312 is the largest int table: modup int with l = 33 and k_a = 31 at 64 primes per set
    sizes = [1, 8, 9, 256 + 3 * 5, 256 + 16 * 16 // 4, 256 + 64 * 64 // 4, 256 + 32 * 33, 8191]
    for k, words in enumerate(sizes):
        table = conv_table(rng, words)
        addr = 0x400000 + 0x10000 * k + 64 * rng.randrange(64)
        mem.place(addr, table)
        await run_conv(env, mem, addr, k % 8, words, table)

    # a basis, a fetch and a basis again, queued back to back
    first = make_table(rng, *good_header(rng, env.cfg))
    second = make_table(rng, *good_header(rng, env.cfg))
    table = conv_table(rng, 300)
    mem.place(0x800000, first)
    mem.place(0x820000, table)
    mem.place(0x840000, second)
    await run_basis(env, mem, 2, 0x800000, 1, first, "ok")
    await run_conv(env, mem, 0x820000, 6, 300, table)
    await run_basis(env, mem, 3, 0x840000, 4, second, "ok")
    assert await env.rd(REG["SET_VALID"]) & 0xC == 0xC


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_conv_int_tables(dut):
    """The two parts of a tqscale int table reach slots 0 and 1 of one context, each indexed from its own
    base, and the largest modup int table arrives whole."""
    env = CsrEnv(dut, seed=55)
    await env.start()
    rng = env.rng
    mem = TableMemory(env, rng, latency=(2, 60), ready_prob=0.6, gap_prob=0.2)
    limbs = env.cfg["limbs"]
    shapes = [(limbs // 2, limbs // 2), (limbs - 2, 2), (1, limbs - 1), (3, 4)]
    for k, (q_count, a_count) in enumerate(shapes):
        addr = 0xA00000 + 0x20000 * k + 64 * rng.randrange(64)
        floor_words = 256 + a_count * q_count
        sk_words = 256 + (q_count + 1) * (a_count - 1)
        floor_table = conv_table(rng, floor_words)
        sk_table = conv_table(rng, sk_words)
        mem.place(addr, floor_table)
        mem.place(addr + 16384, sk_table)
        ctx = rng.randrange(8)
        await run_conv(env, mem, addr, ctx, floor_words, floor_table, slot=0)
        await run_conv(env, mem, addr + 16384, ctx, sk_words, sk_table, slot=1)

    # modup int at its largest: l = 33 and k_a = 31 give 256 + 32 x 33 = 1,312 words
    if limbs == 64:
        table = conv_table(rng, 1312)
        mem.place(0xC00000, table)
        await run_conv(env, mem, 0xC00000, 5, 1312, table)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_conv_read_error(dut):
    """A read error of a conversion table gives MEM for its context and one done after the drain."""
    env = CsrEnv(dut, seed=52)
    await env.start()
    rng = env.rng
    mem = TableMemory(env, rng, latency=(2, 50), ready_prob=0.7, gap_prob=0.2)
    words = 256 + 12 * 4
    for k, beat in enumerate([0, 5, (words + 7) // 8 - 1]):
        table = conv_table(rng, words)
        addr = 0x600000 + 0x10000 * k
        mem.place(addr, table)
        mem.err_beats = {addr + 64 * beat}
        await run_conv(env, mem, addr, 3 + k, words, table, "mem", err_index=beat)
        mem.err_beats = set()
        await run_conv(env, mem, addr, 3 + k, words, table)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_conv_skip(dut):
    """A skipped fetch reads nothing and completes at once."""
    env = CsrEnv(dut, seed=53)
    await env.start()
    mem = TableMemory(env, env.rng)
    for k in range(4):
        done_mark = len(env.dones)
        accept = await env.issue_basis(0, 0x1000, k, skip=True, op=CSR_CONV, words=300)
        await env.wait_done(done_mark + 1, limit=4)
        assert env.dones[done_mark] == (env.dones[done_mark][0], k)
        assert env.dones[done_mark][0] - accept <= 1, "skip did not complete at once"
    await env.cycles(10)
    assert not mem.requests and not env.conv_words and not env.const_words and not env.errs


# -----------------------------------------------------------------------------
# Digit constants fetch
# -----------------------------------------------------------------------------

def digit_slot(index, size, targets):
    """Slot word of word `index` of a packed digit table."""
    if index < size:
        return 64 + index
    if index < size + targets:
        return 128 + index - size
    return 256 + index - size - targets


async def run_digit(env, mem, addr, ctx, size, targets, table, expect="ok", err_index=None, slot=0):
    """Run one digit fetch into constant slot `slot` and check that every word reaches its slot index."""
    words = size + targets + size * targets
    word_mark, conv_mark = len(env.const_words), len(env.conv_words)
    done_mark, err_mark = len(env.dones), len(env.errs)
    await env.issue_basis(env.rng.randrange(env.cfg["sets"]), addr, ctx, op=CSR_DIGIT, words=words, size=size,
                          targets=targets, slot=slot)
    await env.wait_done(done_mark + 1)
    done_cycle = env.dones[done_mark][0]
    await env.cycles(20)
    assert len(env.dones) == done_mark + 1 and env.dones[done_mark][1] == ctx
    assert len(env.const_words) == word_mark, "digit words broadcast as table words"
    beats = (words + 7) // 8
    broadcast = env.conv_words[conv_mark:]
    for position, (cycle, got_ctx, index, data, got_slot) in enumerate(broadcast):
        assert got_ctx == ctx, f"word {position} for context {got_ctx}"
        assert got_slot == slot, f"word {position} for slot {got_slot}, expected {slot}"
        want = digit_slot(position, size, targets)
        assert index == want, f"size {size} targets {targets}: word {position} to slot {index}, expected {want}"
        assert data == table[position], f"word {position}: {data:#x}, expected {table[position]:#x}"
        assert cycle < done_cycle, "word after done"
    errs = env.errs[err_mark:]
    if expect == "ok":
        assert not errs, f"unexpected error {errs}"
        assert len(broadcast) == 8 * beats, f"{len(broadcast)} words broadcast, expected {8 * beats}"
    else:
        assert errs and errs[0][1:] == (ctx, ERR_MEM) and len(errs) == 1, f"errors {errs}"
        assert len(broadcast) <= 8 * err_index, "words broadcast from or past the failed beat"
    assert not mem.violations, mem.violations


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_digit_fetch(dut):
    """Digit tables of several shapes reach the slot indices of ymul, corr and the matrix, a read error gives
    MEM, a skip reads nothing."""
    env = CsrEnv(dut, seed=54)
    await env.start()
    rng = env.rng
    mem = TableMemory(env, rng, latency=(2, 60), ready_prob=0.6, gap_prob=0.2)
    limbs = env.cfg["limbs"]
    shapes = [(1, 1), (1, 7), (3, 5), (limbs // 4, limbs - limbs // 4), (limbs - 1, 1), (2, limbs - 2)]
    for k, (size, targets) in enumerate(shapes):
        words = size + targets + size * targets
        table = conv_table(rng, words)
        addr = 0x500000 + 0x10000 * k + 64 * rng.randrange(64)
        mem.place(addr, table)
        await run_digit(env, mem, addr, k % 8, size, targets, table, slot=k % 2)

    size, targets = 3, 9
    words = size + targets + size * targets
    for k, beat in enumerate([0, (words + 7) // 8 - 1]):
        table = conv_table(rng, words)
        addr = 0x700000 + 0x10000 * k
        mem.place(addr, table)
        mem.err_beats = {addr + 64 * beat}
        await run_digit(env, mem, addr, 2 + k, size, targets, table, "mem", err_index=beat)
        mem.err_beats = set()
        await run_digit(env, mem, addr, 2 + k, size, targets, table)

    requests, conv_mark = len(mem.requests), len(env.conv_words)
    done_mark = len(env.dones)
    accept = await env.issue_basis(0, 0x1000, 5, skip=True, op=CSR_DIGIT, words=words, size=size, targets=targets)
    await env.wait_done(done_mark + 1, limit=4)
    assert env.dones[done_mark][0] - accept <= 1, "skip did not complete at once"
    await env.cycles(10)
    assert len(mem.requests) == requests and len(env.conv_words) == conv_mark


# -----------------------------------------------------------------------------
# Tile link registers
# -----------------------------------------------------------------------------

@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_link_registers(dut):
    """Reset values, kept fields, the TILE lock, CTRL.HALT_AT and the link inputs."""
    env = CsrEnv(dut, seed=51)
    await env.start()
    rng = env.rng
    model = RegModel(env.cfg)
    for name in ("TILE", "LINK_CTRL", "LINK_STATUS", "SEQ_BASE", "SEQ_NEXT", "HALT_AT", "PERF_LINK_BUSY_LO",
                 "PERF_LINK_BUSY_HI"):
        assert await env.rd(REG[name]) == 0, f"{name} not 0 after reset"
    assert link_outputs(dut) == model.link()

    # bits kept by each read-write register
    for name, mask in (("TILE", 0x7F3F), ("LINK_CTRL", 0x1), ("SEQ_BASE", 0xFFFF), ("HALT_AT", MASK32)):
        await env.wr(REG[name], MASK32)
        model.write(REG[name], MASK32, 0xF)
        assert await env.rd(REG[name]) == mask, f"{name} keeps {await env.rd(REG[name]):#x}"
        assert link_outputs(dut) == model.link(), f"{name}: {link_outputs(dut)}"
        await env.wr(REG[name], 0)
        model.write(REG[name], 0, 0xF)
    assert link_outputs(dut) == model.link()

    # TILE takes writes only while LINK_CTRL.ENABLE is 0
    await env.wr(REG["TILE"], 3 << 8 | 5)
    await env.wr(REG["LINK_CTRL"], 1)
    assert val(dut.link_enable) == 1
    await env.wr(REG["TILE"], 4 << 8 | 1)
    await env.wr_bytes(REG["TILE"] + 1, b"\x07")
    assert await env.rd(REG["TILE"]) == 3 << 8 | 5, "TILE written while the link is enabled"
    assert val(dut.link_tile) == 5 and val(dut.link_tiles) == 3

    # SEQ_BASE and HALT_AT stay writable while enabled
    await env.wr(REG["SEQ_BASE"], 0xABCD_BEEF)
    await env.wr(REG["HALT_AT"], 0x1234_5678)
    assert await env.rd(REG["SEQ_BASE"]) == 0xBEEF and val(dut.link_seq_base) == 0xBEEF
    assert await env.rd(REG["HALT_AT"]) == 0x1234_5678 and val(dut.link_halt_at) == 0x1234_5678
    await env.wr_bytes(REG["HALT_AT"] + 2, b"\x00")
    assert await env.rd(REG["HALT_AT"]) == 0x1200_5678

    # a write of 0 to LINK_CTRL by its byte clears ENABLE, and TILE unlocks
    await env.wr_bytes(REG["LINK_CTRL"] + 1, b"\xff")
    assert val(dut.link_enable) == 1, "ENABLE changed without its byte strobe"
    await env.wr_bytes(REG["LINK_CTRL"], b"\x00")
    assert val(dut.link_enable) == 0
    await env.wr_bytes(REG["TILE"] + 1, b"\x07")
    assert await env.rd(REG["TILE"]) == 7 << 8 | 5
    await env.wr(REG["TILE"], 64 << 8 | 63)
    assert val(dut.link_tile) == 63 and val(dut.link_tiles) == 64

    # a count above 64 acts as 64 and reads back as written
    for count in (65, 100, 127):
        await env.wr(REG["TILE"], count << 8 | 2)
        assert await env.rd(REG["TILE"]) == count << 8 | 2
        assert val(dut.link_tiles) == 64

    # CTRL.HALT_AT is bit 3, beside ENABLE and HALT, and RESUME still reads 0
    await env.wr(REG["CTRL"], CTRL_HALT_AT)
    assert await env.rd(REG["CTRL"]) == CTRL_HALT_AT
    assert val(dut.link_halt_at_en) == 1 and val(dut.ring_halt) == 0 and val(dut.ring_enable) == 0
    await env.wr(REG["CTRL"], 0xF)
    assert await env.rd(REG["CTRL"]) == 0xB
    assert val(dut.link_halt_at_en) == 1 and val(dut.ring_halt) == 1 and val(dut.ring_enable) == 1
    await env.wr(REG["CTRL"], 0x3)
    assert val(dut.link_halt_at_en) == 0 and await env.rd(REG["CTRL"]) == 0x3
    await env.wr(REG["CTRL"], 0)

    # SEQ_NEXT and LINK_STATUS.UP read the link inputs
    for _ in range(20):
        seq, up = rng.getrandbits(16), rng.getrandbits(1)
        await FallingEdge(dut.clk)
        dut.seq_next.value = seq
        dut.link_up.value = up
        assert await env.rd(REG["SEQ_NEXT"]) == seq
        assert await env.rd(REG["LINK_STATUS"]) == up
    await env.wr(REG["SEQ_NEXT"], MASK32)
    assert await env.rd(REG["SEQ_NEXT"]) == seq, "SEQ_NEXT took a write"
    assert await env.rd(REG["IRQ_STATUS"]) == 0, "UP set an interrupt"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_link_status_irq(dut):
    """DOWN and PROTOCOL stick until a write of 1 and set IRQ_STATUS.LINK."""
    env = CsrEnv(dut, seed=52)
    await env.start()
    dut.link_up.value = 1

    await pulse(env, ["link_down"])
    await env.cycles(2)
    assert await env.rd(REG["LINK_STATUS"]) == LINK_UP | LINK_DOWN
    assert await env.rd(REG["IRQ_STATUS"]) == IRQ_LINK
    assert val(dut.irq) == 0, "irq without enable"
    await env.wr(REG["IRQ_ENABLE"], 0xF)
    assert await env.rd(REG["IRQ_ENABLE"]) == 0xF
    await env.cycles(1)
    assert val(dut.irq) == 1
    await env.wr(REG["IRQ_ENABLE"], 0x7)
    await env.cycles(1)
    assert val(dut.irq) == 0, "irq with LINK disabled"
    await env.wr(REG["IRQ_ENABLE"], IRQ_LINK)

    # clearing IRQ_STATUS.LINK leaves DOWN set, and UP is read-only
    await env.wr(REG["IRQ_STATUS"], IRQ_LINK)
    await env.cycles(1)
    assert val(dut.irq) == 0 and await env.rd(REG["IRQ_STATUS"]) == 0
    await env.wr(REG["LINK_STATUS"], LINK_UP)
    assert await env.rd(REG["LINK_STATUS"]) == LINK_UP | LINK_DOWN
    await env.wr_bytes(REG["LINK_STATUS"] + 1, b"\xff")
    assert await env.rd(REG["LINK_STATUS"]) == LINK_UP | LINK_DOWN, "W1C acted without its byte strobe"
    await env.wr(REG["LINK_STATUS"], LINK_DOWN)
    assert await env.rd(REG["LINK_STATUS"]) == LINK_UP
    assert await env.rd(REG["IRQ_STATUS"]) == 0, "clearing DOWN set LINK"

    # PROTOCOL alone, then both, each cleared on its own
    await pulse(env, ["link_protocol"])
    await env.cycles(2)
    assert await env.rd(REG["LINK_STATUS"]) == LINK_UP | LINK_PROTOCOL
    assert await env.rd(REG["IRQ_STATUS"]) == IRQ_LINK and val(dut.irq) == 1
    await pulse(env, ["link_down", "link_protocol"])
    await env.cycles(2)
    assert await env.rd(REG["LINK_STATUS"]) == LINK_UP | LINK_DOWN | LINK_PROTOCOL
    await env.wr(REG["LINK_STATUS"], LINK_PROTOCOL)
    assert await env.rd(REG["LINK_STATUS"]) == LINK_UP | LINK_DOWN
    await env.wr(REG["LINK_STATUS"], 0)
    assert await env.rd(REG["LINK_STATUS"]) == LINK_UP | LINK_DOWN
    await env.wr(REG["LINK_STATUS"], 0x7)
    assert await env.rd(REG["LINK_STATUS"]) == LINK_UP

    # a second event while DOWN is still set sets LINK again
    await pulse(env, ["link_down"])
    await env.wr(REG["IRQ_STATUS"], IRQ_LINK)
    await env.cycles(1)
    assert val(dut.irq) == 0
    await pulse(env, ["link_down"])
    await env.cycles(2)
    assert await env.rd(REG["IRQ_STATUS"]) == IRQ_LINK and val(dut.irq) == 1
    assert await env.rd(REG["LINK_STATUS"]) == LINK_UP | LINK_DOWN

    # the other sources keep their bits beside LINK
    await pulse(env, ["st_retire_pulse", "st_retire_error"])
    await env.cycles(2)
    assert await env.rd(REG["IRQ_STATUS"]) == IRQ_LINK | 0x2
    await env.wr(REG["IRQ_STATUS"], 0x7)
    assert await env.rd(REG["IRQ_STATUS"]) == IRQ_LINK
    await env.wr(REG["IRQ_STATUS"], 0xF)
    assert await env.rd(REG["IRQ_STATUS"]) == 0

    # busy is counted in PERF_LINK_BUSY, not in the status
    await pulse(env, ["link_busy"], cycles=5)
    await env.cycles(2)
    assert await env.rd(REG["LINK_STATUS"]) == LINK_UP | LINK_DOWN
    dut.link_up.value = 0
    await env.cycles(1)
    assert await env.rd(REG["LINK_STATUS"]) == LINK_DOWN


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_link_status_set_wins(dut):
    """A link event in the cycle of a W1C clear leaves DOWN, PROTOCOL and LINK set."""
    env = CsrEnv(dut, seed=54)
    await env.start(axil=False)
    raw = RawLite(env)

    await FallingEdge(dut.clk)
    start = env.cycle
    task = cocotb.start_soon(raw.write(REG["CTRL"], 2, 0xF))
    while not val(dut.ring_halt):
        await FallingEdge(dut.clk)
    commit = env.cycle - start - 1
    await task

    for name, bit in (("link_down", LINK_DOWN), ("link_protocol", LINK_PROTOCOL)):
        results = {}
        for offset in range(-3, 4):
            await pulse(env, [name])
            await env.cycles(2)
            assert await raw.read(REG["LINK_STATUS"]) == bit
            assert await raw.read(REG["IRQ_STATUS"]) == IRQ_LINK

            async def event():
                await env.cycles(commit + offset)
                getattr(dut, name).value = 1
                await FallingEdge(dut.clk)
                getattr(dut, name).value = 0

            events = cocotb.start_soon(event())
            await raw.write(REG["LINK_STATUS"], bit, 0xF)
            await events
            await env.cycles(2)
            results[offset] = await raw.read(REG["LINK_STATUS"])
            assert await raw.read(REG["IRQ_STATUS"]) == IRQ_LINK
            await raw.write(REG["LINK_STATUS"], 0x7, 0xF)
            await raw.write(REG["IRQ_STATUS"], 0xF, 0xF)
        expect = {offset: 0 if offset < 0 else bit for offset in results}
        assert results == expect, f"{name}: LINK_STATUS after clear, by event offset: {results}"


def random_firsts(rng, total, tiles):
    """First primes of each tile: runs from 0 that move forwards and end at or below total."""
    return [0] + sorted(rng.randint(0, total) for _ in range(tiles - 1))


def largest_share(firsts, total):
    ends = firsts[1:] + [total]
    return max(end - first for first, end in zip(firsts, ends))


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_basis_partitioned(dut):
    """Share fields of a partitioned table on one tile, and each share check failing alone."""
    env = CsrEnv(dut, seed=53)
    await env.start()
    rng = env.rng
    cfg = env.cfg
    limbs = cfg["limbs"]
    mem = TableMemory(env, rng, latency=(1, 60), ready_prob=0.6, gap_prob=0.2)

    def table(tiles, q_count=None, p_count=None, slack=True):
        q_count = q_count if q_count is not None else rng.randint(2, limbs - 2)
        p_count = p_count if p_count is not None else rng.randint(0, limbs - q_count)
        words = make_table(rng, rng.randint(10, cfg["log_n_max"]), q_count, p_count)
        q_firsts = random_firsts(rng, q_count, tiles)
        p_firsts = random_firsts(rng, p_count, tiles)
        q_max = largest_share(q_firsts, q_count)
        p_max = largest_share(p_firsts, p_count)
        if slack:
            q_max = rng.randint(q_max, q_count)
            p_max = rng.randint(p_max, p_count)
        set_shares(words, tiles, q_firsts, p_firsts, q_max, p_max, extra=rng.getrandbits(40) << 24)
        return words, q_firsts, p_firsts

    def share_bytes(words, first_word):
        return bytearray(b"".join(words[first_word + k].to_bytes(8, "little") for k in range(8)))

    def put_bytes(words, first_word, data):
        for k in range(8):
            words[first_word + k] = int.from_bytes(bytes(data[8 * k:8 * k + 8]), "little")

    def with_byte(words, first_word, index, value):
        data = share_bytes(words, first_word)
        data[index] = value
        put_bytes(words, first_word, data)
        return words

    cases = []

    # tables that load: first, middle and last tiles, empty shares, 0 or 1 tiles with any TILE register
    for tiles in (2, 3, 4, 7):
        for tile in sorted({0, rng.randrange(tiles), tiles - 1}):
            words, _, _ = table(tiles)
            cases.append((f"T={tiles} tile {tile}", words, (tile, tiles), "ok"))
    words, _, _ = table(3, q_count=limbs // 2, p_count=2, slack=False)
    set_shares(words, 3, [0, 0, limbs // 4], [0, 2, 2], limbs // 2 - limbs // 4, 2)
    cases.append(("empty Q and P shares of tile 0", words, (0, 3), "ok"))
    cases.append(("empty P share of the last tile", list(words), (2, 3), "ok"))
    words, _, _ = table(64, q_count=limbs - 1, p_count=1)
    cases.append(("T=64 last tile", words, (63, 64), "ok"))
    cases.append(("T=64 tile 62", list(words), (62, 64), "ok"))
    for tiles in (0, 1):
        words, _, _ = table(4)
        words[2] = words[2] & ~0x7F | tiles
        cases.append((f"T={tiles} on a tile of a ring", words, (2, 5), "ok"))
    words, _, _ = table(3)
    with_byte(words, 8, 3, 0xFF)
    with_byte(words, 16, 40, 0xEE)
    cases.append(("bytes of other tiles unread", words, (0, 3), "ok"))

    # each check failing alone, on a table that loads on its tile
    words, _, _ = table(3)
    cases.append(("T differs from TILE.COUNT", words, (1, 4), "inv"))
    words, _, _ = table(3)
    cases.append(("TILE.INDEX not below T", words, (3, 3), "inv"))
    words, _, _ = table(65)
    cases.append(("more than 64 tiles", words, (63, 65), "inv"))
    words, _, _ = table(64, q_count=limbs - 1, p_count=1)
    cases.append(("T=64 on a TILE.COUNT above 64", words, (5, 100), "ok"))
    words, _, _ = table(100)
    cases.append(("T=100 on a TILE.COUNT of 100", words, (5, 100), "inv"))
    words, _, _ = table(3, q_count=6, p_count=4)
    set_shares(words, 3, [1, 2, 4], [0, 1, 2], 6, 4)
    cases.append(("first Q prime of tile 0 not 0", words, (0, 3), "inv"))
    words, _, _ = table(3, q_count=6, p_count=4)
    set_shares(words, 3, [1, 2, 4], [0, 1, 2], 6, 4)
    cases.append(("first Q prime of tile 1 not 0 is allowed", words, (1, 3), "ok"))
    words, _, _ = table(3, q_count=6, p_count=4)
    set_shares(words, 3, [0, 2, 4], [1, 2, 3], 6, 4)
    cases.append(("first P prime of tile 0 not 0", words, (0, 3), "inv"))
    words, _, _ = table(3, q_count=6, p_count=4)
    set_shares(words, 3, [0, 2, 4], [1, 2, 3], 6, 4)
    cases.append(("first P prime of tile 1 not 0 is allowed", words, (1, 3), "ok"))
    words, _, _ = table(3, q_count=6)
    set_shares(words, 3, [0, 4, 3], [0, 0, 0], 6, words[0] >> 16 & 0xFF)
    cases.append(("Q share backwards", words, (1, 3), "inv"))
    words, _, _ = table(3, q_count=6, p_count=4)
    set_shares(words, 3, [0, 2, 4], [0, 3, 1], 6, 4)
    cases.append(("P share backwards", words, (1, 3), "inv"))
    words, _, _ = table(3, q_count=6, p_count=4)
    set_shares(words, 3, [0, 2, 7], [0, 1, 2], 6, 4)
    cases.append(("Q share ends above Q", words, (1, 3), "inv"))
    words, _, _ = table(3, q_count=6, p_count=4)
    set_shares(words, 3, [0, 2, 4], [0, 1, 5], 6, 4)
    cases.append(("P share ends above k", words, (1, 3), "inv"))
    words, _, _ = table(3, q_count=6, p_count=4)
    set_shares(words, 3, [0, 2, 7], [0, 1, 2], 6, 4)
    cases.append(("last Q share starts above Q", words, (2, 3), "inv"))
    words, _, _ = table(3, q_count=6, p_count=4)
    set_shares(words, 3, [0, 1, 4], [0, 1, 2], 2, 4)
    cases.append(("own Q share above the largest", words, (1, 3), "inv"))
    words, _, _ = table(3, q_count=6, p_count=4)
    set_shares(words, 3, [0, 2, 4], [0, 0, 3], 2, 2)
    cases.append(("own P share above the largest", words, (1, 3), "inv"))
    words, _, _ = table(3, q_count=6, p_count=4)
    set_shares(words, 3, [0, 2, 4], [0, 1, 2], 7, 4)
    cases.append(("largest Q share above Q", words, (0, 3), "inv"))
    words, _, _ = table(3, q_count=6, p_count=4)
    set_shares(words, 3, [0, 2, 4], [0, 1, 2], 6, 5)
    cases.append(("largest P share above k", words, (0, 3), "inv"))

    current = None
    for k, (name, words, tile, expect) in enumerate(cases):
        reference = expected_part(words, *tile)
        assert (reference is not None) == (expect == "ok"), f"{name}: the reference gives {reference}"
        if tile != current:
            await env.wr(REG["TILE"], tile[1] << 8 | tile[0])
            current = tile
        addr = 0x100000 + 0x10000 * k
        mem.place(addr, words)
        set_index = k % cfg["sets"]
        before = env.set_info()[set_index]
        word_mark = len(env.const_words)
        await run_basis(env, mem, set_index, addr, k % 8, words, expect, err_index=3, tile=tile)
        if expect == "inv":
            info = env.set_info()[set_index]
            assert {key: info[key] for key in info if key != "valid"} == \
                   {key: before[key] for key in before if key != "valid"}, f"{name}: set info {info}"
            assert all(index < 24 for _, _, index, _ in env.const_words[word_mark:]), f"{name}: constants broadcast"
        else:
            info = env.set_info()[set_index]
            dut._log.info("%s: %s", name, {key: info[key] for key in PART_FIELDS})
        del mem.tables[addr]
    await env.wr(REG["TILE"], 0)
