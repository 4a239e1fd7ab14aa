# =============================================================================
# test_ksw.py : key switching at the top level
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import rp_auto_model as ra
import rp_ksw
import rp_ksw_cases as kc
import rp_model as rm
import rp_tables as rt
from rp_env import RING_BASE, Env, TestFailure
from rp_scale import ScaleRunner, patch_status
from test_auto import KEY_BASE as AUTO_KEY_BASE
from test_auto import SHAPES, AutoCase, put_key
from test_auto import footprint as auto_footprint
from test_scale import scale_params
from test_top import LONG, Rows, basis, first_cycle_write, load_image, store_line

HUGE = dict(timeout_time=5000, timeout_unit="ms")


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

class KswEnv(Env):
    """The top-level environment with the model's ksw turned on."""

    timing = True

    def __init__(self, dut, seed=1):
        super().__init__(dut, seed)
        self.model.keyswitch_built = True

    def patch(self, seq, status):
        patch_status(self, seq, status)

    async def read64_at(self, offset):
        low = await self.read(offset)
        high = await self.read(offset + 4)
        return low | (high << 32)

    async def wait_key_beats(self, beats, max_cycles=50_000):
        """Wait until the key port has carried the given read beats; fail after max_cycles."""
        start = self.key.cycle
        while self.key.read_beats < beats:
            if self.key.cycle - start >= max_cycles:
                raise kc.CaseFailure(f"key port carried {self.key.read_beats} read beats after {max_cycles} "
                                     f"cycles, waiting for {beats}")
            await ClockCycles(self.dut.clk_i, 8)

    async def wait_stream_end(self, quiet, max_cycles=200_000):
        """Wait until no stream read is in flight and no read beat has come for quiet cycles."""
        start = self.key.cycle
        last_beats, last_change = self.key.read_beats, self.key.cycle
        while True:
            if self.key.read_beats != last_beats or any(request[1] == 0 for request in self.key.reads):
                last_beats, last_change = self.key.read_beats, self.key.cycle
            elif self.key.cycle - last_change >= quiet:
                return
            if self.key.cycle - start >= max_cycles:
                raise kc.CaseFailure(f"the key stream still ran after {max_cycles} cycles")
            await ClockCycles(self.dut.clk_i, 1)

    async def wait_stream_read(self, max_cycles=50_000):
        """Wait until a read of the streamed key half is outstanding on key; fail after max_cycles."""
        start = self.key.cycle
        while not any(request[1] == 0 for request in self.key.reads):
            if self.key.cycle - start >= max_cycles:
                raise kc.CaseFailure(f"no read of the key stream outstanding after {max_cycles} cycles")
            await ClockCycles(self.dut.clk_i, 1)


async def setup(dut, seed=1, **memory):
    env = KswEnv(dut, seed)
    await env.start()
    for port in (env.ct, env.key):
        for key, value in memory.items():
            setattr(port, key, value)
    await env.setup_ring(8)
    return env


async def run(dut, case, *args, **memory):
    env = await setup(dut, **memory)
    text = await case(env, *args)
    env.log.info("%s", text)


# -----------------------------------------------------------------------------
# Against the model, and decrypted in the toy RLWE
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_ksw_c1_coef(dut):
    await run(dut, kc.case_switch, 1, False)


@cocotb.test(**LONG)
async def test_ksw_c2_coef(dut):
    await run(dut, kc.case_switch, 2, False)


@cocotb.test(**LONG)
async def test_ksw_c3_coef(dut):
    await run(dut, kc.case_switch, 3, False)


@cocotb.test(**LONG)
async def test_ksw_c1_eval(dut):
    await run(dut, kc.case_switch, 1, True)


@cocotb.test(**LONG)
async def test_ksw_c2_eval(dut):
    await run(dut, kc.case_switch, 2, True)


@cocotb.test(**LONG)
async def test_ksw_c3_eval(dut):
    await run(dut, kc.case_switch, 3, True)


@cocotb.test(**LONG)
async def test_ksw_unaligned_pointers(dut):
    await run(dut, kc.case_switch, 2, True, 1, True)


