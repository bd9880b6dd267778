#!/usr/bin/env python3
"""Draw and run one-line RTL mutants (deliberate test bugs applied to copies)."""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shlex
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
MUTANT_DIR = os.path.join(ROOT, "dv", "mutants")

# Each block has its own table, waivers and known survivors. The companion
# blocks' units are the file name parts after bz_ce_ in rtl/ce and after
# bz_pc_ in rtl/pc.
BLOCKS = {
    "detector": {"prefix": "", "id": "M", "lint": "lint-central", "quick": "test-top-quick"},
    "estimator": {"prefix": "ce_", "id": "E", "lint": "lint-estimator", "quick": "test-ce-quick"},
    "precoder": {"prefix": "pc_", "id": "P", "lint": "lint-precoder", "quick": "test-pc-quick"},
}
TABLE = os.path.join(MUTANT_DIR, "mutants.tsv")
WAIVERS = os.path.join(MUTANT_DIR, "waivers.txt")
KNOWN = os.path.join(MUTANT_DIR, "known.txt")


def select_block(name):
    global TABLE, WAIVERS, KNOWN
    prefix = BLOCKS[name]["prefix"]
    TABLE = os.path.join(MUTANT_DIR, prefix + "mutants.tsv")
    WAIVERS = os.path.join(MUTANT_DIR, prefix + "waivers.txt")
    KNOWN = os.path.join(MUTANT_DIR, prefix + "known.txt")
WAIVER_LIMIT = 2
EQUIVALENT = "equivalent:"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r">=", ">"),
    (r"(?<![<>=-])>(?![>=])", ">="),
    (r"\+ 1'b1", "- 1'b1"),
    (r"- 1'b1", "+ 1'b1"),
    (r"(?<![+\-*/<>=!&|^~(\s])\s\+\s", " - "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"~", ""),
    (r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|cnt|ptr|done|last|first|erase|credit|tag|"
    r"full|empty|busy|free|issue|level|retire|cursor|take|push|pop"
)

SKIP = re.compile(
    r"^\s*(//|input|output|inout|wire\b|reg\b|localparam|parameter|module|"
    r"endmodule|`|\.|begin|end|else\s*$|always|case|endcase|default|for\b|genvar|integer)"
)


COMPANION_UNIT = re.compile(r"bz_(ce|pc)_([a-z]+)")


def rtl_files(block):
    if block == "estimator":
        return companion_files("ce")
    if block == "precoder":
        return companion_files("pc")
    found = []
    for unit in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        folder = os.path.join(ROOT, "rtl", unit)
        if unit in ("include", "common", "top", "ce", "pc") or not os.path.isdir(folder):
            continue
        for name in sorted(os.listdir(folder)):
            path = os.path.join(folder, name)
            if not name.endswith(".v"):
                continue
            with open(path) as handle:
                head = handle.readline()
            if "generated" in head.lower():
                continue
            found.append((unit, os.path.relpath(path, ROOT)))
    return found


def companion_files(folder_name):
    found = []
    folder = os.path.join(ROOT, "rtl", folder_name)
    for name in sorted(os.listdir(folder)):
        path = os.path.join(folder, name)
        match = COMPANION_UNIT.match(name)
        if not name.endswith(".v") or not match or match.group(2) == "top":
            continue
        with open(path) as handle:
            head = handle.readline()
        if "generated" in head.lower():
            continue
        found.append((match.group(2), os.path.relpath(path, ROOT)))
    return found


ASSIGN = re.compile(r"^\s*(assign\s+)?[\w\[\]\.:{}\s,+\-*']+?\s*(<=|=)(?!=)")


def mutate(text):
    code = text.split("//")[0]
    head = ASSIGN.match(code)
    start = head.end() if head else 0
    for pattern, replacement in OPERATORS:
        match = re.compile(pattern).search(code, start)
        if match:
            return code[: match.start()] + replacement + code[match.end():] + text[len(code):]
    return None


