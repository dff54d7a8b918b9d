#!/usr/bin/env python3
"""Read the logs of tools/synth.tcl, print the synthesis figures and fail on negative slack.

Every line of a report section must parse, and every section must be there; anything else
fails the run, so that a changed report format is never read as a pass.
"""

import argparse
import re
import sys

MACRO_PATTERN = re.compile(r"^(fakeram|fakeregfile)")
REGISTER_PATTERN = re.compile(r"^(DFF|ASYNC_DFF|SDF|DHLx|DLLx)")

ESTIMATE_NOTE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); the clock of ([\d.]+) ps is "
    r"(?:met with ([\d.]+) ps to spare|missed by ([\d.]+) ps)")
PROGRESS_NOTE = re.compile(r"^Note: \[BASE-010\] ")
FEED_LINE = re.compile(r"^Endpoint (\S+), slack ([-\d.]+), from (\S+)$")
PATH_LINE = re.compile(
    r"^Path from (\S+) to (\S+?)( over borders.*)?: starts at ([-\d.]+), arrives at ([-\d.]+), "
    r"is needed at ([-\d.]+), slack ([-\d.]+)$")

# lines of each section that carry no figure but are known
KNOWN_LINES = {
    "results": [
        r"^(cells|registers) \d+$",
        r"^area [\d.]+$",
        r"^(worst slack|total negative slack) ([-\d.]+|none)$",
        r"^slacks are by ideal clocks",
        r"^cpu [\d.]+ s$",
        r"^peak memory \d+ [KMG]B$",
    ],
    "estimate": [
        r"^Module \S+: period [\d.]+, of which the aim leaves [\d.]+ unused$",
        r"^Figures \(ps, fF\): ",
        r"^Times count from the edge at the registers\.",
        r"^Cells have no names here",
        r"^\s+arrival\s+load\s+slew\s+pins\s+cell$",
        r"^\s+[-\d.]+\s+[-\d.]+\s+[-\d.]+\s+\d+\s+\S+ \(.*\)$",
        r"^Operators that were built whole",
        r"^\s+[\d.]+\s+[-\d.]+\s+[-\d.]+\s+\d+ bits, ",
    ],
    "feedthrough": [r"^no path is found$"],
    "memories": [r"^\S+ \S+: \d+ x \d+ = \d+ bits, \d+ read and \d+ write ports$",
                 r"^no memories"],
    "cells": [
        r"^=== .* ===$",
        r"^\s+\d+\s+- (port bits|ports|submodules)$",
        r"^\s+\d+\s+-\s+\S+$",
        r"^\s+\d+\s+[\d.]+\s+\S+$",
        r"^\s+Chip area for (top )?module '\\?\S+': [\d.]+$",
        r"^\s+of which used for sequential elements: [\d.]+ \([\d.]+%\)$",
        r"^\s+\S+\s+\d+$",
    ],
}


class ReportError(Exception):
    pass


def read_log(path):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"{path}: {error}") from error

    sections = {"head": []}
    current = "head"
    for line in lines:
        match = re.match(r"^#### (\w+)$", line)
        if match:
            current = match.group(1)
            sections[current] = []
        else:
            sections[current].append(line)
    return lines, sections


def need_sections(path, sections, names):
    missing = [name for name in names if name not in sections]
    if missing:
        raise ReportError(f"{path}: missing report sections: {' '.join(missing)}")
    check_constraints(path, sections["head"])


# a command of the constraints that fails only warns (SDC-002) and ends the command around it, and
# ports without a delay (SDC-006) are not timed, so either one leaves a slack that means nothing
CONSTRAINT_NOTE = re.compile(r"\[SDC-0(02|06)\]")


def check_constraints(path, lines):
    for line in lines:
        if CONSTRAINT_NOTE.search(line):
            raise ReportError(f"{path}: the constraints were not all applied: {line[:200]}")


def check_lines(path, name, lines, parsers):
    known = [re.compile(pattern) for pattern in KNOWN_LINES[name]]
    for line in lines:
        if not line.strip():
            continue
        # the tool's progress notes of a long run may land inside any report
        if PROGRESS_NOTE.match(line):
            continue
        if any(parser.match(line) for parser in parsers):
            continue
        if any(pattern.match(line) for pattern in known):
            continue
        raise ReportError(f"{path}: unparsed line in section {name}: {line[:160]}")