@cocotb.test(**LONG)
async def test_ksw_relinearization(dut):
    await run(dut, kc.case_relinearization)


@cocotb.test(**LONG)
async def test_ksw_two_secrets(dut):
    await run(dut, kc.case_two_secrets)


# -----------------------------------------------------------------------------
# Levels, digits, groups and windows
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_ksw_every_level_dnum1(dut):
    await run(dut, kc.case_every_level, 1)


@cocotb.test(**LONG)
async def test_ksw_every_level_dnum_l(dut):
    await run(dut, kc.case_every_level, 3)


@cocotb.test(**LONG)
async def test_ksw_every_level_dnum2(dut):
    await run(dut, kc.case_every_level, 2)


@cocotb.test(**LONG)
async def test_ksw_window_1(dut):
    await run(dut, kc.case_small_window, 1)


@cocotb.test(**LONG)
async def test_ksw_window_2(dut):
    await run(dut, kc.case_small_window, 2)


@cocotb.test(**LONG)
async def test_ksw_partial_groups(dut):
    await run(dut, kc.case_partial_groups)


@cocotb.test(**LONG)
async def test_ksw_checks(dut):
    await run(dut, kc.case_checks)


# -----------------------------------------------------------------------------
# Ordering, overlap and errors
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_ksw_scratch_sharing(dut):
    await run(dut, kc.case_scratch_sharing)


@cocotb.test(**LONG)
async def test_ksw_key_error(dut):
    await run(dut, kc.case_key_error, read_latency=40)


@cocotb.test(**LONG)
async def test_ksw_ecc_error(dut):
    await run(dut, kc.case_ecc_error)


@cocotb.test(**LONG)
async def test_ksw_ecc_error_after_stream(dut):
    await run(dut, lambda env: kc.case_ecc_error(env, after_stream=True))


# -----------------------------------------------------------------------------
# Reset in the middle of a key switch
# -----------------------------------------------------------------------------

async def wait_counter(env, name, max_cycles=50_000):
    """Poll a 64-bit performance counter until it moves; fail after max_cycles."""
    start = env.key.cycle
    while await env.read64(name) == 0:
        if env.key.cycle - start >= max_cycles:
            raise TestFailure(f"{name} still 0 after {max_cycles} cycles")
    return env.key.cycle - start


@cocotb.test(**LONG)
async def test_ksw_reset_mid_switch(dut):
    """Reset while the key stream and the key generator both run, a register write in the first
    cycle after reset, then the same ksw again to completion against the model and by decryption."""
    env = await setup(dut, read_latency=60)
    cfg = env.cfg
    level, key_level, dnum, group, window = kc.layout_shape(cfg)
    params = kc.toy_params(cfg, 10, key_level, seed=12)
    runner = kc.KswRunner(env, params, seed=12)
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, dnum)
    src, dst, scratch, _ = kc.plan(cfg, 10, level, len(params.p), 2, group, window)
    message = runner.message()
    ciphertext = runner.encrypt(s, message, level)
    await env.run([runner.basis(), runner.load(1, ciphertext, level, src)])

    await env.write("PERF_CTRL", 1)
    beats = env.key.read_beats
    seq = env.produced
    await env.submit([runner.ksw(2, 1, key, group, window, dst, 3, scratch)])
    await env.wait_key_beats(beats + 4)
    await wait_counter(env, "PERF_PRNG_BUSY")
    stream_beats = key.sizes()["stream"] // 64
    streamed = env.key.read_beats - beats
    if kc.record_of(env, seq) is not None or streamed >= stream_beats:
        raise TestFailure(f"the ksw left its key window before the reset: {streamed} of {stream_beats} "
                          f"stream beats read")
    env.log.info("reset after %d of %d beats of the streamed half", streamed, stream_beats)

    await first_cycle_write(env, rm.REG["CMD_BASE_LO"], RING_BASE)
    got = await env.read("CMD_BASE_LO")
    if got != RING_BASE:
        raise TestFailure(f"first-cycle write lost: CMD_BASE_LO 0x{got:x}")
    if env.ct.violations or env.key.violations:
        raise TestFailure("\n".join(env.ct.violations + env.key.violations))
    await env.setup_ring(8)
    store, addr = runner.store(2, level)
    await env.run([runner.basis(), runner.load(1, ciphertext, level, src),
                   runner.ksw(2, 1, key, group, window, dst, 3, scratch), store])
    env.log.info("%s", runner.check_decryption(runner.read_back(addr, level, False), target, level, message,
                                               runner.bound(level, key), "ksw after a reset mid-switch"))


# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_ksw_timed(dut):
    """Layout builds: N = 2^10, l = 3, dnum 3, g = 1, w = 1, 200 cycles of latency (a figure, no target)."""
    await run(dut, kc.case_timed, 10, 3, None, 3, 1, 1, read_latency=200, write_latency=200)


@cocotb.test(**HUGE)
async def test_ksw_target_w24(dut):
    """Full builds: N = 2^12, 6 Q and 2 P primes, dnum 3, g = 3, the whole key in the window.

    The target of 19,968 cycles applies to the W64 full build; W32 full reports its figure.
    """
    env = await setup(dut, read_latency=200, write_latency=200)
    target = kc.TARGET_CYCLES if env.cfg_sel == 0 else None
    env.log.info("%s", await kc.case_timed(env, 12, 6, 2, 3, 3, 24, target=target))


@cocotb.test(**HUGE)
async def test_ksw_target_w9(dut):
    """The same shape with w = 9, reported beside the target run."""
    await run(dut, kc.case_timed, 12, 6, 2, 3, 3, 9, read_latency=200, write_latency=200)


@cocotb.test(**HUGE)
async def test_ksw_n14(dut):
    """Full builds: N = 2^14 with g = 1 (R2), 6 Q and 2 P primes, dnum 3, w = 2."""
    await run(dut, kc.case_timed, 14, 6, 2, 3, 1, 2)


# -----------------------------------------------------------------------------
# A command on another set behind ksw, auto and modup
# -----------------------------------------------------------------------------

START_LIMIT = 64


def first_read(port, since, addr):
    """Cycle of the first read burst at addr on a port from cycle since on, or None."""
    for cycle, _, at, _ in port.ar_log:
        if cycle >= since and at == addr:
            return cycle
    return None


async def first_lane_uops(env, positions, found):
    """Port cycle at which the lanes first take a micro-operation of each command in positions.

    Positions count the commands that issue after the monitor starts, which issue in ring order.
    A command's micro-operations carry the context it issued into, in the top field of their
    header, and the context stays its own until every one of them has completed.
    """
    cmd = env.dut.u_top.u_cmd
    width = len(cmd.lane_uop_o)
    ctx_width = len(cmd.issue_ctx)
    issued = 0
    owner = {}
    while len(found) < len(positions):
        await RisingEdge(env.dut.clk_i)
        if int(cmd.issue.value):
            owner[int(cmd.issue_ctx.value)] = issued
            issued += 1
        for valid, ready, uop in ((cmd.lane_uop_valid_o, cmd.lane_uop_ready_i, cmd.lane_uop_o),
                                  (cmd.walk_uop_valid_o, cmd.walk_uop_ready_i, cmd.walk_uop_o)):
            if int(valid.value) and int(ready.value):
                position = owner.get(uop.value.to_unsigned() >> (width - ctx_width))
                if position in positions and position not in found:
                    found[position] = env.ct.cycle


