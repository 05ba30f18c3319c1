#!/usr/bin/env python3
"""Build the testbenches with coverage, run every registered case once and merge the data."""
import argparse
import concurrent.futures
import json
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "cov"))

import run_tests  # noqa: E402
import cov_report  # noqa: E402

COVER_FILE = "dv/cov/pnp_cover.sv"
TOP_SOURCE = "rtl/pnp_top.sv"
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
    # Compile the model without optimisation. Some testbenches unroll into C++
    # functions that take tens of minutes at -Os, and every case runs in seconds.
    "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
]
RUN_FLAGS = "+verilator+rand+reset+2"


def flat_sources(flist, seen=None):
    """Source files of a file list, following nested -f lists."""
    seen = set() if seen is None else seen
    sources = []
    for line in open(os.path.join(ROOT, flist)):
        words = line.split("//", 1)[0].split()
        if len(words) == 2 and words[0] == "-f" and words[1] not in seen:
            seen.add(words[1])
            sources += flat_sources(words[1], seen)
        elif len(words) == 1 and not words[0].startswith(("+", "-")):
            sources.append(words[0])
    return sources


def first_seed_cases(pattern):
    """The runner's case list, cut to the first seed of every registered test."""
    cases = []
    taken = set()
    for case in run_tests.read_lists(pattern):
        base = case[0].rsplit(".s", 1)[0]
        if base not in taken:
            taken.add(base)
            cases.append(case)
    return cases


def read_skips(path):
    """Testbenches not built for coverage: file list | top | reason."""
    skips = {}
    for line in open(path):
        if line.strip() and not line.startswith("#"):
            flist, top, why = (word.strip() for word in line.split("|", 2))
            skips[(flist, top)] = why
    return skips


def read_case_skips(path):
    """Cases not run for coverage: name | reason."""
    skips = {}
    for line in open(path):
        if line.strip() and not line.startswith("#"):
            name, why = (word.strip() for word in line.split("|", 1))
            skips[name] = why
    return skips


