#!/usr/bin/env python3
"""Run the registered testbench cases and summarise them."""
import argparse
import concurrent.futures
import glob
import json
import os
import shlex
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PASS_MARK = "TEST PASSED"
FAIL_MARKS = ("TEST FAILED", "ERROR", "FATAL", "Error", "error:", "Assertion failed", "$fatal")


def read_lists(pattern):
    cases = []
    for path in sorted(glob.glob(os.path.join(ROOT, pattern), recursive=True)):
        for number, line in enumerate(open(path), 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = [f.strip() for f in line.split("|")]
            if len(fields) < 5:
                sys.exit(f"{path}:{number}: expected name | filelist | top | dut | seeds [| plusargs]")
            name, flist, top, dut, seeds = fields[:5]
            args = fields[5] if len(fields) > 5 else ""
            for seed in seeds.split():
                cases.append((f"{name}.s{seed}", flist, top, dut, seed, args))
    return cases


def read_known(path):
    known = {}
    if os.path.exists(path):
        for line in open(path):
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, why = line.partition(" ")
                known[name] = why.strip()
    return known


def run_case(case, template, outdir, timeout):
    name, flist, top, dut, seed, args = case
    cmd = template.format(filelist=flist, top=top, seed=seed, dut=dut, args=args)
    log = os.path.join(outdir, name + ".log")
    start = time.time()
    try:
        proc = subprocess.run(shlex.split(cmd), cwd=ROOT, capture_output=True, text=True, timeout=timeout)
        text = proc.stdout + proc.stderr
        code = proc.returncode
    except subprocess.TimeoutExpired as exc:
        text = (exc.stdout or b"").decode(errors="replace") if isinstance(exc.stdout, bytes) else (exc.stdout or "")
        text += f"\nwall-clock time-out after {timeout} s\n"
        code = -1
    with open(log, "w") as handle:
        handle.write(cmd + "\n" + text)
    ok = code == 0 and PASS_MARK in text and not any(m in text for m in FAIL_MARKS)
    return name, ok, time.time() - start, log


def expected_seconds(case, last):
    """Time of the case in the last run, or a guess from the size of its generated inputs."""
    if case[0] in last:
        return last[case[0]]
    for word in case[5].split():
        if word.startswith("+case="):
            folder = os.path.join(ROOT, word[len("+case="):])
            if os.path.isdir(folder):
                size = sum(os.path.getsize(os.path.join(path, name))
                           for path, _, names in os.walk(folder) for name in names)
                return 10.0 + size / 50000.0
    return 10.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lists", default="dv/**/tests.list")
    parser.add_argument("--known", default="dv/tests/known_failing.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--filter", default="")
    parser.add_argument("--stop-on-fail", action="store_true",
                        help="start no further case after the first unexpected failure")
    opts = parser.parse_args()
    template = os.environ.get("SIM_CMD")
    if not template:
        sys.exit("SIM_CMD is not set")
    cases = [c for c in read_lists(opts.lists) if opts.filter in c[0]]
    if not cases:
        sys.exit("no test cases registered")
    known = read_known(os.path.join(ROOT, opts.known))
    outdir = os.path.join(ROOT, opts.out)
    os.makedirs(outdir, exist_ok=True)
    # Start the longest cases first, so that none of them is left running alone at the end
    times_path = os.path.join(outdir, "times.json")
    try:
        last = json.load(open(times_path))
    except (OSError, ValueError):
        last = {}
    if not opts.stop_on_fail:
        cases.sort(key=lambda c: -expected_seconds(c, last))
    times = dict(last)
    passed = failed = xfail = xpass = 0
    skipped = 0
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        futures = [pool.submit(run_case, c, template, outdir, opts.timeout) for c in cases]
        for future in concurrent.futures.as_completed(futures):
            if future.cancelled():
                continue
            name, ok, secs, log = future.result()
            times[name] = secs
            base = name.rsplit(".s", 1)[0]
            if base in known:
                state = "XPASS" if ok else "XFAIL"
                xpass += ok
                xfail += not ok
            else:
                state = "PASS" if ok else "FAIL"
                passed += ok
                failed += not ok
            print(f"{state:5} {name} ({secs:.0f} s){'' if ok else '  log: ' + os.path.relpath(log, ROOT)}", flush=True)
            if opts.stop_on_fail and failed and not skipped:
                skipped = sum(f.cancel() for f in futures)
    with open(times_path, "w") as handle:
        json.dump(times, handle, indent=1, sort_keys=True)
    if skipped:
        print(f"stopped after the first failure: {skipped} cases not run")
    print(f"known failing: {xfail} still failing, {xpass} now passing")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
