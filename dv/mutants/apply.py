#!/usr/bin/env python3
"""Apply one mutant to a copy of a source file; exit 1 when its line is gone.

The line is looked up at its recorded number first. Edits above it move it, so the line with
the same text nearest to the recorded number is taken instead, the earlier one on a tie.
"""
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if number <= len(lines) and lines[number - 1].strip() == old:
    index = number - 1
else:
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    if not matches:
        sys.exit(1)
    index = min(matches, key=lambda i: (abs(i - (number - 1)), i))
current = lines[index]
indent = current[:len(current) - len(current.lstrip())]
lines[index] = indent + new
open(path, "w").write("\n".join(lines))
