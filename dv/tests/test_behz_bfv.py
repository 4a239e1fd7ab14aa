# =============================================================================
# test_behz_bfv.py : toy BFV multiplication and mixing of the int forms
# =============================================================================

import json
import os
import random

import cocotb
from cocotb.triggers import ClockCycles

import rp_bfv as bf
import rp_ksw as ks
import rp_model as rm
from rp_env import Env, TestFailure, watchdog
from test_top import LONG

INT_TABLE_AREA = 0x00A0_0000
INT_TABLE_SIZE = 0x10000
KEY_AREA       = 0x0400_0000
LIFT_E         = 16
START_WINDOW   = 64


async def setup(dut, seed=1, **memory):
    env = Env(dut, seed)
    await env.start()
    for port in (env.ct, env.key):
        for key, value in memory.items():
            setattr(port, key, value)
    await env.setup_ring(8)
    return env


def record_of(env, seq):
    return next((r for r in env.captured if r["seq"] == seq), None)


# -----------------------------------------------------------------------------
# Host side of the toy BFV
# -----------------------------------------------------------------------------

class BfvHost:
    """Tables, keys and command lines of one set, as a BFV library would issue them."""

    def __init__(self, env, bset, number=0, seed=1):
        self.env = env
        self.bset = bset
        self.params = bset.engine_params()
        self.number = number
        self.rng = random.Random(seed * 104729 + number)
        self.cfg = env.cfg
        self.n = bset.n
        self.q_count = len(bset.q)
        self.table_next = INT_TABLE_AREA + number * 0x0010_0000
        self.key_next = KEY_AREA + number * 0x0400_0000
        self.tables = {}
        self.keys = None

    def _table_space(self):
        addr = self.table_next
        self.table_next += INT_TABLE_SIZE
        return addr

    def _key_space(self, size):
        addr = self.key_next
        self.key_next += (size + 0xFFFF) & ~0xFFFF
        return addr

    # tables and keys
    def basis(self):
        addr = self.env.put_table(self.number, self.params)
        return f"basis {self.number} tbl=0x{addr:x}"

    def table(self, kind, level=None, e=LIFT_E):
        """Address of the conversion table of a command, written once."""
        level = self.q_count if level is None else level
        key = (kind, level, e)
        if key not in self.tables:
            if kind == "modup_int":
                data = self.params.modup_int_bytes(level, e)
            elif kind == "tqscale_int":
                data = self.params.tqscale_int_bytes()
            else:
                data = self.params.conversion_bytes(level)
            addr = self._table_space()
            self.env.poke("key", addr, data)
            self.tables[key] = addr
        return self.tables[key]

    def keygen(self):
        self.keys = bf.keygen(self.bset, self.rng)
        key = self.keys.relin
        sizes = key.sizes()
        key.place(self._key_space(ks.RECORD_BYTES), self._key_space(sizes["stream"]),
                  self._key_space(sizes["table"]))
        key.write(lambda addr, data: self.env.poke("key", addr, data))
        return self.keys

    # images
    def put(self, polys, extra_zero=0):
        """A coefficient-domain image of Q limbs, with zero polynomials after it for a three-polynomial load."""
        zero = [[0] * self.n for _ in range(self.q_count)]
        image = [poly for poly in polys] + [zero] * extra_zero
        addr = self.env.allocate(len(image) * self.q_count * self.n * self.cfg.word_bytes)
        self.env.put_image(addr, image)
        return addr

    def image_area(self, polys):
        """An image area of polys polynomials; the polynomials after the first two are zero."""
        addr = self.env.allocate(polys * self.q_count * self.n * self.cfg.word_bytes)
        zero = [[0] * self.n for _ in range(self.q_count)]
        if polys > 2:
            self.env.put_image(addr + 2 * self.q_count * self.n * self.cfg.word_bytes, [zero] * (polys - 2))
        return addr

    def read(self, addr, polys=2):
        return self.env.get_image(addr, polys, self.q_count, self.n)

    def load(self, handle, addr, polys, row):
        return (f"load h{handle} 0x{addr:x} set={self.number} level={self.q_count} polys={polys} coef "
                f"row={row}")

    def lift(self, dst, src, row, path, scratch=None, e=LIFT_E):
        if path == "behz":
            text = f"modup h{dst} h{src} row={row} tbl=0x{self.table('modup_int', e=e):x} int e={e}"
        else:
            text = f"modup h{dst} h{src} row={row} tbl=0x{self.table('modup'):x}"
        return text + (f" scratch=h{scratch[0]}@{scratch[1]}" if scratch else "")

    def scale(self, dst, src, row, path, scratch):
        text = f"tqscale h{dst} h{src} row={row} t={self.bset.t} scratch=h{scratch[0]}@{scratch[1]}"
        if path == "behz":
            text += f" tbl=0x{self.table('tqscale_int'):x} int"
        return text

    def ksw(self, dst, src, row, scratch):
        key = self.keys.relin
        return (f"ksw h{dst} h{src} key=0x{key.record_addr:x} dnum={key.dnum} g=1 w=1 row={row} "
                f"scratch=h{scratch[0]}@{scratch[1]}")

    def extension(self, path):
        return len(self.bset.a if path == "behz" else self.bset.p)