def candidates(block):
    rows = []
    for unit, path in rtl_files(block):
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                text = text.rstrip("\n")
                if not text.strip() or SKIP.match(text):
                    continue
                new = mutate(text)
                if new is None or new == text:
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                rows.append((unit, kind, path, number, text, new))
    return rows


# Mutants a unit gets, as (control, data)
SHARES = {
    "detector": {"ctrl": (2, 2), "chan": (2, 2), "mf": (2, 2), "seq": (2, 2), "solver": (2, 2),
                 "xform": (2, 2), "demap": (2, 2), "comb": (1, 1)},
    "estimator": {"ctrl": (3, 2), "in": (2, 3), "idft": (2, 2), "noise": (2, 2), "dft": (2, 2),
                  "out": (2, 2), "fft": (2, 2)},
    "precoder": {"ctrl": (3, 2), "load": (3, 2), "inv": (2, 3), "pow": (2, 3), "sym": (3, 2),
                 "ant": (2, 3)},
}


def shuf(lines, count, source):
    picked = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=" + source],
        input="\n".join(lines) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in picked.stdout.split("\n") if line]


def draw(args):
    existing = load()
    taken = {(row["file"], row["line"]) for row in existing}
    pool = [row for row in candidates(args.block) if (row[2], str(row[3])) not in taken]
    # shuf reads its randomness from a fixed byte stream, so a draw repeats
    source = os.path.join(ROOT, "build", "mutants", "random.bin")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write(random.Random(args.seed).randbytes(1 << 20))
    shares = SHARES[args.block]
    # A later draw for one unit and kind, such as a row replacing one whose
    # line is gone, leaves every other share alone
    if args.unit:
        if args.unit not in shares:
            raise SystemExit(f"no unit {args.unit} in the {args.block} block")
        shares = {args.unit: (args.count if args.kind == "control" else 0,
                              args.count if args.kind == "data" else 0)}
    picked = []
    for unit, (controls, datas) in shares.items():
        for kind, count in (("control", controls), ("data", datas)):
            keys = [str(i) for i, row in enumerate(pool) if row[0] == unit and row[1] == kind]
            got = shuf(keys, count, source)
            # a unit short of one kind takes the rest from the other
            if len(got) < count:
                other = [str(i) for i, row in enumerate(pool)
                         if row[0] == unit and row[1] != kind and str(i) not in picked]
                got += shuf(other, count - len(got), source)
            picked += got
    next_id = 1 + max([int(row["id"][1:]) for row in existing] or [0])
    rows = list(existing)
    for key in picked:
        unit, kind, path, number, text, new = pool[int(key)]
        rows.append(
            {
                "id": f"{BLOCKS[args.block]['id']}{next_id:02d}",
                "unit": unit,
                "kind": kind,
                "file": path,
                "line": str(number),
                "old": text.strip(),
                "new": new.strip(),
                "test": args.test.get(unit, BLOCKS[args.block]["quick"]),
            }
        )
        next_id += 1
    save(rows)


