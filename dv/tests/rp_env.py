# =============================================================================
# rp_env.py : top-level environment, memories, ring driver, checks
# =============================================================================

import logging
import os
import random
import struct
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

import rp_asm
import rp_model as rm
import rp_tables as rt
from rp_cover import COVER, KEY_READ_PHASE, CommandSampler
from rp_rows import STARTED, RowCheck, install

install()

CLOCK_PS = 2778
OKAY, SLVERR, DECERR = 0, 2, 3

# -----------------------------------------------------------------------------
# Address map of the tests
# -----------------------------------------------------------------------------

RING_BASE  = 0x0001_0000
CPL_BASE   = 0x0002_0000
IMAGE_BASE = 0x0100_0000
TABLE_BASE = 0x0000_0000
TABLE_SIZE = 0x10000


def cfg_sel_from_env():
    return int(os.environ.get("RP_CFG_SEL", "2"))


class TestFailure(AssertionError):
    pass


def _bytes(value, length):
    """Little-endian bytes of a bus value; unknown bits read as 0."""
    try:
        return value.to_unsigned().to_bytes(length, "little")
    except ValueError:
        text = str(value).lower().replace("x", "0").replace("z", "0")
        return int(text, 2).to_bytes(length, "little")


# -----------------------------------------------------------------------------
# AXI4 memory with latency, backpressure and error injection
# -----------------------------------------------------------------------------

