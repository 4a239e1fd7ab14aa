# =============================================================================
# test_behz_errors.py : table, scratchpad, reset and HALT errors of the int forms
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles

import rp_asm
import rp_model as rm
import rp_tables as rt
from rp_env import TestFailure
from rp_scale import patch_status
from test_behz_bfv import BfvHost, Rows, mix_set, random_source, record_of, setup
from test_top import LONG, first_cycle_write, store_line

ECC_BANK = 1


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

class IntCase:
    """One set with an auxiliary base, a Q source and a Q and A source, and rows for both commands."""

    def __init__(self, env, polys=1, eval_domain=False):
        self.env = env
        self.host = BfvHost(env, mix_set(env.cfg.word_bits))
        bset = self.host.bset
        self.q, self.k_a = self.host.q_count, len(bset.a)
        self.domain = "eval" if eval_domain else "coef"
        self.eval = eval_domain
        rows = Rows(env.cfg)
        q, k_a = self.q, self.k_a
        # as many polynomials as the scratchpad holds, up to the count asked for
        per_poly = 2 * q + 2 * (q + k_a) + (q if eval_domain else 0) + ((q + 2 * k_a) if eval_domain else k_a)
        c = max(1, min(polys, (rows.total - q) // per_poly))
        self.polys = c
        self.rows = {
            "plain": rows.take(c * q), "wide": rows.take(c * (q + k_a)),
            "lifted": rows.take(c * (q + k_a)), "lift_scratch": rows.take(c * q) if eval_domain else None,
            "scaled": rows.take(c * q), "scale_scratch": rows.take(c * ((q + 2 * k_a) if eval_domain else k_a)),
            "other": rows.take(q),
        }

    def images(self):
        host = self.host
        plain = [random_source(host)[0] for _ in range(self.polys)]
        wide = [random_source(host, host.bset.a)[0] for _ in range(self.polys)]
        addresses = []
        for image in (plain, wide):
            addr = self.env.allocate(len(image) * len(image[0]) * host.n * self.env.cfg.word_bytes)
            self.env.put_image(addr, image)
            addresses.append(addr)
        return addresses

    def loads(self):
        plain, wide = self.images()
        other = self.host.put(random_source(self.host))
        return [self.load_plain(plain), self.load_wide(wide),
                f"load h9 0x{other:x} set=0 level={self.q} polys=1 coef row={self.rows['other']}"]

    def load_plain(self, addr):
        return (f"load h1 0x{addr:x} set=0 level={self.q} polys={self.polys} {self.domain} "
                f"row={self.rows['plain']}")

    def load_wide(self, addr):
        return (f"load h2 0x{addr:x} set=0 level={self.q} polys={self.polys} {self.domain} aux "
                f"row={self.rows['wide']}")

    def modup(self, table=None):
        scratch = self.rows["lift_scratch"]
        table = self.host.table("modup_int") if table is None else table
        return (f"modup h3 h1 row={self.rows['lifted']} tbl=0x{table:x} int e=16"
                + (f" scratch=h7@{scratch}" if scratch is not None else ""))

    def tqscale(self, table=None):
        table = self.host.table("tqscale_int") if table is None else table
        return (f"tqscale h4 h2 row={self.rows['scaled']} tbl=0x{table:x} int t={self.host.bset.t} "
                f"scratch=h8@{self.rows['scale_scratch']}")

    def fresh_table(self, kind):
        """A copy of a table at an address of its own, so that a read error hits this command only."""
        params = self.host.params
        data = params.modup_int_bytes(self.q, 16) if kind == "modup" else params.tqscale_int_bytes()
        addr = self.env.allocate(len(data) + 0x10000)
        addr = (addr + 0xFFFF) & ~0xFFFF
        self.env.poke("key", addr, data)
        return addr, len(data)


def expect(env, seq, status, what):
    record = next((r for r in env.model.records if r["seq"] == seq), None)
    if record is None or record["status"] != status:
        raise TestFailure(f"{what}: the model expects {rm.record_text(record) if record else 'no record'}, "
                          f"not {rm.STATUS_NAMES[status]}")


# -----------------------------------------------------------------------------
# Read errors on each int table
# -----------------------------------------------------------------------------

async def table_error(dut, part):
    env = await setup(dut, read_latency=30)
    case = IntCase(env, polys=2)
    await env.run([case.host.basis()] + case.loads())
    kind = "modup" if part == "modup" else "tqscale"
    addr, size = case.fresh_table(kind)
    if part == "modup":
        beats = size // 64
        offset = 64 * (beats - 1)
    elif part == "floor":
        offset = 64 * ((rt.CONV_MAC + case.k_a * case.q) // 8)
    else:
        offset = rt.CONV_SK_BYTE + 64 * ((rt.CONV_MAC + (case.q + 1) * (case.k_a - 1)) // 8)
    env.read_error("key", addr + offset, 64)
    seq = env.produced
    command = case.modup(addr) if part == "modup" else case.tqscale(addr)
    dst = 3 if part == "modup" else 4
    other = env.allocate(case.q * case.host.n * env.cfg.word_bytes)
    # unrelated handles keep running beside it, and a reader of its destination retires POISONED
    lines = [command, "ntt h9 h9", f"store h9 0x{other:x}", f"add h{dst} h{dst} h{dst}", "intt h9 h9",
             store_line(env, 9)]
    await env.run(lines, max_cycles=2_000_000)
    expect(env, seq, rm.MEM_ERROR, f"{kind} int with a read error in the {part} table")
    expect(env, seq + 3, rm.POISONED, "add of the poisoned destination")
    handle = env.model.handles[dst]
    if handle is None or not all(handle.poison[:handle.polys]):
        raise TestFailure(f"the model leaves the destination of the failed {kind} int unpoisoned")
    env.clear_errors()
    await env.run([case.modup() if part == "modup" else case.tqscale()])
    await env.store_and_check([dst, 9])
    env.log.info("%s int, read error at table offset 0x%x: MEM_ERROR, destination poisoned, others ran",
                 kind, offset)


@cocotb.test(**LONG)
async def test_modup_int_table_error(dut):
    await table_error(dut, "modup")


@cocotb.test(**LONG)
async def test_tqscale_int_floor_table_error(dut):
    await table_error(dut, "floor")


@cocotb.test(**LONG)
async def test_tqscale_int_sk_table_error(dut):
    await table_error(dut, "sk")


# -----------------------------------------------------------------------------
# Uncorrectable scratchpad word in the source
# -----------------------------------------------------------------------------

async def ecc_error(dut, kind):
    env = await setup(dut)
    cfg = env.cfg
    case = IntCase(env, polys=1, eval_domain=kind == "modup")
    plain, wide = case.images()
    other = case.host.put(random_source(case.host))
    await env.run([case.host.basis(),
                   f"load h9 0x{other:x} set=0 level={case.q} polys=1 coef row={case.rows['other']}"])

    # the double error lands in the load's write of the source, and the int command reads it
    await env.write("ECC_INJECT", 2 | (ECC_BANK << 8))
    await env.run([case.load_plain(plain) if kind == "modup" else case.load_wide(wide)])
    seq = env.produced
    command = case.modup() if kind == "modup" else case.tqscale()
    dst = 3 if kind == "modup" else 4
    await env.run([command, "ntt h9 h9", store_line(env, 9)], check=False)
    record = record_of(env, seq)
    uncorrected = await env.read("ECC_UNCORR")
    patch_status(env, seq, rm.ECC_ERROR)
    handle = env.model.handles[dst]
    if handle is not None:
        handle.poison = [True] * 3
        env.model.spad.forget_rows(handle.base, handle.polys * handle.limbs * cfg.rows_per_limb(10))
    await env.check()
    await env.run([f"add h{dst} h{dst} h{dst}", "intt h9 h9", store_line(env, 9)])
    expect(env, env.produced - 3, rm.POISONED, "add of the poisoned destination")
    if record is None or record["status"] != rm.ECC_ERROR:
        raise TestFailure(f"{kind} int over an uncorrectable source word retired "
                          f"{rm.STATUS_NAMES[record['status']] if record else 'no record'}, not ECC_ERROR")
    if uncorrected < 1:
        raise TestFailure(f"ECC_UNCORR {uncorrected} after the injected double error")
    env.log.info("%s int over an uncorrectable source word: ECC_ERROR, ECC_UNCORR %d", kind, uncorrected)


@cocotb.test(**LONG)
async def test_modup_int_ecc_error(dut):
    await ecc_error(dut, "modup")


@cocotb.test(**LONG)
async def test_tqscale_int_ecc_error(dut):
    await ecc_error(dut, "tqscale")


# -----------------------------------------------------------------------------
# Reset and HALT with int commands in flight, a first command after reset
# -----------------------------------------------------------------------------

async def wait_table_read(env, since, max_cycles=50_000):
    start = env.key.cycle
    while env.key.read_beats <= since:
        if env.key.cycle - start > max_cycles:
            raise TestFailure(f"no table read within {max_cycles} cycles")
        await ClockCycles(env.dut.clk_i, 4)


@cocotb.test(**LONG)
async def test_reset_int_in_flight(dut):
    env = await setup(dut, read_latency=60)
    case = IntCase(env, polys=2, eval_domain=True)
    loads = case.loads()
    await env.run([case.host.basis()] + loads)
    beats = env.key.read_beats
    first = env.produced
    await env.submit([case.modup(), case.tqscale()])
    await wait_table_read(env, beats)
    await ClockCycles(dut.clk_i, 40)
    done = [record_of(env, first + k) for k in range(2)]
    if all(done):
        raise TestFailure("both int commands retired before the reset")
    env.log.info("reset with %d of 2 int commands retired", sum(r is not None for r in done))

    # abrupt reset: the memories drop their queued bursts, as the interconnect would
    await env.reset()
    if env.ct.violations or env.key.violations:
        raise TestFailure("\n".join(env.ct.violations + env.key.violations))
    await env.setup_ring(8)
    await env.run([case.host.basis()] + loads + [case.modup(), case.tqscale()], max_cycles=2_000_000)
    await env.store_and_check([3, 4])


@cocotb.test(**LONG)
async def test_halt_int_in_flight(dut):
    env = await setup(dut, read_latency=60)
    case = IntCase(env, polys=2, eval_domain=True)
    await env.run([case.host.basis()] + case.loads())
    beats = env.key.read_beats
    await env.submit([case.modup(), case.tqscale(), "ntt h9 h9"])
    await wait_table_read(env, beats)
    await env.write("CTRL", rm.CTRL_ENABLE | rm.CTRL_HALT)
    for _ in range(20000):
        if await env.read("STATUS") & rm.STATUS_IDLE:
            break
        await ClockCycles(dut.clk_i, 8)
    else:
        raise TestFailure("STATUS.IDLE never set after HALT with int commands in flight")
    if env.ct.outstanding or env.key.outstanding:
        raise TestFailure("IDLE with transfers outstanding")
    retired = await env.read("RETIRED")
    await ClockCycles(dut.clk_i, 300)
    if await env.read("RETIRED") != retired:
        raise TestFailure("commands retired while halted and idle")
    env.log.info("halted and idle at %d retired of %d produced", retired, env.produced)
    await env.write("CTRL", rm.CTRL_ENABLE)
    await env.wait_retired(max_cycles=2_000_000)
    await env.check()
    await env.store_and_check([3, 4, 9])


@cocotb.test(**LONG)
async def test_int_first_command_after_reset(dut):
    """modup int as descriptor 0, CMD_PROD written in the first cycle after reset: INVALID (HANDLE)."""
    env = await setup(dut)
    descriptor = rp_asm.assemble_bytes("modup h3 h1 row=0 tbl=0x40000 int e=16")
    env.poke("ct", 0, descriptor)
    env.ring_entries = 16
    await first_cycle_write(env, rm.REG["CMD_PROD"], 1)
    env.produced = 1
    await env.write("CTRL", rm.CTRL_ENABLE)
    await env.wait_retired(1, max_cycles=2000)
    await env.check()
    expect(env, 0, rm.INVALID, "modup int first after reset")

    # then the int forms run from the same reset
    await env.setup_ring(8)
    case = IntCase(env)
    await env.run([case.host.basis()] + case.loads() + [case.modup(), case.tqscale()])
    await env.store_and_check([3, 4])
