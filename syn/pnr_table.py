#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
UNIT_LINE = re.compile(r"^(setup_slack|hold_slack) (\w+) (-?\d+\.\d+)$|^unrouted_nets (\d+)$")


class ReportError(Exception):
    pass


def read_json(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return json.loads(path.read_text())


def metric(data, key, path):
    if key not in data:
        raise ReportError(f"{path} has no {key}")
    return data[key]


def read_unit_report(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    slack = {}
    unrouted = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = UNIT_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        if match.group(4) is not None:
            unrouted = int(match.group(4))
        else:
            slack[(match.group(1), match.group(2))] = float(match.group(3))
    for corner in CORNERS:
        for kind in ("setup_slack", "hold_slack"):
            if (kind, corner) not in slack:
                raise ReportError(f"{path} has no {kind} for corner {corner}")
    if unrouted is None:
        raise ReportError(f"{path} has no unrouted_nets")
    return slack, unrouted


def read_unit(pnr_dir, unit):
    base = f"{PLATFORM}/ery_{unit}/base"
    logs = pnr_dir / unit / "logs" / base
    finish_path = logs / "6_report.json"
    route_path = logs / "5_2_route.json"
    finish = read_json(finish_path)
    route = read_json(route_path)
    slack, unrouted = read_unit_report(pnr_dir / unit / "reports" / base / "6_unit.rpt")
    row = {
        "unit": unit,
        "cells": metric(finish, "finish__design__instance__count__stdcell", finish_path),
        "macros": metric(finish, "finish__design__instance__count__macros", finish_path),
        "area": metric(finish, "finish__design__instance__area", finish_path),
        "util": metric(finish, "finish__design__instance__utilization", finish_path),
        "drc": metric(route, "detailedroute__route__drc_errors", route_path),
        "unrouted": unrouted,
        "equivalent": (pnr_dir / unit / "eq" / "passed").is_file(),
    }
    for corner in CORNERS:
        row[f"setup_{corner}"] = slack[("setup_slack", corner)]
        row[f"hold_{corner}"] = slack[("hold_slack", corner)]
    return row


def failures(row):
    found = []
    if row["drc"] != 0:
        found.append(f"{row['drc']} router DRC violations")
    if row["unrouted"] != 0:
        found.append(f"{row['unrouted']} unrouted nets")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if row[f"{kind}_{corner}"] < 0:
                found.append(f"negative {kind} slack at {corner}")
    if not row["equivalent"]:
        found.append("no equivalence pass")
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("pnr_dir", type=Path)
    parser.add_argument("--units", required=True, help="unit names, separated by spaces")
    args = parser.parse_args()

    rows = []
    errors = []
    for unit in args.units.split():
        try:
            rows.append(read_unit(args.pnr_dir, unit))
        except (ReportError, json.JSONDecodeError) as error:
            errors.append(f"{unit}: {error}")

    header = ["unit", "cells", "macros", "area um2", "util"]
    header += [f"{kind} {corner}" for corner in CORNERS for kind in ("setup", "hold")]
    header += ["drc", "unrouted", "equivalent"]
    lines = [header]
    for row in rows:
        line = [row["unit"], str(row["cells"]), str(row["macros"]), f"{row['area']:.0f}",
                f"{row['util']:.2f}"]
        line += [f"{row[f'{kind}_{corner}']:.3f}" for corner in CORNERS for kind in ("setup", "hold")]
        line += [str(row["drc"]), str(row["unrouted"]), "yes" if row["equivalent"] else "no"]
        lines.append(line)
    widths = [max(len(line[i]) for line in lines) for i in range(len(header))]
    for line in lines:
        print("  ".join(cell.rjust(width) for cell, width in zip(line, widths)))

    for row in rows:
        for failure in failures(row):
            errors.append(f"{row['unit']}: {failure}")
    for error in errors:
        print(f"FAIL {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
