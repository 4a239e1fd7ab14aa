# =============================================================================
# test_ew.py : element-wise micro-operations against Python integers
# =============================================================================

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import lane_ref as ref

ERR_ECC = 2
MODEL_ROWS = 1024
LOP_COPY = 5
LOP_SMUL = 6
ALL_EW = ref.ELEMENTWISE + (LOP_COPY, LOP_SMUL)
UOP_FIELDS = ("op", "set", "prime", "log_n", "src_a", "src_b", "src_c", "dst", "constant", "lookup", "ctx",
              "skip")

# table regions of the lane-step multipliers
TBL_MD_PINV = 2816
TBL_RS_QINV = 5120


class EwBench:
    """Scratchpad image, micro-operation driver and event monitor around tb_ew."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = ref.new_rng(seed)
        self.word_bits = int(dut.word_bits_o.value)
        self.lanes = int(dut.lanes_o.value)
        self.banks = int(dut.banks_o.value)
        self.cfg = next(c for c in ref.CONFIGS.values()
                        if c["word_bits"] == self.word_bits and c["lanes"] == self.lanes)
        self.row_coefs = 2 * self.lanes
        self.primes = {}
        self.store = {}          # words of the constant store stand-in
        self.image = {}          # expected scratchpad rows
        self.queue = []          # micro-operations not yet sent
        self.sent = []           # ctx of every micro-operation handed over, in order
        self.dones = []
        self.errors = []
        self.cycle = 0
        self.log_n_top = min(self.cfg["log_n_max"], 12)

    # ------------------------------------------------------------------ setup

    async def start(self, stall=0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        self.idle()
        dut.const_valid_i.value = 0
        dut.store_valid_i.value = 0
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
        dut = self.dut
        dut.uop_valid_i.value = 0
        for name in UOP_FIELDS:
            getattr(dut, f"uop_{name}_i").value = 0

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if int(dut.done_valid_o.value):
                self.dones.append(int(dut.done_ctx_o.value))
            if int(dut.err_valid_o.value):
                self.errors.append((int(dut.err_ctx_o.value), int(dut.err_code_o.value)))

    async def load_primes(self, sets, per_set=3):
        dut = self.dut
        for set_index in sets:
            for index, q in enumerate(ref.prime_mix(self.rng, self.word_bits, per_set)):
                self.primes[(set_index, index)] = q
                k = ref.constants(q, self.word_bits)
                for offset, value in ((ref.TBL_PRIME, k["q"]), (ref.TBL_QINV, k["qinv"]), (ref.TBL_R2, k["r2"])):
                    dut.const_valid_i.value = 1
                    dut.const_set_i.value = set_index
                    dut.const_index_i.value = offset + index
                    dut.const_data_i.value = value
                    await FallingEdge(dut.clk_i)
        dut.const_valid_i.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)

    async def load_store(self, set_index, index, value):
        """One word of the constant store stand-in, which keeps 64 words per set."""
        dut = self.dut
        self.store = {key: word for key, word in self.store.items()
                      if key[0] != set_index or key[1] % 64 != index % 64}
        self.store[(set_index, index)] = value
        dut.store_valid_i.value = 1
        dut.store_set_i.value = set_index
        dut.store_index_i.value = index
        dut.store_data_i.value = value
        await FallingEdge(dut.clk_i)
        dut.store_valid_i.value = 0

    # ---------------------------------------------------------------- memory

    def rows_per_limb(self, log_n):
        return (1 << log_n) // self.row_coefs

    def poke_row(self, row, coefs):
        self.image[row] = list(coefs)
        word = ref.pack(coefs, self.word_bits)
        mask = (1 << 128) - 1
        for bank in range(self.banks):
            self.dut.mem[row * self.banks + bank].value = (word >> (128 * bank)) & mask

    def peek_row(self, row):
        word = 0
        for bank in range(self.banks):
            word |= int(self.dut.mem[row * self.banks + bank].value) << (128 * bank)
        return ref.unpack(word, self.word_bits, self.row_coefs)

    def fill(self, first_row, rows, q):
        special = ref.special_operands(q)
        for row in range(first_row, first_row + rows):
            self.poke_row(row, [self.rng.choice(special) if self.rng.random() < 0.2 else self.rng.randrange(q)
                                for _ in range(self.row_coefs)])

    def check_image(self, label=""):
        bad = []
        for row, want in sorted(self.image.items()):
            got = self.peek_row(row)
            if got != want:
                lane = next(i for i in range(self.row_coefs) if got[i] != want[i])
                bad.append(f"{label} row {row} coefficient {lane}: {got[lane]:#x}, expected {want[lane]:#x}")
        for line in bad[:10]:
            self.dut._log.error(line)
        assert not bad, f"{len(bad)} rows differ"

    # ------------------------------------------------------ micro-operations

    def expect(self, uop):
        """Apply one micro-operation to the expected image."""
        if uop["skip"] or uop["op"] not in ALL_EW:
            return
        q = self.primes[(uop["set"], uop["prime"])]
        constant = self.store[(uop["set"], uop["constant"])] if uop["lookup"] else uop["constant"]
        for k in range(self.rows_per_limb(uop["log_n"])):
            a = self.image[uop["src_a"] + k]
            b = self.image[uop["src_b"] + k] if uop["op"] != LOP_COPY else None
            c_row = self.image[uop["src_c"] + k] if uop["op"] in (ref.LOP_MAC, ref.LOP_FMS) else None
            out = []
            for i in range(self.row_coefs):
                if uop["op"] == LOP_COPY:
                    out.append(a[i])
                    continue
                op = uop["op"]
                if op == ref.LOP_MAC:
                    c, d = c_row[i], 0
                elif op == ref.LOP_FMS:
                    c, d = constant, c_row[i]
                elif op == LOP_SMUL:
                    op, c, d = ref.LOP_FMS, constant, 0
                else:
                    c, d = 0, 0
                out.append(ref.lane_result(op, a[i], b[i], c, d, q, self.word_bits)[0])
            self.image[uop["dst"] + k] = out

    def submit(self, op, set_index, prime, log_n, src_a, src_b, src_c, dst, constant=0, ctx=None, skip=0,
               lookup=0):
        uop = dict(op=op, set=set_index, prime=prime, log_n=log_n, src_a=src_a, src_b=src_b, src_c=src_c,
                   dst=dst, constant=constant, ctx=self.rng.randrange(8) if ctx is None else ctx, skip=skip,
                   lookup=lookup)
        self.expect(uop)
        self.queue.append(uop)
        return uop

    async def send_all(self, gap=0.0):
        """Hand every queued micro-operation over, with random idle cycles between them."""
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
                self.queue.pop(0)
        self.idle()

    async def wait_done(self, limit=200000):
        dut = self.dut
        for _ in range(limit):
            if len(self.dones) >= len(self.sent) and not int(dut.ew_busy_o.value) \
                    and not int(dut.ntt_busy_o.value):
                break
            await FallingEdge(dut.clk_i)
        else:
            raise AssertionError(f"{len(self.dones)} of {len(self.sent)} micro-operations done")
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        assert self.dones == self.sent, f"completions {self.dones}, expected {self.sent}"

    def random_op(self, ops=ref.ELEMENTWISE):
        return self.rng.choice(ops)

    def pick_prime(self):
        return self.rng.choice(sorted(self.primes))


async def setup(dut, seed, stall=0, sets=(0, 2, 6)):
    bench = EwBench(dut, seed)
    await bench.start(stall)
    await bench.load_primes(sets)
    return bench


def limb_rows(bench, count, log_n):
    """First rows of count disjoint limbs."""
    rows = bench.rows_per_limb(log_n)
    return [8 + i * rows for i in range(count)]


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------

@cocotb.test()
async def test_each_op_each_size(dut):
    """Every operation over whole limbs at every ring size, without stalls and then with them."""
    bench = await setup(dut, seed=101)
    for stall in (0, 35):
        dut.stall_percent_i.value = stall
        for log_n in range(10, bench.log_n_top + 1):
            set_index, prime = bench.pick_prime()
            q = bench.primes[(set_index, prime)]
            a, b, c, d = limb_rows(bench, 4, log_n)
            rows = bench.rows_per_limb(log_n)
            if a + 4 * rows > MODEL_ROWS:
                continue
            bench.image.clear()
            for base in (a, b, c, d):
                bench.fill(base, rows, q)
            for op in ref.ELEMENTWISE:
                constant = bench.rng.randrange(q)
                bench.submit(op, set_index, prime, log_n, a, b, c, d, constant)
                await bench.send_all()
                await bench.wait_done()
                bench.check_image(f"{ref.OP_NAMES[op]} log_n={log_n} stall={stall}")
                # the result feeds the next operation as its first source
                a, d = d, a
    assert not bench.errors, f"unexpected errors {bench.errors}"


@cocotb.test()
async def test_aliasing(dut):
    """The destination equals a source, and both sources are one limb."""
    bench = await setup(dut, seed=202, stall=20)
    log_n = 10
    rows = bench.rows_per_limb(log_n)
    a, b, c = limb_rows(bench, 3, log_n)
    set_index, prime = bench.pick_prime()
    q = bench.primes[(set_index, prime)]
    for base in (a, b, c):
        bench.fill(base, rows, q)
    cases = [(ref.LOP_ADD, a, b, c, a), (ref.LOP_SUB, a, b, c, b), (ref.LOP_MUL, a, a, c, a),
             (ref.LOP_MAC, a, b, c, c), (ref.LOP_FMS, b, a, c, c), (ref.LOP_MAC, c, c, c, c),
             (ref.LOP_FMS, a, a, a, a), (ref.LOP_SUB, b, b, c, b)]
    for op, src_a, src_b, src_c, dst in cases:
        bench.submit(op, set_index, prime, log_n, src_a, src_b, src_c, dst, bench.rng.randrange(q))
    await bench.send_all()
    await bench.wait_done()
    bench.check_image("aliasing")
    assert not bench.errors


@cocotb.test()
async def test_back_to_back_chains(dut):
    """Streams sent without waiting; later sources overlap earlier destinations at any row offset."""
    bench = await setup(dut, seed=303, stall=40)
    set_index, prime = bench.pick_prime()
    q = bench.primes[(set_index, prime)]
    sizes = [n for n in range(10, bench.log_n_top + 1) if 8 + 6 * bench.rows_per_limb(n) <= MODEL_ROWS]
    top = max(sizes)
    span = 4 * bench.rows_per_limb(top)
    bench.fill(8, span + 2 * bench.rows_per_limb(top), q)

    def clash(first, second, rows):
        # a destination may equal a source, but not overlap it at an offset
        return first != second and abs(first - second) < rows

    count = 0
    while count < 24:
        log_n = bench.rng.choice(sizes)
        rows = bench.rows_per_limb(log_n)
        src_a, src_b, src_c, dst = (8 + bench.rng.randrange(0, span, 4) for _ in range(4))
        if any(clash(dst, src, rows) for src in (src_a, src_b, src_c)):
            continue
        # most sources start inside the last destination, a few rows before its end
        if count and bench.rng.random() < 0.6:
            last = bench.last_uop
            last_rows = bench.rows_per_limb(last["log_n"])
            src_a = last["dst"] + max(0, last_rows - bench.rng.choice((1, 2, 4, rows)))
            if clash(dst, src_a, rows):
                continue
        bench.last_uop = bench.submit(bench.random_op(), set_index, prime, log_n, src_a, src_b, src_c, dst,
                                      bench.rng.randrange(q))
        count += 1
    await bench.send_all(gap=0.1)
    await bench.wait_done()
    bench.check_image("chains")
    assert not bench.errors


@cocotb.test()
async def test_primes_and_sets(dut):
    """Consecutive micro-operations on different sets and primes."""
    bench = await setup(dut, seed=404, stall=10, sets=(1, 3, 5, 7))
    log_n = 10
    rows = bench.rows_per_limb(log_n)
    for round_index in range(6):
        set_index, prime = bench.pick_prime()
        q = bench.primes[(set_index, prime)]
        bases = [8 + (round_index * 4 + i) * rows for i in range(4)]
        if bases[-1] + rows > MODEL_ROWS:
            break
        for base in bases:
            bench.fill(base, rows, q)
        bench.submit(bench.random_op(), set_index, prime, log_n, *bases, bench.rng.randrange(q))
    await bench.send_all()
    await bench.wait_done()
    bench.check_image("sets")
    assert not bench.errors


@cocotb.test()
async def test_skip(dut):
    """A skipped micro-operation completes in order and touches nothing."""
    bench = await setup(dut, seed=505)
    log_n = 10
    rows = bench.rows_per_limb(log_n)
    a, b, c, d = limb_rows(bench, 4, log_n)
    set_index, prime = bench.pick_prime()
    q = bench.primes[(set_index, prime)]
    for base in (a, b, c, d):
        bench.fill(base, rows, q)
    before = int(dut.ew_accesses_o.value)
    for _ in range(3):
        bench.submit(ref.LOP_ADD, set_index, prime, log_n, a, b, c, d, skip=1)
    await bench.send_all()
    await bench.wait_done()
    assert int(dut.ew_accesses_o.value) == before, "a skipped micro-operation accessed the scratchpad"
    for skip in (0, 1, 1, 0, 1):
        bench.submit(ref.LOP_MUL, set_index, prime, log_n, a, b, c, d if skip else c, skip=skip)
    await bench.send_all()
    await bench.wait_done()
    bench.check_image("skip")
    assert int(dut.ew_accesses_o.value) - before == 2 * 3 * rows
    assert not bench.errors


@cocotb.test()
async def test_uncorrectable_read(dut):
    """One ECC error per micro-operation, which still completes and writes every row."""
    bench = await setup(dut, seed=606, stall=25)
    log_n = 11
    rows = bench.rows_per_limb(log_n)
    a, b, c, d = limb_rows(bench, 4, log_n)
    set_index, prime = bench.pick_prime()
    q = bench.primes[(set_index, prime)]
    for base in (a, b, c, d):
        bench.fill(base, rows, q)
    dut.poison_valid_i.value = 1
    dut.poison_row_i.value = a + rows // 2
    # reads the poisoned row twice (src_a and src_b), then not at all, then once
    bench.submit(ref.LOP_ADD, set_index, prime, log_n, a, a, c, d, ctx=3)
    bench.submit(ref.LOP_SUB, set_index, prime, log_n, b, c, c, d, ctx=4)
    bench.submit(ref.LOP_MAC, set_index, prime, log_n, b, c, a, c, ctx=5)
    await bench.send_all()
    await bench.wait_done()
    dut.poison_valid_i.value = 0
    assert bench.errors == [(3, ERR_ECC), (5, ERR_ECC)], f"errors {bench.errors}"
    bench.check_image("ecc")


@cocotb.test()
async def test_transform_interleave(dut):
    """Transform micro-operations wait for the element-wise unit and the reverse; lanes never overlap."""
    bench = await setup(dut, seed=707, stall=15)
    log_n = 10
    rows = bench.rows_per_limb(log_n)
    bases = limb_rows(bench, 4, log_n)
    set_index, prime = bench.pick_prime()
    q = bench.primes[(set_index, prime)]
    for base in bases:
        bench.fill(base, rows, q)
    transforms = 0
    for _ in range(14):
        if bench.rng.random() < 0.4:
            bench.submit(bench.rng.choice((ref.LOP_NTT, ref.LOP_INTT)), set_index, prime, log_n, bases[0], 0, 0,
                         bases[0], constant=bench.rng.randrange(32))
            transforms += 1
        else:
            src_a, src_b, src_c, dst = (bench.rng.choice(bases) for _ in range(4))
            bench.submit(bench.random_op(), set_index, prime, log_n, src_a, src_b, src_c, dst, bench.rng.randrange(q))
    await bench.send_all(gap=0.2)
    await bench.wait_done()
    bench.check_image("interleave")
    # the stand-in issues three butterflies per micro-operation
    assert int(dut.ntt_lane_responses_o.value) == 3 * transforms
    assert not bench.errors


@cocotb.test()
async def test_throughput(dut):
    """Reads stay pipelined: a long limb takes about one scratchpad access per cycle."""
    bench = await setup(dut, seed=808)
    log_n = bench.log_n_top
    rows = bench.rows_per_limb(log_n)
    while 8 + 4 * rows > MODEL_ROWS:
        log_n -= 1
        rows = bench.rows_per_limb(log_n)
    a, b, c, d = limb_rows(bench, 4, log_n)
    set_index, prime = bench.pick_prime()
    q = bench.primes[(set_index, prime)]
    for base in (a, b, c, d):
        bench.fill(base, rows, q)
    for op, accesses in ((ref.LOP_ADD, 3), (ref.LOP_MAC, 4)):
        start = bench.cycle
        bench.submit(op, set_index, prime, log_n, a, b, c, d, bench.rng.randrange(q))
        await bench.send_all()
        await bench.wait_done()
        cycles = bench.cycle - start
        ideal = accesses * rows
        dut._log.info(f"{ref.OP_NAMES[op]} log_n={log_n}: {cycles} cycles for {rows} rows, {ideal} accesses")
        assert cycles <= ideal + 48, f"{cycles} cycles, expected about {ideal}"
    bench.check_image("throughput")


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset in the middle of a micro-operation leaves the unit idle and ready for the next one."""
    bench = await setup(dut, seed=909, stall=20)
    log_n = 11
    rows = bench.rows_per_limb(log_n)
    a, b, c, d = limb_rows(bench, 4, log_n)
    set_index, prime = bench.pick_prime()
    q = bench.primes[(set_index, prime)]
    for base in (a, b, c, d):
        bench.fill(base, rows, q)
    bench.submit(ref.LOP_MUL, set_index, prime, log_n, a, b, c, d)
    bench.image = {}
    await bench.send_all()
    for _ in range(3 * rows // 2 + 10):
        await FallingEdge(dut.clk_i)
    await bench.reset()
    assert not int(dut.ew_busy_o.value)
    # the destination is undefined after the reset, so refill every limb
    for base in (a, b, c, d):
        bench.fill(base, rows, q)
    bench.sent.clear()
    bench.dones.clear()
    bench.submit(ref.LOP_MAC, set_index, prime, log_n, a, b, c, d)
    await bench.send_all()
    await bench.wait_done()
    bench.check_image("after reset")
    assert not bench.errors


@cocotb.test()
async def test_copy_and_smul(dut):
    """COPY reads only src_a and SMUL gives (a - b) cR; both at every size, aliased and chained."""
    bench = await setup(dut, seed=1010, stall=20)
    for log_n in range(10, bench.log_n_top + 1):
        rows = bench.rows_per_limb(log_n)
        a, b, c, d = limb_rows(bench, 4, log_n)
        if d + rows > MODEL_ROWS:
            continue
        set_index, prime = bench.pick_prime()
        q = bench.primes[(set_index, prime)]
        bench.image.clear()
        for base in (a, b, c, d):
            bench.fill(base, rows, q)
        # src_b of COPY points at rows still being written, which must not hold it back or be read
        bench.submit(LOP_SMUL, set_index, prime, log_n, a, b, c, d, bench.rng.randrange(q))
        bench.submit(LOP_COPY, set_index, prime, log_n, c, d, d, b)
        bench.submit(LOP_SMUL, set_index, prime, log_n, d, d, c, c, bench.rng.randrange(q))
        bench.submit(LOP_COPY, set_index, prime, log_n, d, 0, 0, d)
        bench.submit(LOP_SMUL, set_index, prime, log_n, b, a, a, a, bench.rng.randrange(q))
        await bench.send_all(gap=0.1)
        await bench.wait_done()
        bench.check_image(f"COPY and SMUL log_n={log_n}")
    assert not bench.errors


@cocotb.test()
async def test_copy_throughput(dut):
    """COPY takes one read and one write per row."""
    bench = await setup(dut, seed=1111)
    log_n = bench.log_n_top
    rows = bench.rows_per_limb(log_n)
    while 8 + 2 * rows > MODEL_ROWS:
        log_n -= 1
        rows = bench.rows_per_limb(log_n)
    a, d = limb_rows(bench, 2, log_n)
    set_index, prime = bench.pick_prime()
    bench.fill(a, rows, bench.primes[(set_index, prime)])
    before = int(dut.ew_accesses_o.value)
    start = bench.cycle
    bench.submit(LOP_COPY, set_index, prime, log_n, a, d, d, d)
    await bench.send_all()
    await bench.wait_done()
    cycles = bench.cycle - start
    dut._log.info(f"COPY log_n={log_n}: {cycles} cycles for {rows} rows, {2 * rows} accesses")
    assert int(dut.ew_accesses_o.value) - before == 2 * rows
    assert cycles <= 2 * rows + 48, f"{cycles} cycles, expected about {2 * rows}"
    bench.check_image("COPY throughput")


@cocotb.test()
async def test_lookup_constant(dut):
    """Lane-step multipliers looked up by table index replace the constant before dispatch."""
    bench = await setup(dut, seed=1212, stall=10)
    log_n = 10
    rows = bench.rows_per_limb(log_n)
    bases = limb_rows(bench, 4, log_n)
    set_index, prime = bench.pick_prime()
    q = bench.primes[(set_index, prime)]
    for base in bases:
        bench.fill(base, rows, q)
    # the stand-in keeps one word per index modulo 64
    indices = [TBL_MD_PINV + i for i in range(1, 4)] + [TBL_RS_QINV + m * (m - 1) // 2 + i
                                                        for m, i in ((1, 0), (4, 2), (15, 14))]
    assert len({index % 64 for index in indices}) == len(indices)
    for index in indices:
        await bench.load_store(set_index, index, bench.rng.randrange(q))
    lookups = 0
    transforms = 0
    for _ in range(20):
        choice = bench.rng.random()
        src_a, src_b, src_c, dst = (bench.rng.choice(bases) for _ in range(4))
        if choice < 0.5:
            op = bench.rng.choice((LOP_SMUL, ref.LOP_FMS))
            bench.submit(op, set_index, prime, log_n, src_a, src_b, src_c, dst, bench.rng.choice(indices),
                         lookup=1)
            lookups += 1
        elif choice < 0.7:
            bench.submit(bench.rng.choice((ref.LOP_NTT, ref.LOP_INTT)), set_index, prime, log_n, bases[0], 0, 0,
                         bases[0], constant=bench.rng.randrange(32))
            transforms += 1
        else:
            bench.submit(bench.rng.choice(ALL_EW), set_index, prime, log_n, src_a, src_b, src_c, dst,
                         bench.rng.randrange(q))
    await bench.send_all(gap=0.1)
    await bench.wait_done()
    bench.check_image("lookup")
    assert int(dut.lookups_o.value) == lookups, f"{int(dut.lookups_o.value)} lookups, expected {lookups}"
    assert int(dut.ntt_lane_responses_o.value) == 3 * transforms
    assert not bench.errors


@cocotb.test()
async def test_transforms_stream(dut):
    """Transforms behind transforms still go back to back, with no cycle lost to the lookup logic."""
    bench = await setup(dut, seed=1313)
    set_index, prime = bench.pick_prime()
    count = 6
    for _ in range(count):
        bench.submit(ref.LOP_NTT, set_index, prime, 10, 8, 0, 0, 8, constant=0)
    start = bench.cycle
    await bench.send_all()
    await bench.wait_done()
    # the stand-in is busy 24 cycles per transform and takes the next in the cycle after
    cycles = bench.cycle - start
    assert cycles <= count * 25 + 12, f"{cycles} cycles for {count} transforms"
