# =============================================================================
# test_top.py : top-level tests against the reference model
# =============================================================================

import os
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer

import rp_model as rm
import rp_tables as rt
from rp_env import CPL_BASE, DECERR, RING_BASE, Env, TestFailure

# generous simulated-time limits; every wait in the environment has its own cycle bound
SHORT = dict(timeout_time=5, timeout_unit="ms")
LONG = dict(timeout_time=100, timeout_unit="ms")


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

async def setup(dut, seed=1, log_size=6, thresh=0, irq_enable=0, **memory):
    env = Env(dut, seed)
    await env.start()
    for port in (env.ct, env.key):
        for key, value in memory.items():
            setattr(port, key, value)
    await env.setup_ring(log_size, thresh=thresh, irq_enable=irq_enable)
    return env


class Rows:
    """Bump allocator of scratchpad rows."""

    def __init__(self, cfg, start=0):
        self.cfg = cfg
        self.next = start

    def take(self, limbs, log_n):
        size = limbs * self.cfg.rows_per_limb(log_n)
        if self.next + size > self.cfg.rows:
            self.next = 0
        base = self.next
        self.next += size
        return base


def small_log_n(cfg):
    return [10, 11, min(12, cfg.log_n_max)]


async def basis(env, number, params, addr=None):
    addr = env.put_table(number, params, addr)
    return f"basis {number} tbl=0x{addr:x}"


async def load_image(env, handle, number, params, level, row, polys=1, eval_domain=False,
                     p_flag=False, image=None, addr=None):
    image = image or env.random_image(params, level, polys, p_flag)
    if addr is None:
        addr = env.allocate(len(image) * len(image[0]) * params.n * env.cfg.word_bytes)
    env.put_image(addr, image)
    flags = ("eval" if eval_domain else "coef") + (" p" if p_flag else "")
    return (f"load h{handle} 0x{addr:x} set={number} level={level} polys={polys} {flags} row={row}",
            image, addr)


def store_line(env, handle):
    # a handle the model has not created yet gets a generous image area
    known = env.model.handles[handle] is not None
    addr = env.allocate(env.model.image_size(handle) if known else 1 << 24)
    return f"store h{handle} 0x{addr:x}"


def stores_of(env, handles):
    return [store_line(env, h) for h in handles]


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------

@cocotb.test(**SHORT)
async def test_registers(dut):
    env = Env(dut)
    await env.start()
    cfg = env.cfg
    problems = []

    async def expect(name, value, what="reset"):
        got = await env.read(name)
        if got != value:
            problems.append(f"{what}: {name} = 0x{got:08x}, expected 0x{value:08x}")

    # identity and build
    await expect("ID", rm.ID_VALUE)
    await expect("VERSION", rm.VERSION_VALUE)
    await expect("BUILD", cfg.build_word())
    await expect("GEOMETRY", cfg.geometry_word())

    # reset values
    zero = ["CTRL", "STATUS", "CMD_BASE_LO", "CMD_BASE_HI", "CMD_SIZE", "CMD_PROD", "RETIRED",
            "FETCH_ERR_INDEX", "CPL_BASE_LO", "CPL_BASE_HI", "IRQ_STATUS", "IRQ_ENABLE", "IRQ_THRESH",
            "ECC_CORR", "ECC_UNCORR", "ECC_INJECT", "PERF_CTRL", "SET_VALID", "TILE", "LINK_CTRL",
            "LINK_STATUS", "SEQ_BASE", "SEQ_NEXT", "HALT_AT", "PERF_LINK_BUSY"]
    for name in zero:
        await expect(name, 0)
    for offset in (0x078, 0x07C, 0x080, 0x084, 0x088, 0x08C, 0x090, 0x094, 0x098, 0x09C, 0x0A0, 0x0A4,
                   0x0A8, 0x0AC, 0x0B0, 0x0B4, 0x0B8, 0x0BC, 0x11C):
        got = await env.read(offset)
        if got:
            problems.append(f"reset: PERF at 0x{offset:03x} = {got}")
    for number in range(8):
        await expect(rm.REG["SET_INFO"] + 4 * number, 0)
    if int(dut.irq_o.value):
        problems.append("irq_o high after reset")

    # unmapped addresses read 0 and ignore writes
    for offset in (0x038, 0x03C, 0x04C, 0x05C, 0x06C, 0x0C4, 0x0DC, 0x120, 0x400, 0xFFC):
        await env.write(offset, 0xFFFFFFFF)
        await expect(offset, 0, "unmapped")

    # read/write fields
    fields = [("CMD_BASE_LO", 0xFFFFFFC0), ("CMD_BASE_HI", 0xFFFFFFFF), ("CMD_SIZE", 0x1F),
              ("CMD_PROD", 0xFFFFFFFF), ("CPL_BASE_LO", 0xFFFFFFF0), ("CPL_BASE_HI", 0xFFFFFFFF),
              ("IRQ_ENABLE", 0xF), ("IRQ_THRESH", 0xFFFF), ("TILE", 0x7F3F), ("SEQ_BASE", 0xFFFF),
              ("HALT_AT", 0xFFFFFFFF), ("LINK_CTRL", 0x1)]
    for name, mask in fields:
        await env.write(name, 0xFFFFFFFF)
        await expect(name, mask, "all ones")
        await env.write(name, 0x5A5A5A5A)
        await expect(name, 0x5A5A5A5A & mask, "pattern")
        await env.write(name, 0)
        await expect(name, 0, "cleared")

    # byte strobes
    await env.write("CMD_BASE_HI", 0x11223344)
    await env.write("CMD_BASE_HI", 0xAABBCCDD, strobe_bytes=[2])
    await expect("CMD_BASE_HI", 0x11BB3344, "byte strobe")
    await env.write("CMD_BASE_HI", 0)

    # read-only registers ignore writes
    for name in ("ID", "VERSION", "BUILD", "GEOMETRY", "STATUS", "RETIRED", "FETCH_ERR_INDEX",
                 "SET_VALID", "SEQ_NEXT", "PERF_LINK_BUSY"):
        before = await env.read(name)
        await env.write(rm.REG[name], 0xFFFFFFFF)
        await expect(name, before, "read-only")

    # RESUME is write-1-to-set and reads 0; without a fetch error it does nothing
    await env.write("CTRL", rm.CTRL_RESUME)
    await expect("CTRL", 0, "resume")
    await expect("STATUS", 0, "resume")
    await env.write("CTRL", rm.CTRL_HALT_AT)
    await expect("CTRL", rm.CTRL_HALT_AT, "HALT_AT bit")
    await env.write("CTRL", 0)

    # ring registers lock while ENABLE is 1
    await env.write("CMD_BASE_LO", 0x1000)
    await env.write("CMD_SIZE", 5)
    await env.write("CPL_BASE_LO", 0x2000)
    await env.write("CTRL", rm.CTRL_ENABLE)
    for name, value in (("CMD_BASE_LO", 0x3000), ("CMD_BASE_HI", 7), ("CMD_SIZE", 9),
                        ("CPL_BASE_LO", 0x4000), ("CPL_BASE_HI", 7)):
        await env.write(name, value)
    await expect("CMD_BASE_LO", 0x1000, "locked")
    await expect("CMD_BASE_HI", 0, "locked")
    await expect("CMD_SIZE", 5, "locked")
    await expect("CPL_BASE_LO", 0x2000, "locked")
    await expect("CTRL", rm.CTRL_ENABLE, "enable")
    await ClockCycles(dut.clk_i, 10)
    await expect("STATUS", rm.STATUS_DRAINED, "enabled, empty ring")
    await expect("IRQ_STATUS", rm.IRQ_DRAINED, "enabled, empty ring")
    await env.write("IRQ_STATUS", 0x7)
    await expect("IRQ_STATUS", 0, "w1c")
    await env.write("CTRL", rm.CTRL_ENABLE | rm.CTRL_HALT)
    await ClockCycles(dut.clk_i, 10)
    status = await env.read("STATUS")
    if not status & rm.STATUS_IDLE:
        problems.append(f"halted and empty: STATUS 0x{status:x} without IDLE")

    # time and the 64-bit latch
    low = await env.read("TIME_LO")
    high = await env.read("TIME_HI")
    await ClockCycles(dut.clk_i, 20)
    low2 = await env.read("TIME_LO")
    if not low2 > low or high:
        problems.append(f"TIME not counting: {low} then {low2}, high {high}")
    cycles = await env.read64("PERF_CYCLES")
    await env.write("PERF_CTRL", 1)
    after = await env.read64("PERF_CYCLES")
    if not after < cycles or after > 64:
        problems.append(f"PERF_CTRL.CLEAR: PERF_CYCLES {cycles} then {after}")
    await expect("PERF_CTRL", 0, "w1s")

    # ECC counters clear on write, inject arms read back
    await env.write("ECC_INJECT", 0x0000_0000 | (3 << 8))
    await expect("ECC_INJECT", 3 << 8, "inject bank")
    if problems:
        raise TestFailure("\n".join(problems))


# -----------------------------------------------------------------------------
# Parameter sets
# -----------------------------------------------------------------------------

