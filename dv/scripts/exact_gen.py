#!/usr/bin/env python3
# =============================================================================
# exact_gen.py : input files of the file-driven exactness count
# =============================================================================
import argparse
import json
import random
import sys
from fractions import Fraction
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import rp_model as rm  # noqa: E402
import rp_tables as rt  # noqa: E402

# micro-operation codes of the conversion path
BOP_EXT_QP = 1
BOP_EXT_PQ = 2
BOP_LIFT   = 3
BOP_TQ     = 4
LOP_COPY   = 5
LOP_SMUL   = 6

# step kinds of the program file
STEP_CONV  = 1
STEP_BOP   = 2
STEP_LOP   = 3
STEP_DRAIN = 4

BUILDS     = {"w64_exact": 64, "w32_exact": 32}
LANES      = 8
LOG_N      = 10
KINDS      = ("modup", "moddown", "tqscale", "rescale")

# further offsets from one half around the edge of the 2^-40 band
EDGE_OFFSETS = [
    ("edge, 2^-40",          Fraction(1, 1 << 40)),
    ("inside, 2^-40 - 2^-50", Fraction(1, 1 << 40) - Fraction(1, 1 << 50)),
    ("inside, 2^-45",        Fraction(1, 1 << 45)),
]


# -----------------------------------------------------------------------------
# Parameter set and layout
# -----------------------------------------------------------------------------

class Layout:
    """Rows of the source, destination and scratch regions, as the path testbench places them."""

    def __init__(self, params):
        self.row_coefs = 2 * LANES
        self.rows_limb = params.n // self.row_coefs
        limbs = len(params.primes)
        self.src = 0
        self.dst = limbs * self.rows_limb
        self.scr = 2 * limbs * self.rows_limb


def source_primes(params, kind, level):
    return params.q[:level] + ([] if kind in ("modup", "rescale") else params.p)


def out_primes(params, kind, level):
    return {"modup": params.q[:level] + params.p, "moddown": params.q[:level],
            "rescale": params.q[:level - 1], "tqscale": params.q}[kind]


# -----------------------------------------------------------------------------
# Programs
# -----------------------------------------------------------------------------

