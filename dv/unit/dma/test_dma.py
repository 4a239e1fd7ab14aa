# =============================================================================
# test_dma.py : rp_dma loads, stores, clients, errors and rate
# =============================================================================
"""Tests of rp_dma on tb_dma. Every test uses a fixed seed."""

import logging
import os
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge

from dma_model import (CLOCK_NS, CONFIGS, DECERR, PAGE, SLVERR, LatencyAxiRam, coefs_of_image,
                       image_bursts, join_row, limb_bytes, match_bursts, memory_image, row_bytes,
                       rows_per_limb, spad_layout, split_row)

ERR_MEM = 1
ERR_ECC = 2
TIMEOUT = 100_000

LIMB_FIELDS = ("write", "skip", "ctx", "addr", "row", "log_n")
STREAM_FIELDS = ("skip", "ctx", "log_n", "addr", "digit_bytes", "level", "key_level", "p_count",
                 "digits", "group", "window", "window_row")
READ_CLIENTS = ("desc", "tbl", "rec")

# outstanding limits of each manager port
READS_MAX = {"ct": 32, "key": 34}
WRITES_MAX = 40
DMA_SLOTS = 32

# ----------------------------------------------------------------------------
# Drivers
# ----------------------------------------------------------------------------


class HandshakeDriver:
    """Presents queued items on a valid/ready input, one per accepted cycle."""

    def __init__(self, dut, valid, ready, fields):
        self.dut = dut
        self.valid = getattr(dut, valid)
        self.ready = getattr(dut, ready)
        self.fields = {name: getattr(dut, sig) for name, sig in fields.items()}
        self.queue = deque()
        self.sent = []
        self.waits = []
        self.waited = 0
        self.driving = False
        self.valid.value = 0
        for sig in self.fields.values():
            sig.value = 0

    def clear(self):
        self.queue.clear()
        self.driving = False
        self.valid.value = 0

    def step(self):
        if self.driving and int(self.ready.value):
            self.sent.append(self.queue.popleft())
            self.waits.append(self.waited)
            self.waited = 0
            self.driving = False
        elif self.driving:
            self.waited += 1
        if self.queue:
            item = self.queue[0]
            for name, sig in self.fields.items():
                sig.value = item[name]
            self.valid.value = 1
            self.driving = True
        else:
            self.valid.value = 0


class PortEvents:
    def __init__(self):
        self.done = []
        self.errs = []


# ----------------------------------------------------------------------------
# Environment
# ----------------------------------------------------------------------------


class DmaEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cfg_sel = cfg_select(dut)
        self.cfg = CONFIGS[self.cfg_sel]
        self.clock = dut.clk
        for prefix in ("ct", "key"):
            logging.getLogger(f"cocotb.{dut._name}.{prefix}").setLevel(logging.WARNING)
        self.mem = {
            "ct": LatencyAxiRam(dut, "ct", dut.clk, dut.rst_n, seed=seed * 7 + 1),
            "key": LatencyAxiRam(dut, "key", dut.clk, dut.rst_n, seed=seed * 7 + 2),
        }
        self.uop = {
            "ct": HandshakeDriver(dut, "ct_uop_valid", "ct_uop_ready",
                                  {name: f"ct_uop_{name}" for name in LIMB_FIELDS}),
            "key": HandshakeDriver(dut, "key_uop_valid", "key_uop_ready",
                                   {name: f"key_uop_{name}" for name in STREAM_FIELDS}),
        }
        self.reads = {
            client: HandshakeDriver(dut, f"{client}_valid", f"{client}_ready",
                                    {"addr": f"{client}_addr", "beats": f"{client}_beats"})
            for client in READ_CLIENTS
        }
        self.credits = deque()
        self.cpl = HandshakeDriver(dut, "cpl_valid", "cpl_ready",
                                   {"addr": "cpl_addr", "data": "cpl_data", "strb": "cpl_strb"})
        self.events = {"ct": PortEvents(), "key": PortEvents()}
        self.read_data = {client: [] for client in READ_CLIENTS}
        self.cpl_done = []
        self.outstanding = {p: {"ar": 0, "aw": 0, "max_ar": 0, "max_aw": 0} for p in ("ct", "key")}
        self.rate_beats = {"r": [], "w": []}
        self.record_rate = False
        self.rate_port = "ct"
        self.cycle = 0
        self.in_reset = True
        self.faults = []
        dut.spad_stall.value = 0
        dut.spad_hold.value = 0
        dut.spad_seed.value = seed
        dut.ecc_en.value = 0
        dut.ecc_row.value = 0
        dut.credit_valid.value = 0
        dut.credit_ctx.value = 0
        dut.credit_count.value = 0
        dut.abort.value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, CLOCK_NS, unit="ns").start()
        cocotb.start_soon(self._monitor())

    async def reset(self, cycles=5):
        self.dut.rst_n.value = 0
        self.in_reset = True
        for driver in list(self.uop.values()) + list(self.reads.values()) + [self.cpl]:
            driver.clear()
        self.credits.clear()
        self.dut.abort.value = 0
        # no manager valid or ready may be high while the block is in reset
        for cycle in range(cycles):
            await RisingEdge(self.clock)
            if cycle == 0:
                # before the first edge in reset the flops of a fresh simulation are unknown
                continue
            for port in ("ct", "key"):
                for name in ("arvalid", "awvalid", "wvalid", "rready", "bready"):
                    value = getattr(self.dut, f"{port}_{name}").value
                    assert value.is_resolvable and int(value) == 0, f"{port}_{name} high in reset"
        for mem in self.mem.values():
            mem.reset()
        for port in self.outstanding.values():
            port["ar"] = port["aw"] = 0
        self.dut.rst_n.value = 1
        self.in_reset = False
        await RisingEdge(self.clock)

    def configure(self, latency, backpressure, stall):
        for mem in self.mem.values():
            mem.set_latency(*latency)
            mem.set_backpressure(backpressure)
        self.dut.spad_stall.value = stall

    async def _monitor(self):
        dut = self.dut
        sig = {}
        for port in ("ct", "key"):
            for name in ("arvalid", "arready", "rvalid", "rready", "rlast", "awvalid", "awready",
                         "wvalid", "wready", "bvalid", "bready", "done_valid", "done_ctx",
                         "err_valid", "err_ctx", "err_code"):
                sig[port, name] = getattr(dut, f"{port}_{name}")
        for client in READ_CLIENTS:
            for name in ("data_valid", "data", "last", "err"):
                sig[client, name] = getattr(dut, f"{client}_{name}")
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1
            for driver in list(self.uop.values()) + list(self.reads.values()) + [self.cpl]:
                if not self.in_reset:
                    driver.step()
            if self.credits and not self.in_reset:
                ctx, count = self.credits.popleft()
                dut.credit_valid.value = 1
                dut.credit_ctx.value = ctx
                dut.credit_count.value = count
            else:
                dut.credit_valid.value = 0
            if self.in_reset:
                continue
            for port in ("ct", "key"):
                count = self.outstanding[port]
                if int(sig[port, "arvalid"].value) and int(sig[port, "arready"].value):
                    count["ar"] += 1
                if int(sig[port, "rvalid"].value) and int(sig[port, "rready"].value):
                    if port == self.rate_port and self.record_rate:
                        self.rate_beats["r"].append(self.cycle)
                    if int(sig[port, "rlast"].value):
                        count["ar"] -= 1
                if int(sig[port, "awvalid"].value) and int(sig[port, "awready"].value):
                    count["aw"] += 1
                if (port == self.rate_port and self.record_rate and int(sig[port, "wvalid"].value)
                        and int(sig[port, "wready"].value)):
                    self.rate_beats["w"].append(self.cycle)
                if int(sig[port, "bvalid"].value) and int(sig[port, "bready"].value):
                    count["aw"] -= 1
                count["max_ar"] = max(count["max_ar"], count["ar"])
                count["max_aw"] = max(count["max_aw"], count["aw"])
                if count["ar"] > READS_MAX[port] or count["aw"] > WRITES_MAX:
                    self.faults.append(f"{port} outstanding {count} at cycle {self.cycle}")
                if int(sig[port, "done_valid"].value):
                    self.events[port].done.append(int(sig[port, "done_ctx"].value))
                if int(sig[port, "err_valid"].value):
                    self.events[port].errs.append((int(sig[port, "err_ctx"].value),
                                                   int(sig[port, "err_code"].value)))
            for client in READ_CLIENTS:
                if int(sig[client, "data_valid"].value):
                    self.read_data[client].append((sig[client, "data"].value.to_unsigned(),
                                                   int(sig[client, "last"].value),
                                                   int(sig[client, "err"].value)))
            if int(dut.cpl_done.value):
                self.cpl_done.append(int(dut.cpl_err.value))

    # scratchpad model access
    def spad_read(self, row):
        value = self.dut.spad_mem[row].value
        if not value.is_resolvable:
            return [None] * self.cfg["banks"]
        return split_row(self.cfg, value.to_unsigned())

    def spad_write(self, row, words):
        self.dut.spad_mem[row].value = join_row(words)

    def random_coefs(self, log_n):
        return [self.rng.getrandbits(self.cfg["word_bits"]) for _ in range(1 << log_n)]

    def random_row(self):
        return [self.rng.getrandbits(128) for _ in range(self.cfg["banks"])]

    def load(self, port, ctx, addr, row, log_n, skip=0):
        self.uop[port].queue.append(dict(write=0, skip=skip, ctx=ctx, addr=addr, row=row,
                                         log_n=log_n))

    def store(self, port, ctx, addr, row, log_n, skip=0):
        self.uop[port].queue.append(dict(write=1, skip=skip, ctx=ctx, addr=addr, row=row,
                                         log_n=log_n))

    def stream(self, shape):
        shape.fill(self.cfg)
        self.uop["key"].queue.append({name: getattr(shape, name) for name in STREAM_FIELDS})

    def give_credit(self, ctx, count):
        self.credits.append((ctx, count))

    async def wait_done(self, counts, limit=TIMEOUT):
        """Wait until each port has at least counts[port] done events."""
        for _ in range(limit):
            if all(len(self.events[p].done) >= n for p, n in counts.items()):
                return
            await RisingEdge(self.clock)
        raise AssertionError(f"timeout waiting for done {counts}, have "
                             f"{ {p: len(e.done) for p, e in self.events.items()} }")

    async def wait_idle(self, limit=TIMEOUT):
        for _ in range(limit):
            busy = any(d.queue for d in list(self.uop.values()) + list(self.reads.values())
                       + [self.cpl])
            if not busy and int(self.dut.idle.value):
                await ClockCycles(self.clock, 4)
                if int(self.dut.idle.value):
                    return
            await RisingEdge(self.clock)
        raise AssertionError("timeout waiting for idle")

    def check_spad(self, log_n, coefs, limb_row, label):
        expected = spad_layout(self.cfg, log_n, coefs, limb_row)
        bad = 0
        for row, words in sorted(expected.items()):
            got = self.spad_read(row)
            for bank in range(self.cfg["banks"]):
                if got[bank] != words[bank]:
                    if bad < 4:
                        shown = "unknown" if got[bank] is None else hex(got[bank])
                        self.dut._log.error("%s: row %d bank %d got %s expected %#x", label, row,
                                            bank, shown, words[bank])
                    bad += 1
        assert bad == 0, f"{label}: {bad} scratchpad words wrong"

    def check_clean(self):
        faults = list(self.faults)
        for mem in self.mem.values():
            faults += mem.faults
        assert not faults, "protocol faults: " + "; ".join(faults[:5])


