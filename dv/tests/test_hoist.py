# =============================================================================
# test_hoist.py : hoisted rotations at the top level
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

import rp_asm
import rp_auto_model as ra
import rp_hoist as rh
import rp_ksw as ks
import rp_ksw_cases as kc
import rp_model as rm
import rp_tables as rt
from rp_env import RING_BASE, TestFailure
from test_ksw import HUGE, setup, wait_counter
from test_top import LONG, first_cycle_write

HOIST_TARGET = 75_878         # 1.3 x (9,216 + 4 x 12,288)
HROT_TARGET  = 15_974         # 1.3 x 12,288

# handles of the cases
SRC, RAISED, SCRATCH, GUARD = 1, 5, 9, 10
DSTS = (2, 3, 4, 6)


# -----------------------------------------------------------------------------
# Rows
# -----------------------------------------------------------------------------

class HoistPlan:
    """Rows of one source, its raised handle, and the destination and scratch of each rotation.

    The hoist takes the scratch of the first rotation, which is always the larger.
    """

    def __init__(self, cfg, log_n, level, k, polys, dnum, group, window, eval_domain, rotations=1,
                 shared_scratch=False):
        rows = kc.RowPlan(cfg, log_n)
        self.rows_limb = cfg.rows_per_limb(log_n)
        self.scratch_limbs = rh.hrot_scratch_limbs(level, k, group, window, polys, eval_domain)
        self.src = rows.take(polys * level)
        self.raised = rows.take(rh.raised_limbs(dnum, level, k))
        self.dst = [rows.take(2 * level) for _ in range(rotations)]
        count = 1 if shared_scratch else rotations
        self.scratch = [rows.take(self.scratch_limbs) for _ in range(count)]
        self.end = rows.next

    @staticmethod
    def fits(cfg, log_n, *args, **kwargs):
        try:
            HoistPlan(cfg, log_n, *args, **kwargs)
        except kc.CaseFailure:
            return False
        return True


# -----------------------------------------------------------------------------
# Runner
# -----------------------------------------------------------------------------

class HoistRunner(kc.KswRunner):
    def rotation_key(self, secret, k, dnum, key_level=None, polys=2):
        """The key of X -> X^k and the secret that decrypts the result: s(X^k) to s, or for
        c = 3 s(X^k)^2 to s(X^k)."""
        image = ra.substitute_signed(secret, k)
        if polys == 3:
            return self.key(ks.signed_product(image, image), image, dnum, key_level), image
        return self.key(image, secret, dnum, key_level), secret

    def hoist(self, raised, src, key, dst_row, scratch, scratch_row, dnum=None, addr=None):
        dnum = key.dnum if dnum is None else dnum
        addr = key.record_addr if addr is None else addr
        return f"hoist h{raised} h{src} key=0x{addr:x} dnum={dnum} row={dst_row} scratch=h{scratch}@{scratch_row}"

    def hrot(self, dst, src, raised, key, k, group, window, dst_row, scratch, scratch_row, addr=None):
        addr = key.record_addr if addr is None else addr
        return (f"hrot h{dst} h{src} h{raised} key=0x{addr:x} k={k} g={group} w={window} row={dst_row} "
                f"scratch=h{scratch}@{scratch_row}")

    def auto(self, dst, src, key, k, group, window, dst_row, scratch, scratch_row):
        return (f"auto h{dst} h{src} key=0x{key.record_addr:x} dnum={key.dnum} k={k} g={group} w={window} "
                f"row={dst_row} scratch=h{scratch}@{scratch_row}")

    def source(self, polys, level, secret):
        """A ciphertext of c = polys under secret (c = 1: a random polynomial) and its message."""
        message = self.message()
        if polys == 1:
            return [[[self.rng.randrange(q) for _ in range(self.n)] for q in self.params.q[:level]]], message
        extra = [ks.signed_product(secret, secret)] if polys == 3 else []
        return self.encrypt(secret, message, level, polys, extra), message

    def check_rotation(self, output, ciphertext, message, secret, decrypt_secret, level, k, bound, what):
        """The result decrypts to m(X^k) within bound; for c = 1, o_0 + o_1 s equals x(X^k) s(X^k)."""
        params = self.params
        modulus = rt.product(params.q[:level])
        got = ks.decrypt(params, output, [decrypt_secret], level)
        if len(ciphertext) == 1:
            rotated = [ra.substitute(limb, k, q) for limb, q in zip(ciphertext[0], params.q)]
            zero = [[0] * params.n for _ in rotated]
            want = ks.decrypt(params, [zero, rotated], [ra.substitute_signed(secret, k)], level)
        else:
            want = ra.substitute_signed(self.scaled(message, level), k)
        noise = max(abs(rm.centered(a - b, modulus)) for a, b in zip(got, want))
        text = f"{what}: k = {k}, noise {noise} against the bound {bound}"
        if noise > bound:
            raise kc.CaseFailure(text)
        return text


def record_at(env, seq):
    return kc.record_of(env, seq)


def statuses(env, first, count):
    return [rm.STATUS_NAMES[r["status"]] for r in env.model.records[first:first + count]]


def expect_statuses(env, first, wanted, what):
    got = statuses(env, first, len(wanted))
    if got != wanted:
        raise kc.CaseFailure(f"{what}: the model gives {got}, the case expects {wanted}")


def layout_rotation_shape(cfg, polys, eval_domain, k):
    """(level, key level, dnum, g, w) of the largest case that fits with auto run beside it."""
    for shape in ((2, 3, 3, 2, 2), (2, 2, 2, 1, 1), (1, 2, 2, 1, 1), (1, 1, 1, 1, 1)):
        level, key_level, dnum, group, window = shape
        auto_limbs = polys * level + 2 * level + ks.scratch_limbs(level, k, group, window, polys)
        if (HoistPlan.fits(cfg, 10, level, k, polys, dnum, group, window, eval_domain)
                and auto_limbs <= cfg.max_limbs(10)):
            return shape
    raise kc.CaseFailure(f"no rotation case with c = {polys} fits {cfg.name} at N = 2^10")


# -----------------------------------------------------------------------------
# Cases: each takes an environment, the top-level one or the model-only one
# -----------------------------------------------------------------------------

async def case_rotations(env, polys, eval_domain, seed=21):
    """One hoist and hrot with k = 5, 25, 2N - 1 and 1 on one raised handle, each against the model and
    by decryption; then auto with the key of k = 5, whose result equals that hrot's bit for bit."""
    cfg = env.cfg
    params = kc.toy_params(cfg, 10, 3, seed=seed)
    k = len(params.p)
    level, key_level, dnum, group, window = layout_rotation_shape(cfg, polys, eval_domain, k)
    runner = HoistRunner(env, params, seed=seed)
    secret = runner.secret()
    plan = HoistPlan(cfg, 10, level, k, polys, dnum, group, window, eval_domain)
    ciphertext, message = runner.source(polys, level, secret)
    exponents = (5, 25, 2 * params.n - 1, 1)
    keys = [runner.rotation_key(secret, e, dnum, key_level, polys) for e in exponents]
    lines = [runner.basis(), runner.load(SRC, ciphertext, level, plan.src, eval_domain),
             runner.hoist(RAISED, SRC, keys[0][0], plan.raised, SCRATCH, plan.scratch[0])]

    # a guard handle on the rows after the last scratch region, which no rotation may write
    guard_fits = plan.end + level * plan.rows_limb <= cfg.rows
    if guard_fits:
        guard = [ciphertext[0]]
        lines.insert(2, runner.load(GUARD, guard, level, plan.end, eval_domain))
    stores = []
    for e, (key, _) in zip(exponents, keys):
        store, addr = runner.store(DSTS[0], level)
        lines += [runner.hrot(DSTS[0], SRC, RAISED, key, e, group, window, plan.dst[0], SCRATCH, plan.scratch[0]),
                  store]
        stores.append(addr)
    if guard_fits:
        guard_store, guard_addr = runner.store(GUARD, level, polys=1)
        lines.append(guard_store)

    # auto of k = 5 last, over the rows of r and of the rotations
    auto_dst = plan.raised
    auto_scratch = plan.raised + 2 * level * plan.rows_limb
    auto_store, auto_addr = runner.store(DSTS[1], level)
    lines += [runner.auto(DSTS[1], SRC, keys[0][0], exponents[0], group, window, auto_dst, SCRATCH, auto_scratch),
              auto_store]
    await env.run(lines)
    if any(r["status"] != rm.OK for r in env.model.records[-len(lines):]):
        raise kc.CaseFailure(f"the model retires {statuses(env, len(env.model.records) - len(lines), len(lines))}")
    texts = []
    if guard_fits:
        kept = env.get_image(guard_addr, 1, level, params.n)
        if kept != runner.to_domain(guard, eval_domain):
            raise kc.CaseFailure("the rows after the scratch region of the rotations changed")
        texts.append("the rows after the scratch region are unchanged")
    bound = runner.bound(level, keys[0][0], fresh=4 if polys > 1 else 0)
    for e, (key, decrypt_secret), addr in zip(exponents, keys, stores):
        output = runner.read_back(addr, level, eval_domain)
        texts.append(runner.check_rotation(output, ciphertext, message, secret, decrypt_secret, level, e, bound,
                                           f"c = {polys}, {'evaluation' if eval_domain else 'coefficient'}"))
    hoisted = env.get_image(stores[0], 2, level, params.n)
    automorphism = env.get_image(auto_addr, 2, level, params.n)
    band = sum(entry["band"] for entry in getattr(env.model, "hoist_log", []) if entry["kind"] == "hoist")
    if band == 0 and hoisted != automorphism:
        raise kc.CaseFailure("hrot with k = 5 differs from auto with the same key outside the guard band")
    texts.append(f"hrot equals auto for k = 5 ({band} digit coefficients in the guard band)")
    return "; ".join(texts)


