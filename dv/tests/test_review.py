# =============================================================================
# test_review.py : cases of the design review of this release
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import rp_ksw as ks
import rp_ksw_cases as kc
import rp_model as rm
import rp_tables as rt
from rp_env import RING_BASE, TestFailure
from rp_scale import ScaleRunner, patch_status
from test_auto import KEY_BASE as AUTO_KEY_BASE
from test_auto import AutoCase
from test_ksw import KswEnv
from test_scale import scale_params
from test_top import DMA_RATE_TARGET, LONG, Rows, first_cycle_write, load_image, port_rate, store_line

KEY_READS     = 34
RESERVES      = {2: 1, 3: 1}
RECORD_SURGE  = 24
STREAM_ID     = 0
ECC_DOUBLE    = 2


# -----------------------------------------------------------------------------
# Read shares of the key port
# -----------------------------------------------------------------------------

class KeyReadShares:
    """Counts the reads of each ID on key and checks every address handshake against the shares.

    A read holds its share from its address handshake to its last beat. A last beat in the same cycle
    as an address handshake is counted first, which can only hide a violation, never make one.
    """

    def __init__(self, env):
        self.env = env
        self.held = {ident: 0 for ident in range(4)}
        self.peak = {ident: 0 for ident in range(4)}
        self.peak_total = 0
        self.record_reads = []
        self.violations = []
        self._task = cocotb.start_soon(self._run())

    def reserve(self, ident):
        if ident == 3 and self.held[3] > 1:
            return RECORD_SURGE
        return RESERVES.get(ident, 0)

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk_i)
            if not dut.rst_ni.value:
                self.held = {ident: 0 for ident in range(4)}
                continue
            if int(dut.key_rvalid.value) and int(dut.key_rready.value) and int(dut.key_rlast.value):
                ident = int(dut.key_rid.value)
                self.held[ident] = max(0, self.held[ident] - 1)
            if int(dut.key_arvalid.value) and int(dut.key_arready.value):
                self._taken(int(dut.key_arid.value))

    def _taken(self, ident):
        self.held[ident] += 1
        total = sum(self.held.values())
        free = KEY_READS - total
        unused = sum(max(0, self.reserve(other) - self.held[other]) for other in RESERVES if other != ident)
        if ident == 3:
            self.record_reads.append((self.env.key.cycle, dict(self.held)))
        if total > KEY_READS or free < unused:
            if len(self.violations) < 10:
                self.violations.append(
                    f"key cycle {self.env.key.cycle}: ID {ident} took a read with {total} held "
                    f"{dict(self.held)}, leaving {free} free against {unused} unused reserved")
        for other in self.held:
            self.peak[other] = max(self.peak[other], self.held[other])
        self.peak_total = max(self.peak_total, total)

    def summary(self):
        return (f"key reads held at most {self.peak_total} (stream {self.peak[0]}, tables {self.peak[2]}, "
                f"records {self.peak[3]})")

    def check(self):
        if self.violations:
            raise TestFailure("key port read shares:\n" + "\n".join(self.violations))


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

async def setup(dut, seed=1, **memory):
    env = KswEnv(dut, seed)
    await env.start()
    for port in (env.ct, env.key):
        for name, value in memory.items():
            setattr(port, name, value)
    await env.setup_ring(8)
    env.shares = KeyReadShares(env)
    return env


def record_of(env, seq):
    return next((r for r in env.captured if r.get("seq") == seq), None)


def status_name(code):
    return rm.STATUS_NAMES[code] if code is not None and 0 <= code < len(rm.STATUS_NAMES) else str(code)


def statuses(env, first):
    return [f"#{r['seq']} {status_name(r['status'])}" for r in env.captured if r.get("seq", -1) >= first]


def expect_statuses(env, first, expected, what):
    observed = []
    for offset in range(len(expected)):
        record = record_of(env, first + offset)
        observed.append(None if record is None else record["status"])
    if observed != list(expected):
        raise TestFailure(f"{what}: expected {[status_name(c) for c in expected]}, observed "
                          f"{[status_name(c) for c in observed]}\n"
                          + env.context(first, 0, len(expected)))


async def wait_perf(env, offset, max_cycles=100_000):
    start = env.key.cycle
    while await env.read64_at(offset) == 0:
        if env.key.cycle - start > max_cycles:
            raise TestFailure(f"counter 0x{offset:x} still 0 after {max_cycles} cycles")


def two_sets(env):
    runners = [ScaleRunner(env, scale_params(env, 10, seed=41), 0),
               ScaleRunner(env, scale_params(env, 10, seed=42), 1)]
    return runners


def conversion_cases(env, runners):
    """moddown (2 polynomials), tqscale, modup and, where built, rescale, on alternating sets."""
    cfg = env.cfg
    plan = [(runners[1], "moddown", len(runners[1].params.q), 2, (1, 2, 3)),
            (runners[0], "tqscale", len(runners[0].params.q), 1, (4, 5, 6)),
            (runners[1], "modup", len(runners[1].params.q), 1, (7, 8, 9))]
    if cfg.has_rescale:
        plan.append((runners[0], "rescale", len(runners[0].params.q), 1, (10, 11, 12)))
    cases = []
    base = 0
    for runner, kind, level, polys, handles in plan:
        case = runner.prepare(kind, level, polys, False, handles=handles, base_row=base, directed=False,
                              title=f"{kind} on set {runner.number}")
        base = case["end_row"]
        cases.append((runner, case))
    if base > cfg.rows:
        raise TestFailure(f"the conversion cases need {base} rows, {cfg.name} has {cfg.rows}")
    return cases


async def run_conversions(env, cases):
    """Loads first, then every command back to back, then the stores."""
    await env.submit([case["load"] for _, case in cases])
    await env.wait_retired()
    first = env.produced
    for runner, case in cases:
        await runner.submit_command(case)
    return first


async def finish_conversions(env, runners, cases):
    for runner, case in cases:
        await runner.submit_store(case)
    await env.wait_retired()
    sequence = [runner.basis_line for runner in runners] + [case["load"] for _, case in cases] + [
        case["command"] for _, case in cases] + [case["store"] for _, case in cases]
    for runner, case in cases:
        await runner.verify(case, sequence=sequence)