class BehindCase:
    """A command A on set 0 followed by a load, an ntt and an add on set 1 (N = 2^10, level 1).

    A runs twice, once followed by the load and the ntt, which use different units, and once by
    the add. The start gap is start(B) - start(A) of the completion records, as in
    test_sets_64_cycles. B's own start is the first read of the load on ct, or the first
    micro-operation of the ntt or add taken by the lanes, counted from A's first read on key. An
    ntt or an add shares the lanes with A, so it may instead meet retire(B) - retire(A) - d(B) <= 64,
    with d(B) its start-to-retire time alone.
    """

    def __init__(self, env, rows, a_line, a_first_addr, a_store):
        self.env = env
        self.a_line = a_line
        self.a_first_addr = a_first_addr
        self.a_store = a_store
        self.params = env.make_params(10, 1, 0, seed=21)
        self.rows = rows
        self.figures = []
        self.problems = []

    async def prepare(self):
        env = self.env
        lines = [await basis(env, 1, self.params)]
        for handle in (5, 6, 7):
            line, _, _ = await load_image(env, handle, 1, self.params, 1, self.rows.take(1, 10))
            lines.append(line)
        self.load_row = self.rows.take(1, 10)
        if self.rows.next > env.cfg.rows:
            raise TestFailure(f"the case needs {self.rows.next} rows, {env.cfg.name} has {env.cfg.rows}")
        await env.run(lines, max_cycles=2_000_000)

    async def timed(self, lines, lane_positions=()):
        env = self.env
        first = env.produced
        since = env.ct.cycle
        found = {}
        positions = list(lane_positions)
        monitor = cocotb.start_soon(first_lane_uops(env, positions, found)) if positions else None
        await env.run(lines, max_cycles=2_000_000)
        if monitor is not None and len(found) < len(positions):
            monitor.cancel()
        records = [record_of_seq(env, first + k) for k in range(len(lines))]
        if any(record is None or record["status"] != rm.OK for record in records):
            raise TestFailure(f"records {records}\n{env.context(first)}")
        lane = [found.get(position) for position in positions]
        return records, since, lane

    async def load_line(self):
        load, _, addr = await load_image(self.env, 8, 1, self.params, 1, self.load_row)
        return load, addr

    async def alone(self, lines):
        (record, *_), _, _ = await self.timed(lines)
        return record["retire"] - record["start"]

    def judge(self, kind, a, b, duration, a_read, b_first):
        start_gap = b["start"] - a["start"]
        slack = b["retire"] - a["retire"] - duration
        text = (f"{kind}: start(B) - start(A) = {start_gap}, retire(B) - retire(A) - d(B) = {slack} "
                f"(d(B) = {duration})")
        if start_gap > START_LIMIT:
            self.problems.append(f"{kind}: start gap {start_gap} > {START_LIMIT}")
        if a_read is None or b_first is None:
            self.problems.append(f"{kind}: first read of A at {a_read}, first work of B at {b_first}")
        else:
            unit_gap = b_first - a_read
            text += f", B on its unit {unit_gap} cycles after A's first read"
            if kind == "load" and unit_gap > START_LIMIT:
                self.problems.append(f"load: first read on ct {unit_gap} cycles after A's first read on key")
            if kind != "load" and unit_gap > START_LIMIT and slack > START_LIMIT:
                self.problems.append(f"{kind}: on the lanes {unit_gap} cycles after A's first read and "
                                     f"retire(B) - retire(A) - d(B) = {slack}, both above {START_LIMIT}")
        self.env.log.info("%s", text)
        self.figures.append(text)

    async def run(self):
        env = self.env
        if env.ct.cycle != env.key.cycle:
            raise TestFailure(f"port cycle counts differ: ct {env.ct.cycle}, key {env.key.cycle}")
        load_alone, _ = await self.load_line()
        d_load = await self.alone([load_alone])
        d_ntt = await self.alone(["ntt h5"])
        await self.alone(["intt h5"])
        d_add = await self.alone(["add h7 h7 h6"])

        # load and ntt behind A
        load, image = await self.load_line()
        (a, b_load, b_ntt), since, (ntt_lane,) = await self.timed([self.a_line, load, "ntt h5"], (2,))
        a_read = first_read(env.key, since, self.a_first_addr)
        self.judge("load", a, b_load, d_load, a_read, first_read(env.ct, since, image))
        self.judge("ntt", a, b_ntt, d_ntt, a_read, ntt_lane)
        await env.run([store_line(env, 8), store_line(env, 5), store_line(env, self.a_store)],
                      max_cycles=2_000_000)

        # add behind A
        (a, b_add), since, (add_lane,) = await self.timed([self.a_line, "add h7 h7 h6"], (1,))
        a_read = first_read(env.key, since, self.a_first_addr)
        self.judge("add", a, b_add, d_add, a_read, add_lane)
        await env.run([store_line(env, 7), store_line(env, self.a_store)], max_cycles=2_000_000)
        if self.problems:
            raise TestFailure("\n".join(self.problems + self.figures))


