# =============================================================================
# test_behz_model.py : integer-only forms, tables and checks of the model
# =============================================================================

import random
import struct

import pytest

import rp_asm
import rp_behz as rb
import rp_model as rm
import rp_tables as rt
from rp_behz import behz_set, modup_inputs, tqscale_inputs, tqscale_limit

RING = 0x1000
CPL = 0x8000
TABLE = 0x100000
INT_TABLE = 0x600000
IMAGE = 0x1000000

OK, INVALID, MEM_ERROR, POISONED = rm.OK, rm.INVALID, rm.MEM_ERROR, rm.POISONED

# -----------------------------------------------------------------------------
# Formulas against the bounds
# -----------------------------------------------------------------------------

SHAPES = [(1, 2), (2, 3), (6, 7)]


@pytest.mark.parametrize("word_bits", [64, 32])
@pytest.mark.parametrize("level,a_count", SHAPES)
@pytest.mark.parametrize("e", [16, 32])
def test_modup_formula_against_bounds(word_bits, level, a_count, e):
    params = behz_set(level, a_count, word_bits, seed=level * 10 + a_count)
    rng = random.Random(level * 100 + e)
    words = params.modup_int_words(level, e)
    offsets = set()
    for label, x in modup_inputs(params, level, rng):
        residues = [x % q for q in params.q[:level]]
        out = rb.behz_modup(residues, params.q[:level], params.a, e)
        offsets.add(rb.behz_modup_check(residues, params.q[:level], params.a, e, out))
        assert out == rb.behz_modup_table(residues, params.q[:level], params.a, e, words, word_bits), label
    assert 0 in offsets


@pytest.mark.parametrize("word_bits", [64, 32])
@pytest.mark.parametrize("level,a_count", SHAPES)
def test_tqscale_formula_against_bounds(word_bits, level, a_count):
    params = behz_set(level, a_count, word_bits, seed=level * 10 + a_count)
    rng = random.Random(level * 7 + a_count)
    words = params.tqscale_int_words()
    modulus = params.q_product * rt.product(params.a)
    offsets = set()
    for label, x in tqscale_inputs(params, rng):
        xq = [x % q for q in params.q]
        xa = [x % a for a in params.a]
        out = rb.behz_tqscale(xq, xa, params.q, params.a, params.t)
        offset = rb.behz_tqscale_check(xq, xa, params.q, params.a, params.t, out)
        assert offset is not None, label
        offsets.add(offset)
        assert out == rb.behz_tqscale_table(xq, xa, params.q, params.a, words, word_bits), label
        # the result is E itself, floor(t X / Q) - u with 0 <= u < L
        value = rb.behz_tqscale_value(xq, xa, params.q, params.a, params.t)
        floor = params.t * rm.centered(x, modulus) // params.q_product
        assert floor - len(params.q) < value <= floor, label
    assert offsets <= set(range(-len(params.q), 1))


