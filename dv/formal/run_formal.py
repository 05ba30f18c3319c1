#!/usr/bin/env python3
"""Run the formal tasks and summarise them.

Every task must end in PASS. A failed, undecided, timed-out or crashed task
fails the run.
"""
import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))

import slots  # noqa: E402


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


def run_task(sby_file, task, out, timeout, budget):
    workdir = os.path.join(out, task)
    cmd = ["sby", "-f", "-d", workdir, sby_file, task]
    with budget.take():
        start = time.time()
        # Run in a session of its own, so that a limit hit also stops the solvers
        proc = subprocess.Popen(cmd, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                errors="replace", start_new_session=True)
        try:
            log, _ = proc.communicate(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            log, _ = proc.communicate()
            log += f"\nwall-clock limit of {timeout} s hit\n"
            timed_out = True
        secs = time.time() - start
    with open(os.path.join(ROOT, out, task + ".log"), "w") as handle:
        handle.write(" ".join(cmd) + "\n" + log)
    status = "ERROR"
    status_file = os.path.join(ROOT, workdir, "status")
    if os.path.exists(status_file):
        words = open(status_file).read().split()
        status = words[0] if words else "ERROR"
    if timed_out:
        status = "TIMEOUT"
    return task, status, secs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--jobs", type=int, default=0,
                        help="tasks at once (default every slot of the budget, or every processor)")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("tasks", nargs="+", help="file.sby:task")
    opts = parser.parse_args()
    os.makedirs(os.path.join(ROOT, opts.out), exist_ok=True)
    jobs = [item.rsplit(":", 1) for item in opts.tasks]
    results = {}
    budget = slots.Slots(opts.jobs or os.cpu_count() or 2)
    width = min(opts.jobs or budget.count, budget.count)
    print(f"formal: running {len(jobs)} tasks, {width} at a time on {budget.describe()}", flush=True)
    with concurrent.futures.ThreadPoolExecutor(width) as pool:
        futures = {pool.submit(run_task, f, t, opts.out, opts.timeout, budget): (f, t) for f, t in jobs}
        for future in concurrent.futures.as_completed(futures):
            sby_file, _ = futures[future]
            task, status, secs = future.result()
            results[task] = (sby_file, status, secs)
            print(f"formal: {task}: {status} ({secs:.0f} s)", flush=True)
    budget.close()
    print(f"{'task':24} {'mode':6} {'depth':>5} {'result':8} {'seconds':>7}")
    failed = 0
    for sby_file, task in jobs:
        _, status, secs = results[task]
        mode, depth = task_options(sby_file, task)
        print(f"{task:24} {mode:6} {depth:>5} {status:8} {secs:7.0f}")
        failed += status != "PASS"
    print(f"formal: {len(jobs) - failed} passed, {failed} failed or undecided")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
