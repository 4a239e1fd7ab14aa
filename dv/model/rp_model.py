# =============================================================================
# rp_model.py : transaction-level reference model of the engine
# =============================================================================

import struct
from dataclasses import dataclass, field
from fractions import Fraction

import numpy as np

import rp_asm
import rp_behz
from rp_tables import (CONV_CORR, CONV_MAC, CONV_SK_BYTE, CONV_YINV, TBL_HEADER, TBL_MD_CORR, TBL_MD_MAC, TBL_MD_PINV,
                       TBL_MD_YINV, TBL_PRIME, TBL_R2, TBL_RECIP, TBL_RS_QINV, TBL_SEED, TBL_T,
                       TBL_TQ_LAMBDA, TBL_TQ_OMEGA, TBL_TQ_THETA, TBL_WORDS, bit_reverse, product)

# -----------------------------------------------------------------------------
# Configurations
# -----------------------------------------------------------------------------


@dataclass(frozen=True)
class Config:
    name: str
    word_bits: int
    lanes: int
    banks: int
    rows: int
    log_n_max: int
    limbs_max: int
    sets: int
    has_rescale: bool

    @property
    def coef_per_word(self):
        return 128 // self.word_bits

    @property
    def word_bytes(self):
        return self.word_bits // 8

    @property
    def row_coefs(self):
        return 2 * self.lanes

    def rows_per_limb(self, log_n):
        return (1 << log_n) // self.row_coefs

    def build_word(self):
        return (self.word_bits | (self.lanes << 8) | (self.banks << 16) | (self.log_n_max << 24)
                | (int(self.has_rescale) << 31))

    def geometry_word(self):
        return self.rows | (self.limbs_max << 16) | (self.sets << 24)

    def max_limbs(self, log_n):
        return self.rows // self.rows_per_limb(log_n)


CONFIGS = {
    0: Config("W64 full",   64, 64,  64, 8192, 16, 64, 8, True),
    1: Config("W32 full",   32, 128, 64, 8192, 16, 64, 8, False),
    2: Config("W64 layout", 64, 8,   8,  2048, 12, 16, 8, True),
    3: Config("W32 layout", 32, 8,   4,  4096, 12, 16, 8, False),
    4: Config("W64 exact",  64, 8,   8,  32768, 12, 64, 8, True),
    5: Config("W32 exact",  32, 8,   4,  32768, 12, 64, 8, False),
}

# -----------------------------------------------------------------------------
# Codes and registers
# -----------------------------------------------------------------------------

OK, INVALID, MEM_ERROR, ECC_ERROR, POISONED, UNSUPPORTED = range(6)
STATUS_NAMES = ["OK", "INVALID", "MEM_ERROR", "ECC_ERROR", "POISONED", "UNSUPPORTED"]

(INV_NONE, INV_OPCODE, INV_HANDLE, INV_SET, INV_LEVEL, INV_REGION, INV_DOMAIN, INV_SHAPE, INV_DNUM,
 INV_T, INV_BUILD, INV_ALIGN, INV_WINDOW, INV_AUTO_K, INV_OVERLAP, INV_EXP) = range(16)
DETAIL_NAMES = ["", "OPCODE", "HANDLE", "SET", "LEVEL", "REGION", "DOMAIN", "SHAPE", "DNUM", "T",
                "BUILD", "ALIGN", "WINDOW", "AUTO_K", "OVERLAP", "EXP"]

# extension of a handle
EXT_NONE, EXT_P, EXT_A = 0, 1, 2
EXT_NAMES = ["none", "P", "A"]
LIFT_E_MIN, LIFT_E_MAX = 16, 32
INT_OPCODES = {0x0D, 0x0E}

REG = {
    "ID":                 0x000,
    "VERSION":            0x004,
    "BUILD":              0x008,
    "GEOMETRY":           0x00C,
    "CTRL":               0x010,
    "STATUS":             0x014,
    "CMD_BASE_LO":        0x018,
    "CMD_BASE_HI":        0x01C,
    "CMD_SIZE":           0x020,
    "CMD_PROD":           0x024,
    "RETIRED":            0x028,
    "FETCH_ERR_INDEX":    0x02C,
    "CPL_BASE_LO":        0x030,
    "CPL_BASE_HI":        0x034,
    "IRQ_STATUS":         0x040,
    "IRQ_ENABLE":         0x044,
    "IRQ_THRESH":         0x048,
    "ECC_CORR":           0x050,
    "ECC_UNCORR":         0x054,
    "ECC_INJECT":         0x058,
    "TIME_LO":            0x060,
    "TIME_HI":            0x064,
    "PERF_CTRL":          0x068,
    "PERF_CYCLES":        0x070,
    "PERF_LANE_BUSY":     0x078,
    "PERF_BFLY":          0x080,
    "PERF_NTT_BUSY":      0x088,
    "PERF_EW_BUSY":       0x090,
    "PERF_DMA_CT_BUSY":   0x098,
    "PERF_DMA_KEY_BUSY":  0x0A0,
    "PERF_BCONV_BUSY":    0x0A8,
    "PERF_AUTO_BUSY":     0x0B0,
    "PERF_PRNG_BUSY":     0x0B8,
    "SET_VALID":          0x0C0,
    "SET_INFO":           0x0E0,
    "TILE":               0x100,
    "LINK_CTRL":          0x104,
    "LINK_STATUS":        0x108,
    "SEQ_BASE":           0x10C,
    "SEQ_NEXT":           0x110,
    "HALT_AT":            0x114,
    "PERF_LINK_BUSY":     0x118,
}

ID_VALUE = 0x52504648
VERSION_VALUE = 0x00010300

CTRL_ENABLE, CTRL_HALT, CTRL_RESUME, CTRL_HALT_AT = 1, 2, 4, 8
STATUS_IDLE, STATUS_FETCH_ERROR, STATUS_BUSY, STATUS_DRAINED = 1, 2, 4, 8
IRQ_THRESHOLD, IRQ_ERROR, IRQ_DRAINED, IRQ_LINK = 1, 2, 4, 8
IRQ_SOURCES = 0xF
LINK_UP, LINK_DOWN, LINK_PROTOCOL = 1, 2, 4

DEST_OPCODES = {0x02, 0x04, 0x05, 0x06, 0x07, 0x08, 0x09, 0x0A, 0x0B, 0x0C, 0x0D, 0x0E, 0x0F, 0x12, 0x13}
KEYED_OPCODES = {0x0A, 0x0B, 0x0C, 0x0D, 0x0E, 0x0F}
SCALE_OPCODES = {0x0C, 0x0D, 0x0E, 0x0F}

# -----------------------------------------------------------------------------
# Sparse memory with unknown bytes and error ranges
# -----------------------------------------------------------------------------

PAGE = 4096


