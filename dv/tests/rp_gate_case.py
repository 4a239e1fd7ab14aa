#!/usr/bin/env python3
# =============================================================================
# rp_gate_case.py : file-driven round trip of the netlist runs
# =============================================================================
"""Write the inputs of the compiled netlist run, run it, and check its outputs.

  rp_gate_case.py run --cfg-sel N --dir DIR --model EXE [PLUSARG ...]

The case leaves ct.mem, key.mem (beat index and 512-bit data, hex) and
host.txt (register writes and polls) in DIR, and the model runs on them under
/usr/bin/time -v. The check reads the write logs and result.txt of the harness
and compares the completion records, the stored images, RETIRED, IRQ_STATUS
and irq_o against the model. A model that exits with a non-zero status (the
cycle watchdog) fails the run.
"""

import argparse
import random
import shutil
import struct
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import rp_asm  # noqa: E402
import rp_model as rm  # noqa: E402
import rp_tables as rt  # noqa: E402

RING_BASE  = 0x0001_0000
CPL_BASE   = 0x0002_0000
IMAGE_BASE = 0x0100_0000
TABLE_BASE = 0x0000_0000
LOG_N      = 10
SEED       = 1
BEAT       = 64


# -----------------------------------------------------------------------------
# Case
# -----------------------------------------------------------------------------

class Case:
    """One limb at N = 2^10: basis and load, ntt, store and intt, then store, in three batches."""

    def __init__(self, cfg_sel):
        self.cfg = rm.CONFIGS[cfg_sel]
        self.rng = random.Random(SEED)
        self.model = rm.Model(cfg_sel)
        self.ct = rm.SparseMemory()
        self.key = rm.SparseMemory()
        self.host = []
        self.produced = 0
        self.image_next = IMAGE_BASE
        self.build()

    def poke(self, port, addr, data):
        (self.ct if port == "ct" else self.key).write(addr, data)
        (self.model.ct if port == "ct" else self.model.key).write(addr, data)

    def write(self, name, value):
        self.host.append(("w", rm.REG[name], value))
        self.model.write_reg(rm.REG[name], value)

    def allocate(self, size):
        addr = self.image_next
        self.image_next += (size + 0xFFF) & ~0xFFF
        return addr

    def submit(self, lines):
        for line in lines:
            self.poke("ct", self.model.descriptor_addr(self.produced), rp_asm.encode(rp_asm.assemble(line)))
            self.produced += 1
        self.write("CMD_PROD", self.produced)
        self.host.append(("p", rm.REG["RETIRED"], self.produced))

    def build(self):
        cfg = self.cfg
        params = rt.ParamSet.random(LOG_N, 1, 0, word_bits=cfg.word_bits, seed=self.rng.randrange(1 << 30))

        # ring
        self.write("CMD_BASE_LO", RING_BASE)
        self.write("CMD_BASE_HI", 0)
        self.write("CMD_SIZE", 6)
        self.write("CPL_BASE_LO", CPL_BASE)
        self.write("CPL_BASE_HI", 0)
        self.write("IRQ_THRESH", 0)
        self.write("IRQ_ENABLE", 0)
        self.write("CTRL", rm.CTRL_ENABLE)

        # table and one limb
        self.poke("key", TABLE_BASE, params.to_bytes())
        limb = [self.rng.randrange(params.q[0]) for _ in range(params.n)]
        code = "Q" if cfg.word_bytes == 8 else "I"
        image = self.allocate(params.n * cfg.word_bytes)
        self.poke("ct", image, struct.pack(f"<{params.n}{code}", *limb))
        self.submit([f"basis 0 tbl=0x{TABLE_BASE:x}",
                     f"load h1 0x{image:x} set=0 level=1 polys=1 coef row=0"])

        # the ntt result is stored too, so a skipped transform pair cannot pass
        forward = self.allocate(self.model.image_size(1))
        self.submit(["ntt h1", f"store h1 0x{forward:x}", "intt h1"])

        back = self.allocate(self.model.image_size(1))
        self.submit([f"store h1 0x{back:x}"])
        self.host.append(("r", rm.REG["IRQ_STATUS"], 0))

    # -------------------------------------------------------------------------
    # Files
    # -------------------------------------------------------------------------

    @staticmethod
    def dump(memory, path):
        with open(path, "w") as out:
            for number in sorted(memory.pages):
                page = memory.pages[number]
                for offset in range(0, rm.PAGE, BEAT):
                    data = page[offset:offset + BEAT]
                    if any(data):
                        beat = (number * rm.PAGE + offset) // BEAT
                        out.write(f"{beat:x} {int.from_bytes(data, 'little'):0128x}\n")

    def write_files(self, folder):
        folder.mkdir(parents=True, exist_ok=True)
        self.dump(self.ct, folder / "ct.mem")
        self.dump(self.key, folder / "key.mem")
        with open(folder / "host.txt", "w") as out:
            for kind, offset, value in self.host:
                out.write(f"{kind} {offset:x} {value:x}\n")
            out.write("e 0 0\n")


# -----------------------------------------------------------------------------
# Check of the harness outputs
# -----------------------------------------------------------------------------

def read_result(path):
    result = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 2:
            result[words[0]] = int(words[1], 16)
    return result


