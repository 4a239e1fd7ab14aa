#!/usr/bin/env python3
# =============================================================================
# rp_sim.py : cocotb runs on Poppy or Verilator, with result checking
# =============================================================================
"""Build and run one cocotb testbench, then fail unless every test passed.

A failed cocotb test still leaves the simulator with exit status 0, so the
results file is read here and the exit status reflects it. A failed assertion
or $error fails the test that was running when the simulator reported it.
"""

import argparse
import contextlib
import math
import os
import re
import shutil
import subprocess
import sys
import threading
import xml.etree.ElementTree as ET
from pathlib import Path


def read_filelist(path: Path, seen=None):
    """Expand a .f list into (sources, include dirs, defines)."""
    seen = seen or set()
    sources, incdirs, defines = [], [], []
    base = path.parent
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("+incdir+"):
            incdirs.append(str((base / line[len("+incdir+"):]).resolve()))
        elif line.startswith("+define+"):
            defines.append(line[len("+define+"):])
        elif line.startswith("-F") or line.startswith("-f"):
            sub = (base / line[2:].strip()).resolve()
            if sub not in seen:
                seen.add(sub)
                s, i, d = read_filelist(sub, seen)
                sources += s
                incdirs += i
                defines += d
        else:
            sources.append(str((base / line).resolve()))
    return sources, incdirs, defines


def read_known(path, tags):
    """Known failures: one 'module.test[tag,...]  reason' per line.

    A name without tags applies to every run; one with tags only to runs that
    carry all of them (the simulator's name and each --tag).
    """
    known = {}
    if path and Path(path).exists():
        for raw in Path(path).read_text().splitlines():
            line = raw.split("#")[0].strip()
            if not line:
                continue
            name, _, reason = line.partition(" ")
            name, _, wanted = name.partition("[")
            wanted = {tag.strip() for tag in wanted.rstrip("]").split(",") if tag.strip()}
            if wanted <= set(tags):
                known[name] = reason.strip()
    return known


def count_results(xml_path: Path, known, fired):
    if not xml_path.exists():
        return None
    root = ET.parse(xml_path).getroot()
    passed = failed = known_failed = 0
    for case in root.iter("testcase"):
        name = f"{case.get('classname', '')}.{case.get('name', '')}"
        bad = case.find("failure") is not None or case.find("error") is not None
        if case.find("skipped") is not None:
            bad = True
        hits = fired.get(name, [])
        if (bad or hits) and name in known:
            print(f"rp_sim: known failure {name}: {known[name]}")
            known_failed += 1
        elif bad or hits:
            first = f", {len(hits)} assertion failure(s) or $error(s), the first {hits[0]}" if hits else ""
            print(f"rp_sim: FAILED {name}{first}")
            failed += 1
        else:
            if name in known:
                print(f"rp_sim: {name} is listed as a known failure but passed")
            passed += 1
    return passed, failed, known_failed


# -----------------------------------------------------------------------------
# Simulator messages
# -----------------------------------------------------------------------------

# Poppy: "ERROR: FILE:LINE: TEXT", TEXT over one or more lines, then "  Time: TICKS  Scope: PATH"
POPPY_START = re.compile(r"(ERROR|FATAL):")
POPPY_HEAD  = re.compile(r"(ERROR|FATAL): (\S+:\d+): ?(.*)")
POPPY_TIME  = re.compile(r"\s+Time: (\d+)\s+Scope: (\S+)")
POPPY_SPAN  = 200

# Verilator: "[TIME] %Error: FILE:LINE: Assertion failed in PATH: TEXT"
VERILATOR_START = re.compile(r"(\[\d+\] )?%(Error|Fatal)")
VERILATOR_HEAD  = re.compile(r"\[(\d+)\] %(?:Error|Fatal)[-\w]*: (\S+:\d+): (.*)")