# -----------------------------------------------------------------------------
# Pass tags: conversions of four modes back to back on two sets
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_pass_tags(dut):
    """Every pass tag is reused while the previous pass of that tag drains, across sets and modes."""
    env = await setup(dut)
    runners = two_sets(env)
    await env.run([runner.basis() for runner in runners])
    cases = conversion_cases(env, runners)
    await run_conversions(env, cases)
    await finish_conversions(env, runners, cases)
    env.shares.check()
    env.log.info("%s", "; ".join(f"{c['kind']} OK" for _, c in cases))


# -----------------------------------------------------------------------------
# An uncorrectable word read by the second of two passes in flight
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_ecc_second_pass(dut):
    """moddown on set 1 and then tqscale on set 0, whose first pass reads a double error.

    The error is armed while the block is idle and lands in the first row written by the load of the
    tqscale source, so only the tqscale reads it. The tqscale must retire ECC_ERROR and the moddown OK.
    """
    env = await setup(dut)
    cfg = env.cfg
    runners = two_sets(env)
    await env.run([runner.basis() for runner in runners])
    down = runners[1].prepare("moddown", len(runners[1].params.q), 2, False, handles=(1, 2, 3), directed=False)
    scale = runners[0].prepare("tqscale", len(runners[0].params.q), 1, False, handles=(4, 5, 6),
                               base_row=down["end_row"], directed=False)
    await env.run([down["load"]])
    await env.write("ECC_INJECT", ECC_DOUBLE)
    await env.run([scale["load"]])
    armed = await env.read("ECC_INJECT")
    if armed & ECC_DOUBLE:
        raise TestFailure(f"the load did not take the armed double error: ECC_INJECT 0x{armed:x}")

    first = env.produced
    await runners[1].submit_command(down)
    await runners[0].submit_command(scale)
    await env.wait_retired()
    patch_status(env, first + 1, rm.ECC_ERROR)
    handle = env.model.handles[5]
    handle.poison = [True] * 3
    env.model.spad.forget_rows(handle.base, len(runners[0].params.q) * cfg.rows_per_limb(10))
    observed = [record_of(env, first + k) for k in range(2)]
    expect_statuses(env, first, [rm.OK, rm.ECC_ERROR], "moddown then tqscale over a double error")
    await runners[1].submit_store(down)
    await env.submit([f"store h5 0x{env.allocate(1 << 16):x}"])
    await env.wait_retired()
    await env.check()
    uncorrected = await env.read("ECC_UNCORR")
    env.shares.check()
    env.log.info("moddown %s, tqscale %s, ECC_UNCORR %d", *(status_name(r["status"]) for r in observed),
                 uncorrected)


# -----------------------------------------------------------------------------
# Reset while two passes are in flight
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_reset_two_passes(dut):
    """Reset once the conversion array is busy with the moddown, a write in the first cycle after it,
    then the same sets, loads and conversions again against the model."""
    env = await setup(dut)
    runners = two_sets(env)
    await env.run([runner.basis() for runner in runners])
    cases = conversion_cases(env, runners)
    await env.write("PERF_CTRL", 1)
    first = await run_conversions(env, cases)
    await wait_perf(env, kc.PERF_REGS[7][1])
    await ClockCycles(dut.clk_i, 300)
    if record_of(env, first + 1) is not None:
        raise TestFailure("the tqscale retired before the reset: " + ", ".join(statuses(env, first)))
    in_flight = len(cases) - sum(record_of(env, first + k) is not None for k in range(len(cases)))

    await first_cycle_write(env, rm.REG["CMD_BASE_LO"], RING_BASE)
    got = await env.read("CMD_BASE_LO")
    if got != RING_BASE:
        raise TestFailure(f"first-cycle write lost: CMD_BASE_LO 0x{got:x}")
    env.shares.check()
    await env.setup_ring(8)
    await env.run([runner.basis() for runner in runners])
    cases = conversion_cases(env, runners)
    await run_conversions(env, cases)
    await finish_conversions(env, runners, cases)
    env.shares.check()
    env.log.info("reset with %d of %d conversions in flight, then all of them OK", in_flight, len(cases))


# -----------------------------------------------------------------------------
# Loads and stores on the handles and rows of a ksw in its set-up
# -----------------------------------------------------------------------------

def ksw_layout(env, level, polys, group, window, extra):
    params = kc.toy_params(env.cfg, 10, 3, seed=31)
    runner = kc.KswRunner(env, params, seed=31)
    rows = kc.RowPlan(env.cfg, 10)
    k = len(params.p)
    src = rows.take(polys * level)
    dst = rows.take(2 * level)
    scratch = rows.take(ks.scratch_limbs(level, k, group, window))
    spare = [rows.take(limbs) for limbs in extra]
    return params, runner, src, dst, scratch, spare


@cocotb.test(**LONG)
async def test_review_walker_meets_ksw(dut):
    """With the key record 200 cycles away, a store of the ksw's source, a load over its scratch rows,
    a store of its destination, a load over its source and a load of its scratch handle follow it."""
    env = await setup(dut, read_latency=200)
    cfg = env.cfg
    level = 2
    params, runner, src, dst, scratch, (spare,) = ksw_layout(env, level, 2, 1, 1, [level])
    rows_limb = cfg.rows_per_limb(10)
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    message = runner.message()
    await env.run([runner.basis(), runner.load(1, runner.encrypt(s, message, level), level, src)])

    side = [[[runner.rng.randrange(q) for _ in range(params.n)] for q in params.q[:1]]]
    fresh = runner.encrypt(s, runner.message(), level)
    store_src, _ = runner.store(1, level)
    store_dst, addr = runner.store(2, level)
    store_side, _ = runner.store(9, 1, polys=1)
    store_scratch, _ = runner.store(3, 1, polys=1)
    store_new, _ = runner.store(1, level)
    first = env.produced
    lines = [runner.ksw(2, 1, key, 1, 1, dst, 3, scratch),
             store_src,
             runner.load(9, side, 1, scratch + 2 * rows_limb),
             store_dst,
             runner.load(1, fresh, level, src),
             runner.load(3, side, 1, spare),
             store_side, store_scratch, store_new]
    await env.run(lines)
    env.shares.check()
    text = runner.check_decryption(runner.read_back(addr, level, False), target, level, message,
                                   runner.bound(level, key), "ksw with loads and stores on its handles")
    env.log.info("%s; %s", text, ", ".join(statuses(env, first)))


