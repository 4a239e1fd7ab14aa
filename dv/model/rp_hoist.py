# =============================================================================
# rp_hoist.py : hoist and hrot, the hoisted rotations of the model
# =============================================================================

import struct

import numpy as np

import rp_auto_model as ra
import rp_ksw as ks
import rp_model as rm

HOIST, HROT = 0x12, 0x13

# -----------------------------------------------------------------------------
# Regions in limbs
# -----------------------------------------------------------------------------


def raised_limbs(dnum, level, k):
    """Limbs that a raised handle owns from its base row, fixed at decode."""
    return dnum * (level + k)


def hoist_scratch_limbs(level, eval_domain):
    """The coefficient-domain copy of the last polynomial; none for a coefficient-domain input."""
    return level if eval_domain else 0


def hrot_scratch_limbs(level, k, group, window, polys, eval_domain):
    """ksw's scratch with the ring of two positions for the raised digits of one group,
    the permuted other polynomials, and a staging copy for a coefficient-domain input."""
    width = level + k
    limbs = 2 * group + 2 * width + 2 * window + 2 * k + (polys - 1) * level
    return limbs if eval_domain else limbs + level


# -----------------------------------------------------------------------------
# Hoisted form, by the engine's arithmetic
# -----------------------------------------------------------------------------

def raise_eval(params, table, x, level, alpha, blocks=None):
    """ModUp of every digit of x (coefficient-domain Q limbs below l), each limb transformed.

    Returns digits[j][position], positions Q_l then P, in the evaluation domain.
    """
    q_count = len(params.q)
    order = list(range(level)) + [q_count + j for j in range(len(params.p))]
    digits = ks.digit_count(level, alpha)
    blocks = [None] * digits if blocks is None else blocks
    out = []
    for j in range(digits):
        limbs = ks.raise_digit(params, table, x, level, alpha, j, blocks[j])
        out.append([ks.forward(params, values, params.primes[index]) for values, index in zip(limbs, order)])
    return out


def hoisted_sums(params, key, raised, level, k_exp):
    """s_h over Q_l P in the coefficient domain: sum over digits of sigma_k(raised digit) key_j."""
    q_count = len(params.q)
    log_n = params.n.bit_length() - 1
    order = list(range(level)) + [q_count + j for j in range(len(params.p))]
    sums = [[], []]
    for position, index in enumerate(order):
        prime = params.primes[index]
        m = key.key_limb(index)
        accumulators = [np.zeros(params.n, dtype=object), np.zeros(params.n, dtype=object)]
        for j, digit in enumerate(raised):
            permuted = np.array(ra.permute_eval(digit[position], log_n, k_exp), dtype=object)
            for h in range(2):
                accumulators[h] = (accumulators[h] + permuted * np.array(key.value(h, j, m), dtype=object)) % prime
        for h in range(2):
            sums[h].append(ks.inverse(params, [int(v) for v in accumulators[h]], prime))
    return sums


def hrot_expected(params, key, polys, level, k_exp, table=None, raised=None):
    """hrot of polys (coefficient-domain Q limbs below l) with the engine's estimates.

    Returns a KswResult whose outputs hold both output polynomials, l limbs each in the
    coefficient domain, sigma_k of the other polynomials added.
    """
    table = params.words() if table is None else table
    if raised is None:
        raised = raise_eval(params, table, polys[-1], level, key.alpha)
    sums = hoisted_sums(params, key, raised, level, k_exp)
    outputs = [ks.moddown_rns(params, table, sums[h], level) for h in range(2)]
    primes = params.q[:level]
    for h in range(min(2, len(polys) - 1)):
        others = [ra.substitute(limb, k_exp, q) for limb, q in zip(polys[h], primes)]
        outputs[h] = [[(a + b) % q for a, b in zip(own, other)] for own, other, q in zip(outputs[h], others, primes)]
    band_digits = sum(ks._digit_band(params, polys[-1], level, key.alpha))
    band_moddown = sum(ks._moddown_band(params, sums[h], level) for h in range(2))
    return ks.KswResult(outputs, band_digits, band_moddown)


# -----------------------------------------------------------------------------
# Hoisted form, by big integers
# -----------------------------------------------------------------------------

