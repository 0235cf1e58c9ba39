#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build the benches and run the test list
# =============================================================================

import argparse
import fcntl
import fnmatch
import heapq
import os
import re
import shlex
import shutil
import subprocess
import sys
import tempfile
import threading
import time
from concurrent.futures import FIRST_COMPLETED, ThreadPoolExecutor, wait
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TEST_LIST = ROOT / "dv" / "tests" / "tests.txt"
TIMEOUT_SECONDS = 1800
COST_TABLE = ROOT / "dv" / "tests" / "costs.txt"
COST_BANNER = """\
# =============================================================================
# costs.txt : CPU seconds of each job, for longest-first order
# =============================================================================
#
# A runner with --record-costs (make RECORD_COSTS=1) replaces the rows of the
# jobs it ran. Columns: mode (simulator, verilator, coverage, formal or
# mutants), build or test, name, CPU seconds. A test missing here takes the
# mean cost of its like tests on its bench, and any other job runs last."""

MODEL_SOURCES = sorted(str(p) for p in (ROOT / "dv" / "model").glob("prt_*.cpp"))


# =============================================================================
# Test list
# =============================================================================

class Test:
    def __init__(self, name, bench, case, build, seed, expect, reason):
        self.name = name
        self.bench = bench
        self.case = case
        self.build = build
        self.seed = seed
        self.known = expect == "known"
        self.reason = reason

    @property
    def target(self):
        if self.bench in ("top", "model") or self.build not in ("w", "m"):
            return self.bench if self.bench != "top" else "top_" + self.build
        return f"{self.bench}_{self.build}"


def read_tests():
    tests = []
    for number, line in enumerate(TEST_LIST.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split(None, 6)
        if len(fields) < 6 or fields[5] not in ("pass", "known"):
            sys.exit(f"{TEST_LIST}:{number}: expected name bench case build seed pass|known [reason]")
        if fields[5] == "known" and len(fields) < 7:
            sys.exit(f"{TEST_LIST}:{number}: a known failure needs a reason")
        name, bench, case, build, seed, expect = fields[:6]
        reason = fields[6] if len(fields) > 6 else ""
        tests.append(Test(name, bench, case, build, int(seed, 0), expect, reason))
    return tests


# =============================================================================
# Builds
# =============================================================================

def verilator_command(sim):
    if os.environ.get("VERILATOR_CMD") and sim == "verilator":
        return shlex.split(os.environ["VERILATOR_CMD"])
    if sim == "verilator":
        return ["verilator"]
    command = os.environ.get("SIM_VERILATE")
    if not command:
        make_include = ROOT / "tools" / "tools.mk"
        if make_include.exists():
            match = re.search(r"^SIM_VERILATE\s*:?=\s*(.+)$", make_include.read_text(), re.M)
            if match:
                command = match.group(1).strip()
    if not command:
        return None
    return shlex.split(command)


def four_state_command():
    """The simulator command that elaborates or runs one testbench in four states.

    Words that name a file of the repository, such as a script of tools/, are
    made absolute, because tests run in the runs folder.
    """
    command = os.environ.get("SIM_FOUR_STATE")
    if not command:
        make_include = ROOT / "tools" / "tools.mk"
        if make_include.exists():
            match = re.search(r"^SIM_FOUR_STATE\s*:?=\s*(.+)$", make_include.read_text(), re.M)
            if match:
                command = match.group(1).strip()
    if not command:
        return None
    return [str(ROOT / word) if (ROOT / word).is_file() else word for word in shlex.split(command)]


# =============================================================================
# Processes and their CPU time
# =============================================================================

class Usage:
    def __init__(self, wall=0.0, cpu=0.0, memory=0):
        self.wall = wall
        self.cpu = cpu
        self.memory = memory


def run_measured(command, handle, cwd, timeout=None, jobserver=False):
    """Run a command to its end and return its exit status and usage.

    The CPU time is that of the process and of every process below it. A
    command still running at its time-out is killed and returns None.
    """
    start = time.time()
    # Builds keep their own compile jobs, apart from the job server
    env = {k: v for k, v in os.environ.items() if k != "MAKEFLAGS" or jobserver}
    process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT, env=env)
    expired = threading.Event()

    def expire():
        expired.set()
        process.kill()

    timer = threading.Timer(timeout, expire) if timeout else None
    if timer:
        timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        if timer:
            timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    measured = Usage(time.time() - start, usage.ru_utime + usage.ru_stime, usage.ru_maxrss)
    return (None if expired.is_set() else process.returncode), measured