@cocotb.test(**SHORT)
async def test_basis_all_sets(dut):
    env = await setup(dut)
    cfg = env.cfg
    lines = []
    choices = list(range(10, cfg.log_n_max + 1))
    for number in range(8):
        log_n = choices[number % len(choices)]
        q_count = 1 + number % 4
        p_count = number % 3
        if number == 7:
            q_count, p_count = cfg.limbs_max - 2, 2
        params = env.make_params(log_n, q_count, p_count, t=65537 if number % 2 else 0)
        lines.append(await basis(env, number, params))
    await env.run(lines, max_cycles=400_000)

    async def check_sets():
        problems = []
        valid = await env.read("SET_VALID")
        if valid != env.model.read_reg(rm.REG["SET_VALID"]):
            problems.append(f"SET_VALID 0x{valid:x}, expected 0x{env.model.read_reg(rm.REG['SET_VALID']):x}")
        for number in range(8):
            want = env.model.read_reg(rm.REG["SET_INFO"] + 4 * number)
            got = await env.read(rm.REG["SET_INFO"] + 4 * number)
            if want is not None and got != want:
                problems.append(f"SET_INFO[{number}] 0x{got:x}, expected 0x{want:x}")
        if problems:
            raise TestFailure("\n".join(problems))

    await check_sets()

    # bad headers, misaligned tables and read errors
    bad = [rt.header_word(9, 1, 0), rt.header_word(cfg.log_n_max + 1, 1, 0),
           rt.header_word(10, 0, 1), rt.header_word(10, cfg.limbs_max, 1)]
    lines = []
    for index, header in enumerate(bad):
        addr = 0x100000 + index * 0x8000
        env.poke("key", addr, rt.table_bytes([header]))
        lines.append(f"basis {index} tbl=0x{addr:x}")
    lines.append(f"basis 4 tbl=0x{env.table_addr(4) + 32:x}")
    env.read_error("key", env.table_addr(5) + 0x4000, 64)
    lines.append(f"basis 5 tbl=0x{env.table_addr(5):x}")
    good = env.make_params(10, 2, 1)
    lines.append(await basis(env, 6, good, addr=0x180000))
    await env.run(lines, max_cycles=400_000)
    await check_sets()

    # a load on every remaining set
    lines = []
    rows = Rows(cfg)
    for number in range(8):
        state = env.model.sets[number]
        if state is None:
            continue
        lines.append(f"load h{number} 0x{env.allocate(1 << 16):x} set={number} level=1 "
                     f"row={rows.take(1, state.log_n)}")
        lines.append(store_line(env, number) if env.model.handles[number] is not None else "fence")
    await env.run(lines)


# -----------------------------------------------------------------------------
# basis with a bad header
# -----------------------------------------------------------------------------

BASIS_SPARE       = 0x0020_0000
TABLE_BYTES       = rt.TBL_WORDS * 8
TABLE_LAST_BEAT   = TABLE_BYTES - 64
TABLE_MIDDLE_BEAT = TABLE_BYTES // 2
BASIS_LATENCIES   = (0, 120, 300)
SET_INFO_MASK     = 0xFFFFFF1F


def header_faults(cfg):
    """Name and header word of each header that basis refuses with INVALID (SET)."""
    return [("log2 N 9", rt.header_word(9, 2, 1)),
            (f"log2 N {cfg.log_n_max + 1}", rt.header_word(cfg.log_n_max + 1, 2, 1)),
            ("no Q prime", rt.header_word(10, 0, 1)),
            ("k_a 1", rt.header_word(10, 2, 1, 1)),
            (f"{cfg.limbs_max + 1} primes", rt.header_word(10, cfg.limbs_max - 1, 2))]


def outcome_text(status, detail):
    name = rm.STATUS_NAMES[status] if status < len(rm.STATUS_NAMES) else f"0x{status:02x}"
    reason = rm.DETAIL_NAMES[detail] if detail < len(rm.DETAIL_NAMES) else f"0x{detail:02x}"
    return f"{name} ({reason or 0})"