# -----------------------------------------------------------------------------
# A record read error while limb-wise commands pass the set-up
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_record_error_passing(dut):
    """SLVERR on the key record while a load, an ntt and an add on set 1 pass the ksw in its set-up,
    then a store of the ksw's destination and a load of its scratch handle."""
    env = await setup(dut, read_latency=200)
    cfg = env.cfg
    level = 2
    params, runner, src, dst, scratch, spare = ksw_layout(env, level, 2, 1, 1, [1, 1, 1, 1, 1])
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    other = env.make_params(10, 1, 0, seed=43)
    lines = [runner.basis(), runner.load(1, runner.encrypt(s, runner.message(), level), level, src),
             f"basis 1 tbl=0x{env.put_table(1, other):x}"]
    images = {}
    for handle, row in zip((5, 6, 7), spare):
        image = env.random_image(other, 1)
        addr = env.allocate(other.n * cfg.word_bytes)
        env.put_image(addr, image)
        lines.append(f"load h{handle} 0x{addr:x} set=1 level=1 row={row}")
        images[handle] = image
    await env.run(lines)

    env.read_error("key", key.record_addr, 64)
    extra = env.allocate(other.n * cfg.word_bytes)
    env.put_image(extra, env.random_image(other, 1))
    first = env.produced
    lines = [runner.ksw(2, 1, key, 1, 1, dst, 3, scratch),
             f"load h8 0x{extra:x} set=1 level=1 row={spare[3]}",
             "ntt h5", "add h7 h7 h6",
             f"store h2 0x{env.allocate(1 << 16):x}",
             runner.load(3, [[[0] * params.n]], 1, spare[4]),
             f"store h3 0x{env.allocate(1 << 16):x}",
             f"store h8 0x{env.allocate(1 << 16):x}", f"store h5 0x{env.allocate(1 << 16):x}",
             f"store h7 0x{env.allocate(1 << 16):x}"]
    await env.run(lines)
    env.clear_errors()
    expect_statuses(env, first, [rm.MEM_ERROR, rm.OK, rm.OK, rm.OK, rm.POISONED, rm.OK, rm.OK, rm.OK, rm.OK,
                                 rm.OK], "record SLVERR with limb-wise commands behind")
    env.shares.check()
    env.log.info("%s", ", ".join(statuses(env, first)))


# -----------------------------------------------------------------------------
# A digit-table read error on the fetch that refills a constant slot
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_digit_error_refill(dut):
    """l = 3, dnum 3, g = 1: the digit-table block of digit 2, which refills slot 0, returns SLVERR,
    with a modup on set 1 ahead of the ksw and another behind it."""
    env = await setup(dut, read_latency=60)
    level = 3
    scale = ScaleRunner(env, scale_params(env, 10, seed=44), 1)
    extra = [1, 1 + len(scale.params.p)]
    params, runner, src, dst, scratch, (conv_src, conv_dst) = ksw_layout(env, level, 1, 1, 1, extra)
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    x = [[[runner.rng.randrange(q) for _ in range(params.n)] for q in params.q[:level]]]
    conv_image = scale.image(*scale.source("modup", 1, 1, directed=False)[:2], False)
    await env.run([runner.basis(), scale.basis(), runner.load(1, x, level, src),
                   scale.load_line(10, "modup", 1, 1, False, conv_src, conv_image)])

    k = len(params.p)
    stride = ks.block_stride(key.level, k, key.alpha)
    block = key.table_addr + (level - 1) * 0x10000 + 8 * 2 * stride
    env.read_error("key", block, 64)
    table, _ = scale.conversion_table(1)
    first = env.produced
    lines = [f"modup h11 h10 row={conv_dst} tbl=0x{table:x}",
             runner.ksw(2, 1, key, 1, 1, dst, 3, scratch),
             f"modup h12 h10 row={conv_dst} tbl=0x{table:x}",
             f"store h2 0x{env.allocate(1 << 16):x}",
             f"store h12 0x{env.allocate(1 << 16):x}"]
    await env.run(lines)
    env.clear_errors()
    expect_statuses(env, first, [rm.OK, rm.MEM_ERROR, rm.OK, rm.POISONED, rm.OK],
                    "digit-table SLVERR on the slot refill")
    env.shares.check()
    env.log.info("%s", ", ".join(statuses(env, first)))


# -----------------------------------------------------------------------------
# No digit-table read after the ksw has failed
# -----------------------------------------------------------------------------

DIGIT_LATENCY = 60


@cocotb.test(**LONG)
async def test_review_no_digit_read_after_error(dut):
    """l = 3, dnum 3, g = 1: the digit-table block of digit 0 returns SLVERR. The fetch of digit 2, which
    waits for the constant slot of digit 0, starts after the error and must complete without a read."""
    env = await setup(dut, read_latency=DIGIT_LATENCY)
    level = 3
    params, runner, src, dst, scratch, _ = ksw_layout(env, level, 1, 1, 1, [])
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    x = [[[runner.rng.randrange(q) for _ in range(params.n)] for q in params.q[:level]]]
    await env.run([runner.basis(), runner.load(1, x, level, src)])

    stride = ks.block_stride(key.level, len(params.p), key.alpha)
    entry = key.table_addr + (level - 1) * 0x10000
    blocks = [(entry + 8 * j * stride, entry + 8 * (j + 1) * stride) for j in range(3)]
    env.read_error("key", blocks[0][0], 64)
    first = env.produced
    since = env.key.cycle
    await env.run([runner.ksw(2, 1, key, 1, 1, dst, 3, scratch), f"store h2 0x{env.allocate(1 << 16):x}"])
    env.clear_errors()
    expect_statuses(env, first, [rm.MEM_ERROR, rm.POISONED], "digit-table SLVERR on digit 0")

    reads = [(cycle, addr) for cycle, _, addr, _ in env.key.ar_log if cycle >= since]

    def block_reads(j):
        return [cycle for cycle, addr in reads if blocks[j][0] <= addr < blocks[j][1]]

    if not block_reads(0):
        raise TestFailure("the digit-table block of digit 0 was never read")
    if block_reads(2):
        raise TestFailure("the digit-table block of digit 2 was read after the error on digit 0, at cycles "
                          + ", ".join(str(cycle) for cycle in block_reads(2)))
    env.shares.check()
    # digit 1 takes the second slot and may be fetched before the error reaches the command
    env.log.info("digit 0 read at %d (answer after %d cycles of latency), digit 1 at %s, digit 2 not read",
                 block_reads(0)[0], DIGIT_LATENCY, block_reads(1))