def record_of_seq(env, seq):
    return next((r for r in env.captured if r.get("seq") == seq), None)


async def sets_setup(dut):
    env = await setup(dut, read_latency=200, write_latency=200)
    env.key_next = AUTO_KEY_BASE
    return env


@cocotb.test(**LONG)
async def test_sets_behind_ksw(dut):
    env = await sets_setup(dut)
    cfg = env.cfg
    params = kc.toy_params(cfg, 10, 3, seed=12)
    runner = kc.KswRunner(env, params, seed=12)
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    level, k = 2, len(params.p)
    rows = Rows(cfg)
    src, dst = rows.take(2 * level, 10), rows.take(2 * level, 10)
    scratch = rows.take(rp_ksw.scratch_limbs(level, k, 1, 1), 10)
    await env.run([runner.basis(), runner.load(1, runner.encrypt(s, runner.message(), level), level, src)])
    case = BehindCase(env, rows, runner.ksw(2, 1, key, 1, 1, dst, 3, scratch), key.record_addr, 2)
    await case.prepare()
    await case.run()


@cocotb.test(**LONG)
async def test_sets_behind_auto(dut):
    env = await sets_setup(dut)
    cfg = env.cfg
    rows = Rows(cfg)
    auto = AutoCase(env, 0, 10, SHAPES[-1])
    await env.run(await auto.prepare(rows), max_cycles=2_000_000)
    source = ra.substitute_signed(auto.secret, 5)
    key_addr, _ = put_key(env, auto.params, source, auto.secret, auto.dnum)
    case = BehindCase(env, rows, auto.line(3, 5, key_addr=key_addr), key_addr, 3)
    await case.prepare()
    await case.run()


@cocotb.test(**LONG)
async def test_sets_behind_modup(dut):
    env = await sets_setup(dut)
    cfg = env.cfg
    params = scale_params(env, 10, seed=22)
    runner = ScaleRunner(env, params, 0)
    rows = Rows(cfg)
    line, _, _ = await load_image(env, 1, 0, params, 2, rows.take(2, 10))
    out = rows.take(2 + len(params.p), 10)
    conv, _ = runner.conversion_table(2)
    await env.run([runner.basis(), line])
    case = BehindCase(env, rows, f"modup h4 h1 row={out} tbl=0x{conv:x}", conv, 4)
    await case.prepare()
    await case.run()


# -----------------------------------------------------------------------------
# Commands on another set that arrive while a key switch emits its program
# -----------------------------------------------------------------------------

MID_DELAY = 1_000
OTHER_LIMBS = 4     # h5, h6, h7 and the load into h8, one limb at N = 2^10 each


