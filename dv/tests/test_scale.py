# =============================================================================
# test_scale.py : modup, moddown, rescale and tqscale at the top level
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

import rp_model as rm
import rp_tables as rt
from rp_env import Env, TestFailure
from rp_rows import ecc_check
from rp_scale import ScaleRunner, patch_status
from test_top import LONG, Rows, basis, load_image, store_line, stores_of

SCALE_T = 65537


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

async def setup(dut, seed=1, **memory):
    env = Env(dut, seed)
    await env.start()
    for port in (env.ct, env.key):
        for key, value in memory.items():
            setattr(port, key, value)
    await env.setup_ring(8)
    return env


def scale_params(env, log_n=10, seed=1):
    """Two Q primes and enough P primes that Q and P exceed 2^40, so the band can be reached."""
    if env.cfg.word_bits == 64:
        return rt.ParamSet.random(log_n, 2, 1, bits=[55, 58, 60], t=SCALE_T, seed=seed)
    return rt.ParamSet.random(log_n, 2, 2, bits=31, t=SCALE_T, word_bits=32, seed=seed)


async def command_sweep(dut, kind):
    env = await setup(dut)
    params = scale_params(env)
    runner = ScaleRunner(env, params)
    await env.run([runner.basis()])
    level = len(params.q)
    if kind == "rescale" and not env.cfg.has_rescale:
        await env.run([runner.load_line(1, kind, level, 1, False, 0, runner.image(
            *runner.source(kind, level, 1)[:2], False)), "rescale h2 h1 row=512 scratch=h3@1024"])
        record = env.model.records[-1]
        if (record["status"], record["detail"]) != (rm.INVALID, rm.INV_BUILD):
            raise TestFailure(f"rescale on {env.cfg.name}: the model expects {rm.record_text(record)}")
        env.log.info("rescale retires INVALID (BUILD) in %s", env.cfg.name)
        return
    for eval_domain in (False, True):
        for polys in (1, 2, 3):
            await runner.case(kind, level, polys, eval_domain)
    for line in runner.tally.lines(f"{kind} {env.cfg.name}"):
        env.log.info(line)


def record_of(env, seq):
    by_seq = {r["seq"]: r for r in env.captured}
    return by_seq.get(seq)


# -----------------------------------------------------------------------------
# The four commands in both domains, 1 to 3 polynomials, random and directed inputs
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_modup_sweep(dut):
    await command_sweep(dut, "modup")


@cocotb.test(**LONG)
async def test_moddown_sweep(dut):
    await command_sweep(dut, "moddown")


@cocotb.test(**LONG)
async def test_rescale_sweep(dut):
    await command_sweep(dut, "rescale")


@cocotb.test(**LONG)
async def test_tqscale_sweep(dut):
    await command_sweep(dut, "tqscale")


# -----------------------------------------------------------------------------
# Guard band: directed inputs on a wider Q
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_scale_guard_band(dut):
    env = await setup(dut)
    cfg = env.cfg
    if cfg.word_bits == 64:
        params = rt.ParamSet.random(10, 6, 2, bits=[60, 59, 58, 60, 57, 60, 60, 59], t=SCALE_T, seed=5)
    else:
        params = rt.ParamSet.random(10, 8, 4, bits=31, t=SCALE_T, word_bits=32, seed=5)
    runner = ScaleRunner(env, params)
    await env.run([runner.basis()])
    level = len(params.q)
    kinds = ["modup", "moddown", "tqscale"] + (["rescale"] if cfg.has_rescale else [])
    for kind in kinds:
        await runner.case(kind, level, 1, False, title=f"guard band, {kind}")
    for line in runner.tally.lines(f"guard band {cfg.name}"):
        env.log.info(line)
    inside = sum(band for kind, (_, band, _) in runner.tally.counts.items() if kind != "rescale")
    if inside < 3:
        raise TestFailure(f"only {inside} directed coefficients fell inside the guard band")


# -----------------------------------------------------------------------------
# Smallest shapes in the evaluation domain at the largest N
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_scale_smallest_eval(dut):
    env = await setup(dut)
    cfg = env.cfg
    params = scale_params(env, cfg.log_n_max, seed=21)
    runner = ScaleRunner(env, params)
    await env.run([runner.basis()])

    # one limb to convert, so the lane step follows the transform of its own operand
    if cfg.has_rescale:
        await runner.case("rescale", 2, 1, True, title="rescale at l = 2, evaluation domain")
    await runner.case("moddown", 1, 1, True, title="moddown at l = 1, evaluation domain")
    for line in runner.tally.lines(f"N = 2^{params.log_n} {cfg.name}"):
        env.log.info(line)


# -----------------------------------------------------------------------------
# Conversion tables of two contexts, and a basis between two conversions
# -----------------------------------------------------------------------------

def timing_text(env, seqs):
    out = []
    for seq in seqs:
        record = record_of(env, seq)
        if record is None:
            out.append(f"#{seq} no record")
            continue
        out.append(f"#{seq} {rm.STATUS_NAMES[record['status']]} start {record['start']} retire "
                   f"{record['retire']} ({(record['retire'] - record['start']) & 0xFFFFFFFF} cycles)")
    return out


async def loaded_pair(env, first, second, eval_domain, title):
    """Two modup cases whose loads have retired, so that the two commands can issue back to back."""
    runner_a, level_a = first
    runner_b, level_b = second
    case_a = runner_a.prepare("modup", level_a, 1, eval_domain, handles=(1, 2, 3), title=title)
    case_b = runner_b.prepare("modup", level_b, 1, eval_domain, handles=(4, 5, 6), base_row=case_a["end_row"],
                              title=title)
    await env.submit([case_a["load"], case_b["load"]])
    await env.wait_retired()
    return case_a, case_b


async def verify_pair(env, runners, pairs, between=()):
    (runner_a, case_a), (runner_b, case_b) = pairs
    sequence = [runner.basis_line for runner in runners] + [case_a["load"], case_b["load"], case_a["command"],
                                                            *between, case_b["command"]]
    for runner, case in pairs:
        await runner.verify(case, sequence=sequence + ([case["store"]] if case["store"] else []))


