# =============================================================================
# test_part.py : partitioned sets on a ring of tiles
# =============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer

import rp_model as rm
import rp_part as rpp
import rp_tables as rt
from rp_env import TestFailure, watchdog
from rp_part_env import PartEnv, Rows

LONG = dict(timeout_time=400, timeout_unit="ms")
WATCHDOG = 3_000_000
BITS_W64 = [60, 55, 58, 50, 59, 57, 60, 52, 56, 60, 54, 59, 58, 60, 53, 57]


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

async def setup(dut, link=True, seq_base=0x0100, seed=1, **memory):
    env = PartEnv(dut, seed=seed)
    await env.start()
    cocotb.start_soon(watchdog(dut, WATCHDOG, f"partitioned sets, T = {env.count}"))
    for tile in env.tiles:
        for port in (tile.ct, tile.key):
            for key, value in memory.items():
                setattr(port, key, value)
    await env.setup_rings()
    if link:
        await env.link_start(seq_base)
    return env


def make_params(env, q_count, p_count=0, a_count=0, seed=1, log_n=10):
    if env.cfg.word_bits == 64:
        bits = BITS_W64[:q_count] + [60] * (p_count + a_count)
    else:
        bits = 31
    return rt.ParamSet.random(log_n, q_count, p_count, bits=bits, word_bits=env.cfg.word_bits, seed=seed,
                              a_count=a_count)


def need_tiles(env, *counts):
    if env.count not in counts:
        raise TestFailure(f"this case runs at T = {', '.join(map(str, counts))}; the testbench has {env.count} "
                          "tiles (make passes TILES and RP_TILES from the case name)")


def need_rescale(env):
    if not env.cfg.has_rescale:
        raise TestFailure(f"rescale is not built in {env.cfg.name}; the case runs on W64 only")


def expect_all(env, seq, status, detail=0, what=""):
    """Every tile's record of descriptor seq has the status; a list of problems."""
    problems = []
    for tile, record in enumerate(env.records(seq)):
        if record is None:
            problems.append(f"{what}: tile {tile} wrote no record #{seq}")
        elif (record["status"], record["detail"]) != (status, detail):
            problems.append(f"{what}: tile {tile} {rpp.record_text(record)}, expected "
                            f"{rpp.status_name(status)}" + (f"/{rm.DETAIL_NAMES[detail]}" if detail else ""))
    return problems


def fail_if(problems):
    if problems:
        raise TestFailure("\n".join(problems))


async def read_all(env, name):
    return [await tile.read(rpp.REG[name]) for tile in env.tiles]


async def read64(tile, name):
    low = await tile.read(rpp.REG[name])
    high = await tile.read(rpp.REG[name] + 4)
    return low | (high << 32)


def load_line(env, handle, addr, level, polys, row, eval_domain=False, p_flag=False):
    flags = ("eval" if eval_domain else "coef") + (" p" if p_flag else "")
    return f"load h{handle} 0x{addr:x} set=0 level={level} polys={polys} {flags} row={row}"


def eval_image(env, image, level):
    params = env.params
    return [[rm.ntt_forward(limb, q, params.psi[i]) for i, (limb, q) in enumerate(zip(poly, params.q[:level]))]
            for poly in image]


async def store_and_compare(env, handles):
    """Store each handle on every tile; model check, then the one-tile reference per own limb."""
    stores = []
    for number in handles:
        addr = env.store_addr(number)
        stores.append((number, addr))
    await env.run([f"store h{number} 0x{addr:x}" for number, addr in stores])
    problems = []
    for number, addr in stores:
        problems += env.compare_with_reference(number, addr)
    fail_if(problems)


# -----------------------------------------------------------------------------
# Link start, registers and sequence numbers
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_link_start(dut):
    env = await setup(dut, link=False)
    problems = []

    # reset values and the registers of a tile that is not in a ring
    for tile in env.tiles:
        for name, value in (("VERSION", 0x00010300), ("TILE", 0), ("LINK_CTRL", 0), ("LINK_STATUS", 0),
                            ("SEQ_BASE", 0), ("HALT_AT", 0)):
            got = await tile.read(rpp.REG[name])
            if got != value:
                problems.append(f"tile {tile.tile}: {name} 0x{got:x} at reset, expected 0x{value:x}")
        if await read64(tile, "PERF_LINK_BUSY"):
            problems.append(f"tile {tile.tile}: PERF_LINK_BUSY not 0 at reset")
    for tile in env.tiles:
        await tile.write(rpp.REG["TILE"], tile.tile | (1 << 8))
        await tile.write(rpp.REG["LINK_CTRL"], 1)
        await tile.write(rpp.REG["TILE"], 5 | (3 << 8))
        got = await tile.read(rpp.REG["TILE"])
        if got != tile.tile | (1 << 8):
            problems.append(f"tile {tile.tile}: TILE 0x{got:x} after a write with LINK_CTRL.ENABLE set")

    # one tile each: a set that is not partitioned runs as on a single block, and the link stays unused
    params = make_params(env, 3, 1)
    env.params, env.shares = params, rpp.Shares(3, 1, (0,), (0,))
    for tile in env.tiles:
        tile.poke("key", 0, params.to_bytes())
    rows = Rows(env.cfg)
    image = env.random_image(3, 2, True)
    addr = env.allocate(2 * 4 * params.n * env.cfg.word_bytes)
    for tile in env.tiles:
        tile.put_image(addr, image)
    lines = ["basis 0 tbl=0x0", load_line(env, 1, addr, 3, 2, rows.take(8, 10), p_flag=True),
             "ntt h1", f"mul h2 h1 h1 row={rows.take(8, 10)}", "intt h2"]
    await env.run(lines, reference=False)
    await env.run([f"store h2 0x{env.allocate(1 << 16):x}"], reference=False)
    await ClockCycles(dut.clk_i, 64)
    if any(env.monitor.seen_up) or any(env.monitor.busy):
        problems.append(f"link driven by a tile with TILE.COUNT 1: up seen {env.monitor.seen_up}, "
                        f"flits {env.monitor.busy}")
    for tile in env.tiles:
        status = await tile.read(rpp.REG["LINK_STATUS"])
        if status:
            problems.append(f"tile {tile.tile}: LINK_STATUS 0x{status:x} with TILE.COUNT 1")
        for name in ("SET_VALID", "STATUS"):
            got = await tile.read(name)
            want = tile.model.read_reg(rm.REG[name]) if name == "SET_VALID" else tile.model.status_word()
            if got & 0xFF != want:
                problems.append(f"tile {tile.tile}: {name} 0x{got:x}, expected 0x{want:x}")
    fail_if(problems)

    # the ring: disable, write TILE and SEQ_BASE, enable everywhere, UP on every tile
    await env.write_all("LINK_CTRL", 0)
    base = 0xFFFE
    await env.link_start(base)
    values = await read_all(env, "SEQ_NEXT")
    if values != [base] * env.count:
        problems.append(f"SEQ_NEXT {values} after the start, expected {base:#x} on every tile")
    values = await read_all(env, "TILE")
    if values != [t | (env.count << 8) for t in range(env.count)]:
        problems.append(f"TILE {values}")

    # commands: SEQ_NEXT counts every descriptor and wraps at 2^16
    shares = rpp.Shares.of([1] * (env.count - 1) + [2])
    params = make_params(env, env.count + 1)
    before = [await read64(tile, "PERF_LINK_BUSY") for tile in env.tiles]
    flits = list(env.monitor.busy)
    lines = [env.put_table(1, params, shares)]
    addr = env.put_image(env.random_image(env.count + 1, 1), env.count + 1)
    lines += [load_line(env, 1, addr, env.count + 1, 1, 0), "ntt h1", "intt h1", "fence"]
    if env.cfg.has_rescale:
        lines.append("rescale h2 h1 row=512 scratch=h3@1024")
    lines = [line.replace("set=0", "set=1") for line in lines]
    await env.run(lines, reference=False)
    values = await read_all(env, "SEQ_NEXT")
    want = (base + len(lines)) & 0xFFFF
    if values != [want] * env.count:
        problems.append(f"SEQ_NEXT {values} after {len(lines)} commands from {base:#x}, expected {want:#x}")
    await ClockCycles(dut.clk_i, 32)
    after = [await read64(tile, "PERF_LINK_BUSY") for tile in env.tiles]
    for t in range(env.count):
        counted = env.monitor.busy[t] - flits[t]
        if after[t] - before[t] != counted:
            problems.append(f"tile {t}: PERF_LINK_BUSY went up by {after[t] - before[t]}, the monitor counted "
                            f"{counted} flits")
    env.log.info("link start: packets per link %s", env.monitor.packets)
    fail_if(problems)
    await env.check()
    await env.idle_and_drained()


