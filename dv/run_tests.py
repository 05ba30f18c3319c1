#!/usr/bin/env python3
"""Run the registered testbench cases and summarise them."""
import argparse
import concurrent.futures
import contextlib
import glob
import json
import os
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import slots  # noqa: E402

PASS_MARK = "TEST PASSED"
FAIL_MARKS = ("TEST FAILED", "ERROR", "FATAL", "Error", "error:", "Assertion failed", "$fatal")

# Wall-clock limit of a case. The hang check is the testbench's cycle watchdog,
# so the limit only stops a simulator that has stalled. A top-level case may run
# its whole cycle budget at 250 cycles a second, after a floor that holds the
# compile. The simulator ran the long cases at 320 to 1,140 cycles a second on a
# busy 8-processor machine, and a budget is several times the cycles a case takes.
# A unit bench has no budget that the runner can read and takes a fixed limit.
SIM_RATE = 250.0
LIMIT_FLOOR = 600.0
LIMIT_UNBUDGETED = 1800.0
SCRIPT_WAITS = {"wait_irq": 2, "wait_reg": 4, "wait_outstanding": 3, "idle": 1, "reset": 1,
                "reset_dut_only": 1}
SCRIPT_LINE_CYCLES = 16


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


def case_folder(case):
    """Generated folder of a top-level case, or None."""
    for word in case[5].split():
        if word.startswith("+case="):
            return os.path.join(ROOT, word[len("+case="):])
    return None


def cycle_budget(case):
    """Most cycles that the testbench can run for the case, or None for a unit bench.

    Each wait of the script fails at its own cycle limit, so the sum of the waits
    bounds the run. The testbench's watchdog may stop it sooner."""
    folder = case_folder(case)
    script = os.path.join(folder, "script.txt") if folder else ""
    if not os.path.exists(script):
        return None
    total = 0
    for line in open(script):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        field = SCRIPT_WAITS.get(words[0])
        total += SCRIPT_LINE_CYCLES
        if field is not None and len(words) > field:
            total += int(words[field])
    return total


def wall_limit(case, rate=SIM_RATE, floor=LIMIT_FLOOR, unbudgeted=LIMIT_UNBUDGETED):
    """Wall-clock limit of a case in seconds, from its cycle budget."""
    cycles = cycle_budget(case)
    if cycles is None:
        return unbudgeted
    return max(floor, floor + cycles / rate)


STOPPED_NOTE = "stopped because another case failed first"


class Sessions:
    """Sessions of the cases that are running, so that all of them can be stopped at once."""

    def __init__(self):
        self.lock = threading.Lock()
        self.running = set()
        self.stopped = False

    def add(self, proc):
        """Register a started case; stop it at once if the others were stopped already."""
        with self.lock:
            self.running.add(proc)
            stopped = self.stopped
        if stopped:
            kill_session(proc)

    def remove(self, proc):
        with self.lock:
            self.running.discard(proc)

    def stop_all(self):
        with self.lock:
            self.stopped = True
            running = list(self.running)
        for proc in running:
            kill_session(proc)


def kill_session(proc):
    with contextlib.suppress(ProcessLookupError):
        os.killpg(proc.pid, signal.SIGKILL)


# A build of the compiled form that runs this long has stalled, and fails
BUILD_LIMIT = 1800.0


