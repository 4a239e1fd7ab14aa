# =============================================================================
# rp_cover.py : cover points of the test plan, sampled by the testbench
# =============================================================================

import json
import os
from pathlib import Path

# -----------------------------------------------------------------------------
# Points
# -----------------------------------------------------------------------------

BUILDS = ("w64", "w32")

# Domains in which a command can retire OK. ntt, mul and mac need the evaluation domain of
# their sources only where the specification says so, and rescale is part of W64 alone.
COMMAND_DOMAINS = {
    "basis":   ("none",),
    "fence":   ("none",),
    "load":    ("coef", "eval"),
    "store":   ("coef", "eval"),
    "ntt":     ("coef",),
    "intt":    ("eval",),
    "add":     ("coef", "eval"),
    "sub":     ("coef", "eval"),
    "mul":     ("eval",),
    "mac":     ("eval",),
    "ksw":     ("coef", "eval"),
    "auto":    ("coef", "eval"),
    "rescale": ("coef", "eval"),
    "tqscale": ("coef", "eval"),
    "modup":   ("coef", "eval"),
    "moddown": ("coef", "eval"),
    "hoist":   ("coef", "eval"),
    "hrot":    ("coef", "eval"),
}
BUILD_ONLY = {"rescale": ("w64",)}

STATUSES = ("OK", "INVALID", "MEM_ERROR", "ECC_ERROR", "POISONED", "UNSUPPORTED")
REASONS = ("OPCODE", "HANDLE", "SET", "LEVEL", "REGION", "DOMAIN", "SHAPE", "DNUM", "T", "BUILD", "ALIGN",
           "WINDOW", "AUTO_K", "OVERLAP", "EXP")
SCALE_KINDS = ("modup", "moddown", "rescale", "tqscale")
KSW_PHASES = ("record", "digit_table", "key_stream")
ECC_PHASES = ("before_stream", "during_stream", "after_stream")
# invalid reasons that each hoisted command can retire with (interface, section Hoisted rotations)
HOIST_REASONS = {
    "hoist": ("HANDLE", "SHAPE", "ALIGN", "REGION", "OVERLAP", "DNUM", "LEVEL"),
    "hrot":  ("HANDLE", "SHAPE", "AUTO_K", "LEVEL", "WINDOW", "ALIGN", "REGION", "OVERLAP", "DNUM"),
}
HOIST_STATUSES = ("OK", "INVALID", "MEM_ERROR", "ECC_ERROR", "POISONED")
HROT_SHAPES = ("k_1", "k_2n_minus_1", "k_power_of_5", "g_below_digits", "digits_above_group", "w_min_g_d")
HOIST_OPCODES = {0x12: "hoist", 0x13: "hrot"}
# int forms: the checks of each (interface, section Integer basis extension and scaling), the
# extensions that the other commands take, and the exponents of the lift
INT_REASONS = {
    "modup":   ("HANDLE", "SHAPE", "EXP", "ALIGN", "REGION", "OVERLAP"),
    "tqscale": ("HANDLE", "T", "SHAPE", "LEVEL", "ALIGN", "REGION", "OVERLAP"),
}
INT_STATUSES = ("OK", "INVALID", "MEM_ERROR", "ECC_ERROR", "POISONED")
INT_OPCODES = {0x0D: "tqscale", 0x0E: "modup"}
EXT_NAMES = ("none", "P", "A")
EXT_COMMANDS = ("load", "store", "ntt", "intt", "add", "sub", "mul", "mac")
LIFT_EXPONENTS = ("e_16", "e_17_to_31", "e_32")
AXI_CHANNELS = {
    "ct":  ("ar", "aw", "w", "r", "b"),
    "key": ("ar", "r"),
    "csr": ("ar", "aw", "w"),
}