# -----------------------------------------------------------------------------
# basis of a partitioned set and its checks
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_basis(dut):
    env = await setup(dut)
    need_tiles(env, 2, 3)
    count = env.count
    q_sizes = [2, 1, 3][:count]
    p_sizes = [1, 0, 1][:count]
    good = rpp.Shares.of(q_sizes, p_sizes)
    params = make_params(env, sum(q_sizes), sum(p_sizes))
    problems = []

    seq = env.tiles[0].produced
    await env.run([env.put_table(0, params, good)], reference=False)
    problems += expect_all(env, seq, rm.OK, what="basis")
    for tile in env.tiles:
        info = await tile.read(rm.REG["SET_INFO"])
        if info != params.log_n | (len(params.q) << 8) | (len(params.p) << 16):
            problems.append(f"tile {tile.tile}: SET_INFO 0x{info:x}")

    # the refused tables: each on its own set, the model gives the status of each tile
    q_count, p_count = len(params.q), len(params.p)
    bad = [
        ("T above TILE.COUNT", good, count + 1),
        ("T below TILE.COUNT", good, count - 1 if count > 2 else 3),
        ("first Q prime of tile 0 not 0", rpp.Shares(q_count, p_count, (1,) + good.q_first[1:], good.p_first), None),
        ("a Q share beyond Q", rpp.Shares(q_count, p_count, good.q_first[:-1] + (q_count + 1,), good.p_first), None),
        ("a P share backwards", rpp.Shares(q_count, p_count, good.q_first, (p_count,) + (0,) * (count - 1)), None),
        ("largest Q share below an own share", rpp.Shares(q_count, p_count, good.q_first, good.p_first,
                                                          largest_q=1), None),
        ("largest Q share above Q", rpp.Shares(q_count, p_count, good.q_first, good.p_first,
                                               largest_q=q_count + 1), None),
        ("largest P share above k", rpp.Shares(q_count, p_count, good.q_first, good.p_first,
                                               largest_p=p_count + 1), None),
    ]
    for number, (what, shares, tiles) in enumerate(bad, start=1):
        number = 1 + (number - 1) % 7
        seq = env.tiles[0].produced
        line = env.put_table(number, params, shares, tiles)
        addr = env.put_image(env.random_image(1, 1), 1)
        await env.run([line, load_line(env, 4, addr, 1, 1, 0).replace("set=0", f"set={number}")],
                      reference=False)
        statuses = [rpp.record_text(record) for record in env.records(seq)]
        env.log.info("basis, %s: %s", what, ", ".join(statuses))
        if not any(record["status"] == rm.INVALID for record in env.records(seq)):
            problems.append(f"basis with {what}: no tile refused it ({', '.join(statuses)})")
    fail_if(problems)

    # the good set again after the refused ones, and a load on it
    env.shares = good
    addr = env.put_image(env.random_image(len(params.q), 1, True), len(params.q), True)
    await env.run([env.put_table(0, params, good),
                   load_line(env, 1, addr, len(params.q), 1, 0, p_flag=True)])
    await store_and_compare(env, [1])
    await env.idle_and_drained()


# -----------------------------------------------------------------------------
# Limb-wise commands with uneven shares, an empty Q share and extension P
# -----------------------------------------------------------------------------

LIMBWISE_SHARES = {
    2: ([3, 1], [2, 0]),
    3: ([2, 0, 3], [1, 1, 0]),
    4: ([1, 2, 0, 1], [0, 1, 1, 0]),
}


@cocotb.test(**LONG)
async def test_limbwise(dut):
    env = await setup(dut)
    q_sizes, p_sizes = LIMBWISE_SHARES[env.count]
    shares = rpp.Shares.of(q_sizes, p_sizes)
    params = make_params(env, sum(q_sizes), sum(p_sizes), seed=env.count)
    await env.run([env.put_table(0, params, shares)])
    q_count = len(params.q)
    env.log.info("limb-wise commands, %s", shares.text())
    for level, p_flag in ((q_count, True), (q_count, False), (q_count - 1, True)):
        limbs = rpp.check_limbs(shares, level, p_flag)
        polys = 2 if 4 * 2 * limbs <= env.cfg.max_limbs(10) else 1
        rows = Rows(env.cfg)
        a = env.random_image(level, polys, p_flag)
        b = env.random_image(level, polys, p_flag)
        addr_a = env.put_image(a, level, p_flag)
        addr_b = env.put_image(b, level, p_flag)
        lines = [load_line(env, 1, addr_a, level, polys, rows.take(polys * limbs, 10), p_flag=p_flag),
                 load_line(env, 2, addr_b, level, polys, rows.take(polys * limbs, 10), p_flag=p_flag),
                 "ntt h1", "ntt h2",
                 f"mul h3 h1 h2 row={rows.take(polys * limbs, 10)}",
                 f"add h4 h3 h1 row={rows.take(polys * limbs, 10)}",
                 "sub h4 h4 h2", "mac h4 h1 h2"]
        if polys == 2:
            lines += ["mac h4.1 h1.0 h2.1", "mul h3.0 h1.1 h2.0"]
        lines += ["intt h4", "intt h1"]
        await env.run(lines)
        await store_and_compare(env, [1, 3, 4])
        env.log.info("level %d, extension %s, %d polynomials: stored images equal the model and the "
                     "one-tile limbs", level, "P" if p_flag else "none", polys)
    await env.idle_and_drained()


