# =============================================================================
# rp_ksw_cases.py : key-switching cases for the top level and the model
# =============================================================================

import random
import struct

import rp_ksw as ks
import rp_model as rm
import rp_tables as rt

KEY_AREA      = 0x0400_0000   # key memory, above the set tables and conversion tables
TABLE_SIZE    = 0x10000
MESSAGE_T     = 16
TARGET_CYCLES = 19_968        # 1.3 x 15,360

PERF_REGS = [("PERF_CYCLES", 0x070), ("PERF_LANE_BUSY", 0x078), ("PERF_BFLY", 0x080),
             ("PERF_NTT_BUSY", 0x088), ("PERF_EW_BUSY", 0x090), ("PERF_DMA_CT_BUSY", 0x098),
             ("PERF_DMA_KEY_BUSY", 0x0A0), ("PERF_BCONV_BUSY", 0x0A8), ("PERF_AUTO_BUSY", 0x0B0),
             ("PERF_PRNG_BUSY", 0x0B8)]


class CaseFailure(AssertionError):
    pass


# -----------------------------------------------------------------------------
# Parameter sets of the toy RLWE
# -----------------------------------------------------------------------------

def toy_params(cfg, log_n, q_count, p_count=None, seed=1):
    """Narrow Q primes under wide P primes, so P covers every digit and the noise stays small.

    Q primes are 20 bits where N allows enough of them and 30 bits otherwise; P primes are
    the widest the word allows, two of them in the W32 build.
    """
    word_bits = cfg.word_bits
    q_bits = 20 if log_n <= 12 else 30
    p_bits = 60 if word_bits == 64 else 31
    if p_count is None:
        p_count = 1 if word_bits == 64 else 2
    return rt.ParamSet.random(log_n, q_count, p_count, bits=[q_bits] * q_count + [p_bits] * p_count,
                              word_bits=word_bits, seed=seed)


class RowPlan:
    """Consecutive regions in limbs of one ring dimension."""

    def __init__(self, cfg, log_n, start=0):
        self.cfg = cfg
        self.rows_limb = cfg.rows_per_limb(log_n)
        self.next = start

    def take(self, limbs):
        row = self.next
        self.next += limbs * self.rows_limb
        if self.next > self.cfg.rows:
            raise CaseFailure(f"plan needs {self.next} rows, the scratchpad has {self.cfg.rows}")
        return row


# -----------------------------------------------------------------------------
# Runner: set, keys, images, commands and decryption
# -----------------------------------------------------------------------------

