# =============================================================================
# test_ntt.py : transform engine tests against the reference loops
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import ntt_ref as ref


def watchdog_us(layout_us):
    """Cycle watchdog of a test: its layout-size length with margin; none for the full-size runs."""
    if os.environ.get("RP_NTT_BIG"):
        return None
    return layout_us * int(os.environ.get("RP_NTT_WATCHDOG_SCALE", "1"))

# the largest N of the throughput runs; 2^16 at full size is long
BIG = int(os.environ.get("RP_NTT_BIG", "0"))
# issue-stall profile of the throughput runs
PROFILE = int(os.environ.get("RP_NTT_PROFILE", "0"))


class Env:
    """Drives the testbench and records completions."""

    def __init__(self, dut):
        self.dut = dut
        self.sel = int(dut.cfg_sel.value)
        self.cfg = ref.CONFIGS[self.sel]
        self.cycle = 0
        self.dones = []
        self.errs = []
        self.accepts = []
        self.bfly = 0
        self.sets = {}
        self.profile = {}
        self.trace = []

    # -- clock, reset, monitor ------------------------------------------------

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        for name in ("const_valid", "uop_valid", "uop_skip", "err_en", "load_req", "dump_req"):
            getattr(dut, name).value = 0
        for name in ("const_set", "const_index", "const_data", "uop_op", "uop_set", "uop_prime",
                     "uop_log_n", "uop_src", "uop_dst", "uop_ctx", "err_bank", "err_row",
                     "dump_lo", "dump_hi"):
            getattr(dut, name).value = 0
        dut.stall_pct.value = 0
        await self.reset()
        cocotb.start_soon(self.monitor())

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.rst_n.value) == 0:
                continue
            if int(dut.done_valid.value):
                self.dones.append((self.cycle, int(dut.done_ctx.value)))
            if int(dut.err_valid.value):
                self.errs.append((self.cycle, int(dut.err_ctx.value), int(dut.err_code.value)))
            if int(dut.uop_valid.value) and int(dut.uop_ready.value):
                self.accepts.append(self.cycle)
            if int(dut.bfly.value):
                self.bfly += 1
            if PROFILE and int(dut.busy.value):
                core = dut.u_ntt.u_core
                if int(core.fire.value):
                    reason = "issue"
                elif not int(core.op_valid_q.value):
                    reason = "no_tile" if not int(core.gen_active_q.value) else "gen"
                elif not int(core.operands_free.value):
                    reason = "operands"
                else:
                    reason = "twiddle"
                self.profile[reason] = self.profile.get(reason, 0) + 1
                if PROFILE > 1:
                    self.trace.append((self.cycle, reason))

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # -- parameter sets -------------------------------------------------------

    async def load_set(self, set_index, log_n, count, rng, primes=None):
        primes = primes or ref.random_primes(count, log_n, self.cfg["word_bits"], rng)
        dut = self.dut
        for index, prime in enumerate(primes):
            for offset, value in prime.table_words(index):
                dut.const_valid.value = 1
                dut.const_set.value = set_index
                dut.const_index.value = offset
                dut.const_data.value = value
                await RisingEdge(dut.clk)
        dut.const_valid.value = 0
        await RisingEdge(dut.clk)
        self.sets[set_index] = (log_n, primes)
        return primes

    # -- scratchpad contents --------------------------------------------------

    async def write_rows(self, rows):
        digits = self.cfg["banks"] * 32
        with open("spad_load.hex", "w") as handle:
            for row in sorted(rows):
                handle.write(f"@{row:x}\n{rows[row]:0{digits}x}\n")
        self.dut.load_req.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.load_req.value = 0
        await RisingEdge(self.dut.clk)

    async def read_rows(self, first, count):
        dut = self.dut
        dut.dump_lo.value = first
        dut.dump_hi.value = first + count - 1
        dut.dump_req.value = 1
        await RisingEdge(dut.clk)
        dut.dump_req.value = 0
        await RisingEdge(dut.clk)
        values = []
        with open("spad_dump.hex") as handle:
            for line in handle:
                line = line.split("//")[0].strip()
                if not line or line.startswith("@"):
                    continue
                values.append(int(line, 16))
        assert len(values) == count, f"dump gave {len(values)} rows, expected {count}"
        return values

    async def write_limb(self, row, log_n, coeffs):
        rows = ref.limb_to_rows(self.cfg, log_n, coeffs)
        await self.write_rows({row + index: value for index, value in enumerate(rows)})

    async def write_limbs(self, limbs):
        """limbs: list of (row, log_n, coeffs), written with one file."""
        rows = {}
        for row, log_n, coeffs in limbs:
            for index, value in enumerate(ref.limb_to_rows(self.cfg, log_n, coeffs)):
                rows[row + index] = value
        await self.write_rows(rows)

    async def read_limb(self, row, log_n):
        rows = await self.read_rows(row, ref.rows_per_limb(self.cfg, log_n))
        return ref.rows_to_limb(self.cfg, log_n, rows)

    # -- micro-operations -----------------------------------------------------

    async def issue(self, uops):
        dut = self.dut
        for uop in uops:
            dut.uop_valid.value = 1
            dut.uop_op.value = uop["op"]
            dut.uop_set.value = uop["set"]
            dut.uop_prime.value = uop["prime"]
            dut.uop_log_n.value = uop["log_n"]
            dut.uop_src.value = uop["src"]
            dut.uop_dst.value = uop["dst"]
            dut.uop_ctx.value = uop.get("ctx", 0)
            dut.uop_skip.value = uop.get("skip", 0)
            while True:
                await RisingEdge(dut.clk)
                if int(dut.uop_ready.value):
                    break
        dut.uop_valid.value = 0
        dut.uop_skip.value = 0

    async def run(self, uops, timeout=None):
        """Issue uops back to back and wait for all their done events."""
        start = len(self.dones)
        first_accept = len(self.accepts)
        await self.issue(uops)
        limit = timeout or 200000
        waited = 0
        while len(self.dones) < start + len(uops):
            await RisingEdge(self.dut.clk)
            waited += 1
            assert waited < limit, f"{len(self.dones) - start} of {len(uops)} done after {limit} cycles"
        await self.cycles(2)
        assert len(self.dones) == start + len(uops), "extra done events"
        assert int(self.dut.busy.value) == 0, "busy after the last done"
        return self.accepts[first_accept], self.dones[-1][0]