# -----------------------------------------------------------------------------
# Reset while a load passes a ksw in its set-up
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_reset_in_setup(dut):
    """Reset while the key record is outstanding and a load on set 1 that passed the ksw is on ct,
    a write in the first cycle after it, then the same commands to completion."""
    env = await setup(dut, read_latency=300)
    cfg = env.cfg
    level = 2
    _, runner, src, dst, scratch, (load_row,) = ksw_layout(env, level, 2, 1, 1, [1])
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    other = env.make_params(10, 1, 0, seed=45)
    ciphertext = runner.encrypt(s, runner.message(), level)
    image = env.allocate(other.n * cfg.word_bytes)
    env.put_image(image, env.random_image(other, 1))

    async def prologue():
        await env.run([runner.basis(), f"basis 1 tbl=0x{env.put_table(1, other):x}",
                       runner.load(1, ciphertext, level, src)])

    await prologue()
    since = env.ct.cycle
    await env.submit([runner.ksw(2, 1, key, 1, 1, dst, 3, scratch), f"load h8 0x{image:x} set=1 level=1 "
                      f"row={load_row}"])
    for _ in range(2000):
        await RisingEdge(dut.clk_i)
        load_read = any(c >= since and a == image for c, _, a, _ in env.ct.ar_log)
        record_read = any(c >= since and a == key.record_addr for c, _, a, _ in env.key.ar_log)
        if load_read and record_read:
            break
    else:
        raise TestFailure("the load did not reach ct beside the record read within 2,000 cycles")
    stream = [entry for entry in env.key.ar_log if entry[0] >= since and entry[1] == STREAM_ID]
    if stream:
        raise TestFailure(f"the ksw had left its set-up before the reset: {len(stream)} stream reads")
    env.log.info("reset with the record read and the passing load outstanding")

    await first_cycle_write(env, rm.REG["CMD_BASE_LO"], RING_BASE)
    got = await env.read("CMD_BASE_LO")
    if got != RING_BASE:
        raise TestFailure(f"first-cycle write lost: CMD_BASE_LO 0x{got:x}")
    if env.ct.violations or env.key.violations:
        raise TestFailure("\n".join(env.ct.violations + env.key.violations))
    await env.setup_ring(8)
    await prologue()
    store, addr = runner.store(2, level)
    first = env.produced
    message = runner.message()
    ciphertext = runner.encrypt(s, message, level)
    await env.run([runner.load(1, ciphertext, level, src), runner.ksw(2, 1, key, 1, 1, dst, 3, scratch),
                   f"load h8 0x{image:x} set=1 level=1 row={load_row}", store,
                   f"store h8 0x{env.allocate(1 << 16):x}"])
    env.shares.check()
    env.log.info("%s; %s", runner.check_decryption(runner.read_back(addr, level, False), target, level, message,
                                                   runner.bound(level, key), "ksw after a reset in its set-up"),
                 ", ".join(statuses(env, first)))


# -----------------------------------------------------------------------------
# A key-record read beside a basis and a running key stream
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_record_beside_stream(dut):
    """A ksw streams its key while a basis of set 1 reads its table and a second ksw reads its record;
    read data comes back on about one cycle in three, so the reads pile up to the shares.

    W64 layout holds the first ksw at l = 1 with w = 2 (two limb-digits of 8 reads), W32 layout at
    l = 2 with w = 8, whose eight limb-digits of 4 reads can hold the 30 reads that the stream may take.
    """
    env = await setup(dut, read_latency=100, data_probability=0.35)
    cfg = env.cfg
    params = kc.toy_params(cfg, 10, 3, seed=46)
    runner = kc.KswRunner(env, params, seed=46)
    rows = kc.RowPlan(cfg, 10)
    k = len(params.p)
    first_level, first_window = (1, 2) if cfg.word_bits == 64 else (2, 8)
    shapes = [(first_level, first_window), (1, 1)]
    places = [(rows.take(2 * level), rows.take(2 * level), rows.take(ks.scratch_limbs(level, k, 1, window)))
              for level, window in shapes]
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    messages = [runner.message() for _ in shapes]
    await env.run([runner.basis()] + [runner.load(1 + 10 * i, runner.encrypt(s, messages[i], level), level,
                                                  places[i][0]) for i, (level, _) in enumerate(shapes)])
    other = env.make_params(10, 2, 1, seed=47)
    stores = [runner.store(2 + 10 * i, level) for i, (level, _) in enumerate(shapes)]
    lines = [runner.ksw(2, 1, key, 1, first_window, places[0][1], 3, places[0][2]),
             f"basis 1 tbl=0x{env.put_table(1, other):x}",
             runner.ksw(12, 11, key, 1, 1, places[1][1], 13, places[1][2])]
    await env.run(lines + [line for line, _ in stores], max_cycles=1_000_000)
    texts = [runner.check_decryption(runner.read_back(addr, level, False), target, level, messages[i],
                                     runner.bound(level, key), f"ksw {i}")
             for i, ((_, addr), (level, _)) in enumerate(zip(stores, shapes))]
    held = [held for _, held in env.shares.record_reads]
    env.log.info("%s; %s; record reads taken with %s held", "; ".join(texts), env.shares.summary(), held)
    env.shares.check()


# -----------------------------------------------------------------------------
# The scratch handle of a ksw, resident before it, named right behind it
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_scratch_handle_behind_ksw(dut):
    """h3 is resident at rows of its own; a ksw with scratch h3 that runs, one that fails its record
    check and one that fails before traffic are each followed by a store and an ntt of h3."""
    env = await setup(dut, read_latency=200)
    level = 2
    params, runner, src, dst, scratch, (spare,) = ksw_layout(env, level, 2, 1, 1, [1])
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    await env.run([runner.basis(), runner.load(1, runner.encrypt(s, runner.message(), level), level, src)])
    texts = []
    for name, change in (("runs", {}), ("record check fails", {"dnum": 2}), ("fails before traffic",
                                                                              {"window": 0})):
        side = [[[runner.rng.randrange(q) for _ in range(params.n)] for q in params.q[:1]]]
        await env.run([runner.load(3, side, 1, spare)])
        fields = dict(dst=2, src=1, key=key, group=1, window=1, dst_row=dst, scratch=3, scratch_row=scratch)
        fields.update(change)
        first = env.produced
        await env.run([runner.ksw(**fields), f"store h3 0x{env.allocate(1 << 16):x}", "ntt h3",
                       f"store h2 0x{env.allocate(1 << 16):x}"])
        texts.append(f"{name}: " + ", ".join(rm.record_text(r) for r in env.model.records[first:]))
    env.shares.check()
    env.log.info("%s", "; ".join(texts))


