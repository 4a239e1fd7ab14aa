# =============================================================================
# bconv_ref.py : basis conversion passes in Python integers
# =============================================================================
"""Constants and expected outputs of one conversion pass, from the formulas of the specification."""

import random

from rp_tables import is_prime, ntt_primes

BMODE_EXT = 0
BMODE_LIFT = 1
BMODE_TQ = 2
BMODE_IP = 3
BMODE_ILIFT = 4
BMODE_IFLOOR = 5
BMODE_ISK = 6
MODE_NAMES = {BMODE_EXT: "EXT", BMODE_LIFT: "LIFT", BMODE_TQ: "TQ", BMODE_IP: "IP", BMODE_ILIFT: "ILIFT",
              BMODE_IFLOOR: "IFLOOR", BMODE_ISK: "ISK"}


def top_bits(word_bits):
    return 60 if word_bits == 64 else 31


# -----------------------------------------------------------------------------
# Primes
# -----------------------------------------------------------------------------

def prime_above_power(bits, log_n, skip=0):
    """The smallest primes q = 1 mod 2N of exactly `bits` bits."""
    step = 2 << log_n
    q = (1 << (bits - 1)) // step * step + 1
    while True:
        if q > 1 << (bits - 1) and is_prime(q):
            if skip == 0:
                return q
            skip -= 1
        q += step


def prime_below_top(bits, log_n, skip=0):
    """The largest primes q = 1 mod 2N below 2^bits."""
    step = 2 << log_n
    q = ((1 << bits) - 1) // step * step + 1
    while True:
        if is_prime(q):
            if skip == 0:
                return q
            skip -= 1
        q -= step


def prime_pool(word_bits, log_n, count, rng):
    """Distinct primes: both ends of the range, just above powers of two, then random sizes."""
    top = top_bits(word_bits)
    pool = [prime_below_top(top, log_n), prime_above_power(20, log_n), prime_above_power(top, log_n),
            prime_below_top(20, log_n), prime_above_power(top - 8, log_n), prime_below_top(top, log_n, 1)]
    pool = list(dict.fromkeys(pool))
    while len(pool) < count:
        bits = rng.randint(20, top)
        q = ntt_primes(bits, log_n, 1, rng, exclude=pool)[0]
        pool.append(q)
    rng.shuffle(pool)
    return pool[:count]


# -----------------------------------------------------------------------------
# Constants
# -----------------------------------------------------------------------------

def qinv(q, word_bits):
    r = 1 << word_bits
    return (-pow(q, -1, r)) % r


def product(values):
    total = 1
    for value in values:
        total *= value
    return total


