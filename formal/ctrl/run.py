#!/usr/bin/env python3
"""Run the control proofs and print one line per task."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

# Task, time limit in seconds
TASKS = [
    ("sem_bounds", 300),
    ("sem_abort_return", 300),
    ("sem_job_cover", 1200),
    ("abort_bound", 300),
    ("end_hold", 300),
    ("axi_stable", 300),
    ("axi_outstanding", 300),
    ("burst_fatal", 600),
    ("spm_scrub_grant", 300),
]

# Properties that fail on the RTL as it is, with the case that breaks them
KNOWN_FAILURES = {}


def option(sby_text, task, name):
    match = re.search(rf"^{task}: {name} (\S+)", sby_text, re.M)
    return match.group(1) if match else None


def run_task(sby, out, task, limit):
    start = time.monotonic()
    log = out / f"{task}.log"
    # Each task keeps its own status database, because two tasks that open a
    # shared one at once can fail with an SQLite I/O error
    (out / task).mkdir(parents=True, exist_ok=True)
    # The task runs in a process group of its own, so a time-out also ends its solvers
    with open(log, "w") as handle:
        process = subprocess.Popen(["sby", "-f", "--prefix", str(out / task / "tad_ctrl"), str(sby), task],
                                   stdout=handle, stderr=subprocess.STDOUT, cwd=sby.parent,
                                   start_new_session=True)
        try:
            process.wait(timeout=limit)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            timed_out = True
    seconds = time.monotonic() - start
    text = log.read_text()
    done = re.search(r"DONE \((\w+)", text)
    status = "TIMEOUT" if timed_out else (done.group(1) if done else "ERROR")
    return task, status, seconds


def describe(sby_text, task, status):
    mode = option(sby_text, task, "mode")
    if status == "PASS":
        if mode == "cover":
            return f"covered within depth {option(sby_text, task, 'depth')}", True
        if mode == "bmc":
            return f"bounded to depth {option(sby_text, task, 'depth')}", True
        return "proved", True
    if status == "FAIL":
        if task in KNOWN_FAILURES:
            return f"failed (known: {KNOWN_FAILURES[task]})", True
        return "failed", False
    if status == "TIMEOUT":
        return "undecided (time limit)", False
    return f"undecided ({status.lower()})", False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("tasks", nargs="*")
    args = parser.parse_args()

    sby = pathlib.Path(__file__).resolve().parent / "tad_ctrl.sby"
    sby_text = sby.read_text()
    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    chosen = [(task, limit) for task, limit in TASKS if not args.tasks or task in args.tasks]

    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda item: run_task(sby, out, *item), chosen))

    all_ok = True
    for task, status, seconds in results:
        text, ok = describe(sby_text, task, status)
        all_ok = all_ok and ok
        print(f"{task:18s} {text}, {seconds:.0f} s")
    print(f"{'all tasks':18s} {time.monotonic() - start:.0f} s")
    return 0 if all_ok else 1


if __name__ == "__main__":
    sys.exit(main())
