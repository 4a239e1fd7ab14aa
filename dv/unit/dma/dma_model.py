# =============================================================================
# dma_model.py : AXI memory with latency and errors, scratchpad layout
# =============================================================================
"""Reference models for the rp_dma unit tests.

LatencyAxiRam is an AXI4 subordinate built on the cocotbext-axi channel
classes. Every burst gets its own latency, read data of different IDs may
interleave beat by beat, address ranges can answer SLVERR or DECERR, and
the protocol rules that rp_dma must keep are checked as traffic arrives.
The layout functions follow the scratchpad description independently of
the RTL.
"""

import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_channels import (AxiARSink, AxiAWSink, AxiBSource,
                                        AxiRSource, AxiWSink)

OKAY = 0
SLVERR = 2
DECERR = 3

CLOCK_NS = 10
BEAT = 64
BLOCK = 1024
PAGE = 4096

# ----------------------------------------------------------------------------
# Configurations and layout
# ----------------------------------------------------------------------------

CONFIGS = {
    0: dict(name="W64 full", word_bits=64, lanes=64, banks=64, rows=8192, log_n_max=16),
    1: dict(name="W32 full", word_bits=32, lanes=128, banks=64, rows=8192, log_n_max=16),
    2: dict(name="W64 layout", word_bits=64, lanes=8, banks=8, rows=2048, log_n_max=12),
    3: dict(name="W32 layout", word_bits=32, lanes=8, banks=4, rows=4096, log_n_max=12),
}


def clog2(value):
    return (value - 1).bit_length()


def rows_per_limb(cfg, log_n):
    return (1 << log_n) // (2 * cfg["lanes"])


def limb_bytes(cfg, log_n):
    return (1 << log_n) * cfg["word_bits"] // 8


def row_bytes(cfg):
    return cfg["banks"] * 16


def memory_image(cfg, coefs):
    size = cfg["word_bits"] // 8
    return b"".join(c.to_bytes(size, "little") for c in coefs)


def coefs_of_image(cfg, image):
    size = cfg["word_bits"] // 8
    return [int.from_bytes(image[i:i + size], "little") for i in range(0, len(image), size)]


