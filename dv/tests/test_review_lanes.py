# =============================================================================
# test_review_lanes.py : walked lane work beside key switching
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

import rp_ksw as ks
import rp_ksw_cases as kc
import rp_model as rm
import rp_tables as rt
from rp_env import RING_BASE, TestFailure
from rp_scale import ScaleRunner
from test_ksw import setup
from test_scale import SCALE_T, scale_params
from test_top import LONG, first_cycle_write, load_image

MID_DELAY     = 1_000   # cycles from writing the ksw to writing the walked commands
SLACK         = 64
HANDOVER_WAIT = 2_048   # longest wait of lane work for the other sub-unit before the change-over
LANE_LIMBS    = 1       # limbs of the walked handles in the overlap cases
PERF_LANE     = 0x078
PERF_CYCLES   = 0x070


# -----------------------------------------------------------------------------
# Environment and records
# -----------------------------------------------------------------------------

def record_of(env, seq):
    record = next((r for r in env.captured if r.get("seq") == seq), None)
    if record is None:
        raise TestFailure(f"no record of #{seq}\n" + env.context(seq))
    return record


def since(later, earlier):
    """Signed difference of two 32-bit cycle stamps."""
    return ((later - earlier + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)


def start_gap(env, first, second):
    return since(record_of(env, second)["start"], record_of(env, first)["start"])


def duration(env, seq):
    record = record_of(env, seq)
    return since(record["retire"], record["start"])


def statuses(env, first, count):
    return [rm.STATUS_NAMES[record_of(env, first + k)["status"]] for k in range(count)]


def check_order(env, first):
    """Start and retire stamps of the records from first on never go back."""
    records = sorted((r for r in env.captured if r.get("seq", -1) >= first), key=lambda r: r["seq"])
    problems = []
    for before, after in zip(records, records[1:]):
        if after["seq"] != before["seq"] + 1:
            problems.append(f"record #{before['seq'] + 1} missing")
        if since(after["start"], before["start"]) < 0:
            problems.append(f"#{after['seq']} issued at {after['start']}, before #{before['seq']} at "
                            f"{before['start']}")
        if since(after["retire"], before["retire"]) < 0:
            problems.append(f"#{after['seq']} retired at {after['retire']}, before #{before['seq']} at "
                            f"{before['retire']}")
    if problems:
        raise TestFailure("\n".join(problems))


# -----------------------------------------------------------------------------
# A ksw on set 0 at N = 2^10 beside handles of set 1
# -----------------------------------------------------------------------------

def ksw_shape(cfg, other, polys=(2, 1), window=1, max_level=None):
    """Most Q primes, then polynomials, of a ksw (dnum = l, g = 1) that leaves other limbs free."""
    k = 1 if cfg.word_bits == 64 else 2
    room = cfg.max_limbs(10) - other
    top = cfg.limbs_max - k if max_level is None else min(max_level, cfg.limbs_max - k)
    for level in range(top, 0, -1):
        for count in polys:
            if (count + 2) * level + ks.scratch_limbs(level, k, 1, window) <= room:
                return level, count
    raise TestFailure(f"no ksw fits in {cfg.name} beside {other} limbs")


class Lanes:
    """Set 0 holds the ksw h2 <- h1 with scratch h3; set 1 holds the walked handles."""

    def __init__(self, env, other, seed=61, polys=(2, 1), max_level=None, window=1):
        self.env = env
        cfg = env.cfg
        self.window = window
        self.level, self.polys = ksw_shape(cfg, other, polys, window, max_level)
        self.params = kc.toy_params(cfg, 10, self.level, seed=seed)
        self.runner = kc.KswRunner(env, self.params, seed=seed)
        k = len(self.params.p)
        self.rows = kc.RowPlan(cfg, 10)
        self.src = self.rows.take(self.polys * self.level)
        self.dst = self.rows.take(2 * self.level)
        self.scratch = self.rows.take(ks.scratch_limbs(self.level, k, 1, window))
        self.s, self.target = self.runner.secret(), self.runner.secret()
        self.key = self.runner.key(self.s, self.target, self.level)
        self.other = None
        self.ciphertext = None
        self.message = None

    def fresh(self):
        runner = self.runner
        self.message = runner.message()
        if self.polys == 1:
            self.ciphertext = [[[runner.rng.randrange(q) for _ in range(self.params.n)]
                                for q in self.params.q[:self.level]]]
        else:
            self.ciphertext = runner.encrypt(self.s, self.message, self.level)
        return runner.load(1, self.ciphertext, self.level, self.src)

    def ksw(self):
        return self.runner.ksw(2, 1, self.key, 1, self.window, self.dst, 3, self.scratch)

    def store(self):
        line, addr = self.runner.store(2, self.level)
        self.stored = addr
        return line

    def decrypt(self, what):
        runner, level = self.runner, self.level
        output = runner.read_back(self.stored, level, False)
        bound = runner.bound(level, self.key)
        if self.polys == 2:
            return runner.check_decryption(output, self.target, level, self.message, bound, what)
        x = self.ciphertext[0]
        modulus = rt.product(self.params.q[:level])
        got = ks.decrypt(self.params, output, [self.target], level)
        want = ks.decrypt(self.params, [[[0] * self.params.n for _ in x], x], [self.s], level)
        noise = max(abs(rm.centered(a - b, modulus)) for a, b in zip(got, want))
        if noise > bound:
            raise TestFailure(f"{what}: o_0 + o_1 s' - x s reaches {noise}, bound {bound}")
        return f"{what}: |o_0 + o_1 s' - x s| at most {noise} against the bound {bound}"

    async def prologue(self, other_q, handles, seed=62, eval_handles=()):
        """basis 0 and 1, the ksw source and the handles of set 1 (number: (level, polys))."""
        env = self.env
        if self.other is None:
            self.other = env.make_params(10, other_q, 0, seed=seed)
        lines = [self.runner.basis(), f"basis 1 tbl=0x{env.put_table(1, self.other):x}", self.fresh()]
        for number, (level, polys) in handles.items():
            line, _, _ = await load_image(env, number, 1, self.other, level, self.rows.take(polys * level),
                                          polys=polys, eval_domain=number in eval_handles)
            lines.append(line)
        await env.run(lines, max_cycles=2_000_000)


async def ksw_then(env, case, lines, delay=MID_DELAY):
    """The ksw, then lines written delay cycles later; returns the ksw's sequence number."""
    first = env.produced
    await env.submit([case.ksw()])
    await ClockCycles(env.dut.clk_i, delay)
    await env.submit(lines)
    return first


async def finish(env, case, what, max_cycles=2_000_000):
    await env.submit([case.store()])
    await env.wait_retired(max_cycles=max_cycles)
    await env.check()
    return case.decrypt(what)


async def perf_share(env):
    lanes = await env.read64_at(PERF_LANE)
    cycles = await env.read64_at(PERF_CYCLES)
    return lanes, cycles


# -----------------------------------------------------------------------------
# Walked ntt and add reach the lanes while the ksw runs
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_lanes_walked_overlap(dut):
    """ntt h5 and add h7 h7 h6 on set 1, written 1,000 cycles after the ksw of test_sets_mid_ksw.

    Each is timed from its issue to the issue of the store that reads its result. The lanes may
    run one limb operation of the key switch between two walked transforms and drain once, so the
    ntt must end within its time alone plus one limb transform per limb and one more, plus 64
    cycles. The add may also wait the 2,048 cycles after which the lanes change over to it.
    """
    env = await setup(dut, read_latency=200, write_latency=200)
    case = Lanes(env, 3 * LANE_LIMBS + 1)
    await case.prologue(LANE_LIMBS, {h: (LANE_LIMBS, 1) for h in (5, 6, 7)})

    first = env.produced
    await env.run(["ntt h5", f"store h5 0x{env.allocate(1 << 16):x}", "intt h5",
                   "add h7 h7 h6", f"store h7 0x{env.allocate(1 << 16):x}"])
    alone_ntt, alone_add = start_gap(env, first, first + 1), start_gap(env, first + 3, first + 4)
    limb = alone_ntt

    await env.write("PERF_CTRL", 1)
    ksw = await ksw_then(env, case, ["ntt h5", f"store h5 0x{env.allocate(1 << 16):x}", "add h7 h7 h6",
                                     f"store h7 0x{env.allocate(1 << 16):x}"])
    text = await finish(env, case, "ksw beside the walked ntt and add")
    lanes, cycles = await perf_share(env)
    check_order(env, ksw)
    behind_ntt, behind_add = start_gap(env, ksw + 1, ksw + 2), start_gap(env, ksw + 3, ksw + 4)
    figures = (f"{env.cfg.name} ksw l = {case.level}, c = {case.polys} runs {duration(env, ksw)} cycles; ntt h5 "
               f"ends {behind_ntt} cycles after its issue (alone {alone_ntt}), add h7 {behind_add} (alone "
               f"{alone_add}); lanes busy {lanes} of {cycles} cycles; {text}")
    env.log.info("%s", figures)
    problems = []
    for name, behind, alone, wait in (("ntt", behind_ntt, alone_ntt, 0),
                                      ("add", behind_add, alone_add, HANDOVER_WAIT)):
        bound = alone + wait + (LANE_LIMBS + 1) * limb + SLACK
        if behind > bound:
            problems.append(f"{name} on set 1 ends {behind} cycles after its issue behind the ksw, above "
                            f"{bound}")
    if problems:
        raise TestFailure("\n".join(problems + [figures]))


# -----------------------------------------------------------------------------
# L1: hand-overs between the sub-units
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_lanes_handover_runs(dut):
    """The ksw alone (w = 3, so that its inner products do not wait for one limb-digit of stream each),
    add h6 h6 h6 (set 1, up to 8 limbs) alone, then three such adds in a row written during the ksw.

    The adds' element-wise work meets the program's transforms. Changing sub-unit for every limb
    costs two drains per limb; the ksw with the adds must retire no later than alone plus, per add,
    its own time and two drains (each at most a one-limb ntt alone), plus 64 cycles.
    """
    env = await setup(dut, read_latency=200, write_latency=200)
    cfg = env.cfg
    wide = min(cfg.limbs_max, 8, cfg.max_limbs(10) - 26)
    case = Lanes(env, wide + 1, polys=(1,), max_level=2, window=3)
    await case.prologue(wide, {5: (1, 1), 6: (wide, 1)})

    first = env.produced
    await env.write("PERF_CTRL", 1)
    await env.run([case.ksw(), case.store()], max_cycles=2_000_000)
    alone_ksw = duration(env, first)
    alone_lanes, _ = await perf_share(env)
    case.decrypt("ksw alone")
    first = env.produced
    await env.run(["add h6 h6 h6", f"store h6 0x{env.allocate(1 << 20):x}", "ntt h5",
                   f"store h5 0x{env.allocate(1 << 16):x}", "intt h5"])
    alone_add, drain = start_gap(env, first, first + 1), start_gap(env, first + 2, first + 3)

    adds = 3
    await env.run([case.fresh()])
    await env.write("PERF_CTRL", 1)
    ksw = await ksw_then(env, case, ["add h6 h6 h6"] * adds + [f"store h6 0x{env.allocate(1 << 20):x}"])
    text = await finish(env, case, "ksw beside the walked adds")
    lanes, _ = await perf_share(env)
    check_order(env, ksw)
    beside = duration(env, ksw)
    bound = alone_ksw + adds * (alone_add + 2 * drain) + SLACK
    figures = (f"{cfg.name}: ksw l = {case.level}, w = {case.window} alone {alone_ksw} cycles (lanes busy "
               f"{alone_lanes}), add of {wide} limbs alone {alone_add}, one-limb ntt {drain}; ksw with {adds} adds "
               f"written {MID_DELAY} cycles in: {beside} cycles (lanes busy {lanes}, bound {bound}), the adds "
               f"ending {start_gap(env, ksw + 1, ksw + adds + 1)} cycles after the first issued; {text}")
    env.log.info("%s", figures)
    if beside > bound:
        raise TestFailure(f"the ksw with {adds} walked adds of {wide} limbs runs {beside - alone_ksw} cycles longer "
                          f"than alone, above {bound - alone_ksw}\n{figures}")


# -----------------------------------------------------------------------------
# L2: a conversion between the ksw and the walked command
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_lanes_behind_conversion_after_ksw(dut):
    """The ksw of test_sets_mid_ksw, then modup on set 2 and ntt h5 on set 1 written 1,000 cycles in.

    The ntt is timed from its issue to the issue of the store of h5, against the bound of
    test_lanes_walked_overlap: alone plus two one-limb transforms plus 64 cycles.
    """
    env = await setup(dut, read_latency=200, write_latency=200)
    cfg = env.cfg
    scale = ScaleRunner(env, scale_params(env, 10, seed=63), 2)
    k_scale = len(scale.params.p)
    conv_limbs = 1 + (1 + k_scale)
    case = Lanes(env, conv_limbs + 1)
    await case.prologue(1, {5: (1, 1)})
    base = case.rows.take(conv_limbs)
    conv = scale.prepare("modup", 1, 1, False, handles=(10, 11, 12), base_row=base, directed=False)
    await env.run([scale.basis(), conv["load"]])

    first = env.produced
    await env.run(["ntt h5", f"store h5 0x{env.allocate(1 << 16):x}", "intt h5"])
    alone = start_gap(env, first, first + 1)

    ksw = env.produced
    await env.submit([case.ksw()])
    await ClockCycles(dut.clk_i, MID_DELAY)
    await scale.submit_command(conv)
    await env.submit(["ntt h5", f"store h5 0x{env.allocate(1 << 16):x}"])
    await scale.submit_store(conv)
    await env.submit([case.store()])
    await env.wait_retired(max_cycles=2_000_000)
    await scale.verify(conv, sequence=[case.ksw(), conv["command"], "ntt h5"])
    await env.check()
    text = case.decrypt("ksw ahead of the modup")
    check_order(env, ksw)
    behind = start_gap(env, ksw + 2, ksw + 3)
    bound = 3 * alone + SLACK
    figures = (f"{cfg.name}: ksw l = {case.level}, c = {case.polys} runs {duration(env, ksw)} cycles; modup "
               f"issued {start_gap(env, ksw, ksw + 1)} cycles after it; ntt h5 ends {behind} cycles after its "
               f"issue (alone {alone}, bound {bound}); {text}")
    env.log.info("%s", figures)
    if behind > bound:
        raise TestFailure(f"ntt h5 behind the ksw and the modup ends {behind} cycles after its issue, above "
                          f"{bound}\n{figures}")


# -----------------------------------------------------------------------------
# A walked ntt behind transforms that a conversion has already dispatched
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_lanes_engine_backlog(dut):
    """An evaluation-domain modup on set 2 whose program starts with one INTT per Q limb and no wait,
    then ntt h5 on set 1 written 200 cycles later.

    The ntt is timed from its issue to the issue of the store of h5, against the bound of
    test_lanes_walked_overlap: alone plus two one-limb transforms plus 64 cycles.
    """
    env = await setup(dut)
    cfg = env.cfg
    k = 1 if cfg.word_bits == 64 else 2
    level = min(cfg.limbs_max - k, (cfg.max_limbs(10) - 1 - k) // 3)
    bits = [40] * level + [60] * k if cfg.word_bits == 64 else 31
    params = rt.ParamSet.random(10, level, k, bits=bits, t=SCALE_T, word_bits=cfg.word_bits, seed=65)
    scale = ScaleRunner(env, params, 2)
    conv = scale.prepare("modup", level, 1, True, handles=(10, 11, 12), base_row=0, directed=False)
    other = env.make_params(10, 1, 0, seed=66)
    line, _, _ = await load_image(env, 5, 1, other, 1, conv["end_row"])
    await env.run([scale.basis(), f"basis 1 tbl=0x{env.put_table(1, other):x}", conv["load"], line])

    first = env.produced
    await env.run(["ntt h5", f"store h5 0x{env.allocate(1 << 16):x}", "intt h5"])
    alone = start_gap(env, first, first + 1)

    first = env.produced
    await scale.submit_command(conv)
    await ClockCycles(dut.clk_i, 200)
    await env.submit(["ntt h5", f"store h5 0x{env.allocate(1 << 16):x}"])
    await scale.submit_store(conv)
    await env.wait_retired(max_cycles=2_000_000)
    await scale.verify(conv, sequence=[conv["command"], "ntt h5"])
    check_order(env, first)
    behind = start_gap(env, first + 1, first + 2)
    bound = 3 * alone + SLACK
    figures = (f"{cfg.name}: modup of {level} Q limbs in the evaluation domain runs {duration(env, first)} cycles; "
               f"ntt h5 written 200 cycles after it ends {behind} cycles after its issue (alone {alone}, bound "
               f"{bound})")
    env.log.info("%s", figures)
    if behind > bound:
        raise TestFailure(f"ntt h5 behind the modup's transforms ends {behind} cycles after its issue, above "
                          f"{bound}\n{figures}")


# -----------------------------------------------------------------------------
# Walked transforms and element-wise work meeting the program on the lanes
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_lanes_walked_meets_program(dut):
    """A coefficient-domain ksw meets a walked ntt of two limbs, a mul and an intt on set 1 and an ntt
    on set 0; an evaluation-domain ksw, whose copies run on the element-wise sequencer, meets a walked
    ntt and add. Results against the model and by decryption."""
    env = await setup(dut, read_latency=200, write_latency=200)
    cfg = env.cfg
    case = Lanes(env, 7, polys=(2,), max_level=2)
    await case.prologue(2, {5: (2, 1), 6: (2, 1)})
    side = case.rows.take(2)
    own = case.rows.take(1)
    x = [[[case.runner.rng.randrange(q) for _ in range(case.params.n)] for q in case.params.q[:1]]]
    await env.run([case.runner.load(9, x, 1, own)])

    ksw = await ksw_then(env, case, ["ntt h5", "ntt h6", f"mul h7 h5 h6 row={side}", "intt h7", "ntt h9",
                                     f"store h7 0x{env.allocate(1 << 16):x}",
                                     f"store h9 0x{env.allocate(1 << 16):x}"])
    texts = [await finish(env, case, "coefficient ksw beside walked transforms")]
    check_order(env, ksw)

    message = case.runner.message()
    case.message = message
    ciphertext = case.runner.encrypt(case.s, message, case.level)
    case.ciphertext = ciphertext
    await env.run([case.runner.load(1, ciphertext, case.level, case.src, eval_domain=True)])
    ksw = await ksw_then(env, case, ["intt h5", "add h6 h6 h6", "intt h9",
                                     f"store h5 0x{env.allocate(1 << 16):x}",
                                     f"store h6 0x{env.allocate(1 << 16):x}"], delay=200)
    line, addr = case.runner.store(2, case.level)
    await env.run([line, "intt h2", f"store h2 0x{env.allocate(1 << 16):x}"])
    check_order(env, ksw)
    output = case.runner.read_back(addr, case.level, True)
    texts.append(case.runner.check_decryption(output, case.target, case.level, message,
                                              case.runner.bound(case.level, case.key),
                                              "evaluation ksw beside walked work"))
    env.log.info("%s", "; ".join(texts))


# -----------------------------------------------------------------------------
# A walked command poisoned by a failed load
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_lanes_poisoned_walked(dut):
    """Behind the ksw: a load of h5 that returns SLVERR, then ntt h5, intt h5 in place, add h7 h7 h5,
    ntt h6 beside them and the stores; then h5 loaded again and transformed."""
    env = await setup(dut, read_latency=200, write_latency=200)
    case = Lanes(env, 4)
    await case.prologue(1, {6: (1, 1), 7: (1, 1)})
    row = case.rows.take(1)
    image = env.allocate(1 << 16)
    env.put_image(image, env.random_image(case.other, 1))
    env.read_error("ct", image + 64, 64)

    lines = [f"load h5 0x{image:x} set=1 level=1 row={row}", "ntt h5", "intt h5", "add h7 h7 h5", "ntt h6",
             f"store h5 0x{env.allocate(1 << 16):x}", f"store h7 0x{env.allocate(1 << 16):x}",
             f"store h6 0x{env.allocate(1 << 16):x}"]
    ksw = await ksw_then(env, case, lines, delay=300)
    text = await finish(env, case, "ksw beside the poisoned walked commands")
    env.clear_errors()
    got = statuses(env, ksw, len(lines) + 2)
    want = ["OK", "MEM_ERROR", "POISONED", "POISONED", "POISONED", "OK", "POISONED", "POISONED", "OK", "OK"]
    if got != want:
        raise TestFailure(f"statuses {got}, expected {want}\n" + env.context(ksw, 0, len(want)))
    check_order(env, ksw)
    good = env.allocate(1 << 16)
    env.put_image(good, env.random_image(case.other, 1))
    await env.run([f"load h5 0x{good:x} set=1 level=1 row={row}", "ntt h5", f"store h5 0x{env.allocate(1 << 16):x}"])
    env.log.info("%s; %s", ", ".join(got), text)


# -----------------------------------------------------------------------------
# HALT and reset while both lane queues hold work
# -----------------------------------------------------------------------------

def busy_lines(env):
    return ["ntt h5", "add h7 h7 h6", "intt h5", "ntt h6", f"store h5 0x{env.allocate(1 << 16):x}",
            f"store h7 0x{env.allocate(1 << 16):x}", f"store h6 0x{env.allocate(1 << 16):x}"]


@cocotb.test(**LONG)
async def test_lanes_halt_both_queues(dut):
    """HALT 300 cycles after walked work of three limbs per handle is written behind the ksw.

    IDLE must come only with nothing outstanding on either port and no context in flight, the
    engine must stay still while halted, and after HALT clears every command must match the model.
    """
    env = await setup(dut, read_latency=200, write_latency=200)
    case = Lanes(env, 9)
    await case.prologue(3, {h: (3, 1) for h in (5, 6, 7)})
    ksw = await ksw_then(env, case, busy_lines(env) + [case.store()])
    await ClockCycles(dut.clk_i, 300)
    await env.write("CTRL", rm.CTRL_ENABLE | rm.CTRL_HALT)
    for _ in range(40_000):
        status = await env.read("STATUS")
        if status & rm.STATUS_IDLE:
            break
        await ClockCycles(dut.clk_i, 8)
    else:
        raise TestFailure("STATUS.IDLE never set after HALT")
    problems = []
    if env.ct.outstanding or env.key.outstanding:
        problems.append(f"IDLE with transfers outstanding (ct {env.ct.outstanding}, key {env.key.outstanding})")
    if (status >> 8) & 0x1F:
        problems.append(f"IDLE with {(status >> 8) & 0x1F} contexts in flight")
    retired = await env.read("RETIRED")
    if retired <= ksw:
        problems.append(f"IDLE with RETIRED {retired}, before the ksw #{ksw}")
    await ClockCycles(dut.clk_i, 300)
    if await env.read("RETIRED") != retired or env.ct.outstanding or env.key.outstanding:
        problems.append("the engine moved while halted and idle")
    if problems:
        raise TestFailure("\n".join(problems))
    await env.write("CTRL", rm.CTRL_ENABLE)
    await env.wait_retired(max_cycles=2_000_000)
    await env.check()
    check_order(env, ksw)
    text = case.decrypt("ksw across a HALT with walked work")
    env.log.info("IDLE after %d of %d commands; %s", retired - ksw, env.produced - ksw, text)


@cocotb.test(**LONG)
async def test_lanes_reset_both_queues(dut):
    """Reset of block and memories 300 cycles after walked work is written behind the ksw, a register
    write in the first cycle after it, then the same commands again against the model."""
    env = await setup(dut, read_latency=200, write_latency=200)
    case = Lanes(env, 9)
    handles = {h: (3, 1) for h in (5, 6, 7)}
    await case.prologue(3, handles)
    await ksw_then(env, case, busy_lines(env) + [case.store()])
    await ClockCycles(dut.clk_i, 300)
    retired = await env.read("RETIRED")
    await first_cycle_write(env, rm.REG["CMD_BASE_LO"], RING_BASE)
    got = await env.read("CMD_BASE_LO")
    if got != RING_BASE:
        raise TestFailure(f"first-cycle write lost: CMD_BASE_LO 0x{got:x}")
    if env.ct.violations or env.key.violations:
        raise TestFailure("\n".join(env.ct.violations + env.key.violations))
    await env.setup_ring(8)
    case.rows = kc.RowPlan(env.cfg, 10, case.scratch + ks.scratch_limbs(case.level, len(case.params.p), 1,
                                                                        case.window) * env.cfg.rows_per_limb(10))
    await case.prologue(3, handles)
    ksw = await ksw_then(env, case, busy_lines(env))
    text = await finish(env, case, "ksw after a reset with walked work")
    check_order(env, ksw)
    env.log.info("reset with %d commands retired; %s", retired, text)


# -----------------------------------------------------------------------------
# A fence behind the ksw and the walked work
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_lanes_fence_behind_both(dut):
    """ksw, walked ntt and add on set 1, fence, then a store and another ntt; the fence issues after
    every earlier command has retired and the commands behind it issue after the fence."""
    env = await setup(dut, read_latency=200, write_latency=200)
    case = Lanes(env, 9)
    await case.prologue(3, {h: (3, 1) for h in (5, 6, 7)})
    lines = ["ntt h5", "add h7 h7 h6", "fence", f"store h5 0x{env.allocate(1 << 16):x}", "intt h5",
             f"store h7 0x{env.allocate(1 << 16):x}"]
    ksw = await ksw_then(env, case, lines, delay=300)
    text = await finish(env, case, "ksw ahead of a fence")
    check_order(env, ksw)
    fence = record_of(env, ksw + 3)
    problems = []
    for seq in range(ksw, ksw + 3):
        if since(fence["start"], record_of(env, seq)["retire"]) < 0:
            problems.append(f"the fence issued at {fence['start']}, before #{seq} retired at "
                            f"{record_of(env, seq)['retire']}")
    for seq in range(ksw + 4, ksw + len(lines) + 2):
        if since(record_of(env, seq)["start"], fence["start"]) < 0:
            problems.append(f"#{seq} issued before the fence")
    if problems:
        raise TestFailure("\n".join(problems))
    env.log.info("fence issued %d cycles after the ksw retired; %s",
                 since(fence["start"], record_of(env, ksw)["retire"]), text)


# -----------------------------------------------------------------------------
# True dependences on the ksw
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_lanes_true_dependence(dut):
    """Behind the ksw: a store of its destination, ntt of the destination in place, add of it into a new
    handle, ntt of its source in place, and the stores; results against the model and decryption."""
    env = await setup(dut, read_latency=200, write_latency=200)
    case = Lanes(env, 4 + 1, polys=(2,), max_level=2)
    await case.prologue(1, {5: (1, 1)})
    extra = case.rows.take(2 * case.level)
    store = case.store()
    lines = [store, "ntt h2", f"add h9 h2 h2 row={extra}", "ntt h1", "ntt h5",
             f"store h2 0x{env.allocate(1 << 16):x}", f"store h9 0x{env.allocate(1 << 16):x}",
             f"store h1 0x{env.allocate(1 << 16):x}", f"store h5 0x{env.allocate(1 << 16):x}"]
    ksw = await ksw_then(env, case, lines, delay=100)
    await env.wait_retired(max_cycles=2_000_000)
    await env.check()
    check_order(env, ksw)
    text = case.decrypt("ksw read back before its destination is transformed")
    env.log.info("%s; %s", ", ".join(statuses(env, ksw, len(lines) + 1)), text)


# -----------------------------------------------------------------------------
# Many walked commands beside a long program
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_lanes_both_queues_full(dut):
    """A ksw at l = 2, c = 1 with as many walked lane micro-operations queued beside it as the rows
    allow: pairs of ntt and an intt that passes it, on handles of three polynomials.

    The rows left beside the ksw bound the walked micro-operations in flight; the log gives their
    count against the walked queue of 2^ceil(log2(3 x primes per set)) entries.
    """
    env = await setup(dut, read_latency=200, write_latency=200)
    cfg = env.cfg
    case = Lanes(env, 11, polys=(1,), max_level=2)
    room = cfg.max_limbs(10) - case.rows.next // cfg.rows_per_limb(10)
    level = max(1, min(cfg.limbs_max, room // 6))
    count = max(1, min(room // (3 * level), 8))
    handles = {20 + i: (level, 3) for i in range(count)}
    await case.prologue(level, handles)
    lines = []
    for handle in handles:
        lines += [f"ntt h{handle}", f"intt h{handle}"]
    for handle in handles:
        lines += [f"ntt h{handle}", f"store h{handle} 0x{env.allocate(1 << 20):x}"]
    queue = 1 << (3 * cfg.limbs_max - 1).bit_length()
    ksw = await ksw_then(env, case, lines, delay=300)
    text = await finish(env, case, "ksw beside a full walked queue")
    check_order(env, ksw)
    env.log.info("%s: %d walked lane micro-operations written at once (walked queue %d); %s", cfg.name,
                 2 * count * 3 * level, queue, text)


# -----------------------------------------------------------------------------
# Completion events and order across the two queues
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_lanes_order_and_events(dut):
    """Dependent walked commands behind the ksw (ntt, mul of the results, intt, in-place sub), an
    INVALID one among them, a load and stores; every record in ring order with its model status."""
    env = await setup(dut, read_latency=200, write_latency=200)
    case = Lanes(env, 8)
    await case.prologue(2, {5: (2, 1), 6: (2, 1)})
    prod = case.rows.take(2)
    image = env.allocate(1 << 16)
    env.put_image(image, env.random_image(case.other, 1))
    lines = ["ntt h5", "ntt h6", f"mul h7 h5 h6 row={prod}", "add h8 h5 h1", "intt h7", "sub h5 h5 h6",
             f"load h8 0x{image:x} set=1 level=1 row={case.rows.take(1)}", "intt h6",
             f"store h7 0x{env.allocate(1 << 16):x}", f"store h5 0x{env.allocate(1 << 16):x}",
             f"store h8 0x{env.allocate(1 << 16):x}", f"store h6 0x{env.allocate(1 << 16):x}"]
    ksw = await ksw_then(env, case, lines, delay=300)
    text = await finish(env, case, "ksw with dependent walked commands")
    check_order(env, ksw)
    got = statuses(env, ksw, len(lines) + 2)
    if got[4] != "INVALID":
        raise TestFailure(f"add of two sets retired {got[4]}: {got}")
    env.log.info("%s; %s", ", ".join(got), text)


# -----------------------------------------------------------------------------
# Two walked commands on one handle
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_lanes_same_handle_walked(dut):
    """Behind the ksw on h5 of three limbs: ntt, an in-place intt that passes it, ntt again, an
    in-place add and mac with h6, intt and the store."""
    env = await setup(dut, read_latency=200, write_latency=200)
    case = Lanes(env, 6)
    await case.prologue(3, {5: (3, 1), 6: (3, 1)}, eval_handles=(6,))
    lines = ["ntt h5", "intt h5", "ntt h5", "add h5 h5 h6", "mac h5 h6 h6", "intt h5",
             f"store h5 0x{env.allocate(1 << 16):x}"]
    ksw = await ksw_then(env, case, lines, delay=300)
    text = await finish(env, case, "ksw beside walked commands on one handle")
    check_order(env, ksw)
    env.log.info("%s; %s", ", ".join(statuses(env, ksw, len(lines) + 2)), text)


# -----------------------------------------------------------------------------
# Walked transforms over rows that a program transform writes
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_lanes_behind_program_rows(dut):
    """ntt h5 of three limbs issued before the ksw with an in-place intt of h5 behind it; an ntt created
    over the ksw's scratch rows; then an evaluation-domain modup on set 2, whose program ends with
    NTTs into h11, followed by an in-place intt of h11 and an ntt created over the modup's scratch."""
    env = await setup(dut, read_latency=200, write_latency=200)
    cfg = env.cfg
    case = Lanes(env, 4, polys=(2,), max_level=2)
    await case.prologue(3, {5: (3, 1)})
    first = env.produced
    await env.submit(["ntt h5", case.ksw()])
    await ClockCycles(dut.clk_i, 200)
    await env.submit(["intt h5", f"ntt h20 h5 row={case.scratch}", f"store h5 0x{env.allocate(1 << 16):x}",
                      f"store h20 0x{env.allocate(1 << 16):x}"])
    text = await finish(env, case, "ksw between an ntt and the intt that passes it")
    check_order(env, first)

    scale = ScaleRunner(env, scale_params(env, 10, seed=64), 2)
    level = len(scale.params.q)
    conv = scale.prepare("modup", level, 1, True, handles=(10, 11, 12), base_row=case.scratch, directed=False)
    await env.run([scale.basis(), conv["load"]])
    scratch_row = int(conv["command"].split("@")[1].split()[0])
    first = env.produced
    await scale.submit_command(conv)
    await env.submit(["intt h11", f"store h11 0x{env.allocate(1 << 16):x}", "ntt h11",
                      f"ntt h21 h5 row={scratch_row}", f"store h21 0x{env.allocate(1 << 16):x}"])
    await env.wait_retired(max_cycles=2_000_000)
    await env.check()
    check_order(env, first)
    env.log.info("%s; %s; %s", text, cfg.name, ", ".join(statuses(env, first, 6)))
