#!/usr/bin/env python3
# Coverage report of the RTL
# Usage: coverage_report.py <merged coverage.dat> <exclusions> <known issues> <report> [test plan]
import fnmatch
import functools
import os
import re
import sys
from collections import defaultdict

THRESHOLD = 90.0
ARMS = {"if", "else", "elsif", "case"}

if len(sys.argv) not in (5, 6):
    sys.exit("usage: coverage_report.py <coverage.dat> <exclusions> <known issues> <report> [test plan]")
data_path, exclusions_path, known_path, report_path = sys.argv[1:5]
plan_path = sys.argv[5] if len(sys.argv) > 5 else "doc/test_plan.rst"
lines = []
failed = False


def say(text=""):
    lines.append(text)
    print(text)


def fail(text):
    global failed
    failed = True
    say("FAIL: " + text)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# Read the exclusions and the known issues
exclusions = []
for number, text in enumerate(open(exclusions_path), 1):
    text = text.strip()
    if not text or text.startswith("#"):
        continue
    fields = text.split(None, 1)
    if len(fields) < 2:
        fail(f"{exclusions_path}:{number} gives no reason for {fields[0]}")
        continue
    exclusions.append(fields)


# Find the lines of a file, or of one function in it, that an exclusion names
@functools.lru_cache(maxsize=None)
def excluded_lines(pattern, path):
    file_pattern, _, function = pattern.partition(":")
    if not fnmatch.fnmatch(path, file_pattern):
        return None
    if not function:
        return range(0, 1 << 30)
    first = None
    for number, text in enumerate(open(path), 1):
        if first is None and re.search(rf"\bfunction\b.*\b{function}\s*\(", text):
            first = number
        elif first is not None and re.match(r"\s*endfunction\b", text):
            return range(first, number + 1)
    fail(f"exclusion {pattern} names no function in {path}")
    return range(0)

known = {}
if os.path.exists(known_path):
    for text in open(known_path):
        fields = text.split(None, 1)
        if fields and fields[0].startswith("coverage-"):
            known[fields[0]] = fields[1].strip() if len(fields) > 1 else ""

# Read the cover point waivers and every name the test plan mentions
waivers = {}
plan_names = set()
if not os.path.exists(plan_path):
    fail(f"test plan {plan_path} is missing, so no cover point can be waived or traced")
else:
    plan_text = open(plan_path).read()
    plan_names = set(re.findall(r"``(\w+)``", plan_text))
    section = re.search(r"^Cover point waivers\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)", plan_text, re.M | re.S)
    if not section:
        fail(f"{plan_path} has no section 'Cover point waivers'")
    else:
        rows = re.split(r"^\s*\* - ", section.group(1), flags=re.M)[1:]
        for row in rows:
            cells = [re.sub(r"\s+", " ", cell).strip() for cell in re.split(r"^\s*- ", row, flags=re.M)]
            name = cells[0].strip("`")
            if name == "Cover point":
                continue
            if len(cells) < 2 or not cells[1]:
                fail(f"waiver of {name} in {plan_path} gives no reason")
                continue
            waivers[name] = cells[1]

