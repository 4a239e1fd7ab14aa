# =============================================================================
# test_klss.py : ksw and auto with decomposed keys at the top level
# =============================================================================

import cocotb

import rp_auto_model as ra
import rp_klss as kl
import rp_ksw as ks
import rp_ksw_cases as kc
import rp_model as rm
import rp_tables as rt
from rp_env import RING_BASE, TestFailure
from test_hoist import HoistPlan, HoistRunner
from test_ksw import BehindCase, KswEnv, first_lane_uops, first_read, record_of_seq
from test_top import LONG, first_cycle_write, load_image

HUGE = dict(timeout_time=5000, timeout_unit="ms")

# handles of the cases
SRC, DST, SCRATCH, SIDE, SIDE_OUT = 1, 2, 3, 7, 8


# -----------------------------------------------------------------------------
# Parameter sets and shapes
# -----------------------------------------------------------------------------

def klss_params(cfg, log_n, q_count, p_count, a_count, seed=1):
    """20-bit Q and P primes under T primes as wide as the word allows."""
    top = 60 if cfg.word_bits == 64 else 31
    return rt.ParamSet.random(log_n, q_count, p_count, bits=[20] * (q_count + p_count) + [top] * a_count,
                              word_bits=cfg.word_bits, seed=seed, a_count=a_count)


