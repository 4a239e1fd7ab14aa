# =============================================================================
# test_lane.py : lane array against Python integers
# =============================================================================

import itertools

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import lane_ref as ref

LATENCY = 12
SETS = (0, 3, 7)


class LaneBench:
    """Drives tb_lane one request per cycle and checks every response."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = ref.new_rng(seed)
        self.word_bits = int(dut.word_bits_o.value)
        self.lanes = int(dut.lanes_o.value)
        self.cfg = next(c for c in ref.CONFIGS.values()
                        if c["word_bits"] == self.word_bits and c["lanes"] == self.lanes)
        self.primes = {}          # (set, index) -> q
        self.cycle = 0
        self.expected = {}        # cycle -> (tag, xs, ys)
        self.checked = 0
        self.errors = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        self.idle_inputs()
        dut.const_valid_i.value = 0
        dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    def idle_inputs(self):
        dut = self.dut
        dut.req_valid_i.value = 0
        dut.req_op_i.value = 0
        dut.req_set_i.value = 0
        dut.req_prime_i.value = 0
        dut.req_tag_i.value = 0
        for name in ("req_a_i", "req_b_i", "req_c_i", "req_d_i"):
            getattr(dut, name).value = 0

    async def load_primes(self, count_per_set, sets, whole_table=False):
        """Broadcast q, qinv and R^2 of random primes, one word per cycle.

        With whole_table, every word of the 4,096-word parameter-set table is sent in index
        order, as a basis does, with random values in the words the lanes do not keep.
        """
        dut = self.dut
        for set_index in sets:
            primes = ref.prime_mix(self.rng, self.word_bits, count_per_set)
            for index, q in enumerate(primes):
                self.primes[(set_index, index)] = q
            words = []
            for index, q in enumerate(primes):
                k = ref.constants(q, self.word_bits)
                words += [(ref.TBL_PRIME + index, k["q"]), (ref.TBL_QINV + index, k["qinv"]),
                          (ref.TBL_R2 + index, k["r2"])]
            if whole_table:
                kept = dict(words)
                words = [(index, kept.get(index, self.rng.getrandbits(64))) for index in range(4096)]
            # W32 ignores the high half of every table word
            for index, value in words:
                if self.word_bits == 32:
                    value |= self.rng.getrandbits(32) << 32
                dut.const_valid_i.value = 1
                dut.const_set_i.value = set_index
                dut.const_index_i.value = index
                dut.const_data_i.value = value
                await FallingEdge(dut.clk_i)
                self.cycle += 1
                self.check_response()
        dut.const_valid_i.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            self.check_response()

    def check_response(self):
        dut = self.dut
        valid = int(dut.rsp_valid_o.value)
        want = self.expected.pop(self.cycle, None)
        if want is None:
            if valid:
                self.errors.append(f"cycle {self.cycle}: response without request")
            return
        if not valid:
            self.errors.append(f"cycle {self.cycle}: no response {LATENCY} cycles after the request")
            return
        tag, xs, ys, label = want
        got_tag = int(dut.rsp_tag_o.value)
        got_x = ref.unpack(int(dut.rsp_x_o.value), self.word_bits, self.lanes)
        got_y = ref.unpack(int(dut.rsp_y_o.value), self.word_bits, self.lanes)
        if got_tag != tag:
            self.errors.append(f"cycle {self.cycle}: tag {got_tag:#x}, expected {tag:#x}")
        for lane in range(self.lanes):
            if got_x[lane] != xs[lane] or got_y[lane] != ys[lane]:
                self.errors.append(f"cycle {self.cycle} {label} lane {lane}: x {got_x[lane]:#x} y {got_y[lane]:#x}, "
                                   f"expected x {xs[lane]:#x} y {ys[lane]:#x}")
                break
        self.checked += 1

    async def issue(self, op, set_index, prime, tag, a, b, c, d, label=""):
        """One request this cycle; operands are per-lane lists."""
        dut = self.dut
        q = self.primes[(set_index, prime)]
        results = [ref.lane_result(op, a[i], b[i], c[i], d[i], q, self.word_bits) for i in range(self.lanes)]
        dut.req_valid_i.value = 1
        dut.req_op_i.value = op
        dut.req_set_i.value = set_index
        dut.req_prime_i.value = prime
        dut.req_tag_i.value = tag
        dut.req_a_i.value = ref.pack(a, self.word_bits)
        dut.req_b_i.value = ref.pack(b, self.word_bits)
        dut.req_c_i.value = ref.pack(c, self.word_bits)
        dut.req_d_i.value = ref.pack(d, self.word_bits)
        self.expected[self.cycle + LATENCY] = (tag, [r[0] for r in results], [r[1] for r in results],
                                               f"{ref.OP_NAMES[op]} q={q:#x}")
        await self.tick()

    async def bubble(self, garbage=False):
        dut = self.dut
        dut.req_valid_i.value = 0
        if garbage:
            # fields of an idle cycle must not matter
            dut.req_op_i.value = self.rng.choice(ref.LANE_OPS)
            dut.req_tag_i.value = self.rng.getrandbits(16)
            dut.req_a_i.value = self.rng.getrandbits(self.word_bits * self.lanes)
        await self.tick()

    async def tick(self):
        await FallingEdge(self.dut.clk_i)
        self.cycle += 1
        self.check_response()

    async def drain(self):
        self.idle_inputs()
        for _ in range(LATENCY + 2):
            await self.tick()
        assert not self.expected, f"{len(self.expected)} responses never checked"

    def random_operands(self, q):
        special = ref.special_operands(q)
        def one():
            return self.rng.choice(special) if self.rng.random() < 0.25 else self.rng.randrange(q)
        return [[one() for _ in range(self.lanes)] for _ in range(4)]

    def report(self):
        for line in self.errors[:20]:
            self.dut._log.error(line)
        assert not self.errors, f"{len(self.errors)} mismatches in {self.checked} responses"
        self.dut._log.info(f"{self.checked} responses checked")


@cocotb.test()
async def test_special_operands(dut):
    """Every operation on 0, 1, q-1, q/2 and q/2+1 in every pairing, for each loaded prime."""
    bench = LaneBench(dut, seed=11)
    await bench.start()
    await bench.load_primes(6, SETS)
    tag = 0
    for (set_index, prime), q in sorted(bench.primes.items()):
        special = ref.special_operands(q)
        combos = list(itertools.product(special, repeat=2))
        for op in ref.LANE_OPS:
            for start in range(0, len(combos), bench.lanes):
                chunk = combos[start:start + bench.lanes]
                chunk += [combos[(start + i) % len(combos)] for i in range(bench.lanes - len(chunk))]
                a = [x for x, _ in chunk]
                b = [y for _, y in chunk]
                c = [special[(i + start) % 5] for i in range(bench.lanes)]
                d = [special[(3 * i + 1) % 5] for i in range(bench.lanes)]
                await bench.issue(op, set_index, prime, tag & 0xFFFF, a, b, c, d)
                tag += 1
    await bench.drain()
    bench.report()


@cocotb.test()
async def test_random_stream(dut):
    """Back-to-back random operations, a new set and prime every cycle, with idle gaps."""
    bench = LaneBench(dut, seed=23)
    await bench.start()
    await bench.load_primes(bench.cfg["limbs_max"] if bench.lanes <= 8 else 8, SETS)
    keys = sorted(bench.primes)
    cycles = 1500 if bench.lanes <= 8 else 200
    for _ in range(cycles):
        if bench.rng.random() < 0.1:
            await bench.bubble(garbage=True)
            continue
        set_index, prime = bench.rng.choice(keys)
        q = bench.primes[(set_index, prime)]
        a, b, c, d = bench.random_operands(q)
        await bench.issue(bench.rng.choice(ref.LANE_OPS), set_index, prime, bench.rng.getrandbits(16), a, b, c, d)
    await bench.drain()
    bench.report()


@cocotb.test()
async def test_constant_reload(dut):
    """A set is reloaded with new primes between bursts; the old constants must be gone."""
    bench = LaneBench(dut, seed=37)
    await bench.start()
    for round_index in range(3):
        await bench.load_primes(4, (5,))
        keys = sorted(k for k in bench.primes if k[0] == 5)
        for _ in range(40):
            set_index, prime = bench.rng.choice(keys)
            q = bench.primes[(set_index, prime)]
            a, b, c, d = bench.random_operands(q)
            await bench.issue(bench.rng.choice(ref.LANE_OPS), set_index, prime, round_index, a, b, c, d)
        await bench.drain()
    bench.report()


@cocotb.test()
async def test_whole_table_broadcast(dut):
    """A whole table sent to one set leaves the constants of the next set intact."""
    bench = LaneBench(dut, seed=41)
    await bench.start()
    limbs = bench.cfg["limbs_max"]
    await bench.load_primes(limbs, (1,), whole_table=True)
    await bench.load_primes(limbs, (0,), whole_table=True)
    for (set_index, prime), q in sorted(bench.primes.items()):
        for _ in range(2):
            a, b, c, d = bench.random_operands(q)
            await bench.issue(ref.LOP_MUL, set_index, prime, prime, a, b, c, d)
    await bench.drain()
    bench.report()


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset with requests in flight drops them; constants survive and traffic resumes."""
    bench = LaneBench(dut, seed=41)
    await bench.start()
    await bench.load_primes(4, (1,))
    keys = sorted(bench.primes)
    for _ in range(10):
        set_index, prime = bench.rng.choice(keys)
        a, b, c, d = bench.random_operands(bench.primes[(set_index, prime)])
        await bench.issue(ref.LOP_MUL, set_index, prime, 0x55, a, b, c, d)
    bench.idle_inputs()
    dut.rst_ni.value = 0
    bench.expected.clear()
    for _ in range(LATENCY + 2):
        await FallingEdge(dut.clk_i)
        bench.cycle += 1
        if int(dut.rsp_valid_o.value):
            bench.errors.append("response during reset")
    dut.rst_ni.value = 1
    for _ in range(LATENCY + 2):
        await bench.tick()
    for _ in range(60):
        set_index, prime = bench.rng.choice(keys)
        a, b, c, d = bench.random_operands(bench.primes[(set_index, prime)])
        await bench.issue(bench.rng.choice(ref.LANE_OPS), set_index, prime, 0xA0, a, b, c, d)
    await bench.drain()
    bench.report()
