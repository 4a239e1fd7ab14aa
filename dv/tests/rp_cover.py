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
}
BUILD_ONLY = {"rescale": ("w64",)}

STATUSES = ("OK", "INVALID", "MEM_ERROR", "ECC_ERROR", "POISONED", "UNSUPPORTED")
REASONS = ("OPCODE", "HANDLE", "SET", "LEVEL", "REGION", "DOMAIN", "SHAPE", "DNUM", "T", "BUILD", "ALIGN",
           "WINDOW", "AUTO_K", "OVERLAP")
SCALE_KINDS = ("modup", "moddown", "rescale", "tqscale")
KSW_PHASES = ("record", "digit_table", "key_stream")
ECC_PHASES = ("before_stream", "during_stream", "after_stream")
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

    def retired(self, seq, opcode, status, detail):
        """A completion record as the block wrote it, after the errors of its command."""
        if self.sampler is not None:
            self.sampler.retired(seq, opcode, status, detail)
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
        self.execute = model.execute
        self.reset = model.reset
        model.execute = self.sample
        model.reset = self._reset
        COVER.sampler = self

    def _reset(self, *args, **kwargs):
        self.pending.clear()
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
        record = self._key_record(fields["addr"]) if name in ("ksw", "auto") else None
        scale_before = len(self.model.scale_log)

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
            if name in SCALE_KINDS and len(self.model.scale_log) > scale_before:
                entry = self.model.scale_log[-1]
                if any(any(exact.inside) for exact in entry["results"]):
                    points.append(f"guard_band/{name}")
        self.pending[seq] = (fields["opcode"], name, log_n, points)
        return status, detail

    def retired(self, seq, opcode, status, detail):
        if status < len(self.statuses):
            COVER.hit(f"status/{self.statuses[status]}")
        if status == 1 and 0 < detail < len(self.reasons):
            COVER.hit(f"invalid/{self.reasons[detail]}")
        entry = self.pending.pop(seq, None)
        if entry is None or entry[0] != opcode or entry[1] is None or status != 0:
            self.previous_log_n = None
            return
        _, _, log_n, points = entry
        for point in points:
            COVER.hit(point)
        if log_n is not None:
            if self.previous_log_n is not None and self.previous_log_n != log_n:
                COVER.hit("sequence/n_change")
            self.previous_log_n = log_n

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