def naive_coefficients(values, prime, psi):
    """Coefficients of a limb from its evaluation-domain values, one sum per coefficient.

    Position p holds a(psi^(2 brv(p) + 1)), so a_i = N^-1 sum_p v_p psi^-(2 brv(p) + 1) i.
    """
    n = len(values)
    log_n = n.bit_length() - 1
    inverse_n = pow(n, -1, prime)
    out = [0] * n
    for p, value in enumerate(values):
        root = pow(psi, -(2 * rm.bit_reverse(p, log_n) + 1), prime)
        term = value
        for i in range(n):
            out[i] += term
            term = term * root % prime
    return [v * inverse_n % prime for v in out]


def hrot_exact(params, key, polys, level, k_exp):
    """hrot by CRT and round(): centred digits, X -> X^k over the integers, naive negacyclic
    products with the key's coefficients, round(s / P), and the other polynomials substituted."""
    q_count, k = len(params.q), len(params.p)
    order = list(range(level)) + [q_count + j for j in range(k)]
    primes = [params.primes[index] for index in order]
    x = polys[-1]
    digits = []
    for j in range(ks.digit_count(level, key.alpha)):
        first, size = ks.digit_span(level, key.alpha, j)
        crt = rm.Crt.of(params.q[first:first + size])
        centred = [rm.centered(v, crt.modulus) for v in crt.values([x[first + s] for s in range(size)])]
        digits.append(ra.substitute_signed(centred, k_exp))
    sums = [[], []]
    for index, prime in zip(order, primes):
        m = key.key_limb(index)
        psi = params.psi[params.primes.index(prime)]
        for h in range(2):
            total = [0] * params.n
            for j, digit in enumerate(digits):
                key_coefficients = naive_coefficients(key.value(h, j, m), prime, psi)
                part = rm.negacyclic_product([v % prime for v in digit], key_coefficients, prime)
                total = [(a + b) % prime for a, b in zip(total, part)]
            sums[h].append(total)
    outputs = []
    q_primes = params.q[:level]
    for h in range(2):
        exact = rm.moddown_exact(sums[h], q_primes, params.p)
        outputs.append(rm.residues(exact.values, q_primes))
    for h in range(min(2, len(polys) - 1)):
        crt = rm.Crt.of(q_primes)
        values = ra.substitute_signed(crt.values(polys[h]), k_exp)
        outputs[h] = [[(a + v) % q for a, v in zip(limb, values)] for limb, q in zip(outputs[h], q_primes)]
    return outputs


# -----------------------------------------------------------------------------
# Commands in the engine model
# -----------------------------------------------------------------------------

def _limbs_of(model, handle, poly):
    return [model.spad.read_limb(model._limb_row(handle, poly, limb), handle.log_n)
            for limb in range(handle.limbs)]


def _rows(row, limbs, rows_limb):
    return (row, row + limbs * rows_limb)


def _key_record(model, addr):
    if model.key.read_error(addr, ks.RECORD_BYTES):
        return None
    return ks.parse_record(model.key.read(addr, ks.RECORD_BYTES))