class AxiMemory:
    """One AXI4 subordinate on a flattened manager port of the harness."""

    def __init__(self, dut, prefix, clock, reset, memory, seed=1):
        self.dut = dut
        self.prefix = prefix
        self.clock = clock
        self.reset = reset
        self.memory = memory
        self.rng = random.Random(seed)
        self.read_latency = 4
        self.write_latency = 4
        self.ready_probability = 1.0
        self.data_probability = 1.0
        self.held = set()
        self.reorder = False
        self.error_code = SLVERR
        self.write_hooks = []
        self.violations = []
        self.signal = {name: getattr(dut, f"{prefix}_{name}") for name in (
            "awid", "awaddr", "awlen", "awsize", "awburst", "awcache", "awprot", "awvalid", "awready",
            "wdata", "wstrb", "wlast", "wvalid", "wready", "bid", "bresp", "bvalid", "bready",
            "arid", "araddr", "arlen", "arsize", "arburst", "arcache", "arprot", "arvalid", "arready",
            "rid", "rdata", "rresp", "rlast", "rvalid", "rready")}
        self.driven = {}
        self.cycle = 0
        self.busy_cycles = 0
        self.read_beats = 0
        self.write_beats = 0
        self.max_reads = 0
        self.max_writes = 0
        self.ar_log = []
        self.beat_log = None
        self.clear()
        for name in ("awready", "wready", "bvalid", "arready", "rvalid", "bid", "bresp", "rid",
                     "rresp", "rlast", "rdata"):
            self._drive(name, 0)
        self._task = cocotb.start_soon(self._run())

    def clear(self):
        self.reads = []
        self.reads_by_id = {}
        self.current_read = None
        self.writes = deque()
        self.write_data = deque()
        self.responses = deque()
        self.current_response = None

    def _drive(self, name, value):
        if self.driven.get(name) != value:
            self.signal[name].value = value
            self.driven[name] = value

    def _violation(self, text):
        if len(self.violations) < 20:
            self.violations.append(f"{self.prefix} cycle {self.cycle}: {text}")

    def _check_address(self, kind, ident, addr, length, size, burst, cache, prot):
        if size != 6:
            self._violation(f"{kind} size {size}")
        if burst != 1:
            self._violation(f"{kind} burst type {burst}")
        if length > 15:
            self._violation(f"{kind} length {length + 1} beats")
        if addr % 64:
            self._violation(f"{kind} address 0x{addr:x} not beat aligned")
        if addr // 4096 != (addr + 64 * (length + 1) - 1) // 4096:
            self._violation(f"{kind} 0x{addr:x} + {length + 1} beats crosses 4 KiB")
        if cache != 0b0011 or prot != 0:
            self._violation(f"{kind} cache {cache:04b} prot {prot:03b}")
        if ident not in (0, 1, 2, 3):
            self._violation(f"{kind} id {ident}")

    async def _run(self):
        s = self.signal
        while True:
            await RisingEdge(self.clock)
            if not self.reset.value:
                if self.outstanding or COVER.in_flight():
                    COVER.hit("control/reset_under_traffic")
                self.clear()
                for name in ("awready", "wready", "bvalid", "arready", "rvalid"):
                    self._drive(name, 0)
                continue
            self.cycle += 1
            active = False

            # read address
            if s["arvalid"].value:
                active = True
                if not self.driven["arready"]:
                    COVER.hit(f"axi_backpressure/{self.prefix}_ar")
                if self.driven["arready"]:
                    ident = int(s["arid"].value)
                    addr = int(s["araddr"].value)
                    length = int(s["arlen"].value)
                    self._check_address("AR", ident, addr, length, int(s["arsize"].value),
                                        int(s["arburst"].value), int(s["arcache"].value),
                                        int(s["arprot"].value))
                    if self.prefix == "key" and ident == 0:
                        COVER.stream_reads += 1
                    request = [self.cycle + self.read_latency, ident, addr, length + 1, 0]
                    self.reads.append(request)
                    self.ar_log.append((self.cycle, ident, addr, length + 1))
                    if len(self.ar_log) > 4096:
                        del self.ar_log[:2048]
                    self.max_reads = max(self.max_reads, len(self.reads))

            # write address and data
            if s["awvalid"].value:
                active = True
                if not self.driven["awready"]:
                    COVER.hit(f"axi_backpressure/{self.prefix}_aw")
                if self.driven["awready"]:
                    ident = int(s["awid"].value)
                    addr = int(s["awaddr"].value)
                    length = int(s["awlen"].value)
                    self._check_address("AW", ident, addr, length, int(s["awsize"].value),
                                        int(s["awburst"].value), int(s["awcache"].value),
                                        int(s["awprot"].value))
                    self.writes.append([ident, addr, length + 1, 0, False])
                    self.max_writes = max(self.max_writes, len(self.writes) + len(self.responses))
            if s["wvalid"].value:
                active = True
                if not self.driven["wready"]:
                    COVER.hit(f"axi_backpressure/{self.prefix}_w")
                if self.driven["wready"]:
                    data = _bytes(s["wdata"].value, 64)
                    strobe = s["wstrb"].value.to_unsigned()
                    self.write_data.append((data, strobe, bool(s["wlast"].value), self.cycle))
                    self.write_beats += 1
            self._apply_writes()

            # read data beat taken
            if self.driven["rvalid"]:
                active = True
                if not s["rready"].value:
                    self._violation("RREADY low while RVALID")
                else:
                    request = self.current_read
                    request[4] += 1
                    self.read_beats += 1
                    if self.beat_log is not None:
                        self.beat_log.append(("r", request[1], self.cycle))
                    if request[4] == request[3]:
                        self.reads.remove(request)
                        self.current_read = None

            # write response taken
            if self.driven["bvalid"]:
                active = True
                if not s["bready"].value:
                    self._violation("BREADY low while BVALID")
                else:
                    self.current_response = None

            if active or self.reads or self.writes or self.responses:
                self.busy_cycles += 1

            # next cycle outputs; a held channel keeps its ready or its read data low
            for channel in ("ar", "aw", "w"):
                self._drive(f"{channel}ready", int(channel not in self.held
                                                   and self.rng.random() < self.ready_probability))
            self._next_read()
            self._next_response()

    def _apply_writes(self):
        while self.write_data and self.writes:
            burst = self.writes[0]
            data, strobe, last, cycle = self.write_data.popleft()
            ident, addr, beats, taken, failed = burst
            if self.beat_log is not None:
                self.beat_log.append(("w", ident, cycle))
            beat_addr = addr + 64 * taken
            if self.memory.write_error(beat_addr, 64):
                burst[4] = True
            elif strobe:
                if strobe == (1 << 64) - 1:
                    self.memory.write(beat_addr, data)
                else:
                    for lane in range(64):
                        if strobe >> lane & 1:
                            self.memory.write(beat_addr + lane, data[lane:lane + 1])
                for hook in self.write_hooks:
                    hook(beat_addr, data, strobe)
            burst[3] = taken + 1
            if last != (burst[3] == beats):
                self._violation(f"WLAST {int(last)} on beat {burst[3]} of {beats}")
            if burst[3] == beats:
                self.writes.popleft()
                self.responses.append((self.cycle + self.write_latency, ident,
                                       self.error_code if burst[4] else OKAY))

    def _next_read(self):
        if self.current_read is None:
            ready = [r for r in self.reads if r[0] <= self.cycle]
            if ready:
                if self.reorder:
                    firsts = {}
                    for request in self.reads:
                        firsts.setdefault(request[1], request)
                    choices = [r for r in ready if firsts[r[1]] is r]
                    self.current_read = self.rng.choice(choices) if choices else None
                else:
                    self.current_read = ready[0] if ready[0] is self.reads[0] else None
        request = self.current_read
        if request is None or "r" in self.held or self.rng.random() >= self.data_probability:
            if request is not None and request[4]:
                COVER.hit(f"axi_backpressure/{self.prefix}_r")
            self._drive("rvalid", 0)
            return
        _, ident, addr, beats, sent = request
        beat_addr = addr + 64 * sent
        failed = self.memory.read_error(beat_addr, 64)
        if failed and self.prefix == "key" and ident in KEY_READ_PHASE:
            COVER.read_errors.add(KEY_READ_PHASE[ident])
        self._drive("rid", ident)
        self._drive("rdata", int.from_bytes(self.memory.read(beat_addr, 64), "little"))
        self._drive("rresp", self.error_code if failed else OKAY)
        self._drive("rlast", int(sent + 1 == beats))
        self._drive("rvalid", 1)

    def _next_response(self):
        if self.current_response is None and self.responses and self.responses[0][0] <= self.cycle:
            self.current_response = self.responses.popleft()
        elif self.current_response is not None and self.responses and self.responses[0][0] <= self.cycle:
            COVER.hit(f"axi_backpressure/{self.prefix}_b")
        if self.current_response is None:
            self._drive("bvalid", 0)
            return
        _, ident, resp = self.current_response
        self._drive("bid", ident)
        self._drive("bresp", resp)
        self._drive("bvalid", 1)

    @property
    def outstanding(self):
        return len(self.reads) + len(self.writes) + len(self.responses) + (
            self.current_response is not None)


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