@cocotb.test(**LONG)
async def test_modup_two_tables(dut):
    env = await setup(dut)
    runners = [ScaleRunner(env, scale_params(env, 10, seed=15), 0),
               ScaleRunner(env, scale_params(env, 10, seed=16), 1)]
    await env.run([runner.basis() for runner in runners])
    choices = [((runners[0], 2), (runners[0], 1)), ((runners[0], 2), (runners[1], 2))]
    for eval_domain in (False, True):
        for first, second in choices:
            title = (f"modup on set {first[0].number} at level {first[1]}, then on set {second[0].number} "
                     f"at level {second[1]}")
            case_a, case_b = await loaded_pair(env, first, second, eval_domain, title)
            seq = env.produced
            await first[0].submit_command(case_a)
            await second[0].submit_command(case_b)
            await first[0].submit_store(case_a)
            await second[0].submit_store(case_b)
            await env.wait_retired()
            await verify_pair(env, runners, [(first[0], case_a), (second[0], case_b)])
            env.log.info("%s, %s domain: %s", title, "evaluation" if eval_domain else "coefficient",
                         "; ".join(timing_text(env, [seq, seq + 1])))
            a, b = record_of(env, seq), record_of(env, seq + 1)
            overlap = (b["start"] - a["retire"]) & 0x80000000
            env.log.info("second modup %s before the first retired", "issued" if overlap else "did not issue")


@cocotb.test(**LONG)
async def test_basis_between_conversions(dut):
    env = await setup(dut)
    runners = [ScaleRunner(env, scale_params(env, 10, seed=17), 0),
               ScaleRunner(env, scale_params(env, 10, seed=18), 1)]
    third = ScaleRunner(env, scale_params(env, 11, seed=19), 2)
    await env.run([runner.basis() for runner in runners])
    for eval_domain in (False, True):
        title = "modup on set 0, basis of set 2, modup on set 1"
        case_a, case_b = await loaded_pair(env, (runners[0], 2), (runners[1], 2), eval_domain, title)
        seq = env.produced
        await runners[0].submit_command(case_a)
        await env.submit([third.basis()])
        await runners[1].submit_command(case_b)
        await runners[0].submit_store(case_a)
        await runners[1].submit_store(case_b)
        await env.wait_retired()
        await verify_pair(env, runners, [(runners[0], case_a), (runners[1], case_b)], between=[third.basis_line])
        env.log.info("%s, %s domain: %s", title, "evaluation" if eval_domain else "coefficient",
                     "; ".join(timing_text(env, [seq, seq + 1, seq + 2])))


# -----------------------------------------------------------------------------
# Checks and their detail bytes
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_scale_checks(dut):
    env = await setup(dut)
    cfg = env.cfg
    params = scale_params(env)
    bare = rt.ParamSet.random(10, 2, 0, word_bits=cfg.word_bits, seed=7)
    runner = ScaleRunner(env, params)
    lines = [runner.basis(), await basis(env, 1, bare)]
    rows = cfg.rows_per_limb(10)
    k = len(params.p)
    limbs = lambda count: count * rows
    image = env.allocate(8 * params.n * 8)
    env.put_image(image, env.random_image(params, 2, 1, True))
    other = env.allocate(8 * params.n * 8)
    env.put_image(other, env.random_image(bare, 2, 1, False))
    conv, _ = runner.conversion_table(2)
    conv1, _ = runner.conversion_table(1)
    lines += [
        f"load h1 0x{image:x} set=0 level=2 p row=0",
        f"load h2 0x{image:x} set=0 level=2 row={limbs(4)}",
        f"load h3 0x{image:x} set=0 level=1 row={limbs(6)}",
        f"load h4 0x{other:x} set=1 level=2 row={limbs(7)}",
        f"load h5 0x{image:x} set=0 level=1 p row={limbs(9)}",
        f"load h6 0x{image:x} set=0 level=2 eval row={limbs(12)}",
        f"load h7 0x{other:x} set=1 level=2 p row={limbs(24)}",
    ]
    free = limbs(14)
    last = cfg.rows
    lines += [
        # HANDLE, BUILD, SHAPE, LEVEL, T, ALIGN
        f"modup h10 h9 tbl=0x{conv:x} row={free}",
        f"moddown h10 h20 row={free}",
        f"rescale h10 h1 row={free}",
        f"rescale h10 h3 row={free}",
        f"modup h10 h1 tbl=0x{conv:x} row={free}",
        f"modup h10 h4 tbl=0x{conv:x} row={free}",
        f"moddown h10 h2 row={free} scratch=h11@{free + limbs(4)}",
        f"tqscale h10 h1 t={SCALE_T + 2} row={free}",
        f"tqscale h10 h2 t={SCALE_T} row={free}",
        f"tqscale h10 h5 t={SCALE_T} row={free}",
        # P flag on a set without P primes, a handle of Q limbs only
        f"moddown h10 h7 row={free} scratch=h11@{free + limbs(4)}",
        f"tqscale h10 h7 t={bare.t} row={free} scratch=h11@{free + limbs(4)}",
        f"modup h10 h2 tbl=0x{conv + 8:x} row={free}",
        f"modup h10 h2 tbl=0x{conv + 32:x} row={free}",
        # REGION of dst and of scratch
        f"modup h10 h2 tbl=0x{conv:x} row={last - limbs(2 + k) + 1}",
        f"moddown h10 h1 row={last - limbs(2) + 1} scratch=h11@{free}",
        f"moddown h10 h1 row={free} scratch=h11@{last - limbs(2) + 1}",
        f"modup h10 h6 tbl=0x{conv:x} row={free} scratch=h11@{last - limbs(2) + 1}",
        f"tqscale h10 h1 t={SCALE_T} row={free} scratch=h11@{last - limbs(k) + 1}",
        # OVERLAP of dst, scratch and handles
        f"moddown h10 h1 row={limbs(1)} scratch=h11@{free}",
        f"modup h10 h2 tbl=0x{conv:x} row={limbs(5)}",
        f"moddown h10 h1 row={free} scratch=h11@{limbs(2)}",
        f"moddown h10 h1 row={free} scratch=h11@{free + limbs(1)}",
        f"moddown h10 h1 row={free} scratch=h1@{free + limbs(4)}",
        f"moddown h10 h1 row={free} scratch=h10@{free + limbs(4)}",
        f"modup h10 h6 tbl=0x{conv:x} row={free} scratch=h6@{free + limbs(6)}",
        f"tqscale h10 h1 t={SCALE_T} row={free} scratch=h1@{free + limbs(4)}",
        # modup in the coefficient domain needs no scratch: its fields are ignored
        f"modup h12 h3 tbl=0x{conv1:x} row={free} scratch=h3@0",
        f"moddown h13 h1 row={free + limbs(4)} scratch=h12@{free + limbs(6)}",
        # a failed check poisons a resident destination
        f"moddown h2 h2 row={free}",
    ]
    await env.run(lines)
    await env.run(stores_of(env, [13, 7]))
    seen = sorted({r["detail"] for r in env.model.records if r["status"] == rm.INVALID})
    env.log.info("invalid reasons seen: %s", ", ".join(rm.DETAIL_NAMES[d] for d in seen))
    wanted = {rm.INV_HANDLE, rm.INV_SHAPE, rm.INV_LEVEL, rm.INV_T, rm.INV_ALIGN, rm.INV_REGION, rm.INV_OVERLAP}
    if not cfg.has_rescale:
        wanted.add(rm.INV_BUILD)
    missing = wanted - set(seen)
    if missing:
        raise TestFailure("the model raised none of " + ", ".join(rm.DETAIL_NAMES[d] for d in missing))


