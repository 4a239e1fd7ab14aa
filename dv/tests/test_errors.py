# =============================================================================
# test_errors.py : error-heavy random command streams against the model
# =============================================================================

import copy
import random
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles

import rp_asm
import rp_hoist
import rp_ksw
import rp_model as rm
import rp_tables as rt
from rp_env import DECERR, SLVERR, Env, TestFailure
from test_top import LONG, StreamGenerator, load_image, small_log_n, store_line

# -----------------------------------------------------------------------------
# Shares every seed must draw
# -----------------------------------------------------------------------------

MIN_SHARE   = {rm.INVALID: 0.20, rm.POISONED: 0.12, rm.MEM_ERROR: 0.06}
MIN_REASON  = 3
MIN_EVENTS  = {"load error": 3, "store error": 2, "table error": 2, "lost record": 2,
               "fetch error": 2, "resume under halt": 1, "halt": 1, "reset": 1}
MIN_IRQ     = 2

# DNUM and WINDOW need the key-switching units; only the keyed seeds draw them
UNREACHABLE = {rm.INV_DNUM, rm.INV_WINDOW}
# EXP needs a set with an auxiliary base; only the integer seeds have one
INTEGER_ONLY = {rm.INV_EXP}
INTEGER_EVENTS = {"modup int ok": 3, "tqscale int ok": 3, "int table error": 2}
AUX_PRIMES = 3
INT_TABLES = 0x00C0_0000
KEYED_EVENTS = {"key error": 3, "keyed ok": 4}
HOISTED_EVENTS = {"hoist ok": 3, "hrot ok": 5, "hoist error": 1, "hrot error": 1}
KEY_AREA    = 0x4000_0000
KEY_ALIGN   = 0x10000
SCALE_REASONS = {rm.INV_HANDLE, rm.INV_SHAPE, rm.INV_LEVEL, rm.INV_ALIGN, rm.INV_REGION, rm.INV_OVERLAP}

RING_LOG    = 8
DATA_T      = 257
VICTIM_SETS = range(4, 8)
SPARE       = range(48, 64)
TABLE_SPARE = 0x0080_0000
RING_AREA   = (0x0001_0000, 0x0003_0000)


def reachable_reasons(cfg, keyed=False, integer=False):
    reasons = [code for code in range(1, len(rm.DETAIL_NAMES))
               if (keyed or code not in UNREACHABLE) and (integer or code not in INTEGER_ONLY)]
    if cfg.has_rescale:
        reasons.remove(rm.INV_BUILD)
    return reasons


# -----------------------------------------------------------------------------
# Model and environment
# -----------------------------------------------------------------------------

class TrackingModel(rm.Model):
    """The reference model, noting lost records and which command stored where."""

    def reset(self, forget_scratchpad=True):
        super().reset(forget_scratchpad)
        self.store_log = []
        self.untouched = []

    def execute(self, descriptor):
        fields = rp_asm.decode(descriptor)
        source = self.handles[fields["src_a"] & 0x3F]
        first = len(self.store_ranges)
        result = super().execute(descriptor)
        for addr, size in self.store_ranges[first:]:
            self.store_log.append((self.retired, addr, size))
        # a store that fails before its traffic must leave its target as it was
        if fields["opcode"] == 0x03 and result[0] in (rm.INVALID, rm.POISONED):
            size = source.polys * source.limbs * (1 << source.log_n) * self.cfg.word_bytes if source else 4096
            self.untouched.append((fields["addr"] & ~0x3F, size))
        return result

    def advance(self):
        first = len(self.records)
        super().advance()
        for record in self.records[first:]:
            record["lost"] = self.ct.write_error(self.record_addr(record["seq"]), 16)


class ErrorEnv(Env):
    def __init__(self, dut, seed, keyed=False):
        super().__init__(dut, seed)
        self.model = TrackingModel(self.cfg_sel)
        self.kept_ranges = []
        self.earlier_records = []

    async def cycles(self, count):
        await ClockCycles(self.dut.clk_i, count)

    def remove_error(self, port, kind, start, length):
        memories = (self.ct_mem, self.model.ct) if port == "ct" else (self.key_mem, self.model.key)
        for memory in memories:
            ranges = memory.read_errors if kind == "read" else memory.write_errors
            ranges.remove((start, start + length))

    def clear_ring_errors(self):
        low, high = RING_AREA
        for memory in (self.ct_mem, self.model.ct):
            for ranges in (memory.read_errors, memory.write_errors):
                ranges[:] = [r for r in ranges if not (low <= r[0] < high)]

    def check_records(self, upto=None):
        """Captured records against the model's, skipping records lost to a write error."""
        expected = [r for r in self.model.records if not r["lost"]]
        if upto is not None:
            expected = [r for r in expected if r["seq"] < upto]
        observed = [r for r in self.captured if "bad_strobe" not in r]
        if upto is not None:
            observed = [r for r in observed if (r["seq"] - upto) & 0x80000000]
        problems = [f"record write at 0x{r['addr']:x} with partial strobe 0x{r['bad_strobe']:x}"
                    for r in self.captured if "bad_strobe" in r]
        for position in range(self.checked, max(len(expected), len(observed))):
            if position >= len(observed):
                problems.append(f"record #{expected[position]['seq']} missing")
                break
            if position >= len(expected):
                problems.append(f"unexpected record {rm.record_text(observed[position])}")
                break
            want, got = expected[position], observed[position]
            if any(want[key] != got[key] for key in ("seq", "opcode", "status", "detail", "dst")):
                problems.append(
                    f"record #{want['seq']}: expected {rm.record_text(want)} op 0x{want['opcode']:02x}, "
                    f"observed {rm.record_text(got)} op 0x{got['opcode']:02x}\n"
                    + self.context(want["seq"]))
                break
            if got["addr"] != self.model.record_addr(want["seq"]):
                problems.append(f"record #{want['seq']} written at 0x{got['addr']:x}, expected "
                                f"0x{self.model.record_addr(want['seq']):x}")
                break
            if (got["retire"] - got["start"]) & 0xFFFFFFFF >= 1 << 24:
                problems.append(f"record #{want['seq']} retires at {got['retire']} before its start "
                                f"{got['start']}")
                break
        if not problems:
            self.checked = len(expected)
        return problems

    def check_memory(self, ranges=None):
        if ranges is None:
            ranges = self.kept_ranges + self.model.store_ranges + self.model.untouched
        return super().check_memory(ranges)


# -----------------------------------------------------------------------------
# Stream generator
# -----------------------------------------------------------------------------

def cmd(line, arms=()):
    return ("cmd", line, list(arms))


