# =============================================================================
# rp_tables.py : NTT-friendly primes and parameter-set tables
# =============================================================================

import random
import struct

# -----------------------------------------------------------------------------
# Table layout (64-bit word offsets)
# -----------------------------------------------------------------------------

TBL_WORDS     = 8192
TBL_HEADER    = 0
TBL_T         = 1
TBL_PRIME     = 64
TBL_QINV      = 128
TBL_R2        = 192
TBL_HALF      = 256
TBL_SEED      = 512
TBL_SEED_INV  = 16
TBL_CONV      = 2560
TBL_RECIP     = 2560
TBL_MD_YINV   = 2688
TBL_MD_CORR   = 2752
TBL_MD_PINV   = 2816
TBL_TQ_LAMBDA = 2880
TBL_TQ_THETA  = 2944
TBL_MD_MAC    = 3072
TBL_TQ_OMEGA  = 4096
TBL_RS_QINV   = 5120

# conversion table of modup
CONV_YINV     = 64
CONV_CORR     = 128
CONV_MAC      = 256

# integer-only tables: corr, aux and matrix rows of target b
CONV_AUX      = 192
CONV_SK_WORD  = 2048   # Shenoy-Kumaresan part of a tqscale int table
CONV_SK_BYTE  = 8 * CONV_SK_WORD

MASK64        = (1 << 64) - 1

# Table 1 of the survey: ring dimension and largest log2 Q
TABLE1_LOG_Q = {12: 106, 13: 214, 14: 430, 15: 868, 16: 1747}

# -----------------------------------------------------------------------------
# Number theory
# -----------------------------------------------------------------------------

_WITNESSES = (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37)


def is_prime(value):
    """Miller-Rabin, deterministic below 3.3e24 with the first twelve primes."""
    if value < 2:
        return False
    for small in _WITNESSES:
        if value % small == 0:
            return value == small
    odd = value - 1
    shift = 0
    while odd % 2 == 0:
        odd //= 2
        shift += 1
    for base in _WITNESSES:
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


def ntt_primes(bits, log_n, count, rng=None, exclude=()):
    """Random primes of exactly `bits` bits with q = 1 mod 2N.

    Candidates are drawn uniformly from the whole range, so the power of two
    in q - 1 is usually just log2(2N) and not the large k of c * 2^k + 1.
    """
    rng = rng or random.Random(1)
    step = 2 << log_n
    low = (1 << (bits - 1)) // step + 1
    high = ((1 << bits) - 1) // step
    if high < low:
        raise ValueError(f"no {bits}-bit prime with q = 1 mod 2^{log_n + 1}")
    found = []
    taken = set(exclude)

    # small ranges are shuffled whole so that exhaustion is detected
    if high - low < 4096:
        multipliers = list(range(low, high + 1))
        rng.shuffle(multipliers)
        for multiplier in multipliers:
            candidate = multiplier * step + 1
            if candidate not in taken and is_prime(candidate):
                taken.add(candidate)
                found.append(candidate)
                if len(found) == count:
                    return found
        raise ValueError(f"too few {bits}-bit primes for N = 2^{log_n}")

    while len(found) < count:
        candidate = rng.randint(low, high) * step + 1
        if candidate in taken or not is_prime(candidate):
            continue
        taken.add(candidate)
        found.append(candidate)
    return found


