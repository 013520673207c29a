#!/usr/bin/env python3
import argparse
import collections
import re
import sys

SECTIONS = ("RESULTS", "MACROS", "AREA", "WORST", "VIOLATIONS")
RESULT_KEYS = {
    "cells": "cells",
    "registers": "registers",
    "area": "area",
    "worst slack": "wns",
    "total negative slack": "tns",
    "cpu": "cpu",
    "peak memory": "memory",
}
# Lines of report_results that carry no figure.
RESULT_NOTES = ("slacks are by ideal clocks",)
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
MACRO = re.compile(r"^macro (\S+) ([0-9]+)$")
UNIT = re.compile(r"^unit (\S+) ([0-9]+) ([0-9]+) ([0-9]+) ([0-9.]+)$")


class ReportError(Exception):
    pass


def read_sections(log_path):
    sections = {"ESTIMATE": []}
    current = None
    with open(log_path, encoding="utf-8", errors="replace") as log:
        for number, line in enumerate(log, 1):
            line = line.rstrip("\n")
            # Progress notes of a long run can land inside any section.
            if line.startswith("Note: [BASE-010]"):
                continue
            if line.startswith("Note: [FLOW-040]"):
                sections["ESTIMATE"].append((number, line))
            begin = re.match(r"^=== BEGIN (\w+)$", line)
            end = re.match(r"^=== END (\w+)$", line)
            if begin:
                if current:
                    raise ReportError(f"line {number}: section {begin.group(1)} starts inside {current}")
                current = begin.group(1)
                sections[current] = []
            elif end:
                if end.group(1) != current:
                    raise ReportError(f"line {number}: end of {end.group(1)} outside it")
                current = None
            elif current:
                sections[current].append((number, line))
    if current:
        raise ReportError(f"section {current} is not closed, so the run stopped inside it")
    for name in SECTIONS:
        if name not in sections:
            raise ReportError(f"section {name} is missing")
    return sections


def parse_results(lines):
    results = {}
    for number, line in lines:
        if not line.strip() or line.startswith(RESULT_NOTES):
            continue
        for key, name in RESULT_KEYS.items():
            match = re.match(rf"^{key} (-?[0-9.]+|none)( s| MB)?$", line)
            if match:
                results[name] = match.group(1)
                break
        else:
            raise ReportError(f"line {number}: cannot read the result line '{line}'")
    for name in ("cells", "area", "wns"):
        if name not in results:
            raise ReportError(f"results lack {name}")
    if results["wns"] == "none":
        raise ReportError("no path is timed, so the clock does not reach the registers")
    return results


def parse_macros(lines):
    macros = {}
    total = None
    for number, line in lines:
        match = MACRO.match(line)
        if match:
            macros[match.group(1)] = int(match.group(2))
        elif re.match(r"^macros [0-9]+$", line):
            total = int(line.split()[1])
        elif line.strip():
            raise ReportError(f"line {number}: cannot read the macro line '{line}'")
    if total is None or total != len(macros):
        raise ReportError("the macro list is incomplete")
    return macros


def parse_units(lines, total_cells, total_area):
    units = {}
    count = None
    for number, line in lines:
        match = UNIT.match(line)
        if match:
            units[match.group(1)] = (int(match.group(2)), int(match.group(3)), int(match.group(4)),
                                     float(match.group(5)))
        elif re.match(r"^units [0-9]+$", line):
            count = int(line.split()[1])
        elif line.strip():
            raise ReportError(f"line {number}: cannot read the area line '{line}'")
    if count is None or count != len(units):
        raise ReportError("the area list is incomplete")
    cells = sum(entry[0] for entry in units.values())
    area = sum(entry[3] for entry in units.values())
    if cells != total_cells or abs(area - total_area) > 0.001 * total_area + 1:
        raise ReportError(f"the area list sums to {cells} cells and {area:.0f} um2, not to the "
                          f"{total_cells} cells and {total_area:.0f} um2 of the results")
    return units


# An empty violation list is printed as one line, and only there.
def parse_endpoints(lines, name, empty_allowed=False):
    paths = []
    text = [(number, line) for number, line in lines if line.strip()]
    if empty_allowed and len(text) == 1 and text[0][1].strip() == "no path is found":
        return paths
    for number, line in text:
        match = ENDPOINT.match(line)
        if not match:
            raise ReportError(f"line {number}: cannot read the {name} path '{line}'")
        paths.append((match.group(3), match.group(1), float(match.group(2))))
    return paths


# The summary note of the run, which times the netlist with estimated wires, clock tree and port buffers.
def parse_estimate(lines):
    if len(lines) != 1:
        raise ReportError(f"the log holds {len(lines)} summary notes (FLOW-040) instead of one")
    number, line = lines[0]
    missed = re.search(r"the clock of [0-9]+ ps is missed by ([0-9.]+) ps", line)
    met = re.search(r"the clock of [0-9]+ ps is met with ([0-9.]+) ps", line)
    # The note gives whole ps, so a miss of less than half a ps reads "missed by 0 ps" and still fails.
    if missed:
        return -float(missed.group(1)), True
    if met:
        return float(met.group(1)), False
    raise ReportError(f"line {number}: cannot read the slack of '{line}'")


