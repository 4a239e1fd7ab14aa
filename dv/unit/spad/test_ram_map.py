# =============================================================================
# test_ram_map.py : RAM wrapper contents and macro choice in several shapes
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

SINGLE_PORT = [(2048, 144), (4096, 144), (64, 512), (300, 100), (1000, 20), (32, 64)]
ONE_READ_ONE_WRITE = [(256, 64), (64, 100), (96, 46), (16, 64)]
FLOP_BITS = 4096

# macro name, depth, width, area in um^2 (from the platform Liberty files)
SP_MACROS = [
    ("fakeram7_2048x39", 2048, 39, 3353.857),
    ("fakeram7_256x256", 256, 256, 2751.883),
    ("fakeram_256x128", 256, 128, 1375.941),
    ("fakeram_256x64", 256, 64, 687.971),
    ("fakeram7_64x256", 64, 256, 1517.411),
]
# fakeregfile_128x64 is not mapped, because the router cannot reach its pins cleanly
RF_MACROS = [
    ("fakeregfile_64x64", 64, 64, 229.324),
    ("fakeregfile_32x46", 32, 46, 82.413),
]


def expected_tiling(macros, depth, width):
    """Least macro area, then fewest macros: (name, rows, cols)."""
    def cost(macro):
        _, m_depth, m_width, area = macro
        rows = -(-depth // m_depth)
        cols = -(-width // m_width)
        return (round(rows * cols * area), rows * cols, rows, cols)
    best = min(macros, key=cost)
    _, _, rows, cols = cost(best)
    return best[0], rows, cols


def find(handle, name):
    try:
        return handle._id(name, extended=False)
    except AttributeError:
        return None


class RamModel:
    def __init__(self, depth, width, rng):
        self.depth = depth
        self.width = width
        self.rng = rng
        self.mem = {}
        self.expect = None
        self.checked = 0
        self.last_read = None
        self.read_before = False
        self.lost_checked = 0

    def address(self):
        if self.mem and self.rng.random() < 0.6:
            return self.rng.choice(list(self.mem))
        return self.rng.randrange(self.depth)


def read_lost(signal, last, two_state):
    """Read data after a cycle without a read: X, or in two-state simulation a new word."""
    value = signal.value
    if not value.is_resolvable:
        return True
    return two_state and int(value) != last


async def check_choice(dut, log):
    """With macros mapped, each wrapper holds the tiles that the rule picks."""
    if find(dut.u_sp0, "g_macros") is None and find(dut.u_sp0, "g_flops") is None:
        log.info("behavioural models: no macro mapping to check")
        return False
    shapes = [("u_sp", i, SP_MACROS, d, w) for i, (d, w) in enumerate(SINGLE_PORT)]
    shapes += [("u_rf", i, RF_MACROS, d, w) for i, (d, w) in enumerate(ONE_READ_ONE_WRITE)]
    for prefix, index, macros, depth, width in shapes:
        wrapper = getattr(dut, f"{prefix}{index}")
        if depth * width <= FLOP_BITS:
            assert find(wrapper, "g_flops") is not None, f"{prefix}{index} should be flops"
            log.info("%s%d %dx%d: flops", prefix, index, depth, width)
            continue
        name, rows, cols = expected_tiling(macros, depth, width)
        block = "g_" + name.split("_")[-1]
        top = find(wrapper, "g_macros")
        assert top is not None, f"{prefix}{index} should use macros"
        for row in range(rows):
            for col in range(cols):
                tile = top.g_row[row].g_col[col]
                assert find(tile, block) is not None, f"{prefix}{index} tile {row},{col} is not {name}"
        assert find(top.g_row[0], "g_col") is not None
        log.info("%s%d %dx%d: %d x %d %s", prefix, index, depth, width, rows, cols, name)
    return True


@cocotb.test()
async def test_ram_shapes(dut):
    """Random reads and writes on every wrapper against a Python memory."""
    rng = random.Random(21)
    Clock(dut.clk_i, 10, unit="ns").start(start_high=False)
    mapped = await check_choice(dut, dut._log)
    two_state = "verilator" in cocotb.SIM_NAME.lower()

    singles = [RamModel(d, w, rng) for d, w in SINGLE_PORT]
    dual = [RamModel(d, w, rng) for d, w in ONE_READ_ONE_WRITE]

    # Flip-flop arrays of the mapped wrappers keep their read data, as they
    # will in the netlist. Every other wrapper must lose it.
    for ram in singles + dual:
        ram.loses = not (mapped and ram.depth * ram.width <= FLOP_BITS)
    for i in range(len(singles)):
        getattr(dut, f"sp{i}_req").value = 0
    for i in range(len(dual)):
        getattr(dut, f"rf{i}_we").value = 0
        getattr(dut, f"rf{i}_re").value = 0

    for cycle in range(4000):
        await FallingEdge(dut.clk_i)

        # read data of the operation at the last rising edge
        for prefix, rams in (("sp", singles), ("rf", dual)):
            for i, ram in enumerate(rams):
                rdata = getattr(dut, f"{prefix}{i}_rdata")
                if ram.expect is not None:
                    got = int(rdata.value)
                    assert got == ram.expect, f"{prefix}{i} read {got:#x}, expected {ram.expect:#x}"
                    ram.checked += 1
                    ram.last_read = got
                elif ram.loses and not ram.read_before and ram.last_read is not None:
                    assert read_lost(rdata, ram.last_read, two_state), \
                        f"{prefix}{i} still shows {ram.last_read:#x} after a cycle without a read"
                    ram.lost_checked += 1
                ram.expect = None

        # next operation, or an idle cycle
        busy = rng.random() < 0.7
        for i, ram in enumerate(singles):
            req = busy and rng.random() < 0.8
            write = rng.random() < (0.7 if cycle < 300 else 0.4)
            addr = ram.address()
            data = rng.getrandbits(ram.width)
            getattr(dut, f"sp{i}_req").value = int(req)
            getattr(dut, f"sp{i}_we").value = int(write)
            getattr(dut, f"sp{i}_addr").value = addr
            getattr(dut, f"sp{i}_wdata").value = data
            if req and write:
                ram.mem[addr] = data
            elif req and addr in ram.mem:
                ram.expect = ram.mem[addr]
            ram.read_before = req and not write
        for i, ram in enumerate(dual):
            we = busy and rng.random() < 0.5
            re = busy and rng.random() < 0.6
            waddr = ram.address()
            raddr = waddr if rng.random() < 0.2 else ram.address()
            data = rng.getrandbits(ram.width)
            getattr(dut, f"rf{i}_we").value = int(we)
            getattr(dut, f"rf{i}_waddr").value = waddr
            getattr(dut, f"rf{i}_wdata").value = data
            getattr(dut, f"rf{i}_re").value = int(re)
            getattr(dut, f"rf{i}_raddr").value = raddr
            # a read of the word written in the same cycle returns the old word
            ram.expect = ram.mem.get(raddr) if re else None
            ram.read_before = re
            if we:
                ram.mem[waddr] = data

    counts = [r.checked for r in singles + dual]
    dut._log.info("reads checked per wrapper: %s", counts)
    assert all(c > 100 for c in counts)
    lost = [r.lost_checked for r in singles + dual if r.loses]
    dut._log.info("lost read data checked per wrapper: %s", lost)
    assert all(c > 100 for c in lost)
