#!/usr/bin/env python3
# =============================================================================
# coverage.py : merged line, branch and cover point report
# =============================================================================

import argparse
import os
import re
import shlex
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402
COVERAGE_DIR = ROOT / "dv" / "coverage"
LEFT_OUT = COVERAGE_DIR / "left_out.txt"
LINE_GOAL = 90.0
BRANCH_GOAL = 90.0
RUN_TIMEOUT = 600

# The grouper benches of the coverage flow compile their model unoptimized,
# which takes a third off their long builds and adds seconds to their runs.
# The other benches run several times slower so, for little gain.
QUICK_BENCHES = {"group_smoke_w", "group_smoke_m", "group_cov_w", "group_cov_m"}

# Decision arms that Verilator records as line points
BRANCH_KINDS = ("if", "else", "elsif", "case")

# =============================================================================
# Unit benches
# =============================================================================
#
# name, top module, bench sources, options, runs (plusargs of each run).
# Each bench is built with the options of its own run script, and starts
# from random state only where that script does.

SEEDS_AMP = ["+seed=20261220"]
RANDOM_STATE = ["--x-initial", "unique", "--x-assign", "unique"]
RANDOM_RUN = ["+verilator+rand+reset+2", "+verilator+seed+1"]


def unit_benches():
    unit = ROOT / "dv" / "unit"
    benches = []
    for name, value in (("w", 0), ("m", 1)):
        benches += [
            ("amp_" + name, "tb_amp",
             [unit / "amp" / "tb_amp.sv", unit / "amp" / "tb_amp.cpp"],
             [f"-GBUILD_SEL={value}", "-CFLAGS", f"-DBUILD_M={value} -I{unit / 'amp'}"],
             [SEEDS_AMP]),
            ("group_" + name, "prt_group",
             [unit / "group" / "tb_group.cpp"],
             [f"-GBUILD={value}", "-CFLAGS", f"-DGROUP_BUILD_M={value}"] + RANDOM_STATE,
             [["+seed=1"] + RANDOM_RUN]),
            ("group_smoke_" + name, "tb_group_smoke",
             [unit / "group_smoke" / "tb_group_smoke.sv"],
             ["--binary", "--timing", f"-GBUILD={value}", "-GSEED=1"],
             [[]]),
            ("taps_" + name, "prt_taps",
             [unit / "taps" / "tb_taps.cpp"],
             [f"-GBUILD={value}", "-CFLAGS", f"-DTAPS_BUILD_M={value}"] + RANDOM_STATE,
             [["+seed=1"] + RANDOM_RUN]),
            ("taps_smoke_" + name, "prt_taps",
             [unit / "taps_smoke" / "tb_taps_smoke.cpp"],
             [f"-GBUILD={value}", "-CFLAGS", f"-DTAPS_BUILD_M={value}"] + RANDOM_STATE,
             [[f"+test={t}", "+seed=1"] + RANDOM_RUN for t in ("impulse", "random", "fullscale", "flush", "reset")]),
            ("rotator_" + name, "prt_tap_rotator",
             [unit / "rotator" / "tb_rotator.cpp"] + sorted((ROOT / "dv" / "model").glob("prt_*.cpp")),
             [f"-GBUILD={value}", "-CFLAGS", f"-DROTATOR_BUILD_M={value} -I{ROOT / 'dv' / 'model'}"] + RANDOM_STATE,
             []),
            ("clutter_" + name, "tb_clutter",
             [unit / "clutter" / "tb_clutter.sv"],
             ["--binary", "--timing", f"-GBUILD={value}"],
             [[]]),
            ("ingress_" + name, "tb_ingress",
             [unit / "ingress" / "tb_ingress.sv"],
             ["--binary", "--timing", f"-GBUILD={value}"],
             [[]]),
        ]
    benches += [
        ("geom", "tb_geom",
         [unit / "geom" / "tb_geom.sv", unit / "geom" / "tb_geom.cpp"], [], [["+seed=1"]]),
        ("host", "prt_host", [unit / "host" / "tb_host.cpp"], [], [[]]),
        ("agc", "tb_agc", [unit / "agc" / "tb_agc.sv"], ["--binary", "--timing"], [[]]),
        ("agc_sum", "tb_agc_sum", [unit / "clutter" / "tb_agc_sum.sv"], ["--binary", "--timing"], [[]]),
        ("status", "tb_status", [unit / "agc" / "tb_status.sv"], ["--binary", "--timing"], [[]]),
        ("noise", "tb_noise", [unit / "noise" / "tb_noise.sv"], ["--binary", "--timing"], [[]]),
        ("timing", "tb_timing", [unit / "timing" / "tb_timing.sv"], ["--binary", "--timing"], [[]]),
    ]

    # Benches of the coverage flow, one folder per unit
    for folder in sorted(unit.glob("*_cov")):
        for bench in read_bench_list(folder):
            benches.append(bench)
    return benches


