# =============================================================================
# test_queues.py : full queues, port stalls and held credits
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

import rp_ksw_cases as kc
import rp_model as rm
from rp_env import TestFailure
from test_ksw import run as run_ksw
from test_ksw import setup as setup_ksw
from test_top import LONG, Rows, basis, load_image, setup, store_line

STALL = 3000


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

async def resident(env, count, log_n=10, level=2, polys=2, eval_domain=False):
    """A set and count handles h1..h<count> loaded and retired, with their rows."""
    params = env.make_params(log_n, level, 0)
    rows = Rows(env.cfg)
    lines = [await basis(env, 0, params)]
    for handle in range(1, count + 1):
        line, _, _ = await load_image(env, handle, 0, params, level, rows.take(polys * level, log_n),
                                      polys=polys, eval_domain=eval_domain)
        lines.append(line)
    await env.run(lines)
    return params, rows


async def hold(env, port, channels, cycles):
    port.held |= set(channels)
    await ClockCycles(env.dut.clk_i, cycles)
    port.held -= set(channels)


# -----------------------------------------------------------------------------
# ct port stalls
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_write_stall(dut):
    """Stores of a 16-limb handle and the records of short commands behind a ct port that takes no write."""
    env = await setup(dut, log_size=8)
    log_n, level = 10, env.cfg.limbs_max
    params, rows = await resident(env, 1, log_n, level, polys=1)

    # eight stores hold more limbs than the ct queue and the port take together
    stores = [store_line(env, 1) for _ in range(8)] + ["fence"] * 24
    for channels in (("aw", "w"), ("w",)):
        env.ct.held |= set(channels)
        await env.submit(stores)
        await ClockCycles(dut.clk_i, STALL)
        env.ct.held -= set(channels)
        await env.wait_retired()
        await env.check()

    # records of commands without ct traffic wait for AW
    short = [f"add h2 h1 h1 row={rows.take(level, log_n)}"] + ["fence", "sub h2 h2 h1"] * 12
    env.ct.held.add("aw")
    await env.submit(short)
    await ClockCycles(dut.clk_i, STALL)
    env.ct.held.discard("aw")
    await env.wait_retired()
    await env.check()
    await env.run([store_line(env, 2)])


@cocotb.test(**LONG)
async def test_read_stall(dut):
    """A load and stores behind it with the ct read data withheld, then ARREADY held, then W held."""
    env = await setup(dut, log_size=8)
    log_n, level = 10, env.cfg.limbs_max
    params, rows = await resident(env, 1, log_n, level, polys=1)
    target = rows.take(level, log_n)

    # With W held, a store ahead of the load keeps the load's completions waiting.
    for channels in (("r",), ("ar",), ("w",)):
        line, _, _ = await load_image(env, 2, 0, params, level, target)
        stores = [store_line(env, 1) for _ in range(7 if channels != ("w",) else 1)]
        lines = ([line] + stores if channels != ("w",) else stores + [line]) + ["fence"] * 24
        # the descriptors are fetched, then the data reads meet the hold
        reads = len(env.ct.ar_log)
        await env.submit(lines)
        for _ in range(2000):
            if any(entry[1] == 0 for entry in env.ct.ar_log[reads:]):
                break
            await ClockCycles(dut.clk_i, 1)
        await hold(env, env.ct, channels, STALL)
        await env.wait_retired()
        await env.check()
    await env.run([store_line(env, 2)])


# -----------------------------------------------------------------------------
# Ring bursts and a busy lane array
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_short_command_burst(dut):
    """Four transforms of a 32-limb handle in flight, then 40 short commands written at once."""
    env = await setup(dut, log_size=8)
    cfg = env.cfg
    log_n, level, wide = 10, cfg.limbs_max, 2 if cfg.rows >= 4096 else 1
    small = env.make_params(log_n, 2, 0)
    large = env.make_params(log_n, level, 0)
    rows = Rows(cfg)
    lines = [await basis(env, 0, small), await basis(env, 1, large)]
    line, _, _ = await load_image(env, 20, 1, large, level, rows.take(wide * level, log_n), polys=wide)
    lines.append(line)
    for handle in (1, 2):
        line, _, _ = await load_image(env, handle, 0, small, 2, rows.take(4, log_n), polys=2, eval_domain=True)
        lines.append(line)
    await env.run(lines)

    # Transforms of one handle issue together and fill the lane queue; sub and add in the
    # evaluation domain wait behind them.
    burst = ["ntt h20", "intt h20"] * 2
    burst += [f"add h3 h1 h2 row={rows.take(4, log_n)}", f"sub h4 h1 h2 row={rows.take(4, log_n)}"]
    pattern = ["sub h3 h3 h1", "add h4 h4 h2", "fence", "sub h4 h4 h3"]
    burst += [pattern[index % len(pattern)] for index in range(40)]
    burst += [store_line(env, 3), store_line(env, 4), store_line(env, 20)]
    await env.run(burst, max_cycles=400_000)