class Plan:
    """Scratchpad rows of one multiplication, in limbs from the top of the scratchpad down.

    D (the lift of the second operand, three polynomials, then the tensor) sits at row 0 and the lift
    of the first operand above it. The loaded operands, the tqscale output and the ksw output sit at
    the top, and each scratch region takes rows that are dead by then.
    """

    def __init__(self, host, path):
        cfg = host.cfg
        self.rows_limb = cfg.rows_per_limb(host.bset.log_n)
        total = cfg.rows // self.rows_limb
        q, ext = host.q_count, host.extension(path)
        wide = q + ext
        ksw_scratch = ks.scratch_limbs(q, len(host.bset.p), 1, 1)
        self.tensor = 0
        self.first = 3 * wide
        self.source_b = total - 3 * q
        self.source_a = total - 2 * q
        self.scaled = total - 3 * q
        self.scale_scratch = self.scaled - 3 * ext
        self.result = self.scaled - 2 * q
        self.ksw_scratch = self.result - ksw_scratch
        problems = []
        if 3 * wide > self.source_b or 5 * wide > self.source_a:
            problems.append("the lifts overlap their sources")
        if self.scale_scratch < 3 * wide:
            problems.append("the tqscale scratch overlaps the tensor")
        if self.ksw_scratch < 0:
            problems.append("the ksw scratch does not fit")
        if problems:
            raise TestFailure(f"{cfg.name}: " + ", ".join(problems))

    def row(self, limbs):
        return limbs * self.rows_limb


def multiply_lines(host, path, addr_a, addr_b, addr_out, addr_scaled=None, steps=None):
    """One multiplication as the host issues it: handles 1 to 8, every step its own command.

    With a steps dictionary the lifts and the tensor are stored too, at the addresses it receives, so
    that a wrong result points at its command.
    """
    plan = Plan(host, path)
    row = plan.row
    env = host.env
    lines = [
        host.load(1, addr_b, 3, row(plan.source_b)),
        host.lift(3, 1, row(plan.tensor), path),
        host.load(2, addr_a, 2, row(plan.source_a)),
        host.lift(4, 2, row(plan.first), path),
    ]
    wide = host.q_count + host.extension(path)
    if steps is not None:
        for name, handle, polys in (("lift_b", 3, 3), ("lift_a", 4, 2)):
            steps[name] = env.allocate(polys * wide * host.n * env.cfg.word_bytes)
            lines.append(f"store h{handle} 0x{steps[name]:x}")
    lines += [
        "ntt h3 h3",
        "ntt h4 h4",
        "mul h3.2 h4.1 h3.1",
        "mul h3.1 h4.0 h3.1",
        "mac h3.1 h4.1 h3.0",
        "mul h3.0 h4.0 h3.0",
        "intt h3 h3",
    ]
    if steps is not None:
        steps["tensor"] = env.allocate(3 * wide * host.n * env.cfg.word_bytes)
        lines.append(f"store h3 0x{steps['tensor']:x}")
    lines += [
        host.scale(5, 3, row(plan.scaled), path, (7, row(plan.scale_scratch))),
    ]
    if addr_scaled is not None:
        lines.append(f"store h5 0x{addr_scaled:x}")
    lines += [host.ksw(6, 5, row(plan.result), (8, row(plan.ksw_scratch))),
              f"store h6 0x{addr_out:x}"]
    return lines


