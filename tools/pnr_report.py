"""Judge the layout of one unit from the reports of its flow run and its equivalence check."""

import argparse
import math
import os
import re
import sys

CORNERS = ("WC", "BC")
FINISH_SECTIONS = (
    "finish report_tns",
    "finish report_wns",
    "finish report_worst_slack",
    "finish report_checks -path_delay min",
    "finish report_checks -path_delay max",
)
CORNER_LINE = re.compile(r"^layout corner (\w+) setup (\S+) hold (\S+)$")
NETS_LINE = re.compile(r"^layout nets (\d+) unrouted (\d+)$")
CELLS_LINE = re.compile(r"^layout cells (\d+) area (\S+) die (\S+)$")
CONSTRAINTS_LINE = re.compile(r"^layout constraints (\S+)$")
CLOCK_LINE = re.compile(r"^layout clock (\S+) period (\S+)$")
CHECK_LINE = re.compile(r"^layout check (\w+) (\d+)$")
PORTS_LINE = re.compile(r"^layout ports (\d+) lacking delays (\d+)$")
PERIOD_LINE = re.compile(r"^set clock_period (\S+)$", re.M)
# Constraint checks of the layout report, each of which must count nothing
SETUP_CHECKS = ("unconstrained_endpoints", "no_clock", "loops", "generated_clocks", "clock_gating")
DRC_LINE = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
VERDICT_LINE = re.compile(r"Verdict: (\S+) \(exit (\d+)\)")


def read(path, errors):
    if not os.path.isfile(path):
        errors.append(f"no file {path}")
        return None
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def number(text):
    """A finite float, or None."""
    try:
        value = float(text)
    except ValueError:
        return None
    return value if math.isfinite(value) else None


def clock_period(path, errors):
    text = read(path, errors)
    if text is None:
        return None
    found = PERIOD_LINE.findall(text)
    if len(found) != 1 or number(found[0]) is None:
        errors.append(f"{path} sets clock_period {len(found)} times, not once to a number")
        return None
    return number(found[0])