async def case_every_level(env, dnum, seed=22):
    """A key of level L down to level 1: c = 1, evaluation domain, k = 5. L = 3 where it fits, so dnum 2
    does not divide L; L = 2 for dnum = L on W64 layout."""
    cfg = env.cfg
    params = kc.toy_params(cfg, 10, 3, seed=seed)
    k = len(params.p)
    key_level = 3 if HoistPlan.fits(cfg, 10, 3, k, 1, dnum if dnum else 3, 1, 1, True) else 2
    dnum = key_level if dnum is None else dnum
    runner = HoistRunner(env, params, seed=seed + dnum)
    secret = runner.secret()
    key, decrypt_secret = runner.rotation_key(secret, 5, dnum, key_level, 1)
    lines = [runner.basis()]
    checks = []
    for level in range(key_level, 0, -1):
        plan = HoistPlan(cfg, 10, level, k, 1, dnum, 1, 1, True)
        ciphertext, message = runner.source(1, level, secret)
        store, addr = runner.store(DSTS[0], level)
        lines += [runner.load(SRC, ciphertext, level, plan.src, True),
                  runner.hoist(RAISED, SRC, key, plan.raised, SCRATCH, plan.scratch[0]),
                  runner.hrot(DSTS[0], SRC, RAISED, key, 5, 1, 1, plan.dst[0], SCRATCH, plan.scratch[0]), store]
        checks.append((addr, level, ciphertext, message))
    await env.run(lines)
    texts = []
    for addr, level, ciphertext, message in checks:
        texts.append(runner.check_rotation(runner.read_back(addr, level, True), ciphertext, message, secret,
                                           decrypt_secret, level, 5, runner.bound(level, key, fresh=0),
                                           f"L = {key_level}, dnum {dnum}, level {level}"))
    return "; ".join(texts)


async def case_groups(env, seed=23):
    """d = 3 with g = 1, g = d and g < d < 2g, each at w = min(g, d) (H2). Where d = 3 does not fit
    (W64 layout), d = 2 with g = 1 and g = d, and c = 1."""
    cfg = env.cfg
    params = kc.toy_params(cfg, 10, 3, p_count=1, seed=seed)
    for level, dnum, polys, groups in ((3, 3, 2, (1, 3, 2)), (2, 2, 1, (1, 2))):
        if HoistPlan.fits(cfg, 10, level, 1, polys, dnum, max(groups), max(groups), True):
            break
    else:
        raise kc.CaseFailure(f"no digit-group case fits {cfg.name} at N = 2^10")
    runner = HoistRunner(env, params, seed=seed)
    secret = runner.secret()
    key, decrypt_secret = runner.rotation_key(secret, 25, dnum, level, 2)
    plan = HoistPlan(cfg, 10, level, 1, polys, dnum, max(groups), max(groups), True)
    ciphertext, message = runner.source(polys, level, secret)
    lines = [runner.basis(), runner.load(SRC, ciphertext, level, plan.src, True),
             runner.hoist(RAISED, SRC, key, plan.raised, SCRATCH, plan.scratch[0])]
    stores = []
    for group in groups:
        store, addr = runner.store(DSTS[0], level)
        lines += [runner.hrot(DSTS[0], SRC, RAISED, key, 25, group, min(group, dnum), plan.dst[0], SCRATCH,
                              plan.scratch[0]), store]
        stores.append((group, addr))
    await env.run(lines)
    texts = []
    fresh = 4 if polys > 1 else 0
    for group, addr in stores:
        texts.append(runner.check_rotation(runner.read_back(addr, level, True), ciphertext, message, secret,
                                           decrypt_secret, level, 25, runner.bound(level, key, fresh=fresh),
                                           f"d = {dnum}, g = {group}, w = {min(group, dnum)}"))
    return "; ".join(texts)


async def case_digits_above_group(env, seed=24):
    """d = 5 above the layout builds' largest group of 4, with g = 1 (H3)."""
    cfg = env.cfg
    params = kc.toy_params(cfg, 10, 5, p_count=1, seed=seed)
    level, dnum = 5, 5
    runner = HoistRunner(env, params, seed=seed)
    secret = runner.secret()
    key, decrypt_secret = runner.rotation_key(secret, 5, dnum, None, 1)
    plan = HoistPlan(cfg, 10, level, 1, 1, dnum, 1, 1, True)
    ciphertext, message = runner.source(1, level, secret)
    store, addr = runner.store(DSTS[0], level)
    await env.run([runner.basis(), runner.load(SRC, ciphertext, level, plan.src, True),
                   runner.hoist(RAISED, SRC, key, plan.raised, SCRATCH, plan.scratch[0]),
                   runner.hrot(DSTS[0], SRC, RAISED, key, 5, 1, 1, plan.dst[0], SCRATCH, plan.scratch[0]), store])
    return runner.check_rotation(runner.read_back(addr, level, True), ciphertext, message, secret, decrypt_secret,
                                 level, 5, runner.bound(level, key, fresh=0),
                                 f"d = 5 above the largest group {ks.group_max(cfg)}")


