# =============================================================================
# rp_rows.py : scratchpad rows outside every command's regions
# =============================================================================

import functools
import itertools

import cocotb
import numpy as np
from cocotb.triggers import Timer

import rp_asm
import rp_model as rm

MASK64 = (1 << 64) - 1
PATTERN_SEED = 0x5EED_0F_F0C0_FFEE
REPORT_ROWS = 4
REPORT_COMMANDS = 12
WRITE_BATCH = 4096


# -----------------------------------------------------------------------------
# Pattern: two (72,64) SECDED codewords per bank word
# -----------------------------------------------------------------------------

def _hsiao_columns():
    columns = [sum(1 << b for b in combo) for combo in itertools.combinations(range(8), 3)]
    columns += [((0x1F << i) | (0x1F >> (8 - i))) & 0xFF for i in range(8)]
    return columns


ECC_COLUMNS = _hsiao_columns()


def _byte_tables():
    tables = []
    for byte in range(8):
        table = []
        for value in range(256):
            check = 0
            for bit in range(8):
                if (value >> bit) & 1:
                    check ^= ECC_COLUMNS[8 * byte + bit]
            table.append(check)
        tables.append(table)
    return tables


ECC_TABLES = _byte_tables()


def ecc_check(data):
    check = 0
    for byte, table in enumerate(ECC_TABLES):
        check ^= table[(data >> (8 * byte)) & 0xFF]
    return check


