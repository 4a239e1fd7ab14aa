# =============================================================================
# test_part_model.py : checks of the partitioned-set model without a simulator
# =============================================================================

import random
import struct

import pytest

import rp_asm
import rp_model as rm
import rp_part as rpp
import rp_tables as rt

RING = 0x1000
CPL = 0x8000
TABLE = 0x100000
IMAGE = 0x200000
STORE = 0x800000


# -----------------------------------------------------------------------------
# A ring of tile models and the one-tile reference beside it
# -----------------------------------------------------------------------------

class Ring:
    def __init__(self, count, cfg_sel=2, enable_link=True, seq_base=0x1234):
        self.group = rpp.group_of(cfg_sel, count)
        self.tiles = self.group.tiles
        self.cfg = self.tiles[0].cfg
        self.one = rpp.OneTile(cfg_sel, 16)
        self.index = 0
        self.rng = random.Random(count * 31 + cfg_sel)
        self.next_image = IMAGE
        self.next_store = STORE
        for tile, model in enumerate(self.tiles):
            for name, value in (("CMD_BASE_LO", RING), ("CMD_SIZE", 8), ("CPL_BASE_LO", CPL)):
                model.write_reg(rm.REG[name], value)
            model.write_reg(rpp.REG["TILE"], tile | (count << 8))
            model.write_reg(rpp.REG["SEQ_BASE"], seq_base)
            if enable_link:
                model.write_reg(rpp.REG["LINK_CTRL"], 1)
            model.write_reg(rm.REG["CTRL"], rm.CTRL_ENABLE)

    def run(self, *lines, reference=True):
        """The same lines on every tile and on the reference; the records of each tile."""
        for line in lines:
            data = rp_asm.assemble_bytes(line)
            for model in self.tiles:
                model.ct.write(model.descriptor_addr(self.index), data)
            self.index += 1
        for model in self.tiles:
            model.write_reg(rm.REG["CMD_PROD"], self.index)
        if reference:
            for line in lines:
                self.one.run(self.reference_line(line))
        return [[(r["status"], r["detail"]) for r in model.records[-len(lines):]] for model in self.tiles]

    def reference_line(self, line):
        fields = rp_asm.assemble(line)
        if fields["opcode"] == rp_asm.OPCODES["basis"]:
            return None
        if fields["opcode"] in (rp_asm.OPCODES["load"], rp_asm.OPCODES["store"]):
            fields["addr"] = fields.get("addr", 0) + 0x4000_0000
        return fields

    def basis(self, number, params, shares, tiles=None):
        table = rpp.partitioned_table(params, shares, tiles)
        for model in self.tiles:
            model.key.write(TABLE + number * 0x10000, table)
        self.one.table(number, params)
        self.shares = shares
        self.params = params
        return self.run(f"basis {number} tbl=0x{TABLE + number * 0x10000:x}", reference=False)

    def image(self, level, polys, p_flag=False):
        params = self.params
        primes = params.q[:level] + (params.p if p_flag else [])
        return [[[self.rng.randrange(q) for _ in range(params.n)] for q in primes] for _ in range(polys)]

    def put(self, image, level, p_flag=False):
        addr = self.next_image
        width = self.cfg.word_bytes
        code = "Q" if width == 8 else "I"
        for tile, model in enumerate(self.tiles):
            at = addr
            for poly in rpp.tile_image(self.params, self.shares, tile, image, level, p_flag):
                for limb in poly:
                    model.ct.write(at, struct.pack(f"<{len(limb)}{code}", *limb))
                    at += len(limb) * width
        at = addr + 0x4000_0000
        for poly in image:
            for limb in poly:
                self.one.model.ct.write(at, struct.pack(f"<{len(limb)}{code}", *limb))
                at += len(limb) * width
        self.next_image += 0x100000
        return addr

    def store_addr(self):
        addr = self.next_store
        self.next_store += 0x100000
        return addr

    def stored(self, tile, addr, polys, limbs):
        model = self.tiles[tile]
        width = self.cfg.word_bytes
        n = self.params.n
        data = model.ct.read(addr, polys * limbs * n * width)
        values = struct.unpack(f"<{len(data) // width}{'Q' if width == 8 else 'I'}", data)
        return [[list(values[(p * limbs + j) * n:(p * limbs + j + 1) * n]) for j in range(limbs)]
                for p in range(polys)]

    def check_against_reference(self, handle, addr):
        """Stored images of every tile against the one-tile handle restricted to the tile's limbs."""
        reference = self.one.model.handles[handle]
        for tile, model in enumerate(self.tiles):
            own = model.handles[handle]
            primes = own.primes
            want = self.one.tile_limbs(handle, primes)
            got = self.stored(tile, addr, own.polys, len(primes))
            assert reference.polys == own.polys
            assert got == want, f"tile {tile} differs from the one-tile result"


