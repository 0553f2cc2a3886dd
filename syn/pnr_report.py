#!/usr/bin/env python3
# Layout figures of every partition
import argparse
import json
import re
import sys
from pathlib import Path

CORNER_LINE = re.compile(r"^corner (\S+) (setup|hold) worst_slack (\S+) tns (\S+)$")
UNROUTED_LINE = re.compile(r"^unrouted_nets (\d+)$")


def read_json(path):
    if not path.is_file():
        raise ValueError(f"missing {path}")
    return json.loads(path.read_text())


def metric(data, key, path):
    if key not in data:
        raise ValueError(f"{path} has no {key}")
    return float(data[key])


def read_part(folder):
    logs = list(folder.glob("logs/asap7/*/base"))
    reports = list(folder.glob("reports/asap7/*/base"))
    if len(logs) != 1 or len(reports) != 1:
        raise ValueError(f"no flow output in {folder}")
    logs, reports = logs[0], reports[0]

    # Read area and routing metrics of the flow
    finish_path = logs / "6_report.json"
    finish = read_json(finish_path)
    route_path = logs / "5_2_route.json"
    route = read_json(route_path)
    figures = {
        "cells": int(metric(finish, "finish__design__instance__count__stdcell", finish_path)),
        "area": metric(finish, "finish__design__instance__area__stdcell", finish_path),
        "util": 100.0 * metric(finish, "finish__design__instance__utilization", finish_path),
        "drc": int(metric(route, "detailedroute__route__drc_errors", route_path)),
    }

    # Read the per-corner figures, every line accounted for
    corner_path = reports / "6_corners.rpt"
    if not corner_path.is_file():
        raise ValueError(f"missing {corner_path}")
    corners = {}
    for line in corner_path.read_text().splitlines():
        if not line.strip():
            continue
        match = CORNER_LINE.match(line)
        if match:
            corners[(match[1], match[2])] = (float(match[3]), float(match[4]))
            continue
        match = UNROUTED_LINE.match(line)
        if match:
            figures["unrouted"] = int(match[1])
            continue
        raise ValueError(f"{corner_path}: unparsed line '{line}'")
    for key in [("WC", "setup"), ("BC", "setup"), ("WC", "hold"), ("BC", "hold")]:
        if key not in corners:
            raise ValueError(f"{corner_path} has no {key[1]} figure for corner {key[0]}")
    if "unrouted" not in figures:
        raise ValueError(f"{corner_path} has no unrouted net count")
    figures["setup_wc"], figures["tns_wc"] = corners[("WC", "setup")]
    figures["setup_bc"] = corners[("BC", "setup")][0]
    figures["hold_wc"] = corners[("WC", "hold")][0]
    figures["hold_bc"], figures["hold_tns_bc"] = corners[("BC", "hold")]
    return figures


def main():
    parser = argparse.ArgumentParser(description="Check the layout figures of the partitions")
    parser.add_argument("--variant", required=True)
    parser.add_argument("--dir", required=True, help="folder holding one flow folder per partition")
    parser.add_argument("parts", nargs="+")
    args = parser.parse_args()

    print(f"pnr: figures of the {args.variant} partitions (ps, um2)")
    print(f"{'partition':18} {'cells':>7} {'area':>9} {'util%':>6} {'setup WC':>9} {'TNS WC':>9} "
          f"{'setup BC':>9} {'hold WC':>8} {'hold BC':>8} {'unrouted':>8} {'DRC':>5}  result")
    failed = 0
    for part in args.parts:
        try:
            f = read_part(Path(args.dir) / part)
        except (ValueError, json.JSONDecodeError) as error:
            print(f"{part:18} FAIL {error}")
            failed += 1
            continue
        clean = (min(f["setup_wc"], f["setup_bc"], f["hold_wc"], f["hold_bc"]) >= 0.0
                 and f["unrouted"] == 0 and f["drc"] == 0)
        failed += 0 if clean else 1
        print(f"{part:18} {f['cells']:7d} {f['area']:9.1f} {f['util']:6.1f} {f['setup_wc']:9.1f} "
              f"{f['tns_wc']:9.1f} {f['setup_bc']:9.1f} {f['hold_wc']:8.1f} {f['hold_bc']:8.1f} "
              f"{f['unrouted']:8d} {f['drc']:5d}  {'PASS' if clean else 'FAIL'}")
    print(f"pnr: {len(args.parts) - failed} of {len(args.parts)} partitions clean")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