async def case_checks(env, seed=25):
    """The invalid reasons of hoist and hrot, r unchanged by every failed hrot (H1), r read only by hrot
    and replaced by a load (H6), and a key of another alpha (H6). Needs 32 limbs at N = 2^10."""
    cfg = env.cfg
    params = kc.toy_params(cfg, 10, 3, p_count=1, seed=seed)
    runner = HoistRunner(env, params, seed=seed)
    secret = runner.secret()
    level, dnum, group, window = 2, 3, 1, 1
    key, decrypt_secret = runner.rotation_key(secret, 5, dnum, None, 2)
    other_alpha = runner.key(ra.substitute_signed(secret, 5), secret, 2)
    same_shape = runner.rotation_key(secret, 5, dnum, None, 2)[0]
    other_dnum = runner.rotation_key(secret, 5, 2, 2, 2)[0]
    plan = HoistPlan(cfg, 10, level, 1, 2, dnum, group, window, True)
    rows_limb = plan.rows_limb
    ciphertext, message = runner.source(2, level, secret)
    bad = runner._key_space(ks.RECORD_BYTES * 2)
    env.poke("key", bad, ks.record_bytes(key.stream_addr, key.seed, 2, 1, 3, key.table_addr))
    await env.run([runner.basis(), runner.load(SRC, ciphertext, level, plan.src, True),
                   runner.hoist(RAISED, SRC, key, plan.raised, SCRATCH, plan.scratch[0])])

    def hrot(**change):
        fields = dict(dst=DSTS[0], src=SRC, raised=RAISED, key=key, k=5, group=group, window=window,
                      dst_row=plan.dst[0], scratch=SCRATCH, scratch_row=plan.scratch[0])
        fields.update(change)
        return runner.hrot(**fields)

    def hoist(**change):
        row = plan.scratch[0]
        fields = dict(raised=7, src=SRC, key=key, dst_row=row, scratch=SCRATCH,
                      scratch_row=row + rh.raised_limbs(dnum, level, 1) * rows_limb)
        fields.update(change)
        return runner.hoist(**fields)

    # parts of r: digit 0, digit 1 (the last one used at l = 2), its P limb, and the unused third digit
    width = level + 1
    parts = {"digit 0": 0, "digit 1": width, "the P limb of digit 1": 2 * width - 1, "the unused digit": 2 * width}
    cases = [
        ("hrot of a source that is not resident", hrot(src=20), rm.INV_HANDLE),
        ("hrot of r as its source", hrot(src=RAISED), rm.INV_SHAPE),
        ("hrot with k even", hrot(k=4), rm.INV_AUTO_K),
        ("hrot with r not resident", hrot(raised=21), rm.INV_SHAPE),
        ("hrot with r an ordinary handle", hrot(raised=SRC), rm.INV_SHAPE),
        ("hrot with g = 0", hrot(group=0), rm.INV_WINDOW),
        ("hrot with w = 0", hrot(window=0), rm.INV_WINDOW),
        ("hrot with an unaligned record", hrot(addr=key.record_addr + 8), rm.INV_ALIGN),
        ("hrot with dst past the last row", hrot(dst_row=cfg.rows - rows_limb), rm.INV_REGION),
        ("hrot with scratch past the last row", hrot(scratch_row=cfg.rows - rows_limb), rm.INV_REGION),
        ("hrot with dst over the source", hrot(dst_row=plan.src), rm.INV_OVERLAP),
        ("hrot with scratch handle r", hrot(scratch=RAISED), rm.INV_OVERLAP),
        ("hrot with scratch handle the source", hrot(scratch=SRC), rm.INV_OVERLAP),
        ("hrot with a key of another alpha", hrot(key=other_alpha), rm.INV_DNUM),
        ("hrot with a malformed key record", hrot(addr=bad), rm.INV_DNUM),
        ("hrot with k = 2N + 1", hrot(k=2 * params.n + 1), rm.INV_AUTO_K),
        ("hrot with g above the largest group", hrot(group=ks.group_max(cfg) + 1), rm.INV_WINDOW),
        ("hrot with dst over its scratch", hrot(dst_row=plan.scratch[0]), rm.INV_OVERLAP),
        ("hrot with scratch over the source", hrot(scratch_row=plan.src), rm.INV_OVERLAP),
        ("hrot with scratch handle dst", hrot(scratch=DSTS[0]), rm.INV_OVERLAP),
        ("hrot with a key of r's alpha and another dnum", hrot(key=other_dnum), rm.INV_DNUM),
    ]
    for name, offset in parts.items():
        cases.append((f"hrot with dst over {name} of r", hrot(dst_row=plan.raised + offset * rows_limb),
                      rm.INV_OVERLAP))
        cases.append((f"hrot with scratch over {name} of r", hrot(scratch_row=plan.raised + offset * rows_limb),
                      rm.INV_OVERLAP))
    cases += [
        ("hoist of r", hoist(src=RAISED), rm.INV_SHAPE),
        ("hoist with its region over the source", hoist(dst_row=plan.src), rm.INV_OVERLAP),
        ("hoist with its scratch over its region", hoist(scratch_row=plan.scratch[0]), rm.INV_OVERLAP),
        ("hoist with scratch handle the source", hoist(scratch=SRC), rm.INV_OVERLAP),
        ("hoist with a descriptor dnum other than the key's", hoist(dnum=2), rm.INV_DNUM),
        ("hoist with its region past the last row", hoist(dst_row=cfg.rows - rows_limb), rm.INV_REGION),
    ]
    texts = []
    for name, line, reason in cases:
        await env.run([line])
        record = env.model.records[-1]
        if (record["status"], record["detail"]) != (rm.INVALID, reason):
            raise kc.CaseFailure(f"{name}: the model gives {rm.record_text(record)}, the case expects "
                                 f"INVALID/{rm.DETAIL_NAMES[reason]}")
        texts.append(f"{name}: {rm.record_text(record)}")

    # r is intact for every hrot that failed: another key of the same dnum and alpha serves
    store, addr = runner.store(DSTS[0], level)
    await env.run([hrot(key=same_shape), store])
    texts.append(runner.check_rotation(runner.read_back(addr, level, True), ciphertext, message, secret,
                                       decrypt_secret, level, 5, runner.bound(level, key), "r after the failures"))

    # r as the destination of hrot: INVALID, and like every destination of a failed command r is poisoned
    seq = env.produced
    await env.run([hrot(dst=RAISED), hrot()])
    got = [(r["status"], r["detail"]) for r in env.model.records[seq:seq + 2]]
    if got != [(rm.INVALID, rm.INV_OVERLAP), (rm.POISONED, 0)]:
        raise kc.CaseFailure(f"hrot into r, then hrot on r: the model gives {got}")
    texts.append("hrot into r: INVALID/OVERLAP, then hrot on r POISONED")

    # r only for hrot (H6): other commands naming it, then a load that replaces it
    scratch_ksw = plan.scratch[0]
    only = [
        ("ntt of r", "ntt h5", rm.INV_SHAPE),
        ("intt of r into a new handle", f"intt h7 h5 row={plan.dst[0]}", rm.INV_SHAPE),
        ("add with r as a source", f"add h7 h1 h5 row={plan.dst[0]}", rm.INV_SHAPE),
        ("add into r", "add h5 h1 h1", rm.INV_SHAPE),
        ("store of r", f"store h5 0x{env.allocate(64):x}", rm.INV_SHAPE),
        ("ksw of r", runner.ksw(DSTS[0], RAISED, key, 1, 1, plan.dst[0], SCRATCH, scratch_ksw), rm.INV_SHAPE),
    ]
    for name, line, reason in only:
        await env.run([line])
        record = env.model.records[-1]
        if (record["status"], record["detail"]) != (rm.INVALID, reason):
            raise kc.CaseFailure(f"{name}: the model gives {rm.record_text(record)}")
        texts.append(f"{name}: {rm.record_text(record)}")
    zeros = [[[0] * params.n for _ in params.q[:level]]]
    await env.run([runner.load(RAISED, zeros, level, plan.raised), hrot()])
    record = env.model.records[-1]
    if (record["status"], record["detail"]) != (rm.INVALID, rm.INV_SHAPE):
        raise kc.CaseFailure(f"hrot on a handle that a load replaced: the model gives {rm.record_text(record)}")
    texts.append(f"load at r's number, then hrot on it: {rm.record_text(record)}")
    return "; ".join(texts)


