# =============================================================================
# test_prng.py : key generator against hashlib.shake_128 and the stream rule
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import prng_ref as ref


class PrngBench:
    """Parameter-set loader, stream driver, credit return and write monitor around tb_prng."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = ref.new_rng(seed)
        self.word_bits = int(dut.word_bits_o.value)
        self.lanes = int(dut.lanes_o.value)
        self.banks = int(dut.banks_o.value)
        self.limbs = int(dut.limbs_o.value)
        self.cores = int(dut.cores_o.value)
        self.layout = ref.Layout(self.word_bits, self.lanes, self.banks)
        self.primes = {}
        self.writes = []
        self.write_at = []
        self.dones = []
        self.done_at = []
        self.errors = 0
        self.cycle = 0
        self.credit_delay = 4
        self.credit_ctx = None
        self.credits_due = []
        self.crediting = False

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.const_valid_i.value = 0
        dut.const_set_i.value = 0
        dut.const_index_i.value = 0
        dut.const_data_i.value = 0
        dut.uop_valid_i.value = 0
        for name in ("ctx", "skip", "set", "log_n", "seed", "level", "key_level", "q_count", "p_count",
                     "digits", "group", "window", "window_row"):
            getattr(dut, f"uop_{name}_i").value = 0
        dut.credit_valid_i.value = 0
        dut.credit_ctx_i.value = 0
        dut.credit_count_i.value = 0
        dut.abort_i.value = 0
        dut.stall_percent_i.value = 0
        dut.stall_length_i.value = 0
        dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if int(dut.write_o.value):
                self.writes.append((int(dut.write_row_o.value), int(dut.write_data_o.value),
                                    int(dut.write_ctx_o.value)))
                self.write_at.append(self.cycle)
            if int(dut.done_valid_o.value):
                self.dones.append(int(dut.done_ctx_o.value))
                self.done_at.append(self.cycle)
                if self.credit_ctx is not None:
                    self.credits_due.append(self.cycle + self.credit_delay)
            if int(dut.err_valid_o.value):
                self.errors += 1
            due = [at for at in self.credits_due if at <= self.cycle]
            if due and self.credit_ctx is not None:
                self.credits_due = [at for at in self.credits_due if at > self.cycle]
                dut.credit_valid_i.value = 1
                dut.credit_ctx_i.value = self.credit_ctx
                dut.credit_count_i.value = len(due)
                self.crediting = True
            elif self.crediting:
                dut.credit_valid_i.value = 0
                self.crediting = False

    async def load_primes(self, set_index, primes):
        dut = self.dut
        self.primes[set_index] = list(primes)
        for index, q in enumerate(primes):
            dut.const_valid_i.value = 1
            dut.const_set_i.value = set_index
            dut.const_index_i.value = 64 + index
            dut.const_data_i.value = q
            await FallingEdge(self.dut.clk_i)
        # the table words around the primes, which the prime store must not take
        for index in list(range(0, 64)) + list(range(64 + len(primes), 64 + len(primes) + 4)) + list(range(128, 132)):
            dut.const_valid_i.value = 1
            dut.const_set_i.value = set_index
            dut.const_index_i.value = index
            dut.const_data_i.value = self.rng.getrandbits(64)
            await FallingEdge(self.dut.clk_i)
        dut.const_valid_i.value = 0
        await FallingEdge(self.dut.clk_i)

    async def send(self, stream, skip=False):
        dut = self.dut
        dut.uop_ctx_i.value = stream.ctx
        dut.uop_skip_i.value = int(skip)
        dut.uop_set_i.value = stream.set
        dut.uop_log_n_i.value = stream.log_n
        dut.uop_seed_i.value = int.from_bytes(stream.seed, "little")
        dut.uop_level_i.value = stream.level
        dut.uop_key_level_i.value = stream.key_level
        dut.uop_q_count_i.value = stream.q_count
        dut.uop_p_count_i.value = stream.p_count
        dut.uop_digits_i.value = stream.digits
        dut.uop_group_i.value = stream.group
        dut.uop_window_i.value = stream.window
        dut.uop_window_row_i.value = stream.window_row
        dut.uop_valid_i.value = 1
        # ready seen at a falling edge means the operation is taken at the next rising edge
        while not int(dut.uop_ready_o.value):
            await FallingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.uop_valid_i.value = 0
        return self.cycle

    async def wait_dones(self, count, limit=400000):
        start = self.cycle
        while len(self.dones) < count:
            await FallingEdge(self.dut.clk_i)
            assert self.cycle - start < limit, f"{len(self.dones)} of {count} events after {limit} cycles"
        for _ in range(8):
            await FallingEdge(self.dut.clk_i)

    def check_writes(self, label, expected, writes=None, done_at=None, prefix=False):
        """Writes in order against the model, and each event after its limb-digit's last row."""
        flat = [row for limb in expected for row in limb]
        got = self.writes if writes is None else writes
        if prefix:
            assert len(got) <= len(flat), f"{label}: {len(got)} writes, at most {len(flat)} expected"
            flat = flat[:len(got)]
        else:
            assert len(got) == len(flat), f"{label}: {len(got)} row writes, expected {len(flat)}"
        bad = 0
        for index, ((row, data, _ctx), (want_row, want_data)) in enumerate(zip(got, flat)):
            if row != want_row or data != want_data:
                if bad < 8:
                    self.dut._log.error(f"{label}: write {index} row {row:#x}, expected row {want_row:#x}, "
                                        f"data {'equal' if data == want_data else 'differs'}")
                bad += 1
        assert bad == 0, f"{label}: {bad} of {len(got)} row writes differ"
        if done_at is not None:
            last = 0
            for n, limb in enumerate(expected):
                last += len(limb)
                if n < len(done_at) and last <= len(self.write_at):
                    assert done_at[n] > self.write_at[last - 1], f"{label}: event {n} before its last row"

    def reset_log(self):
        self.writes.clear()
        self.write_at.clear()
        self.dones.clear()
        self.done_at.clear()


