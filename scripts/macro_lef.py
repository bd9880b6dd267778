#!/usr/bin/env python3
"""Write a macro's LEF with its M4 obstruction drawn out to the macro's edges."""

import argparse
import re
import sys


def widen_obstruction(text, layer):
    size = re.search(r"SIZE\s+([\d.]+)\s+BY\s+([\d.]+)", text)
    if not size:
        raise ValueError("no SIZE")
    width, height = size.groups()
    obs = re.search(r"\n(\s*)OBS\b(.*?)\n\s*END\b", text, re.S)
    if not obs:
        raise ValueError("no OBS")
    body = obs.group(2)
    block = re.search(rf"(LAYER\s+{layer}\s*;)(.*?)(?=LAYER|\Z)", body, re.S)
    if not block:
        raise ValueError(f"no {layer} obstruction")
    rects = re.findall(r"RECT\b[^;]*;", block.group(2))
    if len(rects) != 1:
        raise ValueError(f"{len(rects)} {layer} obstructions, expected one")
    new_block = block.group(0).replace(rects[0], f"RECT 0 0 {width} {height} ;")
    body = body[:block.start()] + new_block + body[block.end():]
    return text[:obs.start(2)] + body + text[obs.end(2):]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("source")
    parser.add_argument("out")
    parser.add_argument("--layer", default="M4")
    args = parser.parse_args()
    with open(args.source) as handle:
        text = handle.read()
    try:
        text = widen_obstruction(text, args.layer)
    except ValueError as error:
        print(f"{args.source}: {error}")
        return 1
    with open(args.out, "w") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
