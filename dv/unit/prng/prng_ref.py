# =============================================================================
# prng_ref.py : key stream rule of the regenerated key half
# =============================================================================

import hashlib
import random

CHUNK = 128
BLOCK = 168


def new_rng(seed):
    return random.Random(seed)


def is_prime(n):
    if n < 2:
        return False
    for p in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        if n % p == 0:
            return n == p
    d, s = n - 1, 0
    while d % 2 == 0:
        d, s = d // 2, s + 1
    for a in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        x = pow(a, d, n)
        if x in (1, n - 1):
            continue
        for _ in range(s - 1):
            x = x * x % n
            if x == n - 1:
                break
        else:
            return False
    return True


def prime_above(power):
    """Smallest prime above 2^power, so about half of the masked words are rejected."""
    q = (1 << power) + 1
    while not is_prime(q):
        q += 2
    return q


def random_prime(rng, bits):
    while True:
        q = rng.getrandbits(bits) | (1 << (bits - 1)) | 1
        if is_prime(q):
            return q


def message(seed, digit, limb, chunk):
    return seed + bytes([digit, limb]) + chunk.to_bytes(4, "little")


def squeeze_words(msg, word_bits, count):
    size = word_bits // 8
    data = hashlib.shake_128(msg).digest(count * size)
    return [int.from_bytes(data[i * size:(i + 1) * size], "little") for i in range(count)]


def chunk_coefs(seed, digit, limb, chunk, q, word_bits):
    """The first CHUNK kept words of one stream."""
    msg = message(seed, digit, limb, chunk)
    mask = (1 << q.bit_length()) - 1
    size = word_bits // 8
    blocks = 16
    while True:
        data = hashlib.shake_128(msg).digest(blocks * BLOCK)
        kept = []
        for index in range(len(data) // size):
            word = int.from_bytes(data[index * size:(index + 1) * size], "little") & mask
            if word < q:
                kept.append(word)
                if len(kept) == CHUNK:
                    return kept
        blocks *= 2


class Stream:
    """One stream micro-operation and the rows it writes, in order."""

    def __init__(self, seed, log_n, level, key_level, q_count, p_count, digits, group, window,
                 window_row, set_index=0, ctx=0):
        self.seed = seed
        self.log_n = log_n
        self.level = level
        self.key_level = key_level
        self.q_count = q_count
        self.p_count = p_count
        self.digits = digits
        self.group = group
        self.window = window
        self.window_row = window_row
        self.set = set_index
        self.ctx = ctx

    def limb_digits(self):
        """(digit, key limb, set prime index) in stream order."""
        order = []
        for base in range(0, self.digits, self.group):
            for position in range(self.p_count + self.level):
                for digit in range(base, min(base + self.group, self.digits)):
                    if position < self.p_count:
                        limb = self.key_level + position
                        index = self.q_count + position
                    else:
                        limb = position - self.p_count
                        index = limb
                    order.append((digit, limb, index))
        return order

    def total(self):
        return self.digits * (self.p_count + self.level)


class Layout:
    def __init__(self, word_bits, lanes, banks):
        self.word_bits = word_bits
        self.banks = banks
        self.row_coefs = 2 * lanes
        self.word_coefs = 128 // word_bits

    def rows_per_limb(self, log_n):
        return (1 << log_n) // self.row_coefs

    def sweep_mask(self, log_n, row):
        log_n2 = max((log_n + 1) // 2, self.row_coefs.bit_length() - 1)
        log_w2 = log_n2 - (self.word_coefs.bit_length() - 1)
        return ((row * self.banks) >> log_w2) % self.banks

    def row_image(self, log_n, row, coefs):
        """Row data as written: word w of the row in bank w xor the sweep mask."""
        words = []
        for w in range(self.banks):
            value = 0
            for e in range(self.word_coefs):
                value |= coefs[w * self.word_coefs + e] << (e * self.word_bits)
            words.append(value)
        mask = self.sweep_mask(log_n, row)
        data = 0
        for bank in range(self.banks):
            data |= words[bank ^ mask] << (128 * bank)
        return data

    def limb_coefs(self, stream, digit, limb, q):
        coefs = []
        for chunk in range((1 << stream.log_n) // CHUNK):
            coefs += chunk_coefs(stream.seed, digit, limb, chunk, q, self.word_bits)
        return coefs

    def writes(self, stream, primes):
        """Expected (row, data) writes of a stream, one list per limb-digit."""
        rows = self.rows_per_limb(stream.log_n)
        result = []
        for n, (digit, limb, index) in enumerate(stream.limb_digits()):
            coefs = self.limb_coefs(stream, digit, limb, primes[index])
            base = stream.window_row + (n % stream.window) * rows
            result.append([(base + r, self.row_image(stream.log_n, r,
                                                    coefs[r * self.row_coefs:(r + 1) * self.row_coefs]))
                           for r in range(rows)])
        return result