USAGE = {}
USAGE_LOCK = threading.Lock()
USAGE_FILE = []


def record_usage(kind, name, usage):
    """Keep the usage for the cost table and add it to the run's usage.tsv at once."""
    with USAGE_LOCK:
        USAGE[(kind, name)] = usage
        if USAGE_FILE:
            with open(USAGE_FILE[0], "a") as handle:
                handle.write(f"{kind}\t{name}\t{usage.wall:.1f}\t{usage.cpu:.1f}\t{usage.memory // 1024}\n")


def start_usage(path):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("kind\tname\twall_s\tcpu_s\tmax_rss_mb\n")
    USAGE_FILE[:] = [path]


def run_logged(command, log, cwd):
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(c) for c in command) + "\n")
        handle.flush()
        status, usage = run_measured(command, handle, cwd)
    record_usage("build", log.parent.name, usage)
    return status == 0


def build_model(build_dir, jobs):
    out = build_dir / "model" / "model_check"
    out.parent.mkdir(parents=True, exist_ok=True)
    command = ["g++", "-std=c++17", "-O2", "-Wall", "-I", str(ROOT / "dv" / "model"),
               str(ROOT / "dv" / "model" / "model_check.cpp")] + MODEL_SOURCES + ["-o", str(out)]
    ok = run_logged(command, build_dir / "model" / "build.log", ROOT)
    return out if ok else None


def verilate(build_dir, name, sim, coverage, jobs, sources, top, extra):
    command = verilator_command(sim)
    work = build_dir / name
    work.mkdir(parents=True, exist_ok=True)
    if command is None:
        (work / "build.log").write_text("no simulator command: set SIM_VERILATE or tools/tools.mk\n")
        return None
    kind = [] if "--binary" in extra else ["--cc", "--exe", "--build"]
    flags = kind + ["-j", str(jobs), "--assert", "--x-initial", "unique",
             "--x-assign", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--top-module", top, "--Mdir", str(work / "obj"), "-o", "sim",
             "-CFLAGS", "-std=c++17", "-MAKEFLAGS", f"-j{jobs} OPT_FAST=-O1"]
    if coverage:
        flags += ["--coverage-line", "--coverage-user"]
    ok = run_logged(command + flags + extra + sources, work / "build.log", ROOT)
    binary = work / "obj" / "sim"
    return binary if ok and binary.exists() else None


