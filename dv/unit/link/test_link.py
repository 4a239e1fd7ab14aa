# =============================================================================
# test_link.py : ring of link units against the exchange reference
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import link_ref as ref
from link_ref import Command

WATCHDOG = 60000
UNKNOWN_AS_ZERO = str.maketrans("xXzZuUwWlLhH-", "0000000000010")


def num(handle):
    """Value of an output whose unused fields may be unknown."""
    return int(str(handle.value).translate(UNKNOWN_AS_ZERO), 2)


class LinkBench:
    """Drives opens and sends into every tile of the ring and checks the events."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.tiles = int(dut.tiles_o.value)
        self.flits = int(dut.row_flits_o.value)
        self.row_bits = self.flits * 512
        self.model_rows = int(dut.model_rows_o.value)
        self.cycle = 0
        self.cmds = {}                       # seq -> Command
        self.open_q = [deque() for _ in range(self.tiles)]
        self.uop_q = [deque() for _ in range(self.tiles)]
        self.abort = [0] * self.tiles
        self.in_reset = [False] * self.tiles
        self.enable = [0] * self.tiles
        self.count = [self.tiles] * self.tiles
        self.hold = 0
        self.ecc_valid = 0
        self.ecc_row = [0] * self.tiles
        self.down = [0] * self.tiles
        self.protocol = [0] * self.tiles
        self.up = [0] * self.tiles
        self.mem = [dict() for _ in range(self.tiles)]
        self.failures = []
        self.driven = {}
        # ring trace: packet starts and credit pulses per tile
        self.left = [0] * self.tiles
        self.starts = [[] for _ in range(self.tiles)]
        self.credits = [[] for _ in range(self.tiles)]
        self.reserved_16 = 0

    # ------------------------------------------------------------------ setup

    async def start(self, stall=0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        self.set("rst_ni", 0)
        self.set("enable_i", 0)
        self.set("count_i", self.pack([self.tiles] * self.tiles, 7))
        self.set("seq_base_i", 0)
        self.set("open_i", 0)
        self.set("abort_i", 0)
        self.set("uop_valid_i", 0)
        self.set("uop_i", 0)
        self.set("stall_percent_i", stall)
        self.set("hold_i", 0)
        self.set("ecc_valid_i", 0)
        self.set("ecc_row_i", 0)
        self.set("poke_valid_i", 0)
        self.set("poke_tile_i", 0)
        self.set("poke_data_i", 0)
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        self.set("rst_ni", (1 << self.tiles) - 1)
        await FallingEdge(dut.clk_i)
        cocotb.start_soon(self.loop())
        await self.enable_all()

    def set(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    @staticmethod
    def pack(values, width):
        result = 0
        for index, value in enumerate(values):
            result |= (value & ((1 << width) - 1)) << (index * width)
        return result

    async def enable_all(self, seq_base=0):
        self.set("seq_base_i", seq_base)
        self.starts = [[] for _ in range(self.tiles)]
        self.credits = [[] for _ in range(self.tiles)]
        for tile in range(self.tiles):
            self.enable[tile] = 1
            self.set("enable_i", self.pack(self.enable, 1))
            await self.wait_cycles(self.rng.randrange(1, 4))
        await self.wait_until(lambda: all(self.up), "link up")
        # every tile gives its whole buffer as credits once it sees up
        await self.wait_cycles(12)

    async def wait_cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk_i)

    async def wait_until(self, condition, label, limit=WATCHDOG):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                raise AssertionError(f"watchdog: {label} after {limit} cycles")
            if self.failures:
                raise AssertionError(self.failures[0])
            await FallingEdge(self.dut.clk_i)

    # ----------------------------------------------------------------- memory

    def random_row(self):
        return self.rng.getrandbits(self.row_bits)

    def write_row(self, tile, row, value):
        self.dut.g_tile[tile].mem[row].value = value
        self.mem[tile][row] = value

    def read_row(self, tile, row):
        return int(self.dut.g_tile[tile].mem[row].value)

    # --------------------------------------------------------------- commands

    def command(self, seq, owner, rows, tag=None, chunks=1, base=None, src=None):
        """A command with fresh source rows at each owner and a receive region per tile."""
        tag = self.rng.getrandbits(16) if tag is None else tag
        slot = seq % 16
        region = self.model_rows // 32
        base = base or {t: slot * region for t in range(self.tiles)}
        src = src or {x: 512 + slot * region + x * rows for x in range(len(owner))}
        assert all(b + len(owner) * rows <= 512 for b in base.values())
        assert all(s + rows <= self.model_rows for s in src.values())
        cmd = Command(seq, tag, self.tiles, owner, rows, base, src, chunks)
        for x, tile in enumerate(owner):
            for index in range(rows):
                self.write_row(tile, src[x] + index, self.random_row())
        # receive rows start from a known value so that a row that was never written shows
        for tile in range(self.tiles):
            for x in cmd.expect[tile]:
                for index in range(rows):
                    self.write_row(tile, base[tile] + x * rows + index, 0)
        return cmd

    def issue(self, cmd, tiles=None, delay=None):
        self.cmds[cmd.seq] = cmd
        for tile in (range(self.tiles) if tiles is None else tiles):
            after = self.cycle + (delay or {}).get(tile, 0)
            self.open_q[tile].append((after, cmd))

    def open_allowed(self, tile, cmd):
        # a context opens again only once its last command completed, and the
        # commands in flight span at most 16 sequence numbers
        for other in self.cmds.values():
            if other is cmd or tile not in other.opened or tile in other.ended:
                continue
            if other.ctx[tile] == cmd.ctx[tile] and not other.done(tile):
                return False
            if other.seq <= cmd.seq - 16 and not other.done(tile):
                return False
        return True

    # ------------------------------------------------------------------ cycle

    async def loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            self.sample()
            self.drive()

    def sample(self):
        dut = self.dut
        ring = num(dut.ring_tx_o)
        ring_credit = num(dut.ring_credit_o)
        for tile in range(self.tiles):
            if (ring_credit >> tile) & 1:
                self.credits[tile].append(self.cycle)
            _, valid, data = ref.unpack_flit(ref.field(ring, tile, ref.FLIT_W))
            if not valid:
                # a packet never pauses, so a gap ends one cut short by its sender going off
                self.left[tile] = 0
                continue
            if self.left[tile]:
                self.left[tile] -= 1
                continue
            header = ref.unpack_header(data)
            self.left[tile] = header["flits"]
            self.reserved_16 |= header["reserved_16"]
            self.starts[tile].append((self.cycle, header))
        status = num(dut.status_o)
        tx_done = num(dut.tx_done_o)
        tx_err = num(dut.tx_err_o)
        rx_done = num(dut.rx_done_o)
        rx_err = num(dut.rx_err_o)
        self.open_ready = num(dut.open_ready_o)
        self.uop_ready = num(dut.uop_ready_o)
        for tile in range(self.tiles):
            if self.in_reset[tile]:
                continue
            bits = ref.field(status, tile, ref.STATUS_W)
            self.up[tile] = (bits >> 3) & 1
            self.down[tile] += (bits >> 2) & 1
            self.protocol[tile] += (bits >> 1) & 1
            valid, ctx = ref.unpack_done(ref.field(rx_done, tile, ref.DONE_W))
            if valid:
                self.on_rx_done(tile, ctx)
            valid, ctx = ref.unpack_done(ref.field(tx_done, tile, ref.DONE_W))
            if valid:
                cmd = self.find(tile, ctx, "tx_done")
                if cmd:
                    cmd.tx_done[tile] += 1
                    if cmd.tx_done[tile] > len(cmd.uops(tile)):
                        self.fail(f"tile {tile} n {cmd.seq}: more tx_done than sends")
            valid, ctx, code = ref.unpack_err(ref.field(rx_err, tile, ref.ERR_W))
            if valid:
                cmd = self.find(tile, ctx, "rx_err")
                if cmd:
                    if code in cmd.errors[tile]:
                        self.fail(f"tile {tile} n {cmd.seq}: error {code} twice")
                    if cmd.done(tile):
                        self.fail(f"tile {tile} n {cmd.seq}: error {code} after its last event")
                    cmd.errors[tile].add(code)
            valid, ctx, code = ref.unpack_err(ref.field(tx_err, tile, ref.ERR_W))
            if valid:
                cmd = self.find(tile, ctx, "tx_err")
                if cmd:
                    if cmd.done(tile):
                        self.fail(f"tile {tile} n {cmd.seq}: tx error after completion")
                    cmd.tx_errors[tile].add(code)

    def find(self, tile, ctx, what):
        for cmd in self.cmds.values():
            if tile in cmd.opened and tile not in cmd.ended and cmd.ctx[tile] == ctx and not cmd.done(tile):
                return cmd
        self.fail(f"tile {tile}: {what} for context {ctx} with no command open")
        return None

    def on_rx_done(self, tile, ctx):
        cmd = self.find(tile, ctx, "rx_done")
        if not cmd:
            return
        x = cmd.rx_events[tile]
        cmd.rx_events[tile] += 1
        if x >= cmd.xchgs:
            self.fail(f"tile {tile} n {cmd.seq}: more than {cmd.xchgs} events")
            return
        if x not in cmd.expect[tile]:
            return
        # the exchange counts only once every row of it has landed
        good, maybe, checked = cmd.check_rows(tile, x)
        for index in range(checked):
            row = cmd.base[tile] + x * cmd.rows + index
            want = self.mem[cmd.owner[x]][cmd.src[x] + index]
            got = self.read_row(tile, row)
            allowed = [want] if index < good else [want, 0] if index < maybe else [0]
            if got not in allowed:
                self.fail(f"tile {tile} n {cmd.seq} exchange {x} packet {index}: row {row} differs at its event")
                return

    def fail(self, text):
        self.dut._log.error(text)
        self.failures.append(text)

    def drive(self):
        opens = [0] * self.tiles
        uops = [0] * self.tiles
        uop_valid = 0
        for tile in range(self.tiles):
            if self.in_reset[tile]:
                self.open_q[tile].clear()
                self.uop_q[tile].clear()
                continue
            if self.open_q[tile] and (self.open_ready >> tile) & 1:
                after, cmd = self.open_q[tile][0]
                if self.cycle >= after and self.open_allowed(tile, cmd):
                    self.open_q[tile].popleft()
                    opens[tile] = ref.pack_open(cmd.ctx[tile], cmd.seq, cmd.tags[tile], tile in cmd.failed,
                                                cmd.xchgs, cmd.expect_mask(tile), cmd.base[tile], cmd.rows)
                    cmd.opened.add(tile)
                    for uop in cmd.uops(tile):
                        self.uop_q[tile].append((cmd, uop))
            if self.uop_q[tile] and (self.uop_ready >> tile) & 1:
                cmd, uop = self.uop_q[tile].popleft()
                uops[tile] = ref.pack_uop(cmd.ctx[tile], uop["xchg"], 0, 1, uop["first"], uop["packets"],
                                          uop["src_row"], skip=int(tile in cmd.skipped))
                uop_valid |= 1 << tile
        self.set("open_i", self.pack(opens, ref.OPEN_W))
        self.set("uop_i", self.pack(uops, ref.UOP_W))
        self.set("uop_valid_i", uop_valid)
        for tile in range(self.tiles):
            mask = 0
            for cmd in self.cmds.values():
                if tile in cmd.aborted and tile in cmd.opened and not cmd.done(tile) and cmd.abort_live:
                    mask |= 1 << cmd.ctx[tile]
            self.abort[tile] = mask
        self.set("abort_i", self.pack(self.abort, 16))

    # ------------------------------------------------------------------ check

    async def finish(self, cmds=None, limit=WATCHDOG):
        cmds = list(self.cmds.values()) if cmds is None else cmds

        def complete():
            return all(cmd.done(t) or t in cmd.ended for cmd in cmds for t in range(self.tiles))
        await self.wait_until(complete, "every command complete", limit)
        await self.wait_cycles(20)
        for cmd in cmds:
            self.check_errors(cmd)
        if self.failures:
            raise AssertionError(self.failures[0])

    def check_errors(self, cmd):
        for tile in range(self.tiles):
            if tile in cmd.ended:
                continue
            got = cmd.errors[tile]
            if ref.ERR_LINK in got and tile not in cmd.link:
                self.fail(f"tile {tile} n {cmd.seq}: unexpected ERR_LINK")
            if tile in cmd.link_must and ref.ERR_LINK not in got:
                self.fail(f"tile {tile} n {cmd.seq}: ERR_LINK missing")
            if ref.ERR_POISON in got and not cmd.may_poison(tile):
                self.fail(f"tile {tile} n {cmd.seq}: unexpected ERR_POISON")
            if cmd.must_poison(tile) and ref.ERR_POISON not in got:
                self.fail(f"tile {tile} n {cmd.seq}: ERR_POISON missing")
            want_ecc = {ref.ERR_ECC} if tile in cmd.ecc else set()
            if cmd.tx_errors[tile] != want_ecc and not cmd.link:
                self.fail(f"tile {tile} n {cmd.seq}: tx errors {cmd.tx_errors[tile]}, expected {want_ecc}")

    def no_link_faults(self):
        if any(self.down) or any(self.protocol):
            raise AssertionError(f"link down {self.down} or protocol errors {self.protocol}")
        if self.reserved_16:
            raise AssertionError("a header with bit 16 set")

    async def restart(self, seq_base):
        """Clear ENABLE on every tile, then enable the ring again with a new base."""
        self.enable = [0] * self.tiles
        self.set("enable_i", 0)
        await self.wait_cycles(5)
        self.down = [0] * self.tiles
        self.protocol = [0] * self.tiles
        self.cmds = {}
        await self.enable_all(seq_base=seq_base)

    async def poke(self, tile, data):
        """Put one flit on the input of a tile in place of its upstream wire."""
        self.set("poke_tile_i", tile)
        self.set("poke_data_i", data)
        self.set("poke_valid_i", 1)
        await self.wait_cycles(1)
        self.set("poke_valid_i", 0)

    def own_starts(self, tile, src, kind=ref.KIND_DATA):
        return [cycle for cycle, header in self.starts[tile] if header["src"] == src and header["kind"] == kind]

    async def ring_down_everywhere(self):
        await self.wait_until(lambda: all(self.down), "every tile down")


async def bench_of(dut, stall=0, seed=1):
    bench = LinkBench(dut, seed)
    await bench.start(stall=stall)
    return bench


Command.abort_live = True              # an aborted tile holds its abort from its open


# =============================================================================
# Tests
# =============================================================================

@cocotb.test()
async def test_broadcast_each_tile(dut):
    """Every tile broadcasts one exchange in turn, with full data checks."""
    bench = await bench_of(dut)
    for seq in range(bench.tiles):
        bench.issue(bench.command(seq, [seq], rows=6))
        await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_uneven_owners(dut):
    """Exchanges whose owner differs per exchange, sent in chunks of several sends."""
    bench = await bench_of(dut, seed=2)
    for seq in range(4):
        owner = [bench.rng.randrange(bench.tiles) for _ in range(bench.rng.randrange(2, 6))]
        bench.issue(bench.command(seq, owner, rows=4, chunks=2))
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_commands_in_flight(dut):
    """Forty commands with n wrapping past 16, up to 16 in flight on every tile."""
    bench = await bench_of(dut, seed=3)
    for seq in range(40):
        owner = [bench.rng.randrange(bench.tiles) for _ in range(bench.rng.randrange(1, 3))]
        bench.issue(bench.command(seq, owner, rows=2),
                    delay={t: bench.rng.randrange(0, 40) for t in range(bench.tiles)})
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_backpressure(dut):
    """Random scratchpad stalls on every tile while all tiles send."""
    bench = await bench_of(dut, stall=60, seed=4)
    for seq in range(6):
        owner = [(seq + x) % bench.tiles for x in range(bench.tiles)]
        bench.issue(bench.command(seq, owner, rows=5))
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_poisoned_source(dut):
    """A tile with a poisoned source sends its packets poisoned, writes nothing and reports no error itself."""
    bench = await bench_of(dut, seed=5)
    failed = bench.tiles - 1
    cmd = bench.command(0, [0, 1 % bench.tiles, failed], rows=4)
    cmd.failed.add(failed)
    bench.issue(cmd)
    await bench.finish()
    if cmd.errors[failed]:
        raise AssertionError(f"tile {failed} with the poisoned source reported {cmd.errors[failed]}")
    bench.issue(bench.command(1, [failed], rows=4))
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_aborted_mid_send(dut):
    """A sender aborted after its READY sends the rest of its packets poisoned."""
    bench = await bench_of(dut, seed=6)
    bench.set("hold_i", 1)
    cmd = bench.command(0, [0], rows=8)
    cmd.aborted.add(0)
    cmd.abort_live = False
    bench.issue(cmd)
    # the first row read waits on the held scratchpad while the abort arrives
    await bench.wait_cycles(60)
    cmd.abort_live = True
    await bench.wait_cycles(2)
    bench.set("hold_i", 0)
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_uncorrectable_row(dut):
    """An uncorrectable source row poisons its packet and the rest, with one ERR_ECC."""
    bench = await bench_of(dut, seed=7)
    cmd = bench.command(0, [1 % bench.tiles], rows=6)
    owner = cmd.owner[0]
    cmd.ecc[owner] = 3
    bench.ecc_row[owner] = cmd.src[0] + 3
    bench.set("ecc_row_i", bench.pack(bench.ecc_row, 16))
    bench.set("ecc_valid_i", 1 << owner)
    bench.issue(cmd)
    await bench.finish()
    bench.set("ecc_valid_i", 0)
    bench.no_link_faults()


async def protocol_case(bench, cmds, culprit):
    """Every command ends LINK_ERROR on every tile, the culprit alone reports the protocol error, the ring
    runs again after a restart."""
    for cmd in cmds:
        cmd.link = set(range(bench.tiles))
        cmd.poison_may = set(range(bench.tiles))
    await bench.ring_down_everywhere()
    await bench.finish(cmds)
    protocol = [int(bool(count)) for count in bench.protocol]
    if protocol != [int(t == culprit) for t in range(bench.tiles)]:
        raise AssertionError(f"protocol errors {bench.protocol}, expected only at tile {culprit}")
    await bench.restart(seq_base=200)
    bench.issue(bench.command(200, [culprit], rows=3))
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_protocol_wrong_tag(dut):
    """A DATA packet whose tag differs from the receiver's command is discarded and takes the ring down."""
    bench = await bench_of(dut, seed=8)
    cmd = bench.command(0, [0], rows=3)
    cmd.tags[1] = cmd.tag ^ 0x5A5A
    cmd.link_must = set(range(1, bench.tiles))
    bench.issue(cmd)
    await protocol_case(bench, [cmd], 1)


