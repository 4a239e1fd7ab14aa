# =============================================================================
# rp_bfv.py : toy BFV multiplication on the BEHZ and HPS paths
# =============================================================================

import math
import random

import numpy as np

import rp_ksw as ks
import rp_model as rm
import rp_tables as rt
from rp_tables import product

# -----------------------------------------------------------------------------
# Parameters
# -----------------------------------------------------------------------------


class BfvSet:
    """Q, P and auxiliary primes of one set and the plaintext modulus t.

    The auxiliary base A is B m_sk: every auxiliary prime but the last forms B and the last is
    m_sk. The relinearization key lives over Q and P only, as the engine's ksw needs.
    """

    def __init__(self, log_n, q_primes, p_primes, a_primes, t, word_bits=64, psi=None, seed=1):
        self.log_n = log_n
        self.n = 1 << log_n
        self.q = list(q_primes)
        self.p = list(p_primes)
        self.a = list(a_primes)
        self.t = t
        self.word_bits = word_bits
        if len(self.a) < 2:
            raise ValueError("an auxiliary base needs at least two primes")
        rng = random.Random(seed)
        primes = self.q + self.p + self.a
        if psi is None:
            psi = [rt.primitive_root_2n(prime, log_n, rng) for prime in primes]
        self.psi = dict(zip(primes, psi))
        self.ksw_params = rt.ParamSet(log_n, self.q, self.p, t, word_bits,
                                      psi=[self.psi[prime] for prime in self.q + self.p])

    @classmethod
    def random(cls, log_n, q_bits, p_bits, a_bits, t, word_bits=64, seed=1):
        """Distinct NTT-friendly primes of the given lengths, one list per base."""
        rng = random.Random(seed)
        primes = []
        for length in list(q_bits) + list(p_bits) + list(a_bits):
            primes += rt.ntt_primes(length, log_n, 1, rng, exclude=primes)
        q_count, p_count = len(q_bits), len(p_bits)
        return cls(log_n, primes[:q_count], primes[q_count:q_count + p_count], primes[q_count + p_count:],
                   t, word_bits, seed=seed)

    @classmethod
    def of_params(cls, params, a_primes=None):
        """The set of a parameter-set object, with its roots, so that its table matches."""
        a_primes = list(getattr(params, "a", [])) if a_primes is None else list(a_primes)
        roots = dict(zip(params.primes, params.psi))
        primes = params.q + params.p + a_primes
        psi = [roots.get(prime) for prime in primes]
        return cls(params.log_n, params.q, params.p, a_primes, params.t, params.word_bits,
                   psi=None if None in psi else psi)

    def engine_params(self):
        """The parameter set with the auxiliary base, on the same roots as the key."""
        primes = self.q + self.p + self.a
        return rt.ParamSet(self.log_n, self.q, self.p, self.t, self.word_bits,
                           psi=[self.psi[prime] for prime in primes], a_primes=self.a)

    @property
    def big_q(self):
        return product(self.q)

    @property
    def big_p(self):
        return product(self.p)

    @property
    def big_a(self):
        return product(self.a)

    @property
    def big_b(self):
        return product(self.a[:-1])

    @property
    def m_sk(self):
        return self.a[-1]

    @property
    def delta(self):
        return self.big_q // self.t

    def base(self, ext):
        return self.q + {"none": [], "P": self.p, "A": self.a}[ext]

    def describe(self):
        bits = lambda primes: product(primes).bit_length()
        return (f"N 2^{self.log_n}, Q {len(self.q)} primes ({bits(self.q)} bits), P {len(self.p)} "
                f"({bits(self.p)} bits), A {len(self.a)} ({bits(self.a)} bits), t {self.t}")


def layout_set(word_bits, seed=3):
    """The set of the system tests on the layout builds at N = 2^10, t = 257.

    W64 takes two 50-bit Q primes, two 60-bit P primes and three 60-bit auxiliary primes
    (seven limbs of 32). W32 takes three, four and four 31-bit primes (eleven of 64).
    Both hold the tensor with P and with A and reach four squarings.
    """
    if word_bits == 64:
        return BfvSet.random(10, [50, 50], [60, 60], [60, 60, 60], 257, 64, seed)
    return BfvSet.random(10, [31] * 3, [31] * 4, [31] * 4, 257, 32, seed)


# -----------------------------------------------------------------------------
# Polynomials in RNS: a list of limbs, each N residues
# -----------------------------------------------------------------------------

def to_rns(values, primes):
    return [[value % prime for value in values] for prime in primes]


def from_rns(limbs, primes):
    crt = rm.Crt.of(primes)
    return [rm.centered(value, crt.modulus) for value in crt.values(limbs)]


def _forward(bset, values, prime):
    return np.array(rm.ntt_forward(values, prime, bset.psi[prime]), dtype=object)


def _inverse(bset, values, prime):
    return rm.ntt_inverse([int(v) for v in values], prime, bset.psi[prime])


