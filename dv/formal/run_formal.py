#!/usr/bin/env python3
"""Run the formal tasks and summarise them.

Every task must end in PASS. A failed, undecided, timed-out or crashed task
fails the run.
"""
import argparse
import concurrent.futures
import os
import re
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import run_tests  # noqa: E402
import slots  # noqa: E402

# Wall-clock limit of a task. It only stops a stalled solver, since a proof
# must end by itself to pass. Each task's limit is a wide margin over the
# longest run time measured for it (limits.list), because the runs share a
# busy machine. A task that the list does not name takes the default limit.
LIMITS_FILE = "dv/formal/limits.list"
LIMIT_MARGIN = 4.0
LIMIT_FLOOR = 1200.0
LIMIT_DEFAULT = 3600.0


def sections(sby_file):
    """Lines of each [section] of an sby file."""
    result = {}
    name = None
    for line in open(os.path.join(ROOT, sby_file)):
        line = line.strip()
        if line.startswith("["):
            name = line
            result[name] = []
        elif name and line:
            result[name].append(line)
    return result


def task_options(sby_file, task):
    """Mode and depth of one task, read from its [options] section."""
    parts = sections(sby_file)
    names = {task}
    for line in parts.get("[tasks]", []):
        words = line.split()
        if words[0] == task:
            names.update(words[1:])
    found = {"mode": "?", "depth": "?"}
    for line in parts.get("[options]", []):
        match = re.match(r"(?:(\w+):\s*)?(mode|depth)\s+(\S+)", line)
        if match and (match.group(1) is None or match.group(1) in names):
            found[match.group(2)] = match.group(3)
    return found["mode"], found["depth"]


def read_limits(path):
    """Longest measured run time of each task, in seconds."""
    measured = {}
    if not os.path.exists(os.path.join(ROOT, path)):
        sys.exit(f"formal: {path} is missing")
    for number, line in enumerate(open(os.path.join(ROOT, path)), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) != 2:
            sys.exit(f"{path}:{number}: expected a task name and its measured seconds")
        measured[words[0]] = float(words[1])
    return measured


def task_limit(task, measured, fixed):
    """Wall-clock limit of one task, and where it comes from."""
    if fixed:
        return fixed, "given"
    if task in measured:
        return max(LIMIT_FLOOR, LIMIT_MARGIN * measured[task]), f"{LIMIT_MARGIN:.0f} times {measured[task]:.0f} s"
    return LIMIT_DEFAULT, "default, no measured time"


def run_task(sby_file, task, out, timeout, budget):
    workdir = os.path.join(out, task)
    cmd = ["sby", "-f", "-d", workdir, sby_file, task]
    # Take a slot for each solver: a proof runs the base case and the induction at once
    mode, _ = task_options(sby_file, task)
    with budget.take(2 if mode == "prove" else 1):
        start = time.time()
        # The run has a session of its own, so that a limit hit also stops the solvers
        code, log, cpu = run_tests.run_limited(cmd, ROOT, timeout)
        secs = time.time() - start
    timed_out = code is None
    if timed_out:
        log += f"\nwall-clock limit of {timeout:.0f} s hit\n"
    with open(os.path.join(ROOT, out, task + ".log"), "w") as handle:
        handle.write(" ".join(cmd) + "\n" + log)
    status = "ERROR"
    status_file = os.path.join(ROOT, workdir, "status")
    if os.path.exists(status_file):
        words = open(status_file).read().split()
        status = words[0] if words else "ERROR"
    if timed_out:
        status = "TIMEOUT"
    return task, status, secs, cpu


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--jobs", type=int, default=0,
                        help="tasks at once (default every slot of the budget, or every processor)")
    parser.add_argument("--timeout", type=float, default=0,
                        help="wall-clock limit of every task in seconds (default from each measured time)")
    parser.add_argument("--limits", default=LIMITS_FILE, help="measured run time of each task")
    parser.add_argument("tasks", nargs="+", help="file.sby:task")
    opts = parser.parse_args()
    os.makedirs(os.path.join(ROOT, opts.out), exist_ok=True)
    jobs = [item.rsplit(":", 1) for item in opts.tasks]
    results = {}
    measured = read_limits(opts.limits)
    limits = {t: task_limit(t, measured, opts.timeout) for _, t in jobs}
    budget = slots.Slots(opts.jobs or os.cpu_count() or 2)
    width = min(opts.jobs or budget.count, budget.count)
    print(f"formal: running {len(jobs)} tasks, {width} at a time on {budget.describe()}", flush=True)
    with concurrent.futures.ThreadPoolExecutor(width) as pool:
        futures = {pool.submit(run_task, f, t, opts.out, limits[t][0], budget): (f, t) for f, t in jobs}
        for future in concurrent.futures.as_completed(futures):
            sby_file, _ = futures[future]
            task, status, secs, cpu = future.result()
            results[task] = (sby_file, status, secs, cpu)
            print(f"formal: {task}: {status} ({secs:.0f} s, {cpu:.0f} s of processor time)", flush=True)
    budget.close()

    # Summarise every task with its limit
    print(f"{'task':24} {'mode':6} {'depth':>5} {'result':8} {'seconds':>7} {'cpu':>6} {'limit':>6}  limit from")
    failed = 0
    for sby_file, task in jobs:
        _, status, secs, cpu = results[task]
        mode, depth = task_options(sby_file, task)
        limit, source = limits[task]
        print(f"{task:24} {mode:6} {depth:>5} {status:8} {secs:7.0f} {cpu:6.0f} {limit:6.0f}  {source}")
        failed += status != "PASS"
    print(f"formal: {len(jobs) - failed} passed, {failed} failed or undecided")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
