# =============================================================================
# test_auto.py : automorphism micro-operations against the permutation formula
# =============================================================================

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import auto_ref as ref

ERR_ECC = 2
UOP_FIELDS = ("log_n", "k", "src_row", "dst_row", "ctx", "skip")

# largest N of a run; RP_AUTO_LOG_N_TOP raises it on the full-size builds
DEFAULT_LOG_N_TOP = 12


class AutoBench:
    """Scratchpad image, micro-operation driver and event monitor around tb_auto."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cfg = next(c for c in ref.CONFIGS.values()
                        if c["word_bits"] == int(dut.word_bits_o.value) and c["lanes"] == int(dut.lanes_o.value))
        self.layout = ref.Layout(self.cfg)
        self.banks = self.layout.banks
        self.model_rows = int(dut.model_rows_o.value)
        top = int(os.environ.get("RP_AUTO_LOG_N_TOP", DEFAULT_LOG_N_TOP))
        self.log_n_top = min(self.cfg["log_n_max"], top)
        self.limbs = {}          # expected limb at each first row
        self.queue = []
        self.sent = []
        self.dones = []
        self.errors = []
        self.cycle = 0
        self.accept_cycles = []
        self.done_cycles = []

    # ------------------------------------------------------------------ setup

    async def start(self, stall=0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        self.idle()
        dut.stall_percent_i.value = stall
        dut.poison_valid_i.value = 0
        dut.poison_row_i.value = 0
        await self.reset()
        cocotb.start_soon(self.monitor())

    async def reset(self):
        self.dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        await FallingEdge(self.dut.clk_i)

    def idle(self):
        self.dut.uop_valid_i.value = 0
        for name in UOP_FIELDS:
            getattr(self.dut, f"uop_{name}_i").value = 0

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if int(dut.done_valid_o.value):
                self.dones.append(int(dut.done_ctx_o.value))
                self.done_cycles.append(self.cycle)
            if int(dut.err_valid_o.value):
                self.errors.append((int(dut.err_ctx_o.value), int(dut.err_code_o.value)))

    # ---------------------------------------------------------------- memory

    def rows_per_limb(self, log_n):
        return self.layout.rows_per_limb(log_n)

    def write_limb(self, first_row, limb, log_n):
        for offset, words in enumerate(self.layout.to_rows(limb, log_n)):
            for bank, word in enumerate(words):
                self.dut.mem[(first_row + offset) * self.banks + bank].value = word
        self.limbs[first_row] = (log_n, list(limb))

    def read_limb(self, first_row, log_n):
        rows = []
        for offset in range(self.rows_per_limb(log_n)):
            rows.append([int(self.dut.mem[(first_row + offset) * self.banks + bank].value)
                         for bank in range(self.banks)])
        return self.layout.from_rows(rows, log_n)

    def random_limb(self, log_n, bound=None):
        bound = bound or (1 << self.cfg["word_bits"])
        return [self.rng.randrange(bound) for _ in range(1 << log_n)]

    def check(self, first_row, want, label):
        log_n = (len(want)).bit_length() - 1
        got = self.read_limb(first_row, log_n)
        if got != want:
            bad = [p for p in range(len(want)) if got[p] != want[p]]
            self.dut._log.error(f"{label}: {len(bad)} of {len(want)} positions differ, first at {bad[0]}: "
                                f"{got[bad[0]]:#x}, expected {want[bad[0]]:#x}")
            raise AssertionError(f"{label}: {len(bad)} positions differ")

    # ------------------------------------------------------ micro-operations

    def submit(self, log_n, k, src_row, dst_row, ctx=None, skip=0):
        uop = dict(log_n=log_n, k=k, src_row=src_row, dst_row=dst_row,
                   ctx=self.rng.randrange(8) if ctx is None else ctx, skip=skip)
        if not skip:
            src_log_n, src = self.limbs[src_row]
            assert src_log_n == log_n
            self.limbs[dst_row] = (log_n, ref.permute(src, k, log_n))
        self.queue.append(uop)
        return uop

    async def send_all(self, gap=0.0):
        dut = self.dut
        while self.queue:
            if self.rng.random() < gap:
                self.idle()
                await FallingEdge(dut.clk_i)
                continue
            uop = self.queue[0]
            dut.uop_valid_i.value = 1
            for name in UOP_FIELDS:
                getattr(dut, f"uop_{name}_i").value = uop[name]
            accepted = int(dut.uop_ready_o.value)
            await FallingEdge(dut.clk_i)
            if accepted:
                self.sent.append(uop["ctx"])
                self.accept_cycles.append(self.cycle)
                self.queue.pop(0)
        self.idle()

    async def wait_done(self, limit=400000):
        dut = self.dut
        for _ in range(limit):
            if len(self.dones) >= len(self.sent) and not int(dut.busy_o.value):
                break
            await FallingEdge(dut.clk_i)
        else:
            raise AssertionError(f"{len(self.dones)} of {len(self.sent)} micro-operations done")
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        assert self.dones == self.sent, f"completions {self.dones}, expected {self.sent}"

    def check_all(self, label):
        for first_row, (log_n, want) in sorted(self.limbs.items()):
            self.check(first_row, want, f"{label} limb at row {first_row}")

    def limb_slots(self, log_n):
        """First rows of the limbs that fit in the model."""
        rows = self.rows_per_limb(log_n)
        return [8 + i * rows for i in range((self.model_rows - 8) // rows)]

    def k_values(self, log_n):
        n = 1 << log_n
        values = [1, 3, 5, 2 * n - 1]
        values += [pow(5, r, 2 * n) for r in (2, 3, 7, n // 4 - 1, n // 2 - 1)]
        values += [self.rng.randrange(1, 2 * n, 2) for _ in range(3)]
        return values


async def setup(dut, seed, stall=0):
    bench = AutoBench(dut, seed)
    await bench.start(stall)
    return bench


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------

@cocotb.test()
async def test_each_k_each_size(dut):
    """k = 1, 3, 5, powers of 5, 2N - 1 and random odd k at every N, against the formula."""
    bench = await setup(dut, seed=11)
    for stall in (0, 30):
        dut.stall_percent_i.value = stall
        for log_n in range(ref.LOG_N_MIN, bench.log_n_top + 1):
            slots = bench.limb_slots(log_n)
            source, targets = slots[0], slots[1:]
            bench.limbs.clear()
            bench.write_limb(source, bench.random_limb(log_n), log_n)
            values = bench.k_values(log_n)
            for first in range(0, len(values), len(targets)):
                for k, target in zip(values[first:], targets):
                    bench.submit(log_n, k, source, target)
                await bench.send_all()
                await bench.wait_done()
                bench.check_all(f"log_n={log_n} stall={stall} k={values[first:first + len(targets)]}")
    assert not bench.errors, f"unexpected errors {bench.errors}"


@cocotb.test()
async def test_evaluation_domain(dut):
    """The result is the transform of a(X^k) with negacyclic sign flips, position by position."""
    bench = await setup(dut, seed=22, stall=15)
    for log_n in range(ref.LOG_N_MIN, bench.log_n_top + 1):
        q = ref.ntt_prime(log_n)
        psi = ref.primitive_root_2n(q, log_n)
        n = 1 << log_n
        a = [bench.rng.randrange(q) for _ in range(n)]
        slots = bench.limb_slots(log_n)
        bench.limbs.clear()
        bench.write_limb(slots[0], ref.ntt(a, q, psi, log_n), log_n)
        cases = list(zip((3, 2 * n - 1, pow(5, 9, 2 * n), bench.rng.randrange(1, 2 * n, 2)), slots[1:]))
        for k, target in cases:
            bench.submit(log_n, k, slots[0], target)
        await bench.send_all()
        await bench.wait_done()
        for k, target in cases:
            want = ref.ntt(ref.automorphism_coefficients(a, k, q, log_n), q, psi, log_n)
            bench.check(target, want, f"transform of a(X^{k}) at log_n={log_n}")
    assert not bench.errors


@cocotb.test()
async def test_back_to_back(dut):
    """Streams of micro-operations with different N and k, some reading the result of the one before."""
    bench = await setup(dut, seed=33, stall=35)
    sizes = list(range(ref.LOG_N_MIN, bench.log_n_top + 1))
    top_rows = bench.rows_per_limb(sizes[-1])
    slots = [8 + i * top_rows for i in range((bench.model_rows - 8) // top_rows)]
    for round_index in range(3):
        bench.limbs.clear()
        filled = {}
        count = 0
        last = None
        while count < 10:
            log_n = bench.rng.choice(sizes)
            n = 1 << log_n
            k = bench.rng.randrange(1, 2 * n, 2)
            if last is not None and last[0] == log_n and bench.rng.random() < 0.6:
                source = last[1]
            else:
                source = bench.rng.choice(slots)
                if filled.get(source) != log_n:
                    # the queued operations would read or overwrite a limb filled now
                    if any(source in (uop["src_row"], uop["dst_row"]) for uop in bench.queue):
                        continue
                    bench.write_limb(source, bench.random_limb(log_n), log_n)
                    filled[source] = log_n
            target = bench.rng.choice([s for s in slots if s != source])
            bench.submit(log_n, k, source, target)
            filled[target] = log_n
            last = (log_n, target)
            count += 1
        await bench.send_all(gap=0.1 * round_index)
        await bench.wait_done()
        bench.check_all(f"round {round_index}")
    assert not bench.errors


@cocotb.test()
async def test_skip(dut):
    """A skipped micro-operation completes in order and touches nothing."""
    bench = await setup(dut, seed=44, stall=20)
    log_n = ref.LOG_N_MIN
    slots = bench.limb_slots(log_n)
    bench.write_limb(slots[0], bench.random_limb(log_n), log_n)
    bench.write_limb(slots[1], bench.random_limb(log_n), log_n)
    before = int(dut.accesses_o.value)
    for _ in range(3):
        bench.submit(log_n, 3, slots[0], slots[1], skip=1)
    await bench.send_all()
    await bench.wait_done()
    assert int(dut.accesses_o.value) == before, "a skipped micro-operation accessed the scratchpad"
    for skip, target in ((0, slots[2]), (1, slots[1]), (1, slots[1]), (0, slots[3]), (1, slots[1])):
        bench.submit(log_n, 5, slots[0], target, skip=skip)
    await bench.send_all()
    await bench.wait_done()
    bench.check_all("skip")
    assert int(dut.accesses_o.value) - before == 2 * 2 * bench.rows_per_limb(log_n)
    assert not bench.errors


@cocotb.test()
async def test_grant_stalls(dut):
    """Long grant stalls on reads and writes: requests are held and no read data is lost."""
    bench = await setup(dut, seed=55, stall=70)
    for log_n in (ref.LOG_N_MIN, bench.log_n_top):
        slots = bench.limb_slots(log_n)
        bench.limbs.clear()
        bench.write_limb(slots[0], bench.random_limb(log_n), log_n)
        for target in slots[1:4]:
            bench.submit(log_n, bench.rng.randrange(1, 2 << log_n, 2), slots[0], target)
        await bench.send_all()
        await bench.wait_done()
        bench.check_all(f"stalls log_n={log_n}")
    assert not bench.errors


@cocotb.test()
async def test_uncorrectable_read(dut):
    """One ECC error per micro-operation at its first bad read; every row is still written."""
    bench = await setup(dut, seed=66, stall=25)
    log_n = 11
    rows = bench.rows_per_limb(log_n)
    slots = bench.limb_slots(log_n)
    bench.write_limb(slots[0], bench.random_limb(log_n), log_n)
    bench.write_limb(slots[1], bench.random_limb(log_n), log_n)
    dut.poison_valid_i.value = 1
    dut.poison_row_i.value = slots[0] + rows // 2
    bench.submit(log_n, 3, slots[0], slots[2], ctx=3)
    bench.submit(log_n, 7, slots[1], slots[3], ctx=4)
    bench.submit(log_n, 2 * (1 << log_n) - 1, slots[0], slots[4], ctx=5)
    await bench.send_all()
    await bench.wait_done()
    dut.poison_valid_i.value = 0
    assert bench.errors == [(3, ERR_ECC), (5, ERR_ECC)], f"errors {bench.errors}"
    bench.check_all("ecc")


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset in the middle of a limb leaves the unit idle and ready for the next one."""
    bench = await setup(dut, seed=77, stall=20)
    log_n = 11
    slots = bench.limb_slots(log_n)
    bench.write_limb(slots[0], bench.random_limb(log_n), log_n)
    bench.submit(log_n, 9, slots[0], slots[1])
    await bench.send_all()
    for _ in range(bench.rows_per_limb(log_n)):
        await FallingEdge(dut.clk_i)
    await bench.reset()
    assert not int(dut.busy_o.value)
    bench.sent.clear()
    bench.dones.clear()
    bench.limbs.clear()
    bench.write_limb(slots[0], bench.random_limb(log_n), log_n)
    bench.submit(log_n, 11, slots[0], slots[2])
    await bench.send_all()
    await bench.wait_done()
    bench.check_all("after reset")
    assert not bench.errors