class CmdEvents:
    """Cycles at which rp_cmd takes, issues, pushes and hands over the micro-operations of each command.

    Commands are counted from base, the commands already retired. The decoder takes and the
    scoreboard issues in ring order, and the events of a context belong to the command that issued
    into it last, because a context is its command's own until every micro-operation has completed.
    """

    def __init__(self, env, base):
        self.env = env
        self.base = base
        self.cycle = 0
        self.take = []
        self.issue = []
        self.first_push = {}
        self.last_push = {}
        self.first_unit = {}
        self.last_unit = {}
        self.first_lanes = {}
        self.last_lanes = {}
        self.retire = []
        self.freed = {}
        self.owner = {}
        self.task = cocotb.start_soon(self._watch())

    def _note(self, first, last, ctx):
        seq = self.owner.get(ctx)
        if seq is not None:
            first.setdefault(seq, self.cycle)
            last[seq] = self.cycle

    async def _watch(self):
        cmd = self.env.dut.u_top.u_cmd
        lanes = self.env.dut.u_top.u_lane_ctrl
        lane_w = len(cmd.lane_uop_o)
        ct_w = len(cmd.ct_uop_o)
        ctx_w = len(cmd.issue_ctx)
        while True:
            await RisingEdge(self.env.dut.clk_i)
            self.cycle += 1
            if int(cmd.desc_valid.value) and int(cmd.desc_ready.value):
                self.take.append(self.cycle)
            if int(cmd.issue.value):
                self.owner[int(cmd.issue_ctx.value)] = self.base + len(self.issue)
                self.issue.append(self.cycle)
            if int(cmd.emit.value):
                self._note(self.first_push, self.last_push, int(cmd.emit_ctx.value))
            if int(cmd.row_fire.value):
                self._note(self.first_push, self.last_push, int(cmd.row_ctx.value))
            if int(cmd.lane_fire.value):
                self._note(self.first_push, self.last_push, int(cmd.lane_ctx.value))
            if int(cmd.lane_uop_valid_o.value) and int(cmd.lane_uop_ready_i.value):
                self._note(self.first_unit, self.last_unit, cmd.lane_uop_o.value.to_unsigned() >> (lane_w - ctx_w))
            if int(cmd.walk_uop_valid_o.value) and int(cmd.walk_uop_ready_i.value):
                self._note(self.first_unit, self.last_unit, cmd.walk_uop_o.value.to_unsigned() >> (lane_w - ctx_w))
            # dispatch from the lane controller to the transform engine or the element-wise sequencer
            for valid, ready, uop in ((lanes.ntt_uop_valid_o, lanes.ntt_uop_ready_i, lanes.ntt_uop_o),
                                      (lanes.ew_uop_valid_o, lanes.ew_uop_ready_i, lanes.ew_uop_o)):
                if int(valid.value) and int(ready.value):
                    self._note(self.first_lanes, self.last_lanes, uop.value.to_unsigned() >> (lane_w - ctx_w))
            if int(cmd.free.value):
                seq = self.owner.get(int(cmd.free_ctx.value))
                if seq is not None:
                    self.freed.setdefault(seq, self.cycle)
            # RETIRED counts every command retired since reset, in ring order
            for _ in range(len(self.retire) + self.base, int(cmd.retired.value)):
                self.retire.append(self.cycle)
            if int(cmd.ct_uop_valid_o.value) and int(cmd.ct_uop_ready_i.value):
                self._note(self.first_unit, self.last_unit, cmd.ct_uop_o.value.to_unsigned() >> (ct_w - ctx_w))

    def issued(self, seq):
        index = seq - self.base
        return self.issue[index] if index < len(self.issue) else None

    def taken(self, seq):
        index = seq - self.base
        return self.take[index] if index < len(self.take) else None

    def retired(self, seq):
        """Cycle at which RETIRED first counted a command."""
        index = seq - self.base
        return self.retire[index] if index < len(self.retire) else None

    def stop(self):
        self.task.cancel()


def mid_ksw_shape(cfg):
    """Most Q primes, then polynomials, of a ksw at N = 2^10 (dnum = l, g = w = 1) that fit beside the other set.

    The program then has more micro-operations than the queues hold, so its emission lasts beyond
    MID_DELAY.
    """
    k = 1 if cfg.word_bits == 64 else 2
    room = cfg.max_limbs(10) - OTHER_LIMBS
    for level in range(cfg.limbs_max - k, 0, -1):
        for polys in (2, 1):
            if (polys + 2) * level + rp_ksw.scratch_limbs(level, k, 1, 1) <= room:
                return level, polys
    raise TestFailure(f"no ksw fits in {cfg.name} beside the other set")


def mid_auto_shape(cfg):
    """Most Q primes, then polynomials, of an auto at N = 2^10 (one P prime, g = w = 1) beside the other set."""
    room = cfg.max_limbs(10) - OTHER_LIMBS
    for level in range(cfg.limbs_max - 1, 0, -1):
        for polys in (2, 1):
            if auto_footprint(level, 1, polys, 1, 1) <= room:
                return level, 1, polys, 1, 1
    raise TestFailure(f"no auto fits in {cfg.name} beside the other set")


