#!/usr/bin/env python3
# =============================================================================
# exact_check.py : check the file-driven exactness count
# =============================================================================
import argparse
import functools
import json
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import rp_model as rm  # noqa: E402
import rp_tables as rt  # noqa: E402

MAX_REPORT = 6
INT_KINDS  = ("modup_int", "tqscale_int")
RESCALES   = ("rescale", "rescale_2", "rescale_d")
HEX_LINE   = re.compile(r"[0-9a-fA-F]+")
DONE_LINE  = re.compile(r"exact_count: (\w+) (\d+) polynomials, (\d+) cycles from the first command, (\d+) in all")


class CheckError(Exception):
    pass


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

def read_hex(path, count):
    """Exactly count hex values, one a line; a short file or an unparsed line fails."""
    if not path.exists():
        raise CheckError(f"{path.name} is missing")
    values = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not HEX_LINE.fullmatch(text):
                raise CheckError(f"{path.name} line {number} is not a hex value: {text[:40]!r}")
            values.append(int(text, 16))
    if len(values) != count:
        raise CheckError(f"{path.name} holds {len(values)} values, {count} expected")
    return values


def read_run(folder, kind):
    """Cycles, seconds and load of the simulation of one command."""
    log = folder / f"{kind}.log"
    if not log.exists():
        raise CheckError(f"{log.name} is missing")
    match = None
    for line in log.read_text(errors="replace").splitlines():
        match = DONE_LINE.search(line) or match
    if not match or match.group(1) != kind:
        raise CheckError(f"{log.name} has no completion line")
    run = {"cycles": int(match.group(3)), "cycles_all": int(match.group(4))}
    timing = folder / f"{kind}.time"
    if not timing.exists():
        raise CheckError(f"{timing.name} is missing")
    fields = timing.read_text().split()
    try:
        start, end, status = float(fields[0]), float(fields[1]), int(fields[2])
    except (IndexError, ValueError) as error:
        raise CheckError(f"{timing.name} is not parsed: {error}") from error
    if status != 0:
        raise CheckError(f"the simulation of {kind} exited with status {status}")
    run["seconds"] = round(end - start, 1)
    # every simulated cycle, the basis broadcast included, over the wall time of the program
    run["rate"] = round(run["cycles_all"] / max(end - start, 0.001))
    run["load"] = " ".join(fields[3:6])
    return run


# -----------------------------------------------------------------------------
# Expected values, CRT reconstruction and round() in Python integers
# -----------------------------------------------------------------------------

def drop_count(kind, level):
    """Primes a rescale drops, from the kind alone, so that a wrong program field cannot pass."""
    return {"rescale": 1, "rescale_2": 2, "rescale_d": level - 1}[kind]


def skip_allowed(kind, level):
    """A composite rescale may be left out only where d leaves no prime or repeats another kind."""
    if kind == "rescale_2":
        return level < 3
    return kind == "rescale_d" and level < 4


def expected(kind, limbs, meta, level):
    q, p = meta["q"], meta["p"]
    if kind == "modup":
        return rm.modup_exact(limbs, q[:level])
    if kind == "moddown":
        return rm.moddown_exact(limbs, q[:level], p)
    if kind in RESCALES:
        return rm.rescale_exact(limbs, q[:level], drop=drop_count(kind, level))
    return rm.tqscale_exact(limbs, q, p, meta["t"])


def check_kind(folder, meta, kind, labels):
    info = meta["kinds"][kind]
    n = 1 << meta["log_n"]
    polys = meta["polys"]
    src_primes, out_primes = info["source_primes"], info["out_primes"]
    level = len(meta["q"])
    if kind in RESCALES and (src_primes != meta["q"][:level]
                             or out_primes != meta["q"][:level - drop_count(kind, level)]):
        raise CheckError(f"the primes of {kind} in meta.json do not match d = {drop_count(kind, level)}")
    sources = read_hex(folder / f"{kind}.src", polys * len(src_primes) * n)
    outputs = read_hex(folder / f"{kind}.out", polys * len(out_primes) * n)
    counts = {"coefficients": 0, "inside": 0, "off_by_one": 0, "wrong": 0, "wrong_inside": 0}
    report = []
    crt = rm.Crt.of(src_primes)
    for poly in range(polys):
        base = poly * len(src_primes) * n
        limbs = [sources[base + limb * n: base + (limb + 1) * n] for limb in range(len(src_primes))]
        for limb, prime in zip(limbs, src_primes):
            if any(value >= prime for value in limb):
                raise CheckError(f"{kind}.src polynomial {poly} holds a residue not below its prime")
        base = poly * len(out_primes) * n
        observed = [outputs[base + limb * n: base + (limb + 1) * n] for limb in range(len(out_primes))]
        result = expected(kind, limbs, meta, level)
        values = crt.values(limbs)
        for index in range(n):
            got = [limb[index] for limb in observed]
            exact = [result.values[index] % prime for prime in out_primes]
            where = None
            if result.inside[index]:
                counts["inside"] += 1
                if got != exact:
                    if got in ([value % prime for prime in out_primes] for value in result.allowed(index)):
                        counts["off_by_one"] += 1
                    else:
                        where = "inside the guard band, beyond the allowed off-by-one"
                        counts["wrong_inside"] += 1
            elif got != exact:
                where = "outside the guard band"
                counts["wrong"] += 1
            if where and len(report) < MAX_REPORT:
                report.append({"polynomial": poly, "coefficient": index, "where": where,
                               "label": labels.get(index) if poly == 0 else None, "input": values[index],
                               "input_residues": [limb[index] for limb in limbs], "expected": exact,
                               "observed": got})
        counts["coefficients"] += n
    return counts, report


