"""Judge the layout of one unit from the reports of its flow run and its equivalence check."""

import argparse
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
DRC_LINE = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
VERDICT_LINE = re.compile(r"Verdict: (\S+) \(exit (\d+)\)")


def read(path, errors):
    if not os.path.isfile(path):
        errors.append(f"no file {path}")
        return None
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def layout_figures(text, errors):
    figures = {"corners": {}}
    for line in text.splitlines():
        if not line.startswith("layout "):
            continue
        if match := CORNER_LINE.match(line):
            figures["corners"][match.group(1)] = (float(match.group(2)), float(match.group(3)))
        elif match := NETS_LINE.match(line):
            figures["nets"] = int(match.group(1))
            figures["unrouted"] = int(match.group(2))
        elif match := CELLS_LINE.match(line):
            figures["cells"] = int(match.group(1))
            figures["area"] = float(match.group(2))
            figures["die"] = float(match.group(3))
        else:
            errors.append(f"layout report line not understood: {line}")
    for corner in CORNERS:
        if corner not in figures["corners"]:
            errors.append(f"layout report has no slack at corner {corner}")
    for key in ("unrouted", "cells"):
        if key not in figures:
            errors.append(f"layout report has no {key} line")
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--dir", required=True, help="the unit's folder under build/pnr")
    parser.add_argument("--abstract", action="store_true", help="the unit is a block of another unit")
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
    summary = (
        f"{args.unit} {verdict_word} {slack} ps, DRC {drc_count}, unrouted {figures.get('unrouted')}, "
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
