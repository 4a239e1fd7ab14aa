# =============================================================================
# csr_env.py : rp_csr test environment, table memory and monitors
# =============================================================================

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

# -----------------------------------------------------------------------------
# Register map and builds (from the interface specification)
# -----------------------------------------------------------------------------

REG = {
    "ID": 0x000,
    "VERSION": 0x004,
    "BUILD": 0x008,
    "GEOMETRY": 0x00C,
    "CTRL": 0x010,
    "STATUS": 0x014,
    "CMD_BASE_LO": 0x018,
    "CMD_BASE_HI": 0x01C,
    "CMD_SIZE": 0x020,
    "CMD_PROD": 0x024,
    "RETIRED": 0x028,
    "FETCH_ERR_INDEX": 0x02C,
    "CPL_BASE_LO": 0x030,
    "CPL_BASE_HI": 0x034,
    "IRQ_STATUS": 0x040,
    "IRQ_ENABLE": 0x044,
    "IRQ_THRESH": 0x048,
    "ECC_CORR": 0x050,
    "ECC_UNCORR": 0x054,
    "ECC_INJECT": 0x058,
    "TIME_LO": 0x060,
    "TIME_HI": 0x064,
    "PERF_CTRL": 0x068,
    "PERF_CYCLES_LO": 0x070,
    "PERF_CYCLES_HI": 0x074,
    "PERF_LANE_BUSY_LO": 0x078,
    "PERF_LANE_BUSY_HI": 0x07C,
    "PERF_BFLY_LO": 0x080,
    "PERF_BFLY_HI": 0x084,
    "PERF_NTT_BUSY_LO": 0x088,
    "PERF_NTT_BUSY_HI": 0x08C,
    "PERF_EW_BUSY_LO": 0x090,
    "PERF_EW_BUSY_HI": 0x094,
    "PERF_DMA_CT_BUSY_LO": 0x098,
    "PERF_DMA_CT_BUSY_HI": 0x09C,
    "PERF_DMA_KEY_BUSY_LO": 0x0A0,
    "PERF_DMA_KEY_BUSY_HI": 0x0A4,
    "PERF_BCONV_BUSY_LO": 0x0A8,
    "PERF_BCONV_BUSY_HI": 0x0AC,
    "PERF_AUTO_BUSY_LO": 0x0B0,
    "PERF_AUTO_BUSY_HI": 0x0B4,
    "PERF_PRNG_BUSY_LO": 0x0B8,
    "PERF_PRNG_BUSY_HI": 0x0BC,
    "SET_VALID": 0x0C0,
    "TILE": 0x100,
    "LINK_CTRL": 0x104,
    "LINK_STATUS": 0x108,
    "SEQ_BASE": 0x10C,
    "SEQ_NEXT": 0x110,
    "HALT_AT": 0x114,
    "PERF_LINK_BUSY_LO": 0x118,
    "PERF_LINK_BUSY_HI": 0x11C,
}
for _s in range(8):
    REG[f"SET_INFO{_s}"] = 0x0E0 + 4 * _s

ID_VALUE = 0x52504648
VERSION_VALUE = 0x00010300

CONFIGS = {
    0: dict(name="W64 full", word_bits=64, lanes=64, banks=64, rows=8192, log_n_max=16, limbs=64, sets=8, rescale=1),
    1: dict(name="W32 full", word_bits=32, lanes=128, banks=64, rows=8192, log_n_max=16, limbs=64, sets=8, rescale=0),
    2: dict(name="W64 layout", word_bits=64, lanes=8, banks=8, rows=2048, log_n_max=12, limbs=16, sets=8, rescale=1),
    3: dict(name="W32 layout", word_bits=32, lanes=8, banks=4, rows=4096, log_n_max=12, limbs=16, sets=8, rescale=0),
}

ERR_MEM = 1
ERR_INV = 3

IRQ_THRESHOLD, IRQ_ERROR, IRQ_DRAINED, IRQ_LINK = 1, 2, 4, 8
CTRL_HALT_AT = 8
LINK_UP, LINK_DOWN, LINK_PROTOCOL = 1, 2, 4

CSR_BASIS = 0
CSR_CONV = 1
CSR_DIGIT = 2

TBL_WORDS = 8192
TBL_BEATS = 1024
SET_INFO_BITS = 143
PART_FIELDS = ["tiles", "own_q_first", "own_q_count", "own_p_first", "own_p_count", "q_share_max", "p_share_max"]
PERIOD_NS = 10