def primitive_root_2n(q, log_n, rng=None):
    """A primitive 2N-th root of unity mod q (psi^N = -1)."""
    rng = rng or random.Random(q)
    order = 2 << log_n
    if (q - 1) % order:
        raise ValueError(f"{q} is not 1 mod {order}")
    while True:
        x = rng.randrange(2, q - 1)
        psi = pow(x, (q - 1) // order, q)
        if pow(psi, order // 2, q) == q - 1:
            return psi


def product(values):
    result = 1
    for value in values:
        result *= value
    return result


def bit_reverse(value, bits):
    result = 0
    for _ in range(bits):
        result = (result << 1) | (value & 1)
        value >>= 1
    return result


# -----------------------------------------------------------------------------
# Parameter set
# -----------------------------------------------------------------------------

class ParamSet:
    """Primes, roots and the 8,192-word table of one parameter set."""

    def __init__(self, log_n, q_primes, p_primes=(), t=0, word_bits=64, psi=None, rng=None, a_primes=()):
        self.log_n = log_n
        self.n = 1 << log_n
        self.q = list(q_primes)
        self.p = list(p_primes)
        self.a = list(a_primes)
        self.t = t
        self.word_bits = word_bits
        rng = rng or random.Random(log_n * 7919 + len(self.q))
        primes = self.q + self.p + self.a
        if psi is None:
            psi = [primitive_root_2n(prime, log_n, rng) for prime in primes]
        self.psi = list(psi)
        longest = 60 if word_bits == 64 else 31
        for prime, root in zip(primes, self.psi):
            if not 20 <= prime.bit_length() <= longest or (prime - 1) % (2 * self.n):
                raise ValueError(f"prime {prime} unusable at N = 2^{log_n}, {word_bits}-bit words")
            if pow(root, self.n, prime) != prime - 1:
                raise ValueError(f"{root} is not a primitive 2N-th root mod {prime}")

    @classmethod
    def random(cls, log_n, q_count, p_count=0, bits=None, t=0, word_bits=64, seed=1, a_count=0):
        """Distinct random primes; bits is one length or a list, one per prime (Q, P, then A)."""
        rng = random.Random(seed)
        total = q_count + p_count + a_count
        if bits is None:
            top = 60 if word_bits == 64 else 31
            bits = [rng.randint(max(20, log_n + 8), top) for _ in range(total)]
        elif isinstance(bits, int):
            bits = [bits] * total
        primes = []
        for length in bits:
            primes += ntt_primes(length, log_n, 1, rng, exclude=primes)
        return cls(log_n, primes[:q_count], primes[q_count:q_count + p_count], t, word_bits, rng=rng,
                   a_primes=primes[q_count + p_count:])

    @property
    def primes(self):
        return self.q + self.p + self.a

    @property
    def radix(self):
        return 1 << self.word_bits

    def header(self):
        return header_word(self.log_n, len(self.q), len(self.p), len(self.a))

    def words(self):
        radix = self.radix
        table = [0] * TBL_WORDS
        table[TBL_HEADER] = self.header()
        table[TBL_T] = self.t
        for index, (prime, root) in enumerate(zip(self.primes, self.psi)):
            table[TBL_PRIME + index] = prime
            table[TBL_QINV + index] = (-pow(prime, -1, radix)) % radix
            table[TBL_R2 + index] = radix * radix % prime
            table[TBL_HALF + index] = pow(2, -1, prime) * radix % prime
            root_inv = pow(root, -1, prime)
            for stage in range(self.log_n):
                table[TBL_SEED + 32 * index + stage] = pow(root, 1 << stage, prime) * radix % prime
                table[TBL_SEED + 32 * index + TBL_SEED_INV + stage] = (
                    pow(root_inv, 1 << stage, prime) * radix % prime)
        self._conversion_words(table)
        return table

    # -------------------------------------------------------------------------
    # Basis conversion and scaling constants
    # -------------------------------------------------------------------------

    @property
    def q_product(self):
        return product(self.q)

    @property
    def p_product(self):
        return product(self.p)

    def level_product(self, level):
        return product(self.q[:level])

    def tq_fractions(self):
        """omega'_i and theta'_i 2^127 rounded to nearest, per Q prime."""
        modulus = self.q_product * self.p_product
        big_p = self.p_product
        omegas, thetas = [], []
        for prime in self.q:
            numerator = self.t * pow(modulus // prime, -1, prime) * big_p
            omega = (2 * numerator + prime) // (2 * prime)
            remainder = numerator - omega * prime
            omegas.append(omega)
            thetas.append((remainder * (1 << 128) + prime) // (2 * prime))
        return omegas, thetas

    def tq_lambdas(self):
        modulus = self.q_product * self.p_product
        big_p = self.p_product
        return [self.t * pow(modulus // prime, -1, prime) * (big_p // prime) % prime for prime in self.p]

    def _conversion_words(self, table):
        radix = self.radix
        square = radix * radix
        q_count, p_count = len(self.q), len(self.p)
        big_p = self.p_product
        for index, prime in enumerate(self.primes):
            rho = (1 << 128) // prime
            table[TBL_RECIP + 2 * index] = rho & MASK64
            table[TBL_RECIP + 2 * index + 1] = rho >> 64
        for j, prime in enumerate(self.p):
            table[TBL_MD_YINV + j] = pow(big_p // prime, -1, prime) * radix % prime
        for j, (prime, value) in enumerate(zip(self.p, self.tq_lambdas())):
            table[TBL_TQ_LAMBDA + j] = value * square % prime
        omegas, thetas = self.tq_fractions()
        for i, prime in enumerate(self.q):
            table[TBL_MD_CORR + i] = -big_p * square % prime
            table[TBL_MD_PINV + i] = pow(big_p, -1, prime) * radix % prime
            table[TBL_TQ_THETA + 2 * i] = thetas[i] & MASK64
            table[TBL_TQ_THETA + 2 * i + 1] = (thetas[i] >> 64) & MASK64
            for j, p_prime in enumerate(self.p):
                table[TBL_MD_MAC + i * p_count + j] = (big_p // p_prime) * square % prime
                table[TBL_TQ_OMEGA + j * q_count + i] = omegas[i] * square % p_prime
        for m in range(1, q_count):
            for i in range(m):
                table[TBL_RS_QINV + m * (m - 1) // 2 + i] = (
                    pow(self.q[m], -1, self.q[i]) * radix % self.q[i])

    def conversion_words(self, level):
        """The modup conversion table of Q_l: 256 + l k words."""
        radix = self.radix
        square = radix * radix
        base = self.q[:level]
        modulus = product(base)
        table = [0] * (CONV_MAC + level * len(self.p))
        for s, prime in enumerate(base):
            table[CONV_YINV + s] = pow(modulus // prime, -1, prime) * radix % prime
        for j, p_prime in enumerate(self.p):
            table[CONV_CORR + j] = -modulus * square % p_prime
            for s, prime in enumerate(base):
                table[CONV_MAC + j * level + s] = (modulus // prime) * square % p_prime
        return table

    def conversion_bytes(self, level):
        """The conversion table, padded to whole 64-byte beats."""
        words = self.conversion_words(level)
        words += [0] * (-len(words) % 8)
        return b"".join(struct.pack("<Q", word) for word in words)

    def to_bytes(self):
        return b"".join(struct.pack("<Q", word & MASK64) for word in self.words())

    # -------------------------------------------------------------------------
    # Integer-only tables of the auxiliary base
    # -------------------------------------------------------------------------

    @property
    def b_primes(self):
        return self.a[:-1]

    @property
    def m_sk(self):
        return self.a[-1]

    def modup_int_words(self, level, e):
        """The modup int table of Q_l and m~ = 2^e: 256 + (k_a + 1) l words.

        Target 0 is the redundant channel m~ and target j + 1 auxiliary prime a_j.
        Its corr and aux words are not defined, so they stay 0.
        """
        radix = self.radix
        square = radix * radix
        base = self.q[:level]
        modulus = product(base)
        lift = 1 << e
        table = [0] * (CONV_MAC + (len(self.a) + 1) * level)
        for s, prime in enumerate(base):
            table[CONV_YINV + s] = lift * pow(modulus // prime, -1, prime) * radix % prime
            table[CONV_MAC + s] = -pow(prime, -1, lift) % lift
        for j, a_prime in enumerate(self.a):
            lift_inv = pow(lift, -1, a_prime)
            table[CONV_CORR + j + 1] = modulus * lift_inv * square % a_prime
            table[CONV_AUX + j + 1] = -modulus * square % a_prime
            for s, prime in enumerate(base):
                table[CONV_MAC + (j + 1) * level + s] = (modulus // prime) * lift_inv * square % a_prime
        return table

    def modup_int_bytes(self, level, e):
        return _beats(self.modup_int_words(level, e))

    def tqscale_int_words(self):
        """The tqscale int table: the fast floor, then the Shenoy-Kumaresan part at word 2048.

        Fast-floor target b is a_b. Shenoy-Kumaresan source s is b_s, target 0 the
        redundant channel m_sk and target i + 1 the Q prime q_i.
        """
        radix = self.radix
        square = radix * radix
        q_count, a_count = len(self.q), len(self.a)
        big_q = self.q_product
        t = self.t
        sk_sources = self.b_primes
        big_b = product(sk_sources)
        m_sk = self.m_sk
        table = [0] * (CONV_SK_WORD + CONV_MAC + (q_count + 1) * (a_count - 1))

        # fast floor
        for i, prime in enumerate(self.q):
            table[CONV_YINV + i] = t * pow(big_q // prime, -1, prime) * radix % prime
        for b, a_prime in enumerate(self.a):
            table[CONV_AUX + b] = t * pow(big_q, -1, a_prime) * square % a_prime
            for i, prime in enumerate(self.q):
                table[CONV_MAC + b * q_count + i] = -pow(prime, -1, a_prime) * square % a_prime

        # Shenoy-Kumaresan
        sk = CONV_SK_WORD
        for s, prime in enumerate(sk_sources):
            table[sk + CONV_YINV + s] = pow(big_b // prime, -1, prime) * radix % prime
            table[sk + CONV_MAC + s] = pow(prime, -1, m_sk) * square % m_sk
        table[sk + CONV_AUX] = -pow(big_b, -1, m_sk) * square % m_sk
        for i, prime in enumerate(self.q):
            table[sk + CONV_CORR + i + 1] = -big_b * square % prime
            table[sk + CONV_AUX + i + 1] = m_sk * big_b * square % prime
            for s, b_prime in enumerate(sk_sources):
                table[sk + CONV_MAC + (i + 1) * (a_count - 1) + s] = (big_b // b_prime) * square % prime
        return table

    def tqscale_int_bytes(self):
        return _beats(self.tqscale_int_words())


def header_word(log_n, q_count, p_count, a_count=0):
    return log_n | (q_count << 8) | (p_count << 16) | (a_count << 24)


def _beats(words):
    """Words padded to whole 64-byte beats."""
    words = list(words) + [0] * (-len(words) % 8)
    return b"".join(struct.pack("<Q", word & MASK64) for word in words)


def table_bytes(words):
    """Bytes of an arbitrary word list (bad headers, short tables)."""
    words = list(words) + [0] * (TBL_WORDS - len(words))
    return b"".join(struct.pack("<Q", word & (2**64 - 1)) for word in words)


# -----------------------------------------------------------------------------
# Parameter sets of Table 1 of the survey
# -----------------------------------------------------------------------------

def table1_set(table_log_n, word_bits=64, log_n=10, p_count=4, t=65537, seed=1):
    """The full prime list of one Table 1 row, NTT-friendly for its own N.

    The Q primes share the row's log2 Q as evenly as the word allows. A b-bit
    prime holds about b - 1/2 bits, which the lengths allow for. The set itself may be
    run at a smaller N, because every prime is also NTT-friendly there.
    """
    log_q = TABLE1_LOG_Q[table_log_n]
    top = 60 if word_bits == 64 else 31
    count = -(-2 * log_q // (2 * top - 1))
    bits = log_q + count // 2
    lengths = [bits // count + (1 if k < bits % count else 0) for k in range(count)]
    rng = random.Random(seed * 1009 + table_log_n * 31 + word_bits)
    primes = []
    for length in lengths:
        primes += ntt_primes(length, table_log_n, 1, rng, exclude=primes)
    p_primes = ntt_primes(top, table_log_n, p_count, rng, exclude=primes)
    return ParamSet(log_n, primes, p_primes, t, word_bits, rng=rng)
