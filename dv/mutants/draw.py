#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Lines are drawn with shuf from a committed random source, half from control
lines and half from data lines, across the units named on the command line.
Each drawn line gets the first operator of a fixed list that applies to it.
New draws only add rows; existing rows are kept as they are.
"""
import argparse
import csv
import fnmatch
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
SEED = os.path.join(ROOT, "dv", "mutants", "seed.bin")
REMOVED = os.path.join(ROOT, "dv", "mutants", "removed.tsv")
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

# Fixed operator list: (name, pattern, replacement), tried in this order
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("not-removed", r"!(?!=)", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("bitand-to-or", r"(?<![&])&(?![&])", "|"),
    ("bitor-to-and", r"(?<![|])\|(?![|])", "&"),
]

CONTROL = re.compile(r"valid|ready|state|gnt|grant|\bif\b|count|cnt|done|last|full|empty|idle|busy|slot|abort|drop|err")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|\$|`|import|module|endmodule|localparam|parameter|typedef|input|output|logic\b|wire\b|genvar|function|endfunction|end\b|begin\b|case\b|endcase|default|else\s*begin|\)|\()")


def in_cast(text, pos):
    """True when pos lies in the width of a cast such as (W + 2)'(x)."""
    for match in re.finditer(r"\([^()]*\)'", text):
        if match.start() <= pos < match.end():
            return True
    return False


def in_range(text, pos):
    """True when pos lies in the bounds of a part-select such as v[W-1:0]."""
    for match in re.finditer(r"\[[^\[\]]*:[^\[\]]*\]", text):
        if match.start() <= pos < match.end():
            return True
    return False


def pick(text, pattern):
    for match in re.finditer(pattern, text):
        if not in_cast(text, match.start()) and not in_range(text, match.start()):
            return match
    return None


def committed(path):
    """Return the lines of path as committed at HEAD."""
    proc = subprocess.run(["git", "show", "HEAD:" + path], cwd=ROOT, capture_output=True, text=True, check=True)
    return proc.stdout.splitlines(keepends=True)


def added(path, since):
    """Return the numbers of the lines of path at HEAD that were added after commit since."""
    proc = subprocess.run(["git", "diff", "-U0", since, "HEAD", "--", path], cwd=ROOT, capture_output=True,
                          text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", proc.stdout, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def eligible(unit_files, since=None):
    """Return (file, line number, text, kind, operator) for lines a fault applies to.

    Assertion code (from the first property, assertion or `ifndef SYNTHESIS to the
    end of the module), loop headers and declarations are never drawn. With since,
    only lines added after that commit are drawn, from the files as committed at HEAD.
    """
    out = []
    for path in unit_files:
        checks = False
        source = committed(path) if since else open(os.path.join(ROOT, path))
        fresh = added(path, since) if since else None
        for number, text in enumerate(source, 1):
            body = text.split("//", 1)[0]
            if re.search(r"\b(assert|assume|cover)\s+property|^\s*property\b|`ifndef SYNTHESIS|\$past|\$stable", body):
                checks = True
            if re.match(r"\s*endmodule", body):
                checks = False
            if checks or not body.strip() or SKIP.match(body) or re.match(r"\s*for\s*\(", body):
                continue
            if fresh is not None and number not in fresh:
                continue
            if "<=" not in body and "=" not in body and "if" not in body:
                continue
            rhs = body.split("<=", 1)[1] if "<=" in body and "if" not in body else body
            for name, pattern, repl in OPERATORS:
                if pick(rhs, pattern):
                    kind = "control" if CONTROL.search(body) else "data"
                    out.append((path, number, text.rstrip("\n"), kind, name))
                    break
    return out


def mutate(text, operator):
    for name, pattern, repl in OPERATORS:
        if name == operator:
            head, sep, tail = text.partition("<=") if ("<=" in text and "if" not in text) else ("", "", text)
            match = pick(tail, pattern)
            return head + sep + tail[: match.start()] + repl + tail[match.end():]
    raise KeyError(operator)


def shuf(lines, count):
    if not lines:
        return []
    proc = subprocess.run(["shuf", "-n", str(count), "--random-source=" + SEED], input="\n".join(lines) + "\n",
                          capture_output=True, text=True, check=True)
    return proc.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", required=True, help="unit name and its test, as pnp_seq=seq")
    parser.add_argument("--control", type=int, required=True, help="rows to add from control lines")
    parser.add_argument("--data", type=int, required=True, help="rows to add from data lines")
    parser.add_argument("--since", help="draw only lines added after this commit, as committed at HEAD")
    parser.add_argument("--only", action="append", default=[],
                        help="draw only from these files of the units (shell patterns such as rtl/pnp_seq_s*.sv)")
    parser.add_argument("--file", action="append", default=[],
                        help="a file outside the units' names and its unit, as rtl/pnp_fifo.sv=pnp_cmd")
    opts = parser.parse_args()
    rows = list(csv.DictReader(open(TABLE), delimiter="\t")) if os.path.exists(TABLE) else []
    taken = {(r["file"], r["line"]) for r in rows}
    if os.path.exists(REMOVED):
        taken |= {(r["file"], r["line"]) for r in csv.DictReader(open(REMOVED), delimiter="\t")}
    units = dict(u.split("=", 1) for u in opts.unit)
    files = {}
    for unit in units:
        for name in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
            if name == unit + ".sv" or name.startswith(unit + "_"):
                files[os.path.join("rtl", name)] = unit
    for item in opts.file:
        path, unit = item.split("=", 1)
        files[path] = unit
    if opts.only:
        files = {p: u for p, u in files.items() if any(fnmatch.fnmatch(p, g) for g in opts.only)}
    lines = [c for c in eligible(files, opts.since) if (c[0], str(c[1])) not in taken]
    keyed = {f"{c[0]}:{c[1]}": c for c in lines}
    picked = []
    for kind, count in (("control", opts.control), ("data", opts.data)):
        pool = sorted(k for k, c in keyed.items() if c[3] == kind)
        picked += shuf(pool, count)
    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    for key in picked:
        path, number, text, kind, operator = keyed[key]
        unit = files[path]
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": str(number), "kind": kind,
                     "operator": operator, "old": text.strip(), "new": mutate(text, operator).strip(),
                     "test": units[unit]})
        next_id += 1
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(picked)} rows added, {len(rows)} in the table")


if __name__ == "__main__":
    sys.exit(main())
