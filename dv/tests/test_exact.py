# =============================================================================
# test_exact.py : exactness of the scaling commands over Table 1 sets
# =============================================================================

import json
import os
import time

import cocotb

import rp_tables as rt
from rp_env import Env, TestFailure
from rp_scale import ScaleRunner, describe_set

# simulated time is no bound here; the environment's cycle limits are
HUGE = dict(timeout_time=100, timeout_unit="sec")
UNFINISHED = "the run stopped before its end; the counts are those checked until then"


class ExactRunner(ScaleRunner):
    """Also counts the coefficients inside the band that took the allowed off-by-one."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.off_by_one = {}

    def compare(self, entry, observed, values, labels):
        primes = entry["primes"]
        off = 0
        for poly, exact in enumerate(entry["results"]):
            for index in range(len(exact.values)):
                if not exact.inside[index]:
                    continue
                got = [limb[index] for limb in observed[poly]]
                allowed = [[value % prime for prime in primes] for value in exact.allowed(index)]
                if got != [exact.values[index] % prime for prime in primes] and got in allowed:
                    off += 1
        kind = entry["kind"] if entry.get("drop", 1) == 1 else f"{entry['kind']}/{entry['drop']}"
        self.off_by_one[kind] = self.off_by_one.get(kind, 0) + off
        return super().compare(entry, observed, values, labels)


def polys_that_fit(runner, kind, level, eval_domain=False, drop=1):
    """Up to 3 polynomials whose source, destination and scratch fit the scratchpad."""
    cfg = runner.env.cfg
    per_poly = runner.footprint(kind, level, 1, eval_domain, drop)
    return max(1, min(3, cfg.max_limbs(runner.params.log_n) // per_poly))


def composite_runs(level):
    """(name, drop) of the composite rescales that the level allows, and (name, reason) of the others."""
    runs, skipped = [], []
    for drop, text in ((2, "d = 2"), (level - 1, "d = l - 1")):
        name = f"rescale/{drop}"
        if drop < 2:
            skipped.append((f"rescale, {text}", f"level {level} allows no composite rescale, which needs "
                                                f"l >= d + 1 with d >= 2"))
        elif drop == 2 and text != "d = 2":
            skipped.append((f"rescale, {text}", f"d = l - 1 = 2 is the d = 2 run at level {level}"))
        elif drop + 1 > level:
            skipped.append((f"rescale, {text}", f"level {level} is below d + 1 = {drop + 1}"))
        else:
            runs.append((name, drop))
    return runs, skipped


@cocotb.test(**HUGE)
async def test_exactness(dut):
    table_log_n = int(os.environ.get("RP_EXACT_SET", "12"))
    target = int(os.environ.get("RP_EXACT_COEFS", "3072"))
    out = os.environ.get("RP_EXACT_OUT")
    env = Env(dut, 1)
    await env.start()
    await env.setup_ring(8)
    cfg = env.cfg
    params = rt.table1_set(table_log_n, cfg.word_bits, log_n=10)
    runner = ExactRunner(env, params, reuse=True)
    await env.run([runner.basis()])
    level = len(params.q)
    runs = [(kind, kind, None) for kind in ("modup", "moddown", "tqscale")]
    skipped = []
    if cfg.has_rescale:
        composite, skipped = composite_runs(level)
        runs += [("rescale", "rescale", None)] + [(name, "rescale", drop) for name, drop in composite]
    env.log.info("Table 1 set N = 2^%d, %s, run at N = 2^10 on %s", table_log_n, describe_set(params),
                 cfg.name)
    failure = None
    started = time.time()

    def write(failure_text):
        rows = []
        for name, _, _ in runs:
            seen, band, bad = runner.tally.counts.get(name, (0, 0, 0))
            rows.append({"build": cfg.name, "set": f"N=2^{table_log_n}", "log_q": params.q_product.bit_length(),
                         "q": len(params.q), "p": len(params.p), "command": name, "coefficients": seen,
                         "inside": band, "off_by_one": runner.off_by_one.get(name, 0), "wrong": bad})
        not_run = [{"build": cfg.name, "set": f"N=2^{table_log_n}", "command": name, "reason": reason}
                   for name, reason in skipped]
        if out:
            with open(out, "w") as handle:
                json.dump({"rows": rows, "not_run": not_run, "target": target, "failure": failure_text,
                           "seconds": round(time.time() - started), "cycles": env.ct.cycle,
                           "wrong_runs": runner.reports[:3]}, handle, indent=1)

    for name, reason in skipped:
        env.log.info("not run: %s, %s", name, reason)
    try:
        for name, kind, drop in runs:
            polys = polys_that_fit(runner, kind, level, drop=drop or 1)
            done = 0
            first = True
            while done < target:
                count, _ = await runner.case(kind, level, polys, False, directed=first,
                                             max_cycles=20_000_000, title=f"exactness, {name}", stop=False,
                                             drop=drop)
                done += count
                first = False
                # the counts so far, marked unfinished, so that a run stopped from outside still
                # leaves what it checked; the final write below replaces them
                write(UNFINISHED)
    except TestFailure as error:
        failure = error
    finally:
        for line in runner.tally.lines(f"N = 2^{table_log_n} {cfg.name}"):
            env.log.info(line)
        env.log.info("exactness run took %.0f s", time.time() - started)
        write(str(failure) if failure else "")
    if failure:
        raise failure
    if runner.reports:
        raise TestFailure(f"{len(runner.reports)} runs with wrong coefficients, the first:\n" + runner.reports[0])