@contextlib.contextmanager
def tee_output(path: Path):
    """Copy what this process and its children write to fd 1 and 2 into path as well."""
    sys.stdout.flush()
    sys.stderr.flush()
    lock = threading.Lock()
    with path.open("wb") as log:
        copies = []
        for fd in (1, 2):
            console = os.dup(fd)
            read_end, write_end = os.pipe()
            os.dup2(write_end, fd)
            os.close(write_end)
            thread = threading.Thread(target=copy_stream, args=(read_end, console, log, lock), daemon=True)
            thread.start()
            copies.append((fd, console, thread))
        try:
            yield
        finally:
            sys.stdout.flush()
            sys.stderr.flush()
            for fd, console, _ in copies:
                os.dup2(console, fd)
            for _, console, thread in copies:
                thread.join(timeout=60)
                os.close(console)
    if any(thread.is_alive() for _, _, thread in copies):
        raise RuntimeError("the simulator's output stayed open after it exited")


# A line of its own after each failure message of either simulator, so that a reader of the
# live output (the mutant runner) can stop at the first one without knowing the simulators
LIVE_MARK = b"rp_sim: failure message of the simulator\n"


def copy_stream(read_end, console, log, lock):
    pending = b""
    while chunk := os.read(read_end, 65536):
        with contextlib.suppress(OSError):
            view = memoryview(chunk)
            while view:
                view = view[os.write(console, view):]
        whole, newline, pending = (pending + chunk).rpartition(b"\n")
        if newline:
            marks = sum(1 for line in whole.split(b"\n")
                        if POPPY_START.match(line.decode(errors="replace"))
                        or VERILATOR_START.match(line.decode(errors="replace")))
            with contextlib.suppress(OSError):
                for _ in range(marks):
                    os.write(console, LIVE_MARK)
            with lock:
                log.write(whole + newline)
    with lock:
        log.write(pending)
    os.close(read_end)


def read_failures(log: Path, sim):
    """Failed assertions and $errors as (time, text), and the lines that could not be read."""
    failures, unread = [], []
    lines = log.read_text(errors="replace").splitlines() if log.exists() else []
    if sim == "verilator":
        for line in lines:
            if VERILATOR_START.match(line):
                head = VERILATOR_HEAD.match(line)
                if head:
                    failures.append((int(head.group(1)), f"{head.group(2)}: {head.group(3)}"))
                else:
                    unread.append(line)
        return failures, unread
    head, span = None, 0
    for line in lines:
        time = POPPY_TIME.match(line)
        if head and time:
            failures.append((int(time.group(1)), f"{head.group(2)}: {head.group(3)} in {time.group(2)}"))
            head = None
        elif POPPY_START.match(line):
            if head:
                unread.append(head.group(0))
            head, span = POPPY_HEAD.match(line), 0
            if not head:
                unread.append(line)
        elif head:
            span += 1
            if span > POPPY_SPAN:
                unread.append(head.group(0))
                head = None
    if head:
        unread.append(head.group(0))
    return failures, unread


def test_windows(xml_path: Path):
    """Start of each test that ran, in ns, and the simulator's time step in ns.

    cocotb starts each test one time step after the one before it ended, so the
    smallest gap between tests is that step. A run of one test leaves it unknown.
    """
    windows = []
    if not xml_path.exists():
        return windows, None
    stop = None
    for case in ET.parse(xml_path).getroot().iter("testcase"):
        props = {p.get("name"): p.get("value") for p in case.iter("property")}
        if case.find("skipped") is not None or "sim_time_start" not in props:
            continue
        start, end = float(props["sim_time_start"]), float(props["sim_time_stop"])
        # the tests left after the simulator stopped are recorded at time 0
        if stop is not None and start <= stop:
            continue
        windows.append((f"{case.get('classname', '')}.{case.get('name', '')}", start, end))
        stop = end
    gaps = [b[1] - a[2] for a, b in zip(windows, windows[1:])]
    step = 10.0 ** round(math.log10(min(gaps))) if gaps else None
    return windows, step


