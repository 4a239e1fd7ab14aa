# =============================================================================
# test_spad.py : scratchpad arbitration, data, latency and ECC tests
# =============================================================================

import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

import layout_check

PORTS = 8
LATENCY = 4
STARVE_CYCLES = 8
WAIT_BOUND = STARVE_CYCLES + PORTS - 1
BANK_BITS = 128
BANK_MASK = (1 << BANK_BITS) - 1
CTX_COUNT = 8
PERIOD_NS = 10


# -----------------------------------------------------------------------------
# (72,64) SECDED model, built from its definition
# -----------------------------------------------------------------------------

def hsiao_columns():
    columns = [sum(1 << b for b in combo) for combo in itertools.combinations(range(8), 3)]
    columns += [((0x1F << i) | (0x1F >> (8 - i))) & 0xFF for i in range(8)]
    return columns


COLUMNS = hsiao_columns()
DATA_MASK = (1 << 64) - 1


def ecc_check(data):
    check = 0
    for bit in range(64):
        if (data >> bit) & 1:
            check ^= COLUMNS[bit]
    return check


def ecc_encode(data):
    return (ecc_check(data) << 64) | data


def ecc_decode(codeword):
    """Returns (data, corrected, uncorrectable)."""
    data = codeword & DATA_MASK
    syndrome = (codeword >> 64) ^ ecc_check(data)
    if syndrome == 0:
        return data, False, False
    if syndrome in COLUMNS:
        return data ^ (1 << COLUMNS.index(syndrome)), True, False
    if syndrome & (syndrome - 1) == 0:
        return data, True, False
    return data, False, True


# -----------------------------------------------------------------------------
# Arbitration reference
# -----------------------------------------------------------------------------