def two_q_params(q_count, p_count=0, log_n=10, cfg_sel=2, seed=5):
    word_bits = rm.CONFIGS[cfg_sel].word_bits
    bits = None if word_bits == 64 else 31
    return rt.ParamSet.random(log_n, q_count, p_count, bits=bits, word_bits=word_bits, seed=seed)


# -----------------------------------------------------------------------------
# Table words and the checks of basis
# -----------------------------------------------------------------------------

def test_partition_words():
    shares = rpp.Shares.of([2, 0, 3], [1, 1, 0])
    words = rpp.partition_words(shares)
    assert words[rpp.TBL_PART] == 3 | (3 << 8) | (1 << 16)
    data = b"".join(struct.pack("<Q", words[rpp.TBL_Q_FIRST + i]) for i in range(8))
    assert list(data[:3]) == [0, 2, 2]
    data = b"".join(struct.pack("<Q", words[rpp.TBL_P_FIRST + i]) for i in range(8))
    assert list(data[:3]) == [0, 1, 2]
    assert [list(shares.q_range(t)) for t in range(3)] == [[0, 1], [], [2, 3, 4]]
    assert shares.owner(4) == 2 and shares.owner(0) == 0


def _basis(count, tile, shares, q_count=5, p_count=2, tiles=None):
    params = two_q_params(q_count, p_count)
    model = rpp.TileModel(2)
    model.write_reg(rpp.REG["TILE"], tile | (count << 8))
    words = list(struct.unpack(f"<{rt.TBL_WORDS}Q", rpp.partitioned_table(params, shares, tiles)))
    try:
        return rpp.read_partition(words, q_count, p_count, tile, count)
    except rm.CheckFailed as failure:
        return failure.detail


def test_basis_checks():
    good = rpp.Shares.of([2, 3], [1, 1])
    assert isinstance(_basis(2, 0, good), rpp.PartInfo)
    assert _basis(3, 0, good) == rm.INV_SET                         # T differs from TILE.COUNT
    assert _basis(2, 0, good, tiles=3) == rm.INV_SET
    assert _basis(2, 0, rpp.Shares(5, 2, (1, 3), (0, 1))) == rm.INV_SET     # tile 0 not from q_0
    assert _basis(2, 0, rpp.Shares(5, 2, (0, 3), (1, 2))) == rm.INV_SET     # tile 0 not from p_0
    assert isinstance(_basis(2, 1, rpp.Shares(5, 2, (0, 3), (1, 2))), rpp.PartInfo)
    assert _basis(2, 0, rpp.Shares(5, 2, (0, 6), (0, 1))) == rm.INV_SET     # beyond Q
    assert _basis(2, 1, rpp.Shares(5, 2, (0, 3), (0, 3))) == rm.INV_SET     # P share backwards
    assert _basis(2, 0, rpp.Shares(5, 2, (0, 3), (0, 1), largest_q=2)) == rm.INV_SET
    assert _basis(2, 0, rpp.Shares(5, 2, (0, 3), (0, 1), largest_q=6)) == rm.INV_SET
    assert _basis(2, 1, rpp.Shares(5, 2, (0, 3), (0, 1), largest_p=0)) == rm.INV_SET
    part = _basis(2, 1, good)
    assert list(part.q_own) == [2, 3, 4] and list(part.p_own) == [1]
    # TILE.INDEX at or above T
    params = two_q_params(5, 2)
    words = list(struct.unpack(f"<{rt.TBL_WORDS}Q", rpp.partitioned_table(params, good)))
    with pytest.raises(rm.CheckFailed):
        rpp.read_partition(words, 5, 2, 2, 2)