INPUTS = [
    "csr_awaddr", "csr_awprot", "csr_awvalid", "csr_wdata", "csr_wstrb", "csr_wvalid", "csr_bready",
    "csr_araddr", "csr_arprot", "csr_arvalid", "csr_rready",
    "st_retired", "st_retire_pulse", "st_retire_error", "st_fetch_error", "st_fetch_err_index", "st_idle",
    "st_drained", "st_in_flight",
    "uop_valid", "uop_ctx", "uop_skip", "uop_set", "uop_addr", "uop_op", "uop_words", "uop_size", "uop_targets", "uop_slot",
    "tbl_rsp_ready", "tbl_rsp_data_valid", "tbl_rsp_data", "tbl_rsp_last", "tbl_rsp_err",
    "inj_done",
    "perf_lane_busy", "perf_lane_bfly", "perf_ntt_busy", "perf_ew_busy", "perf_dma_ct_busy",
    "perf_dma_key_busy", "perf_bconv_busy", "perf_auto_busy", "perf_prng_busy", "perf_link_busy", "perf_ecc_corr",
    "perf_ecc_uncorr",
    "link_up", "link_down", "link_protocol", "link_busy", "seq_next",
]

PERF_INPUTS = ["perf_lane_busy", "perf_lane_bfly", "perf_ntt_busy", "perf_ew_busy", "perf_dma_ct_busy",
               "perf_dma_key_busy", "perf_bconv_busy", "perf_auto_busy", "perf_prng_busy", "perf_link_busy"]
PERF_REGS = ["PERF_LANE_BUSY", "PERF_BFLY", "PERF_NTT_BUSY", "PERF_EW_BUSY", "PERF_DMA_CT_BUSY",
             "PERF_DMA_KEY_BUSY", "PERF_BCONV_BUSY", "PERF_AUTO_BUSY", "PERF_PRNG_BUSY", "PERF_LINK_BUSY"]


def val(signal):
    value = signal.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def build_value(cfg):
    return (cfg["word_bits"] | cfg["lanes"] << 8 | cfg["banks"] << 16 | cfg["log_n_max"] << 24
            | cfg["rescale"] << 31)


def geometry_value(cfg):
    return cfg["rows"] | cfg["limbs"] << 16 | cfg["sets"] << 24


# -----------------------------------------------------------------------------
# Parameter-set tables
# -----------------------------------------------------------------------------

def make_table(rng, log_n, q_count, p_count, a_count=0, t=None, header_extra=0):
    """Random table words with the given header; words 0 and 1 are set, and word 2 names 0 or 1 tiles."""
    words = [rng.getrandbits(64) for _ in range(TBL_WORDS)]
    words[0] = ((log_n & 0x1F) | (q_count & 0xFF) << 8 | (p_count & 0xFF) << 16 | (a_count & 0xFF) << 24
                | header_extra)
    words[1] = rng.getrandbits(64) if t is None else t
    words[2] = words[2] & ~0x7F | rng.randint(0, 1)
    return words


def set_shares(words, tiles, q_firsts, p_firsts, q_max, p_max, extra=0):
    """Word 2 and the share bytes of words 8 to 23 of a partitioned table."""
    words[2] = (tiles & 0x7F) | (q_max & 0xFF) << 8 | (p_max & 0xFF) << 16 | extra
    q_bytes = bytes(q_firsts[:64]) + bytes(64 - len(q_firsts[:64]))
    p_bytes = bytes(p_firsts[:64]) + bytes(64 - len(p_firsts[:64]))
    for k in range(8):
        words[8 + k] = int.from_bytes(q_bytes[8 * k:8 * k + 8], "little")
        words[16 + k] = int.from_bytes(p_bytes[8 * k:8 * k + 8], "little")
    return words