class BasisFaults:
    """Rounds of a good basis on a set, a faulty table on the same set, and a load on that set."""

    def __init__(self, env):
        self.env = env
        self.good = env.make_params(min(11, env.cfg.log_n_max), 3, 2)
        self.other = env.make_params(10, 2, 1)
        self.next_table = BASIS_SPARE
        self.problems = []
        self.model_problems = []
        self.observed = []

    def table(self, header):
        """A table of a good set at a fresh 4 KiB-aligned address, with header as its word 0."""
        addr = self.next_table
        self.next_table += TABLE_BYTES
        data = bytearray(self.other.to_bytes())
        data[0:8] = (header & (2**64 - 1)).to_bytes(8, "little")
        self.env.poke("key", addr, bytes(data))
        return addr

    async def round(self, index, name, header, error_offset, expected):
        env = self.env
        number = index % env.cfg.sets
        env.key.read_latency = BASIS_LATENCIES[index % len(BASIS_LATENCIES)]
        addr = self.table(header)
        where = "no read error" if error_offset is None else f"SLVERR at table + {error_offset}"
        label = f"{name}, {where}, set {number}, latency {env.key.read_latency}"
        if error_offset is not None:
            env.read_error("key", addr + error_offset, 64)
        env.key.ar_log = []
        first = env.produced
        lines = [await basis(env, number, self.good, addr=env.table_addr(number)),
                 f"basis {number} tbl=0x{addr:x}",
                 f"load h1 0x{env.allocate(4096):x} set={number} level=1 row=0"]
        await env.run(lines, max_cycles=400_000, check=False)

        # records against the specification, and the model against it
        wanted = [(rm.OK, 0), expected, (rm.INVALID, rm.INV_SET)]
        by_seq = {record["seq"]: record for record in env.captured}
        model = {record["seq"]: record for record in env.model.records}
        for offset, want in enumerate(wanted):
            seq = first + offset
            record = by_seq.get(seq)
            got = (record["status"], record["detail"]) if record else None
            if offset == 1:
                requested = sum(beats for _, ident, start, beats in env.key.ar_log
                                if ident == ID_TABLE and addr <= start < addr + TABLE_BYTES)
                cycles = record["retire"] - record["start"] if record else 0
                self.observed.append((label, got, requested, cycles))
            if got != want:
                self.problems.append(f"{label}: #{seq} {lines[offset].split()[0]} retired "
                                     f"{outcome_text(*got) if got else 'no record'}, expected "
                                     f"{outcome_text(*want)}")
            mine = model.get(seq)
            mine = (mine["status"], mine["detail"]) if mine else None
            if mine != want:
                self.model_problems.append(f"{label}: the model gives #{seq} "
                                           f"{outcome_text(*mine) if mine else 'no record'}, the "
                                           f"specification {outcome_text(*want)}")

        # residency as the host sees it
        valid = await env.read("SET_VALID")
        if valid >> number & 1:
            self.problems.append(f"{label}: SET_VALID 0x{valid:x} shows set {number} resident")
        info = await env.read(rm.REG["SET_INFO"] + 4 * number)
        allowed = {header & SET_INFO_MASK, self.good.header() & SET_INFO_MASK}
        if info not in allowed:
            self.problems.append(f"{label}: SET_INFO[{number}] 0x{info:x}, neither this header nor the "
                                 f"one before (" + ", ".join(f"0x{value:x}" for value in sorted(allowed))
                                 + ")")

        # error beat requested
        if error_offset is not None:
            beat = addr + error_offset
            asked = any(ident == ID_TABLE and start <= beat < start + 64 * beats
                        for _, ident, start, beats in env.key.ar_log)
            if not asked:
                self.problems.append(f"{label}: the beat at 0x{beat:x} was never requested")
        env.clear_errors()

    def report(self):
        for label, got, requested, cycles in self.observed:
            self.env.log.info("%s: basis %s %d cycles after its start, %d of %d table beats requested",
                              label, outcome_text(*got) if got else "no record", cycles, requested,
                              TABLE_BYTES // 64)
        problems = self.problems + self.model_problems
        if problems:
            raise TestFailure("\n".join(problems))


@cocotb.test(**SHORT)
async def test_basis_bad_header(dut):
    """Each header fault with no read error retires INVALID (SET) and leaves the set not resident."""
    env = await setup(dut)
    faults = BasisFaults(env)
    for index, (name, header) in enumerate(header_faults(env.cfg)):
        await faults.round(index, name, header, None, (rm.INVALID, rm.INV_SET))
    faults.report()
    await env.check()


@cocotb.test(**LONG)
async def test_basis_bad_header_read_error(dut):
    """A read error on the last or a middle beat retires MEM_ERROR, with a bad header or a good one."""
    env = await setup(dut)
    faults = BasisFaults(env)
    cases = header_faults(env.cfg) + [("good header", faults.other.header())]
    index = 0
    for name, header in cases:
        for offset in (TABLE_LAST_BEAT, TABLE_MIDDLE_BEAT):
            await faults.round(index, name, header, offset, (rm.MEM_ERROR, 0))
            index += 1
    faults.report()
    await env.check()


# -----------------------------------------------------------------------------
# Load and store
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_load_store_roundtrip(dut):
    env = await setup(dut)
    cfg = env.cfg
    for log_n in range(10, cfg.log_n_max + 1):
        params = env.make_params(log_n, 2, 1)
        limbs_fit = cfg.max_limbs(log_n)
        polys = 2 if limbs_fit >= 6 else 1
        lines = [await basis(env, 0, params)]
        line, _, _ = await load_image(env, 1, 0, params, 2, 0, polys=polys, p_flag=True)
        lines.append(line)
        if limbs_fit >= polys * 3 + 1:
            second_row = polys * 3 * cfg.rows_per_limb(log_n)
            line, _, _ = await load_image(env, 2, 0, params, 1, second_row, polys=1, eval_domain=True)
            lines.append(line)
        await env.submit(lines)
        await env.wait_retired(max_cycles=1_000_000)
        await env.run(stores_of(env, [h for h in (1, 2) if env.model.handles[h] is not None]),
                      max_cycles=1_000_000)
        env.log.info("load/store N = 2^%d: %d records checked", log_n, env.checked)


# -----------------------------------------------------------------------------
# Arithmetic
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_arithmetic(dut):
    env = await setup(dut)
    cfg = env.cfg
    log_n = 10
    params = env.make_params(log_n, 3, 1)
    rows = Rows(cfg)
    lines = [await basis(env, 0, params)]
    for handle in (1, 2):
        line, _, _ = await load_image(env, handle, 0, params, 2, rows.take(4, log_n), polys=2)
        lines.append(line)
    line, _, _ = await load_image(env, 9, 0, params, 2, rows.take(2, log_n), polys=1)
    lines.append(line)
    lines += [
        "add h3 h1 h2 row=%d" % rows.take(4, log_n),
        "sub h4 h1 h2 row=%d" % rows.take(4, log_n),
        "sub h4 h4 h1",
        "add h4.1 h4.0 h9",
        "ntt h1",
        "ntt h5 h2 row=%d" % rows.take(4, log_n),
        "mul h6 h1 h5 row=%d" % rows.take(4, log_n),
        "mac h6 h1 h1",
        "mac h6.0 h5.1 h1.0",
        "intt h7 h6 row=%d" % rows.take(4, log_n),
        "intt h6",
        "ntt h8 h9 row=%d" % rows.take(2, log_n),
        "mul h6 h1 h8",
    ]
    await env.run(lines)
    await env.run(stores_of(env, [3, 4, 5, 7, 6, 1]))


@cocotb.test(**LONG)
async def test_tensor_with_selects(dut):
    env = await setup(dut)
    cfg = env.cfg
    log_n = small_log_n(cfg)[1]
    params = env.make_params(log_n, 2, 0)
    rows = Rows(cfg)
    lines = [await basis(env, 0, params)]
    c_line, c, _ = await load_image(env, 1, 0, params, 2, rows.take(4, log_n), polys=2)
    d_line, d, _ = await load_image(env, 2, 0, params, 2, rows.take(4, log_n), polys=2)
    z_line, _, _ = await load_image(env, 3, 0, params, 2, rows.take(6, log_n), polys=3, eval_domain=True)
    lines += [c_line, d_line, z_line, "ntt h1", "ntt h2",
              "mul h3.0 h1.0 h2.0",
              "mul h3.1 h1.0 h2.1",
              "mac h3.1 h1.1 h2.0",
              "mul h3.2 h1.1 h2.1",
              "intt h3"]
    await env.run(lines)
    out_line = store_line(env, 3)
    await env.run([out_line])

    # the tensor against a naive negacyclic product
    addr = int(out_line.split()[2], 16)
    got = env.get_image(addr, 3, 2, params.n)
    for limb, q in enumerate(params.q):
        product = lambda x, y: rm.negacyclic_product(x, y, q)
        want0 = product(c[0][limb], d[0][limb])
        want1 = [(x + y) % q for x, y in zip(product(c[0][limb], d[1][limb]),
                                             product(c[1][limb], d[0][limb]))]
        want2 = product(c[1][limb], d[1][limb])
        for index, want in enumerate((want0, want1, want2)):
            if got[index][limb] != want:
                raise TestFailure(f"tensor polynomial {index}, limb {limb}: differs from the naive product")


@cocotb.test(**LONG)
async def test_n_changes(dut):
    env = await setup(dut)
    cfg = env.cfg
    sizes = small_log_n(cfg)
    rows = Rows(cfg)
    lines = []
    sets = []
    for number, log_n in enumerate(sizes):
        params = env.make_params(log_n, 2, 1)
        sets.append(params)
        lines.append(await basis(env, number, params))
    for number, log_n in enumerate(sizes):
        line, _, _ = await load_image(env, 10 + number, number, sets[number], 1, rows.take(1, log_n))
        lines.append(line)
        line, _, _ = await load_image(env, 20 + number, number, sets[number], 1, rows.take(1, log_n))
        lines.append(line)
    # adjacent commands alternate between ring dimensions
    for step in ("ntt h{0}", "ntt h{1}"):
        for number in range(len(sizes)):
            lines.append(step.format(10 + number, 20 + number))
    for number in range(len(sizes)):
        lines.append(f"mul h{30 + number} h{10 + number} h{20 + number} row={rows.take(1, sizes[number])}")
    for number in range(len(sizes)):
        lines.append(f"intt h{30 + number}")
    await env.run(lines)
    await env.run(stores_of(env, [30, 31, 32][:len(sizes)] + [10, 21]))


# -----------------------------------------------------------------------------
# Ring
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_ring_wrap(dut):
    env = await setup(dut, log_size=4)
    cfg = env.cfg
    params = env.make_params(10, 2, 0)
    rows = Rows(cfg)
    lines = [await basis(env, 0, params)]
    for handle in range(1, 4):
        line, _, _ = await load_image(env, handle, 0, params, 2, rows.take(2, 10))
        lines.append(line)
    await env.run(lines)
    lines = []
    for step in range(36):
        kind = step % 6
        if kind == 0:
            lines.append("add h1 h1 h2")
        elif kind == 1:
            lines.append("sub h2 h2 h3")
        elif kind == 2:
            lines.append("fence")
        elif kind == 3:
            lines.append(store_line(env, 1))
        elif kind == 4:
            lines.append("add h3 h3 h1")
        else:
            lines.append("raw op=0x7e dst=3")
    await env.run(lines)
    wrapped = [r for r in env.captured if r["seq"] >= 16]
    if not wrapped or any(r["addr"] != CPL_BASE + 16 * (r["seq"] % 16) for r in wrapped):
        raise TestFailure("completion records do not wrap at 16 entries")


@cocotb.test(**SHORT)
async def test_ring_size_and_high_addresses(dut):
    env = Env(dut)
    await env.start()
    ring, cpl = 0x2_0000_1000, 0x3_0000_0050
    await env.setup_ring(log_size=1, ring=ring, cpl=cpl)
    env.ring_entries = 16
    await env.run(["fence"] * 20)
    problems = []
    for record in env.captured:
        want = cpl + 16 * (record["seq"] % 16)
        if record["addr"] != want:
            problems.append(f"record #{record['seq']} at 0x{record['addr']:x}, expected 0x{want:x}")
            break
    # above 16 acts as 16: no wrap within the first entries
    await env.write("CTRL", 0)
    await env.setup_ring(log_size=31, ring=ring, cpl=cpl)
    env.ring_entries = 1 << 16
    await env.run(["fence"] * 20)
    if any(r["addr"] != cpl + 16 * r["seq"] for r in env.captured if r["seq"] >= 20):
        problems.append("CMD_SIZE above 16: records wrapped early")
    if problems:
        raise TestFailure("\n".join(problems))


@cocotb.test(**SHORT)
async def test_handle_high_bits(dut):
    env = await setup(dut)
    params = env.make_params(10, 1, 0)
    lines = [await basis(env, 0, params)]
    line, _, _ = await load_image(env, 3, 0, params, 1, 0)
    # bits [7:6] of a handle field are ignored
    lines += [line.replace("load h3", "raw op=2").replace(" 0x", " addr=0x", 1)
              .replace(" coef", "") + " dst=0xc3", "raw op=4 dst=0x83 a=0x43"]
    await env.run(lines)
    await env.run(stores_of(env, [3]))


@cocotb.test(**SHORT)
async def test_fence(dut):
    env = await setup(dut)
    params = env.make_params(10, 1, 0)
    rows = Rows(env.cfg)
    lines = [await basis(env, 0, params)]
    for handle in range(1, 5):
        line, _, _ = await load_image(env, handle, 0, params, 1, rows.take(1, 10))
        lines.append(line)
    lines += ["ntt h1", "ntt h2", "fence", "ntt h3", "add h4 h4 h4", "fence", "fence", "intt h1"]
    await env.run(lines)
    await env.run(stores_of(env, [1, 2, 3, 4]))
    by_seq = {r["seq"]: r for r in env.captured}
    problems = []
    for fence_seq in (7, 10, 11):
        fence = by_seq[fence_seq]
        earlier = max(by_seq[s]["retire"] for s in range(fence_seq))
        later = by_seq[fence_seq + 1]
        if fence["retire"] < earlier:
            problems.append(f"fence #{fence_seq} retired at {fence['retire']} before an earlier command ({earlier})")
        if later["start"] < earlier or later["start"] < fence["start"]:
            problems.append(f"command #{fence_seq + 1} started at {later['start']}, before fence #{fence_seq} "
                            f"released it (earlier commands retired by {earlier})")
    if problems:
        raise TestFailure("\n".join(problems))


# -----------------------------------------------------------------------------
# Invalid commands and key-switching checks
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_invalid_reasons(dut):
    env = await setup(dut)
    cfg = env.cfg
    log_n = 11
    params = env.make_params(log_n, 2, 1, t=65537)
    rows_limb = cfg.rows_per_limb(log_n)
    last_fit = cfg.rows - 3 * rows_limb
    lines = [await basis(env, 0, params)]
    for index, header in enumerate([rt.header_word(13 if cfg.log_n_max < 13 else 17, 1, 0),
                                    rt.header_word(10, 0, 0), rt.header_word(10, cfg.limbs_max, 1)]):
        addr = 0x100000 + index * 0x8000
        env.poke("key", addr, rt.table_bytes([header]))
        lines.append(f"basis 1 tbl=0x{addr:x}")
    image = env.allocate(3 * params.n * 8 * 2)
    env.put_image(image, env.random_image(params, 2, 1, True))
    r4, r6 = 4 * rows_limb, 6 * rows_limb
    load = f"0x{image:x} set=0 level=2"
    lines += [
        "raw op=0x00 dst=5", "raw op=0x11 dst=5", "raw op=0xff",
        f"basis 1 tbl=0x{env.table_addr(1) + 8:x}",
        f"load h1 0x{image:x} set=5 level=1",
        f"load h1 0x{image:x} set=0 level=3",
        f"load h1 0x{image:x} set=0 level=0",
        f"load h1 0x{image:x} set=0 level=1 polys=0",
        f"load h1 0x{image + 4:x} set=0 level=1",
        f"load h1 {load} p row={last_fit + 1}",
        f"load h1 {load} p row={last_fit}",
        f"load h2 {load} row=0",
        f"load h3 {load} row={2 * rows_limb}",
        "ntt h9", "ntt h4 h9 row=0", "store h9 0x0",
        f"add h4 h2 h9 row={r4}", "add h4 h2 h3",
        f"mul h4 h2 h3 row={r4}",
        f"add h4 h1 h2 row={r4}",
        f"ntt h4 h2 row={cfg.rows - rows_limb}",
        f"add h4 h2 h3 row={cfg.rows - 1}",
        f"ntt h4 h2 row={r4}",
        f"add h5 h4 h3 row={r6}",
        "ntt h4 h2",
        "ntt h4 h1",
        f"ntt h4 h2 row={r4}",
        "add h4 h2 h3.1",
        f"add h5 h2 h3 row={r6} sel_d=1",
        f"mac h5 h4 h4 row={r6}",
        f"ntt h6 h3 row={r6}",
        "intt h6 h6",
        "intt h3",
        f"load h3 {load} row={2 * rows_limb}",
        f"store h2 0x{image + 0x10:x}",
        "auto h7 h2 k=4", f"auto h7 h2 k={2 * params.n + 1}", f"auto h7 h2 k={2 * params.n - 1}",
        "ksw h7 h2 dnum=9 g=0 w=0", "ksw h7 h50",

        # scaling commands
        "tqscale h7 h2 t=3", "tqscale h7 h2 t=65537", "tqscale h7 h1 t=65537",
        f"tqscale h7 h1 t=65537 row={r6} scratch=h8@{r4}",
        "rescale h7 h2", "rescale h7 h63", "moddown h7 h2", "modup h7 h1",
        "modup h7 h2 tbl=0x8", f"modup h7 h2 row={cfg.rows - 1}", "modup h7 h2",
        "fence",
    ]
    await env.run(lines)
    lines = stores_of(env, [2, 3]) + [f"store h4 0x{env.allocate(1 << 16):x}",
                                      f"store h6 0x{env.allocate(1 << 16):x}"]
    await env.run(lines)
    seen = sorted({r["detail"] for r in env.model.records if r["status"] == rm.INVALID})
    env.log.info("invalid reasons seen: %s", ", ".join(rm.DETAIL_NAMES[d] for d in seen))


@cocotb.test(**SHORT)
async def test_keyed_checks(dut):
    env = await setup(dut)
    cfg = env.cfg
    params = env.make_params(10, 2, 1, t=257)
    rows = Rows(cfg)
    lines = [await basis(env, 0, params)]
    line, _, _ = await load_image(env, 1, 0, params, 2, rows.take(3, 10), p_flag=True)
    lines.append(line)
    line, _, _ = await load_image(env, 2, 0, params, 2, rows.take(2, 10), eval_domain=True)
    lines.append(line)
    lines += [
        "ksw h3 h2 key=0x4000 dnum=2 g=2 w=2 scratch=h9@0",
        "auto h3 h2 k=5 key=0x4000",
        "auto h3 h2 k=6", "auto h3 h2 k=2049", "auto h3 h1 k=2047",
        "ksw h3 h8", "auto h3 h8 k=5",
        "add h2 h2 h2", "add h4 h2 h2 row=%d" % rows.take(2, 10), "ksw h2 h1", "auto h4 h2 k=7",
        "store h2 0x%x" % env.allocate(4 * params.n * 8), "store h4 0x%x" % env.allocate(4 * params.n * 8),
        "store h1 0x%x" % env.allocate(6 * params.n * 8),
    ]
    await env.run(lines)
    unsupported = [r for r in env.model.records if r["status"] == rm.UNSUPPORTED]
    if unsupported:
        raise TestFailure("the model expects UNSUPPORTED for opcodes "
                          + ", ".join(f"0x{r['opcode']:02x}" for r in unsupported))


# -----------------------------------------------------------------------------
# Poison
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_poison(dut):
    env = await setup(dut)
    cfg = env.cfg
    params = env.make_params(10, 2, 0)
    rows = Rows(cfg)
    lines = [await basis(env, 0, params)]
    line, _, _ = await load_image(env, 1, 0, params, 2, rows.take(4, 10), polys=2, eval_domain=True)
    lines.append(line)
    bad_line, _, bad_addr = await load_image(env, 2, 0, params, 2, rows.take(4, 10), polys=2,
                                             eval_domain=True)
    env.read_error("ct", bad_addr + 3 * params.n * cfg.word_bytes + 64 * 5, 64)
    lines.append(bad_line)

    # sentinel where a poisoned store would write
    target = env.allocate(4 * params.n * cfg.word_bytes)
    env.poke("ct", target, bytes([0xA5]) * (4 * params.n * cfg.word_bytes))
    lines += ["mul h3 h1 h2 row=%d" % rows.take(4, 10), f"store h3 0x{target:x}", f"store h2 0x{target:x}"]
    await env.run(lines)
    problems = env.check_memory([(target, 4 * params.n * cfg.word_bytes)])
    if problems:
        raise TestFailure("poisoned store wrote memory:\n" + "\n".join(problems))

    # per polynomial: poly 1 poisoned, poly 0 rewritten, the handle stays poisoned
    lines = [
        "add h4 h1 h1 row=%d" % rows.take(4, 10),
        "add h4.1 h1.1 h2.0",
        "add h4.0 h1.0 h1.1",
        f"store h4 0x{target:x}",
        "ksw h5 h4",
        "mul h6 h4.0 h1.0 row=%d" % rows.take(2, 10),
        "mul h7 h4.1 h1.0 row=%d" % rows.take(2, 10),
        "mac h4.1 h1.0 h1.1",
        "add h4.1 h1.0 h1.1",
    ]
    await env.run(lines)
    await env.run(stores_of(env, [4, 6, 7]))
    env.clear_errors()


@cocotb.test(**LONG)
async def test_load_error_concurrent(dut):
    env = await setup(dut, read_latency=40)
    env.ct.error_code = DECERR
    cfg = env.cfg
    log_n = small_log_n(cfg)[-1]
    params = env.make_params(log_n, 2, 0)
    rows = Rows(cfg)
    lines = [await basis(env, 0, params)]
    bad_line, _, bad_addr = await load_image(env, 1, 0, params, 2, rows.take(2, log_n))
    good_line, _, _ = await load_image(env, 2, 0, params, 2, rows.take(2, log_n))
    env.read_error("ct", bad_addr + 64 * 3, 64)
    lines += [bad_line, good_line, "ntt h2", "ntt h1", "intt h2"]
    await env.run(lines)
    await env.run(stores_of(env, [1, 2]))
    # the failed load again, with the error gone, recovers the handle
    env.clear_errors()
    await env.run([bad_line, "ntt h1", "intt h1"])
    await env.run(stores_of(env, [1]))


@cocotb.test(**LONG)
async def test_store_error(dut):
    env = await setup(dut)
    params = env.make_params(10, 1, 0)
    lines = [await basis(env, 0, params)]
    line, _, _ = await load_image(env, 1, 0, params, 1, 0)
    lines.append(line)
    target = env.allocate(params.n * env.cfg.word_bytes)
    env.write_error("ct", target + 128, 64)
    lines += [f"store h1 0x{target:x}", "ntt h1", store_line(env, 1)]
    await env.run(lines)
    env.clear_errors()


# -----------------------------------------------------------------------------
# Interrupts
# -----------------------------------------------------------------------------

@cocotb.test(**SHORT)
async def test_interrupts(dut):
    env = await setup(dut, thresh=3, irq_enable=rm.IRQ_THRESHOLD)
    problems = []

    async def expect_irq(what):
        await ClockCycles(dut.clk_i, 4)
        status = await env.read("IRQ_STATUS")
        if status != env.model.irq_status:
            problems.append(f"{what}: IRQ_STATUS 0x{status:x}, expected 0x{env.model.irq_status:x}")
        if int(dut.irq_o.value) != int(env.model.irq):
            problems.append(f"{what}: irq_o {int(dut.irq_o.value)}, expected {int(env.model.irq)}")

    await env.quiesce_irq()
    await expect_irq("after clear")
    await env.run(["fence", "fence"])
    await expect_irq("two retired")
    await env.run(["fence"])
    await expect_irq("three retired")
    await env.quiesce_irq()
    await env.run(["fence"] * 5)
    await expect_irq("eight retired")
    await env.write("IRQ_ENABLE", rm.IRQ_ERROR)
    await env.quiesce_irq()
    await env.run(["fence", "raw op=0x55"])
    await expect_irq("error")
    await env.write("IRQ_ENABLE", rm.IRQ_DRAINED)
    await expect_irq("drained enabled")
    await env.quiesce_irq()
    await expect_irq("cleared")
    await env.write("IRQ_THRESH", 0)
    await env.run(["fence"] * 3)
    await expect_irq("drained again")
    await env.write("IRQ_ENABLE", 0)
    await expect_irq("masked")
    if problems:
        raise TestFailure("\n".join(problems))


# -----------------------------------------------------------------------------
# Ordering
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_memory_and_row_reuse(dut):
    env = await setup(dut, read_latency=60, write_latency=60)
    cfg = env.cfg
    log_n = small_log_n(cfg)[1]
    params = env.make_params(log_n, 2, 0)
    rows = Rows(cfg)
    row_a = rows.take(2, log_n)
    row_b = rows.take(2, log_n)
    row_c = rows.take(2, log_n)
    lines = [await basis(env, 0, params)]
    line, _, _ = await load_image(env, 1, 0, params, 2, row_a)
    other, _, _ = await load_image(env, 9, 0, params, 2, row_c)
    lines += [line, other]
    shared = env.allocate(2 * params.n * cfg.word_bytes)
    lines += [
        "ntt h1",
        f"store h1 0x{shared:x}",
        f"load h2 0x{shared:x} set=0 level=2 eval row={row_b}",
        "intt h3 h2 row=%d" % rows.take(2, log_n),
        # h1 dies; its rows are loaded again while an intt still reads them
        "intt h4 h1 row=%d" % rows.take(2, log_n),
        other.replace("h9", "h5").replace(f"row={row_c}", f"row={row_a}"),
        "add h6 h5 h5 row=%d" % rows.take(2, log_n),
        f"store h6 0x{shared:x}",
        f"load h7 0x{shared:x} set=0 level=2 row={row_b}",
    ]
    await env.run(lines)
    await env.run(stores_of(env, [3, 4, 5, 7]))


@cocotb.test(**LONG)
async def test_sets_64_cycles(dut):
    env = await setup(dut)
    cfg = env.cfg
    sizes = small_log_n(cfg)
    p0 = env.make_params(sizes[0], 2, 0)
    p1 = env.make_params(sizes[1], 2, 0)
    rows = Rows(cfg)
    lines = [await basis(env, 0, p0), await basis(env, 1, p1)]
    for handle, number, params in ((1, 0, p0), (2, 1, p1), (3, 1, p1)):
        line, _, _ = await load_image(env, handle, number, params, 2, rows.take(2, params.log_n))
        lines.append(line)
    load_b, _, _ = await load_image(env, 4, 1, p1, 2, rows.take(2, p1.log_n))
    await env.run(lines)

    async def timed(commands):
        first = env.produced
        await env.run(commands)
        by_seq = {r["seq"]: r for r in env.captured}
        return [by_seq[first + k] for k in range(len(commands))]

    alone = (await timed(["ntt h2"]))[0]
    duration = alone["retire"] - alone["start"]
    await timed(["intt h2"])
    shared = await timed(["ntt h1", "ntt h2"])
    await timed(["intt h1", "intt h2"])
    different = await timed(["ntt h1", load_b])
    slack_shared = shared[1]["retire"] - shared[0]["retire"] - duration
    start_gap = different[1]["start"] - different[0]["start"]
    env.log.info("different sets, shared unit: retire(B) - retire(A) - d(B) = %d cycles (d(B) = %d)",
                 slack_shared, duration)
    env.log.info("different sets, different units: start(B) - start(A) = %d cycles", start_gap)
    problems = []
    if slack_shared > 64:
        problems.append(f"shared unit: retire(B) - retire(A) - d(B) = {slack_shared} > 64")
    if start_gap > 64:
        problems.append(f"different units: start gap {start_gap} > 64")
    if problems:
        raise TestFailure("\n".join(problems))


# -----------------------------------------------------------------------------
# Descriptor fetch errors
# -----------------------------------------------------------------------------

@cocotb.test(**SHORT)
async def test_fetch_error_resume(dut):
    env = await setup(dut, log_size=5)
    params = env.make_params(10, 1, 0)
    lines = [await basis(env, 0, params)]
    line, _, _ = await load_image(env, 1, 0, params, 1, 0)
    lines += [line, "ntt h1", "intt h1", "add h1 h1 h1", "fence"]
    bad_index = 4
    env.read_error("ct", RING_BASE + 64 * bad_index, 64)
    await env.submit(lines)
    for _ in range(2000):
        status = await env.read("STATUS")
        if status & rm.STATUS_FETCH_ERROR:
            break
        await ClockCycles(dut.clk_i, 16)
    else:
        raise TestFailure("STATUS.FETCH_ERROR never set")
    await env.wait_retired(bad_index)
    await ClockCycles(dut.clk_i, 200)
    problems = []
    for name, want in (("RETIRED", bad_index), ("FETCH_ERR_INDEX", bad_index)):
        got = await env.read(name)
        if got != want:
            problems.append(f"{name} {got}, expected {want}")
    status = await env.read("STATUS")
    if status & (rm.STATUS_FETCH_ERROR | rm.STATUS_DRAINED) != rm.STATUS_FETCH_ERROR:
        problems.append(f"STATUS 0x{status:x} while stopped")
    if len(env.captured) != bad_index:
        problems.append(f"{len(env.captured)} records written while stopped, expected {bad_index}")
    if problems:
        raise TestFailure("\n".join(problems))
    await env.check()
    env.clear_errors()
    await env.write("CTRL", rm.CTRL_ENABLE | rm.CTRL_RESUME)
    await env.wait_retired()
    await env.check()
    await env.run(stores_of(env, [1]))


# -----------------------------------------------------------------------------
# Reset and halt
# -----------------------------------------------------------------------------

async def first_cycle_write(env, offset, value):
    """An AXI-Lite write presented in the first cycle after reset."""
    dut = env.dut
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 4)
    await Timer(100, unit="ps")
    dut.rst_ni.value = 1
    env.model.reset()
    env.produced = 0
    env.captured = []
    env.checked = 0
    dut.csr_awaddr.value = offset
    dut.csr_awvalid.value = 1
    dut.csr_wdata.value = value
    dut.csr_wstrb.value = 0xF
    dut.csr_wvalid.value = 1
    dut.csr_bready.value = 1
    address_done = data_done = False
    for _ in range(50):
        await RisingEdge(dut.clk_i)
        if int(dut.csr_awready.value):
            address_done = True
        if int(dut.csr_wready.value):
            data_done = True
        if address_done:
            dut.csr_awvalid.value = 0
        if data_done:
            dut.csr_wvalid.value = 0
        if int(dut.csr_bvalid.value):
            break
    else:
        raise TestFailure("AXI-Lite write after reset got no response")
    await RisingEdge(dut.clk_i)
    dut.csr_awvalid.value = 0
    dut.csr_wvalid.value = 0
    dut.csr_bready.value = 0
    env.model.write_reg(offset, value)


