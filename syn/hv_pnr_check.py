#!/usr/bin/env python3
import re
import sys
from pathlib import Path

NAME = r"(\S+)"
NUMBER = r"(-?\d+\.\d)"
LINES = {
    "design": rf"design {NAME} stage route period (\d+)",
    "cells": rf"cells (\d+) area {NUMBER}",
    "macros": rf"macros (\d+) area {NUMBER}",
    "core": rf"core {NUMBER} utilization (\d+\.\d+)",
    "nets": r"nets (\d+) unrouted (\d+)",
    "unrouted": rf"unrouted {NAME}",
    "drc": r"drc (\d+)",
    "setup": rf"setup (WC|BC) slack {NUMBER} tns {NUMBER} failing (\d+) from {NAME} to {NAME}",
    "hold": rf"hold (WC|BC) slack {NUMBER} tns {NUMBER} failing (\d+) from {NAME} to {NAME}",
}
REQUIRED = ("design", "cells", "macros", "core", "nets", "drc")
CHECKS = [(check, corner) for check in ("setup", "hold") for corner in ("WC", "BC")]


def parse(path):
    report = {"unrouted": []}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        key = line.split(" ", 1)[0]
        match = re.fullmatch(LINES.get(key, "(?!)"), line)
        if not match:
            sys.exit(f"{path}:{number}: cannot parse: {line}")
        if key == "unrouted":
            report[key].append(match[1])
        elif key in ("setup", "hold"):
            report[(key, match[1])] = match.groups()[1:]
        else:
            report[key] = match.groups()
    missing = [key for key in REQUIRED if key not in report]
    missing += [f"{check} {corner}" for check, corner in CHECKS if (check, corner) not in report]
    if missing:
        sys.exit(f"{path}: missing {', '.join(missing)}")
    return report


def main():
    failures = []
    print(f"{'design':<16} {'cells':>7} {'macros':>6} {'util':>5} {'unrouted':>8} {'drc':>5} "
          f"{'setup WC':>9} {'setup BC':>9} {'hold WC':>8} {'hold BC':>8}")
    for path in map(Path, sys.argv[1:]):
        if not path.is_file():
            print(f"FAIL {path}: report missing, the layout did not finish", file=sys.stderr)
            failures.append(path)
            continue
        report = parse(path)
        design = report["design"][0]
        slacks = {check: float(report[check][0]) for check in CHECKS}
        print(f"{design:<16} {report['cells'][0]:>7} {report['macros'][0]:>6} {report['core'][1]:>5} "
              f"{report['nets'][1]:>8} {report['drc'][0]:>5} "
              + " ".join(f"{slacks[check]:>{9 if check[0] == 'setup' else 8}.1f}" for check in CHECKS))
        problems = []
        if int(report["nets"][1]):
            problems.append(f"{report['nets'][1]} nets unrouted ({' '.join(report['unrouted'])})")
        if int(report["drc"][0]):
            problems.append(f"{report['drc'][0]} router DRC violations")
        for (check, corner), slack in slacks.items():
            if slack < 0:
                start, end = report[(check, corner)][3:5]
                problems.append(f"{check} slack {slack} ps at {corner}, {start} to {end}")
        for problem in problems:
            print(f"FAIL {design}: {problem}", file=sys.stderr)
        failures += problems
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