def spad_layout(cfg, log_n, coefs, limb_row):
    """Bank words of a limb: {row: [word of bank 0, bank 1, ...]}."""
    word_bits = cfg["word_bits"]
    per_word = 128 // word_bits
    banks = cfg["banks"]
    log_n2 = max((log_n + 1) // 2, clog2(2 * cfg["lanes"]))
    log_w2 = log_n2 - clog2(per_word)
    rows = {}
    for n, coef in enumerate(coefs):
        word = n // per_word
        matrix_row = word >> log_w2
        bank = (word % banks) ^ (matrix_row % banks)
        row = limb_row + word // banks
        rows.setdefault(row, [0] * banks)[bank] |= coef << ((n % per_word) * word_bits)
    return rows


def split_row(cfg, value):
    mask = (1 << 128) - 1
    return [(value >> (128 * bank)) & mask for bank in range(cfg["banks"])]


def join_row(words):
    value = 0
    for bank, word in enumerate(words):
        value |= word << (128 * bank)
    return value


# ----------------------------------------------------------------------------
# Bursts of an image
# ----------------------------------------------------------------------------


def image_bursts(addr, size):
    """(address, beats) of the bursts of one limb image, cut at the 1 KiB
    boundaries of memory."""
    bursts = []
    end = addr + size
    while addr < end:
        stop = min((addr // BLOCK + 1) * BLOCK, end)
        bursts.append((addr, (stop - addr) // BEAT))
        addr = stop
    return bursts


def match_bursts(bursts, images, joins=True):
    """Checks bursts (address, beats) in issue order against the limb images
    (address, bytes) they move. Every burst starts at the next beat, stays in
    one 1 KiB block and ends at a block boundary or an image end. With joins,
    the tail of an image may run on to the boundary into the next image when
    that image starts where it ends. Returns (joins taken, faults)."""
    faults = []
    joined = 0
    ends = {addr + size for addr, size in images}
    queue = deque([addr, size] for addr, size in images if size)
    for index, (addr, beats) in enumerate(bursts):
        end = addr + beats * BEAT
        if not 1 <= beats <= 16 or addr // BLOCK != (end - 1) // BLOCK:
            faults.append(f"burst {index} at {addr:#x} of {beats} beats leaves its 1 KiB block")
        if end % BLOCK and end not in ends:
            faults.append(f"burst {index} at {addr:#x} ends at {end:#x}, inside a block and an image")
        if not queue or addr != queue[0][0]:
            beat = f"{queue[0][0]:#x}" if queue else "none"
            faults.append(f"burst {index} at {addr:#x}, next beat at {beat}")
            return joined, faults
        left = beats * BEAT
        while left:
            take = min(left, queue[0][1])
            queue[0][0] += take
            queue[0][1] -= take
            left -= take
            if queue[0][1] == 0:
                image_end = queue.popleft()[0]
                if left:
                    if not joins or not queue or queue[0][0] != image_end:
                        faults.append(f"burst {index} at {addr:#x} runs past an image end")
                        return joined, faults
                    joined += 1
    if queue:
        faults.append(f"{len(queue)} images not fully read, next beat at {queue[0][0]:#x}")
    return joined, faults


# ----------------------------------------------------------------------------
# AXI memory
# ----------------------------------------------------------------------------


def random_pause(rng, probability):
    while True:
        yield rng.random() < probability


class LatencyAxiRam:
    """AXI4 memory with per-burst latency, backpressure and error ranges."""

    def __init__(self, dut, prefix, clock, reset, size=1 << 24, seed=1):
        bus = AxiBus.from_prefix(dut, prefix)
        self.name = prefix
        self.clock = clock
        self.size = size
        self.mem = bytearray(size)
        self.rng = random.Random(seed)
        self.ar = AxiARSink(bus.read.ar, clock, reset, False)
        self.r = AxiRSource(bus.read.r, clock, reset, False)
        self.aw = AxiAWSink(bus.write.aw, clock, reset, False)
        self.w = AxiWSink(bus.write.w, clock, reset, False)
        self.b = AxiBSource(bus.write.b, clock, reset, False)
        self.r.queue_occupancy_limit = 2
        self.b.queue_occupancy_limit = 2
        self.lat_min = 0
        self.lat_max = 0
        self.interleave = True
        self.read_errors = []
        self.write_errors = []
        self.ar_log = []
        self.aw_log = []
        self.faults = []
        self.tasks = []
        self.clear()
        self.start()

    # state that a reset clears
    def clear(self):
        self.reads = {}
        self.writes = {}
        self.last_ready = {}

    def start(self):
        self.tasks = [cocotb.start_soon(self._ar_proc()), cocotb.start_soon(self._r_proc()),
                      cocotb.start_soon(self._w_proc()), cocotb.start_soon(self._b_proc())]

    def reset(self):
        for task in self.tasks:
            task.cancel()
        self.ar.clear()
        self.r.clear()
        self.aw.clear()
        self.w.clear()
        self.b.clear()
        self.clear()
        self.start()

    def set_latency(self, low, high):
        self.lat_min = low
        self.lat_max = high

    def set_backpressure(self, probability):
        for channel in (self.ar, self.r, self.aw, self.w, self.b):
            if probability > 0:
                channel.set_pause_generator(random_pause(self.rng, probability))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    def ready_after_valid(self, arvalid):
        """Raise ARREADY only while ARVALID is seen, as an AXI subordinate may."""

        def pause():
            while True:
                yield not int(arvalid.value)

        self.ar.set_pause_generator(pause())

    def now(self):
        return int(get_sim_time(unit="ns")) // CLOCK_NS

    def fault(self, text):
        self.faults.append(f"{self.name} at cycle {self.now()}: {text}")

    def error_for(self, addr, ranges):
        for low, high, resp in ranges:
            if low <= addr < high:
                return resp
        return OKAY

    def read(self, addr, length):
        addr %= self.size
        return bytes(self.mem[addr:addr + length])

    def write(self, addr, data):
        addr %= self.size
        self.mem[addr:addr + len(data)] = data

    def _ready_time(self, key):
        ready = self.now() + self.rng.randint(self.lat_min, self.lat_max)
        ready = max(ready, self.last_ready.get(key, 0))
        self.last_ready[key] = ready
        return ready

    def _check_burst(self, kind, addr, length, size, burst):
        if size != 6:
            self.fault(f"{kind} size {size}")
        if burst != 1:
            self.fault(f"{kind} burst type {burst}")
        if addr % BEAT:
            self.fault(f"{kind} address {addr:#x} not 64-byte aligned")
        if (addr % PAGE) + (length + 1) * BEAT > PAGE:
            self.fault(f"{kind} {addr:#x} len {length} crosses 4 KiB")

    async def _ar_proc(self):
        while True:
            ar = await self.ar.recv()
            ident, addr, length = int(ar.arid), int(ar.araddr), int(ar.arlen)
            self._check_burst("AR", addr, length, int(ar.arsize), int(ar.arburst))
            self.ar_log.append((self.now(), ident, addr, length))
            ready = self._ready_time(("r", ident))
            self.reads.setdefault(ident, deque()).append([ready, addr, length + 1, 0])

    async def _r_proc(self):
        while True:
            now = self.now()
            heads = [i for i, q in self.reads.items() if q and q[0][0] <= now]
            if not heads:
                await RisingEdge(self.clock)
                continue
            if self.interleave:
                ident = self.rng.choice(heads)
            else:
                ident = min(heads, key=lambda i: self.reads[i][0][0])
            entry = self.reads[ident][0]
            addr = entry[1] + BEAT * entry[3]
            resp = self.error_for(addr, self.read_errors)
            beat = self.r._transaction_obj()
            beat.rid = ident
            beat.rresp = resp
            beat.rdata = 0 if resp else int.from_bytes(self.read(addr, BEAT), "little")
            entry[3] += 1
            beat.rlast = int(entry[3] == entry[2])
            if entry[3] == entry[2]:
                self.reads[ident].popleft()
            await self.r.send(beat)

    async def _w_proc(self):
        while True:
            aw = await self.aw.recv()
            ident, addr, length = int(aw.awid), int(aw.awaddr), int(aw.awlen)
            self._check_burst("AW", addr, length, int(aw.awsize), int(aw.awburst))
            self.aw_log.append((self.now(), ident, addr, length))
            resp = OKAY
            for index in range(length + 1):
                beat = await self.w.recv()
                if int(beat.wlast) != int(index == length):
                    self.fault(f"WLAST {int(beat.wlast)} on beat {index} of {length + 1}")
                where = addr + BEAT * index
                error = self.error_for(where, self.write_errors)
                if error:
                    resp = resp or error
                    continue
                data = int(beat.wdata).to_bytes(BEAT, "little")
                strb = int(beat.wstrb)
                if strb == (1 << BEAT) - 1:
                    self.write(where, data)
                else:
                    for byte in range(BEAT):
                        if (strb >> byte) & 1:
                            self.write(where + byte, data[byte:byte + 1])
            ready = self._ready_time(("b", ident))
            self.writes.setdefault(ident, deque()).append((ready, resp))

    async def _b_proc(self):
        while True:
            now = self.now()
            heads = [i for i, q in self.writes.items() if q and q[0][0] <= now]
            if not heads:
                await RisingEdge(self.clock)
                continue
            ident = self.rng.choice(heads)
            _, resp = self.writes[ident].popleft()
            b = self.b._transaction_obj()
            b.bid = ident
            b.bresp = resp
            await self.b.send(b)
