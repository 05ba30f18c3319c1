#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its unit's tests.

A mutant is killed when one of its tests fails, the testbench's cycle
watchdog included, and the same case passes on the unchanged design. A build
error or a wall-clock time-out is no kill.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
sys.path.insert(0, os.path.join(ROOT, "dv"))

import slots  # noqa: E402


def skip(folder, names):
    """Leave out .git, caches and every build folder at the top, as git ignores them."""
    top = os.path.abspath(folder) == ROOT
    return {n for n in names if n in (".git", "__pycache__") or (top and n.startswith("build"))}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma-separated units to run (default all in the table)")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--timeout", type=float, default=0,
                        help="wall-clock limit of every case in seconds (default the test runner's own)")
    parser.add_argument("--rows", default="", help="comma-separated rows or ranges to run, as M34-M45")
    parser.add_argument("--rev", default="", help="run on this commit instead of the checkout, as HEAD")
    parser.add_argument("--overlay", action="append", default=[],
                        help="with --rev, a file or folder taken from the checkout instead, as dv/itx")
    parser.add_argument("--cases-from", action="append", default=[],
                        help="a folder of generated cases to link into every copy as build/NAME, "
                             "instead of generating them again (not with --rev)")
    parser.add_argument("--waived-case", action="append", default=[], metavar="ROW=CASE",
                        help="run the waived row against this one case of its list, which reaches its line, "
                             "instead of the whole list")
    parser.add_argument("--first-case", action="append", default=[], metavar="ROW=CASE",
                        help="run this case of the row's list first, and the whole list only if it kills nothing")
    parser.add_argument("--jobs", type=int, default=1, help="mutants run at once")
    parser.add_argument("--test-jobs", type=int, default=os.cpu_count() or 2,
                        help="simulations at once within one mutant")
    opts = parser.parse_args()
    if not os.environ.get("SIM_CMD"):
        sys.exit("SIM_CMD is not set")

    # Share one processor budget among the test runs of every mutant: the
    # budget of the caller, or a private one of every processor
    budget = slots.Slots(os.cpu_count() or 2)
    os.environ[slots.ENV] = budget.folder
    print(f"mutants: {opts.jobs} mutants at once, simulations on {budget.describe()}", flush=True)
    try:
        return run_all(opts, budget)
    finally:
        budget.close()


