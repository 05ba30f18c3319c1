#!/usr/bin/env python3
"""Build the testbenches with coverage, run the listed cases once and merge the data."""
import argparse
import heapq
import json
import os
import resource
import shutil
import subprocess
import sys
import threading
import time
import traceback

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "cov"))

import run_tests  # noqa: E402
import slots  # noqa: E402
import cov_report  # noqa: E402

COVER_FILE = "dv/cov/pnp_cover.sv"
CASE_LIST = "dv/cov/cases.list"
SCOPE_FILE = "dv/cov/scope.vlt"
TOP_SOURCE = "rtl/pnp_top.sv"
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
]
# Compile the per-cycle code of the top-level model and of the FP library's
# testbench at -O1 (cold code at -O0), because their cases run several times
# faster than at -O0. Build the other unit testbenches wholly at -O0. Their
# stimulus is one long function, which took up to 920 s to compile at -O1
# against 81 s of processor time at -O0 (the DMA testbench), while their cases
# take seconds. The FP library's longest case took 556 s of processor time at
# -O0 against 55 s at -O1.
OPT_O1 = ["-MAKEFLAGS", "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"]
OPT_FLAGS = {"tb_top": OPT_O1, "tb_pnp_fp": OPT_O1}
OPT_FLAGS_UNIT = ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
RUN_FLAGS = "+verilator+rand+reset+2"

# Wall-clock limit of a case, from its cycle budget as in the test runner. The
# coverage build ran the wide strip cases at about 320 cycles a second on a
# busy machine, less than half the simulator's rate, so the rate here is lower.
COV_RATE = 100.0
COV_FLOOR = 600.0

# First guesses for a run without earlier times, in seconds. A top-level case
# takes roughly in proportion to the size of its generated inputs and results.
BUILD_GUESS = {"tb_top": 900.0}
BUILD_GUESS_OTHER = 120.0
CASE_GUESS = 10.0
CASE_BYTES_PER_SECOND = 20000.0

# A build that runs this long has stalled, and fails
BUILD_LIMIT = 7200.0

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(f"cov: {text}", flush=True)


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


def read_case_list(path):
    """Cases that coverage runs and leaves out: (run, left), by base name."""
    run, left = set(), set()
    for number, line in enumerate(open(path), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) != 2 or words[0] not in ("run", "left"):
            sys.exit(f"{path}:{number}: expected run NAME or left NAME")
        (run if words[0] == "run" else left).add(words[1])
    return run, left


def coverage_cases(pattern, skips=None, case_skips=None):
    """First-seed cases, less the testbenches and cases of the skip lists."""
    skips = read_skips(os.path.join(ROOT, skips or "dv/cov/skipped_benches.list"))
    case_skips = read_case_skips(os.path.join(ROOT, case_skips or "dv/cov/skipped_cases.list"))
    return [c for c in first_seed_cases(pattern)
            if (c[1], c[2]) not in skips and c[0].rsplit(".s", 1)[0] not in case_skips]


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


def folder_bytes(path):
    total = 0
    for folder, _, files in os.walk(path):
        total += sum(os.path.getsize(os.path.join(folder, name)) for name in files)
    return total


def case_guess(case):
    """Seconds that a case is expected to take when no earlier time is known."""
    for word in case[5].split():
        if word.startswith("+case="):
            folder = os.path.join(ROOT, word[len("+case="):])
            if os.path.isdir(folder):
                return CASE_GUESS + folder_bytes(folder) / CASE_BYTES_PER_SECOND
    return CASE_GUESS


class Pool:
    """Run jobs on the slots of a budget, the highest priority first.

    A job takes as many slots as it says (a build runs the compiler on several),
    and a running job may queue more jobs. run() returns when nothing is queued
    or running. With a shared budget a job may wait for slots that other runners
    hold, so the pool counts the slots it hands out and the budget counts every
    runner's."""

    def __init__(self, budget):
        self.budget = budget
        self.slots = budget.count
        self.free = budget.count
        self.running = 0
        self.count = 0
        self.queue = []
        self.cond = threading.Condition()
        self.errors = []

    def submit(self, priority, cost, work, *args):
        with self.cond:
            heapq.heappush(self.queue, (-priority, self.count, min(cost, self.slots), work, args))
            self.count += 1
            self.cond.notify_all()

    def run(self):
        while True:
            with self.cond:
                while not (self.queue and self.queue[0][2] <= self.free):
                    if not self.queue and not self.running:
                        return
                    self.cond.wait()
                _, _, cost, work, args = heapq.heappop(self.queue)
                self.free -= cost
                self.running += 1
            threading.Thread(target=self._work, args=(cost, work, args), daemon=True).start()

    def _work(self, cost, work, args):
        try:
            with self.budget.take(cost):
                work(*args)
        except Exception:  # noqa: BLE001
            with self.cond:
                self.errors.append(traceback.format_exc())
        finally:
            with self.cond:
                self.free += cost
                self.running -= 1
                self.cond.notify_all()


