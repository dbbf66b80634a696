#!/usr/bin/env python3
"""Layout results table."""

import argparse
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
PERIOD_PS = 2500.0
PLATFORM = "asap7"
VARIANT = "base"

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"
CORNER_LINES = {
    "setup": re.compile(rf"^corner (\w+) worst setup slack: {NUMBER} ps$"),
    "hold": re.compile(rf"^corner (\w+) worst hold slack: {NUMBER} ps$"),
    "setup_tns": re.compile(rf"^corner (\w+) total negative setup slack: {NUMBER} ps$"),
    "hold_tns": re.compile(rf"^corner (\w+) total negative hold slack: {NUMBER} ps$"),
}
PLAIN_LINES = {
    "design": re.compile(r"^design (\S+)$"),
    "geometry": re.compile(r"^geometry (\S+)$"),
    "period": re.compile(rf"^clock period {NUMBER} ps$"),
    "signal_nets": re.compile(r"^signal nets: ([0-9]+)$"),
    "unrouted": re.compile(r"^unrouted nets: ([0-9]+)$"),
    "cells": re.compile(r"^cells: ([0-9]+)$"),
    "cell_area": re.compile(rf"^cell area: {NUMBER} um\^2$"),
    "macros": re.compile(r"^macros: ([0-9]+)$"),
    "macro_area": re.compile(rf"^macro area: {NUMBER} um\^2$"),
    "die_area": re.compile(rf"^die area: {NUMBER} um\^2$"),
}
VIOLATIONS = re.compile(r"Number of violations = ([0-9]+)")
LAYOUT_NAME = re.compile(r"^(?:(\w+)/)?(\w+)(?::(\w+=\w+(?:,\w+=\w+)*))?$")


def negative(value):
    """True for a negative slack, also one that the report rounded to -0.0."""
    return math.copysign(1.0, value) < 0


class LayoutError(Exception):
    pass


class Layout:
    """One line of the unit list: [UNIT/]MODULE[:NAME=VALUE,...] GEOMETRY PEAK_GB REASON."""

    def __init__(self, whole, module, params, geometry, peak_gb, reason):
        self.whole = whole
        self.module = module
        self.params = params
        self.geometry = geometry
        self.peak_gb = peak_gb
        self.reason = reason

    def values(self):
        return " ".join(f"{name} {value}" for name, value in self.params)

    def name(self):
        return self.module + (f" ({self.values()})" if self.params else "")

    def folder(self, build):
        run = self.module + "".join(f"_{name}{value}" for name, value in self.params)
        if self.geometry == "reduced":
            return build / "syn" / "reduced" / run
        return build / "syn" / run

    def target(self):
        return (f"make pnr DESIGN={self.module}"
                + (f' PARAMS="{self.values()}"' if self.params else "")
                + (" GEOMETRY=reduced" if self.geometry == "reduced" else ""))