def cfg_select(dut):
    if "RP_CFG_SEL" in os.environ:
        return int(os.environ["RP_CFG_SEL"])
    return int(dut.CFG_SEL.value)


async def make_env(dut, seed):
    env = DmaEnv(dut, seed)
    await env.reset()
    return env


def log_ns_for(cfg):
    if cfg["log_n_max"] == 16:
        return [10, 12, 14]
    return [10, 11, 12]


# ----------------------------------------------------------------------------
# Key streams
# ----------------------------------------------------------------------------


class StreamShape:
    """One key stream micro-operation; digit_bytes defaults to (L + k) N word bytes."""

    def __init__(self, ctx, log_n, addr, level, key_level, p_count, digits, group, window,
                 window_row, skip=0, digit_bytes=None):
        self.ctx = ctx
        self.log_n = log_n
        self.addr = addr
        self.level = level
        self.key_level = key_level
        self.p_count = p_count
        self.digits = digits
        self.group = group
        self.window = window
        self.window_row = window_row
        self.skip = skip
        self.digit_bytes = digit_bytes

    def fill(self, cfg):
        if self.digit_bytes is None:
            self.digit_bytes = (self.key_level + self.p_count) * limb_bytes(cfg, self.log_n)

    @property
    def size(self):
        return self.digits * (self.level + self.p_count)

    def order(self, cfg):
        """(digit, key limb, address, first row) of each limb-digit in stream order."""
        self.fill(cfg)
        result = []
        for first in range(0, self.digits, self.group):
            for position in range(self.p_count + self.level):
                if position < self.p_count:
                    key_limb = self.key_level + position
                else:
                    key_limb = position - self.p_count
                for digit in range(first, min(self.digits, first + self.group)):
                    slot = len(result) % self.window
                    addr = (self.addr + digit * self.digit_bytes
                            + key_limb * limb_bytes(cfg, self.log_n))
                    row = self.window_row + slot * rows_per_limb(cfg, self.log_n)
                    result.append((digit, key_limb, addr, row))
        return result


class StreamRun:
    """Runs one stream: key data in memory, a check of each slot at its done
    pulse, and credits back for the checked limb-digits."""

    def __init__(self, env, shape, credit_batch=1, auto_credit=True, check=True):
        self.env = env
        self.shape = shape
        self.cfg = env.cfg
        self.order = shape.order(env.cfg)
        self.credit_batch = credit_batch
        self.auto_credit = auto_credit
        self.check = check
        self.checked = 0
        self.returned = 0
        self.bad = []
        self.base = 0
        self.err_base = 0
        self.task = None
        self.coefs = {}
        size = limb_bytes(self.cfg, shape.log_n)
        for digit, key_limb, addr, row in self.order:
            if (digit, key_limb) not in self.coefs:
                coefs = env.random_coefs(shape.log_n)
                self.coefs[digit, key_limb] = coefs
                env.mem["key"].write(addr, memory_image(self.cfg, coefs))
        self.images = [(addr, size) for _, _, addr, _ in self.order]
        self.reads = [burst for addr, _ in self.images for burst in image_bursts(addr, size)]

    def events(self):
        return self.env.events["key"].done[self.base:]

    def failed(self):
        errs = self.env.events["key"].errs[self.err_base:]
        aborted = (int(self.env.dut.abort.value) >> self.shape.ctx) & 1
        return aborted or any(ctx == self.shape.ctx for ctx, _ in errs)

    def give(self, count):
        self.env.give_credit(self.shape.ctx, count)
        self.returned += count

    def start(self):
        self.base = len(self.env.events["key"].done)
        self.err_base = len(self.env.events["key"].errs)
        self.env.stream(self.shape)
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        env = self.env
        while True:
            await RisingEdge(env.clock)
            done = self.events()
            while self.checked < min(len(done), self.shape.size):
                index = self.checked
                if self.check and not self.failed():
                    self.check_slot(index)
                self.checked += 1
            owed = self.checked - self.returned
            left = self.shape.size - self.returned
            if self.auto_credit and owed > 0 and owed >= min(self.credit_batch, left):
                self.give(owed)

    def check_slot(self, index):
        digit, key_limb, addr, row = self.order[index]
        expected = spad_layout(self.cfg, self.shape.log_n, self.coefs[digit, key_limb], row)
        for spad_row, words in expected.items():
            if self.env.spad_read(spad_row) != words:
                self.bad.append((index, digit, key_limb, spad_row))
                return

    async def wait(self, limit=TIMEOUT):
        for _ in range(limit):
            if len(self.events()) >= self.shape.size:
                await ClockCycles(self.env.clock, 2)
                break
            await RisingEdge(self.env.clock)
        else:
            raise AssertionError(f"stream ctx {self.shape.ctx}: {len(self.events())} of "
                                 f"{self.shape.size} done pulses")
        self.task.cancel()
        assert not self.bad, f"stream ctx {self.shape.ctx}: slots wrong {self.bad[:4]}"
        done = self.events()
        assert done[:self.shape.size] == [self.shape.ctx] * self.shape.size, f"done {done}"

    async def run(self):
        self.start()
        await self.wait()


def row_bursts(log, since=0):
    """(address, beats) of the row bursts in a port's AR or AW log, in issue order."""
    return [(addr, length + 1) for _, ident, addr, length in log[since:] if ident == 0]


def row_reads(env, since=0):
    """(address, beats) of the row reads on the key port, in issue order."""
    return row_bursts(env.mem["key"].ar_log, since)


def check_bursts(bursts, images, label, joins=True):
    """Fails on a burst that breaks the 1 KiB cut; returns the joins taken."""
    joined, faults = match_bursts(bursts, images, joins)
    assert not faults, f"{label}: " + "; ".join(faults[:4])
    return joined


# ----------------------------------------------------------------------------
# Round trips
# ----------------------------------------------------------------------------