class Compiled:
    """Compiled form of the simulator: one build of a testbench, run by every case of it.

    SIM_BUILD_CMD builds a testbench into a folder and SIM_RUN_CMD runs one case
    of that build in one slot. Unit bench cases, which have no cycle budget,
    and top-level cases whose budget is below SIM_COMPILED_BUDGET run this form.
    A longer top-level case runs SIM_CMD, whose run-time compilation pays off
    only over many cycles."""

    def __init__(self, outdir, width):
        self.build_template = os.environ.get("SIM_BUILD_CMD", "")
        self.run_template = os.environ.get("SIM_RUN_CMD", "")
        self.budget_cycles = int(os.environ.get("SIM_COMPILED_BUDGET") or 0)
        self.folder = os.path.join(outdir, "compiled")
        self.width = width
        self.lock = threading.Lock()
        self.builds = {}
        self.build_seconds = 0.0

    def takes(self, case):
        """Whether the case runs the compiled form."""
        if not (self.build_template and self.run_template and self.budget_cycles):
            return False
        cycles = cycle_budget(case)
        return cycles is None or cycles < self.budget_cycles

    def build(self, flist, top, budget=None):
        """Build folder of the testbench, or None, and the build's log; built once for all cases."""
        with self.lock:
            entry = self.builds.setdefault((flist, top), {"lock": threading.Lock(), "done": None})
        with entry["lock"]:
            if entry["done"] is None:
                entry["done"] = self._build(flist, top, budget)
        return entry["done"]

    def _build(self, flist, top, budget):
        name = top + "__" + flist.replace("/", "_").replace(".f", "")
        folder = os.path.join(self.folder, name)
        log = folder + ".log"
        shutil.rmtree(folder, ignore_errors=True)
        os.makedirs(folder)
        cmd = self.build_template.format(filelist=flist, top=top, dir=folder)
        print(f"test: building the compiled form of {top} from {flist}", flush=True)
        with budget.take(self.width) if budget else contextlib.nullcontext():
            start = time.time()
            code, text, cpu = run_limited(shlex.split(cmd), ROOT, BUILD_LIMIT)
        if code is None:
            text += f"\nwall-clock limit of {BUILD_LIMIT:.0f} s hit\n"
        with open(log, "w") as handle:
            handle.write(cmd + "\n" + text)
        with self.lock:
            self.build_seconds += cpu
        binary = shlex.split(self.run_template.format(dir=folder, top=top, seed=1, args=""))[0]
        ok = code == 0 and os.path.exists(binary)
        print(f"test: compiled form of {top} {'built' if ok else 'failed to build'} in "
              f"{time.time() - start:.0f} s, {cpu:.0f} s of processor time, log: {os.path.relpath(log, ROOT)}",
              flush=True)
        return (folder if ok else None), log


def run_limited(cmd, cwd, timeout, sessions=None):
    """Run cmd in a session of its own, stopped after timeout seconds.

    Returns (exit status, or None when the limit was hit, output, processor
    seconds). The processor time counts every thread and every child that the
    command waited for, so it stays near the run time on an idle machine
    whatever the load. A run that sessions stops ends with STOPPED_NOTE in
    its output."""
    proc = subprocess.Popen(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, errors="replace", start_new_session=True)
    lock = threading.Lock()
    state = {"done": False, "hit": False}

    # Stop the whole session, so that a limit hit stops the simulator's children too
    def stop():
        with lock:
            if not state["done"]:
                state["hit"] = True
                kill_session(proc)

    timer = threading.Timer(timeout, stop)
    timer.daemon = True
    timer.start()
    if sessions is not None:
        sessions.add(proc)
    text = proc.stdout.read()
    proc.stdout.close()
    _, status, usage = os.wait4(proc.pid, 0)
    with lock:
        state["done"] = True
    timer.cancel()
    if sessions is not None:
        sessions.remove(proc)
        if sessions.stopped and status != 0:
            text += f"\n{STOPPED_NOTE}\n"
    proc.returncode = os.waitstatus_to_exitcode(status)
    return (None if state["hit"] else proc.returncode), text, usage.ru_utime + usage.ru_stime