async def engine_multiply(host, path, ct_a, ct_b, outcome, what, steps=None):
    """Runs one multiplication from host images; returns the engine's pair and its scaled triple."""
    env = host.env
    addr_a = host.put(ct_a)
    addr_b = host.put(ct_b, extra_zero=1)
    addr_out = host.image_area(2)
    addr_scaled = host.image_area(3)
    try:
        await env.run(multiply_lines(host, path, addr_a, addr_b, addr_out, addr_scaled, steps),
                      max_cycles=2_000_000)
    except TestFailure as failure:
        outcome["exact"] = False
        # the first line of every problem, because the context lines repeat for each store
        heads = [line for line in str(failure).splitlines() if line and not line.startswith((" ", ">>"))]
        outcome["problems"].append(f"{what}: engine against the model:\n" + "\n".join(heads[:12]))
        env.checked = len(env.model.records)
    return host.read(addr_out), host.read(addr_scaled, 3)


def result_path():
    return os.environ.get("RP_BFV_OUT")


def finish(env, outcome, title):
    for line in outcome["lines"]:
        env.log.info("%s", line)
    out = result_path()
    if out:
        with open(out, "w") as handle:
            json.dump(outcome, handle, indent=1)
    if outcome["problems"]:
        raise TestFailure(f"{title}:\n" + "\n".join(outcome["problems"]))


def new_outcome():
    return {"exact": True, "noise": True, "decrypts": True, "levels": [], "problems": [], "lines": []}


def check_lift(host, stored, cts, outcome):
    """The stored lifts from CRT values: congruent to x modulo Q and below Q (1/2 + l / m~)."""
    bset, env = host.bset, host.env
    wide = host.q_count + len(bset.a)
    modulus = bset.big_q
    for name, ct, polys in (("lift_b", cts[1], 3), ("lift_a", cts[0], 2)):
        image = env.get_image(stored[name], polys, wide, host.n)
        bad = 0
        for poly, source in zip(image, ct + [[[0] * host.n for _ in bset.q]]):
            values = bf.from_rns(poly, bset.q + bset.a)
            inputs = bf.from_rns(source, bset.q)
            for c, x in zip(values, inputs):
                if (c - x) % modulus or 2 * abs(c) * (1 << LIFT_E) >= modulus * ((1 << LIFT_E) + 2 * host.q_count):
                    bad += 1
        if bad:
            outcome["exact"] = False
            outcome["problems"].append(f"{name}: {bad} lifted coefficients off x modulo Q or outside "
                                       f"Q (1/2 + l / m~)")