# Runner bench names of the coverage benches that go by another name here
LISTED_NAMES = {"agc_modes": "agc_cov", "group_cases_w": "group_cov_w", "group_cases_m": "group_cov_m"}


def take_listed_runs(benches):
    """Unit lines of the test list run on the coverage bench of their name.

    Each one becomes a run of that bench with the runner's arguments, so the
    bench is built once. The names are returned for the runner to leave out.
    A line listed as a known failure stays with the runner.
    """
    by_name = {bench[0]: bench for bench in benches}
    taken = []
    for test in run_tests.read_tests():
        name = test.bench if test.build not in ("w", "m") else f"{test.bench}_{test.build}"
        name = LISTED_NAMES.get(name, name)
        if test.bench in ("top", "model") or test.known or name not in by_name:
            continue
        by_name[name][4].append([f"+test={test.case}", f"+seed={test.seed}",
                                 "+verilator+rand+reset+2", f"+verilator+seed+{test.seed}"])
        taken.append(test.name)
    return taken


def read_bench_list(folder):
    """A coverage bench folder holds bench.txt: name top options, then runs."""
    listing = folder / "bench.txt"
    if not listing.exists():
        return []
    benches = []
    for line in listing.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        name, top, sources, options, runs = (f.strip() for f in line.split("|"))
        benches.append((name, top, [folder / s for s in sources.split()], shlex.split(options),
                        [shlex.split(r) for r in runs.split(";")]))
    return benches


# =============================================================================
# Builds and runs
# =============================================================================

def cover_sources():
    return sorted(str(p) for p in COVERAGE_DIR.glob("prt_*_cover.sv"))


def logged(command, log, cwd, timeout=None, env=None, usage=None):
    with open(log, "w") as handle:
        handle.write(" ".join(shlex.quote(str(c)) for c in command) + "\n")
        handle.flush()
        if usage:
            status, measured = run_tests.run_measured([str(c) for c in command], handle, cwd, timeout)
            run_tests.record_usage(usage[0], usage[1], measured)
            if status is None:
                handle.write(f"timeout after {timeout} s\n")
                return 124
            return status
        try:
            result = subprocess.run([str(c) for c in command], cwd=cwd, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=timeout, env=env)
        except subprocess.TimeoutExpired:
            handle.write(f"timeout after {timeout} s\n")
            return 124
    return result.returncode


