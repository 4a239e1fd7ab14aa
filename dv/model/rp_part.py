# =============================================================================
# rp_part.py : partitioned parameter sets, tile models and one-tile reference
# =============================================================================

import struct
from dataclasses import dataclass, replace

import numpy as np

import rp_asm
import rp_model as rm
import rp_tables as rt

# -----------------------------------------------------------------------------
# Codes, registers and table words
# -----------------------------------------------------------------------------

LINK_ERROR = 6
STATUS_NAMES = rm.STATUS_NAMES + ["LINK_ERROR"]

IRQ_LINK = 8
CTRL_HALT_AT = 8
LINK_UP, LINK_DOWN, LINK_PROTOCOL = 1, 2, 4

REG = dict(rm.REG, TILE=0x100, LINK_CTRL=0x104, LINK_STATUS=0x108, SEQ_BASE=0x10C, SEQ_NEXT=0x110,
           HALT_AT=0x114, PERF_LINK_BUSY=0x118)

TBL_PART = 2
TBL_Q_FIRST = 8
TBL_P_FIRST = 16

# flit header
KIND_READY, KIND_DATA = 1, 2

# commands that a partitioned set refuses with SHAPE (the int forms of modup and tqscale too)
REFUSED = {rp_asm.OPCODES[name] for name in ("modup", "moddown", "tqscale", "ksw", "auto", "hoist", "hrot")}
OP_RESCALE = rp_asm.OPCODES["rescale"]
OP_LOAD = rp_asm.OPCODES["load"]


def status_name(code):
    return STATUS_NAMES[code] if code is not None and code < len(STATUS_NAMES) else str(code)


def record_text(record):
    detail = ""
    if record["detail"]:
        detail = "/" + (rm.DETAIL_NAMES[record["detail"]] if record["detail"] < len(rm.DETAIL_NAMES)
                        else f"0x{record['detail']:02x}")
    return f"#{record['seq']} {status_name(record['status'])}{detail} dst=h{record['dst']}"


def descriptor_tag(data):
    """XOR of the 32 16-bit halves of a descriptor."""
    tag = 0
    for half in struct.unpack("<32H", bytes(data[:64])):
        tag ^= half
    return tag


# -----------------------------------------------------------------------------
# Shares of a partitioned set
# -----------------------------------------------------------------------------

@dataclass(frozen=True)
class Shares:
    """First Q and P prime of each tile; tile t runs to the first prime of tile t + 1."""
    q_count: int
    p_count: int
    q_first: tuple
    p_first: tuple
    largest_q: int = -1
    largest_p: int = -1

    @classmethod
    def of(cls, q_sizes, p_sizes=None):
        """Shares from the own prime counts of each tile."""
        p_sizes = p_sizes or [0] * len(q_sizes)
        q_first = tuple(sum(q_sizes[:t]) for t in range(len(q_sizes)))
        p_first = tuple(sum(p_sizes[:t]) for t in range(len(p_sizes)))
        return cls(sum(q_sizes), sum(p_sizes), q_first, p_first)

    @property
    def tiles(self):
        return len(self.q_first)

    def q_range(self, tile):
        end = self.q_first[tile + 1] if tile + 1 < self.tiles else self.q_count
        return range(self.q_first[tile], max(end, self.q_first[tile]))

    def p_range(self, tile):
        end = self.p_first[tile + 1] if tile + 1 < self.tiles else self.p_count
        return range(self.p_first[tile], max(end, self.p_first[tile]))

    @property
    def stated_q(self):
        return self.largest_q if self.largest_q >= 0 else max(len(self.q_range(t)) for t in range(self.tiles))

    @property
    def stated_p(self):
        return self.largest_p if self.largest_p >= 0 else max(len(self.p_range(t)) for t in range(self.tiles))

    def owner(self, prime):
        """Tile that holds Q prime index `prime`."""
        for tile in range(self.tiles):
            if prime in self.q_range(tile):
                return tile
        raise ValueError(f"no tile holds q_{prime}")

    def q_own(self, tile, level):
        return [i for i in self.q_range(tile) if i < level]

    def text(self):
        q = " ".join(f"{len(self.q_range(t))}" for t in range(self.tiles))
        p = " ".join(f"{len(self.p_range(t))}" for t in range(self.tiles))
        return f"T = {self.tiles}, Q shares {q}, P shares {p}"