# -----------------------------------------------------------------------------
# Key stream and digit table across a 4 GiB boundary
# -----------------------------------------------------------------------------

GIB4 = 1 << 32


@cocotb.test(**LONG)
async def test_review_key_across_4gib(dut):
    """The streamed half starts 40 KiB below 2^32, so the walk steps back below the boundary at every
    new position, and the level-2 entry of the digit table starts one beat below 2^33."""
    env = await setup(dut)
    cfg = env.cfg
    level = 2
    params, runner, src, dst, scratch, _ = ksw_layout(env, level, 2, 1, 1, [])
    s, target = runner.secret(), runner.secret()
    key = ks.make_key(params, s, target, 3, runner.rng)
    digit_bytes = key.limbs * params.n * cfg.word_bytes
    stream = GIB4 - digit_bytes - digit_bytes // 4
    table = 2 * GIB4 - (level - 1) * 0x10000 - 64
    key.place(kc.KEY_AREA, stream, table)
    key.write(lambda addr, data: env.poke("key", addr, data))
    message = runner.message()
    store, addr = runner.store(2, level)
    await env.run([runner.basis(), runner.load(1, runner.encrypt(s, message, level), level, src),
                   runner.ksw(2, 1, key, 1, 1, dst, 3, scratch), store])
    high = [entry for entry in env.key.ar_log if entry[2] >= GIB4]
    env.shares.check()
    env.log.info("%s; %d key reads at or above 2^32",
                 runner.check_decryption(runner.read_back(addr, level, False), target, level, message,
                                         runner.bound(level, key), "key across 4 GiB"), len(high))


# -----------------------------------------------------------------------------
# A chain of dependent transforms passing a ksw in its set-up
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_transforms_pass_setup(dut):
    """ntt, intt and ntt of one handle on set 1 behind a ksw on set 0, each issuing behind the one
    before in the transform engine, then a product and stores, against the model."""
    env = await setup(dut, read_latency=200)
    cfg = env.cfg
    level = 2
    _, runner, src, dst, scratch, spare = ksw_layout(env, level, 2, 1, 1, [1, 1])
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    other = env.make_params(10, 1, 0, seed=48)
    message = runner.message()
    lines = [runner.basis(), runner.load(1, runner.encrypt(s, message, level), level, src),
             f"basis 1 tbl=0x{env.put_table(1, other):x}"]
    for handle, row in zip((5, 6), spare):
        addr = env.allocate(other.n * cfg.word_bytes)
        env.put_image(addr, env.random_image(other, 1))
        lines.append(f"load h{handle} 0x{addr:x} set=1 level=1 row={row}")
    await env.run(lines)
    store, addr = runner.store(2, level)
    first = env.produced
    await env.run([runner.ksw(2, 1, key, 1, 1, dst, 3, scratch), "ntt h5", "intt h5", "ntt h5", "ntt h6",
                   "mul h6 h6 h5", "intt h6", store, f"store h5 0x{env.allocate(1 << 16):x}",
                   f"store h6 0x{env.allocate(1 << 16):x}"])
    env.shares.check()
    env.log.info("%s; %s", runner.check_decryption(runner.read_back(addr, level, False), target, level, message,
                                                   runner.bound(level, key), "ksw with transforms passing"),
                 ", ".join(statuses(env, first)))


# -----------------------------------------------------------------------------
# Skipped conversion work queued behind a long pass of another context
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_skips_behind_long_pass(dut):
    """A moddown of four Q and two P primes on set 1 holds the conversion array while a ksw on set 0,
    whose first digit-table block returns SLVERR, sends its whole program as skipped work behind it."""
    env = await setup(dut, read_latency=60)
    level = 1
    down_set = ScaleRunner(env, rt_params(env, 4, 2, seed=49), 1)
    down_limbs = 4 + 2 + 4 + 4
    params, runner, src, dst, scratch, (down_row,) = ksw_layout(env, level, 1, 1, 1, [down_limbs])
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    down = down_set.prepare("moddown", 4, 1, False, handles=(4, 5, 6), base_row=down_row, directed=False)
    await env.run([runner.basis(), down_set.basis(), down["load"],
                   runner.load(1, [[[runner.rng.randrange(q) for _ in range(params.n)] for q in params.q[:1]]],
                               level, src)])
    block = key.table_addr + (level - 1) * 0x10000
    env.read_error("key", block, 64)
    first = env.produced
    await down_set.submit_command(down)
    await env.submit([runner.ksw(2, 1, key, 1, 1, dst, 3, scratch), f"store h2 0x{env.allocate(1 << 16):x}"])
    await down_set.submit_store(down)
    await env.wait_retired()
    env.clear_errors()
    expect_statuses(env, first, [rm.OK, rm.MEM_ERROR, rm.POISONED, rm.OK], "skips behind a long pass")
    await down_set.verify(down, sequence=[down["load"], down["command"], down["store"]])
    env.shares.check()
    env.log.info("%s", ", ".join(statuses(env, first)))


def rt_params(env, q_count, p_count, seed):
    bits = [55] * q_count + [60] * p_count if env.cfg.word_bits == 64 else 31
    return rt.ParamSet.random(10, q_count, p_count, bits=bits, t=65537, word_bits=env.cfg.word_bits, seed=seed)


