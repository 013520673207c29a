#!/usr/bin/env python3
"""Print line and branch coverage per RTL unit from merged Verilator coverage data."""

import argparse
import collections
import pathlib
import re
import sys

POINT = re.compile(r"^C '(?P<keys>[^']*)' (?P<count>\d+)$")

# Checkers and macro models are not design logic.
EXCLUDED = ("rtl/sva/", "rtl/common/macros/")


def parse_keys(text):
    """Key and value pairs of one point, written as \\x01key\\x02value."""
    keys = {}
    for field in text.split("\x01")[1:]:
        key, sep, value = field.partition("\x02")
        if not sep:
            raise ValueError(f"field without a value: {field!r}")
        keys[key] = value
    return keys


def read_points(path):
    """Map (file, line, column, type, kind) to its largest count over all instances."""
    points = {}
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: unparsed line")
        keys = parse_keys(match["keys"])
        for key in ("f", "l", "t"):
            if key not in keys:
                raise ValueError(f"{path}:{number}: point without '{key}'")
        point = (keys["f"], keys["l"], keys.get("n", ""), keys["t"], keys.get("o", ""))
        points[point] = max(points.get(point, 0), int(match["count"]))
    return points


def unit_of(source):
    """Unit folder of an RTL file, or None for files outside the design."""
    parts = pathlib.PurePosixPath(source).parts
    if "rtl" not in parts:
        return None
    path = "/".join(parts[parts.index("rtl") :])
    if path.startswith(EXCLUDED) or len(parts) - parts.index("rtl") < 3:
        return None
    return parts[parts.index("rtl") + 1]


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--xfail", action="append", default=[])
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    # A known failure stops before it writes its data, so it is named and left out.
    known = set()
    for path in args.xfail:
        for line in pathlib.Path(path).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                known.add(line.split()[0])
    missing = []
    for name in args.names:
        if (pathlib.Path(args.dir) / f"{name}.dat").is_file():
            continue
        if name in known:
            print(f"note: {name} is a known failure and wrote no coverage data")
        else:
            print(f"error: {name} wrote no coverage data")
            missing.append(name)

    merged = pathlib.Path(args.merged)
    if not merged.is_file():
        print(f"error: no merged coverage file {merged}")
        return 1
    try:
        points = read_points(merged)
    except ValueError as error:
        print(f"error: {error}")
        return 1

    totals = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (source, _, _, kind, _), count in points.items():
        unit = unit_of(source)
        if unit is None:
            continue
        if kind not in ("line", "branch"):
            continue
        totals[unit][kind][1] += 1
        if count > 0:
            totals[unit][kind][0] += 1

    if not totals:
        print("error: the coverage data holds no RTL points")
        return 1
    if not any(unit["branch"][1] for unit in totals.values()):
        print("error: the coverage data holds no branch points")
        return 1

    print(f"{'Unit':10} {'Lines':>13} {'Line':>6} {'Branches':>13} {'Branch':>6}")
    overall = {"line": [0, 0], "branch": [0, 0]}
    for unit in sorted(totals):
        line_hit, line_all = totals[unit]["line"]
        branch_hit, branch_all = totals[unit]["branch"]
        for kind in overall:
            overall[kind][0] += totals[unit][kind][0]
            overall[kind][1] += totals[unit][kind][1]
        print(f"{unit:10} {line_hit:6}/{line_all:<6} {percent(line_hit, line_all)} "
              f"{branch_hit:6}/{branch_all:<6} {percent(branch_hit, branch_all)}")
    line_hit, line_all = overall["line"]
    branch_hit, branch_all = overall["branch"]
    print(f"{'all':10} {line_hit:6}/{line_all:<6} {percent(line_hit, line_all)} "
          f"{branch_hit:6}/{branch_all:<6} {percent(branch_hit, branch_all)}")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