def attribute(failures, windows, step, sim):
    """The failures of each test by name, and those that no single test holds."""
    fired, stray = {}, []
    if step:
        starts = [round(start / step) for _, start, _ in windows]
        digits = max(0, -round(math.log10(step)))
        # Verilator prints $time of the module, in whole units of 1 ns, so the failure
        # may lie up to 1 ns after the time printed
        slack = max(round(1.0 / step) - 1, 0) if sim == "verilator" else 0
    for time, text in failures:
        if step:
            shown = f"at {time * step:.{digits}f} ns: {text}"
            names = [windows[n][0] for n in range(len(windows))
                     if starts[n] <= time + slack and (n + 1 == len(windows) or time < starts[n + 1])]
        else:
            shown = f"at simulator time {time}: {text}"
            names = [windows[0][0]] if len(windows) == 1 and windows[0][1] == 0 else []
        if len(names) == 1:
            fired.setdefault(names[0], []).append(shown)
        else:
            stray.append((shown, names))
    return fired, stray


def run_poppy(args, sources, incdirs, defines, env):
    vpi = subprocess.check_output(["cocotb-config", "--lib-name-path", "vpi", "icarus"], text=True).strip()
    cmd = ["poppy", "sim", "--timescale", "1ns/1ps", "-vpi", vpi, "--top", args.top]
    if args.netlist:
        cmd += ["-nospecify"]
    if args.threads:
        cmd += ["--threads", str(args.threads), "--build-threads", str(args.threads)]
    if args.random_start:
        cmd += [f"--two-state=random:{args.random_start}", "--two-state-module", args.random_module]
    cmd += [f"-I{d}" for d in incdirs]
    cmd += [f"-D{d}" for d in defines + args.define]
    cmd += [f"-G{p}" for p in args.param]
    cmd += sources
    return subprocess.call(cmd, cwd=args.build, env=env)


def verilator_runner(args):
    import cocotb_tools.runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = args.jobs
    return cocotb_runner.get_runner("verilator")


def build_verilator(args, runner, sources, incdirs, defines):
    # Every variable starts from the value that +verilator+rand+reset picks at run time
    # (zero without it), so one model serves plain and random-start runs.
    build_args = ["-Wno-fatal", "-Wno-lint", "-Wno-style", "--assert", "-Wno-MULTIDRIVEN",
                  "--x-assign", "unique", "--x-initial", "unique"]
    if args.profile:
        # one C++ function per statement, named after its module and line, for gprof
        build_args += ["--prof-cfuncs", "-CFLAGS", "-pg", "-LDFLAGS", "-pg"]
    if args.coverage:
        build_args += ["--coverage-line", "--coverage-user"]
    if args.coverage or args.quick_build:
        # A coverage model runs a share of the tests once, so its generated code is compiled at
        # low optimization to shorten the compile, and a model that runs for seconds at none.
        # The runtime library, VPI included, keeps its own.
        opt_fast = "-O0" if args.quick_build else "-O1"
        os.environ["MAKEFLAGS"] = " ".join(filter(None, [os.environ.get("MAKEFLAGS", ""),
                                                         f"OPT_FAST={opt_fast} OPT_SLOW=-O0"]))
    params = {}
    for p in args.param:
        k, v = p.split("=", 1)
        params[k] = v
    # Poppy resolves an include beside the including file; Verilator needs the folders named.
    source_dirs = [str(Path(s).parent) for s in sources]
    includes = list(dict.fromkeys(incdirs + source_dirs))
    try:
        runner.build(
            sources=sources,
            includes=includes,
            defines={d.split("=")[0]: (d.split("=", 1)[1] if "=" in d else 1) for d in defines + args.define},
            parameters=params,
            hdl_toplevel=args.top,
            build_args=build_args,
            build_dir=args.model,
            always=True,
            waves=False,
            timescale=("1ns", "1ps"),
        )
    except RuntimeError as error:
        print(f"rp_sim: Verilator build failed: {error}")
        return 1
    return 0