async def case_region(env, seed=26):
    """hoist regions of dnum (l + k) limbs (H4): past the last row, and a dnum whose region wraps a
    16-bit row sum at N = 2^12; then a key of dnum 3 at l = 1 (d = 1), whose hrot decrypts and whose
    unused digits still count for OVERLAP."""
    cfg = env.cfg
    params_12 = kc.toy_params(cfg, 12, 1, p_count=1, seed=seed)
    params = kc.toy_params(cfg, 10, 3, p_count=1, seed=seed + 1)
    wide = HoistRunner(env, params_12, number=1, seed=seed)
    runner = HoistRunner(env, params, seed=seed)
    secret = runner.secret()
    wide_key = wide.key(wide.secret(), wide.secret(), 1)
    rows_12 = cfg.rows_per_limb(12)
    zeros = [[[0] * params_12.n]]
    await env.run([wide.basis(), wide.load(SRC, zeros, 1, 0, True)])
    texts = []
    for name, dnum, row in (("past the last row", 3, cfg.rows - 5 * rows_12),
                            ("dnum 128, a 16-bit row sum wraps to its base", 128, rows_12)):
        await env.run([wide.hoist(RAISED, SRC, wide_key, row, SCRATCH, row, dnum=dnum)])
        record = env.model.records[-1]
        if (record["status"], record["detail"]) != (rm.INVALID, rm.INV_REGION):
            raise kc.CaseFailure(f"hoist {name}: the model gives {rm.record_text(record)}")
        texts.append(f"hoist {name}: {rm.record_text(record)}")

    key, decrypt_secret = runner.rotation_key(secret, 2 * params.n - 1, 3, None, 2)
    plan = HoistPlan(cfg, 10, 1, 1, 2, 3, 1, 1, False)
    ciphertext, message = runner.source(2, 1, secret)
    store, addr = runner.store(DSTS[0], 1)
    tail = plan.raised + 4 * plan.rows_limb
    await env.run([runner.basis(), runner.load(SRC, ciphertext, 1, plan.src, False),
                   runner.hoist(RAISED, SRC, key, plan.raised, SCRATCH, plan.scratch[0]),
                   runner.hrot(DSTS[0], SRC, RAISED, key, 2 * params.n - 1, 1, 1, tail, SCRATCH, plan.scratch[0]),
                   runner.hrot(DSTS[0], SRC, RAISED, key, 2 * params.n - 1, 1, 1, plan.dst[0], SCRATCH,
                               plan.scratch[0]), store])
    expect_statuses(env, len(env.model.records) - 4, ["OK", "INVALID", "OK", "OK"], "d = 1 below dnum 3")
    texts.append(runner.check_rotation(runner.read_back(addr, 1, False), ciphertext, message, secret,
                                       decrypt_secret, 1, 2 * params.n - 1, runner.bound(1, key), "d = 1, dnum 3"))
    return "; ".join(texts)


async def case_in_flight(env, seed=27, error_in=None, writer="number"):
    """One hoist, four hrot on its r with different keys, destinations and scratch (k = 5, 25, 125,
    2N - 1), then a load that writes r's rows and number, or with writer "rows" a load of another
    handle into the P limb of r's digit. error_in arms SLVERR in the middle of the streamed half of
    that hrot's key."""
    cfg = env.cfg
    params = kc.toy_params(cfg, 10, 1, p_count=1, seed=seed)
    runner = HoistRunner(env, params, seed=seed)
    secret = runner.secret()
    exponents = (5, 25, 125, 2 * params.n - 1)
    plan = HoistPlan(cfg, 10, 1, 1, 2, 1, 1, 1, True, rotations=4)
    keys = [runner.rotation_key(secret, e, 1, None, 2) for e in exponents]
    ciphertext, message = runner.source(2, 1, secret)
    await env.run([runner.basis(), runner.load(SRC, ciphertext, 1, plan.src, True),
                   runner.hoist(RAISED, SRC, keys[0][0], plan.raised, SCRATCH, plan.scratch[0])])
    if error_in is not None:
        key = keys[error_in][0]
        middle = key.stream_limb_addr(0, 1) + params.n * cfg.word_bytes // 2
        env.read_error("key", middle - middle % 64, 64)
    seq = env.produced
    lines = [runner.hrot(DSTS[i], SRC, RAISED, keys[i][0], e, 1, 1, plan.dst[i], SCRATCH + i, plan.scratch[i])
             for i, e in enumerate(exponents)]
    stores = [runner.store(DSTS[i], 1) for i in range(4)]
    if writer == "rows":
        replace = runner.load(12, [[[0] * params.n]], 1, plan.raised + plan.rows_limb, True)
    else:
        replace = runner.load(RAISED, [[[0] * params.n]], 1, plan.raised, True)
    await env.run(lines + [replace] + [line for line, _ in stores])
    env.clear_errors()
    texts = []
    for i, e in enumerate(exponents):
        status = env.model.records[seq + i]["status"]
        if i == error_in:
            if status != rm.MEM_ERROR or env.model.records[seq + 5 + i]["status"] != rm.POISONED:
                raise kc.CaseFailure(f"hrot {i} with SLVERR in its stream: the model gives "
                                     f"{statuses(env, seq, 9)}")
            texts.append(f"hrot {i}: MEM_ERROR, its destination POISONED")
            continue
        texts.append(runner.check_rotation(runner.read_back(stores[i][1], 1, True), ciphertext, message, secret,
                                           keys[i][1], 1, e, runner.bound(1, keys[i][0]), f"hrot {i}"))
    if env.timing:
        records = [kc.record_of(env, seq + i) for i in range(5)]
        first_retire = records[0]["retire"]
        together = sum(1 for r in records[1:4] if r["start"] < first_retire)
        overwrite = records[4]
        if overwrite["start"] < max(r["start"] for r in records[:4]):
            raise kc.CaseFailure("the load that writes r started before an hrot that reads r")
        texts.append(f"{together} of hrot 1 to 3 started before hrot 0 retired; starts "
                     f"{[r['start'] for r in records]}, retires {[r['retire'] for r in records]}")
        # they only read r and each has its own dst and scratch, so all four issue before the first retires
        if together < 3:
            raise kc.CaseFailure(f"only {together} of hrot 1 to 3 on the shared r started before hrot 0 retired")
    return "; ".join(texts)


async def case_failed_hoist(env, seed=28):
    """A hoist whose record read fails and one whose digit table read fails: r poisoned, every hrot on
    it POISONED; then a hoist that succeeds, and its hrot decrypts. A poisoned source: hoist POISONED."""
    cfg = env.cfg
    params = kc.toy_params(cfg, 10, 2, p_count=1, seed=seed)
    runner = HoistRunner(env, params, seed=seed)
    secret = runner.secret()
    key, decrypt_secret = runner.rotation_key(secret, 5, 2, None, 2)
    plan = HoistPlan(cfg, 10, 2, 1, 2, 2, 1, 1, True)
    ciphertext, message = runner.source(2, 2, secret)
    await env.run([runner.basis(), runner.load(SRC, ciphertext, 2, plan.src, True)])
    hoist = runner.hoist(RAISED, SRC, key, plan.raised, SCRATCH, plan.scratch[0])
    hrot = runner.hrot(DSTS[0], SRC, RAISED, key, 5, 1, 1, plan.dst[0], SCRATCH, plan.scratch[0])
    texts = []
    entry = key.table_addr + ks.LEVEL_ENTRY_BYTES
    for name, start in (("record", key.record_addr), ("digit table", entry)):
        env.read_error("key", start, 64)
        seq = env.produced
        store, _ = runner.store(DSTS[0], 2)
        await env.run([hoist, hrot, hrot, store])
        env.clear_errors()
        expect_statuses(env, seq, ["MEM_ERROR", "POISONED", "POISONED", "POISONED"], f"{name} read error")
        texts.append(f"{name} read error: hoist MEM_ERROR, both hrot POISONED")
    store, addr = runner.store(DSTS[0], 2)
    await env.run([hoist, hrot, store])
    texts.append(runner.check_rotation(runner.read_back(addr, 2, True), ciphertext, message, secret,
                                       decrypt_secret, 2, 5, runner.bound(2, key), "hoist again"))

    image = runner.load(SRC, ciphertext, 2, plan.src, True)
    addr_src = int(image.split()[2], 16)
    env.read_error("ct", addr_src, 64)
    seq = env.produced
    await env.run([image, hoist, hrot])
    env.clear_errors()
    expect_statuses(env, seq, ["MEM_ERROR", "POISONED", "POISONED"], "poisoned source")
    texts.append("poisoned source: hoist and hrot POISONED")
    return "; ".join(texts)