class KswRunner:
    def __init__(self, env, params, number=0, seed=1):
        self.env = env
        self.params = params
        self.number = number
        self.rng = random.Random(seed * 7919 + number)
        self.key_next = KEY_AREA + number * 0x0400_0000
        self.n = params.n
        self.cfg = env.cfg
        self.table_addr = number * TABLE_SIZE

    # -------------------------------------------------------------------------
    # Set-up
    # -------------------------------------------------------------------------

    def basis(self):
        self.env.poke("key", self.table_addr, self.params.to_bytes())
        return f"basis {self.number} tbl=0x{self.table_addr:x}"

    def _key_space(self, size):
        addr = self.key_next
        self.key_next += (size + 0xFFFF) & ~0xFFFF
        return addr

    def key(self, source, target, dnum, key_level=None):
        key = ks.make_key(self.params, source, target, dnum, self.rng, key_level=key_level)
        sizes = key.sizes()
        key.place(self._key_space(ks.RECORD_BYTES), self._key_space(sizes["stream"]),
                  self._key_space(sizes["table"]))
        key.write(lambda addr, data: self.env.poke("key", addr, data))
        return key

    def secret(self):
        return ks.ternary_secret(self.n, self.rng)

    # -------------------------------------------------------------------------
    # Images and command lines
    # -------------------------------------------------------------------------

    def to_domain(self, polys, eval_domain):
        if not eval_domain:
            return polys
        return [[ks.forward(self.params, limb, q) for limb, q in zip(poly, self.params.q)] for poly in polys]

    def from_domain(self, polys, eval_domain):
        if not eval_domain:
            return polys
        return [[ks.inverse(self.params, limb, q) for limb, q in zip(poly, self.params.q)] for poly in polys]

    def load(self, handle, polys, level, row, eval_domain=False):
        """Load line of coefficient-domain polys (limbs below l), written in the chosen domain."""
        image = self.to_domain(polys, eval_domain)
        width = self.cfg.word_bytes
        addr = self.env.allocate(len(image) * level * self.n * width)
        self.env.put_image(addr, image)
        domain = "eval" if eval_domain else "coef"
        return f"load h{handle} 0x{addr:x} set={self.number} level={level} polys={len(polys)} {domain} row={row}"

    def ksw(self, dst, src, key, group, window, dst_row, scratch, scratch_row, dnum=None, addr=None):
        dnum = key.dnum if dnum is None else dnum
        addr = key.record_addr if addr is None else addr
        return (f"ksw h{dst} h{src} key=0x{addr:x} dnum={dnum} g={group} w={window} row={dst_row} "
                f"scratch=h{scratch}@{scratch_row}")

    def store(self, handle, level, polys=2):
        addr = self.env.allocate(polys * level * self.n * self.cfg.word_bytes)
        return f"store h{handle} 0x{addr:x}", addr

    def read_back(self, addr, level, eval_domain, polys=2):
        """Coefficient-domain limbs of an image in the design's memory."""
        image = self.env.get_image(addr, polys, level, self.n)
        return self.from_domain(image, eval_domain)

    # -------------------------------------------------------------------------
    # Toy RLWE
    # -------------------------------------------------------------------------

    def message(self):
        return [self.rng.randrange(MESSAGE_T) for _ in range(self.n)]

    def scaled(self, message, level):
        delta = rt.product(self.params.q[:level]) // MESSAGE_T
        return [delta * m for m in message]

    def encrypt(self, secret, message, level, polys=2, extra_secrets=()):
        ciphertext, _ = ks.encrypt(self.params, secret, self.scaled(message, level), level, self.rng,
                                   polys=polys, extra_secrets=extra_secrets)
        return ciphertext

    def check_decryption(self, output, secret, level, message, bound, what):
        """Decrypt a two-polynomial result and check the message and the noise bound."""
        modulus = rt.product(self.params.q[:level])
        values = ks.decrypt(self.params, output, [secret], level)
        scaled = self.scaled(message, level)
        noise = max(abs(rm.centered(v - m, modulus)) for v, m in zip(values, scaled))
        decoded = [round(v * MESSAGE_T / modulus) % MESSAGE_T for v in values]
        wrong = sum(d != m for d, m in zip(decoded, message))
        text = f"{what}: noise {noise} against the bound {bound} (Delta {modulus // MESSAGE_T}), {wrong} wrong"
        if noise > bound or wrong:
            raise CaseFailure(text)
        return text

    def bound(self, level, key, fresh=4):
        """Noise after one switch of a fresh ciphertext: rp_ksw.noise_bound plus the fresh error.

        The switch adds at most d N (3 D / 2) B_e / P + (1 + N) / 2 + 1 (the rounding of each
        half by P, with |r_j| <= 3 D_j / 2 even inside the guard band); the encryption added at
        most B_e = 4.
        """
        return ks.noise_bound(self.params, level, key.alpha) + fresh


# -----------------------------------------------------------------------------
# Shapes
# -----------------------------------------------------------------------------

def layout_shape(cfg):
    """Level, key level, dnum, g, w of the standard case: c = 3 with src, dst and scratch at 2^10."""
    return (2, 3, 3, 2, 2) if cfg.word_bits == 64 else (3, 3, 3, 2, 2)


def plan(cfg, log_n, level, k, polys, group, window, extra=0):
    rows = RowPlan(cfg, log_n)
    src = rows.take(polys * level)
    dst = rows.take(2 * level)
    scratch = rows.take(ks.scratch_limbs(level, k, group, window) + extra)
    return src, dst, scratch, rows