def layout_figures(text, errors):
    figures = {"corners": {}, "clocks": {}, "checks": {}}
    for line in text.splitlines():
        if not line.startswith("layout "):
            continue
        if match := CORNER_LINE.match(line):
            setup, hold = number(match.group(2)), number(match.group(3))
            if setup is None or hold is None:
                errors.append(f"layout report line not understood: {line}")
            else:
                figures["corners"][match.group(1)] = (setup, hold)
        elif match := NETS_LINE.match(line):
            figures["nets"] = int(match.group(1))
            figures["unrouted"] = int(match.group(2))
        elif match := CELLS_LINE.match(line):
            figures["cells"] = int(match.group(1))
            figures["area"] = float(match.group(2))
            figures["die"] = float(match.group(3))
        elif match := CONSTRAINTS_LINE.match(line):
            figures["constraints"] = match.group(1)
        elif (match := CLOCK_LINE.match(line)) and number(match.group(2)) is not None:
            figures["clocks"][match.group(1)] = number(match.group(2))
        elif match := CHECK_LINE.match(line):
            figures["checks"][match.group(1)] = int(match.group(2))
        elif match := PORTS_LINE.match(line):
            figures["ports"] = int(match.group(1))
            figures["lacking"] = int(match.group(2))
        else:
            errors.append(f"layout report line not understood: {line}")
    for corner in CORNERS:
        if corner not in figures["corners"]:
            errors.append(f"layout report has no slack at corner {corner}")
    lines = {"unrouted": "nets", "cells": "cells", "constraints": "constraints", "lacking": "ports"}
    for key, name in lines.items():
        if key not in figures:
            errors.append(f"layout report has no {name} line")
    if "clk" not in figures["clocks"]:
        errors.append("layout report has no period of clock clk")
    for check in SETUP_CHECKS:
        if check not in figures["checks"]:
            errors.append(f"layout report has no count of check {check}")
    if figures.get("ports") == 0:
        errors.append("layout report counted no ports")
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--dir", required=True, help="the unit's folder under build/pnr")
    parser.add_argument("--abstract", action="store_true", help="the unit is a block of another unit")
    parser.add_argument("--period-sdc", required=True, help="the constraints that set clock_period")
    args = parser.parse_args()

    errors = []
    failures = []
    flow = os.path.join(args.dir, "flow")
    reports = os.path.join(flow, "reports", "asap7", args.unit, "base")
    logs = os.path.join(flow, "logs", "asap7", args.unit, "base")

    # FLOW EXIT
    flow_rc = read(os.path.join(args.dir, "flow.rc"), errors)
    if flow_rc is not None and flow_rc.strip() != "0":
        failures.append(f"the flow exited with {flow_rc.strip()}, see {args.dir}/flow.log")

    # FINAL REPORT SECTIONS
    finish = read(os.path.join(reports, "6_finish.rpt"), errors)
    if finish is not None:
        for section in FINISH_SECTIONS:
            if not re.search(rf"^{re.escape(section)}$", finish, re.M):
                errors.append(f"6_finish.rpt has no section '{section}'")

    # ROUTER DRC
    drc_count = None
    route_log = read(os.path.join(logs, "5_2_route.log"), errors)
    read(os.path.join(reports, "5_route_drc.rpt"), errors)
    if route_log is not None:
        counts = DRC_LINE.findall(route_log)
        if not counts:
            errors.append("the route log has no violation count")
        else:
            drc_count = int(counts[-1])
            if drc_count:
                failures.append(f"{drc_count} DRC violations after detailed routing")

    # SLACK, ROUTING AND AREA
    figures = {"corners": {}}
    layout = read(os.path.join(args.dir, "layout_report.log"), errors)
    if layout is not None:
        figures = layout_figures(layout, errors)
        for corner, (setup, hold) in figures["corners"].items():
            if setup < 0:
                failures.append(f"setup slack {setup} ps at {corner}")
            if hold < 0:
                failures.append(f"hold slack {hold} ps at {corner}")
        if figures.get("unrouted"):
            failures.append(f"{figures['unrouted']} nets unrouted")

    # CONSTRAINTS
    # Every clock of the constraints runs at clock_period, and the layout must have read that file.
    period = clock_period(args.period_sdc, errors)
    if layout is not None:
        constraints = figures.get("constraints")
        if constraints and os.path.realpath(constraints) != os.path.realpath(args.period_sdc):
            failures.append(f"the layout read the constraints {constraints}, not {args.period_sdc}")
        if period is not None:
            for clock, clock_ps in figures["clocks"].items():
                if clock_ps != period:
                    failures.append(f"clock {clock} has a period of {clock_ps} ps, not {period} ps")
        for check, count in figures["checks"].items():
            if count:
                failures.append(f"check_setup -{check} counts {count}")
        if figures.get("lacking"):
            failures.append(f"{figures['lacking']} ports lack a min or max delay")

    # EQUIVALENCE
    verdict = "none"
    eq_rc = read(os.path.join(args.dir, "eq", "eq.rc"), errors)
    eq_log = read(os.path.join(args.dir, "eq", "eq.log"), errors)
    if eq_log is not None:
        verdicts = VERDICT_LINE.findall(eq_log)
        if not verdicts:
            errors.append("the equivalence log has no verdict")
        else:
            verdict = verdicts[-1][0]
    if eq_rc is not None and eq_rc.strip() != "0":
        failures.append(f"equivalence check exited with {eq_rc.strip()} ({verdict})")

    # ABSTRACT
    if args.abstract:
        for suffix in (".lef", "_WC.lib", "_BC.lib", ".gds"):
            path = os.path.join(args.dir, "abstract", args.unit + suffix)
            if not os.path.isfile(path) or os.path.getsize(path) == 0:
                errors.append(f"no abstract file {path}")

    # SUMMARY
    slack = " ".join(
        f"{corner} setup {figures['corners'][corner][0]:.1f} hold {figures['corners'][corner][1]:.1f}"
        for corner in CORNERS
        if corner in figures["corners"]
    )
    verdict_word = "PASS" if not errors and not failures else "FAIL"
    unconstrained = sum(figures["checks"].values()) if figures.get("checks") else None
    summary = (
        f"{args.unit} {verdict_word} {slack} ps, clk {figures.get('clocks', {}).get('clk')} ps, "
        f"DRC {drc_count}, unrouted {figures.get('unrouted')}, "
        f"ports lacking delays {figures.get('lacking')}, unconstrained {unconstrained}, "
        f"cells {figures.get('cells')}, area {figures.get('area')} um2, die {figures.get('die')} um2, "
        f"equivalence {verdict}"
    )
    lines = [summary] + [f"  error: {text}" for text in errors] + [f"  fail: {text}" for text in failures]
    with open(os.path.join(args.dir, "summary.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if errors or failures else 0


if __name__ == "__main__":
    sys.exit(main())