async def case_check_shapes(env, seed=34):
    """The checks that need other sources and keys: a source with P, on a set without P, at another
    level or on another set than r, a key below the level of the hoist or of r, w < min(g, d) after
    the record read, the scratch checks of hoist, and a coefficient-domain hoist whose scratch
    fields are ignored. Needs 32 limbs at N = 2^10."""
    cfg = env.cfg
    params = kc.toy_params(cfg, 10, 3, p_count=1, seed=seed)
    other = kc.toy_params(cfg, 10, 2, p_count=1, seed=seed + 1)
    bare = kc.toy_params(cfg, 10, 2, p_count=0, seed=seed + 2)
    runner = HoistRunner(env, params, seed=seed)
    other_runner = HoistRunner(env, other, number=1, seed=seed)
    bare_runner = HoistRunner(env, bare, number=2, seed=seed)
    secret = runner.secret()
    level, dnum = 2, 2
    key, decrypt_secret = runner.rotation_key(secret, 5, dnum, level, 1)
    low = runner.rotation_key(secret, 5, 1, 1, 1)[0]
    single = runner.rotation_key(secret, 5, 1, 2, 1)[0]
    below_r = runner._key_space(ks.RECORD_BYTES)
    env.poke("key", below_r, ks.record_bytes(single.stream_addr, single.seed, 1, 2, 1, single.table_addr))
    bad = runner._key_space(ks.RECORD_BYTES)
    env.poke("key", bad, ks.record_bytes(key.stream_addr, key.seed, 2, 1, 3, key.table_addr))

    # limbs: s 0-1, r 2-7, dst 8-11, scratch 12-25 (g = 2, w = 1), other sources at 26
    rows = kc.RowPlan(cfg, 10)
    src = rows.take(level)
    raised = rows.take(rh.raised_limbs(dnum, level, 1))
    dst = rows.take(2 * level)
    scratch = rows.take(rh.hrot_scratch_limbs(level, 1, 2, 1, 1, True))
    spare = rows.take(3)
    rows_limb = rows.rows_limb
    ciphertext, _ = runner.source(1, level, secret)
    zeros = [[[0] * params.n for _ in range(level)]]
    await env.run([runner.basis(), other_runner.basis(), bare_runner.basis(),
                   runner.load(SRC, ciphertext, level, src, True),
                   runner.hoist(RAISED, SRC, key, raised, SCRATCH, scratch)])

    def hrot(**change):
        fields = dict(dst=DSTS[0], src=SRC, raised=RAISED, key=key, k=5, group=1, window=1, dst_row=dst,
                      scratch=SCRATCH, scratch_row=scratch)
        fields.update(change)
        return runner.hrot(**fields)

    # a second raised handle h6 over the rows of dst, its scratch behind it
    def hoist(**change):
        fields = dict(raised=6, src=SRC, key=key, dst_row=dst, scratch=SCRATCH,
                      scratch_row=dst + rh.raised_limbs(dnum, level, 1) * rows_limb)
        fields.update(change)
        return runner.hoist(**fields)

    image = env.allocate((level + 1) * params.n * cfg.word_bytes)
    env.put_image(image, [[[0] * params.n for _ in range(level + 1)]])
    with_p = f"load h7 0x{image:x} set=0 level={level} polys=1 eval p row={spare}"
    steps = [
        ("hoist of a source that is not resident", hoist(src=20), rm.INV_HANDLE),
        ("hoist with an unaligned record", hoist(addr=key.record_addr + 32), rm.INV_ALIGN),
        ("hoist with scratch past the last row", hoist(scratch_row=cfg.rows - rows_limb), rm.INV_REGION),
        ("hoist with scratch over the source", hoist(scratch_row=src), rm.INV_OVERLAP),
        ("hoist with scratch over its region", hoist(scratch_row=dst + rows_limb), rm.INV_OVERLAP),
        ("hoist with scratch handle dst", hoist(scratch=6), rm.INV_OVERLAP),
        ("hoist with a malformed key record", hoist(addr=bad), rm.INV_DNUM),
        ("hoist with a key below the level", hoist(key=low), rm.INV_LEVEL),
        ("hrot with w < min(g, d) after the record read", hrot(group=2, window=1), rm.INV_WINDOW),
        (None, with_p, None),
        ("hoist of a source with P", hoist(src=7), rm.INV_SHAPE),
        ("hrot of a source with P", hrot(src=7), rm.INV_SHAPE),
        (None, bare_runner.load(7, zeros, level, spare, True), None),
        ("hoist on a set without P primes", hoist(src=7), rm.INV_SHAPE),
        ("hrot on a set without P primes", hrot(src=7), rm.INV_SHAPE),
        (None, runner.load(7, [zeros[0][:1]], 1, spare, True), None),
        ("hrot with r at another level", hrot(src=7), rm.INV_LEVEL),
        (None, other_runner.load(7, zeros, level, spare, True), None),
        ("hrot with r of another set", hrot(src=7), rm.INV_SHAPE),
        (None, runner.hoist(RAISED, SRC, single, raised, SCRATCH, scratch), "OK"),
        ("hrot with a key of r's dnum and alpha below the level", hrot(addr=below_r, key=single), rm.INV_LEVEL),
    ]
    texts = []
    for name, line, reason in steps:
        await env.run([line])
        record = env.model.records[-1]
        if name is None:
            if reason == "OK" and record["status"] != rm.OK:
                raise kc.CaseFailure(f"{line}: the model gives {rm.record_text(record)}")
            continue
        if (record["status"], record["detail"]) != (rm.INVALID, reason):
            raise kc.CaseFailure(f"{name}: the model gives {rm.record_text(record)}, the case expects "
                                 f"INVALID/{rm.DETAIL_NAMES[reason]}")
        texts.append(f"{name}: {rm.record_text(record)}")

    # a coefficient-domain source needs no hoist scratch: its scratch fields, here naming the source, are ignored
    coefficient, message = runner.source(1, level, secret)
    store, addr = runner.store(DSTS[0], level)
    seq = env.produced
    await env.run([runner.load(7, coefficient, level, spare, False),
                   runner.hoist(RAISED, 7, key, raised, 7, spare),
                   runner.hrot(DSTS[0], 7, RAISED, key, 5, 1, 1, dst, SCRATCH, scratch), store])
    expect_statuses(env, seq, ["OK"] * 4, "coefficient-domain hoist with its scratch on the source")
    texts.append(runner.check_rotation(runner.read_back(addr, level, False), coefficient, message, secret,
                                       decrypt_secret, level, 5, runner.bound(level, key, fresh=0),
                                       "coefficient-domain hoist, scratch ignored"))
    return "; ".join(texts)


async def case_n_change(env, seed=35):
    """N changes between a hoist and the next command, and between an hrot and the next: set 0 at
    N = 2^10 and set 1 at N = 2^11 alternate, first with the rotation on set 0, then on set 1."""
    cfg = env.cfg
    small = kc.toy_params(cfg, 10, 2, p_count=1, seed=seed)
    large = kc.toy_params(cfg, 11, 1, p_count=1, seed=seed + 1)
    runner = HoistRunner(env, small, seed=seed)
    wide = HoistRunner(env, large, number=1, seed=seed)
    rows_10, rows_11 = cfg.rows_per_limb(10), cfg.rows_per_limb(11)
    texts = []

    # set 0 rotates: s 0-1, r 2-7, dst 8-11, scratch 12-23 in limbs of 2^10, then two handles of set 1
    secret = runner.secret()
    key, decrypt_secret = runner.rotation_key(secret, 5, 2, 2, 1)
    mirror, mirror_secret = runner.rotation_key(secret, 2 * small.n - 1, 2, 2, 1)
    plan = kc.RowPlan(cfg, 10)
    src, raised, dst = plan.take(2), plan.take(6), plan.take(4)
    scratch = plan.take(rh.hrot_scratch_limbs(2, 1, 1, 1, 1, True))
    first_other = plan.next
    second_other = first_other + 2 * rows_11
    if second_other + 2 * rows_11 > cfg.rows:
        raise kc.CaseFailure(f"{cfg.name} cannot hold the rows of the N change case")
    ciphertext, _ = runner.source(1, 2, secret)
    wide_secret = wide.secret()
    other = wide.encrypt(wide_secret, wide.message(), 1)
    stores = [runner.store(DSTS[0], 2) for _ in range(2)]
    sum_store, _ = wide.store(12, 1)
    lines = [runner.basis(), wide.basis(), runner.load(SRC, ciphertext, 2, src, True),
             wide.load(11, other, 1, first_other, False),
             runner.hoist(RAISED, SRC, key, raised, SCRATCH, scratch),
             "ntt h11",
             runner.hrot(DSTS[0], SRC, RAISED, key, 5, 1, 1, dst, SCRATCH, scratch),
             f"add h12 h11 h11 row={second_other}",
             stores[0][0],
             runner.hrot(DSTS[0], SRC, RAISED, mirror, 2 * small.n - 1, 1, 1, dst, SCRATCH, scratch),
             "intt h11", stores[1][0], sum_store]
    seq = env.produced
    await env.run(lines)
    expect_statuses(env, seq, ["OK"] * len(lines), "rotations on set 0 between commands on set 1")
    for (_, addr), (k_exp, use, decrypt) in zip(stores, ((5, key, decrypt_secret),
                                                         (2 * small.n - 1, mirror, mirror_secret))):
        texts.append(runner.check_rotation(runner.read_back(addr, 2, True), ciphertext, None, secret, decrypt,
                                           2, k_exp, runner.bound(2, use, fresh=0), "N = 2^10 between 2^11"))

    # set 1 rotates: s, r, dst and scratch in limbs of 2^11, then a handle of set 0 behind them
    key_11, decrypt_11 = wide.rotation_key(wide_secret, 25, 1, 1, 2)
    plan = kc.RowPlan(cfg, 11)
    src, raised, dst = plan.take(1), plan.take(2), plan.take(2)
    scratch = plan.take(rh.hrot_scratch_limbs(1, 1, 1, 1, 1, True))
    behind = plan.next
    if behind + rows_10 > cfg.rows:
        raise kc.CaseFailure(f"{cfg.name} cannot hold the rows of the N change case")
    ciphertext, _ = wide.source(1, 1, wide_secret)
    store, addr = wide.store(DSTS[1], 1)
    small_store, _ = runner.store(13, 1, polys=1)
    lines = [runner.load(13, [[[runner.rng.randrange(q) for _ in range(small.n)] for q in small.q[:1]]], 1, behind),
             wide.load(SRC, ciphertext, 1, src, True),
             wide.hoist(RAISED, SRC, key_11, raised, SCRATCH, scratch),
             "ntt h13",
             wide.hrot(DSTS[1], SRC, RAISED, key_11, 25, 1, 1, dst, SCRATCH, scratch),
             "intt h13", store, small_store]
    seq = env.produced
    await env.run(lines)
    expect_statuses(env, seq, ["OK"] * len(lines), "rotation on set 1 between commands on set 0")
    texts.append(wide.check_rotation(wide.read_back(addr, 1, True), ciphertext, None, wide_secret, decrypt_11, 1,
                                     25, wide.bound(1, key_11, fresh=0), "N = 2^11 between 2^10"))
    return "; ".join(texts)


