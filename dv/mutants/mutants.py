#!/usr/bin/env python3
# =============================================================================
# mutants.py : draw one-line RTL faults and run their tests
# =============================================================================

import argparse
import csv
import glob
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
import run_tests  # noqa: E402

FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", None),  # assignment, never mutated
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!])>(?![>=])", ">="),
    (r"\+ 1'b1", "+ 1'b0"),
    (r"- 1'b1", "- 1'b0"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"\^", "&"),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|count|ptr|pointer|enable|flush|pop|push|"
    r"first|last|busy|idle|release|gate|marker|strobe|armed|lock)\w*",
    re.IGNORECASE,
)

SKIP = re.compile(
    r"^\s*(for\s*\(|if\s*\(!i_rst_n\)|function|task|//|`|import|module|endmodule|input|output|logic|localparam|parameter|"
    r"typedef|assert|a_\w+\s*:|@|\)|\(|end|begin|else\s*begin\s*$|always|"
    r"assign\s+\w+\s*=\s*\w+\s*;)"
)


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(path, rows):
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def mutate(text):
    for pattern, replacement in OPERATORS:
        if replacement is None:
            continue
        match = re.search(pattern, text)
        if match:
            return text[: match.start()] + replacement + text[match.end():]
    return None


def in_assertions(lines, index):
    for line in lines[:index]:
        if "ifndef SYNTHESIS" in line:
            return True
    return False


def added_lines(rtl_dir, relative, since):
    """Line numbers of a file that are new or changed since a commit."""
    diff = subprocess.run(
        ["git", "diff", "-U0", since, "--", relative], cwd=rtl_dir,
        capture_output=True, text=True, check=True,
    ).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def candidates(rtl_dir, unit, patterns=None, since=None):
    found = []
    if patterns:
        names = sorted({os.path.relpath(p, rtl_dir) for pattern in patterns
                        for p in glob.glob(os.path.join(rtl_dir, pattern))})
    else:
        names = sorted(os.path.join(unit, n) for n in os.listdir(os.path.join(rtl_dir, unit)))
    for relative in names:
        if not relative.endswith(".sv"):
            continue
        path = os.path.join(rtl_dir, relative)
        with open(path) as handle:
            lines = handle.read().split("\n")
        changed = added_lines(rtl_dir, relative, since) if since else None
        for index, line in enumerate(lines):
            body = line.split("//")[0]
            if not body.strip() or SKIP.match(body):
                continue
            if in_assertions(lines, index):
                break
            if changed is not None and index + 1 not in changed:
                continue
            if mutate(body) is None:
                continue
            kind = "control" if CONTROL_WORDS.search(body) else "data"
            found.append((unit, relative, index + 1, kind, body.rstrip()))
    return found


def shuf(items, count, seed):
    text = "\n".join(str(i) for i in range(len(items)))
    source = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed})"],
        input=text, capture_output=True, text=True, check=True,
    )
    return [items[int(i)] for i in source.stdout.split()]


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    taken |= {(row["file"], row["old"]) for row in rows}

    # Lines of rows that left the table are never drawn again
    removed = read_table(os.path.join(os.path.dirname(args.table), "removed.tsv"))
    gone = {(row["file"], row["old"]) for row in removed}
    tests = dict(item.split("=", 1) for item in args.tests.split()) if args.tests else {}
    next_id = max([int(row["id"]) for row in rows + removed], default=0) + 1
    files = {}
    for item in args.files.split():
        unit, _, pattern = item.partition("=")
        files.setdefault(unit, []).append(pattern)
    for unit in args.units.split():
        pool = [c for c in candidates(args.rtl_dir, unit, files.get(unit), args.since)
                if (c[1], str(c[2])) not in taken and (c[1], c[4].strip()) not in taken
                and (c[1], c[4].strip()) not in gone]
        control = [c for c in pool if c[3] == "control"]
        data = [c for c in pool if c[3] == "data"]
        want_control = args.control if args.control is not None else args.count // 2
        picked = shuf(control, min(want_control, len(control)), args.seed)
        picked += shuf(data, min(args.count - len(picked), len(data)), args.seed)
        for unit_name, file_name, line, kind, body in picked:
            rows.append({
                "id": next_id, "unit": unit_name, "file": file_name,
                "line": line, "kind": kind, "old": body.strip(),
                "new": mutate(body).strip(),
                "test": tests.get(os.path.basename(file_name), tests.get(unit_name, "")),
            })
            next_id += 1
    write_table(args.table, rows)
    print(f"{len(rows)} rows in {args.table}")


