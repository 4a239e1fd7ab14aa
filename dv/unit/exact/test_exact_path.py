# =============================================================================
# test_exact_path.py : exactness of the conversion path over Table 1 sets
# =============================================================================

import json
import os
import random
import time

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import rp_model as rm
import rp_tables as rt

BOP_EXT_QP = 1
BOP_EXT_PQ = 2
BOP_LIFT = 3
BOP_TQ = 4
LOP_COPY = 5
LOP_SMUL = 6

SET = 2
LOG_N = 10
POLL_NS = 320
CLOCK_NS = 10
UNFINISHED = "the run stopped before its end; the counts are those checked until then"
MAX_REPORT = 6

BOP_FIELDS = ("op", "ctx", "set", "log_n", "level", "p_count", "q_count", "a_count", "lift_e", "slot",
              "src_row", "aux_row", "dst_row")
LOP_FIELDS = ("op", "ctx", "set", "prime", "log_n", "src_a", "src_b", "dst", "lookup", "constant")


class PathFailure(Exception):
    pass


class Counts:
    """Coefficients, inside the band, off by one inside it and wrong, per command."""

    def __init__(self):
        self.rows = {}

    def add(self, kind, seen, inside, off, wrong):
        row = self.rows.setdefault(kind, [0, 0, 0, 0])
        for index, value in enumerate((seen, inside, off, wrong)):
            row[index] += value