def test_basis_on_the_ring():
    ring = Ring(2)
    params = two_q_params(4, 1)
    records = ring.basis(0, params, rpp.Shares.of([1, 3], [0, 1]))
    assert records == [[(rm.OK, 0)], [(rm.OK, 0)]]
    assert all(model.read_reg(rm.REG["SET_VALID"]) == 1 for model in ring.tiles)
    records = ring.basis(1, params, rpp.Shares.of([1, 3], [0, 1]), tiles=3)
    assert records == [[(rm.INVALID, rm.INV_SET)], [(rm.INVALID, rm.INV_SET)]]
    assert all(model.read_reg(rm.REG["SET_VALID"]) == 1 for model in ring.tiles)


# -----------------------------------------------------------------------------
# Limb-wise commands against the one-tile reference
# -----------------------------------------------------------------------------

LIMBWISE = [
    (2, [2, 3], [1, 1], 2),
    (3, [1, 0, 2], [0, 1, 0], 3),
    (4, [2, 1, 0, 2], [1, 0, 0, 1], 5),
]


@pytest.mark.parametrize("count, q_sizes, p_sizes, level", LIMBWISE)
@pytest.mark.parametrize("cfg_sel", [2, 3])
def test_limbwise_against_one_tile(count, q_sizes, p_sizes, level, cfg_sel):
    ring = Ring(count, cfg_sel)
    shares = rpp.Shares.of(q_sizes, p_sizes)
    params = two_q_params(sum(q_sizes), sum(p_sizes), cfg_sel=cfg_sel)
    ring.basis(0, params, shares)
    rows = ring.cfg.rows_per_limb(10)
    for p_flag in (False, True):
        limbs = rpp.check_limbs(shares, level, p_flag)
        span = 2 * limbs * rows
        a = ring.put(ring.image(level, 2, p_flag), level, p_flag)
        b = ring.put(ring.image(level, 2, p_flag), level, p_flag)
        flags = "coef p" if p_flag else "coef"
        lines = [f"load h1 0x{a:x} set=0 level={level} polys=2 {flags} row=0",
                 f"load h2 0x{b:x} set=0 level={level} polys=2 {flags} row={span}",
                 "ntt h1", "ntt h2", f"mul h5 h1 h2 row={2 * span}", f"add h6 h5 h1 row={3 * span}",
                 "sub h6 h6 h2", "mac h6 h1 h2", "mac h6.1 h1.0 h2.1", f"intt h7 h6 row={4 * span}"]
        records = ring.run(*lines)
        assert all(status == rm.OK for tile in records for status, _ in tile), records
        for handle in (1, 5, 6, 7):
            addr = ring.store_addr()
            ring.run(f"store h{handle} 0x{addr:x}")
            ring.check_against_reference(handle, addr)


def test_empty_share_holds_nothing():
    ring = Ring(3)
    shares = rpp.Shares.of([2, 0, 2])
    ring.basis(0, two_q_params(4), shares)
    addr = ring.put(ring.image(4, 1), 4)
    ring.run(f"load h1 0x{addr:x} set=0 level=4 polys=1 coef row=0", "ntt h1")
    assert [model.handles[1].limbs for model in ring.tiles] == [2, 0, 2]
    store = ring.store_addr()
    records = ring.run(f"store h1 0x{store:x}")
    assert records == [[(rm.OK, 0)]] * 3
    ring.check_against_reference(1, store)


# -----------------------------------------------------------------------------
# Rescale: exchanges of the dropped limbs, exact against big integers and the RNS path
# -----------------------------------------------------------------------------

RESCALE = [
    (2, [2, 2], 1), (2, [3, 1], 2), (3, [1, 2, 1], 3), (3, [2, 0, 2], 2), (4, [1, 1, 1, 1], 3),
]