# -----------------------------------------------------------------------------
# Rescale by d primes: exact, owners of the dropped primes on different tiles
# -----------------------------------------------------------------------------

RESCALE_PLAN = {
    2: ([4, 2], [(6, 1), (5, 2), (6, 3)]),
    3: ([2, 3, 1], [(6, 1), (6, 2), (6, 3), (3, 2)]),
    4: ([1, 1, 1, 1], [(4, 1), (4, 2), (4, 3)]),
}


def rescale_footprint(env, shares, level, drop, polys, eval_domain):
    short = min(level, shares.stated_q)
    span = short + drop - (0 if eval_domain else 1)
    src = polys * short
    dst = polys * min(level - drop, shares.stated_q)
    scratch = polys * (span + drop)
    return src, dst, scratch


@cocotb.test(**LONG)
async def test_rescale(dut):
    env = await setup(dut)
    need_rescale(env)
    q_sizes, cases = RESCALE_PLAN[env.count]
    shares = rpp.Shares.of(q_sizes)
    params = make_params(env, sum(q_sizes), seed=40 + env.count)
    await env.run([env.put_table(0, params, shares)])
    rng = random.Random(env.count)
    rows_limb = env.cfg.rows_per_limb(10)
    room = env.cfg.max_limbs(10)
    ran, skipped = [], []
    for level, drop in cases:
        owners = [shares.owner(level - 1 - step) for step in range(drop)]
        for eval_domain in (False, True):
            for polys in (1, 2, 3):
                src, dst, scratch = rescale_footprint(env, shares, level, drop, polys, eval_domain)
                shape = (f"l = {level}, d = {drop} (owners {owners}), {polys} polynomial(s), "
                         f"{'evaluation' if eval_domain else 'coefficient'} domain")
                if src + dst + scratch > room:
                    skipped.append(f"{shape}: {src + dst + scratch} limbs against {room}")
                    continue
                q_primes = params.q[:level]
                modulus = rt.product(q_primes)
                directed = [x for _, x in rm.directed_values("rescale", params, level, rng, drop)]
                values = []
                for poly in range(polys):
                    column = directed if poly == 0 else []
                    column = column + [rng.randrange(modulus) for _ in range(params.n - len(column))]
                    values.append(column)
                image = [[[x % q for x in column] for q in q_primes] for column in values]
                if eval_domain:
                    image = eval_image(env, image, level)
                addr = env.put_image(image, level)
                dst_row = src * rows_limb
                scratch_row = dst_row + dst * rows_limb
                seq = env.tiles[0].produced
                await env.run([load_line(env, 1, addr, level, polys, 0, eval_domain),
                               f"rescale h2 h1 row={dst_row} scratch=h3@{scratch_row} drop={drop}"])
                problems = expect_all(env, seq + 1, rm.OK, what=f"rescale, {shape}")
                fail_if(problems)

                # exact: residues of round(x / (q_{l-d} ... q_{l-1})) per own limb
                store = env.store_addr(2)
                await env.run([f"store h2 0x{store:x}"])
                problems = env.compare_with_reference(2, store)
                divisor = rt.product(q_primes[-drop:])
                for tile in env.tiles:
                    handle = tile.model.handles[2]
                    got = tile.get_image(store, polys, handle.limbs, params.n)
                    for poly in range(polys):
                        for limb, prime in enumerate(handle.primes):
                            limb_values = got[poly][limb]
                            if eval_domain:
                                limb_values = rm.ntt_inverse(limb_values, prime,
                                                             params.psi[params.primes.index(prime)])
                            want = [rm.round_div(x, divisor) % prime for x in values[poly]]
                            if list(limb_values) != want:
                                index = next(i for i, (a, b) in enumerate(zip(want, limb_values)) if a != b)
                                problems.append(f"tile {tile.tile}, {shape}: polynomial {poly} prime {prime} "
                                                f"coefficient {index}: x = {values[poly][index]}, "
                                                f"round(x / {divisor}) gives {want[index]}, stored "
                                                f"{limb_values[index]}")
                fail_if(problems)
                rns = env.one.model.scale_log[-1]
                for exact, path in zip(rns["results"], rns["rns"]):
                    if rm.residues(exact.values, q_primes[:level - drop]) != path:
                        raise TestFailure(f"{shape}: the model's RNS path differs from its big integers")
                ran.append(shape)
    for shape in ran:
        env.log.info("rescale exact: %s", shape)
    for shape in skipped:
        env.log.info("not run, larger than the scratchpad at N = 2^10: %s", shape)
    for drop in (1, 2, 3):
        for eval_domain in (False, True):
            domain = "evaluation" if eval_domain else "coefficient"
            if not any(f"d = {drop} " in shape and domain in shape for shape in ran):
                raise TestFailure(f"no rescale by d = {drop} in the {domain} domain ran at T = {env.count}")
    await env.idle_and_drained()


