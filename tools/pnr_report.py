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
EXCEPTIONS_LINE = re.compile(r"^layout exceptions (\d+)$")
UNCERTAINTY_LINE = re.compile(r"^layout uncertainty (\S+) setup (\S+) hold (\S+)$")
LATENCY_LINE = re.compile(r"^layout latency (\S+) source (\S+) (\S+) network (\S+) (\S+)$")
GENERATED_LINE = re.compile(r"^layout generated (\S+) (\S.*)$")
OVERRIDES_LINE = re.compile(r"^layout clock overrides (\d+)$")
# Clocks that the constraints define, and the generated SoC clock of a unit whose ports follow its tree
CLOCKS = ("clk", "soc_clk")
FOLLOWING_SOC_CLOCK = "-divide_by 1 -source clk"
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


def sdc_values(path, names, errors):
    """The value of each named variable that the constraints set once to a number."""
    text = read(path, errors)
    values = {}
    if text is None:
        return values
    for name in names:
        found = re.findall(rf"^set {name} (\S+)$", text, re.M)
        if len(found) != 1 or number(found[0]) is None:
            errors.append(f"{path} sets {name} {len(found)} times, not once to a number")
        else:
            values[name] = number(found[0])
    return values


def optional_numbers(words):
    """Numbers or None for the word none, or None for the whole list if a word is neither."""
    values = [None if word == "none" else number(word) for word in words]
    if any(value is None and word != "none" for value, word in zip(values, words)):
        return None
    return values


def layout_figures(text, errors):
    figures = {"corners": {}, "clocks": {}, "checks": {}}
    figures.update({"uncertainty": {}, "latency": {}, "generated": {}})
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
        elif match := EXCEPTIONS_LINE.match(line):
            figures["exceptions"] = int(match.group(1))
        elif (match := UNCERTAINTY_LINE.match(line)) and optional_numbers(match.groups()[1:]) is not None:
            figures["uncertainty"][match.group(1)] = optional_numbers(match.groups()[1:])
        elif (match := LATENCY_LINE.match(line)) and optional_numbers(match.groups()[1:]) is not None:
            figures["latency"][match.group(1)] = optional_numbers(match.groups()[1:])
        elif match := GENERATED_LINE.match(line):
            figures["generated"][match.group(1)] = match.group(2)
        elif match := OVERRIDES_LINE.match(line):
            figures["overrides"] = int(match.group(1))
        else:
            errors.append(f"layout report line not understood: {line}")
    for corner in CORNERS:
        if corner not in figures["corners"]:
            errors.append(f"layout report has no slack at corner {corner}")
    lines = {
        "unrouted": "nets",
        "cells": "cells",
        "constraints": "constraints",
        "lacking": "ports",
        "exceptions": "exceptions",
        "overrides": "clock overrides",
    }
    for key, name in lines.items():
        if key not in figures:
            errors.append(f"layout report has no {name} line")
    if "clk" not in figures["clocks"]:
        errors.append("layout report has no period of clock clk")
    for clock in CLOCKS:
        if clock not in figures["uncertainty"]:
            errors.append(f"layout report has no uncertainty of clock {clock}")
        if clock not in figures["latency"]:
            errors.append(f"layout report has no latency of clock {clock}")
    for check in SETUP_CHECKS:
        if check not in figures["checks"]:
            errors.append(f"layout report has no count of check {check}")
    if figures.get("ports") == 0:
        errors.append("layout report counted no ports")
    return figures


def shown(value):
    return "none" if value is None else f"{value} ps"


def clock_failures(figures, values, follows, failures):
    """Uncertainty below that of the constraints, and SoC clock latency other than its arrival.

    A unit whose ports follow its own tree generates soc_clk from clk with no latency of its own.
    """
    for clock, (setup, hold) in figures["uncertainty"].items():
        for kind, value in (("setup", setup), ("hold", hold)):
            least = values.get(f"{kind}_uncertainty")
            if least is not None and (value is None or value < least):
                failures.append(f"{clock} {kind} uncertainty {shown(value)}, less than {least} ps")
    if figures.get("overrides"):
        failures.append(f"{figures['overrides']} clock uncertainties or latencies on pins or clock pairs")
    arrival = None if follows else values.get("soc_clock_arrival", "unknown")
    for clock, source in (("clk", None), ("soc_clk", arrival)):
        if clock not in figures["latency"]:
            continue
        low, high, network_low, network_high = figures["latency"][clock]
        if low != source or high != source:
            failures.append(f"{clock} source latency {shown(low)} to {shown(high)}, not {shown(source)}")
        if network_low is not None or network_high is not None:
            failures.append(f"{clock} network latency {shown(network_low)} to {shown(network_high)}")
    generated = dict(figures["generated"])
    if follows and generated.pop("soc_clk", None) != FOLLOWING_SOC_CLOCK:
        failures.append(f"soc_clk is not generated from clk as {FOLLOWING_SOC_CLOCK}")
    for clock, definition in generated.items():
        failures.append(f"clock {clock} is generated ({definition})")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--dir", required=True, help="the unit's folder under build/pnr")
    parser.add_argument("--abstract", action="store_true", help="the unit is a block of another unit")
    parser.add_argument("--period-sdc", required=True, help="the constraints that set clock_period")
    parser.add_argument("--soc-clock-follows", action="store_true", help="soc_clk follows the clock tree")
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
    # Its clocks have at least its uncertainty, and the SoC clock has its arrival as source latency.
    names = ("clock_period", "setup_uncertainty", "hold_uncertainty", "soc_clock_arrival")
    values = sdc_values(args.period_sdc, names, errors)
    period = values.get("clock_period")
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
        clock_failures(figures, values, args.soc_clock_follows, failures)
        if figures.get("exceptions"):
            failures.append(f"{figures['exceptions']} timing exceptions")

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
        f"exceptions {figures.get('exceptions')}, "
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