# Unit benches: top, testbench files, kind, packages and per-build options.
# RTL modules are found by name in the unit folders of the RTL root.
# A four_state bench has no Verilator build: the simulator runs it in four
# states, so that unknown values reach its checks, and only with --sim simulator.
UNIT_BENCHES = {
    "coarse":      dict(top="tb_coarse", tb=["coarse/tb_coarse.sv", "coarse/tb_coarse.cpp"]),
    "taps":        dict(top="prt_taps", tb=["taps/tb_taps.cpp"], build_param="BUILD",
                        cflags="-DTAPS_BUILD_M={build}"),
    "taps_c1":     dict(top="prt_taps", tb=["taps/tb_taps.cpp"], build_param="BUILD",
                        params=["-GCOPIES=1"], cflags="-DTAPS_BUILD_M={build} -DTAPS_COPIES=1"),
    "taps_smoke":  dict(top="prt_taps", tb=["taps_smoke/tb_taps_smoke.cpp"], build_param="BUILD",
                        cflags="-DTAPS_BUILD_M={build}"),
    "rotator":     dict(top="prt_tap_rotator", tb=["rotator/tb_rotator.cpp"], build_param="BUILD",
                        model=True, cflags="-DROTATOR_BUILD_M={build} -I{model}"),
    "group":       dict(top="prt_group", tb=["group/tb_group.cpp"], build_param="BUILD",
                        cflags="-DGROUP_BUILD_M={build}"),
    "group_smoke": dict(top="tb_group_smoke", tb=["group_smoke/tb_group_smoke.sv"],
                        build_param="BUILD", seed_param="SEED"),
    "geom":        dict(top="tb_geom", tb=["geom/tb_geom.sv", "geom/tb_geom.cpp"]),
    "geom_queue":  dict(top="tb_geom_queue", tb=["geom_queue/tb_geom_queue.sv"]),
    "amp":         dict(top="tb_amp", tb=["amp/tb_amp.sv", "amp/tb_amp.cpp"],
                        build_param="BUILD_SEL", cflags="-I{tb}/amp -DBUILD_M={build}"),
    "host":        dict(top="prt_host", tb=["host/tb_host.cpp"]),
    "timing":      dict(top="tb_timing", tb=["timing/tb_timing.sv"]),
    "ingress":     dict(top="tb_ingress", tb=["ingress/tb_ingress.sv"], build_param="BUILD"),
    "agc":         dict(top="tb_agc", tb=["agc/tb_agc.sv"]),
    "status":      dict(top="tb_status", tb=["agc/tb_status.sv"]),
    "clutter":     dict(top="tb_clutter", tb=["clutter/tb_clutter.sv"], build_param="BUILD"),
    "noise":       dict(top="tb_noise", tb=["noise/tb_noise.sv"]),
    "agc_sum":     dict(top="tb_agc_sum", tb=["clutter/tb_agc_sum.sv"]),
    "tables":      dict(top="tb_tables_cov", tb=["tables_cov/tb_tables_cov.sv"]),
    "agc_modes":   dict(top="tb_agc_cov", tb=["agc_cov/tb_agc_cov.sv"]),
    "group_cases": dict(top="tb_group_cov", tb=["group_cov/tb_group_cov.sv"], build_param="BUILD"),
    "rotator_x":   dict(top="tb_rotator_x", tb=["rotator_x/tb_rotator_x.sv"], build_param="BUILD",
                        four_state=True),
    "taps_x":      dict(top="tb_taps_x", tb=["taps_x/tb_taps_x.sv"], build_param="BUILD",
                        four_state=True),
}

RTL_PACKAGES = ["common/prt_pkg.sv", "taps/prt_taps_pkg.sv"]


class FourStateBench:
    """A file list that the simulator elaborates and runs at once, in four states."""

    def __init__(self, command, files, top, params):
        self.command = command
        self.files = files
        self.top = top
        self.params = params

    def run_command(self, test):
        return self.command + ["run", str(self.files), self.top, str(test.seed)] + self.params + [
            f"+test={test.case}", f"+seed={test.seed}"]


def build_four_state(build_dir, name, spec, sources, search, params):
    """Write the file list of a four-state bench and elaborate it once."""
    work = build_dir / name
    work.mkdir(parents=True, exist_ok=True)
    command = four_state_command()
    if command is None:
        (work / "build.log").write_text("no four-state command: set SIM_FOUR_STATE or tools/tools.mk\n")
        return None
    files = work / "files.f"
    files.write_text("\n".join(search + sources) + "\n")
    ok = run_logged(command + ["check", str(files), spec["top"]] + params, work / "build.log", ROOT)
    return FourStateBench(command, files, spec["top"], params) if ok else None


def build_unit(build_dir, rtl_dir, bench, build, sim, coverage, jobs):
    spec = UNIT_BENCHES[bench]
    tb_dir = ROOT / "dv" / "unit"
    build_value = 1 if build == "m" else 0
    sources = [str(rtl_dir / p) for p in RTL_PACKAGES]
    sources += [str(f) for f in sorted(rtl_dir.glob(f"*/{spec['top']}.sv"))]
    sources += [str(tb_dir / f) for f in spec["tb"]]
    if spec.get("model"):
        sources += MODEL_SOURCES
    folders = [str(rtl_dir / p.name) for p in sorted(rtl_dir.iterdir()) if p.is_dir()]
    extra = ["-I" + str(rtl_dir / "common")]
    for folder in folders:
        extra += ["-y", folder]
    name = bench if build not in ("w", "m") else f"{bench}_{build}"
    if spec.get("four_state"):
        params = []
        if spec.get("build_param") and build in ("w", "m"):
            params = [f"{spec['build_param']}={build_value}"]
        search = extra[:1] + [f"-y {folder}" for folder in folders]
        return build_four_state(build_dir, name, spec, sources, search, params)
    if spec.get("build_param") and build in ("w", "m"):
        extra += [f"-G{spec['build_param']}={build_value}"]
    extra += spec.get("params", [])
    if not any(f.endswith(".cpp") for f in spec["tb"]):
        extra += ["--binary", "--timing"]
    if spec.get("cflags"):
        extra += ["-CFLAGS", spec["cflags"].format(tb=tb_dir, build=build_value,
                                                   model=ROOT / "dv" / "model")]
    return verilate(build_dir, name, sim, coverage, jobs, sources, spec["top"], extra)


