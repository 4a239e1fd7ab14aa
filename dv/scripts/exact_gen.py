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
BOP_ILIFT  = 7
BOP_IFLOOR = 8
BOP_ISK    = 9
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
KINDS      = ("modup", "moddown", "tqscale", "rescale", "modup_int", "tqscale_int", "rescale_2", "rescale_d")
INT_KINDS  = ("modup_int", "tqscale_int")
RESCALES   = ("rescale", "rescale_2", "rescale_d")
STEP_WORDS = 10

# exponent e of m~ = 2^e for modup int, so that each build and each set runs both ends
LIFT_E = {("w64_exact", 12): 16, ("w64_exact", 13): 32, ("w64_exact", 14): 16, ("w64_exact", 15): 32,
          ("w64_exact", 16): 16, ("w32_exact", 12): 32, ("w32_exact", 13): 16, ("w32_exact", 14): 32,
          ("w32_exact", 15): 16, ("w32_exact", 16): 32}

# integer table words, offsets inside one part
INT_YINV   = 64
INT_CORR   = 128
INT_AUX    = 192
INT_MAC    = 256
INT_SK     = 2048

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


def drop_count(kind, level):
    return {"rescale": 1, "rescale_2": 2, "rescale_d": level - 1}[kind]


def skip_reason(kind, level):
    """Why a composite rescale cannot run at this level, or None when it can."""
    if kind == "rescale_2" and level < 3:
        return f"d = 2 needs at least 3 Q primes, the set has {level}"
    if kind == "rescale_d" and level < 4:
        return (f"d = l - 1 = {level - 1} is the single-prime rescale" if level == 2 else
                f"d = l - 1 = {level - 1} is the command rescale_2" if level == 3 else
                f"d = l - 1 needs at least 2 Q primes, the set has {level}")
    return None


def source_primes(params, kind, level):
    if kind == "modup_int":
        return params.q[:level]
    return params.q[:level] + ([] if kind == "modup" or kind in RESCALES else params.p)


def out_primes(params, kind, level):
    if kind in RESCALES:
        return params.q[:level - drop_count(kind, level)]
    return {"modup": params.q[:level] + params.p, "moddown": params.q[:level], "tqscale": params.q,
            "modup_int": params.q[:level] + params.p, "tqscale_int": params.q}[kind]


# -----------------------------------------------------------------------------
# Auxiliary base and integer tables
# -----------------------------------------------------------------------------

