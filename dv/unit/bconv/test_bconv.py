# =============================================================================
# test_bconv.py : conversion passes against Python integers
# =============================================================================

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import bconv_ref as ref

ERR_ECC = 2
SLOTS = 4
LIMBS = 64
FIRST_ROW = 8
BACK_TO_BACK = 3
PASS_FIELDS = ("mode", "log_n", "src_count", "dst_count", "src_row", "aux_row", "dst_row", "ctx", "gap_at", "gap",
               "src_step", "aux2_row", "dst2_row", "window", "slot", "partial", "pair", "lift_e")


class BconvBench:
    """Scratchpad image, constant tables, pass driver and event monitor around tb_bconv."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = ref.new_rng(seed)
        self.word_bits = int(dut.word_bits_o.value)
        self.lanes = int(dut.lanes_o.value)
        self.banks = int(dut.banks_o.value)
        self.limbs = int(dut.limbs_o.value)
        self.rows = int(dut.rows_o.value)
        self.row_coefs = 2 * self.lanes
        self.image = {}
        self.expected = {}
        self.queue = []
        self.sent = []
        self.accepted_at = []
        self.dones = []
        self.done_at = []
        self.errors = []
        self.cycle = 0
        self.pass_count = 0
        self.steered = 0

    # ------------------------------------------------------------------ setup

    async def start(self, stall=0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        self.idle()
        dut.stall_percent_i.value = stall
        dut.poison_valid_i.value = 0
        dut.poison_row_i.value = 0
        dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        cocotb.start_soon(self.monitor())

    def idle(self):
        dut = self.dut
        dut.pass_valid_i.value = 0
        for name in PASS_FIELDS:
            getattr(dut, f"pass_{name}_i").value = 0

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if int(dut.done_valid_o.value):
                self.dones.append(int(dut.done_ctx_o.value))
                self.done_at.append(self.cycle)
            if int(dut.err_valid_o.value):
                self.errors.append((int(dut.err_ctx_o.value), int(dut.err_code_o.value)))

    # ---------------------------------------------------------------- memory

    def rows_per_limb(self, log_n):
        return (1 << log_n) // self.row_coefs

    def poke_row(self, row, coefs):
        self.image[row] = list(coefs)
        word = 0
        for index, value in enumerate(coefs):
            word |= value << (index * self.word_bits)
        mask = (1 << 128) - 1
        for bank in range(self.banks):
            self.dut.mem[row * self.banks + bank].value = (word >> (128 * bank)) & mask

    def peek_row(self, row):
        word = 0
        for bank in range(self.banks):
            word |= int(self.dut.mem[row * self.banks + bank].value) << (128 * bank)
        mask = (1 << self.word_bits) - 1
        return [(word >> (index * self.word_bits)) & mask for index in range(self.row_coefs)]

    def fill_limb(self, first_row, log_n, q, special=None):
        """Random residues of q, with the directed values spread over each row."""
        directed = [0, q - 1, q // 2, q // 2 + 1] if special is None else special
        for k in range(self.rows_per_limb(log_n)):
            coefs = [self.rng.randrange(q) for _ in range(self.row_coefs)]
            for index, value in enumerate(directed):
                if (k + index) % 3 == 0:
                    coefs[(k * 5 + index) % self.row_coefs] = value
            self.poke_row(first_row + k, coefs)

    def check(self, label, rows=None):
        bad = []
        for row in sorted(rows if rows is not None else self.expected):
            want = self.expected[row]
            got = self.peek_row(row)
            for index in range(self.row_coefs):
                if got[index] != want[index]:
                    bad.append(f"{label} row {row} coefficient {index}: {got[index]:#x}, expected {want[index]:#x}")
        for line in bad[:12]:
            self.dut._log.error(line)
        assert not bad, f"{label}: {len(bad)} coefficients differ"

    # ---------------------------------------------------------------- passes

    def load_constants(self, slot, conv):
        dut = self.dut
        for a, s in enumerate(conv.src):
            index = slot * LIMBS + a
            dut.src_prime_m[index].value = s
            dut.src_qinv_m[index].value = conv.src_qinv[a]
            dut.src_ymul_m[index].value = conv.ymul[a]
            dut.src_est_m[index].value = conv.est[a]
        for b, p in enumerate(getattr(conv, "const_dst", conv.dst)):
            index = slot * LIMBS + b
            dut.dst_prime_m[index].value = p
            dut.dst_qinv_m[index].value = conv.dst_qinv[b]
            dut.dst_corr_m[index].value = conv.corr[b]
            dut.dst_aux_m[index].value = conv.aux[b]
            for a in range(len(conv.src)):
                dut.mac_m[(slot * LIMBS + a) * LIMBS + b].value = conv.mac[a][b]

    def take_slot(self, conv):
        assert len(self.sent) + len(self.queue) - len(self.dones) < SLOTS
        slot = self.pass_count % SLOTS
        self.pass_count += 1
        self.load_constants(slot, conv)

    def submit(self, conv, log_n, src_row, dst_row, aux_row=0, ctx=None, gap_at=0, gap=0):
        """Queue a pass and apply it to the expected image; targets from gap_at on skip gap limbs."""
        rows = self.rows_per_limb(log_n)
        self.take_slot(conv)
        for k in range(rows):
            sources = [self.image[src_row + a * rows + k] for a in range(len(conv.src))]
            auxes = [self.image[aux_row + b * rows + k] for b in range(len(conv.dst))] \
                if conv.mode == ref.BMODE_TQ else None
            outs = [[0] * self.row_coefs for _ in conv.dst]
            for index in range(self.row_coefs):
                xs = [row[index] for row in sources]
                aux_xs = [row[index] for row in auxes] if auxes else None
                for b, value in enumerate(conv.outputs(xs, aux_xs)):
                    outs[b][index] = value
            for b in range(len(conv.dst)):
                limb = b + (gap if b >= gap_at else 0)
                self.expected[dst_row + limb * rows + k] = outs[b]
                self.image[dst_row + limb * rows + k] = outs[b]
        item = dict(mode=conv.mode, log_n=log_n, src_count=len(conv.src), dst_count=len(conv.dst),
                    src_row=src_row, aux_row=aux_row, dst_row=dst_row,
                    ctx=self.rng.randrange(8) if ctx is None else ctx, gap_at=gap_at, gap=gap)
        self.queue.append(item)
        return item

    def submit_int(self, conv, log_n, src_row, dst_row, aux_row=0, ctx=None, steer=None):
        """Queue an integer pass. steer maps (row, coefficient) to the channel residue u it is made to have."""
        rows = self.rows_per_limb(log_n)
        self.take_slot(conv)
        aux_count = conv.aux_count()
        for k in range(rows):
            sources = [list(self.image[src_row + a * rows + k]) for a in range(len(conv.src))]
            auxes = [list(self.image[aux_row + b * rows + k]) for b in range(aux_count)]
            outs = [[0] * self.row_coefs for _ in conv.dst]
            changed = False
            for index in range(self.row_coefs):
                xs = [row[index] for row in sources]
                aux_xs = [row[index] for row in auxes]
                if steer and (k, index) in steer:
                    steered = conv.steer(xs, aux_xs, steer[(k, index)], self.rng)
                    if steered is not None:
                        xs, aux_xs = steered
                        for a, row in enumerate(sources):
                            row[index] = xs[a]
                        for b, row in enumerate(auxes):
                            row[index] = aux_xs[b]
                        changed = True
                        self.steered += 1
                for b, value in enumerate(conv.outputs(xs, aux_xs)):
                    outs[b][index] = value
            if changed:
                for a, row in enumerate(sources):
                    self.poke_row(src_row + a * rows + k, row)
                for b, row in enumerate(auxes):
                    self.poke_row(aux_row + b * rows + k, row)
            for b in range(len(conv.dst)):
                self.expected[dst_row + b * rows + k] = outs[b]
                self.image[dst_row + b * rows + k] = outs[b]
        item = dict(mode=conv.mode, log_n=log_n, src_count=len(conv.src), dst_count=len(conv.dst),
                    src_row=src_row, aux_row=aux_row, dst_row=dst_row, lift_e=conv.e if conv.mode == ref.BMODE_ILIFT
                    else 0, ctx=self.rng.randrange(8) if ctx is None else ctx)
        self.queue.append(item)
        return item

    def submit_ip(self, ip, log_n, src_row, src_step, windows, window, slot, dst_rows, ctx=None, pair=False):
        """Queue an inner product: digit a at src_row + a src_step, its key halves at slot
        (slot + a) mod window of the two windows, sums to dst_rows (read first when partial). A paired
        inner product has both halves in the window at windows[0], half h of digit a at slot
        (slot + 2 a + h) mod window, and windows[1] is a row it must not read."""
        rows = self.rows_per_limb(log_n)
        self.take_slot(ip)
        for k in range(rows):
            digits = [self.image[src_row + a * src_step + k] for a in range(ip.count)]
            if pair:
                keys = [[self.image[windows[0] + ((slot + 2 * a + h) % window) * rows + k] for a in range(ip.count)]
                        for h in range(2)]
            else:
                keys = [[self.image[windows[h] + ((slot + a) % window) * rows + k] for a in range(ip.count)]
                        for h in range(2)]
            sums = [self.image[dst_rows[h] + k] for h in range(2)] if ip.partial else [None, None]
            outs = [[0] * self.row_coefs for _ in range(2)]
            for index in range(self.row_coefs):
                values = ip.outputs([row[index] for row in digits], [[row[index] for row in keys[h]] for h in range(2)],
                                    [row[index] if row else 0 for row in sums])
                for h in range(2):
                    outs[h][index] = values[h]
            for h in range(2):
                self.expected[dst_rows[h] + k] = outs[h]
                self.image[dst_rows[h] + k] = outs[h]
        item = dict(mode=ref.BMODE_IP, log_n=log_n, src_count=ip.count, dst_count=2, src_row=src_row,
                    aux_row=windows[0], dst_row=dst_rows[0], ctx=self.rng.randrange(8) if ctx is None else ctx,
                    gap_at=0, gap=0, src_step=src_step, aux2_row=windows[1], dst2_row=dst_rows[1], window=window,
                    slot=slot, partial=int(ip.partial), pair=int(pair))
        self.queue.append(item)
        return item

    async def send_all(self, gap=0.0):
        dut = self.dut
        while self.queue:
            if self.rng.random() < gap:
                self.idle()
                await FallingEdge(dut.clk_i)
                continue
            item = self.queue[0]
            dut.pass_valid_i.value = 1
            for name in PASS_FIELDS:
                getattr(dut, f"pass_{name}_i").value = item.get(name, 0)
            accepted = int(dut.pass_ready_o.value)
            await FallingEdge(dut.clk_i)
            if accepted:
                self.sent.append(item["ctx"])
                self.accepted_at.append(self.cycle)
                self.queue.pop(0)
        self.idle()

    async def wait_done(self, limit=400000):
        dut = self.dut
        for _ in range(limit):
            if len(self.dones) >= len(self.sent) and not int(dut.busy_o.value):
                break
            await FallingEdge(dut.clk_i)
        else:
            raise AssertionError(f"{len(self.dones)} of {len(self.sent)} passes done")
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        assert self.dones == self.sent, f"completions {self.dones}, expected {self.sent}"

    async def run(self, label, gap=0.0):
        await self.send_all(gap)
        await self.wait_done()
        self.check(label)
        self.expected.clear()


async def setup(dut, seed, stall=0):
    bench = BconvBench(dut, seed)
    await bench.start(stall)
    return bench


def log_n_small(bench):
    return 10


def shapes(bench):
    """(l, k) pairs from 1 to the largest the configuration holds."""
    top = bench.limbs - 1
    pairs = [(1, 1), (2, 6), (6, 2), (1, top), (top, 1), (bench.limbs // 2, bench.limbs // 2)]
    return [pair for pair in pairs if sum(pair) <= bench.limbs]


def ext_pass(bench, l, k, log_n):
    primes = ref.prime_pool(bench.word_bits, log_n, l + k, bench.rng)
    return ref.Pass(ref.BMODE_EXT, primes[:l], primes[l:], bench.word_bits, bench.rng)


def fill_sources(bench, conv, log_n, src_row):
    rows = bench.rows_per_limb(log_n)
    for a, s in enumerate(conv.src):
        bench.fill_limb(src_row + a * rows, log_n, s)


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------

@cocotb.test()
async def test_ext_shapes(dut):
    """Fast basis extension from l to k primes, l and k from 1 to the configuration's largest."""
    bench = await setup(dut, seed=11)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    for l, k in shapes(bench):
        conv = ext_pass(bench, l, k, log_n)
        src_row = FIRST_ROW
        dst_row = src_row + l * rows
        fill_sources(bench, conv, log_n, src_row)
        bench.submit(conv, log_n, src_row, dst_row)
        await bench.run(f"EXT l={l} k={k}")
    assert not bench.errors, f"unexpected errors {bench.errors}"