# Harness builds of prt_top: file list and parameters. m1 is build M with one
# window copy, the size at which the tap bank is laid out.
TOP_BUILDS = {
    "w":  dict(files="prt_w.f", params=[]),
    "m":  dict(files="prt_m.f", params=[]),
    "m1": dict(files="prt_m.f", params=["-GTAP_COPIES=1"]),
}


def build_top(build_dir, rtl_dir, build, sim, coverage, jobs):
    tb = ROOT / "dv" / "tb"
    spec = TOP_BUILDS[build]
    sources = sorted(str(p) for p in tb.glob("tb_*.cpp")) + MODEL_SOURCES
    build_m = 1 if build.startswith("m") else 0
    extra = ["-F", str(rtl_dir / spec["files"])] + spec["params"] + [
             "-CFLAGS", f"-I{ROOT / 'dv' / 'model'} -I{ROOT / 'sw'} -DPRT_BUILD={build_m}"]
    return verilate(build_dir, "top_" + build, sim, coverage, jobs, sources, "prt_top", extra)


# =============================================================================
# Schedule
# =============================================================================

def read_costs(mode):
    """CPU seconds of each test and bench build in this mode, from the cost table.

    A test timed only in the simulator takes that time, scaled by the ratio of
    the two modes over the tests timed in both.
    """
    rows = {}
    if COST_TABLE.exists():
        for line in COST_TABLE.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                row_mode, kind, name, seconds = line.split()
                rows.setdefault(row_mode, {})[(kind, name)] = float(seconds)
    costs = dict(rows.get(mode, {}))
    simulator = {key: value for key, value in rows.get("simulator", {}).items() if key[0] == "test"}
    both = [key for key in simulator if key in costs]
    if mode != "simulator" and both:
        ratio = sum(costs[key] for key in both) / max(sum(simulator[key] for key in both), 1.0)
        for key, value in simulator.items():
            costs.setdefault(key, value * ratio)
    return costs


def write_costs(mode):
    """Replace the rows of this run in the cost table and keep the others.

    Steps that run side by side may end together, so the table is locked.
    """
    with open(COST_TABLE, "a+") as table:
        fcntl.flock(table, fcntl.LOCK_EX)
        table.seek(0)
        rows = {}
        for line in table.read().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                row_mode, kind, name, seconds = line.split()
                rows[(row_mode, kind, name)] = seconds
        for (kind, name), usage in USAGE.items():
            rows[(mode, kind, name)] = f"{usage.cpu:.0f}"
        text = [COST_BANNER]
        for (row_mode, kind, name), seconds in sorted(rows.items()):
            text.append(f"{row_mode:<10}  {kind:<5}  {name:<40}  {seconds:>6}")
        table.seek(0)
        table.truncate()
        table.write("\n".join(text) + "\n")


class Slots:
    """Worker slots, at most jobs at once.

    Under make -j a slot beyond the first is a token of make's job server, so
    every step of the CI shares the cores that make was given. Elsewhere the
    first caller opens a job server of its own for the processes below it.
    """

    def __init__(self, jobs):
        self.jobs = jobs
        self.used = 0
        self.tokens = []
        self.fifo = None
        self.own = None
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match:
            try:
                self.fifo = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                self.fifo = None
        if self.fifo is None and jobs > 1:
            self.own = Path(tempfile.mkdtemp(prefix="prt-jobs-")) / "fifo"
            os.mkfifo(self.own)
            self.fifo = os.open(self.own, os.O_RDWR | os.O_NONBLOCK)
            os.write(self.fifo, b"+" * (jobs - 1))
            os.environ["MAKEFLAGS"] = f"-j{jobs} --jobserver-auth=fifo:{self.own}"

    def take(self):
        """Take a slot if one is free now, without waiting."""
        if self.used >= self.jobs:
            return False
        if self.used > 0 and self.fifo is not None:
            try:
                token = os.read(self.fifo, 1)
            except BlockingIOError:
                return False
            if not token:
                return False
            self.tokens.append(token)
        self.used += 1
        return True

    def give(self):
        self.used -= 1
        while self.tokens and len(self.tokens) > max(self.used - 1, 0):
            os.write(self.fifo, self.tokens.pop())

    def close(self):
        while self.tokens:
            os.write(self.fifo, self.tokens.pop())
        if self.own:
            os.close(self.fifo)
            shutil.rmtree(self.own.parent, ignore_errors=True)
            del os.environ["MAKEFLAGS"]