def load():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def save(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of the tree, never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def copy_tree(dest):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    for name in ("rtl", "dv", "tools", "scripts", "syn", "Makefile"):
        source = os.path.join(ROOT, name)
        if os.path.isdir(source):
            shutil.copytree(source, os.path.join(dest, name), ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy(source, dest)


def locate(lines, row):
    # A line that only moved keeps its row: take the occurrence of the old
    # text nearest the recorded line number
    recorded = int(row["line"]) - 1
    found = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if not found:
        return None
    return min(found, key=lambda index: (abs(index - recorded), index))


def apply(row, dest):
    path = os.path.join(dest, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row)
    if index is None:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def id_notes(path):
    # One mutant a paragraph, its id first, then the reason
    found = {}
    if not os.path.exists(path):
        return found
    with open(path) as handle:
        for paragraph in handle.read().split("\n\n"):
            words = paragraph.split()
            if len(words) > 1 and re.fullmatch(r"[MEP]\d+", words[0]):
                found[words[0]] = " ".join(words[1:])
    return found


def prove_one(row, timeout):
    command = row["test"][len(EQUIVALENT):].strip()
    try:
        proof = subprocess.run(shlex.split(command), cwd=ROOT, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout", "wall-clock limit, no proof"
    if proof.returncode == 0:
        return "proved", ""
    return "survived", "equivalence not proved: " + (proof.stdout + proof.stderr).strip()[-200:]


def run_one(row, timeout, proof_timeout, waived, block):
    if row["id"] in waived:
        return "waived", ""
    if row["test"].startswith(EQUIVALENT):
        return prove_one(row, proof_timeout)
    dest = os.path.join(ROOT, "build", "mutants", row["id"])
    copy_tree(dest)
    if not apply(row, dest):
        return "gone", "line changed since the draw"
    lint = "lint-distributed" if row["unit"] == "comb" else BLOCKS[block]["lint"]
    build = subprocess.run(["make", "-s", lint], cwd=dest, capture_output=True, text=True)
    if build.returncode != 0:
        return "no-build", build.stdout[-400:] + build.stderr[-400:]
    try:
        test = subprocess.run(
            ["make", "-s"] + shlex.split(row["test"]), cwd=dest, capture_output=True, text=True, timeout=timeout
        )
    except subprocess.TimeoutExpired:
        return "timeout", "wall-clock limit, not a kill"
    if test.returncode != 0:
        return "killed", ""
    return "survived", ""


def track(args):
    # Rewrite the recorded line numbers of rows whose line has moved
    rows = load()
    for row in rows:
        path = os.path.join(ROOT, row["file"])
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            index = locate(handle.read().split("\n"), row)
        if index is not None and index + 1 != int(row["line"]):
            print(f"{row['id']} {row['file']}: line {row['line']} -> {index + 1}")
            row["line"] = str(index + 1)
    save(rows)


def run(args):
    rows = [row for row in load() if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    waived = id_notes(WAIVERS)
    # The limit counts the whole table, not only this run
    if len(waived) > WAIVER_LIMIT:
        print(f"{len(waived)} waivers in {os.path.relpath(WAIVERS, ROOT)}, at most {WAIVER_LIMIT} allowed")
        return 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, args.timeout, args.proof_timeout, waived, args.block), rows))
    counts = {}
    for row, (verdict, detail) in zip(rows, results):
        print(f"{row['id']} {row['unit']:6s} {row['file']}:{row['line']} {verdict} {detail}".rstrip())
        counts[verdict] = counts.get(verdict, 0) + 1
    passed = sum(counts.get(verdict, 0) for verdict in ("killed", "proved", "waived"))
    failed = len(rows) - passed
    # A survivor listed as a known issue is reported as failed but does not
    # fail the run; any other survivor, and every build error or time-out, does
    known = id_notes(KNOWN)
    unlisted = [row["id"] for row, (verdict, _) in zip(rows, results)
                if verdict not in ("killed", "proved", "waived") and not (verdict == "survived" and row["id"] in known)]
    print(", ".join(f"{counts.get(verdict, 0)} {verdict}" for verdict in ("killed", "proved", "waived")))
    if failed:
        print("known survivors: " + " ".join(sorted(set(known) & {row["id"] for row in rows})))
    print(f"{passed} passed, {failed} failed")
    return 0 if not unlisted else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--seed", type=int, default=20261220)
    draw_parser.add_argument("--test", type=lambda text: dict(item.split("=") for item in text.split(",")), default={})
    draw_parser.add_argument("--unit", help="draw only for this unit, with --kind and --count")
    draw_parser.add_argument("--kind", choices=("control", "data"), default="data")
    draw_parser.add_argument("--count", type=int, default=1)
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--units", nargs="+", required=True)
    run_parser.add_argument("--ids", nargs="*")
    run_parser.add_argument("--timeout", type=int, default=600)
    # The transform proofs take 3 to 7 minutes on a loaded machine
    run_parser.add_argument("--proof-timeout", type=int, default=1500)
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count())
    track_parser = sub.add_parser("track")
    for each in (draw_parser, run_parser, track_parser):
        each.add_argument("--block", choices=sorted(BLOCKS), default="detector")
    args = parser.parse_args()
    select_block(args.block)
    if args.command == "track":
        track(args)
        return 0
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
