# =============================================================================
# test_scale_unit.py : conversion front end against the table layout
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

BOP_NOP, BOP_EXT_QP, BOP_EXT_PQ, BOP_LIFT, BOP_TQ, BOP_DIGIT, BOP_IP, BOP_ILIFT, BOP_IFLOOR, BOP_ISK, BOP_EXT = range(11)
BMODE_EXT, BMODE_LIFT, BMODE_TQ, BMODE_IP, BMODE_ILIFT, BMODE_IFLOOR, BMODE_ISK = range(7)
ERR_ECC = 2
OP_NAMES = {BOP_NOP: "NOP", BOP_EXT_QP: "EXT_QP", BOP_EXT_PQ: "EXT_PQ", BOP_LIFT: "LIFT", BOP_TQ: "TQ",
            BOP_DIGIT: "DIGIT", BOP_IP: "IP", BOP_ILIFT: "ILIFT", BOP_IFLOOR: "IFLOOR", BOP_ISK: "ISK", BOP_EXT: "EXT"}
INT_OPS = (BOP_ILIFT, BOP_IFLOOR, BOP_ISK)
UOP_FIELDS = ("op", "ctx", "skip", "set", "log_n", "level", "p_count", "q_count", "a_count", "lift_e", "src_row",
              "aux_row", "dst_row", "first", "count", "partial", "pair", "tgt_first", "tgt_count", "window", "slot",
              "src_step", "aux2_row", "dst2_row")

# parameter-set table
TBL_WORDS = 8192
TBL_PRIME = 64
TBL_QINV = 128
TBL_R2 = 192
TBL_RECIP = 2560
TBL_MD_YINV = 2688
TBL_MD_CORR = 2752
TBL_MD_PINV = 2816
TBL_TQ_LAMBDA = 2880
TBL_TQ_THETA = 2944
TBL_MD_MAC = 3072
TBL_TQ_OMEGA = 4096
TBL_RS_QINV = 5120

# conversion table of modup
CONV_YINV = 64
CONV_CORR = 128
CONV_AUX = 192
CONV_MAC = 256

TWO_WORD = [(TBL_RECIP, 128), (TBL_TQ_THETA, 128)]


def val(signal):
    return int(signal.value)


class Pass:
    """Expected pass of one micro-operation and the constants its requests return."""

    def __init__(self, bench, uop):
        self.uop = uop
        op, level, k, q = uop["op"], uop["level"], uop["p_count"], uop["q_count"]
        count, k_a = uop["count"], uop["a_count"]
        self.mode, self.src_count, self.dst_count = {
            BOP_EXT_QP: (BMODE_EXT, level, k),
            BOP_EXT_PQ: (BMODE_EXT, k, level),
            BOP_LIFT: (BMODE_LIFT, 1, uop["tgt_count"] or level - 1),
            BOP_TQ: (BMODE_TQ, level, k),
            BOP_DIGIT: (BMODE_EXT, count, level + k - count),
            BOP_IP: (BMODE_IP, count, 2),
            BOP_ILIFT: (BMODE_ILIFT, level, k_a),
            BOP_IFLOOR: (BMODE_IFLOOR, level, k_a),
            BOP_ISK: (BMODE_ISK, k_a - 1, level),
            BOP_EXT: (BMODE_EXT, count, uop["tgt_count"]),
        }[op]
        # the redundant channel is target index 0 of the requests, ahead of the stored targets
        self.channel = op in (BOP_ILIFT, BOP_ISK)
        self.dst_requests = self.dst_count + int(self.channel)
        self.table = bench.tables[uop["set"]]
        slot = uop["slot"] % 2 if op in (BOP_DIGIT, BOP_EXT, *INT_OPS) else 0
        self.conv = bench.conv.get((uop["ctx"], slot), {})
        self.mask = (1 << bench.word_bits) - 1

    def word(self, index):
        return self.table[index] & self.mask

    def slot(self, index):
        return self.conv[index] & self.mask

    def wide(self, base, index):
        return self.table[base + 2 * index] | self.table[base + 2 * index + 1] << 64

    def src(self, a):
        """(prime, qinv, ymul, est) with None where the field is unused."""
        op, q = self.uop["op"], self.uop["q_count"]
        if op == BOP_EXT_QP:
            return (self.word(TBL_PRIME + a), self.word(TBL_QINV + a), self.slot(CONV_YINV + a),
                    self.wide(TBL_RECIP, a))
        if op == BOP_EXT_PQ:
            return (self.word(TBL_PRIME + q + a), self.word(TBL_QINV + q + a), self.word(TBL_MD_YINV + a),
                    self.wide(TBL_RECIP, q + a))
        if op == BOP_LIFT:
            top = self.uop["level"] - 1
            return (self.word(TBL_PRIME + top), self.word(TBL_QINV + top), None, None)
        if op in (BOP_DIGIT, BOP_EXT):
            prime = self.uop["first"] + a
            return (self.word(TBL_PRIME + prime), self.word(TBL_QINV + prime), self.slot(CONV_YINV + a),
                    self.wide(TBL_RECIP, prime))
        if op in INT_OPS:
            # the lift and the fast floor convert Q primes, Shenoy-Kumaresan the primes of B
            prime = q + self.uop["p_count"] + a if op == BOP_ISK else a
            return (self.word(TBL_PRIME + prime), self.word(TBL_QINV + prime), self.slot(CONV_YINV + a), None)
        return (self.word(TBL_PRIME + a), self.word(TBL_QINV + a), None, self.wide(TBL_TQ_THETA, a))

    def digit_target(self, t):
        """Prime index of target t of a digit: the other Q primes below l, then the P primes."""
        first, count, level, q = self.uop["first"], self.uop["count"], self.uop["level"], self.uop["q_count"]
        if t < first:
            return t
        if t < level - count:
            return t + count
        return q + t - (level - count)

    def lift_target(self, b):
        """Prime index of target b of a lift: from tgt_first on for a range, from q_0 when tgt_count is 0."""
        return b + (self.uop["tgt_first"] if self.uop["tgt_count"] else 0)

    def dst(self, b):
        """(prime, qinv, corr, aux) with None where the field is unused."""
        op, q = self.uop["op"], self.uop["q_count"]
        if op == BOP_EXT_QP:
            return (self.word(TBL_PRIME + q + b), self.word(TBL_QINV + q + b), self.slot(CONV_CORR + b), 0)
        if op == BOP_EXT_PQ:
            return (self.word(TBL_PRIME + b), self.word(TBL_QINV + b), self.word(TBL_MD_CORR + b), 0)
        if op == BOP_LIFT:
            prime = self.lift_target(b)
            return (self.word(TBL_PRIME + prime), self.word(TBL_QINV + prime), None, None)
        if op == BOP_DIGIT:
            prime = self.digit_target(b)
            return (self.word(TBL_PRIME + prime), self.word(TBL_QINV + prime), self.slot(CONV_CORR + b), 0)
        if op == BOP_EXT:
            prime = self.uop["tgt_first"] + b
            return (self.word(TBL_PRIME + prime), self.word(TBL_QINV + prime), self.slot(CONV_CORR + b), 0)
        if op == BOP_IP:
            prime = self.uop["first"]
            return (self.word(TBL_PRIME + prime), self.word(TBL_QINV + prime), None, self.word(TBL_R2 + prime))
        if op in INT_OPS:
            return self.int_dst(b)
        return (self.word(TBL_PRIME + q + b), self.word(TBL_QINV + q + b), self.word(TBL_R2 + q + b),
                self.word(TBL_TQ_LAMBDA + b))

    def int_dst(self, b):
        """Target constants of the integer modes, b = 0 being the channel of ILIFT and ISK."""
        op, q, k, k_a = self.uop["op"], self.uop["q_count"], self.uop["p_count"], self.uop["a_count"]
        aux_base = q + k
        corr, aux = self.slot(CONV_CORR + b), self.slot(CONV_AUX + b)
        if op == BOP_ILIFT:
            if b == 0:
                # channel 2^e: no target constant is used, but corr, aux and the matrix row follow the rule
                return (None, None, corr, aux)
            prime = aux_base + b - 1
        elif op == BOP_IFLOOR:
            prime = aux_base + b
            corr = None
        elif b == 0:
            prime = aux_base + k_a - 1
            corr = None
        else:
            prime = b - 1
        return (self.word(TBL_PRIME + prime), self.word(TBL_QINV + prime), corr, aux)

    def mac(self, a, b):
        op, level, k, q = self.uop["op"], self.uop["level"], self.uop["p_count"], self.uop["q_count"]
        if op in INT_OPS:
            return self.slot(CONV_MAC + b * self.src_count + a)
        if op == BOP_EXT_QP:
            return self.slot(CONV_MAC + b * level + a)
        if op == BOP_EXT_PQ:
            return self.word(TBL_MD_MAC + b * k + a)
        if op == BOP_LIFT:
            return self.word(TBL_R2 + self.lift_target(b))
        if op in (BOP_DIGIT, BOP_EXT):
            return self.slot(CONV_MAC + b * self.uop["count"] + a)
        return self.word(TBL_TQ_OMEGA + b * q + a)


