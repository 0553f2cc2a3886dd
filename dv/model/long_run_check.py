#!/usr/bin/env python3
"""Droop model and raise counts of the long run."""

import re
import subprocess
import sys
from pathlib import Path

import post
from droop_model import DROOP_LATENCY, WARN_LATENCY

HERE = Path(__file__).resolve().parent
REQUIRED = re.compile(r"MARK \d+ (\d+) droops and at least (\d+) warnings over (\d+) cycles")
COUNTS = re.compile(
    r"warning trips: (\d+) raised the level in force, (\d+) raised none; "
    r"droop crossings: (\d+) raised the level in force, (\d+) raised none; "
    r"(\d+) warning raises checked at (\d+) cycles and (\d+) droop raises at (\d+)")


def required(path):
    """Droops and warnings that must raise the level in force, from the test's MARK line."""
    for line in open(path, errors="replace"):
        match = REQUIRED.match(line)
        if match:
            return int(match.group(1)), int(match.group(2))
    raise SystemExit("bench.log has no line with the required droops and warnings")


def main():
    args = post.arguments(__doc__)
    droops, warnings = required(post.bench_log(args))

    # Run the droop model and keep its output
    print(f"long run: droop model on {args.case_dir}", flush=True)
    command = [sys.executable, str(HERE / "droop_model.py"), "--variant", args.variant,
               "--seed", str(args.seed), "--case-dir", args.case_dir, "--test", args.test]
    lines = []
    with subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True) as model:
        for line in model.stdout:
            print(line, end="", flush=True)
            lines.append(line)
    failures = []
    if model.returncode != 0:
        failures.append(f"droop model exited {model.returncode}")

    # Count only the events that raised the level in force
    found = COUNTS.findall("".join(lines))
    if len(found) != 1:
        failures.append(f"droop model printed {len(found)} lines of warning and droop counts, expected 1")
    else:
        warn_raised, warn_none, droop_raised, droop_none, warn_timed, warn_lat, droop_timed, droop_lat = (
            int(x) for x in found[0])
        print(f"long run: {warn_raised} warning trips raised the level in force ({warn_none} raised none), "
              f"{droop_raised} droop crossings raised it ({droop_none} raised none), "
              f"{warn_timed} and {droop_timed} raises timed at the ports, "
              f"at least {warnings} warning and {droops} droop raises required", flush=True)
        if warn_lat != WARN_LATENCY or droop_lat != DROOP_LATENCY:
            failures.append(f"latencies checked were {warn_lat} and {droop_lat}, "
                            f"expected {WARN_LATENCY} and {DROOP_LATENCY}")
        if warn_raised < warnings:
            failures.append(f"{warn_raised} warning trips raised the level, fewer than the {warnings} required")
        if droop_raised < droops:
            failures.append(f"{droop_raised} droop crossings raised the level, fewer than the {droops} required")
        if warn_timed < warnings or droop_timed < droops:
            failures.append(f"{warn_timed} warning and {droop_timed} droop raises timed at the ports, "
                            "fewer than required")
    for text in failures:
        print(f"  FAILED {text}", flush=True)
    return post.verdict("long run", failures)


if __name__ == "__main__":
    sys.exit(main())