@cocotb.test()
async def test_cycles_per_limb(dut):
    """Cycles of one limb alone and per limb in a stream of eight, without grant stalls."""
    bench = await setup(dut, seed=88)
    results = []
    for log_n in range(ref.LOG_N_MIN, bench.log_n_top + 1):
        rows = bench.rows_per_limb(log_n)
        slots = bench.limb_slots(log_n)
        bench.limbs.clear()
        bench.write_limb(slots[0], bench.random_limb(log_n), log_n)

        # one limb
        start = len(bench.done_cycles)
        bench.submit(log_n, 5, slots[0], slots[1])
        await bench.send_all()
        await bench.wait_done()
        single = bench.done_cycles[start] - bench.accept_cycles[start]

        # a stream, from the first acceptance to the last completion
        start = len(bench.done_cycles)
        targets = [slots[1 + i % (len(slots) - 1)] for i in range(8)]
        for index, target in enumerate(targets):
            bench.submit(log_n, 2 * index + 3, slots[0], target)
        await bench.send_all()
        await bench.wait_done()
        stream = (bench.done_cycles[-1] - bench.accept_cycles[start]) / len(targets)
        results.append((log_n, rows, single, stream))
        dut._log.info(f"cycles per limb {bench.cfg['name']} N=2^{log_n}: {rows} rows, one limb {single}, "
                      f"in a stream of 8 {stream:.1f} ({2 * rows} accesses)")
        assert stream <= 2 * rows + 4, f"{stream} cycles per limb in a stream, {2 * rows} accesses"
        assert single <= 2 * rows + 16, f"{single} cycles for one limb, {2 * rows} accesses"
    bench.check_all("cycles")
    assert not bench.errors