@cocotb.test()
async def test_ext_guard_band(dut):
    """Coefficients whose fraction sum lies just outside and inside the guard band around one half."""
    bench = await setup(dut, seed=22)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    inside_total = inside_off = 0
    for l, k in ((3, 2), (bench.limbs // 2, bench.limbs - bench.limbs // 2)):
        conv = ext_pass(bench, l, k, log_n)
        big = conv.big
        offsets = []
        for step in (-1, 1):
            for delta in (2.0 ** -40 + 2.0 ** -50, 2.0 ** -39, 2.0 ** -30, 0.25):
                offsets.append(("outside", step * delta))
            for delta in (2.0 ** -60, 2.0 ** -45):
                offsets.append(("inside", step * delta))
        values = []
        for kind, delta in offsets:
            values.append((kind, big // 2 + int(delta * big)))
        values += [("inside", (big - 1) // 2), ("inside", (big + 1) // 2), ("outside", 0), ("outside", big - 1)]
        src_row = FIRST_ROW
        dst_row = src_row + l * rows
        fill_sources(bench, conv, log_n, src_row)
        placed = []
        for k_row in range(rows):
            base = [bench.image[src_row + a * rows + k_row] for a in range(l)]
            for index in range(bench.row_coefs):
                kind, x = values[(k_row * bench.row_coefs + index) % len(values)]
                if (k_row + index) % 2:
                    continue
                for a, s in enumerate(conv.src):
                    base[a][index] = x % s
                placed.append((k_row, index, kind, x))
            for a in range(l):
                bench.poke_row(src_row + a * rows + k_row, base[a])
        bench.submit(conv, log_n, src_row, dst_row)
        await bench.run(f"guard band l={l} k={k}")
        for k_row, index, kind, x in placed:
            exact = [ref.centered(x, big) % p for p in conv.dst]
            got = [bench.peek_row(dst_row + b * rows + k_row)[index] for b in range(k)]
            if kind == "outside":
                assert got == exact, f"x={x:#x} outside the guard band: {got}, exact lift {exact}"
            else:
                inside_total += 1
                alternatives = [[(ref.centered(x, big) + m * big) % p for p in conv.dst] for m in (-1, 1)]
                if got != exact:
                    inside_off += 1
                    assert got in alternatives, f"x={x:#x} inside the guard band: more than one multiple off"
    dut._log.info(f"guard band: {inside_off} of {inside_total} coefficients inside it were one multiple off")
    assert not bench.errors


@cocotb.test()
async def test_lift(dut):
    """Exact lift of one residue to 1 to the largest number of targets, directed inputs around s/2."""
    bench = await setup(dut, seed=33, stall=10)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    for k in (1, 3, bench.limbs - 1):
        primes = ref.prime_pool(bench.word_bits, log_n, k + 1, bench.rng)
        for src_first in (True, False):
            order = sorted(primes, reverse=src_first)
            conv = ref.Pass(ref.BMODE_LIFT, order[:1], order[1:], bench.word_bits, bench.rng)
            s = conv.src[0]
            src_row = FIRST_ROW
            dst_row = src_row + rows
            bench.fill_limb(src_row, log_n, s, special=[0, s - 1, s // 2, s // 2 + 1, 1, (s + 1) // 2])
            bench.submit(conv, log_n, src_row, dst_row)
            await bench.run(f"LIFT k={k}")
    assert not bench.errors


def centered_lift(x, s, p):
    """x of prime s, centered, modulo p."""
    return (x - s if 2 * x > s else x) % p


def check_lift(bench, label, x_row, s, primes, dst_row, rows, full=None):
    """Targets at dst_row against the centered lift in Python integers and, given the full lift's limbs, bit for
    bit against them."""
    bad = []
    for b, p in enumerate(primes):
        for k in range(rows):
            got = bench.peek_row(dst_row + b * rows + k)
            want = [centered_lift(x, s, p) for x in bench.image[x_row + k]]
            if full is not None and full[b][k] != want:
                bad.append(f"{label}: the full lift's limb of target {b} row {k} differs from Python")
            if got != want:
                bad.append(f"{label}: target {b} row {k}: {got}, expected {want}")
    for line in bad[:6]:
        bench.dut._log.error(line)
    assert not bad, f"{label}: {len(bad)} rows differ"


@cocotb.test()
async def test_lift_range(dut):
    """Lift of q_{l-1} onto a range of q_0 .. q_{l-2} at the start, middle and end, onto one target and onto all
    of them, against the centered lift in Python integers and bit for bit against the same targets of the full
    lift, one pass at a time and then back to back."""
    bench = await setup(dut, seed=36, stall=10)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    fit = (bench.rows - FIRST_ROW) // rows
    level = min(bench.limbs, (fit + 1) // 2)
    below = level - 1
    middle = below // 2
    ranges = [(0, 3), (middle - 1, 3), (below - 3, 3), (0, 1), (middle, 1), (below - 1, 1)]
    assert level >= 8 and sum(count for _, count in ranges) <= below, f"{level} limbs do not fit the model"
    primes = ref.prime_pool(bench.word_bits, log_n, level, bench.rng)
    s = primes[below]
    src_row = FIRST_ROW
    full_row = src_row + rows
    range_row = full_row + below * rows
    bench.fill_limb(src_row, log_n, s, special=[0, s - 1, s // 2, s // 2 + 1, 1, (s + 1) // 2])

    full = ref.Pass(ref.BMODE_LIFT, [s], primes[:below], bench.word_bits, bench.rng)
    bench.submit(full, log_n, src_row, full_row)
    await bench.run(f"LIFT of {below} targets")
    check_lift(bench, "full lift", src_row, s, primes[:below], full_row, rows)
    limbs = [[bench.peek_row(full_row + b * rows + k) for k in range(rows)] for b in range(below)]

    for first, count in ranges + [(0, below), (1, below - 1)]:
        conv = ref.Pass(ref.BMODE_LIFT, [s], primes[first:first + count], bench.word_bits, bench.rng)
        bench.submit(conv, log_n, src_row, range_row)
        label = f"LIFT onto targets {first} to {first + count - 1} of {below}"
        await bench.run(label)
        check_lift(bench, label, src_row, s, primes[first:first + count], range_row, rows,
                   limbs[first:first + count])
        dut._log.info(f"{label}: equal to the full lift")

    # back to back, three passes at a time, each range at limbs of its own
    for batch in (ranges[:3], ranges[3:]):
        row = range_row
        placed = []
        for first, count in batch:
            conv = ref.Pass(ref.BMODE_LIFT, [s], primes[first:first + count], bench.word_bits, bench.rng)
            bench.submit(conv, log_n, src_row, row)
            placed.append((first, count, row))
            row += count * rows
        await bench.run("LIFT ranges back to back", gap=0.2)
        for first, count, row in placed:
            check_lift(bench, f"back to back, targets {first} to {first + count - 1}", src_row, s,
                       primes[first:first + count], row, rows, limbs[first:first + count])
    assert not bench.errors


def tq_pass(bench, l, k, log_n, extreme=None):
    primes = ref.prime_pool(bench.word_bits, log_n, l + k, bench.rng)
    if extreme == "negative":
        theta = [-(1 << 126)] * l
    elif extreme == "positive":
        theta = [(1 << 126) - 1] * l
    else:
        theta = [bench.rng.randrange(-(1 << 126), 1 << 126) for _ in range(l)]
    return ref.Pass(ref.BMODE_TQ, primes[:l], primes[l:], bench.word_bits, bench.rng, theta=theta)


@cocotb.test()
async def test_tq(dut):
    """t/q scaling with random theta, and with theta and x at the ends of their ranges so v nears its bounds."""
    bench = await setup(dut, seed=44)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    cases = [(2, 1, None), (3, 3, None), (bench.limbs - 2, 2, "negative"), (bench.limbs - 2, 2, "positive"),
             (1, bench.limbs // 2, None)]
    extremes = []
    for l, k, extreme in cases:
        conv = tq_pass(bench, l, k, log_n, extreme)
        src_row = FIRST_ROW
        aux_row = src_row + l * rows
        dst_row = aux_row + k * rows
        for a, s in enumerate(conv.src):
            special = [s - 1] * 6 if extreme else None
            bench.fill_limb(src_row + a * rows, log_n, s, special=special)
        for b, p in enumerate(conv.dst):
            bench.fill_limb(aux_row + b * rows, log_n, p)
        vs = [conv.estimate_v([bench.image[src_row + a * rows][i] for a in range(l)]) for i in range(bench.row_coefs)]
        extremes.append((l, k, extreme, min(vs), max(vs)))
        bench.submit(conv, log_n, src_row, dst_row, aux_row)
        await bench.run(f"TQ l={l} k={k} {extreme}")
    for l, k, extreme, low, high in extremes:
        dut._log.info(f"TQ l={l} k={k} {extreme}: v from {low} to {high} in the first row")
    assert not bench.errors


@cocotb.test()
async def test_back_to_back(dut):
    """Passes of every mode handed over without waiting, with scratchpad stalls."""
    bench = await setup(dut, seed=55, stall=30)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    budget = bench.rows // rows
    for repeat in range(2):
        row = FIRST_ROW
        plans = [("EXT", 2, 3), ("LIFT", 1, 2), ("TQ", 2, 2), ("EXT", 1, 1)]
        for name, l, k in plans:
            if name == "EXT":
                conv = ext_pass(bench, l, k, log_n)
            elif name == "LIFT":
                primes = ref.prime_pool(bench.word_bits, log_n, k + 1, bench.rng)
                conv = ref.Pass(ref.BMODE_LIFT, primes[:1], primes[1:], bench.word_bits, bench.rng)
            else:
                conv = tq_pass(bench, l, k, log_n)
            src_row = row
            aux_row = src_row + l * rows
            dst_row = aux_row + (k * rows if name == "TQ" else 0)
            row = dst_row + k * rows
            assert row <= budget * rows
            fill_sources(bench, conv, log_n, src_row)
            if name == "TQ":
                for b, p in enumerate(conv.dst):
                    bench.fill_limb(aux_row + b * rows, log_n, p)
            bench.submit(conv, log_n, src_row, dst_row, aux_row)
        await bench.run(f"back to back {repeat}", gap=0.3 * repeat)
    assert not bench.errors


@cocotb.test()
async def test_heavy_stalls(dut):
    """Two thirds of the scratchpad requests are stalled."""
    bench = await setup(dut, seed=66, stall=67)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    conv = ext_pass(bench, 3, 2, log_n)
    fill_sources(bench, conv, log_n, FIRST_ROW)
    bench.submit(conv, log_n, FIRST_ROW, FIRST_ROW + 3 * rows)
    await bench.run("stalls")
    assert not bench.errors


@cocotb.test()
async def test_ecc_error(dut):
    """An uncorrectable read gives one ERR_ECC with the pass ctx, and the pass still completes."""
    bench = await setup(dut, seed=77, stall=20)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    conv = ext_pass(bench, 2, 2, log_n)
    fill_sources(bench, conv, log_n, FIRST_ROW)
    dut.poison_row_i.value = FIRST_ROW + rows + min(5, rows - 1)
    dut.poison_valid_i.value = 1
    bench.submit(conv, log_n, FIRST_ROW, FIRST_ROW + 2 * rows, ctx=5)
    second = ext_pass(bench, 1, 2, log_n)
    src_row = FIRST_ROW + 4 * rows
    fill_sources(bench, second, log_n, src_row)
    bench.submit(second, log_n, src_row, src_row + rows, ctx=3)
    await bench.run("ecc")
    assert int(dut.poisoned_reads_o.value) == 1, "the poisoned row was not read exactly once"
    assert bench.errors == [(5, ERR_ECC)], f"errors {bench.errors}"


@cocotb.test()
async def test_cycles_per_pass(dut):
    """Cycles from hand-over to done for l=2, k=6 and l=6, k=2 at the largest N, no stalls; back to back
    every pass runs at its term cycles."""
    bench = await setup(dut, seed=88)
    slow = []
    log_n = min(12, int(os.environ.get("RP_BCONV_LOG_N", "12")))
    rows = bench.rows_per_limb(log_n)
    # DIGIT is a digit of 2 primes at prime 1 of a level of 4 with 2 P primes: 4 targets past a gap of 2
    for mode, l, k in (("EXT", 2, 6), ("EXT", 6, 2), ("LIFT", 1, 7), ("TQ", 4, 2), ("DIGIT", 2, 4)):
        gap = l if mode == "DIGIT" else 0
        limbs = l + (2 * k if mode == "TQ" else k) + gap
        assert limbs * rows <= bench.rows, f"{mode} l={l} k={k} at N=2^{log_n} does not fit the scratchpad model"
        if mode in ("EXT", "DIGIT"):
            conv = ext_pass(bench, l, k, log_n)
        elif mode == "LIFT":
            primes = ref.prime_pool(bench.word_bits, log_n, k + 1, bench.rng)
            conv = ref.Pass(ref.BMODE_LIFT, primes[:1], primes[1:], bench.word_bits, bench.rng)
        else:
            conv = tq_pass(bench, l, k, log_n)
        src_row = 0
        aux_row = src_row + l * rows
        dst_row = aux_row + (k * rows if mode == "TQ" else 0)
        fill_sources(bench, conv, log_n, src_row)
        if mode == "TQ":
            for b, p in enumerate(conv.dst):
                bench.fill_limb(aux_row + b * rows, log_n, p)
        bench.submit(conv, log_n, src_row, dst_row, aux_row, gap_at=1 if gap else 0, gap=gap)
        await bench.run(f"cycles {mode} l={l} k={k}")
        cycles = bench.done_at[-1] - bench.accepted_at[-1]
        terms = {"EXT": l, "DIGIT": l, "LIFT": 1, "TQ": l + 3}[mode]
        dut._log.info(f"cycles per pass: {mode} l={l} k={k} N=2^{log_n} lanes={bench.lanes}: {cycles} "
                      f"({rows} blocks, {2 * k * terms} term cycles each, {rows * 2 * k * terms} in all)")
        # The same pass again, handed over back to back: the spacing of the dones is the cycles per
        # pass of a stream of passes. The repeats rewrite the same targets with the same values.
        for _ in range(BACK_TO_BACK):
            bench.submit(conv, log_n, src_row, dst_row, aux_row, gap_at=1 if gap else 0, gap=gap)
        before = trace_counters(dut)
        await bench.run(f"back to back {mode} l={l} k={k}")
        log_trace(dut, f"{mode} l={l} k={k} back to back", before, rows)
        spacing = (bench.done_at[-1] - bench.done_at[-BACK_TO_BACK]) / (BACK_TO_BACK - 1)
        dut._log.info(f"cycles per pass back to back: {mode} l={l} k={k} N=2^{log_n} lanes={bench.lanes}: "
                      f"{spacing:.1f} ({rows * 2 * k * terms} term cycles)")
        if spacing > rows * 2 * k * terms:
            slow.append(f"{mode} l={l} k={k}: {spacing:.1f} cycles per pass back to back, "
                        f"{rows * 2 * k * terms} term cycles")
    slow += await int_cycles(dut, bench, [(ref.BMODE_ILIFT, 6, 7), (ref.BMODE_IFLOOR, 6, 7), (ref.BMODE_ISK, 6, 6)])
    # The inner product reads 3 count + 2 partial rows per block, every other cycle. Both key
    # halves share one window here so that the pass fits the layout scratchpad model.
    count = 3
    for partial in (0, 1):
        ip = ip_pass(bench, count, partial, log_n)
        src_row = 0
        window_row = count * rows
        dst_rows = [window_row + count * rows, window_row + (count + 1) * rows]
        assert dst_rows[1] + rows <= bench.rows
        for a in range(count):
            bench.fill_limb(src_row + a * rows, log_n, ip.prime)
            bench.fill_limb(window_row + a * rows, log_n, ip.prime)
        for row in dst_rows:
            bench.fill_limb(row, log_n, ip.prime)
        bench.submit_ip(ip, log_n, src_row, rows, (window_row, window_row), count, 1, dst_rows)
        await bench.run(f"cycles IP count={count} partial={partial}")
        cycles = bench.done_at[-1] - bench.accepted_at[-1]
        reads = 3 * count + 2 * partial
        dut._log.info(f"cycles per pass: IP count={count} partial={partial} N=2^{log_n} lanes={bench.lanes}: "
                      f"{cycles} ({rows} blocks, {reads} reads each, {rows * 2 * reads} read cycles in all)")
    assert not bench.errors
    assert not slow, "; ".join(slow)


BUFFERS = 3
TRACE_COUNTERS = ("busy_cycles", "term_cycles", "term_fill_wait", "term_row_wait", "claim_wait", "read_wait", "reads",
                  "writes", "grant_wait", "claim_count", "fill_count", "start_count")
TRACE_EVENTS = ("claim_at", "last_read_at", "filled_at", "start_at")


def trace_counters(dut):
    trace = dut.u_bconv.u_ctrl.u_trace
    return {name: int(getattr(trace, name).value) for name in TRACE_COUNTERS}


def log_trace(dut, label, before, blocks):
    """Stage counters since before, and the events of the blocks of the middle pass that are still held."""
    trace = dut.u_bconv.u_ctrl.u_trace
    after = trace_counters(dut)
    delta = {name: after[name] - before[name] for name in TRACE_COUNTERS}
    dut._log.info(f"stage counters: {label}: " + ", ".join(f"{name} {delta[name]}" for name in TRACE_COUNTERS[:9]))
    events = 64
    first = before["start_count"] + 2 * blocks + blocks // 2
    rows = []
    for n in range(first, first + 4):
        if n >= after["start_count"] or after["start_count"] - n > events:
            break
        at = {name: int(getattr(trace, name)[n % events].value) for name in TRACE_EVENTS}
        rows.append(f"block {n}: claim {at['claim_at']}, last read +{at['last_read_at'] - at['claim_at']}, "
                    f"filled +{at['filled_at'] - at['claim_at']}, first term +{at['start_at'] - at['claim_at']}")
    for n in range(first + BUFFERS, first + 4):
        if n >= after["start_count"] or after["start_count"] - n + BUFFERS > events:
            break
        claim = int(trace.claim_at[n % events].value)
        owner = int(trace.start_at[(n - BUFFERS) % events].value)
        spacing = [int(trace.start_at[(m + 1) % events].value) - int(trace.start_at[m % events].value)
                   for m in range(n - BUFFERS, n)]
        rows.append(f"block {n}: claimed {claim - owner} cycles after the first term of block {n - BUFFERS}, "
                    f"whose buffer it takes; first terms of blocks {n - BUFFERS} to {n} spaced {spacing}")
    for line in rows:
        dut._log.info(f"block events: {label}: {line}")
    return delta


def ip_pass(bench, count, partial, log_n, prime=None):
    if prime is None:
        prime = ref.prime_pool(bench.word_bits, log_n, 1, bench.rng)[0]
    return ref.InnerProduct(prime, count, partial, bench.word_bits, bench.rng)


def fill_ip(bench, ip, log_n, src_row, src_step, windows, window, dst_rows, special=None):
    rows = bench.rows_per_limb(log_n)
    for a in range(ip.count):
        bench.fill_limb(src_row + a * src_step, log_n, ip.prime, special)
    for row in windows:
        for slot in range(window):
            bench.fill_limb(row + slot * rows, log_n, ip.prime, special)
    for row in dst_rows:
        bench.fill_limb(row, log_n, ip.prime, special)


@cocotb.test()
async def test_ip_counts(dut):
    """Inner product with 1 to the largest group of digits, with and without partial sums, windows that wrap."""
    bench = await setup(dut, seed=101, stall=15)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    group = bench.limbs // 4
    top = ref.top_bits(bench.word_bits)
    primes = [ref.prime_below_top(top, log_n), ref.prime_above_power(20, log_n)]
    for count in range(1, group + 1):
        for partial in (0, 1):
            ip = ip_pass(bench, count, partial, log_n, prime=primes[(count + partial) % 2] if count < 3 else None)
            window = count + bench.rng.randrange(0, 3)
            slot = window - 1 if partial else bench.rng.randrange(window)
            src_step = rows * bench.rng.choice((1, 2))
            src_row = FIRST_ROW
            windows = (src_row + count * src_step, src_row + count * src_step + window * rows)
            dst_rows = (windows[1] + window * rows, windows[1] + (window + 1) * rows)
            assert dst_rows[1] + rows <= bench.rows
            fill_ip(bench, ip, log_n, src_row, src_step, windows, window, dst_rows)
            bench.submit_ip(ip, log_n, src_row, src_step, windows, window, slot, dst_rows)
            await bench.run(f"IP count={count} partial={partial} window={window} slot={slot}")
    assert not bench.errors


@cocotb.test()
async def test_ip_extremes(dut):
    """Every digit, key and partial sum at p - 1, and rows of zeros, at the largest group and the largest prime."""
    bench = await setup(dut, seed=102)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    count = bench.limbs // 4
    top = ref.top_bits(bench.word_bits)
    for prime in (ref.prime_below_top(top, log_n), ref.prime_above_power(20, log_n)):
        for special in ([prime - 1] * 6, [0] * 6):
            ip = ip_pass(bench, count, 1, log_n, prime=prime)
            window = count + 1
            src_row = FIRST_ROW
            windows = (src_row + count * rows, src_row + (count + window) * rows)
            dst_rows = (windows[1] + window * rows, windows[1] + (window + 1) * rows)
            fill_ip(bench, ip, log_n, src_row, rows, windows, window, dst_rows, special=special)
            for row in range(src_row, dst_rows[1] + rows):
                if special[0] == 0:
                    bench.poke_row(row, [0 if (row + i) % 2 else prime - 1 for i in range(bench.row_coefs)])
                else:
                    bench.poke_row(row, [prime - 1] * bench.row_coefs)
            bench.submit_ip(ip, log_n, src_row, rows, windows, window, window - 1, dst_rows)
            await bench.run(f"IP extremes prime={prime:#x} {'max' if special[0] else 'mixed'}")
    assert not bench.errors


@cocotb.test()
async def test_ip_mixed(dut):
    """Inner products back to back with the other modes, random gaps and scratchpad stalls."""
    bench = await setup(dut, seed=103, stall=30)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    group = bench.limbs // 4
    for repeat in range(2):
        row = FIRST_ROW
        for name in ("IP", "EXT", "IP", "IP"):
            if name == "EXT":
                conv = ext_pass(bench, 2, 2, log_n)
                fill_sources(bench, conv, log_n, row)
                bench.submit(conv, log_n, row, row + 2 * rows)
                row += 4 * rows
                continue
            count = bench.rng.randrange(1, min(group, 3) + 1)
            ip = ip_pass(bench, count, bench.rng.randrange(2), log_n)
            window = count
            windows = (row + count * rows, row + count * rows)
            dst_rows = (windows[1] + window * rows, windows[1] + (window + 1) * rows)
            fill_ip(bench, ip, log_n, row, rows, windows, window, dst_rows)
            bench.submit_ip(ip, log_n, row, rows, windows, window, bench.rng.randrange(window), dst_rows)
            row = dst_rows[1] + rows
        assert row <= bench.rows
        await bench.run(f"IP mixed {repeat}", gap=0.3 * repeat)
    assert not bench.errors


@cocotb.test()
async def test_ip_ecc_error(dut):
    """An uncorrectable key row during an inner product gives one ERR_ECC with its ctx, and the pass completes."""
    bench = await setup(dut, seed=104, stall=20)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    count = 2
    ip = ip_pass(bench, count, 1, log_n)
    window = 3
    windows = (FIRST_ROW + count * rows, FIRST_ROW + (count + window) * rows)
    dst_rows = (windows[1] + window * rows, windows[1] + (window + 1) * rows)
    fill_ip(bench, ip, log_n, FIRST_ROW, rows, windows, window, dst_rows)
    dut.poison_row_i.value = windows[1] + 2 * rows + min(7, rows - 1)
    dut.poison_valid_i.value = 1
    bench.submit_ip(ip, log_n, FIRST_ROW, rows, windows, window, 2, dst_rows, ctx=6)
    await bench.run("IP ecc")
    assert int(dut.poisoned_reads_o.value) == 1, "the poisoned row was not read exactly once"
    assert bench.errors == [(6, ERR_ECC)], f"errors {bench.errors}"


@cocotb.test()
async def test_digit_gap(dut):
    """ModUp of one digit: targets from gap_at on are placed count limbs up, the digit at the start, middle and
    end of the level and cut short at the end, against the exact centered lift of the digit base."""
    bench = await setup(dut, seed=105, stall=10)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    level = min(6, bench.limbs - 3)
    p_count = 2
    cases = [(0, 2), (2, 2), (level - 2, 2), (level - 1, 1), (0, level)]
    for first, count in cases:
        primes = ref.prime_pool(bench.word_bits, log_n, level + p_count, bench.rng)
        digit = primes[first:first + count]
        others = primes[:first] + primes[first + count:]
        conv = ref.Pass(ref.BMODE_EXT, digit, others, bench.word_bits, bench.rng)
        src_row = FIRST_ROW
        dst_row = src_row + count * rows
        fill_sources(bench, conv, log_n, src_row)
        gap_rows = range(dst_row + first * rows, dst_row + (first + count) * rows)
        for row in gap_rows:
            bench.poke_row(row, [bench.rng.getrandbits(bench.word_bits) for _ in range(bench.row_coefs)])
        untouched = {row: list(bench.image[row]) for row in gap_rows}
        bench.submit(conv, log_n, src_row, dst_row, gap_at=first, gap=count)
        await bench.run(f"DIGIT first={first} count={count}")
        for row, before in untouched.items():
            assert bench.peek_row(row) == before, f"first={first} count={count}: row {row} of the gap was written"
        lifted = skipped = 0
        for k in range(rows):
            xs = [bench.image[src_row + a * rows + k] for a in range(count)]
            for index in range(bench.row_coefs):
                x = crt([row[index] for row in xs], digit)
                exact = ref.centered(x, conv.big)
                for t, p in enumerate(others):
                    limb = t + (count if t >= first else 0)
                    got = bench.peek_row(dst_row + limb * rows + k)[index]
                    if abs(2 * exact) >= conv.big - (conv.big >> 40):
                        skipped += 1
                        continue
                    assert got == exact % p, f"first={first} count={count} row {k} coefficient {index} target {t}"
                    lifted += 1
        dut._log.info(f"DIGIT first={first} count={count}: {lifted} residues equal the exact lift, "
                      f"{skipped} inside the guard band not compared")
    assert not bench.errors


def in_guard_band(x, big):
    """The fractional part of x / big, x in [0, big), lies within 2^-40 of one half."""
    return abs(2 * x - big) << 40 < 2 * big


def ext_values(big, rng):
    """Coefficients of one extension: zero and its neighbours, around -big/2 and big/2 just outside and inside
    the guard band, around -big/4 and big/4, and random ones below big/4 in magnitude."""
    band = big >> 40
    values = [0, 1, 2, big - 1, big - 2, (big - 1) // 2, (big + 1) // 2, big // 4, big - big // 4]
    for delta in (band + 1, 2 * band + 3, big >> 39, big >> 30, band // 2, 1):
        values += [big // 2 - delta, (big + 1) // 2 + delta]
    values += [rng.randrange(-(big // 4), big // 4) % big for _ in range(8)]
    values += [rng.randrange(-(1 << 20), 1 << 20) % big for _ in range(4)]
    return [value for value in values if 0 <= value < big]


# source and target counts of the extensions of key decomposition: a digit to the T primes and the T primes
# to a key group, one prime each way and the build's limits
def ext_run_shapes(bench):
    limbs = bench.limbs
    group = limbs // 4
    shapes = [("digit to T", 3, 2), ("T to a key group", 2, 3), ("one to one", 1, 1),
              ("group digit to group T", group, group), ("largest digit to one T prime", limbs - 1, 1),
              ("one T prime to the largest run", 1, limbs - 1), ("largest matrix", limbs // 2, limbs // 2)]
    return shapes


@cocotb.test()
async def test_ext_runs(dut):
    """Extensions of the sizes that key decomposition uses and of the build's limits, on values near zero,
    near -S/2 and S/2 of the source product S and random: every target against the residue of the centred
    representative modulo S, exactly outside the guard band and to one multiple of S inside it."""
    bench = await setup(dut, seed=106, stall=10)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    totals = {"exact": 0, "inside": 0, "off": 0}
    for name, count, targets in ext_run_shapes(bench):
        conv = ext_pass(bench, count, targets, log_n)
        big = conv.big
        values = ext_values(big, bench.rng)
        src_row = FIRST_ROW
        dst_row = src_row + count * rows
        assert dst_row + targets * rows <= bench.rows
        fill_sources(bench, conv, log_n, src_row)
        for k_row in range(rows):
            base = [bench.image[src_row + a * rows + k_row] for a in range(count)]
            for index in range(bench.row_coefs):
                n = k_row * bench.row_coefs + index
                if n % 3:
                    x = values[(n // 3) % len(values)]
                    for a, s in enumerate(conv.src):
                        base[a][index] = x % s
            for a in range(count):
                bench.poke_row(src_row + a * rows + k_row, base[a])
        bench.submit(conv, log_n, src_row, dst_row)
        await bench.run(f"EXT {name} sources={count} targets={targets}")
        counts = {"exact": 0, "inside": 0, "off": 0}
        for k_row in range(rows):
            xs = [bench.image[src_row + a * rows + k_row] for a in range(count)]
            outs = [bench.peek_row(dst_row + b * rows + k_row) for b in range(targets)]
            for index in range(bench.row_coefs):
                x = crt([row[index] for row in xs], conv.src)
                exact = [ref.centered(x, big) % p for p in conv.dst]
                got = [row[index] for row in outs]
                if not in_guard_band(x, big):
                    assert got == exact, (f"{name}: row {k_row} coefficient {index} x={x:#x} outside the guard "
                                          f"band: {got}, exact {exact}")
                    counts["exact"] += 1
                    continue
                counts["inside"] += 1
                if got != exact:
                    shifted = [[(ref.centered(x, big) + m * big) % p for p in conv.dst] for m in (-1, 1)]
                    assert got in shifted, f"{name}: x={x:#x} inside the guard band, more than one multiple off"
                    counts["off"] += 1
        dut._log.info(f"EXT {name} sources={count} targets={targets}: {counts['exact']} exact outside the "
                      f"guard band, {counts['inside']} inside it, {counts['off']} of them one multiple off")
        for key in totals:
            totals[key] += counts[key]
    assert totals["inside"] > 0, "no coefficient reached the guard band"
    assert not bench.errors


def pair_layout(bench, count, window, log_n, base=FIRST_ROW, src_step=None):
    """Rows of a paired inner product: digits, one window of both halves and the two sums."""
    rows = bench.rows_per_limb(log_n)
    src_step = rows if src_step is None else src_step
    window_row = base + count * src_step
    dst_rows = (window_row + window * rows, window_row + (window + 1) * rows)
    assert dst_rows[1] + rows <= bench.rows, "the inner product does not fit the scratchpad model"
    # the second window row is not read by a paired pass, so it points past the model
    windows = (window_row, bench.rng.randrange(bench.rows, 1 << 16))
    return base, src_step, windows, dst_rows


def fill_pair(bench, ip, log_n, src_row, src_step, window_row, window, dst_rows, special=None):
    fill_ip(bench, ip, log_n, src_row, src_step, (window_row,), window, dst_rows, special)


@cocotb.test()
async def test_ip_pair(dut):
    """Paired inner products: d = 1 to the largest group, with and without partial sums, half h of digit a at
    slot (slot + 2 a + h) mod window, windows of 2 d slots and larger, first slots that wrap both halves, and the
    largest window the scratchpad model holds."""
    bench = await setup(dut, seed=107, stall=15)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    group = bench.limbs // 4
    top = ref.top_bits(bench.word_bits)
    primes = [ref.prime_below_top(top, log_n), ref.prime_above_power(20, log_n)]
    cases = []
    for count in range(1, group + 1):
        cases.append((count, 0, 2 * count, 0))
        cases.append((count, 1, 2 * count, 2 * count - 2))
        window = 2 * count + 2 * bench.rng.randrange(1, 3)
        cases.append((count, bench.rng.randrange(2), window, window - 2))
    largest = min(254, ((bench.rows - FIRST_ROW) // rows - group - 2) // 2 * 2)
    cases.append((group, 1, largest, largest - 2))
    cases.append((group, 0, largest, 2 * bench.rng.randrange(largest // 2)))
    for count, partial, window, slot in cases:
        ip = ip_pass(bench, count, partial, log_n, prime=primes[(count + partial) % 2] if count < 3 else None)
        src_step = rows * bench.rng.choice((1, 2)) if window < largest else rows
        src_row, src_step, windows, dst_rows = pair_layout(bench, count, window, log_n, src_step=src_step)
        fill_pair(bench, ip, log_n, src_row, src_step, windows[0], window, dst_rows)
        bench.submit_ip(ip, log_n, src_row, src_step, windows, window, slot, dst_rows, pair=True)
        await bench.run(f"paired IP count={count} partial={partial} window={window} slot={slot}")
    dut._log.info(f"paired IP: {len(cases)} passes, largest window {largest}")
    assert not bench.errors


@cocotb.test()
async def test_ip_pair_extremes(dut):
    """Paired inner products with every digit, key and partial sum at p - 1, and with rows of zeros, at the
    largest group and the largest prime."""
    bench = await setup(dut, seed=108)
    log_n = log_n_small(bench)
    count = bench.limbs // 4
    top = ref.top_bits(bench.word_bits)
    for prime in (ref.prime_below_top(top, log_n), ref.prime_above_power(20, log_n)):
        for special in ([prime - 1] * 6, [0] * 6):
            ip = ip_pass(bench, count, 1, log_n, prime=prime)
            window = 2 * count + 2
            src_row, src_step, windows, dst_rows = pair_layout(bench, count, window, log_n)
            fill_pair(bench, ip, log_n, src_row, src_step, windows[0], window, dst_rows, special=special)
            rows = bench.rows_per_limb(log_n)
            for row in range(src_row, dst_rows[1] + rows):
                if special[0] == 0:
                    bench.poke_row(row, [0 if (row + i) % 2 else prime - 1 for i in range(bench.row_coefs)])
                else:
                    bench.poke_row(row, [prime - 1] * bench.row_coefs)
            bench.submit_ip(ip, log_n, src_row, src_step, windows, window, window - 2, dst_rows, pair=True)
            await bench.run(f"paired IP extremes prime={prime:#x} {'max' if special[0] else 'mixed'}")
    assert not bench.errors


@cocotb.test()
async def test_ip_pair_mixed(dut):
    """Paired and unpaired inner products and extensions back to back, random gaps and scratchpad stalls, so
    that the read sequence of each pass takes its own window layout."""
    bench = await setup(dut, seed=109, stall=30)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    group = bench.limbs // 4
    for repeat in range(2):
        row = FIRST_ROW
        for name in ("PAIR", "IP", "EXT", "PAIR"):
            if name == "EXT":
                conv = ext_pass(bench, 2, 1, log_n)
                fill_sources(bench, conv, log_n, row)
                bench.submit(conv, log_n, row, row + 2 * rows)
                row += 3 * rows
                continue
            count = bench.rng.randrange(1, min(group, 2) + 1)
            ip = ip_pass(bench, count, bench.rng.randrange(2), log_n)
            if name == "PAIR":
                window = 2 * count
                src_row, src_step, windows, dst_rows = pair_layout(bench, count, window, log_n, base=row)
                fill_pair(bench, ip, log_n, src_row, src_step, windows[0], window, dst_rows)
                bench.submit_ip(ip, log_n, src_row, src_step, windows, window, 2 * bench.rng.randrange(count),
                                dst_rows, pair=True)
            else:
                window = count
                windows = (row + count * rows, row + count * rows)
                dst_rows = (windows[1] + window * rows, windows[1] + (window + 1) * rows)
                fill_ip(bench, ip, log_n, row, rows, windows, window, dst_rows)
                bench.submit_ip(ip, log_n, row, rows, windows, window, bench.rng.randrange(window), dst_rows)
            row = dst_rows[1] + rows
        assert row <= bench.rows
        await bench.run(f"paired IP mixed {repeat}", gap=0.3 * repeat)
    assert not bench.errors


def crt(residues, primes):
    big = ref.product(primes)
    total = 0
    for x, s in zip(residues, primes):
        part = big // s
        total += x * part * pow(part, -1, s)
    return total % big


# ---------------------------------------------------------------------------
# Integer passes
# ---------------------------------------------------------------------------

def int_pass(bench, mode, sources, targets, log_n, e=32, t=None):
    """An integer pass on distinct primes: ISK takes one more prime as m_sk."""
    extra = 1 if mode == ref.BMODE_ISK else 0
    primes = ref.prime_pool(bench.word_bits, log_n, sources + targets + extra, bench.rng)
    if t is None:
        t = bench.rng.choice((2, 257, 65537, bench.rng.randrange(2, 1 << 20)))
    return ref.IntegerPass(mode, primes[:sources], primes[sources:sources + targets], bench.word_bits, bench.rng,
                           e=e, t=t, m_sk=primes[-1] if extra else None)


def channel_targets(conv):
    """Residues of the channel at the centring boundary and on both sides of it."""
    if conv.mode == ref.BMODE_ILIFT:
        m = 1 << conv.e
    else:
        m = conv.m_sk
    return [0, 1, m - 1, (m - 1) // 2, m // 2, (m + 1) // 2, m // 2 - 1, m // 2 + 1]


def steer_map(bench, conv, log_n):
    """Every third coefficient steered to a boundary residue of the channel."""
    if conv.mode == ref.BMODE_IFLOOR:
        return None
    values = channel_targets(conv)
    steer = {}
    for k in range(bench.rows_per_limb(log_n)):
        for index in range(bench.row_coefs):
            n = k * bench.row_coefs + index
            if n % 3 == 0:
                steer[(k, index)] = values[(n // 3) % len(values)]
    return steer


def int_layout(bench, conv, log_n, base=FIRST_ROW):
    """Rows of the sources, the aux limbs and the targets, one after the other."""
    rows = bench.rows_per_limb(log_n)
    src_row = base
    aux_row = src_row + len(conv.src) * rows
    dst_row = aux_row + conv.aux_count() * rows
    assert dst_row + len(conv.dst) * rows <= bench.rows, "the pass does not fit the scratchpad model"
    fill_sources(bench, conv, log_n, src_row)
    if conv.mode == ref.BMODE_IFLOOR:
        for b, a in enumerate(conv.dst):
            bench.fill_limb(aux_row + b * rows, log_n, a)
    elif conv.mode == ref.BMODE_ISK:
        bench.fill_limb(aux_row, log_n, conv.m_sk)
    return src_row, aux_row, dst_row


def check_channel_signs(bench, conv, log_n, src_row, aux_row):
    """Counts of negative, positive and boundary channel values that the pass saw."""
    if conv.mode == ref.BMODE_IFLOOR:
        return None
    rows = bench.rows_per_limb(log_n)
    m = (1 << conv.e) if conv.mode == ref.BMODE_ILIFT else conv.m_sk
    low, high = -(m // 2), (m - 1) // 2
    counts = {"negative": 0, "positive": 0, "boundary": 0}
    for k in range(rows):
        sources = [bench.image[src_row + a * rows + k] for a in range(len(conv.src))]
        auxes = [bench.image[aux_row + b * rows + k] for b in range(conv.aux_count())]
        for index in range(bench.row_coefs):
            v = conv.channel([row[index] for row in sources], [row[index] for row in auxes])
            counts["negative" if v < 0 else "positive"] += 1
            if v in (low, high):
                counts["boundary"] += 1
    return counts


INT_NAMES = {ref.BMODE_ILIFT: "ILIFT", ref.BMODE_IFLOOR: "IFLOOR", ref.BMODE_ISK: "ISK"}


def int_shapes(bench, mode):
    """(sources, targets, e): l = 1 and large, k_a = 2 and the largest the layout's primes per set allow."""
    top = bench.limbs
    if mode == ref.BMODE_ILIFT:
        # l Q primes, k_a A primes: l + k_a <= primes per set
        return [(1, 2, 16), (1, top - 1, 32), (top - 2, 2, 32), (6, 7, 16), (top // 2, top // 2, 32)]
    if mode == ref.BMODE_IFLOOR:
        return [(1, 2, 0), (1, top - 1, 0), (top - 2, 2, 0), (6, 7, 0)]
    # sources k_a - 1, targets Q: Q + k_a <= primes per set
    return [(1, 1, 0), (1, top - 2, 0), (top - 2, 1, 0), (6, 6, 0)]


async def run_int_shapes(dut, mode, seed, stall):
    bench = await setup(dut, seed=seed, stall=stall)
    log_n = log_n_small(bench)
    seen = {"negative": 0, "positive": 0, "boundary": 0}
    for sources, targets, e in int_shapes(bench, mode):
        conv = int_pass(bench, mode, sources, targets, log_n, e=e or 32)
        src_row, aux_row, dst_row = int_layout(bench, conv, log_n)
        bench.submit_int(conv, log_n, src_row, dst_row, aux_row, steer=steer_map(bench, conv, log_n))
        counts = check_channel_signs(bench, conv, log_n, src_row, aux_row)
        await bench.run(f"{INT_NAMES[mode]} sources={sources} targets={targets} e={e}")
        if counts:
            dut._log.info(f"{INT_NAMES[mode]} sources={sources} targets={targets} e={e}: channel v {counts}")
            for name in seen:
                seen[name] += counts[name]
    if mode != ref.BMODE_IFLOOR:
        dut._log.info(f"{INT_NAMES[mode]}: {bench.steered} coefficients steered, channel v {seen}")
        assert all(seen.values()), f"{INT_NAMES[mode]}: a sign or the boundary of v was never reached: {seen}"
    assert not bench.errors, f"unexpected errors {bench.errors}"


@cocotb.test()
async def test_int_lift(dut):
    """ILIFT: lift to the auxiliary base through the 2^e channel, l = 1 and large, k_a = 2 and the largest,
    e = 16 and 32, channel values steered to both signs and the centring boundary."""
    await run_int_shapes(dut, ref.BMODE_ILIFT, seed=201, stall=10)


@cocotb.test()
async def test_int_floor(dut):
    """IFLOOR: fast floor into every auxiliary prime with the term of its own limb."""
    await run_int_shapes(dut, ref.BMODE_IFLOOR, seed=202, stall=10)


@cocotb.test()
async def test_int_sk(dut):
    """ISK: Shenoy-Kumaresan through the m_sk channel, steered to both signs and the centring boundary."""
    await run_int_shapes(dut, ref.BMODE_ISK, seed=203, stall=10)


@cocotb.test()
async def test_int_mixed(dut):
    """HPS t/q passes alternating with integer passes of other sets and contexts, two in flight, with stalls."""
    bench = await setup(dut, seed=204, stall=20)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    for repeat in range(2):
        row = 0
        stream = []
        for mode in (ref.BMODE_TQ, ref.BMODE_ILIFT, ref.BMODE_TQ, ref.BMODE_ISK, ref.BMODE_TQ, ref.BMODE_IFLOOR):
            if len(stream) % 3 == 0:
                row = 0
            if mode == ref.BMODE_TQ:
                conv = tq_pass(bench, 2, 2, log_n)
                src_row, aux_row, dst_row = row, row + 2 * rows, row + 4 * rows
                fill_sources(bench, conv, log_n, src_row)
                for b, p in enumerate(conv.dst):
                    bench.fill_limb(aux_row + b * rows, log_n, p)
                stream.append((conv, src_row, aux_row, dst_row))
                row += 6 * rows
            else:
                conv = int_pass(bench, mode, 2, 2, log_n, e=bench.rng.choice((16, 32)))
                src_row, aux_row, dst_row = int_layout(bench, conv, log_n, base=row)
                stream.append((conv, src_row, aux_row, dst_row))
                row = dst_row + 2 * rows
        assert row <= bench.rows
        # three passes at a time, so that the constant slots of the testbench are not reused early
        for ctx, (conv, src_row, aux_row, dst_row) in enumerate(stream):
            if conv.mode == ref.BMODE_TQ:
                bench.submit(conv, log_n, src_row, dst_row, aux_row, ctx=ctx)
            else:
                bench.submit_int(conv, log_n, src_row, dst_row, aux_row, ctx=ctx,
                                 steer=steer_map(bench, conv, log_n))
            if ctx % 3 == 2:
                await bench.run(f"TQ and integer passes {repeat} to ctx {ctx}", gap=0.2 * repeat)
    assert not bench.errors


@cocotb.test()
async def test_int_ecc_error(dut):
    """An uncorrectable m_sk row in ISK and a source row in ILIFT: one ERR_ECC per pass with its ctx."""
    bench = await setup(dut, seed=205, stall=20)
    log_n = log_n_small(bench)
    rows = bench.rows_per_limb(log_n)
    conv = int_pass(bench, ref.BMODE_ISK, 3, 2, log_n)
    src_row, aux_row, dst_row = int_layout(bench, conv, log_n)
    dut.poison_row_i.value = aux_row + min(5, rows - 1)
    dut.poison_valid_i.value = 1
    bench.submit_int(conv, log_n, src_row, dst_row, aux_row, ctx=4)
    await bench.send_all()
    await bench.wait_done()
    bench.expected.clear()
    assert int(dut.poisoned_reads_o.value) == 1, "the poisoned row was not read exactly once"
    conv = int_pass(bench, ref.BMODE_ILIFT, 3, 2, log_n, e=20)
    src_row, aux_row, dst_row = int_layout(bench, conv, log_n)
    dut.poison_row_i.value = src_row + rows + 2
    bench.submit_int(conv, log_n, src_row, dst_row, aux_row, ctx=7)
    await bench.send_all()
    await bench.wait_done()
    bench.expected.clear()
    assert int(dut.poisoned_reads_o.value) == 2, "the poisoned row was not read exactly once"
    dut.poison_valid_i.value = 0
    assert bench.errors == [(4, ERR_ECC), (7, ERR_ECC)], f"errors {bench.errors}"


def chunks(width):
    return (width + 63) // 64


def v_latency(word_bits, mode):
    """Cycles from the last channel term to the first v term that can read its v (rp_bconv_ctl_pkg)."""
    acc = 2 * word_bits + 6
    second = chunks(acc) + 3 + chunks(acc + 1 - word_bits)
    out = 5 + second + 3 + chunks(word_bits + 1) + 2
    return 5 if mode == ref.BMODE_ILIFT else out - 1


def int_term_cycles(mode, sources, targets):
    """Term cycles of one block: every target and the channel, a stored target one more for v, an IFLOOR
    target one more for its own limb, the ISK channel one more for the m_sk limb."""
    if mode == ref.BMODE_ILIFT:
        return 2 * (sources + targets * (sources + 1))
    if mode == ref.BMODE_IFLOOR:
        return 2 * targets * (sources + 1)
    return 2 * (sources + 1) * (targets + 1)


def int_wait_bound(bench, mode, sources):
    """Cycles that the first v term of a block may wait for its channel."""
    if mode == ref.BMODE_IFLOOR:
        return 0
    return max(0, v_latency(bench.word_bits, mode) - 2 * sources - 1)


async def int_cycles(dut, bench, cases):
    """Integer passes alone and back to back, each block within its term cycles or its channel's wait."""
    slow = []
    log_n = 10
    rows = bench.rows_per_limb(log_n)
    for mode, sources, targets in cases:
        name = f"{INT_NAMES[mode]} sources={sources} targets={targets}"
        conv = int_pass(bench, mode, sources, targets, log_n)
        src_row, aux_row, dst_row = int_layout(bench, conv, log_n, base=0)
        bench.submit_int(conv, log_n, src_row, dst_row, aux_row)
        await bench.run(f"cycles {name}")
        cycles = bench.done_at[-1] - bench.accepted_at[-1]
        terms = int_term_cycles(mode, sources, targets)
        wait = int_wait_bound(bench, mode, sources)
        dut._log.info(f"cycles per pass: {name} N=2^{log_n} lanes={bench.lanes}: {cycles} "
                      f"({rows} blocks, {terms} term cycles each, {rows * terms} in all)")
        for _ in range(BACK_TO_BACK):
            bench.submit_int(conv, log_n, src_row, dst_row, aux_row)
        before = trace_counters(dut)
        await bench.run(f"back to back {name}")
        log_trace(dut, f"{name} back to back", before, rows)
        spacing = (bench.done_at[-1] - bench.done_at[-BACK_TO_BACK]) / (BACK_TO_BACK - 1)
        # a block takes its term cycles, or its channel's wait when that is longer; block 0 of a pass may
        # wait once more, because the look-ahead stays inside the pass
        bound = rows * max(terms, wait) + wait
        dut._log.info(f"cycles per pass back to back: {name} N=2^{log_n} lanes={bench.lanes}: {spacing:.1f} "
                      f"({rows * terms} term cycles, bound {bound}, channel wait bound {wait} per block)")
        if spacing > bound:
            slow.append(f"{name}: {spacing:.1f} cycles per pass back to back, bound {bound}")
    return slow


@cocotb.test()
async def test_int_small_blocks(dut):
    """The smallest integer blocks (one source, k_a = 2) back to back, within their term cycles or the wait
    bound of their channel."""
    bench = await setup(dut, seed=206)
    slow = await int_cycles(dut, bench, [(ref.BMODE_ILIFT, 1, 2), (ref.BMODE_IFLOOR, 1, 2), (ref.BMODE_ISK, 1, 1)])
    assert not bench.errors
    assert not slow, "; ".join(slow)