# -----------------------------------------------------------------------------
# Commands a partitioned set refuses, and checks at the largest share
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_refused(dut):
    env = await setup(dut)
    need_tiles(env, 2)
    shares = rpp.Shares.of([3, 1], [1, 1])
    params = make_params(env, 4, 2, a_count=2)
    params.t = 65537 if env.cfg.word_bits == 64 else 257
    await env.run([env.put_table(0, params, shares)], reference=False)
    rows_limb = env.cfg.rows_per_limb(10)
    last = env.cfg.rows
    a = env.put_image(env.random_image(4, 2), 4)
    b = env.put_image(env.random_image(4, 1, True), 4, True)
    c = env.put_image(env.random_image(1, 1), 1)
    # Rows at the largest shares: h1 (ext none, 2 x 3 limbs) from 0, h5 (ext P, 3 + 1) from 6, h10 (level 1)
    # at 10, destinations from 11, scratch of the key switches from 13 and of the conversions from 20. Every
    # other check of each command passes, so that only the partition refuses it.
    await env.run([load_line(env, 1, a, 4, 2, 0), load_line(env, 5, b, 4, 1, 6 * rows_limb, p_flag=True),
                   load_line(env, 10, c, 1, 1, 10 * rows_limb)], reference=False)
    row = 11 * rows_limb
    scratch = f"scratch=h9@{20 * rows_limb}"
    keyed = f"scratch=h9@{13 * rows_limb}"
    table = 0x0090_0000
    key = 0x00A0_0000
    cases = [
        ("modup", f"modup h2 h1 row={row} tbl=0x{table:x} {scratch}"),
        ("moddown", f"moddown h2 h5 row={row} {scratch}"),
        ("tqscale", f"tqscale h2 h5 row={row} t={params.t} {scratch}"),
        ("modup int", f"modup h2 h1 row={row} tbl=0x{table:x} int e=20 {scratch}"),
        ("tqscale int", f"tqscale h2 h1 row={row} tbl=0x{table:x} int t={params.t} {scratch}"),
        ("ksw", f"ksw h2 h10 row={row} key=0x{key:x} dnum=2 g=1 w=2 {keyed}"),
        ("auto", f"auto h2 h10 row={row} key=0x{key:x} dnum=2 g=1 w=2 k=3 {keyed}"),
        ("hoist", f"hoist h2 h10 row={row} key=0x{key:x} dnum=2 {keyed}"),
        ("hrot", f"hrot h2 h10 h5 row={row} key=0x{key:x} g=1 w=2 k=3 {keyed}"),
        ("load with extension A", f"load h6 0x{a:x} set=0 level=4 polys=1 aux row={row}"),
    ]
    problems = []
    for what, line in cases:
        seq = env.tiles[0].produced
        await env.run([line], reference=False)
        problems += expect_all(env, seq, rm.INVALID, rm.INV_SHAPE, what)

    # regions at the largest share: tile 1 holds one Q limb, the checks count three
    region_cases = [
        ("load at the last row that one limb fits", load_line(env, 6, a, 4, 1, last - rows_limb),
         rm.INVALID, rm.INV_REGION),
        ("load at the last row that three limbs fit", load_line(env, 6, a, 4, 1, last - 3 * rows_limb),
         rm.OK, 0),
        ("ntt created where one limb fits", f"ntt h7 h6 row={last - 2 * rows_limb}", rm.INVALID, rm.INV_REGION),
        ("ntt created over the largest-share rows of its source", f"ntt h7 h6 row={last - 4 * rows_limb}",
         rm.INVALID, rm.INV_OVERLAP),
        ("add shifted by one limb", f"add h8 h1 h1 row={rows_limb}", rm.INVALID, rm.INV_OVERLAP),
    ]
    if env.cfg.has_rescale:
        # dst c l' = 6 limbs, scratch c (l' + d - 1) + d c = 8 limbs
        region_cases += [
            ("rescale with the scratch one limb short", f"rescale h2 h1 row={16 * rows_limb} "
             f"scratch=h9@{last - 7 * rows_limb}", rm.INVALID, rm.INV_REGION),
            ("rescale with a scratch of the largest share", f"rescale h2 h1 row={16 * rows_limb} "
             f"scratch=h9@{last - 8 * rows_limb}", rm.OK, 0),
        ]
    else:
        region_cases.append(("rescale in W32", f"rescale h2 h1 row={16 * rows_limb} scratch=h9@{20 * rows_limb}",
                             rm.INVALID, rm.INV_BUILD))
    for what, line, status, detail in region_cases:
        seq = env.tiles[0].produced
        await env.run([line], reference=False)
        problems += expect_all(env, seq, status, detail, what)
    fail_if(problems)
    await env.check()
    await env.idle_and_drained()


# -----------------------------------------------------------------------------
# Errors: poison on one tile, ECC on the owner, a FAILED broadcast source
# -----------------------------------------------------------------------------

async def poisoned_rescale(env, shares, level, bad_tile, title):
    """A load with SLVERR on one tile, then a rescale and a store of its result. The tile retires POISONED;
    when it owns the dropped prime its packets are poisoned and every tile retires POISONED, otherwise the
    others retire OK with exact limbs. Then the clean load and the rescale pass everywhere."""
    rows_limb = env.cfg.rows_per_limb(10)
    image = env.random_image(level, 2)
    addr = env.put_image(image, level)
    tile = env.tiles[bad_tile]
    if not shares.q_own(bad_tile, level):
        raise TestFailure(f"{title}: tile {bad_tile} holds no limb at level {level}")
    tile.read_error("ct", addr + 64 * 3, 64)
    src = 2 * min(level, shares.stated_q)
    dst = 2 * min(level - 1, shares.stated_q)
    sender = shares.owner(level - 1)
    seq = env.tiles[0].produced
    store = env.store_addr(2)
    lines = [load_line(env, 1, addr, level, 2, 0),
             f"rescale h2 h1 row={src * rows_limb} scratch=h3@{(src + dst) * rows_limb}",
             f"store h2 0x{store:x}"]
    await env.run(lines, reference=False, check=False)
    problems = []
    for t, records in enumerate(zip(env.records(seq), env.records(seq + 1), env.records(seq + 2))):
        poisoned = t == bad_tile or bad_tile == sender
        want = [rm.MEM_ERROR if t == bad_tile else rm.OK] + [rm.POISONED if poisoned else rm.OK] * 2
        got = [record and record["status"] for record in records]
        if got != want:
            problems.append(f"{title}: tile {t} load, rescale, store " + ", ".join(map(rpp.status_name, got))
                            + ", expected " + ", ".join(map(rpp.status_name, want)))
    fail_if(problems)
    await env.check()
    poisoned = [t for t in range(env.count) if t == bad_tile or bad_tile == sender]
    packets = [env.monitor.packets[t]["poisoned"] for t in range(env.count)]
    tile.clear_errors()
    await env.run(lines[:2])
    await store_and_compare(env, [2])
    env.log.info("%s: load MEM_ERROR on tile %d, rescale and store POISONED on tiles %s, poisoned DATA packets "
                 "sent so far per tile %s; then OK on every tile", title, bad_tile, poisoned, packets)


@cocotb.test(**LONG)
async def test_poison_one_tile(dut):
    env = await setup(dut)
    need_tiles(env, 3)
    shares = rpp.Shares.of([2, 2, 2])
    env.params = make_params(env, 6, seed=9)
    await env.run([env.put_table(0, env.params, shares)])
    # the source is poisoned on a tile that owns no dropped prime, so only that tile retires POISONED
    await poisoned_rescale(env, shares, 6, 0, "SLVERR on the load of tile 0")
    await poisoned_rescale(env, shares, 6, 1, "SLVERR on the load of tile 1")
    await env.idle_and_drained()


@cocotb.test(**LONG)
async def test_failed_broadcast_source(dut):
    # CE3 of the plan: the source of the broadcast cannot run the command
    env = await setup(dut)
    need_tiles(env, 3)
    shares = rpp.Shares.of([2, 2, 2])
    env.params = make_params(env, 6, seed=10)
    await env.run([env.put_table(0, env.params, shares)])
    await poisoned_rescale(env, shares, 6, shares.owner(5), "FAILED broadcast source (CE3), level 6")
    await poisoned_rescale(env, shares, 4, shares.owner(3), "FAILED broadcast source (CE3), level 4")
    await env.idle_and_drained()