def record_of(env, seq):
    for record in env.captured:
        if record.get("seq") == seq:
            return record
    return None


# -----------------------------------------------------------------------------
# Cases: each takes an environment, the top-level one or the model-only one
# -----------------------------------------------------------------------------

async def case_switch(env, polys, eval_domain, seed=1, unaligned=False):
    """ksw with c = polys against the model, then decryption under the target secret.

    unaligned sets low address bits in both pointers of the key record, which the engine ignores.
    """
    cfg = env.cfg
    level, key_level, dnum, group, window = layout_shape(cfg)
    params = toy_params(cfg, 10, key_level, seed=seed)
    runner = KswRunner(env, params, seed=seed)
    s = runner.secret()
    if polys == 3:
        source, target = ks.signed_product(s, s), s
    else:
        source, target = s, runner.secret()
    key = runner.key(source, target, dnum)
    if unaligned:
        env.poke("key", key.record_addr, ks.record_bytes(key.stream_addr + 0x28, key.seed, key.dnum, key.alpha,
                                                         key.level, key.table_addr + 0x18))
    src, dst, scratch, _ = plan(cfg, 10, level, len(params.p), polys, group, window)
    message = runner.message()
    if polys == 1:
        ciphertext = [[[runner.rng.randrange(q) for _ in range(params.n)] for q in params.q[:level]]]
    else:
        extra = [source] if polys == 3 else []
        ciphertext = runner.encrypt(s, message, level, polys, extra)
    store, addr = runner.store(2, level)
    await env.run([runner.basis(), runner.load(1, ciphertext, level, src, eval_domain),
                   runner.ksw(2, 1, key, group, window, dst, 3, scratch), store])
    output = runner.read_back(addr, level, eval_domain)
    bound = runner.bound(level, key)
    if polys == 1:
        x = ciphertext[0]
        modulus = rt.product(params.q[:level])
        got = ks.decrypt(params, output, [target], level)
        want = ks.decrypt(params, [[[0] * params.n for _ in x], x], [source], level)
        noise = max(abs(rm.centered(a - b, modulus)) for a, b in zip(got, want))
        if noise > bound:
            raise CaseFailure(f"c = 1: o_0 + o_1 s' - x s reaches {noise}, bound {bound}")
        return f"c = 1: |o_0 + o_1 s' - x s| at most {noise} against the bound {bound}"
    return runner.check_decryption(output, target, level, message, bound,
                                   f"c = {polys}, {'evaluation' if eval_domain else 'coefficient'} domain")


async def case_relinearization(env, seed=2):
    """Tensor product of two ciphertexts by mul and mac on the engine, then ksw with s^2 to s."""
    cfg = env.cfg
    level = 2 if cfg.word_bits == 64 else 3
    params = toy_params(cfg, 10, level, seed=seed)
    runner = KswRunner(env, params, seed=seed)
    s = runner.secret()
    key = runner.key(ks.signed_product(s, s), s, level)
    rows = RowPlan(cfg, 10)
    tensor = rows.take(3 * level)
    dst = rows.take(2 * level)
    scratch = rows.take(ks.scratch_limbs(level, len(params.p), 1, 1))
    after = RowPlan(cfg, 10, dst + 2 * level * cfg.rows_per_limb(10))
    row_a, row_b = after.take(2 * level), after.take(2 * level)

    # small messages without scaling, so the product decrypts to (m_a + e_a)(m_b + e_b) exactly
    small = [[runner.rng.randrange(4) for _ in range(params.n)] for _ in range(2)]
    modulus = rt.product(params.q[:level])
    pair = [ks.encrypt(params, s, m, level, runner.rng, error_bound=2) for m in small]
    plain = [[m + e for m, e in zip(message, errors)] for message, (_, errors) in zip(small, pair)]
    zero = [[[0] * params.n for _ in params.q[:level]] for _ in range(3)]
    store, addr = runner.store(4, level)
    await env.run([
        runner.basis(),
        runner.load(1, pair[0][0], level, row_a, True),
        runner.load(2, pair[1][0], level, row_b, True),
        runner.load(3, zero, level, tensor, True),
        "mul h3.0 h1.0 h2.0", "mul h3.1 h1.0 h2.1", "mac h3.1 h1.1 h2.0", "mul h3.2 h1.1 h2.1",
        runner.ksw(4, 3, key, 1, 1, dst, 5, scratch),
        store])
    output = runner.read_back(addr, level, True)
    values = ks.decrypt(params, output, [s], level)
    want = ks.signed_product(*plain)
    noise = max(abs(rm.centered(v - w, modulus)) for v, w in zip(values, want))
    bound = ks.noise_bound(params, level, key.alpha)
    if noise > bound:
        raise CaseFailure(f"relinearization: decryption off the tensor product by {noise}, bound {bound}")
    return f"relinearization: decryption within {noise} of (m_a + e_a)(m_b + e_b), bound {bound}"