def partition_words(shares, tiles=None):
    """Words 2 and 8 to 23 of the table; tiles overrides T for the checks of basis."""
    words = {TBL_PART: ((shares.tiles if tiles is None else tiles) | (shares.stated_q << 8)
                        | (shares.stated_p << 16))}
    for first, table in ((TBL_Q_FIRST, shares.q_first), (TBL_P_FIRST, shares.p_first)):
        data = bytearray(64)
        for tile, value in enumerate(table):
            data[tile] = value
        for index in range(8):
            words[first + index] = struct.unpack_from("<Q", data, 8 * index)[0]
    return words


def partitioned_table(params, shares, tiles=None):
    """The 64 KiB table of a partitioned set: one table for every tile."""
    words = params.words()
    for index, value in partition_words(shares, tiles).items():
        words[index] = value
    return b"".join(struct.pack("<Q", word & rt.MASK64) for word in words)


def own_primes(params, shares, tile, level, p_flag=False):
    """Prime indices of tile t's limbs of a handle, in limb order."""
    indices = shares.q_own(tile, level)
    if p_flag:
        indices += [params.q.__len__() + j for j in shares.p_range(tile)]
    return indices


def tile_image(params, shares, tile, image, level, p_flag=False):
    """A one-tile image (polys x limbs) restricted to the limbs of tile t."""
    full = list(range(level)) + ([len(params.q) + j for j in range(len(params.p))] if p_flag else [])
    keep = [full.index(index) for index in own_primes(params, shares, tile, level, p_flag)]
    return [[poly[limb] for limb in keep] for poly in image]


def check_limbs(shares, level, p_flag=False):
    """Limbs of a handle as the checks count them: the largest shares."""
    return min(level, shares.stated_q) + (shares.stated_p if p_flag else 0)


# -----------------------------------------------------------------------------
# Partition state of a resident set on one tile
# -----------------------------------------------------------------------------

@dataclass
class PartInfo:
    tiles: int
    largest_q: int
    largest_p: int
    q_own: range
    p_own: range


def read_partition(words, q_count, p_count, tile_index, tile_count):
    """PartInfo of a set, None for a set that is not partitioned; INV_SET when its checks fail."""
    tiles = words[TBL_PART] & 0x7F
    if tiles < 2:
        return None
    largest_q = (words[TBL_PART] >> 8) & 0xFF
    largest_p = (words[TBL_PART] >> 16) & 0xFF
    q_bytes = b"".join(struct.pack("<Q", words[TBL_Q_FIRST + i]) for i in range(8))
    p_bytes = b"".join(struct.pack("<Q", words[TBL_P_FIRST + i]) for i in range(8))
    if tiles != tile_count or tile_index >= tiles:
        raise rm.CheckFailed(rm.INV_SET)
    q_first = q_bytes[tile_index]
    p_first = p_bytes[tile_index]
    last = tile_index + 1 == tiles
    q_end = q_count if last else q_bytes[tile_index + 1]
    p_end = p_count if last else p_bytes[tile_index + 1]
    if tile_index == 0 and (q_first != 0 or p_first != 0):
        raise rm.CheckFailed(rm.INV_SET)
    if q_end < q_first or p_end < p_first or q_end > q_count or p_end > p_count:
        raise rm.CheckFailed(rm.INV_SET)
    if largest_q > q_count or largest_p > p_count:
        raise rm.CheckFailed(rm.INV_SET)
    if q_end - q_first > largest_q or p_end - p_first > largest_p:
        raise rm.CheckFailed(rm.INV_SET)
    return PartInfo(tiles, largest_q, largest_p, range(q_first, q_end), range(p_first, p_end))


# -----------------------------------------------------------------------------
# One tile: the engine model with the tile registers and partitioned sets
# -----------------------------------------------------------------------------