def build_unit(bench, build_dir, rtl, jobs):
    name, top, sources, options, _ = bench
    work = build_dir / "unit" / name
    work.mkdir(parents=True, exist_ok=True)
    binary_main = "--binary" in options
    # At -O1 the unit benches compiled 16 to 31 % faster than at the default
    # -Os and ran no slower, with the same coverage data
    level = "-O0" if name in QUICK_BENCHES else "-O1"
    command = ["verilator", "--assert", "-j", str(jobs), "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--coverage-line", "--coverage-user", "--top-module", top,
               "--Mdir", work / "obj", "-o", "sim", "-MAKEFLAGS", f"-j{jobs} OPT_FAST={level} OPT_GLOBAL=-O1",
               f"+define+PRT_COV_TOP={top}", "-I" + str(rtl / "common")]
    if not binary_main:
        command += ["--cc", "--exe", "--build", "-CFLAGS", "-std=c++17"]
    command += options
    command += ["-F", rtl / "prt_w.f"]
    for folder in ("common", "macros", "clutter", "noise"):
        command += ["-y", rtl / folder]
    command += cover_sources()
    command += [COVERAGE_DIR / "prt_cov_hook.sv", COVERAGE_DIR / "prt_cov_hook.cpp"]
    command += sources
    status = logged(command, work / "build.log", ROOT, usage=("build", "unit:" + name))
    binary = work / "obj" / "sim"
    return binary if status == 0 and binary.exists() else None


def run_unit(bench, binary, build_dir):
    name, _, _, _, runs = bench
    work = build_dir / "unit" / name
    results = []
    for index, plusargs in enumerate(runs):
        data = work / f"run{index}.dat"
        if data.exists():
            data.unlink()
        log = work / f"run{index}.log"
        status = logged([binary] + plusargs + [f"+coverage={data}"], log, work, RUN_TIMEOUT,
                        usage=("test", f"unit:{name}/run{index}"))
        text = log.read_text(errors="replace")
        counts = re.findall(r"^\s*(\d+) passed, (\d+) failed", text, re.M)
        passed = status == 0 and bool(counts) and int(counts[-1][1]) == 0
        default = work / "coverage.dat"
        if default.exists():
            if data.exists():
                default.unlink()
            else:
                default.rename(data)
        results.append((f"{name}/run{index}", passed, data.exists(), log))
    return results


def read_left_out():
    """Tests whose points the rest of the run also hits, one name a line."""
    names = []
    for line in LEFT_OUT.read_text().splitlines():
        name = line.split("#", 1)[0].strip()
        if name:
            names.append(name)
    unknown = set(names) - {t.name for t in run_tests.read_tests()}
    if unknown:
        sys.exit(f"{LEFT_OUT}: not in the test list: {', '.join(sorted(unknown))}")
    return names


def run_test_list(build_dir, jobs, taken, left_out, record_costs):
    """The other lines of the test list through the runner, with the hook bound into prt_top."""
    command = ["verilator", "+define+PRT_COV_TOP=prt_top"] + cover_sources()
    command += [str(COVERAGE_DIR / "prt_cov_hook.sv"), str(COVERAGE_DIR / "prt_cov_hook.cpp")]
    # The harness writes its own data where its coverage code builds, and the
    # hook writes the same file otherwise, so both may run.
    env = dict(os.environ, VERILATOR_CMD=" ".join(shlex.quote(c) for c in command))
    log = build_dir / "tests.log"
    # The 200-scene lines of the accuracy target repeat the random-scene test
    # on more seeds and add no coverage, and so do the full-range scenes with
    # intra-pulse Doppler and the full-range CW scenes. Line 0 of the
    # 200-scene test runs under make long and is listed in left_out.txt.
    status = logged([sys.executable, ROOT / "dv" / "run_tests.py", "--build-dir", build_dir,
                     "--sim", "verilator", "--coverage", "--jobs", str(jobs),
                     "--skip", "top_rms_error_200_w_[1-7]", "--skip", "top_full_doppler_[wm]_*",
                     "--skip", "top_full_cw_[wm]_*", "--skip", "top_full_cw_format_[wm]_*",
                     "--skip", "top_full_doppler_format_[wm]",
                     "--skip", "top_full_scenes_[wm]_[1-7]",
                     "--skip", ",".join(taken + left_out)] + (["--record-costs"] if record_costs else []),
                    log, ROOT, env=env)
    return status, log


# =============================================================================
# Coverage data
# =============================================================================

