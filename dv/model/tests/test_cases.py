"""Every committed case must generate, and its outputs must be self-consistent."""

import glob
import json
import os
import re
import sys

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
import gen  # noqa: E402

CASES = sorted(glob.glob(os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", "*.json")))


def test_required_cases_exist():
    names = {os.path.splitext(os.path.basename(c))[0] for c in CASES}
    assert {"smoke", "throughput", "multipass", "slot_switch", "weak_user", "noise_min", "err_desc",
            "mask_zero"} <= names


@pytest.mark.parametrize("path", CASES, ids=lambda p: os.path.splitext(os.path.basename(p))[0])
def test_case_generates(path, tmp_path):
    with open(path) as f:
        case = json.load(f)
    slots, data, pushes, chn, ant, res = gen.build(case)
    beats = 0
    for blk in res.blocks:
        desc = res.slots[blk["slot"]]
        for u in range(8):
            if (desc.mask >> u) & 1:
                beats += desc.n * 2 * (desc.mods[u] + 1) // 8
    assert len(res.llr) == beats
    assert len(res.status) == sum(1 for b in res.blocks if not b["erased"])
    assert res.counters["SLOTS_DONE"] == len(res.slots)
    # TLAST closes every user-block
    assert sum(r[2] for r in res.llr) == sum(
        bin(res.slots[b["slot"]].mask).count("1") for b in res.blocks)
    if os.path.basename(path) != "throughput.json":
        gen.write(str(tmp_path), slots, pushes, chn, ant, res, case)
        with open(tmp_path / "llr.txt") as f:
            first = f.readline().split()
        if first:
            assert len(first) == 4 and len(first[1]) == 3 and len(first[3]) == 16


@pytest.mark.parametrize("name", ["smoke", "err_ant_tags", "err_chn_tlast", "err_desc"])
def test_files_reproduce_results(name, tmp_path):
    # read the written stream files back and run the model on them alone
    path = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", name + ".json")
    with open(path) as f:
        case = json.load(f)
    slots, data, pushes, chn, ant, res = gen.build(case)
    gen.write(str(tmp_path), slots, pushes, chn, ant, res, case)
    pushes2, chn2, ant2 = gen.read(str(tmp_path))
    again = gen.tlm.run(pushes2, chn2, ant2)
    with open(tmp_path / "llr.txt") as f:
        lines = [line.split() for line in f]
    assert [(int(t, 16), int(u, 16), int(last), int(d, 16)) for t, u, last, d in lines] == again.llr
    assert again.counters == res.counters
    with open(tmp_path / "desc.txt") as f:
        assert [line.rstrip().endswith(" E") for line in f] == again.rejected


def line_rate_cases():
    root = os.path.join(os.path.dirname(__file__), "..", "..")
    with open(os.path.join(root, "tb", "tb.mk")) as f:
        text = f.read().replace("\\\n", " ")
    names = re.search(r"^TB_LINE_RATE_CASES\s*:=(.*)$", text, re.M).group(1).split()
    paths = [os.path.join(root, "tests", "cases", name + ".json") for name in names]
    return paths + sorted(glob.glob(os.path.join(root, "tests", "cases", "perf", "*.json"))) + \
        sorted(glob.glob(os.path.join(root, "tests", "cases", "switch", "*.json")))


@pytest.mark.parametrize("path", line_rate_cases(), ids=lambda p: os.path.splitext(os.path.basename(p))[0])
def test_line_rate_case_loads_channel_in_time(path):
    # A slot's channel loads while the slot before it streams, in 64 N + 20
    # cycles, so that slot plus the idle gap ahead of the next must last as long.
    with open(path) as f:
        slots = gen.expand_slots(json.load(f))
    for before, slot in zip(slots, slots[1:]):
        streamed = before["blocks"] * (before["n"] + before["cp"]) * 15.625 + slot["ant_gap"]
        assert streamed >= 64 * slot["n"] + 20, (before, slot)