# -----------------------------------------------------------------------------
# B1: one multiplication through the ring
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_bfv_multiply(dut):
    env = await setup(dut)
    bset = bf.layout_set(env.cfg.word_bits)
    host = BfvHost(env, bset)
    outcome = new_outcome()
    outcome["lines"].append(f"{env.cfg.name}: {bset.describe()}")
    await env.run([host.basis()])
    keys = host.keygen()
    messages = [bf.random_message(bset, host.rng) for _ in range(2)]
    cts = [bf.encrypt(bset, keys, m, host.rng) for m in messages]
    want = bf.message_product(bset, *messages)
    expected, steps = bf.multiply(bset, keys, cts[0], cts[1], "behz", LIFT_E)
    stored = {}
    got, scaled = await engine_multiply(host, "behz", cts[0], cts[1], outcome, "B1", steps=stored)
    check_lift(host, stored, cts, outcome)

    # the scaled triple is exact, the relinearized pair is checked by decryption
    if scaled != steps["scaled"]:
        wrong = sum(x != y for pe, pg in zip(steps["scaled"], scaled) for le, lg in zip(pe, pg)
                    for x, y in zip(le, lg))
        outcome["exact"] = False
        outcome["problems"].append(f"tqscale int output: {wrong} residues differ from the toy BFV")
    decrypted = bf.decrypt(bset, keys, got)
    bits = bf.noise_bits(bset, keys, got, want)
    outcome["lines"].append(f"B1 BEHZ: noise {bits:.2f} bits, budget {bf.budget_bits(bset):.2f} bits, "
                            f"toy BFV {bf.noise_bits(bset, keys, expected, want):.2f} bits")
    if decrypted != want:
        wrong = sum(x != y for x, y in zip(decrypted, want))
        outcome["decrypts"] = False
        outcome["problems"].append(f"B1: {wrong} of {bset.n} coefficients do not decrypt to m1 m2 mod t")
    finish(env, outcome, "BFV multiplication")


# -----------------------------------------------------------------------------
# Chain of squarings on both paths, noise within one bit of HPS
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_bfv_chain(dut):
    env = await setup(dut)
    bset = bf.layout_set(env.cfg.word_bits)
    host = BfvHost(env, bset, seed=2)
    outcome = new_outcome()
    await env.run([host.basis()])
    keys = host.keygen()
    message = bf.random_message(bset, host.rng)
    fresh = bf.encrypt(bset, keys, message, host.rng)
    depth = min(bf.depth(bset, keys, fresh, message, "behz"), bf.depth(bset, keys, fresh, message, "hps"))
    if os.environ.get("RP_BFV_DEPTH"):
        depth = min(depth, int(os.environ["RP_BFV_DEPTH"]))
    outcome["lines"].append(f"{env.cfg.name}: {bset.describe()}, depth {depth}, "
                            f"budget {bf.budget_bits(bset):.2f} bits")
    if depth < 1:
        raise TestFailure("the set allows no multiplication")
    current = {"behz": fresh, "hps": fresh}
    for level in range(1, depth + 1):
        message = bf.message_product(bset, message, message)
        bits = {}
        for path in ("hps", "behz"):
            ct = current[path]
            current[path], _ = await engine_multiply(host, path, ct, ct, outcome, f"level {level} {path}")
            bits[path] = bf.noise_bits(bset, keys, current[path], message)
            if bf.decrypt(bset, keys, current[path]) != message:
                outcome["decrypts"] = False
                outcome["problems"].append(f"level {level} {path}: does not decrypt to m^(2^{level})")
        gap = bits["behz"] - bits["hps"]
        outcome["levels"].append({"level": level, "behz": bits["behz"], "hps": bits["hps"]})
        outcome["lines"].append(f"level {level}: BEHZ {bits['behz']:.2f} bits, HPS {bits['hps']:.2f} bits, "
                                f"difference {gap:+.2f}")
        if abs(gap) > 1.0:
            outcome["noise"] = False
            outcome["problems"].append(f"level {level}: BEHZ noise {bits['behz']:.2f} bits is not within one "
                                       f"bit of HPS {bits['hps']:.2f} bits")
    finish(env, outcome, "BFV chain")


# -----------------------------------------------------------------------------
# Mixing: HPS and int commands alternating on two sets, each with its own tables
# -----------------------------------------------------------------------------

def second_set(word_bits):
    if word_bits == 64:
        return bf.BfvSet.random(10, [45, 50], [60, 60], [60, 60, 59], 65537, 64, seed=9)
    return bf.BfvSet.random(10, [31] * 3, [31] * 4, [31] * 3, 65537, 32, seed=9)


def mix_set(word_bits):
    """One P prime, so that a ksw and an int command fit side by side in W64 layout."""
    if word_bits == 64:
        return bf.BfvSet.random(10, [50, 50], [60], [60, 60, 60], 257, 64, seed=5)
    return bf.BfvSet.random(10, [31] * 3, [31] * 2, [31] * 4, 257, 32, seed=5)


