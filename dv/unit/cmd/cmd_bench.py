# =============================================================================
# cmd_bench.py : channel and unit models around rp_cmd
# =============================================================================
"""Cycle models of the descriptor and completion channels, the four units and
the host, with the checks that run as traffic passes.

Every model samples the outputs of the cycle at the falling clock edge and
then drives its inputs for the same cycle, so a transfer is complete when the
sampled valid and the driven ready are both 1.
"""

import os
import random

import cocotb.utils
import struct

from cocotb.triggers import FallingEdge, RisingEdge

from cmd_model import (BOP_IP, CFGS, PART_FIELDS, UNIT_LINK_RX, UNIT_LINK_TX, CONVERT_OPS, CSR_BASIS, KEYSWITCH_OPS, OP_ADD, OP_AUTO, OP_BASIS, OP_HOIST,
                       OP_HROT, OP_INTT, OP_KSW, OP_LOAD, OP_MAC, OP_MUL, OP_NTT, OP_STORE, OP_SUB, ST_OK, UNIT_AUTO,
                       UNIT_BCONV, UNIT_CSR, UNIT_DMA_CT, UNIT_DMA_KEY, UNIT_LANE, UNIT_NONE, UNIT_PRNG, Model,
                       ProgramHazards, conflict)

UNIT_WALK = 10                # the walked lane queue, a second lane port with the lane events
AHEAD = 16
CONTEXTS = 16                 # RP_CTX
CONV_CONTEXTS = 8             # RP_CONV_CTX, the contexts a conversion may take
CTX_W = 4
LIMB_WISE = (OP_BASIS, OP_LOAD, OP_STORE, OP_NTT, OP_INTT, OP_ADD, OP_SUB, OP_MUL, OP_MAC)
KSW_ENGINE = (OP_KSW, OP_AUTO, OP_HOIST, OP_HROT)
RETIRE_LAG = 2                # cycles from a write response to RETIRED


class BenchError(AssertionError):
    pass


def check(cond, msg):
    if not cond:
        raise BenchError(msg)

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------