def run_all(opts, budget):
    rows = list(csv.DictReader(open(TABLE), delimiter="\t"))
    wanted = set(filter(None, opts.units.split(",")))
    rows = [r for r in rows if not wanted or r["unit"] in wanted]
    picked = set()
    for item in filter(None, opts.rows.split(",")):
        first, _, last = item.partition("-")
        picked.update(range(int(first[1:]), int((last or first)[1:]) + 1))
    rows = [r for r in rows if not picked or int(r["id"][1:]) in picked]
    if not rows:
        sys.exit("no mutants selected")
    waived_path = os.path.join(ROOT, "dv", "mutants", "waived.tsv")
    waived = {r["id"]: r["reason"] for r in csv.DictReader(open(waived_path), delimiter="\t")}
    if len(waived) > 2:
        sys.exit("at most two mutants may be waived")
    equivalent_path = os.path.join(ROOT, "dv", "mutants", "equivalent.tsv")
    equivalent = {r["id"]: r for r in csv.DictReader(open(equivalent_path), delimiter="\t")}
    if set(waived) & set(equivalent):
        sys.exit(f"mutants: {', '.join(sorted(set(waived) & set(equivalent)))} both waived and proved equivalent")

    # The outcome of a waived or proved row is known, so it runs against one case that reaches its line
    waived_case = {}
    for item in opts.waived_case:
        row_id, _, case = item.partition("=")
        if (row_id not in waived and row_id not in equivalent) or not case:
            sys.exit(f"mutants: --waived-case {item} names no waived or proved row and case")
        waived_case[row_id] = case
    first_case = dict(item.partition("=")[::2] for item in opts.first_case)

    def copy_tree(work):
        shutil.rmtree(work, ignore_errors=True)
        if opts.rev:
            # Take the committed tree, so that edits in progress in the checkout play no part
            os.makedirs(work)
            archive = subprocess.run(["git", "archive", opts.rev], cwd=ROOT, capture_output=True, check=True)
            subprocess.run(["tar", "-x", "-C", work], input=archive.stdout, check=True)
            for path in opts.overlay:
                source = os.path.join(ROOT, path)
                if os.path.isdir(source):
                    shutil.copytree(source, os.path.join(work, path), dirs_exist_ok=True, ignore=skip)
                else:
                    shutil.copy(source, os.path.join(work, path))
        else:
            shutil.copytree(ROOT, work, ignore=skip)

    def run_tests(work, test, stop_on_fail=False, only="", out="build/test"):
        cmd = [sys.executable, "dv/run_tests.py", "--lists", f"dv/{test}/tests.list", "--out", out,
               "--known", "none", "--jobs", str(opts.test_jobs)]
        if only:
            cmd += ["--only", only]
        if opts.timeout:
            cmd += ["--timeout", str(opts.timeout)]
        if stop_on_fail:
            cmd.append("--stop-on-fail")
        return subprocess.run(cmd, cwd=work, capture_output=True, text=True)

    # Generate the test cases once, because the mutants change only the RTL. The
    # checkout's own cases serve when they were generated from the same tree.
    base = os.path.join(ROOT, opts.out, "base")
    copy_tree(base)
    generated = {}
    if opts.cases_from and not opts.rev:
        for folder in opts.cases_from:
            source = os.path.join(ROOT, folder)
            if not os.path.isdir(source):
                sys.exit(f"mutants: {folder} is missing; generate the cases first")
            generated[os.path.basename(os.path.normpath(folder))] = source
        print(f"mutants: the generated cases of {', '.join(opts.cases_from)}, linked into every copy", flush=True)
    else:
        print("mutants: generating the test cases", flush=True)
        with budget.take():
            subprocess.run(["make", "-s", "cases", "BUILD=build"], cwd=base, check=True,
                           stdout=subprocess.DEVNULL)
        for name in os.listdir(os.path.join(base, "build")):
            if name not in ("test", "base"):
                generated[name] = os.path.join(base, "build", name)

    # Link the cases, which no run writes, rather than copying them for every mutant
    def add_cases(work):
        os.makedirs(os.path.join(work, "build"), exist_ok=True)
        for name, source in generated.items():
            link = os.path.join(work, "build", name)
            if os.path.abspath(link) != os.path.abspath(source):
                os.symlink(source, link)

    add_cases(base)

    # A failure counts as a kill only if the same case passes on the unchanged
    # design. Each case that failed on a mutant runs there once, when first needed,
    # because make test already runs every list on the same design.
    base_runs = {}
    base_lock = threading.Lock()

    def passes_on_base(test, case):
        with base_lock:
            entry = base_runs.setdefault(case, {"lock": threading.Lock(), "passed": None})
        with entry["lock"]:
            if entry["passed"] is None:
                proc = run_tests(base, test, only=case, out=f"build/base/{case}")
                entry["passed"] = proc.returncode == 0 and re.search(rf"^PASS +{re.escape(case)} ",
                                                                     proc.stdout, re.M) is not None
                used = re.search(r"^test: (\d+) s of processor time", proc.stdout, re.M)
                print(f"{'PASS' if entry['passed'] else 'FAIL':8} {case} on the unchanged design "
                      f"({used.group(1) if used else '?'} s of processor time)", flush=True)
        return entry["passed"]

    def run(row):
        work = os.path.join(ROOT, opts.out, row["id"])
        copy_tree(work)
        add_cases(work)
        target = os.path.join(work, row["file"])
        lines = open(target).read().split("\n")
        number = int(row["line"]) - 1
        if number >= len(lines) or lines[number].strip() != row["old"]:
            # The line may have moved since the draw: take the exact match nearest to it
            found = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
            number = min(found, key=lambda i: abs(i - number)) if found else len(lines)
        if number >= len(lines):
            shutil.rmtree(work, ignore_errors=True)
            return "GONE", "no longer holds the drawn line"
        indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
        lines[number] = indent + row["new"]
        open(target, "w").write("\n".join(lines))
        start = time.monotonic()
        # A kill needs only one failing case, so the rest of the list is not started
        only = waived_case.get(row["id"], "")
        first = "" if only else first_case.get(row["id"], "")
        state, killer, used = judge(row, work, only or first)
        first_note = f", {first} first" if first else ""
        if first and state != "KILLED":
            state, killer, more = judge(row, work, "")
            used = used + more if None not in (used, more) else None
            first_note = f", {first} first, which killed nothing, then the whole list"
        seconds = time.monotonic() - start
        if state == "SURVIVED" and row["id"] in waived:
            state = "WAIVED"
        if state == "SURVIVED" and row["id"] in equivalent:
            state = "EQUIVALENT"
        seconds_note = f"{seconds:.0f} s, {'?' if used is None else used} s of processor time"
        if only:
            seconds_note += f", against {only} alone, which reaches the line"
        if row["id"] in waived:
            seconds_note += f"; {waived[row['id']].split(':', 1)[0]} (waived.tsv)"
        if row["id"] in equivalent:
            seconds_note += f"; proved equivalent by {equivalent[row['id']]['proof']} (equivalent.tsv)"
        seconds_note += first_note
        # Keep the copy of a mutant that was not killed for its diagnosis
        if state == "KILLED":
            shutil.rmtree(work, ignore_errors=True)
        return state, seconds_note + (f", {killer}" if killer else "")

    def judge(row, work, only):
        """Run the row's list, or one case of it, on its copy: (state, killer, processor seconds)."""
        proc = run_tests(work, row["test"], stop_on_fail=True, only=only)
        text = proc.stdout + proc.stderr
        state = "SURVIVED"
        killer = ""
        if proc.returncode != 0:
            state = "BROKEN"
            for line in text.splitlines():
                if line.startswith("FAIL") and "log: " in line:
                    log = open(os.path.join(work, line.split("log: ", 1)[1])).read()
                    compiled = (not re.search(r"^\S+:\d+: error:", log, re.M) and "wall-clock limit" not in log
                                and "failed to build" not in log.split("\n", 1)[0])
                    # The compiled form stops at its first error, which it marks %Error
                    ran_and_failed = ("TEST FAILED" in log or re.search(r"^(ERROR|FATAL): ", log, re.M)
                                      or re.search(r"^(\[\d+\] )?%Error: ", log, re.M))
                    if compiled and ran_and_failed:
                        case = line.split()[1]
                        if passes_on_base(row["test"], case):
                            state, killer = "KILLED", case
                            break
                        state = "NO-BASE"
                        killer = f"{case} fails without the mutant"
        used = re.search(r"^test: (\d+) s of processor time", proc.stdout, re.M)
        return state, killer, int(used.group(1)) if used else None

    # Run the mutants, at most opts.jobs at a time, each on its own copy
    states = {}
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        futures = {pool.submit(run, row): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            state, note = future.result()
            states[row["id"]] = state
            print(f"{state:8} {row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']} ({note})",
                  flush=True)
    killed = sum(s == "KILLED" for s in states.values())
    survived = sum(s == "SURVIVED" for s in states.values())
    excused = sum(s == "WAIVED" for s in states.values())
    proved = sum(s == "EQUIVALENT" for s in states.values())
    broken = sum(s in ("BROKEN", "GONE", "NO-BASE") for s in states.values())
    # A kill of a row proved equivalent means that its proof is wrong
    refuted = sorted(i for i, s in states.items() if i in equivalent and s != "EQUIVALENT")
    print(f"mutants: {killed} killed, {survived} survived, {excused} waived, {proved} proved equivalent, "
          f"{broken} not built, gone or without a clean base")
    if refuted:
        print(f"mutants: {', '.join(refuted)} listed in equivalent.tsv but not surviving as equivalent")
    return 1 if survived or broken or refuted else 0


if __name__ == "__main__":
    sys.exit(main())