def expected_part(words, tile, tile_count):
    """Partition fields of a table on one tile, or None when its checks fail (specification rules)."""
    q_count, p_count = words[0] >> 8 & 0xFF, words[0] >> 16 & 0xFF
    tiles, q_max, p_max = words[2] & 0x7F, words[2] >> 8 & 0xFF, words[2] >> 16 & 0xFF
    if tiles <= 1:
        return dict(tiles=1, own_q_first=0, own_q_count=q_count, own_p_first=0, own_p_count=p_count,
                    q_share_max=q_count, p_share_max=p_count)
    q_bytes = b"".join(words[8 + k].to_bytes(8, "little") for k in range(8))
    p_bytes = b"".join(words[16 + k].to_bytes(8, "little") for k in range(8))
    if tiles != min(tile_count, 64) or tile >= tiles or tiles > 64:
        return None
    last = tile == tiles - 1
    q_first, p_first = q_bytes[tile], p_bytes[tile]
    q_end = q_count if last else q_bytes[tile + 1]
    p_end = p_count if last else p_bytes[tile + 1]
    if tile == 0 and (q_first != 0 or p_first != 0):
        return None
    if not (q_first <= q_end <= q_count and p_first <= p_end <= p_count):
        return None
    if not (q_end - q_first <= q_max <= q_count and p_end - p_first <= p_max <= p_count):
        return None
    return dict(tiles=tiles, own_q_first=q_first, own_q_count=q_end - q_first, own_p_first=p_first,
                own_p_count=p_end - p_first, q_share_max=q_max, p_share_max=p_max)


def good_header(rng, cfg):
    log_n = rng.randint(10, cfg["log_n_max"])
    q_count = rng.randint(1, cfg["limbs"])
    p_count = rng.randint(0, cfg["limbs"] - q_count)
    a_count = rng.choice([0, rng.randint(2, cfg["limbs"] - q_count - p_count)]) if q_count + p_count + 2 <= cfg["limbs"] else 0
    return log_n, q_count, p_count, a_count


# -----------------------------------------------------------------------------
# Table read channel model
# -----------------------------------------------------------------------------