# -----------------------------------------------------------------------------
# OVERLAP of element-wise commands and transforms
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_overlap_elementwise(dut):
    env = await setup(dut)
    cfg = env.cfg
    params = env.make_params(10, 1, 0)
    rows = cfg.rows_per_limb(10)
    lines = [await basis(env, 0, params)]
    line, _, _ = await load_image(env, 1, 0, params, 1, 0, polys=2, eval_domain=True)
    lines.append(line)
    line, _, _ = await load_image(env, 2, 0, params, 1, 4 * rows, polys=2, eval_domain=True)
    lines.append(line)
    line, _, _ = await load_image(env, 7, 0, params, 1, rows, polys=2, eval_domain=True)
    lines.append(line)
    lines += [
        # shifted onto the first operand, onto the second, by a polynomial
        f"add h3 h1 h2 row={rows}",
        f"sub h3 h2 h1 row={rows}",
        f"mul h3 h2 h1 row={5 * rows}",
        f"mul h3 h1 h2 row={3 * rows}",
        f"mac h7 h1 h2",
        f"add h3 h1.1 h2.0 row={rows // 2}",
        f"add h3 h1.0 h2.0 row={4 * rows + rows // 2}",
        # exact in place is legal
        f"add h3 h1 h2 row={6 * rows}",
        "mac h3 h3 h2",
        "add h1 h1 h2",
        "sub h2 h1 h2",
        "mul h1 h1 h1",
        "add h1.1 h1.0 h2.0",
        "mac h1.1 h1.1 h1.0",
        # transforms into a separate destination
        f"intt h4 h1 row={rows}",
        f"intt h4 h1 row={8 * rows}",
        "ntt h4 h4",
        f"intt h5 h4 row={9 * rows}",
        f"intt h5 h4 row={12 * rows}",
        "ntt h3 h5 create=0",
        f"ntt h6 h5 row={13 * rows}",
    ]
    await env.run(lines)
    await env.run(stores_of(env, [1, 2, 3, 4, 5, 7]))
    overlaps = sum(1 for r in env.model.records if r["detail"] == rm.INV_OVERLAP)
    env.log.info("OVERLAP expected for %d commands", overlaps)


# -----------------------------------------------------------------------------
# N changes, different sets back to back
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_scale_n_changes(dut):
    env = await setup(dut)
    cfg = env.cfg
    small = scale_params(env, 10, seed=11)
    large = scale_params(env, 11, seed=12)
    runners = [ScaleRunner(env, small, 0), ScaleRunner(env, large, 1)]
    await env.run([runner.basis() for runner in runners])
    kinds = ["modup", "moddown", "tqscale"] + (["rescale"] if cfg.has_rescale else [])

    # each pair puts two scaling commands of different N next to each other in the ring
    for eval_domain in (False, True):
        for index, kind in enumerate(kinds):
            other = kinds[(index + 1) % len(kinds)]
            first = runners[0].prepare(kind, 2, 1, eval_domain, handles=(1, 2, 3),
                                       title=f"N change, {kind} then {other}")
            second = runners[1].prepare(other, 2, 1, eval_domain, handles=(4, 5, 6), base_row=first["end_row"],
                                        title=f"N change, {kind} then {other}")
            await env.submit([first["load"], second["load"]])
            await runners[0].submit_command(first)
            await runners[1].submit_command(second)
            await runners[0].submit_store(first)
            await runners[1].submit_store(second)
            await env.wait_retired()
            sequence = [runner.basis_line for runner in runners] + [first["load"], second["load"],
                                                                     first["command"], second["command"]]
            for runner, case in ((runners[0], first), (runners[1], second)):
                await runner.verify(case, sequence=sequence + ([case["store"]] if case["store"] else []))
    for runner in runners:
        for line in runner.tally.lines(f"N = 2^{runner.params.log_n}"):
            env.log.info(line)


@cocotb.test(**LONG)
async def test_scale_sets_64_cycles(dut):
    env = await setup(dut)
    cfg = env.cfg
    first = scale_params(env, 10, seed=13)
    second = scale_params(env, 11, seed=14)
    runner_a, runner_b = ScaleRunner(env, first, 0), ScaleRunner(env, second, 1)
    lines = [runner_a.basis(), runner_b.basis()]
    rows = Rows(cfg)
    line_a, _, _ = await load_image(env, 1, 0, first, 2, rows.take(2, 10))
    line_b, _, _ = await load_image(env, 2, 1, second, 2, rows.take(2, 11))
    line_c, _, _ = await load_image(env, 3, 1, second, 2, rows.take(2, 11))
    lines += [line_a, line_b, line_c]
    await env.run(lines)
    conv_a, _ = runner_a.conversion_table(2)
    conv_b, _ = runner_b.conversion_table(2)
    out_a = rows.take(2 + len(first.p), 10)
    out_b = rows.take(2 + len(second.p), 11)

    async def timed(commands):
        start = env.produced
        await env.run(commands)
        return [record_of(env, start + k) for k in range(len(commands))]

    modup_a = f"modup h4 h1 row={out_a} tbl=0x{conv_a:x}"
    modup_b = f"modup h5 h2 row={out_b} tbl=0x{conv_b:x}"
    alone = (await timed([modup_b]))[0]
    if alone is None or alone["status"] != rm.OK:
        raise TestFailure(f"modup alone on set 1: record {alone}\n{env.context(env.produced - 1)}")
    duration = alone["retire"] - alone["start"]
    shared = await timed([modup_a, modup_b])
    different = await timed([modup_a, "ntt h3"])
    slack = shared[1]["retire"] - shared[0]["retire"] - duration
    gap = different[1]["start"] - different[0]["start"]
    env.log.info("modup on two sets: retire(B) - retire(A) - d(B) = %d cycles (d(B) = %d)", slack, duration)
    env.log.info("modup and ntt on two sets: start(B) - start(A) = %d cycles", gap)
    problems = []
    if slack > 64:
        problems.append(f"shared unit: retire(B) - retire(A) - d(B) = {slack} > 64")
    if gap > 64:
        problems.append(f"different units: start gap {gap} > 64")
    if problems:
        raise TestFailure("\n".join(problems))


