# =============================================================================
# cmd_model.py : command semantics, expected micro-operations and hazards
# =============================================================================
"""Sequential reference of the command set.

Commands run one at a time in ring order. The result of each is its status,
detail byte and the micro-operations that the engine must emit, together with
the rows, handles, memory and sets it touches, for the ordering checks.
"""

import random
import struct
from dataclasses import dataclass, field

# -----------------------------------------------------------------------------
# Codes
# -----------------------------------------------------------------------------

OP_BASIS, OP_LOAD, OP_STORE, OP_NTT, OP_INTT = 0x01, 0x02, 0x03, 0x04, 0x05
OP_ADD, OP_SUB, OP_MUL, OP_MAC = 0x06, 0x07, 0x08, 0x09
OP_KSW, OP_AUTO, OP_RESCALE, OP_TQSCALE, OP_MODUP, OP_MODDOWN = 0x0A, 0x0B, 0x0C, 0x0D, 0x0E, 0x0F
OP_FENCE = 0x10
OP_HOIST, OP_HROT = 0x12, 0x13
RAISED_OPS = (OP_HOIST, OP_HROT)
KEYSWITCH_OPS = (OP_KSW, OP_AUTO)
CONVERT_OPS = (OP_RESCALE, OP_TQSCALE, OP_MODUP, OP_MODDOWN)
ELEMENTWISE_OPS = (OP_ADD, OP_SUB, OP_MUL, OP_MAC)

ST_OK, ST_INVALID, ST_MEM_ERROR, ST_ECC_ERROR, ST_POISONED, ST_UNSUPPORTED, ST_LINK_ERROR = range(7)

INV_NONE, INV_OPCODE, INV_HANDLE, INV_SET, INV_LEVEL, INV_REGION, INV_DOMAIN = range(7)
INV_SHAPE, INV_DNUM, INV_T, INV_BUILD, INV_ALIGN, INV_WINDOW, INV_AUTO_K, INV_OVERLAP, INV_EXP = range(7, 16)
EXT_NONE, EXT_P, EXT_A = 0, 1, 2

UNIT_DMA_CT, UNIT_DMA_KEY, UNIT_LANE, UNIT_CSR, UNIT_BCONV, UNIT_AUTO, UNIT_PRNG = range(7)
UNIT_LINK_TX, UNIT_LINK_RX, UNIT_NONE = 7, 8, 9
ERR_NONE, ERR_MEM, ERR_ECC, ERR_INV, ERR_POISON, ERR_LINK = range(6)

LOP = {OP_ADD: 0, OP_SUB: 1, OP_MUL: 2, OP_MAC: 3, OP_NTT: 8, OP_INTT: 9}
LOP_FMS, LOP_COPY, LOP_SMUL, LOP_NTT, LOP_INTT = 4, 5, 6, 8, 9
BOP_NOP, BOP_EXT_QP, BOP_EXT_PQ, BOP_LIFT, BOP_TQ, BOP_DIGIT, BOP_IP, BOP_ILIFT, BOP_IFLOOR, BOP_ISK, BOP_EXT = range(11)
CSR_BASIS, CSR_CONV, CSR_DIGIT = 0, 1, 2
GROUP_MAX_LAYOUT, GROUP_MAX_FULL = 4, 16

# parameter-set and conversion table words
TBL_MD_PINV = 2816
TBL_RS_QINV = 5120
CONV_MAC = 256
CONV_SK_BYTES = 2048 * 8     # Shenoy-Kumaresan part of a tqscale int table

# -----------------------------------------------------------------------------
# Configurations
# -----------------------------------------------------------------------------


@dataclass(frozen=True)
class Cfg:
    name: str
    word_bits: int
    lanes: int
    banks: int
    rows: int
    log_n_max: int
    limbs_max: int
    has_rescale: bool
    sets: int = 8

    @property
    def row_coefs(self):
        return 2 * self.lanes

    @property
    def word_bytes(self):
        return self.word_bits // 8

    @property
    def group_max(self):
        return self.limbs_max // 4

    def rows_per_limb(self, log_n):
        return (1 << log_n) // self.row_coefs

    def limb_rows(self, log_n):
        """Rows per limb, one at least, as the engine sizes a handle whose set
        is not resident."""
        return max(1, self.rows_per_limb(log_n))


CFGS = [
    Cfg("w64_full", 64, 64, 64, 8192, 16, 64, True),
    Cfg("w32_full", 32, 128, 64, 8192, 16, 64, False),
    Cfg("w64_layout", 64, 8, 8, 2048, 12, 16, True),
    Cfg("w32_layout", 32, 8, 4, 4096, 12, 16, False),
]

# -----------------------------------------------------------------------------
# Descriptors
# -----------------------------------------------------------------------------


@dataclass
class Cmd:
    opcode: int
    dst: int = 0
    src_a: int = 0
    src_b: int = 0
    scratch: int = 0
    set: int = 0
    level: int = 0
    eval: int = 0
    p_present: int = 0
    polys: int = 0
    create: int = 0
    dst_row: int = 0
    scratch_row: int = 0
    sel_d: int = 0
    sel_a: int = 0
    sel_b: int = 0
    dnum: int = 0
    addr: int = 0
    group: int = 0
    window: int = 0
    k: int = 0
    t: int = 0
    ext_high: int = 0       # load: extension bit 1
    int_form: int = 0       # modup, tqscale: the int form
    lift_e: int = 0         # modup int: e
    drop: int = 0           # rescale: Q primes dropped, 0 taken as 1
    tprimes: int = 0        # ksw, auto: T primes r' of a decomposed key
    junk: bool = True       # random bits in ignored fields

    def encode(self, rng=None):
        rng = rng or random.Random(0)
        hi = (lambda: rng.getrandbits(2)) if self.junk else (lambda: 0)
        w0 = (self.opcode & 0xFF)
        w0 |= ((self.dst & 0x3F) | hi() << 6) << 8
        w0 |= ((self.src_a & 0x3F) | hi() << 6) << 16
        w0 |= ((self.src_b & 0x3F) | hi() << 6) << 24
        w0 |= ((self.scratch & 0x3F) | hi() << 6) << 32
        w0 |= (self.set & 7) << 40
        w0 |= (self.level & 0xFF) << 48
        w0 |= (self.eval & 1) << 56
        w0 |= (self.p_present & 1) << 57
        w0 |= (self.polys & 3) << 58
        w0 |= (self.create & 1) << 60
        w0 |= (self.ext_high & 1) << 61
        w0 |= (self.int_form & 1) << 62
        w1 = (self.dst_row & 0xFFFF) | (self.scratch_row & 0xFFFF) << 16
        w1 |= (self.sel_d & 3) << 32 | (self.sel_a & 3) << 34 | (self.sel_b & 3) << 36
        w1 |= (self.dnum & 0xFF) << 48
        w2 = self.addr & (2**64 - 1)
        w3 = (self.group & 0xFF) | (self.window & 0xFF) << 8 | (self.lift_e & 0xFF) << 16
        w3 |= ((self.drop | self.tprimes) & 0xFF) << 24
        w3 |= (self.k & 0xFFFFFFFF) << 32
        w4 = self.t & (2**64 - 1)
        if self.junk:
            w5, w6, w7 = rng.getrandbits(64), rng.getrandbits(64), rng.getrandbits(64)
        else:
            w5 = w6 = w7 = 0
        return struct.pack("<8Q", w0, w1, w2, w3, w4, w5, w6, w7)

@dataclass
class Key:
    """Key record of ksw and auto, and how its read answers. beta = 0 is a
    hybrid record; beta >= 1 a decomposed one with tprimes T primes and the
    group-constant table at groups."""
    stream: int = 0x100000
    seed: int = 0
    dnum: int = 1
    alpha: int = 1
    level: int = 1
    table: int = 0x200000
    beta: int = 0
    tprimes: int = 0
    groups: int = 0
    err: bool = False

    def encode(self):
        word5 = (self.dnum & 0xFF) | (self.alpha & 0xFF) << 8 | (self.level & 0xFF) << 16
        word5 |= (self.beta & 0xFF) << 24 | (self.tprimes & 0xFF) << 32
        seed = [(self.seed >> (64 * i)) & (2**64 - 1) for i in range(4)]
        return struct.pack("<8Q", self.stream, *seed, word5, self.table, self.groups)

# -----------------------------------------------------------------------------
# State
# -----------------------------------------------------------------------------


@dataclass
class Handle:
    set: int
    level: int
    ext: int                # EXT_NONE, EXT_P or EXT_A
    eval: int
    polys: int
    base: int
    poison: list = field(default_factory=lambda: [False, False, False])
    raised: bool = False    # raised handle of a hoist: one polynomial for its one poison bit
    dnum: int = 0

    @property
    def p_present(self):
        return int(self.ext == EXT_P)


@dataclass
class SetInfo:
    valid: bool = False
    log_n: int = 0
    q_count: int = 0
    p_count: int = 0
    t: int = 0
    a_count: int = 0
    tiles: int = 1          # partitioned set: tiles, own shares and the largest shares
    own_q_first: int = 0
    own_q_count: int = 0
    own_p_first: int = 0
    own_p_count: int = 0
    q_share_max: int = 0
    p_share_max: int = 0

    @property
    def part(self):
        return self.tiles > 1

    def share_level(self, level):
        return min(level, self.q_share_max) if self.part else level

    def own_below(self, bound):
        return max(0, min(bound - self.own_q_first, self.own_q_count)) if self.part else bound

# a partitioned set of the bench: T tiles, this tile's shares and the largest shares
PART_FIELDS = ("tiles", "own_q_first", "own_q_count", "own_p_first", "own_p_count", "q_share_max", "p_share_max")


@dataclass
class Result:
    index: int
    cmd: Cmd
    status: int = ST_OK
    detail: int = INV_NONE
    uops: list = field(default_factory=list)     # (unit, dict)
    error: tuple = None                          # (uop index, err code) raised by the unit
    basis: tuple = None                          # outcome given to the basis unit
    # footprint of a command that runs
    reads: list = field(default_factory=list)    # row ranges [a, b)
    writes: list = field(default_factory=list)
    handles_read: set = field(default_factory=set)
    handles_written: set = field(default_factory=set)
    mem_read: list = field(default_factory=list)
    mem_write: list = field(default_factory=list)
    sets: set = field(default_factory=set)
    is_basis: bool = False
    is_fence: bool = False
    # an in-place transform poisoned through its source may run behind the
    # transform that writes that source: its micro-operations and rows then
    shadow: list = None
    shadow_reads: list = field(default_factory=list)
    shadow_writes: list = field(default_factory=list)
    key: Key = None                              # key record read by a ksw or auto that passed
    open: dict = None                            # link context a partitioned rescale opens
    link_error: int = None                       # ERR_POISON or ERR_LINK that rp_link reports

    @property
    def record_dst(self):
        return self.cmd.dst & 0x3F


def overlap(a, b):
    return a[0] < b[1] and b[0] < a[1]


def any_overlap(left, right):
    return any(overlap(a, b) for a in left for b in right)


def conflict(a: Result, b: Result):
    """Ordering rule between two commands that both run."""
    if a.is_fence or b.is_fence:
        return True
    if (a.is_basis or b.is_basis) and (a.sets & b.sets):
        return True
    if a.handles_written & (b.handles_read | b.handles_written):
        return True
    if b.handles_written & a.handles_read:
        return True
    if any_overlap(a.writes, b.writes + b.reads) or any_overlap(b.writes, a.reads):
        return True
    if any_overlap(a.mem_write, b.mem_write + b.mem_read) or any_overlap(b.mem_write, a.mem_read):
        return True
    return False

# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------


def clash(a, b):
    """Row ranges that overlap without being the same rows."""
    return overlap(a, b) and a != b