def test_modup_offsets_reach_both_sides():
    """c' lies in [-Q_l / 2, Q_l (1/2 + l / m~)), so it takes x_c and x_c + Q_l and never x_c - Q_l."""
    params = behz_set(6, 7, seed=3)
    rng = random.Random(11)
    big_q = params.q_product
    reach = 6 * big_q >> 16
    seen = set()
    for _ in range(400):
        x = (big_q // 2 + rng.randrange(-reach, reach)) % big_q
        residues = [x % q for q in params.q]
        seen.add(rb.behz_modup_check(residues, params.q, params.a, 16,
                                     rb.behz_modup(residues, params.q, params.a, 16)))
    assert seen == {0, 1}


def test_checks_catch_wrong_results():
    params = behz_set(2, 3, seed=5)
    q, a = params.q, params.a
    x = params.q_product // 3
    residues = [x % prime for prime in q]
    out = rb.behz_modup(residues, q, a, 32)
    bad = [(out[0] + 1) % a[0]] + out[1:]
    with pytest.raises(rb.BehzCheckError):
        rb.behz_modup_check(residues, q, a, 32, bad)
    # two multiples of Q_l away is congruent but too large
    shifted = [(value + 2 * params.q_product) % prime for value, prime in zip(out, a)]
    with pytest.raises(rb.BehzCheckError):
        rb.behz_modup_check(residues, q, a, 32, shifted)

    xq = [x % prime for prime in q]
    xa = [x % prime for prime in a]
    result = rb.behz_tqscale(xq, xa, q, a, params.t)
    offset = rb.behz_tqscale_check(xq, xa, q, a, params.t, result)
    for delta in (1 - offset, -len(q) - 1 - offset):
        with pytest.raises(rb.BehzCheckError):
            rb.behz_tqscale_check(xq, xa, q, a, params.t, [(r + delta) % prime for r, prime in zip(result, q)])


def test_tqscale_check_outside_the_bound():
    params = behz_set(2, 3, seed=5)
    x = tqscale_limit(params) * 4
    xq = [x % q for q in params.q]
    xa = [x % a for a in params.a]
    assert rb.behz_tqscale_check(xq, xa, params.q, params.a, params.t, [0, 0]) is None


def test_uncentred_r_breaks_the_modup_bound():
    """r in [0, m~) instead of the centred one gives c' beyond Q_l (1/2 + l / m~) for some x."""
    params = behz_set(2, 3, seed=5)
    q, a, e = params.q, params.a, 16
    big_q, lift = params.q_product, 1 << e
    rng = random.Random(2)
    failed = 0
    for _ in range(200):
        x = rng.randrange(big_q)
        residues = [x % prime for prime in q]
        lifted = sum((r * lift * pow(big_q // p, -1, p) % p) * (big_q // p) for r, p in zip(residues, q))
        r = -lifted * pow(big_q, -1, lift) % lift
        wrong = (lifted + r * big_q) // lift
        try:
            rb.behz_modup_check(residues, q, a, e, [wrong % prime for prime in a])
        except rb.BehzCheckError:
            failed += 1
    assert failed > 0


# -----------------------------------------------------------------------------
# Tables and descriptors
# -----------------------------------------------------------------------------

def test_table_with_auxiliary_base():
    params = rt.ParamSet.random(11, 3, 2, bits=[40, 50, 60, 35, 59, 58, 57, 56], t=65537, seed=3, a_count=3)
    words = params.words()
    assert words[0] == 11 | (3 << 8) | (2 << 16) | (3 << 24)
    radix = 1 << 64
    for j, prime in enumerate(params.a):
        index = 3 + 2 + j
        assert words[rt.TBL_PRIME + index] == prime
        assert words[rt.TBL_QINV + index] == (-pow(prime, -1, radix)) % radix
        assert words[rt.TBL_R2 + index] == radix * radix % prime
        assert words[rt.TBL_HALF + index] == pow(2, -1, prime) * radix % prime
        psi = params.psi[index]
        assert words[rt.TBL_SEED + 32 * index] == psi * radix % prime
        assert words[rt.TBL_SEED + 32 * index + rt.TBL_SEED_INV] == pow(psi, -1, prime) * radix % prime
        rho = (1 << 128) // prime
        assert words[rt.TBL_RECIP + 2 * index] | (words[rt.TBL_RECIP + 2 * index + 1] << 64) == rho
    assert rt.header_word(12, 4, 2, 7) >> 24 == 7


@pytest.mark.parametrize("word_bits", [64, 32])
def test_integer_table_sizes(word_bits):
    params = behz_set(3, 4, word_bits)
    for level in (1, 3):
        assert len(params.modup_int_words(level, 20)) == 256 + (4 + 1) * level
    words = params.tqscale_int_words()
    assert len(words) == rt.CONV_SK_WORD + 256 + (3 + 1) * (4 - 1)
    data = params.tqscale_int_bytes()
    assert len(data) % 64 == 0
    assert struct.unpack_from("<Q", data, 16384 + 8 * 192)[0] == words[rt.CONV_SK_WORD + 192]
    assert all(word < (1 << word_bits) for word in words + params.modup_int_words(3, 32))
    # target 0 of modup int: the plain [-q_s^-1] mod 2^e
    lift = 1 << 17
    table = params.modup_int_words(2, 17)
    assert all(table[256 + s] * q % lift == lift - 1 for s, q in enumerate(params.q[:2]))


def test_assembler_int_fields():
    fields = rp_asm.assemble("modup h4 h3 row=0 tbl=0x2000 int e=32 scratch=h5@100")
    words = struct.unpack("<8Q", rp_asm.encode(fields))
    assert (words[0] >> 62) & 1 == 1 and (words[0] >> 61) & 1 == 0
    assert (words[3] >> 16) & 0xFF == 32
    load = struct.unpack("<8Q", rp_asm.assemble_bytes("load h1 0x40 set=2 level=3 aux polys=2"))[0]
    assert (load >> 61) & 1 == 1 and (load >> 57) & 1 == 0
    load_p = struct.unpack("<8Q", rp_asm.assemble_bytes("load h1 0x40 set=2 level=3 p polys=2"))[0]
    assert (load_p >> 57) & 1 == 1 and (load_p >> 61) & 1 == 0
    for line in ("load h1 0x40 set=2 level=3 aux polys=2 row=8", "modup h4 h3 row=0 tbl=0x2000 int e=16",
                 "tqscale h4 h3 row=5 tbl=0x40 int t=3 scratch=h9@7", "add h1 h2 h3 int", "fence int"):
        data = rp_asm.assemble_bytes(line)
        text = rp_asm.disassemble(data)
        assert rp_asm.assemble_bytes(text) == data, (line, text)
        assert (" int" in text) == (" int" in line) and (" aux" in text) == (" aux" in line)


# -----------------------------------------------------------------------------
# The model
# -----------------------------------------------------------------------------

class BehzBench:
    def __init__(self, params, cfg_sel=2, polys=1, number=0):
        self.model = rm.Model(cfg_sel)
        self.cfg = self.model.cfg
        self.params = params
        self.polys = polys
        self.number = number
        self.index = 0
        self.row = 0
        self.rows_limb = self.cfg.rows_per_limb(params.log_n)
        for name, value in (("CMD_BASE_LO", RING), ("CMD_SIZE", 6), ("CPL_BASE_LO", CPL)):
            self.model.write_reg(rm.REG[name], value)
        self.model.write_reg(rm.REG["CTRL"], rm.CTRL_ENABLE)
        self.model.key.write(TABLE, params.to_bytes())
        assert self.run(f"basis {number} tbl=0x{TABLE:x}") == (OK, 0)

    def run(self, line):
        self.model.ct.write(self.model.descriptor_addr(self.index), rp_asm.assemble_bytes(line))
        self.index += 1
        self.model.write_reg(rm.REG["CMD_PROD"], self.index)
        record = self.model.records[-1]
        return record["status"], record["detail"]

    def take(self, limbs):
        base = self.row
        self.row += limbs * self.rows_limb
        return base

    def load(self, handle, level, ext, columns, eval_domain=False):
        """columns[poly]: one integer per coefficient, stored as its residues."""
        primes = self.model._handle_primes(self.model.sets[self.number], level, ext)
        width = self.cfg.word_bytes
        data = b""
        for column in columns:
            for prime in primes:
                limb = [x % prime for x in column]
                if eval_domain:
                    limb = rm.ntt_forward(limb, prime, self.params.psi[self.params.primes.index(prime)])
                data += struct.pack(f"<{len(limb)}{'Q' if width == 8 else 'I'}", *limb)
        addr = IMAGE + handle * 0x100000
        self.model.ct.write(addr, data)
        token = {rm.EXT_NONE: "", rm.EXT_P: " p", rm.EXT_A: " aux"}[ext]
        row = self.take(len(columns) * len(primes))
        return self.run(f"load h{handle} 0x{addr:x} set={self.number} level={level} polys={len(columns)} "
                        f"{'eval' if eval_domain else 'coef'}{token} row={row}")

    def coefficients(self, handle):
        handle_state = self.model.handles[handle]
        out = []
        for poly in self.model.handle_values(handle):
            limbs = []
            for (values, known), prime in zip(poly, handle_state.primes):
                assert known.all()
                if handle_state.eval:
                    values = rm.ntt_inverse(values, prime, self.params.psi[self.params.primes.index(prime)])
                limbs.append(values)
            out.append(limbs)
        return out


def columns_of(values, n, rng, modulus):
    column = list(values)[:n]
    return column + [rng.randrange(modulus) for _ in range(n - len(column))]


@pytest.mark.parametrize("eval_domain", [False, True])
@pytest.mark.parametrize("cfg_sel", [2, 3])
def test_model_modup_int(cfg_sel, eval_domain):
    word_bits = rm.CONFIGS[cfg_sel].word_bits
    params = behz_set(3, 4, word_bits, p_count=2, seed=21)
    bench = BehzBench(params, cfg_sel, polys=2)
    rng = random.Random(4)
    for level, e in ((1, 16), (3, 32), (2, 23)):
        bench.row = 0
        big_q = params.level_product(level)
        inputs = [columns_of([x for _, x in modup_inputs(params, level, rng, 0)], params.n, rng, big_q),
                  columns_of([], params.n, rng, big_q)]
        assert bench.load(1, level, rm.EXT_NONE, inputs, eval_domain) == (OK, 0)
        bench.model.key.write(INT_TABLE, params.modup_int_bytes(level, e))
        row = bench.take(2 * (level + 4))
        scratch = bench.take(2 * level)
        assert bench.run(f"modup h2 h1 row={row} tbl=0x{INT_TABLE:x} int e={e} scratch=h3@{scratch}") == (OK, 0)
        handle = bench.model.handles[2]
        assert (handle.level, handle.ext, handle.eval, handle.polys) == (level, rm.EXT_A, eval_domain, 2)
        assert handle.primes == params.q[:level] + params.a
        assert bench.model.handles[3] is None
        got = bench.coefficients(2)
        for poly, column in enumerate(inputs):
            for index, x in enumerate(column):
                residues = [x % q for q in params.q[:level]]
                expected = residues + rb.behz_modup(residues, params.q[:level], params.a, e)
                observed = [limb[index] for limb in got[poly]]
                assert observed == expected, (level, e, poly, index)
                rb.behz_modup_check(residues, params.q[:level], params.a, e, observed[level:])


@pytest.mark.parametrize("eval_domain", [False, True])
@pytest.mark.parametrize("cfg_sel", [2, 3])
def test_model_tqscale_int(cfg_sel, eval_domain):
    word_bits = rm.CONFIGS[cfg_sel].word_bits
    params = behz_set(3, 4, word_bits, p_count=2, seed=22)
    bench = BehzBench(params, cfg_sel, polys=1)
    rng = random.Random(5)
    modulus = params.q_product * rt.product(params.a)
    limit = tqscale_limit(params)
    column = [x % modulus for _, x in tqscale_inputs(params, rng, 0)]
    column += [rng.randrange(-limit, limit) % modulus for _ in range(params.n - len(column))]
    assert bench.load(1, 3, rm.EXT_A, [column], eval_domain) == (OK, 0)
    bench.model.key.write(INT_TABLE, params.tqscale_int_bytes())
    row = bench.take(3)
    scratch = bench.take(3 + 2 * 4)
    assert bench.run(f"tqscale h2 h1 row={row} tbl=0x{INT_TABLE:x} int t={params.t} scratch=h3@{scratch}") == (OK, 0)
    handle = bench.model.handles[2]
    assert (handle.level, handle.ext, handle.eval) == (3, rm.EXT_NONE, eval_domain)
    got = bench.coefficients(2)[0]
    for index, x in enumerate(column):
        xq = [x % q for q in params.q]
        xa = [x % a for a in params.a]
        observed = [limb[index] for limb in got]
        assert observed == rb.behz_tqscale(xq, xa, params.q, params.a, params.t), index
        assert rb.behz_tqscale_check(xq, xa, params.q, params.a, params.t, observed) is not None


def test_model_a_handles_like_the_others():
    params = behz_set(2, 3, word_bits=32, p_count=2, seed=23)
    bench = BehzBench(params, 3, polys=2)
    rng = random.Random(6)
    modulus = params.q_product * rt.product(params.a)
    inputs = [columns_of([], params.n, rng, modulus) for _ in range(2)]
    assert bench.load(1, 2, rm.EXT_A, inputs) == (OK, 0)
    assert bench.model.handles[1].limbs == 2 + 3
    assert bench.load(2, 2, rm.EXT_A, inputs) == (OK, 0)
    assert bench.load(3, 2, rm.EXT_P, inputs) == (OK, 0)

    # store of the image as loaded
    assert bench.run("store h1 0x3000000") == (OK, 0)
    size = bench.model.image_size(1)
    assert bench.model.ct.read(0x3000000, size) == bench.model.ct.read(IMAGE + 0x100000, size)

    # ntt and intt keep the extension, and intt undoes ntt
    row = bench.take(2 * 5)
    assert bench.run(f"ntt h4 h1 row={row}") == (OK, 0)
    assert bench.model.handles[4].ext == rm.EXT_A and bench.model.handles[4].eval
    assert bench.run("intt h4 h4") == (OK, 0)
    assert bench.coefficients(4) == bench.coefficients(1)

    # element-wise on A handles, and refusals against P handles
    sum_row = bench.take(2 * 5)
    assert bench.run(f"add h5 h1 h2 row={sum_row}") == (OK, 0)
    assert bench.model.handles[5].ext == rm.EXT_A
    first, second = bench.coefficients(1), bench.coefficients(2)
    total = bench.coefficients(5)
    for poly in range(2):
        for limb, prime in enumerate(params.q[:2] + params.a):
            assert total[poly][limb] == [(x + y) % prime for x, y in zip(first[poly][limb], second[poly][limb])]
    assert bench.run(f"sub h6 h1 h3 row={sum_row}") == (INVALID, rm.INV_SHAPE)
    assert bench.run("add h3 h1 h2") == (INVALID, rm.INV_SHAPE)
    assert bench.run("ntt h3 h1") == (INVALID, rm.INV_SHAPE)
    assert bench.run(f"ntt h7 h1 row={row}") == (OK, 0)
    assert bench.run(f"ntt h8 h2 row={sum_row}") == (OK, 0)
    assert bench.run(f"mul h9 h7 h8 row={bench.take(10)}") == (OK, 0)
    assert bench.run("mac h9 h7 h8") == (OK, 0)
    assert bench.model.handles[9].primes == params.q[:2] + params.a


def test_model_checks():
    params = behz_set(2, 3, p_count=2, seed=24)
    bench = BehzBench(params, 2)
    rng = random.Random(8)
    plain = rt.ParamSet.random(10, 2, 2, bits=58, t=65537, seed=25)
    bench.model.key.write(TABLE + 0x10000, plain.to_bytes())
    assert bench.run(f"basis 1 tbl=0x{TABLE + 0x10000:x}") == (OK, 0)
    column = [columns_of([], params.n, rng, params.q_product)]
    wide = [columns_of([], params.n, rng, params.q_product * rt.product(params.a))]
    assert bench.load(1, 2, rm.EXT_NONE, column) == (OK, 0)
    assert bench.load(2, 2, rm.EXT_A, wide) == (OK, 0)
    assert bench.load(3, 2, rm.EXT_P, wide) == (OK, 0)
    assert bench.load(4, 1, rm.EXT_NONE, column) == (OK, 0)
    tbl = f"tbl=0x{INT_TABLE:x}"
    row, scratch = 1600, 1800
    modup = f"row={row} {tbl} scratch=h20@{scratch}"

    # load: A only on a set with an auxiliary base, code 3 never
    assert bench.run("load h10 0x0 set=1 level=1 aux") == (INVALID, rm.INV_SHAPE)
    assert bench.run("load h10 0x0 set=0 level=1 p_present=1 ext_high=1") == (INVALID, rm.INV_SHAPE)
    assert bench.run("load h10 0x0 set=0 level=3 aux") == (INVALID, rm.INV_LEVEL)
    assert bench.run("load h10 0x8 set=0 level=1 aux") == (INVALID, rm.INV_ALIGN)

    # the int flag on every other opcode
    for line in ("add h10 h1 h1 row=900", "load h10 0x0 set=0 level=1", "store h1 0x0", "fence",
                 f"basis 2 tbl=0x{TABLE:x}", "ntt h10 h1 row=900", f"moddown h10 h3 row={row}",
                 f"rescale h10 h1 row={row}", f"ksw h10 h1 row={row} key=0x0 dnum=1 g=1 w=1",
                 f"hoist h10 h1 row={row} key=0x0 dnum=1"):
        assert bench.run(line + " int") == (INVALID, rm.INV_OPCODE), line

    # modup int, in the order of its checks
    assert bench.run(f"modup h10 h30 {modup} int e=16") == (INVALID, rm.INV_HANDLE)
    assert bench.run(f"modup h10 h2 {modup} int e=0") == (INVALID, rm.INV_SHAPE)
    assert bench.run(f"modup h10 h3 {modup} int e=16") == (INVALID, rm.INV_SHAPE)
    for e in (0, 15, 33, 255):
        assert bench.run(f"modup h10 h1 {modup} int e={e}") == (INVALID, rm.INV_EXP)
    assert bench.run(f"modup h10 h1 row={row} tbl=0x{INT_TABLE + 8:x} int e=15") == (INVALID, rm.INV_EXP)
    assert bench.run(f"modup h10 h1 row={row} tbl=0x{INT_TABLE + 8:x} int e=16") == (INVALID, rm.INV_ALIGN)
    assert bench.run(f"modup h10 h1 row=2040 {tbl} int e=16") == (INVALID, rm.INV_REGION)
    assert bench.run(f"modup h10 h1 row=0 {tbl} int e=16") == (INVALID, rm.INV_OVERLAP)

    # a set without an auxiliary base
    other = rt.ParamSet.random(10, 2, 2, bits=58, t=65537, seed=25)
    image = [[x % q for x in column[0]] for q in other.q]
    bench.model.ct.write(0x5000000, b"".join(struct.pack(f"<{params.n}Q", *limb) for limb in image))
    assert bench.run("load h11 0x5000000 set=1 level=2 row=1200") == (OK, 0)
    assert bench.run(f"modup h10 h11 {modup} int e=16") == (INVALID, rm.INV_SHAPE)
    assert bench.run(f"tqscale h10 h11 {modup} int t=65537") == (INVALID, rm.INV_SHAPE)

    # tqscale int
    tq = f"row={row} {tbl} scratch=h20@{scratch}"
    assert bench.run(f"tqscale h10 h2 {tq} int t=3") == (INVALID, rm.INV_T)
    assert bench.run(f"tqscale h10 h1 {tq} int t=65537") == (INVALID, rm.INV_SHAPE)
    assert bench.run(f"tqscale h10 h3 {tq} int t=65537") == (INVALID, rm.INV_SHAPE)
    assert bench.run(f"load h12 0x0 set=0 level=1 aux row=1300") == (OK, 0)
    assert bench.run(f"tqscale h10 h12 {tq} int t=65537") == (INVALID, rm.INV_LEVEL)
    assert bench.run(f"tqscale h10 h2 row={row} tbl=0x{INT_TABLE + 32:x} int t=65537") == (INVALID, rm.INV_ALIGN)
    # coefficient-domain scratch is c k_a limbs
    assert bench.run(f"tqscale h10 h2 row={row} {tbl} scratch=h20@{2048 - 3 * 2 + 1} int t=65537") == (
        INVALID, rm.INV_REGION)
    assert bench.run(f"tqscale h10 h2 row={row} {tbl} scratch=h2@{scratch} int t=65537") == (
        INVALID, rm.INV_OVERLAP)

    # the HPS forms and the key switches refuse A handles
    assert bench.run(f"modup h10 h2 {modup}") == (INVALID, rm.INV_SHAPE)
    assert bench.run(f"moddown h10 h2 {modup}") == (INVALID, rm.INV_SHAPE)
    assert bench.run(f"tqscale h10 h2 {tq} t=65537") == (INVALID, rm.INV_SHAPE)
    assert bench.run(f"rescale h10 h2 {modup}") == (INVALID, rm.INV_SHAPE)
    assert bench.run(f"ksw h10 h2 row={row} key=0x0 dnum=1 g=1 w=1 scratch=h20@{scratch}") == (
        INVALID, rm.INV_SHAPE)
    assert bench.run(f"hoist h10 h2 row={row} key=0x0 dnum=1 scratch=h20@{scratch}") == (INVALID, rm.INV_SHAPE)
    assert bench.run(f"auto h10 h2 row={row} key=0x0 dnum=1 g=1 w=1 k=3 scratch=h20@{scratch}") == (
        INVALID, rm.INV_SHAPE)


def test_model_basis_auxiliary_counts():
    bench = BehzBench(behz_set(2, 3, p_count=2, seed=26), 2)
    # SET_INFO carries k_a in [31:24]
    assert bench.model.read_reg(rm.REG["SET_INFO"]) == 10 | (2 << 8) | (2 << 16) | (3 << 24)
    for q_count, p_count, a_count, expected in ((2, 2, 1, (INVALID, rm.INV_SET)), (8, 6, 2, (OK, 0)),
                                                (8, 6, 3, (INVALID, rm.INV_SET)), (2, 0, 14, (OK, 0)),
                                                (1, 0, 16, (INVALID, rm.INV_SET))):
        addr = TABLE + 0x40000
        bench.model.key.write(addr, rt.table_bytes([rt.header_word(10, q_count, p_count, a_count)]))
        assert bench.run(f"basis 3 tbl=0x{addr:x}") == expected, (q_count, p_count, a_count)
        assert bool(bench.model.read_reg(rm.REG["SET_VALID"]) & 8) == (expected[0] == OK)


def test_model_int_errors_and_poison():
    params = behz_set(2, 3, p_count=1, seed=27)
    bench = BehzBench(params, 2)
    rng = random.Random(9)
    column = [columns_of([], params.n, rng, params.q_product)]
    wide = [columns_of([], params.n, rng, params.q_product * rt.product(params.a))]
    assert bench.load(1, 2, rm.EXT_NONE, column) == (OK, 0)
    assert bench.load(2, 2, rm.EXT_A, wide) == (OK, 0)
    bench.model.key.write(INT_TABLE, params.modup_int_bytes(2, 20))
    bench.model.key.write(INT_TABLE + 0x100000, params.tqscale_int_bytes())

    # a read error in the last beat of the modup table
    words = 256 + 4 * 2
    bench.model.key.read_errors.append((INT_TABLE + 8 * (words - 1), INT_TABLE + 8 * words))
    assert bench.run(f"modup h10 h1 row=1000 tbl=0x{INT_TABLE:x} int e=20 scratch=h3@1500") == (MEM_ERROR, 0)
    assert bench.model.handles[10].poison == [True] * 3 and bench.model.handles[10].ext == rm.EXT_A
    assert bench.model.handles[3] is None
    bench.model.key.read_errors.clear()

    # only the words read count: the first word after the table
    bench.model.key.read_errors.append((INT_TABLE + 8 * 264, INT_TABLE + 8 * 265))
    assert bench.run(f"modup h10 h1 row=1000 tbl=0x{INT_TABLE:x} int e=20 scratch=h3@1500") == (OK, 0)
    bench.model.key.read_errors.clear()

    # the Shenoy-Kumaresan part of tqscale int
    base = INT_TABLE + 0x100000
    bench.model.key.read_errors.append((base + 16384 + 8 * 256, base + 16384 + 8 * 257))
    assert bench.run(f"tqscale h11 h2 row=1000 tbl=0x{base:x} int t={params.t} scratch=h3@1500") == (MEM_ERROR, 0)
    bench.model.key.read_errors.clear()
    assert bench.run(f"tqscale h11 h2 row=1000 tbl=0x{base:x} int t={params.t} scratch=h3@1500") == (OK, 0)

    # poison: an INVALID modup int poisons a resident destination, which then poisons its reader
    assert bench.run(f"modup h11 h1 row=1000 tbl=0x{INT_TABLE:x} int e=40") == (INVALID, rm.INV_EXP)
    assert bench.run(f"tqscale h12 h11 row=1200 tbl=0x{base:x} int t={params.t} scratch=h3@1500") == (
        INVALID, rm.INV_SHAPE)
    assert bench.run(f"modup h13 h11 row=1200 tbl=0x{INT_TABLE:x} int e=20") == (POISONED, 0)
    assert bench.model.handles[13].poison[0] and bench.model.handles[13].ext == rm.EXT_A
    assert bench.run(f"tqscale h14 h13 row=1600 tbl=0x{base:x} int t={params.t} scratch=h3@1800") == (POISONED, 0)
    assert bench.model.handles[14].poison[0] and bench.model.handles[14].ext == rm.EXT_NONE