# -----------------------------------------------------------------------------
# Errors: table read, load feeding a moddown, scratchpad
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_modup_table_error(dut):
    env = await setup(dut, read_latency=30)
    cfg = env.cfg
    params = scale_params(env)
    runner = ScaleRunner(env, params)
    rows = Rows(cfg)
    lines = [runner.basis()]
    line, _, _ = await load_image(env, 1, 0, params, 2, rows.take(2, 10))
    lines.append(line)
    line, _, _ = await load_image(env, 2, 0, params, 2, rows.take(2, 10))
    lines.append(line)
    await env.run(lines)
    conv, size = runner.conversion_table(2)
    for port in ("ct", "key"):
        env.read_error(port, conv + 64 * 5, 64)
    limbs = 2 + len(params.p)
    dst = rows.take(limbs, 10)
    await env.run([f"modup h3 h1 row={dst} tbl=0x{conv:x}", "ntt h2",
                   f"add h4 h3 h3 row={rows.take(limbs, 10)}", store_line(env, 3), "intt h2"])
    env.clear_errors()
    await env.run(stores_of(env, [2]))
    statuses = [rm.STATUS_NAMES[r["status"]] for r in env.model.records[-6:]]
    env.log.info("modup with a table read error, ntt alongside, readers: %s", ", ".join(statuses))