class MidProgramCase:
    """A ksw or auto A, then a load, an ntt and an add on set 1, written MID_DELAY cycles after A issued.

    For each command B the wait is the time from the decoder taking it to its issue. B fails if it
    waits more than START_LIMIT cycles, or if its first micro-operation is pushed after the last one
    of A, which is the end of A's program, or, for the ntt and the add, if it reaches the lanes after
    the last lane micro-operation of A. A program that ended before B was written is reported,
    because B could not wait for it. The cycles from issue to the lanes and the end and retirement
    of each command against A's are reported.
    """

    def __init__(self, env, rows):
        self.env = env
        self.behind = BehindCase(env, rows, None, None, None)
        self.problems = []
        self.figures = []

    async def prepare(self):
        await self.behind.prepare()

    async def run(self, a_line, what):
        env = self.env
        load, _ = await self.behind.load_line()
        events = CmdEvents(env, env.produced)
        a_seq = env.produced
        await env.submit([a_line])
        waited = 0
        while events.issued(a_seq) is None:
            await RisingEdge(env.dut.clk_i)
            waited += 1
            if waited > 100_000:
                events.stop()
                raise TestFailure(f"{what} did not issue within 100,000 cycles\n{env.context(a_seq)}")
        await ClockCycles(env.dut.clk_i, MID_DELAY)
        written = events.cycle
        b_seq = env.produced
        lines = [load, "ntt h5", "add h7 h7 h6"]
        await env.submit(lines)
        await env.wait_retired(max_cycles=2_000_000)
        await ClockCycles(env.dut.clk_i, 4)
        events.stop()
        await env.check()

        a_end = events.last_push.get(a_seq)
        a_lanes = events.last_unit.get(a_seq)
        a_dispatch = events.last_lanes.get(a_seq)
        a_issue = events.issued(a_seq)
        a_free, a_retire = events.freed.get(a_seq), events.retired(a_seq)
        head = (f"{what} on {env.cfg.name}: issued at {a_issue}, B written at {written}, last micro-operation "
                f"of {what} pushed at {a_end}, taken from its queue at {a_lanes} and dispatched on the lanes at "
                f"{a_dispatch}, finished at {a_free} and retired at {a_retire}")
        env.log.info("%s", head)
        self.figures.append(head)
        if a_end is None:
            self.problems.append(f"{what}: no micro-operation seen")
            return
        # Where no shape that fits gives a program longer than the queues hold, B
        # arrives after its end and cannot wait for it, which is reported.
        overlapped = a_end > written
        if not overlapped:
            note = f"{what}: its program ended at {a_end}, before B was written at {written}"
            env.log.warning("%s", note)
            self.figures.append(note)
        for offset, kind in enumerate(("load", "ntt", "add")):
            seq = b_seq + offset
            taken, issued = events.taken(seq), events.issued(seq)
            pushed, unit = events.first_push.get(seq), events.first_unit.get(seq)
            if None in (taken, issued, pushed, unit):
                self.problems.append(f"{kind}: taken {taken}, issued {issued}, pushed {pushed}, on its unit {unit}")
                continue
            wait = issued - taken
            text = (f"{kind} behind {what}: issued {wait} cycles after the decoder took it, first micro-operation "
                    f"pushed {pushed - issued} and on its unit {unit - issued} cycles after its issue")
            if overlapped:
                text += f", {a_end - pushed} cycles before the last push of {what}"
            lanes = events.first_lanes.get(seq)
            freed, retired = events.freed.get(seq), events.retired(seq)
            if kind != "load":
                if lanes is None:
                    self.problems.append(f"{kind}: never dispatched on the lanes")
                else:
                    text += f"; on the lanes {lanes - issued} cycles after its issue"
                    # lane work of another set must overlap the key switch's, not queue behind it
                    if overlapped and a_dispatch is not None and lanes > a_dispatch:
                        self.problems.append(f"{kind}: reached the lanes at {lanes}, after the last lane "
                                             f"micro-operation of {what} at {a_dispatch}")
            if None not in (freed, retired, a_free, a_retire):
                text += (f"; finished {freed - a_free:+d} and retired {retired - a_retire:+d} cycles against "
                         f"{what}")
            else:
                self.problems.append(f"{kind}: finished {freed}, retired {retired}; {what} finished {a_free}, "
                                     f"retired {a_retire}")
            env.log.info("%s", text)
            self.figures.append(text)
            if wait > START_LIMIT:
                self.problems.append(f"{kind}: waited {wait} cycles from the decoder to its issue")
            if overlapped and pushed > a_end:
                self.problems.append(f"{kind}: first micro-operation pushed at {pushed}, after the end of the "
                                     f"{what} program at {a_end}")

    def finish(self):
        if self.problems:
            raise TestFailure("\n".join(self.problems + self.figures))