async def setup(dut, seed):
    bench = PrngBench(dut, seed)
    dut._log.info(f"W{bench.word_bits}, {bench.banks} banks, SHAKE128 cores: {bench.cores}")
    await bench.start()
    assert bench.errors == 0
    return bench


def seed_bytes(rng):
    return bytes(rng.getrandbits(8) for _ in range(32))


def mixed_primes(bench):
    top = 60 if bench.word_bits == 64 else 31
    bits = [20, top, 21, top - 1, 30, 40, 50, 25, 31, 59, 27, 45, 33, 55, 23, 36]
    return [ref.random_prime(bench.rng, min(bits[i % len(bits)], top)) for i in range(bench.limbs)]


async def run_stream(bench, stream, label, stall=(0, 0), credit_delay=4):
    bench.reset_log()
    bench.dut.stall_percent_i.value = stall[0]
    bench.dut.stall_length_i.value = stall[1]
    bench.credit_ctx = stream.ctx
    bench.credit_delay = credit_delay
    expected = bench.layout.writes(stream, bench.primes[stream.set])
    start = await bench.send(stream)
    await bench.wait_dones(stream.total())
    bench.check_writes(label, expected, done_at=bench.done_at)
    assert len(bench.dones) == stream.total(), f"{label}: {len(bench.dones)} events"
    assert all(ctx == stream.ctx for ctx in bench.dones), f"{label}: event of another context"
    assert all(w[2] == stream.ctx for w in bench.writes), f"{label}: write of another context"
    assert bench.errors == 0
    bench.credit_ctx = None
    return start


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------

@cocotb.test()
async def test_shake_known_answers(dut):
    """Chunks of q = 2^W - 1 are the raw SHAKE128 words, for several 38-byte messages."""
    bench = await setup(dut, seed=3)
    q_all = (1 << bench.word_bits) - 1
    await bench.load_primes(1, [q_all] * bench.limbs)
    for trial in range(3):
        stream = ref.Stream(seed_bytes(bench.rng), 10, level=2, key_level=3, q_count=4, p_count=1,
                            digits=2, group=2, window=8, window_row=16, set_index=1, ctx=trial)
        bench.reset_log()
        bench.credit_ctx = stream.ctx
        await bench.send(stream)
        await bench.wait_dones(stream.total())
        bench.credit_ctx = None
        chunks = (1 << stream.log_n) // ref.CHUNK
        words = []
        for row, data, _ctx in bench.writes:
            limb_row = (row - stream.window_row) % bench.layout.rows_per_limb(stream.log_n)
            mask = bench.layout.sweep_mask(stream.log_n, limb_row)
            for w in range(bench.banks):
                word = (data >> (128 * (w ^ mask))) & ((1 << 128) - 1)
                for e in range(bench.layout.word_coefs):
                    words.append((word >> (e * bench.word_bits)) & q_all)
        expected = []
        for digit, limb, _index in stream.limb_digits():
            for chunk in range(chunks):
                msg = ref.message(stream.seed, digit, limb, chunk)
                raw = ref.squeeze_words(msg, bench.word_bits, ref.CHUNK)
                assert all(word != q_all for word in raw), "message with a rejected word, pick another seed"
                expected += raw
        assert len(words) == len(expected), f"trial {trial}: {len(words)} words, expected {len(expected)}"
        bad = sum(1 for a, b in zip(words, expected) if a != b)
        assert bad == 0, f"trial {trial}: {bad} of {len(words)} SHAKE128 words differ from hashlib"


