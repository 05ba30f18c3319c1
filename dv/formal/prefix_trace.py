#!/usr/bin/env python3
"""Write the reset-to-start input trace of one fixed sequencer layer.

The trace drives the sequencer harness from reset with one descriptor,
offered in the first cycle after reset, and neighbours that answer at once.
It is cut at the first cycle of a named event. The proofs continue from
there with free neighbours. The run fails if a signal named with --never
rises, or if one named with --reach does not rise within the proofs' depth
after the last cut.
"""
import argparse
import json
import os
import subprocess
import sys

TOP = "pnp_seq_formal"
MAX_STEPS = 320


def run(cmd):
    proc = subprocess.run(cmd, capture_output=True, text=True)
    if proc.returncode != 0:
        sys.exit(f"prefix_trace: command failed: {' '.join(cmd)}\n{proc.stdout[-2000:]}{proc.stderr[-2000:]}")


def write_trace(path, ports, desc_bits, steps):
    signals = []
    values = []
    for name, width in ports:
        signals.append({"path": ["\\" + name], "width": width, "offset": 0, "init_only": False})
    rows = []
    for step in range(steps):
        bits = []
        for name, width in ports:
            if name == "i_desc":
                value = desc_bits
            elif name == "i_rst_n":
                value = "1" if step > 0 else "0"
            elif name == "i_desc_valid":
                value = "1" if step == 1 else "0"
            elif name == "i_abort_go":
                value = "0"
            else:
                value = "1" * width
            bits.append(value)
        rows.append({"bits": "".join(reversed(bits))})
    trace = {
        "format": "Yosys Witness Trace",
        "clocks": [{"path": ["\\i_clk"], "edge": "posedge", "offset": 0}],
        "signals": signals,
        "steps": rows,
    }
    with open(path, "w") as handle:
        json.dump(trace, handle)


def high_cycles(vcd_path, names):
    """Cycles in which each named signal is high at some point, in order."""
    codes = {}
    cycles = {name: set() for name in names}
    high = set()
    scope = []
    step = -1
    with open(vcd_path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("$scope"):
                scope.append(line.split()[2])
            elif line.startswith("$upscope"):
                scope.pop()
            elif line.startswith("$var"):
                words = line.split()
                name = ".".join(scope[1:] + [words[4]])
                if name in cycles:
                    codes.setdefault(words[3], []).append(name)
            elif line.startswith("#"):
                step = int(line[1:]) // 10
                for name in high:
                    cycles[name].add(step)
            else:
                words = line.split()
                if len(words) == 2 and words[1] in codes:
                    value, code = words[0][1:], words[1]
                elif len(line) > 1 and line[0] in "01xz" and line[1:] in codes:
                    value, code = line[0], line[1:]
                else:
                    continue
                for name in codes[code]:
                    if value == "1":
                        high.add(name)
                        cycles[name].add(step)
                    else:
                        high.discard(name)
    found = {name for names_of_code in codes.values() for name in names_of_code}
    missing = [name for name in names if name not in found]
    if missing:
        sys.exit(f"prefix_trace: {', '.join(missing)} not in the trace")
    return {name: sorted(steps) for name, steps in cycles.items()}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--read", required=True, help="read_slang command of the harness")
    parser.add_argument("--cut", action="append", required=True,
                        help="SIGNAL=FILE: write the trace up to the first cycle SIGNAL is high")
    parser.add_argument("--never", action="append", default=[],
                        help="SIGNAL that must stay low in every simulated cycle")
    parser.add_argument("--reach", action="append", default=[],
                        help="SIGNAL that must be high within --depth cycles after the last cut")
    parser.add_argument("--depth", type=int, default=0, help="depth of the proofs that start at the cuts")
    opts = parser.parse_args()
    if opts.reach and opts.depth < 1:
        parser.error("--reach needs --depth")
    cuts = [cut.split("=", 1) for cut in opts.cut]
    base = cuts[0][1].replace(".yw", "")
    netlist = base + "_netlist.json"
    print(f"prefix_trace: elaborating {TOP}", flush=True)
    run(["yosys", "-q", "-p", f"{opts.read}; prep -top {TOP}; write_json {netlist}"])
    with open(netlist) as handle:
        module = json.load(handle)["modules"][TOP]
    ports = [(name, len(port["bits"])) for name, port in module["ports"].items()
             if port["direction"] == "input" and name != "i_clk"]
    shape = module["netnames"]["shape_desc"]["bits"]
    if any(bit not in ("0", "1") for bit in shape):
        sys.exit("prefix_trace: shape_desc is not a constant")
    desc_bits = "".join(reversed(shape))

    # Simulate far enough, then cut the trace at each event
    long_trace = base + "_long.yw"
    vcd = base + "_long.vcd"
    write_trace(long_trace, ports, desc_bits, MAX_STEPS)
    print(f"prefix_trace: simulating {MAX_STEPS} cycles", flush=True)
    run(["yosys", "-q", "-p", f"{opts.read}; prep -top {TOP}; chformal -remove; sim -q -zinit -r {long_trace} -vcd {vcd}"])
    cycles = high_cycles(vcd, [signal for signal, _ in cuts] + opts.never + opts.reach)
    last_cut = 0
    for signal, path in cuts:
        if not cycles[signal]:
            sys.exit(f"prefix_trace: {signal} is not high within {MAX_STEPS} cycles")
        cycle = cycles[signal][0]
        last_cut = max(last_cut, cycle)
        write_trace(path, ports, desc_bits, cycle + 1)
        print(f"prefix_trace: {signal} is high in cycle {cycle}, trace of {cycle + 1} cycles in {path}")

    # Check that the layer was accepted and that the proofs reach the named events
    for signal in opts.never:
        if cycles[signal]:
            sys.exit(f"prefix_trace: {signal} is high in cycle {cycles[signal][0]}")
        print(f"prefix_trace: {signal} stays low for {MAX_STEPS} cycles")
    for signal in opts.reach:
        found = [cycle for cycle in cycles[signal] if last_cut < cycle <= last_cut + opts.depth]
        if not found:
            sys.exit(f"prefix_trace: {signal} is not high within {opts.depth} cycles of the cut in cycle {last_cut}")
        print(f"prefix_trace: {signal} is high in cycle {found[0]}, {found[0] - last_cut} cycles after the cut")
    return 0


if __name__ == "__main__":
    sys.exit(main())