class Rows:
    def __init__(self, cfg, log_n=10):
        self.rows_limb = cfg.rows_per_limb(log_n)
        self.total = cfg.rows // self.rows_limb
        self.next = 0
        self.name = cfg.name

    def take(self, limbs):
        if self.next + limbs > self.total:
            raise TestFailure(f"{self.name}: {self.next + limbs} limbs do not fit in {self.total}")
        row = self.next * self.rows_limb
        self.next += limbs
        return row


def random_source(host, ext_primes=()):
    return [[[host.rng.randrange(prime) for _ in range(host.n)] for prime in host.bset.q + list(ext_primes)]]


@cocotb.test(**LONG)
async def test_mix_hps_int_sets(dut):
    env = await setup(dut)
    cfg = env.cfg
    hosts = [BfvHost(env, bf.layout_set(cfg.word_bits), 0), BfvHost(env, second_set(cfg.word_bits), 1)]
    await env.run([host.basis() for host in hosts])
    rows = Rows(cfg)
    lines = []

    # sources at h40 and h41, clear of the handles 1 to 16 that the steps create
    for number, host in enumerate(hosts):
        addr = host.put(random_source(host))
        lines.append(host.load(40 + number, addr, 1, rows.take(host.q_count)))

    # two row areas, taken in turn, so that neighbouring commands do not wait for each other
    widest = max(2 * host.q_count + 2 * max(len(host.bset.a), len(host.bset.p)) for host in hosts)
    areas = [rows.take(widest), rows.take(widest)]
    steps = [(0, "behz"), (1, "hps"), (0, "hps"), (1, "behz"), (0, "behz"), (1, "behz"), (1, "hps"),
             (0, "hps")]
    handle = 1
    for index, (number, path) in enumerate(steps):
        host = hosts[number]
        area = areas[index % 2]
        q, ext = host.q_count, host.extension(path)
        lift_row = area
        scaled_row = area + (q + ext) * rows.rows_limb
        scratch_row = scaled_row + q * rows.rows_limb
        out = env.allocate(q * host.n * cfg.word_bytes)
        lines += [host.lift(handle, 40 + number, lift_row, path),
                  host.scale(handle + 1, handle, scaled_row, path, (30, scratch_row)),
                  f"store h{handle + 1} 0x{out:x}"]
        handle += 2
    await env.run(lines, max_cycles=3_000_000)
    records = env.model.records[-len(lines):]
    bad = [rm.record_text(r) for r in records if r["status"] != rm.OK]
    if bad:
        raise TestFailure("mixed commands expected OK by the model: " + ", ".join(bad))
    env.log.info("%d commands of both forms on two sets, all stores checked", len(lines))


# -----------------------------------------------------------------------------
# ksw followed at once by an evaluation-domain modup int, and by tqscale int
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_mix_ksw_then_int(dut):
    env = await setup(dut)
    cfg = env.cfg
    host = BfvHost(env, mix_set(cfg.word_bits))
    bset = host.bset
    await env.run([host.basis()])
    host.keygen()
    q, k, k_a = host.q_count, len(bset.p), len(bset.a)
    ksw_scratch = ks.scratch_limbs(q, k, 1, 1)
    cocotb.start_soon(watchdog(dut, 4_000_000, "ksw then int forms"))

    # ksw, then modup int of an evaluation-domain handle
    rows = Rows(cfg)
    src = rows.take(q)
    out = rows.take(2 * q)
    scratch = rows.take(ksw_scratch)
    lift_dst = rows.take(q + k_a)
    lift_scratch = rows.take(q)
    await env.run([host.load(1, host.put(random_source(host)), 1, src), "ntt h1 h1"])
    await env.run([host.ksw(2, 1, out, (8, scratch)),
                   host.lift(3, 1, lift_dst, "behz", scratch=(7, lift_scratch))], max_cycles=3_000_000)
    await env.store_and_check([2, 3])

    # ksw, then tqscale int
    rows = Rows(cfg)
    src = rows.take(q)
    out = rows.take(2 * q)
    scratch = rows.take(ksw_scratch)
    scale_src = rows.take(q + k_a)
    scale_dst = rows.take(q)
    scale_scratch = rows.take(k_a)
    image = random_source(host, bset.a)
    addr = env.allocate(len(image[0]) * host.n * cfg.word_bytes)
    env.put_image(addr, image)
    await env.run([host.load(1, host.put(random_source(host)), 1, src),
                   f"load h4 0x{addr:x} set=0 level={q} polys=1 coef aux row={scale_src}"])
    await env.run([host.ksw(2, 1, out, (8, scratch)),
                   host.scale(5, 4, scale_dst, "behz", (7, scale_scratch))], max_cycles=3_000_000)
    await env.store_and_check([2, 5])
    env.log.info("ksw then modup int (evaluation domain), and ksw then tqscale int: retired and checked")