async def round_trip(env, limbs, src_base, dst_base, first_row, first_ctx):
    """Load limbs on both ports, check the scratchpad, store them back, compare."""
    cfg = env.cfg
    jobs = []
    row = first_row
    offset = {"ct": 0, "key": 0}
    counts = {"ct": len(env.events["ct"].done), "key": len(env.events["key"].done)}
    for index, (port, log_n, skew) in enumerate(limbs):
        coefs = env.random_coefs(log_n)
        size = limb_bytes(cfg, log_n)
        src = src_base + offset[port] + skew
        dst = dst_base + offset[port] + skew
        offset[port] += size + 8192
        env.mem[port].write(src, memory_image(cfg, coefs))
        env.mem[port].write(dst, bytes(size))
        ctx = (first_ctx + index) % 8
        jobs.append((port, log_n, coefs, src, dst, row, ctx))
        env.load(port, ctx, src, row, log_n)
        counts[port] += 1
        row += rows_per_limb(cfg, log_n)
    await env.wait_done(counts)
    for port, log_n, coefs, src, dst, row, ctx in jobs:
        env.check_spad(log_n, coefs, row, f"{port} load log_n {log_n} at {src:#x}")
    for port, log_n, coefs, src, dst, row, ctx in jobs:
        env.store(port, ctx, dst, row, log_n)
        counts[port] += 1
    await env.wait_done(counts)
    for port, log_n, coefs, src, dst, row, ctx in jobs:
        size = limb_bytes(cfg, log_n)
        got = env.mem[port].read(dst, size)
        want = env.mem[port].read(src, size)
        if got != want:
            wrong = [i for i, c in enumerate(coefs_of_image(cfg, got)) if c != coefs[i]]
            raise AssertionError(f"{port} store log_n {log_n} to {dst:#x}: {len(wrong)} "
                                 f"coefficients wrong, first {wrong[:4]}")
    return jobs


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_load_store_roundtrip(dut):
    """Limbs at several log_n on the ct port, memory to scratchpad to memory."""
    env = await make_env(dut, seed=11)
    env.configure(latency=(0, 500), backpressure=0.25, stall=80)
    limbs = []
    for log_n in log_ns_for(env.cfg):
        limbs.append(("ct", log_n, 0))
        limbs.append(("ct", log_n, 64 * 3))
    env.load("ct", 7, 0, 0, 10, skip=1)
    env.store("ct", 6, 0, 0, 10, skip=1)
    ar_before = len(env.mem["ct"].ar_log)
    await env.wait_done({"ct": 2})
    assert len(env.mem["ct"].ar_log) == ar_before
    assert env.events["ct"].done == [7, 6]
    jobs = await round_trip(env, limbs, 0x100000, 0x800000, 16, 0)
    await env.wait_idle()
    expected = Counter([7, 6] + [ctx for *_, ctx in jobs] * 2)
    assert Counter(env.events["ct"].done) == expected, f"ct done {env.events['ct'].done}"
    assert env.events["ct"].errs == [], f"ct errors {env.events['ct'].errs}"
    ids = {entry[1] for entry in env.mem["ct"].ar_log + env.mem["ct"].aw_log}
    assert ids == {0}, f"ct row traffic used IDs {ids}"
    assert env.events["key"].done == [] and env.mem["key"].ar_log == []
    env.check_clean()
    dut._log.info("max outstanding %s", env.outstanding)


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_ready_after_valid(dut):
    """Both ports against a memory that raises ARREADY only once it sees ARVALID."""
    env = await make_env(dut, seed=29)
    env.configure(latency=(0, 200), backpressure=0.0, stall=20)
    for port, mem in env.mem.items():
        mem.ready_after_valid(getattr(dut, f"{port}_arvalid"))
    await round_trip(env, [("ct", 10, 0), ("ct", 10, 64 * 3)], 0x100000, 0x800000, 16, 0)
    shape = StreamShape(ctx=2, log_n=10, addr=0x300000, level=2, key_level=2, p_count=1,
                        digits=2, group=1, window=4, window_row=64)
    await StreamRun(env, shape).run()
    await env.wait_idle()
    assert env.events["ct"].errs == [] and env.events["key"].errs == []
    env.check_clean()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_unaligned(dut):
    """64-byte aligned limbs that start off 1 KiB and cross 4 KiB pages, cut at 1 KiB boundaries."""
    env = await make_env(dut, seed=12)
    env.configure(latency=(0, 300), backpressure=0.2, stall=60)
    log_n = 11 if env.cfg["log_n_max"] == 12 else 12
    limbs = [("ct", log_n, 4096 - 64), ("ct", log_n, 4096 - 3 * 64), ("ct", 10, 960),
             ("ct", 10, 2048 + 64 * 7), ("ct", log_n, 64 * 13)]
    jobs = await round_trip(env, limbs, 0x200000, 0xa00000, 40, 1)
    await env.wait_idle()
    loads = [(src, limb_bytes(env.cfg, log_n)) for _, log_n, _, src, *_ in jobs]
    stores = [(dst, limb_bytes(env.cfg, log_n)) for _, log_n, _, _, dst, *_ in jobs]
    check_bursts(row_bursts(env.mem["ct"].ar_log), loads, "loads")
    want = [burst for addr, size in stores for burst in image_bursts(addr, size)]
    assert row_bursts(env.mem["ct"].aw_log) == want, "stores not cut at 1 KiB boundaries"
    assert env.events["ct"].errs == []
    env.check_clean()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_row_stall(dut):
    """Every ct row write refused for its first cycles while the next row waits behind it."""
    env = await make_env(dut, seed=19)
    env.configure(latency=(0, 4), backpressure=0.0, stall=0)
    cfg = env.cfg
    log_n = 14 if cfg["log_n_max"] == 16 else 12
    rows = rows_per_limb(cfg, log_n)
    row_beats = row_bytes(cfg) // 64
    held = {}
    for index, hold in enumerate((1, 2, 3, 5, 9, 17, 24)):
        coefs = env.random_coefs(log_n)
        addr = 0x100000 + index * limb_bytes(cfg, log_n)
        row = 8 + index * rows
        env.mem["ct"].write(addr, memory_image(cfg, coefs))
        dut.spad_hold.value = hold
        before = int(dut.held_rows.value)
        env.load("ct", index, addr, row, log_n)
        await env.wait_done({"ct": index + 1})
        await env.wait_idle()
        held[hold] = int(dut.held_rows.value) - before
        env.check_spad(log_n, coefs, row, f"load held {hold} cycles")
    dut.spad_hold.value = 0
    dut._log.info("%s, %d rows a limb: rows held with a row behind, by hold %s", cfg["name"], rows, held)
    assert env.events["ct"].errs == []
    for hold, count in held.items():
        # the buffer fills while each row waits longer than the next one takes to arrive
        if hold + 1 > row_beats:
            assert count >= rows // 2, f"hold {hold}: only {count} of {rows} rows waited behind a held row"
    env.check_clean()