def parse_dat(path):
    points = []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        body, count = line[3:].rsplit("' ", 1)
        fields = {}
        for item in body.split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(count)))
    return points


def merge(dat_files, rtl):
    """Sum counts over tests, builds and instances for each source point."""
    merged = defaultdict(int)
    rtl = rtl.resolve()
    for dat in dat_files:
        for fields, count in parse_dat(dat):
            source = Path(fields.get("f", ""))
            if not source.is_absolute():
                source = (ROOT / source)
            kind = fields.get("page", "").split("/")[0]
            source = source.resolve()
            if kind == "v_user" and source.is_relative_to(COVERAGE_DIR):
                relative = source.relative_to(ROOT)
            elif source.is_relative_to(rtl):
                relative = source.relative_to(rtl)
            else:
                continue
            key = (str(relative), int(fields.get("l", 0)), fields.get("n", ""), kind,
                   fields.get("o", ""), fields.get("S", fields.get("l", "")))
            merged[key] += count
    return merged


def read_exclusions(path, rtl):
    """FILE, FILE:LINE, FILE:FIRST-LAST, FILE:/TEXT/ or FILE:/FIRST/../LAST/, then a reason.

    TEXT may hold spaces but no slash.
    """
    exclusions = []
    if not path.exists():
        return exclusions
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        match = re.fullmatch(r"\s*(\S+?)(?::(/[^/]+/(?:\.\./[^/]+/)?|\S+))?(?:\s+(.*))?", line)
        if not match or not (match.group(3) or "").strip():
            sys.exit(f"{path}:{number}: every exclusion needs a reason")
        source, selector, reason = match.group(1), match.group(2) or "", match.group(3).strip()
        if source == "cover":
            exclusions.append(("cover", selector, 0, reason))
            continue
        for first, last in select_lines(rtl / source, selector, f"{path}:{number}"):
            exclusions.append((source, first, last, reason))
    return exclusions


def select_lines(source, selector, where):
    if not selector:
        return [(0, 1 << 30)]
    match = re.fullmatch(r"(\d+)(?:-(\d+))?", selector)
    if match:
        return [(int(match.group(1)), int(match.group(2) or match.group(1)))]
    match = re.fullmatch(r"/(.+?)/(?:\.\./(.+)/)?", selector)
    if not match:
        sys.exit(f"{where}: expected FILE[:LINE[-LINE]], FILE:/TEXT/ or FILE:/FIRST/../LAST/")
    if not source.exists():
        sys.exit(f"{where}: no file {source}")
    text = source.read_text(errors="replace").splitlines()
    ranges = []
    for index, content in enumerate(text, 1):
        if match.group(1) not in content:
            continue
        last = index
        if match.group(2):
            last = next((i for i in range(index, len(text) + 1) if match.group(2) in text[i - 1]), None)
            if last is None:
                sys.exit(f"{where}: no line with {match.group(2)!r} after line {index}")
        ranges.append((index, last))
    if not ranges:
        sys.exit(f"{where}: no line of {source} holds {match.group(1)!r}")
    return ranges


def excluded(exclusions, source, line):
    return any(source == f and first <= line <= last for f, first, last, _ in exclusions)


def span(text, line):
    match = re.fullmatch(r"(\d+)(?:-(\d+))?", text)
    if not match:
        return [line]
    first = int(match.group(1))
    return list(range(first, int(match.group(2) or first) + 1))


def unit_of(source):
    parts = Path(source).parts
    return parts[0] if len(parts) > 1 else "top"


def planned_cover_points():
    """Labels of the cover properties in the bind files, the test plan's cover points."""
    names = []
    for source in cover_sources():
        names += re.findall(r"(\w+)\s*:\s*cover\s+property", Path(source).read_text())
    return names