class Shape:
    """A decomposed key and the command that uses it at its key level.

    q_count, k, a_count: the set; key_level, dnum, beta: the key; extra: T primes beyond the
    smallest r' of the T condition (r' < k_a when the set has more); group and window default to d.
    """

    def __init__(self, q_count, k, a_count, key_level, dnum, beta, extra=0, group=None, window=None):
        self.q_count, self.k, self.a_count = q_count, k, a_count
        self.key_level, self.dnum, self.beta, self.extra = key_level, dnum, beta, extra
        self.alpha = -(-key_level // dnum)
        self.group, self.window = group, window

    def digits(self, level):
        return ks.digit_count(level, self.alpha)

    def gw(self, level):
        d = self.digits(level)
        return (self.group or d), (self.window or d)


# W64 layout holds 32 limbs at N = 2^10 and W32 layout 64
SWITCH_SHAPES = {
    64: Shape(3, 1, 3, 2, 1, 1),          # d = 1, three key groups, r' < k_a
    32: Shape(3, 2, 5, 3, 2, 2),          # d = 2, beta = 2 not dividing l = 3
}
AUTO_SHAPES = {
    64: Shape(3, 1, 3, 2, 1, 1),
    32: Shape(3, 1, 4, 3, 2, 1),          # l = 3 not divisible by dnum 2
}
LEVEL_SHAPES = {
    (64, "dnum1"): Shape(3, 1, 2, 3, 1, 2),     # beta = 2 divides neither l = 3 nor k = 1, r' = k_a
    (64, "dnum_l"): Shape(2, 1, 2, 2, 2, 1),    # d = 2, r' = 1 < k_a
    (32, "dnum1"): Shape(3, 2, 5, 3, 1, 2),
    (32, "dnum_l"): Shape(4, 2, 4, 4, 4, 2),    # d = 4, g = w = d at each level
    (32, "dnum2"): Shape(4, 2, 4, 4, 2, 3),     # cut digit at l = 3, beta = 3 dividing neither k nor L
}
GROUP_SHAPES = {
    64: Shape(2, 2, 2, 2, 1, 1),          # d = 1, four key groups
    32: Shape(4, 2, 4, 4, 1, 1),          # d = 1, six key groups
}


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------

class KlssRunner(HoistRunner):
    """Keys, images and command lines of one parameter set, hybrid and decomposed keys alike."""

    def decomposed(self, source, target, dnum, beta, tprimes=None, key_level=None, extra=0):
        hybrid = ks.make_key(self.params, source, target, dnum, self.rng, key_level=key_level)
        needed = kl.tprimes_needed(self.params, hybrid.level, hybrid.alpha, beta)
        tprimes = needed + extra if tprimes is None else tprimes
        key = kl.decompose(hybrid, beta, tprimes)
        sizes = key.sizes()
        key.place(self._key_space(ks.RECORD_BYTES), self._key_space(sizes["image"]),
                  self._key_space(sizes["table"]), self._key_space(sizes["groups"]))
        key.write(lambda addr, data: self.env.poke("key", addr, data))
        return key

    def shaped(self, shape, source, target):
        return self.decomposed(source, target, shape.dnum, shape.beta, key_level=shape.key_level,
                               extra=shape.extra)

    def rotation(self, shape, secret, k, polys):
        """The decomposed key of X -> X^k and the secret that decrypts the result."""
        image = ra.substitute_signed(secret, k)
        if polys == 3:
            return self.shaped(shape, ks.signed_product(image, image), image), image
        return self.shaped(shape, image, secret), secret

    def ksw(self, dst, src, key, group, window, dst_row, scratch, scratch_row, dnum=None, addr=None,
            tprimes=None):
        line = super().ksw(dst, src, key, group, window, dst_row, scratch, scratch_row, dnum, addr)
        tprimes = getattr(key, "tprimes", 0) if tprimes is None else tprimes
        return line + (f" tprimes={tprimes}" if tprimes else "")

    def auto_line(self, dst, src, key, k, group, window, dst_row, scratch, scratch_row, tprimes=None, addr=None):
        tprimes = getattr(key, "tprimes", 0) if tprimes is None else tprimes
        addr = key.record_addr if addr is None else addr
        return (f"auto h{dst} h{src} key=0x{addr:x} dnum={key.dnum} k={k} g={group} w={window} row={dst_row} "
                f"scratch=h{scratch}@{scratch_row}" + (f" tprimes={tprimes}" if tprimes else ""))

    def pair(self, polys):
        """Source and target secret of a ksw with c = polys (s^2 to s for c = 3)."""
        s = self.secret()
        if polys == 3:
            return s, ks.signed_product(s, s), s
        return s, s, self.secret()

    def ciphertext(self, polys, level, secret):
        if polys == 1:
            return [[[self.rng.randrange(q) for _ in range(self.n)] for q in self.params.q[:level]]], None
        message = self.message()
        extra = [ks.signed_product(secret, secret)] if polys == 3 else []
        return self.encrypt(secret, message, level, polys, extra), message

    def check_switch(self, output, ciphertext, message, source, target, level, key, what):
        """Decryption of a ksw result: the message for c = 2, 3, o_0 + o_1 s' close to x s for c = 1."""
        bound = self.bound(level, key, fresh=4 if len(ciphertext) > 1 else 0)
        if len(ciphertext) > 1:
            return self.check_decryption(output, target, level, message, bound, what)
        params = self.params
        x = ciphertext[0]
        modulus = rt.product(params.q[:level])
        got = ks.decrypt(params, output, [target], level)
        want = ks.decrypt(params, [[[0] * params.n for _ in x], x], [source], level)
        noise = max(abs(rm.centered(a - b, modulus)) for a, b in zip(got, want))
        if noise > bound:
            raise kc.CaseFailure(f"{what}: o_0 + o_1 s' - x s reaches {noise}, bound {bound}")
        return f"{what}: |o_0 + o_1 s' - x s| at most {noise} against the bound {bound}"


def make_runner(env, shape, seed, number=0, log_n=10):
    params = klss_params(env.cfg, log_n, shape.q_count, shape.k, shape.a_count, seed=seed)
    return KlssRunner(env, params, number=number, seed=seed)


def plan(cfg, level, k, polys, group, window, tprimes, auto=False, rows=None):
    rows = rows or kc.RowPlan(cfg, 10)
    src = rows.take(polys * level)
    dst = rows.take(2 * level)
    scratch = rows.take(kl.scratch_limbs(level, k, group, window, tprimes, polys if auto else 0))
    return src, dst, scratch, rows


def statuses(env, first, count):
    return [rm.STATUS_NAMES[r["status"]] for r in env.model.records[first:first + count]]


def expect_statuses(env, first, wanted, what):
    got = statuses(env, first, len(wanted))
    if got != wanted:
        raise kc.CaseFailure(f"{what}: the model gives {got}, the case expects {wanted}")


def expect_detail(env, name, status, detail):
    record = env.model.records[-1]
    if (record["status"], record["detail"]) != (status, detail):
        raise kc.CaseFailure(f"{name}: the model gives {rm.record_text(record)}, the case expects "
                             f"{rm.STATUS_NAMES[status]}/{rm.DETAIL_NAMES[detail]}")


# -----------------------------------------------------------------------------
# Cases: each takes an environment, the top-level one or the model-only one
# -----------------------------------------------------------------------------

async def case_switch(env, polys, eval_domain, seed=41, unaligned=False):
    """ksw with c = polys and a decomposed key against the model, then decryption.

    unaligned sets low address bits in the three pointers of the key record and a seed in words 1 to 4,
    all of which the engine ignores.
    """
    cfg = env.cfg
    shape = SWITCH_SHAPES[cfg.word_bits]
    runner = make_runner(env, shape, seed)
    s, source, target = runner.pair(polys)
    key = runner.shaped(shape, source, target)
    if unaligned:
        env.poke("key", key.record_addr, kl.record_bytes(key.image_addr + 0x28, key.dnum, key.alpha, key.level,
                                                         key.beta, key.tprimes, key.digit_addr + 0x18,
                                                         key.group_addr + 0x3F, bytes(range(1, 33))))
    level = shape.key_level
    group, window = shape.gw(level)
    src, dst, scratch, _ = plan(cfg, level, shape.k, polys, group, window, key.tprimes)
    ciphertext, message = runner.ciphertext(polys, level, s)
    store, addr = runner.store(DST, level)
    seq = env.produced
    await env.run([runner.basis(), runner.load(SRC, ciphertext, level, src, eval_domain),
                   runner.ksw(DST, SRC, key, group, window, dst, SCRATCH, scratch), store])
    expect_statuses(env, seq, ["OK"] * 4, "decomposed ksw")
    output = runner.read_back(addr, level, eval_domain)
    return runner.check_switch(output, ciphertext, message, source, target, level, key,
                               f"c = {polys}, {'evaluation' if eval_domain else 'coefficient'} domain, "
                               f"{len(kl.active_groups(shape.q_count, level, shape.k, shape.beta))} key groups, "
                               f"r' = {key.tprimes} of {shape.a_count}")


async def case_auto(env, polys, eval_domain, seed=42):
    """auto with k = 5 and k = 2N - 1 and decomposed keys, against the model and by decryption."""
    cfg = env.cfg
    shape = AUTO_SHAPES[cfg.word_bits]
    runner = make_runner(env, shape, seed)
    secret = runner.secret()
    level = shape.key_level
    group, window = shape.gw(level)
    texts = []
    lines = [runner.basis()]
    stores = []
    ciphertext, message = runner.source(polys, level, secret)
    for e in (5, 2 * runner.n - 1):
        key, decrypt_secret = runner.rotation(shape, secret, e, polys)
        src, dst, scratch, _ = plan(cfg, level, shape.k, polys, group, window, key.tprimes, auto=True)
        store, addr = runner.store(DST, level)
        if len(lines) == 1:
            lines.append(runner.load(SRC, ciphertext, level, src, eval_domain))
        lines += [runner.auto_line(DST, SRC, key, e, group, window, dst, SCRATCH, scratch), store]
        stores.append((e, key, decrypt_secret, addr))
    seq = env.produced
    await env.run(lines)
    expect_statuses(env, seq, ["OK"] * len(lines), "decomposed auto")
    for e, key, decrypt_secret, addr in stores:
        bound = runner.bound(level, key, fresh=4 if polys > 1 else 0)
        texts.append(runner.check_rotation(runner.read_back(addr, level, eval_domain), ciphertext, message, secret,
                                           decrypt_secret, level, e, bound,
                                           f"auto c = {polys}, {'evaluation' if eval_domain else 'coefficient'}"))
    return "; ".join(texts)


async def case_every_level(env, kind, seed=43):
    """One decomposed key at every level from L down to 1, g = w = d at each level."""
    cfg = env.cfg
    shape = LEVEL_SHAPES[(cfg.word_bits, kind)]
    runner = make_runner(env, shape, seed)
    polys = 1 if cfg.word_bits == 64 and kind == "dnum1" else 2
    s, source, target = runner.pair(polys)
    key = runner.shaped(shape, source, target)
    texts = []
    for level in range(shape.key_level, 0, -1):
        group, window = shape.gw(level)
        src, dst, scratch, _ = plan(cfg, level, shape.k, polys, group, window, key.tprimes)
        ciphertext, message = runner.ciphertext(polys, level, s)
        store, addr = runner.store(DST, level)
        await env.run(([runner.basis()] if not texts else [])
                      + [runner.load(SRC, ciphertext, level, src),
                         runner.ksw(DST, SRC, key, group, window, dst, SCRATCH, scratch), store])
        expect_statuses(env, env.produced - 3, ["OK"] * 3, f"level {level}")
        groups = kl.active_groups(shape.q_count, level, shape.k, shape.beta)
        texts.append(runner.check_switch(runner.read_back(addr, level, False), ciphertext, message, source, target,
                                         level, key, f"l = {level}, d = {shape.digits(level)}, "
                                         f"groups {[len(g[2]) for g in groups]}, r' = {key.tprimes}"))
    return "; ".join(texts)


async def case_window(env, seed=44):
    """A group above d and a window of 2 d + 1 on one source, evaluation domain, c = 1 (W64) or 2."""
    cfg = env.cfg
    shape = SWITCH_SHAPES[cfg.word_bits]
    runner = make_runner(env, shape, seed)
    polys = 1 if cfg.word_bits == 64 else 2
    s, source, target = runner.pair(polys)
    key = runner.shaped(shape, source, target)
    level = shape.key_level
    d = shape.digits(level)
    group, window = d + 1, 2 * d + 1
    src, dst, scratch, _ = plan(cfg, level, shape.k, polys, group, window, key.tprimes)
    ciphertext, message = runner.ciphertext(polys, level, s)
    store, addr = runner.store(DST, level)
    await env.run([runner.basis(), runner.load(SRC, ciphertext, level, src, True),
                   runner.ksw(DST, SRC, key, group, window, dst, SCRATCH, scratch), store])
    expect_statuses(env, env.produced - 4, ["OK"] * 4, "wide window")
    return runner.check_switch(runner.read_back(addr, level, True), ciphertext, message, source, target, level,
                               key, f"d = {d}, g = {group}, w = {window}")


async def case_groups(env, seed=45):
    """d = 1 with four (W64) or six (W32) key groups, so each constant slot serves a digit block and
    group blocks in turn, coefficient then evaluation domain."""
    cfg = env.cfg
    shape = GROUP_SHAPES[cfg.word_bits]
    runner = make_runner(env, shape, seed)
    s, source, target = runner.pair(2)
    key = runner.shaped(shape, source, target)
    level = shape.key_level
    group, window = shape.gw(level)
    src, dst, scratch, _ = plan(cfg, level, shape.k, 2, group, window, key.tprimes)
    texts = []
    for eval_domain in (False, True):
        ciphertext, message = runner.ciphertext(2, level, s)
        store, addr = runner.store(DST, level)
        await env.run(([runner.basis()] if not texts else [])
                      + [runner.load(SRC, ciphertext, level, src, eval_domain),
                         runner.ksw(DST, SRC, key, group, window, dst, SCRATCH, scratch), store])
        expect_statuses(env, env.produced - 3, ["OK"] * 3, "key groups")
        groups = kl.active_groups(shape.q_count, level, shape.k, shape.beta)
        texts.append(runner.check_switch(runner.read_back(addr, level, eval_domain), ciphertext, message, source,
                                         target, level, key, f"{len(groups)} key groups with d = 1, "
                                         f"{'evaluation' if eval_domain else 'coefficient'} domain"))
    return "; ".join(texts)


async def case_busy_lanes(env, seed=46):
    """An evaluation-domain ksw behind transforms on another set that keep the lanes busy, on the
    scratch that the same ksw of another source has just used, so a conversion that starts before
    the inverse transform of its digit reads the other source's copy. W32 layout adds an auto
    of each domain behind the same transforms."""
    cfg = env.cfg
    shape = SWITCH_SHAPES[64] if cfg.word_bits == 64 else Shape(3, 1, 4, 2, 1, 1)
    runner = make_runner(env, shape, seed)
    level = shape.key_level
    group, window = shape.gw(level)
    secret = runner.secret()
    polys = 1 if cfg.word_bits == 64 else 2
    key = runner.shaped(shape, secret, runner.secret())
    target = key.hybrid.target
    rows = kc.RowPlan(cfg, 10)
    sources = [rows.take(polys * level), rows.take(polys * level)]
    dst = rows.take(2 * level)
    scratch = rows.take(kl.scratch_limbs(level, shape.k, group, window, key.tprimes,
                                         polys if cfg.word_bits == 32 else 0))
    busy_limbs = 4 if cfg.word_bits == 64 else 8
    busy_row = rows.take(busy_limbs)
    other = kc.toy_params(cfg, 10, busy_limbs, p_count=1, seed=seed + 1)
    other_runner = kc.KswRunner(env, other, number=1, seed=seed)
    busy = [[[other_runner.rng.randrange(q) for _ in range(other.n)] for q in other.q[:busy_limbs]]]
    transforms = ["ntt h20", "intt h20"] * 3

    texts = []
    first, first_message = runner.ciphertext(polys, level, secret)
    second, second_message = runner.ciphertext(polys, level, secret)
    store_first, addr_first = runner.store(DST, level)
    store_second, addr_second = runner.store(DST, level)
    lines = [runner.basis(), other_runner.basis(), other_runner.load(20, busy, busy_limbs, busy_row),
             runner.load(SRC, first, level, sources[0], True), runner.load(4, second, level, sources[1], True),
             runner.ksw(DST, SRC, key, group, window, dst, SCRATCH, scratch), store_first]
    await env.run(lines)
    expect_statuses(env, env.produced - len(lines), ["OK"] * len(lines), "ksw before the transforms")

    # the transforms issue first and the ksw issues behind them at once, nothing else holding it
    lines = transforms + [runner.ksw(DST, 4, key, group, window, dst, SCRATCH, scratch), store_second]
    await env.run(lines)
    expect_statuses(env, env.produced - len(lines), ["OK"] * len(lines), "ksw behind busy lanes")
    for label, ciphertext, message, addr in (("first source", first, first_message, addr_first),
                                             ("second source behind the transforms", second, second_message,
                                              addr_second)):
        texts.append(runner.check_switch(runner.read_back(addr, level, True), ciphertext, message, secret, target,
                                         level, key, label))
    if cfg.word_bits == 32:
        e = 5
        rotation, decrypt_secret = runner.rotation(shape, secret, e, polys)
        for eval_domain in (True, False):
            source_row = sources[1]
            ciphertext, message = runner.source(polys, level, secret)
            store, addr = runner.store(DST, level)
            lines = [runner.load(4, ciphertext, level, source_row, eval_domain)] + transforms + [
                runner.auto_line(DST, 4, rotation, e, group, window, dst, SCRATCH, scratch), store]
            await env.run(lines)
            expect_statuses(env, env.produced - len(lines), ["OK"] * len(lines), "auto behind busy lanes")
            texts.append(runner.check_rotation(runner.read_back(addr, level, eval_domain), ciphertext, message,
                                               secret, decrypt_secret, level, e, runner.bound(level, rotation),
                                               f"auto behind the transforms, "
                                               f"{'evaluation' if eval_domain else 'coefficient'} domain"))
    return "; ".join(texts)


async def case_checks(env, seed=47):
    """Every check that a decomposed key adds, before traffic and after the record read, with the
    traffic each leaves on the ports, then a store of the poisoned dst and a ksw that succeeds."""
    cfg = env.cfg
    k, k_a, level = 1, 3, 2
    params = klss_params(cfg, 10, 3, k, k_a, seed=seed)
    runner = KlssRunner(env, params, seed=seed)
    s, target = runner.secret(), runner.secret()
    key = runner.decomposed(s, target, 2, 1, key_level=2)
    low = runner.decomposed(s, target, 1, 1, key_level=1)
    hybrid = runner.key(s, target, 2, key_level=2)
    rows_limb = cfg.rows_per_limb(10)
    rows = kc.RowPlan(cfg, 10)
    src, dst = rows.take(level), rows.take(2 * level)
    size = kl.scratch_limbs(level, k, 2, 2, key.tprimes)
    hybrid_size = ks.scratch_limbs(level, k, 2, 2)
    scratch = rows.take(size)
    end = cfg.rows - size * rows_limb

    # records of one field each off the key's, in a space of their own
    bad = runner._key_space(16 * ks.RECORD_BYTES)

    def record(slot, dnum=2, alpha=1, key_level=2, beta=1, tprimes=key.tprimes):
        addr = bad + slot * ks.RECORD_BYTES
        env.poke("key", addr, kl.record_bytes(key.image_addr, dnum, alpha, key_level, beta, tprimes,
                                               key.digit_addr, key.group_addr))
        return addr

    ciphertext = [[[runner.rng.randrange(q) for _ in range(params.n)] for q in params.q[:level]]]
    await env.run([runner.basis(), runner.load(SRC, ciphertext, level, src)])

    def line(**change):
        fields = dict(dst=DST, src=SRC, key=key, group=2, window=2, dst_row=dst, scratch=SCRATCH,
                      scratch_row=scratch)
        fields.update(change)
        return runner.ksw(**fields)

    record_addr = key.record_addr
    before = [
        ("r' above k_a", line(tprimes=k_a + 1), rm.INV_SHAPE),
        ("r' above k_a and w above 127", line(tprimes=k_a + 1, window=128), rm.INV_SHAPE),
        ("w = 128 with a decomposed key", line(window=128), rm.INV_WINDOW),
        ("g = 0 with a decomposed key", line(group=0), rm.INV_WINDOW),
        ("g above the largest group with a decomposed key", line(group=ks.group_max(cfg) + 1), rm.INV_WINDOW),
        ("unaligned record with a decomposed key", line(addr=record_addr + 8), rm.INV_ALIGN),
        ("scratch one limb past the last row at the decomposed size", line(scratch_row=end + rows_limb),
         rm.INV_REGION),
        ("dst over the last limb of the decomposed scratch", line(dst_row=scratch + (size - 1) * rows_limb),
         rm.INV_OVERLAP),
        ("auto with k even and r' above k_a", runner.auto_line(DST, SRC, key, 4, 2, 2, dst, SCRATCH, scratch,
                                                               tprimes=k_a + 1), rm.INV_AUTO_K),
    ]
    after = [
        ("decomposed record with a descriptor r' of 0", line(tprimes=0), rm.INV_DNUM, record_addr),
        ("hybrid record with a descriptor r' of 1", line(addr=hybrid.record_addr, tprimes=1), rm.INV_DNUM,
         hybrid.record_addr),
        ("record r' other than the descriptor's", line(tprimes=key.tprimes + 1), rm.INV_DNUM, record_addr),
        ("beta 0 with a record r' of 1", line(addr=record(0, beta=0, tprimes=1), tprimes=1), rm.INV_DNUM, None),
        ("beta 0 with a record r' of 1 and a descriptor r' of 0", line(addr=record(8, beta=0, tprimes=1), tprimes=0),
         rm.INV_DNUM, None),
        ("beta 1 with a record r' of 0", line(addr=record(1, tprimes=0), tprimes=0), rm.INV_DNUM, None),
        ("beta above max(L, k)", line(addr=record(2, beta=3)), rm.INV_DNUM, None),
        ("L above the Q primes", line(addr=record(3, dnum=4, key_level=4, beta=4)),
         rm.INV_DNUM, None),
        ("dnum not ceil(L / alpha)", line(addr=record(4, dnum=3), dnum=3), rm.INV_DNUM, None),
        ("descriptor dnum other than the record's", line(dnum=1), rm.INV_DNUM, record_addr),
        ("alpha 0", line(addr=record(5, alpha=0)), rm.INV_DNUM, None),
        ("L = 0", line(addr=record(6, key_level=0)), rm.INV_DNUM, None),
        ("bad beta before level above L and g < d", line(addr=record(7, dnum=1, key_level=1, beta=2), dnum=1,
                                                         group=1), rm.INV_DNUM, None),
        ("level above L", line(key=low, group=1, window=1), rm.INV_LEVEL, low.record_addr),
        ("level above L before g < d", line(key=low, group=1, window=2), rm.INV_LEVEL, low.record_addr),
        ("g < d", line(group=1, window=2), rm.INV_WINDOW, record_addr),
        ("w < d", line(group=2, window=1), rm.INV_WINDOW, record_addr),
    ]
    texts = []
    for name, text, reason in before:
        texts.append(await kc.run_with_traffic(env, [text], name, None))
        expect_detail(env, name, rm.INVALID, reason)
    for name, text, reason, addr in after:
        if addr is None:
            addr = int(text.split("key=")[1].split()[0], 16)
        texts.append(await kc.run_with_traffic(env, [text], name, addr))
        expect_detail(env, name, rm.INVALID, reason)

    # dst resident and poisoned after a record check, the scratch handle gone
    store, _ = runner.store(DST, level)
    await env.run([store])
    expect_statuses(env, env.produced - 1, ["POISONED"], "store of dst after a failed record check")

    # the decomposed scratch at the last rows, and dst right behind the decomposed scratch: OK, where
    # the hybrid sizes give REGION and OVERLAP if they are larger
    after_scratch = scratch + size * rows_limb
    hybrid_fails = hybrid_size > size
    for name, change, reason in (("scratch ending at the last row", dict(scratch_row=end), rm.INV_REGION),
                                 ("dst right behind the scratch", dict(dst_row=after_scratch), rm.INV_OVERLAP)):
        out_store, addr = runner.store(DST, level)
        seq = env.produced
        await env.run([line(**change), out_store, line(key=hybrid, tprimes=0, **change)])
        expect_statuses(env, seq, ["OK", "OK", "INVALID" if hybrid_fails else "OK"], name)
        if hybrid_fails:
            expect_detail(env, f"{name} at the hybrid size", rm.INVALID, reason)
        texts.append(runner.check_switch(runner.read_back(addr, level, False), ciphertext, None, s, target, level,
                                         key, f"{name}, decomposed scratch of {size} limbs, hybrid {hybrid_size}"))
    return "; ".join(texts)


async def case_hoist_records(env, seed=48):
    """hoist and hrot with a decomposed record or one with beta or r' other than 0 (DNUM), and the
    tprimes byte of their descriptors, which they ignore."""
    cfg = env.cfg
    params = klss_params(cfg, 10, 2, 1, 2, seed=seed)
    runner = KlssRunner(env, params, seed=seed)
    secret = runner.secret()
    level, dnum = 2, 2
    hybrid, decrypt_secret = runner.rotation_key(secret, 5, dnum, None, 2)
    shape = Shape(2, 1, 2, 2, 2, 1)
    decomposed, _ = runner.rotation(shape, secret, 5, 2)
    plan_rows = HoistPlan(cfg, 10, level, 1, 2, dnum, 1, 1, True)
    ciphertext, message = runner.source(2, level, secret)
    bad = runner._key_space(4 * ks.RECORD_BYTES)
    only_tprimes, only_beta = bad, bad + ks.RECORD_BYTES
    env.poke("key", only_tprimes, kl.record_bytes(hybrid.stream_addr, dnum, 1, 2, 0, 1, hybrid.table_addr, 0,
                                                  hybrid.seed))
    env.poke("key", only_beta, kl.record_bytes(hybrid.stream_addr, dnum, 1, 2, 1, 0, hybrid.table_addr, 0,
                                               hybrid.seed))
    await env.run([runner.basis(), runner.load(1, ciphertext, level, plan_rows.src, True)])

    def hoist(addr, extra=""):
        return (f"hoist h5 h1 key=0x{addr:x} dnum={dnum} row={plan_rows.raised} "
                f"scratch=h9@{plan_rows.scratch[0]}" + extra)

    def hrot(addr, extra=""):
        return (f"hrot h2 h1 h5 key=0x{addr:x} k=5 g=1 w=1 row={plan_rows.dst[0]} "
                f"scratch=h9@{plan_rows.scratch[0]}" + extra)

    texts = []
    for name, text in (("hoist with a decomposed record", hoist(decomposed.record_addr)),
                       ("hoist with r' 1 and beta 0", hoist(only_tprimes)),
                       ("hoist with beta 1 and r' 0", hoist(only_beta))):
        await env.run([text])
        expect_detail(env, name, rm.INVALID, rm.INV_DNUM)
        texts.append(f"{name}: {rm.record_text(env.model.records[-1])}")
    await env.run([hoist(hybrid.record_addr, " tprimes=1")])
    expect_statuses(env, env.produced - 1, ["OK"], "hoist with tprimes 1 and a hybrid record")
    for name, text in (("hrot with a decomposed record", hrot(decomposed.record_addr)),
                       ("hrot with r' 1 and beta 0", hrot(only_tprimes)),
                       ("hrot with beta 1 and r' 0", hrot(only_beta))):
        await env.run([text])
        expect_detail(env, name, rm.INVALID, rm.INV_DNUM)
        texts.append(f"{name}: {rm.record_text(env.model.records[-1])}")
    store, addr = runner.store(2, level)
    await env.run([hrot(hybrid.record_addr, " tprimes=2"), store])
    expect_statuses(env, env.produced - 2, ["OK", "OK"], "hrot with tprimes 2 and a hybrid record")
    texts.append(runner.check_rotation(runner.read_back(addr, level, True), ciphertext, message, secret,
                                       decrypt_secret, level, 5, runner.bound(level, hybrid),
                                       "hoist and hrot with tprimes set, hybrid record"))
    return "; ".join(texts)


def error_places(key, shape, level):
    """(name, start, length) of one beat of each read of the ksw at level l."""
    d = shape.digits(level)
    groups = kl.active_groups(shape.q_count, level, shape.k, shape.beta)
    kind, g, _ = groups[-1]
    m = kl.image_position(kind, g, key.tprimes - 1, key.level, key.beta, key.tprimes)
    middle = key.limb_addr(d - 1, 1, m) + key.params.n * key.params.word_bits // 16
    return [("record", key.record_addr, 64),
            ("the last digit block", key.digit_block_addr(level, d - 1), 64),
            ("the last group block", key.group_block_addr(level, len(groups) - 1), 64),
            ("the key image, half 1 of the last position", middle - middle % 64, 64)]


async def case_read_errors(env, seed=49):
    """SLVERR on the record, a digit block, a group block and the image: MEM_ERROR, dst poisoned, an
    ntt and a store alongside OK; then the same ksw without errors decrypts."""
    cfg = env.cfg
    shape = SWITCH_SHAPES[cfg.word_bits]
    runner = make_runner(env, shape, seed)
    s, source, target = runner.pair(2)
    key = runner.shaped(shape, source, target)
    level = shape.key_level
    group, window = shape.gw(level)
    src, dst, scratch, rows = plan(cfg, level, shape.k, 2, group, window, key.tprimes)
    side_row, side_out = rows.take(1), rows.take(1)
    ciphertext, message = runner.ciphertext(2, level, s)
    side = [[[runner.rng.randrange(q) for _ in range(runner.n)] for q in runner.params.q[:1]]]
    await env.run([runner.basis(), runner.load(SRC, ciphertext, level, src), runner.load(SIDE, side, 1, side_row)])
    ksw = runner.ksw(DST, SRC, key, group, window, dst, SCRATCH, scratch)
    texts = []
    for name, start, length in error_places(key, shape, level):
        env.read_error("key", start, length)
        seq = env.produced
        store_side, _ = runner.store(SIDE_OUT, 1, polys=1)
        store_dst, _ = runner.store(DST, level)
        await env.run([ksw, f"ntt h{SIDE_OUT} h{SIDE} row={side_out}", store_side, store_dst])
        env.clear_errors()
        expect_statuses(env, seq, ["MEM_ERROR", "OK", "OK", "POISONED"], f"SLVERR on {name}")
        texts.append(f"SLVERR on {name}: ksw MEM_ERROR, ntt and store OK, dst POISONED")
    store, addr = runner.store(DST, level)
    await env.run([ksw, store])
    texts.append(runner.check_switch(runner.read_back(addr, level, False), ciphertext, message, source, target,
                                     level, key, "the ksw again"))
    return "; ".join(texts)


async def case_ecc_source(env, seed=50):
    """A double error written into the source by its load: the ksw ECC_ERROR with dst poisoned, a store
    of dst POISONED, then the source loaded again and the ksw OK."""
    cfg = env.cfg
    shape = SWITCH_SHAPES[cfg.word_bits]
    runner = make_runner(env, shape, seed)
    s, source, target = runner.pair(1)
    key = runner.shaped(shape, source, target)
    level = shape.key_level
    group, window = shape.gw(level)
    src, dst, scratch, _ = plan(cfg, level, shape.k, 1, group, window, key.tprimes)
    ciphertext, _ = runner.ciphertext(1, level, s)
    load = runner.load(SRC, ciphertext, level, src)
    ksw = runner.ksw(DST, SRC, key, group, window, dst, SCRATCH, scratch)
    await env.run([runner.basis()])
    await env.write("ECC_INJECT", 2)
    await env.run([load])
    if env.timing and (await env.read("ECC_INJECT")) & 2:
        raise TestFailure("the load of the source did not use the armed double error")
    seq = env.produced
    await env.submit([ksw])
    await env.wait_retired()
    record = kc.record_of(env, seq)
    observed = record["status"] if record else None
    if env.timing and observed != rm.ECC_ERROR:
        raise TestFailure(f"ksw of a source with an uncorrectable word: "
                          f"{rm.STATUS_NAMES[observed] if observed is not None and observed < 6 else observed}, "
                          f"expected ECC_ERROR")
    env.patch(seq, rm.ECC_ERROR)
    handle = env.model.handles[DST]
    handle.poison = [True] * 3
    env.model.spad.forget_rows(handle.base, 2 * level * cfg.rows_per_limb(10))
    await env.check()
    store, _ = runner.store(DST, level)
    await env.run([store])
    expect_statuses(env, seq + 1, ["POISONED"], "store of dst after ECC_ERROR")
    store, addr = runner.store(DST, level)
    await env.run([load, ksw, store])
    expect_statuses(env, seq + 2, ["OK"] * 3, "after the source was loaded again")
    return "ksw ECC_ERROR, store POISONED; " + runner.check_switch(
        runner.read_back(addr, level, False), ciphertext, None, source, target, level, key, "ksw after a new load")


async def case_n_change(env, seed=51):
    """A decomposed ksw at N = 2^10, a hybrid ksw at N = 2^11 on another set, then the decomposed ksw again."""
    cfg = env.cfg
    shape = Shape(3, 1, 4, 2, 1, 1)
    runner = make_runner(env, shape, seed)
    wide = kc.KswRunner(env, kc.toy_params(cfg, 11, 1, p_count=1, seed=seed + 1), number=1, seed=seed)
    s, source, target = runner.pair(1)
    key = runner.shaped(shape, source, target)
    wide_s, wide_target = wide.secret(), wide.secret()
    wide_key = wide.key(wide_s, wide_target, 1)
    level = shape.key_level
    group, window = shape.gw(level)
    src, dst, scratch, rows = plan(cfg, level, shape.k, 1, group, window, key.tprimes)
    wide_rows = kc.RowPlan(cfg, 11, rows.next)
    wide_src, wide_dst = wide_rows.take(2), wide_rows.take(2)
    wide_scratch = wide_rows.take(ks.scratch_limbs(1, 1, 1, 1))
    ciphertext, _ = runner.ciphertext(1, level, s)
    message = wide.message()
    wide_ciphertext = wide.encrypt(wide_s, message, 1)
    stores = [runner.store(DST, level), wide.store(12, 1), runner.store(DST, level)]
    lines = [runner.basis(), wide.basis(), runner.load(SRC, ciphertext, level, src),
             wide.load(11, wide_ciphertext, 1, wide_src),
             runner.ksw(DST, SRC, key, group, window, dst, SCRATCH, scratch),
             wide.ksw(12, 11, wide_key, 1, 1, wide_dst, 13, wide_scratch), stores[0][0], stores[1][0],
             runner.ksw(DST, SRC, key, group, window, dst, SCRATCH, scratch), stores[2][0]]
    seq = env.produced
    await env.run(lines)
    expect_statuses(env, seq, ["OK"] * len(lines), "N change")
    texts = [runner.check_switch(runner.read_back(stores[0][1], level, False), ciphertext, None, source, target,
                                 level, key, "decomposed at N = 2^10"),
             wide.check_decryption(wide.read_back(stores[1][1], 1, False), wide_target, 1, message,
                                   wide.bound(1, wide_key), "hybrid at N = 2^11"),
             runner.check_switch(runner.read_back(stores[2][1], level, False), ciphertext, None, source, target,
                                 level, key, "decomposed at N = 2^10 after it")]
    return "; ".join(texts)


async def case_store_fence(env, seed=52):
    """A store over the group table of the level, a fence, then the ksw that reads it: the table is
    wrong in memory until the store writes it (one memory behind both ports)."""
    cfg = env.cfg
    shape = SWITCH_SHAPES[64] if cfg.word_bits == 64 else Shape(3, 1, 4, 2, 1, 1)
    runner = make_runner(env, shape, seed)
    s, source, target = runner.pair(2)
    key = runner.shaped(shape, source, target)
    level = shape.key_level
    group, window = shape.gw(level)
    src, dst, scratch, rows = plan(cfg, level, shape.k, 2, group, window, key.tprimes)
    table_row = rows.take(1)
    width = cfg.word_bytes
    entry = key.group_block_addr(level, 0)
    size = runner.n * width
    correct = env.key_mem.read(entry, size)
    env.poke("key", entry, bytes(runner.rng.randrange(256) for _ in range(size)))
    code = "Q" if width == 8 else "I"
    words = list(memoryview(correct).cast(code))
    image = env.allocate(size)
    env.put_image(image, [[words]])
    ciphertext, message = runner.ciphertext(2, level, s)
    store, addr = runner.store(DST, level)
    lines = [runner.basis(), runner.load(SRC, ciphertext, level, src),
             f"load h9 0x{image:x} set=0 level=1 polys=1 coef row={table_row}", f"store h9 0x{entry:x}", "fence",
             runner.ksw(DST, SRC, key, group, window, dst, SCRATCH, scratch), store]
    seq = env.produced
    await env.run(lines)
    expect_statuses(env, seq, ["OK"] * len(lines), "store, fence and ksw")
    if env.key_mem.read(entry, size) != correct:
        raise kc.CaseFailure("the store did not write the group table")
    return runner.check_switch(runner.read_back(addr, level, False), ciphertext, message, source, target, level,
                               key, "group table written by a store before a fence")


async def case_record_wide(env, seed=53):
    """K' = 126 passes the record check and K' = 128 retires DNUM; full-size builds, which hold the primes."""
    cfg = env.cfg
    if cfg.limbs_max < 29:
        raise kc.CaseFailure(f"{cfg.name} holds {cfg.limbs_max} primes per set; the case needs 29")
    params = klss_params(cfg, 10, 13, 8, 8, seed=seed)
    runner = KlssRunner(env, params, seed=seed)
    level = 2
    rows = kc.RowPlan(cfg, 10)
    src, dst = rows.take(level), rows.take(2 * level)
    scratch = rows.take(kl.scratch_limbs(level, 8, 2, 2, 8))
    fits = runner._key_space(2 * ks.RECORD_BYTES)
    wide = fits + ks.RECORD_BYTES
    env.poke("key", fits, kl.record_bytes(0x0800_0000, 13, 1, 13, 1, 6, 0x0900_0000, 0x0A00_0000))
    env.poke("key", wide, kl.record_bytes(0x0800_0000, 8, 1, 8, 1, 8, 0x0900_0000, 0x0A00_0000))
    zeros = [[[0] * params.n for _ in params.q[:level]]]
    await env.run([runner.basis(), runner.load(SRC, zeros, level, src)])
    key = type("Record", (), {"record_addr": fits, "dnum": 13, "tprimes": 6})()
    texts = []
    for name, addr, dnum, tprimes, reason in (("K' = 126 with g = 1 < d = 2", fits, 13, 6, rm.INV_WINDOW),
                                              ("K' = 128", wide, 8, 8, rm.INV_DNUM)):
        line = runner.ksw(DST, SRC, key, 1 if tprimes == 6 else 2, 2, dst, SCRATCH, scratch, dnum=dnum, addr=addr,
                          tprimes=tprimes)
        texts.append(await kc.run_with_traffic(env, [line], name, addr))
        expect_detail(env, name, rm.INVALID, reason)
    return "; ".join(texts)


# -----------------------------------------------------------------------------
# The ksw target shape with decomposed and hybrid keys
# -----------------------------------------------------------------------------

TARGET_SHAPE  = dict(log_n=12, level=6, k=2, dnum=3, group=3, beta=2)
TARGET_RUNS   = (("decomposed", 3), ("decomposed", 6), ("hybrid", 6))


def target_params(cfg, log_n, q_count, k, alpha, beta, seed):
    """The primes of the hybrid target run (20-bit Q, P as wide as the word) under the fewest T primes
    of the P width that meet the T condition at every level of the key."""
    top = 60 if cfg.word_bits == 64 else 31
    for a_count in range(1, cfg.limbs_max - q_count - k + 1):
        params = rt.ParamSet.random(log_n, q_count, k, bits=[20] * q_count + [top] * (k + a_count),
                                    word_bits=cfg.word_bits, seed=seed, a_count=a_count)
        try:
            kl.tprimes_needed(params, q_count, alpha, beta)
        except ValueError:
            continue
        return params
    raise kc.CaseFailure(f"{cfg.name} holds too few primes for the T condition of the target shape")


async def case_target(env, seed=58):
    """Decomposed ksw with w = 3 and 6 and hybrid ksw with w = 6 at the ksw target shape, each alone,
    timed from its start to its retirement and decrypted; the hybrid one on W64 full within 19,968 cycles."""
    cfg = env.cfg
    shape = TARGET_SHAPE
    log_n, level, k, dnum, group, beta = (shape[name] for name in ("log_n", "level", "k", "dnum", "group", "beta"))
    if cfg.log_n_max < log_n or cfg.max_limbs(log_n) < 128:
        raise kc.CaseFailure(f"{cfg.name} cannot hold the target shape; the case runs on the full-size builds")
    alpha = -(-level // dnum)
    params = target_params(cfg, log_n, level, k, alpha, beta, seed)
    runner = KlssRunner(env, params, seed=seed)
    source, target = runner.secret(), runner.secret()
    decomposed = runner.decomposed(source, target, dnum, beta)
    hybrid = runner.key(source, target, dnum)
    tprimes = decomposed.tprimes
    bound = kl.t_bound(params, level, alpha, beta)
    t_text = (f"r' = {tprimes} of {len(params.a)} T primes, T of {rt.product(params.a[:tprimes]).bit_length()} bits "
              f"against 2 d N D_max B_max of {bound.bit_length()} bits")
    if tprimes > 1 and kl.t_holds(params, level, alpha, beta, tprimes - 1):
        raise kc.CaseFailure(f"{t_text}: r' - 1 meets the T condition too")

    windows = [window for _, window in TARGET_RUNS]
    rows = kc.RowPlan(cfg, log_n)
    src, dst = rows.take(2 * level), rows.take(2 * level)
    scratch = rows.take(max(kl.scratch_limbs(level, k, group, max(windows), tprimes),
                            ks.scratch_limbs(level, k, group, max(windows))))
    ciphertext, message = runner.ciphertext(2, level, source)
    limit = dict(max_cycles=2_000_000) if env.timing else {}
    await env.run([runner.basis(), runner.load(SRC, ciphertext, level, src, True)], **limit)

    texts = [t_text]
    hybrid_cycles = None
    for kind, window in TARGET_RUNS:
        key = decomposed if kind == "decomposed" else hybrid
        name = (f"{kind} key" + (f" (beta = {beta}, r' = {tprimes})" if kind == "decomposed" else "")
                + f", w = {window}")
        await env.write("PERF_CTRL", 1)
        seq = env.produced
        await env.run([runner.ksw(DST, SRC, key, group, window, dst, SCRATCH, scratch)], **limit)
        counters = [f"{register} {await env.read64_at(offset)}" for register, offset in kc.PERF_REGS]
        store, addr = runner.store(DST, level)
        await env.run([store], **limit)
        expect_statuses(env, seq, ["OK", "OK"], f"ksw with a {name}")
        texts.append(runner.check_switch(runner.read_back(addr, level, True), ciphertext, message, source, target,
                                         level, key, name))
        if not env.timing:
            continue
        record = kc.record_of(env, seq)
        cycles = (record["retire"] - record["start"]) & 0xFFFFFFFF
        if kind == "hybrid":
            hybrid_cycles = cycles
        env.log.info("ksw with a %s, N = 2^%d, l = %d, k = %d, dnum %d, g = %d, %s: %d cycles from start to "
                     "retirement; %s", name, log_n, level, k, dnum, group, cfg.name, cycles, ", ".join(counters))
    summary = "; ".join(texts)
    if env.timing and env.cfg_sel == 0 and hybrid_cycles > kc.TARGET_CYCLES:
        raise kc.CaseFailure(f"hybrid key, w = 6: {hybrid_cycles} cycles, target {kc.TARGET_CYCLES} missed; "
                             f"{summary}")
    return summary


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

class KlssEnv(KswEnv):
    """The key-switching environment, optionally with one memory behind both ports."""

    def __init__(self, dut, seed=1, shared=False):
        super().__init__(dut, seed)
        if shared:
            self.key_mem = self.ct_mem
            memory = rm.SparseMemory()
            self.model = rm.Model(self.cfg_sel, ct_mem=memory, key_mem=memory)
            self.model.keyswitch_built = True


class SharedModelEnv(kc.ModelEnv):
    """The model-only environment with one memory behind both ports."""

    def __init__(self, cfg_sel, seed=1):
        super().__init__(cfg_sel, seed)
        memory = rm.SparseMemory()
        self.model = rm.Model(cfg_sel, ct_mem=memory, key_mem=memory)
        self.model.keyswitch_built = True
        self.ct_mem = self.key_mem = memory
        for name, value in (("CMD_BASE_LO", 0x1_0000), ("CMD_SIZE", 8), ("CPL_BASE_LO", 0x2_0000)):
            self.model.write_reg(rm.REG[name], value)
        self.model.write_reg(rm.REG["CTRL"], rm.CTRL_ENABLE)


async def setup(dut, shared=False, **memory):
    env = KlssEnv(dut, shared=shared)
    await env.start()
    for port in (env.ct, env.key):
        for key, value in memory.items():
            setattr(port, key, value)
    await env.setup_ring(8)
    return env


async def run(dut, case, *args, shared=False, **memory):
    env = await setup(dut, shared=shared, **memory)
    text = await case(env, *args)
    env.log.info("%s", text)


# -----------------------------------------------------------------------------
# Against the model, and decrypted in the toy RLWE
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_klss_c1_coef(dut):
    await run(dut, case_switch, 1, False)


@cocotb.test(**LONG)
async def test_klss_c2_coef(dut):
    await run(dut, case_switch, 2, False)


@cocotb.test(**LONG)
async def test_klss_c3_coef(dut):
    await run(dut, case_switch, 3, False)


@cocotb.test(**LONG)
async def test_klss_c1_eval(dut):
    await run(dut, case_switch, 1, True)


@cocotb.test(**LONG)
async def test_klss_c2_eval(dut):
    await run(dut, case_switch, 2, True)


@cocotb.test(**LONG)
async def test_klss_c3_eval(dut):
    await run(dut, case_switch, 3, True)


@cocotb.test(**LONG)
async def test_klss_unaligned_pointers(dut):
    await run(dut, case_switch, 2, True, 41, True)


@cocotb.test(**LONG)
async def test_klss_auto_c1_coef(dut):
    await run(dut, case_auto, 1, False)


@cocotb.test(**LONG)
async def test_klss_auto_c2_eval(dut):
    await run(dut, case_auto, 2, True)


@cocotb.test(**LONG)
async def test_klss_auto_c3_coef(dut):
    await run(dut, case_auto, 3, False)


# -----------------------------------------------------------------------------
# Levels, groups and windows
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_klss_every_level_dnum1(dut):
    await run(dut, case_every_level, "dnum1")


@cocotb.test(**LONG)
async def test_klss_every_level_dnum_l(dut):
    await run(dut, case_every_level, "dnum_l")


@cocotb.test(**LONG)
async def test_klss_every_level_dnum2(dut):
    await run(dut, case_every_level, "dnum2")


@cocotb.test(**LONG)
async def test_klss_window(dut):
    await run(dut, case_window)


@cocotb.test(**LONG)
async def test_klss_groups(dut):
    await run(dut, case_groups)


@cocotb.test(**LONG)
async def test_klss_busy_lanes(dut):
    await run(dut, case_busy_lanes)


# -----------------------------------------------------------------------------
# Checks and errors
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_klss_checks(dut):
    await run(dut, case_checks)


@cocotb.test(**LONG)
async def test_klss_hoist_records(dut):
    await run(dut, case_hoist_records)


@cocotb.test(**HUGE)
async def test_klss_record_wide(dut):
    await run(dut, case_record_wide)


@cocotb.test(**HUGE)
async def test_klss_target(dut):
    """Full-size builds: the ksw target shape with a decomposed key (beta = 2, w = 3 and 6) and with the
    hybrid key (w = 6), evaluation-domain source, c = 2, 200 cycles of latency."""
    await run(dut, case_target, read_latency=200, write_latency=200)


@cocotb.test(**LONG)
async def test_klss_read_errors(dut):
    await run(dut, case_read_errors, read_latency=40)


@cocotb.test(**LONG)
async def test_klss_ecc_source(dut):
    await run(dut, case_ecc_source)


@cocotb.test(**LONG)
async def test_klss_reset_mid(dut):
    """Reset while the decomposed ksw streams its image, a register write in the first cycle after
    reset, then the same ksw again to completion against the model and by decryption."""
    env = await setup(dut, read_latency=60)
    cfg = env.cfg
    shape = SWITCH_SHAPES[cfg.word_bits]
    runner = make_runner(env, shape, 54)
    s, source, target = runner.pair(2)
    key = runner.shaped(shape, source, target)
    level = shape.key_level
    group, window = shape.gw(level)
    src, dst, scratch, _ = plan(cfg, level, shape.k, 2, group, window, key.tprimes)
    ciphertext, message = runner.ciphertext(2, level, s)
    await env.run([runner.basis(), runner.load(SRC, ciphertext, level, src)])

    beats = env.key.read_beats
    seq = env.produced
    await env.submit([runner.ksw(DST, SRC, key, group, window, dst, SCRATCH, scratch)])
    groups = kl.active_groups(shape.q_count, level, shape.k, shape.beta)
    image_beats = 2 * shape.digits(level) * len(groups) * key.tprimes * runner.n * cfg.word_bytes // 64
    await env.wait_key_beats(beats + 24)
    streamed = env.key.read_beats - beats
    if kc.record_of(env, seq) is not None or streamed >= image_beats:
        raise TestFailure(f"the ksw left its key reads before the reset: {streamed} beats of about "
                          f"{image_beats} read, record {kc.record_of(env, seq)}")
    env.log.info("reset after %d key beats of about %d", streamed, image_beats)

    await first_cycle_write(env, rm.REG["CMD_BASE_LO"], RING_BASE)
    got = await env.read("CMD_BASE_LO")
    if got != RING_BASE:
        raise TestFailure(f"first-cycle write lost: CMD_BASE_LO 0x{got:x}")
    if env.ct.violations or env.key.violations:
        raise TestFailure("\n".join(env.ct.violations + env.key.violations))
    await env.setup_ring(8)
    store, addr = runner.store(DST, level)
    await env.run([runner.basis(), runner.load(SRC, ciphertext, level, src),
                   runner.ksw(DST, SRC, key, group, window, dst, SCRATCH, scratch), store])
    expect_statuses(env, 0, ["OK"] * 4, "after reset")
    env.log.info("%s", runner.check_switch(runner.read_back(addr, level, False), ciphertext, message, source, target,
                                           level, key, "decomposed ksw after a reset mid-command"))


# -----------------------------------------------------------------------------
# Other sets, N change and ordering against a store
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_klss_beside_sets(dut):
    """A decomposed ksw A on set 0, then a hybrid ksw on set 1 and a load and ntt on set 2. Each starts
    within 64 cycles of A (completion records); the load's first read on ct comes within 64 cycles of
    A's first read on key, and the hybrid ksw and the ntt, which share units with A, meet that or
    retire(B) - retire(A) - d(B) <= 64. Both results are checked against the model and decrypted."""
    env = await setup(dut, read_latency=200, write_latency=200)
    cfg = env.cfg
    shape = Shape(3, 1, 4, 2, 1, 1)
    runner = make_runner(env, shape, 55)
    s, source, target = runner.pair(2)
    key = runner.shaped(shape, source, target)
    level = shape.key_level
    group, window = shape.gw(level)
    src, dst, scratch, rows = plan(cfg, level, shape.k, 2, group, window, key.tprimes)
    hybrid = kc.KswRunner(env, kc.toy_params(cfg, 10, 2, p_count=1, seed=56), number=1, seed=56)
    hybrid_s, hybrid_target = hybrid.secret(), hybrid.secret()
    hybrid_key = hybrid.key(hybrid_s, hybrid_target, 2)
    h_src, h_dst, h_scratch = rows.take(2), rows.take(2), rows.take(ks.scratch_limbs(1, 1, 1, 1))
    other = env.make_params(10, 1, 0, seed=57)
    other_rows = [rows.take(1) for _ in range(4)]
    ciphertext, message = runner.ciphertext(2, level, s)
    hybrid_message = hybrid.message()
    hybrid_ciphertext = hybrid.encrypt(hybrid_s, hybrid_message, 1)
    lines = [runner.basis(), hybrid.basis(), runner.load(SRC, ciphertext, level, src),
             hybrid.load(11, hybrid_ciphertext, 1, h_src)]
    env.poke("key", env.table_addr(2), other.to_bytes())
    lines.append(f"basis 2 tbl=0x{env.table_addr(2):x}")
    for handle, row in zip((5, 6, 7), other_rows):
        line, _, _ = await load_image(env, handle, 2, other, 1, row)
        lines.append(line)
    await env.run(lines, max_cycles=2_000_000)

    klss_line = runner.ksw(DST, SRC, key, group, window, dst, SCRATCH, scratch)
    hybrid_line = hybrid.ksw(12, 11, hybrid_key, 1, 1, h_dst, 13, h_scratch)
    case = BehindCase(env, None, None, None, None)

    async def alone(text):
        seq = env.produced
        await env.run([text], max_cycles=2_000_000)
        record = record_of_seq(env, seq)
        return record["retire"] - record["start"]

    load_alone, _, _ = await load_image(env, 8, 2, other, 1, other_rows[3])
    d_load = await alone(load_alone)
    d_ntt = await alone("ntt h5")
    await alone("intt h5")
    d_hybrid = await alone(hybrid_line)

    load, _, image = await load_image(env, 8, 2, other, 1, other_rows[3])
    first = env.produced
    since = env.ct.cycle
    found = {}
    monitor = cocotb.start_soon(first_lane_uops(env, [3], found))
    timed = [klss_line, hybrid_line, load, "ntt h5"]
    await env.run(timed, max_cycles=2_000_000)
    if not found:
        monitor.cancel()
    records = [record_of_seq(env, first + i) for i in range(len(timed))]
    if any(record is None or record["status"] != rm.OK for record in records):
        raise TestFailure(f"records {records}\n{env.context(first)}")
    a_read = first_read(env.key, since, key.record_addr)
    case.judge("hybrid ksw", records[0], records[1], d_hybrid, a_read,
               first_read(env.key, since, hybrid_key.record_addr))
    case.judge("load", records[0], records[2], d_load, a_read, first_read(env.ct, since, image))
    case.judge("ntt", records[0], records[3], d_ntt, a_read, found.get(3))

    store, addr = runner.store(DST, level)
    hybrid_store, hybrid_addr = hybrid.store(12, 1)
    side_stores = [f"store h{handle} 0x{env.allocate(1 << 14):x}" for handle in (8, 5)]
    await env.run([store, hybrid_store] + side_stores, max_cycles=2_000_000)
    texts = [runner.check_switch(runner.read_back(addr, level, False), ciphertext, message, source, target, level,
                                 key, "decomposed ksw beside the other sets"),
             hybrid.check_decryption(hybrid.read_back(hybrid_addr, 1, False), hybrid_target, 1, hybrid_message,
                                     hybrid.bound(1, hybrid_key), "hybrid ksw beside it")]
    env.log.info("%s", "; ".join(case.figures + texts))
    if case.problems:
        raise TestFailure("\n".join(case.problems + case.figures))


@cocotb.test(**LONG)
async def test_klss_n_change(dut):
    await run(dut, case_n_change)


@cocotb.test(**LONG)
async def test_klss_store_fence(dut):
    await run(dut, case_store_fence, shared=True)

