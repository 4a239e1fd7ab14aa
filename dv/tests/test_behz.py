# =============================================================================
# test_behz.py : int forms of modup and tqscale at the top level
# =============================================================================

import random

import cocotb

import rp_behz as rb
import rp_model as rm
import rp_tables as rt
from rp_env import Env, TestFailure
from test_top import LONG

HUGE = dict(timeout_time=5000, timeout_unit="ms")

INT_TABLE_BASE = 0x00A0_0000
INT_TABLE_STEP = 0x8000
KEY_RECORD     = 0x00F0_0000
MAX_REPORT     = 6

# targets from issue to retirement at N = 2^12, 6 Q, 2 P and 7 A primes, 200 cycles of latency
PERF_TARGETS = {0: {"modup": 9152, "tqscale": 24461}, 1: {"modup": 4576, "tqscale": 12231}}


# -----------------------------------------------------------------------------
# Environment and sets
# -----------------------------------------------------------------------------

async def setup(dut, seed=1, **memory):
    env = Env(dut, seed)
    await env.start()
    for port in (env.ct, env.key):
        for key, value in memory.items():
            setattr(port, key, value)
    await env.setup_ring(8)
    return env


def small_set(env, log_n=10, seed=1):
    """k_a = 2, with one P prime, so the A primes start at index Q + 1."""
    return rb.behz_set(2, 2, env.cfg.word_bits, log_n=log_n, p_count=1, seed=seed)


def largest_set(env, seed=2):
    """No P prime and the largest k_a of the layout builds' 16 primes per set."""
    return rb.behz_set(3, env.cfg.limbs_max - 3, env.cfg.word_bits, p_count=0, seed=seed)