def run_case(case, template, outdir, timeout, budget=None, stop=None, sessions=None, width=1, compiled=None):
    """Run one case in width slots of the budget; timeout is its wall-clock limit in seconds.

    A case that compiled takes runs its build in one slot. Returns (name, ok,
    seconds, log, processor seconds), or None when stop was set before a slot
    came free or sessions stopped the run."""
    name, flist, top, dut, seed, args = case
    # Give each case a folder of its own for the files its testbench writes, so
    # that two runs of one case on the machine never share a file
    files = os.path.join(ROOT, outdir, name + ".files")
    args = f"{args} +vector_dir={files}".strip()
    log = os.path.join(outdir, name + ".log")
    if compiled is not None and compiled.takes(case):
        folder, build_log = compiled.build(flist, top, budget)
        if folder is None:
            with open(log, "w") as handle:
                handle.write(f"the compiled form of {top} failed to build, log: {build_log}\n"
                             + open(build_log).read())
            return name, False, 0.0, log, 0.0
        cmd = compiled.run_template.format(dir=folder, top=top, seed=seed, args=args)
        width = 1
    else:
        cmd = template.format(filelist=flist, top=top, seed=seed, dut=dut, args=args)
    with budget.take(width) if budget else contextlib.nullcontext():
        if stop is not None and stop.is_set():
            return None
        os.makedirs(files, exist_ok=True)
        start = time.time()
        code, text, cpu = run_limited(shlex.split(cmd), ROOT, timeout, sessions)
        secs = time.time() - start
    if code is None:
        text += f"\nwall-clock limit of {timeout:.0f} s hit\n"
    with open(log, "w") as handle:
        handle.write(cmd + "\n" + text)
    shutil.rmtree(files, ignore_errors=True)
    if code != 0 and text.endswith(f"{STOPPED_NOTE}\n"):
        return None
    ok = code == 0 and PASS_MARK in text and not any(m in text for m in FAIL_MARKS)
    return name, ok, secs, log, cpu


def simulator(count):
    """Command template of every case and the slots that one run holds.

    SIM_THREADS gives the threads that a run of SIM_CMD keeps busy, and a run
    holds that many slots. SIM_CMD_ONE is the same simulation on one thread,
    which takes longer on some cases, and serves a budget too small to run two
    cases of SIM_CMD side by side."""
    template = os.environ.get("SIM_CMD")
    if not template:
        sys.exit("SIM_CMD is not set")
    threads = int(os.environ.get("SIM_THREADS") or 1)
    single = os.environ.get("SIM_CMD_ONE", "")
    if threads > 1 and single and count < 2 * threads:
        return single, 1, f"one simulator thread a case, because {count} slots cannot hold two cases of {threads}"
    return template, min(threads, count), f"{threads} slots a case, one for each simulator thread"


