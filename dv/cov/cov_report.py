#!/usr/bin/env python3
"""Summarise merged Verilator coverage data per unit and over the RTL."""
import argparse
import collections
import glob
import os
import re
import sys

RTL_PREFIX = "rtl/"
COVER_SOURCE = "dv/cov/pnp_cover.sv"
UNIT_ORDER = ["cmd", "dma", "spad", "seq", "itx", "ktx", "mac", "acc", "vpu", "ram", "pkg", "top"]


def read_points(path):
    """Yield the key fields and count of every point in a coverage data file."""
    for number, line in enumerate(open(path, encoding="latin-1"), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.match(r"^C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        yield fields, int(match.group(2))


def line_set(text):
    """Lines named by a point's S field, such as 45-58,68-75."""
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def unit_of(path):
    stem = os.path.basename(path)[:-3]
    parts = stem.split("_")
    return parts[1] if len(parts) > 1 and parts[1] in UNIT_ORDER else stem


def read_exclusions(path, root):
    """Map file to excluded lines; every entry must name a reason and match a line."""
    excluded = collections.defaultdict(set)
    reasons = []
    errors = []
    if not os.path.exists(path):
        return excluded, reasons, [f"exclusion list {path} is missing"]
    for number, line in enumerate(open(path), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [f.strip() for f in line.rstrip("\n").split(" | ")]
        where = f"{os.path.relpath(path, root)}:{number}"
        if len(fields) != 3 or not all(fields):
            errors.append(f"{where}: expected file | text | reason")
            continue
        pattern, text, reason = fields
        start_text, _, end_text = text.partition(" ... ")
        sources = sorted(os.path.relpath(f, root) for f in glob.glob(os.path.join(root, pattern)))
        if not sources:
            errors.append(f"{where}: no file matches {pattern}")
            continue
        matched = 0
        for source in sources:
            lines = open(os.path.join(root, source)).read().split("\n")
            hits = set()
            for first in [n for n, body in enumerate(lines, 1) if start_text in body]:
                if not end_text:
                    hits.add(first)
                    continue
                last = next((n for n in range(first, len(lines) + 1) if end_text in lines[n - 1]),
                            None)
                if last is None:
                    errors.append(f"{where}: no line of {source} after {first} holds the end text")
                    continue
                hits.update(range(first, last + 1))
            if hits:
                matched += 1
                excluded[source].update(hits)
                reasons.append((source, sorted(hits), reason))
        if not matched:
            errors.append(f"{where}: no line of {pattern} holds the text")
    return excluded, reasons, errors


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


WAIVED_POINTS = "dv/cov/waived_points.list"


def read_waived(path):
    """Cover points that cannot be hit yet, each with its reason."""
    waived = {}
    for number, line in enumerate(open(path), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        label, _, reason = line.partition(" ")
        if not reason.strip():
            raise SystemExit(f"{path}:{number}: a waived cover point needs a reason")
        waived[label] = reason.strip()
    return waived


def fold(data_path, excluded):
    """Fold the points of every instance onto their source position.

    Returns the hit counts of lines, branches and cover points, keyed as the
    summary counts them. Excluded lines are left out."""
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    cover_hits = collections.defaultdict(int)
    for fields, count in read_points(data_path):
        source = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "user" or fields.get("page", "").startswith("v_user"):
            label = fields.get("h", "") or fields.get("o", "")
            cover_hits[label] = max(cover_hits[label], count)
            continue
        if not source.startswith(RTL_PREFIX):
            continue
        if kind == "line":
            for line in line_set(fields.get("S", fields.get("l", ""))):
                if line not in excluded[source]:
                    line_hits[(source, line)] = max(line_hits[(source, line)], count)
        elif kind == "branch":
            line = int(fields.get("l", "0"))
            if line not in excluded[source]:
                key = (source, line, fields.get("n", ""), fields.get("o", ""))
                branch_hits[key] = max(branch_hits[key], count)
    return line_hits, branch_hits, cover_hits


def report(data_path, exclusion_path, target, summary_path, root, cases=None):
    """Print the summary, write it to summary_path and return True when every target is met.

    cases, when given, are the names of the cases whose data was merged."""
    excluded, reasons, errors = read_exclusions(exclusion_path, root)
    try:
        line_hits, branch_hits, cover_hits = fold(data_path, excluded)
    except (OSError, ValueError) as exc:
        print(f"cov: {exc}")
        return False

    # Sum per file and per unit
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), count in line_hits.items():
        totals[source][0] += count > 0
        totals[source][1] += 1
    for (source, *_), count in branch_hits.items():
        totals[source][2] += count > 0
        totals[source][3] += 1
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for source, sums in totals.items():
        for i in range(4):
            units[unit_of(source)][i] += sums[i]
    total = [sum(s[i] for s in totals.values()) for i in range(4)]

    out = []
    out.append(f"{'unit':<8} {'lines':>15} {'':>7} {'branches':>15} {'':>7}")
    order = sorted(units, key=lambda u: (UNIT_ORDER.index(u) if u in UNIT_ORDER else 99, u))
    for unit in order:
        s = units[unit]
        out.append(f"{unit:<8} {s[0]:>7} of {s[1]:<5} {percent(s[0], s[1]):6.1f}% "
                   f"{s[2]:>7} of {s[3]:<5} {percent(s[2], s[3]):6.1f}%")
    out.append(f"{'total':<8} {total[0]:>7} of {total[1]:<5} {percent(total[0], total[1]):6.1f}% "
               f"{total[2]:>7} of {total[3]:<5} {percent(total[2], total[3]):6.1f}%")
    out.append("")
    out.append("per file")
    for source in sorted(totals):
        s = totals[source]
        out.append(f"  {source:<28} lines {percent(s[0], s[1]):6.1f}% ({s[1] - s[0]} missed)  "
                   f"branches {percent(s[2], s[3]):6.1f}% ({s[3] - s[2]} missed)")
    out.append("")
    out.append(f"exclusions: {len(reasons)} file entries, "
               f"{sum(len(lines) for lines in excluded.values())} source lines")

    # Cover points: every label of the bind file must appear and be hit
    labels = re.findall(r"^\s*(c_\w+)\s*:", open(os.path.join(root, COVER_SOURCE)).read(), re.M)
    hit = sorted(k for k, v in cover_hits.items() if v > 0)
    missed = sorted(k for k, v in cover_hits.items() if v == 0)
    absent = [label for label in labels if not any(k.split(".")[-1] == label for k in cover_hits)]
    out.append("")
    waived = read_waived(os.path.join(root, WAIVED_POINTS))
    missed_waived = [k for k in missed if k.split(".")[-1] in waived]
    missed = [k for k in missed if k.split(".")[-1] not in waived]
    out.append(f"cover points: {len(hit)} hit, {len(missed)} missed, {len(missed_waived)} waived, "
               f"{len(absent)} absent")
    for label in missed:
        out.append(f"  missed {label}")
    for label in missed_waived:
        out.append(f"  waived {label}: {waived[label.split('.')[-1]]}")
    for label in absent:
        out.append(f"  absent {label} (no data: the bind file was not built)")

    failures = list(errors)
    if percent(total[0], total[1]) < target:
        failures.append(f"line coverage {percent(total[0], total[1]):.1f}% is under {target}%")
    if percent(total[2], total[3]) < target:
        failures.append(f"branch coverage {percent(total[2], total[3]):.1f}% is under {target}%")
    if missed or absent:
        failures.append(f"{len(missed) + len(absent)} cover points missed")
    if not line_hits:
        failures.append("no RTL line points in the data")
    if cases is not None:
        out.append("")
        out.append(f"cases merged: {len(cases)}")
        out += [f"  {name}" for name in sorted(cases)]
    out.append("")
    out += [f"FAIL: {failure}" for failure in failures]

    text = "\n".join(out)
    print(text)
    with open(summary_path, "w") as handle:
        handle.write(text + "\n")
    write_missed(line_hits, branch_hits, os.path.join(os.path.dirname(summary_path), "missed.txt"),
                 root)
    return not failures


def write_missed(line_hits, branch_hits, path, root):
    """List every missed line and branch with its source text, for test planning."""
    missed = collections.defaultdict(list)
    for (source, line), count in line_hits.items():
        if count == 0:
            missed[source].append((line, "line"))
    for (source, line, _, kind), count in branch_hits.items():
        if count == 0:
            missed[source].append((line, "branch " + kind))
    with open(path, "w") as handle:
        for source in sorted(missed):
            text = open(os.path.join(root, source)).read().split("\n")
            for line, kind in sorted(set(missed[source])):
                handle.write(f"{source}:{line}: {kind:<18} {text[line - 1].strip()}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", default="dv/cov/exclusions.list")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--summary", default="build/cov/summary.txt")
    opts = parser.parse_args()
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    ok = report(opts.data, os.path.join(root, opts.exclusions), opts.target,
                os.path.join(root, opts.summary), root)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