def uop(op, set_index, prime, log_n, src, dst, ctx=0, skip=0):
    return dict(op=op, set=set_index, prime=prime, log_n=log_n, src=src, dst=dst, ctx=ctx, skip=skip)


def sizes(env):
    return list(range(10, env.cfg["log_n_max"] + 1))


async def setup(dut, seed):
    env = Env(dut)
    await env.start()
    return env, random.Random(seed)


def random_limb(rng, q, n):
    return [rng.randrange(q) for _ in range(n)]


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=watchdog_us(500), timeout_unit="us")
async def test_forward_exact(dut):
    """NTT bit-exact against the forward loop, then INTT back, src != dst and in place."""
    env, rng = await setup(dut, 11)
    for set_index, log_n in enumerate(sizes(env)):
        primes = await env.load_set(set_index, log_n, 2, rng)
        rows = ref.rows_per_limb(env.cfg, log_n)
        for index, prime in enumerate(primes):
            data = random_limb(rng, prime.q, 1 << log_n)
            src, dst = 0, rows + 8 * index
            await env.write_limb(src, log_n, data)
            await env.run([uop(ref.LOP_NTT, set_index, index, log_n, src, dst, ctx=index)])
            got = await env.read_limb(dst, log_n)
            want = ref.ntt_forward(data, prime.q, prime.psi, log_n)
            assert got == want, f"N=2^{log_n} q={prime.q}: forward differs at {first_diff(got, want)}"
            await env.run([uop(ref.LOP_INTT, set_index, index, log_n, dst, dst, ctx=index)])
            back = await env.read_limb(dst, log_n)
            assert back == data, f"N=2^{log_n} q={prime.q}: INTT(NTT(x)) differs at {first_diff(back, data)}"
            dut._log.info(f"N=2^{log_n} q={prime.q} ({prime.q.bit_length()} bits): exact")