class TileModel(rm.Model):
    """One tile of a ring. Commands on a partitioned set act on the tile's own limbs; a rescale takes
    the limbs of other tiles from its group, which runs the tiles command by command."""

    def __init__(self, cfg_sel):
        self.group = None
        super().__init__(cfg_sel)

    def reset(self, forget_scratchpad=True):
        super().reset(forget_scratchpad)
        self.tile_index = 0
        self.tile_count = 0
        self.link_enable = False
        self.link_down = False
        self.link_protocol = False
        self.seq_base = 0
        self.enable_index = 0
        self.halt_at = 0
        self.sequence = {}
        self.parts = [None] * self.cfg.sets
        self.exchange = None

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------

    @property
    def halted(self):
        if self.ctrl & rm.CTRL_HALT:
            return True
        return bool(self.ctrl & CTRL_HALT_AT) and self.retired == self.halt_at

    def write_reg(self, offset, value):
        value &= 0xFFFFFFFF
        if offset == REG["CTRL"]:
            self.ctrl = value & (rm.CTRL_ENABLE | rm.CTRL_HALT | CTRL_HALT_AT)
            if value & rm.CTRL_RESUME and self.fetch_error:
                self.fetch_error = False
            self.advance()
            return
        if offset == REG["IRQ_ENABLE"]:
            self.irq_enable = value & 0xF
            self.advance()
            return
        if offset == REG["TILE"]:
            if not self.link_enable:
                self.tile_index = value & 0x3F
                self.tile_count = (value >> 8) & 0x7F
            return
        if offset == REG["LINK_CTRL"]:
            enable = bool(value & 1)
            if enable and not self.link_enable:
                self.enable_index = self.retired
                self.link_down = False
            self.link_enable = enable
            return
        if offset == REG["LINK_STATUS"]:
            if value & LINK_DOWN:
                self.link_down = False
            if value & LINK_PROTOCOL:
                self.link_protocol = False
            return
        if offset == REG["SEQ_BASE"]:
            self.seq_base = value & 0xFFFF
            return
        if offset == REG["HALT_AT"]:
            self.halt_at = value
            self.advance()
            return
        super().write_reg(offset, value)

    def read_reg(self, offset):
        if offset == REG["VERSION"]:
            return 0x00010300
        if offset == REG["CTRL"]:
            return self.ctrl
        if offset == REG["IRQ_ENABLE"]:
            return self.irq_enable
        if offset == REG["TILE"]:
            return self.tile_index | (self.tile_count << 8)
        if offset == REG["LINK_CTRL"]:
            return int(self.link_enable)
        if offset == REG["LINK_STATUS"]:
            return (LINK_UP if self.link_up else 0) | (LINK_DOWN if self.link_down else 0) | (
                LINK_PROTOCOL if self.link_protocol else 0)
        if offset == REG["SEQ_BASE"]:
            return self.seq_base
        if offset == REG["SEQ_NEXT"]:
            return self.seq_next if self.link_enable else None
        if offset == REG["HALT_AT"]:
            return self.halt_at
        return super().read_reg(offset)

    @property
    def seq_next(self):
        return (self.seq_base + self.retired - self.enable_index) & 0xFFFF

    @property
    def linked(self):
        """TILE.COUNT of 2 or more: the tile takes part in a ring."""
        return self.tile_count >= 2

    @property
    def link_up(self):
        if not (self.linked and self.link_enable) or self.link_down:
            return False
        return self.group is None or self.group.ring_up()

    def go_down(self):
        """The link of this tile went down (upstream up fell while enabled)."""
        if self.link_enable and self.linked and not self.link_down:
            self.link_down = True
            self.irq_status |= IRQ_LINK

    # -------------------------------------------------------------------------
    # Ring: the group runs the tiles in step
    # -------------------------------------------------------------------------

    def can_fetch(self):
        return self.enabled and not self.halted and not self.fetch_error and self.retired != self.cmd_prod

    def advance(self):
        if self.group is not None and self.group.lockstep:
            self.group.advance()
            return
        while self.can_fetch():
            if not self.step():
                return
        self.settle()

    def step(self):
        """Descriptor self.retired: fetch, run and retire; False on a fetch error."""
        index = self.retired
        addr = self.descriptor_addr(index)
        if self.ct.read_error(addr, 64):
            self.fetch_error = True
            self.fetch_err_index = index
            self.irq_status |= rm.IRQ_ERROR
            self.drained = False
            return False
        descriptor = self.ct.read(addr, 64)
        if self.link_enable:
            self.sequence[index] = ((self.seq_base + index - self.enable_index) & 0xFFFF,
                                    descriptor_tag(descriptor))
        status, detail = self.execute(descriptor)
        fields = rp_asm.decode(descriptor)
        record = {"seq": index, "opcode": fields["opcode"], "status": status, "detail": detail,
                  "dst": fields["dst"] & 0x3F, "text": rp_asm.disassemble(descriptor)}
        self.records.append(record)
        self.history.append(record)
        record_addr = self.record_addr(index)
        if self.ct.write_error(record_addr, 16):
            self.irq_status |= rm.IRQ_ERROR
        else:
            word0 = (index | (fields["opcode"] << 32) | (status << 40) | (detail << 48)
                     | ((fields["dst"] & 0x3F) << 56))
            self.ct.write(record_addr, struct.pack("<Q", word0))
            self.ct.mark_unknown(record_addr + 8, 8)
        self.retired = (self.retired + 1) & 0xFFFFFFFF
        if status != rm.OK:
            self.irq_status |= rm.IRQ_ERROR
        if self.irq_thresh:
            self.thresh_count += 1
            if self.thresh_count >= self.irq_thresh:
                self.thresh_count = 0
                self.irq_status |= rm.IRQ_THRESHOLD
        self.drained = False
        return True

    def settle(self):
        drained = self.enabled and not self.fetch_error and self.retired == self.cmd_prod
        if drained and not self.drained:
            self.irq_status |= rm.IRQ_DRAINED
        self.drained = drained

    def status_word(self):
        drained = self.enabled and self.retired == self.cmd_prod
        return (rm.STATUS_FETCH_ERROR if self.fetch_error else 0) | (rm.STATUS_DRAINED if drained else 0)

    # -------------------------------------------------------------------------
    # Partitioned sets
    # -------------------------------------------------------------------------

    def part_of(self, handle):
        return None if handle is None else self.parts[handle.set]

    def check_limbs(self, handle):
        """Limbs of a handle of a partitioned set as the checks count them: the largest shares."""
        part = self.parts[handle.set]
        return min(handle.level, part.largest_q) + (part.largest_p if handle.ext == rm.EXT_P else 0)

    def _op_basis(self, f):
        number = f["set"]
        self.parts[number] = None
        status = super()._op_basis(f)
        if status != rm.OK:
            return status
        state = self.sets[number]
        try:
            self.parts[number] = read_partition(state.table, state.q_count, state.p_count, self.tile_index,
                                                self.tile_count)
        except rm.CheckFailed:
            self.sets[number] = None
            raise
        return rm.OK

    def _handle_primes(self, state, level, ext):
        number = next((s for s, other in enumerate(self.sets) if other is state), None)
        part = None if number is None else self.parts[number]
        if part is None:
            return super()._handle_primes(state, level, ext)
        primes = [state.primes[i] for i in part.q_own if i < level]
        if int(ext) == rm.EXT_P:
            primes += [state.primes[state.q_count + j] for j in part.p_own]
        return primes

    def _run(self, f):
        opcode = f["opcode"]
        if rp_asm.NAMES.get(opcode) is None or (f["int_form"] and opcode not in rm.INT_OPCODES):
            return super()._run(f)
        if opcode in REFUSED or (f["int_form"] and opcode in rm.INT_OPCODES):
            handle = self.handles[f["src_a"] & 0x3F]
            if handle is not None and self.part_of(handle) is not None:
                raise rm.CheckFailed(rm.INV_SHAPE)
        if opcode == OP_LOAD and self.parts[f["set"]] is not None and self.sets[f["set"]] is not None:
            return self._load_part(f)
        if opcode == OP_RESCALE:
            handle = self.handles[f["src_a"] & 0x3F]
            if handle is not None and not handle.raised and self.part_of(handle) is not None:
                return self._rescale_part(f)
        if opcode in (0x04, 0x05):
            return self._transform_part(f, opcode == 0x04)
        if opcode in (0x06, 0x07, 0x08, 0x09):
            return self._elementwise_part(f, rp_asm.NAMES[opcode])
        return super()._run(f)

    # load on a partitioned set: ext A refused, region at the largest shares
    def _load_part(self, f):
        number = f["set"]
        state = self.sets[number]
        part = self.parts[number]
        level, polys = f["level"], f["polys"]
        if not 1 <= level <= state.q_count or polys == 0:
            raise rm.CheckFailed(rm.INV_LEVEL)
        ext = f["p_present"] | (f["ext_high"] << 1)
        if ext > rm.EXT_P:
            raise rm.CheckFailed(rm.INV_SHAPE)
        if f["addr"] % 64:
            raise rm.CheckFailed(rm.INV_ALIGN)
        limbs = min(level, part.largest_q) + (part.largest_p if ext == rm.EXT_P else 0)
        self._fits(f["dst_row"], polys * limbs, state.log_n)
        primes = self._handle_primes(state, level, ext)
        handle = rm.Handle(number, level, ext, bool(f["eval"]), polys, f["dst_row"], state.log_n, primes)
        self.handles[f["dst"] & 0x3F] = handle
        n = state.n
        width = self.cfg.word_bytes
        size = polys * len(primes) * n * width
        failed = size > 0 and self.ct.read_error(f["addr"], size)
        dtype = "<u8" if width == 8 else "<u4"
        for poly in range(polys):
            for limb in range(len(primes)):
                addr = f["addr"] + (poly * len(primes) + limb) * n * width
                values = np.frombuffer(self.ct.read(addr, n * width), dtype=dtype).astype(np.uint64)
                known = np.frombuffer(self.ct.known_mask(addr, n * width), dtype=np.uint8)
                known = known.reshape(n, width).all(axis=1) & (not failed)
                self.spad.write_limb(self._limb_row(handle, poly, limb), state.log_n, values, known)
        if failed:
            handle.poison = [True] * 3
            return rm.MEM_ERROR
        handle.poison = [False] * 3
        return rm.OK

    # ntt, intt: the one-tile checks with regions at the largest shares
    def _transform_part(self, f, forward):
        source = self._source(f["src_a"])
        if self.part_of(source) is None:
            return self._transform(f, forward)
        if source.eval == forward:
            raise rm.CheckFailed(rm.INV_DOMAIN)
        limbs = self.check_limbs(source)
        rows = source.polys * limbs * self.cfg.rows_per_limb(source.log_n)
        dst_number = f["dst"] & 0x3F
        if dst_number == (f["src_a"] & 0x3F):
            base = source.base
        elif f["create"]:
            self._fits(f["dst_row"], source.polys * limbs, source.log_n)
            base = f["dst_row"]
        else:
            target = self._target(dst_number)
            if target.shape() != source.shape() or target.polys != source.polys:
                raise rm.CheckFailed(rm.INV_SHAPE)
            base = target.base
        if base != source.base and rm._overlap((base, base + rows), (source.base, source.base + rows)):
            raise rm.CheckFailed(rm.INV_OVERLAP)
        # the checks passed; the one-tile body creates the destination from its own limbs
        saved = self._fits
        self._fits = lambda *args: None
        try:
            return self._transform(dict(f, create=1 if f["create"] else 0), forward)
        finally:
            self._fits = saved

    # add, sub, mul, mac: the overlap check on rows of the largest shares
    def _elementwise_part(self, f, kind):
        a = self._source(f["src_a"])
        b = self._source(f["src_b"])
        if self.part_of(a) is None:
            return self._elementwise(f, kind)
        if a.shape() != b.shape():
            raise rm.CheckFailed(rm.INV_SHAPE)
        if a.eval != b.eval:
            raise rm.CheckFailed(rm.INV_DOMAIN)
        if kind in ("mul", "mac") and not a.eval:
            raise rm.CheckFailed(rm.INV_DOMAIN)
        sel_a, sel_b, sel_d = f["sel_a"], f["sel_b"], f["sel_d"]
        if sel_a == 0 and sel_b == 0:
            if a.polys != b.polys:
                raise rm.CheckFailed(rm.INV_SHAPE)
            count = a.polys
        elif sel_a == 0:
            count = a.polys
        elif sel_b == 0:
            count = b.polys
        else:
            count = 1
        if (sel_a and sel_a - 1 >= a.polys) or (sel_b and sel_b - 1 >= b.polys):
            raise rm.CheckFailed(rm.INV_SHAPE)
        limbs = self.check_limbs(a)
        dst_number = f["dst"] & 0x3F
        if f["create"]:
            if kind == "mac" or sel_d:
                raise rm.CheckFailed(rm.INV_SHAPE)
            self._fits(f["dst_row"], count * limbs, a.log_n)
            base = f["dst_row"]
        else:
            target = self._target(dst_number)
            if target.shape() != a.shape():
                raise rm.CheckFailed(rm.INV_SHAPE)
            if target.eval != a.eval:
                raise rm.CheckFailed(rm.INV_DOMAIN)
            if sel_d == 0 and target.polys != count:
                raise rm.CheckFailed(rm.INV_SHAPE)
            if sel_d and (count != 1 or sel_d - 1 >= target.polys):
                raise rm.CheckFailed(rm.INV_SHAPE)
            base = target.base
        jobs = [(index if sel_d == 0 else sel_d - 1, index if sel_a == 0 else sel_a - 1,
                 index if sel_b == 0 else sel_b - 1) for index in range(count)]
        span = limbs * self.cfg.rows_per_limb(a.log_n)
        written = rm._rows_of(base, span, [job[0] for job in jobs])
        for operand, position in ((a, 1), (b, 2)):
            read = rm._rows_of(operand.base, span, [job[position] for job in jobs])
            if written != read and rm._overlaps_any(written, read):
                raise rm.CheckFailed(rm.INV_OVERLAP)
        saved = self._fits
        self._fits = lambda *args: None
        saved_rows = rm._rows_of
        try:
            rm._rows_of = lambda base, span, polys: [(base, base)]
            return self._elementwise(f, kind)
        finally:
            self._fits = saved
            rm._rows_of = saved_rows

    # rescale: checks at the largest share, then the exchange of the dropped limbs
    def rescale_scratch(self, part, level, drop, polys, eval_domain):
        """Scratch limbs with the receive region: c s' + d c, s' one limb above the one-tile span at l'."""
        short = min(level, part.largest_q)
        span = rm.SCRATCH_LIMBS["rescale"][int(eval_domain)](short, 0, 0, drop) + 1
        return polys * span, polys * (span + drop)

    def _rescale_part(self, f):
        source = self._source(f["src_a"])
        if not self.cfg.has_rescale:
            raise rm.CheckFailed(rm.INV_BUILD)
        state = self.sets[source.set]
        if state is None:
            raise rm.UndefinedCase(f"rescale of a handle on set {source.set}, which is not resident")
        part = self.parts[source.set]
        level = source.level
        drop = max(f["drop"], 1)
        if source.ext != rm.EXT_NONE:
            raise rm.CheckFailed(rm.INV_SHAPE)
        if level < drop + 1:
            raise rm.CheckFailed(rm.INV_LEVEL)
        polys = source.polys
        rows_limb = self.cfg.rows_per_limb(source.log_n)
        out_level = level - drop
        dst_limbs = polys * min(out_level, part.largest_q)
        src_limbs = polys * min(level, part.largest_q)
        _, scratch_limbs = self.rescale_scratch(part, level, drop, polys, source.eval)
        dst_row = f["dst_row"]
        self._fits(dst_row, dst_limbs, source.log_n)
        self._fits(f["scratch_row"], scratch_limbs, source.log_n)
        src_rows = (source.base, source.base + src_limbs * rows_limb)
        dst_rows = (dst_row, dst_row + dst_limbs * rows_limb)
        if rm._overlap(dst_rows, src_rows):
            raise rm.CheckFailed(rm.INV_OVERLAP)
        dst_number, scratch = f["dst"] & 0x3F, f["scratch"] & 0x3F
        scratch_rows = (f["scratch_row"], f["scratch_row"] + scratch_limbs * rows_limb)
        if (rm._overlap(scratch_rows, src_rows) or rm._overlap(scratch_rows, dst_rows)
                or scratch in (f["src_a"] & 0x3F, dst_number)):
            raise rm.CheckFailed(rm.INV_OVERLAP)

        out_primes = self._handle_primes(state, out_level, rm.EXT_NONE)
        result = rm.Handle(source.set, out_level, rm.EXT_NONE, source.eval, polys, dst_row, source.log_n,
                           out_primes, [False] * 3)
        self.handles[dst_number] = result
        self.handles[scratch] = None
        exchange = self.exchange
        if not self.link_up or exchange is None:
            result.poison = [True] * 3
            self.spad.forget_rows(dst_row, dst_limbs * rows_limb)
            self.spad.forget_rows(f["scratch_row"], scratch_limbs * rows_limb)
            return LINK_ERROR
        status = exchange.status(self.group.tiles.index(self))
        self.spad.forget_rows(f["scratch_row"], scratch_limbs * rows_limb)
        if status != rm.OK:
            result.poison = [True] * 3
            return status
        entry = {"kind": "rescale", "dst": dst_number, "eval": source.eval, "primes": out_primes,
                 "drop": drop, "tile": self.tile_index}
        for poly in range(polys):
            for limb, prime in enumerate(out_primes):
                values, known = exchange.limb(poly, prime, state.n)
                self.spad.write_limb(self._limb_row(result, poly, limb), source.log_n, values, known)
        self.scale_log.append(entry)
        return rm.OK