def run_jobs(initial, jobs):
    """Run jobs on up to jobs workers, the highest priority first.

    A job is a pair of priority and function. The function returns the jobs
    that its end makes ready.
    """
    slots = Slots(jobs)
    ready = []
    order = 0
    for priority, function in initial:
        heapq.heappush(ready, (-priority, order, function))
        order += 1
    try:
        with ThreadPoolExecutor(max_workers=jobs) as pool:
            running = set()
            while ready or running:
                while ready and slots.take():
                    running.add(pool.submit(heapq.heappop(ready)[2]))
                # Poll for a token of the job server while jobs are waiting
                waiting = ready and slots.used < jobs
                done, _ = wait(running, timeout=0.5 if waiting else None, return_when=FIRST_COMPLETED)
                for future in done:
                    running.remove(future)
                    slots.give()
                    for priority, function in future.result():
                        heapq.heappush(ready, (-priority, order, function))
                        order += 1
    finally:
        slots.close()


def schedule(tests, build, run, jobs, costs, build_dir):
    """Build the benches and run the tests, longest first.

    A test is ready once its bench is built. A build goes by its own cost and
    that of its longest test, a test by its own cost. A test missing from the
    cost table takes the mean cost of the tests of its bench that run the same
    case, or a case of the same name but for a number at its end, or else of
    every test of its bench.
    """
    by_target = {}
    for test in tests:
        by_target.setdefault(test.target, []).append(test)

    known = [costs[("test", t.name)] for t in tests if ("test", t.name) in costs]
    fallback = sum(known) / len(known) if known else 0.0

    def kind(test):
        return re.sub(r"_\d+$", "", test.case)

    def test_cost(test):
        if ("test", test.name) in costs:
            return costs[("test", test.name)]
        for alike in (lambda t: t.case == test.case, lambda t: kind(t) == kind(test), lambda t: True):
            same = [costs[("test", t.name)] for t in by_target[test.target]
                    if ("test", t.name) in costs and alike(t)]
            if same:
                return sum(same) / len(same)
        return fallback

    results = {}
    failed_builds = []

    def run_one(test, binary):
        results[test.name] = run(test, binary)
        return []

    def build_one(target):
        binary = build(target, by_target[target][0])
        state = "built" if binary else "BUILD FAILED, see " + str(build_dir / target / "build.log")
        print(f"{target}: {state}", flush=True)
        if not binary:
            failed_builds.append(target)
            return []
        return [(test_cost(test), lambda test=test: run_one(test, binary)) for test in by_target[target]]

    run_jobs([(costs.get(("build", target), 0.0) + max(test_cost(t) for t in members),
               lambda target=target: build_one(target))
              for target, members in by_target.items()], jobs)
    return results, bool(failed_builds)


# =============================================================================
# Runs
# =============================================================================

def run_test(test, binary, build_dir, coverage):
    work = build_dir / "runs"
    work.mkdir(parents=True, exist_ok=True)
    log = work / f"{test.name}.log"
    command = [str(binary)]
    if isinstance(binary, FourStateBench):
        command = binary.run_command(test)
    elif test.bench == "model":
        if test.case != "model_check":
            command += [f"+test={test.case}", f"+build={test.build}", f"+seed={test.seed}"]
    else:
        command += [f"+test={test.case}", f"+seed={test.seed}",
                    "+verilator+rand+reset+2", f"+verilator+seed+{test.seed}"]
        if coverage:
            command += [f"+coverage={work / (test.name + '.dat')}",
                        f"+verilator+coverage+file+{work / (test.name + '.dat')}"]
    with open(log, "w") as handle:
        status, usage = run_measured(command, handle, work, TIMEOUT_SECONDS)
    record_usage("test", test.name, usage)
    passed = status == 0
    detail = "" if passed else f"exit {status}"
    if status is None:
        detail = f"timeout after {TIMEOUT_SECONDS} s"
    if passed:
        text = log.read_text(errors="replace")
        claimed = re.search(r"^PASS\b", text, re.M) or re.search(r"^\s*\d+ passed, 0 failed", text, re.M)
        refuted = re.search(r"^FAIL\b", text, re.M) or re.search(r"\d+ passed, [1-9]\d* failed", text)
        if not claimed or refuted:
            passed = False
            detail = "no PASS line" if not claimed else "a case failed"
    if not passed:
        lines = [l for l in log.read_text(errors="replace").splitlines() if l.strip()]
        errors = [l for l in lines if "ERROR" in l or "FAIL" in l or "Error" in l]
        detail += ": " + (errors[0] if errors else (lines[-1] if lines else "no output"))
    return passed, usage, detail