async def case_region_full(env, seed=36):
    """H4 at N = 2^16 on the full-size builds: regions of r that pass 65,536 rows, of which one ends
    exactly 2^16 rows above its base, against a source whose load failed at its first beat (resident
    and poisoned, so nothing streams); then a region that fits, whose hoist retires POISONED."""
    cfg = env.cfg
    if cfg.log_n_max < 16:
        raise kc.CaseFailure(f"{cfg.name} holds no N = 2^16; the case runs on the full-size builds")
    params = kc.toy_params(cfg, 16, 1, p_count=1, seed=seed)
    runner = HoistRunner(env, params, seed=seed)
    rows_limb = cfg.rows_per_limb(16)
    # the record is never read, so no key material is made
    record = runner._key_space(ks.RECORD_BYTES)
    env.poke("key", record, ks.record_bytes(record + 0x10000, bytes(32), 1, 1, 1, record + 0x20000))
    key = type("Record", (), {"record_addr": record, "dnum": 1})()
    load = runner.load(SRC, [[[0] * params.n]], 1, 0, False)
    env.read_error("ct", int(load.split()[2], 16), 64)
    await env.run([runner.basis(), load])
    env.clear_errors()
    wrap = (1 << 16) // (2 * rows_limb)
    texts = []
    for name, dnum, row, wanted in (
            ("past the last row", 2, cfg.rows - 3 * rows_limb, (rm.INVALID, rm.INV_REGION)),
            (f"dnum {wrap}, ending 2^16 rows above its base", wrap, rows_limb, (rm.INVALID, rm.INV_REGION)),
            ("dnum 255, the largest product", 255, rows_limb, (rm.INVALID, rm.INV_REGION)),
            ("dnum 1, fitting, on the poisoned source", 1, rows_limb, (rm.POISONED, 0))):
        await env.run([runner.hoist(RAISED, SRC, key, row, SCRATCH, row + 2 * rows_limb, dnum=dnum)])
        record = env.model.records[-1]
        if (record["status"], record["detail"]) != wanted:
            raise kc.CaseFailure(f"hoist {name}: the model gives {rm.record_text(record)}")
        texts.append(f"hoist {name}: {rm.record_text(record)}")
    return "; ".join(texts)


# -----------------------------------------------------------------------------
# Top-level tests
# -----------------------------------------------------------------------------

async def run(dut, case, *args, **memory):
    env = await setup(dut, **memory)
    text = await case(env, *args)
    env.log.info("%s", text)


@cocotb.test(**LONG)
async def test_hoist_c1_coef(dut):
    await run(dut, case_rotations, 1, False)


@cocotb.test(**LONG)
async def test_hoist_c2_coef(dut):
    await run(dut, case_rotations, 2, False)


@cocotb.test(**LONG)
async def test_hoist_c3_coef(dut):
    await run(dut, case_rotations, 3, False)


@cocotb.test(**LONG)
async def test_hoist_c1_eval(dut):
    await run(dut, case_rotations, 1, True)


@cocotb.test(**LONG)
async def test_hoist_c2_eval(dut):
    await run(dut, case_rotations, 2, True)


@cocotb.test(**LONG)
async def test_hoist_c3_eval(dut):
    await run(dut, case_rotations, 3, True)


@cocotb.test(**LONG)
async def test_hoist_every_level_dnum1(dut):
    await run(dut, case_every_level, 1)


@cocotb.test(**LONG)
async def test_hoist_every_level_dnum_l(dut):
    await run(dut, case_every_level, None)


@cocotb.test(**LONG)
async def test_hoist_every_level_dnum2(dut):
    await run(dut, case_every_level, 2)


@cocotb.test(**LONG)
async def test_hoist_groups(dut):
    await run(dut, case_groups)


@cocotb.test(**LONG)
async def test_hoist_digits_above_group(dut):
    await run(dut, case_digits_above_group)


@cocotb.test(**LONG)
async def test_hoist_checks(dut):
    await run(dut, case_checks)


@cocotb.test(**LONG)
async def test_hoist_region(dut):
    await run(dut, case_region)


@cocotb.test(**LONG)
async def test_hoist_in_flight(dut):
    await run(dut, case_in_flight, read_latency=40)


@cocotb.test(**LONG)
async def test_hoist_key_error(dut):
    await run(dut, case_in_flight, 29, 1, read_latency=40)


@cocotb.test(**LONG)
async def test_hoist_failed(dut):
    await run(dut, case_failed_hoist)


@cocotb.test(**LONG)
async def test_hoist_check_shapes(dut):
    await run(dut, case_check_shapes)


@cocotb.test(**LONG)
async def test_hoist_n_change(dut):
    await run(dut, case_n_change)


@cocotb.test(**LONG)
async def test_hoist_rows_in_flight(dut):
    await run(dut, case_in_flight, 37, None, "rows", read_latency=40)


@cocotb.test(**HUGE)
async def test_hoist_n16_region(dut):
    await run(dut, case_region_full)