@cocotb.test(timeout_time=watchdog_us(100), timeout_unit="us")
async def test_table_bounds(dut):
    """Constant-table writes one past the end of each table are ignored."""
    env, rng = await setup(dut, 17)
    log_n = sizes(env)[0]
    primes = await env.load_set(0, log_n, 2, rng)
    # one past the last prime of each table, where that index is no other table's
    limbs = env.cfg["limbs_max"]
    bases = (ref.TBL_PRIME, ref.TBL_QINV, ref.TBL_R2, ref.TBL_HALF)
    stray = [base + limbs for base in bases if base + limbs not in bases and base + limbs < ref.TBL_SEED]
    assert stray, "no free index past the constant tables in this configuration"
    for offset in stray:
        dut.const_valid.value = 1
        dut.const_set.value = 0
        dut.const_index.value = offset
        dut.const_data.value = rng.getrandbits(env.cfg["word_bits"])
        await RisingEdge(dut.clk)
    dut.const_valid.value = 0
    await RisingEdge(dut.clk)
    for index, prime in enumerate(primes):
        data = random_limb(rng, prime.q, 1 << log_n)
        await env.write_limb(0, log_n, data)
        await env.run([uop(ref.LOP_NTT, 0, index, log_n, 0, 0, ctx=index)])
        got = await env.read_limb(0, log_n)
        want = ref.ntt_forward(data, prime.q, prime.psi, log_n)
        assert got == want, f"q={prime.q}: forward differs after stray table writes at {first_diff(got, want)}"
    dut._log.info(f"stray writes at {stray} left both primes exact")


def first_diff(got, want):
    for index, (a, b) in enumerate(zip(got, want)):
        if a != b:
            return f"element {index}: {a} != {b}"
    return "length"


@cocotb.test(timeout_time=watchdog_us(200), timeout_unit="us")
async def test_negacyclic_product(dut):
    """a * b = INTT(NTT(a) .* NTT(b)) against the schoolbook product."""
    env, rng = await setup(dut, 12)
    log_n = 10
    primes = await env.load_set(0, log_n, 2, rng)
    rows = ref.rows_per_limb(env.cfg, log_n)
    for index, prime in enumerate(primes):
        q = prime.q
        a = random_limb(rng, q, 1 << log_n)
        b = random_limb(rng, q, 1 << log_n)
        await env.write_limbs([(0, log_n, a), (rows, log_n, b)])
        await env.run([uop(ref.LOP_NTT, 0, index, log_n, 0, 0),
                       uop(ref.LOP_NTT, 0, index, log_n, rows, rows)])
        fa = await env.read_limb(0, log_n)
        fb = await env.read_limb(rows, log_n)
        await env.write_limb(2 * rows, log_n, [x * y % q for x, y in zip(fa, fb)])
        await env.run([uop(ref.LOP_INTT, 0, index, log_n, 2 * rows, 3 * rows)])
        got = await env.read_limb(3 * rows, log_n)
        assert got == ref.negacyclic_mul(a, b, q), f"q={q}: product differs"


@cocotb.test(timeout_time=watchdog_us(300), timeout_unit="us")
async def test_limb_groups(dut):
    """Eight limbs of N = 2^10 in one stream each way, grouped into tiles where the build packs limbs."""
    env, rng = await setup(dut, 19)
    cfg = env.cfg
    log_n = 10
    primes = await env.load_set(0, log_n, 4, rng)
    rows = ref.rows_per_limb(cfg, log_n)
    limbs = []
    for index in range(8):
        prime = primes[index % len(primes)]
        limbs.append((index % len(primes), index * rows, random_limb(rng, prime.q, 1 << log_n)))
    await env.write_limbs([(row, log_n, data) for _, row, data in limbs])

    # two groups of consecutive limbs each way, the second group right behind the first
    await env.run([uop(ref.LOP_NTT, 0, p, log_n, r, r, ctx=k) for k, (p, r, _) in enumerate(limbs)])
    for index, row, data in limbs:
        prime = primes[index]
        got = await env.read_limb(row, log_n)
        want = ref.ntt_forward(data, prime.q, prime.psi, log_n)
        assert got == want, f"limb at row {row}: forward {first_diff(got, want)}"
    await env.run([uop(ref.LOP_INTT, 0, p, log_n, r, r, ctx=k) for k, (p, r, _) in enumerate(limbs)])
    for _, row, data in limbs:
        got = await env.read_limb(row, log_n)
        assert got == data, f"limb at row {row}: round trip {first_diff(got, data)}"