@cocotb.test(**LONG)
async def test_ecc_owner(dut):
    env = await setup(dut)
    need_tiles(env, 2)
    shares = rpp.Shares.of([3, 1])
    params = make_params(env, 4, seed=11)
    await env.run([env.put_table(0, params, shares)])
    rows_limb = env.cfg.rows_per_limb(10)
    owner, other = 1, 0
    addr = env.put_image(env.random_image(4, 1), 4)
    # the owner holds q_3 alone, so the first row its load writes is in the limb it sends
    await env.tiles[owner].write("ECC_INJECT", 2 | (1 << 8))
    await env.run([load_line(env, 1, addr, 4, 1, 0)])
    armed = await env.tiles[owner].read("ECC_INJECT")
    await env.tiles[owner].write("ECC_UNCORR", 0)
    seq = env.tiles[0].produced
    await env.submit([f"rescale h2 h1 row={3 * rows_limb} scratch=h3@{6 * rows_limb}"], reference=False)
    await env.wait_retired()
    records = env.records(seq)
    uncorrected = await env.tiles[owner].read("ECC_UNCORR")
    env.log.info("rescale with a double error in the owner's source: owner %s, other %s, ECC_UNCORR %d, "
                 "ECC_INJECT after the load 0x%x", rpp.record_text(records[owner]),
                 rpp.record_text(records[other]), uncorrected, armed)
    problems = []
    if armed & 2:
        problems.append("the load did not take the armed double error")
    if records[owner]["status"] != rm.ECC_ERROR or uncorrected < 1:
        problems.append(f"owner: {rpp.record_text(records[owner])}, ECC_UNCORR {uncorrected}, expected ECC_ERROR")
    if records[other]["status"] != rm.POISONED:
        problems.append(f"tile {other}: {rpp.record_text(records[other])}, expected POISONED")
    fail_if(problems)
    for tile, status in ((owner, rm.ECC_ERROR), (other, rm.POISONED)):
        env.patch(tile, seq, status)
        handle = env.tiles[tile].model.handles[2]
        handle.poison = [True] * 3
    await env.check()
    seq = env.tiles[0].produced
    await env.run([f"store h2 0x{env.store_addr(2):x}"], reference=False)
    fail_if(expect_all(env, seq, rm.POISONED, what="store of the rescaled handle"))
    # the source reloaded, the rescale passes
    await env.tiles[owner].write("IRQ_STATUS", 0xF)
    await env.tiles[other].write("IRQ_STATUS", 0xF)
    await env.run([load_line(env, 1, addr, 4, 1, 0), f"rescale h2 h1 row={3 * rows_limb} scratch=h3@{6 * rows_limb}"])
    await store_and_compare(env, [2])
    await env.idle_and_drained()


# -----------------------------------------------------------------------------
# Reset of one tile in the middle of a rescale, and the restart
# -----------------------------------------------------------------------------

async def first_cycle_write(env, tile, offset, value):
    """An AXI-Lite write on one tile presented in the first cycle after its reset ends."""
    dut = env.dut
    t = tile.tile
    tile.rst.value = 0
    await ClockCycles(dut.clk_i, 4)
    await Timer(100, unit="ps")
    tile.rst.value = 1
    tile.forget()
    signal = lambda name: getattr(dut, f"csr{t}_{name}")
    signal("awaddr").value = offset
    signal("awvalid").value = 1
    signal("wdata").value = value
    signal("wstrb").value = 0xF
    signal("wvalid").value = 1
    signal("bready").value = 1
    address_done = data_done = False
    for _ in range(50):
        await RisingEdge(dut.clk_i)
        address_done |= bool(int(signal("awready").value))
        data_done |= bool(int(signal("wready").value))
        if address_done:
            signal("awvalid").value = 0
        if data_done:
            signal("wvalid").value = 0
        if int(signal("bvalid").value):
            break
    else:
        raise TestFailure(f"tile {t}: AXI-Lite write after reset got no response")
    await RisingEdge(dut.clk_i)
    signal("awvalid").value = 0
    signal("wvalid").value = 0
    signal("bready").value = 0
    tile.model.write_reg(offset, value)


async def submit_until_sent(env, line, owner, packets):
    """Submit line to every tile and wait until its owner has sent packets DATA packets; the count before."""
    sent = env.monitor.packets[owner]["DATA"]
    await env.submit([line], reference=False)
    for _ in range(200_000):
        await RisingEdge(env.dut.clk_i)
        if env.monitor.packets[owner]["DATA"] - sent >= packets:
            return sent
    raise TestFailure("the owner sent no DATA packet of the rescale")


@cocotb.test(**LONG)
async def test_reset_one_tile(dut):
    env = await setup(dut, seq_base=0x7000)
    need_tiles(env, 2, 3)
    need_rescale(env)
    count = env.count
    shares = rpp.Shares.of([2] * count)
    params = make_params(env, 2 * count, seed=12)
    await env.run([env.put_table(0, params, shares)])
    rows_limb = env.cfg.rows_per_limb(10)
    level = 2 * count
    owner = shares.owner(level - 1)
    survivors = [t for t in range(count) if t != owner]
    image = eval_image(env, env.random_image(level, 3), level)
    addr = env.put_image(image, level)
    rescale = f"rescale h2 h1 row={6 * rows_limb} scratch=h3@{12 * rows_limb}"
    await env.run([load_line(env, 1, addr, level, 3, 0, eval_domain=True)])

    # reset the owner once it has sent some of the 3 R packets of the exchange
    seq = env.tiles[0].produced
    sent = await submit_until_sent(env, rescale, owner, 12)
    await first_cycle_write(env, env.tiles[owner], rm.REG["CMD_BASE_LO"], 0x10000)
    env.log.info("tile %d reset after %d DATA packets of the rescale", owner,
                 env.monitor.packets[owner]["DATA"] - sent)

    # the others retire LINK_ERROR, with DOWN and IRQ LINK
    for t in survivors:
        await env.tiles[t].wait_retired(max_cycles=50_000)
    problems = []
    for t in survivors:
        tile = env.tiles[t]
        record = env.records(seq)[t]
        if record is None or record["status"] != rpp.LINK_ERROR:
            problems.append(f"tile {t}: {record and rpp.record_text(record)}, expected LINK_ERROR")
        status = await tile.read(rpp.REG["LINK_STATUS"])
        irq = await tile.read("IRQ_STATUS")
        if status & (rpp.LINK_UP | rpp.LINK_DOWN) != rpp.LINK_DOWN or not irq & rpp.IRQ_LINK:
            problems.append(f"tile {t}: LINK_STATUS 0x{status:x}, IRQ_STATUS 0x{irq:x}, expected DOWN and LINK")
        env.patch(t, seq, rpp.LINK_ERROR)
        tile.model.go_down()
        tile.model.handles[2].poison = [True] * 3
    got = await env.tiles[owner].read("CMD_BASE_LO")
    if got != 0x10000:
        problems.append(f"tile {owner}: CMD_BASE_LO 0x{got:x} after the write in the first cycle after reset")
    fail_if(problems)
    for t in survivors:
        await env.tiles[t].check()

    # restart: ENABLE off everywhere, drained, the same SEQ_BASE, ENABLE on, UP on every tile
    await env.write_all("LINK_CTRL", 0)
    await env.tiles[owner].setup_ring(8)
    for t in survivors:
        await env.tiles[t].write(rpp.REG["LINK_STATUS"], rpp.LINK_DOWN)
        await env.tiles[t].quiesce_irq()
    env.group.sync()
    await env.link_start(0x0200)
    await env.run([env.put_table(0, params, shares), load_line(env, 1, addr, level, 3, 0, eval_domain=True),
                   rescale])
    problems = [f"tile {tile.tile}: rescale after the restart {rpp.record_text(tile.captured[-1])}"
                for tile in env.tiles if tile.captured[-1]["status"] != rm.OK]
    fail_if(problems)
    await store_and_compare(env, [2])
    await env.idle_and_drained()


