#!/usr/bin/env python3
"""Check a unit's layout reports and print the table of all checked units."""

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
SECTIONS = ("design", "timing", "internal", "end")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    fields = {}
    sections = []
    patterns = [
        (r"section (\w+)", "section"),
        (r"design (\w+)", "design"),
        (r"(cells|macros|unrouted_nets) (\d+)", "count"),
        (r"area_um2 (-?[\d.]+)", "area"),
        (r"(setup|hold)_(slack|tns)_ps (\w+) (-?[\d.]+)", "timing"),
        (r"(setup|hold)_slack_ps (\w+) (-?[\d.]+|none)", "internal"),
    ]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            in_internal = bool(sections) and sections[-1] == "internal"
            for pattern, kind in patterns:
                if in_internal and kind == "timing" or not in_internal and kind == "internal":
                    continue
                match = re.fullmatch(pattern, line)
                if match:
                    break
            else:
                raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
            if kind == "section":
                sections.append(match.group(1))
            elif kind == "design":
                fields["design"] = match.group(1)
            elif kind == "count":
                fields[match.group(1)] = int(match.group(2))
            elif kind == "area":
                fields["area"] = float(match.group(1))
            elif kind == "internal":
                check, corner, value = match.groups()
                fields[f"internal_{check}_{corner}"] = None if value == "none" else float(value)
            else:
                check, figure, corner, value = match.groups()
                fields[f"{check}_{figure}_{corner}"] = float(value)
    if tuple(sections) != SECTIONS:
        raise ReportError(f"{path}: sections {sections}, expected {list(SECTIONS)}")
    needed = ["design", "cells", "macros", "unrouted_nets", "area"]
    needed += [f"{c}_{f}_{k}" for c in ("setup", "hold") for f in ("slack", "tns") for k in CORNERS]
    needed += [f"internal_{c}_{k}" for c in ("setup", "hold") for k in CORNERS]
    missing = [name for name in needed if name not in fields]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return fields


def read_drc(logs):
    path = os.path.join(logs, "5_2_route.json")
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    with open(path) as handle:
        metrics = json.load(handle)
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return int(metrics[key])


def check_unit(args):
    fields = read_signoff(os.path.join(args.reports, "bz_signoff.rpt"))
    fields["drc"] = read_drc(args.logs)
    fields["unit"] = args.unit
    with open(args.commit) as handle:
        fields["commit"] = handle.read().strip()[:10]
    misses = []
    if fields["unrouted_nets"]:
        misses.append(f"{fields['unrouted_nets']} unrouted nets")
    if fields["drc"]:
        misses.append(f"{fields['drc']} router DRC violations")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if fields[f"{check}_slack_{corner}"] < 0:
                misses.append(f"{check} slack {fields[f'{check}_slack_{corner}']} ps at {corner}")
    internal = [fields[f"internal_{c}_{k}"] for c in ("setup", "hold") for k in CORNERS]
    if misses and not fields["unrouted_nets"] and not fields["drc"] and \
            all(value is None or value >= 0 for value in internal):
        misses.append("between registers every path meets, so only port paths miss")
    fields["verdict"] = "FAIL: " + "; ".join(misses) if misses else "PASS"
    with open(args.out, "w") as handle:
        json.dump(fields, handle, indent=1)
        handle.write("\n")
    print(f"{args.unit}: {fields['verdict']}")
    return 0 if not misses else 1


def table(paths):
    head = ["Unit", "Cells", "Macros", "Area (um2)", "Setup WC (ps)", "Hold WC (ps)",
            "Setup BC (ps)", "Hold BC (ps)", "DRC", "Target", "RTL", "Result"]
    rows = []
    for path in paths:
        with open(path) as handle:
            row = json.load(handle)
        rows.append([row["unit"], f"{row['cells']:,}", str(row["macros"]), f"{row['area']:,.0f}",
                     f"{row['setup_slack_WC']:.1f}", f"{row['hold_slack_WC']:.1f}",
                     f"{row['setup_slack_BC']:.1f}", f"{row['hold_slack_BC']:.1f}",
                     str(row["drc"]), f"make pnr-{row['unit']}", row["commit"], row["verdict"]])
    print("| " + " | ".join(head) + " |")
    print("|" + "---|" * len(head))
    for row in rows:
        print("| " + " | ".join(row) + " |")
    return 0 if rows and all(row[-1] == "PASS" for row in rows) else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit")
    parser.add_argument("--reports")
    parser.add_argument("--logs")
    parser.add_argument("--commit")
    parser.add_argument("--out")
    parser.add_argument("--table", nargs="*")
    args = parser.parse_args()
    if args.table is not None:
        return table(args.table)
    try:
        return check_unit(args)
    except (ReportError, OSError, ValueError) as error:
        print(f"{args.unit}: FAIL: {error}")
        return 1


if __name__ == "__main__":
    sys.exit(main())
