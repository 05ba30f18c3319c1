#!/usr/bin/env python3
"""Copy RTL files with their concurrent assertions removed, for the formal front end.

The formal front end reads only immediate assertions and single-expression
properties, so the RTL's own simulation assertions are left out of the copy.
Removed text is replaced by blank lines, so line numbers match the source.
"""
import argparse
import os
import re
import sys

START = re.compile(r"\b(assert|assume|cover)\s+property\b")


def skip_to_semicolon(text, pos):
    """Index just past the next ';' at bracket depth 0, outside strings and comments."""
    depth = 0
    while pos < len(text):
        if text.startswith("//", pos):
            pos = text.find("\n", pos)
            if pos < 0:
                return len(text)
            continue
        if text.startswith("/*", pos):
            pos = text.index("*/", pos) + 2
            continue
        char = text[pos]
        if char == '"':
            pos += 1
            while text[pos] != '"':
                pos += 2 if text[pos] == "\\" else 1
        elif char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == ";" and depth == 0:
            return pos + 1
        pos += 1
    raise ValueError("unterminated property statement")


def strip(text):
    out = []
    pos = 0
    count = 0
    while True:
        match = START.search(text, pos)
        if not match:
            out.append(text[pos:])
            break
        line_start = text.rfind("\n", 0, match.start()) + 1
        if text[line_start:match.start()].lstrip().startswith("//"):
            out.append(text[pos:match.end()])
            pos = match.end()
            continue
        out.append(text[pos:match.start()])
        end = skip_to_semicolon(text, match.end())
        tail = re.match(r"\s*else\b", text[end:])
        if tail:
            end = skip_to_semicolon(text, end + tail.end())
        out.append("\n" * text.count("\n", match.start(), end))
        pos = end
        count += 1
    return "".join(out), count


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("files", nargs="+")
    opts = parser.parse_args()
    os.makedirs(opts.out, exist_ok=True)
    for path in opts.files:
        with open(path) as handle:
            text, count = strip(handle.read())
        target = os.path.join(opts.out, os.path.basename(path))
        with open(target, "w") as handle:
            handle.write(text)
        print(f"strip_sva: {path}: {count} properties left out")
    return 0


if __name__ == "__main__":
    sys.exit(main())