# ct load buffer, 64 slots of one 16-beat chunk on every build
LOAD_SLOTS = 64
CHUNK_BEATS = 16


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_load_buffer_full(dut):
    """With every ct row write held, the reads fill the whole load buffer before they wait."""
    env = await make_env(dut, seed=23)
    env.configure(latency=(0, 4), backpressure=0.0, stall=0)
    cfg = env.cfg
    log_n = 12
    rows = rows_per_limb(cfg, log_n)
    row_beats = row_bytes(cfg) // 64
    chunks = limb_bytes(cfg, log_n) // 1024
    count = max(4, 3 * LOAD_SLOTS // chunks)
    jobs = []
    for index in range(count):
        coefs = env.random_coefs(log_n)
        addr = 0x100000 + index * limb_bytes(cfg, log_n)
        row = (8 + index * rows) % cfg["rows"]
        env.mem["ct"].write(addr, memory_image(cfg, coefs))
        jobs.append((coefs, row))

    # beats reserved by reads and not yet written to the scratchpad, sampled every cycle
    ar_log = env.mem["ct"].ar_log
    ar_from = len(ar_log)
    peak = 0
    dut.spad_hold.value = 3 * row_beats + 24
    for index, (coefs, row) in enumerate(jobs):
        env.load("ct", index % 8, 0x100000 + index * limb_bytes(cfg, log_n), row, log_n)
    granted = 0
    while len(env.events["ct"].done) < count:
        await RisingEdge(env.clock)
        granted += int(dut.gnt_ct.value)
        issued = sum(beats for _, beats in row_bursts(ar_log, ar_from))
        peak = max(peak, issued - granted * row_beats)
    dut.spad_hold.value = 0
    await env.wait_idle()
    for index, (coefs, row) in enumerate(jobs):
        env.check_spad(log_n, coefs, row, f"load {index} with held rows")

    # the buffer and the row that waits for its grant, whose slot is already free
    full = LOAD_SLOTS * CHUNK_BEATS + row_beats
    dut._log.info("%s: at most %d beats reserved and not written, %d with the buffer full", cfg["name"],
                  peak, full)
    assert peak == full, f"{peak} beats reserved and not written, the full buffer holds {full}"
    assert env.events["ct"].errs == []
    env.check_clean()


# ----------------------------------------------------------------------------
# Images off a 1 KiB boundary
# ----------------------------------------------------------------------------

POLY_LIMBS = 4
OFFSET_LOG_N = 12


def offset_steps(rng):
    """Image offsets past a 4 KiB boundary, in 64-byte steps: 1, 7, 15 and one drawn."""
    return [1, 7, 15, rng.randrange(2, 64)]


def poly_images(cfg, base, log_n, limbs=POLY_LIMBS):
    """(address, bytes) of the limbs of one polynomial image at base."""
    size = limb_bytes(cfg, log_n)
    return [(base + index * size, size) for index in range(limbs)]


async def offset_round_trip(env, step, slot, first_row, ctx):
    """Loads one polynomial image 64 step bytes past a 4 KiB boundary, checks its
    rows and its reads, stores it 64 step bytes past another boundary and
    checks memory and the write bursts."""
    cfg = env.cfg
    log_n = OFFSET_LOG_N
    rows = rows_per_limb(cfg, log_n)
    src = 0x100000 + slot * 0x40000 + PAGE * 3 + 64 * step
    dst = 0x900000 + slot * 0x40000 + PAGE * 5 + 64 * (63 - step)
    images = poly_images(cfg, src, log_n)
    targets = poly_images(cfg, dst, log_n)
    limbs = []
    ar_from = len(env.mem["ct"].ar_log)
    aw_from = len(env.mem["ct"].aw_log)
    base = len(env.events["ct"].done)
    for index, (addr, size) in enumerate(images):
        coefs = env.random_coefs(log_n)
        env.mem["ct"].write(addr, memory_image(cfg, coefs))
        env.mem["ct"].write(targets[index][0], bytes(size))
        row = first_row + index * rows
        limbs.append((coefs, row))
        env.load("ct", ctx, addr, row, log_n)
    await env.wait_done({"ct": base + POLY_LIMBS})
    for index, (coefs, row) in enumerate(limbs):
        env.check_spad(log_n, coefs, row, f"load of limb {index} at {images[index][0]:#x}")
    joined = check_bursts(row_bursts(env.mem["ct"].ar_log, ar_from), images, f"loads at +{64 * step}")
    for index, (coefs, row) in enumerate(limbs):
        env.store("ct", ctx, targets[index][0], row, log_n)
    await env.wait_done({"ct": base + 2 * POLY_LIMBS})
    for index, (addr, size) in enumerate(targets):
        assert env.mem["ct"].read(addr, size) == env.mem["ct"].read(images[index][0], size), \
            f"store of limb {index} to {addr:#x} differs from its load"
    writes = row_bursts(env.mem["ct"].aw_log, aw_from)
    want = [burst for addr, size in targets for burst in image_bursts(addr, size)]
    assert writes == want, f"stores at +{64 * (63 - step)}: {len(writes)} bursts against {len(want)}"
    return len(row_bursts(env.mem["ct"].ar_log, ar_from)), joined


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_offset_images(dut):
    """Images 64 m bytes past a 4 KiB boundary on both ports, cut at 1 KiB boundaries of memory."""
    env = await make_env(dut, seed=41)
    env.configure(latency=(0, 300), backpressure=0.2, stall=60)
    cfg = env.cfg
    rows = rows_per_limb(cfg, OFFSET_LOG_N)
    chunks = limb_bytes(cfg, OFFSET_LOG_N) // 1024
    for slot, step in enumerate(offset_steps(env.rng)):
        first_row = (slot * POLY_LIMBS * rows) % cfg["rows"]
        reads, joined = await offset_round_trip(env, step, slot, first_row, slot)
        dut._log.info("%s, ct image at +%d: %d reads for %d chunks, %d tails run on", cfg["name"],
                      64 * step, reads, POLY_LIMBS * chunks, joined)
        assert reads <= POLY_LIMBS * (chunks + 1)

        # the key stream of a key half at the same offset, limb-digits back to back
        since = len(env.mem["key"].ar_log)
        shape = StreamShape(ctx=slot, log_n=10, addr=0x200000 + slot * 0x40000 + 64 * step,
                            level=3, key_level=3, p_count=1, digits=2, group=1, window=3,
                            window_row=(first_row + POLY_LIMBS * rows) % cfg["rows"])
        run = StreamRun(env, shape)
        await run.run()
        joined = check_bursts(row_reads(env, since), run.images, f"stream at +{64 * step}")
        dut._log.info("%s, key stream at +%d: %d reads for %d limb-digits, %d tails run on",
                      cfg["name"], 64 * step, len(row_reads(env, since)), shape.size, joined)
    await env.wait_idle()
    assert env.events["ct"].errs == [] and env.events["key"].errs == []
    env.check_clean()


# ----------------------------------------------------------------------------
# Rate
# ----------------------------------------------------------------------------


def steady_rate(cycles):
    if len(cycles) < 2:
        return 0.0
    return len(cycles) / (cycles[-1] - cycles[0] + 1)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_rate(dut):
    """One beat per cycle on the ct port with 200 and 500 cycles of latency."""
    env = await make_env(dut, seed=13)
    cfg = env.cfg
    log_n = cfg["log_n_max"]
    beats_per_limb = limb_bytes(cfg, log_n) // 64
    limbs = max(1, 8192 // beats_per_limb)
    rows = rows_per_limb(cfg, log_n)
    results = {}
    for port in ("ct",):
        env.rate_port = port
        for latency in (200, 500):
            env.configure(latency=(latency, latency), backpressure=0.0, stall=0)
            for index in range(limbs):
                env.mem[port].write(0x100000 + index * limb_bytes(cfg, log_n),
                                    bytes(env.rng.getrandbits(8) for _ in range(64)) * beats_per_limb)
            env.rate_beats = {"r": [], "w": []}
            env.record_rate = True
            base = len(env.events[port].done)
            for index in range(limbs):
                env.load(port, index % 8, 0x100000 + index * limb_bytes(cfg, log_n),
                         (index * rows) % cfg["rows"], log_n)
            await env.wait_done({port: base + limbs})
            load_rate = steady_rate(env.rate_beats["r"])
            for index in range(limbs):
                env.store(port, index % 8, 0x900000 + index * limb_bytes(cfg, log_n),
                          (index * rows) % cfg["rows"], log_n)
            await env.wait_done({port: base + 2 * limbs})
            env.record_rate = False
            store_rate = steady_rate(env.rate_beats["w"])
            results[port, latency] = (load_rate, store_rate)
            dut._log.info("%s %s latency %d: load %.3f beats/cycle over %d beats, store %.3f beats/cycle",
                          cfg["name"], port, latency, load_rate, len(env.rate_beats["r"]), store_rate)
            resident = cfg["rows"] // rows
            for index in range(max(0, limbs - resident), limbs):
                size = limb_bytes(cfg, log_n)
                assert (env.mem[port].read(0x900000 + index * size, size)
                        == env.mem[port].read(0x100000 + index * size, size))
    await env.wait_idle()
    env.check_clean()
    for (port, latency), (load_rate, store_rate) in results.items():
        assert load_rate >= 0.98, f"{port} load rate {load_rate:.3f} at latency {latency}"
        assert store_rate >= 0.98, f"{port} store rate {store_rate:.3f} at latency {latency}"


# aligned load and store rates of make test-dma with a 32-slot ct load buffer, which offset images must keep
UNIT_LOAD_RATE = {200: 1.000, 500: 0.982}
UNIT_STORE_RATE = {200: 1.000, 500: 1.000}


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def test_rate_offset(dut):
    """Four images of one polynomial of four limbs, each 64 m bytes past a 4 KiB boundary, loaded
    back to back and stored back to back, at the unit's own rates."""
    env = await make_env(dut, seed=42)
    cfg = env.cfg
    log_n = OFFSET_LOG_N
    rows = rows_per_limb(cfg, log_n)
    size = limb_bytes(cfg, log_n)
    steps = offset_steps(env.rng)
    cases = [(500, step) for step in steps] + [(200, steps[1])]
    results = {}
    cut_faults = []
    env.rate_port = "ct"
    for latency, step in cases:
        env.configure(latency=(latency, latency), backpressure=0.0, stall=0)
        sources = [poly_images(cfg, 0x100000 + image * 0x40000 + 64 * step, log_n)
                   for image in range(4)]
        targets = [poly_images(cfg, 0x900000 + image * 0x40000 + 64 * step, log_n)
                   for image in range(4)]
        limbs = [limb for image in sources for limb in image]
        for addr, _ in limbs:
            env.mem["ct"].write(addr, bytes(env.rng.getrandbits(8) for _ in range(size)))
        ar_from = len(env.mem["ct"].ar_log)
        env.rate_beats = {"r": [], "w": []}
        env.record_rate = True
        base = len(env.events["ct"].done)
        for index, (addr, _) in enumerate(limbs):
            env.load("ct", index // POLY_LIMBS + 1, addr, (index * rows) % cfg["rows"], log_n)
        await env.wait_done({"ct": base + len(limbs)})
        load_rate = steady_rate(env.rate_beats["r"])
        reads = row_bursts(env.mem["ct"].ar_log, ar_from)
        joined, faults = match_bursts(reads, limbs)
        cut_faults += [f"+{64 * step}: {fault}" for fault in faults[:2]]
        store_limbs = [limb for image in targets for limb in image]
        for index, (addr, _) in enumerate(store_limbs):
            env.store("ct", index // POLY_LIMBS + 1, addr, (index * rows) % cfg["rows"], log_n)
        await env.wait_done({"ct": base + 2 * len(limbs)})
        env.record_rate = False
        store_rate = steady_rate(env.rate_beats["w"])
        results[latency, step] = (load_rate, store_rate)
        dut._log.info("%s, images at +%d, latency %d: load %.3f beats/cycle in %d reads (%d tails run "
                      "on), store %.3f beats/cycle", cfg["name"], 64 * step, latency, load_rate,
                      len(reads), joined, store_rate)
        resident = cfg["rows"] // rows
        for index in range(max(0, len(limbs) - resident), len(limbs)):
            assert (env.mem["ct"].read(store_limbs[index][0], size)
                    == env.mem["ct"].read(limbs[index][0], size)), f"limb {index} stored wrong"
    await env.wait_idle()
    env.check_clean()
    low = [f"+{64 * step} at latency {latency}: load {load:.3f} (figure {UNIT_LOAD_RATE[latency]:.3f}), "
           f"store {store:.3f} (figure {UNIT_STORE_RATE[latency]:.3f})"
           for (latency, step), (load, store) in results.items()
           if round(load, 3) < UNIT_LOAD_RATE[latency] or round(store, 3) < UNIT_STORE_RATE[latency]]
    assert not low, "rates below the unit's figures: " + "; ".join(low)
    assert not cut_faults, "loads not cut at 1 KiB boundaries: " + "; ".join(cut_faults[:4])


# ----------------------------------------------------------------------------
# Errors
# ----------------------------------------------------------------------------


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_read_error(dut):
    """SLVERR and DECERR mid-limb: one error, rest discarded, others unaffected."""
    env = await make_env(dut, seed=14)
    env.configure(latency=(0, 300), backpressure=0.2, stall=60)
    cfg = env.cfg
    log_n = 14 if cfg["log_n_max"] == 16 else 11
    size = limb_bytes(cfg, log_n)
    rows = rows_per_limb(cfg, log_n)
    chunks = size // 1024
    plan = [("ct", 1, SLVERR, 0x100000), ("ct", 2, None, 0x180000),
            ("ct", 3, None, 0x200000), ("ct", 4, DECERR, 0x280000)]
    limbs = []
    row = 8
    for port, ctx, resp, addr in plan:
        coefs = env.random_coefs(log_n)
        env.mem[port].write(addr, memory_image(cfg, coefs))
        old = {}
        for r in range(rows):
            old[row + r] = env.random_row()
            env.spad_write(row + r, old[row + r])
        bad_row = None
        if resp is not None:
            bad_chunk = 1 if ctx == 1 else chunks // 2
            offset = bad_chunk * 1024 + env.rng.randrange(16) * 64
            env.mem[port].read_errors.append((addr + offset, addr + offset + 64, resp))
            bad_row = offset // row_bytes(cfg)
        limbs.append((port, ctx, resp, addr, coefs, old, row, bad_row))
        env.load(port, ctx, addr, row, log_n)
        row += rows
    await env.wait_done({"ct": 4})
    await env.wait_idle()
    assert env.events["ct"].errs == [(1, ERR_MEM), (4, ERR_MEM)], f"ct errors {env.events['ct'].errs}"
    assert env.events["ct"].done == [1, 2, 3, 4], f"ct done {env.events['ct'].done}"
    for port, ctx, resp, addr, coefs, old, row, bad_row in limbs:
        if resp is None:
            env.check_spad(log_n, coefs, row, f"{port} ctx {ctx} beside an error")
            continue
        expected = spad_layout(cfg, log_n, coefs, row)
        written = 0
        for r in range(rows):
            got = env.spad_read(row + r)
            if r >= bad_row:
                assert got == old[row + r], f"{port} ctx {ctx}: row {r} written after the error"
            else:
                assert got in (old[row + r], expected[row + r]), f"{port} ctx {ctx}: row {r} corrupt"
                written += got == expected[row + r]
        issued = {e[2] for e in env.mem[port].ar_log if addr <= e[2] < addr + size}
        dut._log.info("%s ctx %d: %d rows before the error written, %d of %d chunks read",
                      port, ctx, written, len({(a - addr) // 1024 for a in issued}), chunks)
    # the port keeps working after an error
    env.mem["ct"].read_errors.clear()
    log_n = 12 if cfg["log_n_max"] == 16 else 11
    await round_trip(env, [("ct", log_n, 0), ("ct", log_n, 0)], 0x300000, 0xb00000, 1200, 5)
    env.check_clean()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_read_error_offset(dut):
    """SLVERR and DECERR mid-limb in images off a 1 KiB boundary, with clean offset limbs around them."""
    env = await make_env(dut, seed=15)
    env.configure(latency=(0, 300), backpressure=0.2, stall=60)
    cfg = env.cfg
    log_n = 14 if cfg["log_n_max"] == 16 else 12
    size = limb_bytes(cfg, log_n)
    rows = rows_per_limb(cfg, log_n)
    chunks = size // 1024
    plan = [(1, SLVERR, 3), (2, None, 7), (3, None, 15), (4, DECERR, 33)]
    ar_from = len(env.mem["ct"].ar_log)
    limbs = []
    row = 8
    for index, (ctx, resp, step) in enumerate(plan):
        addr = 0x100000 + index * 0x80000 + PAGE * 3 + 64 * step
        coefs = env.random_coefs(log_n)
        env.mem["ct"].write(addr, memory_image(cfg, coefs))
        old = {}
        for r in range(rows):
            old[row + r] = env.random_row()
            env.spad_write(row + r, old[row + r])
        bad_row = None
        if resp is not None:
            bad_chunk = 1 if ctx == 1 else chunks // 2
            offset = bad_chunk * 1024 + env.rng.randrange(16) * 64
            env.mem["ct"].read_errors.append((addr + offset, addr + offset + 64, resp))
            bad_row = offset // row_bytes(cfg)
        limbs.append((ctx, resp, addr, coefs, old, row, bad_row))
        env.load("ct", ctx, addr, row, log_n)
        row += rows
    await env.wait_done({"ct": len(plan)})
    await env.wait_idle()
    assert env.events["ct"].errs == [(1, ERR_MEM), (4, ERR_MEM)], f"ct errors {env.events['ct'].errs}"
    assert env.events["ct"].done == [1, 2, 3, 4], f"ct done {env.events['ct'].done}"
    for ctx, resp, addr, coefs, old, row, bad_row in limbs:
        if resp is None:
            env.check_spad(log_n, coefs, row, f"offset ctx {ctx} beside an error")
            continue
        expected = spad_layout(cfg, log_n, coefs, row)
        for r in range(rows):
            got = env.spad_read(row + r)
            if r >= bad_row:
                assert got == old[row + r], f"ctx {ctx}: row {r} written after the error"
            else:
                assert got in (old[row + r], expected[row + r]), f"ctx {ctx}: row {r} corrupt"
        issued = {e[2] for e in env.mem["ct"].ar_log[ar_from:] if addr <= e[2] < addr + size}
        dut._log.info("offset ctx %d: %d of %d chunks read", ctx,
                      len({(a - addr) // 1024 for a in issued}), chunks)
    for addr, beats in row_bursts(env.mem["ct"].ar_log, ar_from):
        assert addr // 1024 == (addr + 64 * beats - 1) // 1024, f"read at {addr:#x} of {beats} beats crosses 1 KiB"

    # offset limbs after the stopped ones land in their own rows
    env.mem["ct"].read_errors.clear()
    log_n = 12 if cfg["log_n_max"] == 16 else 11
    await round_trip(env, [("ct", log_n, 64 * 5), ("ct", log_n, 64 * 11)], 0x300000, 0xb00000, 1200, 5)
    env.check_clean()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_write_error(dut):
    """A write response error fails its store once; the next store is unaffected."""
    env = await make_env(dut, seed=15)
    env.configure(latency=(0, 300), backpressure=0.2, stall=60)
    cfg = env.cfg
    log_n = 11
    size = limb_bytes(cfg, log_n)
    rows = rows_per_limb(cfg, log_n)
    data = {}
    for index, port in enumerate(("ct",)):
        coefs = env.random_coefs(log_n)
        row = 100 + index * 2 * rows
        for r, words in spad_layout(cfg, log_n, coefs, row).items():
            env.spad_write(r, words)
        data[port] = (coefs, row)
    env.mem["ct"].write_errors.append((0x400000 + size // 2, 0x400000 + size // 2 + 64, SLVERR))
    env.mem["ct"].write_errors.append((0x480000 + 1024, 0x480000 + 1088, DECERR))
    coefs, row = data["ct"]
    env.store("ct", 3, 0x400000, row, log_n)
    env.store("ct", 4, 0x500000, row, log_n)
    env.store("ct", 5, 0x480000, row, log_n)
    env.store("ct", 6, 0x580000, row, log_n)
    await env.wait_done({"ct": 4})
    await env.wait_idle()
    assert env.events["ct"].errs == [(3, ERR_MEM), (5, ERR_MEM)], f"ct errors {env.events['ct'].errs}"
    assert env.events["ct"].done == [3, 4, 5, 6], f"ct done {env.events['ct'].done}"
    assert env.mem["ct"].read(0x580000, size) == memory_image(cfg, coefs)
    assert env.mem["ct"].read(0x500000, size) == memory_image(cfg, coefs)
    env.check_clean()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_ecc_store(dut):
    """An uncorrectable scratchpad word stops the data of the rest of its store."""
    env = await make_env(dut, seed=16)
    env.configure(latency=(0, 200), backpressure=0.2, stall=60)
    cfg = env.cfg
    log_n = 11
    size = limb_bytes(cfg, log_n)
    rows = rows_per_limb(cfg, log_n)
    per_row = row_bytes(cfg)
    bad = rows // 2 + 1
    limbs = {}
    for index, port in enumerate(("ct",)):
        coefs = env.random_coefs(log_n)
        row = 200 + index * 2 * rows
        for r, words in spad_layout(cfg, log_n, coefs, row).items():
            env.spad_write(r, words)
        old = bytes(env.rng.getrandbits(8) for _ in range(size))
        env.mem[port].write(0x600000, old)
        limbs[port] = (coefs, row, old)
    dut.ecc_row.value = limbs["ct"][1] + bad
    dut.ecc_en.value = 1
    coefs, row, old = limbs["ct"]
    env.store("ct", 2, 0x600000, row, log_n)
    await env.wait_done({"ct": 1})
    await env.wait_idle()
    dut.ecc_en.value = 0
    assert env.events["ct"].errs == [(2, ERR_ECC)], f"ct errors {env.events['ct'].errs}"
    assert env.events["ct"].done == [2]
    coefs, row, old = limbs["ct"]
    image = memory_image(cfg, coefs)
    got = env.mem["ct"].read(0x600000, size)
    sent = 0
    for beat in range(size // 64):
        span = slice(beat * 64, beat * 64 + 64)
        if beat * 64 >= bad * per_row:
            assert got[span] == old[span], f"beat {beat} at or after the bad row was written"
        else:
            assert got[span] in (old[span], image[span]), f"beat {beat} corrupt"
            sent += got[span] == image[span]
    dut._log.info("ct: %d beats before the bad row written", sent)
    # the next store reads clean rows again
    env.store("ct", 3, 0x680000, row + rows, log_n)
    for r, words in spad_layout(cfg, log_n, coefs, row + rows).items():
        env.spad_write(r, words)
    await env.wait_done({"ct": 2})
    assert env.events["ct"].errs == [(2, ERR_ECC)]
    assert env.mem["ct"].read(0x680000, size) == image
    env.check_clean()


# ----------------------------------------------------------------------------
# Clients
# ----------------------------------------------------------------------------


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_clients(dut):
    """Descriptor, table and completion traffic interleaved with limbs."""
    env = await make_env(dut, seed=17)
    env.configure(latency=(0, 400), backpressure=0.2, stall=60)
    cfg = env.cfg
    for port in ("ct", "key"):
        env.mem[port].write(0xc00000, bytes(env.rng.getrandbits(8) for _ in range(65536)))
    desc = []
    tbl = []
    for index in range(40):
        beats = env.rng.choice([1, 1, 1, 4, 16, env.rng.randint(1, 16)])
        addr = 0xc00000 + 64 * env.rng.randrange(1000)
        if index % 7 == 3:
            addr = 0xc00000 + 4096 * env.rng.randint(1, 10) - 64 * env.rng.randint(1, beats)
        desc.append((addr, beats))
        tbl_addr = 0xc00000 + 1024 * index
        tbl.append((tbl_addr, 16))
    error_addr = 0xc00000 + 4096 * 12
    env.mem["ct"].read_errors.append((error_addr + 64, error_addr + 128, SLVERR))
    desc.append((error_addr, 4))
    writes = []
    for index in range(24):
        addr = 0xd00000 + 64 * index
        strb = env.rng.getrandbits(64)
        data = env.rng.getrandbits(512)
        writes.append((addr, data, strb))
    env.mem["ct"].write(0xd00000, bytes(64 * 24))
    env.mem["ct"].write_errors.append((0xd00000 + 64 * 20, 0xd00000 + 64 * 21, SLVERR))
    for addr, beats in desc:
        env.reads["desc"].queue.append(dict(addr=addr, beats=beats))
    for addr, beats in tbl:
        env.reads["tbl"].queue.append(dict(addr=addr, beats=beats))
    for addr, data, strb in writes:
        env.cpl.queue.append(dict(addr=addr, data=data, strb=strb))
    log_n = 11
    await round_trip(env, [("ct", log_n, 0), ("ct", log_n, 64 * 9), ("ct", log_n, 64 * 5),
                           ("ct", 10, 0)], 0x100000, 0x700000, 50, 0)
    await env.wait_idle()
    for client, requests, port in (("desc", desc, "ct"), ("tbl", tbl, "key")):
        beats = env.read_data[client]
        assert len(beats) == sum(b for _, b in requests), f"{client}: {len(beats)} beats"
        position = 0
        for addr, count in requests:
            for k in range(count):
                data, last, err = beats[position]
                position += 1
                where = addr + 64 * k
                in_error = client == "desc" and error_addr + 64 <= where < error_addr + 128
                assert last == (k == count - 1), f"{client} {addr:#x}: last on beat {k}"
                assert err == int(in_error), f"{client} {addr:#x}: err {err} on beat {k}"
                if not in_error:
                    want = int.from_bytes(env.mem[port].read(where, 64), "little")
                    assert data == want, f"{client} {addr:#x} beat {k} data"
        ids = {e[1] for e in env.mem[port].ar_log} - {0}
        assert ids == {1 if client == "desc" else 2}, f"{client} IDs {ids}"
    assert {e[1] for e in env.mem["key"].ar_log} == {2}
    assert len(env.cpl_done) == len(writes)
    assert env.cpl_done == [int(i == 20) for i in range(len(writes))], env.cpl_done
    for index, (addr, data, strb) in enumerate(writes):
        if index == 20:
            continue
        got = env.mem["ct"].read(addr, 64)
        raw = data.to_bytes(64, "little")
        want = bytes(raw[b] if (strb >> b) & 1 else 0 for b in range(64))
        assert got == want, f"completion write {index}"
    assert {e[1] for e in env.mem["ct"].aw_log} == {0, 1}
    assert env.mem["key"].aw_log == []
    env.check_clean()


# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_reset(dut):
    """Reset in the middle of traffic, then traffic again."""
    env = await make_env(dut, seed=18)
    env.configure(latency=(0, 300), backpressure=0.2, stall=60)
    cfg = env.cfg
    log_n = 12 if cfg["log_n_max"] == 16 else 11
    for delay in (150, 900, 2500):
        for index in range(6):
            env.mem["ct"].write(0x100000 + index * 0x10000, bytes(limb_bytes(cfg, log_n)))
            if index < 4:
                env.load("ct", index, 0x100000 + index * 0x10000, 10 + index * 300, log_n)
            else:
                env.store("ct", index, 0x400000 + index * 0x10000, 10 + index * 300, log_n)
        env.stream(StreamShape(ctx=6, log_n=10, addr=0x100000, level=3, key_level=4, p_count=2,
                               digits=3, group=2, window=40, window_row=2000))
        for index in range(8):
            env.reads["desc"].queue.append(dict(addr=0x200000 + 64 * index, beats=16))
            env.reads["tbl"].queue.append(dict(addr=0x200000 + 1024 * index, beats=16))
            env.reads["rec"].queue.append(dict(addr=0x240000 + 64 * index, beats=1))
            env.cpl.queue.append(dict(addr=0x300000 + 64 * index, data=index, strb=(1 << 64) - 1))
        await ClockCycles(dut.clk, delay)
        await env.reset(cycles=7)
        for _ in range(3):
            await RisingEdge(dut.clk)
        assert int(dut.idle.value) == 1, "not idle after reset"
        assert int(dut.ct_arvalid.value) == 0 and int(dut.key_awvalid.value) == 0
        for port in ("ct", "key"):
            env.events[port].done.clear()
            env.events[port].errs.clear()
        env.read_data = {client: [] for client in READ_CLIENTS}
        env.cpl_done.clear()
    await round_trip(env, [("ct", log_n, 0), ("ct", log_n, 64 * 3), ("ct", 10, 0)],
                     0x600000, 0xe00000, 20, 2)
    shape = StreamShape(ctx=1, log_n=10, addr=0x300000, level=2, key_level=3, p_count=1,
                        digits=3, group=2, window=2, window_row=3000)
    await StreamRun(env, shape).run()
    await env.wait_idle()
    for port in ("ct", "key"):
        assert env.events[port].errs == []
    env.check_clean()


# ----------------------------------------------------------------------------
# Key streams
# ----------------------------------------------------------------------------


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_stream_order(dut):
    """Read order and slot of every limb-digit for groups that do and do not divide the digits."""
    env = await make_env(dut, seed=21)
    env.configure(latency=(0, 300), backpressure=0.2, stall=60)
    shapes = [
        (StreamShape(ctx=1, log_n=10, addr=0x100000, level=3, key_level=4, p_count=2, digits=3,
                     group=2, window=4, window_row=100), 1),
        (StreamShape(ctx=2, log_n=10, addr=0x200000, level=2, key_level=3, p_count=1, digits=4,
                     group=2, window=1, window_row=300), 1),
        (StreamShape(ctx=3, log_n=11, addr=0x300000, level=2, key_level=2, p_count=2, digits=2,
                     group=1, window=2, window_row=500), 2),
        (StreamShape(ctx=4, log_n=10, addr=0x400000, level=4, key_level=5, p_count=1, digits=3,
                     group=3, window=40, window_row=700), 1),
        (StreamShape(ctx=5, log_n=10, addr=0x500000 + 64 * 5, level=1, key_level=2, p_count=3,
                     digits=5, group=4, window=3, window_row=1100,
                     digit_bytes=5 * limb_bytes(env.cfg, 10) + 64 * 7), 3),
    ]
    images = []
    for shape, batch in shapes:
        run = StreamRun(env, shape, credit_batch=batch)
        images += run.images
        await run.run()
        dut._log.info("stream ctx %d: %d limb-digits, window %d, group %d of %d digits",
                      shape.ctx, shape.size, shape.window, shape.group, shape.digits)
    await env.wait_idle()
    joined = check_bursts(row_reads(env), images, "stream row reads")
    dut._log.info("%d row reads, %d of them running on into the next limb-digit",
                  len(row_reads(env)), joined)
    assert env.events["key"].errs == []
    env.check_clean()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_stream_credits(dut):
    """A stream stops after window limb-digits and goes on when its own credits come."""
    env = await make_env(dut, seed=22)
    env.configure(latency=(0, 200), backpressure=0.1, stall=30)
    cfg = env.cfg
    shape = StreamShape(ctx=5, log_n=10, addr=0x100000, level=3, key_level=3, p_count=1,
                        digits=2, group=2, window=3, window_row=64)
    per_limb = len(image_bursts(0, limb_bytes(cfg, 10)))
    run = StreamRun(env, shape, auto_credit=False)
    run.start()
    await env.wait_done({"key": 3})
    await ClockCycles(dut.clk, 2000)
    assert len(env.events["key"].done) == 3, f"{len(env.events['key'].done)} done without credits"
    assert len(row_reads(env)) == 3 * per_limb, f"{len(row_reads(env))} row reads on 3 credits"
    env.give_credit(2, 3)
    env.give_credit(7, 1)
    await ClockCycles(dut.clk, 1500)
    assert len(env.events["key"].done) == 3, "credits of other contexts moved the stream"
    run.give(2)
    await env.wait_done({"key": 5})
    await ClockCycles(dut.clk, 1500)
    assert len(env.events["key"].done) == 5, f"{len(env.events['key'].done)} done on 5 credits"
    assert len(row_reads(env)) == 5 * per_limb
    run.auto_credit = True
    await run.wait()
    await env.wait_idle()
    assert row_reads(env) == run.reads
    check_bursts(row_reads(env), run.images, "stream row reads", joins=False)
    assert env.events["key"].errs == []
    env.check_clean()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_stream_skip(dut):
    """A skipped stream and a stream of an aborted context read nothing and give every pulse."""
    env = await make_env(dut, seed=23)
    env.configure(latency=(0, 200), backpressure=0.1, stall=30)
    skipped = StreamShape(ctx=2, log_n=10, addr=0x100000, level=4, key_level=4, p_count=2,
                          digits=2, group=1, window=1, window_row=64, skip=1)
    aborted = StreamShape(ctx=6, log_n=10, addr=0x100000, level=3, key_level=4, p_count=1,
                          digits=3, group=2, window=2, window_row=64)
    start = env.cycle
    env.stream(skipped)
    await env.wait_done({"key": skipped.size})
    took = env.cycle - start
    dut.abort.value = 1 << 6
    env.stream(aborted)
    await env.wait_done({"key": skipped.size + aborted.size})
    await ClockCycles(dut.clk, 20)
    dut.abort.value = 0
    dut._log.info("skipped stream of %d limb-digits done in %d cycles", skipped.size, took)
    assert took <= skipped.size + 20, f"skipped stream took {took} cycles"
    assert env.events["key"].done == [2] * skipped.size + [6] * aborted.size
    assert env.mem["key"].ar_log == [], "a skipped stream read memory"
    assert int(dut.spad_writes.value) == 0
    # a normal stream of the same context after the abort is lifted
    await StreamRun(env, StreamShape(ctx=6, log_n=10, addr=0x200000, level=2, key_level=2,
                                     p_count=1, digits=2, group=2, window=2, window_row=64)).run()
    assert env.events["key"].errs == []
    env.check_clean()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_stream_abort(dut):
    """An abort in mid-stream stops the reads, drops their rows and still gives every pulse."""
    env = await make_env(dut, seed=24)
    env.configure(latency=(100, 300), backpressure=0.1, stall=30)
    shape = StreamShape(ctx=4, log_n=10, addr=0x100000, level=4, key_level=4, p_count=2,
                        digits=4, group=2, window=6, window_row=64)
    run = StreamRun(env, shape)
    run.start()
    await env.wait_done({"key": 5})
    dut.abort.value = (1 << 4) | (1 << 1)
    abort_time = env.mem["key"].now()
    await ClockCycles(dut.clk, 8)
    writes = int(dut.spad_writes.value)
    await run.wait()
    late = [t for t, ident, _, _ in env.mem["key"].ar_log if ident == 0 and t > abort_time + 4]
    dut._log.info("abort after 5 of %d limb-digits: %d row reads issued, %d after the abort",
                  shape.size, len(row_reads(env)), len(late))
    assert late == [], f"row reads issued after the abort at {late[:4]}"
    assert int(dut.spad_writes.value) == writes, "rows written after the abort"
    assert len(row_reads(env)) < len(run.reads)
    assert env.events["key"].errs == []
    await env.wait_idle()
    dut.abort.value = 0
    await ClockCycles(dut.clk, 4)
    await StreamRun(env, StreamShape(ctx=4, log_n=10, addr=0x300000, level=2, key_level=2,
                                     p_count=1, digits=2, group=1, window=2, window_row=64)).run()
    assert env.events["key"].errs == []
    env.check_clean()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_stream_read_error(dut):
    """SLVERR in mid-stream: ERR_MEM once, the reads drain, every pulse comes."""
    env = await make_env(dut, seed=25)
    env.configure(latency=(50, 250), backpressure=0.1, stall=30)
    shape = StreamShape(ctx=3, log_n=10, addr=0x100000, level=4, key_level=4, p_count=2,
                        digits=4, group=2, window=6, window_row=64)
    run = StreamRun(env, shape)
    for index in (7, 9):
        addr = run.order[index][2] + 1024 + 64 * 3
        env.mem["key"].read_errors.append((addr, addr + 64, SLVERR))

    async def command_unit():
        # raises the abort a few cycles after the error, as the command unit does
        while not env.events["key"].errs:
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 12)
        dut.abort.value = 1 << shape.ctx

    watcher = cocotb.start_soon(command_unit())
    run.start()
    await run.wait()
    watcher.cancel()
    await env.wait_idle()
    assert env.events["key"].errs == [(3, ERR_MEM)], f"key errors {env.events['key'].errs}"
    assert run.checked == shape.size
    dut._log.info("read error at limb-digit 7 of %d: %d row reads of %d issued", shape.size,
                  len(row_reads(env)), len(run.reads))
    assert len(row_reads(env)) < len(run.reads)
    dut.abort.value = 0
    env.mem["key"].read_errors.clear()
    await ClockCycles(dut.clk, 4)
    await StreamRun(env, StreamShape(ctx=3, log_n=10, addr=0x300000, level=2, key_level=2,
                                     p_count=1, digits=2, group=2, window=3, window_row=64)).run()
    assert env.events["key"].errs == [(3, ERR_MEM)]
    env.check_clean()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_stream_clients(dut):
    """Key-record reads beside table reads, then beside a stream, each on its own ID."""
    env = await make_env(dut, seed=26)
    env.configure(latency=(50, 300), backpressure=0.2, stall=30)
    env.mem["key"].write(0xc00000, bytes(env.rng.getrandbits(8) for _ in range(65536)))
    requests = {"tbl": [], "rec": []}
    for phase in range(2):
        for index in range(24):
            requests["tbl"].append((0xc00000 + 1024 * env.rng.randrange(60), 16))
            requests["rec"].append((0xc00000 + 64 * env.rng.randrange(1000), 1))
        for client in ("tbl", "rec"):
            for addr, beats in requests[client][phase * 24:]:
                env.reads[client].queue.append(dict(addr=addr, beats=beats))
        if phase == 0:
            await env.wait_idle()
            continue
        shape = StreamShape(ctx=2, log_n=11, addr=0x100000, level=4, key_level=4, p_count=2,
                            digits=2, group=2, window=4, window_row=64)
        await StreamRun(env, shape).run()
    await env.wait_idle()
    for client in ("tbl", "rec"):
        beats = env.read_data[client]
        assert len(beats) == sum(b for _, b in requests[client]), f"{client}: {len(beats)} beats"
        position = 0
        for addr, count in requests[client]:
            for k in range(count):
                data, last, err = beats[position]
                position += 1
                assert last == (k == count - 1) and err == 0, f"{client} {addr:#x} beat {k}"
                want = int.from_bytes(env.mem["key"].read(addr + 64 * k, 64), "little")
                assert data == want, f"{client} {addr:#x} beat {k} data"
    ids = Counter(e[1] for e in env.mem["key"].ar_log)
    assert set(ids) == {0, 2, 3}, f"key IDs {ids}"
    assert ids[3] == len(requests["rec"])
    wait = max(env.reads["rec"].waits)
    dut._log.info("record reads waited at most %d cycles for the port, table reads %d", wait,
                  max(env.reads["tbl"].waits))
    assert wait <= 64, f"a record read waited {wait} cycles"
    assert env.events["key"].errs == []
    env.check_clean()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_records_mid_stream(dut):
    """Key-record and table reads that arrive while a stream holds the key port's reads."""
    env = await make_env(dut, seed=28)
    env.configure(latency=(300, 300), backpressure=0.0, stall=0)
    env.mem["key"].write(0xc00000, bytes(env.rng.getrandbits(8) for _ in range(65536)))
    shape = StreamShape(ctx=2, log_n=11, addr=0x100000, level=6, key_level=6, p_count=2,
                        digits=4, group=2, window=32, window_row=64)
    run = StreamRun(env, shape)
    run.start()
    await ClockCycles(env.clock, 600)
    rows_before = len(row_reads(env))
    requests = {"tbl": [], "rec": []}
    for index in range(24):
        requests["tbl"].append((0xc00000 + 1024 * env.rng.randrange(60), 16))
        requests["rec"].append((0xc00000 + 64 * env.rng.randrange(1000), 1))
    for client in ("tbl", "rec"):
        for addr, beats in requests[client]:
            env.reads[client].queue.append(dict(addr=addr, beats=beats))
    await run.wait()
    await env.wait_idle()
    assert rows_before >= 30, f"only {rows_before} row reads before the records"
    for client in ("tbl", "rec"):
        beats = env.read_data[client]
        assert len(beats) == sum(b for _, b in requests[client]), f"{client}: {len(beats)} beats"
        position = 0
        for addr, count in requests[client]:
            for k in range(count):
                data, last, err = beats[position]
                position += 1
                assert last == (k == count - 1) and err == 0, f"{client} {addr:#x} beat {k}"
                want = int.from_bytes(env.mem["key"].read(addr + 64 * k, 64), "little")
                assert data == want, f"{client} {addr:#x} beat {k} data"
    wait = max(env.reads["rec"].waits)
    dut._log.info("record reads behind a stream waited at most %d cycles, table reads %d", wait,
                  max(env.reads["tbl"].waits))
    assert wait <= 64, f"a record read waited {wait} cycles"
    assert env.events["key"].errs == []
    env.check_clean()


@cocotb.test(timeout_time=40000, timeout_unit="us")
async def test_stream_decomposed(dut):
    """A key stream with the fields of a decomposed key: 2 d = 8 limb-digits per position (digits = group = 8),
    64 P positions and 40 Q positions of T limbs from a key of 48 + 64 limbs per digit and half, a window of
    2 w = 16. The address and slot of every limb-digit follow the decomposed image, and window space comes back
    2 d at a time once a position is in, as its paired inner product returns it."""
    env = await make_env(dut, seed=37)
    env.configure(latency=(0, 300), backpressure=0.1, stall=20)
    cfg = env.cfg
    log_n = 10
    half_digits, window, p_count, level, key_level = 4, 16, 64, 40, 48
    per_position = 2 * half_digits
    shape = StreamShape(ctx=6, log_n=log_n, addr=0x100000, level=level, key_level=key_level, p_count=p_count,
                        digits=per_position, group=per_position, window=window, window_row=64)
    run = StreamRun(env, shape, auto_credit=False)

    # limb-digit n is half h of digit j at key position m of the image, m = key_level + p for P position p
    positions = p_count + level
    image_limbs = key_level + p_count
    size = limb_bytes(cfg, log_n)
    assert shape.size == per_position * positions and image_limbs <= 127
    for n, (digit, key_limb, addr, row) in enumerate(run.order):
        position, virtual = divmod(n, per_position)
        j, h = divmod(virtual, 2)
        m = key_level + position if position < p_count else position - p_count
        assert (digit, key_limb) == (2 * j + h, m), f"limb-digit {n}: digit {digit}, key limb {key_limb}"
        assert addr == shape.addr + ((2 * j + h) * image_limbs + m) * size, f"limb-digit {n}: address {addr:#x}"
        assert row == shape.window_row + (n % window) * rows_per_limb(cfg, log_n), f"limb-digit {n}: row {row}"

    # the consumer frees position n once its 2 d limb-digits are in, after a random wait; at one position it
    # holds the credit, and the stream must stand at a full window meanwhile
    held = 9
    run.start()
    returned = 0
    most = 0
    stood = None
    wait = 0
    while returned < positions:
        await RisingEdge(dut.clk)
        done = len(run.events())
        outstanding = done - run.returned
        most = max(most, outstanding)
        assert outstanding <= window, f"{outstanding} limb-digits in the window of {window}"
        if done < per_position * (returned + 1):
            continue
        if returned == held and stood is None:
            if outstanding < window:
                continue
            reads = len(row_reads(env))
            env.give_credit(2, per_position)
            await ClockCycles(dut.clk, 2000)
            stood = (len(run.events()) - done, len(row_reads(env)) - reads)
            assert stood == (0, 0), f"{stood[0]} done pulses and {stood[1]} reads past a full window"
        if wait == 0:
            wait = env.rng.randrange(1, 40)
        wait -= 1
        if wait == 0:
            run.give(per_position)
            returned += 1
    await run.wait()
    await env.wait_idle()
    assert most == window, f"at most {most} limb-digits in the window"
    assert row_reads(env) == run.reads, "row reads differ from the limb-digits of the image"
    check_bursts(row_reads(env), run.images, "decomposed stream row reads", joins=False)
    assert env.events["key"].errs == []
    env.check_clean()
    dut._log.info("decomposed stream: %d limb-digits in %d positions, window %d, at most %d in it, "
                  "credits of %d", shape.size, positions, window, most, per_position)


@cocotb.test(timeout_time=20000, timeout_unit="us")
async def test_stream_rate(dut):
    """Beats per cycle on the key port for a stream with enough credits at 200 cycles of latency."""
    env = await make_env(dut, seed=27)
    env.configure(latency=(200, 200), backpressure=0.0, stall=0)
    env.rate_port = "key"
    results = {}
    for window, batch in ((32, 1), (8, 1)):
        shape = StreamShape(ctx=window % 8, log_n=10, addr=0x100000, level=6, key_level=6,
                            p_count=2, digits=4, group=2, window=window, window_row=64)
        run = StreamRun(env, shape, credit_batch=batch, check=False)
        env.rate_beats = {"r": [], "w": []}
        env.record_rate = True
        await run.run()
        env.record_rate = False
        results[window] = steady_rate(env.rate_beats["r"])
        dut._log.info("%s stream of %d limb-digits, window %d: %.3f beats per cycle over %d beats",
                      env.cfg["name"], shape.size, window, results[window], len(env.rate_beats["r"]))
    await env.wait_idle()
    env.check_clean()
    for window, rate in results.items():
        assert rate >= 0.98, f"stream rate {rate:.3f} with window {window}"


# ----------------------------------------------------------------------------
# Full FIFOs of the ports
# ----------------------------------------------------------------------------


class FifoWatch:
    """Cycles in which rp_fifo instances of the DMA held their depth."""

    def __init__(self, env, paths):
        self.fifos = {}
        for path, depth in paths.items():
            node = env.dut.u_dma
            for name in path.split("."):
                node = getattr(node, name)
            self.fifos[path] = (node.count_o, depth)
        self.full = {path: 0 for path in paths}
        self.most = {path: 0 for path in paths}
        self.task = cocotb.start_soon(self._run(env))

    async def _run(self, env):
        while True:
            await RisingEdge(env.clock)
            for path, (count, depth) in self.fifos.items():
                held = int(count.value)
                self.most[path] = max(self.most[path], held)
                if held == depth:
                    self.full[path] += 1

    async def wait_full(self, env, paths, limit=20000):
        for _ in range(limit):
            if all(self.full[path] for path in paths):
                return
            await RisingEdge(env.clock)
        raise AssertionError(f"FIFOs not full after {limit} cycles: "
                             f"{[path for path in paths if not self.full[path]]}")


def check_client_reads(env, client, requests):
    port = "ct" if client == "desc" else "key"
    beats = env.read_data[client]
    assert len(beats) == sum(count for _, count in requests), f"{client}: {len(beats)} beats"
    position = 0
    for addr, count in requests:
        for k in range(count):
            data, last, err = beats[position]
            position += 1
            assert last == (k == count - 1) and err == 0, f"{client} {addr:#x}: last {last} err {err} on beat {k}"
            want = int.from_bytes(env.mem[port].read(addr + 64 * k, 64), "little")
            assert data == want, f"{client} {addr:#x} beat {k} data"


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_client_reads_outstanding(dut):
    """Forty single-beat reads of each read client against 1,500 cycles of read latency.

    Every client takes 32 reads before its first data returns, so its burst tracker fills, and the
    reads that follow wait for the tracker. The table and record clients share the key port, so they
    take their turns one after the other.
    """
    env = await make_env(dut, seed=31)
    env.configure(latency=(1500, 1500), backpressure=0.0, stall=0)
    watch = FifoWatch(env, {"u_ct.u_client.u_track": DMA_SLOTS, "u_key.u_client.u_track": DMA_SLOTS,
                            "u_key.u_reader.u_track": DMA_SLOTS})
    for port in ("ct", "key"):
        env.mem[port].write(0xc00000, bytes(env.rng.getrandbits(8) for _ in range(65536)))
    requests = {client: [(0xc00000 + 64 * ((index * 37 + offset) % 1024), 1) for index in range(40)]
                for offset, client in enumerate(READ_CLIENTS)}
    for client in ("desc", "tbl"):
        for addr, beats in requests[client]:
            env.reads[client].queue.append(dict(addr=addr, beats=beats))
    await watch.wait_full(env, ["u_ct.u_client.u_track", "u_key.u_client.u_track"])
    await env.wait_idle()
    for addr, beats in requests["rec"]:
        env.reads["rec"].queue.append(dict(addr=addr, beats=beats))
    await watch.wait_full(env, ["u_key.u_reader.u_track"])
    await env.wait_idle()
    for client in READ_CLIENTS:
        check_client_reads(env, client, requests[client])
    assert env.outstanding["ct"]["max_ar"] == DMA_SLOTS, env.outstanding
    env.check_clean()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_client_writes_held(dut):
    """Completion writes behind a held AWREADY fill the address FIFO of the ct client."""
    env = await make_env(dut, seed=32)
    env.configure(latency=(0, 50), backpressure=0.0, stall=0)
    watch = FifoWatch(env, {"u_ct.u_client.u_aw": 2})
    env.mem["ct"].aw.pause = True
    writes = [(0xd00000 + 64 * index, env.rng.getrandbits(512), env.rng.getrandbits(64)) for index in range(6)]
    env.mem["ct"].write(0xd00000, bytes(64 * len(writes)))
    for addr, data, strb in writes:
        env.cpl.queue.append(dict(addr=addr, data=data, strb=strb))
    await watch.wait_full(env, ["u_ct.u_client.u_aw"])
    await ClockCycles(dut.clk, 50)
    assert len(env.cpl.sent) < len(writes), "every write was taken while AWREADY was low"
    env.mem["ct"].aw.pause = False
    await env.wait_idle()
    assert env.cpl_done == [0] * len(writes), env.cpl_done
    for index, (addr, data, strb) in enumerate(writes):
        raw = data.to_bytes(64, "little")
        want = bytes(raw[b] if (strb >> b) & 1 else 0 for b in range(64))
        assert env.mem["ct"].read(addr, 64) == want, f"completion write {index}"
    env.check_clean()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_store_w_bound(dut):
    """Stores that cross pages and completion writes behind a held WREADY stop short of DMA_WRITES.

    A store burst waits for W in the 32-entry burst FIFO of the store engine, or with a beat in its
    4-beat FIFO, and the client buffers two writes, so the W order FIFO of 40 entries never fills.
    Here it holds 34 bursts, the 32 of the burst FIFO and the two of the client.
    """
    env = await make_env(dut, seed=33)
    env.configure(latency=(0, 50), backpressure=0.0, stall=0)
    cfg = env.cfg
    log_n = 11
    size = limb_bytes(cfg, log_n)
    row = 64
    coefs = env.random_coefs(log_n)
    for spad_row, words in spad_layout(cfg, log_n, coefs, row).items():
        env.spad_write(spad_row, words)
    watch = FifoWatch(env, {"u_ct.u_write_issue.u_wq": WRITES_MAX})
    env.mem["ct"].w.pause = True
    targets = [0x400000 + index * 0x10000 + 64 * 9 for index in range(4)]
    for index, addr in enumerate(targets):
        env.mem["ct"].write(addr, bytes(size))
        env.store("ct", index, addr, row, log_n)
    writes = [(0xd00000 + 64 * index, env.rng.getrandbits(512), (1 << 64) - 1) for index in range(3)]
    for addr, data, strb in writes:
        env.cpl.queue.append(dict(addr=addr, data=data, strb=strb))
    await ClockCycles(dut.clk, 3000)
    most = watch.most["u_ct.u_write_issue.u_wq"]
    assert most == DMA_SLOTS + 2, f"{most} bursts waited for W, expected {DMA_SLOTS + 2}"
    env.mem["ct"].w.pause = False
    await env.wait_done({"ct": len(targets)})
    await env.wait_idle()
    assert watch.full["u_ct.u_write_issue.u_wq"] == 0
    assert env.events["ct"].done == list(range(len(targets))), env.events["ct"].done
    assert env.events["ct"].errs == [] and env.cpl_done == [0] * len(writes)
    for addr in targets:
        assert env.mem["ct"].read(addr, size) == memory_image(cfg, coefs), f"store to {addr:#x}"
    for addr, data, strb in writes:
        assert env.mem["ct"].read(addr, 64) == data.to_bytes(64, "little"), f"completion write {addr:#x}"
    env.check_clean()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_key_order_full(dut):
    """Skipped limb-digits of a second stream queue behind the slow loads of the first.

    The key port takes a skipped limb-digit at once, and events leave in order, so behind three
    loads that wait 2,000 cycles for their data the order FIFO fills with skipped ones.
    """
    env = await make_env(dut, seed=34)
    env.configure(latency=(2000, 2000), backpressure=0.0, stall=0)
    watch = FifoWatch(env, {"u_key.u_order": 32})
    first = StreamRun(env, StreamShape(ctx=1, log_n=10, addr=0x100000, level=2, key_level=2, p_count=1,
                                       digits=1, group=1, window=4, window_row=64))
    skipped = StreamShape(ctx=2, log_n=10, addr=0x200000, level=8, key_level=8, p_count=2, digits=4,
                          group=1, window=1, window_row=512, skip=1)
    first.start()
    env.stream(skipped)
    await watch.wait_full(env, ["u_key.u_order"])
    await first.wait()
    await env.wait_done({"key": first.shape.size + skipped.size})
    await env.wait_idle()
    assert env.events["key"].done == [1] * first.shape.size + [2] * skipped.size, env.events["key"].done
    assert env.events["key"].errs == []
    assert row_reads(env) == first.reads, "the skipped stream read memory"
    env.check_clean()


@cocotb.test(timeout_time=10000, timeout_unit="us")
async def test_key_completions_full(dut):
    """Sixteen key loads complete behind skipped limb-digits, so the load completion FIFO fills.

    A slow load heads the order FIFO, 16 skipped limb-digits follow, then 15 loads of a context that is
    aborted once they are in. Client reads of 3,000 cycles keep every read of the key port, so the
    aborted loads read nothing and complete one per cycle once the head load is done, and a 16th load,
    aborted as soon as it is taken, completes before the skips have left.
    """
    env = await make_env(dut, seed=35)
    env.configure(latency=(600, 600), backpressure=0.0, stall=0)
    watch = FifoWatch(env, {"u_key.u_ld_cpl": 16})
    port = dut.u_dma.u_key
    head = StreamRun(env, StreamShape(ctx=1, log_n=10, addr=0x100000, level=1, key_level=1, p_count=0,
                                      digits=1, group=1, window=1, window_row=64))
    skipped = StreamShape(ctx=2, log_n=10, addr=0x200000, level=7, key_level=7, p_count=1, digits=2,
                          group=1, window=1, window_row=512, skip=1)
    killed = StreamShape(ctx=3, log_n=10, addr=0x300000, level=4, key_level=4, p_count=1, digits=3,
                         group=1, window=16, window_row=1024)
    last = StreamShape(ctx=4, log_n=10, addr=0x400000, level=1, key_level=1, p_count=1, digits=1,
                       group=1, window=2, window_row=1536)
    env.mem["key"].write(0xc00000, bytes(env.rng.getrandbits(8) for _ in range(65536)))

    # the head load's reads go out first, then the clients take every read left
    head.start()
    while len(row_reads(env)) < len(head.reads):
        await RisingEdge(dut.clk)
    env.configure(latency=(3000, 3000), backpressure=0.0, stall=0)
    requests = {client: [(0xc00000 + 64 * index, 1) for index in range(40)] for client in ("rec", "tbl")}
    for client, reads in requests.items():
        for addr, beats in reads:
            env.reads[client].queue.append(dict(addr=addr, beats=beats))
    await ClockCycles(dut.clk, 60)

    # abort contexts 3 and 4 once their loads are in the port
    env.stream(skipped)
    env.stream(killed)
    env.stream(last)
    taken = Counter()
    for _ in range(TIMEOUT):
        await RisingEdge(dut.clk)
        if int(port.accept.value) and int(port.kind.value) == 0:
            taken[int(port.order_in.value) & 7] += 1
        if taken[3] == killed.size and taken[4] >= 1:
            break
        if taken[3] == killed.size:
            dut.abort.value = 1 << 3
    dut.abort.value = (1 << 3) | (1 << 4)
    await env.wait_done({"key": 1 + skipped.size + killed.size + last.size})
    await head.wait()
    dut.abort.value = 0
    await env.wait_idle()
    assert watch.full["u_key.u_ld_cpl"] > 0, f"at most {watch.most['u_key.u_ld_cpl']} completions waited"
    want = [1] + [2] * skipped.size + [3] * killed.size + [4] * last.size
    assert env.events["key"].done == want, env.events["key"].done
    assert env.events["key"].errs == []
    assert row_reads(env) == head.reads, "an aborted or skipped limb-digit read memory"
    assert int(dut.spad_writes.value) == rows_per_limb(env.cfg, 10), "aborted loads wrote rows"
    for client, reads in requests.items():
        check_client_reads(env, client, reads)
    env.check_clean()