# -----------------------------------------------------------------------------
# An uncorrectable word in r (H5)
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_hoist_ecc_raised(dut):
    """A double error armed late in a hoist, so that it lands in r after the hoist has read r's rows
    for the last time: every hrot that reads the word retires ECC_ERROR with its destination poisoned,
    and a hoist again and an hrot after it retire OK and decrypt.

    The moment is found by trial: the hoist is timed alone, and the error is armed at a falling share
    of that time until the hoist retires OK with the armed bit used. A hoist that meets the word itself
    retires ECC_ERROR, which poisons r, so the hrot behind it must retire POISONED.
    """
    env = await setup(dut)
    cfg = env.cfg
    params = kc.toy_params(cfg, 10, 2, p_count=1, seed=30)
    runner = HoistRunner(env, params, seed=30)
    secret = runner.secret()
    key, decrypt_secret = runner.rotation_key(secret, 5, 2, None, 2)
    plan = HoistPlan(cfg, 10, 2, 1, 2, 2, 1, 1, True)
    ciphertext, message = runner.source(2, 2, secret)
    await env.run([runner.basis(), runner.load(SRC, ciphertext, 2, plan.src, True)])
    hoist = runner.hoist(RAISED, SRC, key, plan.raised, SCRATCH, plan.scratch[0])

    def hrot(dst):
        return runner.hrot(dst, SRC, RAISED, key, 5, 1, 1, plan.dst[0], SCRATCH, plan.scratch[0])

    seq = env.produced
    await env.run([hoist])
    alone = (kc.record_of(env, seq)["retire"] - kc.record_of(env, seq)["start"]) & 0xFFFFFFFF
    bank = 1
    texts = [f"hoist alone: {alone} cycles"]
    for share in (0.97, 0.93, 0.85, 0.7):
        seq = env.produced
        await env.submit([hoist])
        await ClockCycles(dut.clk_i, int(alone * share))
        await env.write("ECC_INJECT", 2 | (bank << 8))
        await env.wait_retired()
        used = not (await env.read("ECC_INJECT")) & 2
        await env.write("ECC_INJECT", 0)
        observed = kc.record_of(env, seq)["status"]
        if observed == rm.ECC_ERROR:
            env.patch(seq, rm.ECC_ERROR)
            env.model.handles[RAISED].poison = [True] * 3
            await env.check()
            await env.run([hrot(DSTS[0])])
            texts.append(f"armed at {share:.2f}: the hoist met the word, ECC_ERROR, hrot "
                         f"{rm.STATUS_NAMES[env.model.records[-1]['status']]}")
            continue
        await env.check()
        if not used:
            texts.append(f"armed at {share:.2f}: no write to bank {bank} after the arm")
            continue
        seq = env.produced
        await env.submit([hrot(DSTS[0]), hrot(DSTS[1])])
        await env.wait_retired()
        got = [kc.record_of(env, seq + i)["status"] for i in range(2)]
        if got == [rm.OK, rm.OK]:
            await env.check()
            texts.append(f"armed at {share:.2f}: the word missed r")
            continue
        if got != [rm.ECC_ERROR, rm.ECC_ERROR]:
            raise TestFailure(f"hrot after an uncorrectable word in r: {got}, both must be ECC_ERROR")
        for i in range(2):
            env.patch(seq + i, rm.ECC_ERROR)
            env.model.handles[DSTS[i]].poison = [True] * 3
        await env.check()
        stores = [runner.store(d, 2)[0] for d in DSTS[:2]]
        await env.run(stores)
        store, addr = runner.store(DSTS[0], 2)
        await env.run([hoist, hrot(DSTS[0]), store])
        texts.append(runner.check_rotation(runner.read_back(addr, 2, True), ciphertext, message, secret,
                                           decrypt_secret, 2, 5, runner.bound(2, key), "hoist again after H5"))
        env.log.info("%s", "; ".join(texts))
        return
    raise TestFailure("no trial placed the uncorrectable word in r: " + "; ".join(texts))


@cocotb.test(**LONG)
async def test_hoist_ecc_source(dut):
    """A double error armed before the source is loaded, so that the load writes it into the source:
    the hoist that reads it retires ECC_ERROR with r poisoned, the hrot on r retires POISONED, and
    after the source is loaded again the hoist and hrot retire OK and decrypt."""
    env = await setup(dut)
    cfg = env.cfg
    params = kc.toy_params(cfg, 10, 2, p_count=1, seed=38)
    runner = HoistRunner(env, params, seed=38)
    secret = runner.secret()
    key, decrypt_secret = runner.rotation_key(secret, 5, 2, None, 1)
    plan = HoistPlan(cfg, 10, 2, 1, 1, 2, 1, 1, False)
    ciphertext, _ = runner.source(1, 2, secret)
    load = runner.load(SRC, ciphertext, 2, plan.src, False)
    hoist = runner.hoist(RAISED, SRC, key, plan.raised, SCRATCH, plan.scratch[0])
    hrot = runner.hrot(DSTS[0], SRC, RAISED, key, 5, 1, 1, plan.dst[0], SCRATCH, plan.scratch[0])
    await env.run([runner.basis()])
    await env.write("ECC_INJECT", 2)
    await env.run([load])
    if (await env.read("ECC_INJECT")) & 2:
        raise TestFailure("the load of the source did not use the armed double error")
    seq = env.produced
    await env.submit([hoist])
    await env.wait_retired()
    observed = kc.record_of(env, seq)["status"]
    if observed != rm.ECC_ERROR:
        raise TestFailure(f"hoist of a source with an uncorrectable word: {rm.STATUS_NAMES.get(observed, observed)}, "
                          f"expected ECC_ERROR")
    env.patch(seq, rm.ECC_ERROR)
    env.model.handles[RAISED].poison = [True] * 3
    await env.check()
    await env.run([hrot])
    expect_statuses(env, seq + 1, ["POISONED"], "hrot on r after the hoist's ECC_ERROR")
    store, addr = runner.store(DSTS[0], 2)
    await env.run([load, hoist, hrot, store])
    text = runner.check_rotation(runner.read_back(addr, 2, False), ciphertext, None, secret, decrypt_secret, 2, 5,
                                 runner.bound(2, key, fresh=0), "after the source was loaded again")
    env.log.info("hoist ECC_ERROR, hrot POISONED; %s", text)


# -----------------------------------------------------------------------------
# Reset and HALT with hoist and hrot in flight
# -----------------------------------------------------------------------------

async def wait_record(env, seq, max_cycles=200_000):
    """Wait until the completion record of command seq has been written."""
    start = env.key.cycle
    while kc.record_of(env, seq) is None:
        if env.key.cycle - start >= max_cycles:
            raise TestFailure(f"no record of command {seq} after {max_cycles} cycles")
        await ClockCycles(env.dut.clk_i, 8)


async def rotation_setup(env, seed):
    cfg = env.cfg
    params = kc.toy_params(cfg, 10, 2, p_count=1, seed=seed)
    runner = HoistRunner(env, params, seed=seed)
    secret = runner.secret()
    key, decrypt_secret = runner.rotation_key(secret, 25, 2, None, 2)
    plan = HoistPlan(cfg, 10, 2, 1, 2, 2, 1, 1, True)
    ciphertext, message = runner.source(2, 2, secret)
    lines = [runner.basis(), runner.load(SRC, ciphertext, 2, plan.src, True)]
    hoist = runner.hoist(RAISED, SRC, key, plan.raised, SCRATCH, plan.scratch[0])
    hrot = runner.hrot(DSTS[0], SRC, RAISED, key, 25, 1, 1, plan.dst[0], SCRATCH, plan.scratch[0])
    return runner, lines, hoist, hrot, (ciphertext, message, secret, decrypt_secret, key)


@cocotb.test(**LONG)
async def test_hoist_reset_mid_hrot(dut):
    """Reset while an hrot streams its key behind its hoist, the hrot and the hoist again as the first
    commands after reset (CMD_PROD written in the first cycle), a register write in the first cycle
    after a second reset, then the same commands again to completion against the model and by
    decryption."""
    env = await setup(dut, read_latency=60)
    runner, lines, hoist, hrot, (ciphertext, message, secret, decrypt_secret, key) = await rotation_setup(env, 31)
    await env.run(lines)
    beats = env.key.read_beats
    seq = env.produced
    await env.submit([hoist, hrot])
    await wait_record(env, seq)
    hoisted = env.key.read_beats
    await env.wait_key_beats(hoisted + 8)
    if kc.record_of(env, seq + 1) is not None:
        raise TestFailure("the hrot retired before the reset")
    env.log.info("reset after %d key beats of the hoist and %d of the hrot", hoisted - beats,
                 env.key.read_beats - hoisted)

    # the first command after reset: CMD_PROD written in the first cycle, the hrot and hoist of before
    # at the reset ring base, both INVALID (HANDLE) because reset left no handle resident
    env.poke("ct", 0, rp_asm.assemble_bytes(hrot) + rp_asm.assemble_bytes(hoist))
    env.ring_entries = 16
    await first_cycle_write(env, rm.REG["CMD_PROD"], 2)
    env.produced = 2
    await env.write("CTRL", rm.CTRL_ENABLE)
    await env.wait_retired(2, max_cycles=4000)
    await env.check()
    got = [(r["status"], r["detail"]) for r in env.model.records[:2]]
    if got != [(rm.INVALID, rm.INV_HANDLE)] * 2:
        raise TestFailure(f"hrot and hoist as the first commands after reset: the model gives {got}")
    await env.write("CTRL", 0)
    await first_cycle_write(env, rm.REG["CMD_BASE_LO"], RING_BASE)
    if await env.read("CMD_BASE_LO") != RING_BASE:
        raise TestFailure("first-cycle write lost")
    if env.ct.violations or env.key.violations:
        raise TestFailure("\n".join(env.ct.violations + env.key.violations))
    await env.setup_ring(8)
    store, addr = runner.store(DSTS[0], 2)
    await env.run(lines + [hoist, hrot, store])
    env.log.info("%s", runner.check_rotation(runner.read_back(addr, 2, True), ciphertext, message, secret,
                                             decrypt_secret, 2, 25, runner.bound(2, key), "after reset"))