async def case_two_secrets(env, seed=3):
    """s to s' and then s' to s'' on the engine, the second ksw reading the first's result."""
    cfg = env.cfg
    level = 2
    params = toy_params(cfg, 10, level, seed=seed)
    runner = KswRunner(env, params, seed=seed)
    secrets = [runner.secret() for _ in range(3)]
    keys = [runner.key(secrets[0], secrets[1], level), runner.key(secrets[1], secrets[2], 1)]
    rows = RowPlan(cfg, 10)
    src, first, second = rows.take(2 * level), rows.take(2 * level), rows.take(2 * level)
    scratch = rows.take(ks.scratch_limbs(level, len(params.p), 1, 1))
    message = runner.message()
    ciphertext = runner.encrypt(secrets[0], message, level)
    store_first, addr_first = runner.store(2, level)
    store_second, addr_second = runner.store(3, level)
    await env.run([runner.basis(), runner.load(1, ciphertext, level, src),
                   runner.ksw(2, 1, keys[0], 1, 1, first, 4, scratch), store_first,
                   runner.ksw(3, 2, keys[1], 1, 1, second, 4, scratch), store_second])
    texts = [runner.check_decryption(runner.read_back(addr_first, level, False), secrets[1], level, message,
                                     runner.bound(level, keys[0]), "s to s'")]
    bound = runner.bound(level, keys[0]) + ks.noise_bound(params, level, keys[1].alpha)
    texts.append(runner.check_decryption(runner.read_back(addr_second, level, False), secrets[2], level,
                                         message, bound, "s' to s''"))
    return "; ".join(texts)


async def case_every_level(env, dnum, seed=4):
    """One key of level L = 3 at every level from L down to 1 (dnum 1, L, or 2 with L odd)."""
    cfg = env.cfg
    key_level = 3
    params = toy_params(cfg, 10, key_level, seed=seed)
    runner = KswRunner(env, params, seed=seed + dnum)
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, dnum)
    lines = [runner.basis()]
    checks = []
    for level in range(key_level, 0, -1):
        src, dst, scratch, _ = plan(cfg, 10, level, len(params.p), 2, 1, 1)
        message = runner.message()
        store, addr = runner.store(2, level)
        lines += [runner.load(1, runner.encrypt(s, message, level), level, src),
                  runner.ksw(2, 1, key, 1, 1, dst, 3, scratch), store]
        checks.append((addr, level, message))
    await env.run(lines)
    texts = []
    for addr, level, message in checks:
        texts.append(runner.check_decryption(runner.read_back(addr, level, False), target, level, message,
                                             runner.bound(level, key), f"dnum {dnum}, level {level}"))
    return "; ".join(texts)