class Pass:
    """One pass: mode, primes and the constants each channel serves."""

    def __init__(self, mode, src_primes, dst_primes, word_bits, rng, theta=None, tq_mac=None):
        self.mode = mode
        self.src = list(src_primes)
        self.dst = list(dst_primes)
        self.word_bits = word_bits
        r = 1 << word_bits
        self.r = r
        self.src_qinv = [qinv(s, word_bits) for s in self.src]
        self.dst_qinv = [qinv(p, word_bits) for p in self.dst]
        # constants a mode does not use are noise, so a use of them shows
        self.ymul = [rng.getrandbits(word_bits) for _ in self.src]
        self.est = [rng.getrandbits(128) for _ in self.src]
        self.corr = [rng.getrandbits(word_bits) for _ in self.dst]
        self.aux = [rng.getrandbits(word_bits) for _ in self.dst]
        self.mac = [[rng.getrandbits(word_bits) for _ in self.dst] for _ in self.src]
        if mode == BMODE_EXT:
            big = product(self.src)
            self.big = big
            for a, s in enumerate(self.src):
                self.ymul[a] = pow(big // s, -1, s) * r % s
                self.est[a] = (1 << 128) // s
                for b, p in enumerate(self.dst):
                    self.mac[a][b] = (big // s) * r * r % p
            for b, p in enumerate(self.dst):
                self.corr[b] = (-big) * r * r % p
        elif mode == BMODE_LIFT:
            assert len(self.src) == 1
            for b, p in enumerate(self.dst):
                self.mac[0][b] = r * r % p
        else:
            self.est = [(t % (1 << 128)) for t in theta]
            for b, p in enumerate(self.dst):
                self.corr[b] = r * r % p
                self.aux[b] = rng.randrange(p)
                for a in range(len(self.src)):
                    self.mac[a][b] = tq_mac[a][b] if tq_mac else rng.randrange(p)

    # -------------------------------------------------------------- outputs

    def theta(self, a):
        value = self.est[a]
        return value - (1 << 128) if value >> 127 else value

    def estimate_v(self, xs):
        """v of one coefficient, as the specification computes it."""
        if self.mode == BMODE_EXT:
            ys = self.ys(xs)
            total = sum((y * self.est[a]) >> 64 for a, y in enumerate(ys))
            return (total + (1 << 63)) >> 64
        total = sum((self.theta(a) * x) >> 63 for a, x in enumerate(xs))
        return (total + (1 << 63)) >> 64

    def ys(self, xs):
        r_inv = [pow(self.r, -1, s) for s in self.src]
        return [x * self.ymul[a] * r_inv[a] % s for a, (x, s) in enumerate(zip(xs, self.src))]

    def outputs(self, xs, aux_xs=None):
        """Target residues of one coefficient from its source residues (and aux residues for TQ)."""
        out = []
        if self.mode == BMODE_LIFT:
            y = xs[0]
            s = self.src[0]
            v = 1 if 2 * y > s else 0
            for p in self.dst:
                out.append((y - v * s) % p)
            return out
        v = self.estimate_v(xs)
        if self.mode == BMODE_EXT:
            ys = self.ys(xs)
            for b, p in enumerate(self.dst):
                total = sum(y * self.mac[a][b] for a, y in enumerate(ys)) + v * self.corr[b]
                out.append(total * pow(self.r * self.r, -1, p) % p)
            return out
        for b, p in enumerate(self.dst):
            total = sum(x * self.mac[a][b] for a, x in enumerate(xs)) + aux_xs[b] * self.aux[b] + v * self.corr[b]
            out.append(total * pow(self.r * self.r, -1, p) % p)
        return out


class InnerProduct:
    """One limb of prime p times both key halves, count digits, optional partial sums."""

    def __init__(self, prime, count, partial, word_bits, rng):
        self.mode = BMODE_IP
        self.prime = prime
        self.count = count
        self.partial = partial
        self.word_bits = word_bits
        r = 1 << word_bits
        self.r = r
        self.src = []
        self.dst = [prime, prime]
        self.dst_qinv = [qinv(prime, word_bits)] * 2
        # corr is unused, aux scales the partial sums: R^2 R^-2 = 1
        self.corr = [rng.getrandbits(word_bits) for _ in range(2)]
        self.aux = [r * r % prime] * 2
        self.mac = []

    def outputs(self, digits, keys, sums):
        """Both halves of one coefficient: digits[a], keys[h][a], sums[h]."""
        p = self.prime
        r2_inv = pow(self.r * self.r, -1, p)
        out = []
        for half in range(2):
            total = sum(d * k for d, k in zip(digits, keys[half])) * r2_inv
            if self.partial:
                total += sums[half]
            out.append(total % p)
        return out


class IntegerPass:
    """One integer pass of BEHZ. The constants are the table words of the specification; the outputs come
    from the big-integer formulas, not from those constants.

    ILIFT: sources q_s, targets a_j, input-side modulus 2^e. IFLOOR: sources q_i, targets a_b, aux limb x'_b
    per target, plaintext modulus t. ISK: sources b_s of B, channel m_sk with its limb e_sk, targets q_i.
    Target constant index 0 is the channel of ILIFT and ISK; dst holds the stored targets only."""

    def __init__(self, mode, src_primes, dst_primes, word_bits, rng, e=32, t=None, m_sk=None):
        self.mode = mode
        self.src = list(src_primes)
        self.dst = list(dst_primes)
        self.word_bits = word_bits
        self.e = e
        self.t = t
        self.m_sk = m_sk
        r = 1 << word_bits
        self.r = r
        channel = mode in (BMODE_ILIFT, BMODE_ISK)
        # constant index b of the target table: channel first where there is one
        primes = ([m_sk if mode == BMODE_ISK else 0] if channel else []) + self.dst
        self.const_dst = primes
        self.src_qinv = [qinv(q, word_bits) for q in self.src]
        self.dst_qinv = [qinv(p, word_bits) if p else rng.getrandbits(word_bits) for p in primes]
        self.ymul = [0] * len(self.src)
        self.est = [rng.getrandbits(128) for _ in self.src]
        self.corr = [rng.getrandbits(word_bits) for _ in primes]
        self.aux = [rng.getrandbits(word_bits) for _ in primes]
        self.mac = [[rng.getrandbits(word_bits) for _ in primes] for _ in self.src]
        big = product(self.src)
        self.big = big
        if mode == BMODE_ILIFT:
            m = 1 << e
            for s, q in enumerate(self.src):
                self.ymul[s] = m * pow(big // q, -1, q) * r % q
                self.mac[s][0] = (-pow(q, -1, m)) % m
                for j, a in enumerate(self.dst):
                    self.mac[s][j + 1] = (big // q) * pow(m, -1, a) * r * r % a
            for j, a in enumerate(self.dst):
                self.corr[j + 1] = big * pow(m, -1, a) * r * r % a
                self.aux[j + 1] = (-big) * r * r % a
        elif mode == BMODE_IFLOOR:
            for i, q in enumerate(self.src):
                self.ymul[i] = t * pow(big // q, -1, q) * r % q
                for b, a in enumerate(self.dst):
                    self.mac[i][b] = (-pow(q, -1, a)) * r * r % a
            for b, a in enumerate(self.dst):
                self.aux[b] = t * pow(big, -1, a) * r * r % a
        elif mode == BMODE_ISK:
            for s, b_s in enumerate(self.src):
                self.ymul[s] = pow(big // b_s, -1, b_s) * r % b_s
                self.mac[s][0] = pow(b_s, -1, m_sk) * r * r % m_sk
                for i, q in enumerate(self.dst):
                    self.mac[s][i + 1] = (big // b_s) * r * r % q
            self.aux[0] = (-pow(big, -1, m_sk)) * r * r % m_sk
            for i, q in enumerate(self.dst):
                self.corr[i + 1] = (-big) * r * r % q
                self.aux[i + 1] = m_sk * big * r * r % q
        else:
            raise ValueError(mode)

    def aux_count(self):
        return {BMODE_ILIFT: 0, BMODE_IFLOOR: len(self.dst), BMODE_ISK: 1}[self.mode]

    def ys(self, xs):
        """y of every source: ILIFT x m~ (Q_l/q)^-1, IFLOOR x t (Q/q)^-1, ISK e (B/b)^-1, canonical."""
        scale = {BMODE_ILIFT: 1 << self.e, BMODE_IFLOOR: self.t, BMODE_ISK: 1}[self.mode]
        return [x * scale * pow(self.big // q, -1, q) % q for x, q in zip(xs, self.src)]

    def channel(self, xs, aux_xs=None):
        """The centred quotient: r of the lift or alpha of Shenoy-Kumaresan."""
        ys = self.ys(xs)
        total = sum(y * (self.big // q) for y, q in zip(ys, self.src))
        if self.mode == BMODE_ILIFT:
            m = 1 << self.e
            return centered(-total * pow(self.big, -1, m), m)
        return centered((total - aux_xs[0]) * pow(self.big, -1, self.m_sk), self.m_sk)

    def outputs(self, xs, aux_xs=None):
        ys = self.ys(xs)
        total = sum(y * (self.big // q) for y, q in zip(ys, self.src))
        if self.mode == BMODE_ILIFT:
            m = 1 << self.e
            r = self.channel(xs)
            lifted, rest = divmod(total + r * self.big, m)
            assert rest == 0
            return [lifted % a for a in self.dst]
        if self.mode == BMODE_IFLOOR:
            return [(self.t * pow(self.big, -1, a) * aux_xs[b] - sum(y * pow(q, -1, a) for y, q in zip(ys, self.src)))
                    % a for b, a in enumerate(self.dst)]
        alpha = self.channel(xs, aux_xs)
        return [(total - alpha * self.big) % q for q in self.dst]

    def steer(self, xs, aux_xs, u, rng):
        """Sources (and the m_sk limb) changed so that the channel's residue [v]_m is u; None if this draw of
        the other sources does not allow it."""
        xs = list(xs)
        aux_xs = list(aux_xs) if aux_xs else aux_xs
        if self.mode == BMODE_ISK:
            ys = self.ys(xs)
            total = sum(y * (self.big // q) for y, q in zip(ys, self.src))
            aux_xs[0] = (total - u * self.big) % self.m_sk
            return xs, aux_xs
        m = 1 << self.e
        q0 = self.src[0]
        part = self.big // q0
        ys = self.ys(xs)
        rest = sum(y * (self.big // q) for y, q in zip(ys[1:], self.src[1:]))
        # c'' = -u Q_l mod m~ fixes y_0 mod m~, so y_0 must come out below q_0
        y0 = (-u * self.big - rest) * pow(part, -1, m) % m
        if y0 >= q0:
            return None
        xs[0] = y0 * pow(m * pow(part, -1, q0), -1, q0) % q0
        return xs, aux_xs


def centered(value, modulus):
    value %= modulus
    return value - modulus if 2 * value >= modulus else value


def new_rng(seed):
    return random.Random(seed)