async def first_command_after_reset(env):
    """Descriptor 0 at the reset ring base; CMD_PROD written in the first cycle."""
    env.poke("ct", 0, b"\x00" * 64)
    env.poke("ct", 0, bytes([0x10]) + bytes(63))
    env.ring_entries = 16
    await first_cycle_write(env, rm.REG["CMD_PROD"], 1)
    env.produced = 1
    await env.write("CTRL", rm.CTRL_ENABLE)
    await env.wait_retired(1, max_cycles=2000)
    await env.check()
    await env.write("CTRL", 0)


@cocotb.test(**LONG)
async def test_reset_mid_traffic(dut):
    env = await setup(dut, read_latency=30)
    cfg = env.cfg
    params = env.make_params(11, 2, 0)
    rows = Rows(cfg)
    lines = [await basis(env, 0, params)]
    for handle in range(1, 4):
        line, _, _ = await load_image(env, handle, 0, params, 2, rows.take(2, 11))
        lines.append(line)
    lines += ["ntt h1", "ntt h2", "mul h3 h1 h2", "intt h3"] + stores_of(env, [1, 2]) * 4
    await env.submit(lines)
    await ClockCycles(dut.clk_i, 700)
    await first_command_after_reset(env)
    await ClockCycles(dut.clk_i, 4)
    value = await env.read("RETIRED")
    if value != 1:
        raise TestFailure(f"RETIRED {value} after reset and one command")
    # a second reset right after the first, then normal traffic
    await first_cycle_write(env, rm.REG["CMD_BASE_LO"], RING_BASE)
    got = await env.read("CMD_BASE_LO")
    if got != RING_BASE:
        raise TestFailure(f"first-cycle write lost: CMD_BASE_LO 0x{got:x}")
    await env.setup_ring(6)
    lines = [await basis(env, 0, params)]
    line, _, _ = await load_image(env, 1, 0, params, 2, 0)
    lines += [line, "ntt h1", "intt h1"]
    await env.run(lines)
    await env.run(stores_of(env, [1]))