async def case_small_window(env, window, seed=5):
    """w = 1 or 2, a key of d (l + k) limb-digits far above the window (R1)."""
    cfg = env.cfg
    level = 2
    params = toy_params(cfg, 10, 3, seed=seed)
    runner = KswRunner(env, params, seed=seed)
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    group = window
    src, dst, scratch, _ = plan(cfg, 10, level, len(params.p), 2, group, window)
    message = runner.message()
    store, addr = runner.store(2, level)
    await env.run([runner.basis(), runner.load(1, runner.encrypt(s, message, level), level, src),
                   runner.ksw(2, 1, key, group, window, dst, 3, scratch), store])
    limb_digits = ks.digit_count(level, key.alpha) * (level + len(params.p))
    return runner.check_decryption(runner.read_back(addr, level, False), target, level, message,
                                   runner.bound(level, key),
                                   f"g = {group}, w = {window}, key of {limb_digits} limb-digits")


async def case_partial_groups(env, seed=6):
    """g below the digit count, so the inner product's sums cross groups."""
    cfg = env.cfg
    level = 3
    params = toy_params(cfg, 10, level, seed=seed)
    runner = KswRunner(env, params, seed=seed)
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, level)
    texts = []
    # W64 layout holds no l = 3 case with g = 2 at N = 2^10, so g = 1 stands for it there
    shapes = ((1, 1),) if cfg.word_bits == 64 else ((2, 2), (2, 3))
    for group, window in shapes:
        src, dst, scratch, _ = plan(cfg, 10, level, len(params.p), 2, group, window)
        message = runner.message()
        store, addr = runner.store(2, level)
        await env.run(([runner.basis()] if not texts else [])
                      + [runner.load(1, runner.encrypt(s, message, level), level, src),
                         runner.ksw(2, 1, key, group, window, dst, 3, scratch), store])
        texts.append(runner.check_decryption(runner.read_back(addr, level, False), target, level, message,
                                             runner.bound(level, key), f"d = 3, g = {group}, w = {window}"))
    return "; ".join(texts)


async def case_checks(env, seed=7):
    """The invalid reasons of ksw, and the traffic each leaves on the ports."""
    cfg = env.cfg
    params = toy_params(cfg, 10, 3, seed=seed)
    runner = KswRunner(env, params, seed=seed)
    key = runner.key(runner.secret(), runner.secret(), 2, key_level=2)
    level = 2
    src, dst, scratch, rows = plan(cfg, 10, level, len(params.p), 1, 2, 2)
    above_row = rows.take(3)
    bad = runner._key_space(ks.RECORD_BYTES * 2)
    env.poke("key", bad, ks.record_bytes(key.stream_addr, key.seed, 3, 1, 2, key.table_addr))
    env.poke("key", bad + 64, ks.record_bytes(key.stream_addr, key.seed, 1, 0, 2, key.table_addr))
    zeros = [[[0] * params.n for _ in params.q[:level]]]
    above = [[[0] * params.n for _ in params.q[:3]]]
    await env.run([runner.basis(), runner.load(1, zeros, level, src), runner.load(6, above, 3, above_row)])
    record = key.record_addr

    def line(**change):
        fields = dict(dst=2, src=1, key=key, group=2, window=2, dst_row=dst, scratch=3, scratch_row=scratch)
        fields.update(change)
        return runner.ksw(**fields)

    # name, line, traffic allowed on key (none, or the one record read) and the record's address
    rows_limb = cfg.rows_per_limb(10)
    cases = [
        ("g = 0", line(group=0), None),
        ("g above the largest group", line(group=ks.group_max(cfg) + 1), None),
        ("w = 0", line(window=0), None),
        ("record address not aligned", line(addr=record + 8), None),
        ("w < g and w < d", line(group=2, window=1), record),
        ("dnum differs from the record", line(dnum=3), record),
        ("malformed record, dnum not ceil(L / alpha)", line(addr=bad, dnum=3), bad),
        ("malformed record, alpha 0", line(addr=bad + 64, dnum=1), bad + 64),
        ("level above L", line(src=6, group=1, window=1, dst_row=0, scratch_row=6 * rows_limb), record),
    ]
    texts = []
    for name, text, allowed in cases:
        texts.append(await run_with_traffic(env, [text], name, allowed))
    return "; ".join(texts)