def main():
    parser = argparse.ArgumentParser(description="Build the benches and run the test list.")
    parser.add_argument("--build-dir", default="build/dv")
    parser.add_argument("--rtl-dir", default=str(ROOT / "rtl"))
    parser.add_argument("--sim", choices=("verilator", "simulator"), default="verilator")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--only", action="append", default=[],
                        help="run only this test, or a comma list; may repeat")
    parser.add_argument("--skip", action="append", default=[],
                        help="leave out this test, a comma list or a pattern; may repeat")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--record-costs", action="store_true",
                        help="write the CPU times of this run into the cost table")
    args = parser.parse_args()

    if args.coverage and args.sim != "verilator":
        sys.exit("line and branch coverage needs --sim verilator")
    jobs = max(1, args.jobs)
    rtl_dir = Path(args.rtl_dir).resolve()
    build_dir = Path(args.build_dir).resolve()
    if args.coverage:
        build_dir = build_dir / "coverage"
    build_dir = build_dir / args.sim

    tests = read_tests()
    only = {n for item in args.only for n in item.split(",") if n}
    if only:
        unknown = only - {t.name for t in tests}
        if unknown:
            sys.exit("unknown test: " + ", ".join(sorted(unknown)))
        tests = [t for t in tests if t.name in only]
    skip = [n for item in args.skip for n in item.split(",") if n]
    tests = [t for t in tests if not any(fnmatch.fnmatchcase(t.name, n) for n in skip)]
    four_state = [t for t in tests if UNIT_BENCHES.get(t.bench, {}).get("four_state")]
    if args.sim != "simulator":
        tests = [t for t in tests if t not in four_state]

    # Build each bench that a selected test uses, two compile jobs a build
    def build(target, test):
        if target == "model":
            return build_model(build_dir, 2)
        if test.bench == "top" and test.build in TOP_BUILDS:
            return build_top(build_dir, rtl_dir, test.build, args.sim, args.coverage, 2)
        if test.bench in UNIT_BENCHES:
            return build_unit(build_dir, rtl_dir, test.bench, test.build, args.sim, args.coverage, 2)
        return None

    mode = "coverage" if args.coverage else args.sim
    start_usage(build_dir / "usage.tsv")
    results, build_failed = schedule(tests, build, lambda test, binary: run_test(
        test, binary, build_dir, args.coverage), jobs, read_costs(mode), build_dir)
    if args.record_costs:
        write_costs(mode)

    passed = failed = 0
    known = []
    for test in tests:
        if test.name not in results:
            failed += 1
            print(f"FAIL   {test.name}: bench {test.target} did not build", flush=True)
            continue
        ok, usage, detail = results[test.name]
        seconds = usage.wall
        if ok:
            passed += 1
            note = " (listed as known, now passes)" if test.known else ""
            print(f"PASS   {test.name} ({seconds:.1f} s, CPU {usage.cpu:.1f} s){note}", flush=True)
        elif test.known:
            known.append(test)
            print(f"KNOWN  {test.name}: {test.reason} ({detail.strip(': ')})", flush=True)
        else:
            failed += 1
            print(f"FAIL   {test.name} ({seconds:.1f} s) {detail.strip(': ')}", flush=True)

    for test in known:
        print(f"known: {test.name}: {test.reason}")
    if args.sim != "simulator":
        for test in four_state:
            print(f"not run: {test.name}: four-state bench, runs with --sim simulator")
    print(f"{passed} passed, {failed} failed")

    # A bench that does not build is never a test failure: the mutant runner
    # tells the two apart by the exit status
    if build_failed:
        return 2
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
