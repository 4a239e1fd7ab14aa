#!/usr/bin/env python3
# =============================================================================
# layout_check.py : exhaustive bank-conflict check of the scratchpad layout
# =============================================================================
"""Check the scratchpad layout of a limb for every configuration and N.

The configurations are read from rtl/rp_pkg.sv. For every N from 2^10 to
2^log_n_max, every access set of the sweep, of pass 1 (columns) and of pass 2
(rows) must touch every bank exactly once, and the sets of one kind must
cover the limb exactly once. Runs under pytest or as a script.
"""

import re
import sys
from pathlib import Path

import pytest

PKG = Path(__file__).resolve().parents[3] / "rtl" / "rp_pkg.sv"
BANK_BITS = 128
LOG_N_MIN = 10


# -----------------------------------------------------------------------------
# Configurations
# -----------------------------------------------------------------------------

def read_configs(path=PKG):
    text = path.read_text()
    configs = {}
    pattern = re.compile(r"localparam\s+rp_cfg_t\s+(RP_CFG_\w+)\s*=\s*'\{(.*?)\};", re.S)
    for name, body in pattern.findall(text):
        fields = dict(re.findall(r"(\w+)\s*:\s*(\d+)", body))
        configs[name] = {key: int(value) for key, value in fields.items()}
    return configs


def log2_exact(value):
    assert value > 0 and value & (value - 1) == 0, f"{value} is not a power of two"
    return value.bit_length() - 1


# -----------------------------------------------------------------------------
# Layout, as defined for the scratchpad
# -----------------------------------------------------------------------------

class Layout:
    def __init__(self, cfg, log_n):
        self.banks = cfg["banks"]
        self.per_word = BANK_BITS // cfg["word_bits"]
        self.row_coefs = 2 * cfg["lanes"]
        self.n = 1 << log_n
        log_row = log2_exact(self.row_coefs)
        self.log_n2 = max((log_n + 1) // 2, log_row)
        self.n2 = 1 << self.log_n2
        self.n1 = self.n // self.n2
        self.w2 = self.n2 // self.per_word
        self.log_w2 = log2_exact(self.w2)
        self.words = self.n // self.per_word
        self.rows = self.n // self.row_coefs

    def bank(self, word):
        return (word % self.banks) ^ ((word >> self.log_w2) % self.banks)

    def row(self, word):
        return word // self.banks

    def sweep_mask(self, sweep_row):
        return ((sweep_row * self.banks) >> self.log_w2) % self.banks

    def sweep_sets(self):
        for sweep_row in range(self.rows):
            yield [sweep_row * self.banks + j for j in range(self.banks)]

    def pass1_sets(self):
        b = self.banks
        if self.n1 >= b:
            for block in range(self.n1 // b):
                for column in range(self.w2):
                    yield [(block * b + r) * self.w2 + column for r in range(b)]
        else:
            for c_hi in range(self.w2 // b):
                for c0 in range(self.n1):
                    yield [r * self.w2 + c_hi * b + j * self.n1 + c0
                           for r in range(self.n1) for j in range(b // self.n1)]

    def pass2_sets(self):
        for matrix_row in range(self.n1):
            first = matrix_row * self.w2
            for part in range(self.w2 // self.banks):
                yield [first + part * self.banks + j for j in range(self.banks)]


# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

def check_sets(layout, sets, kind):
    """Every set hits each bank once; the sets cover the limb once."""
    seen = bytearray(layout.words)
    count = 0
    for words in sets:
        count += 1
        assert len(words) == layout.banks, f"{kind}: set of {len(words)} words"
        banks = sorted(layout.bank(w) for w in words)
        assert banks == list(range(layout.banks)), f"{kind}: bank conflict in {words[:4]}.."
        for w in words:
            assert 0 <= w < layout.words, f"{kind}: word {w} outside the limb"
            assert not seen[w], f"{kind}: word {w} in two sets"
            seen[w] = 1
    assert all(seen), f"{kind}: words left out"
    return count


def check_layout(cfg, log_n):
    lay = Layout(cfg, log_n)
    assert lay.banks * lay.per_word == lay.row_coefs, "a row is not 2 * lanes coefficients"
    assert lay.w2 >= lay.banks and lay.w2 % lay.banks == 0, "matrix row is not whole rows"
    assert lay.n1 * lay.n2 == lay.n

    # placement: one word per bank and row
    places = {(lay.row(w), lay.bank(w)) for w in range(lay.words)}
    assert len(places) == lay.words, "two words share a bank word"
    assert max(r for r, _ in places) == lay.rows - 1

    # sweep: one row, banks permuted by the row's xor mask
    for sweep_row, words in enumerate(lay.sweep_sets()):
        mask = lay.sweep_mask(sweep_row)
        for j, w in enumerate(words):
            assert lay.row(w) == sweep_row
            assert lay.bank(w) == j ^ mask, f"sweep row {sweep_row}: word {j} not in bank j^mask"

    counts = {
        "sweep": check_sets(lay, lay.sweep_sets(), "sweep"),
        "pass1": check_sets(lay, lay.pass1_sets(), "pass 1"),
        "pass2": check_sets(lay, lay.pass2_sets(), "pass 2"),
    }
    return lay, counts


def check_config(cfg):
    results = []
    for log_n in range(LOG_N_MIN, cfg["log_n_max"] + 1):
        lay, counts = check_layout(cfg, log_n)
        results.append((log_n, lay.n1, lay.n2, counts))
    return results


def check_all():
    configs = read_configs()
    assert len(configs) == 4, f"expected four configurations, found {sorted(configs)}"
    return {name: check_config(cfg) for name, cfg in configs.items()}


# -----------------------------------------------------------------------------
# pytest entry points
# -----------------------------------------------------------------------------

@pytest.mark.parametrize("name", sorted(read_configs()))
def test_layout_conflict_free(name):
    check_config(read_configs()[name])


def main():
    for name, results in check_all().items():
        for log_n, n1, n2, counts in results:
            print(f"{name:20s} log_n {log_n:2d}  N1 {n1:4d}  N2 {n2:5d}  "
                  f"sweep {counts['sweep']:5d}  pass1 {counts['pass1']:5d}  pass2 {counts['pass2']:5d}")
    print("layout conflict-free")
    return 0


if __name__ == "__main__":
    sys.exit(main())