class Unit:
    """A unit that takes micro-operations in order and completes them in order."""

    STREAM = ("set", "log_n", "addr", "digit_bytes", "seed", "level", "key_level", "q_count", "p_count",
              "digits", "group", "window", "window_row")
    FIELDS = {
        UNIT_DMA_CT: ("ct", ("write", "addr", "row", "log_n")),
        UNIT_DMA_KEY: ("key", STREAM),
        UNIT_PRNG: ("prng", STREAM),
        UNIT_AUTO: ("auto", ("log_n", "k", "src_row", "dst_row")),
        UNIT_LANE: ("lane", ("op", "set", "prime", "log_n", "src_a", "src_b", "src_c", "dst", "lookup",
                             "constant")),
        UNIT_WALK: ("walk", ("op", "set", "prime", "log_n", "src_a", "src_b", "src_c", "dst", "lookup",
                             "constant")),
        UNIT_CSR: ("csr", ("op", "set", "addr", "words", "size", "targets", "slot")),
        UNIT_LINK_TX: ("link", ("xchg", "dst", "bcast", "first", "packets", "src_row")),
        UNIT_BCONV: ("bconv", ("op", "set", "log_n", "level", "p_count", "q_count", "a_count", "lift_e",
                               "src_row", "aux_row",
                               "dst_row", "first", "count", "partial", "pair", "tgt_first", "tgt_count", "window",
                               "slot", "src_step", "aux2_row", "dst2_row")),
    }

    def __init__(self, bench, unit):
        self.bench = bench
        self.unit = unit
        self.prefix, self.fields = self.FIELDS[unit]
        self.expected = []           # (result, uop index, uop)
        self.ready_prob = 1.0
        self.delay = (1, 6)
        self.outstanding = []        # done cycles, in order
        self.last_done = -1
        self.dones = {}              # cycle -> ctx
        self.errors = {}             # cycle -> (ctx, code)
        self.offer = None
        self.accepted = 0
        self.done_uops = {}          # cycle -> (result, uop) of a completion
        self.stream = None           # key stream in progress: [result, ctx, left, produced, fast, window]
        # the walked lane port completes in the one event order of the lanes
        self.event_unit = UNIT_LANE if unit == UNIT_WALK else unit
        self.sink = bench.units[UNIT_LANE] if unit == UNIT_WALK else self

    def sample(self, t):
        dut = self.bench.dut
        valid = int(getattr(dut, f"{self.prefix}_valid").value)
        if not valid:
            check(self.offer is None, f"{self.prefix}: valid dropped before ready at cycle {t}")
            return None
        uop = {name: int(getattr(dut, f"{self.prefix}_{name}").value) for name in self.fields}
        for name in ("ctx", "skip", "wait_unit", "wait_count"):
            uop[name] = int(getattr(dut, f"{self.prefix}_{name}").value)
        if self.offer is None:
            self.offer = (t, uop)
        else:
            check(uop == self.offer[1], f"{self.prefix}: payload changed while waiting at cycle {t}")
        return uop

    def drive_ready(self, rng):
        # a key stream unit takes its next stream once the last one has ended
        if self.stream is not None:
            return False
        # the units of key switching draw only when they stall, so the other
        # tests keep their random streams
        if self.unit in (UNIT_AUTO, UNIT_PRNG, UNIT_LINK_TX) and self.ready_prob >= 1.0:
            return True
        ready = rng.random() < self.sink.ready_prob
        return ready

    def passing(self, uop):
        """Position in expected of the micro-operation taken.

        A limb-wise command may pass the key switch at the head at any point of
        its set-up or program, and its micro-operations are then pushed between
        two of the key switch's. So a micro-operation that differs from the key
        switch's next one here is matched with the first entry of another
        command behind it, which must be limb-wise.
        """
        head = self.expected[0][0]
        if head.cmd.opcode not in (OP_KSW, OP_AUTO):
            return 0
        want = self.expected[0][2]
        if all(uop[key] == value for key, value in want.items() if not key.startswith("_")):
            return 0
        for position, (result, _, _, shadow) in enumerate(self.expected):
            if result is head or shadow:
                continue
            if result.cmd.opcode in LIMB_WISE:
                return position
            break
        return 0

    def accept(self, t, uop):
        first_offer = self.offer[0]
        self.offer = None
        self.accepted += 1
        # micro-operations of a transform that may run behind its source's writer
        while self.expected and self.expected[0][3] and not self.bench.shadow_runs(self.expected[0][0]):
            self.expected.pop(0)
        check(self.expected, f"{self.prefix}: unexpected micro-operation {uop} at cycle {t}")
        result, index, want, _ = self.expected.pop(self.passing(uop))
        name = f"{self.prefix} uop {index} of command {result.index} (opcode {result.cmd.opcode:#x})"
        for key, value in want.items():
            if key.startswith("_"):
                continue
            check(uop[key] == value, f"{name}: {key} = {uop[key]:#x}, expected {value:#x}; got {uop}")

        # context of the command
        check(uop["ctx"] == result.ctx, f"{name}: context {uop['ctx']} != {result.ctx}")

        # wait: the done events of the same command and unit before the offer
        if uop["wait_unit"] != UNIT_NONE:
            seen = sum(1 for c in result.done_cycles.get(uop["wait_unit"], []) if c < first_offer)
            check(seen >= uop["wait_count"], f"{name}: offered at {first_offer} with {seen} done events, "
                                             f"wait_count {uop['wait_count']}")

        # skip: set when the context error, or the failure of the writer of its
        # source that it passed, came before the offer
        want_skip = first_offer >= self.bench.poisoned_from(result)
        check(uop["skip"] == int(want_skip), f"{name}: skip {uop['skip']}, error cycle "
                                             f"{result.error_cycle}, offered {first_offer}")

        if result.cmd.opcode in KSW_ENGINE:
            self.bench.ksw_taken.setdefault(self.unit, []).append((result, index, uop))
        result.unit_taken[self.event_unit] = result.unit_taken.get(self.event_unit, 0) + 1
        result.unit_offers.setdefault(self.event_unit, []).append(first_offer)
        result.offers.append(first_offer)
        if result.first_offer is None:
            result.first_offer = first_offer

        # A key stream produces one event per limb-digit. Limb-digit n waits
        # for window space, n < window + credits, unless the stream runs
        # skipped or its context aborts.
        if "_events" in want:
            self.stream = [result, uop["ctx"], want["_events"], 0, bool(uop["skip"]), uop["window"]]
            self.bench.waits_checked += uop["wait_unit"] != UNIT_NONE
            self.bench.skipped += uop["skip"]
            if result.error is not None and result.error[0] == index and not uop["skip"]:
                when = t + self.bench.rng.randint(1, 6)
                self.errors[when] = (uop["ctx"], result.error[1])
                result.error_cycle = when
            return

        # completion
        sink = self.sink
        low, high = (1, 2) if uop["skip"] else sink.delay
        done = max(sink.last_done + 1, t + self.bench.rng.randint(low, high))
        sink.last_done = done
        sink.dones[done] = uop["ctx"]
        sink.done_uops[done] = (result, uop)
        result.done_cycles.setdefault(self.event_unit, []).append(done)
        result.last_done = max(result.last_done, done)
        sink.outstanding.append(done)

        basis = self.unit == UNIT_CSR and uop["op"] == CSR_BASIS
        self.bench.waits_checked += uop["wait_unit"] != UNIT_NONE
        self.bench.skipped += uop["skip"]
        if (not basis and result.error is not None and result.error[0] == index
                and not uop["skip"]):
            when = self.bench.rng.randint(t + 1, done)
            while when in sink.errors:
                when += 1
            if when > done:
                when = done
                check(when not in sink.errors, "error slots exhausted")
            sink.errors[when] = (uop["ctx"], result.error[1])
            result.error_cycle = when

        if basis:
            self.bench.basis_accept(t, result, uop, done)

    def stream_event(self, t):
        result, ctx, left, produced, fast, window = self.stream
        aborted = self.bench.abort_seen(ctx)
        space = produced < window + result.credits
        if not (fast or aborted or space) or self.bench.rng.random() > 0.7:
            return None
        self.stream[2] -= 1
        self.stream[3] += 1
        result.done_cycles.setdefault(self.unit, []).append(t)
        result.last_done = max(result.last_done, t)
        if self.stream[2] == 0:
            self.stream = None
        return ctx

    def events(self, t):
        if self.stream is not None:
            err = self.errors.pop(t, None)
            return self.stream_event(t), err
        done = self.dones.pop(t, None)
        finished = self.done_uops.pop(t, None)
        if finished is not None and self.unit == UNIT_BCONV and finished[1]["op"] == BOP_IP:
            finished[0].credits += finished[1]["count"] * (2 if finished[1]["pair"] else 1)
        err = self.errors.pop(t, None)
        while self.outstanding and self.outstanding[0] <= t:
            self.outstanding.pop(0)
        return done, err

    def busy(self):
        return bool(self.outstanding) or self.stream is not None

# -----------------------------------------------------------------------------
# Expander engines
# -----------------------------------------------------------------------------


