# =============================================================================
# test_model.py : checks of the tables, assembler and reference model
# =============================================================================

import random
import struct

import pytest

import rp_asm
import rp_model as rm
import rp_tables as rt

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

RING = 0x1000
CPL = 0x8000
TABLE = 0x100000


class Bench:
    """The model with its memories and a ring, as a test drives it."""

    def __init__(self, cfg_sel=2, size=6, rns_check=False):
        self.model = rm.Model(cfg_sel, rns_check=rns_check)
        self.cfg = self.model.cfg
        self.index = 0
        for name, value in (("CMD_BASE_LO", RING), ("CMD_SIZE", size), ("CPL_BASE_LO", CPL)):
            self.model.write_reg(rm.REG[name], value)
        self.model.write_reg(rm.REG["CTRL"], rm.CTRL_ENABLE)

    def basis(self, number, params, addr=None):
        addr = TABLE + number * 0x10000 if addr is None else addr
        self.model.key.write(addr, params.to_bytes())
        return self.run(f"basis {number} tbl=0x{addr:x}")

    def run(self, *lines):
        for line in lines:
            data = rp_asm.assemble_bytes(line) if isinstance(line, str) else rp_asm.encode(line)
            self.model.ct.write(self.model.descriptor_addr(self.index), data)
            self.index += 1
        self.model.write_reg(rm.REG["CMD_PROD"], self.index)
        records = self.model.records[-len(lines):]
        return [(r["status"], r["detail"]) for r in records] if len(lines) > 1 else (
            (records[-1]["status"], records[-1]["detail"]) if records else None)

    def put(self, addr, polys):
        width = self.cfg.word_bytes
        fmt = "<%d%s" % (len(polys[0][0]), "Q" if width == 8 else "I")
        for poly in polys:
            for limb in poly:
                self.model.ct.write(addr, struct.pack(fmt, *limb))
                addr += len(limb) * width

    def get(self, addr, polys, limbs, n):
        width = self.cfg.word_bytes
        data = self.model.ct.read(addr, polys * limbs * n * width)
        values = list(struct.unpack("<%d%s" % (len(data) // width, "Q" if width == 8 else "I"), data))
        return [[values[(p * limbs + j) * n:(p * limbs + j + 1) * n] for j in range(limbs)]
                for p in range(polys)]


def random_poly(params, limbs, rng):
    return [[rng.randrange(q) for _ in range(params.n)] for q in limbs]


# -----------------------------------------------------------------------------
# Primes and tables
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("bits,log_n", [(20, 10), (20, 12), (31, 16), (45, 13), (60, 16), (23, 16)])
def test_primes(bits, log_n):
    primes = rt.ntt_primes(bits, log_n, 4, random.Random(bits))
    assert len(set(primes)) == 4
    for q in primes:
        assert q.bit_length() == bits
        assert q % (2 << log_n) == 1
        assert all(pow(w, q - 1, q) == 1 for w in (2, 3, 5))
    # random draws rarely have a large power of two in q - 1
    if bits >= 40:
        twos = [((q - 1) & -(q - 1)).bit_length() - 1 for q in primes]
        assert min(twos) < log_n + 8


def test_primality_cross_check():
    rng = random.Random(5)
    for _ in range(300):
        value = rng.randrange(2, 1 << 20)
        naive = value > 1 and all(value % d for d in range(2, int(value ** 0.5) + 1))
        assert rt.is_prime(value) == naive


def test_roots_and_table():
    params = rt.ParamSet.random(11, 3, 2, bits=[40, 50, 60, 35, 59], t=65537, seed=3)
    words = params.words()
    assert len(words) == rt.TBL_WORDS
    assert words[0] == 11 | (3 << 8) | (2 << 16)
    assert words[1] == 65537
    radix = 1 << 64
    for i, (q, psi) in enumerate(zip(params.primes, params.psi)):
        assert pow(psi, params.n, q) == q - 1
        assert words[64 + i] == q
        assert (words[128 + i] * q) % radix == radix - 1
        assert words[192 + i] == radix * radix % q
        assert words[256 + i] * 2 % q == radix % q
        for m in range(11):
            assert words[512 + 32 * i + m] == pow(psi, 2 ** m, q) * radix % q
            assert words[512 + 32 * i + 16 + m] * words[512 + 32 * i + m] % q == radix * radix % q
    assert len(params.to_bytes()) == 65536


def test_table_w32():
    params = rt.ParamSet.random(12, 2, 1, word_bits=32, seed=9)
    words = params.words()
    wide = {rt.TBL_RECIP + index for index in range(2 * len(params.primes))}
    wide |= {rt.TBL_TQ_THETA + index for index in range(2 * len(params.q))}
    assert all(word < (1 << 32) for index, word in enumerate(words) if index not in wide)
    radix = 1 << 32
    for i, q in enumerate(params.primes):
        assert q.bit_length() <= 31
        assert (words[128 + i] * q) % radix == radix - 1


# -----------------------------------------------------------------------------
# Transforms
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("bits,log_n", [(30, 4), (60, 5), (22, 10), (59, 10)])
def test_transform_matches_loops(bits, log_n):
    rng = random.Random(log_n)
    q = rt.ntt_primes(bits, log_n, 1, rng)[0]
    psi = rt.primitive_root_2n(q, log_n, rng)
    a = [rng.randrange(q) for _ in range(1 << log_n)]
    forward = rm.ntt_forward(a, q, psi)
    assert forward == rm.ntt_forward_literal(a, q, psi)
    assert rm.ntt_inverse(forward, q, psi) == a
    assert rm.ntt_inverse_literal(forward, q, psi) == a


@pytest.mark.parametrize("bits,log_n", [(28, 3), (60, 5), (31, 6), (50, 7)])
def test_transform_is_evaluation(bits, log_n):
    rng = random.Random(bits)
    q = rt.ntt_primes(bits, log_n, 1, rng)[0]
    psi = rt.primitive_root_2n(q, log_n, rng)
    n = 1 << log_n
    a = [rng.randrange(q) for _ in range(n)]
    forward = rm.ntt_forward_literal(a, q, psi)
    for index in range(n):
        point = pow(psi, 2 * rt.bit_reverse(index, log_n) + 1, q)
        assert forward[index] == sum(c * pow(point, k, q) for k, c in enumerate(a)) % q


@pytest.mark.parametrize("bits,log_n", [(30, 3), (60, 4), (31, 6), (45, 8)])
def test_negacyclic_product(bits, log_n):
    rng = random.Random(bits + log_n)
    q = rt.ntt_primes(bits, log_n, 1, rng)[0]
    psi = rt.primitive_root_2n(q, log_n, rng)
    n = 1 << log_n
    a = [rng.randrange(q) for _ in range(n)]
    b = [rng.randrange(q) for _ in range(n)]
    product = rm.ntt_inverse(
        [x * y % q for x, y in zip(rm.ntt_forward(a, q, psi), rm.ntt_forward(b, q, psi))], q, psi)
    assert product == rm.negacyclic_product(a, b, q)


# -----------------------------------------------------------------------------
# Assembler
# -----------------------------------------------------------------------------

EXAMPLES = [
    "basis 2 n=4096 q=6 p=2 tbl=0x100000",
    "load h3 0x200000 set=2 level=6 eval polys=2 p row=0",
    "store h3 0x300000",
    "ntt h3",
    "ntt h4 h3 row=512",
    "intt h3",
    "add h5 h3 h4 row=100",
    "sub h5 h3 h4",
    "mul h5 h3.0 h4.1 row=7",
    "mac h5.1 h3 h4",
    "ksw h5 h3 key=0x4000 dnum=3 g=3 w=9 scratch=h9@200",
    "auto h7 h3 k=5 key=0x4000",
    "rescale h6 h5",
    "rescale h6 h5 drop=3 row=96 scratch=h7@160",
    "tqscale h8 h4 t=65537",
    "modup h8 h4",
    "moddown h8 h4",
    "fence",
]


@pytest.mark.parametrize("line", EXAMPLES)
def test_assembler_round_trip(line):
    fields = rp_asm.assemble(line)
    data = rp_asm.encode(fields)
    assert len(data) == 64
    again = rp_asm.encode(rp_asm.assemble(rp_asm.disassemble(data)))
    assert again == data


def test_assembler_fields():
    f = rp_asm.decode(rp_asm.assemble_bytes("load h3 0x200000 set=2 level=6 eval polys=2 p row=40"))
    assert (f["opcode"], f["dst"], f["set"], f["level"], f["eval"], f["polys"], f["p_present"],
            f["dst_row"], f["addr"]) == (2, 3, 2, 6, 1, 2, 1, 40, 0x200000)
    f = rp_asm.decode(rp_asm.assemble_bytes("mul h5.1 h3.0 h4.2"))
    assert (f["sel_d"], f["sel_a"], f["sel_b"], f["create"]) == (2, 1, 3, 0)
    f = rp_asm.decode(rp_asm.assemble_bytes("ksw h5 h3 key=0x4000 dnum=3 g=3 w=9 scratch=h9@200"))
    assert (f["scratch"], f["scratch_row"], f["dnum"], f["group"], f["window"]) == (9, 200, 3, 3, 9)
    words = struct.unpack("<8Q", rp_asm.assemble_bytes("auto h7 h3 k=5 key=0x4000"))
    assert words[3] >> 32 == 5 and words[2] == 0x4000 and words[0] & 0xFF == 0x0B
    words = struct.unpack("<8Q", rp_asm.assemble_bytes("tqscale h8 h4 t=65537"))
    assert words[4] == 65537
    assert rp_asm.decode(rp_asm.assemble_bytes("raw op=0x3f dst=4"))["opcode"] == 0x3F
    words = struct.unpack("<8Q", rp_asm.assemble_bytes("rescale h6 h5 drop=255 scratch=h7@8"))
    assert words[3] == 255 << 24 and words[0] & 0xFF == 0x0C
    assert rp_asm.disassemble(rp_asm.assemble_bytes("rescale h6 h5 drop=0")).count("drop") == 0


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("cfg_sel", [0, 1, 2, 3])
def test_layout_is_a_permutation(cfg_sel):
    cfg = rm.CONFIGS[cfg_sel]
    spad = rm.Scratchpad(cfg)
    for log_n in range(10, cfg.log_n_max + 1):
        index = spad.limb_index(log_n)
        assert sorted(index.tolist()) == list(range(1 << log_n))


@pytest.mark.parametrize("cfg_sel", [2, 3])
def test_model_product(cfg_sel):
    bench = Bench(cfg_sel)
    word_bits = bench.cfg.word_bits
    params = rt.ParamSet.random(10, 3, 1, word_bits=word_bits, seed=cfg_sel)
    assert bench.basis(1, params) == (rm.OK, 0)
    rng = random.Random(1)
    a = random_poly(params, params.q[:2], rng)
    b = random_poly(params, params.q[:2], rng)
    bench.put(0x200000, [a])
    bench.put(0x210000, [b])
    results = bench.run(
        "load h1 0x200000 set=1 level=2 polys=1 row=0",
        "load h2 0x210000 set=1 level=2 polys=1 row=128",
        "ntt h1", "ntt h2",
        "mul h3 h1 h2 row=256",
        "intt h3",
        "store h3 0x220000",
        "intt h1", "store h1 0x230000")
    assert results == [(rm.OK, 0)] * 9
    out = bench.get(0x220000, 1, 2, params.n)[0]
    for limb, q in enumerate(params.q[:2]):
        assert out[limb] == rm.negacyclic_product(a[limb], b[limb], q)
    assert bench.get(0x230000, 1, 2, params.n)[0] == a


def test_model_tensor_with_selects():
    bench = Bench(2)
    params = rt.ParamSet.random(10, 2, 0, seed=4)
    bench.basis(0, params)
    rng = random.Random(2)
    c = [random_poly(params, params.q, rng) for _ in range(2)]
    d = [random_poly(params, params.q, rng) for _ in range(2)]
    bench.put(0x200000, c)
    bench.put(0x240000, d)
    bench.put(0x280000, [random_poly(params, params.q, rng) for _ in range(3)])
    results = bench.run(
        "load h1 0x200000 set=0 level=2 polys=2 eval row=0",
        "load h2 0x240000 set=0 level=2 polys=2 eval row=256",
        "load h3 0x280000 set=0 level=2 polys=3 eval row=512",
        "mul h3.0 h1.0 h2.0", "mul h3.1 h1.0 h2.1", "mac h3.1 h1.1 h2.0", "mul h3.2 h1.1 h2.1",
        "mul h4 h1 h2.1 row=1000",
        "store h3 0x300000", "store h4 0x340000")
    assert results == [(rm.OK, 0)] * 10
    out = bench.get(0x300000, 3, 2, params.n)
    for j, q in enumerate(params.q):
        c0, c1, d0, d1 = c[0][j], c[1][j], d[0][j], d[1][j]
        assert out[0][j] == [x * y % q for x, y in zip(c0, d0)]
        assert out[1][j] == [(x * y + u * v) % q for x, y, u, v in zip(c0, d1, c1, d0)]
        assert out[2][j] == [x * y % q for x, y in zip(c1, d1)]
    broadcast = bench.get(0x340000, 2, 2, params.n)
    for j, q in enumerate(params.q):
        assert broadcast[1][j] == [x * y % q for x, y in zip(c[1][j], d[1][j])]


def test_model_invalid_reasons():
    bench = Bench(3)
    cfg = bench.cfg
    params = rt.ParamSet.random(11, 2, 1, word_bits=32, t=65537, seed=6)
    assert bench.basis(0, params) == (rm.OK, 0)
    bench.model.key.write(0x180000, rt.table_bytes([rt.header_word(13, 1, 0)]))
    bench.model.key.write(0x190000, rt.table_bytes([rt.header_word(10, 0, 0)]))
    bench.model.key.write(0x1A0000, rt.table_bytes([rt.header_word(10, 10, 7)]))
    bench.put(0x200000, [random_poly(params, params.q, random.Random(3))])
    full = cfg.rows - 3 * cfg.rows_per_limb(11)
    expect = [
        ("raw op=0x00", rm.INV_OPCODE),
        ("raw op=0x11", rm.INV_OPCODE),
        ("ntt h9", rm.INV_HANDLE),
        ("basis 1 tbl=0x180000", rm.INV_SET),
        ("basis 1 tbl=0x190000", rm.INV_SET),
        ("basis 1 tbl=0x1A0000", rm.INV_SET),
        ("basis 1 tbl=0x180020", rm.INV_ALIGN),
        ("load h1 0x200000 set=5 level=1", rm.INV_SET),
        ("load h1 0x200000 set=0 level=3", rm.INV_LEVEL),
        ("load h1 0x200000 set=0 level=0", rm.INV_LEVEL),
        ("load h1 0x200000 set=0 level=1 polys=0", rm.INV_LEVEL),
        ("load h1 0x200008 set=0 level=1", rm.INV_ALIGN),
        (f"load h1 0x200000 set=0 level=2 p row={full + 1}", rm.INV_REGION),
        (f"load h1 0x200000 set=0 level=2 p row={full}", "OK"),
        ("load h2 0x200000 set=0 level=2 row=0", "OK"),
        ("intt h2", rm.INV_DOMAIN),
        ("mul h3 h2 h2 row=100", rm.INV_DOMAIN),
        ("add h3 h1 h2 row=100", rm.INV_SHAPE),
        ("ntt h3 h2", rm.INV_HANDLE),
        ("store h2 0x300010", rm.INV_ALIGN),
        ("tqscale h4 h2 t=3", rm.INV_T),
        ("tqscale h4 h2 t=65537", rm.INV_SHAPE),
        ("tqscale h4 h1 t=65537", rm.INV_OVERLAP),
        ("load h2 0x200000 set=0 level=2 row=0", "OK"),
        ("auto h4 h2 k=4", rm.INV_AUTO_K),
        ("auto h4 h2 k=4097", rm.INV_AUTO_K),
        ("auto h4 h2 k=4095", rm.INV_WINDOW),
        ("rescale h4 h2", rm.INV_BUILD),
        ("modup h4 h2 tbl=0x8", rm.INV_ALIGN),
        ("modup h4 h1", rm.INV_SHAPE),
        ("moddown h4 h2", rm.INV_SHAPE),
        ("modup h4 h2", rm.INV_OVERLAP),
        ("ksw h4 h2 dnum=9 g=0 w=0", rm.INV_WINDOW),
        ("fence", "OK"),
    ]
    for line, wanted in expect:
        if wanted == "OK":
            wanted = (rm.OK, 0)
        elif wanted == "UNSUPPORTED":
            wanted = (rm.UNSUPPORTED, 0)
        else:
            wanted = (rm.INVALID, wanted)
        assert bench.run(line) == wanted, line
    assert bench.model.read_reg(rm.REG["SET_VALID"]) == 1


def test_model_poison():
    bench = Bench(2)
    params = rt.ParamSet.random(10, 2, 0, seed=8)
    bench.basis(0, params)
    rng = random.Random(4)
    bench.put(0x200000, [random_poly(params, params.q, rng) for _ in range(2)])
    bench.model.ct.read_errors.append((0x280000, 0x280040))
    results = bench.run(
        "load h1 0x200000 set=0 level=2 polys=2 eval row=0",
        "load h2 0x280000 set=0 level=2 polys=2 eval row=256",
        "mul h3 h1 h2 row=512",
        "store h3 0x300000",
        "add h1.1 h1.1 h2.0",
        "add h1.0 h1.0 h1.0",
        "store h1 0x300000",
        "ksw h4 h1",
        "load h2 0x200000 set=0 level=2 polys=2 eval row=256",
        "add h1.1 h2.1 h2.0",
        "store h1 0x300000")
    assert [status for status, _ in results] == [
        rm.OK, rm.MEM_ERROR, rm.POISONED, rm.POISONED, rm.POISONED, rm.OK, rm.POISONED,
        rm.INVALID, rm.OK, rm.OK, rm.OK]
    assert bench.model.read_reg(rm.REG["IRQ_STATUS"]) & rm.IRQ_ERROR


def test_model_ring_and_fetch_error():
    bench = Bench(2, size=4)
    bench.model.write_reg(rm.REG["IRQ_THRESH"], 5)
    for _ in range(20):
        bench.run("fence")
    assert bench.model.retired == 20
    assert bench.model.irq_status & rm.IRQ_THRESHOLD
    assert bench.model.descriptor_addr(17) == RING + 64
    record = bench.model.ct.read(bench.model.record_addr(19), 8)
    assert struct.unpack("<Q", record)[0] == 19 | (0x10 << 32)
    bench.model.ct.read_errors.append((bench.model.descriptor_addr(22), bench.model.descriptor_addr(22) + 64))
    for _ in range(4):
        data = rp_asm.assemble_bytes("fence")
        bench.model.ct.write(bench.model.descriptor_addr(bench.index), data)
        bench.index += 1
    bench.model.write_reg(rm.REG["CMD_PROD"], bench.index)
    assert bench.model.retired == 22 and bench.model.fetch_error
    assert bench.model.fetch_err_index == 22
    bench.model.ct.read_errors.clear()
    bench.model.write_reg(rm.REG["CTRL"], rm.CTRL_ENABLE | rm.CTRL_RESUME)
    assert bench.model.retired == 24 and not bench.model.fetch_error
    assert bench.model.irq_status & rm.IRQ_DRAINED


def test_model_overlap_and_size_change():
    bench = Bench(2)
    small = rt.ParamSet.random(10, 2, 0, seed=10)
    large = rt.ParamSet.random(12, 1, 0, seed=11)
    bench.basis(0, small)
    bench.basis(1, large)
    rng = random.Random(6)
    a = random_poly(small, small.q, rng)
    big = random_poly(large, large.q, rng)
    bench.put(0x200000, [a])
    bench.put(0x240000, [big])
    results = bench.run(
        "load h1 0x200000 set=0 level=2 row=0",
        "load h2 0x240000 set=1 level=1 row=600",
        "ntt h3 h1 row=400",
        "load h1 0x240000 set=1 level=1 row=0",
        "intt h4 h3 row=900",
        "ntt h2",
        "store h4 0x300000",
        "store h1 0x320000")
    assert all(status == rm.OK for status, _ in results)
    assert bench.get(0x300000, 1, 2, small.n)[0] == a
    assert bench.get(0x320000, 1, 1, large.n)[0] == big


# -----------------------------------------------------------------------------
# Conversion and scaling constants
# -----------------------------------------------------------------------------

def _signed(low, high):
    value = low | (high << 64)
    return value - (1 << 128) if value >> 127 else value


@pytest.mark.parametrize("word_bits", [64, 32])
def test_scaling_constants(word_bits):
    params = rt.ParamSet.random(10, 5, 3, t=65537, word_bits=word_bits, seed=21)
    words = params.words()
    radix = params.radix
    big_q, big_p = params.q_product, params.p_product
    q_count, k = len(params.q), len(params.p)
    for index, prime in enumerate(params.primes):
        rho = words[rt.TBL_RECIP + 2 * index] | (words[rt.TBL_RECIP + 2 * index + 1] << 64)
        assert rho * prime <= 1 << 128 < (rho + 1) * prime
    for j, p in enumerate(params.p):
        assert words[rt.TBL_MD_YINV + j] * (big_p // p) % p == radix % p
        for i, q in enumerate(params.q):
            assert words[rt.TBL_MD_MAC + i * k + j] == (big_p // p) * radix * radix % q
    for i, q in enumerate(params.q):
        assert (words[rt.TBL_MD_CORR + i] + big_p * radix * radix) % q == 0
        assert words[rt.TBL_MD_PINV + i] * big_p % q == radix % q
        for m in range(i + 1, q_count):
            assert words[rt.TBL_RS_QINV + m * (m - 1) // 2 + i] * params.q[m] % q == radix % q
    assert max(rt.TBL_RS_QINV + m * (m - 1) // 2 + i for m in range(1, 64) for i in range(m)) < rt.TBL_WORDS

    # t/q: omega' + theta' equals t [(QP/q_i)^-1] P / q_i, theta' in [-1/2, 1/2) to 2^-127
    modulus = big_q * big_p
    for i, q in enumerate(params.q):
        theta = _signed(words[rt.TBL_TQ_THETA + 2 * i], words[rt.TBL_TQ_THETA + 2 * i + 1])
        exact = rm.Fraction(params.t * pow(modulus // q, -1, q) * big_p, q)
        omega = exact - rm.Fraction(theta, 1 << 127)
        assert abs(omega - round(omega)) <= rm.Fraction(1, 1 << 128)
        assert -(1 << 126) <= theta <= 1 << 126
        for j, p in enumerate(params.p):
            assert words[rt.TBL_TQ_OMEGA + j * q_count + i] == round(omega) * radix * radix % p
    for j, p in enumerate(params.p):
        value = params.t * pow(modulus // p, -1, p) * (big_p // p) % p
        assert words[rt.TBL_TQ_LAMBDA + j] == value * radix * radix % p


def test_conversion_table():
    params = rt.ParamSet.random(10, 6, 2, seed=22)
    radix = params.radix
    for level in (1, 4, 6):
        words = params.conversion_words(level)
        assert len(words) == 256 + level * 2
        assert len(params.conversion_bytes(level)) % 64 == 0
        base = params.q[:level]
        modulus = rt.product(base)
        for s, q in enumerate(base):
            assert words[64 + s] * (modulus // q) % q == radix % q
        for j, p in enumerate(params.p):
            assert (words[128 + j] + modulus * radix * radix) % p == 0
            for s, q in enumerate(base):
                assert words[256 + j * level + s] == (modulus // q) * radix * radix % p


@pytest.mark.parametrize("word_bits", [64, 32])
def test_table1_sets(word_bits):
    for log_n, log_q in rt.TABLE1_LOG_Q.items():
        params = rt.table1_set(log_n, word_bits)
        assert len(params.q) + len(params.p) <= 64
        assert abs(params.q_product.bit_length() - log_q) <= 2
        assert all(prime % (2 << log_n) == 1 for prime in params.primes)
        assert max(prime.bit_length() for prime in params.primes) == (60 if word_bits == 64 else 31)
        assert params.t and params.log_n == 10


# -----------------------------------------------------------------------------
# Basis conversion and scaling
# -----------------------------------------------------------------------------

CONV_ADDR = 0x700000


class ScaleBench(Bench):
    """A set, loads of a Q handle and a Q + P handle, and the four commands."""

    def __init__(self, cfg_sel, params, polys=1, eval_domain=False, level=None, rng=None):
        super().__init__(cfg_sel, rns_check=True)
        self.params = params
        self.polys = polys
        self.level = level or len(params.q)
        self.rng = rng or random.Random(7)
        self.eval_domain = eval_domain
        self.rows_limb = self.cfg.rows_per_limb(params.log_n)
        self.next_row = 0
        self.basis(0, params)
        self.model.key.write(CONV_ADDR, params.conversion_bytes(self.level))

    def take(self, limbs):
        base = self.next_row
        self.next_row += limbs * self.rows_limb
        return base

    def load(self, handle, primes, coefficients, p_flag):
        """coefficients[poly][limb]: coefficient-domain values, transformed for an eval load."""
        polys = coefficients
        if self.eval_domain:
            polys = [[rm.ntt_forward(limb, prime, self.params.psi[self.params.primes.index(prime)])
                      for limb, prime in zip(poly, primes)] for poly in coefficients]
        addr = 0x200000 + handle * 0x200000
        self.put(addr, polys)
        flags = ("eval" if self.eval_domain else "coef") + (" p" if p_flag else "")
        row = self.take(self.polys * len(primes))
        return self.run(f"load h{handle} 0x{addr:x} set=0 level={self.level} polys={self.polys} "
                        f"{flags} row={row}")

    def command(self, kind, dst, src, drop=None):
        limbs = self.level + len(self.params.p)
        row = self.take(self.polys * limbs)
        scratch = self.take(self.polys * (2 * self.level + len(self.params.q) + 2 * len(self.params.p)))
        extra = {"modup": f" tbl=0x{CONV_ADDR:x}", "tqscale": f" t={self.params.t}"}.get(kind, "")
        if drop is not None:
            extra += f" drop={drop}"
        return self.run(f"{kind} h{dst} h{src} row={row} scratch=h40@{scratch}{extra}")


def _source(params, level, kind, values, n, rng):
    primes = params.q[:level] + ([] if kind in ("modup", "rescale") else params.p)
    crt = rm.Crt.of(primes)
    column = list(values) + [rng.randrange(crt.modulus) for _ in range(n - len(values))]
    return primes, [[x % prime for x in column] for prime in primes]


def _check_paths(entry):
    """Both paths agree outside the band; inside, the RNS result is an allowed one."""
    inside = moved = 0
    for exact, rns in zip(entry["results"], entry["rns"]):
        for index, value in enumerate(exact.values):
            got = [limb[index] for limb in rns]
            allowed = [[v % prime for prime in entry["primes"]] for v in exact.allowed(index)]
            if exact.inside[index]:
                inside += 1
                assert got in allowed, (entry["kind"], index)
                moved += got != allowed[len(allowed) // 2]
            else:
                assert got == [value % prime for prime in entry["primes"]], (entry["kind"], index)
    return inside, moved


SCALE_SETS = [
    (2, lambda: rt.ParamSet.random(10, 3, 2, t=65537, seed=31)),
    (3, lambda: rt.ParamSet.random(10, 4, 2, t=257, word_bits=32, seed=32)),
    (4, lambda: rt.table1_set(16, 64)),
    (5, lambda: rt.table1_set(16, 32)),
    (4, lambda: rt.table1_set(12, 64)),
    (5, lambda: rt.table1_set(13, 32)),
]


# rescale is not built in W32
SCALE_CASES = [(case, kind) for case, (cfg_sel, _) in enumerate(SCALE_SETS)
               for kind in ("modup", "moddown", "rescale", "tqscale")
               if kind != "rescale" or rm.CONFIGS[cfg_sel].has_rescale]


@pytest.mark.parametrize("case,kind", SCALE_CASES)
def test_scale_paths_agree(case, kind):
    cfg_sel, make = SCALE_SETS[case]
    params = make()
    rng = random.Random(case)
    bench = ScaleBench(cfg_sel, params, rng=rng)
    directed = [x for _, x in rm.directed_values(kind, params, bench.level, rng)]
    primes, limbs = _source(params, bench.level, kind, directed, params.n, rng)
    assert bench.load(1, primes, [limbs], kind in ("moddown", "tqscale")) == (rm.OK, 0)
    assert bench.command(kind, 2, 1) == (rm.OK, 0)
    inside, _ = _check_paths(bench.model.scale_log[-1])
    if kind != "rescale" and params.q_product.bit_length() > 100:
        assert inside >= 4


def test_scale_band_is_needed():
    # as close to one half as the moduli allow, the quotient estimate does move
    moved = 0
    for word_bits, cfg_sel in ((64, 4), (32, 5)):
        params = rt.table1_set(16, word_bits)
        rng = random.Random(3)
        bench = ScaleBench(cfg_sel, params, rng=rng)
        values = [x for label, x in rm.directed_values("modup", params, bench.level, rng)
                  if "closest" in label]
        primes, limbs = _source(params, bench.level, "modup", values, params.n, rng)
        bench.load(1, primes, [limbs], False)
        assert bench.command("modup", 2, 1) == (rm.OK, 0)
        moved += _check_paths(bench.model.scale_log[-1])[1]
    assert moved >= 1


def test_scale_paths_catch_a_wrong_constant():
    params = rt.ParamSet.random(10, 3, 2, t=65537, seed=33)
    words = params.words()
    words[rt.TBL_MD_MAC + 1] ^= 1
    bench = ScaleBench(2, params)
    bench.model.key.write(TABLE, rt.table_bytes(words))
    assert bench.run(f"basis 0 tbl=0x{TABLE:x}") == (rm.OK, 0)
    rng = random.Random(1)
    primes, limbs = _source(params, 3, "moddown", [], params.n, rng)
    bench.load(1, primes, [limbs], True)
    assert bench.command("moddown", 2, 1) == (rm.OK, 0)
    with pytest.raises(AssertionError):
        _check_paths(bench.model.scale_log[-1])


@pytest.mark.parametrize("kind", ["modup", "moddown", "rescale", "tqscale"])
def test_scale_evaluation_domain(kind):
    params = rt.ParamSet.random(10, 3, 2, t=65537, seed=34)
    rng = random.Random(2)
    outputs = []
    for eval_domain in (False, True):
        bench = ScaleBench(4, params, polys=2, eval_domain=eval_domain, rng=random.Random(5))
        columns = [_source(params, 3, kind, [], params.n, random.Random(poly))[1] for poly in range(2)]
        primes = _source(params, 3, kind, [], params.n, rng)[0]
        assert bench.load(1, primes, columns, kind in ("moddown", "tqscale")) == (rm.OK, 0)
        assert bench.command(kind, 2, 1) == (rm.OK, 0)
        handle = bench.model.handles[2]
        assert handle.eval == eval_domain and handle.polys == 2
        values = bench.model.handle_values(2)
        if eval_domain:
            values = [[rm.ntt_inverse(limb, prime, params.psi[params.primes.index(prime)])
                       for (limb, _), prime in zip(poly, handle.primes)] for poly in values]
        else:
            values = [[limb for limb, _ in poly] for poly in values]
        outputs.append(values)
    assert outputs[0] == outputs[1]


def test_scale_results_by_definition():
    # small moduli, every value checked against the Commands table by hand-written arithmetic
    params = rt.ParamSet.random(10, 2, 1, t=17, bits=[20, 21, 22], seed=35)
    q0, q1, p0 = params.q + params.p
    rng = random.Random(9)
    xs = [rng.randrange(q0 * q1 * p0) for _ in range(params.n)]
    for kind in ("modup", "moddown", "rescale", "tqscale"):
        bench = ScaleBench(2, params, rng=rng)
        p_flag = kind in ("moddown", "tqscale")
        primes = [q0, q1] + ([p0] if p_flag else [])
        bench.load(1, primes, [[[x % prime for x in xs] for prime in primes]], p_flag)
        assert bench.command(kind, 2, 1) == (rm.OK, 0)
        got = [limb for limb, _ in bench.model.handle_values(2)[0]]
        for index, x in enumerate(xs):
            if kind == "modup":
                value = x % (q0 * q1)
                value -= q0 * q1 if value > q0 * q1 // 2 else 0
                want = [value % q0, value % q1, value % p0]
            elif kind == "moddown":
                value = int(rm.Fraction(x, p0) + rm.Fraction(1, 2))
                want = [value % q0, value % q1]
            elif kind == "rescale":
                value = int(rm.Fraction(x % (q0 * q1), q1) + rm.Fraction(1, 2))
                want = [value % q0]
            else:
                value = int(rm.Fraction(17 * x, q0 * q1) + rm.Fraction(1, 2)) % p0
                value -= p0 if value > p0 // 2 else 0
                want = [value % q0, value % q1]
            assert [limb[index] for limb in got] == want, (kind, index)


def test_scale_checks():
    cases = []
    for cfg_sel in (2, 3):
        bench = Bench(cfg_sel)
        cfg = bench.cfg
        word_bits = cfg.word_bits
        params = rt.ParamSet.random(10, 3, 2, t=65537, word_bits=word_bits, seed=36)
        bare = rt.ParamSet.random(10, 2, 0, word_bits=word_bits, seed=37)
        bench.basis(0, params)
        bench.basis(1, bare)
        rng = random.Random(4)
        bench.put(0x200000, [random_poly(params, params.q + params.p, rng)])
        rows = cfg.rows_per_limb(10)
        r = lambda limbs: limbs * rows
        last = cfg.rows
        conv = 0x700000
        bench.model.key.write(conv, params.conversion_bytes(3))
        bench.model.key.read_errors.append((0x7A0000 + 64 * 10, 0x7A0000 + 64 * 11))
        setup = [
            "load h1 0x200000 set=0 level=3 p row=0",
            f"load h2 0x200000 set=0 level=3 row={r(5)}",
            f"load h3 0x200000 set=0 level=1 row={r(8)}",
            f"load h4 0x200000 set=1 level=2 row={r(9)}",
            f"load h5 0x200000 set=0 level=2 row={r(11)}",
        ]
        assert all(s == (rm.OK, 0) for s, _ in [(x, None) for x in bench.run(*setup)])
        free = r(13)
        expect = [
            ("modup h10 h9", rm.INV_HANDLE),
            ("moddown h10 h2", rm.INV_SHAPE),
            (f"modup h10 h1 tbl=0x{conv:x} row={free}", rm.INV_SHAPE),
            (f"modup h10 h4 tbl=0x{conv:x} row={free}", rm.INV_SHAPE),
            (f"modup h10 h2 tbl=0x{conv + 8:x} row={free}", rm.INV_ALIGN),
            (f"rescale h10 h1 row={free}", rm.INV_BUILD if not cfg.has_rescale else rm.INV_SHAPE),
            (f"rescale h10 h3 row={free}", rm.INV_BUILD if not cfg.has_rescale else rm.INV_LEVEL),
            ("tqscale h10 h1 t=3", rm.INV_T),
            ("tqscale h10 h2 t=65537", rm.INV_SHAPE),
            (f"modup h10 h2 tbl=0x{conv:x} row={last - r(5) + 1}", rm.INV_REGION),
            (f"modup h10 h2 tbl=0x{conv:x} eval row={free}", "OK"),
            (f"moddown h11 h1 row={free + r(5)} scratch=h12@{last - r(3) + 1}", rm.INV_REGION),
            (f"moddown h11 h1 row={r(2)}", rm.INV_OVERLAP),
            (f"moddown h11 h1 row={free + r(5)} scratch=h12@{r(4)}", rm.INV_OVERLAP),
            (f"moddown h11 h1 row={free + r(5)} scratch=h12@{free + r(6)}", rm.INV_OVERLAP),
            (f"moddown h11 h1 row={free + r(5)} scratch=h1@{free + r(8)}", rm.INV_OVERLAP),
            (f"moddown h11 h1 row={free + r(5)} scratch=h11@{free + r(8)}", rm.INV_OVERLAP),
            (f"moddown h11 h1 row={free + r(5)} scratch=h10@{free + r(8)}", "OK"),
        ]
        if cfg.has_rescale:
            expect.append((f"rescale h13 h2 row={free + r(11)} scratch=h14@{free + r(13)}", "OK"))
        expect.append((f"modup h15 h5 row={free + r(11)} tbl=0x7A0000", "MEM_ERROR"))
        for line, wanted in expect:
            wanted = {"OK": (rm.OK, 0), "MEM_ERROR": (rm.MEM_ERROR, 0)}.get(wanted, (rm.INVALID, wanted))
            assert bench.run(line) == wanted, (cfg.name, line)
        model = bench.model
        assert model.handles[10] is None                 # scratch of the moddown
        assert model.handles[11].level == 3 and not model.handles[11].p_flag
        assert model.handles[15].poison[0]
        if cfg.has_rescale:
            assert model.handles[13].level == 2 and model.handles[14] is None
        assert bench.run("add h16 h15 h15 row=0") == (rm.POISONED, 0)
        cases.append(cfg.name)
    assert len(cases) == 2


def test_scale_tqscale_below_full_level():
    bench = Bench(2)
    params = rt.ParamSet.random(10, 3, 1, t=65537, seed=38)
    bench.basis(0, params)
    bench.put(0x200000, [random_poly(params, params.q + params.p, random.Random(1))])
    bench.run("load h1 0x200000 set=0 level=2 p row=0")
    assert bench.run("tqscale h2 h1 t=65537 row=512") == (rm.INVALID, rm.INV_LEVEL)


def test_scale_poison_and_scratch():
    bench = Bench(2)
    params = rt.ParamSet.random(10, 2, 1, t=65537, seed=39)
    bench.basis(0, params)
    bench.put(0x200000, [random_poly(params, params.q + params.p, random.Random(1))])
    bench.model.ct.read_errors.append((0x200040, 0x200080))
    results = bench.run(
        "load h1 0x200000 set=0 level=2 p row=0",
        "load h9 0x200000 set=0 level=1 row=192",
        "moddown h2 h1 row=256 scratch=h9@384",
        "store h2 0x300000",
        "ntt h9")
    assert results == [(rm.MEM_ERROR, 0), (rm.MEM_ERROR, 0), (rm.POISONED, 0), (rm.POISONED, 0),
                       (rm.INVALID, rm.INV_HANDLE)]
    assert bench.model.handles[2].poison[:1] == [True]


def test_overlap_elementwise_and_transforms():
    bench = Bench(2)
    params = rt.ParamSet.random(10, 1, 0, seed=40)
    bench.basis(0, params)
    bench.put(0x200000, [random_poly(params, params.q, random.Random(1)) for _ in range(2)])
    rows = bench.cfg.rows_per_limb(10)
    bench.run("load h1 0x200000 set=0 level=1 polys=2 eval row=0",
              f"load h2 0x200000 set=0 level=1 polys=2 eval row={4 * rows}")
    expect = [
        (f"add h3 h1 h2 row={rows}", rm.INV_OVERLAP),
        (f"sub h3 h2 h1 row={rows}", rm.INV_OVERLAP),
        (f"mul h3 h2 h1 row={5 * rows}", rm.INV_OVERLAP),
        (f"add h3 h1 h2 row={2 * rows}", rm.OK),
        (f"mac h3 h3 h2", rm.OK),
        ("add h1 h1 h2", rm.OK),
        ("mul h2 h1 h2", rm.OK),
        ("add h1.1 h1.0 h2.0", rm.OK),
        ("mac h1.1 h1.1 h1.0", rm.OK),
        (f"intt h4 h1 row={rows}", rm.INV_OVERLAP),
        (f"intt h4 h1 row={2 * rows}", rm.OK),
        (f"ntt h4 h4", rm.OK),
        (f"ntt h5 h4 row={3 * rows}", rm.INV_DOMAIN),
        (f"intt h5 h4 row={3 * rows}", rm.INV_OVERLAP),
        (f"intt h5 h4 row={8 * rows}", rm.OK),
        (f"ntt h3 h5 create=0", rm.OK),
    ]
    for line, wanted in expect:
        want = (rm.OK, 0) if wanted == rm.OK else (rm.INVALID, wanted)
        assert bench.run(line) == want, line


def test_scale_on_a_set_without_p():
    bench = Bench(2)
    params = rt.ParamSet.random(10, 2, 0, seed=41)
    bench.basis(0, params)
    rng = random.Random(2)
    bench.put(0x200000, [random_poly(params, params.q, rng)])
    rows = bench.cfg.rows_per_limb(10)
    assert bench.run(f"load h1 0x200000 set=0 level=2 p row=0") == (rm.OK, 0)
    assert bench.model.handles[1].limbs == 2
    expect = [
        (f"moddown h2 h1 row={2 * rows} scratch=h3@{4 * rows}", rm.INV_SHAPE),
        (f"tqscale h2 h1 t=0 row={2 * rows} scratch=h3@{4 * rows}", rm.INV_SHAPE),
        (f"tqscale h2 h1 t=5 row={2 * rows} scratch=h3@{4 * rows}", rm.INV_T),
        (f"modup h2 h1 row={2 * rows}", rm.INV_SHAPE),
        ("store h1 0x300000", rm.OK),
    ]
    for line, wanted in expect:
        want = (rm.OK, 0) if wanted == rm.OK else (rm.INVALID, wanted)
        assert bench.run(line) == want, line
    assert bench.get(0x300000, 1, 2, params.n) == bench.get(0x200000, 1, 2, params.n)


def test_scale_on_a_set_not_resident():
    bench = Bench(2)
    params = rt.ParamSet.random(10, 2, 1, seed=42)
    bench.basis(0, params)
    bench.put(0x200000, [random_poly(params, params.q, random.Random(5))])
    assert bench.run("load h1 0x200000 set=0 level=2 row=0") == (rm.OK, 0)
    bench.model.key.write(0x180000, rt.table_bytes([rt.header_word(10, 0, 0)]))
    assert bench.run("basis 0 tbl=0x180000") == (rm.INVALID, rm.INV_SET)
    with pytest.raises(rm.UndefinedCase):
        bench.run("rescale h2 h1 row=1000")


# -----------------------------------------------------------------------------
# Composite rescale
# -----------------------------------------------------------------------------

COMPOSITE_SETS = [
    (2, lambda: rt.ParamSet.random(10, 5, 0, seed=51)),
    (2, lambda: rt.ParamSet.random(10, 4, 1, bits=[20, 21, 60, 59, 30], seed=52)),
    (4, lambda: rt.table1_set(14, 64)),
    (4, lambda: rt.table1_set(16, 64)),
]
COMPOSITE_CASES = [(case, drop) for case, (_, make) in enumerate(COMPOSITE_SETS)
                   for drop in sorted({2, 3, len(make().q) - 1}) if drop < len(make().q)]


def _iterated_rounding(x, primes, drop):
    """round(x / q) one prime after the other, each quotient taken modulo the primes left."""
    for step in range(drop):
        modulus = rt.product(primes[:len(primes) - step])
        x = rm.round_div(x % modulus, primes[len(primes) - 1 - step])
    return x


@pytest.mark.parametrize("case,drop", COMPOSITE_CASES)
def test_rescale_composite_paths_agree(case, drop):
    cfg_sel, make = COMPOSITE_SETS[case]
    params = make()
    rng = random.Random(100 + case)
    bench = ScaleBench(cfg_sel, params, rng=rng)
    directed = [x for _, x in rm.directed_values("rescale", params, bench.level, rng, drop)]
    primes, limbs = _source(params, bench.level, "rescale", directed, params.n, rng)
    assert bench.load(1, primes, [limbs], False) == (rm.OK, 0)
    assert bench.command("rescale", 2, 1, drop) == (rm.OK, 0)
    entry = bench.model.scale_log[-1]
    assert entry["drop"] == drop and len(entry["primes"]) == bench.level - drop
    assert _check_paths(entry) == (0, 0)

    # the big-integer result is one rounding by the product, from CRT-reconstructed inputs
    xs = rm.Crt.of(primes).values(limbs)
    divisor = rt.product(primes[-drop:])
    assert entry["results"][0].values == [rm.round_div(x, divisor) for x in xs]
    assert all(_iterated_rounding(x, primes, drop) % q == value % q
               for x, value in zip(xs[:len(directed) + 64], entry["results"][0].values)
               for q in entry["primes"])


def test_rescale_composite_edges():
    params = rt.ParamSet.random(10, 4, 0, bits=[40, 41, 42, 43], seed=53)
    primes = params.q
    big_q = rt.product(primes)
    path = rm.RnsPath(params.words(), params.primes, len(params.q), 0, 64)
    rng = random.Random(6)
    for drop in (1, 2, 3):
        divisor = rt.product(primes[-drop:])
        kept = primes[:-drop]
        edges = [0, 1, big_q - 1, big_q - divisor, divisor - 1, divisor, divisor + 1]
        for multiple in (1, 2, big_q // divisor - 1, rng.randrange(1, big_q // divisor)):
            base = multiple * divisor
            edges += [base - 1, base, base + 1, base + divisor // 2, base + divisor // 2 + 1,
                      base - divisor // 2, base - divisor // 2 - 1]
        edges = [x % big_q for x in edges]
        limbs = [[x % q for x in edges] for q in primes]
        exact = rm.rescale_exact(limbs, primes, drop).values
        for index, x in enumerate(edges):
            got = path.rescale([x % q for q in primes], len(primes), drop)
            assert got == [exact[index] % q for q in kept], (drop, x)
            assert exact[index] == (2 * x + divisor) // (2 * divisor)
        # x = Q_l - 1 rounds up to Q_{l-d}, whose residues are all zero
        assert path.rescale([(big_q - 1) % q for q in primes], len(primes), drop) == [0] * len(kept)


def test_rescale_composite_by_definition():
    params = rt.ParamSet.random(10, 3, 0, bits=[20, 21, 22], seed=54)
    q0, q1, q2 = params.q
    rng = random.Random(10)
    xs = [rng.randrange(q0 * q1 * q2) for _ in range(params.n)]
    bench = ScaleBench(2, params, rng=rng)
    bench.load(1, params.q, [[[x % q for x in xs] for q in params.q]], False)
    assert bench.command("rescale", 2, 1, 2) == (rm.OK, 0)
    got = bench.model.handle_values(2)[0][0][0]
    for index, x in enumerate(xs):
        assert got[index] == int(rm.Fraction(x, q1 * q2) + rm.Fraction(1, 2)) % q0, index


def test_rescale_composite_checks():
    bench = Bench(2)
    cfg = bench.cfg
    params = rt.ParamSet.random(10, 4, 1, seed=55)
    bench.basis(0, params)
    rng = random.Random(11)
    bench.put(0x200000, [random_poly(params, params.q, rng) for _ in range(2)])
    rows = cfg.rows_per_limb(10)
    r = lambda limbs: limbs * rows
    last = cfg.rows
    assert bench.run(f"load h1 0x200000 set=0 level=4 row={r(8)}",
                     f"load h2 0x200000 set=0 level=4 polys=2 eval row={r(12)}") == [(rm.OK, 0)] * 2
    free = r(20)
    expect = [
        # LEVEL: level at least d + 1, drop 0 taken as 1
        (f"rescale h10 h1 row={free} drop=4", rm.INV_LEVEL),
        (f"rescale h10 h1 row={free} drop=255", rm.INV_LEVEL),
        (f"rescale h10 h1 row={free} drop=5", rm.INV_LEVEL),
        # coefficient domain, d = 3: dst 1 limb, scratch l + d - 2 = 5 limbs
        (f"rescale h10 h1 drop=3 row={free} scratch=h11@{last - r(5)}", "OK"),
        (f"rescale h10 h1 drop=3 row={free} scratch=h11@{last - r(5) + 1}", rm.INV_REGION),
        (f"rescale h10 h1 drop=3 row={last - r(1) + 1} scratch=h11@{r(22)}", rm.INV_REGION),
        # evaluation domain, 2 polynomials, d = 2: dst 4 limbs, scratch 2 (l + d - 1) = 10 limbs
        (f"rescale h12 h2 drop=2 row=0 scratch=h13@{last - r(10)}", "OK"),
        (f"rescale h12 h2 drop=2 row=0 scratch=h13@{last - r(10) + 1}", rm.INV_REGION),
        # OVERLAP only at the span of d = 3 (5 limbs), not at that of d = 1 (3 limbs)
        (f"rescale h10 h1 drop=1 row={free} scratch=h11@{r(5)}", "OK"),
        (f"rescale h10 h1 drop=3 row={free} scratch=h11@{r(5)}", rm.INV_OVERLAP),
        (f"rescale h10 h1 drop=1 row={r(26)} scratch=h11@{r(23)}", "OK"),
        (f"rescale h10 h1 drop=3 row={r(26)} scratch=h11@{r(23)}", rm.INV_OVERLAP),
        (f"rescale h10 h1 drop=3 row={free} scratch=h1@{r(22)}", rm.INV_OVERLAP),
        (f"rescale h10 h1 drop=3 row={free} scratch=h10@{r(22)}", rm.INV_OVERLAP),
    ]
    for line, wanted in expect:
        want = (rm.OK, 0) if wanted == "OK" else (rm.INVALID, wanted)
        assert bench.run(line) == want, line
    model = bench.model
    assert model.handles[10].level == 3 and model.handles[11] is None
    assert model.handles[12].level == 2 and model.handles[12].eval and model.handles[12].polys == 2

    # drop 0 and drop 1 are the single-prime rescale
    values = []
    for drop in (None, 0, 1):
        line = f"rescale h14 h1 row={free} scratch=h15@{r(23)}" + ("" if drop is None else f" drop={drop}")
        assert bench.run(line) == (rm.OK, 0)
        assert model.handles[14].level == 3
        values.append([[list(map(int, limb)) for limb, _ in poly] for poly in model.handle_values(14)])
    assert values[0] == values[1] == values[2]
