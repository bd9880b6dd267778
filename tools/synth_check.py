#!/usr/bin/env python3
"""Check a gatesyn run of tools/synth.tcl and print its data-pin setup figures."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

SUMMARY_KEYS = ("endpoints", "timed", "worst_slack", "failing")
VIOLATOR = re.compile(
    r"^Endpoint (?P<end>\S+), slack (?P<slack>-?\d+(?:\.\d+)?)(?:, from (?P<start>\S+))?$"
)
NO_PATH = "no path is found"
PATH_SLACK = re.compile(r"^\s*(?P<slack>-?\d+(?:\.\d+)?)\s+slack \((?:met|violated)\)\s*$")
SLACK_TOLERANCE = 0.001


class CheckError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise CheckError(f"{path}: missing")
    return path.read_text().splitlines()


def check_log(log):
    """Refuse SDC lines the reader did not run; note a relaxed clock."""
    sdc_failures = []
    relaxed = []
    for line in read_lines(log):
        if "[SDC-002]" in line:
            sdc_failures.append(line)
        elif "[FLOW-042]" in line:
            relaxed.append(line)
    for line in relaxed:
        print(f"note: the clock was out of reach and relaxed during synthesis: {line}")
    if sdc_failures:
        for line in sdc_failures:
            print(line)
        raise CheckError(f"{log}: {len(sdc_failures)} SDC line(s) were not run")


def read_summary(path):
    values = {}
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip():
            continue
        words = line.split()
        if len(words) != 2 or words[0] not in SUMMARY_KEYS or words[0] in values:
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
        try:
            values[words[0]] = float(words[1]) if words[0] == "worst_slack" else int(words[1])
        except ValueError as error:
            raise CheckError(f"{path}:{number}: cannot parse '{line}'") from error
    missing = [key for key in SUMMARY_KEYS if key not in values]
    if missing:
        raise CheckError(f"{path}: missing {', '.join(missing)}")
    if values["timed"] == 0:
        raise CheckError(f"{path}: no data pin is timed")
    return values


def read_violators(path):
    lines = [line for line in read_lines(path) if line.strip()]
    if not lines:
        raise CheckError(f"{path}: empty")
    if lines == [NO_PATH]:
        return []
    violators = []
    for number, line in enumerate(lines, 1):
        match = VIOLATOR.match(line)
        if not match:
            raise CheckError(f"{path}:{number}: cannot parse '{line}'")
        violators.append((float(match["slack"]), match["end"], match["start"] or ""))
    return violators


def read_worst_path(path):
    slacks = []
    for line in read_lines(path):
        match = PATH_SLACK.match(line)
        if match:
            slacks.append(float(match["slack"]))
    if len(slacks) != 1:
        raise CheckError(f"{path}: expected one slack line, found {len(slacks)}")
    return slacks[0]


def group_of(name):
    head = re.split(r"[./]", name, maxsplit=1)[0]
    return head if head.startswith("u_") else "(top)"


def is_port(name):
    return "/" not in name


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=Path, help="folder of the synthesis run")
    parser.add_argument("--log", type=Path, required=True)
    parser.add_argument("--name", required=True)
    parser.add_argument("--worst", type=int, default=10, help="endpoints to list")
    args = parser.parse_args()

    try:
        check_log(args.log)
        summary = read_summary(args.out / "data_setup.rpt")
        violators = read_violators(args.out / "data_violators.rpt")
        worst_path = read_worst_path(args.out / "data_worst_path.rpt")
        failing = [entry for entry in violators if entry[0] < 0]
        if len(failing) != summary["failing"]:
            raise CheckError(
                f"data_violators.rpt lists {len(failing)} failing endpoints, "
                f"data_setup.rpt counts {summary['failing']}"
            )
        if abs(worst_path - summary["worst_slack"]) > SLACK_TOLERANCE:
            raise CheckError(
                f"data_worst_path.rpt slack {worst_path} differs from "
                f"data_setup.rpt worst_slack {summary['worst_slack']}"
            )
        if failing and abs(min(entry[0] for entry in failing) - summary["worst_slack"]) > SLACK_TOLERANCE:
            raise CheckError("data_violators.rpt and data_setup.rpt disagree on the worst slack")
    except CheckError as error:
        print(f"synthesis check failed: {error}", file=sys.stderr)
        return 1

    print(
        f"{args.name}: data-pin setup WNS {summary['worst_slack']:.1f} ps, "
        f"{summary['failing']} failing of {summary['timed']} timed endpoints"
    )
    if failing:
        groups = defaultdict(list)
        for slack, end, start in failing:
            groups[group_of(end)].append(slack)
        for group in sorted(groups, key=lambda key: min(groups[key])):
            print(f"  {group:24s} WNS {min(groups[group]):9.1f} ps  failing {len(groups[group])}")
        from_ports = sum(1 for entry in failing if entry[2] and is_port(entry[2]))
        print(f"  failing paths from input ports: {from_ports}")
        for slack, end, start in sorted(failing)[: args.worst]:
            print(f"  {slack:9.1f}  {end}  from {start}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