# -----------------------------------------------------------------------------
# The link not enabled, HALT_AT, a command on one ring only
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_link_not_enabled(dut):
    env = await setup(dut, link=False)
    need_tiles(env, 2)
    need_rescale(env)
    await env.link_start(0x0300, enable=False)
    shares = rpp.Shares.of([2, 1])
    params = make_params(env, 3, seed=13)
    rows_limb = env.cfg.rows_per_limb(10)
    basis = env.put_table(0, params, shares)
    addr = env.put_image(env.random_image(3, 1), 3)
    rescale = f"rescale h2 h1 row={2 * rows_limb} scratch=h3@{4 * rows_limb}"
    seq = env.tiles[0].produced
    await env.run([basis, load_line(env, 1, addr, 3, 1, 0), "ntt h1", "intt h1", rescale], reference=False)
    problems = expect_all(env, seq + 3, rm.OK, what="limb-wise command without the link")
    problems += expect_all(env, seq + 4, rpp.LINK_ERROR, what="rescale without the link")
    fail_if(problems)
    await env.write_all("LINK_CTRL", 1)
    await env.wait_up()
    await env.run([env.put_table(0, params, shares), load_line(env, 1, addr, 3, 1, 0), rescale])
    await store_and_compare(env, [2])
    await env.idle_and_drained()


async def stopped_at(env, stop):
    """Every tile IDLE with RETIRED at HALT_AT for 500 cycles, SEQ_NEXT the number of the held descriptor."""
    problems = []
    for tile in env.tiles:
        for _ in range(20_000):
            status = await tile.read("STATUS")
            if status & rm.STATUS_IDLE:
                break
            await ClockCycles(env.dut.clk_i, 16)
        retired = await tile.read("RETIRED")
        if not status & rm.STATUS_IDLE or retired != stop:
            problems.append(f"tile {tile.tile}: STATUS 0x{status:x}, RETIRED {retired}, expected IDLE at {stop}")
    await ClockCycles(env.dut.clk_i, 500)
    for tile in env.tiles:
        if await tile.read("RETIRED") != stop:
            problems.append(f"tile {tile.tile} moved past HALT_AT {stop}")
        seq_next = await tile.read(rpp.REG["SEQ_NEXT"])
        want = (tile.model.seq_base + stop - tile.model.enable_index) & 0xFFFF
        if seq_next != want:
            problems.append(f"tile {tile.tile}: SEQ_NEXT 0x{seq_next:x} while stopped at HALT_AT {stop}, "
                            f"expected 0x{want:x}")
    return problems


@cocotb.test(**LONG)
async def test_halt_at(dut):
    env = await setup(dut)
    need_tiles(env, 3)
    shares = rpp.Shares.of([1, 2, 1])
    params = make_params(env, 4, seed=14)
    await env.run([env.put_table(0, params, shares)])
    rows_limb = env.cfg.rows_per_limb(10)
    addr = env.put_image(env.random_image(4, 2), 4)
    lines = [load_line(env, 1, addr, 4, 2, 0), "ntt h1", f"mul h4 h1 h1 row={4 * rows_limb}", "intt h1"]
    if env.cfg.has_rescale:
        lines += [f"rescale h2 h1 row={8 * rows_limb} scratch=h3@{12 * rows_limb}", "fence",
                  f"rescale h5 h1 row={18 * rows_limb} scratch=h3@{22 * rows_limb} drop=2"]
    else:
        lines += [f"add h2 h1 h1 row={8 * rows_limb}", "fence", "sub h2 h2 h1"]
    stop = env.tiles[0].produced + 5
    await env.write_all("HALT_AT", stop)
    await env.write_all("CTRL", rm.CTRL_ENABLE | rpp.CTRL_HALT_AT)
    await env.submit(lines)
    problems = await stopped_at(env, stop)

    # raised by one: the held fence issues, and the rescale behind it is held in turn
    await env.write_all("HALT_AT", stop + 1)
    problems += await stopped_at(env, stop + 1)
    fail_if(problems)
    await env.write_all("CTRL", rm.CTRL_ENABLE)
    await env.wait_retired()
    await env.check()
    await store_and_compare(env, [4, 2] + ([5] if env.cfg.has_rescale else []))
    await env.idle_and_drained()