def config_macros(config_path):
    with open(config_path, encoding="utf-8") as config:
        text = config.read().replace("\\\n", " ")
    listed = {}
    for variable in ("ADDITIONAL_LIBS", "ADDITIONAL_LEFS"):
        match = re.search(rf"^export {variable}\s*=(.*)$", text, re.MULTILINE)
        if not match:
            raise ReportError(f"{config_path} sets no {variable}")
        listed[variable] = set(re.findall(r"/(fake\w+)\.l(?:ib|ef)\b", match.group(1)))
    return listed


def clock_period(sdc_path):
    with open(sdc_path, encoding="utf-8") as sdc:
        match = re.search(r"^set clock_period ([0-9.]+)$", sdc.read(), re.MULTILINE)
    if not match:
        raise ReportError(f"{sdc_path} sets no clock_period")
    return float(match.group(1))


# Kept modules are joined by a slash and flattened levels by a dot.
def unit_of(pin):
    name = re.split(r"[/.]", pin, maxsplit=1)
    return name[0] if len(name) > 1 else "(top)"


def summarize(args):
    sections = read_sections(args.log)
    results = parse_results(sections["RESULTS"])
    macros = parse_macros(sections["MACROS"])
    units = parse_units(sections["AREA"], int(results["cells"]), float(results["area"]))
    worst = parse_endpoints(sections["WORST"], "worst")
    violations = parse_endpoints(sections["VIOLATIONS"], "violating", empty_allowed=True)
    listed = config_macros(args.config)
    period = clock_period(args.period_sdc)
    wns = float(results["wns"])
    estimate, estimate_missed = parse_estimate(sections["ESTIMATE"])
    if not worst:
        raise ReportError("the worst path list is empty")

    out = []
    width = 34
    out.append(f"{'Cells':<{width}}{int(results['cells']):,}")
    out.append(f"{'Registers':<{width}}{int(results['registers']):,}")
    out.append(f"{'Area (um2)':<{width}}{float(results['area']):,.0f}")
    for name, count in sorted(macros.items()):
        out.append(f"{'Macro ' + name:<{width}}{count}")
    out.append(f"{'Clock period (ps)':<{width}}{period:.0f}")
    out.append(f"{'Worst setup slack (ps)':<{width}}{wns:.1f}")
    out.append(f"{'Total negative slack (ps)':<{width}}{float(results.get('tns', 0)):.1f}")
    out.append(f"{'Violating endpoints':<{width}}{len(violations)}")
    out.append(f"{'Slack with layout estimate (ps)':<{width}}{estimate:.1f}")
    out.append("")
    out.append("Area by unit")
    out.append(f"  {'Instance':<16}{'Cells':>11}{'Registers':>11}{'Macros':>8}{'Area (um2)':>12}{'Share':>8}")
    total_area = sum(entry[3] for entry in units.values())
    for unit, (cells, registers, unit_macros, area) in sorted(units.items(), key=lambda item: -item[1][3]):
        share = 100 * area / total_area if total_area else 0
        out.append(f"  {unit:<16}{cells:>11,}{registers:>11,}{unit_macros:>8}{area:>12,.0f}{share:>7.1f}%")
    out.append("")
    out.append("Worst paths")
    for start, end, slack in worst:
        out.append(f"  {slack:8.1f}  {start}  ->  {end}")
    if violations:
        out.append("")
        out.append("Violating endpoints by unit")
        units = collections.Counter(unit_of(end) for _, end, _ in violations)
        worst_by_unit = {}
        for _, end, slack in violations:
            unit = unit_of(end)
            worst_by_unit[unit] = min(slack, worst_by_unit.get(unit, slack))
        for unit, count in units.most_common():
            out.append(f"  {unit:<16}{count:8d}  worst {worst_by_unit[unit]:.1f}")

    errors = []
    for name in sorted(macros):
        for variable, names in listed.items():
            if name not in names:
                errors.append(f"macro {name} is used but missing from {variable} in {args.config}")
    if wns < 0 or estimate_missed:
        errors.append(f"setup slack is negative ({wns:.1f} ps, {estimate:.1f} ps with the layout "
                      f"estimate, at a period of {period:.0f} ps)")

    text = "\n".join(out) + "\n"
    sys.stdout.write(text)
    if args.summary:
        with open(args.summary, "w", encoding="utf-8") as summary:
            summary.write(text)
    for error in errors:
        print(f"error: {error}")
    return 1 if errors else 0


def main():
    parser = argparse.ArgumentParser(description="Summarize the synthesis log.")
    parser.add_argument("--log", required=True)
    parser.add_argument("--config", required=True)
    parser.add_argument("--period-sdc", required=True)
    parser.add_argument("--summary")
    args = parser.parse_args()
    try:
        return summarize(args)
    except (ReportError, OSError, ValueError) as error:
        print(f"error: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