def run_verilator(args, runner, env):
    # Keep running past a failed assertion, as Poppy does, so that every failure is reported
    # and the tests after it still run.
    plusargs = ["+verilator+error+limit+1000000000"]
    if args.random_start:
        plusargs += ["+verilator+rand+reset+2", f"+verilator+seed+{args.random_start}"]
    os.environ.update({k: v for k, v in env.items() if k.startswith("RP_")})
    try:
        runner.test(
            hdl_toplevel=args.top,
            hdl_toplevel_lang="verilog",
            test_module=args.module,
            build_dir=args.model,
            test_dir=args.build,
            results_xml="results.xml",
            extra_env={k: v for k, v in env.items() if k.startswith("RP_") or k == "PYTHONPATH"},
            testcase=args.testcase or None,
            seed=args.seed,
            plusargs=plusargs,
            test_args=["--coverage-per-instance"] if args.coverage else [],
        )
    except RuntimeError as error:
        # the runner raises on a non-zero simulator status; the results file may still exist
        print(f"rp_sim: {error}")
        return 1
    except SystemExit as error:
        return error.code if isinstance(error.code, int) and error.code else 1
    return 0


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--sim", choices=["poppy", "verilator"], default="poppy")
    ap.add_argument("--top", required=True)
    ap.add_argument("--module", required=True, help="cocotb test module(s), comma separated")
    ap.add_argument("-f", dest="filelists", action="append", default=[])
    ap.add_argument("--source", action="append", default=[])
    ap.add_argument("--define", action="append", default=[])
    ap.add_argument("--param", action="append", default=[], help="NAME=VALUE of the top")
    ap.add_argument("--build", required=True)
    ap.add_argument("--pythonpath", action="append", default=[])
    ap.add_argument("--testcase", default="")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--coverage", action="store_true",
                    help="Verilator: line, branch and user coverage, written to coverage.dat in --build")
    ap.add_argument("--known", default="", help="file of known failures")
    ap.add_argument("--tag", action="append", default=[], help="selects tagged known failures")
    ap.add_argument("--model", default="", help="Verilator: folder of the compiled model (default --build)")
    ap.add_argument("--build-only", action="store_true", help="Verilator: compile the model and stop")
    ap.add_argument("--prebuilt", action="store_true", help="Verilator: run the model in --model as it is")
    ap.add_argument("--profile", action="store_true",
                    help="Verilator: build with --prof-cfuncs and gprof; the run leaves gmon.out in --build")
    ap.add_argument("--jobs", type=int, default=4, help="Verilator: parallel C++ compile jobs")
    ap.add_argument("--quick-build", action="store_true",
                    help="Verilator: compile the generated code without optimization, for a model that runs briefly")
    ap.add_argument("--random-start", type=int, default=0, metavar="SEED",
                    help="every flop and memory starts from a random value drawn from SEED (non-zero)")
    ap.add_argument("--random-module", default="", help="Poppy: module whose instances start at random")
    ap.add_argument("--netlist", action="store_true", help="Poppy: a gate-level run, cell timing off")
    ap.add_argument("--threads", type=int, default=0, help="Poppy: threads of the compile and the run")
    args = ap.parse_args()
    if args.random_start and args.sim == "poppy" and not args.random_module:
        ap.error("--random-start on Poppy needs --random-module")
    if args.netlist and args.sim != "poppy":
        ap.error("--netlist is for Poppy")
    if (args.build_only or args.prebuilt) and args.sim != "verilator":
        ap.error("--build-only and --prebuilt are for Verilator")

    sources, incdirs, defines = [], [], []
    for fl in args.filelists:
        s, i, d = read_filelist(Path(fl).resolve())
        sources += s
        incdirs += i
        defines += d
    sources += [str(Path(s).resolve()) for s in args.source]
    seen = set()
    sources = [s for s in sources if not (s in seen or seen.add(s))]

    build = Path(args.build).resolve()
    if build.exists() and (args.sim == "poppy" or args.model):
        shutil.rmtree(build)
    build.mkdir(parents=True, exist_ok=True)
    args.build = str(build)
    args.model = str(Path(args.model).resolve()) if args.model else args.build
    results = build / "results.xml"
    for stale in (results, build / "coverage.dat", build / "cover_points.json"):
        if stale.exists():
            stale.unlink()

    env = dict(os.environ)
    pypath = [str(Path(p).resolve()) for p in args.pythonpath]
    env["PYTHONPATH"] = os.pathsep.join(pypath + [env.get("PYTHONPATH", "")]).strip(os.pathsep)
    env["COCOTB_TEST_MODULES"] = args.module
    env["COCOTB_TOPLEVEL"] = args.top
    env["COCOTB_RANDOM_SEED"] = str(args.seed)
    env["COCOTB_RESULTS_FILE"] = str(results)
    if args.testcase:
        # A bare name selects that test alone, as the runner's own filter does, and not every test
        # whose name contains it. Anything else is taken as a regular expression.
        plain = re.fullmatch(r"\w+", args.testcase)
        env["COCOTB_TEST_FILTER"] = rf"\.{args.testcase}$" if plain else args.testcase
    env["PYGPI_PYTHON_BIN"] = sys.executable
    libpython = subprocess.check_output(["cocotb-config", "--libpython"], text=True).strip()
    entry = subprocess.check_output([sys.executable, "-m", "cocotb_tools.config", "--pygpi-entry-point"], text=True).strip()
    env["GPI_USERS"] = f"{libpython};{entry}"

    sim_log = build / "simulator.log"
    if args.sim == "poppy":
        with tee_output(sim_log):
            rc = run_poppy(args, sources, incdirs, defines, env)
    else:
        sys.path[:0] = pypath
        os.environ["PYTHONPATH"] = env["PYTHONPATH"]
        runner = verilator_runner(args)
        if not args.prebuilt:
            rc = build_verilator(args, runner, sources, incdirs, defines)
            if rc or args.build_only:
                print("rp_sim: model of {} in {} {}".format(args.top, args.model, "failed" if rc else "built"))
                return rc
        elif not (Path(args.model) / args.top).exists():
            print(f"rp_sim: no model of {args.top} in {args.model}")
            print("0 passed, 1 failed")
            return 1
        with tee_output(sim_log):
            rc = run_verilator(args, runner, env)

    no_coverage = args.coverage and args.sim == "verilator" and not (build / "coverage.dat").exists()
    if no_coverage:
        print(f"rp_sim: the coverage run of {args.top} wrote no coverage.dat")

    # every failed assertion or $error counts against the test whose time window holds it
    tags = [args.sim] + args.tag + (["random"] if args.random_start else [])
    known = read_known(args.known, tags)
    failures, unread = read_failures(sim_log, args.sim)
    windows, step = test_windows(results)
    fired, stray = attribute(failures, windows, step, args.sim)
    counts = count_results(results, known, fired)
    if counts is None:
        print(f"rp_sim: no results file from {args.top} ({args.sim}), simulator status {rc}")
        print("0 passed, 1 failed")
        return 1
    passed, failed, known_failed = counts

    # assertion status of the run
    holds_known = any(name in known for name, _, _ in windows)
    if failures or holds_known:
        where = [f"{len(hits)} in {name}" + (" (known failure)" if name in known else "")
                 for name, hits in fired.items()]
        if stray:
            where.append(f"{len(stray)} in no single test")
        print(f"rp_sim: {len(failures)} assertion failure(s) or $error(s) reported" +
              (": " + ", ".join(where) if where else ""))
    for name, hits in fired.items():
        if name in known:
            print(f"rp_sim: in known failure {name}, the first {hits[0]}")

    if unread or stray:
        for line in unread[:5]:
            print(f"rp_sim: FAILED the run, a message of the simulator that could not be read: {line}")
        for shown, names in stray[:5]:
            within = f"may lie in {' or '.join(names)}" if names else "lies in no test"
            print(f"rp_sim: FAILED the run, a failure that {within}, {shown}")
        failed += 1
    elif rc != 0 and not failures:
        print(f"rp_sim: the simulator exited with status {rc} and reported no failed assertion or $error")
        failed += 1
    if no_coverage:
        failed += 1
    if passed + failed + known_failed == 0:
        print(f"rp_sim: {args.top} ran no test")
        print("0 passed, 1 failed")
        return 1
    if known_failed:
        print(f"rp_sim: {known_failed} known failure(s) not counted, listed in {args.known}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
