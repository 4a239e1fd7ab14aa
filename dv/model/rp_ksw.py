# =============================================================================
# rp_ksw.py : key-switching keys, digit tables and the ksw model
# =============================================================================

import hashlib
import math
import struct

import numpy as np

import rp_model as rm
from rp_tables import TBL_RECIP, product

# -----------------------------------------------------------------------------
# Key record and table layout
# -----------------------------------------------------------------------------

RECORD_BYTES      = 64
LEVEL_ENTRY_BYTES = 1 << 16
PRNG_CHUNK        = 128


def group_max(cfg):
    return cfg.limbs_max // 4


def digit_count(level, alpha):
    return -(-level // alpha)


def digit_span(level, alpha, j):
    """(first, size) of digit j at level l, cut at l."""
    first = j * alpha
    return first, min(first + alpha, level) - first


def digit_targets(level, q_count, k, first, size):
    """Prime indices of the targets of a digit: Q primes below l outside it, then the P primes."""
    return ([i for i in range(level) if not first <= i < first + size]
            + [q_count + j for j in range(k)])


def block_stride(key_level, k, alpha):
    """S, the words between the blocks of two digits in a level entry."""
    targets = key_level + k - alpha
    return 8 * -(-(alpha + targets + alpha * targets) // 8)


def scratch_limbs(level, k, group, window, polys=0):
    """Scratch limbs of ksw; auto adds c l (polys = c)."""
    return level + group * (level + k) + 2 * (level + k) + 2 * window + 2 * k + polys * level


def record_bytes(stream_addr, seed, dnum, alpha, key_level, table_addr):
    words = [stream_addr] + list(struct.unpack("<4Q", seed)) + [
        dnum | (alpha << 8) | (key_level << 16), table_addr, 0]
    return struct.pack("<8Q", *words)


def parse_record(data):
    words = struct.unpack("<8Q", data[:RECORD_BYTES])
    return {
        "stream": words[0] & ~0x3F,
        "seed": struct.pack("<4Q", *words[1:5]),
        "dnum": words[5] & 0xFF,
        "alpha": (words[5] >> 8) & 0xFF,
        "level": (words[5] >> 16) & 0xFF,
        "beta": (words[5] >> 24) & 0xFF,
        "tprimes": (words[5] >> 32) & 0xFF,
        "table": words[6] & ~0x3F,
        "groups": words[7] & ~0x3F,
    }


def record_well_formed(record, q_count):
    alpha, level = record["alpha"], record["level"]
    return alpha >= 1 and 1 <= level <= q_count and record["dnum"] == digit_count(level, alpha)


# -----------------------------------------------------------------------------
# Regenerated half
# -----------------------------------------------------------------------------

def regenerate_chunk(seed, digit, limb, chunk, prime, word_bits):
    """Coefficients 128c to 128c + 127 of one limb, from its SHAKE128 stream."""
    width = word_bits // 8
    mask = (1 << prime.bit_length()) - 1
    message = bytes(seed) + bytes([digit, limb]) + struct.pack("<I", chunk)
    length = 4 * PRNG_CHUNK * width
    while True:
        stream = hashlib.shake_128(message).digest(length)
        words = struct.unpack(f"<{length // width}{'Q' if width == 8 else 'I'}", stream)
        kept = [word & mask for word in words if word & mask < prime]
        if len(kept) >= PRNG_CHUNK:
            return kept[:PRNG_CHUNK]
        length *= 2


def regenerate_limb(seed, digit, limb, prime, n, word_bits):
    out = []
    for chunk in range(n // PRNG_CHUNK):
        out += regenerate_chunk(seed, digit, limb, chunk, prime, word_bits)
    return out


# -----------------------------------------------------------------------------
# Ring arithmetic on RNS limbs
# -----------------------------------------------------------------------------

def _psi(params, prime):
    return params.psi[params.primes.index(prime)]


def forward(params, values, prime):
    return rm.ntt_forward(values, prime, _psi(params, prime))


def inverse(params, values, prime):
    return rm.ntt_inverse(values, prime, _psi(params, prime))


def ring_product(params, a, b, prime):
    """a b in Z_p[X]/(X^N + 1), both in the coefficient domain."""
    fa = np.array(forward(params, a, prime), dtype=object)
    fb = np.array(forward(params, b, prime), dtype=object)
    return inverse(params, [int(v) for v in fa * fb % prime], prime)


def signed_limb(values, prime):
    return [v % prime for v in values]


# -----------------------------------------------------------------------------
# Switching key
# -----------------------------------------------------------------------------

class SwitchKey:
    """A key from a source secret to a target secret, both signed coefficient lists.

    half[h][j][m] holds the N words of half h, digit j and key limb m as stored:
    R^2-scaled and in evaluation-domain order. value(h, j, m) gives [u R^-2].
    """

    def __init__(self, params, source, target, dnum, alpha, key_level, seed, errors, half):
        self.params = params
        self.source = list(source)
        self.target = list(target)
        self.dnum = dnum
        self.alpha = alpha
        self.level = key_level
        self.seed = bytes(seed)
        self.errors = errors
        self.half = half
        self.record_addr = None
        self.stream_addr = None
        self.table_addr = None

    @property
    def k(self):
        return len(self.params.p)

    @property
    def limbs(self):
        return self.level + self.k

    def limb_prime(self, m):
        return self.params.q[m] if m < self.level else self.params.p[m - self.level]

    def key_limb(self, prime_index):
        """Key limb m of a set prime index (Q primes first, then P primes)."""
        q_count = len(self.params.q)
        return prime_index if prime_index < q_count else self.level + prime_index - q_count

    def value(self, h, j, m):
        prime = self.limb_prime(m)
        inverse_square = pow(self.params.radix, -2, prime)
        return [u * inverse_square % prime for u in self.half[h][j][m]]

    # -------------------------------------------------------------------------
    # Memory images
    # -------------------------------------------------------------------------

    def stream_bytes(self):
        width = self.params.word_bits // 8
        code = "Q" if width == 8 else "I"
        n = self.params.n
        return b"".join(struct.pack(f"<{n}{code}", *self.half[0][j][m])
                        for j in range(self.dnum) for m in range(self.limbs))

    def stream_limb_addr(self, j, m):
        width = self.params.word_bits // 8
        return self.stream_addr + (j * self.limbs + m) * self.params.n * width

    def table_entries(self):
        """(byte offset, bytes) of every digit block of levels 1 to L."""
        out = []
        stride = block_stride(self.level, self.k, self.alpha)
        for level in range(1, self.level + 1):
            for j, words in enumerate(digit_blocks(self.params, self.alpha, level)):
                offset = (level - 1) * LEVEL_ENTRY_BYTES + 8 * j * stride
                out.append((offset, struct.pack(f"<{len(words)}Q", *words)))
        return out

    def record(self):
        return record_bytes(self.stream_addr, self.seed, self.dnum, self.alpha, self.level, self.table_addr)

    def place(self, record_addr, stream_addr, table_addr):
        self.record_addr, self.stream_addr, self.table_addr = record_addr, stream_addr, table_addr
        return self

    def write(self, poke):
        """Record, streamed half and digit tables through poke(addr, data) into the key memory."""
        poke(self.record_addr, self.record())
        poke(self.stream_addr, self.stream_bytes())
        for offset, data in self.table_entries():
            poke(self.table_addr + offset, data)

    def sizes(self):
        width = self.params.word_bits // 8
        return {"record": RECORD_BYTES, "stream": self.dnum * self.limbs * self.params.n * width,
                "table": self.level * LEVEL_ENTRY_BYTES}


def gadget_residue(params, key_level, alpha, j, prime_index):
    """P g_j modulo a prime: g_j is 1 modulo the primes of digit j and 0 modulo the others."""
    q_count = len(params.q)
    if prime_index >= q_count:
        return 0
    first, size = digit_span(key_level, alpha, j)
    if not first <= prime_index < first + size:
        return 0
    prime = params.q[prime_index]
    return params.p_product % prime


def make_key(params, source_secret, target_secret, dnum, rng, key_level=None, error_bound=4, seed=None):
    """Key-switching key from source_secret to target_secret with dnum digits.

    Half 1 comes from SHAKE128 under the seed, half 0 is -a s' + e + P g_j s in every
    key limb, e uniform in [-error_bound, error_bound].
    """
    key_level = len(params.q) if key_level is None else key_level
    alpha = -(-key_level // dnum)
    if digit_count(key_level, alpha) != dnum:
        raise ValueError(f"no alpha gives {dnum} digits of {key_level} primes")
    seed = bytes(rng.randrange(256) for _ in range(32)) if seed is None else bytes(seed)
    radix = params.radix
    n = params.n
    key_primes = params.q[:key_level] + params.p
    prime_indices = list(range(key_level)) + [len(params.q) + j for j in range(len(params.p))]
    errors = [[rng.randint(-error_bound, error_bound) for _ in range(n)] for _ in range(dnum)]
    half = [[[None] * len(key_primes) for _ in range(dnum)] for _ in range(2)]
    for m, (prime, index) in enumerate(zip(key_primes, prime_indices)):
        square = radix * radix % prime
        inverse_square = pow(radix, -2, prime)
        target_eval = forward(params, signed_limb(target_secret, prime), prime)
        source_eval = forward(params, signed_limb(source_secret, prime), prime)
        for j in range(dnum):
            stored_a = regenerate_limb(seed, j, m, prime, n, params.word_bits)
            a = [u * inverse_square % prime for u in stored_a]
            gadget = gadget_residue(params, key_level, alpha, j, index)
            error_eval = forward(params, signed_limb(errors[j], prime), prime)
            b = [(e + gadget * s - x * t) % prime
                 for e, s, x, t in zip(error_eval, source_eval, a, target_eval)]
            half[0][j][m] = [v * square % prime for v in b]
            half[1][j][m] = stored_a
    return SwitchKey(params, source_secret, target_secret, dnum, alpha, key_level, seed, errors, half)


# -----------------------------------------------------------------------------
# Digit-constant table
# -----------------------------------------------------------------------------

def digit_blocks(params, alpha, level):
    """Packed words of every digit at level l: reciprocal factors, corrections, products."""
    radix = params.radix
    square = radix * radix
    q_count, k = len(params.q), len(params.p)
    primes = params.primes
    blocks = []
    for j in range(digit_count(level, alpha)):
        first, size = digit_span(level, alpha, j)
        digit_primes = params.q[first:first + size]
        modulus = product(digit_primes)
        targets = [primes[t] for t in digit_targets(level, q_count, k, first, size)]
        words = [pow(modulus // q, -1, q) * radix % q for q in digit_primes]
        words += [-modulus * square % t for t in targets]
        for t in targets:
            words += [(modulus // q) * square % t for q in digit_primes]
        blocks.append(words)
    return blocks


# -----------------------------------------------------------------------------
# Key switching: RNS path (the engine's arithmetic) and exact path
# -----------------------------------------------------------------------------

class KswResult:
    """o[h][i] per half and Q limb in the coefficient domain, and the guard-band count."""

    def __init__(self, outputs, band_digits, band_moddown):
        self.outputs = outputs
        self.band_digits = band_digits
        self.band_moddown = band_moddown

    @property
    def in_band(self):
        return self.band_digits + self.band_moddown


def _rho(table, index):
    return table[TBL_RECIP + 2 * index] | (table[TBL_RECIP + 2 * index + 1] << 64)


def raise_digit(params, table, x, level, alpha, j, words=None):
    """Fast basis extension of digit j of x (coefficient-domain Q limbs below l).

    Returns the raised limbs over Q_l P in prime-index order, with the estimate v*.
    words is the digit's packed block, computed from the primes when not given.
    """
    q_count, k = len(params.q), len(params.p)
    radix = params.radix
    first, size = digit_span(level, alpha, j)
    if words is None:
        words = digit_blocks(params, alpha, level)[j]
    targets = digit_targets(level, q_count, k, first, size)
    reciprocal = words[:size]
    correction = words[size:size + len(targets)]
    macs = [words[size + len(targets) + t * size:size + len(targets) + (t + 1) * size]
            for t in range(len(targets))]
    primes = params.primes
    digit_primes = params.q[first:first + size]
    rhos = [_rho(table, first + s) for s in range(size)]
    montgomery = [pow(radix, -1, q) for q in digit_primes]
    inverse_square = [pow(radix, -2, primes[t]) for t in targets]
    n = params.n
    out = {first + s: list(x[first + s]) for s in range(size)}
    columns = [[0] * n for _ in targets]
    for c in range(n):
        ys = [x[first + s][c] * reciprocal[s] % q * montgomery[s] % q for s, q in enumerate(digit_primes)]
        v = rm.RnsPath.estimate(zip(ys, rhos))
        for t, index in enumerate(targets):
            total = sum(y * word for y, word in zip(ys, macs[t])) + v * correction[t]
            columns[t][c] = total * inverse_square[t] % primes[index]
    for t, index in enumerate(targets):
        out[index] = columns[t]
    order = list(range(level)) + [q_count + j for j in range(k)]
    return [out[index] for index in order]


def inner_product(params, key, raised, level):
    """s_h over Q_l P for both halves, coefficient domain, from the raised digits."""
    q_count, k = len(params.q), len(params.p)
    order = list(range(level)) + [q_count + j for j in range(k)]
    sums = [[], []]
    for position, index in enumerate(order):
        prime = params.primes[index]
        m = key.key_limb(index)
        accumulators = [np.zeros(params.n, dtype=object), np.zeros(params.n, dtype=object)]
        for j, limbs in enumerate(raised):
            digit_eval = np.array(forward(params, limbs[position], prime), dtype=object)
            for h in range(2):
                accumulators[h] = (accumulators[h] + digit_eval * np.array(key.value(h, j, m), dtype=object)) % prime
        for h in range(2):
            sums[h].append(inverse(params, [int(v) for v in accumulators[h]], prime))
    return sums


def moddown_rns(params, table, limbs, level):
    """round(x / P) per coefficient by the set's P-to-Q extension (RnsPath.moddown)."""
    path = rm.RnsPath(table, params.primes, len(params.q), len(params.p), params.word_bits)
    rows = [path.moddown(column, level) for column in zip(*limbs)]
    return [list(limb) for limb in zip(*rows)]


def ksw_expected(params, key, x, level, table=None, blocks=None):
    """Key switching of x (coefficient-domain Q limbs below l) with the engine's estimates.

    Returns a KswResult whose outputs hold (o_0, o_1), each l limbs in the coefficient domain.
    table is the parameter-set table and blocks the digit blocks of level l; both are computed
    from the primes when not given.
    """
    table = params.words() if table is None else table
    if level > key.level:
        raise ValueError(f"level {level} above the key's {key.level}")
    digits = digit_count(level, key.alpha)
    blocks = [None] * digits if blocks is None else blocks
    raised = [raise_digit(params, table, x, level, key.alpha, j, blocks[j]) for j in range(digits)]
    sums = inner_product(params, key, raised, level)
    outputs = [moddown_rns(params, table, sums[h], level) for h in range(2)]
    band_digits = sum(_digit_band(params, x, level, key.alpha))
    band_moddown = sum(_moddown_band(params, sums[h], level) for h in range(2))
    return KswResult(outputs, band_digits, band_moddown)


def _digit_band(params, x, level, alpha):
    for j in range(digit_count(level, alpha)):
        first, size = digit_span(level, alpha, j)
        digit_primes = params.q[first:first + size]
        crt = rm.Crt.of(digit_primes)
        values = crt.values([x[first + s] for s in range(size)])
        yield sum(rm.near_half(value, crt.modulus) for value in values)


def _moddown_band(params, limbs, level):
    p_limbs = limbs[level:]
    crt = rm.Crt.of(params.p)
    return sum(rm.near_half(value, crt.modulus) for value in crt.values(p_limbs))


def ksw_exact(params, key, x, level):
    """The same result by big integers: centered digits, exact products, round(s / P)."""
    q_count, k = len(params.q), len(params.p)
    order = list(range(level)) + [q_count + j for j in range(k)]
    primes = [params.primes[index] for index in order]
    raised = []
    for j in range(digit_count(level, key.alpha)):
        first, size = digit_span(level, key.alpha, j)
        crt = rm.Crt.of(params.q[first:first + size])
        values = [rm.centered(v, crt.modulus) for v in crt.values([x[first + s] for s in range(size)])]
        raised.append([[v % prime for v in values] for prime in primes])
    sums = [[], []]
    for position, index in enumerate(order):
        prime = primes[position]
        m = key.key_limb(index)
        for h in range(2):
            total = [0] * params.n
            for j in range(len(raised)):
                key_coef = inverse(params, key.value(h, j, m), prime)
                part = ring_product(params, raised[j][position], key_coef, prime)
                total = [(a + b) % prime for a, b in zip(total, part)]
            sums[h].append(total)
    outputs = []
    for h in range(2):
        exact = rm.moddown_exact(sums[h], params.q[:level], params.p)
        outputs.append(rm.residues(exact.values, params.q[:level]))
    return outputs


# -----------------------------------------------------------------------------
# Toy RLWE
# -----------------------------------------------------------------------------

def ternary_secret(n, rng):
    return [rng.choice((-1, 0, 1)) for _ in range(n)]


def signed_product(a, b):
    """a b in Z[X]/(X^N + 1) over small signed integers."""
    n = len(a)
    out = [0] * n
    for i, x in enumerate(a):
        if not x:
            continue
        for j, y in enumerate(b):
            if y:
                if i + j < n:
                    out[i + j] += x * y
                else:
                    out[i + j - n] -= x * y
    return out


def encrypt(params, secret, message, level, rng, polys=2, error_bound=4, extra_secrets=()):
    """A ciphertext (c_0, c_1[, c_2]) at level l, coefficient domain, with
    c_0 + c_1 s (+ c_2 s_2) = message + e modulo Q_l; message is a list of integers.
    extra_secrets gives s_2 (for example s^2 for a tensor product) when polys is 3.
    """
    n = params.n
    primes = params.q[:level]
    errors = [rng.randint(-error_bound, error_bound) for _ in range(n)]
    masks = [[[rng.randrange(q) for _ in range(n)] for q in primes] for _ in range(polys - 1)]
    secrets = [secret] + list(extra_secrets)
    c0 = []
    for i, q in enumerate(primes):
        total = [(m + e) % q for m, e in zip(message, errors)]
        for mask, s in zip(masks, secrets):
            part = ring_product(params, mask[i], signed_limb(s, q), q)
            total = [(a - b) % q for a, b in zip(total, part)]
        c0.append(total)
    return [c0] + masks, errors


def decrypt(params, ciphertext, secrets, level):
    """Centered integers of c_0 + c_1 s_1 + ... modulo Q_l."""
    primes = params.q[:level]
    limbs = []
    for i, q in enumerate(primes):
        total = list(ciphertext[0][i])
        for poly, s in zip(ciphertext[1:], secrets):
            part = ring_product(params, poly[i], signed_limb(s, q), q)
            total = [(a + b) % q for a, b in zip(total, part)]
        limbs.append(total)
    crt = rm.Crt.of(primes)
    return [rm.centered(v, crt.modulus) for v in crt.values(limbs)]


def noise_bound(params, level, alpha, error_bound=4, secret_weight=None):
    """Largest added noise of one key switch, in units of one coefficient.

    o_0 + o_1 s' = x s + (sum_j r_j e_j + d_0 + d_1 s') / P with |d_h| <= P / 2 from the
    rounding. |r_j| <= 3 D_j / 2 even inside the guard band (one multiple of D_j off), each
    coefficient of r_j e_j sums N products, and d_1 s' sums at most N (the Hamming weight of s')
    terms, so the noise is at most d N (3 D / 2) B_e / P + (1 + weight) / 2, plus one for the
    rounding of the sum.
    """
    n = params.n
    weight = n if secret_weight is None else secret_weight
    digits = digit_count(level, alpha)
    largest = max(product(params.q[first:first + size])
                  for first, size in (digit_span(level, alpha, j) for j in range(digits)))
    return math.ceil(digits * n * 3 * largest * error_bound / (2 * params.p_product)) + (1 + weight) // 2 + 1


# -----------------------------------------------------------------------------
# ksw in the engine model
# -----------------------------------------------------------------------------

def _limbs_of(model, handle, poly):
    return [model.spad.read_limb(model._limb_row(handle, poly, limb), handle.log_n)
            for limb in range(handle.limbs)]


def keyswitch_command(model, f, prepare=None, extra_check=None, extra_limbs=False):
    """ksw (and, through prepare, auto) on the model, in the order of the specification.

    prepare(handle, polys) maps the coefficient-domain Q limbs of every polynomial of src_a
    before the switch (auto's permutation); extra_check(handle) runs after the HANDLE check
    (auto's AUTO_K); extra_limbs adds the c l scratch limbs of auto. A descriptor with tprimes
    other than 0 asks for a decomposed key (rp_klss.py).
    """
    import rp_klss

    cfg = model.cfg
    if not hasattr(model, "ksw_log"):
        model.ksw_log = []
    source = model._source(f["src_a"])
    if extra_check is not None:
        extra_check(source)
    state = model.sets[source.set]
    if state is None:
        raise rm.UndefinedCase(f"ksw of a handle on set {source.set}, which is not resident")
    k = state.p_count
    tprimes = f.get("tprimes", 0)
    if source.p_flag or k == 0:
        raise rm.CheckFailed(rm.INV_SHAPE)
    if tprimes > state.a_count:
        raise rm.CheckFailed(rm.INV_SHAPE)
    group, window = f["group"], f["window"]
    if not 1 <= group <= group_max(cfg) or window < 1:
        raise rm.CheckFailed(rm.INV_WINDOW)
    if tprimes and window > rp_klss.WINDOW_MAX:
        raise rm.CheckFailed(rm.INV_WINDOW)
    if f["addr"] % 64:
        raise rm.CheckFailed(rm.INV_ALIGN)

    level, polys, log_n = source.level, source.polys, source.log_n
    rows_limb = cfg.rows_per_limb(log_n)
    dst_row, scratch_row = f["dst_row"], f["scratch_row"]
    if tprimes:
        needed = rp_klss.scratch_limbs(level, k, group, window, tprimes, polys if extra_limbs else 0)
    else:
        needed = scratch_limbs(level, k, group, window, polys if extra_limbs else 0)
    model._fits(dst_row, 2 * level, log_n)
    model._fits(scratch_row, needed, log_n)
    src_rows = (source.base, source.base + polys * source.limbs * rows_limb)
    dst_rows = (dst_row, dst_row + 2 * level * rows_limb)
    scratch_rows = (scratch_row, scratch_row + needed * rows_limb)
    dst_number, scratch = f["dst"] & 0x3F, f["scratch"] & 0x3F
    if (rm._overlap(dst_rows, src_rows) or rm._overlap(dst_rows, scratch_rows)
            or rm._overlap(scratch_rows, src_rows) or scratch in (f["src_a"] & 0x3F, dst_number)):
        raise rm.CheckFailed(rm.INV_OVERLAP)

    # issue: the destination is created, the source read
    inputs = [_limbs_of(model, source, poly) for poly in range(polys)]
    out_primes = state.primes[:level]
    result = rm.Handle(source.set, level, False, source.eval, 2, dst_row, log_n, list(out_primes),
                       [True] * 3)
    poisoned = any(source.poison[:polys])
    if poisoned:
        model.handles[dst_number] = result
        model.handles[scratch] = None
        return rm.POISONED

    # key record
    addr = f["addr"]
    if model.key.read_error(addr, RECORD_BYTES):
        model.handles[dst_number] = result
        model.handles[scratch] = None
        model.spad.forget_rows(dst_row, 2 * level * rows_limb)
        return rm.MEM_ERROR
    record = parse_record(model.key.read(addr, RECORD_BYTES))
    digits = digit_count(level, record["alpha"]) if record["alpha"] else 0
    detail = rp_klss.record_detail(record, f, state.q_count, k, level)
    if detail is not None:
        # the command has issued: dst exists, poisoned, and the scratch handle is gone
        model.handles[dst_number] = result
        model.handles[scratch] = None
        model.spad.forget_rows(dst_row, 2 * level * rows_limb)
        raise rm.CheckFailed(detail)

    model.handles[dst_number] = result
    model.handles[scratch] = None
    model.spad.forget_rows(scratch_row, needed * rows_limb)

    if record["beta"]:
        blocks, group_words, failed = rp_klss.read_traffic(model, state, record, level, log_n)
        if failed:
            model.spad.forget_rows(dst_row, 2 * level * rows_limb)
            return rm.MEM_ERROR
        switch = rp_klss.command_switch(model, state, record, level, log_n, blocks, group_words)
        return _switch_values(model, state, source, result, inputs, prepare, switch,
                              {"dst": dst_number, "level": level, "digits": digits, "tprimes": tprimes})

    # traffic of the key: digit blocks and the streamed limbs that level l uses
    width = cfg.word_bytes
    n = 1 << log_n
    key_limbs = record["level"] + k
    stride = block_stride(record["level"], k, record["alpha"])
    entry = record["table"] + (level - 1) * LEVEL_ENTRY_BYTES
    failed = False
    blocks = []
    for j in range(digits):
        first, size = digit_span(level, record["alpha"], j)
        targets = level + k - size
        words = size + targets + size * targets
        start = entry + 8 * j * stride
        if model.key.read_error(start, -(-8 * words // 64) * 64):
            failed = True
        blocks.append(list(struct.unpack(f"<{words}Q", model.key.read(start, 8 * words))))
        used = list(range(level)) + [record["level"] + p for p in range(k)]
        for m in used:
            limb_addr = record["stream"] + (j * key_limbs + m) * n * width
            if model.key.read_error(limb_addr, n * width):
                failed = True
    if failed:
        model.spad.forget_rows(dst_row, 2 * level * rows_limb)
        return rm.MEM_ERROR

    params = KeyView(model, state, record, log_n)

    def switch(x):
        return ksw_expected(params, params.key, x, level, table=state.table, blocks=blocks)

    return _switch_values(model, state, source, result, inputs, prepare, switch,
                          {"dst": dst_number, "level": level, "digits": digits})


def _switch_values(model, state, source, result, inputs, prepare, switch, log_entry):
    """The values of a switch that passed its checks and reads: dst from switch(x), a KswResult."""
    level, log_n = source.level, source.log_n
    n = 1 << log_n
    out_primes = state.primes[:level]
    known = all(mask.all() for poly in inputs for _, mask in poly)
    if not known:
        model.spad.forget_rows(result.base, 2 * level * model.cfg.rows_per_limb(log_n))
        result.poison = [False] * 3
        return rm.OK
    coefficients = []
    for poly in inputs:
        limbs = [values for values, _ in poly]
        if source.eval:
            limbs = [rm.ntt_inverse(values, prime, model._psi_of(state, prime))
                     for values, prime in zip(limbs, out_primes)]
        coefficients.append(limbs)
    if prepare is not None:
        coefficients = prepare(source, coefficients)
    switched = switch(coefficients[-1])
    outputs = [list(limbs) for limbs in switched.outputs]
    for h in range(min(2, source.polys - 1)):
        outputs[h] = [[(a + b) % q for a, b in zip(own, other)]
                      for own, other, q in zip(outputs[h], coefficients[h], out_primes)]
    for h in range(2):
        for limb, prime in enumerate(out_primes):
            values = outputs[h][limb]
            if source.eval:
                values = rm.ntt_forward(values, prime, model._psi_of(state, prime))
            model.spad.write_limb(model._limb_row(result, h, limb), log_n, values, np.ones(n, dtype=bool))
    model.ksw_log.append(dict(log_entry, band=switched.in_band))
    result.poison = [False] * 3
    return rm.OK


class KeyView:
    """The key as the engine sees it: parameters from the set, key words from the key memory."""

    def __init__(self, model, state, record, log_n):
        self.q = state.primes[:state.q_count]
        self.p = state.primes[state.q_count:state.q_count + state.p_count]
        self.primes = self.q + self.p
        self.psi = list(state.psi)
        self.word_bits = model.cfg.word_bits
        self.radix = 1 << self.word_bits
        self.log_n = log_n
        self.n = 1 << log_n
        self.p_product = product(self.p)
        self.key = MemoryKey(model, self, record)


class MemoryKey:
    """Key words read back from the key memory: half 0 streamed, half 1 regenerated."""

    def __init__(self, model, params, record):
        self.model = model
        self.params = params
        self.alpha = record["alpha"]
        self.level = record["level"]
        self.dnum = record["dnum"]
        self.seed = record["seed"]
        self.stream = record["stream"]
        self.cache = {}

    def key_limb(self, prime_index):
        q_count = len(self.params.q)
        return prime_index if prime_index < q_count else self.level + prime_index - q_count

    def limb_prime(self, m):
        return self.params.q[m] if m < self.level else self.params.p[m - self.level]

    def stored(self, h, j, m):
        if (h, j, m) not in self.cache:
            params = self.params
            prime = self.limb_prime(m)
            if h == 0:
                width = params.word_bits // 8
                addr = self.stream + (j * (self.level + len(params.p)) + m) * params.n * width
                data = self.model.key.read(addr, params.n * width)
                words = list(struct.unpack(f"<{params.n}{'Q' if width == 8 else 'I'}", data))
            else:
                words = regenerate_limb(self.seed, j, m, prime, params.n, params.word_bits)
            self.cache[(h, j, m)] = words
        return self.cache[(h, j, m)]

    def value(self, h, j, m):
        prime = self.limb_prime(m)
        inverse_square = pow(self.params.radix, -2, prime)
        return [u * inverse_square % prime for u in self.stored(h, j, m)]


def model_hook(model, f):
    """Entry point of the engine model for opcode 0x0A."""
    return keyswitch_command(model, f)