@cocotb.test()
async def test_streams(dut):
    """Streams of several shapes: groups, P primes first, slot wrap, mixed prime lengths."""
    bench = await setup(dut, seed=5)
    await bench.load_primes(2, mixed_primes(bench))
    q_count = bench.limbs - 3
    shapes = [
        dict(log_n=10, level=3, key_level=4, p_count=2, digits=3, group=2, window=5),
        dict(log_n=11, level=2, key_level=2, p_count=3, digits=2, group=1, window=3),
        dict(log_n=10, level=1, key_level=5, p_count=1, digits=4, group=3, window=16),
    ]
    for number, shape in enumerate(shapes):
        stream = ref.Stream(seed_bytes(bench.rng), shape["log_n"], shape["level"], shape["key_level"], q_count,
                            shape["p_count"], shape["digits"], shape["group"], shape["window"],
                            window_row=8 + number, set_index=2, ctx=number + 1)
        await run_stream(bench, stream, f"shape {number}")


@cocotb.test()
async def test_stalled_writes(dut):
    """Reorder and writer with the scratchpad grant held low for random stretches."""
    bench = await setup(dut, seed=7)
    await bench.load_primes(0, mixed_primes(bench))
    stream = ref.Stream(seed_bytes(bench.rng), 10, level=2, key_level=2, q_count=bench.limbs - 2, p_count=2,
                        digits=2, group=2, window=4, window_row=0, set_index=0, ctx=5)
    for number, stall in enumerate([(20, 8), (50, 30), (5, 60)]):
        await run_stream(bench, stream, f"stall {stall}", stall=stall, credit_delay=20 + 10 * number)


async def measure_rate(bench, bits, label):
    q = ref.prime_above(bits - 1)
    await bench.load_primes(3, [q] * bench.limbs)
    stream = ref.Stream(seed_bytes(bench.rng), 12, level=4, key_level=4, q_count=bench.limbs - 1, p_count=1,
                        digits=2, group=2, window=4, window_row=0, set_index=3, ctx=2)
    start = await run_stream(bench, stream, label, credit_delay=1)
    coefs = stream.total() << stream.log_n
    size = coefs * bench.word_bits // 8
    whole = bench.done_at[-1] - start
    steady = bench.write_at[-1] - bench.write_at[0]
    rate_whole = size / whole
    rate_steady = size / steady
    bench.dut._log.info(f"RATE {label}: q = {q:#x} ({q.bit_length()} bits), {size} bytes, "
                        f"{rate_whole:.1f} bytes per cycle from the operation to the last event ({whole} cycles), "
                        f"{rate_steady:.1f} from the first to the last row write ({steady} cycles)")
    return rate_steady


@cocotb.test()
async def test_rate_worst_primes(dut):
    """Accepted bytes per cycle at primes just above a power of two, target at least 64."""
    bench = await setup(dut, seed=9)
    rates = []
    for bits in (20, 60 if bench.word_bits == 64 else 31):
        rates.append((bits, await measure_rate(bench, bits, f"W{bench.word_bits} {bits}-bit prime")))
    low = [f"{bits}-bit: {rate:.1f}" for bits, rate in rates if rate < 64]
    assert not low, f"accepted-byte rate below 64 bytes per cycle: {', '.join(low)}"


@cocotb.test()
async def test_rate_seeds(dut):
    """The same rate over the stream seeds of generators 20 to 31 at both worst primes, each at least 64."""
    bench = await setup(dut, seed=20)
    rates = []
    for seed in range(20, 32):
        bench.rng = ref.new_rng(seed)
        for bits in (20, 60 if bench.word_bits == 64 else 31):
            rates.append((seed, bits, await measure_rate(bench, bits, f"seed {seed}, {bits}-bit prime")))
    seed, bits, rate = min(rates, key=lambda entry: entry[2])
    dut._log.info(f"RATE lowest of {len(rates)} runs: {rate:.3f} bytes per cycle (seed {seed}, {bits}-bit prime)")
    low = [f"seed {seed} {bits}-bit: {rate:.3f}" for seed, bits, rate in rates if rate < 64]
    assert not low, f"accepted-byte rate below 64 bytes per cycle: {', '.join(low)}"