def wall_seconds(path):
    for line in path.read_text().splitlines():
        if "Elapsed (wall clock)" in line:
            parts = [float(p) for p in line.rsplit(" ", 1)[1].split(":")]
            seconds = 0.0
            for part in parts:
                seconds = seconds * 60 + part
            return seconds
    return None


def check(case, folder, usage):
    problems = []
    result_path = folder / "result.txt"
    logs = [folder / "writes_ct.txt", folder / "writes_key.txt"]
    if not result_path.exists() or not all(log.exists() for log in logs):
        return [f"no result.txt or write logs in {folder}"], None
    result = read_result(result_path)
    if result.get("done") != 1:
        problems.append("the harness did not reach the end of the host script")

    # memory as the design left it
    memory = rm.SparseMemory()
    for number, page in case.ct.pages.items():
        memory.pages[number] = bytearray(page)
    records = []
    cpl_end = CPL_BASE + 16 * case.model.ring_entries
    for line in logs[0].read_text().splitlines() + logs[1].read_text().splitlines():
        port, addr, strobe, data = line.split()
        addr, strobe = int(addr, 16), int(strobe, 16)
        data = int(data, 16).to_bytes(BEAT, "little")
        if port != "ct":
            problems.append(f"write on the {port} port at 0x{addr:x}")
            continue
        for lane in range(BEAT):
            if strobe >> lane & 1:
                memory.write(addr + lane, data[lane:lane + 1])
        if CPL_BASE <= addr < cpl_end:
            for offset in range(0, BEAT, 16):
                if (strobe >> offset) & 0xFFFF:
                    word0 = struct.unpack_from("<Q", data, offset)[0]
                    records.append({"seq": word0 & 0xFFFFFFFF, "opcode": (word0 >> 32) & 0xFF,
                                    "status": (word0 >> 40) & 0xFF, "detail": (word0 >> 48) & 0xFF,
                                    "dst": (word0 >> 56) & 0xFF})

    # records in ring order
    expected = case.model.records
    if len(records) != len(expected):
        problems.append(f"{len(records)} completion records, expected {len(expected)}")
    for want, got in zip(expected, records):
        fields = ("seq", "opcode", "status", "detail", "dst")
        if any(want[key] != got[key] for key in fields):
            problems.append(f"record #{want['seq']}: expected {rm.record_text(want)}, observed {rm.record_text(got)}")

    # stored image
    compared = 0
    for addr, size in sorted(set(case.model.store_ranges)):
        want = case.model.ct.read(addr, size)
        got = memory.read(addr, size)
        known = case.model.ct.known_mask(addr, size)
        width = case.cfg.word_bytes
        for offset in range(0, size, width):
            if not all(known[offset:offset + width]):
                continue
            compared += 1
            if want[offset:offset + width] != got[offset:offset + width]:
                problems.append(f"memory 0x{addr + offset:x}: expected "
                                f"{int.from_bytes(want[offset:offset + width], 'little')}, observed "
                                f"{int.from_bytes(got[offset:offset + width], 'little')}")
                break
    if compared == 0:
        problems.append("no stored word was compared")

    if result.get("retired") != case.model.retired:
        problems.append(f"RETIRED {result.get('retired')}, expected {case.model.retired}")
    if result.get("irq_status") != case.model.irq_status:
        problems.append(f"IRQ_STATUS 0x{result.get('irq_status', 0):x}, expected 0x{case.model.irq_status:x}")
    if result.get("irq") != int(case.model.irq):
        problems.append(f"irq_o {result.get('irq')}, expected {int(case.model.irq)}")
    if result.get("violations", 1):
        problems.append(f"{result.get('violations')} bus rule violations (see the run log)")

    cycles = result.get("cycles", 0)
    seconds = wall_seconds(usage) if usage and usage.exists() else None
    rate = f", {cycles / seconds:.1f} cycles per second over {seconds:.0f} s" if seconds else ""
    print(f"rp_gate_case: {cycles} cycles after reset, {compared} stored words and {len(records)} records "
          f"compared{rate}")
    return problems, cycles


def main():
    ap = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    ap.add_argument("action", choices=["run"])
    ap.add_argument("--cfg-sel", type=int, required=True)
    ap.add_argument("--dir", required=True)
    ap.add_argument("--model", required=True, help="the compiled harness")
    args, plusargs = ap.parse_known_args()
    if any(not word.startswith("+") for word in plusargs):
        ap.error(f"unknown arguments: {plusargs}")
    case = Case(args.cfg_sel)
    folder = Path(args.dir).resolve()
    if folder.exists():
        shutil.rmtree(folder)
    case.write_files(folder)
    print(f"rp_gate_case: {len(case.host)} host steps, {case.produced} commands in {folder}")

    usage = folder / "run.usage"
    command = ["/usr/bin/time", "-v", "-o", str(usage), str(Path(args.model).resolve()),
               f"+case={folder}"] + plusargs
    print("rp_gate_case: " + " ".join(command), flush=True)
    status = subprocess.call(command)
    problems, _ = check(case, folder, usage)
    if status:
        problems.insert(0, f"the harness exited with status {status}")
    for problem in problems:
        print(f"rp_gate_case: {problem}")
    print("0 passed, 1 failed" if problems else "1 passed, 0 failed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