@cocotb.test(**LONG)
async def test_halt_drain_reset(dut):
    env = await setup(dut, read_latency=50, write_latency=50)
    cfg = env.cfg
    params = env.make_params(11, 2, 0)
    rows = Rows(cfg)
    lines = [await basis(env, 0, params)]
    for handle in range(1, 4):
        line, _, _ = await load_image(env, handle, 0, params, 2, rows.take(2, 11))
        lines.append(line)
    lines += ["ntt h1", "ntt h2", "intt h1"] + stores_of(env, [2, 3]) * 3
    await env.submit(lines)
    for _ in range(20000):
        if await env.read("RETIRED") >= 4:
            break
        await ClockCycles(dut.clk_i, 32)
    await env.write("CTRL", rm.CTRL_ENABLE | rm.CTRL_HALT)
    for _ in range(5000):
        status = await env.read("STATUS")
        if status & rm.STATUS_IDLE:
            break
        await ClockCycles(dut.clk_i, 8)
    else:
        raise TestFailure("STATUS.IDLE never set after HALT")
    problems = []
    if env.ct.outstanding or env.key.outstanding:
        problems.append(f"IDLE with transfers outstanding (ct {env.ct.outstanding}, key {env.key.outstanding})")
    retired = await env.read("RETIRED")
    await ClockCycles(dut.clk_i, 300)
    if await env.read("RETIRED") != retired or not (await env.read("STATUS")) & rm.STATUS_IDLE:
        problems.append("engine moved while halted and idle")
    if env.ct.outstanding or env.key.outstanding:
        problems.append("transfer started while halted and idle")
    env.log.info("halted after %d of %d commands", retired, env.produced)
    # completed records so far must match the model
    env.model.records = env.model.records[:retired]
    problems += env.check_records()
    if problems:
        raise TestFailure("\n".join(problems))

    # reset the block alone, then traffic from the first cycle
    await first_cycle_write(env, rm.REG["CMD_SIZE"], 6)
    await env.setup_ring(6)
    lines = [await basis(env, 0, params)]
    line, _, _ = await load_image(env, 1, 0, params, 2, 0)
    lines += [line, "ntt h1"]
    await env.run(lines)
    await env.run(stores_of(env, [1]))
    await first_command_after_reset(env)