def ring_mul(bset, a, b, prime):
    """a b in Z_p[X]/(X^N + 1), coefficient domain in and out."""
    return _inverse(bset, _forward(bset, a, prime) * _forward(bset, b, prime) % prime, prime)


def signed_ring_mul(a, b, modulus=None):
    out = ks.signed_product(a, b)
    return out if modulus is None else [value % modulus for value in out]


# -----------------------------------------------------------------------------
# Basis extension and scaling, BEHZ (int forms) and HPS
# -----------------------------------------------------------------------------

def behz_lift(bset, limbs, e):
    """modup int: Q_l limbs to the auxiliary limbs, with m~ = 2^e and a centred r."""
    return _lift_int(bset, limbs, e, centred=True)


def behz_lift_uncentred(bset, limbs, e):
    """The same with r taken in [0, m~), the deviation that widens the bound on c'."""
    return _lift_int(bset, limbs, e, centred=False)


def _lift_int(bset, limbs, e, centred):
    level = len(limbs)
    base = bset.q[:level]
    modulus = product(base)
    m_tilde = 1 << e
    factors = [(modulus // q, m_tilde * pow(modulus // q, -1, q) % q, q) for q in base]
    q_inverse = pow(modulus, -1, m_tilde)
    values = []
    for column in zip(*limbs):
        folded = sum((x * factor % q) * part for x, (part, factor, q) in zip(column, factors))
        r = -folded * q_inverse % m_tilde
        if centred and 2 * r >= m_tilde:
            r -= m_tilde
        total = folded + r * modulus
        if total % m_tilde:
            raise ArithmeticError("c'' + r Q_l is not a multiple of m~")
        values.append(total // m_tilde)
    return values


def behz_scale(bset, q_limbs, a_limbs):
    """tqscale int: fast floor into A, then Shenoy-Kumaresan back to Q. Returns integers."""
    t, big_q = bset.t, bset.big_q
    b_primes, m_sk, big_b = bset.a[:-1], bset.m_sk, bset.big_b
    y_factors = [(t * pow(big_q // q, -1, q) % q, q) for q in bset.q]
    floor_factors = [(t * pow(big_q, -1, a) % a, [pow(q, -1, a) for q in bset.q], a) for a in bset.a]
    z_factors = [(pow(big_b // b, -1, b), big_b // b, b) for b in b_primes]
    b_inverse = pow(big_b, -1, m_sk)
    values = []
    for index in range(bset.n):
        y = [q_limbs[i][index] * factor % q for i, (factor, q) in enumerate(y_factors)]
        e = [(scale * a_limbs[j][index] - sum(y_i * inverse for y_i, inverse in zip(y, inverses))) % a
             for j, (scale, inverses, a) in enumerate(floor_factors)]
        big_z = sum(e_b * factor % b * part for e_b, (factor, part, b) in zip(e, z_factors))
        alpha = rm.centered((big_z - e[-1]) * b_inverse, m_sk)
        values.append(big_z - alpha * big_b)
    return values


def hps_lift(bset, limbs):
    """modup: the centred representative modulo Q_l."""
    return from_rns(limbs, bset.q[:len(limbs)])


def hps_scale(bset, limbs):
    """tqscale: round(t X / Q) with X the centred representative modulo Q P."""
    big_q = bset.big_q
    return [rm.round_div(bset.t * value, big_q) for value in from_rns(limbs, bset.q + bset.p)]


# -----------------------------------------------------------------------------
# Keys, encryption and decryption
# -----------------------------------------------------------------------------

class Keys:
    def __init__(self, secret, relin):
        self.secret = secret
        self.relin = relin


def keygen(bset, rng, dnum=None, error_bound=4):
    """A ternary secret and the key from s^2 to s over Q and P."""
    secret = ks.ternary_secret(bset.n, rng)
    square = ks.signed_product(secret, secret)
    dnum = len(bset.q) if dnum is None else dnum
    relin = ks.make_key(bset.ksw_params, square, secret, dnum, rng, error_bound=error_bound)
    return Keys(secret, relin)


def random_message(bset, rng):
    return [rng.randrange(bset.t) for _ in range(bset.n)]


def encrypt(bset, keys, message, rng, error_bound=4):
    """(c_0, c_1) over Q with c_0 + c_1 s = Delta m + e."""
    scaled = [bset.delta * m for m in message]
    ciphertext, _ = ks.encrypt(bset.ksw_params, keys.secret, scaled, len(bset.q), rng,
                               error_bound=error_bound)
    return ciphertext


def phase(bset, keys, ciphertext):
    """Centred c_0 + c_1 s modulo Q."""
    return ks.decrypt(bset.ksw_params, ciphertext, [keys.secret], len(bset.q))


def decrypt(bset, keys, ciphertext):
    big_q, t = bset.big_q, bset.t
    return [rm.round_div(t * (value % big_q), big_q) % t for value in phase(bset, keys, ciphertext)]


def noise(bset, keys, ciphertext, message):
    """Largest |c_0 + c_1 s - (Q/t) m| over the coefficients, as a rational magnitude (float)."""
    big_q, t = bset.big_q, bset.t
    span = t * big_q
    worst = max(abs(rm.centered(t * value - big_q * m, span))
                for value, m in zip(phase(bset, keys, ciphertext), message))
    return worst / t


def noise_bits(bset, keys, ciphertext, message):
    value = noise(bset, keys, ciphertext, message)
    return math.log2(value) if value else 0.0


def budget_bits(bset):
    """log2 of the largest noise that still decrypts, Q / (2 t)."""
    return math.log2(bset.big_q / (2 * bset.t))


def message_product(bset, first, second):
    return signed_ring_mul(first, second, bset.t)


# -----------------------------------------------------------------------------
# Multiplication as the host issues it on the engine
# -----------------------------------------------------------------------------

def tensor(bset, first, second, primes):
    """(d_0, d_1, d_2) limb by limb: mul, mul and mac, mul in the evaluation domain."""
    out = [[], [], []]
    for index, prime in enumerate(primes):
        a0, a1 = (_forward(bset, poly[index], prime) for poly in first)
        b0, b1 = (_forward(bset, poly[index], prime) for poly in second)
        out[0].append(_inverse(bset, a0 * b0 % prime, prime))
        out[1].append(_inverse(bset, (a0 * b1 % prime + a1 * b0) % prime, prime))
        out[2].append(_inverse(bset, a1 * b1 % prime, prime))
    return out


def lift(bset, ciphertext, path, e=16, centred=True):
    """Every polynomial from Q to Q and the path's extension (A for BEHZ, P for HPS)."""
    out = []
    for poly in ciphertext:
        if path == "behz":
            values = _lift_int(bset, poly, e, centred)
            out.append([list(limb) for limb in poly] + to_rns(values, bset.a))
        else:
            out.append([list(limb) for limb in poly] + to_rns(hps_lift(bset, poly), bset.p))
    return out


def scale(bset, tensor_limbs, path):
    q_count = len(bset.q)
    out = []
    for poly in tensor_limbs:
        if path == "behz":
            values = behz_scale(bset, poly[:q_count], poly[q_count:])
        else:
            values = hps_scale(bset, poly)
        out.append(to_rns(values, bset.q))
    return out


def relinearize(bset, keys, ciphertext):
    """ksw of the three-polynomial result: (d_0 + o_0, d_1 + o_1)."""
    level = len(bset.q)
    o0, o1 = ks.ksw_exact(bset.ksw_params, keys.relin, ciphertext[2], level)
    return [[[(x + y) % q for x, y in zip(ciphertext[h][i], o[i])] for i, q in enumerate(bset.q)]
            for h, o in ((0, o0), (1, o1))]


def multiply(bset, keys, first, second, path, e=16, centred=True):
    """The whole multiplication; returns the relinearized pair and the steps on the way."""
    extension = bset.a if path == "behz" else bset.p
    lifted = [lift(bset, ct, path, e, centred) for ct in (first, second)]
    product_limbs = tensor(bset, lifted[0], lifted[1], bset.q + extension)
    scaled = scale(bset, product_limbs, path)
    return relinearize(bset, keys, scaled), {"lifted": lifted, "tensor": product_limbs, "scaled": scaled}


def chain(bset, keys, ciphertext, message, path, depth, e=16, centred=True):
    """Repeated squaring; the noise bits of each level, the last of them not decrypting if too deep."""
    levels = []
    for _ in range(depth):
        ciphertext, _ = multiply(bset, keys, ciphertext, ciphertext, path, e, centred)
        message = message_product(bset, message, message)
        levels.append({"bits": noise_bits(bset, keys, ciphertext, message),
                       "correct": decrypt(bset, keys, ciphertext) == message})
    return ciphertext, message, levels


def depth(bset, keys, ciphertext, message, path, limit=8, e=16):
    """Squarings that still decrypt correctly, at most limit."""
    for level in range(limit):
        ciphertext, _ = multiply(bset, keys, ciphertext, ciphertext, path, e)
        message = message_product(bset, message, message)
        if decrypt(bset, keys, ciphertext) != message:
            return level
    return limit


# -----------------------------------------------------------------------------
# Bounds
# -----------------------------------------------------------------------------

def tensor_bound(bset, e):
    """Largest |d_1| of the tensor of two lifted ciphertexts, from |c'| < Q (1/2 + l / m~)."""
    lifted = bset.big_q * (1 + 2 * len(bset.q) / (1 << e)) / 2
    return 2 * bset.n * lifted * lifted


def fits(bset, e=16):
    """The auxiliary base and P hold the tensor on both paths, with the margins of the spec."""
    k_a = len(bset.a)
    largest = tensor_bound(bset, e)
    scaled = bset.t * largest / bset.big_q + len(bset.q)
    return (2 * largest < bset.big_q * bset.big_a and 2 * largest < bset.big_q * bset.big_p
            and scaled < bset.big_b * (bset.m_sk / 2 - k_a + 1))