def summarize(merged, exclusions):
    lines = defaultdict(lambda: None)
    branches = {}
    covers = defaultdict(int)
    for (source, line, column, kind, comment, lines_text), count in merged.items():
        if kind == "v_user":
            covers[comment] += count
            continue
        if excluded(exclusions, source, line):
            continue
        if kind == "v_line":
            # A line is hit only when every block that covers it was hit
            for number in span(lines_text, line):
                if excluded(exclusions, source, number):
                    continue
                key = (source, number)
                lines[key] = count if lines[key] is None else min(lines[key], count)
        if kind == "v_branch" or (kind == "v_line" and comment in BRANCH_KINDS):
            key = (source, line, column, comment)
            branches[key] = branches.get(key, 0) + count
    return dict(lines), branches, covers


# =============================================================================
# Report
# =============================================================================

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report(merged, exclusions, out_dir):
    lines, branches, covers = summarize(merged, exclusions)
    units = sorted({unit_of(s) for s, _ in lines} | {unit_of(s) for s, *_ in branches})
    rows = []
    for unit in units + ["total"]:
        pick = (lambda s: True) if unit == "total" else (lambda s, u=unit: unit_of(s) == u)
        line_keys = [k for k in lines if pick(k[0])]
        branch_keys = [k for k in branches if pick(k[0])]
        line_hit = sum(1 for k in line_keys if lines[k] > 0)
        branch_hit = sum(1 for k in branch_keys if branches[k] > 0)
        rows.append((unit, line_hit, len(line_keys), branch_hit, len(branch_keys)))

    text = ["Unit         Lines                 Branches",
            "-----------  --------------------  --------------------"]
    for unit, line_hit, line_total, branch_hit, branch_total in rows:
        text.append(f"{unit:<11}  {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):6.1f} %"
                    f"  {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):6.1f} %")
    text.append("")
    waived = {name for kind, name, _, _ in exclusions if kind == "cover"}
    text.append("Cover point                                            Count")
    text.append("-----------------------------------------------------  ----------")
    planned = planned_cover_points()
    for name in planned:
        note = "  excluded" if name in waived else ""
        text.append(f"{name:<53}  {covers.get(name, 0):>10}{note}")
    missed_covers = [n for n in planned if covers.get(n, 0) == 0 and n not in waived]
    hit = sum(1 for n in planned if covers.get(n, 0) > 0)
    text.append(f"{hit} of {len(planned)} cover points hit, {len(waived)} excluded")

    # Per file, for new files whose figures are compared with their unit
    files = sorted({s for s, _ in lines} | {s for s, *_ in branches})
    per_file = ["File                                  Lines                 Branches"]
    for source in files:
        line_keys = [k for k in lines if k[0] == source]
        branch_keys = [k for k in branches if k[0] == source]
        line_hit = sum(1 for k in line_keys if lines[k] > 0)
        branch_hit = sum(1 for k in branch_keys if branches[k] > 0)
        per_file.append(f"{source:<36}  {line_hit:>5}/{len(line_keys):<5} "
                        f"{percent(line_hit, len(line_keys)):6.1f} %  {branch_hit:>5}/{len(branch_keys):<5} "
                        f"{percent(branch_hit, len(branch_keys)):6.1f} %")
    (out_dir / "coverage_files.txt").write_text("\n".join(per_file) + "\n")

    uncovered = [f"{s}:{n} line" for (s, n), c in sorted(lines.items()) if c == 0]
    uncovered += [f"{s}:{l} {comment}" for (s, l, _, comment), c in sorted(branches.items()) if c == 0]
    (out_dir / "uncovered.txt").write_text("\n".join(uncovered) + "\n")
    (out_dir / "coverage.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))

    _, line_hit, line_total, branch_hit, branch_total = rows[-1]
    return (percent(line_hit, line_total), percent(branch_hit, branch_total), missed_covers)


def file_figures(merged, exclusions):
    """Lines and branches hit and in total per file, and the cover points hit."""
    lines, branches, covers = summarize(merged, exclusions)
    figures = defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), count in lines.items():
        figures[source][0] += count > 0
        figures[source][1] += 1
    for (source, *_), count in branches.items():
        figures[source][2] += count > 0
        figures[source][3] += 1
    return {s: tuple(f) for s, f in figures.items()}, {n for n, c in covers.items() if c > 0}