@cocotb.test(**LONG)
async def test_one_ring_only(dut):
    env = await setup(dut, seq_base=0x0400)
    need_tiles(env, 2)
    need_rescale(env)
    shares = rpp.Shares.of([3, 1])
    params = make_params(env, 4, seed=15)
    rows_limb = env.cfg.rows_per_limb(10)
    basis = env.put_table(0, params, shares)
    addr = env.put_image(env.random_image(4, 1), 4)
    await env.run([basis, load_line(env, 1, addr, 4, 1, 0)])
    owner, receiver = 1, 0
    rescales = [f"rescale h{2 + k} h1 row={(3 + 3 * k) * rows_limb} scratch=h9@{20 * rows_limb}" for k in range(3)]

    # The owner gets one rescale more at the front, so the same n names another command on each tile. The
    # receiver discards the owner's first DATA packet as a protocol error and goes down, which takes the
    # owner down too; the owner's commands may have finished first, so OK or LINK_ERROR is taken there.
    env.group.lockstep = False
    seq = [tile.produced for tile in env.tiles]
    await env.tiles[owner].submit(rescales[0:2])
    await env.tiles[receiver].submit(rescales[1:3])
    for tile in env.tiles:
        await tile.wait_retired(max_cycles=200_000)
    problems = []
    statuses = {}
    for t in (owner, receiver):
        for offset in range(2):
            record = [r for r in env.tiles[t].captured if r["seq"] == seq[t] + offset]
            statuses[(t, offset)] = record[0]["status"] if record else None
            allowed = (rpp.LINK_ERROR,) if t == receiver else (rm.OK, rpp.LINK_ERROR)
            if not record or record[0]["status"] not in allowed:
                problems.append(f"tile {t} command {offset}: {record and rpp.record_text(record[0])}, expected "
                                + " or ".join(rpp.status_name(code) for code in allowed))
    links = {t: await env.tiles[t].read(rpp.REG["LINK_STATUS"]) for t in (owner, receiver)}
    irqs = {t: await env.tiles[t].read("IRQ_STATUS") for t in (owner, receiver)}
    env.log.info("one ring only: statuses %s, LINK_STATUS %s, IRQ_STATUS %s", statuses, links, irqs)
    if not links[receiver] & rpp.LINK_PROTOCOL:
        problems.append(f"receiver: LINK_STATUS 0x{links[receiver]:x}, expected PROTOCOL")
    for t in (owner, receiver):
        if links[t] & (rpp.LINK_UP | rpp.LINK_DOWN) != rpp.LINK_DOWN or not irqs[t] & rpp.IRQ_LINK:
            problems.append(f"tile {t}: LINK_STATUS 0x{links[t]:x}, IRQ_STATUS 0x{irqs[t]:x}, expected DOWN and LINK")
    fail_if(problems)
    for t in (owner, receiver):
        model = env.tiles[t].model
        for offset in range(2):
            status = statuses[(t, offset)]
            env.patch(t, seq[t] + offset, status)
            handle = model.handles[(2 if t == owner else 3) + offset]
            handle.poison = [status != rm.OK] * 3
        if all(statuses[(t, offset)] == rm.OK for offset in range(2)):
            model.irq_status &= ~rm.IRQ_ERROR
        model.go_down()
    env.tiles[receiver].model.link_protocol = True
    await env.check()

    # the restart of the specification, then the next rescale pairs again
    await env.write_all("LINK_CTRL", 0)
    for tile in env.tiles:
        await tile.write(rpp.REG["LINK_STATUS"], rpp.LINK_DOWN | rpp.LINK_PROTOCOL)
        await tile.quiesce_irq()
    env.group.lockstep = True
    env.group.sync()
    await env.link_start(0x0500)
    env.reference([env.put_table(0, params, shares), load_line(env, 1, addr, 4, 1, 0)])
    await env.run([rescales[2]])
    await store_and_compare(env, [4])
    await env.idle_and_drained()


# -----------------------------------------------------------------------------
# LINK_CTRL.ENABLE cleared on one tile in the middle of a rescale
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_disable_one_tile(dut):
    env = await setup(dut, seq_base=0x0600)
    need_tiles(env, 3)
    need_rescale(env)
    shares = rpp.Shares.of([2, 2, 2])
    params = make_params(env, 6, seed=16)
    await env.run([env.put_table(0, params, shares)])
    rows_limb = env.cfg.rows_per_limb(10)
    owner = shares.owner(5)
    disabled = 0
    image = eval_image(env, env.random_image(6, 3), 6)
    addr = env.put_image(image, 6)
    rescale = f"rescale h2 h1 row={6 * rows_limb} scratch=h3@{12 * rows_limb}"
    await env.run([load_line(env, 1, addr, 6, 3, 0, eval_domain=True)])

    # ENABLE cleared on a receiver once the owner has sent some of the 3 R packets
    seq = env.tiles[0].produced
    sent = await submit_until_sent(env, rescale, owner, 12)
    await env.tiles[disabled].write(rpp.REG["LINK_CTRL"], 0)
    await env.wait_retired(max_cycles=50_000)

    # the disabled tile ends its exchange without DOWN; the ring goes down behind it
    problems = []
    for tile in env.tiles:
        t = tile.tile
        record = env.records(seq)[t]
        if record is None or record["status"] != rpp.LINK_ERROR:
            problems.append(f"tile {t}: {record and rpp.record_text(record)}, expected LINK_ERROR")
        status = await tile.read(rpp.REG["LINK_STATUS"])
        irq = await tile.read("IRQ_STATUS")
        down = t != disabled
        if status & (rpp.LINK_UP | rpp.LINK_DOWN) != (rpp.LINK_DOWN if down else 0) or bool(irq & rpp.IRQ_LINK) != down:
            problems.append(f"tile {t}: LINK_STATUS 0x{status:x}, IRQ_STATUS 0x{irq:x}, expected "
                            + ("DOWN and LINK" if down else "neither DOWN nor LINK"))
        env.patch(t, seq, rpp.LINK_ERROR)
        if down:
            tile.model.go_down()
        tile.model.handles[2].poison = [True] * 3

    # the fall of up from the disabled tile around the ring, two register stages per hop and the wires
    falls = env.monitor.up_fall
    order = [(disabled + step) % env.count for step in range(env.count)]
    delay = env.link_delay
    spread = None
    if any(falls[t] is None for t in order):
        problems.append(f"up did not fall on every tile: {falls}")
    else:
        spread = falls[order[-1]] - falls[order[0]]
        bound = (env.count - 1) * (2 + delay)
        env.log.info("up fell on tiles %s at cycles %s, %d cycles from the first to the last (bound %d)",
                     order, [falls[t] for t in order], spread, bound)
    # The time to go down is checked after the restart, so that a miss there leaves the other checks running.
    slow = []
    if spread is not None and spread > bound:
        slow.append(f"the ring took {spread} cycles to go down after tile {disabled} dropped up, more than "
                    f"2 (T - 1) = {2 * (env.count - 1)} cycles of register delay and {delay} per wire")
    fail_if(problems)
    await env.check()

    # restart, then the rescale again
    await env.write_all("LINK_CTRL", 0)
    await clear_down(env)
    env.group.sync()
    await env.link_start(0x0700)
    await env.run([rescale])
    await store_and_compare(env, [2])
    await env.idle_and_drained()
    fail_if(slow)


# -----------------------------------------------------------------------------
# READYs from before a restart: counted by the peers (CE9), or queued unsent
# -----------------------------------------------------------------------------

async def wait_ready(env, tile, before, max_cycles=20_000):
    """The monitor sees a READY of the tile's own leave it."""
    for _ in range(max_cycles):
        await RisingEdge(env.dut.clk_i)
        if own_readies(env, tile) > before:
            return
    raise TestFailure(f"tile {tile} sent no READY within {max_cycles} cycles")