def all_points():
    """Every cover point of the plan that the testbench samples, in report order."""
    points = []
    for name, domains in COMMAND_DOMAINS.items():
        for build in BUILD_ONLY.get(name, BUILDS):
            points += [f"command/{name}/{build}/{domain}" for domain in domains]
    points += [f"status/{name}" for name in STATUSES]
    points += [f"invalid/{name}" for name in REASONS]
    points += ["sequence/n_change"]
    points += ["ksw/dnum_1", "ksw/dnum_L", "ksw/L_not_multiple_of_dnum", "ksw/w_1", "ksw/w_below_g",
               "ksw/g_below_digits"]
    points += ["auto/k_2n_minus_1", "auto/k_power_of_5"]
    points += [f"guard_band/{kind}" for kind in SCALE_KINDS]
    points += [f"ksw_slverr/{phase}" for phase in KSW_PHASES]
    points += [f"ksw_ecc/{phase}" for phase in ECC_PHASES]
    points += [f"axi_backpressure/{port}_{channel}" for port, channels in AXI_CHANNELS.items()
               for channel in channels]
    points += ["control/halt_under_traffic", "control/reset_under_traffic"]
    points += [f"hoist_invalid/{name}/{reason}" for name, reasons in HOIST_REASONS.items() for reason in reasons]
    points += [f"hoist_status/{name}/{status}" for name in HOIST_REASONS for status in HOIST_STATUSES]
    points += [f"hrot/{shape}" for shape in HROT_SHAPES]
    points += ["hrot/ring_2", "hrot/ring_4", "raised/named_by_other", "raised/replaced"]
    points += [f"int_command/{name}/{build}/{domain}" for name in INT_REASONS for build in BUILDS
               for domain in ("coef", "eval")]
    points += [f"int_invalid/{name}/{reason}" for name, reasons in INT_REASONS.items() for reason in reasons]
    points += ["int_invalid/other_opcode/OPCODE"]
    points += [f"int_status/{name}/{status}" for name in INT_REASONS for status in INT_STATUSES]
    points += [f"int_lift/{exponent}" for exponent in LIFT_EXPONENTS]
    points += [f"extension/{name}/{ext}" for name in EXT_COMMANDS for ext in EXT_NAMES]
    points += ["int_mix/after_ksw", "int_mix/beside_hps"]
    return points


# -----------------------------------------------------------------------------
# Recorder
# -----------------------------------------------------------------------------

class Cover:
    """Points hit by one simulation, written to cover_points.json in its run folder.

    The file is rewritten when a point is hit for the first time, so it is complete
    even when the simulator ends the process without a clean shutdown.
    """

    def __init__(self):
        self.hits = {}
        self.test = ""
        self.path = Path(os.environ.get("RP_COVER_FILE", "cover_points.json"))
        self.run = Path.cwd().name

        self.read_errors = set()
        self.stream_reads = 0
        self.ecc_phase = None
        self.in_flight = lambda: False
        self.sampler = None

    def set_test(self, name):
        self.test = name

    def ecc_armed(self, key_port):
        """The ksw phase at an ECC_INJECT write, told by the streamed half's reads on key."""
        if any(request[1] == 0 for request in key_port.reads):
            self.ecc_phase = "during_stream"
        elif self.stream_reads:
            self.ecc_phase = "after_stream"
        else:
            self.ecc_phase = "before_stream"

    def retired(self, seq, opcode, status, detail, start=None, retire=None):
        """A completion record as the block wrote it, after the errors of its command."""
        if self.sampler is not None:
            self.sampler.retired(seq, opcode, status, detail, start, retire)
        if opcode not in (0x0A, 0x0B):
            return
        if status == 2:
            for phase in self.read_errors:
                self.hit(f"ksw_slverr/{phase}")
        if status == 3 and self.ecc_phase:
            self.hit(f"ksw_ecc/{self.ecc_phase}")
        self.read_errors.clear()
        self.ecc_phase = None

    def hit(self, point):
        if point in self.hits:
            return
        self.hits[point] = self.test or self.run
        try:
            self.path.write_text(json.dumps({"run": self.run, "hits": self.hits}, indent=1))
        except OSError:
            pass

    def missing(self, points):
        return [point for point in points if point not in self.hits]


COVER = Cover()


def build_of(cfg):
    return "w64" if cfg.word_bits == 64 else "w32"


# -----------------------------------------------------------------------------
# Samplers
# -----------------------------------------------------------------------------

def _power_of_5(k, two_n):
    value = 5 % two_n
    for _ in range(two_n):
        if value == k:
            return True
        value = value * 5 % two_n
        if value == 5 % two_n:
            return False
    return False


