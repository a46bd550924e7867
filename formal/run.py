#!/usr/bin/env python3
"""Runs every task of the given .sby files and prints one verdict per task."""

import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import threading
import time

# Grace after a task's own time limit before we stop it ourselves
GRACE = 120

# Tasks under way, and whether the run was interrupted
running = {}
running_lock = threading.Lock()
interrupted = threading.Event()


def tasks_of(sby):
    found = subprocess.run(["sby", "--dumptasks", os.path.basename(sby)],
                           cwd=os.path.dirname(sby), capture_output=True, text=True)
    if found.returncode != 0:
        return None
    return found.stdout.split()


def limit_of(sby, task):
    config = subprocess.run(["sby", "--dumpcfg", os.path.basename(sby), task],
                            cwd=os.path.dirname(sby), capture_output=True, text=True)
    match = re.search(r"^\s*timeout\s+(\d+)", config.stdout, re.MULTILINE)
    return int(match.group(1)) if match else None


def stop(process, workdir):
    # sby starts its engines in process groups of their own, so after sby has
    # had its chance to end them we also end whatever still runs in the task's
    # own work folder
    process.send_signal(signal.SIGINT)
    try:
        process.wait(timeout=30)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            folder = os.readlink("/proc/%s/cwd" % entry)
        except OSError:
            continue
        if folder == workdir or folder.startswith(workdir + "/"):
            for kill in (os.killpg, os.kill):
                try:
                    kill(int(entry), signal.SIGKILL)
                except OSError:
                    pass


def run_task(sby, task, out, cap):
    name = os.path.splitext(os.path.basename(sby))[0]
    workdir = os.path.join(out, name + "_" + task)
    limit = limit_of(sby, task)
    if limit is None:
        return name, task, "failed", 0.0, "no timeout option"
    if cap and cap < limit:
        limit = cap
        # The task's own limit is longer, so stop it at the cap
        grace = 0
    else:
        grace = GRACE

    start = time.monotonic()
    with open(workdir + ".log", "w") as log:
        with running_lock:
            if interrupted.is_set():
                return name, task, "failed", 0.0, "not run, interrupted"
            process = subprocess.Popen(
                ["sby", "-f", "-d", workdir, os.path.basename(sby), task],
                cwd=os.path.dirname(sby), stdout=log, stderr=subprocess.STDOUT,
                start_new_session=True)
            running[process.pid] = (process, workdir)
        try:
            process.wait(timeout=limit + grace)
        except subprocess.TimeoutExpired:
            stop(process, workdir)
            return name, task, "undecided", time.monotonic() - start, "stopped at %d s" % limit
        finally:
            with running_lock:
                running.pop(process.pid, None)
    spent = time.monotonic() - start
    if interrupted.is_set():
        return name, task, "failed", spent, "interrupted"

    try:
        with open(os.path.join(workdir, "status")) as status_file:
            status = status_file.read().split()[0]
    except (OSError, IndexError):
        return name, task, "failed", spent, "no status"

    verdict = {"PASS": "proved", "FAIL": "failed", "TIMEOUT": "undecided",
               "UNKNOWN": "undecided"}.get(status, "failed")
    return name, task, verdict, spent, status


def run_sweep(command, out):
    # The sweep simulates every operand pair, so its pass is a proof of the
    # facts it checks. Only the simulator's exit code together with the
    # sweep's own pass line counts.
    start = time.monotonic()
    log_path = os.path.join(out, "tad_mac_mul_sweep.log")
    with open(log_path, "w") as log:
        try:
            done = subprocess.run(command, shell=True, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=1800)
        except subprocess.TimeoutExpired:
            return "tad_mac_mul", "sweep", "undecided", time.monotonic() - start, "stopped"
    spent = time.monotonic() - start
    with open(log_path) as log:
        passed = "tad_mac_mul_sweep: PASS" in log.read()
    if done.returncode == 0 and passed:
        return "tad_mac_mul", "sweep", "proved", spent, "exhaustive simulation"
    return "tad_mac_mul", "sweep", "failed", spent, "exit %d" % done.returncode


def interrupt(signum, frame):
    interrupted.set()
    with running_lock:
        tasks = list(running.values())
    for process, workdir in tasks:
        stop(process, workdir)


def main():
    signal.signal(signal.SIGINT, interrupt)
    signal.signal(signal.SIGTERM, interrupt)
    parser = argparse.ArgumentParser()
    parser.add_argument("sby", nargs="+")
    parser.add_argument("--out", required=True)
    parser.add_argument("-j", "--jobs", type=int, default=3)
    parser.add_argument("--tasks", help="regular expression on file:task")
    parser.add_argument("--limit", type=int, default=0,
                        help="seconds; stops a task earlier than its own timeout")
    parser.add_argument("--sweep", help="simulator command of the multiplier sweep")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    start = time.monotonic()
    work = []
    counts = {"proved": 0, "failed": 0, "undecided": 0}
    for sby in args.sby:
        sby = os.path.abspath(sby)
        name = os.path.splitext(os.path.basename(sby))[0]
        tasks = tasks_of(sby)
        if tasks is None:
            print("%-40s failed (tasks not readable)" % name, flush=True)
            counts["failed"] += 1
            continue
        for task in tasks:
            if args.tasks and not re.search(args.tasks, name + ":" + task):
                continue
            work.append((sby, task))

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_task, sby, task, os.path.abspath(args.out), args.limit)
                   for sby, task in work]
        if args.sweep and (not args.tasks or re.search(args.tasks, "tad_mac_mul:sweep")):
            futures.append(pool.submit(run_sweep, args.sweep, os.path.abspath(args.out)))
        for future in concurrent.futures.as_completed(futures):
            name, task, verdict, spent, detail = future.result()
            counts[verdict] += 1
            print("%-40s %-9s %7.0f s  (%s)" % (name + ":" + task, verdict, spent, detail),
                  flush=True)

    total = time.monotonic() - start
    print("formal: %d proved, %d failed, %d undecided in %.0f s" %
          (counts["proved"], counts["failed"], counts["undecided"], total))
    return 0 if counts["failed"] == 0 and counts["undecided"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