class AuxSet:
    """A Table 1 set with no P primes and its four P primes taken as the auxiliary base A."""

    def __init__(self, params, lift_e, rng, reserved="random"):
        self.params = params
        self.q = params.q
        self.a = params.p
        self.b = self.a[:-1]
        self.m_sk = self.a[-1]
        self.t = params.t
        self.lift_e = lift_e
        self.radix = params.radix
        self.rng = rng
        self.reserved = reserved

    def header(self):
        return self.params.log_n | (len(self.q) << 8) | (len(self.a) << 24)

    def words(self):
        """The set's table: Q primes as in the set, then the A primes at index Q + j."""
        params, radix = self.params, self.radix
        base = rt.ParamSet(params.log_n, self.q, [], self.t, params.word_bits, psi=params.psi[:len(self.q)])
        table = base.words()
        table[rt.TBL_HEADER] = self.header()
        for j, (prime, root) in enumerate(zip(self.a, params.psi[len(self.q):])):
            index = len(self.q) + j
            table[rt.TBL_PRIME + index] = prime
            table[rt.TBL_QINV + index] = (-pow(prime, -1, radix)) % radix
            table[rt.TBL_R2 + index] = radix * radix % prime
            table[rt.TBL_HALF + index] = pow(2, -1, prime) * radix % prime
            root_inv = pow(root, -1, prime)
            for stage in range(params.log_n):
                table[rt.TBL_SEED + 32 * index + stage] = pow(root, 1 << stage, prime) * radix % prime
                table[rt.TBL_SEED + 32 * index + rt.TBL_SEED_INV + stage] = (
                    pow(root_inv, 1 << stage, prime) * radix % prime)
            rho = (1 << 128) // prime
            table[rt.TBL_RECIP + 2 * index] = rho & rt.MASK64
            table[rt.TBL_RECIP + 2 * index + 1] = rho >> 64
        return table

    def blank(self, count):
        """Reserved words hold random values unless asked otherwise, since the engine must not read them."""
        if self.reserved == "zero":
            return [0] * count
        return [self.rng.randrange(self.radix) for _ in range(count)]

    def lift_words(self, level):
        """modup int table of level l, 256 + (k_a + 1) l words."""
        square = self.radix * self.radix
        base = self.q[:level]
        big_q = rt.product(base)
        lift = 1 << self.lift_e
        words = self.blank(INT_MAC + (len(self.a) + 1) * level)
        for s, prime in enumerate(base):
            words[INT_YINV + s] = lift * pow(big_q // prime, -1, prime) * self.radix % prime
            words[INT_MAC + s] = -pow(prime, -1, lift) % lift
        for j, prime in enumerate(self.a):
            lift_inverse = pow(lift, -1, prime)
            words[INT_CORR + j + 1] = big_q * lift_inverse * square % prime
            words[INT_AUX + j + 1] = -big_q * square % prime
            for s, source in enumerate(base):
                words[INT_MAC + (j + 1) * level + s] = (big_q // source) * lift_inverse * square % prime
        return words

    def floor_words(self):
        """Fast-floor part of the tqscale int table, 256 + k_a Q words."""
        square = self.radix * self.radix
        big_q = rt.product(self.q)
        count = len(self.q)
        words = self.blank(INT_MAC + len(self.a) * count)
        for i, prime in enumerate(self.q):
            words[INT_YINV + i] = self.t * pow(big_q // prime, -1, prime) * self.radix % prime
        for b, prime in enumerate(self.a):
            words[INT_AUX + b] = self.t * pow(big_q, -1, prime) * square % prime
            for i, source in enumerate(self.q):
                words[INT_MAC + b * count + i] = -pow(source, -1, prime) * square % prime
        return words

    def sk_words(self):
        """Shenoy-Kumaresan part of the tqscale int table, 256 + (Q + 1)(k_a - 1) words."""
        square = self.radix * self.radix
        big_b = rt.product(self.b)
        sources = len(self.b)
        words = self.blank(INT_MAC + (len(self.q) + 1) * sources)
        for s, prime in enumerate(self.b):
            words[INT_YINV + s] = pow(big_b // prime, -1, prime) * self.radix % prime
            words[INT_MAC + s] = pow(prime, -1, self.m_sk) * square % self.m_sk
        words[INT_AUX] = -pow(big_b, -1, self.m_sk) * square % self.m_sk
        for i, prime in enumerate(self.q):
            words[INT_CORR + i + 1] = -big_b * square % prime
            words[INT_AUX + i + 1] = self.m_sk * big_b * square % prime
            for s, source in enumerate(self.b):
                words[INT_MAC + (i + 1) * sources + s] = (big_b // source) * square % prime
        return words

    def floor_limit(self):
        """Largest |t X / Q| whose fast floor E stays inside the range where Shenoy-Kumaresan returns it."""
        bound = rt.product(self.b) * (self.m_sk - 2 * len(self.a) + 2) // 2
        return bound - len(self.q) - 2


# -----------------------------------------------------------------------------
# Programs
# -----------------------------------------------------------------------------

def program(params, layout, kind, level, parts=(), a_count=0, lift_e=0):
    """The steps that the command unit sends for one polynomial in the coefficient domain.

    Every step is a kind and STEP_WORDS fields: a conversion pass gives op, level, p_count, q_count,
    src_row, aux_row, dst_row, a_count, lift_e and slot; a table broadcast its slot, first word and count.
    """
    rows = layout.rows_limb
    src, dst, scr = layout.src, layout.dst, layout.scr
    # the int commands run on the set with its P primes taken as A, so it has no P prime
    p_count, q_count = (0 if kind in INT_KINDS else len(params.p)), len(params.q)
    limit = 200 * rows * (level + 8) * (p_count + a_count + 4)

    def pad(step):
        return step + [0] * (STEP_WORDS + 1 - len(step))

    def bop(op, src_row, dst_row, aux_row=0, slot=0, bop_level=level):
        return pad([STEP_BOP, op, bop_level, p_count, q_count, src_row, aux_row, dst_row, a_count, lift_e, slot])

    def lop(op, prime, src_a, src_b, dst_row, constant=None):
        return pad([STEP_LOP, op, prime, src_a, src_b, dst_row, int(constant is not None), constant or 0])

    def conv(slot, first, count):
        return pad([STEP_CONV, slot, first, count])

    drain = pad([STEP_DRAIN, limit])
    steps = []
    if kind == "modup":
        steps.append(conv(0, 0, parts[0]))
        for i in range(level):
            steps.append(lop(LOP_COPY, i, src + i * rows, 0, dst + i * rows))
        steps.append(bop(BOP_EXT_QP, src, dst + level * rows))
    elif kind == "moddown":
        steps += [bop(BOP_EXT_PQ, src + level * rows, scr), drain]
        for i in range(level):
            steps.append(lop(LOP_SMUL, i, src + i * rows, scr + i * rows, dst + i * rows, rm.TBL_MD_PINV + i))
    elif kind in RESCALES:
        # Each pass drops the top limb and rounds in place. The lane steps of a pass must
        # finish before the next lift reads their top limb, hence the drain between passes.
        current = src
        for step in range(drop_count(kind, level)):
            m = level - 1 - step
            if step:
                steps.append(drain)
            steps += [bop(BOP_LIFT, current + m * rows, scr, bop_level=m + 1), drain]
            for i in range(m):
                steps.append(lop(LOP_SMUL, i, current + i * rows, scr + i * rows, dst + i * rows,
                                 rm.TBL_RS_QINV + m * (m - 1) // 2 + i))
            current = dst
    elif kind == "tqscale":
        steps += [bop(BOP_TQ, src, scr, aux_row=src + level * rows), drain, bop(BOP_EXT_PQ, scr, dst)]
    elif kind == "modup_int":
        steps.append(conv(0, 0, parts[0]))
        for i in range(level):
            steps.append(lop(LOP_COPY, i, src + i * rows, 0, dst + i * rows))
        steps.append(bop(BOP_ILIFT, src, dst + level * rows))
    else:
        first = parts[0]
        steps += [conv(0, 0, first), conv(1, first, parts[1]),
                  bop(BOP_IFLOOR, src, scr, aux_row=src + level * rows), drain,
                  bop(BOP_ISK, scr, dst, aux_row=scr + (a_count - 1) * rows, slot=1)]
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
    if kind in RESCALES:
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


def int_randoms(kind, aux, level, count, rng):
    """Random values of an int command, for tqscale int inside the range where its bound applies."""
    big_q = rt.product(aux.q[:level])
    if kind == "modup_int":
        return [rng.randrange(big_q) for _ in range(count)]
    modulus = big_q * rt.product(aux.a)
    limit = aux.floor_limit() * big_q // aux.t
    return [rng.randrange(-limit, limit + 1) % modulus for _ in range(count)]


def int_directed(kind, aux, level, rng):
    """(label, x) pairs of an int command, x modulo the source modulus.

    The tqscale int values lie where the bound of its result applies, except those labelled
    as the full range.
    """
    base = aux.q[:level]
    big_q = rt.product(base)
    cases = []
    if kind == "modup_int":
        lift = 1 << aux.lift_e
        half = (big_q - 1) // 2
        cases += [("zero", 0), ("one", 1), ("minus one", big_q - 1), ("x_c at Q_l/2", half),
                  ("x_c at -Q_l/2", half + 1)]
        # x_c near either end of the centred range, where c' may take the other representative
        for reach, name in ((1, "1"), (big_q // lift, "Q_l/m~"), (level * big_q // lift, "l Q_l/m~"),
                            (2 * level * big_q // lift, "2 l Q_l/m~")):
            for _ in range(4):
                distance = rng.randrange(reach + 1)
                cases.append((f"x_c at Q_l/2 less up to {name}", half - distance))
                cases.append((f"x_c at -Q_l/2 plus up to {name}", (half + 1 + distance) % big_q))
        # residues that make every y_s its largest, and the lift channel at the ends of its range
        ymul = [lift * pow(big_q // prime, -1, prime) % prime for prime in base]
        cases.append(("every y_s at q_s - 1", crt([(prime - 1) * pow(factor, -1, prime) % prime
                                                   for prime, factor in zip(base, ymul)], base)))
        channel = [-pow(prime, -1, lift) % lift for prime in base]
        for target, name in ((lift // 2, "m~/2"), (lift // 2 - 1, "m~/2 - 1"), (lift // 2 + 1, "m~/2 + 1"),
                             (0, "0"), (lift - 1, "m~ - 1")):
            for _ in range(4):
                ys = [rng.randrange(prime) for prime in base]
                rest = sum(y * c for y, c in zip(ys[1:], channel[1:]))
                first = (target - rest) * pow(channel[0], -1, lift) % lift
                ys[0] = first + lift * rng.randrange(max(1, (base[0] - first + lift - 1) // lift))
                if ys[0] >= base[0]:
                    ys[0] = first
                xs = [y * pow(factor, -1, prime) % prime for y, factor, prime in zip(ys, ymul, base)]
                cases.append((f"lift channel at {name}", crt(xs, base)))
        return cases

    modulus = big_q * rt.product(aux.a)
    t = aux.t
    limit = aux.floor_limit() * big_q // t
    cases += [("zero", 0), ("one", 1), ("minus one", modulus - 1), ("largest in range", limit),
              ("smallest in range", -limit % modulus)]
    for _ in range(4):
        cases.append(("near the top of the range", (limit - rng.randrange(big_q)) % modulus))
        cases.append(("near the bottom of the range", (-limit + rng.randrange(big_q)) % modulus))
    # t X / Q at a half integer, either side
    for _ in range(6):
        quotient = rng.randrange(-aux.floor_limit() // 2, aux.floor_limit() // 2)
        centre = ((2 * quotient + 1) * big_q) // (2 * t)
        for offset in (-1, 0, 1):
            cases.append(("t X / Q near a half integer", (centre + offset) % modulus))
    # every y_i at its largest, so u takes its largest values
    ymul = [t * pow(big_q // prime, -1, prime) % prime for prime in base]
    top = crt([(prime - 1) * pow(factor, -1, prime) % prime for prime, factor in zip(base, ymul)], base)
    cases.append(("every y_i at q_i - 1", top))
    cases.append(("every y_i at q_i - 1, negative", (top - big_q * (t + rng.randrange(1 << 20))) % modulus))
    for _ in range(16):
        cases.append(("full range, beyond the bound", rng.randrange(modulus)))
    return cases


def crt(residues, primes):
    modulus = rt.product(primes)
    value = 0
    for residue, prime in zip(residues, primes):
        part = modulus // prime
        value += residue * part * pow(part, -1, prime)
    return value % modulus


def write_kind(folder, params, layout, kind, polys, seed, directed_file, aux=None):
    level = len(params.q)
    rng = random.Random(seed * 7919 + params.q[0] % 65521 + KINDS.index(kind))
    primes = source_primes(params, kind, level)
    modulus = rt.product(primes)
    conv, parts, a_count, lift_e = [], [], 0, 0
    if kind == "modup":
        conv = params.conversion_words(level)
        conv += [0] * (-len(conv) % 8)
        parts = [len(conv)]
    elif kind in INT_KINDS:
        a_count = len(aux.a)
        lift_e = aux.lift_e if kind == "modup_int" else 0
        for part in ([aux.lift_words(level)] if kind == "modup_int" else [aux.floor_words(), aux.sk_words()]):
            part = part + aux.blank(-len(part) % 8)
            parts.append(len(part))
            conv += part
    steps = program(params, layout, kind, level, parts, a_count, lift_e)
    outs = out_primes(params, kind, level)
    header = [polys, len(primes), len(outs), layout.src, layout.dst, layout.rows_limb, params.log_n, len(steps),
              len(conv)]
    with open(folder / f"{kind}.prog", "w") as handle:
        handle.write(" ".join(f"{value:x}" for value in header) + "\n")
        for step in steps:
            handle.write(" ".join(f"{value:x}" for value in step) + "\n")
        handle.write(hex_lines((word & rt.MASK64 for word in conv), 16))

    if kind in INT_KINDS:
        directed = int_directed(kind, aux, level, rng)
    elif kind in RESCALES and kind != "rescale":
        directed = [("one", 1)] + rm.directed_values("rescale", params, level, rng, drop=drop_count(kind, level))
    else:
        directed = rm.directed_values(kind, params, level, rng) + edge_values(kind, params, level, rng)
    if len(directed) > params.n:
        raise SystemExit(f"{kind}: {len(directed)} directed inputs do not fit one polynomial")
    for index, (label, _) in enumerate(directed):
        directed_file.write(f"{kind} {index} {label}\n")
    digits = params.word_bits // 4
    with open(folder / f"{kind}.src", "w") as handle:
        for poly in range(polys):
            values = [x for _, x in directed] if poly == 0 else []
            if kind in INT_KINDS:
                values += int_randoms(kind, aux, level, params.n - len(values), rng)
            else:
                values += [rng.randrange(modulus) for _ in range(params.n - len(values))]
            for prime in primes:
                handle.write(hex_lines((x % prime for x in values), digits))
    info = {"source_primes": primes, "out_primes": outs, "steps": len(steps), "directed": len(directed)}
    if kind in INT_KINDS:
        info.update({"a": aux.a, "lift_e": lift_e, "floor_limit": aux.floor_limit(), "table_parts": parts})
    if kind in RESCALES:
        info["drop"] = drop_count(kind, level)
    return info


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    parser.add_argument("--set", type=int, choices=sorted(rt.TABLE1_LOG_Q), required=True)
    parser.add_argument("--coefficients", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kinds", default=",".join(KINDS))
    parser.add_argument("--lift-e", type=int, help="e of modup int, by default the set's from LIFT_E")
    parser.add_argument("--reserved", choices=("random", "zero"), default="random",
                        help="fill of the reserved words of the int tables")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    word_bits = BUILDS[args.build]
    params = rt.table1_set(args.set, word_bits, log_n=LOG_N)
    layout = Layout(params)
    kinds = [kind for kind in args.kinds.split(",") if kind and (kind not in RESCALES or word_bits == 64)]
    polys = -(-args.coefficients // params.n)
    folder = Path(args.out)
    folder.mkdir(parents=True, exist_ok=True)
    for stale in [*folder.glob("*.out"), *folder.glob("*.skip")]:
        stale.unlink()

    (folder / "basis.hex").write_text(hex_lines((word & rt.MASK64 for word in params.words()), 16))
    lift_e = args.lift_e or LIFT_E[(args.build, args.set)]
    if not 16 <= lift_e <= 32:
        raise SystemExit(f"e = {lift_e} is outside 16 to 32")
    aux = AuxSet(params, lift_e, random.Random(args.seed * 104729 + args.set), args.reserved)
    if any(kind in INT_KINDS for kind in kinds):
        (folder / "basis_a.hex").write_text(hex_lines((word & rt.MASK64 for word in aux.words()), 16))
    meta = {"build": args.build, "set": args.set, "word_bits": word_bits, "log_n": params.log_n,
            "q": params.q, "p": params.p, "t": params.t, "coefficients": args.coefficients, "polys": polys,
            "seed": args.seed, "a": aux.a, "lift_e": lift_e, "reserved": args.reserved, "kinds": {},
            "not_run": {}}
    with open(folder / "directed.txt", "w") as directed_file:
        for kind in kinds:
            reason = skip_reason(kind, len(params.q)) if kind in RESCALES else None
            if reason:
                # the run target sees the skip file and starts no simulation
                meta["not_run"][kind] = reason
                (folder / f"{kind}.skip").write_text(reason + "\n")
                continue
            meta["kinds"][kind] = write_kind(folder, params, layout, kind, polys, args.seed, directed_file,
                                             aux)
    (folder / "meta.json").write_text(json.dumps(meta, indent=1))
    print(f"{args.build} N = 2^{args.set}: {len(params.q)} + {len(params.p)} primes, {polys} polynomials "
          f"of {params.n} per command, {', '.join(meta['kinds'])} in {folder}"
          + "".join(f"; {kind} not run, {reason}" for kind, reason in meta["not_run"].items()))


if __name__ == "__main__":
    main()