class ScaleBench:
    """Constant broadcast, micro-operation driver and rp_bconv stand-in around tb_scale."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.word_bits = val(dut.word_bits_o)
        self.limbs = val(dut.limbs_max_o)
        self.has_rescale = val(dut.has_rescale_o)
        self.tables = {}
        self.conv = {}
        self.expected_done = []
        self.expected_err = []
        self.expected_credits = []
        self.credits = []
        self.dones = []
        self.errors = []
        self.passes = []
        self.active = []
        self.overlapped = 0
        self.checked = {"src": 0, "dst": 0, "mac": 0, "lookup": 0}
        self.ready_probability = 0.6
        self.request_probability = 0.7
        self.err_probability = 0.0

    # ------------------------------------------------------------------ setup

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        for name in ("wr_valid", "wr_conv_valid", "wr_set", "wr_ctx", "wr_slot", "wr_index", "wr_data", "uop_valid",
                     *(f"uop_{field}" for field in UOP_FIELDS), "pass_ready",
                     "src_req_valid", "src_req_tag", "src_req_src", "dst_req_valid", "dst_req_tag",
                     "dst_req_dst", "mac_req_valid", "mac_req_tag", "mac_req_src", "mac_req_dst", "bconv_done_valid", "bconv_done_ctx", "bconv_err_valid",
                     "bconv_err_ctx", "lookup_valid", "lookup_set", "lookup_index"):
            getattr(dut, f"{name}_i").value = 0
        dut.rst_ni.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        cocotb.start_soon(self.monitor())
        cocotb.start_soon(self.stand_in())

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if val(dut.done_valid_o):
                self.dones.append(val(dut.done_ctx_o))
            if val(dut.err_valid_o):
                self.errors.append((val(dut.err_ctx_o), val(dut.err_code_o)))
            if val(dut.credit_valid_o):
                assert val(dut.done_valid_o) and val(dut.done_ctx_o) == val(dut.credit_ctx_o), \
                    "a credit without the done of its micro-operation"
                self.credits.append((val(dut.credit_ctx_o), val(dut.credit_count_o)))

    # --------------------------------------------------------------- tables

    def random_word(self, index, two_word):
        if two_word:
            return self.rng.getrandbits(64)
        return self.rng.getrandbits(self.word_bits)

    def table_words(self, full):
        """Word indices of a table broadcast: all of them, or the ones this unit stores."""
        if full:
            return list(range(TBL_WORDS))
        limbs = self.limbs
        matrix = limbs * limbs // 4
        pairs = limbs * (limbs - 1) // 2
        words = []
        for base in (TBL_PRIME, TBL_QINV, TBL_R2, TBL_MD_YINV, TBL_MD_CORR, TBL_MD_PINV, TBL_TQ_LAMBDA):
            words += range(base, base + limbs)
        for base in (TBL_RECIP, TBL_TQ_THETA):
            words += range(base, base + 2 * limbs)
        for base in (TBL_MD_MAC, TBL_TQ_OMEGA):
            words += range(base, base + matrix)
        words += range(TBL_RS_QINV, TBL_RS_QINV + pairs)
        return sorted(words)

    async def write_table(self, set_index, full=False):
        """Broadcast a table of random words, in index order as the basis sequencer sends it."""
        dut = self.dut
        table = {}
        for index in self.table_words(full):
            two_word = any(base <= index < base + size for base, size in TWO_WORD)
            table[index] = self.random_word(index, two_word or full)
            dut.wr_valid_i.value = 1
            dut.wr_set_i.value = set_index
            dut.wr_ctx_i.value = self.rng.randrange(8)
            dut.wr_index_i.value = index
            dut.wr_data_i.value = table[index]
            await FallingEdge(dut.clk_i)
        dut.wr_valid_i.value = 0
        self.tables[set_index] = table
        await self.settle()

    async def write_conv(self, ctx, level, p_count, slot=0):
        """Broadcast the conversion table of one modup into constant slot 0 of ctx, whole beats of eight
        words. A digit's constants have the same layout, with count sources and T targets in place of l and k,
        and go to either slot."""
        dut = self.dut
        used = 256 + level * p_count
        words = (used + 7) // 8 * 8
        conv = {}
        for index in range(words):
            conv[index] = self.rng.getrandbits(self.word_bits)
            dut.wr_conv_valid_i.value = 1
            dut.wr_ctx_i.value = ctx
            dut.wr_slot_i.value = slot
            dut.wr_set_i.value = self.rng.randrange(8)
            dut.wr_index_i.value = index
            dut.wr_data_i.value = conv[index]
            await FallingEdge(dut.clk_i)
        dut.wr_conv_valid_i.value = 0
        dut.wr_slot_i.value = self.rng.randrange(2)
        self.conv[(ctx, slot)] = conv
        await self.settle()

    async def settle(self):
        for _ in range(4):
            await FallingEdge(self.dut.clk_i)

    # ----------------------------------------------------- micro-operations

    def random_uop(self, op, set_index, ctx, skip=0, shape=None):
        limbs = self.limbs
        if shape is None:
            q_count = self.rng.randrange(2, limbs)
            p_count = self.rng.randrange(1, limbs - q_count + 1)
            level = self.rng.randrange(2 if op == BOP_LIFT else 1, q_count + 1)
        else:
            q_count, p_count, level = shape
        if op == BOP_TQ:
            level = q_count
        count = self.rng.randrange(1, level + 1)
        first = self.rng.randrange(0, level - count + 1)
        window = self.rng.randrange(1, 9)
        if op == BOP_IP:
            count = self.rng.randrange(1, limbs // 4 + 1)
            first = self.rng.randrange(q_count + p_count)
            window = count + self.rng.randrange(0, 4)
        a_count = self.rng.randrange(0, limbs - q_count - p_count + 1)
        # a lift with tgt_count 0 goes to every prime below its source, whatever tgt_first holds
        tgt_count = 0 if op == BOP_LIFT else self.rng.randrange(128)
        return dict(op=op, set=set_index, ctx=ctx, skip=skip, log_n=self.rng.randrange(10, 13),
                    level=level, p_count=p_count, q_count=q_count, a_count=a_count,
                    lift_e=self.rng.randrange(16, 33), src_row=self.rng.getrandbits(16),
                    aux_row=self.rng.getrandbits(16), dst_row=self.rng.getrandbits(16), first=first, count=count,
                    partial=self.rng.randrange(2), pair=0, tgt_first=self.rng.randrange(128),
                    tgt_count=tgt_count, window=window, slot=self.rng.randrange(window),
                    src_step=self.rng.getrandbits(16), aux2_row=self.rng.getrandbits(16),
                    dst2_row=self.rng.getrandbits(16))

    def int_uop(self, op, set_index, ctx, shape=None, skip=0):
        """An integer-mode micro-operation on (q_count, p_count, a_count, level); the fast floor and
        Shenoy-Kumaresan take the whole level, Shenoy-Kumaresan reads slot 1 and the others slot 0."""
        limbs = self.limbs
        if shape is None:
            q_count = self.rng.randrange(1, limbs - 1)
            p_count = self.rng.randrange(0, limbs - q_count - 1)
            a_count = self.rng.randrange(2, limbs - q_count - p_count + 1)
            level = self.rng.randrange(1, q_count + 1)
        else:
            q_count, p_count, a_count, level = shape
        uop = self.random_uop(BOP_EXT_PQ, set_index, ctx, skip=skip, shape=(q_count, p_count, level))
        uop.update(op=op, a_count=a_count, slot=int(op == BOP_ISK) + 2 * self.rng.randrange(4))
        if op != BOP_ILIFT:
            uop["level"] = q_count
        return uop

    def ext_uop(self, set_index, ctx, primes, sources, targets, slot=None, skip=0):
        """An extension of the run sources = (first, count) to the run targets = (tgt_first, tgt_count) in a set
        of primes = (q_count, p_count, a_count) primes, at the top level of the set."""
        q_count, p_count, a_count = primes
        uop = self.random_uop(BOP_EXT_PQ, set_index, ctx, skip=skip, shape=(q_count, p_count, q_count))
        uop.update(op=BOP_EXT, a_count=a_count, first=sources[0], count=sources[1], tgt_first=targets[0],
                   tgt_count=targets[1], slot=self.rng.randrange(2) + 2 * self.rng.randrange(4) if slot is None
                   else slot)
        return uop

    def lift_uop(self, set_index, ctx, shape, targets=None):
        """A lift at shape = (q_count, p_count, level) onto targets = (tgt_first, tgt_count), or onto every
        prime below its source when targets is None."""
        uop = self.random_uop(BOP_LIFT, set_index, ctx, shape=shape)
        if targets is not None:
            uop["tgt_first"], uop["tgt_count"] = targets
        return uop

    def paired_ip_uop(self, set_index, ctx, count=None, window=None, slot=None, skip=0):
        """A paired inner product: an even window of at least 2 count slots and an even first slot."""
        uop = self.random_uop(BOP_IP, set_index, ctx, skip=skip)
        if count is None:
            count = self.rng.randrange(1, self.limbs // 4 + 1)
        if window is None:
            window = 2 * count + 2 * self.rng.randrange(0, 4)
        if slot is None:
            slot = 2 * self.rng.randrange(window // 2)
        uop.update(count=count, window=window, slot=slot, pair=1)
        uop["aux2_row"] = uop["aux_row"]
        return uop

    async def write_int_conv(self, uop):
        """The int table of an integer-mode micro-operation, into its slot of its context."""
        op, level, k_a = uop["op"], uop["level"], uop["a_count"]
        if op == BOP_ILIFT:
            await self.write_conv(uop["ctx"], level, k_a + 1, slot=0)
        elif op == BOP_IFLOOR:
            await self.write_conv(uop["ctx"], level, k_a, slot=0)
        else:
            await self.write_conv(uop["ctx"], level + 1, k_a - 1, slot=1)

    async def send(self, uops, gap=0.2):
        """Offer the micro-operations in order, with idle cycles between them."""
        dut = self.dut
        for uop in uops:
            while self.rng.random() < gap:
                dut.uop_valid_i.value = 0
                await FallingEdge(dut.clk_i)
            dut.uop_valid_i.value = 1
            for name in UOP_FIELDS:
                getattr(dut, f"uop_{name}_i").value = uop[name]
            # the expectations are in place before the cycle in which the pass can be offered
            while not val(dut.uop_ready_o):
                await FallingEdge(dut.clk_i)
            self.expected_done.append(uop["ctx"])
            if uop["op"] == BOP_IP:
                self.expected_credits.append((uop["ctx"], uop["count"] * (2 if uop["pair"] else 1)))
            if uop["op"] != BOP_NOP and not uop["skip"]:
                self.passes.append(Pass(self, uop))
            await FallingEdge(dut.clk_i)
        dut.uop_valid_i.value = 0

    async def wait_done(self, limit=100000):
        for _ in range(limit):
            if len(self.dones) >= len(self.expected_done) and not self.passes:
                break
            await FallingEdge(self.dut.clk_i)
        else:
            raise AssertionError(f"{len(self.dones)} of {len(self.expected_done)} micro-operations done")
        await self.settle()
        assert self.dones == self.expected_done, f"completions {self.dones}, expected {self.expected_done}"
        assert self.errors == self.expected_err, f"errors {self.errors}, expected {self.expected_err}"
        assert self.credits == self.expected_credits, f"credits {self.credits}, expected {self.expected_credits}"

    # ----------------------------------------------------- rp_bconv stand-in

    def check_pass(self, expected):
        dut = self.dut
        uop = expected.uop
        got = dict(ctx=val(dut.pass_ctx_o), mode=val(dut.pass_mode_o), log_n=val(dut.pass_log_n_o),
                   src_count=val(dut.pass_src_count_o), dst_count=val(dut.pass_dst_count_o),
                   src_row=val(dut.pass_src_row_o), dst_row=val(dut.pass_dst_row_o))
        want = dict(ctx=uop["ctx"], mode=expected.mode, log_n=uop["log_n"], src_count=expected.src_count,
                    dst_count=expected.dst_count, src_row=uop["src_row"], dst_row=uop["dst_row"])
        assert got == want, f"{OP_NAMES[uop['op']]} pass {got}, expected {want}"
        if uop["op"] in (BOP_TQ, BOP_IFLOOR, BOP_ISK):
            assert val(dut.pass_aux_row_o) == uop["aux_row"], f"aux_row of a {OP_NAMES[uop['op']]} pass"
        if uop["op"] == BOP_ILIFT:
            assert val(dut.pass_lift_e_o) == uop["lift_e"], "lift_e of an ILIFT pass"
        gap = (uop["first"], uop["count"]) if uop["op"] == BOP_DIGIT else (0, 0)
        assert (val(dut.pass_gap_at_o), val(dut.pass_gap_o)) == gap, "gap of the pass"
        if uop["op"] != BOP_IP:
            assert val(dut.pass_pair_o) == 0, f"pair set on a {OP_NAMES[uop['op']]} pass"
        if uop["op"] == BOP_IP:
            got = dict(aux_row=val(dut.pass_aux_row_o), src_step=val(dut.pass_src_step_o),
                       aux2_row=val(dut.pass_aux2_row_o), dst2_row=val(dut.pass_dst2_row_o),
                       window=val(dut.pass_window_o), slot=val(dut.pass_slot_o), partial=val(dut.pass_partial_o),
                       pair=val(dut.pass_pair_o))
            want = {name: uop[name] for name in got}
            assert got == want, f"IP pass {got}, expected {want}"

    def check_answer(self, channel, expected, index):
        dut = self.dut
        if channel == "src":
            got = (val(dut.src_prime_o), val(dut.src_qinv_o), val(dut.src_ymul_o), val(dut.src_est_o))
            want = expected.src(index)
        elif channel == "dst":
            got = (val(dut.dst_prime_o), val(dut.dst_qinv_o), val(dut.dst_corr_o), val(dut.dst_aux_o))
            want = expected.dst(index)
        else:
            got = (val(dut.mac_o),)
            want = (expected.mac(*index),)
        for field, (g, w) in enumerate(zip(got, want)):
            if w is not None:
                assert g == w, (f"{OP_NAMES[expected.uop['op']]} {channel} {index} field {field}: "
                                f"{g:#x}, expected {w:#x}")
        self.checked[channel] += 1

    async def stand_in(self):
        """Takes passes as they are offered, keeps up to two in flight, asks for every constant of each with its
        tag, checks the answers and reports the oldest pass done once its answers are in."""
        dut = self.dut
        in_flight = []
        while True:
            ready = self.rng.random() < self.ready_probability
            dut.pass_ready_i.value = int(ready)
            taken = None
            if val(dut.pass_valid_o) and ready:
                assert len(self.active) < 2, "a third pass offered while two are in flight"
                assert len(self.passes) > len(self.active), "a pass without a micro-operation"
                expected = self.passes[len(self.active)]
                self.check_pass(expected)
                tag = val(dut.pass_tag_o)
                assert all(entry["tag"] != tag for entry in self.active), "the tag of a pass in flight reused"
                if self.active:
                    self.overlapped += 1
                taken = self.new_entry(expected, tag)

            issued = {}
            for channel in ("src", "dst", "mac"):
                candidates = [entry for entry in self.active if entry["queues"][channel]]
                if candidates and self.rng.random() < self.request_probability:
                    entry = self.rng.choice(candidates)
                    issued[channel] = (entry, entry["queues"][channel].pop())
                    entry["asked"] += 1
            self.drive_requests(issued)

            done = err = False
            oldest = self.active[0] if self.active else None
            if oldest and not any(oldest["queues"].values()) and oldest["answered"] == oldest["asked"]:
                if oldest["delay"]:
                    oldest["delay"] -= 1
                elif oldest["err"]:
                    oldest["err"] = False
                    err = True
                    self.expected_err.append((oldest["expected"].uop["ctx"], ERR_ECC))
                else:
                    done = True
            ctx = oldest["expected"].uop["ctx"] if oldest else 0
            dut.bconv_err_valid_i.value = int(err)
            dut.bconv_err_ctx_i.value = ctx
            dut.bconv_done_valid_i.value = int(done)
            dut.bconv_done_ctx_i.value = ctx

            in_flight.append(issued)
            await FallingEdge(dut.clk_i)
            if len(in_flight) == 3:
                in_flight.pop(0)
            if len(in_flight) == 2:
                for channel, (entry, index) in in_flight[0].items():
                    self.check_answer(channel, entry["expected"], index)
                    entry["answered"] += 1
            if done:
                self.active.pop(0)
                self.passes.pop(0)
            if taken:
                self.active.append(taken)

    def new_entry(self, expected, tag):
        inner = expected.mode == BMODE_IP
        queues = {
            "src": [] if inner else [a for a in range(expected.src_count)],
            "dst": [b for b in range(expected.dst_requests)],
            "mac": [] if inner else [(a, b) for a in range(expected.src_count) for b in range(expected.dst_requests)],
        }
        for queue in queues.values():
            self.rng.shuffle(queue)
        return dict(expected=expected, tag=tag, queues=queues, asked=0, answered=0,
                    delay=self.rng.randrange(0, 6), err=self.rng.random() < self.err_probability)

    def drive_requests(self, issued):
        dut = self.dut
        for channel in ("src", "dst", "mac"):
            entry, index = issued.get(channel, (None, None))
            getattr(dut, f"{channel}_req_valid_i").value = int(entry is not None)
            getattr(dut, f"{channel}_req_tag_i").value = entry["tag"] if entry else self.rng.randrange(2)
        src = issued.get("src", (None, self.rng.randrange(64)))[1]
        dst = issued.get("dst", (None, self.rng.randrange(64)))[1]
        mac = issued.get("mac", (None, (self.rng.randrange(64), self.rng.randrange(64))))[1]
        dut.src_req_src_i.value = src
        dut.dst_req_dst_i.value = dst
        dut.mac_req_src_i.value = mac[0]
        dut.mac_req_dst_i.value = mac[1]


async def setup(dut, seed, sets=(0, 5), full_sets=()):
    bench = ScaleBench(dut, seed)
    await bench.start()
    for set_index in sets:
        await bench.write_table(set_index, full=set_index in full_sets)
    return bench


def ops_of(bench):
    return [BOP_EXT_QP, BOP_EXT_PQ, BOP_TQ] + ([BOP_LIFT] if bench.has_rescale else [])


# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------

@cocotb.test()
async def test_each_op(dut):
    """Every operation on two sets, one loaded from a whole table, with the constants of each request checked."""
    bench = await setup(dut, seed=11, sets=(2, 6), full_sets=(6,))
    for _ in range(3):
        for op in ops_of(bench):
            for set_index in (2, 6):
                ctx = bench.rng.randrange(8)
                uop = bench.random_uop(op, set_index, ctx)
                if op == BOP_EXT_QP:
                    await bench.write_conv(ctx, uop["level"], uop["p_count"])
                await bench.send([uop])
                await bench.wait_done()
    assert bench.checked["mac"] > 0 and bench.checked["src"] > 0 and bench.checked["dst"] > 0
    dut._log.info(f"answers checked: {bench.checked}")


@cocotb.test()
async def test_largest_shapes(dut):
    """Matrices at the largest shapes of the build: Q + k equal to the primes per set."""
    bench = await setup(dut, seed=22, sets=(1,))
    limbs = bench.limbs
    shapes = [(limbs // 2, limbs // 2, limbs // 2), (limbs - 1, 1, limbs - 1), (1, limbs - 1, 1),
              (limbs // 2 + 1, limbs // 2 - 1, limbs // 2)]
    for shape in shapes:
        for op in ops_of(bench):
            if op == BOP_LIFT and shape[2] < 2:
                continue
            uop = bench.random_uop(op, 1, 4, shape=shape)
            if op == BOP_EXT_QP:
                await bench.write_conv(4, uop["level"], uop["p_count"])
            await bench.send([uop])
            await bench.wait_done()


@cocotb.test()
async def test_conv_slots(dut):
    """Each context reads its own slot; a later fetch replaces it; a basis load leaves slots alone."""
    bench = await setup(dut, seed=33, sets=(3,))
    shapes = {}
    for ctx in range(8):
        q_count = bench.rng.randrange(2, bench.limbs)
        p_count = bench.rng.randrange(1, bench.limbs - q_count + 1)
        shapes[ctx] = (q_count, p_count, bench.rng.randrange(1, q_count + 1))
        await bench.write_conv(ctx, shapes[ctx][2], p_count)
    # table words with the same indices as the slot words must not reach the slots
    await bench.write_table(3, full=True)
    uops = [bench.random_uop(BOP_EXT_QP, 3, ctx, shape=shapes[ctx]) for ctx in bench.rng.sample(range(8), 8)]
    await bench.send(uops, gap=0.0)
    await bench.wait_done()
    shapes[5] = (bench.limbs - 2, 2, bench.limbs - 3)
    await bench.write_conv(5, shapes[5][2], 2)
    await bench.send([bench.random_uop(BOP_EXT_QP, 3, 5, shape=shapes[5])])
    await bench.wait_done()


@cocotb.test()
async def test_resident_sets(dut):
    """All eight sets stay resident; passes alternate between them without a reload."""
    bench = await setup(dut, seed=44, sets=range(8))
    uops = []
    for _ in range(16):
        op = bench.rng.choice([BOP_EXT_PQ, BOP_TQ] + ([BOP_LIFT] if bench.has_rescale else []))
        uops.append(bench.random_uop(op, bench.rng.randrange(8), bench.rng.randrange(8)))
    bench.ready_probability = 1.0
    bench.request_probability = 1.0
    await bench.send(uops, gap=0.0)
    await bench.wait_done()


@cocotb.test()
async def test_two_passes_in_flight(dut):
    """A pass is handed over while the one before it still asks for constants; the requests of both are
    interleaved on every channel and each is answered from the selection of its own tag."""
    bench = await setup(dut, seed=45, sets=(2, 5))
    bench.ready_probability = 1.0
    bench.request_probability = 0.5
    uops = []
    for index in range(24):
        ctx = bench.rng.randrange(8)
        if index % 6 == 5:
            uops.append(bench.random_uop(BOP_NOP, 0, ctx))
            continue
        op = bench.rng.choice([BOP_EXT_PQ, BOP_TQ, BOP_IP] + ([BOP_LIFT] if bench.has_rescale else []))
        uops.append(bench.random_uop(op, bench.rng.choice((2, 5)), ctx))
    await bench.send(uops, gap=0.0)
    await bench.wait_done()
    dut._log.info(f"{bench.overlapped} passes handed over while another was in flight, answers {bench.checked}")
    assert bench.overlapped >= 8, f"only {bench.overlapped} passes overlapped"


@cocotb.test()
async def test_nop_skip_order(dut):
    """NOP and skipped micro-operations complete in order with the passes around them, and errors pass through."""
    bench = await setup(dut, seed=55, sets=(0,))
    bench.err_probability = 0.4
    uops = []
    for _ in range(40):
        choice = bench.rng.random()
        ctx = bench.rng.randrange(8)
        if choice < 0.3:
            uops.append(bench.random_uop(BOP_NOP, 0, ctx))
        elif choice < 0.6:
            op = bench.rng.choice(ops_of(bench))
            uops.append(bench.random_uop(op, 0, ctx, skip=1))
        else:
            op = bench.rng.choice([BOP_EXT_PQ, BOP_TQ])
            uop = bench.random_uop(op, 0, ctx)
            uop["q_count"] = min(uop["q_count"], 4)
            uop["level"] = uop["q_count"] if op == BOP_TQ else min(uop["level"], uop["q_count"])
            uop["p_count"] = min(uop["p_count"], 3)
            uops.append(uop)
    await bench.send(uops, gap=0.1)
    await bench.wait_done()
    assert bench.errors, "no error was forwarded"
    # NOPs back to back complete one per cycle
    start = len(bench.dones)
    await bench.send([bench.random_uop(BOP_NOP, 0, ctx) for ctx in range(8)], gap=0.0)
    await bench.wait_done()
    assert bench.dones[start:] == list(range(8))


@cocotb.test()
async def test_lookup(dut):
    """Lane-step lookups of [P^-1 R]_{q_i} and [q_m^-1 R]_{q_i} return two cycles later, back to back."""
    bench = await setup(dut, seed=66, sets=(0, 4, 7))
    limbs = bench.limbs
    mask = (1 << bench.word_bits) - 1
    indices = [TBL_MD_PINV + i for i in range(limbs)]
    if bench.has_rescale:
        indices += [TBL_RS_QINV + m * (m - 1) // 2 + i for m in range(1, limbs) for i in range(m)]
    requests = [(s, index) for s in (0, 4, 7) for index in indices]
    bench.rng.shuffle(requests)
    dut = bench.dut
    pipe = []
    while requests or pipe:
        issued = None
        if requests and bench.rng.random() < 0.8:
            issued = requests.pop()
        dut.lookup_valid_i.value = int(issued is not None)
        dut.lookup_set_i.value = issued[0] if issued else bench.rng.randrange(8)
        dut.lookup_index_i.value = issued[1] if issued else bench.rng.randrange(TBL_WORDS)
        pipe.append(issued)
        await FallingEdge(dut.clk_i)
        if len(pipe) == 2:
            done = pipe.pop(0)
            if done is not None:
                want = bench.tables[done[0]][done[1]] & mask
                got = val(dut.lookup_data_o)
                assert got == want, f"lookup set {done[0]} index {done[1]}: {got:#x}, expected {want:#x}"
                bench.checked["lookup"] += 1
        if not requests and not any(pipe):
            pipe.clear()
    dut.lookup_valid_i.value = 0
    dut._log.info(f"{bench.checked['lookup']} lookups checked")


@cocotb.test()
async def test_digit(dut):
    """ModUp of a digit at the start, middle and end of the level and cut short: constants from the slot, the
    set's rho, and target primes that skip the digit and step to the P primes."""
    bench = await setup(dut, seed=77, sets=(1, 6), full_sets=(6,))
    limbs = bench.limbs
    level, q_count, p_count = limbs // 2, limbs // 2 + 2, limbs // 2 - 2
    cases = [(0, 3), (level // 2 - 1, 3), (level - 3, 3), (level - 1, 1), (0, level), (2, 1)]
    for set_index in (1, 6):
        for first, count in cases:
            ctx = bench.rng.randrange(8)
            uop = bench.random_uop(BOP_DIGIT, set_index, ctx, shape=(q_count, p_count, level))
            uop["first"], uop["count"] = first, count
            await bench.write_conv(ctx, count, level + p_count - count, slot=uop["slot"] % 2)
            await bench.send([uop])
            await bench.wait_done()
    # random shapes, including a level below the set's Q primes
    for _ in range(6):
        ctx = bench.rng.randrange(8)
        uop = bench.random_uop(BOP_DIGIT, 1, ctx)
        await bench.write_conv(ctx, uop["count"], uop["level"] + uop["p_count"] - uop["count"], slot=uop["slot"] % 2)
        await bench.send([uop])
        await bench.wait_done()
    dut._log.info(f"answers checked: {bench.checked}")


@cocotb.test()
async def test_digit_slots(dut):
    """Each context holds two digit tables: the constants of the next digit are written into one slot while a
    pass reads the other, and every answer comes from the slot of its own pass."""
    bench = await setup(dut, seed=78, sets=(4,))
    limbs = bench.limbs
    level, q_count, p_count = limbs // 2, limbs // 2 + 2, limbs // 2 - 2
    bench.request_probability = 0.05
    ctx = 5
    alpha = max(1, level // 3)
    digits = [(first, min(alpha, level - first)) for first in range(0, level, alpha)] * 2
    first, count = digits[0]
    await bench.write_conv(ctx, count, level + p_count - count, slot=0)
    overlapped = 0
    for j, (first, count) in enumerate(digits):
        uop = bench.random_uop(BOP_DIGIT, 4, ctx, shape=(q_count, p_count, level))
        uop["first"], uop["count"], uop["slot"] = first, count, j % 2
        sender = cocotb.start_soon(bench.send([uop], gap=0.0))
        while not bench.active:
            await FallingEdge(dut.clk_i)
        if j + 1 < len(digits):
            following = digits[j + 1][1]
            await bench.write_conv(ctx, following, level + p_count - following, slot=(j + 1) % 2)
            overlapped += int(bool(bench.active))
        await sender
        await bench.wait_done()
    dut._log.info(f"{overlapped} of {len(digits) - 1} digit tables written while the digit before them ran")
    assert overlapped >= len(digits) // 2, "the writes did not overlap the passes"


@cocotb.test()
async def test_inner_product_credits(dut):
    """Inner products ask for target constants only (the prime of the limb and R^2 mod p); each one, run or
    skipped, returns a credit of its digit count with its done, and no other operation does."""
    bench = await setup(dut, seed=88, sets=(0, 3))
    bench.err_probability = 0.2
    uops = []
    for _ in range(30):
        choice = bench.rng.random()
        ctx = bench.rng.randrange(8)
        set_index = bench.rng.choice((0, 3))
        if choice < 0.45:
            uops.append(bench.random_uop(BOP_IP, set_index, ctx))
        elif choice < 0.7:
            uops.append(bench.random_uop(BOP_IP, set_index, ctx, skip=1))
        elif choice < 0.8:
            uops.append(bench.random_uop(BOP_NOP, set_index, ctx))
        elif choice < 0.9:
            uops.append(bench.random_uop(bench.rng.choice((BOP_EXT_PQ, BOP_DIGIT)), set_index, ctx, skip=1))
        else:
            uop = bench.random_uop(BOP_EXT_PQ, set_index, ctx)
            uop["q_count"] = min(uop["q_count"], 4)
            uop["level"] = min(uop["level"], uop["q_count"])
            uop["p_count"] = min(uop["p_count"], 3)
            uops.append(uop)
    await bench.send(uops, gap=0.1)
    await bench.wait_done()
    assert bench.credits, "no credit"
    assert bench.checked["dst"] > 0
    # skipped inner products back to back give one credit per cycle
    start = len(bench.credits)
    await bench.send([bench.random_uop(BOP_IP, 0, ctx, skip=1) for ctx in range(8)], gap=0.0)
    await bench.wait_done()
    assert [ctx for ctx, _ in bench.credits[start:]] == list(range(8))


@cocotb.test()
async def test_integer_ops(dut):
    """Each integer mode on two sets, one loaded from a whole table, at random shapes and at the largest:
    pass fields, then every source, target (channel included) and matrix answer against the words written."""
    bench = await setup(dut, seed=91, sets=(2, 7), full_sets=(7,))
    limbs = bench.limbs
    half = (limbs + 1) // 2
    # l + k_a = primes per set, with (k_a + 1) l at its largest, and the other extremes
    largest = [(half, 0, limbs - half, half), (limbs - 2, 0, 2, limbs - 2), (1, 0, limbs - 1, 1),
               (2, limbs - 4, 2, 1), (limbs // 2 - 1, 1, limbs // 2, limbs // 2 - 1)]
    for op in INT_OPS:
        for shape in largest + [None] * 3:
            for set_index in (2, 7):
                uop = bench.int_uop(op, set_index, bench.rng.randrange(8), shape=shape)
                await bench.write_int_conv(uop)
                await bench.send([uop])
                await bench.wait_done()
    assert bench.checked["mac"] > 0 and bench.checked["src"] > 0 and bench.checked["dst"] > 0
    dut._log.info(f"answers checked: {bench.checked}")


@cocotb.test()
async def test_integer_slots(dut):
    """tqscale int in one context: the fast floor reads slot 0 and Shenoy-Kumaresan slot 1, written one after
    the other and run back to back; a modup int table then replaces slot 0 while Shenoy-Kumaresan reads
    slot 1."""
    bench = await setup(dut, seed=92, sets=(4,))
    limbs = bench.limbs
    bench.request_probability = 0.3
    bench.ready_probability = 1.0
    overlapped = 0
    for trial in range(4):
        ctx = bench.rng.randrange(8)
        q_count = bench.rng.randrange(limbs // 4, limbs - 2)
        a_count = bench.rng.randrange(2, limbs - q_count + 1)
        shape = (q_count, 0, a_count, q_count)
        floor = bench.int_uop(BOP_IFLOOR, 4, ctx, shape=shape)
        sk = bench.int_uop(BOP_ISK, 4, ctx, shape=shape)
        await bench.write_int_conv(floor)
        await bench.write_int_conv(sk)
        await bench.send([floor, sk], gap=0.0)
        await bench.wait_done()

        # the next command's lift table goes to slot 0 while slot 1 is read
        lift = bench.int_uop(BOP_ILIFT, 4, ctx, shape=(q_count, 0, a_count, bench.rng.randrange(1, q_count + 1)))
        sk = bench.int_uop(BOP_ISK, 4, ctx, shape=shape)
        bench.request_probability = 0.02
        sender = cocotb.start_soon(bench.send([sk], gap=0.0))
        while not bench.active:
            await FallingEdge(dut.clk_i)
        await bench.write_int_conv(lift)
        overlapped += int(bool(bench.active))
        await sender
        await bench.wait_done()
        bench.request_probability = 0.3
        await bench.send([lift])
        await bench.wait_done()
    dut._log.info(f"{overlapped} of 4 slot 0 tables written while Shenoy-Kumaresan ran, answers {bench.checked}")
    assert overlapped >= 2, "the slot 0 writes did not overlap the Shenoy-Kumaresan passes"


@cocotb.test()
async def test_integer_beside_hps(dut):
    """HPS passes and integer passes in flight together, on two sets and eight contexts, each context with
    its own tables in both slots; every answer comes from the selection of its own pass."""
    bench = await setup(dut, seed=93, sets=(1, 6))
    limbs = bench.limbs
    bench.ready_probability = 1.0
    bench.request_probability = 0.5
    plans = {}
    for ctx in range(8):
        set_index = bench.rng.choice((1, 6))
        kind = ctx % 4
        if kind == 0:
            uop = bench.random_uop(BOP_EXT_QP, set_index, ctx)
            await bench.write_conv(ctx, uop["level"], uop["p_count"])
            plans[ctx] = [uop]
        elif kind == 1:
            plans[ctx] = [bench.random_uop(bench.rng.choice((BOP_EXT_PQ, BOP_TQ, BOP_IP)), set_index, ctx)]
        elif kind == 2:
            uop = bench.int_uop(BOP_ILIFT, set_index, ctx)
            await bench.write_int_conv(uop)
            plans[ctx] = [uop]
        else:
            floor = bench.int_uop(BOP_IFLOOR, set_index, ctx)
            sk = dict(floor, op=BOP_ISK, slot=1)
            await bench.write_int_conv(floor)
            await bench.write_int_conv(sk)
            plans[ctx] = [floor, sk]
    uops = []
    for _ in range(4):
        for ctx in bench.rng.sample(range(8), 8):
            uops += [dict(uop) for uop in plans[ctx]]
    await bench.send(uops, gap=0.0)
    await bench.wait_done()
    dut._log.info(f"{bench.overlapped} passes handed over while another was in flight, answers {bench.checked}")
    assert bench.overlapped >= 8, f"only {bench.overlapped} passes overlapped"


def ext_cases(limbs):
    """(primes, sources, targets, name) of extensions in the two uses of key decomposition and at the build's
    limits: a digit to the T primes, the T primes to a P group and to a Q run, one prime each way, and a
    matrix of limbs / 2 x limbs / 2 words."""
    half = limbs // 2
    quarter = limbs // 4
    q_count, p_count, a_count = half, quarter, limbs - half - quarter
    aux = q_count + p_count
    return [
        ((q_count, p_count, a_count), (2, 3), (aux, a_count), "digit to T"),
        ((q_count, p_count, a_count), (0, q_count), (aux, a_count), "whole level to T"),
        ((q_count, p_count, a_count), (aux, a_count), (q_count, p_count), "T to the P primes"),
        ((q_count, p_count, a_count), (aux, 2), (q_count + 1, p_count - 1), "T to a P group"),
        ((q_count, p_count, a_count), (aux, a_count), (quarter, half - quarter), "T to a Q run"),
        ((q_count, p_count, a_count), (aux + a_count - 1, 1), (0, 1), "one T prime to one Q prime"),
        ((q_count, p_count, a_count), (q_count - 1, 1), (aux + a_count - 1, 1), "one Q prime to one T prime"),
        ((limbs - 2, 1, 1), (0, limbs - 2), (limbs - 1, 1), "digit of limbs - 2 primes to one T prime"),
        ((limbs - 2, 1, 1), (limbs - 1, 1), (0, limbs - 2), "one T prime to limbs - 2 Q primes"),
        ((1, 1, limbs - 2), (2, limbs - 2), (1, 1), "limbs - 2 T primes to one P prime"),
        ((half - 1, 1, half), (half, half), (0, half), "T of limbs / 2 to Q and P primes"),
    ]


@cocotb.test()
async def test_extension(dut):
    """BOP_EXT from a run of Q or T primes to a run of T, P or Q primes: pass fields, the slot's y multipliers,
    corrections and matrix, and the set's primes and rho of auxiliary sources, on two sets, one loaded from a
    whole table, in both slots."""
    bench = await setup(dut, seed=95, sets=(3, 5), full_sets=(5,))
    limbs = bench.limbs
    cases = ext_cases(limbs)
    for _ in range(6):
        q_count = bench.rng.randrange(1, limbs - 1)
        p_count = bench.rng.randrange(1, limbs - q_count)
        a_count = bench.rng.randrange(1, limbs - q_count - p_count + 1)
        total = q_count + p_count + a_count
        split = bench.rng.randrange(1, total)
        left = (bench.rng.randrange(split), None)
        left = (left[0], bench.rng.randrange(1, split - left[0] + 1))
        right = bench.rng.randrange(split, total)
        right = (right, bench.rng.randrange(1, total - right + 1))
        runs = (left, right) if bench.rng.randrange(2) else (right, left)
        cases.append(((q_count, p_count, a_count), runs[0], runs[1], "random"))
    for primes, sources, targets, name in cases:
        for set_index in (3, 5):
            ctx = bench.rng.randrange(8)
            uop = bench.ext_uop(set_index, ctx, primes, sources, targets)
            await bench.write_conv(ctx, sources[1], targets[1], slot=uop["slot"] % 2)
            await bench.send([uop])
            await bench.wait_done()
        dut._log.info(f"EXT {name}: primes {primes}, sources {sources}, targets {targets}")
    assert not bench.credits, "an extension returned a credit"
    dut._log.info(f"answers checked: {bench.checked}")


@cocotb.test()
async def test_extension_slots(dut):
    """Key decomposition in one context: the digit table in one slot and the group table in the other, the
    extensions of both back to back, then one slot rewritten while the other is read, and skipped extensions
    in order with them."""
    bench = await setup(dut, seed=96, sets=(6,))
    limbs = bench.limbs
    q_count, p_count = limbs // 2, limbs // 4
    a_count = limbs - q_count - p_count
    aux = q_count + p_count
    primes = (q_count, p_count, a_count)
    bench.ready_probability = 1.0
    ctx = 3
    digit = bench.ext_uop(6, ctx, primes, (1, 3), (aux, a_count), slot=0)
    group = bench.ext_uop(6, ctx, primes, (aux, a_count), (q_count, p_count), slot=1)
    await bench.write_conv(ctx, 3, a_count, slot=0)
    await bench.write_conv(ctx, a_count, p_count, slot=1)
    skipped = bench.ext_uop(6, ctx, primes, (0, 2), (aux, 1), skip=1)
    await bench.send([digit, group, skipped, dict(group), dict(digit)], gap=0.0)
    await bench.wait_done()
    overlapped = 0
    for trial in range(4):
        bench.request_probability = 0.03
        reading = trial % 2
        uop = group if reading else digit
        sender = cocotb.start_soon(bench.send([dict(uop)], gap=0.0))
        while not bench.active:
            await FallingEdge(dut.clk_i)
        if reading:
            await bench.write_conv(ctx, 3, a_count, slot=0)
        else:
            await bench.write_conv(ctx, a_count, p_count, slot=1)
        overlapped += int(bool(bench.active))
        await sender
        await bench.wait_done()
    bench.request_probability = 0.7
    await bench.send([dict(digit), dict(group)], gap=0.0)
    await bench.wait_done()
    dut._log.info(f"{overlapped} of 4 tables written while the other slot was read, answers {bench.checked}")
    assert overlapped >= 2, "the slot writes did not overlap the passes"
    assert not bench.credits


@cocotb.test()
async def test_paired_inner_product(dut):
    """Inner products with both halves in one window: the pair flag reaches the pass, the target constants are
    those of the limb, and each one, run or skipped, returns 2 count limb-digits with its done; unpaired inner
    products beside them still return count. Counts from 1 to the largest group, windows up to 254."""
    bench = await setup(dut, seed=97, sets=(0, 2))
    bench.err_probability = 0.1
    group = bench.limbs // 4
    uops = []
    for count in (1, group):
        for skip in (0, 1):
            uops.append(bench.paired_ip_uop(0, bench.rng.randrange(8), count=count, window=2 * count, slot=0,
                                            skip=skip))
            uops.append(bench.paired_ip_uop(2, bench.rng.randrange(8), count=count, window=254, slot=252,
                                            skip=skip))
    for _ in range(30):
        choice = bench.rng.random()
        ctx = bench.rng.randrange(8)
        set_index = bench.rng.choice((0, 2))
        if choice < 0.4:
            uops.append(bench.paired_ip_uop(set_index, ctx))
        elif choice < 0.6:
            uops.append(bench.paired_ip_uop(set_index, ctx, skip=1))
        elif choice < 0.75:
            uops.append(bench.random_uop(BOP_IP, set_index, ctx, skip=bench.rng.randrange(2)))
        elif choice < 0.85:
            uops.append(bench.random_uop(BOP_NOP, set_index, ctx))
        else:
            limbs = bench.limbs
            uops.append(bench.ext_uop(set_index, ctx, (limbs // 2, limbs // 4, limbs // 4), (0, 2),
                                      (limbs // 2, 2), skip=1))
    await bench.send(uops, gap=0.1)
    await bench.wait_done()
    paired = sum(1 for uop in uops if uop["op"] == BOP_IP and uop["pair"])
    assert paired >= 12 and bench.checked["dst"] > 0
    largest = max(count for _, count in bench.credits)
    dut._log.info(f"{len(bench.credits)} credits, {paired} paired inner products, largest credit {largest}")
    assert largest == 2 * group
    # skipped paired inner products back to back give one credit per cycle
    start = len(bench.credits)
    await bench.send([bench.paired_ip_uop(0, ctx, count=group, skip=1) for ctx in range(8)], gap=0.0)
    await bench.wait_done()
    assert bench.credits[start:] == [(ctx, 2 * group) for ctx in range(8)]


def lift_ranges(level):
    """(tgt_first, tgt_count, name) of lifts onto part of the primes below level - 1, which must be 3 or more."""
    below = level - 1
    middle = below // 2
    return [(0, 3, "start"), (middle - 1, 3, "middle"), (below - 3, 3, "end"), (0, 1, "first prime alone"),
            (middle, 1, "one prime in the middle"), (below - 1, 1, "last prime alone"),
            (0, below, "every prime"), (1, below - 1, "all but the first")]


@cocotb.test()
async def test_lift_range(dut):
    """BOP_LIFT onto target ranges at the start, middle and end of the primes below its source, one target, and
    every target, at three levels, one by one and then back to back with full lifts: pass fields, the source
    prime, and the prime, qinv and R^2 of each target's own prime index. tgt_count 0 gives the full lift."""
    bench = await setup(dut, seed=98, sets=(2, 7), full_sets=(7,))
    if not bench.has_rescale:
        dut._log.info("the build has no rescale, so BOP_LIFT is not built and the case has nothing to run")
        return
    limbs = bench.limbs
    shapes = [(limbs - 1, 1, limbs - 1), (limbs // 2 + 1, limbs // 2 - 1, limbs // 2), (5, 2, 4)]
    uops = []
    for shape in shapes:
        for first, count, name in lift_ranges(shape[2]):
            assert first >= 0 and count >= 1 and first + count <= shape[2] - 1, name
            for set_index in (2, 7):
                uop = bench.lift_uop(set_index, bench.rng.randrange(8), shape, (first, count))
                await bench.send([uop])
                await bench.wait_done()
                uops.append(uop)
            dut._log.info(f"LIFT {name}: level {shape[2]}, targets {first} to {first + count - 1}")
        for set_index in (2, 7):
            uop = bench.lift_uop(set_index, bench.rng.randrange(8), shape)
            await bench.send([uop])
            await bench.wait_done()
            uops.append(uop)
    # two passes in flight with different target ranges, full lifts among them
    bench.ready_probability = 1.0
    bench.request_probability = 0.5
    bench.rng.shuffle(uops)
    before = bench.overlapped
    await bench.send([dict(uop) for uop in uops], gap=0.0)
    await bench.wait_done()
    dut._log.info(f"{bench.overlapped - before} lifts handed over while another was in flight, "
                  f"answers {bench.checked}")
    assert bench.overlapped - before >= len(uops) // 4, "the lifts did not overlap"
