#!/usr/bin/env python3
"""Check a unit's layout reports and print the table of all checked units."""

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
SECTIONS = ("design", "timing", "internal", "end")
ASYNC_CHECKS = ("recovery", "removal")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    fields = {}
    sections = []
    patterns = [
        ("design", r"design (\w+)", "design"),
        ("design", r"(cells|macros|unrouted_nets) (\d+)", "count"),
        ("design", r"area_um2 (-?[\d.]+)", "area"),
        ("timing", r"(setup|hold)_(slack|tns)_ps (\w+) (-?[\d.]+)", "timing"),
        ("timing", r"(async_pins|recovery_checks|removal_checks) (\d+)", "count"),
        ("timing", r"(recovery|removal)_slack_ps (\w+) (-?[\d.]+|none)", "async"),
        ("internal", r"(setup|hold|recovery|removal)_slack_ps (\w+) (-?[\d.]+|none)", "internal"),
    ]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            match = re.fullmatch(r"section (\w+)", line)
            if match:
                sections.append(match.group(1))
                continue
            current = sections[-1] if sections else None
            for section, pattern, kind in patterns:
                match = re.fullmatch(pattern, line) if section == current else None
                if match:
                    break
            else:
                raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
            if kind == "design":
                fields["design"] = match.group(1)
            elif kind == "count":
                fields[match.group(1)] = int(match.group(2))
            elif kind == "area":
                fields["area"] = float(match.group(1))
            elif kind in ("async", "internal"):
                check, corner, value = match.groups()
                name = f"internal_{check}_{corner}" if kind == "internal" else f"{check}_slack_{corner}"
                fields[name] = None if value == "none" else float(value)
            else:
                check, figure, corner, value = match.groups()
                fields[f"{check}_{figure}_{corner}"] = float(value)
    if tuple(sections) != SECTIONS:
        raise ReportError(f"{path}: sections {sections}, expected {list(SECTIONS)}")
    needed = ["design", "cells", "macros", "unrouted_nets", "area"]
    needed += [f"{c}_{f}_{k}" for c in ("setup", "hold") for f in ("slack", "tns") for k in CORNERS]
    needed += ["async_pins", "recovery_checks", "removal_checks"]
    needed += [f"{c}_slack_{k}" for c in ASYNC_CHECKS for k in CORNERS]
    needed += [f"internal_{c}_{k}" for c in ("setup", "hold") + ASYNC_CHECKS for k in CORNERS]
    missing = [name for name in needed if name not in fields]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return fields


def async_misses(fields):
    """Recovery and removal: every set and clear pin timed, and no negative slack.

    A unit without such pins reads none. A figure of none where pins exist, or
    fewer checks than pins, means a reset that the timer did not time."""
    untimed = []
    misses = []
    pins = fields["async_pins"]
    for check in ASYNC_CHECKS:
        count = fields[f"{check}_checks"]
        if count != pins:
            untimed.append(f"{check} checks on {count} of {pins} set and clear pins")
        for corner in CORNERS:
            slack = fields[f"{check}_slack_{corner}"]
            if pins and slack is None:
                untimed.append(f"no {check} path at {corner} on {pins} set and clear pins")
            elif not pins and slack is not None:
                untimed.append(f"{check} slack at {corner} without a set or clear pin")
            elif slack is not None and slack < 0:
                misses.append(f"{check} slack {slack} ps at {corner}")
    return untimed, misses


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
    untimed, async_slack = async_misses(fields)
    misses += untimed + async_slack
    internal = [fields[f"internal_{c}_{k}"] for c in ("setup", "hold") + ASYNC_CHECKS for k in CORNERS]
    if misses and not fields["unrouted_nets"] and not fields["drc"] and not untimed and \
            all(value is None or value >= 0 for value in internal):
        misses.append("between registers every path meets, so only port paths miss")
    fields["verdict"] = "FAIL: " + "; ".join(misses) if misses else "PASS"
    with open(args.out, "w") as handle:
        json.dump(fields, handle, indent=1)
        handle.write("\n")
    print(f"{args.unit}: {fields['verdict']}")
    return 0 if not misses else 1


def slack_text(value):
    return "none" if value is None else f"{value:.1f}"


def table(paths):
    head = ["Unit", "Cells", "Macros", "Area (um2)", "Setup WC (ps)", "Hold WC (ps)",
            "Setup BC (ps)", "Hold BC (ps)", "Recovery WC (ps)", "Removal WC (ps)",
            "Recovery BC (ps)", "Removal BC (ps)", "DRC", "Target", "RTL", "Result"]
    rows = []
    for path in paths:
        with open(path) as handle:
            row = json.load(handle)
        figures = [f"{check}_slack_{corner}" for corner in CORNERS for check in ("setup", "hold")]
        figures += [f"{check}_slack_{corner}" for corner in CORNERS for check in ASYNC_CHECKS]
        missing = [name for name in figures if name not in row]
        if missing:
            rows.append([row.get("unit", path)] + [""] * (len(head) - 2)
                        + [f"FAIL: {path} has no {', '.join(missing)}"])
            continue
        rows.append([row["unit"], f"{row['cells']:,}", str(row["macros"]), f"{row['area']:,.0f}"]
                    + [slack_text(row[name]) for name in figures]
                    + [str(row["drc"]), f"make pnr-{row['unit']}", row["commit"], row["verdict"]])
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