# -----------------------------------------------------------------------------
# tqscale int on set 2 during a ksw on set 1
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_mix_tqscale_during_ksw(dut):
    env = await setup(dut, read_latency=20)
    cfg = env.cfg
    first = BfvHost(env, mix_set(cfg.word_bits), 1)
    second = BfvHost(env, second_set(cfg.word_bits), 2)
    await env.run([first.basis(), second.basis()])
    first.keygen()
    key = first.keys.relin
    q1, q2 = first.q_count, second.q_count
    k_a2 = len(second.bset.a)
    rows = Rows(cfg)
    src = rows.take(q1)
    out = rows.take(2 * q1)
    scratch = rows.take(ks.scratch_limbs(q1, len(first.bset.p), 1, 1))
    int_src = rows.take(q2 + k_a2)
    int_dst = rows.take(q2)
    int_scratch = rows.take(k_a2)
    image = random_source(second, second.bset.a)
    addr = env.allocate(len(image[0]) * second.n * cfg.word_bytes)
    env.put_image(addr, image)
    table = second.table("tqscale_int")
    await env.run([first.load(1, first.put(random_source(first)), 1, src),
                   f"load h2 0x{addr:x} set=2 level={q2} polys=1 coef aux row={int_src}"])

    since = env.key.cycle
    ksw_seq = env.produced
    await env.run([first.ksw(3, 1, out, (8, scratch)),
                   second.scale(4, 2, int_dst, "behz", (7, int_scratch))], max_cycles=3_000_000)
    ksw_record, scale_record = record_of(env, ksw_seq), record_of(env, ksw_seq + 1)
    if ksw_record is None or scale_record is None:
        raise TestFailure(f"records missing: ksw {ksw_record}, tqscale int {scale_record}")
    problems = []
    gap = scale_record["start"] - ksw_record["start"]
    env.log.info("ksw start %d, tqscale int start %d (gap %d), ksw retire %d", ksw_record["start"],
                 scale_record["start"], gap, ksw_record["retire"])
    if gap > START_WINDOW:
        problems.append(f"tqscale int started {gap} cycles after the ksw, more than {START_WINDOW}")
    stream_end = key.stream_addr + key.sizes()["stream"]
    stream = [cycle for cycle, _, addr, _ in env.key.ar_log if cycle >= since and key.stream_addr <= addr < stream_end]
    reads = [cycle for cycle, _, addr, _ in env.key.ar_log if cycle >= since and table <= addr < table + INT_TABLE_SIZE]
    if not stream or not reads:
        problems.append(f"reads not seen: {len(stream)} of the key stream, {len(reads)} of the table")
    else:
        inside = [cycle for cycle in reads if stream[0] <= cycle <= stream[-1]]
        env.log.info("key stream reads at cycles %d to %d, table reads at %d to %d, %d of %d inside",
                     stream[0], stream[-1], reads[0], reads[-1], len(inside), len(reads))
        if not inside:
            problems.append("no read of the tqscale int table while the key stream ran")
    await env.store_and_check([3, 4])
    if problems:
        raise TestFailure("\n".join(problems))