# -----------------------------------------------------------------------------
# A stream aborted on its last limb-digit while the next stream reads
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_stream_abort_beside_next(dut):
    """Two ksw with keys of their own; the last limb-digit of the first key stream returns SLVERR on its
    last beat, when the second stream has been taken and reads beside it."""
    env = await setup(dut, read_latency=120)
    cfg = env.cfg
    params = kc.toy_params(cfg, 10, 3, seed=50)
    runner = kc.KswRunner(env, params, seed=50)
    rows = kc.RowPlan(cfg, 10)
    k = len(params.p)
    level = 1
    places = [(rows.take(2 * level), rows.take(2 * level), rows.take(ks.scratch_limbs(level, k, 1, 1)))
              for _ in range(2)]
    s, target = runner.secret(), runner.secret()
    keys = [runner.key(s, target, 3) for _ in range(2)]
    messages = [runner.message() for _ in range(2)]
    await env.run([runner.basis()] + [runner.load(1 + 10 * i, runner.encrypt(s, messages[i], level), level,
                                                  places[i][0]) for i in range(2)])
    limb_bytes = params.n * cfg.word_bytes
    last = keys[0].stream_limb_addr(0, 0) + limb_bytes - 64
    env.read_error("key", last, 64)
    stores = [runner.store(2 + 10 * i, level) for i in range(2)]
    first = env.produced
    await env.run([runner.ksw(2 + 10 * i, 1 + 10 * i, keys[i], 1, 1, places[i][1], 3 + 10 * i, places[i][2])
                   for i in range(2)] + [line for line, _ in stores])
    env.clear_errors()
    expect_statuses(env, first, [rm.MEM_ERROR, rm.OK, rm.POISONED, rm.OK], "first stream aborted at its end")
    second = keys[1].stream_addr
    overlap = [c for c, ident, a, _ in env.key.ar_log if ident == STREAM_ID and a >= second]
    abort_at = next((c for c, ident, a, _ in env.key.ar_log if a <= last < a + 1024), None)
    env.shares.check()
    env.log.info("%s; second stream first read at %s, the failing burst at %s",
                 runner.check_decryption(runner.read_back(stores[1][1], level, False), target, level, messages[1],
                                         runner.bound(level, keys[1]), "second ksw"),
                 overlap[0] if overlap else None, abort_at)


@cocotb.test(**LONG)
async def test_review_images_across_4gib(dut):
    """A load and a store whose images cross 2^32 in the middle of a limb, and a modup whose conversion
    table starts one beat below 2^33, with the walker and the table reader beside each other."""
    env = await setup(dut)
    cfg = env.cfg
    runner = ScaleRunner(env, scale_params(env, 10, seed=51), 0)
    await env.run([runner.basis()])
    level = len(runner.params.q)
    limb_bytes = runner.params.n * cfg.word_bytes
    primes, values, _ = runner.source("modup", level, 2, directed=False)
    image = runner.image(primes, values, False)
    load_addr = GIB4 - limb_bytes - limb_bytes // 2
    env.put_image(load_addr, image)
    data = runner.params.conversion_bytes(level)
    table = 2 * GIB4 - 64
    env.poke("key", table, data)
    rows_limb = cfg.rows_per_limb(10)
    out_row = 2 * level * rows_limb
    store_addr = 3 * GIB4 - 2 * limb_bytes - 64
    await env.run([f"load h1 0x{load_addr:x} set=0 level={level} polys=2 row=0",
                   f"modup h2 h1 row={out_row} tbl=0x{table:x}",
                   f"store h1 0x{store_addr:x}", f"store h2 0x{env.allocate(1 << 17):x}"])
    high = sum(1 for port in (env.ct, env.key) for entry in port.ar_log if entry[2] >= GIB4)
    env.shares.check()
    env.log.info("%s; %d reads at or above 2^32", ", ".join(rm.record_text(r) for r in env.model.records),
                 high)


# -----------------------------------------------------------------------------
# An uncorrectable word in a store that passes a ksw in its set-up
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_ecc_store_passing(dut):
    """h5 on set 1 holds a double error from its load; a store of h5 passes a ksw on set 0 in its set-up
    and must retire ECC_ERROR while the ksw retires OK."""
    env = await setup(dut, read_latency=200)
    cfg = env.cfg
    level = 2
    _, runner, src, dst, scratch, (spare,) = ksw_layout(env, level, 2, 1, 1, [1])
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    other = env.make_params(10, 1, 0, seed=52)
    message = runner.message()
    await env.run([runner.basis(), runner.load(1, runner.encrypt(s, message, level), level, src),
                   f"basis 1 tbl=0x{env.put_table(1, other):x}"])
    image = env.allocate(other.n * cfg.word_bytes)
    env.put_image(image, env.random_image(other, 1))
    await env.write("ECC_INJECT", ECC_DOUBLE)
    await env.run([f"load h5 0x{image:x} set=1 level=1 row={spare}"])
    armed = await env.read("ECC_INJECT")
    if armed & ECC_DOUBLE:
        raise TestFailure(f"the load did not take the armed double error: ECC_INJECT 0x{armed:x}")

    store, addr = runner.store(2, level)
    side = env.allocate(1 << 16)
    first = env.produced
    await env.submit([runner.ksw(2, 1, key, 1, 1, dst, 3, scratch), f"store h5 0x{side:x}", store])
    await env.wait_retired()
    patch_status(env, first + 1, rm.ECC_ERROR)
    env.model.store_ranges = [entry for entry in env.model.store_ranges if entry[0] != side]
    expect_statuses(env, first, [rm.OK, rm.ECC_ERROR, rm.OK], "store over a double error beside a ksw")
    await env.check()
    env.shares.check()
    env.log.info("%s; %s", runner.check_decryption(runner.read_back(addr, level, False), target, level, message,
                                                   runner.bound(level, key), "ksw beside the failing store"),
                 ", ".join(statuses(env, first)))


# -----------------------------------------------------------------------------
# Conversion modes of three contexts meeting in the two passes
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_modes_across_contexts(dut):
    """modup on set 1, a coefficient-domain ksw on set 0 with g = 2 (two digits on both slots), and a
    second modup on set 1, so that extension, digit and inner-product passes of three contexts follow
    each other in the two passes."""
    env = await setup(dut, read_latency=60)
    level = 2
    scale = ScaleRunner(env, scale_params(env, 10, seed=53), 1)
    extra = [1, 1 + len(scale.params.p)]
    _, runner, src, dst, scratch, (conv_src, conv_dst) = ksw_layout(env, level, 2, 2, 2, extra)
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    message = runner.message()
    conv_image = scale.image(*scale.source("modup", 1, 1, directed=False)[:2], False)
    await env.run([runner.basis(), scale.basis(), runner.load(1, runner.encrypt(s, message, level), level, src),
                   scale.load_line(10, "modup", 1, 1, False, conv_src, conv_image)])
    table, _ = scale.conversion_table(1)
    store, addr = runner.store(2, level)
    first = env.produced
    await env.run([f"modup h11 h10 row={conv_dst} tbl=0x{table:x}", f"store h11 0x{env.allocate(1 << 16):x}",
                   runner.ksw(2, 1, key, 2, 2, dst, 3, scratch),
                   f"modup h12 h10 row={conv_dst} tbl=0x{table:x}", store,
                   f"store h12 0x{env.allocate(1 << 16):x}"])
    env.shares.check()
    env.log.info("%s; %s", runner.check_decryption(runner.read_back(addr, level, False), target, level, message,
                                                   runner.bound(level, key), "ksw between two modups"),
                 ", ".join(statuses(env, first)))


