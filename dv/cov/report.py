#!/usr/bin/env python3
"""Line, branch and cover-point summary of merged Verilator coverage data."""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict

SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*([\d.]+)%\s*\(\s*(\d+)/\s*(\d+)\)")


def read_exclusions(path):
    rules = []
    with open(path) as f:
        for number, text in enumerate(f, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2:
                sys.exit(f"{path}:{number}: exclusion without a reason")
            rules.append((fields[0], fields[1]))
    return rules


def excluded(rules, path, line):
    for pattern, _ in rules:
        name, _, lines = pattern.partition(":")
        if not fnmatch.fnmatch(path, name):
            continue
        if not lines:
            return True
        first, _, last = lines.partition("-")
        if int(first) <= line <= int(last or first):
            return True
    return False


def read_points(path):
    # Each record is C '<fields>' count, with \x01 before every key and \x02
    # between key and value.
    points = []
    with open(path, encoding="latin-1") as f:
        for text in f:
            if not text.startswith("C '"):
                continue
            body, _, count = text.rstrip("\n").rpartition(" ")
            fields = {}
            for item in body[3:-1].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            points.append((fields, int(count)))
    return points


def merge_by_source(points):
    # One point per source location and kind, summed over instances,
    # parameter sets and both builds
    merged = {}
    for fields, count in points:
        key = tuple(fields.get(k, "") for k in ("f", "l", "n", "t", "o", "S"))
        if key in merged:
            merged[key] = (merged[key][0], merged[key][1] + count)
        else:
            merged[key] = (dict(fields), count)
    return list(merged.values())


def write_points(path, points):
    with open(path, "w", encoding="latin-1") as f:
        f.write("# SystemC::Coverage-3\n")
        for fields, count in points:
            body = "".join(f"\x01{k}\x02{v}" for k, v in fields.items())
            f.write(f"C '{body}' {count}\n")


def summarize(tool, path, annotate_dir):
    # The figures are verilator_coverage's own summary of the points given
    result = subprocess.run(
        [tool, "--annotate", annotate_dir, path],
        capture_output=True,
        text=True,
        check=True,
    )
    figures = {}
    for text in result.stdout.splitlines():
        match = SUMMARY.match(text)
        if match:
            figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    if set(figures) != {"line", "branch"}:
        sys.exit(f"no line and branch summary for {path}")
    return figures


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def row(name, figures):
    line_hit, line_total = figures["line"]
    branch_hit, branch_total = figures["branch"]
    return (
        f"{name:<36} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):6.1f}%"
        f" {branch_hit:>6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}%"
    )


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--tool", default="verilator_coverage")
    parser.add_argument("--exclude", required=True, nargs="+")
    parser.add_argument("--work", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--plan-instance", nargs="+", default=["u_bz_cover_chk"])
    parser.add_argument("--results", nargs="*", default=[])
    args = parser.parse_args()

    rules = [rule for path in args.exclude for rule in read_exclusions(path)]
    points = read_points(args.data)
    os.makedirs(args.work, exist_ok=True)
    failed = []
    report = []

    # RTL points, by file and unit
    rtl = [
        p
        for p in merge_by_source(points)
        if p[0].get("t") in ("line", "branch")
        and p[0].get("f", "").startswith("rtl/")
        and not excluded(rules, p[0]["f"], int(p[0].get("l", 0)))
    ]
    by_file = defaultdict(list)
    for p in rtl:
        by_file[p[0]["f"]].append(p)
    by_unit = defaultdict(list)
    for name, items in by_file.items():
        by_unit[name.split("/")[1]].extend(items)

    header = f"{'':<36} {'lines':>13} {'':>7} {'branches':>13}"
    data_dir = os.path.join(args.work, "scope")
    os.makedirs(data_dir, exist_ok=True)

    def scope(label, items):
        path = os.path.join(data_dir, label.replace("/", "_") + ".dat")
        write_points(path, items)
        return summarize(args.tool, path, os.path.join(args.work, "annotate-scope"))

    report.append(header)
    for name in sorted(by_file):
        report.append(row(name, scope(name, by_file[name])))
    report.append("")
    report.append(header)
    for unit in sorted(by_unit):
        report.append(row(f"rtl/{unit}", scope(f"unit_{unit}", by_unit[unit])))
    total_path = os.path.join(args.work, "rtl.dat")
    write_points(total_path, rtl)
    total = summarize(args.tool, total_path, os.path.join(args.work, "annotate"))
    report.append(row("total", total))
    if not total["line"][1]:
        failed.append("no RTL line points in the data")
    for kind in ("line", "branch"):
        value = percent(*total[kind])
        if value < args.min:
            failed.append(f"{kind} coverage {value:.1f}% below {args.min:g}%")

    # Points never reached
    report.append("")
    report.append("uncovered RTL points:")
    for fields, count in sorted(rtl, key=lambda p: (p[0]["f"], int(p[0]["l"]))):
        if not count:
            report.append(f"  {fields['f']}:{fields['l']} {fields['t']} {fields.get('o', '')}")

    report.append("")
    report.append("exclusions:")
    for pattern, reason in rules:
        report.append(f"  {pattern}: {reason}")

    # Test plan cover points
    report.append("")
    # With several plan instances each point is named with its instance
    instances = args.plan_instance
    plan = defaultdict(int)
    other = defaultdict(int)
    found = set()
    for fields, count in points:
        if fields.get("t") != "user":
            continue
        hier = fields.get("h", "")
        owner = next((name for name in instances if name in hier), None)
        if owner:
            found.add(owner)
            name = hier.split(owner + ".", 1)[-1]
            plan[f"{owner}.{name}" if len(instances) > 1 else name] += count
        else:
            other[hier] += count
    for name in instances:
        if name not in found:
            failed.append(f"no cover points under {name}")
    report.append(f"cover points of {', '.join(instances)}:")
    for name in sorted(plan):
        report.append(f"  {plan[name]:>10}  {name}")
        if not plan[name]:
            failed.append(f"cover point {name} never hit")
    missed = sorted(name for name, count in other.items() if not count)
    report.append(f"other cover points: {len(other) - len(missed)} of {len(other)} hit")
    for name in missed:
        report.append(f"  missed {name}")

    # Runs
    failed_runs = []
    for path in args.results:
        try:
            with open(path) as f:
                passed = f.read().strip() == "PASS"
        except OSError:
            passed = False
        if not passed:
            failed_runs.append(path)
            failed.append(f"run failed: {path}")
    report.append("")
    report.append(f"runs: {len(args.results) - len(failed_runs)} passed, {len(failed_runs)} failed")

    report.append("")
    report.extend(f"FAIL: {text}" for text in failed)
    report.append("coverage: FAILED" if failed else "coverage: PASSED")
    text = "\n".join(report) + "\n"
    with open(os.path.join(args.work, "report.txt"), "w") as f:
        f.write(text)
    sys.stdout.write(text)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
