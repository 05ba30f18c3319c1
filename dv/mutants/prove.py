#!/usr/bin/env python3
"""Run the formal checks of the mutants that no simulation can see.

For each row named, the mutant's line is applied to a copy of its file with the
module or package renamed <name>_mutant, and every task of dv/mutants/proofs/<id>.sby is
run with SymbiYosys. A task counts only when it ends in PASS.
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
PROOFS = os.path.join(ROOT, "dv", "mutants", "proofs")


def mutant_copy(row, work):
    """Write the mutated file with its module renamed and return its path."""
    lines = open(os.path.join(ROOT, row["file"])).read().split("\n")
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].strip() != row["old"]:
        # Follow a line that moved since the draw to its nearest exact match, as run.py does
        found = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not found:
            sys.exit(f"{row['id']}: {row['file']}:{row['line']} no longer holds the drawn line")
        number = min(found, key=lambda i: abs(i - number))
        print(f"{row['id']}: the drawn line moved to {row['file']}:{number + 1}", flush=True)
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"]
    module = os.path.basename(row["file"])[:-3]
    text, count = re.subn(rf"^(module|package) {module}(;?)$", rf"\1 {module}_mutant\2", "\n".join(lines), flags=re.M)
    if count != 1:
        sys.exit(f"{row['id']}: module or package {module} not found in {row['file']}")
    path = os.path.join(work, f"{module}_mutant.sv")
    open(path, "w").write(text)
    return path


def tasks_of(sby_text):
    match = re.search(r"^\[tasks\]\n(.*?)(?:^\[|\Z)", sby_text, re.M | re.S)
    return [t.split()[0] for t in match.group(1).splitlines() if t.strip()] if match else [""]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+", help="mutant rows to check, as M21")
    parser.add_argument("--out", default="build/mutants/proofs")
    parser.add_argument("--timeout", type=int, default=3600)
    opts = parser.parse_args()
    rows = {r["id"]: r for r in csv.DictReader(open(TABLE), delimiter="\t")}
    failed = 0
    for ident in opts.ids:
        if ident not in rows:
            sys.exit(f"{ident} is not in the table")
        template = os.path.join(PROOFS, f"{ident}.sby")
        if not os.path.exists(template):
            sys.exit(f"{ident}: {os.path.relpath(template, ROOT)} is missing")

        # Prepare the mutant copy and the job file
        work = os.path.join(ROOT, opts.out, ident)
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        mutant = mutant_copy(rows[ident], work)
        text = open(template).read().replace("{root}", ROOT).replace("{mutant}", mutant)
        job = os.path.join(work, f"{ident}.sby")
        open(job, "w").write(text)

        # Run every task and read its status
        for task in tasks_of(text):
            print(f"{ident} {task}: running", flush=True)
            cmd = ["sby", "-f", job] + ([task] if task else [])
            try:
                proc = subprocess.run(cmd, cwd=work, capture_output=True, text=True, timeout=opts.timeout)
                log = proc.stdout + proc.stderr
            except subprocess.TimeoutExpired:
                log = f"time-out after {opts.timeout} s"
            open(os.path.join(work, f"{task or 'job'}.log"), "w").write(log)
            status = "ERROR"
            for line in log.splitlines():
                match = re.search(r"DONE \((\w+), rc=", line)
                if match:
                    status = match.group(1)
            print(f"{ident} {task}: {status}", flush=True)
            failed += status != "PASS"
    print(f"mutant proofs: {'all passed' if failed == 0 else f'{failed} not passed'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