class Env:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.cfg_sel = cfg_sel_from_env()
        self.cfg = rm.CONFIGS[self.cfg_sel]
        self.rng = random.Random(seed)
        self.ct_mem = rm.SparseMemory()
        self.key_mem = rm.SparseMemory()
        self.model = rm.Model(self.cfg_sel)
        self.produced = 0
        self.captured = []
        self.checked = 0
        self.image_next = IMAGE_BASE
        self.ring_entries = 64
        self.log = dut._log
        self.rows = None
        # a test sets it to compare the rows after every command, which then runs alone
        self.check_rows_each = False

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------

    async def start(self, reset=True):
        dut = self.dut
        self.clock = Clock(dut.clk_i, CLOCK_PS, unit="ps")
        cocotb.start_soon(self.clock.start())
        dut.rst_ni.value = 0
        for name in ("awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "bready",
                     "araddr", "arprot", "arvalid", "rready"):
            getattr(dut, f"csr_{name}").value = 0
        self.ct = AxiMemory(dut, "ct", dut.clk_i, dut.rst_ni, self.ct_mem, seed=self.rng.random())
        self.key = AxiMemory(dut, "key", dut.clk_i, dut.rst_ni, self.key_mem, seed=self.rng.random())
        self.ct.write_hooks.append(self._capture_record)
        logging.getLogger(f"cocotb.{dut._name}.csr").setLevel(logging.WARNING)
        self.csr = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "csr"), dut.clk_i, dut.rst_ni,
                                 reset_active_level=False)
        if not getattr(self.model, "cover_sampled", False):
            CommandSampler(self.model, rm.STATUS_NAMES, rm.DETAIL_NAMES, self.key_mem)
            self.model.cover_sampled = True
        COVER.in_flight = lambda: self.produced > len(self.captured)
        cocotb.start_soon(self._sample_csr())
        self.rows = RowCheck(self)
        self.rows.attach(self.model)
        STARTED.append(self)
        if reset:
            await self.reset()
        else:
            await self.rows.fill()

    async def _sample_csr(self):
        dut = self.dut
        channels = {"ar": (dut.csr_arvalid, dut.csr_arready), "aw": (dut.csr_awvalid, dut.csr_awready),
                    "w": (dut.csr_wvalid, dut.csr_wready)}
        while channels:
            await RisingEdge(dut.clk_i)
            for name, (valid, ready) in list(channels.items()):
                if dut.rst_ni.value and valid.value and not ready.value:
                    COVER.hit(f"axi_backpressure/csr_{name}")
                    del channels[name]

    async def reset(self, cycles=8, forget_scratchpad=True):
        """Reset the block and the memory models together."""
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, cycles)
        await Timer(CLOCK_PS // 4, unit="ps")
        self.dut.rst_ni.value = 1
        self.model.reset(forget_scratchpad)
        self.produced = 0
        self.captured = []
        self.checked = 0
        if self.rows is not None:
            self.rows.attach(self.model)
            await self.rows.fill()
        await RisingEdge(self.dut.clk_i)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------

    async def read(self, name_or_offset):
        offset = rm.REG.get(name_or_offset, name_or_offset)
        value = await self.csr.read_dword(offset)
        return value

    async def write(self, name_or_offset, value, strobe_bytes=None):
        offset = rm.REG.get(name_or_offset, name_or_offset)
        if offset == rm.REG["CTRL"] and value & rm.CTRL_HALT and (self.ct.outstanding or self.key.outstanding
                                                                  or COVER.in_flight()):
            COVER.hit("control/halt_under_traffic")
        if offset == rm.REG["ECC_INJECT"] and value:
            COVER.ecc_armed(self.key)
        if strobe_bytes is None:
            await self.csr.write_dword(offset, value)
            self.model.write_reg(offset, value)
        else:
            data = struct.pack("<I", value & 0xFFFFFFFF)
            for lane in strobe_bytes:
                await self.csr.write(offset + lane, data[lane:lane + 1])

    async def read64(self, name):
        low = await self.read(rm.REG[name])
        high = await self.read(rm.REG[name] + 4)
        return low | (high << 32)

    # -------------------------------------------------------------------------
    # Memories (written to the design's memory and the model's copy)
    # -------------------------------------------------------------------------

    def poke(self, port, addr, data):
        (self.ct_mem if port == "ct" else self.key_mem).write(addr, data)
        (self.model.ct if port == "ct" else self.model.key).write(addr, data)

    def read_error(self, port, start, length):
        for memory in ((self.ct_mem, self.model.ct) if port == "ct" else (self.key_mem, self.model.key)):
            memory.read_errors.append((start, start + length))

    def write_error(self, port, start, length):
        for memory in ((self.ct_mem, self.model.ct) if port == "ct" else (self.key_mem, self.model.key)):
            memory.write_errors.append((start, start + length))

    def clear_errors(self):
        for memory in (self.ct_mem, self.model.ct, self.key_mem, self.model.key):
            memory.read_errors.clear()
            memory.write_errors.clear()

    def allocate(self, size):
        addr = self.image_next
        self.image_next += (size + 0xFFF) & ~0xFFF
        return addr

    def put_image(self, addr, polys):
        """polys[poly][limb] = coefficient list."""
        width = self.cfg.word_bytes
        code = "Q" if width == 8 else "I"
        for poly in polys:
            for limb in poly:
                self.poke("ct", addr, struct.pack(f"<{len(limb)}{code}", *limb))
                addr += len(limb) * width

    def get_image(self, addr, polys, limbs, n, memory=None):
        width = self.cfg.word_bytes
        memory = memory or self.ct_mem
        data = memory.read(addr, polys * limbs * n * width)
        values = struct.unpack(f"<{len(data) // width}{'Q' if width == 8 else 'I'}", data)
        return [[list(values[(p * limbs + j) * n:(p * limbs + j + 1) * n]) for j in range(limbs)]
                for p in range(polys)]

    def random_image(self, params, level, polys=1, p_flag=False):
        primes = params.q[:level] + (params.p if p_flag else [])
        return [[[self.rng.randrange(q) for _ in range(params.n)] for q in primes]
                for _ in range(polys)]

    # -------------------------------------------------------------------------
    # Parameter sets
    # -------------------------------------------------------------------------

    def make_params(self, log_n, q_count, p_count=0, t=0, seed=None, bits=None):
        return rt.ParamSet.random(log_n, q_count, p_count, bits=bits, t=t,
                                  word_bits=self.cfg.word_bits,
                                  seed=self.rng.randrange(1 << 30) if seed is None else seed)

    def table_addr(self, number):
        return TABLE_BASE + number * TABLE_SIZE

    def put_table(self, number, params, addr=None):
        addr = self.table_addr(number) if addr is None else addr
        self.poke("key", addr, params.to_bytes())
        return addr

    # -------------------------------------------------------------------------
    # Ring
    # -------------------------------------------------------------------------

    async def setup_ring(self, log_size=6, ring=RING_BASE, cpl=CPL_BASE, thresh=0, irq_enable=0,
                         enable=True):
        self.ring_entries = 1 << min(max(log_size, 4), 16)
        await self.write("CMD_BASE_LO", ring & 0xFFFFFFFF)
        await self.write("CMD_BASE_HI", ring >> 32)
        await self.write("CMD_SIZE", log_size)
        await self.write("CPL_BASE_LO", cpl & 0xFFFFFFFF)
        await self.write("CPL_BASE_HI", cpl >> 32)
        await self.write("IRQ_THRESH", thresh)
        await self.write("IRQ_ENABLE", irq_enable)
        if enable:
            await self.write("CTRL", rm.CTRL_ENABLE)

    def _capture_record(self, addr, data, strobe):
        base = self.model.cpl_base
        span = 16 * self.ring_entries
        if not base - 48 <= addr < base + span:
            return
        for offset in range(0, 64, 16):
            if (strobe >> offset) & 0xFFFF:
                if (strobe >> offset) & 0xFFFF != 0xFFFF:
                    self.captured.append({"bad_strobe": strobe, "addr": addr + offset})
                    continue
                word0, word1 = struct.unpack_from("<QQ", data, offset)
                COVER.retired(word0 & 0xFFFFFFFF, (word0 >> 32) & 0xFF, (word0 >> 40) & 0xFF,
                              (word0 >> 48) & 0xFF, word1 & 0xFFFFFFFF, word1 >> 32)
                self.captured.append({
                    "addr": addr + offset,
                    "seq": word0 & 0xFFFFFFFF,
                    "opcode": (word0 >> 32) & 0xFF,
                    "status": (word0 >> 40) & 0xFF,
                    "detail": (word0 >> 48) & 0xFF,
                    "dst": (word0 >> 56) & 0xFF,
                    "start": word1 & 0xFFFFFFFF,
                    "retire": word1 >> 32,
                })

    async def retired(self):
        return await self.read("RETIRED")

    async def submit(self, lines, bump_each=False, wait_space=True):
        """Write descriptors into the ring and advance CMD_PROD."""
        if isinstance(lines, str):
            lines = [line for line in lines.splitlines() if line.split("#")[0].strip()]
        if self.check_rows_each and len(lines) > 1:
            for line in lines:
                await self.submit([line], bump_each, wait_space)
            return
        pending = 0
        known_retired = self.produced - self.ring_entries
        for line in lines:
            fields = rp_asm.assemble(line) if isinstance(line, str) else line
            data = rp_asm.encode(fields)
            if fields.get("opcode") in (rp_asm.OPCODES["ksw"], rp_asm.OPCODES["auto"]):
                COVER.stream_reads = 0
            if wait_space and self.produced - known_retired >= self.ring_entries:
                if pending:
                    await self.write("CMD_PROD", self.produced)
                    pending = 0
                while self.produced - (known_retired := await self.retired()) >= self.ring_entries:
                    await ClockCycles(self.dut.clk_i, 16)
            self.poke("ct", self.model.descriptor_addr(self.produced), data)
            self.produced += 1
            pending += 1
            if bump_each:
                await self.write("CMD_PROD", self.produced)
                pending = 0
        if pending:
            await self.write("CMD_PROD", self.produced)
        if self.check_rows_each:
            await self.wait_retired()
            await self.check_rows()

    async def wait_retired(self, count=None, max_cycles=200_000, poll=16):
        count = self.produced if count is None else count
        start = self.ct.cycle
        while True:
            retired = await self.retired()
            if retired == count:
                return
            if self.ct.cycle - start > max_cycles:
                status = await self.read("STATUS")
                raise TestFailure(
                    f"hang: RETIRED {retired} of {count} after {max_cycles} cycles, STATUS 0x{status:x}\n"
                    + self.context(retired))
            await ClockCycles(self.dut.clk_i, poll)

    async def run(self, lines, max_cycles=200_000, check=True):
        await self.submit(lines)
        await self.wait_retired(max_cycles=max_cycles)
        if check:
            await self.check()

    # -------------------------------------------------------------------------
    # Comparison against the model
    # -------------------------------------------------------------------------

    def context(self, index, before=6, after=2):
        lines = []
        for record in self.model.history:
            if index - before <= record["seq"] <= index + after:
                marker = ">>" if record["seq"] == index else "  "
                lines.append(f"{marker} #{record['seq']:<4} {record['text']:<60} expect "
                             f"{rm.record_text(record)}")
        return "\n".join(lines)

    def check_records(self):
        expected = self.model.records
        observed = self.captured
        problems = []
        for record in observed:
            if "bad_strobe" in record:
                problems.append(f"record write at 0x{record['addr']:x} with partial strobe "
                                f"0x{record['bad_strobe']:x}")
        observed = [r for r in observed if "bad_strobe" not in r]
        for position in range(self.checked, max(len(expected), len(observed))):
            if position >= len(observed):
                problems.append(f"record #{expected[position]['seq']} missing")
                break
            if position >= len(expected):
                problems.append(f"unexpected record {rm.record_text(observed[position])}")
                break
            want, got = expected[position], observed[position]
            fields = ("seq", "opcode", "status", "detail", "dst")
            if any(want[key] != got[key] for key in fields):
                problems.append(
                    f"record #{want['seq']}: expected {rm.record_text(want)} op 0x{want['opcode']:02x}, "
                    f"observed {rm.record_text(got)} op 0x{got['opcode']:02x}\n"
                    + self.context(want["seq"]))
                break
            if got["addr"] != self.model.record_addr(want["seq"]):
                problems.append(f"record #{want['seq']} written at 0x{got['addr']:x}, expected "
                                f"0x{self.model.record_addr(want['seq']):x}")
        if not problems:
            self.checked = len(expected)
        return problems

    def check_memory(self, ranges=None):
        problems = []
        ranges = self.model.store_ranges if ranges is None else ranges
        merged = sorted(set(ranges))
        for addr, size in merged:
            want = self.model.ct.read(addr, size)
            got = self.ct_mem.read(addr, size)
            if want == got:
                continue
            known = self.model.ct.known_mask(addr, size)
            width = self.cfg.word_bytes
            for offset in range(0, size, width):
                if not all(known[offset:offset + width]):
                    continue
                if want[offset:offset + width] != got[offset:offset + width]:
                    expected = int.from_bytes(want[offset:offset + width], "little")
                    observed = int.from_bytes(got[offset:offset + width], "little")
                    problems.append(
                        f"memory 0x{addr + offset:x}: expected {expected}, observed {observed} "
                        f"(store image at 0x{addr:x}, word {offset // width})\n"
                        + self.store_context(addr))
                    break
        return problems

    def store_context(self, addr):
        for record in reversed(self.model.history):
            if record["text"].startswith("store") and f"0x{addr:x}" in record["text"]:
                return self.context(record["seq"])
        return ""

    # -------------------------------------------------------------------------
    # Scratchpad rows outside every region
    # -------------------------------------------------------------------------

    def quiet(self):
        """Every command submitted has written its completion record."""
        return len(self.captured) >= self.produced and self.model.retired == self.produced

    async def row_problems(self):
        if self.rows is None:
            return []
        self.rows.attach(self.model)
        problems = self.rows.compare()
        if not problems and self.quiet():
            await self.rows.fill()
        return problems

    async def check_rows(self):
        problems = await self.row_problems()
        if problems:
            raise TestFailure("\n".join(problems))

    async def check(self, registers=True):
        problems = self.check_records() + self.check_memory()
        problems += self.ct.violations + self.key.violations
        problems += await self.row_problems()
        if registers:
            retired = await self.read("RETIRED")
            if retired != self.model.retired:
                problems.append(f"RETIRED {retired}, expected {self.model.retired}")
            irq = await self.read("IRQ_STATUS")
            if irq != self.model.irq_status:
                problems.append(f"IRQ_STATUS 0x{irq:x}, expected 0x{self.model.irq_status:x}")
            if int(self.dut.irq_o.value) != int(self.model.irq):
                problems.append(f"irq_o {int(self.dut.irq_o.value)}, expected {int(self.model.irq)}")
        if problems:
            raise TestFailure("\n".join(problems))

    async def quiesce_irq(self):
        """Clear IRQ_STATUS once the engine is drained."""
        await self.write("IRQ_STATUS", 0x7)

    # -------------------------------------------------------------------------
    # Direct checks of handles
    # -------------------------------------------------------------------------

    async def store_and_check(self, handles):
        lines = []
        for number in handles:
            handle = self.model.handles[number]
            if handle is None or any(handle.poison[:handle.polys]):
                continue
            addr = self.allocate(self.model.image_size(number))
            lines.append(f"store h{number} 0x{addr:x}")
        await self.run(lines)


async def watchdog(dut, cycles, what="test"):
    await ClockCycles(dut.clk_i, cycles)
    raise TestFailure(f"{what}: watchdog expired after {cycles} cycles")