async def run_with_traffic(env, lines, name, record_addr):
    """Run lines alone and check the port traffic they leave besides descriptors and records."""
    before_key = len(env.key.ar_log) if env.timing else 0
    before_ct = len(env.ct.ar_log) if env.timing else 0
    await env.run(lines)
    if not env.timing:
        return f"{name}: {rm.record_text(env.model.records[-1])}"
    key_reads = env.key.ar_log[before_key:]
    ct_data = [entry for entry in env.ct.ar_log[before_ct:] if entry[1] == 0]
    problems = []
    if ct_data:
        problems.append(f"{len(ct_data)} data reads on ct")
    if record_addr is None and key_reads:
        problems.append(f"{len(key_reads)} reads on key, none allowed")
    if record_addr is not None:
        for _, ident, addr, beats in key_reads:
            if beats != 1 or addr != record_addr:
                problems.append(f"key read of {beats} beats at 0x{addr:x} besides the record read")
        if len(key_reads) > 1:
            problems.append(f"{len(key_reads)} reads on key, one record read allowed")
    if problems:
        raise CaseFailure(f"{name}: " + "; ".join(problems))
    return f"{name}: {rm.record_text(env.model.records[-1])}, {len(key_reads)} key reads"


async def case_scratch_sharing(env, seed=8):
    """Two ksw on one scratch handle back to back, then two on separate handles together (R3)."""
    cfg = env.cfg
    level = 1
    params = toy_params(cfg, 10, 3, seed=seed)
    runner = KswRunner(env, params, seed=seed)
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    k = len(params.p)
    rows = RowPlan(cfg, 10)
    regions = []
    for _ in range(2):
        regions.append((rows.take(2 * level), rows.take(2 * level), rows.take(ks.scratch_limbs(level, k, 1, 1))))
    messages = [runner.message() for _ in range(2)]
    loads = [runner.load(1 + 10 * i, runner.encrypt(s, messages[i], level), level, regions[i][0]) for i in range(2)]
    await env.run([runner.basis()] + loads)
    texts = []
    for label, scratches in (("shared scratch h3", [(3, regions[0][2]), (3, regions[0][2])]),
                             ("scratch h3 and h13", [(3, regions[0][2]), (13, regions[1][2])])):
        stores = [runner.store(2 + 10 * i, level) for i in range(2)]
        seq = env.produced
        await env.run([runner.ksw(2 + 10 * i, 1 + 10 * i, key, 1, 1, regions[i][1], *scratches[i])
                       for i in range(2)] + [line for line, _ in stores])
        for i in range(2):
            texts.append(runner.check_decryption(runner.read_back(stores[i][1], level, False), target, level,
                                                 messages[i], runner.bound(level, key), f"{label}, ksw {i}"))
        if env.timing:
            first, second = record_of(env, seq), record_of(env, seq + 1)
            overlap = first["retire"] - second["start"]
            texts.append(f"{label}: starts {first['start']}, {second['start']}, retires {first['retire']}, "
                         f"{second['retire']}, the second started {overlap} cycles before the first retired")
    return "; ".join(texts)


async def case_key_error(env, seed=9):
    """SLVERR in the middle of the streamed half, with an ntt and a store alongside."""
    cfg = env.cfg
    level = 2
    params = toy_params(cfg, 10, 3, seed=seed)
    runner = KswRunner(env, params, seed=seed)
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    src, dst, scratch, rows = plan(cfg, 10, level, len(params.p), 2, 1, 1)
    other = rows.take(level)
    other_out = rows.take(level)
    ciphertext = runner.encrypt(s, runner.message(), level)
    side = [[[runner.rng.randrange(q) for _ in range(params.n)] for q in params.q[:level]]]
    await env.run([runner.basis(), runner.load(1, ciphertext, level, src), runner.load(7, side, level, other)])
    middle = key.stream_limb_addr(1, 1) + (params.n * cfg.word_bytes) // 2
    env.read_error("key", middle - middle % 64, 64)
    store_side, _ = runner.store(8, level, polys=1)
    store_dst, _ = runner.store(2, level)
    seq = env.produced
    await env.run([runner.ksw(2, 1, key, 1, 1, dst, 3, scratch), f"ntt h8 h7 row={other_out}", store_side,
                   store_dst])
    env.clear_errors()
    statuses = [rm.STATUS_NAMES[r["status"]] for r in env.model.records[seq:]]
    return "key stream SLVERR: " + ", ".join(statuses)