class TableMemory:
    """Answers tbl_rd requests from tables placed at byte addresses.

    Beats return in request order after a random latency, with random gaps.
    A beat whose address is in err_beats comes back with err and junk data.
    """

    def __init__(self, env, rng, latency=(4, 40), ready_prob=0.7, gap_prob=0.2):
        self.env = env
        self.dut = env.dut
        self.rng = rng
        self.latency = latency
        self.ready_prob = ready_prob
        self.gap_prob = gap_prob
        self.tables = {}
        self.err_beats = set()
        self.requests = []
        self.beats = deque()
        self.delivered = 0
        self.max_outstanding_requests = 0
        self.outstanding_requests = 0
        self.violations = []
        self.task = cocotb.start_soon(self.run())

    def place(self, addr, words):
        self.tables[addr] = words

    def word_at(self, byte_addr):
        for base, words in self.tables.items():
            if base <= byte_addr < base + 8 * len(words):
                return words[(byte_addr - base) // 8]
        return (byte_addr * 0x9E3779B97F4A7C15) & (2**64 - 1)

    def beat_data(self, byte_addr):
        data = 0
        for k in range(8):
            data |= self.word_at(byte_addr + 8 * k) << (64 * k)
        return data

    def flush(self):
        self.beats.clear()
        self.outstanding_requests = 0

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not dut.rst_n.value:
                self.flush()
                dut.tbl_rsp_ready.value = 0
                dut.tbl_rsp_data_valid.value = 0
                continue

            # request channel: a transfer happens at the next rising edge
            ready = self.rng.random() < self.ready_prob
            dut.tbl_rsp_ready.value = int(ready)
            if ready and val(dut.tbl_req_valid):
                addr = val(dut.tbl_req_addr)
                beats = val(dut.tbl_req_beats)
                self.requests.append((self.env.cycle, addr, beats))
                if addr % 64 or not 1 <= beats <= 16 or (addr % 4096) + 64 * beats > 4096:
                    self.violations.append(f"bad request addr {addr:#x} beats {beats}")
                due = self.env.cycle + self.rng.randint(*self.latency)
                for k in range(beats):
                    self.beats.append((due, addr + 64 * k, k == beats - 1))
                self.outstanding_requests += 1
                self.max_outstanding_requests = max(self.max_outstanding_requests, self.outstanding_requests)

            # data channel
            if self.beats and self.beats[0][0] <= self.env.cycle and self.rng.random() >= self.gap_prob:
                _, addr, last = self.beats.popleft()
                err = addr in self.err_beats
                if not val(dut.tbl_req_data_ready):
                    self.violations.append("data_ready low while a beat is returned")
                dut.tbl_rsp_data_valid.value = 1
                dut.tbl_rsp_data.value = self.rng.getrandbits(512) if err else self.beat_data(addr)
                dut.tbl_rsp_last.value = int(last)
                dut.tbl_rsp_err.value = int(err)
                self.delivered += 1
                if last:
                    self.outstanding_requests -= 1
            else:
                dut.tbl_rsp_data_valid.value = 0
                dut.tbl_rsp_last.value = 0
                dut.tbl_rsp_err.value = 0


# -----------------------------------------------------------------------------
# Environment
# -----------------------------------------------------------------------------

class CsrEnv:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cfg = CONFIGS[val(dut.cfg_sel)] if dut.cfg_sel.value.is_resolvable else CONFIGS[0]
        self.cycle = 0
        self.const_words = []
        self.conv_words = []
        self.dones = []
        self.errs = []
        self.axil = None
        self.mem = None

    async def start(self, axil=True, reset=True):
        dut = self.dut
        for name in INPUTS:
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        Clock(dut.clk, PERIOD_NS, unit="ns").start()
        cocotb.start_soon(self._count())
        cocotb.start_soon(self._monitor())
        if axil:
            self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "csr"), dut.clk, dut.rst_n,
                                      reset_active_level=False)
        self.cfg = CONFIGS[val(dut.cfg_sel)]
        if reset:
            await self.reset()

    async def reset(self, cycles=4):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.uop_valid.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            for name in ("csr_awready", "csr_wready", "csr_arready", "csr_bvalid", "csr_rvalid",
                         "tbl_req_valid", "tbl_req_data_ready", "cw_valid", "cw_conv_valid", "done_valid", "err_valid",
                         "irq"):
                assert val(getattr(dut, name)) == 0, f"{name} high during reset"
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def _monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not dut.rst_n.value:
                continue
            if val(dut.cw_valid):
                self.const_words.append((self.cycle, val(dut.cw_set), val(dut.cw_index), val(dut.cw_data)))
            if val(dut.cw_conv_valid):
                self.conv_words.append((self.cycle, val(dut.cw_ctx), val(dut.cw_index), val(dut.cw_data),
                                        val(dut.cw_slot)))
            if val(dut.done_valid):
                self.dones.append((self.cycle, val(dut.done_ctx)))
            if val(dut.err_valid):
                self.errs.append((self.cycle, val(dut.err_ctx), val(dut.err_code)))

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    # register access
    async def rd(self, addr):
        result = await self.axil.read(addr, 4)
        assert result.resp == 0, f"read {addr:#x} answered {result.resp}"
        return int.from_bytes(result.data, "little")

    async def wr(self, addr, value):
        result = await self.axil.write(addr, value.to_bytes(4, "little"))
        assert result.resp == 0, f"write {addr:#x} answered {result.resp}"

    async def wr_bytes(self, addr, data):
        """Write len(data) bytes at addr (byte strobes from the offset)."""
        result = await self.axil.write(addr, data)
        assert result.resp == 0

    async def rd64(self, name):
        low = await self.rd(REG[name + "_LO"])
        high = await self.rd(REG[name + "_HI"])
        return high << 32 | low

    def set_info(self):
        flat = val(self.dut.set_info_flat)
        out = []
        for s in range(self.cfg["sets"]):
            field = flat >> (s * SET_INFO_BITS) & ((1 << SET_INFO_BITS) - 1)
            info = dict(valid=field >> 142 & 1, log_n=field >> 137 & 0x1F, q_count=field >> 129 & 0xFF,
                        p_count=field >> 121 & 0xFF, a_count=field >> 113 & 0xFF, t=field >> 49 & (2**64 - 1))
            for k, name in enumerate(PART_FIELDS):
                info[name] = field >> (42 - 7 * k) & 0x7F
            out.append(info)
        return out

    # basis micro-operation
    async def issue_basis(self, set_index, addr, ctx, skip=False, op=CSR_BASIS, words=0, size=0, targets=0, slot=0):
        """Drive one micro-operation; returns the cycle of the transfer edge."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.uop_valid.value = 1
        dut.uop_op.value = op
        dut.uop_words.value = words
        dut.uop_size.value = size
        dut.uop_targets.value = targets
        dut.uop_slot.value = slot
        dut.uop_set.value = set_index
        dut.uop_addr.value = addr
        dut.uop_ctx.value = ctx
        dut.uop_skip.value = int(skip)
        while not val(dut.uop_ready):
            await FallingEdge(dut.clk)
        accept = self.cycle + 1
        await FallingEdge(dut.clk)
        dut.uop_valid.value = 0
        return accept

    async def wait_done(self, count, limit=20000):
        for _ in range(limit):
            if len(self.dones) >= count:
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"no done after {limit} cycles")