# -----------------------------------------------------------------------------
# The limbs of one rescale, gathered from every tile
# -----------------------------------------------------------------------------

class Exchange:
    """The limbs of one rescale on every tile. Each output residue follows the single-prime steps of the
    specification from the tile's own residue and the dropped residues that the owners send, so a tile's
    result is known wherever its own limb and the sent limbs are."""

    def __init__(self, tiles, fields):
        self.outputs = {}
        self.poisoned = set()
        self.senders = set()
        number = fields["src_a"] & 0x3F
        sources = [(tile, tile.handles[number]) for tile in tiles]
        first = next((handle for _, handle in sources if handle is not None), None)
        if first is None:
            return
        state = sources[0][0].sets[first.set]
        if state is None:
            return
        drop = max(fields["drop"], 1)
        level = first.level
        q_primes = state.primes[:level]
        dropped = q_primes[level - drop:]
        n = state.n
        for index, (tile, handle) in enumerate(sources):
            if handle is None or any(handle.poison[:handle.polys]):
                self.poisoned.add(index)
            if handle is not None and any(prime in dropped for prime in handle.primes):
                self.senders.add(index)
        for poly in range(first.polys):
            limbs = {}
            for tile, handle in sources:
                if handle is None:
                    continue
                for limb, prime in enumerate(handle.primes):
                    values, known = tile.spad.read_limb(tile._limb_row(handle, poly, limb), handle.log_n)
                    if first.eval:
                        if known.all():
                            values = rm.ntt_inverse(values, prime, state.psi[state.primes.index(prime)])
                        else:
                            known = np.zeros(n, dtype=bool)
                    limbs[prime] = (list(values), known)
            if any(prime not in limbs for prime in q_primes):
                continue
            columns = {prime: np.array(limbs[prime][0], dtype=object) for prime in q_primes}
            known = {prime: limbs[prime][1].copy() for prime in q_primes}
            sent = np.ones(n, dtype=bool)
            for prime in dropped:
                sent &= known[prime]
            for step in range(drop):
                m = level - 1 - step
                last = q_primes[m]
                y = columns[last]
                v = np.array([1 if 2 * value > last else 0 for value in y], dtype=object)
                for prime in q_primes[:m]:
                    columns[prime] = (columns[prime] - y + v * last) * pow(last, -1, prime) % prime
            for prime in q_primes[:level - drop]:
                out = [int(value) for value in columns[prime]]
                if first.eval:
                    out = rm.ntt_forward(out, prime, state.psi[state.primes.index(prime)])
                mask = known[prime] & sent
                if first.eval and not mask.all():
                    mask = np.zeros(n, dtype=bool)
                self.outputs[(poly, prime)] = (out, mask)

    def status(self, index):
        """POISONED on a tile whose own source is poisoned or that receives a poisoned packet."""
        if index in self.poisoned or self.poisoned & (self.senders - {index}):
            return rm.POISONED
        return rm.OK

    def limb(self, poly, prime, n):
        return self.outputs.get((poly, prime), ([0] * n, np.zeros(n, dtype=bool)))