def build(key, outdir, jobs):
    """Verilate and compile one testbench; return (key, binary or None, seconds, log)."""
    flist, top = key
    name = top + "__" + flist.replace("/", "_").replace(".f", "")
    mdir = os.path.join(outdir, "obj", name)
    log = os.path.join(outdir, "obj", name + ".log")
    shutil.rmtree(mdir, ignore_errors=True)
    os.makedirs(mdir)
    cmd = ["verilator"] + VERILATOR_FLAGS + ["--top-module", top, "-f", flist]
    if TOP_SOURCE in flat_sources(flist):
        cmd.append(COVER_FILE)
    cmd += ["-Mdir", mdir, "-j", str(jobs)]
    start = time.time()
    proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    with open(log, "w") as handle:
        handle.write(" ".join(cmd) + "\n" + proc.stdout + proc.stderr)
    binary = os.path.join(mdir, "V" + top)
    ok = proc.returncode == 0 and os.path.exists(binary)
    return key, binary if ok else None, time.time() - start, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lists", default="dv/**/tests.list")
    parser.add_argument("--known", default="dv/tests/known_failing.list")
    parser.add_argument("--out", default="build/cov")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--exclusions", default="dv/cov/exclusions.list")
    parser.add_argument("--skips", default="dv/cov/skipped_benches.list")
    parser.add_argument("--case-skips", default="dv/cov/skipped_cases.list")
    parser.add_argument("--target", type=float, default=90.0)
    opts = parser.parse_args()

    outdir = os.path.join(ROOT, opts.out)
    datadir = os.path.join(outdir, "data")
    logdir = os.path.join(outdir, "logs")
    shutil.rmtree(datadir, ignore_errors=True)
    for folder in (datadir, logdir, os.path.join(outdir, "obj")):
        os.makedirs(folder, exist_ok=True)

    for tool in ("verilator", "verilator_coverage"):
        if not shutil.which(tool):
            print(f"cov: {tool} is not installed")
            return 1
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
    print(f"cov: {version.strip()}", flush=True)

    cases = first_seed_cases(opts.lists)
    if not cases:
        sys.exit("cov: no test cases registered")
    # Leave out the testbenches that the skip list names, each with its reason
    skipped = read_skips(os.path.join(ROOT, opts.skips))
    for (flist, top), why in sorted(skipped.items()):
        count = sum(1 for c in cases if (c[1], c[2]) == (flist, top))
        print(f"cov: skipped {top} from {flist} ({count} cases): {why}", flush=True)
    cases = [c for c in cases if (c[1], c[2]) not in skipped]
    skipped_cases = read_case_skips(os.path.join(ROOT, opts.case_skips))
    for name, why in sorted(skipped_cases.items()):
        print(f"cov: skipped case {name}: {why}", flush=True)
    cases = [c for c in cases if c[0].rsplit(".s", 1)[0] not in skipped_cases]
    known = run_tests.read_known(os.path.join(ROOT, opts.known))
    # Start the slowest builds first, by the times of the last run
    times_path = os.path.join(outdir, "obj", "build_times.json")
    try:
        last_times = json.load(open(times_path))
    except (OSError, ValueError):
        last_times = {}
    keys = sorted({(c[1], c[2]) for c in cases},
                  key=lambda k: (-last_times.get(" ".join(k), 0.0), k[1] != "tb_top", k))
    print(f"cov: {len(cases)} cases on {len(keys)} testbenches", flush=True)

    # Build every testbench once, the top level first because it takes longest
    binaries = {}
    problems = []
    workers = min(len(keys), 4)
    with concurrent.futures.ThreadPoolExecutor(workers) as pool:
        futures = [pool.submit(build, key, outdir, max(2, opts.jobs // 2)) for key in keys]
        for future in concurrent.futures.as_completed(futures):
            key, binary, secs, log = future.result()
            state = "built" if binary else "FAILED"
            print(f"cov: {state} {key[1]} from {key[0]} ({secs:.0f} s)"
                  f"{'' if binary else '  log: ' + os.path.relpath(log, ROOT)}", flush=True)
            last_times[" ".join(key)] = secs
            if binary:
                binaries[key] = binary
            else:
                problems.append(f"build of {key[1]} from {key[0]} failed")

    with open(times_path, "w") as handle:
        json.dump(last_times, handle, indent=1)

    # Run each case from its testbench's binary
    passed = []
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        futures = []
        for case in cases:
            name, flist, top = case[:3]
            if (flist, top) not in binaries:
                problems.append(f"{name} not run: its testbench did not build")
                continue
            dat = os.path.join(datadir, name + ".dat")
            template = (f"{binaries[(flist, top)]} {RUN_FLAGS} +verilator+seed+{{seed}} "
                        f"+verilator+coverage+file+{dat} {{args}}")
            futures.append(pool.submit(run_tests.run_case, case, template, logdir, opts.timeout))
        for future in concurrent.futures.as_completed(futures):
            name, ok, secs, log = future.result()
            base = name.rsplit(".s", 1)[0]
            dat = os.path.join(datadir, name + ".dat")
            if ok and not os.path.exists(dat):
                ok = False
            if ok:
                passed.append(dat)
                state = "XPASS" if base in known else "PASS"
            else:
                state = "XFAIL" if base in known else "FAIL"
                if base not in known:
                    problems.append(f"{name} failed under coverage: {os.path.relpath(log, ROOT)}")
            print(f"cov: {state:5} {name} ({secs:.0f} s)"
                  f"{'' if ok else '  log: ' + os.path.relpath(log, ROOT)}", flush=True)
    print(f"cov: {len(passed)} of {len(cases)} cases passed and give data", flush=True)
    if not passed:
        print("cov: no coverage data")
        return 1

    # Merge the data of the passing cases
    merged = os.path.join(outdir, "merged.dat")
    info = os.path.join(outdir, "merged.info")
    annotate = os.path.join(outdir, "annotate")
    shutil.rmtree(annotate, ignore_errors=True)
    steps = [
        ["verilator_coverage", "--write", merged] + sorted(passed),
        ["verilator_coverage", "--write-info", info, merged],
        ["verilator_coverage", "--annotate", annotate, "--annotate-min", "1", merged],
    ]
    for cmd in steps:
        print(f"cov: {' '.join(cmd[:3])} ...", flush=True)
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
        if proc.returncode != 0:
            print(proc.stdout + proc.stderr)
            print(f"cov: {cmd[0]} {cmd[1]} failed")
            return 1

    # Summarise and check the targets
    report_ok = cov_report.report(merged, os.path.join(ROOT, opts.exclusions), opts.target,
                                  os.path.join(outdir, "summary.txt"), ROOT)
    for problem in problems:
        print(f"cov: {problem}")
    if problems or not report_ok:
        print("cov: coverage FAILED")
        return 1
    print("cov: coverage passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