class SparseMemory:
    """Byte memory; unwritten bytes read 0. Bytes can be marked unknown."""

    def __init__(self):
        self.pages = {}
        self.unknown = {}
        self.read_errors = []
        self.write_errors = []

    def _page(self, number):
        page = self.pages.get(number)
        if page is None:
            page = self.pages[number] = bytearray(PAGE)
        return page

    def write(self, addr, data, known=True):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            number, start = divmod(addr + offset, PAGE)
            chunk = min(PAGE - start, len(data) - offset)
            self._page(number)[start:start + chunk] = data[offset:offset + chunk]
            mask = self.unknown.get(number)
            if known:
                if mask is not None:
                    mask[start:start + chunk] = bytes(chunk)
            else:
                if mask is None:
                    mask = self.unknown[number] = bytearray(PAGE)
                mask[start:start + chunk] = b"\x01" * chunk
            offset += chunk

    def mark_unknown(self, addr, length):
        self.write(addr, self.read(addr, length), known=False)

    def read(self, addr, length):
        out = bytearray()
        offset = 0
        while offset < length:
            number, start = divmod(addr + offset, PAGE)
            chunk = min(PAGE - start, length - offset)
            page = self.pages.get(number)
            out += page[start:start + chunk] if page is not None else bytes(chunk)
            offset += chunk
        return bytes(out)

    def known_mask(self, addr, length):
        """Bytes: 1 where the content is known."""
        out = bytearray()
        offset = 0
        while offset < length:
            number, start = divmod(addr + offset, PAGE)
            chunk = min(PAGE - start, length - offset)
            mask = self.unknown.get(number)
            if mask is None:
                out += b"\x01" * chunk
            else:
                out += bytes(1 - value for value in mask[start:start + chunk])
            offset += chunk
        return bytes(out)

    def all_known(self, addr, length):
        first, last = addr // PAGE, (addr + length - 1) // PAGE
        if not any(first <= number <= last for number in self.unknown):
            return True
        return all(self.known_mask(addr, length))

    @staticmethod
    def _overlaps(ranges, addr, length):
        return any(start < addr + length and addr < end for start, end in ranges)

    def read_error(self, addr, length):
        return self._overlaps(self.read_errors, addr, length)

    def write_error(self, addr, length):
        return self._overlaps(self.write_errors, addr, length)


# -----------------------------------------------------------------------------
# Transforms, exactly the loops of the specification (vectorized per stage)
# -----------------------------------------------------------------------------

_TWIDDLES = {}


def _twiddles(q, psi, log_n):
    key = (q, psi, log_n)
    if key not in _TWIDDLES:
        n = 1 << log_n
        psi_inv = pow(psi, -1, q)
        half = pow(2, -1, q)
        powers = [1] * n
        powers_inv = [1] * n
        for k in range(1, n):
            powers[k] = powers[k - 1] * psi % q
            powers_inv[k] = powers_inv[k - 1] * psi_inv % q
        forward = [powers[bit_reverse(k, log_n)] for k in range(n)]
        inverse_half = [powers_inv[bit_reverse(k, log_n)] * half % q for k in range(n)]
        _TWIDDLES[key] = (forward, inverse_half, half)
    return _TWIDDLES[key]


def _array(values, q):
    return np.array(values, dtype=np.uint64 if q < (1 << 32) else object)


def ntt_forward(values, q, psi):
    n = len(values)
    log_n = n.bit_length() - 1
    forward, _, _ = _twiddles(q, psi, log_n)
    a = _array(values, q)
    small = a.dtype == np.uint64
    m, t = 1, n
    while m < n:
        t //= 2
        blocks = a.reshape(m, 2, t)
        s = _array(forward[m:2 * m], q).reshape(m, 1)
        u = blocks[:, 0, :].copy()
        v = blocks[:, 1, :] * s % q
        blocks[:, 0, :] = (u + v) % q
        blocks[:, 1, :] = (u + (q - v)) % q if small else (u - v) % q
        m *= 2
    return [int(x) for x in a]


def ntt_inverse(values, q, psi):
    n = len(values)
    log_n = n.bit_length() - 1
    _, inverse_half, half = _twiddles(q, psi, log_n)
    a = _array(values, q)
    small = a.dtype == np.uint64
    t, m = 1, n
    while m > 1:
        h = m // 2
        blocks = a.reshape(h, 2, t)
        s = _array(inverse_half[h:2 * h], q).reshape(h, 1)
        u = blocks[:, 0, :].copy()
        v = blocks[:, 1, :].copy()
        blocks[:, 0, :] = (u + v) % q * half % q
        difference = (u + (q - v)) % q if small else (u - v) % q
        blocks[:, 1, :] = difference * s % q
        t *= 2
        m = h
    return [int(x) for x in a]


def ntt_forward_literal(values, q, psi):
    """The forward loop as written, one butterfly at a time."""
    a = list(values)
    n = len(a)
    log_n = n.bit_length() - 1
    t, m = n, 1
    while m < n:
        t //= 2
        for i in range(m):
            s = pow(psi, bit_reverse(m + i, log_n), q)
            for j in range(2 * i * t, 2 * i * t + t):
                u, v = a[j], a[j + t] * s % q
                a[j], a[j + t] = (u + v) % q, (u - v) % q
        m *= 2
    return a


def ntt_inverse_literal(values, q, psi):
    a = list(values)
    n = len(a)
    log_n = n.bit_length() - 1
    half = pow(2, -1, q)
    psi_inv = pow(psi, -1, q)
    t, m = 1, n
    while m > 1:
        h, j1 = m // 2, 0
        for i in range(h):
            s = pow(psi_inv, bit_reverse(h + i, log_n), q)
            for j in range(j1, j1 + t):
                u, v = a[j], a[j + t]
                a[j], a[j + t] = (u + v) * half % q, (u - v) * s % q * half % q
            j1 += 2 * t
        t *= 2
        m //= 2
    return a


def negacyclic_product(a, b, q):
    n = len(a)
    out = [0] * n
    for i, x in enumerate(a):
        if not x:
            continue
        for j, y in enumerate(b):
            k = i + j
            if k < n:
                out[k] = (out[k] + x * y) % q
            else:
                out[k - n] = (out[k - n] - x * y) % q
    return out


# -----------------------------------------------------------------------------
# Basis conversion and scaling in big integers
# -----------------------------------------------------------------------------
# CRT reconstruction, centered representatives and round(), never the RNS formulas

GUARD_SHIFT = 39

_CRT = {}


class Crt:
    """CRT reconstruction over a fixed list of primes."""

    def __init__(self, primes):
        self.primes = list(primes)
        self.modulus = product(self.primes)
        self.parts = []
        for prime in self.primes:
            part = self.modulus // prime
            self.parts.append((part, pow(part, -1, prime), prime))

    @classmethod
    def of(cls, primes):
        key = tuple(primes)
        if key not in _CRT:
            _CRT[key] = cls(key)
        return _CRT[key]

    def value(self, residues):
        total = 0
        for residue, (part, inverse, prime) in zip(residues, self.parts):
            total += residue * inverse % prime * part
        return total % self.modulus

    def values(self, limbs):
        return [self.value(column) for column in zip(*limbs)]


def centered(value, modulus):
    value %= modulus
    return value - modulus if 2 * value >= modulus else value


def round_div(value, divisor):
    """round(value / divisor) for an odd divisor, where no half occurs."""
    return (2 * value + divisor) // (2 * divisor)


def near_half(numerator, denominator):
    """numerator / denominator within 2^-40 of one half."""
    return abs((2 * numerator - denominator) << GUARD_SHIFT) <= denominator


def near_edge(value, modulus):
    """A centered value within 2^-40 modulus of -modulus/2 or modulus/2."""
    return abs(value) << (GUARD_SHIFT + 1) >= modulus * ((1 << GUARD_SHIFT) - 1)


class ScaleResult:
    """Exact coefficient-domain outputs of one polynomial, with the guard band.

    values[c] is the integer whose residues the output limbs hold, inside[c] is
    set inside the guard band, and allowed(c) lists the integers accepted there.
    """

    def __init__(self, kind, values, inside, steps):
        self.kind = kind
        self.values = values
        self.inside = inside
        self.steps = steps

    def allowed(self, index):
        value = self.values[index]
        if not self.inside[index]:
            return [value]
        if self.kind == "tqscale":
            small, big = self.steps
            return [centered(value + first, big) + second * big
                    for first in (-1, 0, 1) for second in (-1, 0, 1)]
        return [value + offset * self.steps for offset in (-1, 0, 1)]

    @property
    def inside_count(self):
        return sum(self.inside)