class EngineWatch:
    """Pushes of the walker, the conversion program and the key switch at the
    expander, one cycle late through the probes of the testbench.

    At most one engine pushes in a cycle. The program's last flag comes with
    exactly the last micro-operation of each conversion command, which must
    carry that command's context.
    """

    def __init__(self, bench):
        self.bench = bench
        self.pushes = 0              # program pushes of the command in progress
        self.done = 0                # conversion commands whose program ended
        self.walk_beside = []        # cycles of walker pushes while a program ran
        self.program_cycles = []     # cycles of program pushes

    def programs(self):
        return [r for r in self.bench.results if r.cmd.opcode in CONVERT_OPS and r.uops]

    def __call__(self, t):
        dut = self.bench.dut
        walk, program, ksw = int(dut.pushed_walk.value), int(dut.pushed_program.value), int(dut.pushed_ksw.value)
        units = int(dut.pushed_units.value)
        cycle = t - 1
        check(walk + program + ksw <= 1, f"walker {walk}, program {program} and key switch {ksw} pushed in "
                                         f"cycle {cycle}")
        check(units & (units - 1) == 0, f"pushes {units:#04x} to several units in cycle {cycle}")
        check(bool(units) == bool(walk or program or ksw), f"pushes {units:#04x} in cycle {cycle} without an "
                                                           f"engine")
        if walk and int(dut.program_busy.value):
            self.walk_beside.append(cycle)
        if int(dut.pushed_program_last.value):
            check(program, f"program last flag without a push in cycle {cycle}")
        if not program:
            return
        self.program_cycles.append(cycle)
        programs = self.programs()
        check(self.done < len(programs), f"program push in cycle {cycle} with no conversion left")
        result = programs[self.done]
        self.pushes += 1
        name = f"command {result.index} (opcode {result.cmd.opcode:#x})"
        check(result.ctx is not None and int(dut.pushed_program_ctx.value) == result.ctx,
              f"{name}: program push in cycle {cycle} with context {int(dut.pushed_program_ctx.value)}, "
              f"expected {result.ctx}")
        last = bool(int(dut.pushed_program_last.value))
        check(last == (self.pushes == len(result.uops)),
              f"{name}: last flag {int(last)} on program push {self.pushes} of {len(result.uops)}")
        if last:
            self.done += 1
            self.pushes = 0

    def finish(self):
        programs = self.programs()
        check(self.done == len(programs), f"{self.done} of {len(programs)} conversion programs ended")


# -----------------------------------------------------------------------------
# Bench
# -----------------------------------------------------------------------------