def _mix(value):
    value = (value + 0x9E3779B97F4A7C15) & MASK64
    value = ((value ^ (value >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
    value = ((value ^ (value >> 27)) * 0x94D049BB133111EB) & MASK64
    return value ^ (value >> 31)


def pattern_word(row, bank):
    """Stored bits of one bank word of the pattern: {check 1, data 1, check 0, data 0}.

    Every half is a valid codeword, so a read of a pattern row by the design shows as
    wrong data rather than as an uncorrectable word."""
    word = 0
    for half in range(2):
        data = _mix(PATTERN_SEED ^ (row << 16) ^ (bank << 1) ^ half)
        word |= ((ecc_check(data) << 64) | data) << (72 * half)
    return word


# -----------------------------------------------------------------------------
# Backdoor into the RAM models of the scratchpad banks
# -----------------------------------------------------------------------------

def _find(handle, name):
    try:
        return handle[name]
    except (AttributeError, KeyError, IndexError, TypeError):
        return None


class Backdoor:
    """Raw stored words of every bank, on the behavioural RAM model or on macro tiles."""

    def __init__(self, dut, cfg):
        self.cfg = cfg
        self.banks = []
        self.error = None
        top = _find(dut, "u_top")
        spad = None if top is None else _find(top, "u_spad")
        if spad is None:
            self.error = "no u_top.u_spad in the harness"
            return
        for bank in range(cfg.banks):
            try:
                ram = spad.g_bank[bank].u_bank.u_ram
            except (AttributeError, IndexError, KeyError) as error:
                self.error = f"bank {bank}: {error}"
                return
            model = _find(ram, "mem_q")
            if model is not None:
                self.banks.append(("model", model, None))
                continue
            macros = _find(ram, "g_macros")
            if macros is None:
                self.error = f"bank {bank}: neither mem_q nor g_macros in its RAM"
                return
            depth = int(macros.M_DEPTH.value)
            width = int(macros.M_WIDTH.value)
            tiles = []
            for tile_row in range(int(macros.ROWS.value)):
                columns = []
                for col in range(int(macros.COLS.value)):
                    tile = macros.g_row[tile_row].g_col[col]
                    memory = None
                    for child in tile:
                        if child._name.startswith("g_") and _find(child, "u_macro") is not None:
                            memory = _find(child.u_macro, "mem")
                    if memory is None:
                        self.error = f"bank {bank}: no macro memory in tile {tile_row},{col}"
                        return
                    columns.append(memory)
                tiles.append(columns)
            self.banks.append(("macros", tiles, (depth, width)))

    @property
    def ready(self):
        return self.error is None and len(self.banks) == self.cfg.banks

    def read(self, bank, row):
        """Stored bits, or None when any bit is unknown."""
        kind, memory, shape = self.banks[bank]
        if kind == "model":
            return _int_or_none(memory[row].value)
        depth, width = shape
        word = 0
        for col, tile in enumerate(memory[row // depth]):
            value = _int_or_none(tile[row % depth].value)
            if value is None:
                return None
            word |= value << (col * width)
        return word & ((1 << 144) - 1)

    def write(self, bank, row, word):
        kind, memory, shape = self.banks[bank]
        if kind == "model":
            memory[row].value = word
            return
        depth, width = shape
        for col, tile in enumerate(memory[row // depth]):
            tile[row % depth].value = (word >> (col * width)) & ((1 << width) - 1)


def _int_or_none(value):
    try:
        return value.to_unsigned()
    except (ValueError, AttributeError):
        try:
            return int(value)
        except ValueError:
            return None


# -----------------------------------------------------------------------------
# Rows that commands may write, from the model
# -----------------------------------------------------------------------------

class RowCheck:
    """Pattern in every row that no command of the model may write.

    A row is open once a command that may write it has executed on the model: the region
    of its destination handle and the scratch rows that the model frees. Commands that
    retire INVALID open nothing. Closed rows must still hold the pattern."""

    def __init__(self, env):
        self.env = env
        self.cfg = env.cfg
        self.backdoor = Backdoor(env.dut, self.cfg)
        self.open = np.ones(self.cfg.rows, dtype=bool)
        self.commands = []
        self.verified = 0
        self.filled = False
        self.model = None
        self.passes = 0

    # -------------------------------------------------------------------------
    # Model hooks
    # -------------------------------------------------------------------------

    def attach(self, model):
        if self.model is model:
            return
        if self.model is not None:
            self.lost("model replaced")
        self.model = model
        check = self
        execute = model.execute
        reset = model.reset
        forget_rows = model.spad.forget_rows

        @functools.wraps(execute)
        def execute_hooked(descriptor):
            check.scratch = []
            seq = model.retired
            status, detail = execute(descriptor)
            check.executed(seq, descriptor, status)
            return status, detail

        @functools.wraps(forget_rows)
        def forget_rows_hooked(row, count):
            check.scratch.append((row, count))
            return forget_rows(row, count)

        @functools.wraps(reset)
        def reset_hooked(*args, **kwargs):
            reset(*args, **kwargs)
            check.lost("reset")

        self.scratch = []
        model.execute = execute_hooked
        model.reset = reset_hooked
        model.spad.forget_rows = forget_rows_hooked

    def executed(self, seq, descriptor, status):
        fields = rp_asm.decode(descriptor)
        self.commands.append((seq, rp_asm.disassemble(descriptor), status))
        if status == rm.INVALID:
            return
        regions = list(self.scratch)
        dst = self.model.handles[fields["dst"] & 0x3F]
        if fields["opcode"] in rm.DEST_OPCODES and dst is not None:
            regions.append((dst.base, dst.region_limbs() * self.cfg.rows_per_limb(dst.log_n)))
        for row, count in regions:
            self.open[max(row, 0):min(row + count, self.cfg.rows)] = True

    def lost(self, reason):
        """Every row may hold anything until the next fill (a reset in flight)."""
        self.open[:] = True
        self.commands.append((None, reason, None))

    # -------------------------------------------------------------------------
    # Fill and compare
    # -------------------------------------------------------------------------

    def live_rows(self):
        rows = np.zeros(self.cfg.rows, dtype=bool)
        for handle in self.model.handles:
            if handle is not None:
                span = handle.region_limbs() * self.cfg.rows_per_limb(handle.log_n)
                rows[handle.base:handle.base + span] = True
        return rows

    async def fill(self):
        """Write the pattern into every row outside the live handles; only while no
        command is in flight."""
        if not self.backdoor.ready:
            return
        live = self.live_rows()
        # rows that the last compare found intact keep their pattern
        stale = ~live if not self.filled else self.open & ~live
        written = 0
        for row in np.flatnonzero(stale):
            row = int(row)
            for bank in range(self.cfg.banks):
                self.backdoor.write(bank, row, pattern_word(row, bank))
            written += self.cfg.banks
            # The simulator applies a batch of deposits in a time that grows with the square of
            # its size, so the writes are applied in steps of 1 ps.
            if written >= WRITE_BATCH:
                await Timer(1, unit="ps")
                written = 0
        self.open = live
        self.verified = len(self.commands)
        self.filled = True

    def compare(self):
        """Problems as text; an empty list when every closed row holds its pattern."""
        if not self.backdoor.ready:
            return [f"scratchpad row check cannot run: {self.backdoor.error or 'banks missing'}"]
        if not self.filled:
            return ["scratchpad row check cannot run: the rows were never filled"]
        bad = []
        for row in np.flatnonzero(~self.open):
            row = int(row)
            for bank in range(self.cfg.banks):
                observed = self.backdoor.read(bank, row)
                expected = pattern_word(row, bank)
                if observed != expected:
                    bad.append((row, bank, expected, observed))
                    break
        self.passes += 1
        if not bad:
            self.verified = len(self.commands)
            return []
        return [self.describe(bad)]

    def describe(self, bad):
        rows = sorted({row for row, _, _, _ in bad})
        since = self.commands[self.verified:]
        lines = [f"{len(rows)} scratchpad rows outside every region lost their pattern, first row "
                 f"{rows[0]} (rows {self.runs(rows)})"]
        for row, bank, expected, observed in bad[:REPORT_ROWS]:
            seen = "unknown bits" if observed is None else f"0x{observed:036x}"
            lines.append(f"  row {row} bank {bank}: expected 0x{expected:036x}, observed {seen}")
        if since:
            first = next((c for c in since if c[0] is not None), None)
            if first is not None:
                lines.append(f"  first command that could have written it: #{first[0]} {first[1]}")
            lines.append(f"  commands since the rows were last seen intact ({len(since)}):")
            for seq, text, status in since[:REPORT_COMMANDS]:
                name = "" if status is None else (rm.STATUS_NAMES[status] if status < len(rm.STATUS_NAMES) else str(status))
                lines.append(f"    #{seq} {text} {name}" if seq is not None else f"    {text}")
            if len(since) > REPORT_COMMANDS:
                lines.append(f"    ... {len(since) - REPORT_COMMANDS} more")
        else:
            lines.append("  no command executed since the fill")
        in_flight = [c for c in self.commands if c[0] is not None and c[0] >= len(self.env.captured)]
        lines.append("  commands in flight: " + (", ".join(f"#{s} {t}" for s, t, _ in in_flight)
                                                 if in_flight else "none"))
        return "\n".join(lines)

    @staticmethod
    def runs(rows):
        spans = []
        for row in rows:
            if spans and spans[-1][1] == row - 1:
                spans[-1][1] = row
            else:
                spans.append([row, row])
        text = ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans[:8])
        return text + (", ..." if len(spans) > 8 else "")


# -----------------------------------------------------------------------------
# End of every test
# -----------------------------------------------------------------------------

STARTED = []


def at_test_end(function):
    """Compares the rows of every environment that the test started, after it passed."""

    @functools.wraps(function)
    async def wrapped(dut, *args, **kwargs):
        STARTED.clear()
        await function(dut, *args, **kwargs)
        problems = []
        for env in STARTED:
            problems += env.rows.compare()
            closed = int((~env.rows.open).sum())
            env.log.info("scratchpad rows: %d compares, %d rows outside every region at the end",
                         env.rows.passes, closed)
        STARTED.clear()
        if problems:
            raise AssertionError("\n".join(problems))

    return wrapped


def install():
    """Wraps cocotb.test once, so every test module that imports the environment
    before its tests gets the check without asking for it."""
    if getattr(cocotb.test, "rows_checked", False):
        return
    original = cocotb.test

    def test(obj=None, **kwargs):
        if obj is None:
            return lambda function: original(at_test_end(function), **kwargs)
        return original(at_test_end(obj), **kwargs)

    test.rows_checked = True
    cocotb.test = test
