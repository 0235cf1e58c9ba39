#!/usr/bin/env python3
# =============================================================================
# run.py : runs every proof task and prints one line each
# =============================================================================
"""Run the SymbiYosys jobs in formal/ and summarise them.

Every task of every job runs on its own. Only a task that ends in PASS
passes; a failure, an error, a timeout or an undecided result fails it.
"""

import argparse
import os
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402
FORMAL = ROOT / "formal"
RUNNING = set()


def stop_all(signum, frame):
    for pid in list(RUNNING):
        try:
            os.killpg(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    sys.exit(1)


def job_tasks(sby_file):
    tasks = []
    in_tasks = False
    for line in sby_file.read_text().splitlines():
        stripped = line.strip()
        if stripped.startswith("["):
            in_tasks = stripped == "[tasks]"
            continue
        if in_tasks and stripped and not stripped.startswith("#"):
            tasks.append(stripped.split()[0])
    return tasks


def run_task(job, task, build_dir, timeout):
    workdir = build_dir / f"{job}_{task}"
    command = ["sby", "-f", "-d", str(workdir), str(FORMAL / f"{job}.sby"), task]
    start = time.monotonic()
    log_path = build_dir / f"{job}_{task}.log"
    with open(log_path, "w") as log:
        # The abc pass of Yosys can hang under a long TMPDIR, so every job uses /tmp
        process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=dict(os.environ, TMPDIR="/tmp"))
        RUNNING.add(process.pid)
        expired = threading.Event()

        def expire():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, expire)
        timer.start()
        try:
            _, wait_status, usage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
            RUNNING.discard(process.pid)
        process.returncode = os.waitstatus_to_exitcode(wait_status)
    seconds = time.monotonic() - start
    run_tests.record_usage("test", f"{job}/{task}", run_tests.Usage(
        seconds, usage.ru_utime + usage.ru_stime, usage.ru_maxrss))
    if expired.is_set():
        return job, task, "TIMEOUT", seconds, log_path
    status_file = workdir / "status"
    status = "ERROR"
    if status_file.exists():
        words = status_file.read_text().split()
        if words:
            status = words[0]
    if process.returncode != 0 and status == "PASS":
        status = "ERROR"
    return job, task, status, seconds, log_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    # The fill proof of the switch job with the step properties takes some
    # 530 CPU seconds alone, and the CI steps share the cores, so the wall
    # clock limit leaves room for a fourfold slowdown
    parser.add_argument("--timeout", type=float, default=2400.0,
                        help="seconds per task before it counts as failed")
    parser.add_argument("--record-costs", action="store_true",
                        help="write the CPU time of each task into the cost table")
    parser.add_argument("only", nargs="*", help="job names to run, all by default")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, stop_all)
    signal.signal(signal.SIGINT, stop_all)

    build_dir = (ROOT / args.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)

    jobs = sorted(path.stem for path in FORMAL.glob("*.sby"))
    if args.only:
        unknown = [name for name in args.only if name not in jobs]
        if unknown:
            print(f"unknown job: {' '.join(unknown)}")
            return 2
        jobs = [name for name in jobs if name in args.only]

    work = [(job, task) for job in jobs for task in job_tasks(FORMAL / f"{job}.sby")]
    if not work:
        print("no proof tasks found")
        return 2

    # Tasks run longest first, by the cost of their last run
    costs = run_tests.read_costs("formal")
    statuses = []

    def one(job, task):
        job, task, status, seconds, log_path = run_task(job, task, build_dir, args.timeout)
        statuses.append(status)
        note = "" if status == "PASS" else f"  (see {os.path.relpath(log_path, ROOT)})"
        print(f"{job + '/' + task:32s} {status:8s} {seconds:6.1f} s{note}", flush=True)
        return []

    run_tests.start_usage(build_dir / "usage.tsv")
    run_tests.run_jobs([(costs.get(("test", f"{job}/{task}"), 0.0), lambda job=job, task=task: one(job, task))
                        for job, task in work], args.jobs)
    if args.record_costs:
        run_tests.write_costs("formal")
    passed = statuses.count("PASS")
    failed = len(statuses) - passed

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
