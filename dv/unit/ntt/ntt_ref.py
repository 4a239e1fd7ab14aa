# =============================================================================
# ntt_ref.py : reference transforms, tables and scratchpad layout
# =============================================================================

import random

# -----------------------------------------------------------------------------
# Configurations and table offsets
# -----------------------------------------------------------------------------

CONFIGS = {
    0: dict(name="w64_full", word_bits=64, lanes=64, banks=64, rows=8192, log_n_max=16, limbs_max=64, sets=8),
    1: dict(name="w32_full", word_bits=32, lanes=128, banks=64, rows=8192, log_n_max=16, limbs_max=64, sets=8),
    2: dict(name="w64_layout", word_bits=64, lanes=8, banks=8, rows=2048, log_n_max=12, limbs_max=16, sets=8),
    3: dict(name="w32_layout", word_bits=32, lanes=8, banks=4, rows=4096, log_n_max=12, limbs_max=16, sets=8),
}

TBL_PRIME = 64
TBL_QINV = 128
TBL_R2 = 192
TBL_HALF = 256
TBL_SEED = 512
TBL_SEED_INV = 16

LOP_NTT = 8
LOP_INTT = 9

# -----------------------------------------------------------------------------
# Number theory
# -----------------------------------------------------------------------------


def is_prime(value):
    if value < 2:
        return False
    for small in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        if value % small == 0:
            return value == small
    odd, shift = value - 1, 0
    while odd % 2 == 0:
        odd //= 2
        shift += 1
    for base in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        x = pow(base, odd, value)
        if x in (1, value - 1):
            continue
        for _ in range(shift - 1):
            x = x * x % value
            if x == value - 1:
                break
        else:
            return False
    return True


def ntt_prime(bits, log_n, rng, exclude=()):
    """A random prime of exactly `bits` bits with q = 1 mod 2N."""
    step = 2 << log_n
    low = (1 << (bits - 1)) // step + 1
    high = ((1 << bits) - 1) // step
    if high - low < 4096:
        # few candidates: try each once
        multipliers = list(range(low, high + 1))
        rng.shuffle(multipliers)
    else:
        multipliers = (rng.randint(low, high) for _ in range(200000))
    for multiplier in multipliers:
        q = multiplier * step + 1
        if q not in exclude and is_prime(q):
            return q
    raise ValueError(f"no {bits}-bit prime for N = 2^{log_n}")


