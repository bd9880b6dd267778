"""Every estimator case must generate, and its files must reproduce its results."""

import glob
import json
import os
import re
import sys

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))
import gen  # noqa: E402
from cemodel import fmt as F  # noqa: E402
from cemodel import tlm  # noqa: E402

CASE_DIR = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases", "ce")
CASES = sorted(glob.glob(os.path.join(CASE_DIR, "*.json")))
NAMES = [os.path.splitext(os.path.basename(c))[0] for c in CASES]
REQUIRED = {"smoke", "sizes", "fields", "delay_edge", "weak_user", "threshold", "est_sat", "cnt_sat", "sink_hold",
            "back_to_back", "line_rate", "pil_early_tlast", "pil_missing_tlast", "pil_b_without_a", "pil_a_again",
            "pil_block2", "pil_tag_behind", "pil_tag_ahead", "tag_wrap", "desc_refused", "status_full",
            "reset_mid", "random_1", "random_2", "random_3"}
LINE = {
    "script": re.compile(r"^(push [0-9a-f]{8} [0-9a-f]{8} [0-9a-f]{8} [01]|pkt [0-9a-f]{2} \d+ \d+|gap \d+|"
                         r"sink_hold [01]|status_hold [01]|reset|drain|check [0-9a-f]{3} [0-9a-f]{8}|"
                         r"write [0-9a-f]{3} [0-9a-f]{8})$"),
    "pilots": re.compile(r"^[01] [0-9a-f]{64}$"),
    "chn": re.compile(r"^([0-9a-f] [01] [0-9a-f]{64}|reset)$"),
    "status": re.compile(r"^([0-9a-f]{4} [0-9a-f] [01]|reset)$"),
}


def load(name):
    with open(os.path.join(CASE_DIR, name + ".json")) as f:
        return json.load(f)


@pytest.fixture(scope="module")
def built(tmp_path_factory):
    root = tmp_path_factory.mktemp("ce_cases")
    out = {}
    for name in NAMES:
        path = str(root / name)
        out[name] = (gen.generate(load(name), path), path)
    return out


def read_lines(path, name):
    with open(os.path.join(path, name + ".txt")) as f:
        return f.read().splitlines()


def test_required_cases_exist():
    assert REQUIRED <= set(NAMES)


@pytest.mark.parametrize("name", NAMES)
def test_files_are_well_formed(built, name):
    case, path = built[name]
    for kind, pattern in LINE.items():
        lines = read_lines(path, kind)
        bad = [line for line in lines if not pattern.match(line)]
        assert not bad, bad[:3]
    with open(os.path.join(path, "meta.json")) as f:
        meta = json.load(f)
    assert meta["cycle_limit"] > 0 and meta["sink_mode"] in ("ready", "random")
    chn = [line for line in read_lines(path, "chn") if line != "reset"]
    want = sum(1 if r.erased else 64 * r.desc.n for r in case.model.slots)
    assert len(chn) == want == meta["channel_beats"]
    assert sum(1 for line in chn if line.split()[1] == "1") == len(case.model.slots)
    status = [line for line in read_lines(path, "status") if line != "reset"]
    assert len(status) == len(case.model.slots)
    pkt_beats = sum(int(line.split()[2]) for line in read_lines(path, "script") if line.startswith("pkt"))
    assert pkt_beats == len(read_lines(path, "pilots"))


def replay(path):
    """Run the model on the written stimulus alone and compare every result."""
    model = tlm.Estimator()
    pilots = iter(read_lines(path, "pilots"))
    for line in read_lines(path, "script"):
        word = line.split()
        if word[0] == "push":
            assert model.push(int(word[1], 16), int(word[2], 16), int(word[3], 16)) == int(word[4]), line
        elif word[0] == "pkt":
            beats = []
            for _ in range(int(word[2])):
                last, data = next(pilots).split()
                beats.append((int(last), int(data, 16)))
            model.packet(int(word[1], 16), beats)
        elif word[0] == "sink_hold":
            model.hold_sink(int(word[1]))
        elif word[0] == "status_hold":
            model.hold_status(int(word[1]))
        elif word[0] == "reset":
            model.reset()
        elif word[0] == "check":
            assert model.read(int(word[1], 16)) == int(word[2], 16), line
        elif word[0] == "write":
            model.write(int(word[1], 16), int(word[2], 16))
    chn = ["reset" if x == "reset" else "{:x} {} {:064x}".format(*x) for x in model.chn]
    status = ["reset" if x == "reset" else "{:04x} {:x} {}".format(*x) for x in model.status]
    assert chn == read_lines(path, "chn")
    assert status == read_lines(path, "status")


@pytest.mark.parametrize("name", ["smoke", "pil_missing_tlast", "pil_tag_ahead", "reset_mid", "desc_refused",
                                  "status_full", "tag_wrap"])
def test_files_reproduce_results(built, name):
    replay(built[name][1])


def checks(path):
    out = {}
    for line in read_lines(path, "script"):
        if line.startswith("check"):
            _, addr, value = line.split()
            out.setdefault(int(addr, 16), []).append(int(value, 16))
    return out


def test_case_properties(built):
    meta = {name: built[name][0].meta() for name in NAMES}
    assert meta["threshold"]["zeroed_taps"] > 0
    assert meta["est_sat"]["estimate_saturations"] > 0
    assert checks(built["cnt_sat"][1])[F.R_EST_SAT][0] == F.COUNT_MAX
    assert checks(built["cnt_sat"][1])[F.R_IRQ_STATUS][0] & (1 << F.IRQ_CNT_SAT)
    assert meta["tag_wrap"]["slots"] > 16
    sizes = {r.desc.n for r in built["sizes"][0].model.slots}
    assert sizes == {64, 128, 256}
    assert {r.desc.m for r in built["sizes"][0].model.slots + built["fields"][0].model.slots} == set(range(6))
    for name in ("pil_early_tlast", "pil_missing_tlast", "pil_b_without_a", "pil_a_again", "pil_block2",
                 "pil_tag_behind", "pil_tag_ahead"):
        assert checks(built[name][1])[F.R_ERR_PIL][-1] > 0, name
    refused = [line for line in read_lines(built["desc_refused"][1], "script") if line.startswith("push")]
    assert sum(line.endswith(" 1") for line in refused) == 10
    for i, delay in enumerate([8, 16, 8]):
        data = built["delay_edge"][0].data[i]
        assert data.max_delay == delay and abs(data.taps[delay]).min() > 0