# -----------------------------------------------------------------------------
# Integer forms: the formula, and the bounds from CRT-reconstructed integers
# -----------------------------------------------------------------------------

class Reconstruct:
    """CRT of one base, with the centred representative in [-M/2, M/2)."""

    def __init__(self, primes):
        self.modulus = rt.product(primes)
        self.weights = [(self.modulus // prime) * pow(self.modulus // prime, -1, prime) for prime in primes]

    def value(self, residues):
        return sum(r * w for r, w in zip(residues, self.weights)) % self.modulus

    def centred(self, residues):
        value = self.value(residues)
        return value - self.modulus if 2 * value >= self.modulus else value


def centre(value, modulus):
    value %= modulus
    return value - modulus if 2 * value >= modulus else value


@functools.lru_cache(maxsize=None)
def lift_constants(base, aux, lift):
    big_q = rt.product(base)
    cofactors = [big_q // prime for prime in base]
    ymul = [lift * pow(cofactor, -1, prime) % prime for cofactor, prime in zip(cofactors, base)]
    return big_q, cofactors, ymul, pow(big_q, -1, lift)


def modup_int_formula(xs, base, aux, lift):
    """Q limbs copied, then [c']_{a_j} with c' = (c'' + r Q_l) / m~."""
    big_q, cofactors, ymul, q_inverse = lift_constants(tuple(base), tuple(aux), lift)
    partial = sum((x * factor % prime) * cofactor
                  for x, factor, prime, cofactor in zip(xs, ymul, base, cofactors))
    r = centre(-partial * q_inverse, lift)
    total = partial + r * big_q
    if total % lift:
        raise CheckError("c'' + r Q_l is not a multiple of m~")
    lifted = total // lift
    return list(xs) + [lifted % prime for prime in aux]


@functools.lru_cache(maxsize=None)
def floor_constants(base, aux, t):
    big_q = rt.product(base)
    ymul = [t * pow(big_q // prime, -1, prime) % prime for prime in base]
    own = [t * pow(big_q, -1, prime) % prime for prime in aux]
    inverses = [[pow(q, -1, prime) for q in base] for prime in aux]
    b_primes, m_sk = aux[:-1], aux[-1]
    big_b = rt.product(b_primes)
    zmul = [pow(big_b // b, -1, b) for b in b_primes]
    return ymul, own, inverses, big_b, zmul, pow(big_b, -1, m_sk)


def tqscale_int_formula(xs, base, aux, t):
    """Fast floor into every A prime, then Shenoy-Kumaresan from B with m_sk into Q."""
    ymul, own, inverses, big_b, zmul, b_inverse = floor_constants(tuple(base), tuple(aux), t)
    ys = [x * factor % prime for x, factor, prime in zip(xs[:len(base)], ymul, base)]
    floors = []
    for x_aux, prime, factor, row in zip(xs[len(base):], aux, own, inverses):
        floors.append((factor * x_aux - sum(y * inverse for y, inverse in zip(ys, row))) % prime)
    b_primes, m_sk = aux[:-1], aux[-1]
    total = sum((e * factor % b) * (big_b // b) for e, factor, b in zip(floors, zmul, b_primes))
    alpha = centre((total - floors[-1]) * b_inverse, m_sk)
    return [(total - alpha * big_b) % prime for prime in base]


def check_int_kind(folder, meta, kind, labels):
    info = meta["kinds"][kind]
    n = 1 << meta["log_n"]
    polys = meta["polys"]
    src_primes, out_primes = info["source_primes"], info["out_primes"]
    q, aux = meta["q"], info["a"]
    level = len(q)
    lift = 1 << info["lift_e"]
    sources = read_hex(folder / f"{kind}.src", polys * len(src_primes) * n)
    outputs = read_hex(folder / f"{kind}.out", polys * len(out_primes) * n)
    counts = {"coefficients": 0, "inside": 0, "off_by_one": 0, "wrong": 0, "wrong_inside": 0, "bound": 0,
              "plus_q": 0, "minus_q": 0, "shifted_directed": 0, "beyond_range": 0, "u": {}}
    report = []
    source_crt = Reconstruct(src_primes)
    q_crt = Reconstruct(q)
    big_q = rt.product(q)
    big_b = rt.product(aux[:-1])
    range_limit = big_b * (aux[-1] - 2 * len(aux) + 2)
    for poly in range(polys):
        base = poly * len(src_primes) * n
        limbs = [sources[base + limb * n: base + (limb + 1) * n] for limb in range(len(src_primes))]
        for limb, prime in zip(limbs, src_primes):
            if any(value >= prime for value in limb):
                raise CheckError(f"{kind}.src polynomial {poly} holds a residue not below its prime")
        base = poly * len(out_primes) * n
        observed = [outputs[base + limb * n: base + (limb + 1) * n] for limb in range(len(out_primes))]
        for index in range(n):
            xs = [limb[index] for limb in limbs]
            got = [limb[index] for limb in observed]
            faults = []

            # (a) the formula of the specification
            if kind == "modup_int":
                exact = modup_int_formula(xs, q, aux, lift)
            else:
                exact = tqscale_int_formula(xs, q, aux, meta["t"])
            if got != exact:
                counts["wrong"] += 1
                faults.append("differs from the formula")

            # (b) the bounds, from CRT-reconstructed integers only
            if kind == "modup_int":
                x_c = source_crt.centred(xs)
                shift = None
                if got[:level] == xs:
                    for delta in (0, 1, -1):
                        value = x_c + delta * big_q
                        if all(value % prime == residue for prime, residue in zip(aux, got[level:])) \
                                and 2 * lift * abs(value) < big_q * (lift + 2 * level):
                            shift = delta
                            break
                if shift is None:
                    counts["bound"] += 1
                    faults.append("c' is not x_c or x_c +- Q_l within |c'| < Q_l (1/2 + l / m~)")
                elif shift:
                    counts["plus_q" if shift > 0 else "minus_q"] += 1
                    counts["shifted_directed"] += int(poly == 0 and index in labels)
            else:
                value = source_crt.centred(xs)
                floor = meta["t"] * value // big_q
                rounded = (2 * meta["t"] * value + big_q) // (2 * big_q)
                if 2 * (abs(floor) + level) >= range_limit:
                    counts["beyond_range"] += 1
                else:
                    # The result is known modulo Q only, and |E| may exceed Q/2, so its distance
                    # from floor(t X / Q) and round(t X / Q) is taken as a centred residue.
                    result = q_crt.value(got)
                    below = centre(floor - result, big_q)
                    below = below if -2 * level <= below <= 2 * level else "other"
                    counts["u"][below] = counts["u"].get(below, 0) + 1
                    if not 0 <= centre(rounded - result, big_q) <= level:
                        counts["bound"] += 1
                        faults.append("result not congruent to one in [round(t X / Q) - L, round(t X / Q)]")
            if faults and len(report) < MAX_REPORT:
                report.append({"polynomial": poly, "coefficient": index, "where": ", ".join(faults),
                               "label": labels.get(index) if poly == 0 else None,
                               "input": source_crt.value(xs), "input_residues": xs, "expected": exact,
                               "observed": got})
        counts["coefficients"] += n
    order = sorted(counts["u"], key=lambda u: (u == "other", 0 if u == "other" else u))
    counts["u"] = {str(key): counts["u"][key] for key in order}
    return counts, report


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--target", type=int, required=True, help="coefficients needed per command")
    parser.add_argument("--make-target", required=True)
    parser.add_argument("--kinds", help="commands the run targets ran, each of which needs a row")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    folder = Path(args.dir)
    meta = json.loads((folder / "meta.json").read_text())
    params = rt.table1_set(meta["set"], meta["word_bits"], log_n=meta["log_n"])
    if params.q != meta["q"] or params.p != meta["p"]:
        raise SystemExit(f"{folder}/meta.json does not hold the primes of the Table 1 set")
    labels = {}
    for line in (folder / "directed.txt").read_text().splitlines():
        kind, index, label = line.split(" ", 2)
        labels.setdefault(kind, {})[int(index)] = label

    level = len(meta["q"])
    not_run = meta.get("not_run", {})
    kinds = list(meta["kinds"]) + [kind for kind in not_run if kind not in meta["kinds"]]
    for kind in (args.kinds or "").split():
        if kind not in kinds:
            kinds.append(kind)
    rows = []
    passed = failed = skipped = 0
    for kind in kinds:
        row = {"build": meta["build"], "set": meta["set"], "q": len(meta["q"]), "p": len(meta["p"]),
               "log_q": rt.product(meta["q"]).bit_length(), "command": kind, "target": args.make_target,
               "coefficients": 0, "inside": 0, "off_by_one": 0, "wrong": 0, "wrong_inside": 0,
               "cycles": None, "cycles_all": None, "seconds": None, "rate": None, "load": None, "failure": "",
               "not_run": "", "report": []}
        if kind in RESCALES:
            row["drop"] = drop_count(kind, level)

        # commands the level rules out
        if kind in not_run and kind not in meta["kinds"]:
            if skip_allowed(kind, level):
                row["not_run"] = not_run[kind]
                skipped += 1
                print(f"{meta['build']} N=2^{meta['set']} {kind:<9} not run ({not_run[kind]})")
            else:
                row["failure"] = f"left out although the level of {level} Q primes allows it"
                failed += 1
                print(f"{meta['build']} N=2^{meta['set']} {kind:<9} FAIL ({row['failure']})")
            rows.append(row)
            continue

        try:
            if kind not in meta["kinds"]:
                raise CheckError(f"{kind} is not in meta.json")
            row.update(read_run(folder, kind))
            if kind == "modup_int":
                row["lift_e"] = meta["kinds"][kind]["lift_e"]
            if kind in INT_KINDS:
                counts, report = check_int_kind(folder, meta, kind, labels.get(kind, {}))
            else:
                counts, report = check_kind(folder, meta, kind, labels.get(kind, {}))
            row.update(counts)
            row["report"] = report
            if counts["coefficients"] < args.target:
                row["failure"] = f"{counts['coefficients']} coefficients, fewer than {args.target}"
            elif kind in INT_KINDS and (counts["wrong"] or counts["bound"]):
                row["failure"] = (f"{counts['wrong']} differ from the formula, "
                                  f"{counts['bound']} outside the bound")
            elif counts["wrong"] or counts["wrong_inside"]:
                row["failure"] = (f"{counts['wrong']} wrong outside the guard band, "
                                  f"{counts['wrong_inside']} beyond the off-by-one inside it")
        except CheckError as error:
            row["failure"] = str(error)
        good = not row["failure"]
        passed += good
        failed += not good
        rate = row["rate"] or "-"
        if kind in INT_KINDS:
            extra = (f"c' = x_c + Q_l {row.get('plus_q', 0)}, x_c - Q_l {row.get('minus_q', 0)} "
                     f"({row.get('shifted_directed', 0)} of them directed)"
                     if kind == "modup_int" else
                     f"u {row.get('u', {})}, {row.get('beyond_range', 0)} beyond the range of the bound")
            print(f"{meta['build']} N=2^{meta['set']} {kind:<11} {row['coefficients']:>8} coefficients, "
                  f"{row['wrong']} differ from the formula, {row.get('bound', 0)} outside the bound, "
                  f"{extra}, {row['cycles']} cycles, {rate} cycles/s: "
                  + ("pass" if good else f"FAIL ({row['failure']})"))
        else:
            print(f"{meta['build']} N=2^{meta['set']} {kind:<9} {row['coefficients']:>8} coefficients, "
                  f"{row['inside']:>4} inside the band, {row['off_by_one']:>3} off by one there, "
                  f"{row['wrong']} wrong outside it, {row['cycles']} cycles, {rate} cycles/s: "
                  + ("pass" if good else f"FAIL ({row['failure']})"))
        for case in row["report"]:
            print(f"  polynomial {case['polynomial']} coefficient {case['coefficient']} ({case['where']}"
                  + (f", directed input '{case['label']}'" if case["label"] else "") + f"): x = {case['input']}"
                  + f"\n    residues {case['input_residues']}\n    expected {case['expected']}"
                  + f"\n    observed {case['observed']}")
        rows.append(row)
    Path(args.out).write_text(json.dumps({"rows": rows, "coefficients": args.target}, indent=1))
    print(f"{passed} passed, {failed} failed" + (f", {skipped} not run" if skipped else ""))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
