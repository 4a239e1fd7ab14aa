# =============================================================================
# auto_ref.py : automorphism permutation and evaluation-domain reference
# =============================================================================
"""Expected automorphism results, the scratchpad layout of a limb and a
literal transform for the evaluation-domain check."""

CONFIGS = {
    0: dict(name="w64", word_bits=64, lanes=64, banks=64, rows=8192, log_n_max=16),
    1: dict(name="w32", word_bits=32, lanes=128, banks=64, rows=8192, log_n_max=16),
    2: dict(name="w64_layout", word_bits=64, lanes=8, banks=8, rows=2048, log_n_max=12),
    3: dict(name="w32_layout", word_bits=32, lanes=8, banks=4, rows=4096, log_n_max=12),
}

LOG_N_MIN = 10


def brv(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


def source_position(p, k, log_n):
    """Storage position of the source limb that position p of the result takes."""
    n = 1 << log_n
    return brv((k * brv(p, log_n) + (k - 1) // 2) % n, log_n)


def permute(limb, k, log_n):
    return [limb[source_position(p, k, log_n)] for p in range(1 << log_n)]


# ---------------------------------------------------------------------------
# Scratchpad layout (doc/interface.rst, section Scratchpad layout)
# ---------------------------------------------------------------------------

class Layout:
    def __init__(self, cfg):
        self.cfg = cfg
        self.word_bits = cfg["word_bits"]
        self.banks = cfg["banks"]
        self.per_word = 128 // self.word_bits
        self.row_coefs = 2 * cfg["lanes"]
        assert self.row_coefs == self.banks * self.per_word

    def rows_per_limb(self, log_n):
        return (1 << log_n) // self.row_coefs

    def log_w2(self, log_n):
        half = (log_n + 1) // 2
        log_n2 = max(half, self.row_coefs.bit_length() - 1)
        return log_n2 - (self.per_word.bit_length() - 1)

    def place(self, position, log_n):
        """Row offset, bank and slot of a coefficient position of a limb."""
        word = position // self.per_word
        bank = (word % self.banks) ^ ((word >> self.log_w2(log_n)) % self.banks)
        return word // self.banks, bank, position % self.per_word

    def to_rows(self, limb, log_n):
        """Bank words of each row of a limb, as lists of per-bank 128-bit integers."""
        rows = [[0] * self.banks for _ in range(self.rows_per_limb(log_n))]
        for position, value in enumerate(limb):
            row, bank, slot = self.place(position, log_n)
            rows[row][bank] |= value << (slot * self.word_bits)
        return rows

    def from_rows(self, rows, log_n):
        mask = (1 << self.word_bits) - 1
        limb = []
        for position in range(1 << log_n):
            row, bank, slot = self.place(position, log_n)
            limb.append((rows[row][bank] >> (slot * self.word_bits)) & mask)
        return limb


# ---------------------------------------------------------------------------
# Row decomposition, as the unit computes it
# ---------------------------------------------------------------------------

def row_plan(layout, k, log_n):
    """For each step i: destination row, source row and the in-row carry."""
    row_bits = log_n - (layout.row_coefs.bit_length() - 1)
    m = layout.row_coefs.bit_length() - 1
    n = 1 << log_n
    plan = []
    for step in range(1 << row_bits):
        w = ((k >> 1) + step * k) % n
        dst = brv(step, row_bits)
        src = brv(w % (1 << row_bits), row_bits)
        carry = (w >> row_bits) % (1 << m)
        plan.append((dst, src, carry))
    return plan


def in_row_source(p_low, k, carry, m):
    return brv((k * brv(p_low, m) + carry) % (1 << m), m)


# ---------------------------------------------------------------------------
# Literal transform of doc/interface.rst, section Arithmetic
# ---------------------------------------------------------------------------

def ntt_prime(log_n, bits=30):
    """Smallest prime of the given size with 2N dividing q - 1."""
    step = 1 << (log_n + 1)
    q = (1 << (bits - 1)) // step * step + 1
    while not _is_prime(q):
        q += step
    return q


def _is_prime(n):
    if n < 2:
        return False
    d = 2
    while d * d <= n:
        if n % d == 0:
            return False
        d += 1 if d == 2 else 2
    return True


def primitive_root_2n(q, log_n):
    """A psi with psi^N = -1 mod q."""
    n = 1 << log_n
    for g in range(2, q):
        psi = pow(g, (q - 1) // (2 * n), q)
        if pow(psi, n, q) == q - 1:
            return psi
    raise ValueError("no root")


def ntt(values, q, psi, log_n):
    a = list(values)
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


def automorphism_coefficients(values, k, q, log_n):
    """a(X) -> a(X^k) in Z_q[X] / (X^N + 1)."""
    n = 1 << log_n
    out = [0] * n
    for i, value in enumerate(values):
        e = (i * k) % (2 * n)
        if e < n:
            out[e] = (out[e] + value) % q
        else:
            out[e - n] = (out[e - n] - value) % q
    return out