# -----------------------------------------------------------------------------
# Register port
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_csr_backpressure(dut):
    """Reads and writes of the register port with RREADY and BREADY held low."""
    env = await setup(dut)
    read_if, write_if = env.csr.read_if, env.csr.write_if
    read_if.r_channel.pause = True
    write_if.b_channel.pause = True
    reads = [cocotb.start_soon(env.read("ID")) for _ in range(4)]
    writes = [cocotb.start_soon(env.write("IRQ_THRESH", value)) for value in (3, 5, 7, 9)]
    await ClockCycles(dut.clk_i, 200)
    read_if.r_channel.pause = False
    write_if.b_channel.pause = False
    values = [await task for task in reads]
    for task in writes:
        await task
    problems = [f"ID read 0x{value:x}, expected 0x{rm.ID_VALUE:x}" for value in values if value != rm.ID_VALUE]
    thresh = await env.read("IRQ_THRESH")
    if thresh != 9:
        problems.append(f"IRQ_THRESH {thresh} after the held writes, expected 9")
    await env.write("IRQ_THRESH", 0)
    if problems:
        raise TestFailure("\n".join(problems))


# -----------------------------------------------------------------------------
# Key switching
# -----------------------------------------------------------------------------

async def case_ecc_before_stream(env, seed=12):
    """A double error armed before the ksw is queued, so it lands in a row that the ksw writes."""
    cfg = env.cfg
    level = 2
    params = kc.toy_params(cfg, 10, 3, seed=seed)
    runner = kc.KswRunner(env, params, seed=seed)
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    src, dst, scratch, _ = kc.plan(cfg, 10, level, len(params.p), 2, 1, 1)
    await env.run([runner.basis(), runner.load(1, runner.encrypt(s, runner.message(), level), level, src)])
    await env.write("ECC_INJECT", 2 | (1 << 8))
    seq = env.produced
    await env.submit([runner.ksw(2, 1, key, 1, 1, dst, 3, scratch)])
    await env.wait_retired()
    record = kc.record_of(env, seq)
    observed = rm.STATUS_NAMES[record["status"]] if record and record["status"] < 6 else record
    if observed != "ECC_ERROR":
        raise kc.CaseFailure(f"ksw after a double error armed before it: {observed}, expected ECC_ERROR")
    env.patch(seq, rm.ECC_ERROR)
    handle = env.model.handles[2]
    if handle is not None:
        handle.poison = [True] * 3
        env.model.spad.forget_rows(handle.base, 2 * level * cfg.rows_per_limb(10))
    await env.check()
    return f"ksw with a double error armed before its key stream: {observed}"


async def case_digit_table_error(env, seed=13):
    """A read error on the digit-constant table of the key."""
    cfg = env.cfg
    level = 2
    params = kc.toy_params(cfg, 10, 3, seed=seed)
    runner = kc.KswRunner(env, params, seed=seed)
    s, target = runner.secret(), runner.secret()
    key = runner.key(s, target, 3)
    src, dst, scratch, _ = kc.plan(cfg, 10, level, len(params.p), 2, 1, 1)
    await env.run([runner.basis(), runner.load(1, runner.encrypt(s, runner.message(), level), level, src)])
    env.read_error("key", key.table_addr, key.sizes()["table"])
    seq = env.produced
    await env.run([runner.ksw(2, 1, key, 1, 1, dst, 3, scratch)])
    env.clear_errors()
    record = env.model.records[seq]
    if record["status"] != rm.MEM_ERROR:
        raise kc.CaseFailure(f"the model expects {rm.record_text(record)}; the error missed the digit table")
    return "digit table SLVERR: " + rm.record_text(record)


@cocotb.test(**LONG)
async def test_ksw_ecc_before_stream(dut):
    await run_ksw(dut, case_ecc_before_stream)


@cocotb.test(**LONG)
async def test_ksw_digit_table_error(dut):
    await run_ksw(dut, case_digit_table_error)


@cocotb.test(**LONG)
async def test_ksw_key_stalls(dut):
    """A ksw with w = 1 while the key port withholds its read data in long stretches."""
    env = await setup_ksw(dut)

    async def stalls():
        while True:
            await hold(env, env.key, ("r",), 400)
            await ClockCycles(dut.clk_i, 300)

    task = cocotb.start_soon(stalls())
    text = await kc.case_small_window(env, 1)
    task.cancel()
    env.log.info("%s", text)