@cocotb.test()
async def test_protocol_unexpected_exchange(dut):
    """A packet of an exchange the receiver does not expect is a protocol error that takes the ring down."""
    bench = await bench_of(dut, seed=9)
    cmd = bench.command(0, [0, 2 % bench.tiles], rows=3)
    cmd.expect[1] = [x for x in cmd.expect[1] if x != 0]
    bench.issue(cmd)
    await protocol_case(bench, [cmd], 1)


@cocotb.test()
async def test_protocol_no_context(dut):
    """A DATA packet whose n has no command in flight is a protocol error that takes the ring down."""
    bench = await bench_of(dut, seed=10)
    # the sender's read is held after its READY wait while the receiver moves on to n + 16
    cmd = bench.command(0, [0], rows=1)
    for tile in range(1, bench.tiles):
        cmd.expect[tile] = []
    bench.set("hold_i", 1)
    bench.issue(cmd)
    await bench.wait_until(lambda: all(cmd.done(t) for t in range(1, bench.tiles)), "receivers done")
    later = bench.command(16, [1 % bench.tiles], rows=1)
    later.link_must = set(range(1, bench.tiles))
    bench.issue(later)
    await bench.wait_cycles(80)
    bench.set("hold_i", 0)
    await protocol_case(bench, [cmd, later], 1)