class ArbiterModel:
    """Port 0 first, the rest round-robin, starving ports ahead of port 0."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.run = False
        self.wait = [0] * PORTS
        self.starve_last = 0
        self.share_last = 0

    @staticmethod
    def _next_after(request, last):
        for port in list(range(last + 1, PORTS)) + list(range(PORTS)):
            if request[port]:
                return port
        return None

    def pick(self, valid):
        if not self.run:
            return None
        starving = [v and w == STARVE_CYCLES for v, w in zip(valid, self.wait)]
        if any(starving):
            return self._next_after(starving, self.starve_last)
        if valid[0]:
            return 0
        return self._next_after([v and p > 0 for p, v in enumerate(valid)], self.share_last)

    def step(self, valid, granted):
        starving = any(v and w == STARVE_CYCLES for v, w in zip(valid, self.wait))
        if granted is not None:
            if starving:
                self.starve_last = granted
            if granted > 0:
                self.share_last = granted
        for port in range(PORTS):
            if not valid[port] or granted == port:
                self.wait[port] = 0
            else:
                self.wait[port] = min(self.wait[port] + 1, STARVE_CYCLES)
        self.run = True


# -----------------------------------------------------------------------------
# Testbench environment
# -----------------------------------------------------------------------------

class Request:
    _ids = itertools.count()

    def __init__(self, port, write, ctx, addrs, data):
        self.id = next(self._ids)
        self.port = port
        self.write = write
        self.ctx = ctx
        self.addrs = addrs
        self.data = data
        self.presented = None
        self.granted = None


class SpadEnv:
    def __init__(self, dut, seed, hot_rows=12):
        self.dut = dut
        self.rng = random.Random(seed)
        self.banks = int(dut.cfg_banks.value)
        self.addr_w = int(dut.cfg_addr_w.value)
        self.rows = int(dut.cfg_rows.value)
        self.row_bits = self.banks * BANK_BITS
        self.mem = [dict() for _ in range(self.banks)]
        self.fault = [dict() for _ in range(self.banks)]
        self.written = [list() for _ in range(self.banks)]
        self.hot = [self.rng.sample(range(self.rows), hot_rows) for _ in range(self.banks)]
        self.current = [None] * PORTS
        self.requests = []
        self.pending = []
        self.arb = ArbiterModel()
        self.cycle = 0
        self.in_reset = True
        self.last_write = None
        self.max_wait = 0
        self.waits = [[] for _ in range(PORTS)]
        self.grants = [0] * PORTS
        self.reads_checked = 0
        self.corrected_reads = 0
        self.uncorrectable_reads = 0
        self.injections = 0
        self.arm = None
        self.arm_release = 0
        self.inject_hold = False
        self.valid_driven = 0
        self.errors = []

    # --- setup ---------------------------------------------------------------

    async def start(self, arm=None):
        dut = self.dut
        Clock(dut.clk_i, PERIOD_NS, unit="ns").start(start_high=False)
        dut.rst_ni.value = 0
        dut.req_valid.value = 0
        dut.req_write.value = 0
        for port in range(PORTS):
            dut.req_ctx[port].value = 0
            dut.req_addr[port].value = 0
            dut.req_wdata[port].value = 0
        dut.inject_single.value = 0
        dut.inject_double.value = 0
        dut.inject_bank.value = 0
        dut.ecc_data.value = 0
        dut.ecc_codeword.value = 0
        if arm is not None:
            self.arm_inject(*arm)
        for _ in range(3):
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            self.sample()
        await FallingEdge(dut.clk_i)
        self.leave_reset()
        await ReadOnly()
        self.sample()

    # --- requests ------------------------------------------------------------

    def flat_addr(self, addrs):
        value = 0
        for bank, addr in enumerate(addrs):
            value |= addr << (bank * self.addr_w)
        return value

    def write_addr(self, bank):
        if self.rng.random() < 0.75:
            return self.rng.choice(self.hot[bank])
        return self.rng.randrange(self.rows)

    def new_request(self, port, write_share):
        can_read = all(self.written)
        write = (not can_read) or self.rng.random() < write_share
        if write:
            addrs = [self.write_addr(b) for b in range(self.banks)]
        else:
            addrs = [self.rng.choice(self.written[b]) for b in range(self.banks)]
        data = self.rng.getrandbits(self.row_bits)
        request = Request(port, write, self.rng.randrange(CTX_COUNT), addrs, data)
        self.requests.append(request)
        return request

    def present(self, request):
        dut = self.dut
        port = request.port
        request.presented = self.cycle
        self.current[port] = request
        dut.req_ctx[port].value = request.ctx
        dut.req_addr[port].value = self.flat_addr(request.addrs)
        dut.req_wdata[port].value = request.data

    def drive(self, issue, write_share):
        """Called at the falling edge: present new requests where issue(port) agrees."""
        valid = 0
        write = 0
        for port in range(PORTS):
            if self.current[port] is None and issue(port):
                self.present(self.new_request(port, write_share))
            request = self.current[port]
            if request is not None:
                valid |= 1 << port
                write |= int(request.write) << port
        if valid != self.valid_driven:
            self.dut.req_valid.value = valid
            self.valid_driven = valid
        self.dut.req_write.value = write

    def withdraw_all(self):
        for port in range(PORTS):
            request = self.current[port]
            if request is not None:
                self.requests.remove(request)
                self.current[port] = None
        self.dut.req_valid.value = 0
        self.valid_driven = 0

    # --- error injection -----------------------------------------------------

    def arm_inject(self, kind, bank, hold_cycles=0):
        self.arm = (kind, bank)
        self.arm_release = hold_cycles
        self.dut.inject_single.value = int(kind == "single")
        self.dut.inject_double.value = int(kind == "double")
        self.dut.inject_bank.value = bank

    def disarm(self):
        self.arm = None
        self.dut.inject_single.value = 0
        self.dut.inject_double.value = 0

    # --- per-cycle check -----------------------------------------------------

    def fail(self, message):
        self.errors.append(f"cycle {self.cycle}: {message}")
        assert len(self.errors) < 20, "\n".join(self.errors)

    def sample(self):
        """Called in the read-only phase of every cycle."""
        dut = self.dut
        valid = [self.current[p] is not None for p in range(PORTS)]
        gnt = int(dut.rsp_gnt.value)
        rvalid = int(dut.rsp_rvalid.value)
        inject_done = int(dut.inject_done.value)
        corr = int(dut.ecc_corr.value)
        uncorr = int(dut.ecc_uncorr.value)

        if self.in_reset:
            if gnt or rvalid or inject_done or corr or uncorr:
                self.fail(f"activity in reset: gnt {gnt:b} rvalid {rvalid:b}")
            self.arb.reset()
            self.pending.clear()
            self.inject_hold = False
            self.cycle += 1
            return

        # grant against the reference
        expected = self.arb.pick(valid)
        expected_vec = 0 if expected is None else 1 << expected
        if gnt != expected_vec:
            self.fail(f"gnt {gnt:07b}, expected {expected_vec:07b} (valid {valid})")
        granted = expected if gnt == expected_vec else (gnt.bit_length() - 1 if gnt else None)
        self.arb.step(valid, granted)

        # injection on the granted write
        armed = self.arm is not None
        request = self.current[granted] if granted is not None else None
        fire = armed and not self.inject_hold and request is not None and request.write
        if inject_done != int(fire):
            self.fail(f"inject_done {inject_done}, expected {int(fire)}")
        if fire:
            self.inject_hold = True
        elif not armed:
            self.inject_hold = False

        self.last_write = None
        if request is not None:
            self.accept(request, fire)

        self.check_responses(rvalid, corr, uncorr)
        self.cycle += 1

    def accept(self, request, fire):
        port = request.port
        if request.granted is not None:
            self.fail(f"request {request.id} granted twice")
        request.granted = self.cycle
        wait = self.cycle - request.presented
        self.waits[port].append(wait)
        self.max_wait = max(self.max_wait, wait)
        if wait > WAIT_BOUND:
            self.fail(f"port {port} waited {wait} cycles")
        self.grants[port] += 1
        self.current[port] = None

        if request.write:
            undo = []
            for bank, addr in enumerate(request.addrs):
                undo.append((bank, addr, self.mem[bank].get(addr), self.fault[bank].get(addr)))
                if addr not in self.mem[bank]:
                    self.written[bank].append(addr)
                self.mem[bank][addr] = (request.data >> (bank * BANK_BITS)) & BANK_MASK
                self.fault[bank].pop(addr, None)
            if fire:
                self.injections += 1
                kind, bank = self.arm
                if bank < self.banks:
                    self.fault[bank][request.addrs[bank]] = kind
            self.last_write = undo
        else:
            data = 0
            faults = []
            for bank, addr in enumerate(request.addrs):
                data |= self.mem[bank][addr] << (bank * BANK_BITS)
                faults.append(self.fault[bank].get(addr))
            self.pending.append((self.cycle + LATENCY, request, data, faults))

    def check_responses(self, rvalid, corr, uncorr):
        dut = self.dut
        due = [entry for entry in self.pending if entry[0] == self.cycle]
        self.pending = [entry for entry in self.pending if entry[0] != self.cycle]
        expected_rvalid = 0
        expected_corr = 0
        expected_uncorr = 0
        for _, request, _, faults in due:
            expected_rvalid |= 1 << request.port
            expected_corr |= int("single" in faults)
            expected_uncorr |= int("double" in faults)
        if rvalid != expected_rvalid:
            self.fail(f"rvalid {rvalid:07b}, expected {expected_rvalid:07b}")
        if corr != expected_corr or uncorr != expected_uncorr:
            self.fail(f"ecc pulses {corr}/{uncorr}, expected {expected_corr}/{expected_uncorr}")
        for _, request, data, faults in due:
            port = request.port
            if not (rvalid >> port) & 1:
                continue
            self.reads_checked += 1
            self.corrected_reads += int("single" in faults)
            self.uncorrectable_reads += int("double" in faults)
            rctx = int(dut.rsp_rctx[port].value)
            err = (int(dut.rsp_err.value) >> port) & 1
            if rctx != request.ctx:
                self.fail(f"port {port} rctx {rctx}, expected {request.ctx}")
            if err != int("double" in faults):
                self.fail(f"port {port} err_double {err}, faults {faults}")
            mask = 0
            for bank, fault in enumerate(faults):
                if fault != "double":
                    mask |= BANK_MASK << (bank * BANK_BITS)
            got = int(dut.rsp_rdata[port].value)
            if (got ^ data) & mask:
                diff = [b for b in range(self.banks)
                        if ((got ^ data) >> (b * BANK_BITS)) & BANK_MASK and faults[b] != "double"]
                self.fail(f"port {port} request {request.id} rdata wrong in banks {diff}")

    # --- reset under traffic -------------------------------------------------

    def enter_reset(self):
        """Reset asserted at this falling edge: the write granted a cycle ago is lost."""
        if self.last_write is not None:
            for bank, addr, old_data, old_fault in self.last_write:
                if old_data is None:
                    self.mem[bank].pop(addr, None)
                    self.written[bank].remove(addr)
                else:
                    self.mem[bank][addr] = old_data
                if old_fault is None:
                    self.fault[bank].pop(addr, None)
                else:
                    self.fault[bank][addr] = old_fault
        self.last_write = None
        self.withdraw_all()
        self.dut.rst_ni.value = 0
        self.in_reset = True

    def leave_reset(self):
        self.dut.rst_ni.value = 1
        self.in_reset = False

    # --- main loop -----------------------------------------------------------

    async def run(self, cycles, issue, write_share=0.4, each_cycle=None):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            if each_cycle is not None:
                each_cycle(self)
            self.drive(issue, write_share)
            await ReadOnly()
            self.sample()

    async def drain(self, limit=200):
        """Stop issuing and disarm, then run until every request is answered."""
        for _ in range(limit):
            if all(c is None for c in self.current) and not self.pending and self.arm is None:
                break
            await FallingEdge(self.dut.clk_i)
            if self.arm is not None:
                self.disarm()
            self.drive(lambda port: False, 0.0)
            await ReadOnly()
            self.sample()

    def finish(self, log):
        assert not self.errors, "\n".join(self.errors)
        waiting = [r.id for r in self.requests if r.granted is None]
        assert not waiting, f"requests never granted: {waiting[:10]}"
        assert not self.pending, f"reads never answered: {len(self.pending)}"
        log.info("cycles %d, requests %d, reads checked %d, grants per port %s, max wait %d",
                 self.cycle, len(self.requests), self.reads_checked, self.grants, self.max_wait)


def issue_with(rates, rng):
    return lambda port: rng.random() < rates[port]


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

@cocotb.test()
async def test_layout(dut):
    """The scratchpad layout is conflict-free for every configuration and N."""
    results = layout_check.check_all()
    for name, rows in results.items():
        dut._log.info("%s: log_n %d..%d conflict-free", name, rows[0][0], rows[-1][0])


@cocotb.test()
async def test_ecc_code(dut):
    """Encoder and decoder against the matrix model: every single, many double flips."""
    rng = random.Random(11)
    words = [0, DATA_MASK, 0x0123456789ABCDEF] + [rng.getrandbits(64) for _ in range(13)]

    async def apply(codeword):
        dut.ecc_codeword.value = codeword
        await Timer(1, unit="ns")
        return int(dut.ecc_decoded.value), int(dut.ecc_corrected.value), int(dut.ecc_uncorrectable.value)

    for data in words + [1 << b for b in range(64)]:
        dut.ecc_data.value = data
        await Timer(1, unit="ns")
        assert int(dut.ecc_encoded.value) == ecc_encode(data), f"encode {data:#x}"

    singles = doubles = triples = 0
    for data in words:
        codeword = ecc_encode(data)
        assert await apply(codeword) == (data, 0, 0)
        for bit in range(72):
            assert await apply(codeword ^ (1 << bit)) == (data, 1, 0), f"single flip {bit} of {data:#x}"
            singles += 1
    for data in words[:2]:
        codeword = ecc_encode(data)
        for a, b in itertools.combinations(range(72), 2):
            flipped = codeword ^ (1 << a) ^ (1 << b)
            assert await apply(flipped) == (flipped & DATA_MASK, 0, 1), f"double flip {a},{b}"
            doubles += 1
    for _ in range(2000):
        data = rng.getrandbits(64)
        a, b = rng.sample(range(72), 2)
        flipped = ecc_encode(data) ^ (1 << a) ^ (1 << b)
        got = await apply(flipped)
        assert got == (flipped & DATA_MASK, 0, 1), f"double flip {a},{b} of {data:#x}"
        model = ecc_decode(flipped)
        assert got == (model[0], int(model[1]), int(model[2]))
        doubles += 1
    for _ in range(500):
        data = rng.getrandbits(64)
        flipped = ecc_encode(data)
        for bit in rng.sample(range(72), 3):
            flipped ^= 1 << bit
        data_out, corrected, uncorrectable = ecc_decode(flipped)
        assert await apply(flipped) == (data_out, int(corrected), int(uncorrectable))
        triples += 1
    dut._log.info("ecc: %d single, %d double, %d triple flips checked", singles, doubles, triples)


@cocotb.test()
async def test_random_traffic(dut):
    """All ports at random rates, random rows, scoreboard of the whole memory."""
    env = SpadEnv(dut, seed=1)
    await env.start()
    rng = random.Random(2)
    for phase in range(4):
        rates = [rng.choice([0.05, 0.2, 0.5, 0.9, 1.0]) for _ in range(PORTS)]
        dut._log.info("phase %d rates %s", phase, rates)
        await env.run(1000, issue_with(rates, rng), write_share=0.5 if phase == 0 else 0.35)
    await env.drain()
    env.finish(dut._log)
    assert env.reads_checked > 100


@cocotb.test()
async def test_back_to_back(dut):
    """Every port always requesting: a grant every cycle and the wait bound."""
    env = SpadEnv(dut, seed=3, hot_rows=4)
    await env.start()
    await env.run(1200, lambda port: True, write_share=0.5)
    await env.drain()
    env.finish(dut._log)
    busy = sum(env.grants)
    assert busy >= env.cycle - 60, f"only {busy} grants in {env.cycle} cycles"
    assert all(g > 0 for g in env.grants)
    assert env.max_wait <= WAIT_BOUND


@cocotb.test()
async def test_starvation(dut):
    """Port 0 always requesting: the others are served after exactly 8 cycles."""
    env = SpadEnv(dut, seed=4)
    await env.start()
    # fill a few rows first
    await env.run(40, lambda port: port == 1, write_share=1.0)
    for other in range(1, PORTS):
        env.waits = [[] for _ in range(PORTS)]
        await env.run(150, lambda port, o=other: port in (0, o), write_share=0.4)
        waits = set(env.waits[other])
        await env.drain()
        assert waits == {STARVE_CYCLES}, f"port {other} waits {waits}"
    # port 0 with every other port
    env.waits = [[] for _ in range(PORTS)]
    await env.run(400, lambda port: True, write_share=0.4)
    worst = max(max(w) for w in env.waits[1:])
    dut._log.info("all ports: worst wait %d, port 0 grants %d", worst, len(env.waits[0]))
    assert worst <= WAIT_BOUND
    await env.drain()
    env.finish(dut._log)


@cocotb.test()
async def test_ecc_inject(dut):
    """Single flips are corrected and pulsed, double flips flagged, one per arm."""
    env = SpadEnv(dut, seed=5, hot_rows=3)
    await env.start()
    rng = random.Random(6)
    rates = [0.3, 0.3, 0.6, 0.6, 0.2, 0.2, 0.2, 0.2]
    await env.run(100, issue_with(rates, rng), write_share=1.0)

    def injector(env):
        # csr stand-in: arm now and then, drop the arm a few cycles after done
        if env.arm is None:
            if rng.random() < 0.05:
                bank = rng.randrange(env.banks) if rng.random() < 0.9 else env.banks
                env.arm_inject(rng.choice(["single", "double"]), bank, hold_cycles=rng.choice([0, 0, 1, 3]))
        elif env.inject_hold:
            if env.arm_release == 0:
                env.disarm()
            else:
                env.arm_release -= 1

    await env.run(3000, issue_with(rates, rng), write_share=0.3, each_cycle=injector)
    await env.drain()
    env.finish(dut._log)
    dut._log.info("injections %d, corrected reads %d, uncorrectable reads %d",
                  env.injections, env.corrected_reads, env.uncorrectable_reads)
    assert env.injections >= 5
    assert env.corrected_reads > 0 and env.uncorrectable_reads > 0


@cocotb.test()
async def test_inject_armed_through_reset(dut):
    """An injection armed while reset ends applies to the first granted write after it."""
    env = SpadEnv(dut, seed=9, hot_rows=2)
    await env.start(arm=("single", 1))
    rng = random.Random(10)
    rates = [0.0, 0.0, 0.9, 0.0, 0.0, 0.0, 0.0, 0.0]

    def release(env):
        if env.arm is not None and env.inject_hold:
            env.disarm()

    await env.run(60, issue_with(rates, rng), write_share=1.0, each_cycle=release)
    await env.drain()
    env.finish(dut._log)
    assert env.injections == 1, f"{env.injections} injections, expected 1"


@cocotb.test()
async def test_reset_under_traffic(dut):
    """Reset in the middle of traffic flushes reads in flight and keeps the RAM."""
    env = SpadEnv(dut, seed=7, hot_rows=6)
    await env.start()
    rng = random.Random(8)
    rates = [0.7, 0.5, 0.8, 0.8, 0.3, 0.3, 0.5, 0.5]
    for _ in range(4):
        await env.run(400, issue_with(rates, rng), write_share=0.4)
        await FallingEdge(dut.clk_i)
        env.enter_reset()
        await ReadOnly()
        env.sample()
        for _ in range(rng.randrange(1, 4)):
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            env.sample()
        await FallingEdge(dut.clk_i)
        env.leave_reset()
        await ReadOnly()
        env.sample()
    await env.run(400, issue_with(rates, rng), write_share=0.2)
    await env.drain()
    env.finish(dut._log)