@cocotb.test(timeout_time=watchdog_us(500), timeout_unit="us")
async def test_mixed_stream(dut):
    """Several sets resident, log_n changing between consecutive uops, grant stalls."""
    env, rng = await setup(dut, 13)
    dut.stall_pct.value = 40
    plan = []
    for set_index, log_n in enumerate(sizes(env)):
        primes = await env.load_set(set_index, log_n, 3, rng)
        plan.append((set_index, log_n, primes))
    row = 0
    limbs = []
    for turn in range(2):
        for set_index, log_n, primes in plan:
            index = rng.randrange(len(primes))
            data = random_limb(rng, primes[index].q, 1 << log_n)
            rows = ref.rows_per_limb(env.cfg, log_n)
            in_place = (turn == 0)
            dst = row if in_place else row + rows
            limbs.append((set_index, index, log_n, row, dst, data))
            row += rows if in_place else 2 * rows
    assert row <= env.cfg["rows"]
    await env.write_limbs([(src, log_n, data) for _, _, log_n, src, _, data in limbs])
    forward = [uop(ref.LOP_NTT, s, p, n, src, dst, ctx=k % 8) for k, (s, p, n, src, dst, _) in enumerate(limbs)]
    rng.shuffle(forward)
    await env.run(forward)
    for set_index, index, log_n, src, dst, data in limbs:
        prime = env.sets[set_index][1][index]
        got = await env.read_limb(dst, log_n)
        assert got == ref.ntt_forward(data, prime.q, prime.psi, log_n), f"N=2^{log_n} set {set_index}: forward"
    inverse = [uop(ref.LOP_INTT, s, p, n, dst, dst) for s, p, n, _, dst, _ in limbs]
    rng.shuffle(inverse)
    await env.run(inverse)
    for set_index, index, log_n, src, dst, data in limbs:
        got = await env.read_limb(dst, log_n)
        assert got == data, f"N=2^{log_n} set {set_index}: round trip"
    dut.stall_pct.value = 0


@cocotb.test(timeout_time=watchdog_us(100), timeout_unit="us")
async def test_skip_and_error(dut):
    """Skip completes with no access; an uncorrectable read reports once and completes."""
    env, rng = await setup(dut, 14)
    log_n = 10
    primes = await env.load_set(0, log_n, 1, rng)
    rows = ref.rows_per_limb(env.cfg, log_n)
    data = random_limb(rng, primes[0].q, 1 << log_n)
    await env.write_limb(0, log_n, data)
    grants = int(dut.grants.value)
    await env.run([uop(ref.LOP_NTT, 0, 0, log_n, 0, 0, ctx=5, skip=1)])
    assert int(dut.grants.value) == grants, "skipped uop touched the scratchpad"
    assert env.dones[-1][1] == 5
    # skip between real work keeps order and data
    await env.run([uop(ref.LOP_NTT, 0, 0, log_n, 0, rows, ctx=1),
                   uop(ref.LOP_NTT, 0, 0, log_n, 0, 0, ctx=2, skip=1),
                   uop(ref.LOP_INTT, 0, 0, log_n, rows, rows, ctx=3)])
    assert [ctx for _, ctx in env.dones[-3:]] == [1, 2, 3]
    assert await env.read_limb(rows, log_n) == data
    # uncorrectable word inside the source limb
    dut.err_en.value = 1
    dut.err_bank.value = 1
    dut.err_row.value = 2
    errs = len(env.errs)
    await env.run([uop(ref.LOP_NTT, 0, 0, log_n, 0, 2 * rows, ctx=6),
                   uop(ref.LOP_NTT, 0, 0, log_n, rows, 3 * rows, ctx=7)])
    dut.err_en.value = 0
    reported = env.errs[errs:]
    assert [(ctx, code) for _, ctx, code in reported] == [(6, 2)], f"errors {reported}"
    got = await env.read_limb(3 * rows, log_n)
    assert got == ref.ntt_forward(data, primes[0].q, primes[0].psi, log_n), "limb after the error"