@cocotb.test()
async def test_protocol_flit_count(dut):
    """A header whose flit count is neither 0 nor F is a protocol error at arrival that takes the ring down."""
    bench = await bench_of(dut, seed=13)
    cmd = bench.command(0, [0], rows=2)
    bench.issue(cmd)
    await bench.finish()
    bench.no_link_faults()
    # a command in flight that waits for a sender held on the scratchpad
    bench.set("hold_i", 1)
    held = bench.command(1, [0], rows=2)
    held.link_must = set(range(1, bench.tiles))
    bench.issue(held)
    await bench.wait_cycles(40)
    flits = bench.flits + 1 if bench.flits < 31 else 1
    await bench.poke(1, ref.pack_header(ref.KIND_DATA, src=0, bcast=1, flits=flits, seq=1, tag=held.tag))
    await bench.wait_cycles(5)
    bench.set("hold_i", 0)
    await protocol_case(bench, [held], 1)


@cocotb.test()
async def test_reset_and_restart(dut):
    """One tile reset in mid-traffic takes the ring down; after a common re-enable it runs again."""
    bench = await bench_of(dut, seed=11)
    cmds = []
    for seq in range(6):
        cmd = bench.command(seq, [seq % bench.tiles], rows=8)
        cmd.link = set(range(bench.tiles))
        cmd.poison_may = set(range(bench.tiles))
        cmds.append(cmd)
        bench.issue(cmd)
    await bench.wait_until(lambda: int(dut.writes_o.value) != 0, "traffic")
    await bench.wait_cycles(5)
    victim = 1 % bench.tiles
    bench.in_reset[victim] = True
    bench.set("rst_ni", ((1 << bench.tiles) - 1) & ~(1 << victim))
    for cmd in cmds:
        cmd.ended.add(victim)
    await bench.wait_cycles(4 * bench.tiles)
    if not all(bench.down[t] for t in range(bench.tiles) if t != victim):
        raise AssertionError(f"ring not down: {bench.down}")
    await bench.finish(cmds)
    # restart: disable all, release the reset, enable all with a new base
    bench.enable = [0] * bench.tiles
    bench.set("enable_i", 0)
    await bench.wait_cycles(5)
    bench.set("rst_ni", (1 << bench.tiles) - 1)
    bench.in_reset[victim] = False
    bench.down = [0] * bench.tiles
    bench.cmds = {}
    await bench.wait_cycles(3)
    await bench.enable_all(seq_base=100)
    for seq in range(100, 100 + bench.tiles):
        bench.issue(bench.command(seq, [seq % bench.tiles], rows=4))
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_short_reset_credits(dut):
    """A one-cycle reset in mid-traffic: quiet ports, no credit kept from before, and exactly B credits per
    tile after the common re-enable, with the ring running at full count again."""
    bench = await bench_of(dut, seed=14)
    slots = [len(pulses) for pulses in bench.credits]
    if len(set(slots)) != 1 or slots[0] < 2:
        raise AssertionError(f"credits given at the start {slots}")
    cmds = []
    for seq in range(4):
        cmd = bench.command(seq, [seq % bench.tiles, (seq + 1) % bench.tiles], rows=6)
        cmd.link = set(range(bench.tiles))
        cmd.poison_may = set(range(bench.tiles))
        cmds.append(cmd)
        bench.issue(cmd)
    await bench.wait_until(lambda: int(dut.writes_o.value) != 0, "traffic")
    victim = 1 % bench.tiles
    bench.in_reset[victim] = True
    bench.set("rst_ni", ((1 << bench.tiles) - 1) & ~(1 << victim))
    for cmd in cmds:
        cmd.ended.add(victim)
    await bench.wait_cycles(1)
    bench.set("rst_ni", (1 << bench.tiles) - 1)
    bench.in_reset[victim] = False
    await bench.wait_until(lambda: all(bench.down[t] for t in range(bench.tiles) if t != victim), "ring down")
    await bench.finish(cmds)
    await bench.restart(seq_base=50)
    await bench.wait_cycles(10)
    again = [len(pulses) for pulses in bench.credits]
    if again != slots:
        raise AssertionError(f"credits after the restart {again}, expected {slots}")
    for seq in range(50, 54):
        bench.issue(bench.command(seq, [seq % bench.tiles] * 2, rows=6))
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_enable_cleared_mid_exchange(dut):
    """Clearing ENABLE on one tile ends its exchanges with ERR_LINK and no down pulse; the others go down."""
    bench = await bench_of(dut, seed=15)
    cmds = []
    for seq in range(4):
        cmd = bench.command(seq, [(seq + 1) % bench.tiles], rows=8)
        cmd.link = set(range(bench.tiles))
        cmd.poison_may = set(range(bench.tiles))
        cmds.append(cmd)
        bench.issue(cmd)
    await bench.wait_until(lambda: int(dut.writes_o.value) != 0, "traffic")
    victim = 1 % bench.tiles
    bench.enable[victim] = 0
    bench.set("enable_i", bench.pack(bench.enable, 1))
    await bench.wait_until(lambda: all(bench.down[t] for t in range(bench.tiles) if t != victim), "ring down")
    await bench.finish(cmds)
    if bench.down[victim]:
        raise AssertionError(f"tile {victim} pulsed down after ENABLE was cleared")
    if not any(ref.ERR_LINK in cmd.errors[victim] for cmd in cmds):
        raise AssertionError(f"tile {victim} reported no ERR_LINK")
    await bench.restart(seq_base=70)
    bench.issue(bench.command(70, [victim], rows=4))
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_open_without_link(dut):
    """Opens while the link is disabled complete at once with ERR_LINK and every event."""
    bench = await bench_of(dut, seed=12)
    bench.enable = [0] * bench.tiles
    bench.set("enable_i", 0)
    await bench.wait_cycles(5)
    cmd = bench.command(0, [0, 1 % bench.tiles], rows=4)
    cmd.link = set(range(bench.tiles))
    cmd.link_must = set(range(bench.tiles))
    bench.issue(cmd)
    await bench.finish()
    await bench.enable_all(seq_base=7)
    bench.cmds = {}
    bench.issue(bench.command(7, [2 % bench.tiles], rows=3))
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_stale_ready_counts(dut):
    """READYs of sixteen commands in which a tile sends nothing count for those commands only: its send of
    n = 16 waits for a peer that issues n = 16 late, and no packet reaches a tile before its open."""
    bench = await bench_of(dut, seed=16)
    sender = 1 % bench.tiles
    late = (sender + 1) % bench.tiles
    for seq in range(16):
        bench.issue(bench.command(seq, [(sender + 1) % bench.tiles], rows=1))
    await bench.finish()
    cmd = bench.command(16, [sender], rows=2)
    bench.issue(cmd, delay={late: 300})
    await bench.wait_cycles(250)
    if bench.own_starts(sender, sender, ref.KIND_DATA):
        raise AssertionError(f"tile {sender} sent n = 16 before tile {late} issued it")
    await bench.finish()
    bench.no_link_faults()