def modup_exact(limbs, q_primes):
    crt = Crt.of(q_primes)
    modulus = crt.modulus
    values, inside = [], []
    for x in crt.values(limbs):
        values.append(centered(x, modulus))
        inside.append(near_half(x, modulus))
    return ScaleResult("modup", values, inside, modulus)


def moddown_exact(limbs, q_primes, p_primes):
    crt = Crt.of(list(q_primes) + list(p_primes))
    big_p = product(p_primes)
    values, inside = [], []
    for x in crt.values(limbs):
        values.append(round_div(x, big_p))
        inside.append(near_half(x % big_p, big_p))
    return ScaleResult("moddown", values, inside, 1)


def rescale_exact(limbs, q_primes, drop=1):
    """One rounding of x modulo Q_l by the product of the last drop primes."""
    crt = Crt.of(q_primes)
    divisor = product(q_primes[-drop:])
    values = [round_div(x, divisor) for x in crt.values(limbs)]
    return ScaleResult("rescale", values, [False] * len(values), 1)


def tqscale_exact(limbs, q_primes, p_primes, t):
    crt = Crt.of(list(q_primes) + list(p_primes))
    big_q = product(q_primes)
    big_p = product(p_primes)
    values, inside = [], []
    for x in crt.values(limbs):
        y = centered(round_div(t * x, big_q), big_p)
        values.append(y)
        inside.append(near_half(t * x % big_q, big_q) or near_edge(y, big_p))
    return ScaleResult("tqscale", values, inside, (1, big_p))


def residues(values, primes):
    return [[value % prime for value in values] for prime in primes]


# -----------------------------------------------------------------------------
# Directed inputs of the scaling commands
# -----------------------------------------------------------------------------

FRACTION_OFFSETS = [
    ("outside, 2^-40 + 2^-50", Fraction(1, 1 << 40) + Fraction(1, 1 << 50)),
    ("outside, 2^-39",         Fraction(1, 1 << 39)),
    ("inside, 2^-60",          Fraction(1, 1 << 60)),
]