def legal(work):
    """The mutated copy must still be legal SystemVerilog for the lint tool."""
    for build in ("w", "m"):
        result = subprocess.run(
            ["slang", "-q", "--top", "prt_top", "-F", os.path.join(work, "rtl", f"prt_{build}.f")],
            capture_output=True, text=True,
        )
        if result.returncode != 0:
            return False
    return True


HARNESS_DIR = os.path.dirname(os.path.abspath(__file__))


def harness_file(module):
    """A proof top kept beside the table, which wraps an RTL module"""
    path = os.path.join(HARNESS_DIR, f"{module}.sv")
    return path if os.path.exists(path) else None


def rtl_sources(work, side):
    sources = []
    with open(os.path.join(work, side, "prt_w.f")) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line and not line.startswith("-"):
                sources.append(os.path.join(side, line))
    return sources


def eqy_job(work, module):
    # Arrays are mapped to registers, because the sat strategy skips a
    # partition that holds a memory, and unnamed read ports of arrays are
    # paired wrongly across the gold and gate partitions
    harness = harness_file(module)
    sections = []
    for side in ("gold", "gate"):
        files = " ".join(rtl_sources(work, side) + ([harness] if harness else []))
        sections.append(f"[{side}]\nread_slang {files} --top {module}\nhierarchy -top {module}\n"
                        f"blackbox fakeram7_256x256 fakeram7_64x256\n")
        if harness:
            # Only the ports of a harness are matched, so each output is
            # proved as one partition that holds its whole cone
            sections[-1] += (f"prep -flatten -top {module}\nmemory_map\n"
                             f"rename -hide w:*\nopt_clean -purge\n")
        else:
            sections[-1] += f"prep -top {module}\nmemory_map\nopt_clean\n"
    if harness:
        strategy = "[strategy sby]\nuse sby\ndepth 5\nengine smtbmc yices\n"
    else:
        strategy = "[strategy sat]\nuse sat\ndepth 5\n"
    return "\n".join(sections) + "\n" + strategy


def fanout_script(work, row, harness):
    """Yosys script that fails unless the mutated register reaches no output
    of its module but those that the harness passes on"""
    register = re.match(r"\s*(\w+)\s*<=", row["old"])
    if not register:
        return None
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    with open(harness) as handle:
        kept = re.findall(r"^\s*output\s+logic\s+(?:\[[^\]]*\]\s*)?(\w+)", handle.read(), re.M)
    name = register.group(1)
    outside = f"w:{name} %co* o:* %i" + "".join(f" o:{port} %d" for port in kept)
    return (f"read_slang {' '.join(rtl_sources(work, 'gate'))} --top {module}\n"
            f"hierarchy -top {module}\nblackbox fakeram7_256x256 fakeram7_64x256\n"
            f"prep -top {module}\nselect -assert-count 1 w:{name}\n"
            f"select -assert-none {outside}\n")