@cocotb.test(**LONG)
async def test_sets_mid_ksw(dut):
    env = await sets_setup(dut)
    cfg = env.cfg
    level, polys = mid_ksw_shape(cfg)
    params = kc.toy_params(cfg, 10, level, seed=13)
    k = len(params.p)
    runner = kc.KswRunner(env, params, seed=13)
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, level)
    rows = Rows(cfg)
    src, dst = rows.take(polys * level, 10), rows.take(2 * level, 10)
    scratch = rows.take(rp_ksw.scratch_limbs(level, k, 1, 1), 10)
    message = runner.message()
    if polys == 1:
        ciphertext = [[[runner.rng.randrange(q) for _ in range(params.n)] for q in params.q[:level]]]
    else:
        ciphertext = runner.encrypt(s, message, level)
    await env.run([runner.basis(), runner.load(1, ciphertext, level, src)], max_cycles=2_000_000)
    case = MidProgramCase(env, rows)
    await case.prepare()
    await case.run(runner.ksw(2, 1, key, 1, 1, dst, 3, scratch), f"ksw l = {level}, c = {polys}, dnum {level}")
    store, addr = runner.store(2, level)
    await env.run([store, store_line(env, 8), store_line(env, 5), store_line(env, 7)], max_cycles=2_000_000)
    output = runner.read_back(addr, level, False)
    bound = runner.bound(level, key)
    if polys == 1:
        x = ciphertext[0]
        modulus = rt.product(params.q[:level])
        got = rp_ksw.decrypt(params, output, [target], level)
        want = rp_ksw.decrypt(params, [[[0] * params.n for _ in x], x], [s], level)
        noise = max(abs(rm.centered(a - b, modulus)) for a, b in zip(got, want))
        if noise > bound:
            case.problems.append(f"c = 1: o_0 + o_1 s' - x s reaches {noise}, bound {bound}")
        env.log.info("c = 1: |o_0 + o_1 s' - x s| at most %d against the bound %d", noise, bound)
    else:
        env.log.info("%s", runner.check_decryption(output, target, level, message, bound, "ksw beside the other set"))
    case.finish()


@cocotb.test(**LONG)
async def test_sets_mid_auto(dut):
    env = await sets_setup(dut)
    cfg = env.cfg
    shape = mid_auto_shape(cfg)
    rows = Rows(cfg)
    auto = AutoCase(env, 0, 10, shape)
    await env.run(await auto.prepare(rows), max_cycles=2_000_000)
    source = ra.substitute_signed(auto.secret, 5)
    key_addr, _ = put_key(env, auto.params, source, auto.secret, auto.dnum)
    case = MidProgramCase(env, rows)
    await case.prepare()
    await case.run(auto.line(3, 5, key_addr=key_addr), f"auto l = {shape[0]}, c = {shape[2]}, dnum {shape[0]}")
    await env.run([store_line(env, 3), store_line(env, 8), store_line(env, 5), store_line(env, 7)],
                  max_cycles=2_000_000)
    case.finish()
