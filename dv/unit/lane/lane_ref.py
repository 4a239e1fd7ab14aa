# =============================================================================
# lane_ref.py : lane arithmetic reference and prime tables
# =============================================================================
"""Expected lane results from Python integers, and the primes the tests load."""

import random

LOP_ADD = 0
LOP_SUB = 1
LOP_MUL = 2
LOP_MAC = 3
LOP_FMS = 4
LOP_NTT = 8
LOP_INTT = 9
LOP_CT = 12
LOP_GS = 13

ELEMENTWISE = (LOP_ADD, LOP_SUB, LOP_MUL, LOP_MAC, LOP_FMS)
LANE_OPS = ELEMENTWISE + (LOP_CT, LOP_GS)
OP_NAMES = {LOP_ADD: "ADD", LOP_SUB: "SUB", LOP_MUL: "MUL", LOP_MAC: "MAC", LOP_FMS: "FMS",
            LOP_CT: "CT", LOP_GS: "GS"}

TBL_PRIME = 64
TBL_QINV = 128
TBL_R2 = 192

CONFIGS = {
    0: dict(word_bits=64, lanes=64, banks=64, rows=8192, log_n_max=16, limbs_max=64, sets=8),
    1: dict(word_bits=32, lanes=128, banks=64, rows=8192, log_n_max=16, limbs_max=64, sets=8),
    2: dict(word_bits=64, lanes=8, banks=8, rows=2048, log_n_max=12, limbs_max=16, sets=8),
    3: dict(word_bits=32, lanes=8, banks=4, rows=4096, log_n_max=12, limbs_max=16, sets=8),
}


def is_prime(n):
    if n < 2:
        return False
    for p in (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37):
        if n % p == 0:
            return n == p
    d, s = n - 1, 0
    while d % 2 == 0:
        d //= 2
        s += 1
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


def random_prime(rng, bits):
    while True:
        q = rng.getrandbits(bits) | (1 << (bits - 1)) | 1
        if is_prime(q):
            return q


def ntt_prime(rng, bits, log_two_n=17):
    """q = c 2^k + 1 of the given size."""
    step = 1 << log_two_n
    while True:
        c = rng.getrandbits(bits - log_two_n) | (1 << (bits - log_two_n - 1))
        q = c * step + 1
        if q.bit_length() == bits and is_prime(q):
            return q


def prime_below_power(bits, skip=0):
    """The (skip+1)-th largest prime below 2^bits."""
    q = (1 << bits) - 1
    while True:
        if is_prime(q):
            if skip == 0:
                return q
            skip -= 1
        q -= 2


def prime_mix(rng, word_bits, count):
    """Random odd primes, NTT-friendly primes and 2^k - small primes."""
    top = 60 if word_bits == 64 else 31
    primes = [prime_below_power(top), prime_below_power(20), ntt_prime(rng, top), ntt_prime(rng, 20 + 8, 12),
              random_prime(rng, 20), random_prime(rng, top)]
    while len(primes) < count:
        kind = rng.randrange(3)
        bits = rng.randint(20, top)
        if kind == 0:
            primes.append(random_prime(rng, bits))
        elif kind == 1 and bits >= 24:
            primes.append(ntt_prime(rng, bits, rng.randint(11, min(17, bits - 4))))
        else:
            primes.append(prime_below_power(bits, rng.randrange(3)))
    return primes[:count]


def constants(q, word_bits):
    r = 1 << word_bits
    return {"q": q, "qinv": (-pow(q, -1, r)) % r, "r2": (r * r) % q}


def lane_result(op, a, b, c, d, q, word_bits):
    """(x, y) of one lane."""
    r_inv = pow(1 << word_bits, -1, q)
    if op == LOP_ADD:
        return (a + b) % q, 0
    if op == LOP_SUB:
        return (a - b) % q, 0
    if op == LOP_MUL:
        return a * b % q, 0
    if op == LOP_MAC:
        return (a * b + c) % q, 0
    if op == LOP_FMS:
        return ((a - b) * c * r_inv + d) % q, 0
    if op == LOP_CT:
        v = b * c * r_inv % q
        return (a + v) % q, (a - v) % q
    if op == LOP_GS:
        return (a + b) * pow(2, -1, q) % q, (a - b) * c * r_inv % q
    raise ValueError(op)


def special_operands(q):
    return [0, 1, q - 1, q // 2, q // 2 + 1]


def pack(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= value << (index * bits)
    return word


def unpack(word, bits, count):
    mask = (1 << bits) - 1
    return [(word >> (index * bits)) & mask for index in range(count)]


def new_rng(seed):
    return random.Random(seed)
