#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its unit's tests.

A mutant is killed when one of its tests fails, the testbench's cycle
watchdog included. A build error or a wall-clock time-out is no kill.
"""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default="", help="comma-separated units to run (default all in the table)")
    parser.add_argument("--out", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=900)
    opts = parser.parse_args()
    if not os.environ.get("SIM_CMD"):
        sys.exit("SIM_CMD is not set")
    rows = list(csv.DictReader(open(TABLE), delimiter="\t"))
    wanted = set(filter(None, opts.units.split(",")))
    rows = [r for r in rows if not wanted or r["unit"] in wanted]
    if not rows:
        sys.exit("no mutants selected")
    waived_path = os.path.join(ROOT, "dv", "mutants", "waived.tsv")
    waived = {r["id"]: r["reason"] for r in csv.DictReader(open(waived_path), delimiter="\t")}
    if len(waived) > 2:
        sys.exit("at most two mutants may be waived")
    killed = survived = broken = excused = 0
    for row in rows:
        work = os.path.join(ROOT, opts.out, row["id"])
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(ROOT, work, ignore=shutil.ignore_patterns("build", "build_*", ".git", "__pycache__"))
        target = os.path.join(work, row["file"])
        lines = open(target).read().split("\n")
        number = int(row["line"]) - 1
        if number >= len(lines) or lines[number].strip() != row["old"]:
            # The line may have moved since the draw: take the exact match nearest to it
            found = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
            number = min(found, key=lambda i: abs(i - number)) if found else len(lines)
        if number >= len(lines):
            print(f"GONE     {row['id']} {row['file']}:{row['line']} no longer holds the drawn line", flush=True)
            broken += 1
            continue
        indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
        lines[number] = indent + row["new"]
        open(target, "w").write("\n".join(lines))
        lists = f"dv/{row['test']}/tests.list"
        cmd = [sys.executable, "dv/run_tests.py", "--lists", lists, "--out", "build/test", "--known", "none",
               "--timeout", str(opts.timeout)]
        proc = subprocess.run(cmd, cwd=work, capture_output=True, text=True)
        text = proc.stdout + proc.stderr
        state = "SURVIVED"
        if proc.returncode != 0:
            state = "BROKEN"
            for line in text.splitlines():
                if line.startswith("FAIL") and "log: " in line:
                    log = open(os.path.join(work, line.split("log: ", 1)[1])).read()
                    compiled = not re.search(r"^\S+:\d+: error:", log, re.M) and "wall-clock time-out" not in log
                    ran_and_failed = "TEST FAILED" in log or re.search(r"^(ERROR|FATAL): ", log, re.M)
                    if compiled and ran_and_failed:
                        state = "KILLED"
                        break
        if state == "SURVIVED" and row["id"] in waived:
            state = "WAIVED"
        killed += state == "KILLED"
        survived += state == "SURVIVED"
        excused += state == "WAIVED"
        broken += state == "BROKEN"
        print(f"{state:8} {row['id']} {row['unit']} {row['file']}:{row['line']} {row['operator']}", flush=True)
        shutil.rmtree(work, ignore_errors=True)
    print(f"mutants: {killed} killed, {survived} survived, {excused} waived, {broken} not built or gone")
    return 1 if survived or broken else 0


if __name__ == "__main__":
    sys.exit(main())