class CommandSampler:
    """Sorts each command into its points as the model runs it, and hits them from the block's record.

    The model tells what a command is (its domain, its key record, whether its inputs reach a guard
    band); the status and reason come from the completion record that the block wrote. A point that
    needs a command to succeed is hit only when the block retires it OK.
    """

    def __init__(self, model, statuses, reasons, key_memory):
        self.model = model
        self.statuses = statuses
        self.reasons = reasons
        self.key_memory = key_memory
        self.previous_log_n = None
        self.build = build_of(model.cfg)
        self.pending = {}
        self.int_pending = {}
        self.last_kind = None
        self.rotations = []
        self.execute = model.execute
        self.reset = model.reset
        model.execute = self.sample
        model.reset = self._reset
        COVER.sampler = self

    def _reset(self, *args, **kwargs):
        self.pending.clear()
        self.int_pending.clear()
        self.last_kind = None
        self.rotations.clear()
        self.previous_log_n = None
        return self.reset(*args, **kwargs)

    def _source(self, fields):
        return self.model.handles[fields["src_a"] & 0x3F]

    def _key_record(self, addr):
        try:
            data = self.key_memory.read(addr - addr % 64, 64)
        except Exception:
            return None
        word = int.from_bytes(data[40:48], "little")
        return word & 0xFF, (word >> 8) & 0xFF, (word >> 16) & 0xFF

    def sample(self, descriptor):
        import rp_asm

        seq = self.model.retired & 0xFFFFFFFF
        fields = rp_asm.decode(descriptor)
        name = rp_asm.NAMES.get(fields["opcode"])
        source = self._source(fields) if name not in (None, "basis", "fence", "load") else None
        state = self.model.sets[fields["set"]] if name not in (None, "fence") else None
        log_n = state.log_n if state is not None and name != "basis" else None
        record = self._key_record(fields["addr"]) if name in ("ksw", "auto", "hrot") else None
        scale_before = len(self.model.scale_log)
        raised_named = self._raised_named(fields, name)
        raised = self.model.handles[fields["src_b"] & 0x3F] if name == "hrot" else None
        dst_before = self.model.handles[fields["dst"] & 0x3F] if name not in (None, "store", "fence") else None

        status, detail = self.execute(descriptor)

        # points that the command reaches when it succeeds
        points = []
        if name is not None:
            if name in ("basis", "fence"):
                domain = "none"
            elif name == "load":
                domain = "eval" if fields["eval"] else "coef"
            else:
                domain = "eval" if source is not None and source.eval else "coef"
            points.append(f"command/{name}/{self.build}/{domain}")
            if name in ("ksw", "auto") and record is not None and source is not None:
                points += self._keyed(fields, record, source)
            if name == "auto" and source is not None:
                two_n = 2 << source.log_n
                if fields["k"] == two_n - 1:
                    points.append("auto/k_2n_minus_1")
                if _power_of_5(fields["k"], two_n):
                    points.append("auto/k_power_of_5")
            if name == "hrot" and source is not None and raised is not None and raised.raised:
                points += self._hoisted(fields, record, source, raised)
            if dst_before is not None and dst_before.raised and name != "hrot":
                after = self.model.handles[fields["dst"] & 0x3F]
                if after is not dst_before:
                    points.append("raised/replaced")
            if name in SCALE_KINDS and len(self.model.scale_log) > scale_before:
                entry = self.model.scale_log[-1]
                if any(any(exact.inside) for exact in entry["results"]):
                    points.append(f"guard_band/{name}")
        ring = id(raised) if name == "hrot" and raised is not None else None
        self.pending[seq] = (fields["opcode"], name, log_n, points, raised_named, ring)
        self._integer(seq, fields, name, source)
        return status, detail

    def _integer(self, seq, fields, name, source):
        """Points of the int forms and of the extensions, hit from the block's record."""
        points = []
        kind = INT_OPCODES.get(fields["opcode"]) if fields.get("int_form") else None
        if fields.get("int_form") and kind is None:
            kind = "other_opcode"
        if kind in INT_REASONS:
            domain = "eval" if source is not None and source.eval else "coef"
            points.append(f"int_command/{kind}/{self.build}/{domain}")
            if kind == "modup":
                e = fields["lift_e"]
                if e == 16:
                    points.append("int_lift/e_16")
                elif e == 32:
                    points.append("int_lift/e_32")
                elif 16 < e < 32:
                    points.append("int_lift/e_17_to_31")
            if self.last_kind in ("ksw", "auto"):
                points.append("int_mix/after_ksw")
            if self.last_kind in ("modup", "tqscale"):
                points.append("int_mix/beside_hps")
        elif name in ("modup", "tqscale") and self.last_kind in ("modup_int", "tqscale_int"):
            points.append("int_mix/beside_hps")
        if name in EXT_COMMANDS:
            if name == "load":
                ext = fields["p_present"] | (fields.get("ext_high", 0) << 1)
            else:
                ext = getattr(source, "ext", None) if source is not None else None
            if ext is not None and 0 <= ext < len(EXT_NAMES):
                points.append(f"extension/{name}/{EXT_NAMES[ext]}")
        if name is not None:
            self.last_kind = f"{name}_int" if kind in INT_REASONS else name
        if kind is not None or points:
            self.int_pending[seq] = (fields["opcode"], kind, points)

    def _raised_named(self, fields, name):
        """Whether the command names a raised handle where only hrot's src_b may."""
        if name in (None, "basis", "fence", "load"):
            return False
        numbers = [fields["src_a"], fields["dst"]]
        if name in ("add", "sub", "mul", "mac"):
            numbers.append(fields["src_b"])
        handles = [self.model.handles[number & 0x3F] for number in numbers]
        return any(handle is not None and handle.raised for handle in handles)

    def _hoisted(self, fields, record, source, raised):
        points = []
        k_exp, two_n = fields["k"], 2 << source.log_n
        if k_exp == 1:
            points.append("hrot/k_1")
        if k_exp == two_n - 1:
            points.append("hrot/k_2n_minus_1")
        if _power_of_5(k_exp, two_n):
            points.append("hrot/k_power_of_5")
        digits, group, window = raised.polys, fields["group"], fields["window"]
        if group < digits:
            points.append("hrot/g_below_digits")
        if digits > self.model.cfg.limbs_max // 4:
            points.append("hrot/digits_above_group")
        if window == min(group, digits):
            points.append("hrot/w_min_g_d")
        return points

    def _ring(self, seq, ring, start, retire):
        """hrot in flight together on one r, from the start and retire cycles of their records."""
        if start is None or retire is None:
            return
        together = 1 + sum(1 for other, other_retire in self.rotations
                           if other == ring and ((other_retire - start) & 0xFFFFFFFF) < 1 << 31
                           and other_retire != start)
        self.rotations = [entry for entry in self.rotations[-15:]] + [(ring, retire)]
        if together >= 2:
            COVER.hit("hrot/ring_2")
        if together >= 4:
            COVER.hit("hrot/ring_4")

    def retired(self, seq, opcode, status, detail, start=None, retire=None):
        if status < len(self.statuses):
            COVER.hit(f"status/{self.statuses[status]}")
        if status == 1 and 0 < detail < len(self.reasons):
            COVER.hit(f"invalid/{self.reasons[detail]}")
        command = HOIST_OPCODES.get(opcode)
        if command is not None and status < len(self.statuses):
            if self.statuses[status] in HOIST_STATUSES:
                COVER.hit(f"hoist_status/{command}/{self.statuses[status]}")
            if status == 1 and 0 < detail < len(self.reasons) and self.reasons[detail] in HOIST_REASONS[command]:
                COVER.hit(f"hoist_invalid/{command}/{self.reasons[detail]}")
        self._integer_retired(seq, opcode, status, detail)
        entry = self.pending.pop(seq, None)
        if (entry is not None and entry[0] == opcode and entry[4] and status == 1 and 0 < detail < len(self.reasons)
                and self.reasons[detail] == "SHAPE"):
            COVER.hit("raised/named_by_other")
        if entry is None or entry[0] != opcode or entry[1] is None or status != 0:
            self.previous_log_n = None
            return
        _, _, log_n, points, _, ring = entry
        if ring is not None:
            self._ring(seq, ring, start, retire)
        for point in points:
            COVER.hit(point)
        if log_n is not None:
            if self.previous_log_n is not None and self.previous_log_n != log_n:
                COVER.hit("sequence/n_change")
            self.previous_log_n = log_n

    def _integer_retired(self, seq, opcode, status, detail):
        entry = self.int_pending.pop(seq, None)
        if entry is None or entry[0] != opcode or status >= len(self.statuses):
            return
        _, kind, points = entry
        name = self.statuses[status]
        if kind in INT_REASONS and name in INT_STATUSES:
            COVER.hit(f"int_status/{kind}/{name}")
        if status == 1 and 0 < detail < len(self.reasons):
            reason = self.reasons[detail]
            if kind in INT_REASONS and reason in INT_REASONS[kind]:
                COVER.hit(f"int_invalid/{kind}/{reason}")
            if kind == "other_opcode" and reason == "OPCODE":
                COVER.hit("int_invalid/other_opcode/OPCODE")
        if status == 0:
            for point in points:
                COVER.hit(point)

    def _keyed(self, fields, record, source):
        dnum, alpha, key_level = record
        level = source.level
        group, window = fields["group"], fields["window"]
        digits = -(-level // alpha) if alpha else 0
        points = []
        if dnum == 1:
            points.append("ksw/dnum_1")
        if dnum > 1 and dnum == key_level:
            points.append("ksw/dnum_L")
        if dnum and key_level % dnum:
            points.append("ksw/L_not_multiple_of_dnum")
        if window == 1:
            points.append("ksw/w_1")
        if window < group:
            points.append("ksw/w_below_g")
        if group < digits:
            points.append("ksw/g_below_digits")
        return points


# AXI IDs of the key port's reads (interface, section Ports)
KEY_READ_PHASE = {3: "record", 2: "digit_table", 0: "key_stream"}
