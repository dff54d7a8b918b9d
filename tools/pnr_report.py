#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
SIGNOFF_KEYS = {
    "cells": ("cells", "macros"),
    "area": ("area_um2", "utilization_percent"),
    "routing": ("unrouted_nets",),
}
for corner in CORNERS:
    SIGNOFF_KEYS[f"timing {corner}"] = ("setup_ps", "hold_ps")

INFO_KEYS = ("unit", "build", "commit", "synthesis", "flow_exit", "cores", "seconds")
SYNTHESIS = ("met", "missed", "failed")
NUMBER = re.compile(r"^-?\d+(\.\d+)?$")
ROUTE_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")


class Unreadable(Exception):
    pass


def read_info(path):
    if not path.is_file():
        raise Unreadable(f"{path} is missing")
    info = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if len(words) != 2 or words[0] not in INFO_KEYS:
            raise Unreadable(f"{path}:{number}: unparsed line: {line!r}")
        info[words[0]] = words[1]
    for key in INFO_KEYS:
        if key not in info:
            raise Unreadable(f"{path}: no {key}")
    return info


def read_signoff(path):
    if not path.is_file():
        raise Unreadable(f"{path} is missing")
    figures = {}
    section = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        heading = re.fullmatch(r"\[(.+)\]", line)
        if heading and heading.group(1) in SIGNOFF_KEYS:
            section = heading.group(1)
            figures[section] = {}
            continue
        words = line.split()
        if (section is None or len(words) != 2 or words[0] not in SIGNOFF_KEYS[section]
                or not NUMBER.match(words[1])):
            raise Unreadable(f"{path}:{number}: unparsed line: {line!r}")
        figures[section][words[0]] = float(words[1])
    for section, keys in SIGNOFF_KEYS.items():
        if section not in figures:
            raise Unreadable(f"{path}: no section [{section}]")
        for key in keys:
            if key not in figures[section]:
                raise Unreadable(f"{path}: no {key} in [{section}]")
    return figures


# each violation is a "violation type:" line followed by indented detail lines
def read_drc(path):
    if not path.is_file():
        raise Unreadable(f"{path} is missing")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line.strip() and not (count and line[0] in " \t"):
            raise Unreadable(f"{path}:{number}: unparsed line: {line!r}")
    return count


def read_route_count(path):
    if not path.is_file():
        raise Unreadable(f"{path} is missing")
    counts = ROUTE_COUNT.findall(path.read_text())
    if not counts:
        raise Unreadable(f"{path}: no violation count of the detailed router")
    return int(counts[-1])


def slack(value):
    return f"{value:.1f}"


def check_layout(work):
    info = read_info(work / "layout.info")
    unit = info["unit"]
    reports = work / "reports" / "asap7" / unit / "base"
    logs = work / "logs" / "asap7" / unit / "base"
    if info["synthesis"] not in SYNTHESIS:
        raise Unreadable(f"{work}: unknown synthesis result {info['synthesis']!r}")
    if info["synthesis"] == "failed":
        raise Unreadable(f"{work}: synthesis wrote no netlist, see {work / 'synth.log'}")
    if info["flow_exit"] != "0":
        raise Unreadable(f"{work}: the flow ended with exit {info['flow_exit']}")
    if not NUMBER.match(info["seconds"]) or not NUMBER.match(info["cores"]):
        raise Unreadable(f"{work}: unreadable cores or seconds")
    figures = read_signoff(reports / "6_signoff.rpt")
    drc = read_drc(reports / "5_route_drc.rpt")
    logged = read_route_count(logs / "5_2_route.log")
    if logged != drc:
        raise Unreadable(f"{work}: the router logged {logged} violations, its report lists {drc}")

    faults = []
    unrouted = int(figures["routing"]["unrouted_nets"])
    if unrouted:
        faults.append(f"{unrouted} unrouted nets")
    if drc:
        faults.append(f"{drc} DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            value = figures[f"timing {corner}"][f"{check}_ps"]
            if value < 0:
                faults.append(f"{check} slack {slack(value)} ps at {corner}")

    row = [
        unit,
        info["build"],
        str(int(figures["cells"]["cells"])),
        str(int(figures["cells"]["macros"])),
        f"{figures['area']['area_um2']:.0f}",
        f"{figures['area']['utilization_percent']:.1f}",
    ]
    for corner in CORNERS:
        row.append(slack(figures[f"timing {corner}"]["setup_ps"]))
        row.append(slack(figures[f"timing {corner}"]["hold_ps"]))
    row += [str(drc), str(unrouted), info["synthesis"], info["cores"], f"{float(info['seconds']) / 60:.1f}",
            info["commit"]]
    return row, faults


HEADER = ["Layout", "Build", "Cells", "Macros", "Area um2", "Util %", "Setup WC", "Hold WC",
          "Setup BC", "Hold BC", "DRC", "Unrouted", "Synthesis", "Cores", "Minutes", "Commit"]


def table(rows):
    widths = [max(len(row[i]) for row in [HEADER] + rows) for i in range(len(HEADER))]
    rule = "  ".join("=" * width for width in widths)
    lines = [rule, "  ".join(h.ljust(w) for h, w in zip(HEADER, widths)).rstrip(), rule]
    lines += ["  ".join(c.ljust(w) for c, w in zip(row, widths)).rstrip() for row in rows]
    lines.append(rule)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("layouts", nargs="+", type=pathlib.Path,
                        help="work folders of the layouts, each with its layout.info")
    args = parser.parse_args()

    rows = []
    failed = False
    for work in args.layouts:
        try:
            row, faults = check_layout(work)
        except Unreadable as error:
            print(f"FAIL {work.name}: {error}")
            failed = True
            continue
        rows.append(row)
        for fault in faults:
            print(f"FAIL {row[0]}: {fault}")
        failed = failed or bool(faults)

    if rows:
        print("Worst slack in ps at the slow (WC) and fast (BC) corner")
        print(table(rows))
    print("layouts: FAILED" if failed else f"layouts: {len(rows)} pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
