# =============================================================================
# link_ref.py : transaction-level reference of link exchanges
# =============================================================================

ERR_ECC = 2
ERR_POISON = 4
ERR_LINK = 5

OPEN_W = 141
UOP_W = 84
DONE_W = 5
ERR_W = 8
STATUS_W = 4
FLIT_W = 514
FLIT_DATA_W = 512

KIND_READY = 1
KIND_DATA = 2


def pack_open(ctx, seq, tag, failed, xchgs, expect, base_row, xchg_rows, valid=1):
    value = xchg_rows & 0xFFFF
    value |= (base_row & 0xFFFF) << 16
    value |= (expect & ((1 << 64) - 1)) << 32
    value |= (xchgs & 0x7F) << 96
    value |= (failed & 1) << 103
    value |= (tag & 0xFFFF) << 104
    value |= (seq & 0xFFFF) << 120
    value |= (ctx & 0xF) << 136
    value |= (valid & 1) << 140
    return value


def pack_uop(ctx, xchg, dst, bcast, first, packets, src_row, skip=0):
    value = src_row & 0xFFFF
    value |= (packets & 0xFFFF) << 16
    value |= (first & 0xFFFF) << 32
    value |= (bcast & 1) << 48
    value |= (dst & 0x3F) << 49
    value |= (xchg & 0x3F) << 55
    value |= 9 << 75                     # wait_unit UNIT_NONE
    value |= (skip & 1) << 79
    value |= (ctx & 0xF) << 80
    return value


def field(vector, index, width):
    return (vector >> (index * width)) & ((1 << width) - 1)


def unpack_done(value):
    return (value >> 4) & 1, value & 0xF


def unpack_err(value):
    return (value >> 7) & 1, (value >> 3) & 0xF, value & 7


def unpack_flit(value):
    """up, valid and data of a flit on a ring wire."""
    return (value >> 513) & 1, (value >> 512) & 1, value & ((1 << FLIT_DATA_W) - 1)


def unpack_header(data):
    return dict(kind=data & 3, src=(data >> 2) & 0x3F, dst=(data >> 8) & 0x3F, bcast=(data >> 14) & 1,
                poison=(data >> 15) & 1, reserved_16=(data >> 16) & 1, flits=(data >> 17) & 0x1F,
                xchg=(data >> 22) & 0x3F, seq=(data >> 32) & 0xFFFF, tag=(data >> 48) & 0xFFFF,
                index=(data >> 64) & 0xFFFF)


def pack_header(kind, src, dst=0, bcast=0, poison=0, flits=0, xchg=0, seq=0, tag=0, index=0):
    return ((kind & 3) | (src & 0x3F) << 2 | (dst & 0x3F) << 8 | (bcast & 1) << 14 | (poison & 1) << 15
            | (flits & 0x1F) << 17 | (xchg & 0x3F) << 22 | (seq & 0xFFFF) << 32 | (tag & 0xFFFF) << 48
            | (index & 0xFFFF) << 64)



class Command:
    """One exchanging command as every tile sees it, and what each tile must report.

    Exchange x is sent by owner[x] to every other tile as rows packets, packet i
    from row src[x] + i of the owner into row base[t] + x rows + i of tile t.
    The expected errors follow the rules of the specification: a tile whose
    source is poisoned (failed) sends every packet of its own poisoned, writes
    nothing it receives and reports no error of its own; an aborted, skipped or
    uncorrectable sender poisons its own packets from that point on; a tile
    that receives a poisoned packet reports ERR_POISON.
    """

    def __init__(self, seq, tag, tiles, owner, rows, base, src, chunks=1):
        self.seq = seq
        self.tag = tag
        self.tiles = tiles
        self.owner = list(owner)
        self.rows = rows
        self.base = dict(base)
        self.src = dict(src)
        self.chunks = chunks
        self.ctx = {t: seq % 16 for t in range(tiles)}
        self.tags = {t: tag for t in range(tiles)}
        self.expect = {t: [x for x in range(len(owner)) if owner[x] != t] for t in range(tiles)}
        self.failed = set()
        self.aborted = set()
        self.skipped = set()
        self.ecc = {}                  # owner tile: packet index of the uncorrectable row
        self.link = set()              # tiles that may report ERR_LINK
        self.link_must = set()
        self.poison_may = set()
        self.opened = set()
        self.rx_events = {t: 0 for t in range(tiles)}
        self.tx_done = {t: 0 for t in range(tiles)}
        self.errors = {t: set() for t in range(tiles)}
        self.tx_errors = {t: set() for t in range(tiles)}
        self.ended = set()             # tiles whose expectations were dropped by a reset

    @property
    def xchgs(self):
        return len(self.owner)

    def expect_mask(self, tile):
        mask = 0
        for x in self.expect[tile]:
            mask |= 1 << x
        return mask

    def uops(self, tile):
        """Send micro-operations of a tile: each owned exchange in chunks."""
        result = []
        for x, owner in enumerate(self.owner):
            if owner != tile:
                continue
            step = max(1, (self.rows + self.chunks - 1) // self.chunks)
            first = 0
            while first < self.rows:
                packets = min(step, self.rows - first)
                result.append(dict(xchg=x, first=first, packets=packets, src_row=self.src[x] + first))
                first += packets
        return result

    def poison_sources(self):
        return self.failed | self.aborted | self.skipped | set(self.ecc)

    def must_poison(self, tile):
        if tile in self.ended or self.link:
            return False
        return any(self.owner[x] in self.poison_sources() for x in self.expect[tile])

    def may_poison(self, tile):
        if tile in self.poison_may or self.link:
            return True
        return any(self.owner[x] in self.poison_sources() for x in self.expect[tile])

    def check_rows(self, tile, x):
        """Rows of exchange x at tile as (good, maybe, checked): packets below good
        hold the source row, those below maybe hold it or were never written, and
        the rest up to checked were never written. A poisoned packet writes nothing,
        and a tile with a poisoned source writes nothing it receives."""
        if self.link or tile in self.ended:
            return 0, 0, 0
        owner = self.owner[x]
        if tile in self.failed or owner in self.failed or owner in self.skipped:
            return 0, 0, self.rows
        if owner in self.aborted:
            return 0, self.rows, self.rows
        if owner in self.ecc:
            return 0, self.ecc[owner], self.rows
        return self.rows, self.rows, self.rows

    def done(self, tile):
        return (self.rx_events[tile] == self.xchgs) and (self.tx_done[tile] == len(self.uops(tile)))