class ErrorStream(StreamGenerator):
    """Units of commands that fail on purpose, with their poisoned dependents."""

    def __init__(self, env, seed, sizes, keyed=False, hoisted=False, integer=False):
        super().__init__(env, seed, sizes)
        self.keyed = keyed
        self.hoisted = hoisted
        self.integer = integer
        self.int_tables = {}
        self.next_int_table = INT_TABLES
        self.reasons = reachable_reasons(env.cfg, keyed, integer)
        self.drawn = Counter()
        self.bad_tables = []
        self.next_table = TABLE_SPARE
        self.misses = Counter()
        # every reason and memory error is owed a few times, the rest of the stream is drawn freely
        self.owed = [("reason", reason) for reason in self.reasons for _ in range(MIN_REASON + 1)]
        self.owed += [("memory", kind) for kind, times in (("load", 4), ("store", 4), ("table", 3),
                                                            ("records", 3), ("fetch", 3)) for _ in range(times)]
        if keyed:
            self.owed += [("keyed", "ok")] * 8 + [("memory", "key")] * 4
            self.keys = KeyRing(env, seed)
        if hoisted:
            self.owed += ([("hoisted", "ok")] * 5 + [("hoisted", "hoist error")] * 2 + [("hoisted", "hrot error")] * 2
                          + [("hoisted", "invalid")] * 4)
        if integer:
            self.owed += [("integer", "ok")] * 5 + [("integer", "table error")] * 3
            if keyed:
                self.owed += [("integer", "after ksw")] * 2
        self.rng.shuffle(self.owed)

    # -------------------------------------------------------------------------
    # Helpers
    # -------------------------------------------------------------------------

    def table_address(self):
        addr = self.next_table
        self.next_table += rt.TBL_WORDS * 8
        return addr

    def put_bad_tables(self):
        cfg = self.cfg
        headers = [rt.header_word(cfg.log_n_max + 1, 1, 0), rt.header_word(9, 1, 0),
                   rt.header_word(10, 0, 0), rt.header_word(10, cfg.limbs_max - 6, 7)]
        for header in headers:
            addr = self.table_address()
            self.env.poke("key", addr, rt.table_bytes([header]))
            self.bad_tables.append(addr)

    def handle(self, number):
        return self.env.model.handles[number]

    def poisoned(self, number):
        handle = self.handle(number)
        return handle is not None and any(handle.poison[:handle.polys])

    def resident(self, predicate=lambda h: True):
        return self._handles(predicate)

    def on_resident_set(self, numbers):
        """Handles whose set is still resident, because a failed basis on a victim set leaves stale ones."""
        sets = self.env.model.sets
        return [n for n in numbers if sets[self.handle(n).set] is not None]

    def destination(self):
        """A fresh handle number, or now and then a live one that the failure poisons."""
        handles = self.resident()
        if handles and self.rng.random() < 0.4:
            return self.rng.choice(handles)
        return self._new_handle()

    def spare(self):
        return self.rng.choice(SPARE)

    def data_set(self):
        return self.rng.randrange(len(self.sizes))

    def fresh_image(self, number, level, polys, p_flag):
        params = self.env.params[number]
        image = self.env.random_image(params, level, polys, p_flag)
        size = polys * len(image[0]) * params.n * self.cfg.word_bytes
        addr = self.env.allocate(size)
        self.env.put_image(addr, image)
        return addr, size

    def partner(self, number, same_polys=False):
        source = self.handle(number)
        options = [n for n in self.resident(lambda h: h.shape() == source.shape() and h.eval == source.eval
                                            and (not same_polys or h.polys == source.polys))]
        return self.rng.choice(options) if options else number

    # -------------------------------------------------------------------------
    # Units
    # -------------------------------------------------------------------------

    def unit(self, remaining):
        urgency = 1.5 * len(self.owed) / max(remaining, 1)
        if len(self.resident()) >= 2 and self.owed and self.rng.random() < urgency:
            kind, what = self.owed.pop()
            if kind == "reason":
                yield from self.invalid_unit(what)
            elif kind == "keyed":
                yield from self.keyed_unit()
            elif kind == "hoisted":
                yield from self.hoisted_unit(what)
            elif kind == "integer":
                yield from self.integer_unit(what)
            else:
                yield from self.memory_error(what)
            return
        if self.keyed and self.rng.random() < 0.15:
            yield from self.keyed_unit()
            return
        if self.hoisted and self.rng.random() < 0.12:
            yield from self.hoisted_unit(self.rng.choice(["ok", "ok", "invalid", "hoist error", "hrot error"]))
            return
        if self.integer and self.rng.random() < 0.12:
            yield from self.integer_unit(self.rng.choice(["ok", "ok", "table error"]
                                                         + (["after ksw"] if self.keyed else [])))
            return
        roll = self.rng.random()
        if roll < 0.2 or len(self.resident()) < 2:
            yield cmd(self.next())
        elif roll < 0.62:
            yield from self.invalid_unit()
        elif roll < 0.74:
            yield from self.chain()
        elif roll < 0.94:
            yield from self.memory_error()
        else:
            yield from self.heal()

    def invalid_unit(self, reason=None):
        rng = self.rng
        if reason is None and rng.random() < 0.1:
            number = rng.choice(self.resident())
            name = rng.choice(["ksw", "auto"])
            yield cmd(f"{name} h{self.destination()} h{number} k=3")
            return
        if reason is None:
            reason = rng.choice(self.reasons)
        if self.keyed and (reason in UNREACHABLE or reason in (rm.INV_LEVEL, rm.INV_AUTO_K)
                           and rng.random() < 0.5):
            yield from self.keyed_invalid(reason)
            return
        line, target = self.invalid_line(reason)
        if line is None:
            reason = rm.INV_OPCODE
            line, target = self.invalid_line(reason)
        self.drawn[reason] += 1
        yield cmd(line)
        record = self.env.model.records[-1] if self.env.model.records else None
        if record is not None and record["text"] == rp_asm.disassemble(rp_asm.assemble_bytes(line)) and (
                record["status"], record["detail"]) != (rm.INVALID, reason):
            self.misses[f"{rm.DETAIL_NAMES[reason]} gave {rm.record_text(record)}"] += 1
        if target is not None and self.poisoned(target) and target in self.live and rng.random() < 0.6:
            yield from self.chain(target)

    def invalid_line(self, reason):
        """A command that fails with reason, and the live handle it poisons (or None)."""
        env, cfg, rng = self.env, self.cfg, self.rng
        model = env.model
        handles = self.resident()
        any_handle = rng.choice(handles) if handles else None
        dst = self.destination()

        if reason in SCALE_REASONS and (reason == rm.INV_OVERLAP or rng.random() < 0.35):
            line = self.scale_invalid_line(reason, handles, dst)
            if line is not None:
                return line, dst

        if reason == rm.INV_EXP:
            plain = [n for n in self.on_resident_set(handles) if not self.handle(n).p_flag
                     and model.sets[self.handle(n).set].a_count]
            if not plain:
                return None, None
            number = rng.choice(plain)
            e = rng.choice([0, 1, 15, 33, 64, 255])
            table, _ = self.int_table(self.handle(number).set, "modup", self.handle(number).level)
            return f"modup h{dst} h{number} row=0 tbl=0x{table:x} int e={e}", dst

        if reason == rm.INV_OPCODE:
            if self.integer and rng.random() < 0.3:
                # the int flag on an opcode without an int form
                number = rng.choice(handles) if handles else 1
                return f"{rng.choice(['moddown', 'rescale', 'ntt', 'add'])} h{dst} h{number} h{number} int", None
            opcode = rng.choice([0x00, 0x11, 0x1F, 0x80, 0xFF])
            return f"raw op=0x{opcode:02x} dst={rng.randrange(64)} a={rng.randrange(64)}", None

        if reason == rm.INV_HANDLE:
            choice = rng.randrange(5) if handles else rng.randrange(2)
            if choice == 0:
                return f"ntt h{self.spare()}", None
            if choice == 1:
                return f"store h{self.spare()} 0x{env.allocate(64):x}", None
            if choice == 2:
                return f"add h{any_handle} h{any_handle} h{self.spare()}", any_handle
            if choice == 3:
                return f"ksw h{any_handle} h{self.spare()}", any_handle
            name = "intt" if self.handle(any_handle).eval else "ntt"
            return f"{name} h{self.spare()} h{any_handle}", None

        if reason == rm.INV_SET:
            free = [s for s in range(cfg.sets) if model.sets[s] is None]
            if free and rng.random() < 0.5:
                addr, _ = self.fresh_image(self.data_set(), 1, 1, False)
                return f"load h{dst} 0x{addr:x} set={rng.choice(free)} level=1 row=0", dst
            return f"basis {rng.choice(VICTIM_SETS)} tbl=0x{rng.choice(self.bad_tables):x}", None

        if reason == rm.INV_LEVEL:
            number = self.data_set()
            state = model.sets[number]
            addr, _ = self.fresh_image(number, 1, 1, False)
            level, polys = rng.choice([(0, 1), (state.q_count + 1, 1), (state.q_count + 7, 2), (1, 0)])
            return f"load h{dst} 0x{addr:x} set={number} level={level} polys={polys} row=0", dst

        if reason == rm.INV_REGION:
            choice = rng.randrange(3) if handles else 0
            if choice == 0:
                number = self.data_set()
                state = model.sets[number]
                addr, _ = self.fresh_image(number, 1, 1, False)
                size = cfg.rows_per_limb(state.log_n)
                row = cfg.rows - size + rng.randint(1, size - 1)
                return f"load h{dst} 0x{addr:x} set={number} level=1 row={row}", dst
            source = self.handle(any_handle)
            size = source.polys * source.limbs * cfg.rows_per_limb(source.log_n)
            row = cfg.rows - size + rng.randint(1, size - 1)
            if choice == 1:
                name = "intt" if source.eval else "ntt"
                dst = self._new_handle() if dst == any_handle else dst
                return f"{name} h{dst} h{any_handle} row={row}", dst
            return f"add h{dst} h{any_handle} h{any_handle} row={row}", dst

        if reason == rm.INV_DOMAIN:
            if not handles:
                return None, None
            source = self.handle(any_handle)
            choice = rng.randrange(3)
            if choice == 0:
                return f"{'ntt' if source.eval else 'intt'} h{any_handle}", any_handle
            coef = self.resident(lambda h: not h.eval)
            if choice == 1 and coef:
                number = rng.choice(coef)
                return f"mul h{dst} h{number} h{number} row=0", dst
            pairs = [(a, b) for a in handles for b in handles
                     if self.handle(a).shape() == self.handle(b).shape()
                     and self.handle(a).eval != self.handle(b).eval]
            if pairs:
                a, b = rng.choice(pairs)
                return f"{rng.choice(['add', 'sub'])} h{dst} h{a} h{b} row=0", dst
            return f"{'ntt' if source.eval else 'intt'} h{any_handle}", any_handle

        if reason == rm.INV_SHAPE:
            if not handles:
                return None, None
            choice = rng.randrange(5)
            pairs = [(a, b) for a in handles for b in handles
                     if self.handle(a).shape() != self.handle(b).shape()]
            if choice == 0 and pairs:
                a, b = rng.choice(pairs)
                return f"add h{dst} h{a} h{b} row=0", dst
            evaluation = self.resident(lambda h: h.eval)
            if choice == 1 and evaluation:
                number = rng.choice(evaluation)
                return f"mac h{dst} h{number} h{number} row=0", dst
            no_p = self.on_resident_set(self.resident(lambda h: not h.p_flag))
            if choice == 2 and no_p:
                number = rng.choice(no_p)
                return f"tqscale h{dst} h{number} t={model.sets[self.handle(number).set].t}", dst
            mismatched = [(a, b) for a in handles for b in handles if a != b
                          and (self.handle(a).shape(), self.handle(a).polys)
                          != (self.handle(b).shape(), self.handle(b).polys)]
            if choice == 3 and mismatched:
                target, source = rng.choice(mismatched)
                name = "intt" if self.handle(source).eval else "ntt"
                return f"{name} h{target} h{source}", target
            small = self.resident(lambda h: h.polys < 3)
            if small:
                number = rng.choice(small)
                return f"add h{dst} h{number}.{self.handle(number).polys} h{number} row=0", dst
            return None, None

        if reason == rm.INV_T:
            usable = self.on_resident_set(handles)
            if not usable:
                return None, None
            number = rng.choice(usable)
            state = model.sets[self.handle(number).set]
            return f"tqscale h{dst} h{number} t={state.t + rng.randint(1, 1 << 20)}", dst

        if reason == rm.INV_BUILD:
            if not handles:
                return None, None
            return f"rescale h{dst} h{any_handle}", dst

        if reason == rm.INV_ALIGN:
            offset = rng.randrange(1, 16) * 4
            choice = rng.randrange(3) if handles else rng.choice([0, 2])
            if choice == 0:
                number = self.data_set()
                addr, _ = self.fresh_image(number, 1, 1, False)
                return f"load h{dst} 0x{addr + offset:x} set={number} level=1 row=0", dst
            if choice == 1:
                return f"store h{any_handle} 0x{env.allocate(1 << 16) + offset:x}", None
            return f"basis {rng.choice(VICTIM_SETS)} tbl=0x{self.table_address() + offset:x}", None

        if reason == rm.INV_AUTO_K:
            if not handles:
                return None, None
            two_n = 2 << self.handle(any_handle).log_n
            k = rng.choice([2 * rng.randrange(two_n // 2), two_n + 1 + 2 * rng.randrange(64)])
            return f"auto h{dst} h{any_handle} k={k}", dst

        return None, None

    def scale_invalid_line(self, reason, handles, dst):
        """modup, moddown, rescale or tqscale failing with reason, or None."""
        rng, cfg, model = self.rng, self.cfg, self.env.model
        usable = self.on_resident_set(handles)
        with_p = [n for n in usable if self.handle(n).ext == rm.EXT_P]
        without_p = [n for n in usable if not self.handle(n).p_flag and model.sets[self.handle(n).set].p_count]
        table = self.env.allocate(1 << 14)
        if reason == rm.INV_HANDLE:
            return f"{rng.choice(['modup', 'moddown', 'tqscale'])} h{dst} h{self.spare()}"
        if reason == rm.INV_SHAPE:
            if with_p and (not without_p or rng.random() < 0.5):
                return f"modup h{dst} h{rng.choice(with_p)} tbl=0x{table:x} row=0"
            if without_p:
                return f"moddown h{dst} h{rng.choice(without_p)} row=0"
            return None
        if reason == rm.INV_LEVEL:
            low = [n for n in with_p if self.handle(n).level < model.sets[self.handle(n).set].q_count]
            if low:
                number = rng.choice(low)
                return f"tqscale h{dst} h{number} t={model.sets[self.handle(number).set].t} row=0"
            single = [n for n in without_p if self.handle(n).level == 1]
            if cfg.has_rescale and single:
                return f"rescale h{dst} h{rng.choice(single)} row=0"
            return None
        if reason == rm.INV_ALIGN and without_p:
            return f"modup h{dst} h{rng.choice(without_p)} tbl=0x{table + 8 * rng.randrange(1, 8):x} row=0"
        if reason == rm.INV_REGION and without_p:
            return f"modup h{dst} h{rng.choice(without_p)} tbl=0x{table:x} row={cfg.rows - 1}"
        if reason == rm.INV_OVERLAP and with_p:
            number = rng.choice(with_p)
            return f"moddown h{dst} h{number} row={self.handle(number).base}"
        if reason == rm.INV_OVERLAP:
            for number in handles:
                source = self.handle(number)
                size = source.polys * source.limbs * cfg.rows_per_limb(source.log_n)
                if source.base + size + 1 <= cfg.rows:
                    return f"add h{dst} h{number} h{number} row={source.base + 1}"
        return None

    def chain(self, start=None, length=None):
        """Dependents of a poisoned handle: transforms, products, sums, a mac and a store."""
        rng = self.rng
        if start is None:
            poisoned = [n for n in self.resident() if self.poisoned(n)]
            if not poisoned:
                yield from self.load_error(follow=True)
                return
            start = rng.choice(poisoned)
        current = start
        for _ in range(length or rng.randint(2, 4)):
            source = self.handle(current)
            if source is None:
                return
            roll = rng.random()
            if roll < 0.2:
                break
            if not source.eval and roll < 0.7 or source.eval and roll < 0.35:
                name = "intt" if source.eval else "ntt"
                handle, base = self._create(source, source.polys)
                if handle is None:
                    yield cmd(f"{name} h{current}")
                    continue
                yield cmd(f"{name} h{handle} h{current} row={base}")
                current = handle
                continue
            other = self.partner(current)
            partner = self.handle(other)
            name = rng.choice(["add", "sub"] + (["mul", "mac"] if source.eval else []))
            if partner.polys == source.polys:
                left, right, count = f"h{current}", f"h{other}", source.polys
            else:
                left = f"h{current}.{rng.randrange(source.polys)}"
                right = f"h{other}.{rng.randrange(partner.polys)}"
                count = 1
            if name == "mac":
                targets = [n for n in self.resident(lambda h: h.shape() == source.shape() and h.eval
                                                    and h.polys == count) if n not in (current, other)]
                if targets:
                    target = rng.choice(targets)
                    yield cmd(f"mac h{target} {left} {right}")
                    current = target
                    continue
                name = "mul"
            handle, base = self._create(source, count)
            if handle is None:
                break
            yield cmd(f"{name} h{handle} {left} {right} row={base}")
            current = handle
        yield cmd(store_line(self.env, current))

    def memory_error(self, kind=None):
        owed = kind is not None
        if kind is None:
            kinds, weights = ["load", "store", "table", "records", "fetch"], [4, 3, 2.5, 1.5, 1.5]
            if self.keyed:
                kinds, weights = kinds + ["key"], weights + [2]
            kind = self.rng.choices(kinds, weights)[0]
        if kind == "load":
            yield from self.load_error(follow=self.rng.random() < 0.7)
        elif kind == "store":
            clean = [n for n in self.resident() if not self.poisoned(n)]
            if clean:
                number = self.rng.choice(clean)
            else:
                line = self._load()
                number = int(line.split()[1][1:])
                yield cmd(line)
            size = self.env.model.image_size(number)
            addr = self.env.allocate(size)
            beat = self.rng.randrange(size // 64)
            yield cmd(f"store h{number} 0x{addr:x}", [("ct", "write", addr + 64 * beat, 64)])
            # the failed store leaves the handle as it was, which a second store shows
            if self.rng.random() < 0.5:
                yield cmd(store_line(self.env, number))
        elif kind == "table":
            yield from self.table_error(always=owed)
        elif kind == "key":
            yield from self.keyed_unit(key_error=True)
        elif kind == "records":
            yield ("lose",)
            for _ in range(self.rng.randint(2, 5)):
                yield cmd(self.next())
        else:
            yield ("fetch", [self.next() for _ in range(self.rng.randint(0, 3))], self.next())

    def load_error(self, follow):
        rng, model = self.rng, self.env.model
        number = self.data_set()
        state = model.sets[number]
        level = rng.randint(1, min(2, state.q_count))
        polys = rng.choice([1, 1, 2, 3])
        p_flag = rng.random() < 0.3
        eval_domain = rng.random() < 0.5
        addr, size = self.fresh_image(number, level, polys, p_flag)
        beats = {rng.randrange(size // 64) for _ in range(rng.choice([1, 1, 1, 2]))}
        limbs = level + (state.p_count if p_flag else 0)
        rows = polys * limbs * self.cfg.rows_per_limb(state.log_n)
        live = [n for n, (_, span) in self.live.items() if span == rows]
        if live and rng.random() < 0.3:
            handle = rng.choice(live)
            base = self.live[handle][0]
        else:
            handle = self._new_handle()
            base = self._free_region(rows, exclude=(handle,))
            while base is None:
                self._drop_one()
                base = self._free_region(rows, exclude=(handle,))
            self.live[handle] = (base, rows)
        flags = ("eval" if eval_domain else "coef") + (" p" if p_flag else "")
        yield cmd(f"load h{handle} 0x{addr:x} set={number} level={level} polys={polys} {flags} row={base}",
                  [("ct", "read", addr + 64 * beat, 64) for beat in beats])
        if follow:
            yield from self.chain(handle, rng.randint(2, 4))

    def table_error(self, always):
        rng = self.rng
        number = rng.choice(VICTIM_SETS)
        params = self.env.params[self.data_set()]
        addr = self.table_address()
        self.env.poke("key", addr, params.to_bytes())
        if not always and rng.random() < 0.3:
            yield cmd(f"basis {number} tbl=0x{addr:x}")
            return
        # only words the engine must read: header, per-prime constants and root powers
        primes = len(params.q) + len(params.p)
        beats = [0, 8, 16, 24, 32]
        for index in range(primes):
            for half in (0, 2):
                for stage in range(0, params.log_n, 8):
                    beats.append((rt.TBL_SEED + 32 * index + 8 * half + stage) // 8)
        beat = rng.choice(beats)
        yield cmd(f"basis {number} tbl=0x{addr:x}", [("key", "read", addr + 64 * beat, 64)])
        if rng.random() < 0.6:
            image, _ = self.fresh_image(self.data_set(), 1, 1, False)
            yield cmd(f"load h{self.destination()} 0x{image:x} set={number} level=1 row=0")

    # -------------------------------------------------------------------------
    # modup int and tqscale int (integer seeds)
    # -------------------------------------------------------------------------

    def int_table(self, number, kind, level, e=16, fresh=False):
        """Address of an int table of set number; fresh gives a copy that a read error may hit."""
        key = (number, kind, level, e)
        if key in self.int_tables and not fresh:
            return self.int_tables[key]
        params = self.env.params[number]
        data = params.modup_int_bytes(level, e) if kind == "modup" else params.tqscale_int_bytes()
        addr = self.next_int_table
        self.next_int_table += 0x10000
        self.env.poke("key", addr, data)
        if not fresh:
            self.int_tables[key] = (addr, len(data))
        return addr, len(data)

    def integer_unit(self, what="ok"):
        """A full-level load, its modup int and the tqscale int of the lift, then a store.

        With "table error" one beat of one of the tables reads with an error, and with "after ksw"
        the modup int of an evaluation-domain source follows a ksw at once.
        """
        rng, cfg = self.rng, self.cfg
        number = 0
        params = self.env.params[number]
        q, k_a = len(params.q), len(params.a)
        polys = rng.choice([1, 1, 2])
        eval_domain = what == "after ksw" or rng.random() < 0.4
        rows_limb = cfg.rows_per_limb(params.log_n)
        e = rng.choice([16, 16, 24, 32])
        sizes = [polys * q, polys * (q + k_a), polys * q * (1 if eval_domain else 0),
                 polys * q, polys * ((q + 2 * k_a) if eval_domain else k_a)]
        regions = []
        keep = []
        for size in sizes:
            if not size:
                regions.append(0)
                continue
            handle = self._new_handle()
            base = self._room(size * rows_limb, keep)
            if base is None:
                yield cmd("fence")
                return
            self.live[handle] = (base, size * rows_limb)
            keep.append(handle)
            regions.append((handle, base))
        (source, src_row), (lifted, lift_row), (scaled, scaled_row) = regions[0], regions[1], regions[3]
        # the scratch regions are not handles after the commands
        for index in (2, 4):
            if regions[index]:
                del self.live[regions[index][0]]
        lift_scratch = f" scratch=h{self.spare()}@{regions[2][1]}" if regions[2] else ""
        scale_scratch = f" scratch=h{self.spare()}@{regions[4][1]}"
        addr, _ = self.fresh_image(number, q, polys, False)
        flags = "eval" if eval_domain else "coef"
        yield cmd(f"load h{source} 0x{addr:x} set={number} level={q} polys={polys} {flags} row={src_row}")

        if what == "after ksw" and self.keyed:
            yield from self.keyed_unit()
        arms = []
        modup_table, modup_size = self.int_table(number, "modup", q, e, fresh=what == "table error")
        scale_table, scale_size = self.int_table(number, "tqscale", q, fresh=what == "table error")
        if what == "table error":
            part = rng.choice(["modup", "floor", "sk"])
            if part == "modup":
                arms = [("key", "read", modup_table + 64 * rng.randrange(modup_size // 64), 64)]
            elif part == "floor":
                floor_beats = -(-(rt.CONV_MAC + k_a * q) // 8)
                arms = [("key", "read", scale_table + 64 * rng.randrange(floor_beats), 64)]
            else:
                sk_beats = -(-(rt.CONV_MAC + (q + 1) * (k_a - 1)) // 8)
                arms = [("key", "read", scale_table + rt.CONV_SK_BYTE + 64 * rng.randrange(sk_beats), 64)]
        yield cmd(f"modup h{lifted} h{source} row={lift_row} tbl=0x{modup_table:x} int e={e}{lift_scratch}",
                  arms if arms and part == "modup" else ())
        yield cmd(f"tqscale h{scaled} h{lifted} row={scaled_row} tbl=0x{scale_table:x} int t={params.t}"
                  f"{scale_scratch}", arms if arms and part != "modup" else ())
        if rng.random() < 0.5:
            yield cmd(store_line(self.env, scaled))
        else:
            yield from self.chain(scaled, rng.randint(1, 3))

    # -------------------------------------------------------------------------
    # ksw and auto (keyed seeds)
    # -------------------------------------------------------------------------

    def _room(self, rows, keep):
        """A free region of rows, dropping live handles other than keep until one opens."""
        base = self._free_region(rows)
        while base is None:
            others = [n for n in self.live if n not in keep]
            if not others:
                return None
            del self.live[self.rng.choice(others)]
            base = self._free_region(rows)
        return base

    def _keyed_source(self, min_level, regions, clean_only=False):
        """A handle without P at the smallest N beside which regions(handle) fit, or a load that
        makes one at row 0: (number, load line or None)."""
        rng, model = self.rng, self.env.model
        log_n = self.sizes[0]
        usable = [n for n in self.on_resident_set(self.resident(
            lambda h: not h.p_flag and h.log_n == log_n and h.level >= min_level and h.polys < 3))
            if self._apart(self.handle(n), regions(self.handle(n))) is not None]
        clean = [n for n in usable if not self.poisoned(n)]
        if clean and rng.random() < 0.85:
            return rng.choice(clean), None
        if usable and not clean_only and rng.random() < 0.5:
            return rng.choice(usable), None
        level = rng.randint(min_level, min(2, model.sets[0].q_count))
        eval_domain = rng.random() < 0.5
        rows = level * self.cfg.rows_per_limb(log_n)
        number = self._new_handle()
        for other, (base, size) in list(self.live.items()):
            if base < rows:
                del self.live[other]
        self.live[number] = (0, rows)
        addr, _ = self.fresh_image(0, level, 1, False)
        flags = "eval" if eval_domain else "coef"
        return number, f"load h{number} 0x{addr:x} set=0 level={level} polys=1 {flags} row=0"

    def _apart(self, source, sizes):
        """Row starts for regions of the given sizes, apart from the source and each other."""
        rows_limb = self.cfg.rows_per_limb(source.log_n)
        taken = [(source.base, source.base + source.polys * source.limbs * rows_limb)]
        out = []
        for size in sizes:
            gaps, start = [], 0
            for low, high in sorted(taken) + [(self.cfg.rows, self.cfg.rows)]:
                if low - start >= size:
                    gaps.append((start, low - start))
                start = max(start, high)
            if not gaps:
                return None
            # best fit, so that a later call with the same or smaller sizes finds room again
            out.append(min(gaps, key=lambda gap: (gap[1], gap[0]))[0])
            taken.append((out[-1], out[-1] + size))
        return out

    def _keyed_text(self, name, dst, number, row, addr, dnum, group, window, scratch, scratch_row, k=None):
        text = (f"{name} h{dst} h{number} row={row} key=0x{addr:x} dnum={dnum} g={group} w={window} "
                f"scratch=h{scratch}@{scratch_row}")
        return text + (f" k={k}" if name == "auto" else "")

    def keyed_unit(self, key_error=False):
        """A ksw or auto that should run, or with key_error a read error in its key."""
        rng, cfg = self.rng, self.cfg
        name = rng.choice(["ksw", "auto"])
        dnum = rng.choice([3, 2])
        group = rng.randint(1, 2)
        extra = rng.randrange(2)
        p_count = len(self.env.params[0].p)

        def shape(source):
            digits = -(-source.level // -(-3 // dnum))
            window = min(group, digits) + extra
            limbs = rp_ksw.scratch_limbs(source.level, p_count, group, window,
                                         source.polys if name == "auto" else 0)
            rows_limb = cfg.rows_per_limb(source.log_n)
            return window, [limbs * rows_limb, 2 * source.level * rows_limb]

        number, line = self._keyed_source(1, lambda h: shape(h)[1])
        if line:
            yield cmd(line)
        source = self.handle(number)
        window, (scratch_rows, dst_rows) = shape(source)
        scratch = rng.choice(range(40, 48))
        dst = self._new_handle()
        # the scratch first, because it is the larger region; it leaves the live set after the command
        scratch_row = self._room(scratch_rows, keep=(number,))
        row = None
        if scratch_row is not None:
            self.live[scratch] = (scratch_row, scratch_rows)
            row = self._room(dst_rows, keep=(number, scratch))
            del self.live[scratch]
        if row is None:
            yield cmd(self.next())
            return
        self.live[dst] = (row, dst_rows)
        arms = []
        if key_error:
            key = self.keys.copy(source.set, dnum, 3)
            arms.append(("key", "read", self.keys.error_beat(key, source.level, rng), 64))
        else:
            key = self.keys.key(source.set, dnum, 3)
        k = 2 * rng.randrange(1 << source.log_n) + 1
        yield cmd(self._keyed_text(name, dst, number, row, key.record_addr, dnum, group, window, scratch,
                                   scratch_row, k), arms)
        if rng.random() < 0.7:
            yield cmd(store_line(self.env, dst))

    def keyed_invalid(self, reason):
        """ksw or auto failing with DNUM, WINDOW, LEVEL or AUTO_K."""
        rng, cfg = self.rng, self.cfg
        min_level = 2 if reason in (rm.INV_LEVEL, rm.INV_WINDOW) else 1
        p_count = len(self.env.params[0].p)

        def regions(source):
            limbs = rp_ksw.scratch_limbs(source.level, p_count, 2, 1, source.polys)
            rows_limb = cfg.rows_per_limb(source.log_n)
            return [limbs * rows_limb, 2 * source.level * rows_limb]

        # a poisoned source retires POISONED before the key record is read
        number, line = self._keyed_source(min_level, regions, clean_only=True)
        if line:
            yield cmd(line)
        source = self.handle(number)
        level, polys, log_n = source.level, source.polys, source.log_n
        p_count = self.env.model.sets[source.set].p_count
        name = "auto" if reason == rm.INV_AUTO_K else rng.choice(["ksw", "auto"])
        dnum, key_level, group, window = 3, 3, 1, 1
        k = 2 * rng.randrange(1 << log_n) + 1
        addr = None
        if reason == rm.INV_DNUM:
            choice = rng.randrange(3)
            if choice == 0:
                dnum = 2
                addr = self.keys.key(source.set, 3, 3).record_addr
            else:
                addr, dnum = self.keys.malformed(source.set, choice)
        elif reason == rm.INV_LEVEL:
            dnum, key_level = 1, 1
        elif reason == rm.INV_WINDOW:
            group, window = rng.choice([(2, 1), (0, 1), (self.keys.group_max + 1, 1), (1, 0)])
        else:
            k = rng.choice([2 * rng.randrange(1 << log_n), (2 << log_n) + 2 * rng.randrange(64) + 1])
        if addr is None:
            addr = self.keys.key(source.set, dnum, key_level).record_addr
        # the region checks come after the WINDOW check of g and w, so out-of-range values size nothing
        limbs = rp_ksw.scratch_limbs(level, p_count, min(max(group, 1), 2), max(window, 1),
                                     polys if name == "auto" else 0)
        rows_limb = self.cfg.rows_per_limb(log_n)
        scratch_row, row = self._apart(source, [limbs * rows_limb, 2 * level * rows_limb]) or (0, 0)
        dst = self.destination()
        while dst == number:
            dst = self._new_handle()
        text = self._keyed_text(name, dst, number, row, addr, dnum, group, window, rng.choice(range(40, 48)),
                                scratch_row, k)
        self.drawn[reason] += 1
        yield cmd(text)
        record = self.env.model.records[-1] if self.env.model.records else None
        if record is not None and record["text"] == rp_asm.disassemble(rp_asm.assemble_bytes(text)) and (
                record["status"], record["detail"]) != (rm.INVALID, reason):
            self.misses[f"{rm.DETAIL_NAMES[reason]} gave {rm.record_text(record)}"] += 1

    # -------------------------------------------------------------------------
    # hoist and hrot (hoisted seeds)
    # -------------------------------------------------------------------------

    def _exponent(self, log_n):
        two_n = 2 << log_n
        return self.rng.choice([1, 5, 25, pow(5, self.rng.randint(3, 9), two_n), two_n - 1,
                                2 * self.rng.randrange(1 << log_n) + 1])

    def hoisted_unit(self, what="ok"):
        """A hoist and one to three hrot on its raised handle, each with its own destination, sharing
        one scratch region. what: "ok", "hoist error" (a read error in the hoist's record or digit
        block), "hrot error" (one in an hrot's record or streamed half) or "invalid" (a failing hrot
        or a command naming r, then an hrot behind it)."""
        rng, cfg = self.rng, self.cfg
        dnum = rng.choice([3, 2, 1])
        alpha = -(-3 // dnum)
        p_count = len(self.env.params[0].p)
        group = rng.randint(1, 2)
        extra = rng.randrange(2)
        count = rng.randint(1, 3)

        def shape(source):
            digits = -(-source.level // alpha)
            window = min(group, digits) + extra
            rows_limb = cfg.rows_per_limb(source.log_n)
            scratch = rp_hoist.hrot_scratch_limbs(source.level, p_count, group, window, source.polys, source.eval)
            return window, [scratch * rows_limb, rp_hoist.raised_limbs(dnum, source.level, p_count) * rows_limb,
                            2 * source.level * rows_limb]

        number, line = self._keyed_source(1, lambda h: shape(h)[1])
        if line:
            yield cmd(line)
        source = self.handle(number)
        window, (scratch_rows, raised_rows, dst_rows) = shape(source)
        digits = -(-source.level // alpha)
        raised = self._new_handle()
        scratch = rng.choice(range(40, 48))
        scratch_row = self._room(scratch_rows, keep=(number,))
        if scratch_row is None:
            yield cmd(self.next())
            return
        self.live[scratch] = (scratch_row, scratch_rows)
        raised_row = self._room(raised_rows, keep=(number, scratch))
        if raised_row is None:
            del self.live[scratch]
            yield cmd(self.next())
            return
        self.live[raised] = (raised_row, raised_rows)
        dsts = []
        for _ in range(count):
            dst = self._new_handle()
            row = self._room(dst_rows, keep=(number, scratch, raised) + tuple(d for d, _ in dsts))
            if row is None:
                break
            self.live[dst] = (row, dst_rows)
            dsts.append((dst, row))
        del self.live[scratch]

        # the hoist
        arms = []
        key = self.keys.key(source.set, dnum, 3)
        if what == "hoist error":
            key = self.keys.copy(source.set, dnum, 3)
            arms.append(("key", "read", self.keys.hoist_error_beat(key, source.level, rng), 64))
        yield cmd(f"hoist h{raised} h{number} key=0x{key.record_addr:x} dnum={dnum} row={raised_row} "
                  f"scratch=h{scratch}@{scratch_row}", arms)

        def hrot(dst, row, use=None, k=None, g=group, w=window):
            use = key if use is None else use
            k = self._exponent(source.log_n) if k is None else k
            return (f"hrot h{dst} h{number} h{raised} key=0x{use.record_addr:x} k={k} g={g} w={w} row={row} "
                    f"scratch=h{scratch}@{scratch_row}")

        failing = rng.randrange(len(dsts)) if dsts and what == "hrot error" else None
        for index, (dst, row) in enumerate(dsts):
            arms = []
            use = key
            if index == failing:
                use = self.keys.copy(source.set, dnum, 3)
                arms.append(("key", "read", self.keys.hrot_error_beat(use, source.level, digits, rng), 64))
            yield cmd(hrot(dst, row, use), arms)

        if what == "invalid" and dsts:
            dst, row = dsts[0]
            choices = ["k even", "into r", "other alpha", "store of r", "ntt of r"]
            if digits >= 2:
                choices.append("window")
            choice = rng.choice(choices)
            if choice == "k even":
                line = hrot(dst, row, k=2 * rng.randrange(1 << source.log_n))
            elif choice == "into r":
                line = hrot(raised, row)
            elif choice == "other alpha":
                line = hrot(dst, row, use=self.keys.key(source.set, rng.choice([d for d in (1, 2, 3) if d != dnum]), 3))
            elif choice == "store of r":
                line = f"store h{raised} 0x{self.env.allocate(4096):x}"
            elif choice == "ntt of r":
                line = f"ntt h{raised}"
            else:
                line = hrot(dst, row, g=digits, w=digits - 1)
            yield cmd(line)
            # POISONED where the failure poisoned r (hrot into r, ntt of r), OK otherwise
            yield cmd(hrot(dst, row))

        for dst, _ in dsts:
            if rng.random() < 0.7:
                yield cmd(store_line(self.env, dst))
        # r leaves the live set, so later commands may write its rows
        del self.live[raised]

    def heal(self):
        """Rewrite a poisoned handle: a fresh load, or one polynomial by a sum."""
        rng = self.rng
        poisoned = [n for n in self.resident() if self.poisoned(n)]
        if not poisoned:
            yield from self.invalid_unit()
            return
        number = rng.choice(poisoned)
        handle = self.handle(number)
        donors = [n for n in self.resident(lambda h: h.shape() == handle.shape() and h.eval == handle.eval)
                  if not self.poisoned(n)]
        if handle.polys > 1 and donors and rng.random() < 0.5:
            donor = rng.choice(donors)
            poly = rng.randrange(handle.polys)
            pick = rng.randrange(self.handle(donor).polys)
            yield cmd(f"add h{number}.{poly} h{donor}.{pick} h{donor}.{pick}")
        else:
            addr, _ = self.fresh_image(handle.set, handle.level, handle.polys, handle.p_flag)
            flags = ("eval" if handle.eval else "coef") + (" p" if handle.p_flag else "")
            yield cmd(f"load h{number} 0x{addr:x} set={handle.set} level={handle.level} "
                      f"polys={handle.polys} {flags} row={handle.base}")
        yield cmd(store_line(self.env, number))


# -----------------------------------------------------------------------------
# Keys of the keyed seeds
# -----------------------------------------------------------------------------

class KeyRing:
    """Keys of the data sets on the key port, with copies for armed read errors."""

    def __init__(self, env, seed):
        self.env = env
        self.rng = random.Random(seed * 104729 + 7)
        self.next = KEY_AREA
        self.keys = {}
        self.group_max = rp_ksw.group_max(env.cfg)

    def space(self, size):
        addr = self.next
        self.next += -(-size // KEY_ALIGN) * KEY_ALIGN
        return addr

    def place(self, key):
        sizes = key.sizes()
        key.place(self.space(sizes["record"]), self.space(sizes["stream"]), self.space(sizes["table"]))
        key.write(lambda addr, data: self.env.poke("key", addr, data))
        return key

    def key(self, number, dnum, level):
        """The key of set number with dnum digits of level primes, written once."""
        entry = (number, dnum, level)
        if entry not in self.keys:
            params = self.env.params[number]
            secret = rp_ksw.ternary_secret(params.n, self.rng)
            target = rp_ksw.ternary_secret(params.n, self.rng)
            self.keys[entry] = self.place(rp_ksw.make_key(params, secret, target, dnum, self.rng,
                                                         key_level=level))
        return self.keys[entry]

    def copy(self, number, dnum, level):
        """The same key at new addresses, so that an armed error strikes one command only."""
        return self.place(copy.copy(self.key(number, dnum, level)))

    def error_beat(self, key, level, rng):
        """A beat that a command at level l reads: the record, a digit block or a streamed limb."""
        roll = rng.random()
        if roll < 0.15:
            return key.record_addr
        alpha = key.alpha
        digit = rng.randrange(-(-level // alpha))
        if roll < 0.3:
            entry = key.table_addr + (level - 1) * rp_ksw.LEVEL_ENTRY_BYTES
            return entry + 8 * digit * rp_ksw.block_stride(key.level, key.k, alpha) // 64 * 64
        limbs = list(range(level)) + [key.level + j for j in range(key.k)]
        start = key.stream_limb_addr(digit, rng.choice(limbs))
        size = key.params.n * key.params.word_bits // 8
        return start + 64 * rng.randrange(size // 64)

    def hoist_error_beat(self, key, level, rng):
        """A beat that a hoist at level l reads: the record or a digit block (no key material)."""
        if rng.random() < 0.4:
            return key.record_addr
        digit = rng.randrange(-(-level // key.alpha))
        entry = key.table_addr + (level - 1) * rp_ksw.LEVEL_ENTRY_BYTES
        return entry + 8 * digit * rp_ksw.block_stride(key.level, key.k, key.alpha) // 64 * 64

    def hrot_error_beat(self, key, level, digits, rng):
        """A beat that an hrot at level l reads: the record or a streamed limb (no digit block)."""
        if rng.random() < 0.25:
            return key.record_addr
        limbs = list(range(level)) + [key.level + j for j in range(key.k)]
        start = key.stream_limb_addr(rng.randrange(digits), rng.choice(limbs))
        size = key.params.n * key.params.word_bits // 8
        return start + 64 * rng.randrange(size // 64)

    def malformed(self, number, choice):
        """A record that is not well formed, and the dnum it holds: (address, dnum)."""
        key = self.key(number, 3, 3)
        q_count = len(self.env.params[number].q)
        dnum, alpha, level = (3, 0, 3) if choice == 1 else (2, 1, q_count + 1)
        addr = self.space(rp_ksw.RECORD_BYTES)
        self.env.poke("key", addr, rp_ksw.record_bytes(key.stream_addr, key.seed, dnum, alpha, level,
                                                       key.table_addr))
        return addr, dnum


# -----------------------------------------------------------------------------
# Driver
# -----------------------------------------------------------------------------

class ErrorRun:
    """Drives the units into the ring and checks the design at quiescent points."""

    def __init__(self, env, seed, count, abrupt=False):
        self.env = env
        self.abrupt = abrupt
        self.rng = random.Random(seed * 7919 + 13)
        self.count = count
        self.events = Counter()
        self.irq_seen = Counter()
        self.problems = []
        self.thresh = self.rng.randint(3, 11)
        self.irq_enable = self.rng.randrange(1, 8)

    # -------------------------------------------------------------------------
    # Setup of an epoch (after start and after every reset)
    # -------------------------------------------------------------------------

    async def start_epoch(self):
        env = self.env
        await env.setup_ring(RING_LOG, thresh=self.thresh, irq_enable=self.irq_enable)
        lines = [f"basis {number} tbl=0x{env.put_table(number, params):x}"
                 for number, params in enumerate(env.params)]
        await env.submit(lines)
        await self.checkpoint()

    # -------------------------------------------------------------------------
    # Actions
    # -------------------------------------------------------------------------

    def arm(self, arms):
        for port, kind, start, length in arms:
            if kind == "read":
                self.env.read_error(port, start, length)
            else:
                self.env.write_error(port, start, length)

    async def do(self, action):
        env = self.env
        if action[0] == "cmd":
            _, line, arms = action
            self.arm(arms)
            await env.submit([line])
        elif action[0] == "lose":
            group = -(-env.produced // 4) * 4
            env.write_error("ct", env.model.record_addr(group), 64)
        else:
            await self.fetch_error(action[1], action[2])
        if self.rng.random() < 0.1:
            code = self.rng.choice([SLVERR, DECERR])
            env.ct.error_code = code
            env.key.error_code = self.rng.choice([SLVERR, DECERR])

    async def fetch_error(self, before, line):
        env, model = self.env, self.env.model
        index = env.produced + len(before)
        slot = model.descriptor_addr(index)
        env.read_error("ct", slot, 64)
        await env.submit(before + [line] + ["fence"] * self.rng.randint(0, 2))
        for _ in range(4000):
            status = await env.read("STATUS")
            if status & rm.STATUS_FETCH_ERROR:
                break
            await env.cycles(16)
        else:
            raise TestFailure(f"descriptor {index}: STATUS.FETCH_ERROR never set")
        await env.wait_retired(index, max_cycles=400_000)
        await env.cycles(64)
        problems = []
        for name, want in (("RETIRED", index), ("FETCH_ERR_INDEX", index)):
            got = await env.read(name)
            if got != want:
                problems.append(f"fetch error at {index}: {name} {got}, expected {want}")
        status = await env.read("STATUS")
        if status & (rm.STATUS_FETCH_ERROR | rm.STATUS_DRAINED) != rm.STATUS_FETCH_ERROR:
            problems.append(f"fetch error at {index}: STATUS 0x{status:x} while stopped")
        irq = await env.read("IRQ_STATUS")
        if not irq & rm.IRQ_ERROR:
            problems.append(f"fetch error at {index}: IRQ_STATUS 0x{irq:x} without ERROR")
        problems += env.check_records()
        if problems:
            raise TestFailure("\n".join(problems))
        env.remove_error("ct", "read", slot, 64)
        if self.events["fetch error"] % 2:
            # RESUME under HALT clears the error but fetches nothing until HALT clears
            await env.write("CTRL", rm.CTRL_ENABLE | rm.CTRL_HALT | rm.CTRL_RESUME)
            await env.cycles(200)
            status = await env.read("STATUS")
            retired = await env.read("RETIRED")
            if status & (rm.STATUS_FETCH_ERROR | rm.STATUS_IDLE) != rm.STATUS_IDLE or retired != index:
                raise TestFailure(f"RESUME under HALT at {index}: STATUS 0x{status:x}, RETIRED {retired}")
            await env.write("CTRL", rm.CTRL_ENABLE)
            self.events["resume under halt"] += 1
        else:
            await env.write("CTRL", rm.CTRL_ENABLE | rm.CTRL_RESUME)
        self.events["fetch error"] += 1

    async def wait_idle(self, what):
        env = self.env
        for _ in range(20000):
            status = await env.read("STATUS")
            if status & rm.STATUS_IDLE:
                break
            await env.cycles(8)
        else:
            raise TestFailure(f"{what}: STATUS.IDLE never set after HALT")
        if env.ct.outstanding or env.key.outstanding:
            raise TestFailure(f"{what}: IDLE with transfers outstanding "
                              f"(ct {env.ct.outstanding}, key {env.key.outstanding})")
        return await env.read("RETIRED")

    async def halt_and_continue(self, generator):
        """HALT with commands queued, check that nothing moves, queue more, then release."""
        env = self.env
        await env.write("CTRL", rm.CTRL_ENABLE | rm.CTRL_HALT)
        retired = await self.wait_idle("halt")
        beats = (env.ct.read_beats, env.ct.write_beats, env.key.read_beats, env.key.write_beats)
        for _ in range(self.rng.randint(1, 4)):
            await env.submit([generator.next()])
        await env.cycles(300)
        problems = env.check_records(upto=retired)
        if await env.read("RETIRED") != retired:
            problems.append("commands retired while halted")
        status = await env.read("STATUS")
        if not status & rm.STATUS_IDLE:
            problems.append(f"STATUS 0x{status:x} lost IDLE while halted")
        if (env.ct.read_beats, env.ct.write_beats, env.key.read_beats, env.key.write_beats) != beats:
            problems.append("bus traffic while halted and idle")
        if problems:
            raise TestFailure("\n".join(problems))
        env.log.info("halted at %d retired of %d produced", retired, env.produced)
        await env.write("CTRL", rm.CTRL_ENABLE)
        self.events["halt"] += 1

    async def halt_and_reset(self, generator):
        """Reset with commands queued and every memory kept, after HALT and IDLE or in mid-traffic."""
        env, model = self.env, self.env.model
        # let the backlog shrink to a few commands, so that the reset drops few of the drawn errors
        backlog = self.rng.randint(2, 6)
        while env.produced - await env.read("RETIRED") > backlog:
            await env.cycles(16)
        for _ in range(self.rng.randint(2, 4)):
            await env.submit([generator.next()])
        if self.abrupt:
            # the memories drop their queued bursts in reset, as the interconnect would
            retired = await env.read("RETIRED")
            env.dut.rst_ni.value = 0
            await env.cycles(4)
            outstanding = "in mid-traffic"
        else:
            await env.write("CTRL", rm.CTRL_ENABLE | rm.CTRL_HALT)
            retired = await self.wait_idle("reset")
            outstanding = "after HALT"
        problems = env.check_records(upto=retired)
        if problems:
            raise TestFailure("\n".join(problems))
        env.log.info("reset %s at %d retired of %d produced", outstanding, retired, env.produced)
        # stores the design never ran leave memory as it was; the model ran them
        for seq, addr, size in model.store_log:
            if seq >= retired:
                model.ct.mark_unknown(addr, size)
        env.kept_ranges += model.store_ranges + [r for r in model.untouched]
        env.earlier_records += [r for r in model.records if r["seq"] < retired]
        env.clear_ring_errors()
        await env.reset(forget_scratchpad=True)
        generator.live.clear()
        self.irq_enable = self.rng.randrange(1, 8)
        await self.start_epoch()
        self.events["reset"] += 1

    # -------------------------------------------------------------------------
    # Checks at a quiescent point
    # -------------------------------------------------------------------------

    async def checkpoint(self):
        env, model = self.env, self.env.model
        await env.wait_retired(max_cycles=1_000_000)
        await env.cycles(8)
        problems = []
        status = await env.read("STATUS")
        if status & (rm.STATUS_IDLE | rm.STATUS_FETCH_ERROR | rm.STATUS_DRAINED) != model.status_word():
            problems.append(f"STATUS 0x{status:x}, expected 0x{model.status_word():x}")
        for offset in [rm.REG["SET_VALID"]] + [rm.REG["SET_INFO"] + 4 * s for s in range(env.cfg.sets)]:
            # SET_INFO of a set that is not resident is not specified
            want = model.read_reg(offset)
            got = await env.read(offset)
            if want is not None and got != want:
                problems.append(f"register 0x{offset:03x} = 0x{got:x}, expected 0x{want:x}")
        if problems:
            raise TestFailure("\n".join(problems))
        await env.check()
        for bit in (rm.IRQ_THRESHOLD, rm.IRQ_ERROR, rm.IRQ_DRAINED):
            if model.irq_status & bit:
                self.irq_seen[bit] += 1
        self.irq_seen["irq_o high" if model.irq else "irq_o low"] += 1

        # clear some sources and check that only those cleared
        mask = self.rng.choice([7, 7, 7, 1, 2, 4, 3, 6, 0])
        await env.write("IRQ_STATUS", mask)
        if self.rng.random() < 0.3:
            self.irq_enable = self.rng.randrange(8)
            await env.write("IRQ_ENABLE", self.irq_enable)
        await env.cycles(4)
        env.clear_ring_errors()
        irq = await env.read("IRQ_STATUS")
        if irq != model.irq_status or int(env.dut.irq_o.value) != int(model.irq):
            raise TestFailure(f"after clearing 0x{mask:x}: IRQ_STATUS 0x{irq:x} irq_o {int(env.dut.irq_o.value)}, "
                              f"expected 0x{model.irq_status:x} and {int(model.irq)}")
        self.irq_seen["irq_o high" if model.irq else "irq_o low"] += 1

    # -------------------------------------------------------------------------
    # Whole stream
    # -------------------------------------------------------------------------

    async def run(self, generator):
        env, rng = self.env, self.rng
        generator.put_bad_tables()
        await self.start_epoch()
        halt_at = rng.randrange(self.count // 5, self.count // 2)
        reset_at = rng.randrange(max(halt_at + 5, self.count // 2), 4 * self.count // 5)
        next_check = rng.randint(5, 30)
        units = 0
        while units < self.count or generator.owed:
            for action in generator.unit(self.count - units):
                await self.do(action)
            units += 1
            if units == halt_at:
                await self.halt_and_continue(generator)
            if units == reset_at:
                await self.halt_and_reset(generator)
            if units >= next_check:
                await self.checkpoint()
                next_check = units + rng.choice([1, 2, 3, 8, 15, 25])
        await self.checkpoint()
        live = [n for n in generator.live if env.model.handles[n] is not None and not generator.poisoned(n)]
        await env.submit([store_line(env, n) for n in live])
        await self.checkpoint()

    def tally(self, generator):
        """Counts per status and invalid reason; fails a seed that drew too few errors."""
        env = self.env
        records = env.earlier_records + env.model.records
        statuses = Counter(rm.STATUS_NAMES[r["status"]] for r in records)
        reasons = Counter(rm.DETAIL_NAMES[r["detail"]] for r in records if r["status"] == rm.INVALID)
        events = Counter(self.events)
        for record in records:
            if record["status"] == rm.MEM_ERROR:
                events[{0x01: "table error", 0x02: "load error", 0x03: "store error", 0x0A: "key error",
                        0x0B: "key error", 0x12: "hoist error", 0x13: "hrot error"}.get(record["opcode"],
                                                                                      "other memory error")] += 1
            if record["status"] == rm.OK and record["opcode"] in (0x0A, 0x0B):
                events["keyed ok"] += 1
            if record["opcode"] in (0x0D, 0x0E) and "int" in record["text"].split():
                name = {0x0D: "tqscale int", 0x0E: "modup int"}[record["opcode"]]
                if record["status"] == rm.OK:
                    events[f"{name} ok"] += 1
                elif record["status"] == rm.MEM_ERROR:
                    events["int table error"] += 1
            if record["status"] == rm.OK and record["opcode"] in (0x12, 0x13):
                events[{0x12: "hoist ok", 0x13: "hrot ok"}[record["opcode"]]] += 1
            if record["lost"]:
                events["lost record"] += 1
        total = len(records)
        env.log.info("%d commands; statuses %s", total, dict(sorted(statuses.items())))
        env.log.info("invalid reasons %s", dict(sorted(reasons.items())))
        env.log.info("events %s", dict(sorted(events.items())))
        env.log.info("interrupt sources seen at checkpoints %s",
                     {rm_irq_name(k): v for k, v in sorted(self.irq_seen.items(), key=str)})
        problems = []
        for status, share in MIN_SHARE.items():
            name = rm.STATUS_NAMES[status]
            if statuses[name] < share * total:
                problems.append(f"{name}: {statuses[name]} of {total}, below {share:.0%}")
        for reason in generator.reasons:
            name = rm.DETAIL_NAMES[reason]
            if reasons[name] < MIN_REASON:
                problems.append(f"invalid reason {name} drawn {reasons[name]} times, below {MIN_REASON}")
        wanted = dict(MIN_EVENTS, **(KEYED_EVENTS if generator.keyed else {}),
                      **(HOISTED_EVENTS if generator.hoisted else {}),
                      **(INTEGER_EVENTS if generator.integer else {}))
        for name, least in wanted.items():
            if events[name] < least:
                problems.append(f"{name}: {events[name]}, below {least}")
        for bit in (rm.IRQ_THRESHOLD, rm.IRQ_ERROR, rm.IRQ_DRAINED, "irq_o high", "irq_o low"):
            if self.irq_seen[bit] < MIN_IRQ:
                problems.append(f"interrupt {rm_irq_name(bit)} seen at {self.irq_seen[bit]} checkpoints, "
                                f"below {MIN_IRQ}")
        if problems:
            raise TestFailure("stream drew too few errors:\n" + "\n".join(problems))


def rm_irq_name(key):
    return {rm.IRQ_THRESHOLD: "THRESHOLD", rm.IRQ_ERROR: "ERROR", rm.IRQ_DRAINED: "DRAINED"}.get(key, key)


async def error_stream(dut, seed, count, abrupt=False, keyed=False, hoisted=False, integer=False, **memory):
    env = ErrorEnv(dut, seed, keyed)
    await env.start()
    for port in (env.ct, env.key):
        for key, value in memory.items():
            setattr(port, key, value)
    sizes = small_log_n(env.cfg)[:2] if env.cfg.rows < 4096 else small_log_n(env.cfg)
    if integer:
        # every set carries an auxiliary base, so the int forms run on each
        env.params = [rt.ParamSet.random(log_n, 3, 1, t=DATA_T, word_bits=env.cfg.word_bits,
                                         seed=env.rng.randrange(1 << 30), a_count=AUX_PRIMES) for log_n in sizes]
    else:
        env.params = [env.make_params(log_n, 3, 1, t=DATA_T) for log_n in sizes]
    generator = ErrorStream(env, seed, sizes, keyed, hoisted, integer)
    run = ErrorRun(env, seed, count, abrupt)
    try:
        await run.run(generator)
    finally:
        env.log.info("drawn invalid reasons %s",
                     {rm.DETAIL_NAMES[k]: v for k, v in sorted(generator.drawn.items())})
        for text, times in sorted(generator.misses.items()):
            env.log.info("drawn reason missed %d times: %s", times, text)
    run.tally(generator)


# -----------------------------------------------------------------------------
# Seeds
# -----------------------------------------------------------------------------

@cocotb.test(**LONG)
async def test_errors_seed1(dut):
    await error_stream(dut, 1, 70)


@cocotb.test(**LONG)
async def test_errors_seed2_backpressure(dut):
    await error_stream(dut, 2, 70, ready_probability=0.6, data_probability=0.7, read_latency=25,
                       write_latency=15, reorder=True)


@cocotb.test(**LONG)
async def test_errors_seed3_latency(dut):
    await error_stream(dut, 3, 75, abrupt=True, read_latency=150, write_latency=100)


@cocotb.test(**LONG)
async def test_errors_seed4_decerr(dut):
    await error_stream(dut, 4, 70, error_code=DECERR, ready_probability=0.8, read_latency=10)


# The keyed seeds add valid ksw and auto, their DNUM, WINDOW, LEVEL and AUTO_K failures and read
# errors in their keys; the four seeds above draw as before and expect UNSUPPORTED as built.

@cocotb.test(**LONG)
async def test_errors_seed5_keyed(dut):
    await error_stream(dut, 5, 70, keyed=True)


@cocotb.test(**LONG)
async def test_errors_seed6_keyed_backpressure(dut):
    await error_stream(dut, 6, 70, keyed=True, ready_probability=0.6, data_probability=0.7, read_latency=25,
                       write_latency=15, reorder=True)


@cocotb.test(**LONG)
async def test_errors_seed7_keyed_latency(dut):
    await error_stream(dut, 7, 75, abrupt=True, keyed=True, read_latency=150, write_latency=100)


# The hoisted seeds add hoist and hrot units to the keyed streams: one to three rotations on a raised
# handle, read errors in the hoist's record or digit blocks and in an hrot's record or stream, and
# failing rotations or commands that name r. Seeds 1 to 7 draw as before.

@cocotb.test(**LONG)
async def test_errors_seed8_hoisted(dut):
    await error_stream(dut, 8, 70, keyed=True, hoisted=True)


# The integer seeds give every set an auxiliary base and add modup int and tqscale int units (with read
# errors in either table, and a modup int of an evaluation-domain source right behind a ksw), the EXP
# reason, the int flag on other opcodes and Q and A handles in the chains.

@cocotb.test(**LONG)
async def test_errors_seed10_integer(dut):
    await error_stream(dut, 10, 70, keyed=True, integer=True)


@cocotb.test(**LONG)
async def test_errors_seed11_integer_backpressure(dut):
    await error_stream(dut, 11, 70, integer=True, ready_probability=0.6, data_probability=0.7, read_latency=25)


@cocotb.test(**LONG)
async def test_errors_seed9_hoisted_backpressure(dut):
    await error_stream(dut, 9, 70, keyed=True, hoisted=True, ready_probability=0.6, data_probability=0.7,
                       read_latency=25, write_latency=15, reorder=True)


# -----------------------------------------------------------------------------
# Directed cases
# -----------------------------------------------------------------------------

# A ksw whose key table read fails still queues the six transforms of its level-1 source, all
# skipped. Four of them put more skipped entries than the transform queue holds between the first
# ksw's last twiddle table and the next ksw's first.
FAILED_KSW = 4


@cocotb.test(**LONG)
async def test_errors_skips_before_ksw(dut):
    env = ErrorEnv(dut, 6, keyed=True)
    await env.start()
    for port in (env.ct, env.key):
        port.ready_probability = 0.6
        port.data_probability = 0.7
        port.read_latency = 25
        port.write_latency = 15
        port.reorder = True
    sizes = small_log_n(env.cfg)[:2]
    env.params = [env.make_params(log_n, 3, 1, t=DATA_T) for log_n in sizes]
    await env.setup_ring(RING_LOG)
    await env.run([f"basis {number} tbl=0x{env.put_table(number, params):x}"
                   for number, params in enumerate(env.params)])

    # an evaluation source for the ksw that runs, a coefficient one for those that fail
    rows = env.cfg.rows_per_limb(sizes[0])
    params = env.params[0]
    clean, _, _ = await load_image(env, 37, 0, params, 1, 0, eval_domain=True)
    failing, _, _ = await load_image(env, 33, 0, params, 1, rows)
    await env.run([clean, failing])

    keys = KeyRing(env, 6)
    broken = keys.copy(0, 3, 3)
    env.read_error("key", broken.table_addr, 64)
    key = keys.key(0, 3, 3)
    good = [f"ksw h{dst} h37 row={row} key=0x{key.record_addr:x} dnum=3 g=1 w=2 scratch=h42@640"
            for dst, row in ((24, 4 * rows), (22, 6 * rows))]
    failed = [f"ksw h23 h33 row={2 * rows} key=0x{broken.record_addr:x} dnum=3 g=1 w=2 scratch=h43@896"
              for _ in range(FAILED_KSW)]
    await env.submit(good[:1] + failed + good[1:])
    await env.wait_retired(max_cycles=1_000_000)
    await env.run([store_line(env, 24), store_line(env, 22)])
    records = env.model.records[-FAILED_KSW - 4:]
    if [record["status"] for record in records] != [rm.OK] + [rm.MEM_ERROR] * FAILED_KSW + [rm.OK] * 3:
        raise TestFailure("the model expects " + ", ".join(rm.record_text(record) for record in records)
                          + ", not MEM_ERROR for the failing ksw only")