def primitive_root(q, log_n, rng):
    order = 2 << log_n
    while True:
        psi = pow(rng.randrange(2, q - 1), (q - 1) // order, q)
        if pow(psi, order // 2, q) == q - 1:
            return psi


def brv(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2) if bits else 0


# -----------------------------------------------------------------------------
# Transforms, exactly the loops of the interface definition
# -----------------------------------------------------------------------------


def ntt_forward(a, q, psi, log_n):
    a = list(a)
    n = 1 << log_n
    t = n
    m = 1
    while m < n:
        t //= 2
        for i in range(m):
            s = pow(psi, brv(m + i, log_n), q)
            for j in range(2 * i * t, 2 * i * t + t):
                u = a[j]
                v = a[j + t] * s % q
                a[j] = (u + v) % q
                a[j + t] = (u - v) % q
        m *= 2
    return a


def ntt_inverse(a, q, psi, log_n):
    a = list(a)
    n = 1 << log_n
    psi_inv = pow(psi, q - 2, q)
    half = (q + 1) // 2
    t = 1
    m = n
    while m > 1:
        h = m // 2
        j1 = 0
        for i in range(h):
            s = pow(psi_inv, brv(h + i, log_n), q)
            for j in range(j1, j1 + t):
                u = a[j]
                v = a[j + t]
                a[j] = (u + v) * half % q
                a[j + t] = (u - v) * s % q * half % q
            j1 += 2 * t
        t *= 2
        m //= 2
    return a


def negacyclic_mul(a, b, q):
    n = len(a)
    c = [0] * n
    for i in range(n):
        if a[i] == 0:
            continue
        for j in range(n):
            k = i + j
            if k < n:
                c[k] = (c[k] + a[i] * b[j]) % q
            else:
                c[k - n] = (c[k - n] - a[i] * b[j]) % q
    return c


# -----------------------------------------------------------------------------
# Per-prime table words
# -----------------------------------------------------------------------------


class Prime:
    def __init__(self, q, log_n, word_bits, rng):
        self.q = q
        self.log_n = log_n
        self.psi = primitive_root(q, log_n, rng)
        r = 1 << word_bits
        self.qinv = (-pow(q, -1, r)) % r
        self.r2 = r * r % q
        self.half = pow(2, -1, q) * r % q
        psi_inv = pow(self.psi, -1, q)
        self.seeds = [pow(self.psi, 1 << k, q) * r % q for k in range(log_n)]
        self.seeds_inv = [pow(psi_inv, 1 << k, q) * r % q for k in range(log_n)]

    def table_words(self, index):
        """(table offset, value) pairs of prime `index` of a set."""
        words = [(TBL_PRIME + index, self.q), (TBL_QINV + index, self.qinv),
                 (TBL_R2 + index, self.r2), (TBL_HALF + index, self.half)]
        for k in range(self.log_n):
            words.append((TBL_SEED + 32 * index + k, self.seeds[k]))
            words.append((TBL_SEED + 32 * index + TBL_SEED_INV + k, self.seeds_inv[k]))
        return words


def random_primes(count, log_n, word_bits, rng):
    top = 60 if word_bits == 64 else 31
    low = max(20, log_n + 2)
    primes = []
    values = set()
    while len(primes) < count:
        bits = rng.randint(low, top)
        try:
            q = ntt_prime(bits, log_n, rng, values)
        except ValueError:
            continue
        values.add(q)
        primes.append(Prime(q, log_n, word_bits, rng))
    return primes


# -----------------------------------------------------------------------------
# Scratchpad layout of one limb
# -----------------------------------------------------------------------------


def log2(value):
    return value.bit_length() - 1


def log_n2(cfg, log_n):
    return max((log_n + 1) // 2, log2(2 * cfg["lanes"]))


def rows_per_limb(cfg, log_n):
    return (1 << log_n) // (2 * cfg["lanes"])


def limb_to_rows(cfg, log_n, coeffs):
    """Row index within the limb -> row value (bank b at bits 128 b)."""
    width = cfg["word_bits"]
    per_word = 128 // width
    banks = cfg["banks"]
    log_w2 = log_n2(cfg, log_n) - log2(per_word)
    rows = [0] * rows_per_limb(cfg, log_n)
    for n, value in enumerate(coeffs):
        word, position = divmod(n, per_word)
        bank = (word % banks) ^ ((word >> log_w2) % banks)
        rows[word // banks] |= value << (128 * bank + width * position)
    return rows


def rows_to_limb(cfg, log_n, rows):
    width = cfg["word_bits"]
    per_word = 128 // width
    banks = cfg["banks"]
    log_w2 = log_n2(cfg, log_n) - log2(per_word)
    mask = (1 << width) - 1
    coeffs = []
    for n in range(1 << log_n):
        word, position = divmod(n, per_word)
        bank = (word % banks) ^ ((word >> log_w2) % banks)
        coeffs.append((rows[word // banks] >> (128 * bank + width * position)) & mask)
    return coeffs


# -----------------------------------------------------------------------------
# Twiddle tables
# -----------------------------------------------------------------------------

TILE_LOG_ROWS = 5
GROUP_LOG_LIMBS = 3
RING_ALIGN = 128


def twf_shape(cfg, log_n):
    """Column words, words of one row tile, row tiles of a pass and limbs of a tile."""
    log_lanes = log2(cfg["lanes"])
    log_row = log_lanes + 1
    log_n1 = log_n - log_n2(cfg, log_n)
    log_rows = log_n - log_row
    log_tile_rows = min(log_rows, TILE_LOG_ROWS)
    knee = log_n + log_lanes - log_tile_rows - log_row
    # levels below the lane count share one copy of word 0
    copy = log_n1 < log_lanes
    low = log_lanes if copy else log_n1
    tile = int(copy) + sum(1 << (level - knee) if level > knee else 1 for level in range(low, log_n))
    col = 1 << max(log_n1 - log_lanes, 0)
    limbs = 1 << min(TILE_LOG_ROWS - log_tile_rows, GROUP_LOG_LIMBS)
    return col, tile, 1 << (log_rows - log_tile_rows), limbs


def twf_table_words(cfg, log_n):
    col, tile, tiles, _ = twf_shape(cfg, log_n)
    return col + tile * tiles


def twf_ring_words(cfg):
    """The largest table and the words of the first tile of the next group, in whole macros."""
    largest = lead = 0
    for log_n in range(10, cfg["log_n_max"] + 1):
        col, tile, tiles, limbs = twf_shape(cfg, log_n)
        largest = max(largest, col + tile * tiles)
        lead = max(lead, limbs * (col + tile) if tiles == 1 else max(col, tile))
    return -(-(largest + lead) // RING_ALIGN) * RING_ALIGN


def self_check():
    rng = random.Random(5)
    for log_n in (3, 4, 5):
        q = ntt_prime(30, log_n, rng)
        p = Prime(q, log_n, 64, rng)
        n = 1 << log_n
        a = [rng.randrange(q) for _ in range(n)]
        b = [rng.randrange(q) for _ in range(n)]
        fa = ntt_forward(a, q, p.psi, log_n)
        fb = ntt_forward(b, q, p.psi, log_n)
        prod = ntt_inverse([x * y % q for x, y in zip(fa, fb)], q, p.psi, log_n)
        assert prod == negacyclic_mul(a, b, q)
        assert ntt_inverse(fa, q, p.psi, log_n) == a
    for sel, cfg in CONFIGS.items():
        log_n = 10
        coeffs = list(range(1 << log_n))
        assert rows_to_limb(cfg, log_n, limb_to_rows(cfg, log_n, coeffs)) == coeffs
    # ring sizes of the microarchitecture document
    assert [twf_ring_words(CONFIGS[sel]) for sel in range(4)] == [1152, 640, 640, 640]
    assert [twf_table_words(CONFIGS[sel], 16) for sel in range(2)] == [1044, 522]
    assert twf_table_words(CONFIGS[2], 12) == 512


if __name__ == "__main__":
    self_check()
    print("ntt_ref self check passed")