def check_left_out(dat_files, merged, exclusions, rtl):
    """Where the data holds the left-out tests, the figures without them must be the same."""
    names = set(read_left_out())
    left = [d for d in dat_files if d.parent.name == "runs" and d.stem in names]
    if not left:
        return []
    rest = merge([d for d in dat_files if d not in left], rtl)
    full_files, full_covers = file_figures(merged, exclusions)
    rest_files, rest_covers = file_figures(rest, exclusions)
    changed = [s for s in full_files if full_files[s] != rest_files.get(s)]
    changed += sorted(full_covers - rest_covers)
    print(f"left-out tests: {len(left)} of {len(names)} ran, "
          + ("figures the same without them" if not changed else "they add " + ", ".join(changed)))
    return [f"left-out tests add coverage in {name}" for name in changed]


def changed_lines(rtl, revision):
    """Lines of each RTL file added or changed since a revision, by git diff."""
    result = subprocess.run(["git", "diff", "-U0", "--no-color", revision, "--", str(rtl)],
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"git diff against {revision} failed: {result.stderr.strip()}")
    changed = defaultdict(set)
    source = None
    for line in result.stdout.splitlines():
        if line.startswith("+++ "):
            name = line[4:]
            source = None if name == "/dev/null" else str((ROOT / name[2:]).resolve().relative_to(rtl))
        elif line.startswith("@@") and source:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            first, count = int(match.group(1)), int(match.group(2) or 1)
            changed[source].update(range(first, first + count))
    return changed