@pytest.mark.parametrize("count, q_sizes, drop", RESCALE)
@pytest.mark.parametrize("eval_domain", [False, True])
def test_rescale_against_one_tile(count, q_sizes, drop, eval_domain):
    ring = Ring(count)
    shares = rpp.Shares.of(q_sizes)
    params = two_q_params(sum(q_sizes), seed=17 + drop)
    ring.basis(0, params, shares)
    level = sum(q_sizes)
    rows = ring.cfg.rows_per_limb(10)
    ran = 0
    for polys in (1, 2, 3):
        limbs = rpp.check_limbs(shares, level)
        src_span = polys * limbs * rows
        image = ring.image(level, polys)
        if eval_domain:
            image = [[rm.ntt_forward(limb, q, params.psi[i]) for i, (limb, q) in enumerate(zip(poly, params.q))]
                     for poly in image]
        addr = ring.put(image, level)
        domain = "eval" if eval_domain else "coef"
        dst_row = src_span
        scratch_row = dst_row + polys * min(level - drop, shares.stated_q) * rows
        short = min(level, shares.stated_q)
        scratch = polys * (short + drop - (0 if eval_domain else 1) + drop)
        if scratch_row + scratch * rows > ring.cfg.rows:
            continue
        ran += 1
        records = ring.run(f"load h1 0x{addr:x} set=0 level={level} polys={polys} {domain} row=0",
                           f"rescale h2 h1 row={dst_row} scratch=h3@{scratch_row} drop={drop}")
        assert all(r == (rm.OK, 0) for tile in records for r in tile), records
        reference = ring.one.model.scale_log[-1]
        for exact, rns in zip(reference["results"], reference["rns"]):
            kept = params.q[:level - drop]
            assert rm.residues(exact.values, kept) == rns
        store = ring.store_addr()
        ring.run(f"store h2 0x{store:x}")
        ring.check_against_reference(2, store)
    assert ran >= 2


def test_rescale_checks_use_the_largest_share():
    ring = Ring(2)
    shares = rpp.Shares.of([3, 1])
    ring.basis(0, two_q_params(4), shares)
    rows = ring.cfg.rows_per_limb(10)
    last = ring.cfg.rows
    addr = ring.put(ring.image(4, 1), 4)
    ring.run(f"load h1 0x{addr:x} set=0 level=4 polys=1 coef row=0", reference=False)
    # dst of l' = min(3, 3) limbs; the scratch holds c (l' + d - 1) + d c limbs
    scratch = 3 + 1
    records = ring.run(f"rescale h2 h1 row={last - 3 * rows} scratch=h3@{last - 6 * rows - scratch * rows}",
                       reference=False)
    assert records == [[(rm.OK, 0)]] * 2
    records = ring.run(f"rescale h2 h1 row={last - 2 * rows} scratch=h3@{4 * rows}", reference=False)
    assert records == [[(rm.INVALID, rm.INV_REGION)]] * 2
    records = ring.run(f"rescale h2 h1 row={8 * rows} scratch=h3@{last - (scratch - 1) * rows}", reference=False)
    assert records == [[(rm.INVALID, rm.INV_REGION)]] * 2
    # tile 1 holds one limb, but the source region is checked at three
    records = ring.run(f"rescale h2 h1 row={2 * rows} scratch=h3@{16 * rows}", reference=False)
    assert records == [[(rm.INVALID, rm.INV_OVERLAP)]] * 2