@cocotb.test(timeout_time=watchdog_us(100), timeout_unit="us")
async def test_reset_under_traffic(dut):
    """Reset in the middle of a stream, then a clean transform."""
    env, rng = await setup(dut, 15)
    log_n = env.cfg["log_n_max"] if env.cfg["lanes"] <= 8 else 12
    primes = await env.load_set(1, log_n, 2, rng)
    rows = ref.rows_per_limb(env.cfg, log_n)
    data = random_limb(rng, primes[1].q, 1 << log_n)
    await env.write_limb(0, log_n, data)
    cocotb.start_soon(env.issue([uop(ref.LOP_NTT, 1, 1, log_n, 0, rows * (k + 1)) for k in range(4)]))
    await env.cycles(300)
    await env.reset()
    dut.uop_valid.value = 0
    await env.cycles(5)
    assert int(dut.busy.value) == 0
    await env.run([uop(ref.LOP_NTT, 1, 1, log_n, 0, rows)])
    got = await env.read_limb(rows, log_n)
    assert got == ref.ntt_forward(data, primes[1].q, primes[1].psi, log_n)


@cocotb.test(timeout_time=watchdog_us(1200), timeout_unit="us")
async def test_throughput(dut):
    """Back-to-back NTT then INTT over 8 limbs: busy butterfly slots."""
    env, rng = await setup(dut, 16)
    full = env.cfg["lanes"] >= 64
    points = [n for n in (10, 12, 14, 16) if n <= env.cfg["log_n_max"]]
    if full and not BIG:
        points = [n for n in points if n < 16]
    for set_index, log_n in enumerate(points):
        primes = await env.load_set(set_index, log_n, 8, rng)
        rows = ref.rows_per_limb(env.cfg, log_n)
        limbs = min(8, env.cfg["rows"] // rows)
        datas = [random_limb(rng, primes[k].q, 1 << log_n) for k in range(limbs)]
        await env.write_limbs([(k * rows, log_n, datas[k]) for k in range(limbs)])
        stream = [uop(ref.LOP_NTT, set_index, k, log_n, k * rows, k * rows) for k in range(limbs)]
        stream += [uop(ref.LOP_INTT, set_index, k, log_n, k * rows, k * rows) for k in range(limbs)]
        bfly = env.bfly
        env.profile = {}
        first, last = await env.run(stream)
        if PROFILE:
            dut._log.info(f"N=2^{log_n} issue profile {env.profile}")
        if PROFILE > 1:
            runs = []
            for cycle, reason in env.trace:
                if reason == "issue":
                    continue
                if runs and runs[-1][1] == reason and runs[-1][0] + runs[-1][2] == cycle - first:
                    runs[-1][2] += 1
                else:
                    runs.append([cycle - first, reason, 1])
            for start, reason, length in runs:
                dut._log.info(f"N=2^{log_n} stall {reason} at {start} for {length}")
            env.trace = []
        busy = env.bfly - bfly
        span = last - first + 1
        ideal = 2 * limbs * (1 << log_n) // 2 * log_n // env.cfg["lanes"]
        fraction = busy / span
        dut._log.info(f"N=2^{log_n}: {limbs} limbs NTT+INTT, {span} cycles, {busy} butterfly cycles "
                      f"(ideal {ideal}), busy fraction {fraction:.3f}")
        assert busy == ideal, "butterfly cycle count differs from the ideal"
        for k in range(limbs):
            got = await env.read_limb(k * rows, log_n)
            assert got == datas[k], f"N=2^{log_n} limb {k}: round trip"
        if full and log_n in (12, 14):
            assert fraction >= 0.90, f"N=2^{log_n}: busy fraction {fraction:.3f} below 0.90"


# -----------------------------------------------------------------------------
# Dependent micro-operations
# -----------------------------------------------------------------------------


class RowImage:
    """Scratchpad rows as the reference sees them, with transforms applied in order."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.rows = {}

    def put(self, row, log_n, coeffs):
        for index, value in enumerate(ref.limb_to_rows(self.cfg, log_n, coeffs)):
            self.rows[row + index] = value

    def get(self, row, log_n):
        count = ref.rows_per_limb(self.cfg, log_n)
        return ref.rows_to_limb(self.cfg, log_n, [self.rows.get(row + k, 0) for k in range(count)])

    def apply(self, op, prime, log_n, src, dst):
        data = self.get(src, log_n)
        if op == ref.LOP_NTT:
            data = ref.ntt_forward(data, prime.q, prime.psi, log_n)
        else:
            data = ref.ntt_inverse(data, prime.q, prime.psi, log_n)
        self.put(dst, log_n, data)


@cocotb.test(timeout_time=watchdog_us(1500), timeout_unit="us")
async def test_dependent_chains(dut):
    """Back-to-back transforms that read rows the previous ones write, over several N."""
    env, rng = await setup(dut, 17)
    cfg = env.cfg
    word_bits = cfg["word_bits"]
    large = min(12, cfg["log_n_max"])
    small = large - 2
    middle = large - 1
    # one modulus for every N, so any limb's result is a canonical input of another N
    primes = ref.random_primes(2, large, word_bits, rng)
    await env.load_set(0, large, 2, rng, primes)
    await env.load_set(1, small, 2, rng, [ref.Prime(p.q, small, word_bits, rng) for p in primes])
    await env.load_set(2, middle, 2, rng, [ref.Prime(p.q, middle, word_bits, rng) for p in primes])
    by_set = {0: (large, env.sets[0][1]), 1: (small, env.sets[1][1]), 2: (middle, env.sets[2][1])}
    limb = ref.rows_per_limb(cfg, large)
    assert 4 * limb <= cfg["rows"]
    part = ref.rows_per_limb(cfg, small)

    def step(op, set_index, prime, src, dst):
        log_n, set_primes = by_set[set_index]
        image.apply(op, set_primes[prime], log_n, src, dst)
        return uop(op, set_index, prime, log_n, src, dst)

    for stall in (0, 40):
        dut.stall_pct.value = stall
        image = RowImage(cfg)
        start = []
        for k in range(4):
            data = random_limb(rng, primes[0].q if k < 3 else primes[1].q, 1 << large)
            image.put(k * limb, large, data)
            start.append((k * limb, large, data))
        await env.write_limbs(start)
        a, b, c, d = (k * limb for k in range(4))
        stream = [
            # in place, one limb, each reading the one before
            step(ref.LOP_NTT, 0, 0, a, a),
            step(ref.LOP_INTT, 0, 0, a, a),
            # smaller N on rows inside the limb just written, then the limb again
            step(ref.LOP_NTT, 1, 0, a, a),
            step(ref.LOP_NTT, 2, 0, a + part, a + part),
            step(ref.LOP_INTT, 1, 0, a + 3 * part, a + 3 * part),
            step(ref.LOP_NTT, 0, 0, a, c),
            # out of place onto a destination still being read, then in place on it
            step(ref.LOP_INTT, 0, 0, c, b),
            step(ref.LOP_NTT, 0, 0, b, b),
            step(ref.LOP_NTT, 2, 0, b + 2 * part, a + 2 * part),
            step(ref.LOP_INTT, 0, 0, a, a),
            # an independent chain on another prime
            step(ref.LOP_NTT, 0, 1, d, d),
            step(ref.LOP_INTT, 0, 1, d, d),
            step(ref.LOP_NTT, 0, 1, d, d),
        ]
        await env.run(stream)
        for row in (a, b, c, d):
            got = await env.read_limb(row, large)
            want = image.get(row, large)
            assert got == want, f"stall {stall}%: limb at row {row}: {first_diff(got, want)}"
        dut._log.info("stall %d%%: %d dependent transforms over N = 2^%d to 2^%d match", stall,
                      len(stream), small, large)
    dut.stall_pct.value = 0


# -----------------------------------------------------------------------------
# Twiddle ring
# -----------------------------------------------------------------------------


@cocotb.test(timeout_time=watchdog_us(1500), timeout_unit="us")
async def test_ring_wrap_and_stall(dut):
    """Limbs of different N back to back, then a limb right behind a long scratchpad stall."""
    env, rng = await setup(dut, 18)
    cfg = env.cfg
    twf = dut.u_ntt.u_twf

    # The ring holds the largest table of the build, so the sizes grow from 2^12 until
    # the stream's tables make twice the ring: each stream then wraps it, and a stall fills it.
    ring = ref.twf_ring_words(cfg)
    steps = [0, 2, 0, 1, 2, 1, 0, 2, 0]
    large = min(12, cfg["log_n_max"])
    while large < cfg["log_n_max"] and sum(ref.twf_table_words(cfg, large - k) for k in steps) < 2 * ring:
        large += 1
    words = sum(ref.twf_table_words(cfg, large - k) for k in steps)
    assert words >= 2 * ring, f"tables of {words} words cannot wrap a ring of {ring} twice"
    plan = {}
    for set_index, log_n in enumerate((large, large - 1, large - 2)):
        plan[log_n] = (set_index, await env.load_set(set_index, log_n, 3, rng))

    wraps = 0

    async def count_wraps():
        nonlocal wraps
        previous = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            pointer = int(twf.write_ptr.value)
            if pointer < previous:
                wraps += 1
            previous = pointer

    cocotb.start_soon(count_wraps())

    # one direction at a time, so that the order of sizes alternates inside the stream
    order = [large - k for k in steps]
    row = 0
    limbs = []
    for log_n in order:
        set_index, primes = plan[log_n]
        index = rng.randrange(len(primes))
        data = random_limb(rng, primes[index].q, 1 << log_n)
        limbs.append((set_index, index, log_n, row, data))
        row += ref.rows_per_limb(cfg, log_n)
    assert row <= cfg["rows"]
    await env.write_limbs([(src, log_n, data) for _, _, log_n, src, data in limbs])
    await env.run([uop(ref.LOP_NTT, s, p, n, r, r, ctx=k % 8) for k, (s, p, n, r, _) in enumerate(limbs)])
    forward_wraps = wraps
    assert forward_wraps > 0, f"the forward stream of {words} table words never wrapped the ring"
    for set_index, index, log_n, src, data in limbs:
        prime = plan[log_n][1][index]
        got = await env.read_limb(src, log_n)
        want = ref.ntt_forward(data, prime.q, prime.psi, log_n)
        assert got == want, f"N=2^{log_n} at row {src}: forward {first_diff(got, want)}"
    await env.run([uop(ref.LOP_INTT, s, p, n, r, r) for s, p, n, r, _ in reversed(limbs)])
    assert wraps > forward_wraps, f"the inverse stream of {words} table words never wrapped the ring"
    dut._log.info(f"N = 2^{large - 2} to 2^{large}: {words} table words each way, "
                  f"{wraps} wraps of the ring of {ring} words")
    for set_index, index, log_n, src, data in limbs:
        got = await env.read_limb(src, log_n)
        assert got == data, f"N=2^{log_n} at row {src}: round trip {first_diff(got, data)}"

    # The scratchpad grants nothing for at least 3000 cycles and until the ring has
    # been full for 500, so the tables queue up in the ring until it is full, and the
    # transform restarts behind them. While the pool is free the bulk writes a word
    # every 4 cycles (W64) or 2 (W32), so the stall gives up after twice the time it
    # takes to fill an empty ring.
    stall_limit = 3000 + 8 * ring
    for direction in (ref.LOP_NTT, ref.LOP_INTT):
        image = RowImage(cfg)
        for _, _, log_n, src, data in limbs:
            image.put(src, log_n, data)
        await env.write_limbs([(src, log_n, data) for _, _, log_n, src, data in limbs])
        stream = []
        for set_index, index, log_n, src, _ in limbs:
            image.apply(direction, plan[log_n][1][index], log_n, src, src)
            stream.append(uop(direction, set_index, index, log_n, src, src))
        start = len(env.dones)
        dut.stall_pct.value = 0
        runner = cocotb.start_soon(env.run(stream))
        while len(env.dones) == start:
            await RisingEdge(dut.clk)
        dut.stall_pct.value = 100
        stalled = full = 0
        while (stalled < 3000 or full < 500) and stalled < stall_limit:
            await RisingEdge(dut.clk)
            await ReadOnly()
            stalled += 1
            if not int(twf.ring_room.value):
                full += 1
        await RisingEdge(dut.clk)
        dut.stall_pct.value = 0
        await runner
        assert full > 0, f"the ring never filled during {stalled} stalled cycles"
        assert full >= 500, f"the ring was full for only {full} of {stalled} stalled cycles"
        for _, _, log_n, src, _ in limbs:
            got = await env.read_limb(src, log_n)
            want = image.get(src, log_n)
            assert got == want, f"after the stall: N=2^{log_n} at row {src}: {first_diff(got, want)}"
        dut._log.info(f"op {direction}: ring full for {full} of {stalled} stalled cycles")