class PathBench:
    """Constant broadcast, scratchpad image and micro-operation driver around tb_exact."""

    def __init__(self, dut, params, seed):
        self.dut = dut
        self.params = params
        self.rng = random.Random(seed)
        self.word_bits = int(dut.word_bits_o.value)
        self.lanes = int(dut.lanes_o.value)
        self.has_rescale = bool(int(dut.has_rescale_o.value))
        self.row_coefs = 2 * self.lanes
        self.rows_limb = params.n // self.row_coefs
        self.mask = (1 << self.word_bits) - 1
        self.bops = 0
        self.lops = 0
        self.ctx = 0
        limbs = len(params.primes)
        self.src_row = 0
        self.dst_row = limbs * self.rows_limb
        self.scr_row = 2 * limbs * self.rows_limb
        if self.scr_row + limbs * self.rows_limb > int(dut.rows_o.value):
            raise PathFailure(f"{limbs} limbs at N = 2^{params.log_n} do not fit the scratchpad model")

    # ------------------------------------------------------------------ set-up

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        for name in ("wr_valid", "wr_conv_valid", "wr_set", "wr_ctx", "wr_slot", "wr_index", "wr_data",
                     "bop_valid", "lop_valid", "stall_percent",
                     *(f"bop_{field}" for field in BOP_FIELDS), *(f"lop_{field}" for field in LOP_FIELDS)):
            getattr(dut, f"{name}_i").value = 0
        dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    async def broadcast(self, words, conv, ctx=0):
        """Table words in index order, one per cycle, as the basis and conversion fetches send them."""
        dut = self.dut
        dut.wr_set_i.value = SET
        dut.wr_slot_i.value = 0
        for index, word in enumerate(words):
            dut.wr_valid_i.value = int(not conv)
            dut.wr_conv_valid_i.value = int(conv)
            dut.wr_ctx_i.value = ctx if conv else self.rng.randrange(8)
            dut.wr_index_i.value = index
            dut.wr_data_i.value = word & ((1 << 64) - 1)
            await FallingEdge(dut.clk_i)
        dut.wr_valid_i.value = 0
        dut.wr_conv_valid_i.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk_i)

    async def basis(self):
        await self.broadcast(self.params.words(), conv=False)

    async def conversion(self, level, ctx):
        words = self.params.conversion_words(level)
        await self.broadcast(words + [0] * (-len(words) % 8), conv=True, ctx=ctx)

    # ------------------------------------------------------------------ image

    def poke(self, row, limbs):
        width = self.word_bits
        for limb in limbs:
            for block in range(self.rows_limb):
                word = 0
                for position, value in enumerate(limb[block * self.row_coefs:(block + 1) * self.row_coefs]):
                    word |= value << (width * position)
                self.dut.mem[row].value = word
                row += 1

    def peek(self, row, count):
        width, mask = self.word_bits, self.mask
        out = []
        for _ in range(count):
            limb = []
            for _ in range(self.rows_limb):
                word = int(self.dut.mem[row].value)
                limb += [(word >> (width * position)) & mask for position in range(self.row_coefs)]
                row += 1
            out.append(limb)
        return out

    # ------------------------------------------------------- micro-operations

    async def offer(self, prefix, fields):
        dut = self.dut
        for name, value in fields.items():
            getattr(dut, f"{prefix}_{name}_i").value = value
        getattr(dut, f"{prefix}_valid_i").value = 1
        while True:
            accepted = int(getattr(dut, f"{prefix}_ready_o").value)
            await FallingEdge(dut.clk_i)
            if accepted:
                break
        getattr(dut, f"{prefix}_valid_i").value = 0

    async def bop(self, op, level, src_row, dst_row, aux_row=0):
        params = self.params
        await self.offer("bop", {"op": op, "ctx": self.ctx, "set": SET, "log_n": params.log_n, "level": level,
                                 "p_count": len(params.p), "q_count": len(params.q), "a_count": 0, "lift_e": 0,
                                 "slot": 0, "src_row": src_row,
                                 "aux_row": aux_row, "dst_row": dst_row})
        self.bops += 1

    async def lop(self, op, prime, src_a, src_b, dst, constant=None):
        await self.offer("lop", {"op": op, "ctx": self.ctx, "set": SET, "prime": prime,
                                 "log_n": self.params.log_n, "src_a": src_a, "src_b": src_b, "dst": dst,
                                 "lookup": int(constant is not None), "constant": constant or 0})
        self.lops += 1

    async def drain(self, limit):
        """Until every micro-operation handed over has completed; errors fail the run."""
        dut = self.dut
        start = int(dut.cycles_o.value)
        while int(dut.bop_dones_o.value) < self.bops or int(dut.lop_dones_o.value) < self.lops:
            if int(dut.cycles_o.value) - start > limit:
                raise PathFailure(f"{int(dut.bop_dones_o.value)} of {self.bops} conversion and "
                                  f"{int(dut.lop_dones_o.value)} of {self.lops} lane micro-operations done "
                                  f"after {limit} cycles")
            await Timer(POLL_NS, unit="ns")
        await FallingEdge(dut.clk_i)
        if int(dut.errors_o.value):
            raise PathFailure(f"{int(dut.errors_o.value)} error reports from the conversion path")

    # ---------------------------------------------------------------- programs

    def source_primes(self, kind, level):
        params = self.params
        return params.q[:level] + ([] if kind in ("modup", "rescale") else params.p)

    def out_primes(self, kind, level):
        params = self.params
        return {"modup": params.q[:level] + params.p, "moddown": params.q[:level],
                "rescale": params.q[:level - 1], "tqscale": params.q}[kind]

    async def program(self, kind, level):
        """The micro-operations that the command unit sends for one polynomial in the coefficient domain."""
        rows = self.rows_limb
        src, dst, scr = self.src_row, self.dst_row, self.scr_row
        limit = 200 * rows * (level + 8) * (len(self.params.p) + 4)
        if kind == "modup":
            await self.conversion(level, self.ctx)
            for i in range(level):
                await self.lop(LOP_COPY, i, src + i * rows, 0, dst + i * rows)
            await self.bop(BOP_EXT_QP, level, src, dst + level * rows)
        elif kind == "moddown":
            await self.bop(BOP_EXT_PQ, level, src + level * rows, scr)
            await self.drain(limit)
            for i in range(level):
                await self.lop(LOP_SMUL, i, src + i * rows, scr + i * rows, dst + i * rows,
                               rm.TBL_MD_PINV + i)
        elif kind == "rescale":
            m = level - 1
            await self.bop(BOP_LIFT, level, src + m * rows, scr)
            await self.drain(limit)
            for i in range(m):
                await self.lop(LOP_SMUL, i, src + i * rows, scr + i * rows, dst + i * rows,
                               rm.TBL_RS_QINV + m * (m - 1) // 2 + i)
        else:
            await self.bop(BOP_TQ, level, src, scr, aux_row=src + level * rows)
            await self.drain(limit)
            await self.bop(BOP_EXT_PQ, level, scr, dst)
        await self.drain(limit)

    def exact(self, kind, level, limbs):
        params = self.params
        if kind == "modup":
            return rm.modup_exact(limbs, params.q[:level])
        if kind == "moddown":
            return rm.moddown_exact(limbs, params.q[:level], params.p)
        if kind == "rescale":
            return rm.rescale_exact(limbs, params.q[:level])
        return rm.tqscale_exact(limbs, params.q, params.p, params.t)

    async def polynomial(self, kind, level, directed):
        params = self.params
        primes = self.source_primes(kind, level)
        modulus = rt.product(primes)
        cases = rm.directed_values(kind, params, level, self.rng) if directed else []
        values = [x for _, x in cases]
        values += [self.rng.randrange(modulus) for _ in range(params.n - len(values))]
        limbs = [[x % prime for x in values] for prime in primes]
        self.poke(self.src_row, limbs)
        await self.program(kind, level)
        out = self.out_primes(kind, level)
        observed = self.peek(self.dst_row, len(out))
        result = self.exact(kind, level, limbs)
        self.ctx = (self.ctx + 1) % 8
        return compare(result, observed, out, values, {index: label for index, (label, _) in enumerate(cases)})


def compare(result, observed, primes, values, labels):
    """(inside, off by one inside, wrong, report) of one polynomial in the coefficient domain."""
    inside = off = wrong = 0
    report = []
    for index in range(len(result.values)):
        got = [limb[index] for limb in observed]
        allowed = [[value % prime for prime in primes] for value in result.allowed(index)]
        exact = [result.values[index] % prime for prime in primes]
        if result.inside[index]:
            inside += 1
            if got == exact:
                continue
            if got in allowed:
                off += 1
                continue
            where = "inside the guard band, beyond the allowed off-by-one"
        elif got == exact:
            continue
        else:
            where = "outside the guard band"
        wrong += 1
        if len(report) < MAX_REPORT:
            label = labels.get(index)
            report.append(f"coefficient {index} ({where}" + (f", directed input '{label}'" if label else "")
                          + f"): input x = {values[index]}\n    expected {exact}\n    observed {got}")
    return inside, off, wrong, report


@cocotb.test(timeout_time=100, timeout_unit="sec")
async def test_exact_path(dut):
    table_log_n = int(os.environ.get("RP_EXACT_SET", "12"))
    target = int(os.environ.get("RP_EXACT_COEFS", "2048"))
    out = os.environ.get("RP_EXACT_OUT")
    name = rm.CONFIGS[int(os.environ.get("RP_CFG_SEL", "4"))].name
    bench_seed = int(os.environ.get("RP_EXACT_SEED", "1"))
    word_bits = int(dut.word_bits_o.value)
    params = rt.table1_set(table_log_n, word_bits, log_n=LOG_N)
    bench = PathBench(dut, params, bench_seed * 7919 + table_log_n)
    kinds = ["modup", "moddown", "tqscale"] + (["rescale"] if bench.has_rescale else [])
    only = os.environ.get("RP_EXACT_KINDS")
    if only:
        kinds = [kind for kind in kinds if kind in only.split(",")]
    level = len(params.q)
    counts = Counts()
    reports = []
    started = time.time()
    dut._log.info("Table 1 set N = 2^%d, %d + %d primes (log2 Q %d), run at N = 2^%d on %s", table_log_n,
                  len(params.q), len(params.p), params.q_product.bit_length(), LOG_N, name)

    def write(failure):
        rows = []
        for kind in kinds:
            seen, inside, off, bad = counts.rows.get(kind, (0, 0, 0, 0))
            rows.append({"build": name, "set": f"N=2^{table_log_n}", "log_q": params.q_product.bit_length(),
                         "q": len(params.q), "p": len(params.p), "command": kind, "coefficients": seen,
                         "inside": inside, "off_by_one": off, "wrong": bad})
        if out:
            with open(out, "w") as handle:
                json.dump({"rows": rows, "target": target, "failure": failure, "path": True,
                           "seconds": round(time.time() - started), "cycles": int(dut.cycles_o.value),
                           "wrong_runs": reports[:3]}, handle, indent=1)

    failure = ""
    await bench.start()
    await bench.basis()
    dut._log.info("basis broadcast in %.0f s", time.time() - started)
    base_cycles, base_time = int(dut.cycles_o.value), time.time()
    try:
        for kind in kinds:
            done = 0
            while done < target:
                inside, off, bad, report = await bench.polynomial(kind, level, directed=(done == 0))
                counts.add(kind, params.n, inside, off, bad)
                done += params.n
                if report:
                    reports.append(f"{kind}, polynomial {done // params.n}, context {bench.ctx}:\n"
                                   + "\n".join(report))
                write(UNFINISHED)
    except PathFailure as error:
        failure = str(error)
    finally:
        seconds = time.time() - started
        cycles = int(dut.cycles_o.value)
        for kind in kinds:
            seen, inside, off, bad = counts.rows.get(kind, (0, 0, 0, 0))
            dut._log.info("%-8s %9d coefficients, %6d inside the band, %5d off by one there, %d wrong", kind,
                          seen, inside, off, bad)
        dut._log.info("%d cycles in %.0f s; after the basis %.0f cycles per second", cycles, seconds,
                      (cycles - base_cycles) / max(time.time() - base_time, 1))
        write(failure)
    if failure:
        raise PathFailure(failure)
    if reports:
        raise PathFailure(f"{len(reports)} polynomials with wrong coefficients, the first:\n" + reports[0])