# -----------------------------------------------------------------------------
# Random streams
# -----------------------------------------------------------------------------

class StreamGenerator:
    """Random commands from the model's current state."""

    def __init__(self, env, seed, sizes):
        self.env = env
        self.cfg = env.cfg
        self.rng = random.Random(seed)
        self.sizes = sizes
        self.live = {}          # handle: (base, rows)
        self.images = []        # (addr, set, level, polys, eval, p)

    def _free_region(self, rows, exclude=()):
        spans = sorted((base, base + size) for handle, (base, size) in self.live.items()
                       if handle not in exclude)
        start = 0
        options = []
        for low, high in spans + [(self.cfg.rows, self.cfg.rows)]:
            if low - start >= rows:
                options.append(start)
            start = max(start, high)
        if not options:
            return None
        return self.rng.choice(options)

    def _handles(self, predicate=lambda h: True):
        model = self.env.model
        return [n for n in self.live if model.handles[n] is not None and predicate(model.handles[n])]

    def _drop_one(self):
        if self.live:
            victim = self.rng.choice(list(self.live))
            del self.live[victim]

    def _new_handle(self):
        unused = [n for n in range(1, 40) if n not in self.live]
        return self.rng.choice(unused)

    def next(self):
        env, model, rng = self.env, self.env.model, self.rng
        roll = rng.random()
        handles = self._handles()
        if roll < 0.18 or len(handles) < 2:
            return self._load()
        if roll < 0.28:
            number = rng.choice(handles)
            return store_line(env, number)
        if roll < 0.45:
            return self._transform(handles)
        if roll < 0.85:
            return self._binary(handles)
        if roll < 0.88:
            return "fence"
        if roll < 0.93:
            self._drop_one()
            return self._load()
        return self._odd(handles)

    def _load(self):
        env, rng = self.env, self.rng
        number = rng.randrange(len(self.sizes))
        state = env.model.sets[number]
        level = rng.randint(1, min(2, state.q_count))
        polys = rng.choice([1, 1, 2, 3])
        p_flag = state.p_count > 0 and rng.random() < 0.3
        limbs = level + (state.p_count if p_flag else 0)
        rows = polys * limbs * self.cfg.rows_per_limb(state.log_n)
        handle = self._new_handle()
        base = self._free_region(rows, exclude=(handle,))
        while base is None:
            self._drop_one()
            base = self._free_region(rows, exclude=(handle,))
        eval_domain = rng.random() < 0.4
        reuse = [img for img in self.images if img[1:] == (number, level, polys, eval_domain, p_flag)]
        if reuse and rng.random() < 0.5:
            addr = rng.choice(reuse)[0]
        else:
            params = self.env.params[number]
            image = env.random_image(params, level, polys, p_flag)
            addr = env.allocate(polys * limbs * params.n * self.cfg.word_bytes)
            env.put_image(addr, image)
            self.images.append((addr, number, level, polys, eval_domain, p_flag))
        self.live[handle] = (base, rows)
        flags = ("eval" if eval_domain else "coef") + (" p" if p_flag else "")
        return f"load h{handle} 0x{addr:x} set={number} level={level} polys={polys} {flags} row={base}"

    def _create(self, handle_shape, count):
        handle = self._new_handle()
        rows = count * handle_shape.limbs * self.cfg.rows_per_limb(handle_shape.log_n)
        base = self._free_region(rows, exclude=(handle,))
        if base is None:
            return None, None
        self.live[handle] = (base, rows)
        return handle, base

    def _transform(self, handles):
        model, rng = self.env.model, self.rng
        # a poisoned source would leave the destination domain open, so it is avoided
        clean = [n for n in handles if not any(model.handles[n].poison[:model.handles[n].polys])]
        if not clean:
            return "fence"
        number = rng.choice(clean)
        source = model.handles[number]
        name = "intt" if source.eval else "ntt"
        if rng.random() < 0.5:
            return f"{name} h{number}"
        handle, base = self._create(source, source.polys)
        if handle is None:
            return f"{name} h{number}"
        return f"{name} h{handle} h{number} row={base}"

    def _binary(self, handles):
        model, rng = self.env.model, self.rng
        first = rng.choice(handles)
        a = model.handles[first]
        partners = [n for n in handles if model.handles[n].shape() == a.shape()
                    and model.handles[n].eval == a.eval]
        second = rng.choice(partners)
        b = model.handles[second]
        name = rng.choice(["add", "sub", "mul", "mac"] if a.eval else ["add", "sub"])
        sel_a = sel_b = 0
        if a.polys != b.polys or rng.random() < 0.3:
            mode = rng.randrange(3)
            if mode != 0:
                sel_b = rng.randrange(b.polys) + 1
            if mode != 1:
                sel_a = rng.randrange(a.polys) + 1
        count = a.polys if sel_a == 0 else (b.polys if sel_b == 0 else 1)
        operand_a = f"h{first}" + (f".{sel_a - 1}" if sel_a else "")
        operand_b = f"h{second}" + (f".{sel_b - 1}" if sel_b else "")
        targets = [n for n in handles if model.handles[n].shape() == a.shape()
                   and model.handles[n].eval == a.eval and model.handles[n].polys == count
                   and n not in (first, second)]
        if name == "mac" or (targets and rng.random() < 0.4):
            if not targets:
                name = "mul"
            else:
                return f"{name} h{rng.choice(targets)} {operand_a} {operand_b}"
        # in place on a source only where no select broadcasts
        if rng.random() < 0.2 and sel_a == 0 and sel_b == 0:
            return f"{name} h{first} {operand_a} {operand_b}"
        handle, base = self._create(a, count)
        if handle is None:
            return "fence"
        return f"{name} h{handle} {operand_a} {operand_b} row={base}"

    def _odd(self, handles):
        model, rng = self.env.model, self.rng
        number = rng.choice(handles)
        source = model.handles[number]
        choice = rng.randrange(7)
        if choice == 0:
            return f"raw op=0x{rng.choice([0, 0x11, 0x40, 0xFF]):02x} dst={rng.randrange(64)}"
        if choice == 1:
            return f"{'intt' if not source.eval else 'ntt'} h{number}"
        if choice == 2:
            return f"store h{number} 0x{self.env.allocate(64) + 8:x}"
        if choice == 3:
            return f"add h{number} h{number} h{rng.choice([n for n in range(40, 64)])}"
        if choice == 4:
            return f"ksw h{number} h{number}"
        if choice == 5:
            return f"mul h{number}.2 h{number} h{number}"
        return f"load h{number} 0x{self.env.allocate(64):x} set={rng.randrange(8)} level={rng.randrange(4)}"