@cocotb.test()
async def test_credits(dut):
    """A stream stops at its window, ignores other contexts' credits and resumes on its own."""
    bench = await setup(dut, seed=13)
    await bench.load_primes(4, mixed_primes(bench))
    stream = ref.Stream(seed_bytes(bench.rng), 10, level=3, key_level=3, q_count=bench.limbs - 2, p_count=2,
                        digits=2, group=1, window=3, window_row=4, set_index=4, ctx=6)
    expected = bench.layout.writes(stream, bench.primes[4])
    rows = bench.layout.rows_per_limb(stream.log_n)
    bench.reset_log()
    bench.credit_ctx = None
    await bench.send(stream)
    for _ in range(3000):
        await FallingEdge(dut.clk_i)
    assert len(bench.dones) == stream.window, f"{len(bench.dones)} events without credits, window {stream.window}"
    assert len(bench.writes) == stream.window * rows, f"{len(bench.writes)} rows written without credits"
    assert int(dut.busy_o.value) == 1
    assert int(dut.uop_ready_o.value) == 0, "ready for another stream while one waits for credits"

    # credits of other contexts
    for ctx in range(8):
        if ctx != stream.ctx:
            dut.credit_valid_i.value = 1
            dut.credit_ctx_i.value = ctx
            dut.credit_count_i.value = 2
            await FallingEdge(dut.clk_i)
    dut.credit_valid_i.value = 0
    for _ in range(1500):
        await FallingEdge(dut.clk_i)
    assert len(bench.dones) == stream.window, "a credit of another context was taken"

    # one credit: one more limb-digit
    dut.credit_valid_i.value = 1
    dut.credit_ctx_i.value = stream.ctx
    dut.credit_count_i.value = 1
    await FallingEdge(dut.clk_i)
    dut.credit_valid_i.value = 0
    for _ in range(2000):
        await FallingEdge(dut.clk_i)
    assert len(bench.dones) == stream.window + 1, f"{len(bench.dones)} events after one credit"

    # the rest with credits returned as events arrive, including the ones already owed
    bench.credit_ctx = stream.ctx
    bench.credits_due = [bench.cycle + 2] * stream.window
    await bench.wait_dones(stream.total())
    bench.credit_ctx = None
    bench.check_writes("credits", expected, done_at=bench.done_at)
    assert len(bench.dones) == stream.total()


@cocotb.test()
async def test_skip_and_abort(dut):
    """A skipped stream and an aborted one give every event; the next stream is intact."""
    bench = await setup(dut, seed=17)
    await bench.load_primes(5, mixed_primes(bench))
    q_count = bench.limbs - 2

    # skip
    stream = ref.Stream(seed_bytes(bench.rng), 11, level=3, key_level=3, q_count=q_count, p_count=2,
                        digits=3, group=2, window=2, window_row=0, set_index=5, ctx=3)
    bench.reset_log()
    await bench.send(stream, skip=True)
    await bench.wait_dones(stream.total(), limit=200)
    assert len(bench.dones) == stream.total() and not bench.writes, "skip: events or writes wrong"
    assert int(dut.busy_o.value) == 0

    # abort after two limb-digits, while the third waits for credits
    stream.ctx = 4
    expected = bench.layout.writes(stream, bench.primes[5])
    bench.reset_log()
    await bench.send(stream)
    while len(bench.dones) < 2:
        await FallingEdge(dut.clk_i)
    for _ in range(100):
        await FallingEdge(dut.clk_i)
    dut.abort_i.value = 1 << stream.ctx
    await bench.wait_dones(stream.total(), limit=400)
    dut.abort_i.value = 0
    assert len(bench.dones) == stream.total(), f"abort at window: {len(bench.dones)} events"
    bench.check_writes("abort at window", expected, prefix=True)
    assert int(dut.busy_o.value) == 0

    # abort in the middle of a limb-digit with credits flowing and the grant stalling
    stream.ctx = 7
    stream.window = 6
    expected = bench.layout.writes(stream, bench.primes[5])
    bench.reset_log()
    bench.credit_ctx = stream.ctx
    dut.stall_percent_i.value = 30
    dut.stall_length_i.value = 10
    await bench.send(stream)
    while len(bench.writes) < 3 * bench.layout.rows_per_limb(stream.log_n) + 3:
        await FallingEdge(dut.clk_i)
    dut.abort_i.value = 1 << stream.ctx
    bench.credit_ctx = None
    await bench.wait_dones(stream.total(), limit=800)
    dut.abort_i.value = 0
    bench.credit_ctx = None
    dut.stall_percent_i.value = 0
    assert len(bench.dones) == stream.total(), f"abort mid-limb: {len(bench.dones)} events"
    bench.check_writes("abort mid-limb", expected, prefix=True)

    # the next stream on the same unit
    stream.ctx = 1
    stream.window = 4
    await run_stream(bench, stream, "after abort")