def build(key, outdir, jobs, reuse=False):
    """Verilate and compile one testbench; return (binary or None, seconds, processor seconds, log)."""
    flist, top = key
    name = top + "__" + flist.replace("/", "_").replace(".f", "")
    mdir = os.path.join(outdir, "obj", name)
    log = os.path.join(outdir, "obj", name + ".log")
    sources = [flist, SCOPE_FILE] + flat_sources(flist)
    cmd = ["verilator"] + VERILATOR_FLAGS + OPT_FLAGS.get(top, OPT_FLAGS_UNIT)
    cmd += [SCOPE_FILE, "--top-module", top, "-f", flist]
    if TOP_SOURCE in sources:
        cmd.append(COVER_FILE)
        sources.append(COVER_FILE)
    cmd += ["-Mdir", mdir]
    binary = os.path.join(mdir, "V" + top)

    # Keep the last build when asked to, if it used the same options and no source is newer
    if reuse and os.path.exists(binary) and os.path.exists(log):
        with open(log) as handle:
            last_cmd = handle.readline().split(" -j ")[0].strip()
        built = os.path.getmtime(binary)
        if last_cmd == " ".join(cmd) and all(os.path.getmtime(os.path.join(ROOT, source)) < built
                                             for source in sources):
            return binary, 0.0, 0.0, log

    shutil.rmtree(mdir, ignore_errors=True)
    os.makedirs(mdir)
    cmd += ["-j", str(jobs)]
    start = time.time()
    code, text, cpu = run_tests.run_limited(cmd, ROOT, BUILD_LIMIT)
    if code is None:
        text += f"\nwall-clock limit of {BUILD_LIMIT:.0f} s hit\n"
    with open(log, "w") as handle:
        handle.write(" ".join(cmd) + "\n" + text)
    ok = code == 0 and os.path.exists(binary)
    return binary if ok else None, time.time() - start, cpu, log


def data_current(dat, case):
    """Whether the coverage data of a case is newer than every input of its run."""
    if not os.path.exists(dat):
        return False
    inputs = [case[1], SCOPE_FILE, COVER_FILE] + flat_sources(case[1])
    folder = run_tests.case_folder(case)
    if folder:
        inputs += [os.path.join(path, name) for path, _, names in os.walk(folder) for name in names]
    made = os.path.getmtime(dat)
    return all(os.path.exists(os.path.join(ROOT, name)) and os.path.getmtime(os.path.join(ROOT, name)) < made
               for name in inputs)