def test_refused_commands():
    ring = Ring(2)
    params = rt.ParamSet.random(10, 4, 2, seed=3, a_count=2)
    shares = rpp.Shares.of([2, 2], [1, 1])
    ring.basis(0, params, shares)
    addr = ring.put(ring.image(4, 2), 4)
    ring.run(f"load h1 0x{addr:x} set=0 level=4 polys=2 coef row=0", reference=False)
    lines = ["modup h2 h1 row=256 tbl=0x900000 scratch=h3@512", "moddown h2 h1 row=256 scratch=h3@512",
             "tqscale h2 h1 row=256 t=0 scratch=h3@512", "modup h2 h1 row=256 tbl=0x900000 int e=20 scratch=h3@512",
             "tqscale h2 h1 row=256 tbl=0x900000 int t=0 scratch=h3@512",
             "ksw h2 h1 key=0x4000 dnum=2 g=1 w=1 scratch=h3@512",
             "auto h2 h1 key=0x4000 dnum=2 g=1 w=1 k=3 scratch=h3@512",
             "hoist h2 h1 row=256 key=0x4000 dnum=2 scratch=h3@512",
             "hrot h2 h1 h1 row=256 key=0x4000 g=1 w=1 k=3 scratch=h3@512",
             f"load h4 0x{addr:x} set=0 level=2 polys=1 aux row=768"]
    records = ring.run(*lines, reference=False)
    for tile in records:
        assert tile == [(rm.INVALID, rm.INV_SHAPE)] * len(lines), tile


def test_link_not_enabled():
    ring = Ring(2, enable_link=False)
    ring.basis(0, two_q_params(3), rpp.Shares.of([2, 1]))
    addr = ring.put(ring.image(3, 1), 3)
    records = ring.run(f"load h1 0x{addr:x} set=0 level=3 polys=1 coef row=0", "ntt h1", "intt h1",
                       "rescale h2 h1 row=256 scratch=h3@512", reference=False)
    for tile in records:
        assert tile == [(rm.OK, 0), (rm.OK, 0), (rm.OK, 0), (rpp.LINK_ERROR, 0)]
    assert all(model.handles[2].poison[0] and model.handles[3] is None for model in ring.tiles)


@pytest.mark.parametrize("bad, statuses", [(1, [rm.OK, rm.POISONED, rm.OK]),
                                           (2, [rm.POISONED, rm.POISONED, rm.POISONED])])
def test_poison_on_one_tile(bad, statuses):
    """A poisoned source poisons its own tile; on the owner of the dropped prime it poisons every tile."""
    ring = Ring(3)
    ring.basis(0, two_q_params(4), rpp.Shares.of([1, 2, 1]))
    addr = ring.put(ring.image(4, 1), 4)
    ring.tiles[bad].ct.read_errors.append((addr, addr + 64))
    records = ring.run(f"load h1 0x{addr:x} set=0 level=4 polys=1 coef row=0",
                       "rescale h2 h1 row=256 scratch=h3@512")
    assert [tile[0][0] for tile in records] == [rm.OK if t != bad else rm.MEM_ERROR for t in range(3)]
    assert [tile[1][0] for tile in records] == statuses
    store = ring.store_addr()
    records = ring.run(f"store h2 0x{store:x}")
    for tile, status in enumerate(statuses):
        assert records[tile] == [(status, 0)]
        if status == rm.OK:
            model = ring.tiles[tile]
            primes = model.handles[2].primes
            assert ring.stored(tile, store, 1, len(primes)) == ring.one.tile_limbs(2, primes)


def test_halt_at_and_sequence():
    ring = Ring(2, seq_base=0xFFFE)
    ring.basis(0, two_q_params(2), rpp.Shares.of([1, 1]))
    for model in ring.tiles:
        model.write_reg(rpp.REG["HALT_AT"], 4)
        model.write_reg(rm.REG["CTRL"], rm.CTRL_ENABLE | rpp.CTRL_HALT_AT)
    ring.run("fence", "fence", "fence", "fence", reference=False)
    assert [model.retired for model in ring.tiles] == [4, 4]
    assert [model.read_reg(rpp.REG["SEQ_NEXT"]) for model in ring.tiles] == [2, 2]
    for model in ring.tiles:
        model.write_reg(rm.REG["CTRL"], rm.CTRL_ENABLE)
    assert [model.retired for model in ring.tiles] == [5, 5]
    assert ring.tiles[0].sequence[1] == (0xFFFF, rpp.descriptor_tag(rp_asm.assemble_bytes("fence")))
    assert ring.tiles[0].sequence[2][0] == 0


def test_descriptor_tag():
    data = bytes(range(64))
    tag = 0
    for index in range(32):
        tag ^= data[2 * index] | (data[2 * index + 1] << 8)
    assert rpp.descriptor_tag(data) == tag