def expected_seconds(case, last):
    """Time of the case in the last run, or a guess from the size of its generated inputs."""
    if case[0] in last:
        return last[case[0]]
    folder = case_folder(case)
    if folder and os.path.isdir(folder):
        size = sum(os.path.getsize(os.path.join(path, name))
                   for path, _, names in os.walk(folder) for name in names)
        return 10.0 + size / 50000.0
    return 10.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lists", default="dv/**/tests.list")
    parser.add_argument("--known", default="dv/tests/known_failing.list")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=0,
                        help="cases at once (default as many as the budget's slots hold)")
    parser.add_argument("--timeout", type=float, default=0,
                        help="wall-clock limit of every case in seconds (default from each cycle budget)")
    parser.add_argument("--filter", default="")
    parser.add_argument("--only", default="", help="comma-separated case names, such as acc_random.s2")
    parser.add_argument("--slowest", type=int, default=10, help="slowest cases listed at the end")
    parser.add_argument("--beside", default="",
                        help="a command run in a slot beside the cases, whose failure fails the run")
    parser.add_argument("--stop-on-fail", action="store_true",
                        help="after the first unexpected failure, start no further case and stop those running")
    opts = parser.parse_args()
    if not os.environ.get("SIM_CMD"):
        sys.exit("SIM_CMD is not set")
    cases = [c for c in read_lists(opts.lists) if opts.filter in c[0]]
    if opts.only:
        cases = [c for c in cases if c[0] in opts.only.split(",")]
    if not cases:
        sys.exit("no test cases registered")
    known = read_known(os.path.join(ROOT, opts.known))
    outdir = os.path.join(ROOT, opts.out)
    os.makedirs(outdir, exist_ok=True)
    budget = slots.Slots(opts.jobs or os.cpu_count() or 2)
    template, width, how = simulator(budget.count)
    compiled = Compiled(outdir, width)
    short = sum(compiled.takes(c) for c in cases)
    if short:
        how += (f"; {short} cases (unit benches, and top-level cases with a cycle budget under "
                f"{compiled.budget_cycles}) run one compiled build of their testbench in one slot")
    jobs = min(opts.jobs, budget.count) if opts.jobs else max(1, budget.count // (1 if short else width))
    print(f"test: {len(cases)} cases, {min(jobs, len(cases))} at a time on {budget.describe()}, {how}",
          flush=True)

    # Start the side command, which waits for a slot as a case does
    beside = None
    if opts.beside:
        def run_beside():
            with budget.take():
                return subprocess.run(shlex.split(opts.beside), cwd=ROOT, capture_output=True, text=True)
        print(f"test: {opts.beside}, beside the cases", flush=True)
        beside = concurrent.futures.ThreadPoolExecutor(1).submit(run_beside)

    # Start the longest cases first, so that none of them is left running alone at the end
    times_path = os.path.join(outdir, "times.json")
    try:
        last = json.load(open(times_path))
    except (OSError, ValueError):
        last = {}
    if not opts.stop_on_fail:
        cases.sort(key=lambda c: -expected_seconds(c, last))
    times = dict(last)
    ran = {}
    used = {}
    passed = failed = xfail = xpass = 0
    stop = threading.Event()
    sessions = Sessions() if opts.stop_on_fail else None
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        futures = [pool.submit(run_case, c, template, outdir, opts.timeout or wall_limit(c), budget, stop,
                               sessions, width, compiled)
                   for c in cases]
        for future in concurrent.futures.as_completed(futures):
            if future.cancelled() or future.result() is None:
                continue
            name, ok, secs, log, cpu = future.result()
            times[name] = ran[name] = secs
            used[name] = cpu
            base = name.rsplit(".s", 1)[0]
            if base in known:
                state = "XPASS" if ok else "XFAIL"
                xpass += ok
                xfail += not ok
            else:
                state = "PASS" if ok else "FAIL"
                passed += ok
                failed += not ok
            note = ""
            if not ok:
                with open(log) as handle:
                    hit = "wall-clock limit of" in handle.read()[-200:]
                note = f"  {'wall-clock limit hit, ' if hit else ''}log: {os.path.relpath(log, ROOT)}"
            print(f"{state:5} {name} ({secs:.0f} s, {cpu:.0f} s of processor time){note}", flush=True)
            if opts.stop_on_fail and failed and not stop.is_set():
                stop.set()
                for other in futures:
                    other.cancel()
                sessions.stop_all()
    beside_ok = True
    if beside:
        proc = beside.result()
        beside_ok = proc.returncode == 0
        output = (proc.stdout + proc.stderr).rstrip()
        print(f"test: {opts.beside}" + (f"\n{output}" if output else ""))
        if not beside_ok:
            print(f"test: that command failed with exit status {proc.returncode}")
    budget.close()
    with open(times_path, "w") as handle:
        json.dump(times, handle, indent=1, sort_keys=True)
    skipped = len(cases) - len(ran)
    if skipped:
        print(f"stopped after the first failure: {skipped} cases not run or not finished")

    # List the slowest cases with their limits. The processor time stands for
    # the run time on an idle machine, against which the limit's margin is given.
    slowest = sorted(ran.items(), key=lambda item: -item[1])[:opts.slowest]
    if slowest:
        by_name = {c[0]: c for c in cases}
        print(f"slowest {len(slowest)} cases (run time, processor time, limit):")
        for name, secs in slowest:
            limit = opts.timeout or wall_limit(by_name[name])
            cpu = used[name]
            margin = f", {limit / cpu:.0f} times the processor time" if cpu >= 1 else ""
            print(f"  {secs:6.0f} s  {cpu:6.0f} s  {name}  (limit {limit:.0f} s{margin})")
    if used:
        # Count the builds of the compiled form with the cases that ran on them
        total = sum(used.values()) + compiled.build_seconds
        builds = len(compiled.builds)
        print(f"test: {total:.0f} s of processor time in {len(used)} cases"
              + (f" and {builds} build{'s' if builds > 1 else ''}" if builds else "") + ", "
              f"{total / budget.count:.0f} s on {budget.count} idle processors")
    print(f"known failing: {xfail} still failing, {xpass} now passing")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not beside_ok else 0


if __name__ == "__main__":
    sys.exit(main())
