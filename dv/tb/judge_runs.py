#!/usr/bin/env python3
"""Judge top-level runs, excusing a known failure only for the check it is listed with."""

import argparse
import os
import re
import sys


def load_known(path):
    # One run a paragraph: the run, the name of the check it fails, the reason
    known = {}
    with open(path) as handle:
        for paragraph in handle.read().split("\n\n"):
            words = paragraph.split()
            if len(words) >= 2:
                known[words[0]] = words[1]
    return known


def other_failure(log_path, case, check, errors):
    # Why a failed run is more than its listed failure, or None if it is not
    try:
        with open(log_path, errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError:
        return "no log"
    prefix = f"[tb] case {case}: "
    if not any(line.startswith(prefix + "FAILED") for line in lines):
        return "the testbench did not report its result"
    summary = [line[len(prefix + "failed checks:"):].split()
               for line in lines if line.startswith(prefix + "failed checks:")]
    if len(summary) != 1:
        return "no list of failed checks"
    if summary[0] != [check]:
        return "failed checks: " + " ".join(summary[0])

    # Every error message of the run must be the listed check's own
    tag = f"{prefix}{check} check:"
    messages = [line for line in lines if errors.search(line)]
    if not any(tag in line for line in messages):
        return f"no error message of the {check} check"
    others = [line for line in messages if tag not in line]
    if others:
        return f"{len(others)} other error messages, the first: {others[0].strip()}"
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--known", required=True)
    parser.add_argument("--errors", required=True, help="regular expression of an error line in a run's log")
    parser.add_argument("results", nargs="*")
    args = parser.parse_args()
    known = load_known(args.known)
    errors = re.compile(args.errors)

    passed = failed = unlisted = 0
    for result in args.results:
        name = os.path.basename(result)[: -len(".result")]
        with open(result) as handle:
            verdict = handle.read().strip()
        if verdict == "PASS":
            passed += 1
            if name in known:
                print(f"{name} passes but is listed as a known failure ({args.known})")
            continue
        failed += 1
        if name not in known:
            unlisted += 1
            continue
        check = known[name]
        reason = other_failure(result[: -len(".result")] + ".log", name.split("@")[0], check, errors)
        if reason is None:
            print(f"known failure: {name}, {check} check ({args.known})")
        else:
            unlisted += 1
            print(f"{name} is listed for its {check} check only, but fails otherwise: {reason}")
    print(f"{passed} passed, {failed} failed")
    return 1 if unlisted else 0


if __name__ == "__main__":
    sys.exit(main())
