#!/usr/bin/env python3
"""Print the deep-layer figures of make perf-deep from the run logs and the model's figures."""
import argparse
import os
import re
import sys

PATTERNS = {
    "passed": re.compile(r"^TEST PASSED"),
    "cycle_lo": re.compile(r" register 0x050 reads 0x[0-9a-f]+ \((\d+)\)"),
    "cycle_hi": re.compile(r" register 0x054 reads 0x[0-9a-f]+ \((\d+)\)"),
    "busy": re.compile(r"^MAC busy: (\d+) of (\d+) cycles"),
    "read": re.compile(r"^AXI read traffic: (\d+) bursts, (\d+) beats, (\d+) bytes"),
}
LAYER = re.compile(r"^MAC layer (\d+): (\d+) busy of (\d+) cycles")
BOUNDARY = re.compile(r"^MAC layer boundary (\d+): (\d+) idle cycles")


def read_figures(path):
    figures = {"layers": []}
    for line in open(path):
        words = line.split()
        if not words or words[0] == "#":
            continue
        if words[0] == "layer":
            figures["layers"].append(dict(zip(words[2::2], words[3::2])) | {"order": words[2]})
            continue
        figures[words[0]] = int(words[1])
    return figures


def read_log(path):
    found = {"layers": [], "boundaries": []}
    for line in open(path, errors="replace"):
        for key, pattern in PATTERNS.items():
            match = pattern.search(line)
            if match:
                found[key] = [int(value) for value in match.groups()]
        match = LAYER.search(line)
        if match:
            found["layers"].append([int(value) for value in match.groups()])
        match = BOUNDARY.search(line)
        if match:
            found["boundaries"].append([int(value) for value in match.groups()])
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", required=True, help="folder of the generated cases")
    parser.add_argument("--logs", required=True, help="folder with one log folder per case")
    parser.add_argument("names", nargs="+")
    opts = parser.parse_args()
    bad = 0
    rows = []
    notes = []
    for name in opts.names:
        log = os.path.join(opts.logs, name, name + ".s1.log")
        figures_path = os.path.join(opts.cases, name, "figures.txt")
        if not os.path.exists(log) or not os.path.exists(figures_path):
            print(f"perf-deep: FAILED: {name} has no log or no figures file")
            bad = 1
            continue
        figures = read_figures(figures_path)
        found = read_log(log)
        missing = [key for key in PATTERNS if key not in found]
        if missing:
            print(f"perf-deep: FAILED: {name} did not pass or printed no {', '.join(missing)}")
            bad = 1
            continue
        cycles = found["cycle_hi"][0] * (1 << 32) + found["cycle_lo"][0]
        busy, span = found["busy"]
        bursts, beats, read_bytes = found["read"]
        order = "/".join(layer["order"] for layer in figures["layers"])
        rows.append((name, order, cycles, busy, span, 100.0 * busy / max(span, 1), read_bytes,
                     figures["minimum_read_bytes"], read_bytes / figures["minimum_read_bytes"], beats,
                     figures["minimum_read_beats"], bursts))
        if len(figures["layers"]) > 1:
            if len(found["layers"]) != len(figures["layers"]) or len(found["boundaries"]) != len(figures["layers"]) - 1:
                print(f"perf-deep: FAILED: {name} printed no busy span for every layer")
                bad = 1
                continue
            for number, steps, layer_span in found["layers"]:
                notes.append(f"{name} layer {number}: {steps} busy of {layer_span} cycles "
                             f"({100.0 * steps / layer_span:.2f}%)")
            for number, idle in found["boundaries"]:
                notes.append(f"{name} boundary after layer {number}: {idle} idle array cycles")
    header = ("case", "order", "cycles", "MAC busy", "span", "busy", "read bytes", "minimum", "ratio",
              "beats", "min beats", "bursts")
    print("%-32s %-9s %9s %9s %9s %7s %11s %10s %6s %8s %9s %7s" % header)
    for row in rows:
        print("%-32s %-9s %9d %9d %9d %6.2f%% %11d %10d %6.2f %8d %9d %7d" % row)
    for note in notes:
        print(note)

    # Set each SPARSE row against the dense F(2x2) row of the same layer
    cycles_of = {row[0]: row[2] for row in rows}
    for name, cycles in cycles_of.items():
        dense = name[: -len("_sparse")] + "_f2" if name.endswith("_sparse") else None
        if dense in cycles_of:
            print(f"{name}: {cycles / cycles_of[dense]:.3f} times the cycles of {dense}")
    if bad:
        return 1
    print("perf-deep: figures reported, no targets")
    return 0


if __name__ == "__main__":
    sys.exit(main())