# -----------------------------------------------------------------------------
# HALT while a ksw is in its set-up with a load passing it
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_halt_in_setup(dut):
    """HALT once the key record read and the passing load are both on the bus; IDLE must wait for the
    ksw and the load to retire with nothing outstanding, the rest runs after HALT clears, and a reset
    of the block alone follows with a write in its first cycle."""
    env = await setup(dut, read_latency=300)
    cfg = env.cfg
    level = 2
    _, runner, src, dst, scratch, (load_row,) = ksw_layout(env, level, 2, 1, 1, [1])
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    other = env.make_params(10, 1, 0, seed=54)
    message = runner.message()
    image = env.allocate(other.n * cfg.word_bytes)
    env.put_image(image, env.random_image(other, 1))
    await env.run([runner.basis(), f"basis 1 tbl=0x{env.put_table(1, other):x}",
                   runner.load(1, runner.encrypt(s, message, level), level, src)])
    store, addr = runner.store(2, level)
    first = env.produced
    since = env.ct.cycle
    await env.submit([runner.ksw(2, 1, key, 1, 1, dst, 3, scratch),
                      f"load h8 0x{image:x} set=1 level=1 row={load_row}", "ntt h8", store,
                      f"store h8 0x{env.allocate(1 << 16):x}"])
    for _ in range(2000):
        await RisingEdge(dut.clk_i)
        if (any(c >= since and a == image for c, _, a, _ in env.ct.ar_log)
                and any(c >= since and a == key.record_addr for c, _, a, _ in env.key.ar_log)):
            break
    else:
        raise TestFailure("the load did not reach ct beside the record read within 2,000 cycles")
    await env.write("CTRL", rm.CTRL_ENABLE | rm.CTRL_HALT)
    for _ in range(20000):
        if (await env.read("STATUS")) & rm.STATUS_IDLE:
            break
        await ClockCycles(dut.clk_i, 8)
    else:
        raise TestFailure("STATUS.IDLE never set after HALT")
    retired = await env.read("RETIRED")
    problems = []
    if env.ct.outstanding or env.key.outstanding:
        problems.append(f"IDLE with transfers outstanding (ct {env.ct.outstanding}, key {env.key.outstanding})")
    if retired < first + 2:
        problems.append(f"IDLE with RETIRED {retired}, before the ksw #{first} and the load #{first + 1}")
    if problems:
        raise TestFailure("\n".join(problems) + "\n" + ", ".join(statuses(env, first)))

    await env.write("CTRL", rm.CTRL_ENABLE)
    await env.wait_retired()
    await env.check()
    text = runner.check_decryption(runner.read_back(addr, level, False), target, level, message,
                                   runner.bound(level, key), "ksw across a HALT in its set-up")
    await first_cycle_write(env, rm.REG["CMD_BASE_LO"], RING_BASE)
    await env.setup_ring(8)
    await env.run([f"basis 1 tbl=0x{env.table_addr(1):x}",
                   f"load h8 0x{image:x} set=1 level=1 row={load_row}",
                   f"store h8 0x{env.allocate(1 << 16):x}"])
    env.shares.check()
    env.log.info("IDLE after %d commands; %s; %s", retired - first, text, ", ".join(statuses(env, 0)))


# -----------------------------------------------------------------------------
# Loads and stores on the handles and rows of an auto in its set-up
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_walker_meets_auto(dut):
    """auto k = 5 with its record 200 cycles away, followed by a store of its source, a load over the
    permuted copy in its scratch, a store of its destination and a load over its source."""
    env = await setup(dut, read_latency=200)
    env.key_next = AUTO_KEY_BASE
    cfg = env.cfg
    rows = Rows(cfg)
    auto = AutoCase(env, 0, 10, (1, 1, 2, 1, 1))
    await env.run(await auto.prepare(rows), max_cycles=2_000_000)
    rows_limb = cfg.rows_per_limb(10)
    permuted_row = auto.scratch_row + (auto.scratch_size() - auto.polys * auto.level) * rows_limb
    side, _, _ = await load_image(env, 20, 0, auto.params, 1, permuted_row)
    again = await auto.load()
    first = env.produced
    await env.run([auto.line(3, 5), store_line(env, 1), side, store_line(env, 3), again, store_line(env, 20),
                   store_line(env, 1)], max_cycles=2_000_000)
    env.shares.check()
    env.log.info("%s", ", ".join(statuses(env, first)))


# -----------------------------------------------------------------------------
# Key stream rate at 500 cycles of latency beside the ct rate
# -----------------------------------------------------------------------------

RATE_LATENCY = 500