async def random_stream(dut, seed, count, **memory):
    env = await setup(dut, seed=seed, **memory)
    cfg = env.cfg
    sizes = small_log_n(cfg)[:2] if cfg.rows < 4096 else small_log_n(cfg)
    env.params = []
    lines = []
    for number, log_n in enumerate(sizes):
        params = env.make_params(log_n, 3, 1)
        env.params.append(params)
        lines.append(await basis(env, number, params))
    await env.run(lines)
    generator = StreamGenerator(env, seed, sizes)
    for _ in range(count):
        line = generator.next()
        await env.submit([line])
    await env.wait_retired(max_cycles=2_000_000)
    await env.check()
    live = [n for n in generator.live if env.model.handles[n] is not None
            and not any(env.model.handles[n].poison[:env.model.handles[n].polys])]
    await env.run(stores_of(env, live))
    statuses = {}
    for record in env.model.records:
        statuses[rm.STATUS_NAMES[record["status"]]] = statuses.get(rm.STATUS_NAMES[record["status"]], 0) + 1
    env.log.info("seed %d: %d commands, %s", seed, len(env.model.records), statuses)


@cocotb.test(**LONG)
async def test_random_stream_seed1(dut):
    await random_stream(dut, 1, 80)


@cocotb.test(**LONG)
async def test_random_stream_seed2_backpressure(dut):
    await random_stream(dut, 2, 80, ready_probability=0.6, data_probability=0.7, read_latency=25,
                        write_latency=15, reorder=True)


@cocotb.test(**LONG)
async def test_random_stream_seed3_latency(dut):
    await random_stream(dut, 3, 60, read_latency=200, write_latency=120)


# -----------------------------------------------------------------------------
# Throughput
# -----------------------------------------------------------------------------

