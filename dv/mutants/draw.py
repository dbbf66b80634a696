#!/usr/bin/env python3
"""Draw mutant lines from the RTL and pick each fault from a fixed list of operators.

Lines are drawn with shuf, half from control logic and half from datapath logic, and
appended to the mutant table. Earlier rows are never changed. A later draw for a change takes
only the lines that the change added or edited.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

# Unit test that must catch a fault in each file, and the pool the file belongs to
UNITS = [
    ("rtl/link/l1c_crc32_step.sv", "l1c_link_rx", "datapath"),
    ("rtl/link/", "l1c_link_rx", "control"),
    ("rtl/calo/l1c_window", "l1c_window", "datapath"),
    ("rtl/calo/", "l1c_calo", "datapath"),
    ("rtl/jet/l1c_jet_finder.sv", "l1c_jet_finder", "datapath"),
    ("rtl/mem/l1c_serial_store.sv", "l1c_out_framer", "control"),
    ("rtl/jet/l1c_jet_sort.sv", "l1c_jet_sort", "datapath"),
    ("rtl/out/l1c_out_crc64.sv", "l1c_out_framer", "datapath"),
    ("rtl/out/", "l1c_out_framer", "control"),
    ("rtl/readout/", "l1c_readout", "control"),
    ("rtl/ctrl/", "l1c_ctrl", "control"),
    ("rtl/cluster/l1c_merge_sort", "l1c_merge_sort", "control"),
    ("rtl/cluster/l1c_presort", "l1c_merge_sort", "datapath"),
    ("rtl/cluster/l1c_iso", "l1c_merge_sort", "datapath"),
    ("rtl/cluster/", "l1c_cluster", "datapath"),
    ("rtl/sums/", "l1c_energy_sums", "datapath"),
    ("rtl/spy/", "l1c_spy", "control"),
]

# Fixed operator list, tried in this order; the first one that applies is used
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r"(?<![>=])>=", ">"),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("drop-invert", r"~", ""),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
]

SKIP = re.compile(r"^\s*(//|import|localparam|parameter|typedef|module|endmodule|input|output|"
                  r"logic|assert|cover|for \(|`)")


def unit_of(path):
    for prefix, unit, pool in UNITS:
        if path.startswith(prefix):
            return unit, pool
    return None, None


def changed_lines(since, name):
    diff = subprocess.run(["git", "diff", "-U0", since, "--", name],
                          capture_output=True, text=True, check=True).stdout
    if not diff and subprocess.run(["git", "cat-file", "-e", f"{since}:{name}"],
                                   capture_output=True).returncode != 0:
        diff = subprocess.run(["git", "diff", "-U0", "--no-index", "/dev/null", name],
                              capture_output=True, text=True).stdout
    lines = set()
    for first, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        lines.update(range(int(first), int(first) + int(count or 1)))
    return lines


def candidates(pool, only, since):
    rows = []
    for path in sorted(Path("rtl").rglob("*.sv")):
        name = str(path)
        if only and not any(name.startswith(prefix) for prefix in only):
            continue
        unit, file_pool = unit_of(name)
        if unit is None or file_pool != pool or "pkg" in path.name or "table" in path.name:
            continue
        keep = changed_lines(since, name) if since else None
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if keep is not None and number not in keep:
                continue
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code):
                continue
            if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                rows.append(f"{name}:{number}")
    return rows


def mutate(code):
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            return name, re.sub(pattern, replacement, code, count=1)
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="cassis")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--only", nargs="*", default=[],
                        help="draw only from files whose path starts with one of these")
    parser.add_argument("--since", default="",
                        help="draw only from lines added or changed since this revision")
    args = parser.parse_args()

    table = Path(args.table)
    taken = set()
    next_id = 1
    if table.exists():
        for row in table.read_text().splitlines()[1:]:
            fields = row.split("\t")
            taken.add(f"{fields[1]}:{fields[2]}")
            next_id = max(next_id, int(fields[0]) + 1)
    else:
        table.write_text("id\tfile\tline\toperator\ttest\told\tnew\n")

    added = []
    for pool in ("control", "datapath"):
        lines = [entry for entry in candidates(pool, args.only, args.since) if entry not in taken]
        drawn = subprocess.run(
            f"shuf -n {args.count // 2} --random-source=<(yes {args.seed}-{pool})",
            input="\n".join(lines), capture_output=True, text=True, check=True,
            shell=True, executable="/bin/bash")
        for entry in drawn.stdout.split():
            name, number = entry.rsplit(":", 1)
            text = Path(name).read_text().splitlines()[int(number) - 1]
            operator, new = mutate(text.split("//")[0])
            unit, _ = unit_of(name)
            added.append(f"{next_id}\t{name}\t{number}\t{operator}\t{unit}\t{text.strip()}\t{new.strip()}")
            print(f"[draw] {next_id} {pool} {name}:{number} {operator} -> {unit}")
            next_id += 1

    with table.open("a") as handle:
        for row in added:
            handle.write(row + "\n")
    print(f"[draw] {len(added)} rows added to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
