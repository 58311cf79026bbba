#!/usr/bin/env python3
"""usage: syn/check_layout.py RUN_DIR, the layout folder of one design"""
import glob
import re
import sys

CORNERS = ("WC", "BC")
SIDES = ("setup", "hold")

PATTERNS = {
    "slack": re.compile(r"slack (\w+) (setup|hold) wns (-?[\d.]+) tns (-?[\d.]+)$"),
    "unrouted": re.compile(r"unrouted nets (\d+)$"),
    "routed": re.compile(r"design routed ([01])$"),
    "cells": re.compile(r"cells (\d+)$"),
    "cell_area": re.compile(r"cell area ([\d.]+)$"),
    "core_area": re.compile(r"core area ([\d.]+)$"),
    "utilization": re.compile(r"utilization ([\d.]+)$"),
    "time": re.compile(r"flow run time ([\d.]+) s$"),
}
DRC_LINE = re.compile(r"(violation type: .*|\s+srcs: .*|\s+bbox = .*|\s+comment: .*)$")


def one_file(pattern):
    paths = glob.glob(pattern)
    if len(paths) != 1:
        sys.exit(f"FAIL expected one report {pattern}, found {len(paths)}")
    return paths[0]


def read_lines(path):
    try:
        handle = open(path)
    except OSError:
        sys.exit(f"FAIL missing report {path}")
    with handle:
        return [line.rstrip("\n") for line in handle if line.strip()]


def main():
    run_dir = sys.argv[1]
    values = {}
    slacks = {}
    layout = one_file(f"{run_dir}/flow/reports/asap7/*/base/6_bn_layout.rpt")
    for line in read_lines(layout) + read_lines(f"{run_dir}/time.txt"):
        for name, pattern in PATTERNS.items():
            match = pattern.match(line)
            if match:
                break
        else:
            sys.exit(f"FAIL unparsed line: {line}")
        if name == "slack":
            slacks[match[1], match[2]] = (float(match[3]), float(match[4]))
        else:
            values[name] = float(match[1])

    missing = [name for name in PATTERNS if name != "slack" and name not in values]
    missing += [f"{corner} {side}" for corner in CORNERS for side in SIDES
                if (corner, side) not in slacks]
    if missing:
        sys.exit(f"FAIL missing sections: {', '.join(missing)}")

    drc = 0
    for line in read_lines(one_file(f"{run_dir}/flow/reports/asap7/*/base/5_route_drc.rpt")):
        if not DRC_LINE.match(line):
            sys.exit(f"FAIL unparsed DRC line: {line}")
        drc += line.startswith("violation type")

    print(f"cells {values['cells']:.0f}")
    print(f"cell area {values['cell_area']:.1f} um2, core {values['core_area']:.1f} um2, "
          f"utilization {values['utilization']:.1f} %")
    for corner in CORNERS:
        for side in SIDES:
            wns, tns = slacks[corner, side]
            print(f"{corner} {side:5} WNS {wns:9.2f} ps  TNS {tns:10.2f} ps")
    print(f"router DRC violations {drc}")
    print(f"unrouted nets {values['unrouted']:.0f}")
    print(f"flow run time {values['time']:.0f} s")

    failures = [f"{corner} {side} slack {slacks[corner, side][0]:.2f} ps"
                for corner in CORNERS for side in SIDES if slacks[corner, side][0] < 0]
    if drc:
        failures.append(f"{drc} DRC violations")
    if values["unrouted"] or not values["routed"]:
        failures.append("unrouted nets")
    if failures:
        sys.exit("FAIL " + ", ".join(failures))
    print("PASS")


if __name__ == "__main__":
    main()