def run_one(args, row):
    work = os.path.abspath(os.path.join(args.work, f"m{int(row['id']):03d}"))
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(args.rtl_dir, os.path.join(work, "rtl"))
    path = os.path.join(work, "rtl", row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    # A line that moved since the draw is found by its text, if it is unique
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        matches = [i for i, text in enumerate(lines) if row["old"] in text]
        if len(matches) != 1:
            return row, "line-gone"
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    if not legal(work):
        return row, "no-build"
    if row["test"].startswith("waived"):
        return row, "waived"

    # Equivalence proof instead of a test
    if row["test"].startswith("eqy:"):
        module = row["test"].split(":", 1)[1]
        shutil.copytree(args.rtl_dir, os.path.join(work, "gold"))
        os.rename(os.path.join(work, "rtl"), os.path.join(work, "gate"))
        with open(os.path.join(work, "mutant.eqy"), "w") as handle:
            handle.write(eqy_job(work, module))

        # A harness proves only the outputs that it passes on, so the other
        # outputs of the module must lie outside the register's fan-out
        harness = harness_file(module)
        if harness:
            script = fanout_script(work, row, harness)
            if script is None:
                return row, "survived"
            with open(os.path.join(work, "fanout.ys"), "w") as handle:
                handle.write(script)
            with open(os.path.join(work, "fanout.log"), "w") as handle:
                status = subprocess.run(["yosys", "-q", "fanout.ys"], cwd=work, stdout=handle,
                                        stderr=subprocess.STDOUT).returncode
            if status != 0:
                return row, "survived"

        # A proof of the rotator lane runs some 2,200 partitions one after
        # another, so it gets three times the limit of a test
        with open(os.path.join(work, "run.log"), "w") as handle:
            status, usage = run_tests.run_measured(["eqy", "-f", "mutant.eqy"], handle, work,
                                                   3 * args.timeout)
        run_tests.record_usage("test", f"m{int(row['id']):03d}", usage)
        if status is None:
            return row, "timeout"
        return row, "equivalent" if status == 0 else "survived"

    command = [
        sys.executable, "dv/run_tests.py", "--rtl-dir", os.path.join(work, "rtl"),
        "--build-dir", os.path.join(work, "build"), "--only", row["test"], "--jobs", "2",
        "--sim", "simulator",
    ]
    with open(os.path.join(work, "run.log"), "w") as handle:
        status, usage = run_tests.run_measured(command, handle, None, args.timeout, jobserver=True)
    run_tests.record_usage("test", f"m{int(row['id']):03d}", usage)
    if status is None:
        return row, "timeout"
    if status == 0:
        return row, "survived"
    if status == 1:
        return row, "killed"
    return row, "no-build"


def run(args):
    rows = read_table(args.table)
    enabled = set(args.units.split()) if args.units else None
    chosen = [r for r in rows if r["test"] and (enabled is None or r["unit"] in enabled)]
    proofs = [r for r in chosen if r["test"].startswith("eqy:")]
    if args.proofs == "skip":
        chosen = [r for r in chosen if r not in proofs]
    elif args.proofs == "only":
        chosen = proofs
    if not chosen:
        print("no mutant rows to run")
        return 1
    # Rows run longest first, by the cost of their last run
    costs = run_tests.read_costs("mutants")
    outcomes = {}

    def one(row):
        outcomes[row["id"]] = run_one(args, row)
        return []

    run_tests.start_usage(Path(args.work).resolve() / "usage.tsv")
    run_tests.run_jobs([(costs.get(("test", f"m{int(r['id']):03d}"), 0.0), lambda r=r: one(r))
                        for r in chosen], args.jobs)
    if args.record_costs:
        run_tests.write_costs("mutants")
    results = [outcomes[r["id"]] for r in chosen]
    resolved = 0
    failed = 0
    waived = []
    for row, outcome in results:
        print(f"mutant {row['id']:>3} {row['unit']:<8} {row['file']}:{row['line']} {outcome}")
        if outcome in ("killed", "equivalent"):
            resolved += 1
        elif outcome == "waived":
            waived.append(row)
        else:
            failed += 1
    for row in waived:
        print(f"waived: mutant {row['id']}: {row['test']}")
    if len(waived) > 2:
        print("more than two waived rows")
        failed += 1
    if args.proofs == "skip":
        for row in proofs:
            print(f"mutant {row['id']:>3} {row['unit']:<8} {row['file']}:{row['line']} "
                  f"equivalence proof left to make mutants-prove")
    print(f"mutants: {resolved} passed, {failed} failed"
          + (f", {len(proofs)} proofs not run" if args.proofs == "skip" else ""))
    return 0 if failed == 0 else 1


def check(args):
    """Every row's text must stand at its line, so that a run mutates that line"""
    stale = 0
    for row in read_table(args.table):
        with open(os.path.join(args.rtl_dir, row["file"])) as handle:
            lines = handle.read().split("\n")
        index = int(row["line"]) - 1
        if index >= len(lines) or row["old"] not in lines[index]:
            print(f"mutant {row['id']:>3} {row['file']}:{row['line']}: text not on its line")
            stale += 1
    print(f"mutant table: {stale} stale rows")
    return 0 if stale == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--table", required=True)
    draw_parser.add_argument("--rtl-dir", default="rtl")
    draw_parser.add_argument("--units", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", required=True)
    draw_parser.add_argument("--control", type=int, default=None)
    draw_parser.add_argument("--tests", default="")
    draw_parser.add_argument("--files", default="", help="UNIT=GLOB under the RTL root")
    draw_parser.add_argument("--since", default=None, help="only lines added since this commit")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--table", required=True)
    run_parser.add_argument("--rtl-dir", default="rtl")
    run_parser.add_argument("--work", required=True)
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--timeout", type=int, default=900)
    run_parser.add_argument("--proofs", choices=("run", "skip", "only"), default="run",
                            help="rows proved equivalent by eqy: run them, leave them out, or run them alone")
    run_parser.add_argument("--record-costs", action="store_true",
                            help="write the CPU time of each row into the cost table")
    check_parser = sub.add_parser("check")
    check_parser.add_argument("--table", required=True)
    check_parser.add_argument("--rtl-dir", default="rtl")
    args = parser.parse_args()
    if args.command == "check":
        return check(args)
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