# ---------------------------------------------------------------- plan cases

@cocotb.test()
async def test_ce1_poisoned_owner_expects_nothing(dut):
    """CE1, under READY counts: a tile with a poisoned source that owns every exchange expects nothing,
    sends every packet poisoned and completes; peers' READYs of the next command count for it."""
    bench = await bench_of(dut, seed=21)
    cmd = bench.command(0, [0, 0], rows=3)
    cmd.failed.add(0)
    bench.issue(cmd, delay={t: 30 * t for t in range(bench.tiles)})
    await bench.finish()
    bench.issue(bench.command(16, [0], rows=3))
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_ce2_ready_counts_by_ordinal(dut):
    """CE2, under READY counts (no FAILED READY exists): a tile runs two commands ahead of a late peer;
    its READYs of n + 1 and n + 2 count for those ordinals, and no send starts before the late open."""
    bench = await bench_of(dut, seed=22)
    ahead = bench.tiles - 1
    late = 1 % bench.tiles
    first = bench.command(0, [ahead], rows=2)
    first.failed.add(ahead)
    bench.issue(first, delay={late: 300})
    for seq in (1, 2):
        bench.issue(bench.command(seq, [ahead], rows=2), delay={late: 300})
    await bench.wait_cycles(250)
    if bench.own_starts(ahead, ahead, ref.KIND_DATA):
        raise AssertionError(f"tile {ahead} sent before tile {late} issued the command")
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_ce3_poisoned_broadcast_source(dut):
    """CE3: a broadcast source with a poisoned source still sends its READY and its packets, poisoned."""
    bench = await bench_of(dut, seed=23)
    cmd = bench.command(0, [0], rows=5)
    cmd.failed.add(0)
    bench.issue(cmd)
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_ce4_counts_ahead_of_slow_sender(dut):
    """CE4, under READY counts: peers run up to 16 commands ahead while a slow sender still waits for
    ordinal e, so their counts run ahead of it within the window."""
    bench = await bench_of(dut, seed=24)
    slow = 0
    for seq in range(20):
        bench.issue(bench.command(seq, [slow], rows=3), delay={t: 0 if t != slow else 20 * seq for t in range(bench.tiles)})
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_ce5_aborted_receiver(dut):
    """CE5: an aborted receiver keeps its context until every packet it is owed has arrived."""
    bench = await bench_of(dut, seed=25)
    cmd = bench.command(0, [0], rows=8)
    receiver = 1 % bench.tiles
    cmd.aborted.add(receiver)
    cmd.poison_may = set(range(bench.tiles))
    bench.issue(cmd)
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_ce6_stalled_write(dut):
    """CE6: a receiver whose row writes stall never takes more packets than its slots."""
    bench = await bench_of(dut, stall=90, seed=26)
    for seq in range(4):
        bench.issue(bench.command(seq, [0, 0], rows=6))
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_ce7_rows_before_event(dut):
    """CE7: an exchange counts only once its rows landed, checked at each event under stalls."""
    bench = await bench_of(dut, stall=70, seed=27)
    for seq in range(8):
        owner = [bench.rng.randrange(bench.tiles) for _ in range(3)]
        bench.issue(bench.command(seq, owner, rows=3))
    await bench.finish()
    bench.no_link_faults()