def load_times(path):
    try:
        times = json.load(open(path))
    except (OSError, ValueError):
        times = {}
    return {key: times.get(key, {}) for key in ("builds", "build_cpu", "cases", "cpu", "passed")}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lists", default="dv/**/tests.list")
    parser.add_argument("--known", default="dv/tests/known_failing.list")
    parser.add_argument("--out", default="build/cov")
    parser.add_argument("--jobs", type=int, default=0,
                        help="processor slots of a private budget (default every processor)")
    parser.add_argument("--timeout", type=float, default=0,
                        help="wall-clock limit of every case in seconds (default from each cycle budget)")
    parser.add_argument("--exclusions", default="dv/cov/exclusions.list")
    parser.add_argument("--skips", default="dv/cov/skipped_benches.list")
    parser.add_argument("--case-skips", default="dv/cov/skipped_cases.list")
    parser.add_argument("--filter", default="", help="run only the cases whose name holds this")
    parser.add_argument("--all", action="store_true",
                        help=f"run every case, not only those of {CASE_LIST}")
    parser.add_argument("--reuse", action="store_true",
                        help="keep each build of the last run that is newer than its sources")
    parser.add_argument("--resume", action="store_true",
                        help="keep the data of each case that passed in the last run in the same output "
                             "folder, and run only the others (with --reuse, a stopped run goes on)")
    parser.add_argument("--target", type=float, default=90.0)
    opts = parser.parse_args()
    started = time.time()

    outdir = os.path.join(ROOT, opts.out)
    datadir = os.path.join(outdir, "data")
    logdir = os.path.join(outdir, "logs")
    if not opts.resume:
        shutil.rmtree(datadir, ignore_errors=True)
    for folder in (datadir, logdir, os.path.join(outdir, "obj")):
        os.makedirs(folder, exist_ok=True)

    for tool in ("verilator", "verilator_coverage"):
        if not shutil.which(tool):
            say(f"{tool} is not installed")
            return 1
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
    say(version.strip())

    cases = first_seed_cases(opts.lists)
    if not cases:
        sys.exit("cov: no test cases registered")

    # Leave out the testbenches and cases of the skip lists, each with its reason
    skipped = read_skips(os.path.join(ROOT, opts.skips))
    for (flist, top), why in sorted(skipped.items()):
        count = sum(1 for c in cases if (c[1], c[2]) == (flist, top))
        say(f"skipped {top} from {flist} ({count} cases): {why}")
    cases = [c for c in cases if (c[1], c[2]) not in skipped]
    skipped_cases = read_case_skips(os.path.join(ROOT, opts.case_skips))
    for name, why in sorted(skipped_cases.items()):
        say(f"skipped case {name}: {why}")
    cases = [c for c in cases if c[0].rsplit(".s", 1)[0] not in skipped_cases]

    # Run the cases of the list, and every case that it does not name yet
    spare = []
    if opts.all:
        say(f"every case, without {CASE_LIST}")
    else:
        listed, left = read_case_list(os.path.join(ROOT, CASE_LIST))
        bases = {c[0].rsplit(".s", 1)[0] for c in cases}
        for name in sorted((listed | left) - bases):
            say(f"{CASE_LIST} names {name}, which is no registered case")
        new = sorted(b for b in bases if b not in listed and b not in left)
        say(f"{len(bases & listed)} cases from {CASE_LIST}, {len(bases & left)} left out as adding no point")
        for name in new:
            say(f"not in {CASE_LIST}, so run: {name}")
        spare = [c for c in cases if c[0].rsplit(".s", 1)[0] in left]
        cases = [c for c in cases if c[0].rsplit(".s", 1)[0] not in left]
    if opts.filter:
        cases = [c for c in cases if opts.filter in c[0]]
        say(f"only the cases whose name holds '{opts.filter}'; no figure is checked")
    known = run_tests.read_known(os.path.join(ROOT, opts.known))

    # Expect the times of the last run, or a guess
    times_path = os.path.join(outdir, "obj", "times.json")
    last = load_times(times_path)
    by_bench = {}
    for case in cases:
        by_bench.setdefault((case[1], case[2]), []).append(case)
    case_expect = {c[0]: last["cases"].get(c[0]) or case_guess(c) for c in cases + spare}
    budget = slots.Slots(opts.jobs or os.cpu_count() or 2)
    say(f"{len(cases)} cases on {len(by_bench)} testbenches, {budget.describe()}")

    pool = Pool(budget)
    lock = threading.Lock()
    problems = []
    passed = []
    new_times = {key: dict(value) for key, value in last.items()}

    def run_one(case, binary):
        name = case[0]
        base = name.rsplit(".s", 1)[0]
        dat = os.path.join(datadir, name + ".dat")
        template = (f"{binary} {RUN_FLAGS} +verilator+seed+{{seed}} "
                    f"+verilator+coverage+file+{dat} {{args}}")
        limit = opts.timeout or run_tests.wall_limit(case, COV_RATE, COV_FLOOR)
        _, ok, secs, log, cpu = run_tests.run_case(case, template, logdir, limit)
        if ok and not os.path.exists(dat):
            ok = False
        with lock:
            new_times["cases"][name] = secs
            new_times["cpu"][name] = cpu
            new_times["passed"][name] = ok
            save_times()
            if ok:
                passed.append(dat)
                state = "XPASS" if base in known else "PASS"
            else:
                state = "XFAIL" if base in known else "FAIL"
                if base not in known:
                    problems.append(f"{name} failed under coverage: {os.path.relpath(log, ROOT)}")
        say(f"{state:5} {name} ({secs:.0f} s, {cpu:.0f} s of processor time)"
            + ("" if ok else f"  log: {os.path.relpath(log, ROOT)}"))

    # Write the times after every case, so that a stopped run can be resumed
    def save_times():
        with open(times_path, "w") as handle:
            json.dump(new_times, handle, indent=1, sort_keys=True)

    binaries = {}

    def build_one(key, jobs):
        binary, secs, cpu, log = build(key, outdir, jobs, opts.reuse)
        state = "FAILED" if not binary else "built" if secs else "kept"
        say(f"{state} {key[1]} from {key[0]} ({secs:.0f} s, {cpu:.0f} s of processor time)"
            + ("" if binary else f"  log: {os.path.relpath(log, ROOT)}"))
        with lock:
            if secs:
                new_times["builds"][" ".join(key)] = secs
                new_times["build_cpu"][" ".join(key)] = cpu
            if not binary:
                problems.append(f"build of {key[1]} from {key[0]} failed")
                for case in by_bench[key]:
                    problems.append(f"{case[0]} not run: its testbench did not build")
                return
            binaries[key] = binary
        for case in by_bench[key]:
            pool.submit(case_expect[case[0]], 1, run_one, case, binary)

    def run_round(round_cases):
        """Build the testbenches that are still missing and run the cases."""
        by_bench.clear()
        for case in round_cases:
            # Keep the data of a case that passed in the resumed run, unless a
            # source of its testbench or its generated inputs changed since
            dat = os.path.join(datadir, case[0] + ".dat")
            if opts.resume and last["passed"].get(case[0]) and data_current(dat, case):
                passed.append(dat)
                say(f"kept  {case[0]} from the last run")
                continue
            by_bench.setdefault((case[1], case[2]), []).append(case)

        # Queue every build; each queues its cases when done. The priority is the
        # longest chain of work behind a job, so the top-level build and its longest
        # cases start first, and short unit cases fill the slots that are left.
        for key, bench_cases in by_bench.items():
            if key in binaries:
                for case in bench_cases:
                    pool.submit(case_expect[case[0]], 1, run_one, case, binaries[key])
                continue
            expect = last["builds"].get(" ".join(key)) or BUILD_GUESS.get(key[1], BUILD_GUESS_OTHER)
            longest = max(case_expect[c[0]] for c in bench_cases)
            # Compile the top level on half the slots, and each unit bench on one,
            # because only the top-level build is on the longest path
            jobs = max(2, budget.count // 2) if key[1] in BUILD_GUESS else 1
            pool.submit(expect + longest, jobs, build_one, key, jobs)
        pool.run()
        with lock:
            save_times()
        for error in pool.errors:
            print(error)
            problems.append("the coverage runner stopped on an internal error")
        pool.errors.clear()
        usage = resource.getrusage(resource.RUSAGE_CHILDREN)
        say(f"{len(passed)} of {len(cases)} cases passed and give data "
            f"({time.time() - started:.0f} s for builds and runs, "
            f"{usage.ru_utime + usage.ru_stime:.0f} s of processor time)")

    run_round(cases)
    if not passed:
        budget.close()
        say("no coverage data")
        return 1
    report_ok = merge_and_report(passed, outdir, opts)

    # Should the listed cases miss a target, as after a change of the design or
    # of the cover points, run the cases that the list leaves out as well
    if not report_ok and not problems and spare and not opts.filter:
        say(f"the cases of {CASE_LIST} miss a target, so the {len(spare)} cases that it leaves out "
            f"run as well; choose the list again with make coverage-select")
        cases += spare
        run_round(spare)
        report_ok = merge_and_report(passed, outdir, opts)
    budget.close()

    for problem in problems:
        say(problem)
    if opts.filter:
        say(f"coverage of a filtered run is not checked ({time.time() - started:.0f} s)")
        return 1 if problems else 0
    if problems or not report_ok:
        say(f"coverage FAILED ({time.time() - started:.0f} s)")
        return 1
    say(f"coverage passed ({time.time() - started:.0f} s)")
    return 0


def merge_and_report(passed, outdir, opts):
    """Merge the data of the passing cases, print the summary and check the targets."""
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
        say(f"{' '.join(cmd[:3])} ...")
        proc = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
        if proc.returncode != 0:
            print(proc.stdout + proc.stderr)
            say(f"{cmd[0]} {cmd[1]} failed")
            return False

    # Summarise and check the targets
    merged_cases = [os.path.basename(path)[:-len(".dat")] for path in passed]
    return cov_report.report(merged, os.path.join(ROOT, opts.exclusions), opts.target,
                             os.path.join(outdir, "summary.txt"), ROOT, merged_cases)


if __name__ == "__main__":
    sys.exit(main())
