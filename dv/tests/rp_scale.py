# =============================================================================
# rp_scale.py : scaling command cases and their band-aware checks
# =============================================================================

import random

import rp_model as rm
import rp_tables as rt
from rp_env import Env, TestFailure

CONV_BASE = 0x0090_0000
MAX_REPORT = 6


def describe_set(params):
    return (f"log2 N {params.log_n}, Q {len(params.q)} primes ({params.q_product.bit_length()} bits), "
            f"P {len(params.p)} primes, t {params.t}")


class Tally:
    """Coefficients seen, inside the guard band and wrong outside it, per command."""

    def __init__(self):
        self.counts = {}

    def add(self, kind, coefficients, inside, wrong):
        seen, band, bad = self.counts.get(kind, (0, 0, 0))
        self.counts[kind] = (seen + coefficients, band + inside, bad + wrong)

    def lines(self, title=""):
        out = [f"{title:<24} {'command':<8} {'coefficients':>12} {'inside band':>11} {'wrong outside':>13}"]
        for kind, (seen, band, bad) in self.counts.items():
            out.append(f"{'':<24} {kind:<8} {seen:>12} {band:>11} {bad:>13}")
        return out


class ScaleRunner:
    """Loads a source, runs one scaling command, stores and checks its destination.

    Every check failure raises with the command sequence, the expected values and
    the observed values, so that it can be replayed on its own.
    """

    def __init__(self, env: Env, params, number=0, table_addr=None, reuse=False):
        self.env = env
        self.reuse = reuse
        self.areas = {}
        self.params = params
        self.number = number
        self.table_addr = env.table_addr(number) if table_addr is None else table_addr
        self.rows_limb = env.cfg.rows_per_limb(params.log_n)
        self.rng = random.Random(params.q[0] ^ number)
        self.tally = Tally()
        self.reports = []
        self.basis_line = None
        self.conversion = {}
        self.conv_next = CONV_BASE + number * 0x10000

    # -------------------------------------------------------------------------
    # Set-up
    # -------------------------------------------------------------------------

    def basis(self):
        self.env.put_table(self.number, self.params, self.table_addr)
        self.basis_line = f"basis {self.number} tbl=0x{self.table_addr:x}"
        return self.basis_line

    def conversion_table(self, level):
        """The modup table of level l, in the memory of the key port only."""
        if level not in self.conversion:
            data = self.params.conversion_bytes(level)
            addr = self.conv_next
            self.conv_next += (len(data) + 0xFFF) & ~0xFFF
            self.env.poke("key", addr, data)
            self.conversion[level] = (addr, len(data))
        return self.conversion[level]

    def source_primes(self, kind, level):
        return self.params.q[:level] + ([] if kind in ("modup", "rescale") else self.params.p)

    def source(self, kind, level, polys, directed=True, drop=1):
        """Coefficient-domain columns per polynomial and the labels of the directed ones."""
        primes = self.source_primes(kind, level)
        modulus = rt.product(primes)
        n = self.params.n
        cases = rm.directed_values(kind, self.params, level, self.rng, drop) if directed else []
        values = []
        for poly in range(polys):
            column = [x for _, x in cases] if poly == 0 else []
            column += [self.rng.randrange(modulus) for _ in range(n - len(column))]
            values.append(column)
        labels = {index: label for index, (label, _) in enumerate(cases)}
        return primes, values, labels

    def image(self, primes, values, eval_domain):
        out = []
        for column in values:
            limbs = [[x % prime for x in column] for prime in primes]
            if eval_domain:
                limbs = [rm.ntt_forward(limb, prime, self.psi(prime)) for limb, prime in zip(limbs, primes)]
            out.append(limbs)
        return out

    def address(self, role, size):
        """A fresh image area, or with reuse the same one for each role and size, to bound memory."""
        if not self.reuse:
            return self.env.allocate(size)
        if (role, size) not in self.areas:
            self.areas[(role, size)] = self.env.allocate(size)
        return self.areas[(role, size)]

    def psi(self, prime):
        return self.params.psi[self.params.primes.index(prime)]

    # -------------------------------------------------------------------------
    # Descriptors
    # -------------------------------------------------------------------------

    def scratch_limbs(self, kind, level, polys, eval_domain, drop=1):
        q_count, k = len(self.params.q), len(self.params.p)
        return polys * rm.SCRATCH_LIMBS[kind][int(eval_domain)](level, k, q_count, max(drop, 1))

    def out_limbs(self, kind, level, drop=1):
        return {"modup": level + len(self.params.p), "moddown": level, "rescale": level - max(drop, 1),
                "tqscale": len(self.params.q)}[kind]

    def footprint(self, kind, level, polys, eval_domain, drop=1):
        """Limbs of source, destination and scratch together."""
        return (polys * (len(self.source_primes(kind, level)) + self.out_limbs(kind, level, drop))
                + self.scratch_limbs(kind, level, polys, eval_domain, drop))

    def command_line(self, kind, dst, src, level, row, scratch, scratch_row, drop=None):
        line = f"{kind} h{dst} h{src} row={row} scratch=h{scratch}@{scratch_row}"
        if drop is not None:
            line += f" drop={drop}"
        if kind == "modup":
            addr, _ = self.conversion_table(level)
            line += f" tbl=0x{addr:x}"
        if kind == "tqscale":
            line += f" t={self.params.t}"
        return line

    def load_line(self, handle, kind, level, polys, eval_domain, row, image):
        env = self.env
        addr = self.address("load", sum(len(limb) for poly in image for limb in poly) * env.cfg.word_bytes)
        env.put_image(addr, image)
        flags = ("eval" if eval_domain else "coef") + (" p" if kind in ("moddown", "tqscale") else "")
        return (f"load h{handle} 0x{addr:x} set={self.number} level={level} polys={polys} {flags} "
                f"row={row}")

    # -------------------------------------------------------------------------
    # One case
    # -------------------------------------------------------------------------

    def prepare(self, kind, level, polys=1, eval_domain=False, handles=(1, 2, 3), base_row=0, directed=True,
                title="", drop=None):
        """The load and command of one case, placed from base_row on, and what its check needs.

        drop None leaves the field at 0; a rescale case with a drop counts under rescale/d."""
        src, dst, scratch = handles
        count = 1 if drop is None else max(drop, 1)
        primes, values, labels = self.source(kind, level, polys, directed, count)
        image = self.image(primes, values, eval_domain)
        rows = self.rows_limb
        dst_row = base_row + polys * len(primes) * rows
        scratch_row = dst_row + polys * self.out_limbs(kind, level, count) * rows
        end_row = scratch_row + self.scratch_limbs(kind, level, polys, eval_domain, count) * rows
        return {
            "kind": kind, "level": level, "polys": polys, "eval": eval_domain, "dst": dst, "title": title,
            "values": values, "labels": labels, "end_row": end_row, "entry": None, "store": None,
            "drop": drop, "tally": kind if drop is None else f"{kind}/{count}",
            "dst_row": dst_row, "scratch_row": scratch_row, "handles": handles,
            "load": self.load_line(src, kind, level, polys, eval_domain, base_row, image),
            "command": self.command_line(kind, dst, src, level, dst_row, scratch, scratch_row, drop),
        }

    async def submit_command(self, case):
        model = self.env.model
        before = len(model.scale_log)
        await self.env.submit([case["command"]])
        if len(model.scale_log) > before:
            case["entry"] = model.scale_log[-1]

    async def submit_store(self, case):
        if case["entry"] is not None:
            case["store_addr"] = self.address("store", self.env.model.image_size(case["dst"]))
            case["store"] = f"store h{case['dst']} 0x{case['store_addr']:x}"
            await self.env.submit([case["store"]])

    async def case(self, kind, level, polys=1, eval_domain=False, handles=(1, 2, 3), base_row=0,
                   directed=True, max_cycles=2_000_000, title="", stop=True, drop=None):
        """Load, command and store; returns (coefficients, inside band) once every check passed.

        With stop False, wrong coefficients are counted and reported in self.reports, and the
        run goes on; a wrong status still raises.
        """
        case = self.prepare(kind, level, polys, eval_domain, handles, base_row, directed, title, drop)
        await self.env.submit([case["load"]])
        await self.submit_command(case)
        await self.submit_store(case)
        await self.env.wait_retired(max_cycles=max_cycles)
        return await self.verify(case, stop)

    async def verify(self, case, stop=True, sequence=None):
        """Records, then the stored destination coefficient by coefficient, then the whole model check."""
        env = self.env
        sequence = sequence or [self.basis_line, case["load"], case["command"]] + (
            [case["store"]] if case["store"] else [])
        header = self.header(case["kind"], case["level"], case["polys"], case["eval"], sequence, case["title"],
                             case.get("drop"))
        problems = env.check_records()
        if problems:
            raise TestFailure(header + "\n" + "\n".join(problems))
        entry = case["entry"]
        if entry is None:
            # every caller expects a result, so a command that the model refused checks nothing
            raise TestFailure(header + "\nthe model produced no result for this command: "
                              + rm.record_text(env.model.records[-1]))
        polys = case["polys"]
        observed = env.get_image(case["store_addr"], polys, len(entry["primes"]), self.params.n)
        inside, wrong, report = self.compare(entry, observed, case["values"], case["labels"])
        self.tally.add(case.get("tally", case["kind"]), polys * self.params.n, inside, wrong)
        if report and stop:
            raise TestFailure(header + "\n" + "\n".join(report))
        if report:
            self.reports.append(header + "\n" + "\n".join(report))
            return polys * self.params.n, inside
        await env.check()
        return polys * self.params.n, inside

    def header(self, kind, level, polys, eval_domain, sequence, title, drop=None):
        domain = "evaluation" if eval_domain else "coefficient"
        dropped = "" if drop is None else f", drop {drop}"
        text = [f"{title or kind}: {self.env.cfg.name}, set {self.number} ({describe_set(self.params)}), "
                f"level {level}{dropped}, {polys} polynomial(s), {domain} domain", "commands:"]
        text += [f"  {line}" for line in sequence]
        return "\n".join(text)

    def compare(self, entry, observed, values, labels):
        """Band-aware comparison in the coefficient domain."""
        primes = entry["primes"]
        inside = wrong = 0
        report = []
        for poly, exact in enumerate(entry["results"]):
            limbs = observed[poly]
            if entry["eval"]:
                limbs = [rm.ntt_inverse(limb, prime, self.psi(prime)) for limb, prime in zip(limbs, primes)]
            for index in range(len(exact.values)):
                got = [limb[index] for limb in limbs]
                allowed = [[value % prime for prime in primes] for value in exact.allowed(index)]
                if exact.inside[index]:
                    inside += 1
                    if got in allowed:
                        continue
                    where = "inside the guard band, beyond the allowed off-by-one"
                elif got == allowed[0]:
                    continue
                else:
                    where = "outside the guard band"
                wrong += 1
                if len(report) < MAX_REPORT:
                    label = labels.get(index) if poly == 0 else None
                    report.append(
                        f"polynomial {poly} coefficient {index} ({where}"
                        + (f", directed input '{label}'" if label else "") + f"): input x = {values[poly][index]}\n"
                        + f"    expected {allowed[0]}\n    observed {got}")
        if wrong > len(report):
            report.append(f"... {wrong} wrong coefficients in all")
        return inside, wrong, report


def patch_status(env, seq, status):
    """An outcome the model cannot predict (an injected scratchpad error): the record and its effects."""
    model = env.model
    for record in model.records:
        if record["seq"] == seq:
            record["status"] = status
    if status != rm.OK:
        model.irq_status |= rm.IRQ_ERROR
