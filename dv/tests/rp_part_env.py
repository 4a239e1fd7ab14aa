# =============================================================================
# rp_part_env.py : environment of a ring of tiles, link monitor
# =============================================================================

import logging
import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

import rp_model as rm
import rp_part as rpp
from rp_env import CLOCK_PS, AxiMemory, Env, TestFailure

HEADER_BITS = 80

# packets of the input buffer, by data flits per row
BUFFER_PACKETS = {1: 6, 2: 5, 16: 3}


def tiles_from_env():
    return int(os.environ.get("RP_TILES", "2"))


# -----------------------------------------------------------------------------
# One tile: the one-tile environment on the ports of tile t
# -----------------------------------------------------------------------------

class TileEnv(Env):
    """Env on the ports csr<t>, ct<t>, key<t>, rst<t>_ni and irq<t>_o of rp_tb_tiles."""

    def __init__(self, dut, tile, model, seed=1):
        super().__init__(dut, seed)
        self.tile = tile
        self.model = model
        self.rst = getattr(dut, f"rst{tile}_ni")
        self.irq = getattr(dut, f"irq{tile}_o")
        self.log = logging.getLogger(f"cocotb.tile{tile}")

    async def start(self, reset=False):
        dut = self.dut
        t = self.tile
        for name in ("awaddr", "awprot", "awvalid", "wdata", "wstrb", "wvalid", "bready",
                     "araddr", "arprot", "arvalid", "rready"):
            getattr(dut, f"csr{t}_{name}").value = 0
        self.ct = AxiMemory(dut, f"ct{t}", dut.clk_i, self.rst, self.ct_mem, seed=self.rng.random())
        self.key = AxiMemory(dut, f"key{t}", dut.clk_i, self.rst, self.key_mem, seed=self.rng.random())
        self.ct.write_hooks.append(self._capture_record)
        logging.getLogger(f"cocotb.{dut._name}.csr{t}").setLevel(logging.WARNING)
        self.csr = AxiLiteMaster(AxiLiteBus.from_prefix(dut, f"csr{t}"), dut.clk_i, self.rst,
                                 reset_active_level=False)
        self.rows = None

    def forget(self):
        """Model and collector back to their reset state (the tile was reset)."""
        self.model.reset()
        self.produced = 0
        self.captured = []
        self.checked = 0

    async def reset(self, cycles=8, forget_scratchpad=True):
        self.rst.value = 0
        await ClockCycles(self.dut.clk_i, cycles)
        await Timer(CLOCK_PS // 4, unit="ps")
        self.rst.value = 1
        self.forget()
        await RisingEdge(self.dut.clk_i)

    async def quiesce_irq(self):
        await self.write("IRQ_STATUS", 0xF)

    def check_records(self):
        problems = super().check_records()
        return [f"tile {self.tile}: {text}" for text in problems]

    async def check(self, registers=True):
        problems = self.check_records() + self.check_memory()
        problems += self.ct.violations + self.key.violations
        if registers:
            retired = await self.read("RETIRED")
            if retired != self.model.retired:
                problems.append(f"RETIRED {retired}, expected {self.model.retired}")
            irq = await self.read("IRQ_STATUS")
            if irq != self.model.irq_status:
                problems.append(f"IRQ_STATUS 0x{irq:x}, expected 0x{self.model.irq_status:x}")
            if int(self.irq.value) != int(self.model.irq):
                problems.append(f"irq_o {int(self.irq.value)}, expected {int(self.model.irq)}")
        if problems:
            raise TestFailure("\n".join(f"tile {self.tile}: {text}" for text in problems))


# -----------------------------------------------------------------------------
# Link monitor
# -----------------------------------------------------------------------------

def decode_header(data):
    return {
        "kind": data & 3, "src": (data >> 2) & 0x3F, "dst": (data >> 8) & 0x3F, "bcast": (data >> 14) & 1,
        "poison": (data >> 15) & 1, "reserved_16": (data >> 16) & 1, "flits": (data >> 17) & 0x1F,
        "xchg": (data >> 22) & 0x3F, "reserved": (data >> 28) & 0xF, "seq": (data >> 32) & 0xFFFF,
        "tag": (data >> 48) & 0xFFFF, "index": (data >> 64) & 0xFFFF, "rest": data >> HEADER_BITS,
    }


def header_text(header):
    kind = {rpp.KIND_READY: "READY", rpp.KIND_DATA: "DATA"}.get(header["kind"], f"kind {header['kind']}")
    flags = "".join(name for name, key in ((" bcast", "bcast"), (" poison", "poison")) if header[key])
    return (f"{kind} src {header['src']} dst {header['dst']}{flags} seq {header['seq']} tag 0x{header['tag']:04x} "
            f"xchg {header['xchg']} index {header['index']} flits {header['flits']}")


class LinkMonitor:
    """Every flit that leaves each tile: packet form, credits, forwarding and tags."""

    def __init__(self, dut, count, flits_per_row, models):
        self.dut = dut
        self.count = count
        self.flits_per_row = flits_per_row
        self.slots = BUFFER_PACKETS[flits_per_row]
        self.models = models
        self.violations = []
        self.credits = [0] * count
        self.remaining = [0] * count
        self.current = [None] * count
        self.busy = [0] * count
        self.packets = [{"READY": 0, "DATA": 0, "poisoned": 0} for _ in range(count)]
        self.indices = [{} for _ in range(count)]
        self.log = [[] for _ in range(count)]
        self.seen_up = [False] * count
        self.up_last = [0] * count
        self.up_fall = [None] * count
        self.cycle = 0
        self.headers = []
        self.data = [getattr(dut, f"mon_data{t}_o") for t in range(count)]
        self._task = cocotb.start_soon(self._run())

    def violation(self, tile, text):
        if len(self.violations) < 30:
            self.violations.append(f"link from tile {tile}: {text}")

    def clear_counts(self):
        self.busy = [0] * self.count

    def _tag_of(self, src, seq):
        if src >= len(self.models):
            return None
        found = None
        for index, (number, tag) in self.models[src].sequence.items():
            if number == seq:
                found = tag
        return found

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            up = int(dut.mon_up_o.value)
            valid = int(dut.mon_valid_o.value)
            credit = int(dut.mon_credit_o.value)
            for tile in range(self.count):
                self._sample(tile, up >> tile & 1, valid >> tile & 1, credit >> tile & 1)

    def _sample(self, tile, up, valid, credit):
        if self.up_last[tile] and not up:
            self.up_fall[tile] = self.cycle
        self.up_last[tile] = up
        if not up:
            if valid:
                self.violation(tile, "valid flit without up")
            self.credits[tile] = 0
            self.remaining[tile] = 0
            self.current[tile] = None
            return
        self.seen_up[tile] = True
        if credit:
            self.credits[tile] += 1
            if self.credits[tile] > self.slots:
                self.violation(tile, f"{self.credits[tile]} credits held, the input buffer has {self.slots} slots")
        if self.remaining[tile]:
            if not valid:
                self.violation(tile, f"idle cycle inside a packet ({header_text(self.current[tile])})")
                self.remaining[tile] = 0
                return
            self.busy[tile] += 1
            self.remaining[tile] -= 1
            return
        if not valid:
            return
        self.busy[tile] += 1
        try:
            data = self.data[tile].value.to_unsigned()
        except ValueError:
            self.violation(tile, "header flit with unknown bits")
            return
        self._header(tile, decode_header(data))

    def _header(self, tile, header):
        count = self.count
        text = header_text(header)
        self.headers.append((self.cycle, tile, header))
        self.log[tile].append(text)
        if len(self.log[tile]) > 64:
            del self.log[tile][:32]
        own = header["src"] == tile
        need = 2 if own else 1
        if self.credits[tile] < need:
            self.violation(tile, f"{'own' if own else 'forwarded'} packet started with {self.credits[tile]} "
                                 f"credits: {text}")
        self.credits[tile] = max(self.credits[tile] - 1, 0)
        if header["rest"] or header["reserved"] or header["reserved_16"]:
            self.violation(tile, f"nonzero reserved header bits: {text}")
        if header["src"] >= count:
            self.violation(tile, f"source tile out of range: {text}")
        if header["bcast"] and header["src"] == (tile + 1) % count:
            self.violation(tile, f"broadcast forwarded back to its source: {text}")
        if header["kind"] == rpp.KIND_READY:
            self.packets[tile]["READY"] += 1
            if header["flits"]:
                self.violation(tile, f"READY with data flits: {text}")
        elif header["kind"] == rpp.KIND_DATA:
            self.packets[tile]["DATA"] += 1
            self.packets[tile]["poisoned"] += header["poison"]
            want = 0 if header["poison"] else self.flits_per_row
            if header["flits"] != want:
                self.violation(tile, f"DATA with {header['flits']} data flits, expected {want}: {text}")
            key = (header["src"], header["seq"], header["xchg"])
            expected = self.indices[tile].get(key, 0)
            if header["index"] != expected:
                self.violation(tile, f"packet index {header['index']}, expected {expected}: {text}")
            self.indices[tile][key] = header["index"] + 1
            tag = self._tag_of(header["src"], header["seq"])
            if tag is not None and tag != header["tag"]:
                self.violation(tile, f"tag 0x{header['tag']:04x}, but command {header['seq']} of tile "
                                     f"{header['src']} has tag 0x{tag:04x}: {text}")
        else:
            self.violation(tile, f"header of kind {header['kind']}: {text}")
        self.remaining[tile] = header["flits"]
        self.current[tile] = header


# -----------------------------------------------------------------------------
# Ring of tiles
# -----------------------------------------------------------------------------

class PartEnv:
    """T tiles in a ring with one group model and a one-tile reference beside them."""

    def __init__(self, dut, count=None, seed=1, stretch=16):
        self.dut = dut
        self.count = tiles_from_env() if count is None else count
        self.cfg_sel = int(os.environ.get("RP_CFG_SEL", "2"))
        self.link_delay = int(os.environ.get("RP_LINK_DELAY", "0"))
        self.cfg = rm.CONFIGS[self.cfg_sel]
        self.group = rpp.group_of(self.cfg_sel, self.count)
        self.tiles = [TileEnv(dut, t, model, seed + 17 * t) for t, model in enumerate(self.group.tiles)]
        self.one = rpp.OneTile(self.cfg_sel, stretch)
        self.log = dut._log
        self.image_next = 0x0100_0000
        self.monitor = None

    @property
    def flits_per_row(self):
        return 2 * self.cfg.lanes * self.cfg.word_bytes // 64

    # -------------------------------------------------------------------------
    # Start, reset and ring set-up
    # -------------------------------------------------------------------------

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_PS, unit="ps").start())
        for t in range(4):
            getattr(dut, f"rst{t}_ni").value = 0
        for tile in self.tiles:
            await tile.start()
        await ClockCycles(dut.clk_i, 8)
        await Timer(CLOCK_PS // 4, unit="ps")
        for t in range(4):
            getattr(dut, f"rst{t}_ni").value = 1
        for tile in self.tiles:
            tile.forget()
        self.group.sync()
        await RisingEdge(dut.clk_i)
        self.monitor = LinkMonitor(dut, self.count, self.flits_per_row, self.group.tiles)

    async def setup_rings(self, log_size=8):
        for tile in self.tiles:
            await tile.setup_ring(log_size)

    async def link_start(self, seq_base=0, count=None, enable=True, wait_up=True):
        count = self.count if count is None else count
        for tile in self.tiles:
            await tile.write(rpp.REG["TILE"], tile.tile | (count << 8))
            await tile.write(rpp.REG["SEQ_BASE"], seq_base)
        if enable:
            for tile in self.tiles:
                await tile.write(rpp.REG["LINK_CTRL"], 1)
        if enable and wait_up:
            await self.wait_up()

    async def wait_up(self, max_cycles=2000):
        for _ in range(max_cycles // 8):
            values = [await tile.read(rpp.REG["LINK_STATUS"]) for tile in self.tiles]
            if all(value & rpp.LINK_UP for value in values):
                return
            await ClockCycles(self.dut.clk_i, 8)
        raise TestFailure(f"LINK_STATUS.UP not set on every tile within {max_cycles} cycles: "
                          + ", ".join(f"0x{value:x}" for value in values))

    async def write_all(self, name, value):
        for tile in self.tiles:
            await tile.write(rpp.REG.get(name, name), value)

    # -------------------------------------------------------------------------
    # Tables, images and commands
    # -------------------------------------------------------------------------

    def table_addr(self, number):
        return number * 0x10000

    def put_table(self, number, params, shares, tiles=None):
        data = rpp.partitioned_table(params, shares, tiles)
        for tile in self.tiles:
            tile.poke("key", self.table_addr(number), data)
        self.one.table(number, params)
        self.params = params
        self.shares = shares
        return f"basis {number} tbl=0x{self.table_addr(number):x}"

    def allocate(self, size):
        addr = self.image_next
        self.image_next += (size + 0xFFFF) & ~0xFFFF
        return addr

    def random_image(self, level, polys, p_flag=False, rng=None):
        rng = rng or self.tiles[0].rng
        params = self.params
        primes = params.q[:level] + (params.p if p_flag else [])
        return [[[rng.randrange(q) for _ in range(params.n)] for q in primes] for _ in range(polys)]

    def put_image(self, image, level, p_flag=False):
        """Each tile's limbs of a one-tile image at one address in every tile's memory."""
        size = len(image) * len(image[0]) * self.params.n * self.cfg.word_bytes
        addr = self.allocate(size)
        for tile in self.tiles:
            tile.put_image(addr, rpp.tile_image(self.params, self.shares, tile.tile, image, level, p_flag))
        self.reference_images = getattr(self, "reference_images", {})
        self.reference_images[addr] = self.one.put(image)
        return addr

    def store_addr(self, number):
        """An image area big enough for the largest share of a handle."""
        handle = max((tile.model.handles[number] for tile in self.tiles if tile.model.handles[number]),
                     key=lambda h: h.limbs, default=None)
        limbs = handle.limbs if handle else 16
        polys = handle.polys if handle else 3
        addr = self.allocate(max(polys * limbs, 1) * self.params.n * self.cfg.word_bytes)
        self.reference_images = getattr(self, "reference_images", {})
        self.reference_images[addr] = self.one.next_addr
        self.one.next_addr += 0x100000
        return addr

    def reference(self, lines):
        """The same lines on the one-tile reference, rows stretched, images at its own addresses."""
        for line in lines:
            fields = rpp.rp_asm.assemble(line)
            name = rpp.rp_asm.NAMES.get(fields["opcode"])
            if name == "basis":
                continue
            if name in ("load", "store"):
                fields["addr"] = self.reference_images[fields["addr"]]
            self.one.run(fields)

    async def submit(self, lines, reference=True):
        if isinstance(lines, str):
            lines = [lines]
        for tile in self.tiles:
            await tile.submit(list(lines))
        if reference:
            self.reference(lines)

    async def wait_retired(self, max_cycles=400_000):
        for tile in self.tiles:
            await tile.wait_retired(max_cycles=max_cycles)

    async def run(self, lines, max_cycles=400_000, check=True, reference=True):
        await self.submit(lines, reference)
        await self.wait_retired(max_cycles)
        if check:
            await self.check()

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------

    async def check(self, registers=True):
        problems = []
        for tile in self.tiles:
            try:
                await tile.check(registers)
            except TestFailure as failure:
                problems.append(str(failure))
        if self.monitor is not None:
            problems += self.monitor.violations
        if problems:
            raise TestFailure("\n".join(problems))

    def records(self, seq):
        """The captured record of descriptor seq on every tile (None where not written)."""
        out = []
        for tile in self.tiles:
            found = [record for record in tile.captured if record.get("seq") == seq]
            out.append(found[-1] if found else None)
        return out

    def compare_with_reference(self, number, addr):
        """The stored image of every tile against the one-tile handle restricted to the tile's primes."""
        problems = []
        reference = self.one.model.handles[number]
        if reference is None:
            return [f"h{number}: no one-tile result to compare with"]
        for tile in self.tiles:
            handle = tile.model.handles[number]
            if handle is None:
                problems.append(f"tile {tile.tile}: h{number} not resident in its model")
                continue
            want = self.one.tile_limbs(number, handle.primes)
            got = tile.get_image(addr, handle.polys, handle.limbs, self.params.n)
            for poly, (want_poly, got_poly) in enumerate(zip(want, got)):
                for limb, (w, g) in enumerate(zip(want_poly, got_poly)):
                    if w != g:
                        index = next(i for i, (a, b) in enumerate(zip(w, g)) if a != b)
                        prime = handle.primes[limb]
                        problems.append(f"tile {tile.tile}: h{number} polynomial {poly} limb {limb} (q = {prime}) "
                                        f"coefficient {index}: one-tile {w[index]}, stored {g[index]}")
                        break
        return problems

    async def idle_and_drained(self, max_cycles=20_000):
        """HALT on every tile, then IDLE, DRAINED, no context and no transfer, and the credits back."""
        problems = []
        for tile in self.tiles:
            ctrl = tile.model.ctrl
            await tile.write("CTRL", ctrl | rm.CTRL_HALT)
        for tile in self.tiles:
            for _ in range(max_cycles // 8):
                status = await tile.read("STATUS")
                if status & rm.STATUS_IDLE:
                    break
                await ClockCycles(self.dut.clk_i, 8)
            if not status & rm.STATUS_IDLE:
                problems.append(f"tile {tile.tile}: STATUS 0x{status:x}, not IDLE within {max_cycles} cycles")
            if not status & rm.STATUS_DRAINED and tile.model.retired == tile.model.cmd_prod:
                problems.append(f"tile {tile.tile}: STATUS 0x{status:x}, not DRAINED")
            if status & rm.STATUS_BUSY or (status >> 8) & 0x1F:
                problems.append(f"tile {tile.tile}: STATUS 0x{status:x}, contexts in flight")
            if tile.ct.outstanding or tile.key.outstanding:
                problems.append(f"tile {tile.tile}: transfers outstanding at IDLE")
        await ClockCycles(self.dut.clk_i, 64)
        if self.monitor is not None:
            for t in range(self.count):
                up = int(self.dut.mon_up_o.value) >> t & 1
                if up and self.monitor.credits[t] != self.monitor.slots:
                    problems.append(f"link from tile {t}: {self.monitor.credits[t]} credits held at the end, "
                                    f"expected all {self.monitor.slots} slots of the downstream buffer")
                if self.monitor.remaining[t]:
                    problems.append(f"link from tile {t}: a packet left unfinished")
            problems += self.monitor.violations
        for tile in self.tiles:
            await tile.write("CTRL", tile.model.ctrl & ~rm.CTRL_HALT)
        if problems:
            raise TestFailure("\n".join(problems))

    def patch(self, tile, seq, status):
        """An outcome the model cannot predict, written into the record and the interrupt status."""
        model = self.tiles[tile].model
        for record in model.records:
            if record["seq"] == seq:
                record["status"] = status
        if status != rm.OK:
            model.irq_status |= rm.IRQ_ERROR


class Rows:
    """Bump allocator of rows counted at the largest shares, so every tile places alike."""

    def __init__(self, cfg, start=0):
        self.cfg = cfg
        self.next = start

    def take(self, limbs, log_n):
        size = limbs * self.cfg.rows_per_limb(log_n)
        if self.next + size > self.cfg.rows:
            raise TestFailure(f"{limbs} limbs at N = 2^{log_n} do not fit above row {self.next}")
        base = self.next
        self.next += size
        return base