def program(params, layout, kind, level):
    """The steps that the command unit sends for one polynomial in the coefficient domain."""
    rows = layout.rows_limb
    src, dst, scr = layout.src, layout.dst, layout.scr
    p_count, q_count = len(params.p), len(params.q)
    limit = 200 * rows * (level + 8) * (p_count + 4)

    def bop(op, src_row, dst_row, aux_row=0):
        return [STEP_BOP, op, level, p_count, q_count, src_row, aux_row, dst_row]

    def lop(op, prime, src_a, src_b, dst_row, constant=None):
        return [STEP_LOP, op, prime, src_a, src_b, dst_row, int(constant is not None), constant or 0]

    drain = [STEP_DRAIN, limit, 0, 0, 0, 0, 0, 0]
    steps = []
    if kind == "modup":
        steps.append([STEP_CONV, 0, 0, 0, 0, 0, 0, 0])
        for i in range(level):
            steps.append(lop(LOP_COPY, i, src + i * rows, 0, dst + i * rows))
        steps.append(bop(BOP_EXT_QP, src, dst + level * rows))
    elif kind == "moddown":
        steps += [bop(BOP_EXT_PQ, src + level * rows, scr), drain]
        for i in range(level):
            steps.append(lop(LOP_SMUL, i, src + i * rows, scr + i * rows, dst + i * rows, rm.TBL_MD_PINV + i))
    elif kind == "rescale":
        m = level - 1
        steps += [bop(BOP_LIFT, src + m * rows, scr), drain]
        for i in range(m):
            steps.append(lop(LOP_SMUL, i, src + i * rows, scr + i * rows, dst + i * rows,
                             rm.TBL_RS_QINV + m * (m - 1) // 2 + i))
    else:
        steps += [bop(BOP_TQ, src, scr, aux_row=src + level * rows), drain, bop(BOP_EXT_PQ, scr, dst)]
    steps.append(drain)
    return steps


# -----------------------------------------------------------------------------
# Directed inputs
# -----------------------------------------------------------------------------

def edge_values(kind, params, level, rng):
    """(label, x) pairs at and just inside the edge of the guard band."""
    big_q = rt.product(params.q[:level])
    big_p = params.p_product

    def near(modulus):
        out = []
        for label, offset in EDGE_OFFSETS:
            for sign, name in ((1, "+"), (-1, "-")):
                out.append((f"half {name} ({label.split(', ')[1]}), {label.split(',')[0]}",
                            round(modulus * (Fraction(1, 2) + sign * offset)) % modulus))
        return out

    if kind == "modup":
        return near(big_q)
    if kind == "moddown":
        return [(label, rng.randrange(big_q) * big_p + value) for label, value in near(big_p)]
    if kind == "rescale":
        return []
    modulus = big_q * big_p
    t = params.t
    inverse = pow(t, -1, big_q)
    cases = [(f"t x / Q {label}", value * inverse % big_q + big_q * rng.randrange(big_p))
             for label, value in near(big_q)]
    for label, offset in EDGE_OFFSETS:
        for sign, name in ((1, "P/2"), (-1, "-P/2")):
            target = round(big_p * (Fraction(1, 2) - offset)) * sign % big_p
            rounded = target + big_p * rng.randrange(max(1, t - 1))
            cases.append((f"y at {name} less ({label.split(', ')[1]}) P, {label.split(',')[0]}",
                          rm.round_div(rounded * big_q, t) % modulus))
    return cases


# -----------------------------------------------------------------------------
# Files
# -----------------------------------------------------------------------------

def hex_lines(values, digits):
    return "".join(f"{value:0{digits}x}\n" for value in values)


def write_kind(folder, params, layout, kind, polys, seed, directed_file):
    level = len(params.q)
    rng = random.Random(seed * 7919 + params.q[0] % 65521 + KINDS.index(kind))
    primes = source_primes(params, kind, level)
    modulus = rt.product(primes)
    steps = program(params, layout, kind, level)
    conv = []
    if kind == "modup":
        conv = params.conversion_words(level)
        conv += [0] * (-len(conv) % 8)
    outs = out_primes(params, kind, level)
    header = [polys, len(primes), len(outs), layout.src, layout.dst, layout.rows_limb, params.log_n, len(steps),
              len(conv)]
    with open(folder / f"{kind}.prog", "w") as handle:
        handle.write(" ".join(f"{value:x}" for value in header) + "\n")
        for step in steps:
            handle.write(" ".join(f"{value:x}" for value in step) + "\n")
        handle.write(hex_lines((word & rt.MASK64 for word in conv), 16))

    cases = rm.directed_values(kind, params, level, rng) + edge_values(kind, params, level, rng)
    if len(cases) > params.n:
        raise SystemExit(f"{kind}: {len(cases)} directed inputs do not fit one polynomial")
    for index, (label, _) in enumerate(cases):
        directed_file.write(f"{kind} {index} {label}\n")
    digits = params.word_bits // 4
    with open(folder / f"{kind}.src", "w") as handle:
        for poly in range(polys):
            values = [x for _, x in cases] if poly == 0 else []
            values += [rng.randrange(modulus) for _ in range(params.n - len(values))]
            for prime in primes:
                handle.write(hex_lines((x % prime for x in values), digits))
    return {"source_primes": primes, "out_primes": outs, "steps": len(steps), "directed": len(cases)}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    parser.add_argument("--set", type=int, choices=sorted(rt.TABLE1_LOG_Q), required=True)
    parser.add_argument("--coefficients", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kinds", default=",".join(KINDS))
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    word_bits = BUILDS[args.build]
    params = rt.table1_set(args.set, word_bits, log_n=LOG_N)
    layout = Layout(params)
    kinds = [kind for kind in args.kinds.split(",") if kind and (kind != "rescale" or word_bits == 64)]
    polys = -(-args.coefficients // params.n)
    folder = Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)
    for stale in folder.glob("*.out"):
        stale.unlink()

    (folder / "basis.hex").write_text(hex_lines((word & rt.MASK64 for word in params.words()), 16))
    meta = {"build": args.build, "set": args.set, "word_bits": word_bits, "log_n": params.log_n,
            "q": params.q, "p": params.p, "t": params.t, "coefficients": args.coefficients, "polys": polys,
            "seed": args.seed, "kinds": {}}
    with open(folder / "directed.txt", "w") as directed_file:
        for kind in kinds:
            meta["kinds"][kind] = write_kind(folder, params, layout, kind, polys, args.seed, directed_file)
    (folder / "meta.json").write_text(json.dumps(meta, indent=1))
    print(f"{args.build} N = 2^{args.set}: {len(params.q)} + {len(params.p)} primes, {polys} polynomials "
          f"of {params.n} per command, {', '.join(kinds)} in {folder}")


if __name__ == "__main__":
    main()