# -----------------------------------------------------------------------------
# Group: the tiles of one ring, run command by command
# -----------------------------------------------------------------------------

class Group:
    """Tiles that get the same command sequence. Descriptor i runs on every tile before descriptor
    i + 1 runs on any, and only once every tile has it, so a rescale sees the sources of all tiles
    as they stood before it. lockstep False lets each tile run alone (a test then patches)."""

    def __init__(self, tiles):
        self.tiles = list(tiles)
        self.lockstep = True
        self.offsets = [0] * len(self.tiles)
        for tile in self.tiles:
            tile.group = self

    def sync(self):
        """The next descriptor of every tile is the same command (after a reset of one tile)."""
        self.offsets = [tile.retired for tile in self.tiles]

    def ring_up(self):
        count = len(self.tiles)
        return all(tile.link_enable and not tile.link_down and tile.tile_count == count
                   for tile in self.tiles)

    def down(self):
        for tile in self.tiles:
            tile.go_down()

    def advance(self):
        while True:
            position = min(tile.retired - offset for tile, offset in zip(self.tiles, self.offsets))
            ready = [tile for tile, offset in zip(self.tiles, self.offsets) if tile.retired - offset == position]
            if not all(tile.can_fetch() for tile in ready):
                break
            first = ready[0]
            descriptor = first.ct.read(first.descriptor_addr(first.retired), 64)
            fields = rp_asm.decode(descriptor)
            exchange = None
            if fields["opcode"] == OP_RESCALE:
                exchange = Exchange(self.tiles, fields)
            stopped = False
            for tile in ready:
                tile.exchange = exchange
                if not tile.step():
                    stopped = True
                tile.exchange = None
            if stopped:
                break
        for tile in self.tiles:
            tile.settle()


