#!/usr/bin/env python3
"""Lay out every unit and part in the layout list, then read them all into the layout table.

Each layout runs in two steps: to global routing, planned at a fixed 3 GB with two threads, and
from there to the end, whose detailed routing takes most of a layout's memory and is planned at
the peak that the list gives. A step starts while its threads fit in the cores and its peak fits
in the memory budget, or alone when it is above the budget. A finishing step above half the
budget takes every core, so it waits until nothing else runs, and the others take half of them.
Finishing steps are tried first, largest peak first, and a step that does not fit is passed over
for one that does. A layout whose flow fails is reported at the end, and the table fails on a
missing report or any violation.
"""

import argparse
import os
import subprocess
import sys
import time
from pathlib import Path

import pnr_table

SYN_DIR = Path(__file__).resolve().parent
ROOT = SYN_DIR.parent
EARLY_PEAK_GB = 3.0


class Step:
    def __init__(self, layout, target, peak_gb, threads):
        self.layout = layout
        self.target = target
        self.peak_gb = peak_gb
        self.threads = threads
        self.process = None
        self.started = 0.0

    def name(self):
        return f"{self.layout.name()} to {self.target}"

    def start(self, logs):
        run = self.layout.folder(Path("")).name
        log = logs / f"{run}.{self.target}.log"
        env = dict(os.environ, PARAMS=self.layout.values(), GEOMETRY=self.layout.geometry,
                   NUM_CORES=str(self.threads))
        command = ["/usr/bin/time", "-q", "-f", "%e s, %M KB", "-o", str(log.with_suffix(".time")),
                   str(SYN_DIR / "synth.sh"), "pnr", self.layout.module, self.target]
        with log.open("w") as output:
            self.process = subprocess.Popen(command, env=env, stdout=output,
                                            stderr=subprocess.STDOUT, cwd=ROOT)
        self.started = time.monotonic()
        print(f"pnr_all: started {self.name()}, {self.threads} threads, "
              f"expected peak {self.peak_gb:g} GB, log in {log}", flush=True)


def memory_gb():
    with open("/proc/meminfo") as meminfo:
        for line in meminfo:
            if line.startswith("MemTotal:"):
                return int(line.split()[1]) / 1e6
    raise RuntimeError("no MemTotal in /proc/meminfo")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", type=Path, default=SYN_DIR / "pnr_units.txt")
    parser.add_argument("--cores", type=int, default=os.cpu_count())
    parser.add_argument("--memory-gb", type=float, default=round(0.85 * memory_gb(), 1))
    parser.add_argument("--require", nargs="*", default=[],
                        help="units of the top that the list must lay out, whole or in parts")
    arguments = parser.parse_args()

    try:
        layouts = pnr_table.read_units(arguments.units)
    except pnr_table.LayoutError as error:
        print(f"pnr_all: FAIL, {error}", file=sys.stderr)
        return 1
    listed = {layout.whole or layout.module for layout in layouts}
    missing = [unit for unit in arguments.require if unit not in listed]
    if missing:
        print(f"pnr_all: FAIL, {arguments.units} lays out no {', '.join(missing)}", file=sys.stderr)
        return 1

    cores = max(arguments.cores, 1)
    budget = arguments.memory_gb
    logs = ROOT / "build" / "syn" / "pnr_logs"
    logs.mkdir(parents=True, exist_ok=True)
    print(f"pnr_all: {len(layouts)} layouts on {cores} cores within {budget:g} GB", flush=True)

    early = [Step(layout, "grt", EARLY_PEAK_GB, min(2, cores)) for layout in layouts]
    early.sort(key=lambda step: -step.layout.peak_gb)
    waiting = []
    running = []
    failed = []
    while early or waiting or running:
        for step in list(running):
            status = step.process.poll()
            if status is None:
                continue
            running.remove(step)
            minutes = (time.monotonic() - step.started) / 60
            if status:
                print(f"pnr_all: FAIL {step.name()}, status {status} after {minutes:.0f} min",
                      flush=True)
                failed.append(step.layout.name())
                continue
            print(f"pnr_all: {step.name()} done in {minutes:.0f} min", flush=True)
            if step.target == "grt":
                # A step that takes over half the budget runs alone or nearly so: give it every core
                peak = step.layout.peak_gb
                waiting.append(Step(step.layout, "finish", peak,
                                    cores if 2 * peak > budget else max(cores // 2, 1)))
                waiting.sort(key=lambda later: -later.peak_gb)

        # Start what fits, finishing steps first
        for step in waiting + early:
            used_gb = sum(other.peak_gb for other in running)
            used_cores = sum(other.threads for other in running)
            if running and (used_gb + step.peak_gb > budget or used_cores + step.threads > cores):
                continue
            step.start(logs)
            running.append(step)
            (waiting if step in waiting else early).remove(step)
        time.sleep(10)

    status = subprocess.run([sys.executable, str(SYN_DIR / "pnr_table.py"),
                             "--output", str(ROOT / "build" / "syn" / "pnr_table.md")]).returncode
    if failed:
        print(f"pnr_all: FAIL, the flow stopped in {', '.join(failed)}", file=sys.stderr)
        return 1
    print(f"pnr_all: {'PASS' if status == 0 else 'FAIL'}", file=sys.stderr)
    return status


if __name__ == "__main__":
    sys.exit(main())