def _near_half(modulus):
    """(label, value) pairs whose value / modulus lies near one half."""
    out = [("closest below half", (modulus - 1) // 2), ("closest above half", (modulus + 1) // 2)]
    for label, offset in FRACTION_OFFSETS:
        for sign, name in ((1, "+"), (-1, "-")):
            out.append((f"half {name} {label.split(', ')[1]}",
                        round(modulus * (Fraction(1, 2) + sign * offset)) % modulus))
    return out


def directed_values(kind, params, level, rng, drop=1):
    """(label, x) pairs of source values for one command, x modulo the source's modulus.

    drop is the prime count of a rescale; a composite one adds inputs next to multiples of the
    dropped product, of its half and of the top of Q_l."""
    q_primes = params.q[:level]
    big_q = product(q_primes)
    big_p = product(params.p)
    if kind in ("modup", "rescale"):
        modulus, base = big_q, q_primes
    else:
        modulus, base = big_q * big_p, q_primes + params.p
    crt = Crt.of(base)
    cases = [("zero", 0), ("minus one", modulus - 1), ("plus half", (modulus - 1) // 2),
             ("minus half", (modulus + 1) // 2)]
    for name, residue in (("q - 1", lambda q: q - 1), ("(q - 1) / 2", lambda q: (q - 1) // 2),
                          ("(q + 1) / 2", lambda q: (q + 1) // 2)):
        cases.append((f"every residue {name}", crt.value([residue(q) for q in base])))
    if kind == "modup":
        cases += _near_half(big_q)
    elif kind == "moddown":
        cases += [(label, rng.randrange(big_q) * big_p + value) for label, value in _near_half(big_p)]
    elif kind == "rescale":
        last = q_primes[-1]
        cases += [(f"last residue {label}", rng.randrange(big_q // last) * last + value)
                  for label, value in _near_half(last)]
        if drop > 1:
            divisor = product(q_primes[-drop:])
            quotients = big_q // divisor
            cases += [(f"dropped product {label}", rng.randrange(quotients) * divisor + value)
                      for label, value in _near_half(divisor)]
            for offset in (-1, 0, 1):
                multiple = rng.randrange(1, quotients) * divisor
                cases.append((f"multiple of the dropped product {offset:+d}", (multiple + offset) % big_q))
            top = big_q - divisor
            cases += [("top multiple + half - 1", top + (divisor - 1) // 2),
                      ("top multiple + half + 1", top + (divisor + 1) // 2),
                      ("dropped product - 1", divisor - 1), ("half the dropped product", divisor // 2),
                      ("half the dropped product + 1", divisor // 2 + 1)]
    else:
        t = params.t
        inverse = pow(t, -1, big_q)
        cases += [(f"t x / Q {label}", value * inverse % big_q + big_q * rng.randrange(big_p))
                  for label, value in _near_half(big_q)]
        for label, target in (("y at P/2", (big_p - 1) // 2), ("y at -P/2", (big_p + 1) // 2)):
            rounded = target + big_p * rng.randrange(max(1, t - 1))
            cases.append((label, round_div(rounded * big_q, t) % modulus))
    return cases


# -----------------------------------------------------------------------------
# Basis conversion and scaling by the RNS formulas
# -----------------------------------------------------------------------------
# A second path through the formulas and the table words. It checks both against the
# big-integer path and shows which coefficients inside the guard band an estimate moves.

def _signed128(low, high):
    value = low | (high << 64)
    return value - (1 << 128) if value >> 127 else value


class RnsPath:
    def __init__(self, table, primes, q_count, p_count, word_bits):
        self.table = table
        self.primes = primes
        self.q_count = q_count
        self.p_count = p_count
        self.radix = 1 << word_bits

    def montgomery(self, value, word, prime):
        return value * word * pow(self.radix, -1, prime) % prime

    def reduce_square(self, total, prime):
        return total * pow(self.radix, -2, prime) % prime

    def rho(self, index):
        return self.table[TBL_RECIP + 2 * index] | (self.table[TBL_RECIP + 2 * index + 1] << 64)

    @staticmethod
    def estimate(terms):
        """v* from (y_a, rho_a) pairs."""
        total = sum(y * rho >> 64 for y, rho in terms)
        return (total + (1 << 63)) >> 64

    def extend(self, ys, rhos, targets, macs, corrections):
        """Fast basis extension of the y_a to each target prime."""
        v = self.estimate(zip(ys, rhos))
        out = []
        for prime, mac, correction in zip(targets, macs, corrections):
            total = sum(y * word for y, word in zip(ys, mac)) + v * correction
            out.append(self.reduce_square(total, prime))
        return out

    def p_to_q(self, x_p, q_targets):
        """z_i of moddown for the first q_targets Q primes."""
        q_count, k = self.q_count, self.p_count
        p_primes = self.primes[q_count:q_count + k]
        ys = [self.montgomery(x, self.table[TBL_MD_YINV + j], p) for j, (x, p) in enumerate(zip(x_p, p_primes))]
        rhos = [self.rho(q_count + j) for j in range(k)]
        macs = [[self.table[TBL_MD_MAC + i * k + j] for j in range(k)] for i in range(q_targets)]
        corrections = [self.table[TBL_MD_CORR + i] for i in range(q_targets)]
        return self.extend(ys, rhos, self.primes[:q_targets], macs, corrections)

    def modup(self, column, level, conversion):
        q_primes = self.primes[:level]
        p_primes = self.primes[self.q_count:self.q_count + self.p_count]
        ys = [self.montgomery(x, conversion[CONV_YINV + s], q) for s, (x, q) in enumerate(zip(column, q_primes))]
        rhos = [self.rho(s) for s in range(level)]
        macs = [[conversion[CONV_MAC + j * level + s] for s in range(level)] for j in range(len(p_primes))]
        corrections = [conversion[CONV_CORR + j] for j in range(len(p_primes))]
        return list(column) + self.extend(ys, rhos, p_primes, macs, corrections)

    def moddown(self, column, level):
        x_q, x_p = column[:level], column[level:]
        z = self.p_to_q(x_p, level)
        return [self.montgomery((x - zi) % q, self.table[TBL_MD_PINV + i], q)
                for i, (x, zi, q) in enumerate(zip(x_q, z, self.primes))]

    def rescale(self, column, level, drop=1):
        """drop single-prime steps, each on the residues the step before returned."""
        for step in range(drop):
            column = self.rescale_step(column, level - step)
        return column

    def rescale_step(self, column, level):
        m = level - 1
        last = self.primes[m]
        y = column[m]
        v = 1 if 2 * y > last else 0
        out = []
        for i in range(m):
            q = self.primes[i]
            lifted = self.reduce_square(y * self.table[TBL_R2 + i], q)
            out.append(self.montgomery((column[i] - lifted + v * last) % q,
                                       self.table[TBL_RS_QINV + m * (m - 1) // 2 + i], q))
        return out

    def tqscale(self, column):
        q_count, k = self.q_count, self.p_count
        x_q, x_p = column[:q_count], column[q_count:]
        thetas = [_signed128(self.table[TBL_TQ_THETA + 2 * i], self.table[TBL_TQ_THETA + 2 * i + 1])
                  for i in range(q_count)]
        big_v = sum(theta * x >> 63 for theta, x in zip(thetas, x_q))
        v = (big_v + (1 << 63)) >> 64
        y_p = []
        for j in range(k):
            p = self.primes[q_count + j]
            total = sum(x * self.table[TBL_TQ_OMEGA + j * q_count + i] for i, x in enumerate(x_q))
            total += self.table[TBL_TQ_LAMBDA + j] * x_p[j]
            y_p.append((self.reduce_square(total, p) + v) % p)
        return self.p_to_q(y_p, q_count)


# -----------------------------------------------------------------------------
# Scratchpad with the physical layout
# -----------------------------------------------------------------------------

class Scratchpad:
    """Coefficients at their physical bank positions, so overlapping regions of
    handles with other offsets or ring dimensions alias as in the design."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.row_size = cfg.banks * cfg.coef_per_word
        self.data = np.zeros(cfg.rows * self.row_size, dtype=np.uint64)
        self.known = np.zeros(cfg.rows * self.row_size, dtype=bool)
        self._index = {}

    def limb_index(self, log_n):
        if log_n not in self._index:
            cfg = self.cfg
            per_word = cfg.coef_per_word
            log_per_word = per_word.bit_length() - 1
            log_n2 = max((log_n + 1) // 2, (cfg.row_coefs - 1).bit_length())
            log_w2 = log_n2 - log_per_word
            n = np.arange(1 << log_n)
            word = n // per_word
            bank = (word % cfg.banks) ^ ((word >> log_w2) % cfg.banks)
            row = word // cfg.banks
            self._index[log_n] = (row * cfg.banks + bank) * per_word + n % per_word
        return self._index[log_n]

    def read_limb(self, row, log_n):
        index = self.limb_index(log_n) + row * self.row_size
        return [int(x) for x in self.data[index]], self.known[index].copy()

    def write_limb(self, row, log_n, values, known):
        index = self.limb_index(log_n) + row * self.row_size
        self.data[index] = np.array(values, dtype=np.uint64)
        self.known[index] = known

    def forget(self):
        self.known[:] = False

    def forget_rows(self, row, count):
        self.known[row * self.row_size:(row + count) * self.row_size] = False


# -----------------------------------------------------------------------------
# Parameter sets and handles
# -----------------------------------------------------------------------------

@dataclass
class SetState:
    log_n: int
    q_count: int
    p_count: int
    t: int
    primes: list
    psi: list
    table: tuple = ()
    a_count: int = 0

    @property
    def n(self):
        return 1 << self.log_n


@dataclass
class Handle:
    set: int
    level: int
    ext: int
    eval: bool
    polys: int
    base: int
    log_n: int
    primes: list
    poison: list = field(default_factory=lambda: [False] * 3)
    # a raised handle of hoist: polys counts its digits, its limbs are Q_l then P
    raised: bool = False
    dnum: int = 0
    alpha: int = 0

    def __post_init__(self):
        self.ext = int(self.ext)

    @property
    def p_flag(self):
        """Any extension limbs. ksw, auto, hoist and hrot refuse P and A alike, as p_flag did P."""
        return self.ext != EXT_NONE

    @property
    def limbs(self):
        return len(self.primes)

    def region_limbs(self):
        """Limbs of the rows that the handle owns: dnum (l + k) for a raised handle."""
        return self.dnum * self.limbs if self.raised else self.polys * self.limbs

    def shape(self):
        return (self.set, self.level, self.ext)


def _word(table, index):
    return struct.unpack_from("<Q", table, 8 * index)[0]


def _overlap(first, second):
    return first[0] < second[1] and second[0] < first[1]


def _rows_of(base, span, polys):
    """Merged row intervals of the given polynomials of a region."""
    merged = []
    for poly in sorted(set(polys)):
        start = base + poly * span
        if merged and merged[-1][1] == start:
            merged[-1] = (merged[-1][0], start + span)
        else:
            merged.append((start, start + span))
    return merged


def _overlaps_any(first, second):
    return any(_overlap(x, y) for x in first for y in second)


# scratch limbs per polynomial: (coefficient domain, evaluation domain), from level l, k, Q and
# the primes d that a rescale drops
SCRATCH_LIMBS = {
    "modup":   (lambda l, k, q, d=1: 0,          lambda l, k, q, d=1: l),
    "moddown": (lambda l, k, q, d=1: l,          lambda l, k, q, d=1: k + l),
    "rescale": (lambda l, k, q, d=1: l + d - 2,  lambda l, k, q, d=1: l + d - 1),
    "tqscale": (lambda l, k, q, d=1: k,          lambda l, k, q, d=1: q + 2 * k),
}
# the int forms take k_a in place of k
SCRATCH_LIMBS["modup_int"] = SCRATCH_LIMBS["modup"]
SCRATCH_LIMBS["tqscale_int"] = SCRATCH_LIMBS["tqscale"]


# -----------------------------------------------------------------------------
# Engine model
# -----------------------------------------------------------------------------

class CheckFailed(Exception):
    def __init__(self, detail):
        super().__init__(DETAIL_NAMES[detail])
        self.detail = detail


class UndefinedCase(Exception):
    """A command sequence whose outcome the specification leaves open."""


class Model:
    """Commands in ring order, one at a time, as the specification defines."""

    def __init__(self, cfg_sel, ct_mem=None, key_mem=None, rns_check=False):
        self.cfg = CONFIGS[cfg_sel]
        self.rns_check = rns_check
        self.ct = ct_mem if ct_mem is not None else SparseMemory()
        self.key = key_mem if key_mem is not None else SparseMemory()
        self.spad = Scratchpad(self.cfg)
        # model tests clear it to check the first checks of ksw and auto alone
        self.keyswitch_built = True
        self.reset()

    # reset: contents of the scratchpad survive, but are unknown after traffic
    def reset(self, forget_scratchpad=True):
        if forget_scratchpad:
            self.spad.forget()
        self.sets = [None] * self.cfg.sets
        self.handles = [None] * 64
        self.ctrl = 0
        self.cmd_base = 0
        self.cmd_size = 0
        self.cmd_prod = 0
        self.cpl_base = 0
        self.retired = 0
        self.fetch_error = False
        self.fetch_err_index = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.irq_thresh = 0
        self.thresh_count = 0
        self.drained = False
        self.records = []
        self.history = []
        self.store_ranges = []
        self.scale_log = []

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------

    @property
    def enabled(self):
        return bool(self.ctrl & CTRL_ENABLE)

    @property
    def halted(self):
        return bool(self.ctrl & CTRL_HALT)

    @property
    def ring_entries(self):
        return 1 << min(max(self.cmd_size, 4), 16)

    def write_reg(self, offset, value):
        value &= 0xFFFFFFFF
        locked = self.enabled
        if offset == REG["CTRL"]:
            self.ctrl = value & (CTRL_ENABLE | CTRL_HALT)
            if value & CTRL_RESUME and self.fetch_error:
                self.fetch_error = False
        elif offset == REG["CMD_BASE_LO"] and not locked:
            self.cmd_base = (self.cmd_base & ~0xFFFFFFFF) | (value & ~0x3F)
        elif offset == REG["CMD_BASE_HI"] and not locked:
            self.cmd_base = (self.cmd_base & 0xFFFFFFFF) | (value << 32)
        elif offset == REG["CMD_SIZE"] and not locked:
            self.cmd_size = value & 0x1F
        elif offset == REG["CMD_PROD"]:
            self.cmd_prod = value
        elif offset == REG["CPL_BASE_LO"] and not locked:
            self.cpl_base = (self.cpl_base & ~0xFFFFFFFF) | (value & ~0xF)
        elif offset == REG["CPL_BASE_HI"] and not locked:
            self.cpl_base = (self.cpl_base & 0xFFFFFFFF) | (value << 32)
        elif offset == REG["IRQ_STATUS"]:
            self.irq_status &= ~value
        elif offset == REG["IRQ_ENABLE"]:
            self.irq_enable = value & IRQ_SOURCES
        elif offset == REG["IRQ_THRESH"]:
            self.irq_thresh = value & 0xFFFF
            self.thresh_count = 0
        self.advance()

    def read_reg(self, offset):
        if offset == REG["ID"]:
            return ID_VALUE
        if offset == REG["VERSION"]:
            return VERSION_VALUE
        if offset == REG["BUILD"]:
            return self.cfg.build_word()
        if offset == REG["GEOMETRY"]:
            return self.cfg.geometry_word()
        if offset == REG["CTRL"]:
            return self.ctrl
        if offset == REG["CMD_BASE_LO"]:
            return self.cmd_base & 0xFFFFFFFF
        if offset == REG["CMD_BASE_HI"]:
            return self.cmd_base >> 32
        if offset == REG["CMD_SIZE"]:
            return self.cmd_size
        if offset == REG["CMD_PROD"]:
            return self.cmd_prod
        if offset == REG["RETIRED"]:
            return self.retired
        if offset == REG["FETCH_ERR_INDEX"]:
            return self.fetch_err_index
        if offset == REG["CPL_BASE_LO"]:
            return self.cpl_base & 0xFFFFFFFF
        if offset == REG["CPL_BASE_HI"]:
            return self.cpl_base >> 32
        if offset == REG["IRQ_STATUS"]:
            return self.irq_status
        if offset == REG["IRQ_ENABLE"]:
            return self.irq_enable
        if offset == REG["IRQ_THRESH"]:
            return self.irq_thresh
        if offset == REG["SET_VALID"]:
            return sum(1 << s for s, state in enumerate(self.sets) if state is not None)
        if REG["SET_INFO"] <= offset < REG["SET_INFO"] + 4 * self.cfg.sets:
            state = self.sets[(offset - REG["SET_INFO"]) // 4]
            if state is None:
                return None
            return state.log_n | (state.q_count << 8) | (state.p_count << 16) | (state.a_count << 24)
        return None

    def status_word(self):
        """The STATUS bits the model can know at a quiescent point."""
        drained = self.enabled and self.retired == self.cmd_prod
        return (STATUS_FETCH_ERROR if self.fetch_error else 0) | (STATUS_DRAINED if drained else 0)

    @property
    def irq(self):
        return bool(self.irq_status & self.irq_enable)

    # -------------------------------------------------------------------------
    # Ring
    # -------------------------------------------------------------------------

    def descriptor_addr(self, index):
        return self.cmd_base + 64 * (index % self.ring_entries)

    def record_addr(self, index):
        return self.cpl_base + 16 * (index % self.ring_entries)

    def advance(self):
        while (self.enabled and not self.halted and not self.fetch_error
               and self.retired != self.cmd_prod):
            index = self.retired
            addr = self.descriptor_addr(index)
            if self.ct.read_error(addr, 64):
                self.fetch_error = True
                self.fetch_err_index = index
                self.irq_status |= IRQ_ERROR
                self.drained = False
                return
            descriptor = self.ct.read(addr, 64)
            status, detail = self.execute(descriptor)
            fields = rp_asm.decode(descriptor)
            record = {
                "seq": index,
                "opcode": fields["opcode"],
                "status": status,
                "detail": detail,
                "dst": fields["dst"] & 0x3F,
                "text": rp_asm.disassemble(descriptor),
            }
            self.records.append(record)
            self.history.append(record)
            record_addr = self.record_addr(index)
            if self.ct.write_error(record_addr, 16):
                self.irq_status |= IRQ_ERROR
            else:
                word0 = (index | (fields["opcode"] << 32) | (status << 40) | (detail << 48)
                         | ((fields["dst"] & 0x3F) << 56))
                self.ct.write(record_addr, struct.pack("<Q", word0))
                self.ct.mark_unknown(record_addr + 8, 8)
            self.retired = (self.retired + 1) & 0xFFFFFFFF
            if status != OK:
                self.irq_status |= IRQ_ERROR
            if self.irq_thresh:
                self.thresh_count += 1
                if self.thresh_count >= self.irq_thresh:
                    self.thresh_count = 0
                    self.irq_status |= IRQ_THRESHOLD
            self.drained = False
        drained = self.enabled and not self.fetch_error and self.retired == self.cmd_prod
        if drained and not self.drained:
            self.irq_status |= IRQ_DRAINED
        self.drained = drained

    # -------------------------------------------------------------------------
    # Commands
    # -------------------------------------------------------------------------

    def execute(self, descriptor):
        fields = rp_asm.decode(descriptor)
        opcode = fields["opcode"]
        dst = fields["dst"] & 0x3F
        try:
            status = self._run(fields)
            detail = INV_NONE
        except CheckFailed as failure:
            status, detail = INVALID, failure.detail
        if status in (INVALID, UNSUPPORTED) and opcode in DEST_OPCODES:
            handle = self.handles[dst]
            if handle is not None:
                handle.poison = [True] * 3
        return status, detail

    def _resident(self, number):
        handle = self.handles[number & 0x3F]
        if handle is None:
            raise CheckFailed(INV_HANDLE)
        return handle

    def _source(self, number):
        """A resident operand; only hrot reads a raised handle, as its src_b."""
        handle = self._resident(number)
        if handle.raised:
            raise CheckFailed(INV_SHAPE)
        return handle

    def _target(self, number):
        """A resident destination that the command keeps or reads; never a raised handle."""
        return self._source(number)

    def _fits(self, row, limbs, log_n):
        if row + limbs * self.cfg.rows_per_limb(log_n) > self.cfg.rows:
            raise CheckFailed(INV_REGION)

    def _run(self, f):
        opcode = f["opcode"]
        name = rp_asm.NAMES.get(opcode)
        if name is None:
            raise CheckFailed(INV_OPCODE)
        if f["int_form"] and opcode not in INT_OPCODES:
            raise CheckFailed(INV_OPCODE)
        return getattr(self, "_op_" + name, self._op_keyed)(f)

    # basis
    def _op_basis(self, f):
        addr = f["addr"]
        if addr % 64:
            raise CheckFailed(INV_ALIGN)
        number = f["set"]
        self.sets[number] = None
        size = 8 * TBL_WORDS
        if self.key.read_error(addr, size):
            return MEM_ERROR
        table = self.key.read(addr, size)
        header = _word(table, TBL_HEADER)
        log_n, q_count, p_count = header & 0x1F, (header >> 8) & 0xFF, (header >> 16) & 0xFF
        a_count = (header >> 24) & 0xFF
        if (not 10 <= log_n <= self.cfg.log_n_max or q_count == 0 or a_count == 1
                or q_count + p_count + a_count > self.cfg.limbs_max):
            raise CheckFailed(INV_SET)
        radix = 1 << self.cfg.word_bits
        primes, roots = [], []
        for index in range(q_count + p_count + a_count):
            prime = _word(table, TBL_PRIME + index)
            seed = _word(table, TBL_SEED + 32 * index)
            primes.append(prime)
            roots.append(seed * pow(radix, -1, prime) % prime if prime > 1 else 0)
        words = struct.unpack(f"<{TBL_WORDS}Q", table)
        self.sets[number] = SetState(log_n, q_count, p_count, _word(table, TBL_T), primes, roots, words,
                                     a_count)
        return OK

    def _handle_primes(self, state, level, ext):
        primes = state.primes[:level]
        if int(ext) == EXT_P:
            primes += state.primes[state.q_count:state.q_count + state.p_count]
        elif int(ext) == EXT_A:
            first = state.q_count + state.p_count
            primes += state.primes[first:first + state.a_count]
        return primes

    def _limb_row(self, handle, poly, limb):
        return handle.base + (poly * handle.limbs + limb) * self.cfg.rows_per_limb(handle.log_n)

    def _psi(self, handle, limb):
        state = self.sets[handle.set]
        prime = handle.primes[limb]
        index = state.primes.index(prime)
        return state.psi[index]

    # load
    def _op_load(self, f):
        number = f["set"]
        state = self.sets[number]
        if state is None:
            raise CheckFailed(INV_SET)
        level, polys = f["level"], f["polys"]
        if not 1 <= level <= state.q_count or polys == 0:
            raise CheckFailed(INV_LEVEL)
        ext = f["p_present"] | (f["ext_high"] << 1)
        if ext > EXT_A or (ext == EXT_A and state.a_count == 0):
            raise CheckFailed(INV_SHAPE)
        if f["addr"] % 64:
            raise CheckFailed(INV_ALIGN)
        primes = self._handle_primes(state, level, ext)
        self._fits(f["dst_row"], polys * len(primes), state.log_n)
        handle = Handle(number, level, ext, bool(f["eval"]), polys, f["dst_row"], state.log_n,
                        primes)
        self.handles[f["dst"] & 0x3F] = handle
        n = state.n
        width = self.cfg.word_bytes
        size = polys * len(primes) * n * width
        failed = self.ct.read_error(f["addr"], size)
        dtype = "<u8" if width == 8 else "<u4"
        for poly in range(polys):
            for limb in range(len(primes)):
                addr = f["addr"] + (poly * len(primes) + limb) * n * width
                values = np.frombuffer(self.ct.read(addr, n * width), dtype=dtype).astype(np.uint64)
                known = np.frombuffer(self.ct.known_mask(addr, n * width), dtype=np.uint8)
                known = known.reshape(n, width).all(axis=1) & (not failed)
                self.spad.write_limb(self._limb_row(handle, poly, limb), state.log_n, values, known)
        if failed:
            handle.poison = [True] * 3
            return MEM_ERROR
        handle.poison = [False] * 3
        return OK

    # store
    def _op_store(self, f):
        handle = self._source(f["src_a"])
        addr = f["addr"]
        if addr % 64:
            raise CheckFailed(INV_ALIGN)
        if any(handle.poison[:handle.polys]):
            return POISONED
        n = 1 << handle.log_n
        width = self.cfg.word_bytes
        size = handle.polys * handle.limbs * n * width
        self.store_ranges.append((addr, size))
        if self.ct.write_error(addr, size):
            self.ct.mark_unknown(addr, size)
            return MEM_ERROR
        dtype = "<u8" if width == 8 else "<u4"
        for poly in range(handle.polys):
            for limb in range(handle.limbs):
                values, known = self.spad.read_limb(self._limb_row(handle, poly, limb), handle.log_n)
                image = np.array(values, dtype=np.uint64).astype(dtype).tobytes()
                limb_addr = addr + (poly * handle.limbs + limb) * n * width
                self.ct.write(limb_addr, image)
                if not known.all():
                    for position in np.nonzero(~known)[0]:
                        self.ct.mark_unknown(limb_addr + int(position) * width, width)
        return OK

    # ntt, intt
    def _transform(self, f, forward):
        source = self._source(f["src_a"])
        if source.eval == forward:
            raise CheckFailed(INV_DOMAIN)
        dst_number = f["dst"] & 0x3F
        if dst_number == (f["src_a"] & 0x3F):
            base = source.base
        elif f["create"]:
            self._fits(f["dst_row"], source.polys * source.limbs, source.log_n)
            base = f["dst_row"]
        else:
            target = self._target(dst_number)
            if target.shape() != source.shape() or target.polys != source.polys:
                raise CheckFailed(INV_SHAPE)
            base = target.base
        rows = source.polys * source.limbs * self.cfg.rows_per_limb(source.log_n)
        if base != source.base and _overlap((base, base + rows), (source.base, source.base + rows)):
            raise CheckFailed(INV_OVERLAP)

        inputs = []
        for poly in range(source.polys):
            for limb in range(source.limbs):
                inputs.append(self.spad.read_limb(self._limb_row(source, poly, limb), source.log_n))
        poisoned = any(source.poison[:source.polys])
        result = Handle(source.set, source.level, source.ext, forward, source.polys, base,
                        source.log_n, list(source.primes), [poisoned] * 3)
        self.handles[dst_number] = result
        if poisoned:
            return POISONED

        transform = ntt_forward if forward else ntt_inverse
        position = 0
        for poly in range(source.polys):
            for limb in range(source.limbs):
                values, known = inputs[position]
                position += 1
                prime = source.primes[limb]
                if known.all():
                    values = transform(values, prime, self._psi(source, limb))
                    known_out = known
                else:
                    known_out = np.zeros_like(known)
                self.spad.write_limb(self._limb_row(result, poly, limb), source.log_n, values,
                                     known_out)
        return OK

    def _op_ntt(self, f):
        return self._transform(f, True)

    def _op_intt(self, f):
        return self._transform(f, False)

    # add, sub, mul, mac
    def _elementwise(self, f, kind):
        a = self._source(f["src_a"])
        b = self._source(f["src_b"])
        if a.shape() != b.shape():
            raise CheckFailed(INV_SHAPE)
        if a.eval != b.eval:
            raise CheckFailed(INV_DOMAIN)
        if kind in ("mul", "mac") and not a.eval:
            raise CheckFailed(INV_DOMAIN)
        sel_a, sel_b, sel_d = f["sel_a"], f["sel_b"], f["sel_d"]
        if sel_a == 0 and sel_b == 0:
            if a.polys != b.polys:
                raise CheckFailed(INV_SHAPE)
            count = a.polys
        elif sel_a == 0:
            count = a.polys
        elif sel_b == 0:
            count = b.polys
        else:
            count = 1
        if (sel_a and sel_a - 1 >= a.polys) or (sel_b and sel_b - 1 >= b.polys):
            raise CheckFailed(INV_SHAPE)

        dst_number = f["dst"] & 0x3F
        if f["create"]:
            if kind == "mac" or sel_d:
                raise CheckFailed(INV_SHAPE)
            self._fits(f["dst_row"], count * a.limbs, a.log_n)
            target = None
        else:
            target = self._target(dst_number)
            if target.shape() != a.shape():
                raise CheckFailed(INV_SHAPE)
            if target.eval != a.eval:
                raise CheckFailed(INV_DOMAIN)
            if sel_d == 0 and target.polys != count:
                raise CheckFailed(INV_SHAPE)
            if sel_d and (count != 1 or sel_d - 1 >= target.polys):
                raise CheckFailed(INV_SHAPE)

        # polynomial pairs: (destination, a, b)
        jobs = []
        for index in range(count):
            jobs.append((index if sel_d == 0 else sel_d - 1,
                         index if sel_a == 0 else sel_a - 1,
                         index if sel_b == 0 else sel_b - 1))
        base = f["dst_row"] if target is None else target.base
        span = a.limbs * self.cfg.rows_per_limb(a.log_n)
        rows_written = _rows_of(base, span, [job[0] for job in jobs])
        for operand, position in ((a, 1), (b, 2)):
            read = _rows_of(operand.base, span, [job[position] for job in jobs])
            if rows_written != read and _overlaps_any(rows_written, read):
                raise CheckFailed(INV_OVERLAP)
        reads = [a.poison[j[1]] for j in jobs] + [b.poison[j[2]] for j in jobs]
        if kind == "mac":
            reads += [target.poison[j[0]] for j in jobs]
        poisoned = any(reads)

        snapshot = {}
        for out_poly, a_poly, b_poly in jobs:
            for limb in range(a.limbs):
                snapshot[(out_poly, limb)] = (
                    self.spad.read_limb(self._limb_row(a, a_poly, limb), a.log_n),
                    self.spad.read_limb(self._limb_row(b, b_poly, limb), b.log_n),
                    self.spad.read_limb(self._limb_row(target, out_poly, limb), a.log_n)
                    if kind == "mac" else None)

        if target is None:
            target = Handle(a.set, a.level, a.ext, a.eval, count, f["dst_row"], a.log_n,
                            list(a.primes), [False] * 3)
            self.handles[dst_number] = target
        written = [j[0] for j in jobs]
        if poisoned:
            for poly in written:
                target.poison[poly] = True
            return POISONED

        for (out_poly, limb), (op_a, op_b, op_d) in snapshot.items():
            q = a.primes[limb]
            x = np.array(op_a[0], dtype=object)
            y = np.array(op_b[0], dtype=object)
            known = op_a[1] & op_b[1]
            if kind == "add":
                z = (x + y) % q
            elif kind == "sub":
                z = (x - y) % q
            elif kind == "mul":
                z = x * y % q
            else:
                z = (np.array(op_d[0], dtype=object) + x * y) % q
                known = known & op_d[1]
            self.spad.write_limb(self._limb_row(target, out_poly, limb), a.log_n,
                                 [int(v) for v in z], known)
        for poly in written:
            target.poison[poly] = False
        return OK

    def _op_add(self, f):
        return self._elementwise(f, "add")

    def _op_sub(self, f):
        return self._elementwise(f, "sub")

    def _op_mul(self, f):
        return self._elementwise(f, "mul")

    def _op_mac(self, f):
        return self._elementwise(f, "mac")

    def _op_fence(self, f):
        return OK

    # rescale, tqscale, modup, moddown
    def _op_modup(self, f):
        return self._scale(f, "modup_int" if f["int_form"] else "modup")

    def _op_moddown(self, f):
        return self._scale(f, "moddown")

    def _op_rescale(self, f):
        return self._scale(f, "rescale")

    def _op_tqscale(self, f):
        return self._scale(f, "tqscale_int" if f["int_form"] else "tqscale")

    def _scale(self, f, kind):
        source = self._source(f["src_a"])
        if kind == "rescale" and not self.cfg.has_rescale:
            raise CheckFailed(INV_BUILD)

        # the specification leaves a handle of a set that is not resident open
        state = self.sets[source.set]
        if state is None:
            raise UndefinedCase(f"{kind} of a handle on set {source.set}, which is not resident")
        level, k = source.level, state.p_count
        drop = max(f["drop"], 1) if kind == "rescale" else 1

        # checks by command
        if kind == "modup":
            if source.ext != EXT_NONE or k == 0:
                raise CheckFailed(INV_SHAPE)
            if f["addr"] % 64:
                raise CheckFailed(INV_ALIGN)
            out_level, out_ext = level, EXT_P
        elif kind == "moddown":
            if source.ext != EXT_P or k == 0:
                raise CheckFailed(INV_SHAPE)
            out_level, out_ext = level, EXT_NONE
        elif kind == "rescale":
            if source.ext != EXT_NONE:
                raise CheckFailed(INV_SHAPE)
            if level < drop + 1:
                raise CheckFailed(INV_LEVEL)
            out_level, out_ext = level - drop, EXT_NONE
        elif kind == "tqscale":
            if f["t"] != state.t:
                raise CheckFailed(INV_T)
            if source.ext != EXT_P or k == 0:
                raise CheckFailed(INV_SHAPE)
            if level != state.q_count:
                raise CheckFailed(INV_LEVEL)
            out_level, out_ext = state.q_count, EXT_NONE
        elif kind == "modup_int":
            k = state.a_count
            if k == 0 or source.ext != EXT_NONE:
                raise CheckFailed(INV_SHAPE)
            if not LIFT_E_MIN <= f["lift_e"] <= LIFT_E_MAX:
                raise CheckFailed(INV_EXP)
            if f["addr"] % 64:
                raise CheckFailed(INV_ALIGN)
            out_level, out_ext = level, EXT_A
        else:
            k = state.a_count
            if f["t"] != state.t:
                raise CheckFailed(INV_T)
            if k == 0 or source.ext != EXT_A:
                raise CheckFailed(INV_SHAPE)
            if level != state.q_count:
                raise CheckFailed(INV_LEVEL)
            if f["addr"] % 64:
                raise CheckFailed(INV_ALIGN)
            out_level, out_ext = state.q_count, EXT_NONE

        # regions
        polys = source.polys
        rows_limb = self.cfg.rows_per_limb(source.log_n)
        out_primes = self._handle_primes(state, out_level, out_ext)
        dst_row = f["dst_row"]
        self._fits(dst_row, polys * len(out_primes), source.log_n)
        scratch_limbs = polys * SCRATCH_LIMBS[kind][int(source.eval)](level, k, state.q_count, drop)
        if scratch_limbs:
            self._fits(f["scratch_row"], scratch_limbs, source.log_n)
        src_rows = (source.base, source.base + polys * source.limbs * rows_limb)
        dst_rows = (dst_row, dst_row + polys * len(out_primes) * rows_limb)
        if _overlap(dst_rows, src_rows):
            raise CheckFailed(INV_OVERLAP)
        dst_number, scratch = f["dst"] & 0x3F, f["scratch"] & 0x3F
        if scratch_limbs:
            scratch_rows = (f["scratch_row"], f["scratch_row"] + scratch_limbs * rows_limb)
            if (_overlap(scratch_rows, src_rows) or _overlap(scratch_rows, dst_rows)
                    or scratch in (f["src_a"] & 0x3F, dst_number)):
                raise CheckFailed(INV_OVERLAP)

        # the checks passed: read the source, create the destination, drop the scratch handle
        inputs = [[self.spad.read_limb(self._limb_row(source, poly, limb), source.log_n)
                   for limb in range(source.limbs)] for poly in range(polys)]
        poisoned = any(source.poison[:polys])
        result = Handle(source.set, out_level, out_ext, source.eval, polys, dst_row, source.log_n,
                        out_primes, [poisoned] * 3)
        self.handles[dst_number] = result
        if scratch_limbs:
            self.handles[scratch] = None
        if poisoned:
            return POISONED
        if scratch_limbs:
            self.spad.forget_rows(f["scratch_row"], scratch_limbs * rows_limb)

        conversion = None
        reads = []
        if kind == "modup":
            reads = [(f["addr"], CONV_MAC + level * k)]
        elif kind == "modup_int":
            reads = [(f["addr"], CONV_MAC + (k + 1) * level)]
        elif kind == "tqscale_int":
            reads = [(f["addr"], CONV_MAC + k * state.q_count),
                     (f["addr"] + CONV_SK_BYTE, CONV_MAC + (state.q_count + 1) * (k - 1))]
        for addr, words in reads:
            if self.key.read_error(addr, 64 * -(-words // 8)):
                result.poison = [True] * 3
                self.spad.forget_rows(dst_row, polys * len(out_primes) * rows_limb)
                return MEM_ERROR
        if kind == "modup":
            words = CONV_MAC + level * k
            size = 64 * -(-words // 8)
            if self.rns_check:
                conversion = struct.unpack(f"<{size // 8}Q", self.key.read(f["addr"], size))

        entry = {"kind": kind, "dst": dst_number, "eval": source.eval, "primes": out_primes,
                 "drop": drop, "results": [], "rns": []}
        if kind in ("modup_int", "tqscale_int"):
            entry["lift_e"] = f["lift_e"]
        for poly in range(polys):
            if kind in ("modup_int", "tqscale_int"):
                values, known, exact, rns = self._integer_poly(kind, source, state, inputs[poly], out_primes,
                                                               f["t"], f["lift_e"])
            else:
                values, known, exact, rns = self._scale_poly(kind, source, state, inputs[poly],
                                                             out_primes, f["t"], conversion, drop)
            entry["results"].append(exact)
            entry["rns"].append(rns)
            for limb, prime in enumerate(out_primes):
                self.spad.write_limb(self._limb_row(result, poly, limb), source.log_n, values[limb],
                                     known[limb])
        self.scale_log.append(entry)
        return OK

    def _scale_poly(self, kind, source, state, limbs, out_primes, t, conversion, drop=1):
        """One polynomial: the output limbs, their known masks, the exact result, the RNS result."""
        n = 1 << source.log_n
        psi = [self._psi(source, limb) for limb in range(source.limbs)]
        if not all(known.all() for _, known in limbs):
            return ([[0] * n for _ in out_primes], [np.zeros(n, dtype=bool) for _ in out_primes],
                    None, None)
        coefficients = [values for values, _ in limbs]
        if source.eval:
            coefficients = [ntt_inverse(values, prime, root)
                            for values, prime, root in zip(coefficients, source.primes, psi)]
        level = source.level
        q_primes = state.primes[:level]
        p_primes = state.primes[state.q_count:state.q_count + state.p_count]

        if kind == "modup":
            exact = modup_exact(coefficients, q_primes)
            outputs = list(coefficients) + residues(exact.values, p_primes)
        elif kind == "moddown":
            exact = moddown_exact(coefficients, q_primes, p_primes)
            outputs = residues(exact.values, q_primes)
        elif kind == "rescale":
            exact = rescale_exact(coefficients, q_primes, drop)
            outputs = residues(exact.values, q_primes[:-drop])
        else:
            exact = tqscale_exact(coefficients, q_primes, p_primes, t)
            outputs = residues(exact.values, q_primes)

        rns = None
        if self.rns_check:
            path = RnsPath(state.table, state.primes, state.q_count, state.p_count, self.cfg.word_bits)
            columns = list(zip(*coefficients))
            if kind == "modup":
                rows = [path.modup(column, level, conversion) for column in columns]
            elif kind == "moddown":
                rows = [path.moddown(column, level) for column in columns]
            elif kind == "rescale":
                rows = [path.rescale(column, level, drop) for column in columns]
            else:
                rows = [path.tqscale(column) for column in columns]
            rns = [list(limb) for limb in zip(*rows)]

        # inside the guard band the design may differ: unknown to every later check but the band's own
        inside = np.array(exact.inside, dtype=bool)
        known = [~inside if not source.eval else np.full(n, not inside.any()) for _ in out_primes]
        if source.eval:
            outputs = [ntt_forward(values, prime, self._psi_of(state, prime))
                       for values, prime in zip(outputs, out_primes)]
        return outputs, known, exact, rns

    def _integer_poly(self, kind, source, state, limbs, out_primes, t, lift_e):
        """One polynomial of an int form: exact integer results, so every output is known."""
        n = 1 << source.log_n
        if not all(known.all() for _, known in limbs):
            return ([[0] * n for _ in out_primes], [np.zeros(n, dtype=bool) for _ in out_primes],
                    None, None)
        coefficients = [values for values, _ in limbs]
        if source.eval:
            coefficients = [ntt_inverse(values, prime, self._psi_of(state, prime))
                            for values, prime in zip(coefficients, source.primes)]
        level = source.level
        q_primes = state.primes[:level]
        first = state.q_count + state.p_count
        a_primes = state.primes[first:first + state.a_count]
        columns = list(zip(*coefficients))
        if kind == "modup_int":
            values = [rp_behz.behz_modup_lift(column, q_primes, lift_e) for column in columns]
        else:
            values = [rp_behz.behz_tqscale_value(column[:level], column[level:], q_primes, a_primes, t)
                      for column in columns]
        exact = ScaleResult(kind, values, [False] * n, 1)
        outputs = residues(values, out_primes)
        if source.eval:
            outputs = [ntt_forward(limb, prime, self._psi_of(state, prime))
                       for limb, prime in zip(outputs, out_primes)]
        return outputs, [np.ones(n, dtype=bool) for _ in out_primes], exact, None

    def _psi_of(self, state, prime):
        return state.psi[state.primes.index(prime)]

    # hoist, hrot
    def _op_hoist(self, f):
        import rp_hoist
        return rp_hoist.hoist_command(self, f)

    def _op_hrot(self, f):
        import rp_hoist
        return rp_hoist.hrot_command(self, f)

    # ksw, auto: their first checks, then UNSUPPORTED
    def _op_keyed(self, f):
        if f["opcode"] == 0x0A and self.keyswitch_built:
            import rp_ksw
            return rp_ksw.model_hook(self, f)
        if f["opcode"] == 0x0B and self.keyswitch_built:
            import rp_auto_model
            return rp_auto_model.model_hook(self, f)
        source = self._source(f["src_a"])
        if f["opcode"] == 0x0B:
            k = f["k"]
            if k % 2 == 0 or k >= 2 << source.log_n:
                raise CheckFailed(INV_AUTO_K)
        # the build cannot run these, so the poison of their inputs does not matter
        return UNSUPPORTED

    # -------------------------------------------------------------------------
    # Direct access for tests
    # -------------------------------------------------------------------------

    def handle_values(self, number):
        """Per polynomial, per limb: (values, known mask) of a resident handle."""
        handle = self.handles[number]
        return [[self.spad.read_limb(self._limb_row(handle, poly, limb), handle.log_n)
                 for limb in range(handle.limbs)] for poly in range(handle.polys)]

    def image_size(self, number):
        handle = self.handles[number]
        return handle.polys * handle.limbs * (1 << handle.log_n) * self.cfg.word_bytes


def record_text(record):
    status = STATUS_NAMES[record["status"]] if record["status"] < 6 else f"0x{record['status']:02x}"
    detail = ""
    if record["detail"]:
        detail = "/" + (DETAIL_NAMES[record["detail"]] if record["detail"] < len(DETAIL_NAMES)
                        else f"0x{record['detail']:02x}")
    return f"#{record['seq']} {status}{detail} dst=h{record['dst']}"