@cocotb.test()
async def test_ce8_all_to_all(dut):
    """CE8: every tile sends to every other at once, so two-hop packets fill the buffers."""
    bench = await bench_of(dut, seed=28)
    for seq in range(3):
        owner = list(range(bench.tiles)) * 2
        bench.issue(bench.command(seq, owner, rows=4))
    await bench.finish()
    bench.no_link_faults()


# ------------------------------------------------------------------- rates

def steady_gaps(cycles, skip):
    """Gaps between consecutive starts, the first skip left out."""
    gaps = [b - a for a, b in zip(cycles, cycles[1:])]
    return gaps[skip:]


@cocotb.test()
async def test_throughput(dut):
    """Tile 0 injects a broadcast of 48 packets at one packet every F + 1 cycles, and tile 1 forwards it
    at the same rate; the credit loop measured on the ring fits the input buffer."""
    bench = await bench_of(dut, seed=29)
    slots = len(bench.credits[1])
    period = bench.flits + 1
    cmd = bench.command(0, [0], rows=48)
    bench.issue(cmd)
    start = bench.cycle
    await bench.finish()
    cycles = bench.cycle - start - 20
    injected = bench.own_starts(0, 0)
    gaps = steady_gaps(injected, 4)
    dut._log.info(f"F = {bench.flits}, B = {slots}: tile 0 injected {len(injected)} packets in {cycles} cycles, "
                  f"gaps after the first four {sorted(set(gaps))}")
    if len(injected) != 48:
        raise AssertionError(f"tile 0 injected {len(injected)} packets")
    if any(gap != period for gap in gaps):
        raise AssertionError(f"injection gaps {gaps}, expected {period}")
    # credit loop: the k-th packet into tile 1 frees its k-th slot, which comes back as its (B + k)-th credit
    arrivals = [(cycle, header["kind"]) for cycle, header in bench.starts[0]]
    pulses = bench.credits[1][slots:]
    loops = [pulse - cycle for (cycle, kind), pulse in zip(arrivals, pulses) if kind == ref.KIND_DATA]
    # from the start cycle upstream (one before the header) to the first cycle the credit can be spent
    loop = min(loops) + 2
    needed = -(-loop // period) + 1
    dut._log.info(f"credit loop {loop} cycles, buffer needed {needed}, built {slots}")
    if slots < needed:
        raise AssertionError(f"credit loop {loop} needs {needed} slots, the buffer holds {slots}")
    if bench.tiles > 2:
        forwarded = bench.own_starts(1, 0)
        gaps = steady_gaps(forwarded, 4)
        dut._log.info(f"tile 1 forwarded {len(forwarded)} packets, gaps after the first four {sorted(set(gaps))}")
        if len(forwarded) != 48 or any(gap != period for gap in gaps):
            raise AssertionError(f"forwarding gaps {gaps}, expected {period}")
    bench.no_link_faults()
