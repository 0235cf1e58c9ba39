#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build the benches and run the test list
# =============================================================================

import argparse
import os
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TEST_LIST = ROOT / "dv" / "tests" / "tests.txt"
TIMEOUT_SECONDS = 600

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
        return "top_" + self.build if self.bench == "top" else self.bench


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


def run_logged(command, log, cwd):
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(c) for c in command) + "\n")
        handle.flush()
        result = subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0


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
    flags = ["--cc", "--exe", "--build", "-j", str(jobs), "--assert", "--x-initial", "unique",
             "--x-assign", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--top-module", top, "--Mdir", str(work / "obj"), "-o", "sim",
             "-CFLAGS", "-std=c++17 -O1", "-MAKEFLAGS", f"-j{jobs}"]
    if coverage:
        flags += ["--coverage-line", "--coverage-user"]
    ok = run_logged(command + flags + extra + sources, work / "build.log", ROOT)
    binary = work / "obj" / "sim"
    return binary if ok and binary.exists() else None


def build_coarse(build_dir, sim, coverage, jobs):
    sources = [str(ROOT / "rtl" / "common" / "prt_pkg.sv"),
               str(ROOT / "dv" / "unit" / "coarse" / "tb_coarse.sv"),
               str(ROOT / "dv" / "unit" / "coarse" / "tb_coarse.cpp")]
    extra = ["-I" + str(ROOT / "rtl" / "common")]
    for folder in ("common", "macros", "coarse"):
        extra += ["-y", str(ROOT / "rtl" / folder)]
    return verilate(build_dir, "coarse", sim, coverage, jobs, sources, "tb_coarse", extra)


def build_top(build_dir, build, sim, coverage, jobs):
    tb = ROOT / "dv" / "tb"
    sources = [str(tb / "tb_main.cpp"), str(tb / "tb_env.cpp"), str(tb / "tb_tests.cpp")] + MODEL_SOURCES
    extra = ["-F", str(ROOT / "rtl" / f"prt_{build}.f"),
             "-CFLAGS", f"-I{ROOT / 'dv' / 'model'} -I{ROOT / 'sw'} -DPRT_BUILD={1 if build == 'm' else 0}"]
    return verilate(build_dir, "top_" + build, sim, coverage, jobs, sources, "prt_top", extra)


# =============================================================================
# Runs
# =============================================================================

def run_test(test, binary, build_dir, coverage):
    work = build_dir / "runs"
    work.mkdir(parents=True, exist_ok=True)
    log = work / f"{test.name}.log"
    command = [str(binary)]
    if test.bench != "model":
        command += [f"+test={test.case}", f"+seed={test.seed}",
                    "+verilator+rand+reset+2", f"+verilator+seed+{test.seed}"]
        if coverage:
            command += [f"+coverage={work / (test.name + '.dat')}"]
    start = time.time()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=TIMEOUT_SECONDS)
        passed = result.returncode == 0
        detail = "" if passed else f"exit {result.returncode}"
    except subprocess.TimeoutExpired:
        passed = False
        detail = f"timeout after {TIMEOUT_SECONDS} s"
    if passed:
        text = log.read_text(errors="replace")
        if not re.search(r"^PASS\b", text, re.M) or re.search(r"^FAIL\b", text, re.M):
            passed = False
            detail = "no PASS line"
    if not passed:
        lines = [l for l in log.read_text(errors="replace").splitlines() if l.strip()]
        errors = [l for l in lines if "ERROR" in l or "FAIL" in l or "Error" in l]
        detail += ": " + (errors[0] if errors else (lines[-1] if lines else "no output"))
    return passed, time.time() - start, detail


def main():
    parser = argparse.ArgumentParser(description="Build the benches and run the test list.")
    parser.add_argument("--build-dir", default="build/dv")
    parser.add_argument("--sim", choices=("verilator", "simulator"), default="verilator")
    parser.add_argument("--coverage", action="store_true")
    parser.add_argument("--only", action="append", default=[],
                        help="run only this test, or a comma list; may repeat")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    if args.coverage and args.sim != "verilator":
        sys.exit("line and branch coverage needs --sim verilator")
    jobs = max(1, min(args.jobs, 2))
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

    # Build each bench that a selected test uses
    binaries = {}
    for target in dict.fromkeys(t.target for t in tests):
        if target == "model":
            binaries[target] = build_model(build_dir, jobs)
        elif target == "coarse":
            binaries[target] = build_coarse(build_dir, args.sim, args.coverage, jobs)
        elif target in ("top_w", "top_m"):
            binaries[target] = build_top(build_dir, target[-1], args.sim, args.coverage, jobs)
        else:
            binaries[target] = None
        state = "built" if binaries[target] else "BUILD FAILED, see " + str(build_dir / target / "build.log")
        print(f"{target}: {state}", flush=True)

    passed = failed = 0
    known = []
    for test in tests:
        binary = binaries.get(test.target)
        if binary is None:
            failed += 1
            print(f"FAIL   {test.name}: bench {test.target} did not build", flush=True)
            continue
        ok, seconds, detail = run_test(test, binary, build_dir, args.coverage)
        if ok:
            passed += 1
            note = " (listed as known, now passes)" if test.known else ""
            print(f"PASS   {test.name} ({seconds:.1f} s){note}", flush=True)
        elif test.known:
            known.append(test)
            print(f"KNOWN  {test.name}: {test.reason} ({detail.strip(': ')})", flush=True)
        else:
            failed += 1
            print(f"FAIL   {test.name} ({seconds:.1f} s) {detail.strip(': ')}", flush=True)

    for test in known:
        print(f"known: {test.name}: {test.reason}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