def report_new(merged, exclusions, out_dir, rtl, revision):
    """Lines and branches on lines changed since the revision against the rest."""
    lines, branches, _ = summarize(merged, exclusions)
    changed = changed_lines(rtl, revision)
    groups = {"new": [0, 0, 0, 0], "rest": [0, 0, 0, 0]}
    for (source, number), count in lines.items():
        group = groups["new" if number in changed.get(source, ()) else "rest"]
        group[0] += count > 0
        group[1] += 1
    for (source, number, _, _), count in branches.items():
        group = groups["new" if number in changed.get(source, ()) else "rest"]
        group[2] += count > 0
        group[3] += 1
    text = [f"RTL changed since {revision}",
            "Part   Lines                 Branches",
            "-----  --------------------  --------------------"]
    for name, (line_hit, line_total, branch_hit, branch_total) in groups.items():
        text.append(f"{name:<5}  {line_hit:>5}/{line_total:<5} {percent(line_hit, line_total):6.1f} %"
                    f"  {branch_hit:>5}/{branch_total:<5} {percent(branch_hit, branch_total):6.1f} %")
    uncovered = [f"{s}:{n} line" for (s, n), c in sorted(lines.items())
                 if c == 0 and n in changed.get(s, ())]
    uncovered += [f"{s}:{n} {comment}" for (s, n, _, comment), c in sorted(branches.items())
                  if c == 0 and n in changed.get(s, ())]
    text += ["", "Uncovered in the changed lines"] + (uncovered or ["none"])
    (out_dir / "coverage_new.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Run every test with coverage and report the RTL.")
    parser.add_argument("--build-dir", default="build/cov")
    parser.add_argument("--rtl-dir", default=os.environ.get("RTL_DIR", "rtl"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--report-only", action="store_true", help="merge the data already there")
    parser.add_argument("--skip-test-list", action="store_true",
                        help="unit benches only, for a quick look")
    parser.add_argument("--only", default="", help="comma list of unit bench names")
    parser.add_argument("--record-costs", action="store_true",
                        help="write the CPU times of this run into the cost table")
    parser.add_argument("--with-left-out", action="store_true",
                        help="also run the tests of left_out.txt and check that they add no point")
    parser.add_argument("--new-since", default="", metavar="REV",
                        help="also report the lines changed since this git revision against the rest")
    args = parser.parse_args()

    jobs = max(1, args.jobs)
    build_dir = (ROOT / args.build_dir).resolve()
    rtl = (ROOT / args.rtl_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    failures = []

    if not args.report_only:
        start = time.time()
        if not args.only:
            for stale in build_dir.rglob("*.dat"):
                stale.unlink()
        benches = unit_benches()
        taken = take_listed_runs(benches)
        left_out = [] if args.with_left_out else read_left_out()
        if args.only:
            wanted = set(args.only.split(","))
            benches = [b for b in benches if b[0] in wanted]

        # The test list and the unit benches share the workers, the test list
        # first because it holds the longest runs, then the unit benches by
        # their cost in the table
        costs = run_tests.read_costs("coverage")
        status_log = []

        def test_list():
            status_log.append(run_test_list(build_dir, jobs, taken, left_out, args.record_costs))
            return []

        def unit(bench):
            binary = build_unit(bench, build_dir, rtl, 2)
            if binary is None:
                failures.append(f"{bench[0]}: build failed, see {build_dir / 'unit' / bench[0] / 'build.log'}")
                print(f"BUILD FAILED {bench[0]}", flush=True)
                return []
            for run, passed, has_data, log in run_unit(bench, binary, build_dir):
                state = "PASS" if passed else "FAIL"
                print(f"{state:<6} {run}{'' if has_data else ' (no coverage data)'}", flush=True)
                if not passed:
                    failures.append(f"{run}: failed, see {log}")
                if not has_data:
                    failures.append(f"{run}: wrote no coverage data")
            return []

        def unit_cost(bench):
            return costs.get(("build", "unit:" + bench[0]), 0.0) + sum(
                costs.get(("test", f"unit:{bench[0]}/run{index}"), 0.0) for index in range(len(bench[4])))

        # Benches of one top and the same options verilate to the same model,
        # so they build one after another and the later ones compile from the
        # compiler cache
        alike = {}
        for bench in benches:
            alike.setdefault((bench[1], tuple(bench[3])), []).append(bench)
        work = [(sum(unit_cost(b) for b in group), lambda group=group: [j for b in group for j in unit(b)])
                for group in alike.values()]
        if not args.skip_test_list and not args.only:
            work.append((float("inf"), test_list))
        run_tests.start_usage(build_dir / "usage.tsv")
        run_tests.run_jobs(work, jobs)
        if status_log:
            status, log = status_log[0]
            print(log.read_text(errors="replace").split("\n", 1)[-1], end="", flush=True)
            if status != 0:
                failures.append(f"test list: runner exit {status}, see {log}")
        if args.record_costs:
            run_tests.write_costs("coverage")
        print(f"runs took {time.time() - start:.0f} s")

    dat_files = sorted(build_dir.rglob("*.dat"))
    if not dat_files:
        print("no coverage data")
        return 1
    merged = merge(dat_files, rtl)
    exclusions = read_exclusions(COVERAGE_DIR / "exclusions.txt", rtl)
    line_total, branch_total, missed_covers = report(merged, exclusions, build_dir)
    if args.new_since:
        report_new(merged, exclusions, build_dir, rtl, args.new_since)
    failures += check_left_out(dat_files, merged, exclusions, rtl)

    if line_total < LINE_GOAL:
        failures.append(f"line coverage {line_total:.1f} % is below {LINE_GOAL:.0f} %")
    if branch_total < BRANCH_GOAL:
        failures.append(f"branch coverage {branch_total:.1f} % is below {BRANCH_GOAL:.0f} %")
    for name in missed_covers:
        failures.append(f"cover point {name} never hit")
    for failure in failures:
        print("FAIL " + failure)
    print("coverage " + ("FAILED" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
