#!/usr/bin/env python3
"""Apply one mutant to a copy of a source file; exit 1 when its line is gone."""
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
current = lines[number - 1]
if current.strip() != old:
    sys.exit(1)
indent = current[:len(current) - len(current.lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
