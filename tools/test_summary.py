#!/usr/bin/env python3
"""Judge the logs of a test run and print the summary."""

import argparse
import pathlib
import sys
import time

# Exit codes of a run that did not end by itself: the time limit, and a signal (128 + number)
TIMED_OUT = 124
SIGNALLED = 128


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
    """Return (result, note), where result is pass, fail or broken.

    A broken run has no verdict of its own (no log, no exit code, a time-out or a crash), so it
    fails even when the test is a known failure.
    """
    log = folder / f"{name}.log"
    code = folder / f"{name}.rc"
    if not log.exists():
        return "broken", "no log"
    if not code.exists():
        return "broken", "no exit code"
    status = code.read_text().strip()
    if not status.isdigit():
        return "broken", f"unreadable exit code {status!r}"
    if int(status) == TIMED_OUT:
        return "broken", "timed out"
    if int(status) > SIGNALLED:
        return "broken", f"ended by signal {int(status) - SIGNALLED}"
    if int(status) != 0:
        return "fail", f"exit code {status}"
    lines = [line.strip() for line in log.read_text(errors="replace").splitlines()]
    if f"TEST PASSED {name}" not in lines:
        return "fail", "no pass line"
    return "pass", ""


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

    # LIST ERRORS
    errors = []
    for name, reason in read_list(args.xfail):
        if name not in registered:
            errors.append(f"{name} is listed in the known failures but not registered")
        if not reason:
            errors.append(f"{name} is listed in the known failures without a reason")
    if not args.names:
        errors.append("no test was selected")

    # VERDICTS
    passed = []
    failed = []
    unexpected = []
    known_failures = []
    for name in args.names:
        result, note = judge(name, folder)
        run_ms = folder / f"{name}.ms"
        seconds = int(run_ms.read_text()) / 1000 if run_ms.exists() else 0.0
        if result == "pass" and name in known:
            verdict = "XPASS"
            note = f"passed, but is listed as a known failure: {known[name]}"
            unexpected.append(name)
        elif result == "pass":
            verdict = "PASS"
            passed.append(name)
        elif result == "fail" and name in known:
            verdict = "XFAIL"
            note = f"{note}; {known[name]}"
            known_failures.append(name)
        else:
            verdict = "FAIL"
            if name in known:
                note = f"{note}; a known failure, but the run reached no verdict"
            failed.append(name)
        line = f"{verdict:6} {name:32} {seconds:7.1f} s"
        if note:
            line += f"  {note}"
        print(line)

    # SUMMARY
    for error in errors:
        print(f"error: {error}")
    if failed:
        print(f"failed: {', '.join(failed)}")
    if unexpected:
        print(f"unexpected passes: {', '.join(unexpected)}")
        print("An unexpected pass fails the run until its known-failure line is removed or its test is changed.")
    wall = (time.time_ns() - args.start_ns) / 1e9
    counts = f"{len(passed)} passed, {len(failed) + len(unexpected)} failed"
    if unexpected:
        counts += f" ({len(unexpected)} of them unexpected passes)"
    print(counts)
    listed = ", ".join(known_failures) if known_failures else "none"
    print(f"known failures: {listed}; wall time {wall:.1f} s")
    return 1 if failed or unexpected or errors else 0


if __name__ == "__main__":
    sys.exit(main())