class BehzRunner:
    """Loads, int commands and stores, each checked against the model and the bounds."""

    def __init__(self, env):
        self.env = env
        self.cfg = env.cfg
        self.rng = random.Random(17)
        self.sets = {}
        self.table_next = INT_TABLE_BASE
        self.history = []
        self.skipped = []

    def basis(self, number, params):
        addr = self.env.put_table(number, params)
        self.sets[number] = params
        line = f"basis {number} tbl=0x{addr:x}"
        self.history.append(line)
        return line

    def table(self, data):
        addr = self.table_next
        self.table_next += -(-len(data) // INT_TABLE_STEP) * INT_TABLE_STEP
        self.env.poke("key", addr, data)
        return addr

    def primes(self, number, level, ext):
        params = self.sets[number]
        return params.q[:level] + {rm.EXT_NONE: [], rm.EXT_P: params.p, rm.EXT_A: params.a}[ext]

    def load(self, handle, number, level, ext, columns, eval_domain, row):
        """columns[poly]: integers, stored as their residues."""
        params = self.sets[number]
        image = []
        for column in columns:
            limbs = []
            for prime in self.primes(number, level, ext):
                limb = [x % prime for x in column]
                if eval_domain:
                    limb = rm.ntt_forward(limb, prime, params.psi[params.primes.index(prime)])
                limbs.append(limb)
            image.append(limbs)
        addr = self.env.allocate(sum(len(limb) for poly in image for limb in poly) * self.cfg.word_bytes)
        self.env.put_image(addr, image)
        token = {rm.EXT_NONE: "", rm.EXT_P: " p", rm.EXT_A: " aux"}[ext]
        return (f"load h{handle} 0x{addr:x} set={number} level={level} polys={len(columns)} "
                f"{'eval' if eval_domain else 'coef'}{token} row={row}")

    def store(self, handle, limbs, polys, log_n):
        addr = self.env.allocate(polys * limbs * (1 << log_n) * self.cfg.word_bytes)
        return f"store h{handle} 0x{addr:x}", addr

    def fits(self, limbs, log_n, what):
        """Whether a case of so many limbs fits the scratchpad; a case that does not is logged."""
        if limbs <= self.cfg.max_limbs(log_n):
            return True
        text = (f"{what} not run on {self.cfg.name}: it needs {limbs} limbs at N = 2^{log_n} and the "
                f"scratchpad holds {self.cfg.max_limbs(log_n)}")
        self.skipped.append(text)
        self.env.log.info("%s", text)
        return False

    # -------------------------------------------------------------------------
    # Inputs
    # -------------------------------------------------------------------------

    def modup_columns(self, params, level, polys):
        big_q = rt.product(params.q[:level])
        directed = rb.modup_inputs(params, level, self.rng, 0)
        out = []
        for poly in range(polys):
            column = [x for _, x in directed] if poly == 0 else []
            out.append(column + [self.rng.randrange(big_q) for _ in range(params.n - len(column))])
        return out, {index: label for index, (label, _) in enumerate(directed)}

    def tqscale_columns(self, params, polys):
        limit = rb.tqscale_limit(params)
        directed = rb.tqscale_inputs(params, self.rng, 0)
        out = []
        for poly in range(polys):
            column = [x for _, x in directed] if poly == 0 else []
            out.append(column + [self.rng.randrange(1 - limit, limit) for _ in range(params.n - len(column))])
        return out, {index: label for index, (label, _) in enumerate(directed)}

    # -------------------------------------------------------------------------
    # Cases
    # -------------------------------------------------------------------------

    def modup_lines(self, number, level, e, polys, eval_domain, base_row=0, handles=(1, 2, 3)):
        params = self.sets[number]
        src, dst, scratch = handles
        k_a = len(params.a)
        scratch_limbs = polys * level if eval_domain else 0
        limbs = polys * (2 * level + k_a) + scratch_limbs
        title = (f"modup int, set {number} (k_a = {k_a}), l = {level}, e = {e}, {polys} polynomial(s), "
                 f"{'evaluation' if eval_domain else 'coefficient'} domain")
        if not self.fits(base_row // self.cfg.rows_per_limb(params.log_n) + limbs, params.log_n, title):
            return None
        rows = self.cfg.rows_per_limb(params.log_n)
        columns, labels = self.modup_columns(params, level, polys)
        dst_row = base_row + polys * level * rows
        scratch_row = dst_row + polys * (level + k_a) * rows
        table = self.table(params.modup_int_bytes(level, e))
        store, addr = self.store(dst, level + k_a, polys, params.log_n)
        lines = [self.load(src, number, level, rm.EXT_NONE, columns, eval_domain, base_row),
                 f"modup h{dst} h{src} row={dst_row} tbl=0x{table:x} int e={e} scratch=h{scratch}@{scratch_row}",
                 store]
        return {"kind": "modup", "title": title, "lines": lines, "number": number, "level": level, "e": e,
                "polys": polys, "eval": eval_domain, "columns": columns, "labels": labels, "addr": addr}

    def tqscale_lines(self, number, polys, eval_domain, base_row=0, handles=(1, 2, 3), columns=None):
        params = self.sets[number]
        src, dst, scratch = handles
        q_count, k_a = len(params.q), len(params.a)
        scratch_limbs = polys * (q_count + 2 * k_a if eval_domain else k_a)
        limbs = polys * (2 * q_count + k_a) + scratch_limbs
        title = (f"tqscale int, set {number} (k_a = {k_a}), {polys} polynomial(s), "
                 f"{'evaluation' if eval_domain else 'coefficient'} domain")
        if not self.fits(base_row // self.cfg.rows_per_limb(params.log_n) + limbs, params.log_n, title):
            return None
        rows = self.cfg.rows_per_limb(params.log_n)
        labels = {}
        if columns is None:
            columns, labels = self.tqscale_columns(params, polys)
        dst_row = base_row + polys * (q_count + k_a) * rows
        scratch_row = dst_row + polys * q_count * rows
        table = self.table(params.tqscale_int_bytes())
        store, addr = self.store(dst, q_count, polys, params.log_n)
        lines = [self.load(src, number, q_count, rm.EXT_A, columns, eval_domain, base_row),
                 f"tqscale h{dst} h{src} row={dst_row} tbl=0x{table:x} int t={params.t} "
                 f"scratch=h{scratch}@{scratch_row}",
                 store]
        return {"kind": "tqscale", "title": title, "lines": lines, "number": number, "level": q_count,
                "polys": polys, "eval": eval_domain, "columns": columns, "labels": labels, "addr": addr}

    async def run_cases(self, cases, max_cycles=2_000_000):
        """Every case's lines back to back, then the model's check and the bounds of each case."""
        cases = [case for case in cases if case is not None]
        lines = [line for case in cases for line in case["lines"]]
        self.history += lines
        await self.env.submit(lines)
        await self.env.wait_retired(max_cycles=max_cycles)
        try:
            await self.env.check()
        except TestFailure as failure:
            raise TestFailure(self.header(cases) + "\n" + str(failure)) from None
        problems = []
        for case in cases:
            problems += self.bounds(case)
        if problems:
            raise TestFailure(self.header(cases) + "\n" + "\n".join(problems))
        for case in cases:
            self.env.log.info("passed: %s", case["title"])

    def header(self, cases):
        text = [f"{self.cfg.name}: " + "; ".join(case["title"] for case in cases), "commands:"]
        return "\n".join(text + [f"  {line}" for line in self.history])

    def read_back(self, case, primes):
        params = self.sets[case["number"]]
        image = self.env.get_image(case["addr"], case["polys"], len(primes), params.n)
        if case["eval"]:
            image = [[rm.ntt_inverse(limb, prime, params.psi[params.primes.index(prime)])
                      for limb, prime in zip(poly, primes)] for poly in image]
        return image

    def bounds(self, case):
        """The formula of the specification and its bounds, from the stored residues."""
        params = self.sets[case["number"]]
        level = case["level"]
        q = params.q[:level]
        out_primes = q + params.a if case["kind"] == "modup" else q
        image = self.read_back(case, out_primes)
        problems = []
        offsets = {}
        for poly, column in enumerate(case["columns"]):
            for index, x in enumerate(column):
                got = [limb[index] for limb in image[poly]]
                label = case["labels"].get(index) if poly == 0 else None
                where = f"{case['title']}: polynomial {poly} coefficient {index}" + (
                    f" (directed input '{label}')" if label else "")
                try:
                    if case["kind"] == "modup":
                        residues = [x % prime for prime in q]
                        expected = residues + rb.behz_modup(residues, q, params.a, case["e"])
                        offset = rb.behz_modup_check(residues, q, params.a, case["e"], got[level:])
                        if got[:level] != residues:
                            raise rb.BehzCheckError("the Q limbs are not the source's")
                    else:
                        xq = [x % prime for prime in q]
                        xa = [x % prime for prime in params.a]
                        expected = rb.behz_tqscale(xq, xa, q, params.a, params.t)
                        offset = rb.behz_tqscale_check(xq, xa, q, params.a, params.t, got)
                        if offset is None:
                            raise rb.BehzCheckError("the input lies outside the bound of the fast floor")
                    if got != expected:
                        raise rb.BehzCheckError("differs from the formula of the specification")
                    offsets[offset] = offsets.get(offset, 0) + 1
                except rb.BehzCheckError as error:
                    if len(problems) < MAX_REPORT:
                        problems.append(f"{where}: {error}\n    input x = {x}\n    observed {got}")
                    else:
                        problems.append("...")
                        return problems
        self.env.log.info("%s: offsets from the HPS result %s", case["title"], dict(sorted(offsets.items())))
        return problems


# -----------------------------------------------------------------------------
# Both int commands against the model and the bounds
# -----------------------------------------------------------------------------

async def modup_sweep(dut, largest):
    env = await setup(dut)
    runner = BehzRunner(env)
    params = largest_set(env) if largest else small_set(env)
    await env.run([runner.basis(0, params)])
    top = len(params.q)
    shapes = [(1, 16, False, 1), (top, 32, False, 2), (top, 16, True, 3), (1, 32, True, 2),
              (top, 32, True, 1), (top, 16, False, 1)]
    ran = 0
    for level, e, eval_domain, polys in shapes:
        case = runner.modup_lines(0, level, e, polys, eval_domain)
        if case is not None:
            await runner.run_cases([case])
            ran += 1
    if ran < 4:
        raise TestFailure(f"only {ran} modup int shapes fit {env.cfg.name}")


async def tqscale_sweep(dut, largest):
    env = await setup(dut)
    runner = BehzRunner(env)
    params = largest_set(env) if largest else small_set(env)
    await env.run([runner.basis(0, params)])
    shapes = [(False, 1), (True, 1), (True, 2), (False, 3), (False, 2), (True, 3)]
    ran = 0
    for eval_domain, polys in shapes:
        case = runner.tqscale_lines(0, polys, eval_domain)
        if case is not None:
            await runner.run_cases([case])
            ran += 1
    if ran == 0:
        raise TestFailure(f"no tqscale int shape fits {env.cfg.name}")


@cocotb.test(**LONG)
async def test_behz_modup_ka2(dut):
    """modup int with k_a = 2 at l = 1 and l = L, e = 16 and 32, both domains, 1 to 3 polynomials."""
    await modup_sweep(dut, False)


@cocotb.test(**LONG)
async def test_behz_modup_ka_max(dut):
    """modup int with the largest k_a of 16 primes per set, no P primes."""
    await modup_sweep(dut, True)


@cocotb.test(**LONG)
async def test_behz_tqscale_ka2(dut):
    """tqscale int with k_a = 2, both domains, 1 to 3 polynomials."""
    await tqscale_sweep(dut, False)


@cocotb.test(**LONG)
async def test_behz_tqscale_ka_max(dut):
    """tqscale int with the largest k_a of 16 primes per set."""
    await tqscale_sweep(dut, True)


@cocotb.test(**LONG)
async def test_behz_chain_n_change(dut):
    """modup int then tqscale int of its result, on sets of N = 2^10 and 2^11 in turn, back to back."""
    env = await setup(dut)
    runner = BehzRunner(env)
    first, second = small_set(env, 10, seed=3), small_set(env, 11, seed=4)
    await env.run([runner.basis(0, first), runner.basis(1, second)])
    cases = []
    base = 0
    for number, params in ((0, first), (1, second)):
        rows = env.cfg.rows_per_limb(params.log_n)
        level, k_a = len(params.q), len(params.a)
        handles = (10 * number + 1, 10 * number + 2, 10 * number + 3)
        case = runner.modup_lines(number, level, 32 if number else 16, 1, False, base, handles)
        cases.append(case)
        base += (2 * level + k_a) * rows
    # each modup result is the source of a tqscale int, with X = c'
    chained = []
    for number, params, case in ((0, first, cases[0]), (1, second, cases[1])):
        rows = env.cfg.rows_per_limb(params.log_n)
        level, k_a = len(params.q), len(params.a)
        lifted = [[rb.behz_modup_lift([x % q for q in params.q], params.q, case["e"]) for x in column]
                  for column in case["columns"]]
        dst, scratch = 10 * number + 4, 10 * number + 5
        table = runner.table(params.tqscale_int_bytes())
        store, addr = runner.store(dst, level, 1, params.log_n)
        dst_row = base
        scratch_row = dst_row + level * rows
        base = scratch_row + k_a * rows
        chained.append({"kind": "tqscale", "title": f"tqscale int of the modup int result, set {number}",
                        "lines": [f"tqscale h{dst} h{10 * number + 2} row={dst_row} tbl=0x{table:x} int "
                                  f"t={params.t} scratch=h{scratch}@{scratch_row}", store],
                        "number": number, "level": level, "polys": 1, "eval": False, "columns": lifted,
                        "labels": {}, "addr": addr})
    if base > env.cfg.rows:
        raise TestFailure(f"the chain needs {base} rows, {env.cfg.name} has {env.cfg.rows}")
    # modup on N = 2^10, modup on 2^11, tqscale on 2^10, tqscale on 2^11, all in the ring at once
    order = [cases[0], cases[1], chained[0], chained[1]]
    stores = [case["lines"][-1] for case in order]
    lines = [case["lines"][0] for case in cases] + [cases[0]["lines"][1], cases[1]["lines"][1]]
    lines += [chained[0]["lines"][0], chained[1]["lines"][0]] + stores
    for case in order:
        case["lines"] = []
    order[0]["lines"] = lines
    await runner.run_cases(order)


# -----------------------------------------------------------------------------
# Handles with extension A
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_behz_a_handles(dut):
    """Load and store round trip, ntt and intt, add and mul of A handles on both sets."""
    env = await setup(dut)
    runner = BehzRunner(env)
    small, largest = small_set(env), largest_set(env)
    await env.run([runner.basis(0, small), runner.basis(1, largest)])
    for number, params, polys in ((0, small, 2), (1, largest, 1)):
        level, k_a = len(params.q), len(params.a)
        limbs = level + k_a
        rows = env.cfg.rows_per_limb(params.log_n)
        modulus = params.q_product * rt.product(params.a)
        columns = [[runner.rng.randrange(modulus) for _ in range(params.n)] for _ in range(polys)]
        other = [[runner.rng.randrange(modulus) for _ in range(params.n)] for _ in range(polys)]
        span = polys * limbs * rows
        if 2 * span > env.cfg.rows:
            raise TestFailure(f"set {number} needs {2 * span} rows")
        load = runner.load(1, number, level, rm.EXT_A, columns, False, 0)
        first_store, first_addr = runner.store(1, limbs, polys, params.log_n)
        back_store, back_addr = runner.store(1, limbs, polys, params.log_n)
        lines = [load, runner.load(2, number, level, rm.EXT_A, other, False, span), first_store,
                 "ntt h1 h1", "ntt h2 h2", runner.store(1, limbs, polys, params.log_n)[0], "mul h2 h1 h2",
                 runner.store(2, limbs, polys, params.log_n)[0], "intt h1 h1", back_store, "add h1 h1 h1",
                 runner.store(1, limbs, polys, params.log_n)[0]]
        runner.history += lines
        await env.run(lines)
        loaded = env.get_image(int(load.split()[2], 16), polys, limbs, params.n)
        stored = env.get_image(first_addr, polys, limbs, params.n)
        if loaded != stored:
            raise TestFailure(runner.header([]) + f"\nset {number}: the stored A handle differs from its image")
        back = env.get_image(back_addr, polys, limbs, params.n)
        if back != stored:
            raise TestFailure(runner.header([]) + f"\nset {number}: intt of ntt of the A handle is not the handle")
        env.log.info("A handles of set %d (k_a = %d): round trip, ntt, intt, mul and add passed", number, k_a)


# -----------------------------------------------------------------------------
# Refusals
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_behz_basis(dut):
    """basis refuses k_a = 1 and more than 16 primes, takes 16, and SET_INFO carries k_a."""
    env = await setup(dut)
    runner = BehzRunner(env)
    largest = largest_set(env)
    lines = [runner.basis(0, largest)]
    for number, header in ((1, rt.header_word(10, 2, 1, 1)), (2, rt.header_word(10, 2, 1, env.cfg.limbs_max - 2)),
                           (3, rt.header_word(10, 1, 0, env.cfg.limbs_max)),
                           (4, rt.header_word(10, 2, 0, env.cfg.limbs_max - 2))):
        addr = env.table_addr(number)
        env.poke("key", addr, rt.table_bytes([header]))
        lines.append(f"basis {number} tbl=0x{addr:x}")
    await env.run(lines)
    expected = [(rm.OK, 0), (rm.INVALID, rm.INV_SET), (rm.INVALID, rm.INV_SET), (rm.INVALID, rm.INV_SET),
                (rm.OK, 0)]
    got = [(record["status"], record["detail"]) for record in env.model.records[-5:]]
    if got != expected:
        raise TestFailure(f"the model gives {got} for the basis refusals, the specification {expected}")
    problems = []
    valid = await env.read("SET_VALID")
    if valid & 0x1F != 0b10001:
        problems.append(f"SET_VALID 0x{valid:x}, expected sets 0 and 4")
    for number, want in ((0, largest.header()), (4, rt.header_word(10, 2, 0, env.cfg.limbs_max - 2))):
        info = await env.read(rm.REG["SET_INFO"] + 4 * number)
        if info != want:
            problems.append(f"SET_INFO[{number}] 0x{info:x}, expected 0x{want:x}")
    if problems:
        raise TestFailure("\n".join(["commands:"] + [f"  {line}" for line in lines] + problems))


def invalid_cases(runner, tables):
    """(line, expected detail) in the order of the checks, the ones that poison a source last."""
    env = runner.env
    t = runner.sets[0].t
    modup_tbl, tq_tbl, conv = tables
    cases = [
        # modup int
        (f"modup h40 h30 row=1280 tbl=0x{modup_tbl:x} int e=16", rm.INV_HANDLE),
        (f"modup h40 h5 row=1280 tbl=0x{modup_tbl:x} int e=16", rm.INV_SHAPE),
        (f"modup h40 h2 row=1280 tbl=0x{modup_tbl:x} int e=16", rm.INV_SHAPE),
        (f"modup h40 h3 row=1280 tbl=0x{modup_tbl:x} int e=15", rm.INV_SHAPE),
        (f"modup h40 h1 row=1280 tbl=0x{modup_tbl:x} int e=0", rm.INV_EXP),
        (f"modup h40 h1 row=1280 tbl=0x{modup_tbl:x} int e=15", rm.INV_EXP),
        (f"modup h40 h1 row=1280 tbl=0x{modup_tbl:x} int e=33", rm.INV_EXP),
        (f"modup h40 h1 row=1280 tbl=0x{modup_tbl:x} int e=255", rm.INV_EXP),
        (f"modup h40 h1 row=1280 tbl=0x{modup_tbl + 8:x} int e=15", rm.INV_EXP),
        (f"modup h40 h1 row=1280 tbl=0x{modup_tbl + 8:x} int e=16", rm.INV_ALIGN),
        (f"modup h40 h1 row={env.cfg.rows - 64} tbl=0x{modup_tbl:x} int e=16", rm.INV_REGION),
        (f"modup h40 h6 row=1280 tbl=0x{modup_tbl:x} int e=16 scratch=h41@{env.cfg.rows - 64}", rm.INV_REGION),
        (f"modup h40 h1 row=64 tbl=0x{modup_tbl:x} int e=16", rm.INV_OVERLAP),
        (f"modup h40 h6 row=1280 tbl=0x{modup_tbl:x} int e=16 scratch=h6@1536", rm.INV_OVERLAP),
        (f"modup h40 h6 row=1280 tbl=0x{modup_tbl:x} int e=16 scratch=h41@1344", rm.INV_OVERLAP),
        # tqscale int
        (f"tqscale h40 h30 row=1280 tbl=0x{tq_tbl:x} int t={t} scratch=h41@1536", rm.INV_HANDLE),
        (f"tqscale h40 h2 row=1280 tbl=0x{tq_tbl:x} int t={t + 2} scratch=h41@1536", rm.INV_T),
        (f"tqscale h40 h5 row=1280 tbl=0x{tq_tbl:x} int t={t} scratch=h41@1536", rm.INV_SHAPE),
        (f"tqscale h40 h1 row=1280 tbl=0x{tq_tbl:x} int t={t} scratch=h41@1536", rm.INV_SHAPE),
        (f"tqscale h40 h3 row=1280 tbl=0x{tq_tbl:x} int t={t} scratch=h41@1536", rm.INV_SHAPE),
        (f"tqscale h40 h4 row=1280 tbl=0x{tq_tbl:x} int t={t} scratch=h41@1536", rm.INV_LEVEL),
        (f"tqscale h40 h2 row=1280 tbl=0x{tq_tbl + 16:x} int t={t} scratch=h41@1536", rm.INV_ALIGN),
        (f"tqscale h40 h2 row={env.cfg.rows - 64} tbl=0x{tq_tbl:x} int t={t} scratch=h41@1536", rm.INV_REGION),
        (f"tqscale h40 h2 row=1280 tbl=0x{tq_tbl:x} int t={t} scratch=h41@{env.cfg.rows - 64}", rm.INV_REGION),
        (f"tqscale h40 h7 row=1280 tbl=0x{tq_tbl:x} int t={t} scratch=h41@{env.cfg.rows - 320}", rm.INV_REGION),
        (f"tqscale h40 h2 row=192 tbl=0x{tq_tbl:x} int t={t} scratch=h41@1536", rm.INV_OVERLAP),
        (f"tqscale h40 h2 row=1280 tbl=0x{tq_tbl:x} int t={t} scratch=h2@1536", rm.INV_OVERLAP),
        (f"tqscale h40 h2 row=1280 tbl=0x{tq_tbl:x} int t={t} scratch=h41@1300", rm.INV_OVERLAP),
        # the int flag on every other opcode
        ("load h40 0x1000000 set=0 level=1 row=1280 int", rm.INV_OPCODE),
        ("store h1 0x1000000 int", rm.INV_OPCODE),
        ("ntt h40 h1 row=1280 int", rm.INV_OPCODE),
        ("intt h40 h6 row=1280 int", rm.INV_OPCODE),
        ("add h40 h1 h1 row=1280 int", rm.INV_OPCODE),
        ("sub h40 h1 h1 row=1280 int", rm.INV_OPCODE),
        ("mul h40 h6 h6 row=1280 int", rm.INV_OPCODE),
        ("mac h40 h6 h6 int", rm.INV_OPCODE),
        (f"moddown h40 h3 row=1280 scratch=h41@1536 int", rm.INV_OPCODE),
        (f"rescale h40 h1 row=1280 scratch=h41@1536 int", rm.INV_OPCODE),
        (f"ksw h40 h1 row=1280 key=0x{KEY_RECORD:x} dnum=1 g=1 w=1 scratch=h41@1536 int", rm.INV_OPCODE),
        (f"auto h40 h1 row=1280 key=0x{KEY_RECORD:x} dnum=1 g=1 w=1 k=3 scratch=h41@1536 int", rm.INV_OPCODE),
        (f"hoist h40 h1 row=1280 key=0x{KEY_RECORD:x} dnum=1 scratch=h41@1536 int", rm.INV_OPCODE),
        (f"hrot h40 h1 h2 row=1280 key=0x{KEY_RECORD:x} g=1 w=1 k=1 scratch=h41@1536 int", rm.INV_OPCODE),
        ("fence int", rm.INV_OPCODE),
        (f"basis 7 tbl=0x{env.table_addr(7):x} int", rm.INV_OPCODE),
        # loads of an extension that the set does not have
        ("load h40 0x1000000 set=0 level=1 p_present=1 ext_high=1 row=1280", rm.INV_SHAPE),
        ("load h40 0x1000000 set=1 level=1 aux row=1280", rm.INV_SHAPE),
        # operands of different extensions
        ("add h40 h2 h3 row=1280", rm.INV_SHAPE),
        ("sub h40 h1 h2 row=1280", rm.INV_SHAPE),
        ("mul h40 h7 h6 row=1280", rm.INV_SHAPE),
        # A and Q handles as the source of the HPS forms and the key switches
        (f"modup h40 h2 row=1280 tbl=0x{conv:x}", rm.INV_SHAPE),
        ("moddown h40 h2 row=1280 scratch=h41@1536", rm.INV_SHAPE),
        (f"tqscale h40 h2 row=1280 scratch=h41@1536 t={t}", rm.INV_SHAPE),
        ("rescale h40 h2 row=1280 scratch=h41@1536", rm.INV_SHAPE if env.cfg.has_rescale else rm.INV_BUILD),
        (f"ksw h40 h2 row=1280 key=0x{KEY_RECORD:x} dnum=1 g=1 w=1 scratch=h41@1536", rm.INV_SHAPE),
        (f"auto h40 h2 row=1280 key=0x{KEY_RECORD:x} dnum=1 g=1 w=1 k=3 scratch=h41@1536", rm.INV_SHAPE),
        (f"hoist h40 h2 row=1280 key=0x{KEY_RECORD:x} dnum=1 scratch=h41@1536", rm.INV_SHAPE),
        (f"hrot h40 h2 h41 row=1280 key=0x{KEY_RECORD:x} g=1 w=1 k=1 scratch=h42@1536", rm.INV_SHAPE),
        # a resident destination of another extension, which the refusal poisons
        ("ntt h3 h2", rm.INV_SHAPE),
        ("add h3 h1 h1", rm.INV_SHAPE),
        ("mac h7 h6 h6", rm.INV_SHAPE),
    ]
    return cases


@cocotb.test(**LONG)
async def test_behz_invalid(dut):
    """Every INVALID case of the int forms and of the extensions, each record against the specification."""
    env = await setup(dut)
    runner = BehzRunner(env)
    small = small_set(env)
    plain = rb.behz_set(2, 0, env.cfg.word_bits, p_count=1, seed=9)
    lines = [runner.basis(0, small), runner.basis(1, plain)]
    rng = runner.rng
    q_only = [[rng.randrange(small.q_product) for _ in range(small.n)]]
    wide = [[rng.randrange(small.q_product * rt.product(small.a)) for _ in range(small.n)]]
    rows = env.cfg.rows_per_limb(10)
    if rows != 64:
        raise TestFailure(f"the placement of this case assumes 64 rows per limb at N = 2^10, not {rows}")
    lines += [runner.load(1, 0, 2, rm.EXT_NONE, q_only, False, 0),
              runner.load(2, 0, 2, rm.EXT_A, wide, False, 128),
              runner.load(3, 0, 2, rm.EXT_P, wide, False, 384),
              runner.load(4, 0, 1, rm.EXT_A, wide, False, 576),
              runner.load(5, 1, 2, rm.EXT_NONE, q_only, False, 768),
              runner.load(6, 0, 2, rm.EXT_NONE, q_only, True, 896),
              runner.load(7, 0, 2, rm.EXT_A, wide, True, 1024)]
    tables = (runner.table(small.modup_int_bytes(2, 16)), runner.table(small.tqscale_int_bytes()),
              runner.table(small.conversion_bytes(2)))
    await env.run(lines)
    runner.history += lines
    cases = invalid_cases(runner, tables)
    first = env.produced
    await env.submit([line for line, _ in cases])
    await env.wait_retired()

    # every record, so that one run lists every refusal that differs
    problems = []
    observed = {record["seq"]: record for record in env.captured}
    for index, (line, detail) in enumerate(cases):
        seq = first + index
        want = next(record for record in env.model.records if record["seq"] == seq)
        if (want["status"], want["detail"]) != (rm.INVALID, detail):
            problems.append(f"model: {line}: {rm.record_text(want)}, the specification gives INVALID "
                            f"({rm.DETAIL_NAMES[detail]})")
        got = observed.get(seq)
        if got is None:
            problems.append(f"{line}: no record")
        elif (got["status"], got["detail"], got["dst"]) != (want["status"], want["detail"], want["dst"]):
            problems.append(f"{line}: expected {rm.record_text(want)}, observed {rm.record_text(got)}")
    if problems:
        raise TestFailure("\n".join([f"{env.cfg.name}, set-up:"] + [f"  {line}" for line in lines]
                                    + [f"{len(problems)} of {len(cases)} refusals differ:"] + problems))
    await env.check()
    # the refused destinations that were resident are poisoned, and a store of one retires POISONED
    await env.run([runner.store(3, 3, 1, 10)[0], runner.store(7, 4, 1, 10)[0], runner.store(2, 4, 1, 10)[0]])
    env.log.info("%d refusals as the specification gives them", len(cases))


# -----------------------------------------------------------------------------
# Targets on the full-size builds
# -----------------------------------------------------------------------------

async def perf_case(dut, kind):
    env = await setup(dut, read_latency=200, write_latency=200)
    targets = PERF_TARGETS.get(env.cfg_sel)
    if targets is None:
        raise TestFailure(f"no target for {env.cfg.name}; the targets are for the full-size builds")
    runner = BehzRunner(env)
    params = rb.behz_set(6, 7, env.cfg.word_bits, log_n=12, p_count=2, seed=12)
    await env.run([runner.basis(0, params)])
    if kind == "modup":
        case = runner.modup_lines(0, 6, 32, 2, False)
    else:
        case = runner.tqscale_lines(0, 3, False)
    load, command, store = case["lines"]
    await env.run([load])
    seq = env.produced
    await env.write("PERF_CTRL", 1)
    await env.submit([command, store])
    await env.wait_retired(max_cycles=4_000_000)

    # the figure is logged before the results are checked, so a wrong result still gives it
    record = next(r for r in env.captured if r["seq"] == seq)
    cycles = (record["retire"] - record["start"]) & 0xFFFFFFFF
    polys = 2 if kind == "modup" else 3
    status = rm.STATUS_NAMES[record["status"]] if record["status"] < 6 else hex(record["status"])
    summary = (f"{kind} int, c = {polys}, N = 2^12, 6 Q, 2 P and 7 A primes, coefficient domain, {env.cfg.name}: "
               f"{cycles} cycles from issue to retirement ({status}), target {targets[kind]}")
    env.log.info("%s", summary)
    case["lines"] = []
    runner.history += [command, store]
    await runner.run_cases([case])
    if cycles > targets[kind]:
        raise TestFailure(summary + " missed")


@cocotb.test(**HUGE)
async def test_behz_perf_modup(dut):
    await perf_case(dut, "modup")


@cocotb.test(**HUGE)
async def test_behz_perf_tqscale(dut):
    await perf_case(dut, "tqscale")


# -----------------------------------------------------------------------------
# Shapes of the cover points
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_behz_cover_shapes(dut):
    """An HPS modup and a modup int at e = 24 next to each other in both domains, a tqscale int in both
    domains, sub of A handles, mul and mac of P handles, and both int forms of a poisoned source."""
    env = await setup(dut)
    runner = BehzRunner(env)
    params = small_set(env)
    await env.run([runner.basis(0, params)])
    rows = env.cfg.rows_per_limb(params.log_n)
    level, k, k_a = len(params.q), len(params.p), len(params.a)
    hps_table = runner.table(params.conversion_bytes(level))

    # HPS modup, then modup int of the same source, in each domain
    for eval_domain in (False, True):
        case = runner.modup_lines(0, level, 24, 1, eval_domain)
        load, int_line, store = case["lines"]
        hps_row = 16 * rows
        hps = f"modup h5 h1 row={hps_row} tbl=0x{hps_table:x} scratch=h6@{hps_row + (level + k) * rows}"
        case["lines"] = [load, hps, int_line, store]
        await runner.run_cases([case])

    # tqscale int in each domain
    for eval_domain in (False, True):
        await runner.run_cases([runner.tqscale_lines(0, 1, eval_domain)])

    # sub of A handles, mul and mac of P handles
    modulus = params.q_product * rt.product(params.a)
    column = [[runner.rng.randrange(modulus) for _ in range(params.n)]]
    span_a, span_p = (level + k_a) * rows, (level + k) * rows
    lines = [runner.load(7, 0, level, rm.EXT_A, column, False, 0),
             f"sub h8 h7 h7 create row={span_a}",
             runner.store(8, level + k_a, 1, params.log_n)[0],
             runner.load(9, 0, level, rm.EXT_P, column, True, 2 * span_a),
             f"mul h10 h9 h9 create row={2 * span_a + span_p}",
             "mac h10 h9 h9",
             runner.store(10, level + k, 1, params.log_n)[0]]
    runner.history += lines
    await env.run(lines)

    # both int forms of a source whose load failed retire POISONED
    modup = runner.modup_lines(0, level, 16, 1, False, handles=(11, 12, 13))
    tqscale = runner.tqscale_lines(0, 1, False, base_row=8 * rows, handles=(14, 15, 16))
    for case in (modup, tqscale):
        env.read_error("ct", int(case["lines"][0].split()[2], 16), 64)
    lines = [modup["lines"][0], modup["lines"][1], tqscale["lines"][0], tqscale["lines"][1]]
    runner.history += lines
    await env.run(lines)
    env.clear_errors()
    statuses = [rm.record_text(record) for record in env.model.records[-4:]]
    if [record["status"] for record in env.model.records[-4:]] != [rm.MEM_ERROR, rm.POISONED] * 2:
        raise TestFailure(runner.header([]) + "\nexpected MEM_ERROR, POISONED twice: " + ", ".join(statuses))
    env.log.info("cover shapes passed: %s", ", ".join(statuses))