def group_of(cfg_sel, count):
    return Group([TileModel(cfg_sel) for _ in range(count)])


# -----------------------------------------------------------------------------
# One-tile reference: the unpartitioned set on a scratchpad wide enough for every handle
# -----------------------------------------------------------------------------

class OneTile:
    """rm.Model on the whole set, rows scaled by `stretch` so that handles placed for the tiles
    (at most `stretch` times fewer limbs) never overlap here when they do not overlap there."""

    def __init__(self, cfg_sel, stretch, rns_check=True):
        base = rm.CONFIGS[cfg_sel]
        self.stretch = stretch
        self.model = rm.Model(cfg_sel, rns_check=rns_check)
        self.model.cfg = replace(base, rows=base.rows * stretch, limbs_max=64)
        self.model.spad = rm.Scratchpad(self.model.cfg)
        self.index = 0
        self.model.write_reg(rm.REG["CMD_BASE_LO"], 0x1000)
        self.model.write_reg(rm.REG["CMD_SIZE"], 16)
        self.model.write_reg(rm.REG["CPL_BASE_LO"], 0x400000)
        self.model.write_reg(rm.REG["CTRL"], rm.CTRL_ENABLE)
        self.next_addr = 0x1000_0000

    def table(self, number, params):
        addr = 0x80_0000 + number * 0x10000
        self.model.key.write(addr, params.to_bytes())
        return self.run(f"basis {number} tbl=0x{addr:x}")

    def put(self, image):
        width = self.model.cfg.word_bytes
        addr = self.next_addr
        code = "Q" if width == 8 else "I"
        for poly in image:
            for limb in poly:
                self.model.ct.write(addr, struct.pack(f"<{len(limb)}{code}", *limb))
                addr += len(limb) * width
        start = self.next_addr
        self.next_addr = (addr + 0xFFFF) & ~0xFFFF
        return start

    def run(self, line):
        """One command line with rows scaled; the memory addresses of load and store are the reference's."""
        fields = rp_asm.assemble(line) if isinstance(line, str) else dict(line)
        for key in ("dst_row", "scratch_row"):
            if key in fields:
                fields[key] = fields[key] * self.stretch
        self.model.ct.write(self.model.descriptor_addr(self.index), rp_asm.encode(fields))
        self.index += 1
        self.model.write_reg(rm.REG["CMD_PROD"], self.index)
        record = self.model.records[-1]
        return record["status"], record["detail"]

    def handle_limbs(self, number):
        """Per polynomial, per prime: (values, known) of a handle."""
        handle = self.model.handles[number]
        out = []
        for poly in range(handle.polys):
            limbs = {}
            for limb, prime in enumerate(handle.primes):
                limbs[prime] = self.model.spad.read_limb(self.model._limb_row(handle, poly, limb), handle.log_n)
            out.append(limbs)
        return out

    def tile_limbs(self, number, primes):
        """The limbs of handle `number` restricted to the given primes, polys x limbs of values."""
        limbs = self.handle_limbs(number)
        return [[list(poly[prime][0]) for prime in primes] for poly in limbs]