async def case_ecc_error(env, seed=10, after_stream=False):
    """A double error armed while the ksw streams its key, or after its stream has ended, with a
    store alongside that only reads."""
    cfg = env.cfg
    level = 2
    params = toy_params(cfg, 10, 3, seed=seed)
    runner = KswRunner(env, params, seed=seed)
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    src, dst, scratch, rows = plan(cfg, 10, level, len(params.p), 2, 1, 1)
    other = rows.take(level)
    side = [[[runner.rng.randrange(q) for _ in range(params.n)] for q in params.q[:level]]]
    await env.run([runner.basis(), runner.load(1, runner.encrypt(s, runner.message(), level), level, src),
                   runner.load(7, side, level, other)])
    store_side, _ = runner.store(7, level, polys=1)
    seq = env.produced
    await env.submit([runner.ksw(2, 1, key, 1, 1, dst, 3, scratch), store_side])
    if env.timing:
        beats = env.key.read_beats
        stream_beats = key.sizes()["stream"] // 64
        if after_stream:
            # the stream of this level read: no stream read in flight and no new beat for a while,
            # with the last inner products and ModDown still to run
            await env.wait_key_beats(beats + 2 * params.n * cfg.word_bytes // 64)
            await env.wait_stream_end(quiet=300)
            if record_of(env, seq) is not None:
                raise CaseFailure(f"the ksw retired before the error was armed after its stream: "
                                  f"record {record_of(env, seq)}")
        else:
            await env.wait_key_beats(beats + 2 * params.n * cfg.word_bytes // 64)
            # a stream read in flight, because the stream pauses on its window credits
            await env.wait_stream_read()
            # the error must be armed inside the key window: the ksw still running, its stream unfinished
            if record_of(env, seq) is not None or env.key.read_beats - beats >= stream_beats:
                raise CaseFailure(f"the ksw left its key window before the error was armed: "
                                  f"{env.key.read_beats - beats} of {stream_beats} stream beats read, "
                                  f"record {record_of(env, seq)}")
    await env.write("ECC_INJECT", 2 | (1 << 8))
    await env.wait_retired()
    record = record_of(env, seq)
    observed = rm.STATUS_NAMES[record["status"]] if record and record["status"] < 6 else record
    env.patch(seq, rm.ECC_ERROR)
    handle = env.model.handles[2]
    if handle is not None:
        handle.poison = [True] * 3
        env.model.spad.forget_rows(handle.base, 2 * level * cfg.rows_per_limb(10))
    await env.check()
    store_dst, _ = runner.store(2, level)
    await env.run([store_dst])
    uncorrected = await env.read("ECC_UNCORR")
    if env.timing and uncorrected < 1:
        raise CaseFailure(f"ECC_UNCORR {uncorrected} after the injected double error")
    return f"ksw with an injected double error: {observed}, ECC_UNCORR {uncorrected}"


async def case_timed(env, log_n, q_count, p_count, dnum, group, window, polys=2, seed=11, target=None):
    """One ksw alone, timed from its start cycle to its retire cycle, with the PERF counters."""
    cfg = env.cfg
    params = toy_params(cfg, log_n, q_count, p_count, seed=seed)
    p_count = len(params.p)
    runner = KswRunner(env, params, seed=seed)
    s, secret = runner.secret(), runner.secret()
    key = runner.key(s, secret, dnum)
    level = q_count
    src, dst, scratch, _ = plan(cfg, log_n, level, p_count, polys, group, window)
    message = runner.message()
    await env.run([runner.basis(), runner.load(1, runner.encrypt(s, message, level, polys), level, src, True)])
    await env.write("PERF_CTRL", 1)
    seq = env.produced
    store, addr = runner.store(2, level)
    await env.run([runner.ksw(2, 1, key, group, window, dst, 3, scratch)])
    counters = []
    for name, offset in PERF_REGS:
        counters.append(f"{name} {await env.read64_at(offset)}")
    await env.run([store])
    text = runner.check_decryption(runner.read_back(addr, level, True), secret, level, message,
                                   runner.bound(level, key), f"N = 2^{log_n}, l = {level}, k = {p_count}")
    if not env.timing:
        return text
    record = record_of(env, seq)
    cycles = (record["retire"] - record["start"]) & 0xFFFFFFFF
    summary = (f"ksw N = 2^{log_n}, l = {level}, k = {p_count}, dnum {dnum}, g = {group}, w = {window}, "
               f"{cfg.name}: {cycles} cycles from start to retirement; " + ", ".join(counters))
    if target is not None and cycles > target:
        raise CaseFailure(f"{summary}; target {target} missed")
    return summary + "; " + text


# -----------------------------------------------------------------------------
# Model-only environment
# -----------------------------------------------------------------------------

class ModelEnv:
    """The calls of the cases on the model alone, to check the cases before the design runs them."""

    timing = False

    def __init__(self, cfg_sel, seed=1):
        self.model = rm.Model(cfg_sel)
        self.model.keyswitch_built = True
        self.cfg = self.model.cfg
        self.rng = random.Random(seed)
        self.ct_mem = self.model.ct
        self.key_mem = self.model.key
        self.produced = 0
        self.image_next = 0x0100_0000
        for name, value in (("CMD_BASE_LO", 0x1_0000), ("CMD_SIZE", 8), ("CPL_BASE_LO", 0x2_0000)):
            self.model.write_reg(rm.REG[name], value)
        self.model.write_reg(rm.REG["CTRL"], rm.CTRL_ENABLE)

    @property
    def captured(self):
        return self.model.records

    def poke(self, port, addr, data):
        (self.model.ct if port == "ct" else self.model.key).write(addr, data)

    def read_error(self, port, start, length):
        (self.model.ct if port == "ct" else self.model.key).read_errors.append((start, start + length))

    def clear_errors(self):
        for memory in (self.model.ct, self.model.key):
            memory.read_errors.clear()
            memory.write_errors.clear()

    def allocate(self, size):
        addr = self.image_next
        self.image_next += (size + 0xFFF) & ~0xFFF
        return addr

    def put_image(self, addr, polys):
        width = self.cfg.word_bytes
        code = "Q" if width == 8 else "I"
        for poly in polys:
            for limb in poly:
                self.poke("ct", addr, struct.pack(f"<{len(limb)}{code}", *limb))
                addr += len(limb) * width

    def get_image(self, addr, polys, limbs, n):
        width = self.cfg.word_bytes
        data = self.model.ct.read(addr, polys * limbs * n * width)
        values = struct.unpack(f"<{len(data) // width}{'Q' if width == 8 else 'I'}", data)
        return [[list(values[(p * limbs + j) * n:(p * limbs + j + 1) * n]) for j in range(limbs)]
                for p in range(polys)]

    async def submit(self, lines):
        for line in lines:
            data = rm.rp_asm.assemble_bytes(line)
            self.model.ct.write(self.model.descriptor_addr(self.produced), data)
            self.produced += 1
        self.model.write_reg(rm.REG["CMD_PROD"], self.produced)

    async def wait_retired(self):
        return

    async def run(self, lines, check=True):
        await self.submit(lines)

    async def check(self):
        return

    async def write(self, name, value):
        self.model.write_reg(rm.REG.get(name, name) if isinstance(name, str) else name, value)

    async def read(self, name):
        value = self.model.read_reg(rm.REG.get(name, name) if isinstance(name, str) else name)
        return 0 if value is None else value

    async def read64_at(self, offset):
        return 0

    def patch(self, seq, status):
        for record in self.model.records:
            if record["seq"] == seq:
                record["status"] = status
