#!/usr/bin/env python3
"""Judge the logs of a test run and print the summary."""

import argparse
import pathlib
import sys
import time


def read_list(path):
    """Lines of a list file as (name, rest), without blank lines and comments."""
    entries = []
    for line in pathlib.Path(path).read_text().splitlines():
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        name, _, rest = text.partition(" ")
        entries.append((name, rest.strip()))
    return entries


def judge(name, folder):
    """Return (passed, note) for one test."""
    log = folder / f"{name}.log"
    code = folder / f"{name}.rc"
    if not log.exists():
        return False, "no log"
    if not code.exists():
        return False, "no exit code"
    status = code.read_text().strip()
    if status == "124":
        return False, "timed out"
    if status != "0":
        return False, f"exit code {status}"
    lines = [line.strip() for line in log.read_text(errors="replace").splitlines()]
    if f"TEST PASSED {name}" not in lines:
        return False, "no pass line"
    return True, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", required=True)
    parser.add_argument("--xfail", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--start-ns", type=int, required=True)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    folder = pathlib.Path(args.dir)
    known = dict(read_list(args.xfail))
    registered = {name for name, _ in read_list(args.tests)}

    passed = 0
    failed = 0
    known_failures = []
    for name in args.names:
        ok, note = judge(name, folder)
        run_ms = folder / f"{name}.ms"
        seconds = int(run_ms.read_text()) / 1000 if run_ms.exists() else 0.0
        if ok and name in known:
            verdict = "XPASS"
            note = "passes but is listed in the known failures"
            failed += 1
        elif ok:
            verdict = "PASS"
            passed += 1
        elif name in known:
            verdict = "XFAIL"
            note = f"{note}; {known[name]}"
            known_failures.append(name)
        else:
            verdict = "FAIL"
            failed += 1
        line = f"{verdict:6} {name:32} {seconds:7.1f} s"
        if note:
            line += f"  {note}"
        print(line)

    for name in sorted(set(known) - registered):
        print(f"note: {name} is listed in the known failures but not registered")

    if not args.names:
        print("error: no test was selected")
        failed += 1

    wall = (time.time_ns() - args.start_ns) / 1e9
    print(f"{passed} passed, {failed} failed")
    listed = ", ".join(known_failures) if known_failures else "none"
    print(f"known failures: {listed}; wall time {wall:.1f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