def own_readies(env, tile):
    return sum(1 for _, at, header in env.monitor.headers
               if at == tile and header["src"] == tile and header["kind"] == rpp.KIND_READY)


async def paired_late(env, line, late, wait=3000):
    """The peers get the command first and must send nothing of it before the late tile's READY."""
    mark = len(env.monitor.headers)
    for tile in env.tiles:
        if tile.tile != late:
            await tile.submit([line])
    await ClockCycles(env.dut.clk_i, wait)
    early = [entry for entry in env.monitor.headers[mark:] if entry[2]["kind"] == rpp.KIND_DATA]
    problems = [f"tile {tile} sent DATA of n = {header['seq']:#x}, index {header['index']}, at cycle {cycle}, "
                f"before tile {late} had the command" for cycle, tile, header in early[:4]]
    await env.tiles[late].submit([line])
    env.reference([line])
    await env.wait_retired()
    for tile in env.tiles:
        seq = tile.produced - 1
        record = next((r for r in tile.captured if r.get("seq") == seq), None)
        if record is None or record["status"] != rm.OK:
            problems.append(f"tile {tile.tile}: rescale paired after the restart with tile {late} late: "
                            f"{record and rpp.record_text(record)}, expected OK")
        status = await tile.read(rpp.REG["LINK_STATUS"])
        if status != rpp.LINK_UP:
            problems.append(f"tile {tile.tile}: LINK_STATUS 0x{status:x} after the paired rescale, expected UP")
    return problems


async def disable_ring(env, first):
    """ENABLE cleared on `first`, and on the others once up has fallen on every tile. Every other tile has seen
    up fall while it was still enabled and is down, and `first` is not."""
    problems = []
    await env.tiles[first].write(rpp.REG["LINK_CTRL"], 0)
    for _ in range(1000):
        if not any(env.monitor.up_last):
            break
        await RisingEdge(env.dut.clk_i)
    else:
        problems.append(f"up still driven on tiles {env.monitor.up_last} 1,000 cycles after the disable of tile {first}")
    for step in range(1, env.count):
        await env.tiles[(first + step) % env.count].write(rpp.REG["LINK_CTRL"], 0)
    await ClockCycles(env.dut.clk_i, 16)
    for tile in env.tiles:
        status = await tile.read(rpp.REG["LINK_STATUS"])
        down = tile.tile != first
        if status != (rpp.LINK_DOWN if down else 0):
            problems.append(f"tile {tile.tile}: LINK_STATUS 0x{status:x} after the disable from tile {first}, "
                            "expected " + ("DOWN" if down else "0"))
        if down:
            tile.model.link_down = True
            tile.model.irq_status |= rpp.IRQ_LINK
    return problems


async def clear_down(env):
    """DOWN and the interrupts cleared on every tile."""
    for tile in env.tiles:
        await tile.write(rpp.REG["LINK_STATUS"], rpp.LINK_DOWN)
        await tile.quiesce_irq()


@cocotb.test(**LONG)
async def test_restart_stale_ready(dut):
    env = await setup(dut, seq_base=0x0800)
    need_tiles(env, 2, 3)
    need_rescale(env)
    count = env.count
    shares = rpp.Shares.of([3, 1] if count == 2 else [2, 2, 2])
    level = 4 if count == 2 else 6
    params = make_params(env, level, seed=17)
    await env.run([env.put_table(0, params, shares)])
    rows_limb = env.cfg.rows_per_limb(10)
    lonely = 0
    if shares.owner(level - 1) == lonely:
        raise TestFailure("the lonely tile must not own the dropped prime")
    addr = env.put_image(env.random_image(level, 1), level)
    await env.run([load_line(env, 1, addr, level, 1, 0)])
    src = min(level, shares.stated_q)
    rescale = f"rescale h2 h1 row={src * rows_limb} scratch=h3@{2 * src * rows_limb}"
    tile0 = env.tiles[lonely]

    # CE9: tile 0 alone issues a rescale, whose READY every peer counts; then ENABLE is cleared everywhere
    env.group.lockstep = False
    seq = tile0.produced
    before = own_readies(env, lonely)
    await tile0.submit([rescale])
    await wait_ready(env, lonely, before)
    await ClockCycles(dut.clk_i, 200)
    problems = []
    if await tile0.read("RETIRED") != seq:
        problems.append("tile 0 retired its rescale while no peer had issued it")
    problems += await disable_ring(env, lonely)
    await tile0.wait_retired(max_cycles=20_000)
    record = env.records(seq)[lonely]
    if record is None or record["status"] != rpp.LINK_ERROR:
        problems.append(f"tile 0: {record and rpp.record_text(record)} after ENABLE was cleared, expected LINK_ERROR")
    fail_if(problems)
    await env.check()
    await clear_down(env)
    env.group.lockstep = True
    env.group.sync()
    await env.link_start(0x0900)
    fail_if(await paired_late(env, rescale, lonely))
    await store_and_compare(env, [2])
    env.log.info("stale READY counts: tile 0's rescale before the restart retired LINK_ERROR, and after it "
                 "the peers waited for its new READY")

    # a READY queued while tile 0 is enabled alone, then a restart straight after its rescale retires
    fail_if(await disable_ring(env, lonely))
    await env.check()
    await clear_down(env)
    env.group.lockstep = False
    await tile0.write(rpp.REG["LINK_CTRL"], 1)
    seq = tile0.produced
    before = own_readies(env, lonely)
    await tile0.submit([rescale])
    await ClockCycles(dut.clk_i, 300)
    problems = []
    if own_readies(env, lonely) != before:
        problems.append("tile 0 sent a READY while its upstream was not enabled")
    if await tile0.read("RETIRED") != seq:
        problems.append("tile 0 retired its rescale while its link was not live")
    await tile0.write(rpp.REG["LINK_CTRL"], 0)
    await tile0.wait_retired(max_cycles=20_000)
    await tile0.write(rpp.REG["SEQ_BASE"], 0x0A00)
    await tile0.write(rpp.REG["LINK_CTRL"], 1)
    record = env.records(seq)[lonely]
    if record is None or record["status"] != rpp.LINK_ERROR:
        problems.append(f"tile 0: {record and rpp.record_text(record)} with its link not live, expected LINK_ERROR")
    status = await tile0.read(rpp.REG["LINK_STATUS"])
    if status & rpp.LINK_DOWN:
        problems.append(f"tile 0: LINK_STATUS 0x{status:x}, DOWN without an upstream that was up")
    env.group.lockstep = True
    env.group.sync()
    await env.link_start(0x0A00)
    problems += await paired_late(env, rescale, lonely)
    fail_if(problems)
    await env.check()
    await store_and_compare(env, [2])
    await env.idle_and_drained()