# Sum the points over instances and parameter sets
points = defaultdict(int)
with open(data_path) as data:
    for number, text in enumerate(data, 1):
        text = text.rstrip("\n")
        if not text or text.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            fail(f"{data_path}:{number} is not a coverage point")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if fields.get("t") not in ("line", "branch", "user") or "f" not in fields or "l" not in fields:
            fail(f"{data_path}:{number} has an unknown point type or no file")
            continue
        path = os.path.normpath(os.path.relpath(fields["f"]))
        key = (path, int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        points[key] += int(match.group(2))

# Split the RTL points into line and branch points
used = set()
files = defaultdict(lambda: [0, 0, 0, 0])
covers = {}
for (path, line, column, kind, name), count in points.items():
    if kind == "user":
        covers[(path, line)] = (name, covers.get((path, line), (name, 0))[1] + count)
        continue
    if not path.startswith("rtl/"):
        continue
    excluded = [pattern for pattern, _ in exclusions if line in (excluded_lines(pattern, path) or ())]
    if excluded:
        used.update(excluded)
        continue
    stats = files[path]
    if kind == "line":
        stats[0] += 1
        stats[1] += count > 0
    if kind == "branch" or name in ARMS:
        stats[2] += 1
        stats[3] += count > 0

line_total = sum(stats[0] for stats in files.values())
line_hit = sum(stats[1] for stats in files.values())
branch_total = sum(stats[2] for stats in files.values())
branch_hit = sum(stats[3] for stats in files.values())
if line_total == 0 or branch_total == 0:
    fail("no RTL line or branch points in the data")

# Find the cover statements and their labels in the sources
sources = []
labels = {}
for root in ("rtl", "dv"):
    for folder, _, names in os.walk(root):
        for name in sorted(names):
            if name.endswith((".sv", ".svh")):
                path = os.path.join(folder, name)
                previous = ""
                for number, text in enumerate(open(path, errors="replace"), 1):
                    code = text.split("//")[0]
                    if re.search(r"\bcover\s+property\b", code):
                        sources.append((path, number))
                        label = re.search(r"(\w+)\s*:\s*cover\b", code) or re.fullmatch(r"\s*(\w+)\s*:\s*", previous)
                        labels[(path, number)] = label.group(1) if label else f"{name.split('.')[0]}-{number}"
                    if code.strip():
                        previous = code

# Print the report
say("[coverage] RTL files only, counts summed over every instance and test")
for pattern, reason in exclusions:
    note = "" if pattern in used else " (no points in the data)"
    say(f"  excluded {pattern}: {reason}{note}")
say(f"[coverage] line   {percent(line_hit, line_total):5.1f}%  {line_hit} of {line_total} points")
say(f"[coverage] branch {percent(branch_hit, branch_total):5.1f}%  {branch_hit} of {branch_total} arms of if, case and ?:")
say("[coverage] worst files: line %, line points, branch %, branch arms")
ranked = sorted(files.items(), key=lambda item: (percent(item[1][1], item[1][0]) if item[1][0] else 100.0,
                                                  percent(item[1][3], item[1][2]) if item[1][2] else 100.0))
for path, (lines_all, lines_hit, arms_all, arms_hit) in ranked[:15]:
    line_text = f"{percent(lines_hit, lines_all):5.1f}%" if lines_all else "    -"
    arm_text = f"{percent(arms_hit, arms_all):5.1f}%" if arms_all else "    -"
    say(f"  {path:40s} {line_text} {lines_hit:4d}/{lines_all:<4d} {arm_text} {arms_hit:4d}/{arms_all:<4d}")

# List the modules without a procedural block, which carry no points
structural = []
for folder, _, names in os.walk("rtl"):
    for name in sorted(names):
        path = os.path.join(folder, name)
        if not name.endswith(".sv") or path in files:
            continue
        if any(fnmatch.fnmatch(path, pattern) for pattern, _ in exclusions):
            continue
        if re.search(r"^\s*module\s", open(path).read(), re.M):
            structural.append(path)
say("[coverage] modules with no points: " + (" ".join(sorted(structural)) or "none"))

# Judge the figures and the cover points
misses = []
if percent(line_hit, line_total) < THRESHOLD:
    misses.append(("coverage-line", f"line coverage is below {THRESHOLD:.0f}%"))
if percent(branch_hit, branch_total) < THRESHOLD:
    misses.append(("coverage-branch", f"branch coverage is below {THRESHOLD:.0f}%"))

hit = sum(1 for source in sources if covers.get(source, ("", 0))[1] > 0)
say(f"[coverage] cover points: {hit} of {len(sources)} hit, {len(waivers)} waived in the test plan")
if not sources:
    misses.append(("coverage-cover-points", "no cover property is written in rtl or dv"))
seen_labels = {}
for path, number in sources:
    count = covers.get((path, number), ("", None))[1]
    label = labels[(path, number)]
    if label in seen_labels:
        fail(f"cover point label {label} at {path}:{number} is also used at {seen_labels[label]}")
    seen_labels[label] = f"{path}:{number}"
    state = "not built" if count is None else f"{count} hits"
    if not count and label in waivers:
        state += ", waived: " + waivers[label]
    say(f"  {label:44s} {state:>12s}  {path}:{number}")
    if plan_names and label not in plan_names:
        fail(f"cover point {label} is not named in the test plan")
    if count and label in waivers:
        fail(f"cover point {label} is waived in the test plan but hit {count} times")
    elif not count and label not in waivers:
        misses.append((f"coverage-cover-{label}", f"cover point {label} at {path}:{number} is never hit"))
for name in sorted(set(waivers) - set(seen_labels)):
    fail(f"the test plan waives {name}, which is no cover point in the sources")
for (path, number), (name, count) in sorted(covers.items()):
    if (path, number) not in sources:
        fail(f"cover point {name} at {path}:{number} is not found in the sources")

for name, text in misses:
    if name in known:
        say(f"KNOWN: {text} ({name}: {known[name]})")
    else:
        fail(f"{text} ({name} is not a known issue)")

say("[coverage] " + ("FAIL" if failed else "PASS"))
with open(report_path, "w") as report:
    report.write("\n".join(lines) + "\n")
sys.exit(1 if failed else 0)