class Bench:
    def __init__(self, dut, cfg_sel, seed, log=None):
        self.dut = dut
        self.cfg_sel = cfg_sel
        self.cfg = CFGS[cfg_sel]
        self.rng = random.Random(seed)
        self.log = log
        self.t = 0
        self.waits_checked = 0        # micro-operations offered with a wait
        self.skipped = 0              # micro-operations offered skipped
        self.written = {}

        # ring
        self.cmd_base = 0x10000
        self.log_size = 4
        self.cpl_base = 0x80000
        self.enable = 1
        self.halt = 0
        self.resume = 0
        self.prod = 0
        self.desc_mem = {}
        self.cpl_mem = {}

        # commands
        self.model = None
        self.results = []
        self.submitted = 0
        self.batch = None             # submit at most this many ahead of RETIRED

        # descriptor channel
        self.drd_ready_prob = 1.0
        self.drd_latency = (2, 12)
        self.drd_requests = []        # [first index, beats, addr]
        self.drd_beats = {}           # cycle -> (addr, index)
        self.drd_last_beat = -1
        self.drd_fail = set()         # addresses that fail on their next read
        self.drd_outstanding = 0
        self.fetch_next = 0
        self.fetch_error_seen = False
        self.fetch_errors = []
        self.beat_arrival = {}        # descriptor index -> cycle of its beat

        # completion channel
        self.cwr_ready_prob = 1.0
        self.cwr_latency = (1, 8)
        self.cwr_done = {}            # cycle -> err
        self.cwr_last_done = -1
        self.cwr_fail = set()         # record numbers whose write fails
        self.records = 0
        self.records_done = 0
        self.retire_errors = 0
        self.expect_pulse = {}        # cycle -> (pulse, error)
        self.retired_at = {}          # cycle -> RETIRED from then on
        self.retired_seen = 0
        self.cpl_pending_error = []

        # units
        self.units = {u: Unit(self, u) for u in (UNIT_DMA_CT, UNIT_DMA_KEY, UNIT_LANE, UNIT_CSR, UNIT_BCONV,
                                                 UNIT_AUTO, UNIT_PRNG)}
        # The walked lane port draws its ready from a generator of its own, so
        # the random streams of the other units stay as they were.
        self.walk = Unit(self, UNIT_WALK)
        self.walk_rng = random.Random(seed * 31 + 7)

        # key records
        self.rrd_ready_prob = 1.0
        self.rrd_latency = (2, 20)
        self.rrd_expected = []        # results whose record is read next
        self.rrd_beats = {}           # cycle -> result
        self.rrd_last_beat = -1
        self.abort = 0
        self.abort_checks = 0
        self.set_info = [dict(valid=0, log_n=0, q_count=0, p_count=0, t=0) for _ in range(8)]
        self.set_updates = {}         # cycle -> [(set, info)]

        # tile link: link contexts opened, and the exchange events rp_link reports
        self.units[UNIT_LINK_TX] = Unit(self, UNIT_LINK_TX)
        self.link_enable = 0
        self.seq_base = 0
        self.seq_origin = 0           # RETIRED when ENABLE rose, i_0
        self.halt_at = None           # HALT_AT, or None while CTRL.HALT_AT is 0
        self.opens = []               # (cycle, result) of each open taken
        self.rx_dones = {}            # cycle -> ctx
        self.rx_errors = {}           # cycle -> (ctx, code)
        self.rx_last = -1
        self.rx_delay = (1, 12)

        # bookkeeping
        self.issues = []              # cycle of each issue, in order
        self.ctx_owner = {}
        self.max_in_flight = 0
        self.idle_history = []
        self.watch = []               # callables run each cycle
        self.halt_by_cycle = {}
        self.dma_hold_until = 0       # DMA reports traffic until this cycle
        self.leftover_ok = False
        self.ksw_pushes = []          # unit of each push of the key-switching sequencer
        self.ksw_taken = {}           # unit -> (result, index, uop) taken, in order
        self.programs_checked = 0     # key-switching programs through ProgramHazards

    # -------------------------------------------------------------------------
    # Set-up
    # -------------------------------------------------------------------------

    async def reset(self, cycles=5):
        dut = self.dut
        dut.rst_n.value = 0
        dut.cfg_sel.value = self.cfg_sel
        self.drive_idle()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        # IDLE needs HALT, which reset clears
        check(int(dut.st_idle.value) == 0, "STATUS.IDLE set in reset")
        self.model = Model(self.cfg)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    def drive_idle(self):
        self.written = {}
        values = dict(ring_enable=0, ring_halt=0, ring_resume=0, ring_cmd_base=0, ring_cmd_log_size=0,
                      ring_cmd_prod=0, ring_cpl_base=0, set_valid=0, set_log_n=0, set_q_count=0,
                      set_p_count=0, set_a_count=0, set_t=0, drd_ready=0, drd_data_valid=0, drd_data=0, drd_last=0,
                      drd_err=0, cwr_ready=0, cwr_done=0, cwr_err=0, ct_ready=0, key_ready=0,
                      lane_ready=0, walk_ready=0, csr_ready=0, bconv_ready=0, prng_ready=0, auto_ready=0, rrd_ready=0,
                      rrd_data_valid=0, rrd_data=0, rrd_last=0, rrd_err=0, done_valid=0, done_ctx=0, err_valid=0, err_ctx=0,
                      err_code=0, dma_idle=1, set_tiles=0, set_own_q_first=0, set_own_q_count=0,
                      set_own_p_first=0, set_own_p_count=0, set_q_share_max=0, set_p_share_max=0, link_tile=0,
                      link_tiles=0, link_enable=0, link_seq_base=0, link_halt_at_en=0, link_halt_at=0,
                      open_ready=1, link_ready=1)
        for name, value in values.items():
            getattr(self.dut, name).value = value

    def drive(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    # -------------------------------------------------------------------------
    # Commands
    # -------------------------------------------------------------------------

    def add(self, cmd, error=None, basis=("ok", 10, 1, 0, 0), key=None):
        result = self.model.run(cmd, error=error, basis=basis, key=key)
        result.credits = 0
        result.record_read = None
        if result.key is not None:
            self.rrd_expected.append(result)
        result.ctx = None
        result.first_offer = None
        result.last_done = -1
        result.offers = []
        result.unit_taken = {}
        result.unit_offers = {}
        result.done_cycles = {}
        result.error_cycle = None
        result.issue = None
        result.record_cycle = None
        result.free_cycle = None
        result.shadow_ran = None
        result.parent = None
        result.descriptor = cmd.encode(self.rng)
        result.open_cycle = None
        self.results.append(result)
        for index, (unit, uop) in enumerate(result.uops):
            self.port(result, unit).expected.append((result, index, uop, False))
        for index, (unit, uop) in enumerate(result.shadow or []):
            self.port(result, unit).expected.append((result, index, uop, True))
        return result

    def port(self, result, unit):
        """Lane work of a transform or element-wise command leaves through the walked lane queue."""
        if unit == UNIT_LANE and result.cmd.opcode in LIMB_WISE:
            return self.walk
        return self.units[unit]

    # -------------------------------------------------------------------------
    # Transforms behind transforms
    # -------------------------------------------------------------------------

    def held_transform(self, result):
        """A transform that issued to run, so a later transform may pass it."""
        if result.cmd.opcode not in (OP_NTT, OP_INTT):
            return False
        return bool(result.uops) or (result.shadow is not None and self.shadow_runs(result))

    def shadow_runs(self, result):
        """A poisoned in-place transform runs when it issued while exactly one
        transform that writes its source was in flight."""
        if result.shadow is None:
            return False
        if result.shadow_ran is None:
            check(result.issue is not None, f"command {result.index}: micro-operations of later "
                                            f"commands before it issued")
            src = result.cmd.src_a & 0x3F
            writers = [r for r in self.results[:result.index]
                       if src in r.handles_written and self.held_transform(r)
                       and (r.free_cycle is None or r.free_cycle >= result.issue)]
            result.shadow_ran = len(writers) == 1
            if result.shadow_ran:
                result.parent = writers[0]
                result.uops = result.shadow
                result.reads = result.shadow_reads
                result.writes = result.shadow_writes
        return result.shadow_ran

    def passes(self):
        """Conflicting transform pairs that overlapped, and poisoned transforms that ran."""
        ran = [r for r in self.results if r.uops and self.held_transform(r)]
        overlaps = sum(1 for i, a in enumerate(ran) for b in ran[i + 1:]
                       if conflict(a, b) and b.first_offer <= a.last_done)
        return overlaps, sum(1 for r in ran if r.shadow_ran)

    def poisoned_from(self, result):
        """First cycle at which the context's micro-operations are offered skipped."""
        never = float("inf")
        own = result.error_cycle + 1 if result.error_cycle is not None else never
        if not result.shadow_ran:
            return own
        parent = self.poisoned_from(result.parent)
        if parent == never:
            return own
        return min(own, max(parent + 1, result.issue + 1))

    def ring_entries(self):
        return 1 << max(4, min(16, self.log_size))

    def host_step(self):
        retired = self.records_done
        while (self.submitted < len(self.results) and
               self.submitted < retired + self.ring_entries() and
               (self.batch is None or self.submitted < retired + self.batch)):
            n = self.submitted
            slot = n % self.ring_entries()
            self.desc_mem[self.cmd_base + 64 * slot] = self.results[n].descriptor
            self.submitted += 1
        self.prod = self.submitted

    # -------------------------------------------------------------------------
    # Basis unit
    # -------------------------------------------------------------------------

    def basis_accept(self, t, result, uop, done):
        set_ = uop["set"]
        self.set_updates.setdefault(t + 1, []).append((set_, dict(valid=0, log_n=0, q_count=0,
                                                                   p_count=0, t=0, a_count=0)))
        outcome = result.basis
        unit = self.units[UNIT_CSR]
        if outcome[0] == "ok" and result.error is None:
            _, log_n, q_count, p_count, t_value = outcome[:5]
            a_count = outcome[5] if len(outcome) > 5 else 0
            part = outcome[6] if len(outcome) > 6 else {}
            self.set_updates.setdefault(done, []).append(
                (set_, dict(valid=1, log_n=log_n, q_count=q_count, p_count=p_count, t=t_value,
                            a_count=a_count, **part)))
        else:
            unit.errors[done] = (uop["ctx"], result.error[1])
            result.error_cycle = done

    # -------------------------------------------------------------------------
    # Context ownership
    # -------------------------------------------------------------------------

    def claim_ctx(self, result, t):
        owner = self.ctx_owner.get(result.ctx)
        if owner is not None and owner is not result:
            check(owner.free_cycle is not None and owner.free_cycle < t,
                  f"context {result.ctx} of command {result.index} still held by command {owner.index}")
        if result.cmd.opcode in CONVERT_OPS + (OP_KSW, OP_AUTO):
            check(result.ctx < CONV_CONTEXTS, f"conversion command {result.index} took context {result.ctx}, "
                                              f"which has no constant slots")
        self.ctx_owner[result.ctx] = result

    def free_ctx(self, ctx, t):
        """A context frees once its command has finished every micro-operation,
        and a transform that passed its source writer only after that writer."""
        owner = self.ctx_owner.get(ctx)
        check(owner is not None and owner.free_cycle is None, f"context {ctx} freed at cycle {t} while free")
        owner.free_cycle = t
        check(owner.last_done < t, f"context {ctx} of command {owner.index} freed at {t} before its last "
                                   f"done at {owner.last_done}")
        if owner.parent is not None:
            check(owner.parent.free_cycle is not None and owner.parent.free_cycle < t,
                  f"command {owner.index} freed at {t} before its source writer {owner.parent.index}")

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------

    def sample_and_drive(self):
        dut = self.dut
        t = int(dut.cycle.value)
        self.t = t
        rng = self.rng

        # status
        retired = int(dut.st_retired.value)
        self.retired_seen = self.retired_at.pop(t, self.retired_seen)
        check(retired == self.retired_seen, f"RETIRED {retired} at cycle {t}, expected {self.retired_seen} "
                                            f"from the acknowledged records")
        pulse = int(dut.st_retire_pulse.value)
        error = int(dut.st_retire_error.value)
        want = self.expect_pulse.pop(t, (0, 0))
        check((pulse, error) == want, f"retire pulse/error {(pulse, error)} at cycle {t}, expected {want}")
        in_flight = int(dut.st_in_flight.value)
        check(in_flight <= CONTEXTS, f"{in_flight} contexts in flight")
        self.max_in_flight = max(self.max_in_flight, in_flight)
        idle = int(dut.st_idle.value)
        self.idle_history.append(idle)
        fetch_error = int(dut.st_fetch_error.value)
        if fetch_error and not self.fetch_error_seen:
            index = int(dut.st_fetch_err_index.value)
            self.fetch_errors.append((t, index))
            self.fetch_next = index
            self.leftover_ok = True
        self.fetch_error_seen = bool(fetch_error)

        if int(dut.issued.value):
            self.issues.append(t - 1)
            n = len(self.issues) - 1
            check(n < len(self.results), f"issue of command {n} that was never produced")
            self.results[n].issue = t - 1
            self.results[n].ctx = int(dut.issued_ctx.value)
            self.claim_ctx(self.results[n], t - 1)
            # a rescale that reads a poisoned polynomial runs skipped from its issue
            if self.results[n].open is not None and self.results[n].open["failed"]:
                self.results[n].error_cycle = t - 1
            if self.halt_at is not None:
                check(n < self.halt_at, f"command {n} issued at or beyond HALT_AT {self.halt_at}")
            check(n < self.prod, f"command {n} issued beyond CMD_PROD")
            check(not self.halt_since(t - 1), f"command {n} issued while halted")

        if int(dut.freed.value):
            self.free_ctx(int(dut.freed_ctx.value), t - 1)

        for fn in self.watch:
            fn(t)
        if int(dut.pushed_ksw.value):
            self.ksw_pushes.append(int(dut.pushed_units.value).bit_length() - 1)

        self.descriptor_channel(t, rng)
        self.completion_channel(t, rng)
        self.record_channel(t, rng)
        self.check_abort(t)

        # units
        done_valid = done_ctx = err_valid = err_ctx = err_code = 0
        for unit_id, unit in self.units.items():
            uop = unit.sample(t)
            ready = unit.drive_ready(rng)
            self.drive(f"{unit.prefix}_ready", int(ready))
            if uop is not None and ready:
                unit.accept(t, uop)
            if unit_id == UNIT_LANE:
                uop = self.walk.sample(t)
                ready = self.walk.drive_ready(self.walk_rng)
                self.drive("walk_ready", int(ready))
                if uop is not None and ready:
                    self.walk.accept(t, uop)
            done, err = unit.events(t)
            if done is not None:
                done_valid |= 1 << unit_id
                done_ctx |= done << (CTX_W * unit_id)
            if err is not None:
                err_valid |= 1 << unit_id
                err_ctx |= err[0] << (CTX_W * unit_id)
                err_code |= err[1] << (3 * unit_id)
        done, err = self.link_channel(t)
        if done is not None:
            done_valid |= 1 << UNIT_LINK_RX
            done_ctx |= done << (CTX_W * UNIT_LINK_RX)
        if err is not None:
            err_valid |= 1 << UNIT_LINK_RX
            err_ctx |= err[0] << (CTX_W * UNIT_LINK_RX)
            err_code |= err[1] << (3 * UNIT_LINK_RX)
        self.drive("done_valid", done_valid)
        self.drive("done_ctx", done_ctx)
        self.drive("err_valid", err_valid)
        self.drive("err_ctx", err_ctx)
        self.drive("err_code", err_code)
        self.drive("dma_idle", int(not (self.units[UNIT_DMA_CT].busy() or self.units[UNIT_DMA_KEY].busy()
                                        or t < self.dma_hold_until or self.rrd_beats)))

        # parameter sets
        for set_, info in self.set_updates.pop(t, []):
            if os.environ.get("KSW_DEBUG"):
                print("DEBUG set", t, cocotb.utils.get_sim_time("ns"), set_, info)
            self.set_info[set_] = info
        self.drive("set_valid", sum(s["valid"] << i for i, s in enumerate(self.set_info)))
        self.drive("set_log_n", sum(s["log_n"] << (5 * i) for i, s in enumerate(self.set_info)))
        self.drive("set_q_count", sum(s["q_count"] << (8 * i) for i, s in enumerate(self.set_info)))
        self.drive("set_p_count", sum(s["p_count"] << (8 * i) for i, s in enumerate(self.set_info)))
        self.drive("set_a_count", sum(s.get("a_count", 0) << (8 * i) for i, s in enumerate(self.set_info)))
        self.drive("set_t", sum(s["t"] << (64 * i) for i, s in enumerate(self.set_info)))
        for name in PART_FIELDS:
            default = 1 if name == "tiles" else 0
            self.drive(f"set_{name}", sum(s.get(name, default) << (7 * i) for i, s in enumerate(self.set_info)))
        # n counts from RETIRED as ENABLE rises
        if self.link_enable and not self.written.get("link_enable"):
            self.seq_origin = self.retired_seen
        self.drive("link_enable", self.link_enable)
        self.drive("link_seq_base", self.seq_base)
        self.drive("link_halt_at_en", int(self.halt_at is not None))
        self.drive("link_halt_at", self.halt_at or 0)

        # host and ring
        self.host_step()
        self.drive("ring_enable", self.enable)
        self.drive("ring_halt", self.halt)
        self.drive("ring_resume", self.resume)
        self.resume = 0
        self.drive("ring_cmd_base", self.cmd_base)
        self.drive("ring_cmd_log_size", self.log_size)
        self.drive("ring_cmd_prod", self.prod)
        self.drive("ring_cpl_base", self.cpl_base)
        self.halt_by_cycle[t] = self.halt

    # -------------------------------------------------------------------------
    # Tile link
    # -------------------------------------------------------------------------

    def seq_of(self, index):
        return (self.seq_base + index - self.seq_origin) & 0xFFFF

    @staticmethod
    def tag_of(descriptor):
        tag = 0
        for half in range(32):
            tag ^= int.from_bytes(descriptor[2 * half:2 * half + 2], "little")
        return tag

    def link_channel(self, t):
        """Opens in issue order with the fields of the model, and the exchange
        events of each: one per exchange in order, the last after any error."""
        dut = self.dut
        if int(dut.open_valid.value):
            ctx = int(dut.open_ctx.value)
            result = self.ctx_owner.get(ctx)
            check(result is not None and result.open is not None and result.free_cycle is None,
                  f"open of context {ctx} at cycle {t} without a command that exchanges")
            check(all(prior.open_cycle is not None for _, prior in self.opens[-1:]) and result.open_cycle is None,
                  f"second open of command {result.index}")
            result.open_cycle = t
            self.opens.append((t, result))
            got = {name: int(getattr(dut, f"open_{name}").value) for name in result.open}
            check(got == result.open, f"open of command {result.index}: {got}, expected {result.open}")
            seq = self.seq_of(result.index)
            tag = self.tag_of(result.descriptor)
            check(int(dut.open_seq.value) == seq and int(dut.open_tag.value) == tag,
                  f"open of command {result.index}: n {int(dut.open_seq.value):#x} tag "
                  f"{int(dut.open_tag.value):#x}, expected {seq:#x} {tag:#x}")
            when = max(self.rx_last, t)
            for x in range(result.open["xchgs"]):
                when = when + self.rng.randint(*self.rx_delay)
                if result.link_error is not None and x == result.open["xchgs"] - 1:
                    self.rx_errors[when - 1] = (ctx, result.link_error)
                    result.error_cycle = when - 1
                self.rx_dones[when] = ctx
                result.done_cycles.setdefault(UNIT_LINK_RX, []).append(when)
                result.last_done = max(result.last_done, when)
            self.rx_last = when
        return self.rx_dones.pop(t, None), self.rx_errors.pop(t, None)

    def halt_since(self, cycle):
        # halt driven in cycle c is seen by the issue decision of cycle c
        return self.halt_by_cycle.get(cycle, 0) == 1

    # -------------------------------------------------------------------------
    # Descriptor reads
    # -------------------------------------------------------------------------

    def descriptor_channel(self, t, rng):
        dut = self.dut
        valid = int(dut.drd_valid.value)
        check(int(dut.drd_data_ready.value) == 1, "descriptor data_ready low")
        ready = rng.random() < self.drd_ready_prob
        self.drive("drd_ready", int(ready))
        if valid and ready:
            addr = int(dut.drd_addr.value)
            beats = int(dut.drd_beats.value)
            entries = self.ring_entries()
            first = self.fetch_next
            leftover = self.leftover_ok and addr != self.cmd_base + 64 * (first % entries)
            self.leftover_ok = False
            if leftover:
                first = None
            check(1 <= beats <= 16, f"descriptor read of {beats} beats")
        if valid and ready and first is not None:
            check(addr == self.cmd_base + 64 * (first % entries),
                  f"descriptor read at {addr:#x}, expected index {first} at "
                  f"{self.cmd_base + 64 * (first % entries):#x}")
            check((addr % 4096) + 64 * beats <= 4096, f"descriptor read crosses 4 KiB at {addr:#x}")
            check((first % entries) + beats <= entries, "descriptor read passes the ring end")
            check(first + beats <= self.prod, f"descriptor read past CMD_PROD {self.prod}")
            check(self.halt_at is None or first + beats <= self.halt_at,
                  f"descriptor read of {first}..{first + beats - 1} past HALT_AT {self.halt_at}")
            check(first + beats <= self.records_done + AHEAD,
                  f"descriptors {first}..{first + beats - 1} more than {AHEAD} ahead of RETIRED "
                  f"{self.records_done}")
            self.fetch_next += beats
        if valid and ready:
            when = max(self.drd_last_beat + 1, t + rng.randint(*self.drd_latency))
            for beat in range(beats):
                index = None if first is None else first + beat
                self.drd_beats[when + beat] = (addr + 64 * beat, index, beat == beats - 1)
            self.drd_last_beat = when + beats - 1
            self.drd_outstanding += beats
        beat = self.drd_beats.pop(t, None)
        if beat is not None:
            addr, index, last = beat
            data = self.desc_mem.get(addr, bytes(64))
            err = addr in self.drd_fail
            if err:
                self.drd_fail.discard(addr)
                data = bytes(rng.getrandbits(8) for _ in range(64))
            self.drive("drd_data_valid", 1)
            self.drive("drd_data", int.from_bytes(data, "little"))
            self.drive("drd_last", int(last))
            self.drive("drd_err", int(err))
            if index is not None:
                self.beat_arrival.setdefault(index, t)
            self.drd_outstanding -= 1
        else:
            self.drive("drd_data_valid", 0)
            self.drive("drd_err", 0)
            self.drive("drd_last", 0)

    # -------------------------------------------------------------------------
    # Key records and aborts
    # -------------------------------------------------------------------------

    def record_channel(self, t, rng):
        dut = self.dut
        valid = int(dut.rrd_valid.value)
        ready = self.rrd_ready_prob >= 1.0 or rng.random() < self.rrd_ready_prob
        self.drive("rrd_ready", int(ready))
        if valid:
            check(int(dut.rrd_data_ready.value) == 1, "record data_ready low")
        if valid and ready:
            addr = int(dut.rrd_addr.value)
            check(self.rrd_expected, f"key record read at {addr:#x} at cycle {t}, none expected")
            result = self.rrd_expected.pop(0)
            check(addr == result.cmd.addr, f"command {result.index}: record read at {addr:#x}, "
                                           f"expected {result.cmd.addr:#x}")
            check(int(dut.rrd_beats.value) == 1, f"record read of {int(dut.rrd_beats.value)} beats")
            check(result.issue is not None, f"command {result.index}: record read before issue")
            result.record_read = t
            when = max(self.rrd_last_beat + 1, t + self.rng.randint(*self.rrd_latency))
            self.rrd_last_beat = when
            self.rrd_beats[when] = result
        result = self.rrd_beats.pop(t, None)
        if result is not None:
            self.drive("rrd_data_valid", 1)
            self.drive("rrd_data", int.from_bytes(result.key.encode(), "little"))
            self.drive("rrd_last", 1)
            self.drive("rrd_err", int(result.key.err))
            result.record_cycle_in = t
        else:
            self.drive("rrd_data_valid", 0)
            self.drive("rrd_last", 0)
            self.drive("rrd_err", 0)

    def abort_seen(self, ctx):
        return bool((self.abort >> ctx) & 1)

    def check_abort(self, t):
        """ctx_abort: set from the cycle after a unit error of the context
        until it frees, never for a context whose command retires OK."""
        self.abort = int(self.dut.ctx_abort.value)
        for ctx in range(8):
            owner = self.ctx_owner.get(ctx)
            if owner is None or owner.free_cycle is not None:
                continue
            bit = self.abort_seen(ctx)
            if owner.status == ST_OK:
                check(not bit, f"ctx_abort of context {ctx} (command {owner.index}, OK) at cycle {t}")
            elif owner.error_cycle is not None and t > owner.error_cycle:
                check(bit, f"ctx_abort of context {ctx} low after the error of command {owner.index} "
                           f"at {owner.error_cycle}, cycle {t}")
                self.abort_checks += 1

    # -------------------------------------------------------------------------
    # Completion writes
    # -------------------------------------------------------------------------

    def completion_channel(self, t, rng):
        dut = self.dut
        valid = int(dut.cwr_valid.value)
        ready = rng.random() < self.cwr_ready_prob
        self.drive("cwr_ready", int(ready))
        if valid and ready:
            self.check_record(t)
        err = self.cwr_done.pop(t, None)
        if err is not None:
            self.drive("cwr_done", 1)
            self.drive("cwr_err", int(err))
            status_error = self.cpl_pending_error.pop(0)
            self.records_done += 1
            self.retired_at[t + RETIRE_LAG] = self.records_done
            self.expect_pulse[t + RETIRE_LAG] = (1, int(status_error or err))
        else:
            self.drive("cwr_done", 0)
            self.drive("cwr_err", 0)

    def check_record(self, t):
        dut = self.dut
        n = self.records
        check(n < len(self.results), f"completion record {n} for a command never produced")
        result = self.results[n]
        addr = int(dut.cwr_addr.value)
        strb = int(dut.cwr_strb.value)
        data = int(dut.cwr_data.value).to_bytes(64, "little")
        want = self.cpl_base + 16 * (n % self.ring_entries())
        check(addr == want & ~63, f"record {n} at {addr:#x}, expected beat of {want:#x}")
        offset = want % 64
        check(strb == 0xFFFF << offset, f"record {n} strobes {strb:#x}, offset {offset}")
        seq, opcode, status, detail, dst, start, retire = struct.unpack_from("<IBBBBII", data, offset)
        check(seq == n, f"record sequence {seq}, expected {n}")
        check(opcode == result.cmd.opcode & 0xFF, f"record {n} opcode {opcode:#x}")
        check(status == result.status, f"record {n} (opcode {opcode:#x}) status {status}, expected "
                                       f"{result.status}, detail {detail}")
        check(detail == result.detail, f"record {n} (opcode {opcode:#x}) detail {detail}, expected "
                                       f"{result.detail}")
        check(dst == result.record_dst, f"record {n} dst {dst}, expected {result.record_dst}")
        check(result.issue is not None and start == result.issue & 0xFFFFFFFF,
              f"record {n} start cycle {start}, issue seen at {result.issue}")
        check(start <= retire <= t, f"record {n} retire cycle {retire}, start {start}, written {t}")
        check(result.last_done < retire, f"record {n} retired at {retire} before its last done "
                                         f"{result.last_done}")
        check(all(r.record_cycle is not None for r in self.results[:n]), "records out of order")
        result.record_cycle = t
        self.cpl_mem[want] = data[offset:offset + 16]
        self.records += 1
        err = n in self.cwr_fail
        done = max(self.cwr_last_done + 1, t + self.rng.randint(*self.cwr_latency))
        self.cwr_last_done = done
        self.cwr_done[done] = err
        self.cpl_pending_error.append(result.status != ST_OK)

    # -------------------------------------------------------------------------
    # Running
    # -------------------------------------------------------------------------

    async def cycle(self):
        await FallingEdge(self.dut.clk)
        self.sample_and_drive()

    async def run(self, until=None, timeout=20000):
        """Run until every command produced has retired (or until() holds)."""
        start = self.t
        while True:
            await self.cycle()
            if until is not None:
                if until():
                    return
            elif self.records_done == len(self.results) and self.submitted == len(self.results):
                return
            check(self.t - start < timeout, f"timeout after {timeout} cycles: retired "
                                            f"{self.records_done} of {len(self.results)}, "
                                            f"in flight {int(self.dut.st_in_flight.value)}")

    async def idle_cycles(self, count):
        for _ in range(count):
            await self.cycle()

    # -------------------------------------------------------------------------
    # Final checks
    # -------------------------------------------------------------------------

    def finish(self):
        for unit in list(self.units.values()) + [self.walk]:
            unit.expected = [e for e in unit.expected if not (e[3] and not self.shadow_runs(e[0]))]
            check(not unit.expected, f"{unit.prefix}: {len(unit.expected)} micro-operations never "
                                     f"dispatched, first of command {unit.expected[0][0].index}"
                  if unit.expected else "")
        ran = [r for r in self.results if r.uops]
        for b in ran:
            check(b.issue is not None, f"command {b.index} never issued")
            # skipped micro-operations complete too, a key stream with all its events
            done = sum(len(cycles) for cycles in b.done_cycles.values())
            events = sum(uop.get("_events", 1) for _, uop in b.uops)
            events += b.open["xchgs"] if b.open is not None else 0
            check(done == events, f"command {b.index}: {done} of {events} events completed")
        check(not self.rrd_expected, f"{len(self.rrd_expected)} key records never read")
        # Ordering between commands that both ran. A transform may follow a
        # conflicting transform in queue order; behind the writer of its source
        # only in place.
        for i, a in enumerate(ran):
            for b in ran[i + 1:]:
                if not conflict(a, b):
                    continue
                name = (f"command {b.index} (opcode {b.cmd.opcode:#x}) started at {b.first_offer} before "
                        f"conflicting command {a.index} (opcode {a.cmd.opcode:#x})")
                if self.held_transform(a) and self.held_transform(b):
                    check(b.first_offer > max(a.offers), f"{name} was offered")
                    if b.first_offer <= a.last_done and (a.handles_written & b.handles_read):
                        check(b.cmd.dst & 0x3F == b.cmd.src_a & 0x3F,
                              f"{name} finished, reading its result out of place")
                else:
                    check(b.first_offer > a.last_done, f"{name} finished at {a.last_done}")
        # fences
        for fence in (r for r in self.results if r.is_fence and r.status == ST_OK):
            before = [r for r in ran if r.index < fence.index]
            after = [r for r in self.results if r.index > fence.index and r.issue is not None]
            for a in before:
                check(fence.issue > a.last_done, f"fence {fence.index} issued before command {a.index} ended")
            for a in self.results[:fence.index]:
                check(a.record_cycle is not None and a.record_cycle < fence.issue,
                      f"fence {fence.index} issued before command {a.index} retired")
            for b in after:
                check(b.issue > fence.issue, f"command {b.index} issued before fence {fence.index}")
        # issue order and record match
        check(self.issues == sorted(self.issues), "issues out of order")
        self.check_programs()

    def check_programs(self):
        """Every key-switching program, in the push order of the sequencer, through ProgramHazards.

        The n-th push of the sequencer to a unit is the n-th micro-operation of
        a key-switching command that the unit took, because each queue is in
        order and only the sequencer pushes the work of those commands."""
        taken = {unit: list(uops) for unit, uops in self.ksw_taken.items()}
        programs = {}
        for unit in self.ksw_pushes:
            check(taken.get(unit), f"key-switching push to unit {unit} that the unit never took")
            result, index, uop = taken[unit].pop(0)
            programs.setdefault(result.index, (result, []))[1].append((unit, dict(uop, _index=index)))
        left = {unit: len(uops) for unit, uops in taken.items() if uops}
        check(not left, f"key-switching micro-operations taken without a push: {left}")
        for result, uops in programs.values():
            if result.cmd.opcode not in KEYSWITCH_OPS:
                continue
            check(len(uops) == len(result.uops), f"command {result.index}: {len(uops)} pushes, "
                                                 f"{len(result.uops)} micro-operations")
            decomposed = result.key is not None and result.key.beta != 0
            hazards = ProgramHazards(self.cfg, uops, result.reads, result.writes,
                                     conversion_reads_first=not decomposed)
            check(not hazards.problems, f"command {result.index} (opcode {result.cmd.opcode:#x}): "
                                        f"{'; '.join(hazards.problems)}")
            self.programs_checked += 1