def read_units(list_path):
    units = []
    for number, line in enumerate(list_path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split(None, 3)
        match = LAYOUT_NAME.match(fields[0])
        if (len(fields) < 4 or not match or fields[1] not in ("full", "reduced")
                or not re.fullmatch(r"[0-9]+(?:\.[0-9]+)?", fields[2])):
            raise LayoutError(f"{list_path}:{number}: expected [unit/]module[:name=value,...], "
                              "full or reduced, the peak memory in GB and a reason")
        whole, module, params = match.groups()
        params = [tuple(pair.split("=")) for pair in params.split(",")] if params else []
        units.append(Layout(whole, module, params, fields[1], float(fields[2]), fields[3]))
    if not units:
        raise LayoutError(f"{list_path} lists no unit")
    return units


def read_corner_report(path, layout):
    if not path.is_file():
        raise LayoutError(f"{path} is missing")
    values = {}
    corners = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        for key, pattern in CORNER_LINES.items():
            match = pattern.match(line)
            if match:
                corners.setdefault(match.group(1), {})[key] = float(match.group(2))
                break
        else:
            for key, pattern in PLAIN_LINES.items():
                match = pattern.match(line)
                if match:
                    values[key] = match.group(1)
                    break
            else:
                raise LayoutError(f"{path}:{number}: unparsed line: {line}")
    missing = [key for key in PLAIN_LINES if key not in values]
    for corner in CORNERS:
        missing += [f"{corner} {key}" for key in CORNER_LINES
                    if key not in corners.get(corner, {})]
    if missing:
        raise LayoutError(f"{path}: no {', '.join(missing)}")
    params = layout.values()
    if values["design"] != layout.module or values["geometry"] != layout.geometry:
        raise LayoutError(f"{path}: holds {values['design']} at the {values['geometry']} geometry")
    if float(values["period"]) != PERIOD_PS:
        raise LayoutError(f"{path}: clock period {values['period']} ps, expected {PERIOD_PS:.0f}")
    values["corners"] = corners
    return values


def read_drc_count(path):
    if not path.is_file():
        raise LayoutError(f"{path} is missing")
    counts = VIOLATIONS.findall(path.read_text(errors="replace"))
    if not counts:
        raise LayoutError(f"{path}: no violation count from the detailed router")
    return int(counts[-1])


def check_constraints(path, constraints):
    if not path.is_file():
        raise LayoutError(f"{path} is missing")
    if path.read_bytes() != constraints.read_bytes():
        raise LayoutError(f"{path} differs from {constraints}, the layout used other constraints")


def layout_row(build, layout, constraints):
    unit = layout.module
    folder = layout.folder(build)
    reports = folder / "reports" / PLATFORM / unit / VARIANT
    logs = folder / "logs" / PLATFORM / unit / VARIANT
    check_constraints(folder / "results" / PLATFORM / unit / VARIANT / "1_2_yosys.sdc", constraints)
    for log in ("5_2_route.log", "6_report.log"):
        if not (logs / log).is_file():
            raise LayoutError(f"{logs / log} is missing, the layout did not finish")
    commit_file = folder / "commit.txt"
    if not commit_file.is_file():
        raise LayoutError(f"{commit_file} is missing, the layout's commit is not recorded")
    commit = commit_file.read_text().strip()
    params_file = folder / "params.txt"
    if not params_file.is_file():
        raise LayoutError(f"{params_file} is missing, the layout's parameters are not recorded")
    if params_file.read_text().strip() != layout.values():
        raise LayoutError(f"{params_file}: parameters '{params_file.read_text().strip()}', "
                          f"expected '{layout.values()}'")
    values = read_corner_report(reports / "6_corners.rpt", layout)
    drc = read_drc_count(logs / "5_2_route.log")

    # Refuse a report left from before the netlist was synthesized again
    netlist = folder / "results" / PLATFORM / unit / VARIANT / "1_2_yosys.v"
    if not netlist.is_file():
        raise LayoutError(f"{netlist} is missing")
    if (reports / "6_corners.rpt").stat().st_mtime < netlist.stat().st_mtime:
        raise LayoutError(f"{reports / '6_corners.rpt'} is older than {netlist}, "
                          "the layout is not of the current netlist")

    # Collect the violations
    problems = []
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = values["corners"][corner][kind]
            total = values["corners"][corner][f"{kind}_tns"]
            if negative(slack) or negative(total):
                problems.append(f"{kind} slack {slack:.1f} ps, total {total:.1f} ps at {corner}")
    if drc:
        problems.append(f"{drc} router DRC violations")
    unrouted = int(values["unrouted"])
    if unrouted:
        problems.append(f"{unrouted} unrouted nets")

    corners = values["corners"]
    area = f"{float(values['cell_area']):,.0f}"
    if int(values["macros"]):
        area += f" + {int(values['macros'])} macros {float(values['macro_area']):,.0f}"
    routing = "routed" if not unrouted else f"{unrouted} of {values['signal_nets']} nets open"
    cells = [
        layout.name() + (f", part of {layout.whole}" if layout.whole else ""),
        layout.reason,
        f"{int(values['cells']):,}",
        area,
        f"{corners['WC']['setup']:+.0f}",
        f"{corners['WC']['hold']:+.0f}",
        f"{corners['BC']['setup']:+.0f}",
        f"{corners['BC']['hold']:+.0f}",
        str(drc),
        routing,
        commit,
        f"`{layout.target()}`",
    ]
    return "| " + " | ".join(cells) + " |", problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", type=Path, default=Path(__file__).with_name("pnr_units.txt"))
    parser.add_argument("--build", type=Path, default=Path(__file__).resolve().parent.parent / "build")
    parser.add_argument("--output", type=Path)
    parser.add_argument("--sdc", type=Path, default=Path(__file__).with_name("constraints.sdc"))
    arguments = parser.parse_args()

    header = ("| unit | size laid out and why | cells | area µm² | WC setup ps | WC hold ps "
              "| BC setup ps | BC hold ps | DRC | routing | commit | make target |")
    rule = "|" + "---|" * 12
    rows = [header, rule]
    failed = False
    try:
        units = read_units(arguments.units)
    except LayoutError as error:
        print(f"pnr_table: FAIL, {error}", file=sys.stderr)
        return 1
    for layout in units:
        name = layout.name()
        print(f"pnr_table: reading {name} at the {layout.geometry} geometry", file=sys.stderr)
        try:
            row, problems = layout_row(arguments.build, layout, arguments.sdc)
        except LayoutError as error:
            print(f"pnr_table: FAIL {name}, {error}", file=sys.stderr)
            failed = True
            continue
        rows.append(row)
        if problems:
            print(f"pnr_table: FAIL {name}, {'; '.join(problems)}", file=sys.stderr)
            failed = True
        else:
            print(f"pnr_table: {name} clean", file=sys.stderr)

    # Name the parts of each unit laid out in parts
    table = "\n".join(rows) + "\n"
    wholes = {layout.whole: [] for layout in units if layout.whole}
    for layout in units:
        if layout.whole:
            wholes[layout.whole].append(layout.name())
    for whole, parts in wholes.items():
        table += f"\n{whole} is laid out in parts: {', '.join(parts)}.\n"
    print(table, end="")
    if arguments.output:
        arguments.output.parent.mkdir(parents=True, exist_ok=True)
        arguments.output.write_text(table)
    print(f"pnr_table: {'FAIL' if failed else 'PASS'}, {len(rows) - 2} of {len(units)} layouts read",
          file=sys.stderr)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
