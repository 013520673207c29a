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


def cover_name(keys):
    """Name of a cover point below the checker instance that holds it."""
    parts = keys.get("h", "").split(".")
    checkers = [i for i, part in enumerate(parts) if part.startswith("u_")]
    if checkers:
        parts = parts[checkers[-1] + 1 :]
    return ".".join(parts) or keys.get("o", "")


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
        if keys["t"] in ("user", "covergroup"):
            point = (keys["f"], keys["l"], "", keys["t"], cover_name(keys))
        else:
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


def read_exclusions(path):
    """Rows of file, text and reason, and the cover points known not to be hit."""
    rows = []
    unhit = {}
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 3 or not all(fields):
            raise ValueError(f"{path}:{number}: expected 'file | text | reason'")
        if fields[0] == "cover":
            unhit[fields[1]] = fields[2]
        else:
            rows.append((fields[0], fields[1], number))
    return rows, unhit


def excluded_lines(root, path, fragment):
    """Lines of each RTL file under the path that hold the text, or the body of a named function."""
    if path.endswith("/"):
        files = sorted((root / path).rglob("*.sv"))
        return {str(file.relative_to(root)): lines_in(file, fragment) for file in files}
    return {path: lines_in(root / path, fragment)}


def lines_in(file, fragment):
    lines = file.read_text().splitlines()
    covered = set()
    inside = False
    for number, text in enumerate(lines, 1):
        if fragment.startswith("function ") and fragment in text:
            inside = True
        if inside or fragment in text:
            covered.add(number)
        if inside and "endfunction" in text:
            inside = False
    return covered


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "    -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--merged", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--xfail", action="append", default=[])
    parser.add_argument("--exclusions")
    parser.add_argument("--minimum", type=float, default=0.0)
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

    rows, unhit = [], {}
    if args.exclusions:
        try:
            rows, unhit = read_exclusions(args.exclusions)
        except (OSError, ValueError) as error:
            print(f"error: {error}")
            return 1
    used = set()
    root = pathlib.Path(__file__).resolve().parent.parent
    row_lines = {}
    for path, fragment, number in rows:
        try:
            row_lines[number] = excluded_lines(root, path, fragment)
        except OSError as error:
            print(f"error: exclusion on line {number}: {error}")
            return 1

    totals = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    covers = {}
    excluded = 0
    for (source, line, _, kind, name), count in points.items():
        unit = unit_of(source)
        if kind in ("user", "covergroup") and "rtl/sva/" in source:
            label = f"{pathlib.PurePosixPath(source).stem}.{name}"
            covers[label] = max(covers.get(label, 0), count)
            continue
        if unit is None:
            continue
        if kind not in ("line", "branch"):
            continue
        matched = False
        parts = pathlib.PurePosixPath(source).parts
        relative = "/".join(parts[parts.index("rtl") :])
        for _, _, number in rows:
            if int(line) in row_lines[number].get(relative, ()):
                used.add(number)
                matched = True
                break
        if matched:
            excluded += 1
            continue
        totals[unit][kind][1] += 1
        if count > 0:
            totals[unit][kind][0] += 1

    status = 0
    for path, fragment, number in rows:
        if number not in used:
            print(f"error: exclusion on line {number} ({path}: {fragment}) matches no point")
            status = 1

    if not totals:
        print("error: the coverage data holds no RTL points")
        return 1
    # Every unit folder must be measured. The top folder holds only instances and wiring, which
    # Verilator gives no points.
    for folder in sorted((root / "rtl").iterdir()):
        if folder.is_dir() and folder.name not in ("sva", "lint", "top") and folder.name not in totals:
            print(f"error: no coverage data for unit {folder.name}")
            status = 1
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
    print(f"{excluded} points excluded by {len(rows)} exclusions")
    for kind, (hit, total) in overall.items():
        if total and 100.0 * hit / total < args.minimum:
            print(f"error: {kind} coverage {100.0 * hit / total:.1f}% is below {args.minimum:g}%")
            status = 1

    # Every cover point must be hit. One known to be missed is reported with its reason, and
    # fails the run once it is hit, until its line is removed.
    if not covers:
        print("error: the coverage data holds no cover points")
        status = 1
    print(f"cover points hit: {sum(1 for count in covers.values() if count)} of {len(covers)}")
    for label in sorted(covers):
        if covers[label] == 0 and label in unhit:
            print(f"not hit (known): {label}: {unhit[label]}")
        elif covers[label] == 0:
            print(f"error: cover point {label} not hit")
            status = 1
        elif label in unhit:
            print(f"error: cover point {label} is hit but listed as not hit")
            status = 1
    for label in sorted(set(unhit) - set(covers)):
        print(f"error: cover point {label} is listed but not in the coverage data")
        status = 1
    return 1 if missing or status else 0


if __name__ == "__main__":
    sys.exit(main())