def estimate_figures(path, lines):
    for line in lines:
        match = ESTIMATE_NOTE.search(line)
        if match:
            cells, registers, area, period, spare, missed = match.groups()
            slack = float(spare) if spare is not None else -float(missed)
            return {"cells": int(cells), "registers": int(registers), "area": float(area),
                    "period": float(period), "slack": slack}
    raise ReportError(f"{path}: no estimate of the layout (FLOW-040)")


def estimate_paths(path, sections):
    check_lines(path, "estimate", sections["estimate"], [PATH_LINE])
    paths = []
    module = None
    for line in sections["estimate"]:
        match = re.match(r"^Module (\S+):", line)
        if match:
            module = module_name(match.group(1))
        match = PATH_LINE.match(line)
        if match:
            if module is None:
                raise ReportError(f"{path}: a path of the estimate stands before any module")
            start, end, borders, _, arrival, needed, slack = match.groups()
            paths.append({"module": module, "start": start, "end": end, "slack": float(slack),
                          "arrival": float(arrival), "needed": float(needed)})
    return sorted(paths, key=lambda path: path["slack"])


def cell_usage(path, sections):
    check_lines(path, "cells", sections["cells"], [])
    modules = {}
    current = None
    for line in sections["cells"]:
        match = re.match(r"^=== (.*) ===$", line)
        if match:
            current = match.group(1)
            modules[current] = {"cells": None, "area": None, "types": {}}
            continue
        match = re.match(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$", line)
        if match and current is not None:
            count, area, name = int(match.group(1)), float(match.group(2)), match.group(3)
            if name == "cells":
                modules[current]["cells"] = count
                modules[current]["area"] = area
            else:
                modules[current]["types"][name] = count
    if not modules:
        raise ReportError(f"{path}: the cell report is empty")
    return modules


def totals(path, sections, top):
    modules = cell_usage(path, sections)
    whole = modules.get("design hierarchy") or modules.get(top)
    if whole is None or whole["cells"] is None:
        raise ReportError(f"{path}: no cell count of {top}")
    macros = {name: count for name, count in whole["types"].items() if MACRO_PATTERN.match(name)}
    registers = sum(count for name, count in whole["types"].items() if REGISTER_PATTERN.match(name))
    return modules, whole, macros, registers


def module_name(name):
    """fl_tag__a51c56f0$1 is a variant of fl_tag."""
    return re.sub(r"(__[0-9a-f]+)?(\$\w+)?$", "", name)


def latest_path(path, lines):
    for line in lines:
        match = re.search(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?)( over borders \((\d+)\))?[;, ]", line)
        if match:
            return match.group(1), match.group(2), int(match.group(4) or 0)
    raise ReportError(f"{path}: no latest path (FLOW-046)")


def bus_name(name):
    return re.sub(r"\[\d+\]$", "", name)


def allowed_outputs(sdc_path, unit):
    """Outputs of a unit that an exception pair or a block time of the constraints lets follow an input."""
    try:
        with open(sdc_path, encoding="utf-8") as handle:
            text = handle.read()
    except OSError as error:
        raise ReportError(f"{sdc_path}: {error}") from error
    allowed = set()
    for name in ("boundary_exceptions", "inner_ports"):
        block = re.search(rf"^set {name} \{{\n(.*?)^\}}", text, re.M | re.S)
        if not block:
            raise ReportError(f"{sdc_path}: no list {name}")
        for line in block.group(1).splitlines():
            if not line.strip():
                continue
            pair = re.fullmatch(r"\s*\{(\w+)\.(\w+) (\w+)\.(\w+) (\d+) (\d+)\}", line)
            inner = re.fullmatch(r"\s*\{(\w+) (input|output) (\w+) (\d+)\}", line)
            if pair:
                if pair.group(1) == unit:
                    allowed.add(pair.group(2))
            elif inner:
                if inner.group(1) == unit and inner.group(2) == "output":
                    allowed.add(inner.group(3))
            else:
                raise ReportError(f"{sdc_path}: unread row of {name}: {line.strip()}")
    return allowed


def feedthrough(path, sections, unit, sdc_path):
    """Paths from an input port to an output port, and those that no row of the constraints allows."""
    if "feedthrough" not in sections:
        raise ReportError(f"{path}: missing report section: feedthrough")
    check_lines(path, "feedthrough", sections["feedthrough"], [FEED_LINE])
    pairs = set()
    for line in sections["feedthrough"]:
        match = FEED_LINE.match(line)
        if match:
            pairs.add((bus_name(match.group(3)), bus_name(match.group(1))))
    allowed = allowed_outputs(sdc_path, unit)
    stray = sorted(pair for pair in pairs if pair[1] not in allowed)
    return sorted(pairs), stray


def print_feedthrough(unit, pairs, stray):
    print(f"{unit}: {len(pairs)} input-to-output port pairs without a register, "
          f"{len(stray)} of them without an exception pair")
    for source, sink in stray:
        print(f"  no pair: {unit} {source} -> {sink}")


def print_paths(paths, count):
    print("worst paths by the estimate, slack in ps, module, start and end:")
    for path in paths[:count]:
        print(f"  {path['slack']:9.1f}  {path['module']:9s} {path['start']} -> {path['end']}")


def trial_limit(lines):
    for line in lines:
        match = re.match(r"^memory limit raised to (\d+) bits for a trial$", line)
        if match:
            print(f"note: a trial, arrays of up to {match.group(1)} bits were built from flops")


def read_alone(path, sdc_path=None, unit=None):
    """Figures of one run of a module alone: estimate, its worst listed path, and its feed-throughs."""
    lines, sections = read_log(path)
    trial_limit(lines)
    need_sections(path, sections, ["results", "estimate", "memories", "cells", "end"])
    check_lines(path, "results", sections["results"], [])
    check_lines(path, "memories", sections["memories"], [])
    estimate = estimate_figures(path, lines)
    paths = estimate_paths(path, sections)
    latest_path(path, lines)
    if not paths:
        raise ReportError(f"{path}: the estimate shows no path")
    feeds = feedthrough(path, sections, unit, sdc_path) if sdc_path else None
    return estimate, paths, feeds


def check_slice(args):
    units = args.units.split()
    lines, sections = read_log(args.slice)
    trial_limit(lines)
    need_sections(args.slice, sections, ["results", "estimate", "memories", "cells", "end"])
    check_lines(args.slice, "results", sections["results"], [])
    check_lines(args.slice, "memories", sections["memories"], [])
    estimate = estimate_figures(args.slice, lines)
    latest = latest_path(args.slice, lines)
    paths = estimate_paths(args.slice, sections)
    _, slice_total, slice_macros, slice_registers = totals(args.slice, sections, "fl_slice")
    # each unit must stand as a block in the slice run; its paths there follow guessed port shares
    worst = {}
    for path in paths:
        worst.setdefault(path["module"], path)
    missing = [unit for unit in units + ["fl_slice"] if unit not in worst]
    if missing:
        raise ReportError(f"{args.slice}: the estimate shows no path of {' '.join(missing)}")
    wires = worst["fl_slice"]

    top_lines, top_sections = read_log(args.top)
    need_sections(args.top, top_sections, ["results", "estimate", "cells", "end"])
    check_lines(args.top, "results", top_sections["results"], [])
    top_estimate = estimate_figures(args.top, top_lines)
    estimate_paths(args.top, top_sections)
    _, top_total, top_macros, top_registers = totals(args.top, top_sections, "fl_top")
    # the slices are boxes in the top run, one cell each
    top_cells = top_total["cells"] - top_total["types"].get("fl_slice", 0)

    alone = {}
    for unit in units:
        alone[unit] = read_alone(f"{args.unit_dir}/{unit}.log", args.sdc, unit)
    flat_estimate, flat_paths, _ = read_alone(args.flat)

    slices = args.slices
    print(f"slice: {slice_total['cells']} cells, area {slice_total['area']:.1f} um2, "
          f"{slice_registers} flops, slack {estimate['slack']:.1f} ps by the estimate")
    print("slice macros: " + ", ".join(f"{count} {name}" for name, count in sorted(slice_macros.items())))
    print(f"top outside the slices: {top_cells} cells, area {top_total['area']:.1f} um2, "
          f"{top_registers} flops, slack {top_estimate['slack']:.1f} ps by the estimate")
    print(f"whole build, {slices} slices: {top_cells + slices * slice_total['cells']} cells, "
          f"area {top_total['area'] + slices * slice_total['area']:.1f} um2, "
          f"{top_registers + slices * slice_registers} flops")
    print("whole build macros: " + ", ".join(
        f"{count * slices + top_macros.get(name, 0)} {name}" for name, count in sorted(slice_macros.items())))

    # a unit that misses far gets its FLOW-040 figure from a timing without wires, so the worst
    # path of the estimate is printed beside it
    print("worst slack by the estimate and of its worst listed path, ps (each unit alone under its "
          "port budgets, the wires between the units and the slice with its units as blocks, the flat slice):")
    rows = []
    for unit in units:
        unit_estimate, unit_paths, _ = alone[unit]
        rows.append((unit, unit_estimate["slack"], unit_paths[0]))
    rows.append(("wires", wires["slack"], wires))
    rows.append(("slice", estimate["slack"], None))
    rows.append(("flat", flat_estimate["slack"], flat_paths[0]))
    for name, slack, path in rows:
        where = f"{path['start']} -> {path['end']}" if path else "units as blocks"
        worst_path = f"{path['slack']:9.1f}" if path else f"{'':9s}"
        print(f"  {name:9s} {slack:9.1f} {worst_path}  {where}")
    start, end, borders = latest
    print(f"latest path of the slice with its units as blocks: {start} -> {end}, over {borders} unit borders")

    print("worst paths of each unit alone, slack in ps:")
    for unit in units:
        for path in alone[unit][1][:3]:
            print(f"  {path['slack']:9.1f}  {unit:9s} {path['start']} -> {path['end']}")
    print("worst wires between the units, slack in ps:")
    for path in [path for path in paths if path["module"] == "fl_slice"][:4]:
        print(f"  {path['slack']:9.1f}  {path['start']} -> {path['end']}")
    print("worst paths of the flat slice, slack in ps:")
    for path in flat_paths[:6]:
        print(f"  {path['slack']:9.1f}  {path['start']} -> {path['end']}")

    stray_units = []
    for unit in units:
        pairs, stray = alone[unit][2]
        print_feedthrough(unit, pairs, stray)
        if stray:
            stray_units.append(unit)

    failing = [name for name, slack, _ in rows if slack < 0]
    if top_estimate["slack"] < 0:
        failing.append("top")
    if stray_units:
        print(f"synthesis FAILED: outputs that follow an input without an exception pair in: {' '.join(stray_units)}")
        return 1
    if failing:
        print(f"synthesis FAILED: negative slack by the estimate in: {' '.join(failing)}")
        return 1
    print("synthesis: every unit, the wires, the slice and the flat slice meet the clock by the estimate")
    return 0


def check_unit(args):
    lines, sections = read_log(args.unit)
    trial_limit(lines)
    need_sections(args.unit, sections, ["results", "estimate", "memories", "cells", "end"])
    check_lines(args.unit, "results", sections["results"], [])
    check_lines(args.unit, "memories", sections["memories"], [])
    estimate = estimate_figures(args.unit, lines)
    paths = estimate_paths(args.unit, sections)
    print(f"{estimate['cells']} cells, {estimate['registers']} registers, area {estimate['area']:.1f} um2, "
          f"slack {estimate['slack']:.1f} ps by the estimate")
    start, end, borders = latest_path(args.unit, lines)
    print(f"latest path: {start} -> {end}")
    print_paths(paths, 10)
    status = 0
    if args.sdc:
        unit = re.sub(r"\.log$", "", args.unit.split("/")[-1])
        pairs, stray = feedthrough(args.unit, sections, unit, args.sdc)
        print_feedthrough(unit, pairs, stray)
        if stray:
            print("synthesis FAILED: outputs that follow an input without an exception pair")
            status = 1
    if estimate["slack"] < 0:
        print("synthesis FAILED: negative slack by the estimate")
        status = 1
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--slice", help="log of the slice run")
    parser.add_argument("--top", help="log of the top run, slices as boxes")
    parser.add_argument("--slices", type=int, default=1, help="slices in the build")
    parser.add_argument("--units", default="", help="unit modules of the slice")
    parser.add_argument("--unit-dir", help="folder of the logs of each unit alone")
    parser.add_argument("--flat", help="log of the flat slice")
    parser.add_argument("--unit", help="log of a run of one unit")
    parser.add_argument("--sdc", help="constraints whose exception pairs allow an output to follow an input")
    args = parser.parse_args()
    try:
        if args.unit:
            return check_unit(args)
        if not (args.slice and args.top and args.unit_dir and args.flat and args.sdc):
            parser.error("give --slice, --top, --unit-dir, --flat and --sdc, or --unit")
        return check_slice(args)
    except ReportError as error:
        print(f"synthesis report: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