async def busy_slot(env, log_n, limbs, rows):
    params = env.make_params(log_n, limbs, 0)
    number = 0
    lines = [await basis(env, number, params)]
    line, _, _ = await load_image(env, 1, number, params, limbs, rows.take(limbs, log_n))
    lines.append(line)
    await env.run(lines, max_cycles=2_000_000)
    await env.write("PERF_CTRL", 1)
    first = env.produced
    await env.run(["ntt h1", "intt h1"], max_cycles=2_000_000)
    bfly = await env.read64("PERF_BFLY")
    cycles = await env.read64("PERF_CYCLES")
    by_seq = {r["seq"]: r for r in env.captured}
    elapsed = by_seq[first + 1]["retire"] - by_seq[first]["start"]
    ideal = 2 * limbs * (params.n // 2) * log_n // env.cfg.lanes
    ratio = bfly / elapsed if elapsed else 0.0
    env.log.info("busy slots N = 2^%d, %d limbs: PERF_BFLY %d, elapsed %d, PERF_CYCLES %d, "
                 "ideal %d: %.3f of elapsed", log_n, limbs, bfly, elapsed, cycles, ideal, ratio)
    return ratio, bfly, ideal


@cocotb.test(**LONG)
async def test_busy_slots(dut):
    env = await setup(dut)
    cfg = env.cfg
    full = cfg.lanes >= 64
    results = {}
    sizes = range(10, cfg.log_n_max + 1, 2 if full else 1)
    if os.environ.get("RP_BUSY_LOG_N"):
        sizes = [int(text) for text in os.environ["RP_BUSY_LOG_N"].split(",")]
    for log_n in sizes:
        limbs = min(8, cfg.max_limbs(log_n), cfg.limbs_max)
        results[log_n] = await busy_slot(env, log_n, limbs, Rows(cfg))
    problems = []
    for log_n, (ratio, bfly, ideal) in results.items():
        if bfly != ideal:
            problems.append(f"N = 2^{log_n}: PERF_BFLY {bfly}, the transforms need exactly {ideal}")
        if full and log_n in (12, 14) and ratio < 0.90:
            problems.append(f"N = 2^{log_n}: busy-slot ratio {ratio:.3f} < 0.90")
    if problems:
        raise TestFailure("\n".join(problems))


# The ports must carry at least this many beats per cycle between the first and the last data beat of a
# stream of back-to-back transfers.
DMA_RATE_TARGET = 0.98
DMA_STREAM_BEATS = 4096
ID_ROW, ID_TABLE = 0, 2
# 64-byte lines past a 4 KiB boundary, one per handle, for images that are not on a 1 KiB boundary
DMA_IMAGE_LINES = (1, 5, 11, 15)


def port_rate(log, kind, ident):
    """Beats of one kind and ID, the cycles from the first to the last of them, and their ratio."""
    cycles = [cycle for beat_kind, beat_id, cycle in log if beat_kind == kind and beat_id == ident]
    window = cycles[-1] - cycles[0] + 1 if cycles else 0
    return len(cycles), window, len(cycles) / window if window else 0.0


async def dma_stream(env, lines, kind):
    """Run one stream with the counters cleared.

    Returns its image beats, their window, PERF_DMA_CT_BUSY and the image read bursts.
    """
    env.ct.beat_log = []
    env.ct.ar_log = []
    await env.write("PERF_CTRL", 1)
    await env.run(lines, max_cycles=2_000_000)
    busy = await env.read64("PERF_DMA_CT_BUSY")
    log, env.ct.beat_log = env.ct.beat_log, None
    beats, window, _ = port_rate(log, kind, ID_ROW)
    bursts = sum(1 for _, ident, _, _ in env.ct.ar_log if ident == ID_ROW)
    return beats, window, busy, bursts


async def dma_rate(env, latency, rows, lines=None):
    """Loads of several handles back to back, then their stores, once with half of the handles.

    The port figure counts image beats from the first to the last. The counter figure is the difference
    in beats over the difference in PERF_DMA_CT_BUSY between the full and the half stream, so the
    latency and the fixed cost of fetching descriptors and writing records cancel out. With lines, the
    image of handle h, loaded and stored, starts lines[h - 1] x 64 bytes past a 4 KiB boundary.
    """
    cfg = env.cfg
    for port in (env.ct, env.key):
        port.read_latency = latency
        port.write_latency = latency
    log_n = min(12, cfg.log_n_max)
    handles = 4
    limb_beats = (1 << log_n) * cfg.word_bytes // 64
    limbs = min(cfg.limbs_max, cfg.max_limbs(log_n) // handles, DMA_STREAM_BEATS // limb_beats // handles)
    params = env.make_params(log_n, limbs, 0)

    # parameter-set table on the key port
    env.key.beat_log = []
    await env.write("PERF_CTRL", 1)
    await env.run([await basis(env, 0, params)], max_cycles=2_000_000)
    key_busy = await env.read64("PERF_DMA_KEY_BUSY")
    key_log, env.key.beat_log = env.key.beat_log, None
    table_beats, _, table_rate = port_rate(key_log, "r", ID_TABLE)
    env.log.info("latency %d: basis table %d beats on key at %.3f beats per cycle, PERF_DMA_KEY_BUSY %d",
                 latency, table_beats, table_rate, key_busy)

    # image streams on the ct port
    image_bytes = limbs * limb_beats * 64
    bases = [rows.take(limbs, log_n) for _ in range(handles)]

    def image_addr(handle):
        if lines is None:
            return None
        return env.allocate(image_bytes + 4096) + 64 * lines[handle - 1]

    streams = {}
    for count in (handles // 2, handles):
        loads = []
        for handle in range(1, count + 1):
            line, _, _ = await load_image(env, handle, 0, params, limbs, bases[handle - 1],
                                          addr=image_addr(handle))
            loads.append(line)
        streams["load", count] = await dma_stream(env, loads, "r")
        if lines is None:
            stores = stores_of(env, range(1, count + 1))
        else:
            stores = [f"store h{handle} 0x{image_addr(handle):x}" for handle in range(1, count + 1)]
        streams["store", count] = await dma_stream(env, stores, "w")

    problems = []
    placement = "aligned" if lines is None else "lines " + ", ".join(str(line) for line in lines)
    for kind in ("load", "store"):
        beats, window, busy, bursts = streams[kind, handles]
        half_beats, _, half_busy, _ = streams[kind, handles // 2]
        rate = beats / window
        counter = (beats - half_beats) / (busy - half_busy) if busy > half_busy else 0.0
        env.log.info("latency %d, images %s: %s stream of %d beats in %d cycles, %.3f beats per cycle at "
                     "the port%s; PERF_DMA_CT_BUSY %d (%d for %d beats), %.3f beats per busy cycle by "
                     "difference", latency, placement, kind, beats, window, rate,
                     f", {bursts} read bursts" if kind == "load" else "", busy, half_busy, half_beats,
                     counter)
        if beats != limbs * handles * limb_beats:
            problems.append(f"latency {latency}: {kind} stream moved {beats} image beats, "
                            f"expected {limbs * handles * limb_beats}")
        if busy < window:
            problems.append(f"latency {latency}: PERF_DMA_CT_BUSY {busy} is shorter than the {window} "
                            f"cycles of {kind} beats on the port")
        for source, value in (("port", rate), ("PERF_DMA_CT_BUSY", counter)):
            if value < DMA_RATE_TARGET:
                problems.append(f"latency {latency}: {kind} rate {value:.3f} by {source} "
                                f"< {DMA_RATE_TARGET}")
    return problems


@cocotb.test(**LONG)
async def test_dma_rate(dut):
    env = await setup(dut)
    problems = []
    for latency in (200, 500):
        problems += await dma_rate(env, latency, Rows(env.cfg))
    if problems:
        raise TestFailure("\n".join(problems))


@cocotb.test(**LONG)
async def test_dma_rate_offset(dut):
    """test_dma_rate at 500 cycles with every image 64 m bytes past a 4 KiB boundary."""
    env = await setup(dut)
    problems = await dma_rate(env, 500, Rows(env.cfg), DMA_IMAGE_LINES)
    if problems:
        raise TestFailure("\n".join(problems))


# -----------------------------------------------------------------------------
# Scratchpad errors
# -----------------------------------------------------------------------------

@cocotb.test(**SHORT)
async def test_ecc_inject(dut):
    env = await setup(dut)
    params = env.make_params(10, 1, 0)
    await env.run([await basis(env, 0, params)])
    line, _, _ = await load_image(env, 1, 0, params, 1, 0)
    await env.write("ECC_INJECT", 1 | (1 << 8))
    await env.run([line, store_line(env, 1)])
    corrected = await env.read("ECC_CORR")
    inject = await env.read("ECC_INJECT")
    env.log.info("single-bit injection: ECC_CORR %d, ECC_INJECT 0x%x", corrected, inject)
    problems = []
    if corrected < 1 or inject & 1:
        problems.append(f"single-bit: ECC_CORR {corrected}, ECC_INJECT 0x{inject:x}")
    await env.write("ECC_CORR", 0)
    if await env.read("ECC_CORR"):
        problems.append("ECC_CORR not cleared by a write")

    # double-bit: the reading command reports ECC_ERROR; expectation patched into the model
    await env.write("ECC_INJECT", 2 | (0 << 8))
    line, _, _ = await load_image(env, 2, 0, params, 1, 64 if env.cfg.rows > 64 else 0)
    await env.submit([line])
    await env.wait_retired()
    await env.submit([store_line(env, 2)])
    await env.wait_retired()
    record = env.captured[-1]
    uncorrected = await env.read("ECC_UNCORR")
    env.log.info("double-bit injection: store status %s, ECC_UNCORR %d",
                 rm.STATUS_NAMES[record["status"]] if record["status"] < 6 else record["status"],
                 uncorrected)
    if record["status"] != rm.ECC_ERROR or uncorrected < 1:
        problems.append(f"double-bit: store status {record['status']}, ECC_UNCORR {uncorrected}")
    if problems:
        raise TestFailure("\n".join(problems))


# -----------------------------------------------------------------------------
# Dependent commands on the transform engine
# -----------------------------------------------------------------------------

def spans(env, first):
    """Start and retire cycles of the records from sequence number first on."""
    by_seq = {r["seq"]: r for r in env.captured}
    return [(by_seq[seq]["start"], by_seq[seq]["retire"]) for seq in sorted(by_seq) if seq >= first]


@cocotb.test(**LONG)
async def test_one_limb_ntt_intt(dut):
    env = await setup(dut)
    cfg = env.cfg
    rows = Rows(cfg)
    sizes = small_log_n(cfg)
    lines = []
    sets = []
    for number, log_n in enumerate(sizes):
        sets.append(env.make_params(log_n, 1, 0))
        lines.append(await basis(env, number, sets[number]))
    for number, log_n in enumerate(sizes):
        line, _, _ = await load_image(env, 1 + number, number, sets[number], 1, rows.take(1, log_n))
        lines.append(line)
    await env.run(lines)

    # each intt reads the rows its ntt has just written
    first = env.produced
    lines = []
    for number in range(len(sizes)):
        lines += [f"ntt h{1 + number}", f"intt h{1 + number}"]
    lines += ["ntt h1", "intt h1", "ntt h1"]
    await env.run(lines)
    timing = spans(env, first)
    chain = 2 * len(sizes)
    pairs = [(2 * k, 2 * k + 1) for k in range(len(sizes))] + [(chain, chain + 1), (chain + 1, chain + 2)]
    early = sum(1 for a, b in pairs if timing[b][0] < timing[a][1])
    env.log.info("one-limb transforms: %d of %d started before the transform they read retired", early,
                 len(pairs))
    await env.run(stores_of(env, range(1, 1 + len(sizes))))
    if early == 0:
        raise TestFailure("no transform started before the one it depends on retired")


@cocotb.test(**LONG)
async def test_ntt_then_add(dut):
    env = await setup(dut)
    cfg = env.cfg
    log_n = small_log_n(cfg)[1]
    params = env.make_params(log_n, 2, 0)
    rows = Rows(cfg)
    lines = [await basis(env, 0, params)]
    line, _, _ = await load_image(env, 1, 0, params, 2, rows.take(2, log_n))
    lines.append(line)
    line, _, _ = await load_image(env, 2, 0, params, 2, rows.take(2, log_n), eval_domain=True)
    lines.append(line)
    await env.run(lines)

    first = env.produced
    await env.run(["ntt h1", "add h3 h1 h2 row=%d" % rows.take(2, log_n),
                   "mul h4 h2 h1 row=%d" % rows.take(2, log_n), "intt h3"])
    timing = spans(env, first)
    await env.run(stores_of(env, [1, 3, 4]))
    # A command may start once the command it reads has completed, which is before that command retires,
    # so the butterflies of the ntt bound its completion from below.
    earliest = timing[0][0] + 2 * (params.n // 2) * log_n // cfg.lanes
    if timing[1][0] < earliest or timing[2][0] < earliest:
        raise TestFailure(f"an element-wise command started before the ntt it reads could have completed "
                          f"(cycle {earliest}): {timing}")


@cocotb.test(**LONG)
async def test_add_then_ntt(dut):
    env = await setup(dut)
    cfg = env.cfg
    log_n = small_log_n(cfg)[1]
    params = env.make_params(log_n, 2, 0)
    rows = Rows(cfg)
    lines = [await basis(env, 0, params)]
    for handle in (1, 2):
        line, _, _ = await load_image(env, handle, 0, params, 2, rows.take(2, log_n))
        lines.append(line)
    await env.run(lines)

    first = env.produced
    await env.run(["add h3 h1 h2 row=%d" % rows.take(2, log_n), "ntt h3", "sub h1 h1 h2", "ntt h1",
                   "mul h4 h3 h1 row=%d" % rows.take(2, log_n)])
    timing = spans(env, first)
    await env.run(stores_of(env, [1, 3, 4]))
    # the coefficients of the element-wise command bound its completion from below
    work = 2 * params.n // cfg.lanes
    if timing[1][0] < timing[0][0] + work or timing[3][0] < timing[2][0] + work:
        raise TestFailure(f"an ntt started before the element-wise command it reads could have completed "
                          f"({work} cycles after its start): {timing}")


@cocotb.test(**SHORT)
async def test_failed_ntt_poisons_intt(dut):
    env = await setup(dut)
    params = env.make_params(10, 2, 0)
    await env.run([await basis(env, 0, params)])

    # an uncorrectable word in the loaded limbs fails the ntt that reads them
    await env.write("ECC_INJECT", 2 | (0 << 8))
    line, _, _ = await load_image(env, 1, 0, params, 2, 0)
    first = env.produced
    await env.submit([line, "ntt h1", "intt h1", store_line(env, 1)])
    await env.wait_retired()
    by_seq = {r["seq"]: r for r in env.captured}
    records = [by_seq[first + k] for k in range(4)]
    statuses = [record["status"] for record in records]
    want = [rm.OK, rm.ECC_ERROR, rm.POISONED, rm.POISONED]
    env.log.info("load, ntt, intt, store: statuses %s, intt started %d cycles before the ntt retired",
                 statuses, records[1]["retire"] - records[2]["start"])
    problems = []
    if statuses != want:
        problems.append(f"statuses {statuses}, expected {want}")
    if records[2]["start"] >= records[1]["retire"]:
        problems.append("the intt waited for the failed ntt to retire")
    if problems:
        raise TestFailure("\n".join(problems))
