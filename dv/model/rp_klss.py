# =============================================================================
# rp_klss.py : decomposed key-switching keys, tables and results
# =============================================================================

import struct

import numpy as np

import rp_ksw as ks
import rp_model as rm
from rp_tables import TBL_RECIP, product

# -----------------------------------------------------------------------------
# Limits and layout
# -----------------------------------------------------------------------------

POSITIONS_MAX = 127
WINDOW_MAX    = 127
ENTRY_WORDS   = 3072


def group_spans(count, beta):
    """(first, size) of the groups of count primes, the last possibly smaller."""
    return [(first, min(first + beta, count) - first) for first in range(0, count, beta)]


def q_groups(key_level, beta):
    return -(-key_level // beta)


def p_groups(k, beta):
    return -(-k // beta)


def positions(key_level, k, beta, tprimes):
    """K', the key positions of one digit and half in the image."""
    return (q_groups(key_level, beta) + p_groups(k, beta)) * tprimes


def image_position(kind, group, t, key_level, beta, tprimes):
    """Key position of T limb t of a Q group ("q") or a P group ("p")."""
    if kind == "q":
        return group * tprimes + t
    return (q_groups(key_level, beta) + group) * tprimes + t


def active_groups(q_count, level, k, beta):
    """(kind, group, prime indices) of the key groups that level l uses, P groups first."""
    out = [("p", g, [q_count + first + b for b in range(size)]) for g, (first, size) in enumerate(group_spans(k, beta))]
    out += [("q", g, list(range(first, first + size))) for g, (first, size) in enumerate(group_spans(level, beta))]
    return out


def scratch_limbs(level, k, group, window, tprimes, polys=0):
    """Scratch limbs of ksw with a decomposed key; auto adds c l (polys = c)."""
    return level + group * tprimes + 4 * tprimes + 2 * window + 2 * (level + k) + polys * level


def digit_stride(key_level, alpha, tprimes):
    first = min(alpha, key_level)
    return 8 * -(-(first + tprimes + first * tprimes) // 8)


def group_stride(beta, tprimes):
    return 8 * -(-(tprimes + beta + tprimes * beta) // 8)


def block_words(sources, targets):
    return sources + targets + sources * targets


# -----------------------------------------------------------------------------
# Key record
# -----------------------------------------------------------------------------

def record_bytes(image_addr, dnum, alpha, key_level, beta, tprimes, digit_table, group_table, seed=bytes(32)):
    words = [image_addr] + list(struct.unpack("<4Q", seed)) + [
        dnum | (alpha << 8) | (key_level << 16) | (beta << 24) | (tprimes << 32), digit_table, group_table]
    return struct.pack("<8Q", *words)


def record_well_formed(record, q_count, k):
    """A decomposed record: well formed as a hybrid one, 1 <= beta <= max(L, k), r' >= 1, K' <= 127."""
    if not ks.record_well_formed(record, q_count):
        return False
    beta, tprimes, key_level = record["beta"], record["tprimes"], record["level"]
    return (1 <= beta <= max(key_level, k) and tprimes >= 1
            and positions(key_level, k, beta, tprimes) <= POSITIONS_MAX)


def record_detail(record, f, q_count, k, level):
    """Detail of the record checks of ksw and auto, for both kinds of record, or None."""
    tprimes = f["tprimes"]
    decomposed = record["beta"] != 0
    if (not ks.record_well_formed(record, q_count) or record["dnum"] != f["dnum"]
            or record["tprimes"] != tprimes or (not decomposed and record["tprimes"])
            or (decomposed and not record_well_formed(record, q_count, k))):
        return rm.INV_DNUM
    if level > record["level"]:
        return rm.INV_LEVEL
    digits = ks.digit_count(level, record["alpha"])
    if decomposed:
        if f["group"] < digits or f["window"] < digits:
            return rm.INV_WINDOW
    elif f["window"] < min(f["group"], digits):
        return rm.INV_WINDOW
    return None


# -----------------------------------------------------------------------------
# Constant tables
# -----------------------------------------------------------------------------

def packed_block(radix, sources, targets):
    """Extension words from sources to targets: reciprocal factors, corrections, products."""
    square = radix * radix
    modulus = product(sources)
    words = [pow(modulus // s, -1, s) * radix % s for s in sources]
    words += [-modulus * square % t for t in targets]
    for t in targets:
        words += [(modulus // s) * square % t for s in sources]
    return words


def digit_blocks(params, alpha, level, tprimes):
    """Blocks of the digits of level l, with the first r' auxiliary primes as targets."""
    targets = params.a[:tprimes]
    return [packed_block(params.radix, params.q[first:first + size], targets)
            for first, size in (ks.digit_span(level, alpha, j) for j in range(ks.digit_count(level, alpha)))]


def group_blocks(params, beta, level, tprimes):
    """Blocks of the active key groups of level l, the T primes as sources."""
    sources = params.a[:tprimes]
    primes = params.primes
    return [packed_block(params.radix, sources, [primes[i] for i in indices])
            for _, _, indices in active_groups(len(params.q), level, len(params.p), beta)]


# -----------------------------------------------------------------------------
# T condition
# -----------------------------------------------------------------------------

def t_bound(params, level, alpha, beta):
    """2 d N D_max B_max at level l."""
    digits = ks.digit_count(level, alpha)
    d_max = max(product(params.q[first:first + size])
                for first, size in (ks.digit_span(level, alpha, j) for j in range(digits)))
    primes = params.primes
    b_max = max(product(primes[i] for i in indices)
                for _, _, indices in active_groups(len(params.q), level, len(params.p), beta))
    return 2 * digits * params.n * d_max * b_max


def t_holds(params, level, alpha, beta, tprimes):
    return product(params.a[:tprimes]) > t_bound(params, level, alpha, beta)


def tprimes_needed(params, key_level, alpha, beta):
    """The smallest r' whose T meets the condition at every level of the key."""
    bound = max(t_bound(params, level, alpha, beta) for level in range(1, key_level + 1))
    total = 1
    for count, prime in enumerate(params.a, 1):
        total *= prime
        if total > bound:
            return count
    raise ValueError(f"the {len(params.a)} auxiliary primes give no T above {bound.bit_length()} bits")


# -----------------------------------------------------------------------------
# Decomposed key
# -----------------------------------------------------------------------------

class LogicalKey:
    """The hybrid key that pieces stand for: half h of digit j modulo a prime of group i is kappa_{h,j,i}.

    piece(h, j, prime_index) gives the signed coefficients of the piece of the prime's group.
    value(h, j, m) gives the evaluation-domain key values as SwitchKey.value does.
    """

    def __init__(self, params, alpha, key_level, dnum, piece):
        self.params = params
        self.alpha = alpha
        self.level = key_level
        self.dnum = dnum
        self.piece = piece
        self.cache = {}

    def key_limb(self, prime_index):
        q_count = len(self.params.q)
        return prime_index if prime_index < q_count else self.level + prime_index - q_count

    def prime_index(self, m):
        return m if m < self.level else len(self.params.q) + m - self.level

    def value(self, h, j, m):
        if (h, j, m) not in self.cache:
            index = self.prime_index(m)
            prime = self.params.primes[index]
            self.cache[(h, j, m)] = ks.forward(self.params, [c % prime for c in self.piece(h, j, index)], prime)
        return self.cache[(h, j, m)]


class DecomposedKey:
    """A hybrid key decomposed into pieces over key groups of beta primes, stored over r' T primes.

    image[j][h][m] holds the N words of digit j, half h and key position m as stored: R^2-scaled
    and in evaluation-domain order, modulo the T prime of the position.
    """

    def __init__(self, hybrid, beta, tprimes):
        params = hybrid.params
        if not 1 <= tprimes <= len(params.a):
            raise ValueError(f"r' = {tprimes} with {len(params.a)} auxiliary primes")
        self.params = params
        self.hybrid = hybrid
        self.beta = beta
        self.tprimes = tprimes
        self.dnum, self.alpha, self.level = hybrid.dnum, hybrid.alpha, hybrid.level
        self.k = len(params.p)
        self.t_primes = params.a[:tprimes]
        self.record_addr = self.image_addr = self.digit_addr = self.group_addr = None
        q_count = len(params.q)

        # key groups in image order, each with its prime indices
        self.groups = [("q", g, list(range(first, first + size)))
                       for g, (first, size) in enumerate(group_spans(self.level, beta))]
        self.groups += [("p", g, [q_count + first + b for b in range(size)])
                        for g, (first, size) in enumerate(group_spans(self.k, beta))]
        self.group_of = {index: number for number, (_, _, indices) in enumerate(self.groups) for index in indices}
        self.pieces = [[[self._piece(h, j, indices) for _, _, indices in self.groups] for j in range(self.dnum)]
                       for h in range(2)]

        radix = params.radix
        self.image = [[[None] * self.positions for _ in range(2)] for _ in range(self.dnum)]
        for j in range(self.dnum):
            for h in range(2):
                for number, (kind, g, _) in enumerate(self.groups):
                    piece = self.pieces[h][j][number]
                    for t, prime in enumerate(self.t_primes):
                        m = image_position(kind, g, t, self.level, beta, tprimes)
                        square = radix * radix % prime
                        values = ks.forward(params, [c % prime for c in piece], prime)
                        self.image[j][h][m] = [v * square % prime for v in values]

    def _piece(self, h, j, indices):
        """The centred lift of key half h of digit j over the primes of one group."""
        params = self.params
        primes = [params.primes[i] for i in indices]
        limbs = [ks.inverse(params, self.hybrid.value(h, j, self.hybrid.key_limb(i)), prime)
                 for i, prime in zip(indices, primes)]
        crt = rm.Crt.of(primes)
        return [rm.centered(v, crt.modulus) for v in crt.values(limbs)]

    @property
    def positions(self):
        return positions(self.level, self.k, self.beta, self.tprimes)

    def piece(self, h, j, prime_index):
        return self.pieces[h][j][self.group_of[prime_index]]

    def logical(self):
        return LogicalKey(self.params, self.alpha, self.level, self.dnum, self.piece)

    def stored(self, h, j, m):
        return self.image[j][h][m]

    # -------------------------------------------------------------------------
    # Memory images
    # -------------------------------------------------------------------------

    def image_bytes(self):
        code = "Q" if self.params.word_bits == 64 else "I"
        n = self.params.n
        return b"".join(struct.pack(f"<{n}{code}", *self.image[j][h][m])
                        for j in range(self.dnum) for h in range(2) for m in range(self.positions))

    def limb_addr(self, j, h, m):
        width = self.params.word_bits // 8
        return self.image_addr + ((2 * j + h) * self.positions + m) * self.params.n * width

    def digit_entries(self):
        """(byte offset, bytes) of every digit block of levels 1 to L."""
        out = []
        stride = digit_stride(self.level, self.alpha, self.tprimes)
        for level in range(1, self.level + 1):
            for j, words in enumerate(digit_blocks(self.params, self.alpha, level, self.tprimes)):
                out.append(((level - 1) * ks.LEVEL_ENTRY_BYTES + 8 * j * stride,
                            struct.pack(f"<{len(words)}Q", *words)))
        return out

    def group_entries(self):
        """(byte offset, bytes) of every group block of levels 1 to L."""
        out = []
        stride = group_stride(self.beta, self.tprimes)
        for level in range(1, self.level + 1):
            for i, words in enumerate(group_blocks(self.params, self.beta, level, self.tprimes)):
                out.append(((level - 1) * ks.LEVEL_ENTRY_BYTES + 8 * i * stride,
                            struct.pack(f"<{len(words)}Q", *words)))
        return out

    def group_block_addr(self, level, i):
        return self.group_addr + (level - 1) * ks.LEVEL_ENTRY_BYTES + 8 * i * group_stride(self.beta, self.tprimes)

    def digit_block_addr(self, level, j):
        return (self.digit_addr + (level - 1) * ks.LEVEL_ENTRY_BYTES
                + 8 * j * digit_stride(self.level, self.alpha, self.tprimes))

    def record(self):
        return record_bytes(self.image_addr, self.dnum, self.alpha, self.level, self.beta, self.tprimes,
                            self.digit_addr, self.group_addr)

    def place(self, record_addr, image_addr, digit_addr, group_addr):
        self.record_addr, self.image_addr = record_addr, image_addr
        self.digit_addr, self.group_addr = digit_addr, group_addr
        return self

    def write(self, poke):
        poke(self.record_addr, self.record())
        poke(self.image_addr, self.image_bytes())
        for offset, data in self.digit_entries():
            poke(self.digit_addr + offset, data)
        for offset, data in self.group_entries():
            poke(self.group_addr + offset, data)

    def sizes(self):
        width = self.params.word_bits // 8
        return {"record": ks.RECORD_BYTES, "image": 2 * self.dnum * self.positions * self.params.n * width,
                "table": self.level * ks.LEVEL_ENTRY_BYTES, "groups": self.level * ks.LEVEL_ENTRY_BYTES}


def decompose(hybrid, beta, tprimes):
    return DecomposedKey(hybrid, beta, tprimes)


# -----------------------------------------------------------------------------
# Result from the T sums
# -----------------------------------------------------------------------------

def _rho(table, index):
    return table[TBL_RECIP + 2 * index] | (table[TBL_RECIP + 2 * index + 1] << 64)


def extend(table, radix, limbs, sources, source_indices, targets, words):
    """Fast basis extension of coefficient-domain limbs over sources to each target, by a packed block."""
    count, width = len(sources), len(targets)
    reciprocal = words[:count]
    correction = words[count:count + width]
    macs = [words[count + width + b * count:count + width + (b + 1) * count] for b in range(width)]
    rhos = [_rho(table, index) for index in source_indices]
    ys = [[v * reciprocal[s] % prime * pow(radix, -1, prime) % prime for v in limb]
          for s, (limb, prime) in enumerate(zip(limbs, sources))]
    columns = list(zip(*ys))
    estimates = [rm.RnsPath.estimate(zip(column, rhos)) for column in columns]
    out = []
    for b, target in enumerate(targets):
        inverse_square = pow(radix, -2, target)
        out.append([(sum(y * word for y, word in zip(column, macs[b])) + v * correction[b]) * inverse_square % target
                    for column, v in zip(columns, estimates)])
    return out


def switch_expected(params, table, x, level, alpha, beta, tprimes, key_level, stored, digit_words=None,
                    group_words=None):
    """Key switching of x (coefficient-domain Q limbs below l) with a decomposed key, step by step.

    Each digit is extended to the T primes and transformed, the inner products run per T prime,
    and each sum goes back to the primes of its group by the estimate over the T primes, which
    must match the exact centred sum. stored(h, j, m) gives the image words of a key position.
    Returns a KswResult with (o_0, o_1), each l limbs in the coefficient domain.
    """
    bound = t_bound(params, level, alpha, beta)
    t_primes = params.a[:tprimes]
    modulus = product(t_primes)
    if modulus <= bound:
        raise rm.UndefinedCase(f"T of {modulus.bit_length()} bits is not above 2 d N D_max B_max of "
                               f"{bound.bit_length()} bits")
    q_count, k = len(params.q), len(params.p)
    radix = params.radix
    primes = params.primes
    t_indices = [q_count + k + s for s in range(tprimes)]
    digits = ks.digit_count(level, alpha)
    if digit_words is None:
        digit_words = digit_blocks(params, alpha, level, tprimes)
    groups = active_groups(q_count, level, k, beta)
    if group_words is None:
        group_words = group_blocks(params, beta, level, tprimes)

    # ModUp of each digit to T, transformed
    raised = []
    for j in range(digits):
        first, size = ks.digit_span(level, alpha, j)
        limbs = extend(table, radix, [x[first + s] for s in range(size)], params.q[first:first + size],
                       list(range(first, first + size)), t_primes, digit_words[j])
        raised.append([np.array(ks.forward(params, limb, t), dtype=object) for limb, t in zip(limbs, t_primes)])

    # inner products in T, then each group's sums by the exact conversion
    crt = rm.Crt.of(t_primes)
    sums = [{}, {}]
    for i, (kind, g, indices) in enumerate(groups):
        for h in range(2):
            limbs = []
            for s, t in enumerate(t_primes):
                m = image_position(kind, g, s, key_level, beta, tprimes)
                total = np.zeros(params.n, dtype=object)
                for j in range(digits):
                    total = (total + raised[j][s] * np.array(stored(h, j, m), dtype=object)) % t
                total = total * pow(radix, -2, t) % t
                limbs.append(ks.inverse(params, [int(v) for v in total], t))
            exact = [rm.centered(v, modulus) for v in crt.values(limbs)]
            if any(4 * abs(v) >= modulus for v in exact):
                raise rm.UndefinedCase(f"a T sum of group {i}, half {h} reaches T / 4: a piece exceeds B_i / 2")
            targets = [primes[index] for index in indices]
            converted = extend(table, radix, limbs, t_primes, t_indices, targets, group_words[i])
            for b, (index, target) in enumerate(zip(indices, targets)):
                if converted[b] != [v % target for v in exact]:
                    raise AssertionError(f"group {i}, half {h}: the estimate over T differs from the exact sum "
                                         f"modulo prime index {index}")
                sums[h][index] = converted[b]

    order = list(range(level)) + [q_count + j for j in range(k)]
    limbs = [[sums[h][index] for index in order] for h in range(2)]
    outputs = [ks.moddown_rns(params, table, limbs[h], level) for h in range(2)]
    band_digits = sum(ks._digit_band(params, x, level, alpha))
    band_moddown = sum(ks._moddown_band(params, limbs[h], level) for h in range(2))
    return ks.KswResult(outputs, band_digits, band_moddown)


def hybrid_expected(params, key, x, level, table=None):
    """The same switch as hybrid key switching with the logical key of the pieces."""
    return ks.ksw_expected(params, key.logical() if isinstance(key, DecomposedKey) else key, x, level, table=table)


# -----------------------------------------------------------------------------
# ksw and auto with a decomposed record in the engine model
# -----------------------------------------------------------------------------

class SetView:
    """The primes of a resident set, auxiliary primes included, as the switch functions take them."""

    def __init__(self, model, state, log_n):
        q_count, k = state.q_count, state.p_count
        self.q = state.primes[:q_count]
        self.p = state.primes[q_count:q_count + k]
        self.a = state.primes[q_count + k:q_count + k + state.a_count]
        self.primes = self.q + self.p + self.a
        self.psi = list(state.psi)
        self.word_bits = model.cfg.word_bits
        self.radix = 1 << self.word_bits
        self.log_n = log_n
        self.n = 1 << log_n
        self.p_product = product(self.p)


class MemoryImage:
    """Image words read back from the key memory, and the pieces they hold."""

    def __init__(self, model, params, record):
        self.model = model
        self.params = params
        self.record = record
        self.positions = positions(record["level"], len(params.p), record["beta"], record["tprimes"])
        self.t_primes = params.a[:record["tprimes"]]
        self.words = {}
        self.pieces = {}

    def addr(self, j, h, m):
        width = self.params.word_bits // 8
        return self.record["stream"] + ((2 * j + h) * self.positions + m) * self.params.n * width

    def stored(self, h, j, m):
        if (h, j, m) not in self.words:
            params = self.params
            width = params.word_bits // 8
            data = self.model.key.read(self.addr(j, h, m), params.n * width)
            self.words[(h, j, m)] = list(struct.unpack(f"<{params.n}{'Q' if width == 8 else 'I'}", data))
        return self.words[(h, j, m)]

    def piece(self, h, j, prime_index):
        """The centred piece over T of the group that holds a prime."""
        params, record = self.params, self.record
        q_count, k = len(params.q), len(params.p)
        beta, tprimes, key_level = record["beta"], record["tprimes"], record["level"]
        if prime_index < q_count:
            kind, g = "q", prime_index // beta
        else:
            kind, g = "p", (prime_index - q_count) // beta
        if (h, j, kind, g) not in self.pieces:
            limbs = []
            for t, prime in enumerate(self.t_primes):
                m = image_position(kind, g, t, key_level, beta, tprimes)
                inverse_square = pow(params.radix, -2, prime)
                values = [u * inverse_square % prime for u in self.stored(h, j, m)]
                limbs.append(ks.inverse(params, values, prime))
            crt = rm.Crt.of(self.t_primes)
            self.pieces[(h, j, kind, g)] = [rm.centered(v, crt.modulus) for v in crt.values(limbs)]
        return self.pieces[(h, j, kind, g)]


def read_traffic(model, state, record, level, log_n):
    """The digit blocks and group blocks of level l, and whether any read of the command fails."""
    k = state.p_count
    n = 1 << log_n
    width = model.cfg.word_bytes
    alpha, beta, tprimes, key_level = record["alpha"], record["beta"], record["tprimes"], record["level"]
    failed = False

    entry = record["table"] + (level - 1) * ks.LEVEL_ENTRY_BYTES
    stride = digit_stride(key_level, alpha, tprimes)
    digits = ks.digit_count(level, alpha)
    blocks = []
    for j in range(digits):
        _, size = ks.digit_span(level, alpha, j)
        words = block_words(size, tprimes)
        start = entry + 8 * j * stride
        failed |= model.key.read_error(start, -(-8 * words // 64) * 64)
        blocks.append(list(struct.unpack(f"<{words}Q", model.key.read(start, 8 * words))))

    count = positions(key_level, k, beta, tprimes)
    groups = active_groups(state.q_count, level, k, beta)
    for j in range(digits):
        for h in range(2):
            for kind, g, _ in groups:
                for t in range(tprimes):
                    m = image_position(kind, g, t, key_level, beta, tprimes)
                    failed |= model.key.read_error(record["stream"] + ((2 * j + h) * count + m) * n * width, n * width)

    entry = record["groups"] + (level - 1) * ks.LEVEL_ENTRY_BYTES
    stride = group_stride(beta, tprimes)
    group_words = []
    for i, (_, _, indices) in enumerate(groups):
        words = block_words(tprimes, len(indices))
        start = entry + 8 * i * stride
        failed |= model.key.read_error(start, -(-8 * words // 64) * 64)
        group_words.append(list(struct.unpack(f"<{words}Q", model.key.read(start, 8 * words))))
    return blocks, group_words, failed


def command_switch(model, state, record, level, log_n, blocks, group_words):
    """The switch of a command with a decomposed record, as a function of x.

    The result from the T sums must equal hybrid key switching with the logical key of the
    pieces in the image, which the model checks on every command.
    """
    params = SetView(model, state, log_n)
    image = MemoryImage(model, params, record)
    logical = LogicalKey(params, record["alpha"], record["level"], record["dnum"], image.piece)

    def switch(x):
        result = switch_expected(params, state.table, x, level, record["alpha"], record["beta"], record["tprimes"],
                                 record["level"], image.stored, blocks, group_words)
        hybrid = ks.ksw_expected(params, logical, x, level, table=state.table)
        if hybrid.outputs != result.outputs:
            raise AssertionError("the switch from the T sums differs from the hybrid switch with the logical key")
        return result

    return switch