@cocotb.test(**LONG)
async def test_moddown_load_error(dut):
    env = await setup(dut, read_latency=40)
    cfg = env.cfg
    params = scale_params(env)
    runner = ScaleRunner(env, params)
    rows = Rows(cfg)
    await env.run([runner.basis()])
    bad_line, _, bad_addr = await load_image(env, 1, 0, params, 2, rows.take(2 * (2 + len(params.p)), 10),
                                             polys=2, p_flag=True)
    good_line, _, _ = await load_image(env, 2, 0, params, 2, rows.take(2, 10))
    image_limbs = 2 * (2 + len(params.p))
    env.read_error("ct", bad_addr + (image_limbs // 2) * params.n * cfg.word_bytes + 64 * 3, 64)
    dst = rows.take(4, 10)
    lines = [bad_line, good_line, f"moddown h3 h1 row={dst} scratch=h8@{rows.take(6, 10)}", "ntt h2",
             f"add h4 h3 h3 row={rows.take(4, 10)}", store_line(env, 3)]
    await env.run(lines)
    env.clear_errors()
    await env.run(stores_of(env, [2]))


@cocotb.test(**LONG)
async def test_moddown_ecc_error(dut):
    env = await setup(dut)
    cfg = env.cfg
    params = scale_params(env)
    runner = ScaleRunner(env, params)
    rows = Rows(cfg)
    lines = [runner.basis()]
    line, _, _ = await load_image(env, 1, 0, params, 2, rows.take(2 + len(params.p), 10), eval_domain=True,
                                  p_flag=True)
    lines.append(line)
    line, _, _ = await load_image(env, 2, 0, params, 2, rows.take(2, 10))
    lines.append(line)
    await env.run(lines)

    # the store alongside only reads the scratchpad, so the armed error lands in the moddown's writes
    await env.write("ECC_INJECT", 2 | (1 << 8))
    dst = rows.take(2, 10)
    seq = env.produced
    await env.run([f"moddown h3 h1 row={dst} scratch=h8@{rows.take(2 + len(params.p), 10)}",
                   store_line(env, 2)], check=False)
    record = record_of(env, seq)
    uncorrected = await env.read("ECC_UNCORR")
    env.log.info("moddown with an injected double error: %s, ECC_UNCORR %d",
                 rm.STATUS_NAMES[record["status"]] if record and record["status"] < 6 else record, uncorrected)
    patch_status(env, seq, rm.ECC_ERROR)
    handle = env.model.handles[3]
    if handle is not None:
        handle.poison = [True] * 3
        env.model.spad.forget_rows(handle.base, handle.limbs * cfg.rows_per_limb(10))
    await env.check()
    await env.run([f"add h4 h3 h3 row={rows.take(2, 10)}", store_line(env, 3)])
    if uncorrected < 1:
        raise TestFailure(f"ECC_UNCORR {uncorrected} after the injected double error")


# -----------------------------------------------------------------------------
# Composite rescale: helpers
# -----------------------------------------------------------------------------

def composite_params(env, log_n=10, q_count=5, seed=61):
    """Q primes only, of mixed lengths, so the dropped products differ in size."""
    if env.cfg.word_bits == 64:
        bits = [60, 55, 58, 50, 59, 57, 60, 52, 56, 60, 54, 59, 58, 60, 53, 57][:q_count]
    else:
        bits = 31
    return rt.ParamSet.random(log_n, q_count, 0, bits=bits, word_bits=env.cfg.word_bits, seed=seed)


async def refused_without_rescale(env, runner):
    """On a build without rescale a composite rescale retires INVALID (BUILD); True when refused."""
    if env.cfg.has_rescale:
        return False
    level = len(runner.params.q)
    case = runner.prepare("rescale", level, 1, False, drop=level - 1, directed=False)
    await env.run([case["load"], case["command"]])
    record = env.model.records[-1]
    if (record["status"], record["detail"]) != (rm.INVALID, rm.INV_BUILD):
        raise TestFailure(f"composite rescale on {env.cfg.name}: the model expects {rm.record_text(record)}")
    env.log.info("composite rescale retires INVALID (BUILD) in %s", env.cfg.name)
    return True


def one_rounding(case, primes, drop):
    """Residues of round(x / product of the last drop primes), x from the case's source values."""
    divisor = rt.product(primes[-drop:])
    kept = primes[:len(primes) - drop]
    return [[[rm.round_div(x, divisor) % q for x in column] for q in kept] for column in case["values"]]


def stored_coefficients(env, runner, case):
    """The stored destination of a case, in the coefficient domain."""
    entry = case["entry"]
    image = env.get_image(case["store_addr"], case["polys"], len(entry["primes"]), runner.params.n)
    if case["eval"]:
        image = [[rm.ntt_inverse(limb, q, runner.psi(q)) for limb, q in zip(poly, entry["primes"])]
                 for poly in image]
    return image


def check_one_rounding(env, runner, case, drop, header):
    """Stored result against round(x / (q_{l-d} ... q_{l-1})) from the source integers alone."""
    primes = runner.params.q[:case["level"]]
    want = one_rounding(case, primes, drop)
    got = stored_coefficients(env, runner, case)
    for poly, (want_limbs, got_limbs) in enumerate(zip(want, got)):
        for limb, (w, g) in enumerate(zip(want_limbs, got_limbs)):
            if w != list(g):
                index = next(i for i, (a, b) in enumerate(zip(w, g)) if a != b)
                raise TestFailure(f"{header}: polynomial {poly} limb {limb} coefficient {index}: input x = "
                                  f"{case['values'][poly][index]}, one rounding gives {w[index]}, observed "
                                  f"{g[index]}")


def scratch_span(runner, case):
    return runner.scratch_limbs("rescale", case["level"], case["polys"], case["eval"],
                                max(case["drop"] or 1, 1)) * runner.rows_limb


# -----------------------------------------------------------------------------
# Composite rescale: d = 2, 3 and l - 1, both domains, 1 to 3 polynomials
# -----------------------------------------------------------------------------

# (d, l): d = 2 and d = 3 at the lowest level that allows them, d = l - 1 at the set's five primes
COMPOSITE_SHAPES = [(2, 3), (3, 4), (4, 5)]


@cocotb.test(**LONG)
async def test_rescale_composite_sweep(dut):
    env = await setup(dut)
    cfg = env.cfg
    params = composite_params(env)
    runner = ScaleRunner(env, params)
    await env.run([runner.basis()])
    if await refused_without_rescale(env, runner):
        return
    room = cfg.max_limbs(params.log_n)
    not_run = []
    for drop, level in COMPOSITE_SHAPES:
        for eval_domain in (False, True):
            for polys in (1, 2, 3):
                domain = "evaluation" if eval_domain else "coefficient"
                needed = runner.footprint("rescale", level, polys, eval_domain, drop)
                if needed > room:
                    not_run.append(f"d = {drop}, l = {level}, {polys} polynomials, {domain} domain: "
                                   f"{needed} limbs against the {room} of the scratchpad at N = 2^{params.log_n}")
                    continue
                title = f"composite rescale, d = {drop}"
                case = runner.prepare("rescale", level, polys, eval_domain, title=title, drop=drop)
                await env.submit([case["load"]])
                await runner.submit_command(case)
                await runner.submit_store(case)
                await env.wait_retired(max_cycles=2_000_000)
                await runner.verify(case)
                check_one_rounding(env, runner, case, drop, f"{title}, l = {level}, {polys} polynomials, {domain}")

    # drop 0 and drop 1 against the field left out, on one source
    for eval_domain in (False, True):
        base = runner.prepare("rescale", 3, 1, eval_domain, title="rescale, drop field left out, 0 and 1", drop=None)
        src, dst, scratch = base["handles"]
        cases = [base] + [dict(base, drop=drop, entry=None, store=None, tally=f"rescale/{max(drop, 1)}",
                               command=runner.command_line("rescale", dst, src, 3, base["dst_row"], scratch,
                                                           base["scratch_row"], drop))
                          for drop in (0, 1)]
        await env.submit([base["load"]])
        for case in cases:
            await runner.submit_command(case)
            await runner.submit_store(case)
        await env.wait_retired()
        sequence = [runner.basis_line, base["load"]]
        for case in cases:
            sequence += [case["command"], case["store"]]
        images = []
        for case in cases:
            await runner.verify(case, sequence=sequence)
            images.append(env.get_image(case["store_addr"], 1, 2, params.n))
        if not images[0] == images[1] == images[2]:
            raise TestFailure("rescale with drop 0 or 1 stored another image than with the field left out:\n"
                              + "\n".join(sequence))

    for line in runner.tally.lines(f"composite rescale {cfg.name}"):
        env.log.info(line)
    for line in not_run:
        env.log.info("not run, too large for the scratchpad: %s", line)


# -----------------------------------------------------------------------------
# Composite rescale: LEVEL, REGION and OVERLAP at the span of d
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_rescale_composite_checks(dut):
    env = await setup(dut)
    cfg = env.cfg
    params = composite_params(env, q_count=4, seed=62)
    runner = ScaleRunner(env, params)
    rows = cfg.rows_per_limb(10)
    limbs = lambda count: count * rows
    last = cfg.rows
    image = env.allocate(4 * params.n * 8)
    env.put_image(image, env.random_image(params, 4, 1))
    await env.run([runner.basis(),
                   f"load h1 0x{image:x} set=0 level=4 row={limbs(8)}",
                   f"load h2 0x{image:x} set=0 level=4 eval row={limbs(12)}"])

    # h1: 4 limbs at 8, coefficient domain; h2: 4 limbs at 12, evaluation domain; limbs from 16 free.
    # Each refused command comes before the accepted one on its destination, because a refused command
    # poisons a resident destination.
    free = limbs(16)
    dst_12, dst_15 = limbs(17), limbs(19)
    built = cfg.has_rescale
    refused = (rm.INVALID, rm.INV_BUILD)
    expected = [
        # LEVEL at d = l and d = 255; HANDLE comes first
        (f"rescale h10 h1 drop=4 row={free} scratch=h11@{limbs(20)}", (rm.INVALID, rm.INV_LEVEL)),
        (f"rescale h10 h1 drop=255 row={free} scratch=h11@{limbs(20)}", (rm.INVALID, rm.INV_LEVEL)),
        (f"rescale h10 h9 drop=255 row={free} scratch=h11@{limbs(20)}", (rm.INVALID, rm.INV_HANDLE)),
        # d = l - 1 with the scratch region ending at the last row (coefficient domain: l + d - 2 = 5 limbs)
        (f"rescale h10 h1 drop=3 row={free} scratch=h11@{last - limbs(4)}", (rm.INVALID, rm.INV_REGION)),
        (f"rescale h10 h1 drop=3 row={free} scratch=h11@{last - limbs(5)}", (rm.OK, 0)),
        (f"rescale h14 h1 drop=3 row={last - limbs(1) + 1} scratch=h11@{limbs(20)}",
         (rm.INVALID, rm.INV_REGION)),
        # evaluation domain, d = 2: l + d - 1 = 5 limbs
        (f"rescale h12 h2 drop=2 row={dst_12} scratch=h13@{last - limbs(4)}", (rm.INVALID, rm.INV_REGION)),
        (f"rescale h12 h2 drop=2 row={dst_12} scratch=h13@{last - limbs(5)}", (rm.OK, 0)),
        # scratch before src: 3 limbs at d = 1 end where src begins, 5 limbs at d = 3 reach into it
        (f"rescale h15 h1 drop=3 row={dst_15} scratch=h11@{limbs(5)}", (rm.INVALID, rm.INV_OVERLAP)),
        (f"rescale h15 h1 row={dst_15} scratch=h11@{limbs(5)}", (rm.OK, 0)),
        # scratch before dst: 4 limbs at d = 1 end where dst begins, 5 limbs at d = 2 reach into it
        (f"rescale h16 h2 drop=2 row={limbs(26)} scratch=h13@{limbs(22)}", (rm.INVALID, rm.INV_OVERLAP)),
        (f"rescale h16 h2 row={limbs(26)} scratch=h13@{limbs(22)}", (rm.OK, 0)),
        # the scratch handle names src or dst
        (f"rescale h17 h1 drop=2 row={free} scratch=h1@{limbs(20)}", (rm.INVALID, rm.INV_OVERLAP)),
        (f"rescale h17 h1 drop=2 row={free} scratch=h17@{limbs(20)}", (rm.INVALID, rm.INV_OVERLAP)),
        # a failed check poisons the resident destination h10
        (f"rescale h10 h1 drop=4 row={free} scratch=h11@{limbs(20)}", (rm.INVALID, rm.INV_LEVEL)),
    ]
    if not built:
        expected = [(line, refused if " h9 " not in line else want) for line, want in expected]
    first = env.produced
    lines = [line for line, _ in expected]
    await env.run(lines)

    # the detail of every record, against the specification as well as the model
    problems = []
    for offset, (line, want) in enumerate(expected):
        record = record_of(env, first + offset)
        got = None if record is None else (record["status"], record["detail"])
        if got != want:
            text = "no record" if record is None else rm.record_text(record)
            problems.append(f"#{first + offset} {line}: expected {rm.STATUS_NAMES[want[0]]} "
                            f"{rm.DETAIL_NAMES.get(want[1], '')}, observed {text}")
        else:
            env.log.info("#%d %s: %s", first + offset, line, rm.record_text(record))
    if problems:
        raise TestFailure("\n".join(problems))
    if not built:
        return

    # the accepted commands wrote exact results; h10 is poisoned by the last check
    await env.run(stores_of(env, [10, 12, 15, 16]))
    statuses = [rm.STATUS_NAMES[r["status"]] for r in env.model.records[-4:]]
    if statuses != ["POISONED", "OK", "OK", "OK"]:
        raise TestFailure(f"stores of h10, h12, h15 and h16: {statuses}, expected POISONED, OK, OK, OK")
    for handle, level in ((12, 2), (15, 3), (16, 3)):
        if env.model.handles[handle].level != level:
            raise TestFailure(f"h{handle} at level {env.model.handles[handle].level}, expected {level}")


# -----------------------------------------------------------------------------
# Composite rescale: a basis of another set behind the program
# -----------------------------------------------------------------------------

def table_read_span(env, since):
    """Port cycles of the first table read request and of the last table read beat after since."""
    requests = [cycle for cycle, ident, _, _ in env.key.ar_log if ident == 2 and cycle >= since]
    beats = [cycle for kind, ident, cycle in env.key.beat_log if kind == "r" and ident == 2 and cycle >= since]
    if not requests or not beats:
        raise TestFailure(f"no table read on key after port cycle {since}")
    return requests[0], beats[-1]


def composite_pushes(polys, level, drop):
    """Lane micro-operations of the single-prime program (INTT 1, NTT m, SMUL m) over d passes."""
    return polys * sum(2 * m + 1 for m in range(level - drop, level))


@cocotb.test(**LONG)
async def test_rescale_composite_basis_64(dut):
    env = await setup(dut)
    cfg = env.cfg
    params = composite_params(env, q_count=min(12, cfg.limbs_max), seed=63)
    runner = ScaleRunner(env, params)
    other = ScaleRunner(env, scale_params(env, 11, seed=64), 1)
    await env.run([runner.basis()])
    if await refused_without_rescale(env, runner):
        return

    # the longest program that fits at N = 2^10: evaluation domain and d = l - 1
    room = cfg.max_limbs(params.log_n)
    shapes = [(composite_pushes(polys, level, level - 1), polys, level)
              for polys in (1, 2, 3) for level in range(2, len(params.q) + 1)
              if runner.footprint("rescale", level, polys, True, level - 1) <= room]
    pushes, polys, level = max(shapes)
    drop = level - 1
    depth = 1 << (6 * cfg.limbs_max + 3 - 1).bit_length()
    env.log.info("composite rescale of %d polynomial(s) at level %d with d = %d: %d lane micro-operations by "
                 "the single-prime step list, lane queue of %d", polys, level, drop, pushes, depth)
    case = runner.prepare("rescale", level, polys, True, title="composite rescale, then basis of set 1",
                          drop=drop)
    await env.run([case["load"]])

    # The basis retires behind the rescale in ring order, so its own end is taken at the key port: the
    # last beat of its table read (ID 2), in port cycles, against the same run of the basis alone.
    env.key.beat_log = []
    mark = env.key.cycle
    seq = env.produced
    await env.run([other.basis()])
    alone = record_of(env, seq)
    first_alone, last_alone = table_read_span(env, mark)

    mark = env.key.cycle
    seq = env.produced
    await runner.submit_command(case)
    await env.submit([other.basis_line])
    await runner.submit_store(case)
    await env.wait_retired(max_cycles=2_000_000)
    first_pair, last_pair = table_read_span(env, mark)
    env.key.beat_log = None
    await runner.verify(case, sequence=[runner.basis_line, case["load"], other.basis_line, case["command"],
                                        other.basis_line, case["store"]])
    rescale, basis_b = record_of(env, seq), record_of(env, seq + 1)

    # record times and port cycles count the same clock, so their offset cancels in each difference
    took_alone = last_alone - first_alone
    slack = (last_pair - last_alone) - ((rescale["start"] - alone["start"]) & 0xFFFFFFFF)
    delay = (first_pair - first_alone) - ((basis_b["start"] - alone["start"]) & 0xFFFFFFFF)
    gap = (basis_b["start"] - rescale["start"]) & 0xFFFFFFFF
    env.log.info("; ".join(timing_text(env, [seq, seq + 1])))
    env.log.info("basis alone: table read over %d cycles; behind the rescale: end of its table read - "
                 "start(rescale) exceeds the basis alone by %d cycles, first table read %d cycles later after "
                 "its issue than alone, start(basis) - start(rescale) = %d", took_alone, slack, delay, gap)
    problems = []
    if slack > 64:
        problems.append(f"the basis ends {slack} cycles later after the rescale's start than it takes alone")
    if gap > 64:
        problems.append(f"start(basis) - start(rescale) = {gap} > 64")
    if problems:
        raise TestFailure("basis of set 1 behind a composite rescale on set 0:\n" + "\n".join(problems) + "\n"
                          + "\n".join(timing_text(env, [seq, seq + 1])))


# -----------------------------------------------------------------------------
# Composite rescale: N changes, and a rescale of the result
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_rescale_composite_n_changes(dut):
    env = await setup(dut)
    small = composite_params(env, 10, 4, seed=65)
    large = composite_params(env, 11, 4, seed=66)
    runners = [ScaleRunner(env, small, 0), ScaleRunner(env, large, 1)]
    await env.run([runner.basis() for runner in runners])
    if await refused_without_rescale(env, runners[0]):
        return

    # two composite rescales of different N next to each other in the ring
    for eval_domain in (False, True):
        title = "composite rescale on N = 2^10, then on N = 2^11"
        first = runners[0].prepare("rescale", 4, 1, eval_domain, handles=(1, 2, 3), title=title, drop=2)
        second = runners[1].prepare("rescale", 3 if eval_domain else 4, 1, eval_domain, handles=(4, 5, 6),
                                    base_row=first["end_row"], title=title, drop=2 if eval_domain else 3)
        await env.submit([first["load"], second["load"]])
        await runners[0].submit_command(first)
        await runners[1].submit_command(second)
        await runners[0].submit_store(first)
        await runners[1].submit_store(second)
        await env.wait_retired(max_cycles=2_000_000)
        sequence = [runner.basis_line for runner in runners] + [first["load"], second["load"], first["command"],
                                                                 second["command"]]
        for runner, case in ((runners[0], first), (runners[1], second)):
            await runner.verify(case, sequence=sequence + [case["store"]])

    # a plain rescale of the result at its new level equals one rounding by all d + 1 primes
    for runner, eval_domain in ((runners[0], False), (runners[1], True)):
        rows = runner.rows_limb
        title = f"composite rescale, then rescale of its result, N = 2^{runner.params.log_n}"
        first = runner.prepare("rescale", 4, 1, eval_domain, handles=(1, 2, 3), title=title, drop=2)
        scratch_row = first["end_row"] + rows
        chained = dict(first, level=2, drop=None, tally="chained", dst=7, entry=None,
                       store=None, values=[], labels={},
                       command=runner.command_line("rescale", 7, 2, 2, first["end_row"], 8, scratch_row))
        await env.submit([first["load"]])
        await runner.submit_command(first)
        await runner.submit_command(chained)
        await runner.submit_store(first)
        await runner.submit_store(chained)
        await env.wait_retired(max_cycles=2_000_000)
        sequence = [runner.basis_line, first["load"], first["command"], chained["command"]]
        await runner.verify(first, sequence=sequence + [first["store"]])
        chained["values"] = [result.values for result in first["entry"]["results"]]
        await runner.verify(chained, sequence=sequence + [chained["store"]])
        check_one_rounding(env, runner, dict(chained, level=4, values=first["values"]), 3, title)
        env.log.info("%s: %s", title, "; ".join(timing_text(env, [env.produced - 4, env.produced - 3])))
    for runner in runners:
        for line in runner.tally.lines(f"N = 2^{runner.params.log_n}"):
            env.log.info(line)


# -----------------------------------------------------------------------------
# Composite rescale: an uncorrectable scratchpad word written by the rescale
# -----------------------------------------------------------------------------

ECC_BANK = 1
ECC_SHARES = (0.0, 0.3, 0.6, 0.9, 0.97, 0.99)


def uncorrectable_rows(env, bank):
    """Rows whose word in bank holds a codeword with a nonzero syndrome."""
    backdoor = env.rows.backdoor
    if not backdoor.ready:
        raise TestFailure(f"scratchpad backdoor unavailable: {backdoor.error or 'banks missing'}")
    found = []
    for row in range(env.cfg.rows):
        word = backdoor.read(bank, row)
        if word is None:
            continue
        for half in range(2):
            codeword = word >> (72 * half)
            data, check = codeword & ((1 << 64) - 1), (codeword >> 64) & 0xFF
            if ecc_check(data) != check:
                found.append(row)
                break
    return found


def region_of(row, regions):
    for name, (start, span) in regions.items():
        if start <= row < start + span:
            return name
    return "outside every region of the rescale"


@cocotb.test(**LONG)
async def test_rescale_composite_ecc(dut):
    env = await setup(dut)
    cfg = env.cfg
    params = composite_params(env, q_count=4, seed=67)
    runner = ScaleRunner(env, params)
    await env.run([runner.basis()])
    if await refused_without_rescale(env, runner):
        return
    level, drop = 4, 3

    def prepared(title):
        return runner.prepare("rescale", level, 1, True, title=title, drop=drop, directed=False)

    seq = env.produced
    await runner.case("rescale", level, 1, True, title="composite rescale alone", drop=drop, directed=False)
    alone = record_of(env, seq + 1)
    duration = (alone["retire"] - alone["start"]) & 0xFFFFFFFF

    texts = [f"rescale alone {duration} cycles"]
    hits = []
    for share in ECC_SHARES:
        case = prepared(f"composite rescale, double error armed at {share:.2f} of its time")
        rows = runner.rows_limb
        regions = {"dst": (case["dst_row"], (level - drop) * rows), "scratch": (case["scratch_row"],
                                                                              scratch_span(runner, case)),
                   "src": (case["dst_row"] - level * rows, level * rows)}
        await env.run([case["load"]])
        await env.write("ECC_UNCORR", 0)
        seq = env.produced
        await runner.submit_command(case)
        if share:
            await ClockCycles(dut.clk_i, int(duration * share))
        await env.write("ECC_INJECT", 2 | (ECC_BANK << 8))
        await env.wait_retired()
        used = not (await env.read("ECC_INJECT")) & 2
        await env.write("ECC_INJECT", 0)
        uncorrected = await env.read("ECC_UNCORR")
        record = record_of(env, seq)
        status = record["status"] if record else None
        name = rm.STATUS_NAMES[status] if status is not None and status < len(rm.STATUS_NAMES) else str(status)
        rows_hit = uncorrectable_rows(env, ECC_BANK)
        where = [f"row {row} ({region_of(row, regions)})" for row in rows_hit]
        header = (f"armed at {share:.2f}: rescale {name}, ECC_UNCORR {uncorrected}, bank {ECC_BANK} word with "
                  f"the error: {', '.join(where) or 'none left'}")
        env.log.info("%s", header)
        sequence = "\n".join(["commands:", runner.basis_line, case["load"], case["command"],
                              f"ECC_INJECT = 0x{2 | (ECC_BANK << 8):x} written after {int(duration * share)} "
                              "cycles"])

        # status and counter
        if status not in (rm.OK, rm.ECC_ERROR):
            raise TestFailure(f"{header}: expected OK or ECC_ERROR\n{sequence}")
        if (status == rm.ECC_ERROR) != (uncorrected > 0):
            raise TestFailure(f"{header}: ECC_ERROR must go with an uncorrectable read counted in ECC_UNCORR\n"
                              f"{sequence}")
        if not used:
            if status != rm.OK:
                raise TestFailure(f"{header}: no write took the armed error\n{sequence}")
            await runner.submit_store(case)
            await env.wait_retired()
            await runner.verify(case)
            texts.append(f"armed at {share:.2f}: no write took the error, rescale OK")
            continue
        outside = [row for row in rows_hit if region_of(row, regions) not in ("dst", "scratch")]
        if outside:
            raise TestFailure(f"{header}: the only command in flight wrote the error outside its dst and scratch"
                              f"\n{sequence}")

        # poison and the scratch handle
        if status == rm.ECC_ERROR:
            patch_status(env, seq, rm.ECC_ERROR)
            handle = env.model.handles[case["dst"]]
            handle.poison = [True] * 3
            env.model.spad.forget_rows(handle.base, handle.limbs * rows)
        await env.check()
        await env.run([store_line(env, case["dst"]), f"ntt h{case['handles'][2]}"], check=False)
        stored = record_of(env, env.produced - 2)
        in_dst = any(region_of(row, regions) == "dst" for row in rows_hit)
        if status == rm.OK and in_dst:
            # the store reads the word the rescale left behind
            if stored["status"] != rm.ECC_ERROR:
                raise TestFailure(f"{header}: store of dst over the uncorrectable word retired "
                                  f"{rm.record_text(stored)}, expected ECC_ERROR\n{sequence}")
            patch_status(env, env.produced - 2, rm.ECC_ERROR)
            text = env.model.history[-2]["text"]
            addr = int(text.split()[2], 16)
            env.model.ct.mark_unknown(addr, env.model.image_size(case["dst"]))
        await env.check()
        await env.write("IRQ_STATUS", 0x7)
        hits.append((share, name, tuple(region_of(row, regions) for row in rows_hit)))
        texts.append(f"armed at {share:.2f}: {name}, error left in {', '.join(where) or 'no word'}, store of dst "
                     f"{rm.STATUS_NAMES[record_of(env, env.produced - 2)['status']]}")

    # the block goes on: the same rescale retires OK and exact
    await runner.case("rescale", level, 1, True, title="composite rescale after the errors", drop=drop)
    env.log.info("%s", "; ".join(texts))
    if not hits:
        raise TestFailure("no trial put the armed error into a write of the rescale: " + "; ".join(texts))


# -----------------------------------------------------------------------------
# Performance counter
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_perf_bconv_busy(dut):
    env = await setup(dut)
    params = scale_params(env)
    runner = ScaleRunner(env, params)
    rows = Rows(env.cfg)
    lines = [runner.basis()]
    line, _, _ = await load_image(env, 1, 0, params, 2, rows.take(2, 10), eval_domain=True)
    lines.append(line)
    await env.run(lines)
    conv, _ = runner.conversion_table(2)
    await env.write("PERF_CTRL", 1)
    idle = await env.read64("PERF_BCONV_BUSY")
    seq = env.produced
    dst = rows.take(2 + len(params.p), 10)
    await env.run([f"modup h2 h1 row={dst} tbl=0x{conv:x} scratch=h3@{rows.take(2, 10)}"])
    busy = await env.read64("PERF_BCONV_BUSY")
    cycles = await env.read64("PERF_CYCLES")
    record = record_of(env, seq)
    elapsed = record["retire"] - record["start"]
    await ClockCycles(dut.clk_i, 200)
    after = await env.read64("PERF_BCONV_BUSY")
    env.log.info("PERF_BCONV_BUSY: %d before, %d after the modup (%d cycles start to retire), %d after 200 "
                 "idle cycles, PERF_CYCLES %d", idle, busy, elapsed, after, cycles)
    problems = []
    if idle != 0:
        problems.append(f"PERF_BCONV_BUSY {idle} right after PERF_CTRL.CLEAR with no conversion")
    if not 0 < busy <= elapsed:
        problems.append(f"PERF_BCONV_BUSY {busy} for a modup of {elapsed} cycles")
    if after != busy:
        problems.append(f"PERF_BCONV_BUSY moved from {busy} to {after} while idle")
    if problems:
        raise TestFailure("\n".join(problems))