@cocotb.test(**LONG)
async def test_hoist_halt(dut):
    """HALT twice: while the hoist runs (PERF_BCONV_BUSY has moved) and while the first of two hrot
    streams its key behind it. Each time the commands in flight retire, STATUS.IDLE rises with no
    transfer outstanding, nothing moves while halted, and clearing HALT runs the rest."""
    env = await setup(dut, read_latency=60)
    runner, lines, hoist, hrot, (ciphertext, message, secret, decrypt_secret, key) = await rotation_setup(env, 32)
    await env.run(lines)
    store, addr = runner.store(DSTS[0], 2)
    seq = env.produced
    await env.submit([hoist, hrot, hrot, store])
    texts = []
    for moment in ("the hoist runs", "an hrot streams"):
        if moment == "the hoist runs":
            await wait_counter(env, "PERF_BCONV_BUSY")
        else:
            await wait_record(env, seq)
            await env.wait_key_beats(env.key.read_beats + 8)
        await env.write("CTRL", rm.CTRL_ENABLE | rm.CTRL_HALT)
        for _ in range(20_000):
            if (await env.read("STATUS")) & rm.STATUS_IDLE:
                break
            await ClockCycles(dut.clk_i, 8)
        else:
            raise TestFailure(f"STATUS.IDLE never set after HALT while {moment}")
        problems = []
        if env.ct.outstanding or env.key.outstanding:
            problems.append(f"IDLE with transfers outstanding, HALT while {moment}")
        retired = await env.read("RETIRED")
        await ClockCycles(dut.clk_i, 500)
        if await env.read("RETIRED") != retired:
            problems.append(f"a command retired while halted and idle, HALT while {moment}")
        if problems:
            raise TestFailure("\n".join(problems))
        texts.append(f"HALT while {moment}: {retired - seq} of the 4 commands retired")
        await env.write("CTRL", rm.CTRL_ENABLE)
    await env.wait_retired()
    await env.check()
    texts.append(runner.check_rotation(runner.read_back(addr, 2, True), ciphertext, message, secret,
                                       decrypt_secret, 2, 25, runner.bound(2, key), "after HALT"))
    env.log.info("%s", "; ".join(texts))


# -----------------------------------------------------------------------------
# Target (full-size builds)
# -----------------------------------------------------------------------------

@cocotb.test(**HUGE)
async def test_hoist_target(dut):
    """N = 2^12, 6 Q and 2 P primes, dnum 3, g = 3, w = 6, 200 cycles of latency, evaluation-domain
    input with c = 2. One hoist and four hrot (k = 5, 25, 125, 2N - 1) within 75,878 cycles from the
    hoist's start to the last retirement, then one hrot alone within 15,974 cycles, and four auto of
    the same shape for comparison. The scratchpad holds four destinations but three scratch regions
    beside the source and r, so the fourth hrot shares the first one's scratch handle."""
    env = await setup(dut, read_latency=200, write_latency=200)
    cfg = env.cfg
    if cfg.log_n_max < 12 or cfg.rows < 8192:
        raise TestFailure(f"{cfg.name} cannot hold the target shape; the case runs on the full-size builds")
    log_n, level, k, dnum, group, window = 12, 6, 2, 3, 3, 6
    params = kc.toy_params(cfg, log_n, level, k, seed=33)
    runner = HoistRunner(env, params, seed=33)
    secret = runner.secret()
    two_n = 2 * params.n
    exponents = (5, 25, 125, two_n - 1)
    keys = [runner.rotation_key(secret, e, dnum, None, 2) for e in exponents]
    rows = kc.RowPlan(cfg, log_n)
    src = rows.take(2 * level)
    raised = rows.take(rh.raised_limbs(dnum, level, k))
    dsts = [rows.take(2 * level) for _ in range(4)]
    scratch_limbs = rh.hrot_scratch_limbs(level, k, group, window, 2, True)
    scratches = [rows.take(scratch_limbs) for _ in range(3)]
    ciphertext, message = runner.source(2, level, secret)
    await env.run([runner.basis(), runner.load(SRC, ciphertext, level, src, True)], max_cycles=2_000_000)
    await env.write("PERF_CTRL", 1)
    seq = env.produced
    lines = [runner.hoist(RAISED, SRC, keys[0][0], raised, SCRATCH, scratches[0])]
    for i, e in enumerate(exponents):
        lines.append(runner.hrot(DSTS[i], SRC, RAISED, keys[i][0], e, group, window, dsts[i], SCRATCH + i % 3,
                                 scratches[i % 3]))
    await env.run(lines, max_cycles=2_000_000)
    records = [kc.record_of(env, seq + i) for i in range(5)]
    total = (records[-1]["retire"] - records[0]["start"]) & 0xFFFFFFFF
    counters = [f"{name} {await env.read64_at(offset)}" for name, offset in kc.PERF_REGS]
    texts = [f"hoist and four hrot, {cfg.name}: {total} cycles from the hoist's start to the last retirement "
             f"(target {HOIST_TARGET}); starts {[r['start'] for r in records]}, retires "
             f"{[r['retire'] for r in records]}; " + ", ".join(counters)]
    stores = [runner.store(DSTS[i], level) for i in range(4)]
    await env.run([line for line, _ in stores], max_cycles=2_000_000)
    for i, e in enumerate(exponents):
        texts.append(runner.check_rotation(runner.read_back(stores[i][1], level, True), ciphertext, message,
                                           secret, keys[i][1], level, e, runner.bound(level, keys[i][0]), "target"))

    seq = env.produced
    await env.run([runner.hrot(DSTS[0], SRC, RAISED, keys[1][0], 25, group, window, dsts[0], SCRATCH,
                               scratches[0])], max_cycles=2_000_000)
    record = kc.record_of(env, seq)
    alone = (record["retire"] - record["start"]) & 0xFFFFFFFF
    texts.append(f"one hrot alone: {alone} cycles from start to retirement (target {HROT_TARGET})")

    # four auto of the same shape, one scratch region, for comparison only
    auto_scratch = ks.scratch_limbs(level, k, group, window, 2)
    auto_row = kc.RowPlan(cfg, log_n, dsts[1]).take(auto_scratch)
    seq = env.produced
    await env.run([runner.auto(DSTS[0], SRC, keys[i][0], e, group, window, dsts[0], SCRATCH, auto_row)
                   for i, e in enumerate(exponents)], max_cycles=4_000_000)
    autos = [kc.record_of(env, seq + i) for i in range(4)]
    texts.append(f"four auto: {(autos[-1]['retire'] - autos[0]['start']) & 0xFFFFFFFF} cycles from the first "
                 f"start to the last retirement (no target)")
    summary = "; ".join(texts)
    env.log.info("%s", summary)
    problems = []
    if env.cfg_sel == 0 and total > HOIST_TARGET:
        problems.append(f"hoist and four hrot: {total} cycles, target {HOIST_TARGET}")
    if env.cfg_sel == 0 and alone > HROT_TARGET:
        problems.append(f"hrot alone: {alone} cycles, target {HROT_TARGET}")
    if problems:
        raise TestFailure("; ".join(problems))