class Model:
    def __init__(self, cfg: Cfg):
        self.cfg = cfg
        self.handles = {}
        self.sets = [SetInfo() for _ in range(8)]
        self.results = []

    # geometry of a handle
    def limbs(self, handle: Handle):
        """Limbs of a handle as the checks count them: on a partitioned set the
        largest shares."""
        info = self.sets[handle.set]
        if info.part:
            return info.share_level(handle.level) + (info.p_share_max if handle.ext == EXT_P else 0)
        return handle.level + self.ext_limbs(handle.ext, info)

    def own_limbs(self, handle: Handle):
        """Limbs this tile holds: own Q primes below the level, then own P primes."""
        info = self.sets[handle.set]
        if info.part:
            return info.own_below(handle.level) + (info.own_p_count if handle.ext == EXT_P else 0)
        return self.limbs(handle)

    def own_prime(self, handle: Handle, limb):
        info = self.sets[handle.set]
        if not info.part:
            return self.prime(handle, limb)
        own_q = info.own_below(handle.level)
        return info.own_q_first + limb if limb < own_q else info.q_count + info.own_p_first + limb - own_q

    @staticmethod
    def ext_limbs(ext, info):
        return {EXT_P: info.p_count, EXT_A: info.a_count}.get(ext, 0)

    def span(self, handle: Handle):
        return self.limbs(handle) * self.cfg.limb_rows(self.sets[handle.set].log_n)

    def prime(self, handle: Handle, limb):
        info = self.sets[handle.set]
        first = info.q_count + (info.p_count if handle.ext == EXT_A else 0)
        return limb if limb < handle.level else first + (limb - handle.level)

    def header(self, unit=None, index=None, wait=None):
        if wait is None:
            return dict(wait_unit=UNIT_NONE, wait_count=0)
        return dict(wait_unit=wait[0], wait_count=wait[1])

    def poison_all(self, handle_id, mask=(True, True, True)):
        handle = self.handles.get(handle_id)
        if handle is None:
            return
        for poly in range(handle.polys):
            if mask[poly]:
                handle.poison[poly] = True

    # one command; error: (uop index, code) planned for a unit; basis: outcome
    def run(self, cmd: Cmd, error=None, basis=("ok", 10, 1, 0, 0), key=None):
        result = Result(len(self.results), cmd)
        self.results.append(result)
        op = cmd.opcode
        dst, src_a, src_b = cmd.dst & 0x3F, cmd.src_a & 0x3F, cmd.src_b & 0x3F
        has_dst = op in (OP_LOAD, OP_NTT, OP_INTT) + ELEMENTWISE_OPS + KEYSWITCH_OPS + CONVERT_OPS + RAISED_OPS

        reason = self.check(cmd)
        if reason != INV_NONE:
            result.status = ST_INVALID
            result.detail = reason
            if has_dst and dst in self.handles:
                self.poison_all(dst)
            return result

        if op == OP_FENCE:
            result.is_fence = True
            return result

        if op == OP_BASIS:
            result.is_basis = True
            result.sets = {cmd.set}
            result.basis = basis
            result.uops.append((UNIT_CSR, dict(op=CSR_BASIS, set=cmd.set, addr=cmd.addr, **self.header())))
            self.sets[cmd.set] = SetInfo()
            if error is not None or basis[0] == "mem":
                result.status = ST_MEM_ERROR
                result.error = (0, ERR_MEM)
            elif basis[0] == "bad":
                result.status = ST_INVALID
                result.detail = INV_SET
                result.error = (0, ERR_INV)
            else:
                _, log_n, q_count, p_count, t = basis[:5]
                a_count = basis[5] if len(basis) > 5 else 0
                part = basis[6] if len(basis) > 6 else {}
                self.sets[cmd.set] = SetInfo(True, log_n, q_count, p_count, t, a_count, **part)
            return result

        written = None          # (handle id, polynomial mask)
        if op in RAISED_OPS:
            return self.run_raised(result, cmd, key)
        if op == OP_LOAD:
            handle = Handle(cmd.set, cmd.level, cmd.p_present | cmd.ext_high << 1, cmd.eval, cmd.polys, cmd.dst_row,
                            list(self.handles[dst].poison) if dst in self.handles else [False] * 3)
            self.handles[dst] = handle
            self.expand_dma(result, handle, cmd.addr, write=False)
            result.handles_written = {dst}
            result.sets = {cmd.set}
            written = (dst, [p < cmd.polys for p in range(3)])
        elif op == OP_STORE:
            handle = self.handles[src_a]
            result.handles_read = {src_a}
            result.sets = {handle.set}
            if any(handle.poison[p] for p in range(handle.polys)):
                result.status = ST_POISONED
                return result
            self.expand_dma(result, handle, cmd.addr, write=True)
        elif op in CONVERT_OPS:
            a = self.handles[src_a]
            info = self.sets[a.set]
            scratch = cmd.scratch & 0x3F
            used = self.scratch_limbs(cmd, a) > 0
            result.handles_read = {src_a}
            result.handles_written = {dst} | ({scratch} if used else set())
            result.sets = {a.set}
            level, ext = self.result_shape(cmd, a, info)
            target = Handle(a.set, level, ext, a.eval, a.polys, cmd.dst_row,
                            list(self.handles[dst].poison) if dst in self.handles else [False] * 3)
            source = Handle(a.set, a.level, a.ext, a.eval, a.polys, a.base, list(a.poison))
            poisoned = any(a.poison[p] for p in range(a.polys))
            self.handles[dst] = target
            if used:
                self.handles.pop(scratch, None)
            written = (dst, [p < a.polys for p in range(3)])
            if info.part and op == OP_RESCALE:
                # the program runs skipped on a poisoned source, so that its exchanges end
                self.expand_rescale_part(result, cmd, source, target, failed=poisoned)
                self.convert_regions(result, cmd, source, target)
                if poisoned or (error is not None and error[0] == "link"):
                    result.link_error = error[1] if not poisoned else None
                    result.status = ST_LINK_ERROR if result.link_error == ERR_LINK else ST_POISONED
                    self.poison_all(dst, written[1])
                    return result
                error = None
            elif poisoned:
                result.status = ST_POISONED
                self.poison_all(dst, written[1])
                return result
            else:
                self.expand_convert(result, cmd, source, target)
        elif op in KEYSWITCH_OPS:
            a = self.handles[src_a]
            scratch = cmd.scratch & 0x3F
            result.handles_read = {src_a}
            result.handles_written = {dst, scratch}
            result.sets = {a.set}
            source = Handle(a.set, a.level, a.ext, a.eval, a.polys, a.base, list(a.poison))
            self.handles[dst] = Handle(a.set, a.level, 0, a.eval, 2, cmd.dst_row,
                                       list(self.handles[dst].poison) if dst in self.handles else [False] * 3)
            self.handles.pop(scratch, None)
            written = (dst, [True, True, False])
            r = self.cfg.rows_per_limb(self.sets[a.set].log_n)
            result.reads.append((a.base, a.base + a.polys * a.level * r))
            result.writes.append((cmd.dst_row, cmd.dst_row + 2 * a.level * r))
            result.writes.append((cmd.scratch_row, cmd.scratch_row + self.ksw_scratch_limbs(cmd, a) * r))
            if any(a.poison[p] for p in range(a.polys)):
                result.status = ST_POISONED
                self.poison_all(dst, written[1])
                return result
            key = key or Key()
            result.key = key
            reason = self.key_check(cmd, a, key)
            if key.err or reason != INV_NONE:
                result.status = ST_MEM_ERROR if key.err else ST_INVALID
                result.detail = INV_NONE if key.err else reason
                self.poison_all(dst, written[1])
                return result
            if key.beta:
                self.expand_klss(result, cmd, source, key)
            else:
                self.expand_ksw(result, cmd, source, key)
        elif op in (OP_NTT, OP_INTT):
            source = self.handles[src_a]
            result.handles_read = {src_a}
            result.handles_written = {dst}
            result.sets = {source.set}
            poisoned = any(source.poison[p] for p in range(source.polys))
            if dst == src_a:
                target = source
            elif cmd.create:
                target = Handle(source.set, source.level, source.ext, source.eval, source.polys,
                                cmd.dst_row, list(self.handles[dst].poison) if dst in self.handles else [False] * 3)
            else:
                target = self.handles[dst]
            source_base = source.base
            target.eval = 1 if op == OP_NTT else 0
            self.handles[dst] = target
            written = (dst, [p < source.polys for p in range(3)])
            if poisoned:
                result.status = ST_POISONED
                self.poison_all(dst, written[1])
                if dst == src_a:
                    shadow = Result(-1, cmd)
                    self.expand_transform(shadow, source, source_base, target, op)
                    result.shadow = shadow.uops
                    result.shadow_reads = shadow.reads
                    result.shadow_writes = shadow.writes
                return result
            self.expand_transform(result, source, source_base, target, op)
        else:
            a, b = self.handles[src_a], self.handles[src_b]
            count = a.polys if cmd.sel_a == 0 else (b.polys if cmd.sel_b == 0 else 1)
            result.handles_read = {src_a, src_b}
            result.handles_written = {dst}
            result.sets = {a.set, b.set}
            if cmd.create:
                target = Handle(a.set, a.level, a.ext, a.eval, count, cmd.dst_row,
                                list(self.handles[dst].poison) if dst in self.handles else [False] * 3)
            else:
                target = self.handles[dst]
                result.sets.add(target.set)
            dst_polys = [cmd.sel_d - 1] if cmd.sel_d else list(range(count))
            a_polys = [cmd.sel_a - 1] if cmd.sel_a else list(range(a.polys))
            b_polys = [cmd.sel_b - 1] if cmd.sel_b else list(range(b.polys))
            poisoned = any(a.poison[p] for p in a_polys) or any(b.poison[p] for p in b_polys)
            if op == OP_MAC:
                result.handles_read.add(dst)
                poisoned = poisoned or any(target.poison[p] for p in dst_polys)
            old = dict(a=(a, a.base), b=(b, b.base))
            self.handles[dst] = target
            written = (dst, [p in dst_polys for p in range(3)])
            if poisoned:
                result.status = ST_POISONED
                self.poison_all(dst, written[1])
                return result
            self.expand_elementwise(result, cmd, old, target, count)

        # outcome of a command that ran
        if error is not None:
            error = (error[0] % len(result.uops), error[1])
            result.error = error
            result.status = ST_MEM_ERROR if error[1] == ERR_MEM else ST_ECC_ERROR
            if written:
                self.poison_all(written[0], written[1])
        elif written:
            handle = self.handles[written[0]]
            for poly in range(3):
                if written[1][poly]:
                    handle.poison[poly] = False
        return result

    # -------------------------------------------------------------------------
    # Checks, in the order of the command descriptions
    # -------------------------------------------------------------------------

    def check(self, cmd: Cmd):
        cfg, op = self.cfg, cmd.opcode
        dst, src_a, src_b = cmd.dst & 0x3F, cmd.src_a & 0x3F, cmd.src_b & 0x3F
        res = lambda h: h in self.handles
        raised = lambda h: h in self.handles and self.handles[h].raised
        if (op < OP_BASIS or op > OP_FENCE) and op not in RAISED_OPS:
            return INV_OPCODE
        if cmd.int_form and op not in (OP_MODUP, OP_TQSCALE):
            return INV_OPCODE
        if op in RAISED_OPS:
            return self.check_raised(cmd)

        def region_fits(first, count_rows):
            return first + count_rows <= cfg.rows

        def same_shape(x, y):
            return x.set == y.set and x.level == y.level and x.ext == y.ext

        if op == OP_BASIS:
            return INV_ALIGN if cmd.addr % 64 else INV_NONE
        if op == OP_LOAD:
            info = self.sets[cmd.set]
            if not info.valid:
                return INV_SET
            ext = cmd.p_present | cmd.ext_high << 1
            limbs = self.limbs(Handle(cmd.set, cmd.level, ext, 0, 1, 0)) if ext != 3 else cmd.level
            if cmd.level == 0 or cmd.level > info.q_count or cmd.polys == 0 or limbs > cfg.limbs_max:
                return INV_LEVEL
            if ext == 3 or (ext == EXT_A and (info.a_count == 0 or info.part)):
                return INV_SHAPE
            if cmd.addr % 64:
                return INV_ALIGN
            if not region_fits(cmd.dst_row, cmd.polys * limbs * cfg.rows_per_limb(info.log_n)):
                return INV_REGION
            return INV_NONE
        if op == OP_STORE:
            if not res(src_a):
                return INV_HANDLE
            if raised(src_a):
                return INV_SHAPE
            return INV_ALIGN if cmd.addr % 64 else INV_NONE
        if op in (OP_NTT, OP_INTT):
            if not res(src_a):
                return INV_HANDLE
            if raised(src_a):
                return INV_SHAPE
            a = self.handles[src_a]
            if a.eval != (0 if op == OP_NTT else 1):
                return INV_DOMAIN
            if dst != src_a:
                if cmd.create:
                    if not region_fits(cmd.dst_row, a.polys * self.span(a)):
                        return INV_REGION
                    target = (cmd.dst_row, cmd.dst_row + a.polys * self.span(a))
                else:
                    if not res(dst):
                        return INV_HANDLE
                    if raised(dst):
                        return INV_SHAPE
                    d = self.handles[dst]
                    if not same_shape(a, d) or a.polys != d.polys:
                        return INV_SHAPE
                    target = (d.base, d.base + d.polys * self.span(d))
                if clash(target, (a.base, a.base + a.polys * self.span(a))):
                    return INV_OVERLAP
            return INV_NONE
        if op in ELEMENTWISE_OPS:
            for source in (src_a, src_b):
                if not res(source):
                    return INV_HANDLE
                if raised(source):
                    return INV_SHAPE
            a, b = self.handles[src_a], self.handles[src_b]
            if not same_shape(a, b):
                return INV_SHAPE
            if a.eval != b.eval or (op in (OP_MUL, OP_MAC) and not a.eval):
                return INV_DOMAIN
            if cmd.sel_a == 0 and cmd.sel_b == 0 and a.polys != b.polys:
                return INV_SHAPE
            if cmd.sel_a and cmd.sel_a > a.polys:
                return INV_SHAPE
            if cmd.sel_b and cmd.sel_b > b.polys:
                return INV_SHAPE
            count = a.polys if cmd.sel_a == 0 else (b.polys if cmd.sel_b == 0 else 1)
            if cmd.create:
                if op == OP_MAC or cmd.sel_d:
                    return INV_SHAPE
                if not region_fits(cmd.dst_row, count * self.span(a)):
                    return INV_REGION
            else:
                if not res(dst):
                    return INV_HANDLE
                if raised(dst):
                    return INV_SHAPE
                d = self.handles[dst]
                if not same_shape(a, d):
                    return INV_SHAPE
                if d.eval != a.eval:
                    return INV_DOMAIN
                if cmd.sel_d == 0 and d.polys != count:
                    return INV_SHAPE
                if cmd.sel_d and (count != 1 or cmd.sel_d > d.polys):
                    return INV_SHAPE
            # rows written against the rows of each operand
            def poly_rows(h, base, sel, polys):
                span = self.span(h)
                if sel:
                    return (base + (sel - 1) * span, base + sel * span)
                return (base, base + polys * span)
            rows_a = poly_rows(a, a.base, cmd.sel_a, a.polys)
            rows_b = poly_rows(b, b.base, cmd.sel_b, b.polys)
            if cmd.create:
                rows_d = poly_rows(a, cmd.dst_row, 0, count)
            else:
                rows_d = poly_rows(d, d.base, cmd.sel_d, count)
            if clash(rows_d, rows_a) or clash(rows_d, rows_b):
                return INV_OVERLAP
            return INV_NONE
        if op in KEYSWITCH_OPS:
            if not res(src_a):
                return INV_HANDLE
            if raised(src_a):
                return INV_SHAPE
            a = self.handles[src_a]
            info = self.sets[a.set]
            if op == OP_AUTO and (cmd.k % 2 == 0 or cmd.k >= 2 << info.log_n):
                return INV_AUTO_K
            if a.ext != EXT_NONE or info.p_count == 0 or info.part:
                return INV_SHAPE
            if cmd.tprimes > info.a_count:
                return INV_SHAPE
            if cmd.group == 0 or cmd.group > cfg.group_max or cmd.window == 0:
                return INV_WINDOW
            if cmd.tprimes and cmd.window > 127:
                return INV_WINDOW
            if cmd.addr % 64:
                return INV_ALIGN
            r = cfg.limb_rows(info.log_n)
            dst_rows = (cmd.dst_row, cmd.dst_row + 2 * a.level * r)
            scr_rows = (cmd.scratch_row, cmd.scratch_row + self.ksw_scratch_limbs(cmd, a) * r)
            if dst_rows[1] > cfg.rows or scr_rows[1] > cfg.rows:
                return INV_REGION
            src_rows = (a.base, a.base + a.polys * self.limbs(a) * r)
            scratch = cmd.scratch & 0x3F
            if (overlap(dst_rows, src_rows) or overlap(scr_rows, src_rows) or overlap(scr_rows, dst_rows)
                    or scratch in (src_a, dst)):
                return INV_OVERLAP
            return INV_NONE
        if op in CONVERT_OPS:
            if not res(src_a):
                return INV_HANDLE
            if raised(src_a):
                return INV_SHAPE
            a = self.handles[src_a]
            info = self.sets[a.set]
            if op == OP_RESCALE and not cfg.has_rescale:
                return INV_BUILD
            if op == OP_MODUP and cmd.int_form:
                if a.ext != EXT_NONE or info.a_count == 0 or info.part:
                    return INV_SHAPE
                if not 16 <= cmd.lift_e <= 32:
                    return INV_EXP
                if cmd.addr % 64:
                    return INV_ALIGN
            elif op == OP_MODUP:
                if a.ext != EXT_NONE or info.p_count == 0 or info.part:
                    return INV_SHAPE
                if cmd.addr % 64:
                    return INV_ALIGN
            if op == OP_MODDOWN and (a.ext != EXT_P or info.p_count == 0 or info.part):
                return INV_SHAPE
            if op == OP_RESCALE:
                if a.ext != EXT_NONE:
                    return INV_SHAPE
                if a.level <= self.drop_count(cmd):
                    return INV_LEVEL
            if op == OP_TQSCALE:
                if cmd.t != info.t:
                    return INV_T
                if cmd.int_form and (a.ext != EXT_A or info.a_count == 0 or info.part):
                    return INV_SHAPE
                if not cmd.int_form and (a.ext != EXT_P or info.p_count == 0 or info.part):
                    return INV_SHAPE
                if a.level != info.q_count:
                    return INV_LEVEL
                if cmd.int_form and cmd.addr % 64:
                    return INV_ALIGN
            r = cfg.limb_rows(info.log_n)
            level, ext = self.result_shape(cmd, a, info)
            dst_rows = (cmd.dst_row, cmd.dst_row + a.polys * self.limbs(Handle(a.set, level, ext, 0, 1, 0)) * r)
            if dst_rows[1] > cfg.rows:
                return INV_REGION
            limbs = self.scratch_limbs(cmd, a)
            scr_rows = (cmd.scratch_row, cmd.scratch_row + a.polys * limbs * r)
            if limbs and scr_rows[1] > cfg.rows:
                return INV_REGION
            src_rows = (a.base, a.base + a.polys * self.limbs(a) * r)
            if overlap(dst_rows, src_rows):
                return INV_OVERLAP
            scratch = cmd.scratch & 0x3F
            if limbs and (overlap(scr_rows, src_rows) or overlap(scr_rows, dst_rows)
                          or scratch in (src_a, dst)):
                return INV_OVERLAP
            return INV_NONE
        return INV_NONE

    # -------------------------------------------------------------------------
    # Hoisted rotations: checks, and the commands that stop before traffic
    # -------------------------------------------------------------------------

    def hoist_scratch_limbs(self, a):
        return a.level if a.eval else 0

    def hrot_scratch_limbs(self, cmd, a):
        l, k = a.level, self.sets[a.set].p_count
        limbs = 2 * cmd.group + 2 * (l + k) + 2 * cmd.window + 2 * k + (a.polys - 1) * l
        return limbs if a.eval else limbs + l

    def raised_rows(self, base, dnum, a):
        info = self.sets[a.set]
        return (base, base + dnum * (a.level + info.p_count) * self.cfg.limb_rows(info.log_n))

    def check_raised(self, cmd: Cmd):
        cfg, op = self.cfg, cmd.opcode
        dst, src_a, src_b = cmd.dst & 0x3F, cmd.src_a & 0x3F, cmd.src_b & 0x3F
        scratch = cmd.scratch & 0x3F
        if src_a not in self.handles:
            return INV_HANDLE
        a = self.handles[src_a]
        if a.raised:
            return INV_SHAPE
        info = self.sets[a.set]
        r = cfg.limb_rows(info.log_n)
        src_rows = (a.base, a.base + a.polys * self.limbs(a) * r)
        if op == OP_HOIST:
            if a.ext != EXT_NONE or info.p_count == 0 or info.part:
                return INV_SHAPE
            if cmd.addr % 64:
                return INV_ALIGN
            region = self.raised_rows(cmd.dst_row, cmd.dnum, a)
            limbs = self.hoist_scratch_limbs(a)
            scr_rows = (cmd.scratch_row, cmd.scratch_row + limbs * r)
            if region[1] > cfg.rows or (limbs and scr_rows[1] > cfg.rows):
                return INV_REGION
            if overlap(region, src_rows):
                return INV_OVERLAP
            if limbs and (overlap(scr_rows, src_rows) or overlap(scr_rows, region) or scratch in (src_a, dst)):
                return INV_OVERLAP
            return INV_NONE
        if cmd.k % 2 == 0 or cmd.k >= 2 << info.log_n:
            return INV_AUTO_K
        if a.ext != EXT_NONE or info.p_count == 0 or info.part:
            return INV_SHAPE
        b = self.handles.get(src_b)
        if b is None or not b.raised or b.set != a.set:
            return INV_SHAPE
        if b.level != a.level:
            return INV_LEVEL
        if cmd.group == 0 or cmd.group > cfg.group_max or cmd.window == 0:
            return INV_WINDOW
        if cmd.addr % 64:
            return INV_ALIGN
        dst_rows = (cmd.dst_row, cmd.dst_row + 2 * a.level * r)
        scr_rows = (cmd.scratch_row, cmd.scratch_row + self.hrot_scratch_limbs(cmd, a) * r)
        if dst_rows[1] > cfg.rows or scr_rows[1] > cfg.rows:
            return INV_REGION
        region = self.raised_rows(b.base, b.dnum, b)
        if (overlap(dst_rows, src_rows) or overlap(dst_rows, region) or overlap(dst_rows, scr_rows)
                or overlap(scr_rows, src_rows) or overlap(scr_rows, region)
                or scratch in (src_a, src_b, dst) or dst == src_b):
            return INV_OVERLAP
        return INV_NONE

    def run_raised(self, result: Result, cmd: Cmd, key=None):
        """hoist or hrot that passed its checks. The programs are not modelled
        here, so only a command that retires POISONED at issue, or a hoist whose
        key record fails or cannot be read, is accepted."""
        dst, src_a, src_b = cmd.dst & 0x3F, cmd.src_a & 0x3F, cmd.src_b & 0x3F
        scratch = cmd.scratch & 0x3F
        a = self.handles[src_a]
        old = list(self.handles[dst].poison) if dst in self.handles else [False] * 3
        poisoned = any(a.poison[p] for p in range(a.polys))
        if cmd.opcode == OP_HOIST:
            self.handles[dst] = Handle(a.set, a.level, 1, 1, 1, cmd.dst_row, old, raised=True, dnum=cmd.dnum)
            if self.hoist_scratch_limbs(a):
                self.handles.pop(scratch, None)
            written = [True, False, False]
        else:
            poisoned = poisoned or self.handles[src_b].poison[0]
            self.handles[dst] = Handle(a.set, a.level, 0, a.eval, 2, cmd.dst_row, old)
            self.handles.pop(scratch, None)
            written = [True, True, False]
        if not poisoned and cmd.opcode == OP_HOIST and key is not None:
            result.key = key
            reason = self.hoist_key_check(cmd, a, key)
            if key.err or reason != INV_NONE:
                result.status = ST_MEM_ERROR if key.err else ST_INVALID
                result.detail = INV_NONE if key.err else reason
                self.poison_all(dst, written)
                return result
        if not poisoned:
            raise NotImplementedError("the unit bench models hoist and hrot only up to their poison and "
                                      "record checks")
        result.status = ST_POISONED
        self.poison_all(dst, written)
        return result

    def hoist_key_check(self, cmd, a, key):
        """Record checks of hoist, which takes hybrid records only."""
        info = self.sets[a.set]
        well_formed = key.alpha >= 1 and 1 <= key.level <= info.q_count and \
            key.dnum == -(-key.level // key.alpha)
        if not well_formed or key.dnum != cmd.dnum or key.beta or key.tprimes:
            return INV_DNUM
        if a.level > key.level:
            return INV_LEVEL
        return INV_NONE

    # -------------------------------------------------------------------------
    # Key switching
    # -------------------------------------------------------------------------

    def ksw_scratch_limbs(self, cmd, a):
        l, k = a.level, self.sets[a.set].p_count
        if cmd.tprimes:
            t = cmd.tprimes
            limbs = l + cmd.group * t + 4 * t + 2 * cmd.window + 2 * (l + k)
        else:
            limbs = l + cmd.group * (l + k) + 2 * (l + k) + 2 * cmd.window + 2 * k
        return limbs + (a.polys * l if cmd.opcode == OP_AUTO else 0)

    @staticmethod
    def key_positions(key, k):
        """Key positions K' of one digit and half of a decomposed image."""
        groups = -(-key.level // key.beta) + -(-k // key.beta)
        return groups * key.tprimes

    def key_check(self, cmd, a, key):
        """Checks of the key record, after its read."""
        info = self.sets[a.set]
        l, k = a.level, info.p_count
        well_formed = key.alpha >= 1 and 1 <= key.level <= info.q_count and \
            key.dnum == -(-key.level // key.alpha)
        if not well_formed or key.dnum != cmd.dnum:
            return INV_DNUM
        if cmd.tprimes != key.tprimes or bool(key.beta) != bool(key.tprimes):
            return INV_DNUM
        if key.beta and (key.beta > max(key.level, k) or self.key_positions(key, k) > 127):
            return INV_DNUM
        if l > key.level:
            return INV_LEVEL
        d = -(-l // key.alpha)
        if key.beta and (cmd.group < d or cmd.window < d):
            return INV_WINDOW
        if not key.beta and cmd.window < min(cmd.group, d):
            return INV_WINDOW
        return INV_NONE

    def expand_ksw(self, result, cmd, a, key):
        """The key-switching program in emission order, with its waits."""
        cfg, info = self.cfg, self.sets[a.set]
        auto = cmd.opcode == OP_AUTO
        l, k, c, q, g, w = a.level, info.p_count, a.polys, info.q_count, cmd.group, cmd.window
        big = l + k
        alpha = key.alpha
        d = -(-l // alpha)
        gp = min(g, d)
        r = cfg.rows_per_limb(info.log_n)
        eval_in = auto or a.eval
        X = cmd.scratch_row
        R = X + l * r
        A = R + g * big * r
        W = A + 2 * big * r
        Z = W + 2 * w * r
        Y = Z + 2 * k * r
        S = Y if auto else a.base
        x = S + (c - 1) * l * r
        D = cmd.dst_row
        M = d * big
        count = {unit: 0 for unit in range(8)}

        def emit(unit, uop, wait=None, events=1):
            uop.update(self.header(wait=wait))
            if events != 1:
                uop["_events"] = events
            result.uops.append((unit, uop))
            count[unit] += events
            return count[unit]

        def lane(op, src, dst, prime, wait=None, src_b=0, src_c=0, constant=None):
            return emit(UNIT_LANE, dict(op=op, set=a.set, prime=prime, log_n=info.log_n, src_a=src, src_b=src_b,
                                        src_c=src_c, dst=dst, lookup=int(constant is not None),
                                        constant=constant or 0), wait)

        def bconv(op, wait=None, **fields):
            uop = dict(op=op, set=a.set, log_n=info.log_n, level=l, p_count=k, q_count=q, src_row=0, aux_row=0,
                       dst_row=0, first=0, count=0, partial=0, pair=0, tgt_first=0, tgt_count=0, window=0, slot=0,
                       src_step=0, aux2_row=0, dst2_row=0)
            uop.update(fields)
            return emit(UNIT_BCONV, uop, wait)

        def auto_uop(src, dst, wait=None):
            return emit(UNIT_AUTO, dict(log_n=info.log_n, k=cmd.k & 0x1FFFF, src_row=src, dst_row=dst), wait)

        # key streams
        for unit, row in ((UNIT_DMA_KEY, W), (UNIT_PRNG, W + w * r)):
            emit(unit, dict(set=a.set, log_n=info.log_n, addr=key.stream,
                            digit_bytes=(key.level + k) * (1 << info.log_n) * cfg.word_bytes, seed=key.seed,
                            level=l, key_level=key.level, q_count=q, p_count=k, digits=d, group=gp, window=w,
                            window_row=row), events=M)

        # permutation
        if auto:
            for p in range(c):
                for i in range(l):
                    if a.eval:
                        auto_uop(a.base + (p * l + i) * r, Y + (p * l + i) * r)
                    else:
                        ntt = lane(LOP_NTT, a.base + (p * l + i) * r, X + i * r, i,
                                   wait=(UNIT_AUTO, (p - 1) * l + i + 1) if p > 0 else None)
                        auto_uop(X + i * r, Y + (p * l + i) * r, wait=(UNIT_LANE, ntt))
        intt_base = count[UNIT_LANE]
        if eval_in:
            for i in range(l):
                lane(LOP_INTT, x + i * r, X + i * r, i, wait=(UNIT_AUTO, (c - 1) * l + i + 1) if auto else None)

        # groups
        digit_counts = []
        ip = {}
        ext = {}
        groups = -(-d // gp)
        n = 0
        slot = 0
        for G in range(groups):
            digits = list(range(G * gp, min(d, (G + 1) * gp)))
            last_group = G == groups - 1
            digit_count = {}
            S_words = 8 * (-(-(min(alpha, key.level) + (key.level + k - min(alpha, key.level)) +
                              min(alpha, key.level) * (key.level + k - min(alpha, key.level))) // 8))
            for j in digits:
                a_ = j - G * gp
                first = j * alpha
                size = min(alpha, l - first)
                targets = big - size
                # two constant slots: digit j's fetch reuses the slot of digit j - 2
                emit(UNIT_CSR, dict(op=CSR_DIGIT, set=a.set, addr=key.table + ((l - 1) << 16) + j * S_words * 8,
                                    words=size + targets + size * targets, size=size, targets=targets, slot=j % 2),
                     wait=(UNIT_BCONV, digit_counts[-2]) if len(digit_counts) >= 2 else None)
                bconv(BOP_NOP, wait=(UNIT_CSR, count[UNIT_CSR]))
                digit_counts.append(bconv(BOP_DIGIT, first=first, count=size, slot=j % 2,
                                          src_row=(X if eval_in else x) + first * r, dst_row=R + a_ * big * r,
                                          wait=(UNIT_LANE, intt_base + first + size) if eval_in else None))
                digit_count[j] = digit_counts[-1]
            # an evaluation input copies the own limbs of the group's digits right after them
            if eval_in:
                for j in digits:
                    a_ = j - G * gp
                    for limb in range(j * alpha, min(j * alpha + alpha, l)):
                        lane(LOP_COPY, x + limb * r, R + (a_ * big + limb) * r, limb,
                             wait=(UNIT_BCONV, digit_count[j]) if G > 0 else None)
            for b in range(big):
                limb, prime = (l + b, q + b) if b < k else (b - k, b - k)
                for j in digits:
                    a_ = j - G * gp
                    row = R + (a_ * big + limb) * r
                    if limb < l and j * alpha <= limb < j * alpha + alpha:
                        if not eval_in:
                            lane(LOP_NTT, x + limb * r, row, prime,
                                 wait=(UNIT_BCONV, digit_count[j]) if G > 0 else None)
                    else:
                        lane(LOP_NTT, row, row, prime, wait=(UNIT_BCONV, digit_count[j]))
                n += len(digits)
                bconv(BOP_NOP, wait=(UNIT_DMA_KEY, n))
                bconv(BOP_NOP, wait=(UNIT_PRNG, n))
                ip[(G, b)] = bconv(BOP_IP, wait=(UNIT_LANE, count[UNIT_LANE]), first=prime, count=len(digits),
                                   partial=int(G > 0), window=w, slot=slot, src_row=R + limb * r,
                                   src_step=big * r, aux_row=W, aux2_row=W + w * r, dst_row=A + limb * r,
                                   dst2_row=A + (big + limb) * r)
                slot = (slot + len(digits)) % w
                if last_group and b == min(k + 1, big - 1):
                    ends = []
                    for h in range(2):
                        for i in range(k):
                            end = lane(LOP_INTT, A + (h * big + l + i) * r, Z + (h * k + i) * r, q + i,
                                       wait=(UNIT_BCONV, ip[(G, k - 1)]))
                        ends.append(end)
                    for h in range(2):
                        ext[h] = bconv(BOP_EXT_PQ, wait=(UNIT_LANE, ends[h]), src_row=Z + h * k * r,
                                       dst_row=D + h * l * r)
        G = groups - 1

        # back to the domain of the fused step
        for h in range(2):
            for i in range(l):
                if eval_in:
                    row = D + (h * l + i) * r
                    lane(LOP_NTT, row, row, i, wait=(UNIT_BCONV, ext[h]) if i == 0 else None)
                else:
                    row = A + (h * big + i) * r
                    lane(LOP_INTT, row, row, i, wait=(UNIT_BCONV, ip[(G, k + i)]))
        for h in range(2):
            for i in range(l):
                fms = (h == 0 and c >= 2) or (h == 1 and c == 3)
                wait = ext[1] if (not eval_in and h == 0 and i == 0) else ip[(G, k + i)]
                lane(LOP_FMS if fms else LOP_SMUL, A + (h * big + i) * r, D + (h * l + i) * r, i,
                     wait=(UNIT_BCONV, wait), src_b=D + (h * l + i) * r,
                     src_c=S + (h * l + i) * r if fms else 0, constant=TBL_MD_PINV + i)
        if auto and not a.eval:
            for h in range(2):
                for i in range(l):
                    row = D + (h * l + i) * r
                    lane(LOP_INTT, row, row, i)
        result.events = count

    def expand_klss(self, result, cmd, a, key):
        """The key-switching program of a decomposed key in emission order, with
        its waits and stream events. Key group i of the level counts the P groups
        first; position n = i r' + t is T prime t of group i."""
        cfg, info = self.cfg, self.sets[a.set]
        auto = cmd.opcode == OP_AUTO
        l, k, c, q, g, w = a.level, info.p_count, a.polys, info.q_count, cmd.group, cmd.window
        big = l + k
        alpha, beta, tp = key.alpha, key.beta, key.tprimes
        d = -(-l // alpha)
        kp, kq = -(-k // beta), -(-l // beta)
        groups = kp + kq
        t0 = q + k
        r = cfg.rows_per_limb(info.log_n)
        eval_in = auto or a.eval
        X = cmd.scratch_row
        R = X + l * r
        AT = R + g * tp * r
        W = AT + 4 * tp * r
        E = W + 2 * w * r
        Y = E + 2 * big * r
        S = Y if auto else a.base
        x = S + (c - 1) * l * r
        D = cmd.dst_row
        count = {unit: 0 for unit in range(8)}

        def emit(unit, uop, wait=None, events=1):
            uop.update(self.header(wait=wait))
            if events != 1:
                uop["_events"] = events
            result.uops.append((unit, uop))
            count[unit] += events
            return count[unit]

        def lane(op, src, dst, prime, wait=None, src_b=0, src_c=0, constant=None):
            return emit(UNIT_LANE, dict(op=op, set=a.set, prime=prime, log_n=info.log_n, src_a=src, src_b=src_b,
                                        src_c=src_c, dst=dst, lookup=int(constant is not None),
                                        constant=constant or 0), wait)

        def bconv(op, wait=None, **fields):
            uop = dict(op=op, set=a.set, log_n=info.log_n, level=l, p_count=k, q_count=q, src_row=0, aux_row=0,
                       dst_row=0, first=0, count=0, partial=0, pair=0, tgt_first=0, tgt_count=0, window=0, slot=0,
                       src_step=0, aux2_row=0, dst2_row=0)
            uop.update(fields)
            return emit(UNIT_BCONV, uop, wait)

        def auto_uop(src, dst, wait=None):
            return emit(UNIT_AUTO, dict(log_n=info.log_n, k=cmd.k & 0x1FFFF, src_row=src, dst_row=dst), wait)

        def accumulator(buffer, half, t):
            return AT + ((2 * buffer + half) * tp + t) * r

        # group i: prime index of its first prime, its first limb in E, its primes at level l
        group = []
        for first in range(0, k, beta):
            group.append((q + first, l + first, min(beta, k - first)))
        for first in range(0, l, beta):
            group.append((first, first, min(beta, l - first)))

        # Constant fetches: read n uses slot n mod 2 and waits for the last
        # conversion that used the slot's fetch before it.
        last_user = []

        def fetch(addr, words, size, targets):
            n = len(last_user)
            emit(UNIT_CSR, dict(op=CSR_DIGIT, set=a.set, addr=addr, words=words, size=size, targets=targets,
                                slot=n % 2), wait=(UNIT_BCONV, last_user[n - 2]) if n >= 2 else None)
            bconv(BOP_NOP, wait=(UNIT_CSR, count[UNIT_CSR]))
            last_user.append(None)
            return n % 2

        # key stream, both halves in one window of 2w slots
        emit(UNIT_DMA_KEY, dict(set=a.set, log_n=info.log_n, addr=key.stream,
                                digit_bytes=self.key_positions(key, k) * (1 << info.log_n) * cfg.word_bytes,
                                level=kq * tp, key_level=-(-key.level // beta) * tp, p_count=kp * tp, digits=2 * d,
                                group=2 * d, window=2 * w, window_row=W), events=2 * d * groups * tp)

        # permutation
        if auto:
            for p in range(c):
                for i in range(l):
                    if a.eval:
                        auto_uop(a.base + (p * l + i) * r, Y + (p * l + i) * r)
                    else:
                        ntt = lane(LOP_NTT, a.base + (p * l + i) * r, X + i * r, i,
                                   wait=(UNIT_AUTO, (p - 1) * l + i + 1) if p > 0 else None)
                        auto_uop(X + i * r, Y + (p * l + i) * r, wait=(UNIT_LANE, ntt))
        intt_base = count[UNIT_LANE]
        if eval_in:
            for i in range(l):
                lane(LOP_INTT, x + i * r, X + i * r, i, wait=(UNIT_AUTO, (c - 1) * l + i + 1) if auto else None)

        # digits to T
        stride = 8 * (-(-(min(alpha, key.level) + tp + min(alpha, key.level) * tp) // 8))
        digit_ext = []
        for j in range(d):
            first = j * alpha
            size = min(alpha, l - first)
            slot = fetch(key.table + ((l - 1) << 16) + j * stride * 8, size + tp + size * tp, size, tp)
            digit_ext.append(bconv(BOP_EXT, wait=(UNIT_LANE, intt_base + first + size) if eval_in else None,
                                   first=first, count=size, tgt_first=t0, tgt_count=tp, slot=slot,
                                   src_row=(X if eval_in else x) + first * r, dst_row=R + j * tp * r))
            last_user[-1] = digit_ext[-1]

        ip = {}
        ext = {}
        ext_pq = {}
        group_stride = 8 * (-(-(tp + beta + tp * beta) // 8))

        def positions(i):
            for t in range(tp):
                n = i * tp + t
                if i == 0:
                    for j in range(d):
                        row = R + (j * tp + t) * r
                        lane(LOP_NTT, row, row, t0 + t, wait=(UNIT_BCONV, digit_ext[j]))
                bconv(BOP_NOP, wait=(UNIT_DMA_KEY, 2 * d * (n + 1)))
                if i == 0:
                    wait = (UNIT_LANE, count[UNIT_LANE])
                elif i >= 2 and t == 0:
                    wait = (UNIT_BCONV, ext[(i - 2, 1)])
                else:
                    wait = None
                ip[(i, t)] = bconv(BOP_IP, wait=wait, first=t0 + t, count=d, pair=1, window=2 * w,
                                   slot=(2 * d * n) % (2 * w), src_row=R + t * r, src_step=tp * r, aux_row=W,
                                   aux2_row=W, dst_row=accumulator(i % 2, 0, t), dst2_row=accumulator(i % 2, 1, t))

        def convert(i):
            for h in range(2):
                for t in range(tp):
                    row = accumulator(i % 2, h, t)
                    intt = lane(LOP_INTT, row, row, t0 + t, wait=(UNIT_BCONV, ip[(i, tp - 1)]))
            prime, limb, targets = group[i]
            slot = fetch(key.groups + ((l - 1) << 16) + i * group_stride * 8, tp + targets + tp * targets, tp,
                         targets)
            for h in range(2):
                ext[(i, h)] = bconv(BOP_EXT, wait=(UNIT_LANE, intt) if h == 0 else None, first=t0, count=tp,
                                    tgt_first=prime, tgt_count=targets, slot=slot,
                                    src_row=accumulator(i % 2, h, 0), dst_row=E + (h * big + limb) * r)
            last_user[-1] = ext[(i, 1)]
            if i == kp - 1:
                for h in range(2):
                    ext_pq[h] = bconv(BOP_EXT_PQ, wait=(UNIT_BCONV, ext[(i, h)]), src_row=E + (h * big + l) * r,
                                      dst_row=D + h * l * r)

        for i in range(groups):
            positions(i)
            if i > 0:
                convert(i - 1)
        convert(groups - 1)

        # back to the domain of the fused step
        def q_group(i):
            return kp + i // beta

        if eval_in:
            for h in range(2):
                for i in range(l):
                    row = E + (h * big + i) * r
                    lane(LOP_NTT, row, row, i, wait=(UNIT_BCONV, ext[(q_group(i), h)]))
            for h in range(2):
                for i in range(l):
                    row = D + (h * l + i) * r
                    lane(LOP_NTT, row, row, i, wait=(UNIT_BCONV, ext_pq[h]) if i == 0 else None)
        for h in range(2):
            for i in range(l):
                fms = (h == 0 and c >= 2) or (h == 1 and c == 3)
                lane(LOP_FMS if fms else LOP_SMUL, E + (h * big + i) * r, D + (h * l + i) * r, i,
                     wait=None if eval_in else (UNIT_BCONV, ext[(q_group(i), 1)]), src_b=D + (h * l + i) * r,
                     src_c=S + (h * l + i) * r if fms else 0, constant=TBL_MD_PINV + i)
        if auto and not a.eval:
            for h in range(2):
                for i in range(l):
                    row = D + (h * l + i) * r
                    lane(LOP_INTT, row, row, i)
        result.events = count

    # -------------------------------------------------------------------------
    # Basis conversion shapes
    # -------------------------------------------------------------------------

    @staticmethod
    def result_shape(cmd, a, info):
        """Level and extension of the result."""
        op = cmd.opcode
        if op == OP_MODUP:
            return a.level, EXT_A if cmd.int_form else EXT_P
        if op == OP_RESCALE:
            return a.level - Model.drop_count(cmd), 0
        if op == OP_TQSCALE:
            return info.q_count, 0
        return a.level, 0

    @staticmethod
    def drop_count(cmd):
        """Q primes that a rescale drops."""
        return (cmd.drop & 0xFF) or 1

    def scratch_limbs(self, cmd, a):
        """Scratch limbs per polynomial."""
        info = self.sets[a.set]
        l, k, q = a.level, info.p_count, info.q_count
        op = cmd.opcode
        if cmd.int_form and op in (OP_MODUP, OP_TQSCALE):
            k = info.a_count
        if op == OP_MODUP:
            return l if a.eval else 0
        if op == OP_MODDOWN:
            return k + l if a.eval else l
        if op == OP_RESCALE and info.part:
            d = self.drop_count(cmd)
            return info.share_level(l) + d - 1 + a.eval + d
        if op == OP_RESCALE:
            d = self.drop_count(cmd)
            return l + d - 1 if a.eval else l + d - 2
        return q + 2 * k if a.eval else k

    # -------------------------------------------------------------------------
    # Expansion
    # -------------------------------------------------------------------------

    def expand_dma(self, result, handle, addr, write):
        info = self.sets[handle.set]
        limbs = self.own_limbs(handle)
        rpl = self.cfg.rows_per_limb(info.log_n)
        limb_bytes = (1 << info.log_n) * self.cfg.word_bytes
        for poly in range(handle.polys):
            for limb in range(limbs):
                k = poly * limbs + limb
                uop = dict(write=int(write), addr=addr + k * limb_bytes, row=handle.base + k * rpl,
                           log_n=info.log_n, **self.header())
                result.uops.append((UNIT_DMA_CT, uop))
                rows = (handle.base + k * rpl, handle.base + (k + 1) * rpl)
                mem = (addr + k * limb_bytes, addr + (k + 1) * limb_bytes)
                (result.reads if write else result.writes).append(rows)
                (result.mem_write if write else result.mem_read).append(mem)

    def expand_transform(self, result, source, source_base, target, op):
        info = self.sets[source.set]
        limbs = self.own_limbs(source)
        rpl = self.cfg.rows_per_limb(info.log_n)
        for poly in range(source.polys):
            for limb in range(limbs):
                k = poly * limbs + limb
                uop = dict(op=LOP[op], set=source.set, prime=self.own_prime(source, limb), log_n=info.log_n,
                           src_a=source_base + k * rpl, src_b=0, src_c=0, dst=target.base + k * rpl,
                           lookup=0, constant=0, **self.header())
                result.uops.append((UNIT_LANE, uop))
                result.reads.append((uop["src_a"], uop["src_a"] + rpl))
                result.writes.append((uop["dst"], uop["dst"] + rpl))

    def expand_elementwise(self, result, cmd, old, target, count):
        a, a_base = old["a"]
        b_base = old["b"][1]
        info = self.sets[a.set]
        limbs = self.own_limbs(a)
        rpl = self.cfg.rows_per_limb(info.log_n)
        for poly in range(count):
            pa = cmd.sel_a - 1 if cmd.sel_a else poly
            pb = cmd.sel_b - 1 if cmd.sel_b else poly
            pd = cmd.sel_d - 1 if cmd.sel_d else poly
            for limb in range(limbs):
                row_a = a_base + (pa * limbs + limb) * rpl
                row_b = b_base + (pb * limbs + limb) * rpl
                row_d = target.base + (pd * limbs + limb) * rpl
                uop = dict(op=LOP[cmd.opcode], set=a.set, prime=self.own_prime(a, limb), log_n=info.log_n,
                           src_a=row_a, src_b=row_b, src_c=row_d if cmd.opcode == OP_MAC else 0,
                           dst=row_d, lookup=0, constant=0, **self.header())
                result.uops.append((UNIT_LANE, uop))
                result.reads += [(row_a, row_a + rpl), (row_b, row_b + rpl)]
                if cmd.opcode == OP_MAC:
                    result.reads.append((row_d, row_d + rpl))
                result.writes.append((row_d, row_d + rpl))

    def expand_convert(self, result, cmd, a, target, single=False):
        """Micro-operations of modup, moddown, rescale and tqscale, in their one
        global order, with the waits that follow from it. single selects the
        rescale by one prime, which a rescale with d = 1 must equal."""
        info = self.sets[a.set]
        op, c, l, k, q = cmd.opcode, a.polys, a.level, info.p_count, info.q_count
        r = self.cfg.rows_per_limb(info.log_n)
        ls = self.limbs(a)
        ld = target.level + self.ext_limbs(target.ext, info)

        def src(p, i):
            return a.base + (p * ls + i) * r

        def dst(p, i):
            return target.base + (p * ld + i) * r

        def scr(s_):
            return cmd.scratch_row + s_ * r

        def lane(lop, row_a, row_d, prime, wait=None, row_b=0, constant=None):
            result.uops.append((UNIT_LANE, dict(
                op=lop, set=a.set, prime=prime, log_n=info.log_n, src_a=row_a, src_b=row_b, src_c=0,
                dst=row_d, lookup=int(constant is not None), constant=constant or 0, **self.header(wait=wait))))

        def bconv(bop, row_src, row_dst, wait=None, row_aux=0, level=l):
            result.uops.append((UNIT_BCONV, dict(
                op=bop, set=a.set, log_n=info.log_n, level=level, p_count=k, q_count=q, src_row=row_src,
                aux_row=row_aux, dst_row=row_dst, **self.header(wait=wait))))

        if cmd.int_form:
            self.expand_int(result, cmd, a, info, src, dst, scr, lane)
        elif op == OP_MODUP:
            result.uops.append((UNIT_CSR, dict(op=CSR_CONV, set=a.set, addr=cmd.addr, words=CONV_MAC + l * k,
                                               **self.header())))
            bconv(BOP_NOP, 0, 0, wait=(UNIT_CSR, 1))
            if a.eval:
                for p in range(c):
                    for i in range(l):
                        lane(LOP_INTT, src(p, i), scr(p * l + i), i)
            for p in range(c):
                for i in range(l):
                    lane(LOP_COPY, src(p, i), dst(p, i), i)
            for p in range(c):
                if a.eval:
                    bconv(BOP_EXT_QP, scr(p * l), dst(p, l), wait=(UNIT_LANE, (p + 1) * l))
                else:
                    bconv(BOP_EXT_QP, src(p, 0), dst(p, l))
            if a.eval:
                for p in range(c):
                    for j in range(k):
                        lane(LOP_NTT, dst(p, l + j), dst(p, l + j), q + j, wait=(UNIT_BCONV, p + 2))
        elif op == OP_MODDOWN:
            if a.eval:
                for p in range(c):
                    for j in range(k):
                        lane(LOP_INTT, src(p, l + j), scr(p * (k + l) + j), q + j)
                for p in range(c):
                    bconv(BOP_EXT_PQ, scr(p * (k + l)), scr(p * (k + l) + k), wait=(UNIT_LANE, (p + 1) * k))
                for p in range(c):
                    for i in range(l):
                        row = scr(p * (k + l) + k + i)
                        lane(LOP_NTT, row, row, i, wait=(UNIT_BCONV, p + 1) if i == 0 else None)
                    for i in range(l):
                        lane(LOP_SMUL, src(p, i), dst(p, i), i, row_b=scr(p * (k + l) + k + i),
                             constant=TBL_MD_PINV + i)
            else:
                for p in range(c):
                    bconv(BOP_EXT_PQ, src(p, l), scr(p * l))
                for p in range(c):
                    for i in range(l):
                        lane(LOP_SMUL, src(p, i), dst(p, i), i, row_b=scr(p * l + i), constant=TBL_MD_PINV + i,
                             wait=(UNIT_BCONV, p + 1) if i == 0 else None)
        elif op == OP_RESCALE and not single:
            self.expand_rescale(result, cmd, a, src, dst, scr, lane, bconv)
        elif op == OP_RESCALE:
            m = l - 1
            table = TBL_RS_QINV + m * (m - 1) // 2
            if a.eval:
                for p in range(c):
                    lane(LOP_INTT, src(p, m), scr(p * l), m)
                for p in range(c):
                    bconv(BOP_LIFT, scr(p * l), scr(p * l + 1), wait=(UNIT_LANE, p + 1))
                for p in range(c):
                    for i in range(m):
                        row = scr(p * l + 1 + i)
                        lane(LOP_NTT, row, row, i, wait=(UNIT_BCONV, p + 1) if i == 0 else None)
                    for i in range(m):
                        lane(LOP_SMUL, src(p, i), dst(p, i), i, row_b=scr(p * l + 1 + i), constant=table + i)
            else:
                for p in range(c):
                    bconv(BOP_LIFT, src(p, m), scr(p * m))
                    for i in range(m):
                        lane(LOP_SMUL, src(p, i), dst(p, i), i, row_b=scr(p * m + i), constant=table + i,
                             wait=(UNIT_BCONV, p + 1) if i == 0 else None)
        else:
            w = q + 2 * k
            if a.eval:
                for p in range(c):
                    for i in range(q + k):
                        lane(LOP_INTT, src(p, i), scr(p * w + i), i)
                for p in range(c):
                    bconv(BOP_TQ, scr(p * w), scr(p * w + q + k), wait=(UNIT_LANE, (p + 1) * (q + k)),
                          row_aux=scr(p * w + q))
                    bconv(BOP_EXT_PQ, scr(p * w + q + k), dst(p, 0), wait=(UNIT_BCONV, 2 * p + 1))
                for p in range(c):
                    for i in range(q):
                        lane(LOP_NTT, dst(p, i), dst(p, i), i, wait=(UNIT_BCONV, 2 * p + 2) if i == 0 else None)
            else:
                for p in range(c):
                    bconv(BOP_TQ, src(p, 0), scr(p * k), row_aux=src(p, q))
                    bconv(BOP_EXT_PQ, scr(p * k), dst(p, 0), wait=(UNIT_BCONV, 2 * p + 1))

        self.convert_regions(result, cmd, a, target)

    def expand_rescale(self, result, cmd, a, src, dst, scr, lane, bconv):
        """Pass t drops q_m, m = l - 1 - t, down to the result level R = l - d.
        Limbs below R go to dst. Limbs R to m - 1, which later passes still
        drop, go to the drop area of the scratch, at scratch limb DB = l - 1
        (coefficient domain) or l (evaluation domain) of each polynomial, and
        the passes after the first read them and dst in place."""
        c, l = a.polys, a.level
        d = self.drop_count(cmd)
        low = l - d
        width = self.scratch_limbs(cmd, a)
        drop_base = l - 1 + a.eval

        def area(p, s_):
            return scr(p * width + s_)

        def limb(p, i, first):
            if first:
                return src(p, i)
            return dst(p, i) if i < low else area(p, drop_base + i - low)

        def written(p, i):
            return dst(p, i) if i < low else area(p, drop_base + i - low)

        for t in range(d):
            m = l - 1 - t
            first, final = t == 0, t == d - 1
            table = TBL_RS_QINV + m * (m - 1) // 2
            kept = low if final else m
            lanes = sum(1 for unit, _ in result.uops if unit == UNIT_LANE)
            bconvs = sum(1 for unit, _ in result.uops if unit == UNIT_BCONV)
            if a.eval:
                for p in range(c):
                    lane(LOP_INTT, limb(p, m, first), area(p, 0), m)
                for p in range(c):
                    bconv(BOP_LIFT, area(p, 0), area(p, 1), wait=(UNIT_LANE, lanes + p + 1), level=m + 1)
                for p in range(c):
                    for i in range(m):
                        row = area(p, 1 + i)
                        lane(LOP_NTT, row, row, i, wait=(UNIT_BCONV, bconvs + p + 1) if i == 0 else None)
                    for i in range(kept):
                        lane(LOP_SMUL, limb(p, i, first), written(p, i), i, row_b=area(p, 1 + i),
                             constant=table + i)
            else:
                for p in range(c):
                    bconv(BOP_LIFT, limb(p, m, first), area(p, 0), wait=None if first else (UNIT_LANE, lanes),
                          level=m + 1)
                for p in range(c):
                    for i in range(low):
                        lane(LOP_SMUL, limb(p, i, first), dst(p, i), i, row_b=area(p, i), constant=table + i,
                             wait=(UNIT_BCONV, bconvs + p + 1) if i == 0 else None)
                for p in range(c):
                    for i in range(low, kept):
                        lane(LOP_SMUL, limb(p, i, first), written(p, i), i, row_b=area(p, i), constant=table + i)

    def expand_rescale_part(self, result, cmd, a, target, failed):
        """Rescale on a partitioned set. Exchange t carries limb m = l - 1 - t
        from the tile that holds q_m to the others, which lift it from their
        receive slot. Every tile lifts into its own primes below m only. The
        scratch span s' is l' + d - 1 + E with l' = min(l, largest Q share)
        and the drop area first; the receive region of d c limbs follows the
        c spans."""
        info = self.sets[a.set]
        cfg = self.cfg
        c, l, E = a.polys, a.level, a.eval
        d = self.drop_count(cmd)
        low = l - d
        f, n = info.own_q_first, info.own_q_count
        r = cfg.rows_per_limb(info.log_n)
        span = info.share_level(l) + d - 1 + E
        la, ld = info.own_below(l), info.own_below(low)
        top = info.own_below(l - 1)
        r_first = max(low, f)
        receive = cmd.scratch_row + c * span * r
        own = lambda m: f <= m < f + n
        result.open = dict(failed=int(failed), xchgs=d, base_row=receive, xchg_rows=c * r,
                           expect_mask=sum(1 << t for t in range(d) if not own(l - 1 - t)))

        def src(p, i):
            return a.base + (p * la + i) * r

        def dst(p, i):
            return target.base + (p * ld + i) * r

        def area(p, s_):
            return cmd.scratch_row + (p * span + s_) * r

        def count(unit):
            return sum(1 for u, _ in result.uops if u == unit)

        def wait_of(unit, value):
            return (unit, value) if value else None

        def lane(lop, row_a, row_d, prime, wait=None, row_b=0, constant=None):
            result.uops.append((UNIT_LANE, dict(
                op=lop, set=a.set, prime=prime, log_n=info.log_n, src_a=row_a, src_b=row_b, src_c=0,
                dst=row_d, lookup=int(constant is not None), constant=constant or 0, **self.header(wait=wait))))

        def bconv(bop, row_src, row_dst, level, wait=None, **extra):
            result.uops.append((UNIT_BCONV, dict(
                op=bop, set=a.set, log_n=info.log_n, level=level, p_count=info.p_count, q_count=info.q_count,
                src_row=row_src, aux_row=0, dst_row=row_dst, **extra, **self.header(wait=wait))))

        def send(t, p, row, wait=None):
            result.uops.append((UNIT_LINK_TX, dict(xchg=t, dst=0, bcast=1, first=p * r, packets=r, src_row=row,
                                                   **self.header(wait=wait))))

        for t in range(d):
            m = l - 1 - t
            first, final = t == 0, t == d - 1
            owner = own(m)
            om, table = info.own_below(m), TBL_RS_QINV + m * (m - 1) // 2
            lift_base = E + top - ld
            lanes, bconvs, sends = count(UNIT_LANE), count(UNIT_BCONV), count(UNIT_LINK_TX)
            nop = int(not owner and not first and om > 0)
            dropped = (lambda p: src(p, m - f)) if first else (lambda p: area(p, E + m - r_first))
            if E and owner:
                for p in range(c):
                    lane(LOP_INTT, dropped(p), area(p, 0), m, wait=wait_of(UNIT_LINK_TX, sends))
                for p in range(c):
                    send(t, p, area(p, 0), wait=(UNIT_LANE, lanes + p + 1))
            elif owner:
                for p in range(c):
                    send(t, p, dropped(p), wait=None if first else wait_of(UNIT_LANE, lanes))
            if nop:
                bconv(BOP_NOP, 0, 0, m + 1, wait=(UNIT_LINK_RX, t + 1))
            if om == 0:
                continue
            for p in range(c):
                if owner:
                    row = area(p, 0) if E else dropped(p)
                    wait = (UNIT_LANE, lanes + p + 1) if E else (None if first else wait_of(UNIT_LANE, lanes))
                else:
                    row = receive + (t * c + p) * r
                    wait = (UNIT_LINK_RX, t + 1) if first else wait_of(UNIT_LANE, lanes)
                bconv(BOP_LIFT, row, area(p, lift_base), m + 1, wait=wait, tgt_first=f, tgt_count=om)
            lifted = bconvs + nop

            def result_smul(p, i, wait=None):
                lane(LOP_SMUL, src(p, i) if first else dst(p, i), dst(p, i), f + i, wait=wait,
                     row_b=area(p, lift_base + i), constant=table + f + i)

            def drop_smul(p, j):
                # with no own result limb the drop SMUL is the first lane step after the lift
                row = src(p, ld + j) if first else area(p, E + j)
                wait = (UNIT_BCONV, lifted + p + 1) if not E and ld == 0 and j == 0 else None
                lane(LOP_SMUL, row, area(p, E + j), r_first + j, row_b=area(p, lift_base + ld + j),
                     constant=table + r_first + j, wait=wait)

            if E:
                for p in range(c):
                    for i in range(om):
                        row = area(p, lift_base + i)
                        lane(LOP_NTT, row, row, f + i, wait=(UNIT_BCONV, lifted + p + 1) if i == 0 else None)
                    for i in range(ld):
                        result_smul(p, i)
                    if not final:
                        for j in range(om - ld):
                            drop_smul(p, j)
            else:
                for p in range(c):
                    for i in range(ld):
                        result_smul(p, i, wait=(UNIT_BCONV, lifted + p + 1) if i == 0 else None)
                if not final:
                    for p in range(c):
                        for j in range(om - ld):
                            drop_smul(p, j)

    def expand_int(self, result, cmd, a, info, src, dst, scr, lane):
        """modup int and tqscale int, written from the programs of the
        interface's integer section: tables first, then per polynomial."""
        c, l, k, q, ka = a.polys, a.level, info.p_count, info.q_count, info.a_count
        first_a = q + k

        def csr(addr, words, slot):
            result.uops.append((UNIT_CSR, dict(op=CSR_CONV, set=a.set, addr=addr, words=words, slot=slot,
                                               **self.header())))

        def bconv(bop, row_src, row_dst, wait=None, row_aux=0):
            result.uops.append((UNIT_BCONV, dict(
                op=bop, set=a.set, log_n=info.log_n, level=l, p_count=k, q_count=q, a_count=ka,
                lift_e=cmd.lift_e if cmd.opcode == OP_MODUP else 0, src_row=row_src, aux_row=row_aux,
                dst_row=row_dst, slot=int(bop == BOP_ISK), **self.header(wait=wait))))

        if cmd.opcode == OP_MODUP:
            csr(cmd.addr, CONV_MAC + (ka + 1) * l, 0)
            bconv(BOP_NOP, 0, 0, wait=(UNIT_CSR, 1))
            if a.eval:
                for p in range(c):
                    for i in range(l):
                        lane(LOP_INTT, src(p, i), scr(p * l + i), i)
            for p in range(c):
                for i in range(l):
                    lane(LOP_COPY, src(p, i), dst(p, i), i)
            for p in range(c):
                if a.eval:
                    bconv(BOP_ILIFT, scr(p * l), dst(p, l), wait=(UNIT_LANE, (p + 1) * l))
                else:
                    bconv(BOP_ILIFT, src(p, 0), dst(p, l))
            if a.eval:
                for p in range(c):
                    for j in range(ka):
                        lane(LOP_NTT, dst(p, l + j), dst(p, l + j), first_a + j, wait=(UNIT_BCONV, p + 2))
            return

        csr(cmd.addr, CONV_MAC + ka * q, 0)
        csr(cmd.addr + CONV_SK_BYTES, CONV_MAC + (q + 1) * (ka - 1), 1)
        bconv(BOP_NOP, 0, 0, wait=(UNIT_CSR, 2))
        if a.eval:
            w = q + 2 * ka
            for p in range(c):
                for i in range(q):
                    lane(LOP_INTT, src(p, i), scr(p * w + i), i)
                for j in range(ka):
                    lane(LOP_INTT, src(p, q + j), scr(p * w + q + j), first_a + j)
            for p in range(c):
                base = p * w
                bconv(BOP_IFLOOR, scr(base), scr(base + q + ka), wait=(UNIT_LANE, (p + 1) * (q + ka)),
                      row_aux=scr(base + q))
                bconv(BOP_ISK, scr(base + q + ka), dst(p, 0), wait=(UNIT_BCONV, 2 * p + 2),
                      row_aux=scr(base + q + 2 * ka - 1))
            for p in range(c):
                for i in range(q):
                    lane(LOP_NTT, dst(p, i), dst(p, i), i, wait=(UNIT_BCONV, 2 * p + 3) if i == 0 else None)
        else:
            for p in range(c):
                bconv(BOP_IFLOOR, src(p, 0), scr(p * ka), row_aux=src(p, q))
                bconv(BOP_ISK, scr(p * ka), dst(p, 0), wait=(UNIT_BCONV, 2 * p + 2),
                      row_aux=scr(p * ka + ka - 1))

    def convert_regions(self, result, cmd, a, target):
        info = self.sets[a.set]
        c, r = a.polys, self.cfg.rows_per_limb(info.log_n)
        ls = self.limbs(a)
        ld = self.limbs(target)
        # whole regions, as the scoreboard sees them
        result.reads.append((a.base, a.base + c * ls * r))
        result.writes.append((target.base, target.base + c * ld * r))
        limbs = self.scratch_limbs(cmd, a)
        if limbs:
            result.writes.append((cmd.scratch_row, cmd.scratch_row + c * limbs * r))

# -----------------------------------------------------------------------------
# Hazards inside one program
# -----------------------------------------------------------------------------

STREAM_UNITS = (UNIT_DMA_KEY, UNIT_PRNG)
# A later micro-operation of these units sees the rows that an earlier one of
# the same context wrote without a wait: the lanes complete in push order and
# hand over only when idle, the automorphism unit holds a limb whose source an
# older one still writes, and the register unit fetches one table at a time.
ROW_ORDERED = (UNIT_LANE, UNIT_AUTO, UNIT_CSR)
# A later micro-operation of these units may overwrite what an earlier one of
# the same unit reads. The conversion array also reads every source row of a
# pass before it writes a row of the next, but the waits of a decomposed-key
# program do not rely on that, so it counts only where a check asks for it.
READ_ORDERED = (UNIT_LANE, UNIT_AUTO, UNIT_CSR)
LANE_READS = {0: "ab", 1: "ab", 2: "ab", 3: "abc", 4: "abc", 5: "a", 6: "ab", 8: "a", 9: "a"}


class Step:
    """One micro-operation, or one limb-digit event of a key stream."""

    def __init__(self, index, unit, uop):
        self.index = index           # push order; events take their stream's
        self.unit = unit
        self.uop = uop
        self.pos = None              # place among the unit's events of the context
        self.after_start = []        # steps that started before this one
        self.after_done = []         # steps that completed before this one
        self.known = None            # unit -> events completed when this one starts
        self.reads, self.writes = [], []
        self.slot_reads, self.slot_writes = [], []
        self.event = None            # limb-digit of a stream event

    def done_vector(self):
        vector = dict(self.known)
        vector[self.unit] = max(vector.get(self.unit, 0), self.pos + 1)
        return vector

    def name(self):
        if self.event is not None and self.unit == UNIT_LINK_RX:
            return f"exchange {self.event}"
        if self.event is not None:
            return f"limb-digit {self.event} of unit {self.unit}"
        op = self.uop.get("op")
        return f"uop {self.index} (unit {self.unit}" + (f", op {op})" if op is not None else ")")


class ProgramHazards:
    """Checks the micro-operations of one command, taken in their push order.

    Each micro-operation starts only once its wait is met and the one before it
    in its unit has started; its unit's events count in order. A stream event n
    of a window of v slots waits for n < v + the credits of the completed inner
    products. From these the checker derives which micro-operations have
    completed when each starts, and requires for every row range or constant
    slot that a reader starts after every earlier writer completed, and a writer
    after every earlier reader and writer, unless the unit orders them itself.
    conversion_reads_first lets a conversion overwrite rows that an earlier
    conversion reads, which the hybrid program relies on when the digits of a
    group after the first replace those of the group before. It also checks that every wait names events pushed before it, that the
    inner products read their window slots in stream order, that constant fetch
    n waits exactly for the last conversion of fetch n - 2, and that the rows
    stay inside the command's regions.

    open gives the link context of a command that exchanges (xchgs, expect_mask,
    base_row, xchg_rows). Its exchange events come from other tiles at any time,
    in order, so each is a step that waits for nothing and writes its receive
    slot where this tile receives it, ahead of every pushed micro-operation: a
    reader of the slot must wait for its event. A send reads its rows until its
    UNIT_LINK_TX event, so a later writer of those rows must wait for that event.
    """

    def __init__(self, cfg, uops, reads=None, writes=None, conversion_reads_first=False, open=None):
        self.cfg = cfg
        self.read_ordered = READ_ORDERED + ((UNIT_BCONV,) if conversion_reads_first else ())
        self.uops = uops
        self.problems = []
        self.steps = []
        self.queues = {unit: [] for unit in range(UNIT_NONE)}
        self.streams = {}            # unit -> (stream step, events)
        self.ips = []
        self.allowed_reads = reads
        self.allowed_writes = writes
        self.open = open
        self.build()
        self.resolve()
        if not self.problems:
            self.windows()
            self.rows()
            self.slots()

    def problem(self, text):
        if len(self.problems) < 20:
            self.problems.append(text)

    # program structure
    def build(self):
        pushed = {unit: 0 for unit in range(UNIT_NONE)}
        contexts = {uop["ctx"] for _, uop in self.uops if "ctx" in uop}
        if len(contexts) > 1:
            self.problem(f"micro-operations of contexts {sorted(contexts)} in one program")
        if self.open is not None:
            self.exchanges(pushed)
        for index, (unit, uop) in enumerate(self.uops):
            step = Step(index, unit, uop)
            wait_unit, wait_count = uop["wait_unit"], uop["wait_count"]
            if wait_unit == UNIT_NONE:
                if wait_count:
                    self.problem(f"{step.name()}: wait count {wait_count} on no unit")
            elif not 1 <= wait_count <= pushed[wait_unit]:
                self.problem(f"{step.name()}: waits for {wait_count} events of unit {wait_unit}, "
                             f"{pushed[wait_unit]} pushed before it")
            else:
                step.after_done.append(self.queues[wait_unit][wait_count - 1])
            self.steps.append(step)
            if unit in STREAM_UNITS:
                if unit in self.streams:
                    self.problem(f"{step.name()}: a second stream of unit {unit}")
                    continue
                events = uop["digits"] * (uop["level"] + uop["p_count"])
                if uop.get("_events", events) != events:
                    self.problem(f"{step.name()}: {uop['_events']} events charged, the walk has {events}")
                self.streams[unit] = (step, events)
                for n in range(events):
                    event = Step(index, unit, uop)
                    event.event = n
                    event.pos = n
                    event.after_start.append(step)
                    if n:
                        event.after_done.append(self.queues[unit][-1])
                    self.queues[unit].append(event)
                pushed[unit] += events
                continue
            queue = self.queues[unit]
            if queue:
                step.after_start.append(queue[-1])
            step.pos = len(queue)
            queue.append(step)
            pushed[unit] += 1
            self.footprint(step)
            if unit == UNIT_BCONV and uop["op"] == BOP_IP:
                self.ips.append(step)

        # window space: limb-digit n of a window of v slots needs n + 1 - v credits
        credits = []
        total = 0
        for ip in self.ips:
            total += ip.uop["count"] * (2 if ip.uop.get("pair") else 1)
            credits.append((total, ip))
        for unit, (stream, events) in self.streams.items():
            window = stream.uop["window"]
            need_index = 0
            for n in range(window, events):
                while need_index < len(credits) and credits[need_index][0] < n + 1 - window:
                    need_index += 1
                if need_index == len(credits):
                    self.problem(f"stream of unit {unit}: limb-digit {n} never finds window space "
                                 f"({total} credits for {events} limb-digits in {window} slots)")
                    break
                self.queues[unit][n].after_done.append(credits[need_index][1])

    def exchanges(self, pushed):
        """The exchange events of the open, ahead of the program."""
        link = self.open
        for x in range(link["xchgs"]):
            event = Step(-1 - x, UNIT_LINK_RX, dict(xchg=x))
            event.event = x
            event.pos = x
            if x:
                event.after_done.append(self.queues[UNIT_LINK_RX][-1])
            if link["expect_mask"] >> x & 1:
                first = link["base_row"] + x * link["xchg_rows"]
                event.writes.append((first, first + link["xchg_rows"]))
            self.queues[UNIT_LINK_RX].append(event)
            self.steps.append(event)
        pushed[UNIT_LINK_RX] = link["xchgs"]

    def footprint(self, step):
        unit, uop = step.unit, step.uop
        rows = self.cfg.rows_per_limb(uop["log_n"]) if "log_n" in uop else 0

        def limbs(row, count=1):
            return (row, row + count * rows)

        if unit == UNIT_LINK_TX:
            step.reads.append((uop["src_row"], uop["src_row"] + uop["packets"]))
        elif unit == UNIT_LANE:
            for operand in LANE_READS.get(uop["op"], ""):
                step.reads.append(limbs(uop[f"src_{operand}"]))
            if uop["op"] not in LANE_READS:
                self.problem(f"{step.name()}: lane operation without a footprint")
            step.writes.append(limbs(uop["dst"]))
        elif unit == UNIT_AUTO:
            step.reads.append(limbs(uop["src_row"]))
            step.writes.append(limbs(uop["dst_row"]))
        elif unit == UNIT_CSR:
            if uop["op"] in (CSR_CONV, CSR_DIGIT):
                step.slot_writes.append(uop["slot"] & 1)
        elif unit == UNIT_BCONV:
            op = uop["op"]
            if op == BOP_DIGIT:
                step.reads.append(limbs(uop["src_row"], uop["count"]))
                below, above = uop["first"], uop["first"] + uop["count"]
                if below:
                    step.writes.append(limbs(uop["dst_row"], below))
                if uop["level"] + uop["p_count"] > above:
                    step.writes.append(limbs(uop["dst_row"] + above * rows, uop["level"] + uop["p_count"] - above))
                step.slot_reads.append(uop["slot"] & 1)
            elif op == BOP_EXT:
                step.reads.append(limbs(uop["src_row"], uop["count"]))
                step.writes.append(limbs(uop["dst_row"], uop["tgt_count"]))
                step.slot_reads.append(uop["slot"] & 1)
            elif op == BOP_EXT_PQ:
                step.reads.append(limbs(uop["src_row"], uop["p_count"]))
                step.writes.append(limbs(uop["dst_row"], uop["level"]))
            elif op == BOP_EXT_QP:
                step.reads.append(limbs(uop["src_row"], uop["level"]))
                step.writes.append(limbs(uop["dst_row"], uop["p_count"]))
                step.slot_reads.append(0)
            elif op == BOP_LIFT:
                # tgt_count own targets on a partitioned set, else q_0 .. q_{level-2}
                step.reads.append(limbs(uop["src_row"]))
                step.writes.append(limbs(uop["dst_row"], uop.get("tgt_count") or uop["level"] - 1))
            elif op == BOP_IP:
                for a in range(uop["count"]):
                    step.reads.append(limbs(uop["src_row"] + a * uop["src_step"]))
                targets = [limbs(uop["dst_row"]), limbs(uop["dst2_row"])]
                if uop["partial"]:
                    step.reads += targets
                step.writes += targets
            elif op != BOP_NOP:
                self.problem(f"{step.name()}: conversion without a footprint")
        elif unit != UNIT_NONE:
            self.problem(f"{step.name()}: unit without a footprint")

    # completed events when each step starts
    def resolve(self):
        pending = list(self.steps)
        for queue in (self.queues[u] for u in STREAM_UNITS):
            pending += queue
        progress = True
        while pending and progress:
            progress = False
            left = []
            for step in pending:
                deps = step.after_start + step.after_done
                if any(dep.known is None for dep in deps):
                    left.append(step)
                    continue
                known = {}
                for dep in step.after_start:
                    for unit, value in dep.known.items():
                        known[unit] = max(known.get(unit, 0), value)
                for dep in step.after_done:
                    for unit, value in dep.done_vector().items():
                        known[unit] = max(known.get(unit, 0), value)
                step.known = known
                progress = True
            pending = left
        for step in pending[:3]:
            self.problem(f"{step.name()} can never start: its wait, queue or window space depends on itself "
                         f"({len(pending)} such)")

    def ordered(self, first, second):
        """first has completed when second starts."""
        return second.known.get(first.unit, 0) >= first.pos + 1

    # key windows
    def windows(self):
        consumed = {unit: 0 for unit in self.streams}
        by_row = {stream.uop["window_row"]: unit for unit, (stream, _) in self.streams.items()}
        for ip in self.ips:
            uop = ip.uop
            pair = bool(uop.get("pair"))
            halves = [(uop["aux_row"], h) for h in range(2)] if pair else [(uop["aux_row"], 0), (uop["aux2_row"], 0)]
            seen = set()
            for row, half in halves:
                unit = by_row.get(row)
                if unit is None:
                    self.problem(f"{ip.name()}: window at row {row} has no stream")
                    continue
                stream, events = self.streams[unit]
                window = stream.uop["window"]
                if uop["window"] != window:
                    self.problem(f"{ip.name()}: window {uop['window']}, stream window {window}")
                for a in range(uop["count"]):
                    offset = 2 * a + half if pair else a
                    n = consumed[unit] + offset
                    slot = (uop["slot"] + offset) % uop["window"] if uop["window"] else None
                    if n >= events or slot != n % window:
                        self.problem(f"{ip.name()}: reads slot {slot} for limb-digit {n} of unit {unit}, "
                                     f"which is in slot {n % window} of {events}")
                        continue
                    event = self.queues[unit][n]
                    if not self.ordered(event, ip):
                        self.problem(f"{ip.name()} may read limb-digit {n} of unit {unit} before it is written")
                    if n + window < events and not self.ordered(ip, self.queues[unit][n + window]):
                        self.problem(f"limb-digit {n + window} of unit {unit} may overwrite slot {n % window} "
                                     f"before {ip.name()} has read it")
                seen.add(unit)
            for unit in seen:
                consumed[unit] += uop["count"] * (2 if pair else 1)
        for unit, (stream, events) in self.streams.items():
            if consumed[unit] != events:
                self.problem(f"stream of unit {unit}: {events} limb-digits, {consumed[unit]} read")
        self.window_rows = []
        for unit, (stream, _) in self.streams.items():
            rows = self.cfg.rows_per_limb(stream.uop["log_n"])
            first = stream.uop["window_row"]
            self.window_rows.append((first, first + stream.uop["window"] * rows))

    # scratchpad rows
    def rows(self):
        readers, writers = {}, {}
        reported = set()

        def hazard(kind, earlier, later, row):
            key = (kind, earlier.index, later.index)
            if key not in reported:
                reported.add(key)
                self.problem(f"{kind} on row {row}: {later.name()} does not wait for {earlier.name()}")

        inside = lambda rng, allowed: any(lo <= rng[0] and rng[1] <= hi for lo, hi in allowed)
        for step in self.steps:
            if (step.event is not None and step.unit != UNIT_LINK_RX) or step.unit in STREAM_UNITS:
                continue
            for rng in step.reads + step.writes:
                if any(overlap(rng, window) for window in self.window_rows):
                    self.problem(f"{step.name()} touches the key window at rows {rng}")
            if self.allowed_reads is not None:
                for rng in step.reads:
                    if not inside(rng, self.allowed_reads + self.allowed_writes + self.window_rows):
                        self.problem(f"{step.name()} reads rows {rng} outside the command's regions")
                for rng in step.writes:
                    if not inside(rng, self.allowed_writes):
                        self.problem(f"{step.name()} writes rows {rng} outside the command's regions")
            for lo, hi in step.reads:
                for row in range(lo, hi):
                    for writer in writers.get(row, ()):
                        if writer is not step and not self.ordered(writer, step) and not (
                                writer.unit == step.unit and step.unit in ROW_ORDERED):
                            hazard("read after write", writer, step, row)
            for lo, hi in step.writes:
                for row in range(lo, hi):
                    for reader in readers.get(row, ()):
                        if reader is not step and not self.ordered(reader, step) and not (
                                reader.unit == step.unit and step.unit in self.read_ordered):
                            hazard("write after read", reader, step, row)
                    for writer in writers.get(row, ()):
                        if writer is not step and not self.ordered(writer, step) and not (
                                writer.unit == step.unit and step.unit in ROW_ORDERED):
                            hazard("write after write", writer, step, row)
            for lo, hi in step.reads:
                for row in range(lo, hi):
                    readers.setdefault(row, []).append(step)
            for lo, hi in step.writes:
                for row in range(lo, hi):
                    writers.setdefault(row, []).append(step)

    # constant slots
    def slots(self):
        fetches = []                 # [fetch step, conversions that used it]
        current = {}
        for step in self.steps:
            for slot in step.slot_reads:
                fetch = current.get(slot)
                if fetch is None:
                    self.problem(f"{step.name()} reads constant slot {slot}, which no fetch of the command wrote")
                    continue
                if not self.ordered(fetch[0], step):
                    self.problem(f"{step.name()} may read constant slot {slot} before its fetch completes")
                fetch[1].append(step)
            for slot in step.slot_writes:
                entry = [step, []]
                n = len(fetches)
                if slot != n % 2:
                    self.problem(f"constant fetch {n} ({step.name()}) into slot {slot}")
                if n >= 2:
                    users = fetches[n - 2][1]
                    want = (UNIT_BCONV, users[-1].pos + 1) if users else None
                    got = (step.uop["wait_unit"], step.uop["wait_count"])
                    if want is None:
                        self.problem(f"constant fetch {n - 2} has no conversion")
                    elif got != want:
                        self.problem(f"constant fetch {n} waits for {got}, the last conversion of fetch {n - 2} "
                                     f"is bconv event {want[1]}")
                    for user in users:
                        if not self.ordered(user, step):
                            self.problem(f"constant fetch {n} may overwrite slot {slot} before {user.name()}")
                elif step.uop["wait_unit"] != UNIT_NONE:
                    self.problem(f"constant fetch {n} waits for {step.uop['wait_unit']}")
                fetches.append(entry)
                current[slot] = entry