@cocotb.test(**LONG)
async def test_review_stream_rate_500(dut):
    """At 500 cycles of read latency a ct load and a key stream of the same size, the stream's window
    holding the whole key (W64 layout: 6 limb-digits of 8 reads, W32 layout: 8 of 4), first to last
    beat, each against DMA_RATE_TARGET, the figure that the ct port is held to at this latency."""
    env = await setup(dut, read_latency=RATE_LATENCY, write_latency=RATE_LATENCY)
    cfg = env.cfg
    level = 2
    params = kc.toy_params(cfg, 10, 3, seed=55)
    runner = kc.KswRunner(env, params, seed=55)
    k = len(params.p)
    limb_digits = 2 * (level + k)
    rows = kc.RowPlan(cfg, 10)
    src, dst = rows.take(level), rows.take(2 * level)
    scratch = rows.take(ks.scratch_limbs(level, k, 1, limb_digits))
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    image_params = env.make_params(10, limb_digits, 0, seed=56)
    image = env.allocate(limb_digits * params.n * cfg.word_bytes)
    env.put_image(image, env.random_image(image_params, limb_digits))
    await env.run([runner.basis(), f"basis 1 tbl=0x{env.put_table(1, image_params):x}"], max_cycles=2_000_000)

    env.ct.beat_log = []
    await env.run([f"load h9 0x{image:x} set=1 level={limb_digits} row=0"], max_cycles=2_000_000)
    ct_beats, ct_window, ct_rate = port_rate(env.ct.beat_log, "r", STREAM_ID)
    env.ct.beat_log = None

    x = [[[runner.rng.randrange(q) for _ in range(params.n)] for q in params.q[:level]]]
    await env.run([runner.load(1, x, level, src)], max_cycles=2_000_000)
    env.key.beat_log = []
    await env.run([runner.ksw(2, 1, key, 1, limb_digits, dst, 3, scratch),
                   f"store h2 0x{env.allocate(1 << 16):x}"], max_cycles=2_000_000)
    key_beats, key_window, key_rate = port_rate(env.key.beat_log, "r", STREAM_ID)
    env.key.beat_log = None
    text = (f"{RATE_LATENCY} cycles of latency: ct load {ct_beats} beats in {ct_window} cycles ({ct_rate:.3f} "
            f"per cycle), key stream {key_beats} beats in {key_window} cycles ({key_rate:.3f} per cycle); "
            f"{env.shares.summary()}")
    env.log.info("%s", text)
    env.shares.check()
    problems = [f"{name} rate {rate:.3f} below {DMA_RATE_TARGET}" for name, rate in (("ct load", ct_rate),
                                                                                     ("key stream", key_rate))
                if rate < DMA_RATE_TARGET]
    if problems:
        raise TestFailure("; ".join(problems) + "\n" + text)


# -----------------------------------------------------------------------------
# Commands on other sets behind a ksw and the loads that passed it
# -----------------------------------------------------------------------------

START_LIMIT = 64
LOADS = 7


@cocotb.test(**LONG)
async def test_review_eighth_behind_ksw(dut):
    """A ksw on set 0, then loads on set 1 that pass it, then an ntt on set 2.

    The ntt follows six loads in the first run and seven in the second, when it is the ninth command in
    flight. Load and ntt use different units, so the ntt must start within 64 cycles of the load before
    it in both runs.
    """
    env = await setup(dut, read_latency=200, write_latency=200)
    cfg = env.cfg
    level = 2
    _, runner, src, dst, scratch, spare = ksw_layout(env, level, 2, 1, 1, [1] * LOADS + [1])
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    side = env.make_params(10, 1, 0, seed=57)
    third = env.make_params(10, 1, 0, seed=58)
    image = env.allocate(side.n * cfg.word_bytes)
    env.put_image(image, env.random_image(side, 1))
    third_image = env.allocate(third.n * cfg.word_bytes)
    env.put_image(third_image, env.random_image(third, 1))
    message = runner.message()
    await env.run([runner.basis(), f"basis 1 tbl=0x{env.put_table(1, side):x}",
                   f"basis 2 tbl=0x{env.put_table(2, third):x}",
                   runner.load(1, runner.encrypt(s, message, level), level, src),
                   f"load h20 0x{third_image:x} set=2 level=1 row={spare[-1]}"])
    texts = []
    problems = []
    for loads, transform in ((LOADS - 1, "ntt h20"), (LOADS, "intt h20")):
        first = env.produced
        lines = [runner.ksw(2, 1, key, 1, 1, dst, 3, scratch)]
        lines += [f"load h{30 + i} 0x{image:x} set=1 level=1 row={spare[i]}" for i in range(loads)]
        lines.append(transform)
        await env.run(lines, max_cycles=2_000_000)
        records = [record_of(env, first + i) for i in range(len(lines))]
        ksw, last_load, after = records[0], records[-2], records[-1]
        gap = (after["start"] - last_load["start"]) & 0xFFFFFFFF
        behind = ((after["start"] - ksw["retire"] + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)
        text = (f"{loads} loads: {transform} starts {gap} cycles after the last load and {behind} cycles after "
                f"the ksw retires (the ksw runs {(ksw['retire'] - ksw['start']) & 0xFFFFFFFF} cycles)")
        texts.append(text)
        if gap > START_LIMIT:
            problems.append(f"{loads} loads: {transform} on set 2 starts {gap} cycles after the load on set 1 "
                            f"before it, above {START_LIMIT}")
    env.log.info("%s", "; ".join(texts))
    env.shares.check()
    if problems:
        raise TestFailure("\n".join(problems + texts))


# -----------------------------------------------------------------------------
# A dependent pair on another set behind a ksw
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_review_dependent_behind_ksw(dut):
    """load h5 and store h5 on set 1, first alone and then behind a ksw on set 0.

    The store shares no unit with the ksw, so behind it the store must start within 64 cycles of where
    it starts alone, counted from the load's start.
    """
    env = await setup(dut, read_latency=200, write_latency=200)
    cfg = env.cfg
    level = 2
    _, runner, src, dst, scratch, (row,) = ksw_layout(env, level, 2, 1, 1, [1])
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    side = env.make_params(10, 1, 0, seed=59)
    image = env.allocate(side.n * cfg.word_bytes)
    env.put_image(image, env.random_image(side, 1))
    message = runner.message()
    await env.run([runner.basis(), f"basis 1 tbl=0x{env.put_table(1, side):x}",
                   runner.load(1, runner.encrypt(s, message, level), level, src)])
    pair = [f"load h5 0x{image:x} set=1 level=1 row={row}", None]
    gaps = []
    for ahead in ([], [runner.ksw(2, 1, key, 1, 1, dst, 3, scratch)]):
        pair[1] = f"store h5 0x{env.allocate(1 << 16):x}"
        first = env.produced + len(ahead)
        await env.run(ahead + pair, max_cycles=2_000_000)
        load, store = record_of(env, first), record_of(env, first + 1)
        gaps.append((store["start"] - load["start"]) & 0xFFFFFFFF)
    ksw = record_of(env, first - 1)
    behind = ((store["start"] - ksw["retire"] + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)
    text = (f"store h5 starts {gaps[0]} cycles after load h5 alone and {gaps[1]} cycles after it behind the "
            f"ksw, {behind} cycles after the ksw retires")
    env.log.info("%s", text)
    env.shares.check()
    if gaps[1] > gaps[0] + START_LIMIT:
        raise TestFailure(f"behind the ksw the store starts {gaps[1] - gaps[0]} cycles later than alone, above "
                          f"{START_LIMIT}; {text}")