def _digit_blocks(model, record, level, k, digits):
    """The packed blocks of level l, and whether any of their reads failed."""
    stride = ks.block_stride(record["level"], k, record["alpha"])
    entry = record["table"] + (level - 1) * ks.LEVEL_ENTRY_BYTES
    failed = False
    blocks = []
    for j in range(digits):
        _, size = ks.digit_span(level, record["alpha"], j)
        targets = level + k - size
        words = size + targets + size * targets
        start = entry + 8 * j * stride
        failed |= model.key.read_error(start, -(-8 * words // 64) * 64)
        blocks.append(list(struct.unpack(f"<{words}Q", model.key.read(start, 8 * words))))
    return blocks, failed


def _stream_failed(model, record, level, k, digits, log_n):
    width = model.cfg.word_bytes
    n = 1 << log_n
    key_limbs = record["level"] + k
    used = list(range(level)) + [record["level"] + p for p in range(k)]
    return any(model.key.read_error(record["stream"] + (j * key_limbs + m) * n * width, n * width)
               for j in range(digits) for m in used)


def _coefficients(model, state, source, limbs):
    values = [v for v, _ in limbs]
    if source.eval:
        values = [rm.ntt_inverse(v, prime, model._psi_of(state, prime)) for v, prime in zip(values, source.primes)]
    return values


def hoist_command(model, f):
    """hoist r s: the checks of ksw for s and r's region, then ModUp of every digit into r."""
    cfg = model.cfg
    if not hasattr(model, "hoist_log"):
        model.hoist_log = []
    source = model._source(f["src_a"])
    state = model.sets[source.set]
    if state is None:
        raise rm.UndefinedCase(f"hoist of a handle on set {source.set}, which is not resident")
    k = state.p_count
    if source.p_flag or k == 0:
        raise rm.CheckFailed(rm.INV_SHAPE)
    if f["addr"] % 64:
        raise rm.CheckFailed(rm.INV_ALIGN)

    level, polys, log_n = source.level, source.polys, source.log_n
    rows_limb = cfg.rows_per_limb(log_n)
    dnum = f["dnum"]
    dst_row, scratch_row = f["dst_row"], f["scratch_row"]
    region = raised_limbs(dnum, level, k)
    needed = hoist_scratch_limbs(level, source.eval)
    model._fits(dst_row, region, log_n)
    if needed:
        model._fits(scratch_row, needed, log_n)
    src_rows = _rows(source.base, polys * source.limbs, rows_limb)
    raised_rows = _rows(dst_row, region, rows_limb)
    dst_number, scratch = f["dst"] & 0x3F, f["scratch"] & 0x3F
    if rm._overlap(raised_rows, src_rows):
        raise rm.CheckFailed(rm.INV_OVERLAP)
    if needed:
        scratch_rows = _rows(scratch_row, needed, rows_limb)
        if (rm._overlap(scratch_rows, src_rows) or rm._overlap(scratch_rows, raised_rows)
                or scratch in (f["src_a"] & 0x3F, dst_number)):
            raise rm.CheckFailed(rm.INV_OVERLAP)

    # issue: r created poisoned over its whole region, the scratch handle dropped
    last = _limbs_of(model, source, polys - 1)
    primes = model._handle_primes(state, level, True)
    result = rm.Handle(source.set, level, True, True, max(dnum, 1), dst_row, log_n, primes, [True] * 3,
                       raised=True, dnum=dnum, alpha=0)
    model.handles[dst_number] = result
    if needed:
        model.handles[scratch] = None

    def fail(status):
        model.spad.forget_rows(dst_row, region * rows_limb)
        return status

    if any(source.poison[:polys]):
        return rm.POISONED
    if needed:
        model.spad.forget_rows(scratch_row, needed * rows_limb)

    record = _key_record(model, f["addr"])
    if record is None:
        return fail(rm.MEM_ERROR)
    detail = None
    if (not ks.record_well_formed(record, state.q_count) or record["dnum"] != dnum
            or record["beta"] or record["tprimes"]):
        detail = rm.INV_DNUM
    elif level > record["level"]:
        detail = rm.INV_LEVEL
    if detail is not None:
        fail(None)
        raise rm.CheckFailed(detail)

    digits = ks.digit_count(level, record["alpha"])
    blocks, failed = _digit_blocks(model, record, level, k, digits)
    result.polys, result.alpha = digits, record["alpha"]
    if failed:
        return fail(rm.MEM_ERROR)

    n = 1 << log_n
    model.spad.forget_rows(dst_row, region * rows_limb)
    if not all(mask.all() for _, mask in last):
        result.poison = [False] * 3
        return rm.OK
    params = ks.KeyView(model, state, record, log_n)
    x = _coefficients(model, state, source, last)
    raised = raise_eval(params, state.table, x, level, record["alpha"], blocks)
    for j, digit in enumerate(raised):
        for position, values in enumerate(digit):
            model.spad.write_limb(model._limb_row(result, j, position), log_n, values, np.ones(n, dtype=bool))
    model.hoist_log.append({"kind": "hoist", "dst": dst_number, "level": level, "digits": digits,
                            "band": sum(ks._digit_band(params, x, level, record["alpha"]))})
    result.poison = [False] * 3
    return rm.OK


def hrot_command(model, f):
    """hrot d s r: the checks of auto and of r, then the hoisted key switch of X -> X^k."""
    cfg = model.cfg
    if not hasattr(model, "hoist_log"):
        model.hoist_log = []
    source = model._source(f["src_a"])
    k_exp = f["k"]
    if not ra.k_valid(k_exp, source.log_n):
        raise rm.CheckFailed(rm.INV_AUTO_K)
    state = model.sets[source.set]
    if state is None:
        raise rm.UndefinedCase(f"hrot of a handle on set {source.set}, which is not resident")
    k = state.p_count
    if source.p_flag or k == 0:
        raise rm.CheckFailed(rm.INV_SHAPE)
    raised = model.handles[f["src_b"] & 0x3F]
    if raised is None or not raised.raised or raised.set != source.set:
        raise rm.CheckFailed(rm.INV_SHAPE)
    if raised.level != source.level:
        raise rm.CheckFailed(rm.INV_LEVEL)
    group, window = f["group"], f["window"]
    if not 1 <= group <= ks.group_max(cfg) or window < 1:
        raise rm.CheckFailed(rm.INV_WINDOW)
    if f["addr"] % 64:
        raise rm.CheckFailed(rm.INV_ALIGN)

    level, polys, log_n = source.level, source.polys, source.log_n
    rows_limb = cfg.rows_per_limb(log_n)
    dst_row, scratch_row = f["dst_row"], f["scratch_row"]
    needed = hrot_scratch_limbs(level, k, group, window, polys, source.eval)
    model._fits(dst_row, 2 * level, log_n)
    model._fits(scratch_row, needed, log_n)
    src_rows = _rows(source.base, polys * source.limbs, rows_limb)
    raised_rows = _rows(raised.base, raised.region_limbs(), rows_limb)
    dst_rows = _rows(dst_row, 2 * level, rows_limb)
    scratch_rows = _rows(scratch_row, needed, rows_limb)
    dst_number, scratch, raised_number = f["dst"] & 0x3F, f["scratch"] & 0x3F, f["src_b"] & 0x3F
    if (rm._overlap(dst_rows, src_rows) or rm._overlap(dst_rows, scratch_rows) or rm._overlap(dst_rows, raised_rows)
            or rm._overlap(scratch_rows, src_rows) or rm._overlap(scratch_rows, raised_rows)
            or scratch in (f["src_a"] & 0x3F, dst_number, raised_number) or dst_number == raised_number):
        raise rm.CheckFailed(rm.INV_OVERLAP)

    # issue: the destination created poisoned, the scratch handle dropped
    inputs = [_limbs_of(model, source, poly) for poly in range(polys)]
    digit_limbs = [_limbs_of(model, raised, j) for j in range(raised.polys)]
    out_primes = state.primes[:level]
    result = rm.Handle(source.set, level, False, source.eval, 2, dst_row, log_n, list(out_primes), [True] * 3)
    model.handles[dst_number] = result
    model.handles[scratch] = None

    def fail(status):
        model.spad.forget_rows(dst_row, 2 * level * rows_limb)
        return status

    if any(source.poison[:polys]) or raised.poison[0]:
        return rm.POISONED
    model.spad.forget_rows(scratch_row, needed * rows_limb)

    record = _key_record(model, f["addr"])
    if record is None:
        return fail(rm.MEM_ERROR)
    digits = raised.polys
    detail = None
    if (not ks.record_well_formed(record, state.q_count) or record["dnum"] != raised.dnum
            or record["alpha"] != raised.alpha or record["beta"] or record["tprimes"]):
        detail = rm.INV_DNUM
    elif level > record["level"]:
        detail = rm.INV_LEVEL
    elif window < min(group, digits):
        detail = rm.INV_WINDOW
    if detail is not None:
        fail(None)
        raise rm.CheckFailed(detail)
    if _stream_failed(model, record, level, k, digits, log_n):
        return fail(rm.MEM_ERROR)

    n = 1 << log_n
    known = all(mask.all() for poly in inputs[:-1] + digit_limbs for _, mask in poly)
    if not known:
        fail(None)
        result.poison = [False] * 3
        return rm.OK
    params = ks.KeyView(model, state, record, log_n)
    coefficients = [_coefficients(model, state, source, poly) for poly in inputs]
    evaluation = [[values for values, _ in digit] for digit in digit_limbs]
    switched = hrot_expected(params, params.key, coefficients, level, k_exp, table=state.table, raised=evaluation)
    for h in range(2):
        for limb, prime in enumerate(out_primes):
            values = switched.outputs[h][limb]
            if source.eval:
                values = rm.ntt_forward(values, prime, model._psi_of(state, prime))
            model.spad.write_limb(model._limb_row(result, h, limb), log_n, values, np.ones(n, dtype=bool))
    model.hoist_log.append({"kind": "hrot", "dst": dst_number, "level": level, "digits": digits, "k": k_exp,
                            "band": switched.band_moddown})
    result.poison = [False] * 3
    return rm.OK
