"""Case generation: every case generates, its files are well formed and reproduce its results."""

import glob
import json
import os
import re
import subprocess
import sys

import pytest

import gen
from pcmodel import arith as A
from pcmodel import fmt as F
from pcmodel import tlm

HERE = os.path.dirname(__file__)
CASE_DIR = os.path.join(HERE, "..", "..", "tests", "cases", "pc")
CASES = sorted(glob.glob(os.path.join(CASE_DIR, "*.json")) + glob.glob(os.path.join(CASE_DIR, "perf", "*.json")))

# small cases of our own, so the generator is covered whatever the case folder holds
OWN = {
    "own_smoke": dict(seed=3, defaults=dict(blocks=2), slots=[dict(n=64), dict(n=128, mask=0x7F,
                      user_db=[0, 0, 0, 0, -20, -20, -20, 0])]),
    "own_damage": dict(seed=4, defaults=dict(n=64, blocks=3), slots=[dict(count=5)], steps=[
        dict(push=0), dict(push=1), dict(push=2), dict(chn=0), dict(chn=1, beats=1), dict(chn=2, tlast="none"),
        dict(blk=0, block=0), dict(blk=0, block=2), dict(blk=1, block=0), dict(blk=1, block=1, beats=10),
        dict(blk=2, block=0, tag_add=-2), dict(blk=2, block=0, beats=70), dict(push=3), dict(chn=3),
        dict(blk=3, block=1), dict(blk=3, block=0), dict(run=[4, 5], ahead=0), dict(drain=1), dict(checks=1)]),
    "own_limits": dict(seed=5, defaults=dict(n=64, blocks=1), slots=[dict(limits_close=[3, 9]), dict(count=3)],
                       limits=dict(all=2000, ramp=-10, a={"5": 700}), steps=[
        dict(run=[0, 2], ahead=1), dict(push=2), dict(limits=[900] * 64), dict(commit=1, sync=2),
        dict(chn=2), dict(blocks=2), dict(push=3), dict(limit=[4, 0]), dict(commit=1, sync=3, offset=-1),
        dict(chn=3), dict(blocks=3), dict(drain=1), dict(checks=1)]),
    "own_status": dict(seed=6, defaults=dict(n=64, blocks=1), slots=[dict(count=7)], steps=[
        dict(status_hold=1), dict(run=[0, 6], ahead=1), dict(wait="sym"), dict(wait_status=1),
        dict(check=["STATUS", "STATUS_BETA", "STATUS_OVF"]), dict(pop=1), dict(pop=1),
        dict(check="STATUS"), dict(wait_blocks="all"), dict(status_hold=0), dict(run=[6, 7], ahead=0),
        dict(drain=1), dict(reset=1), dict(push=0), dict(chn=0), dict(blocks=0), dict(drain=1), dict(checks=1)]),
}
NAMES = [os.path.relpath(c, CASE_DIR)[:-5] for c in CASES] + sorted(OWN)
LINE = {
    "script": re.compile(r"^(push [0-9a-f]{8} [0-9a-f]{8} [01]|write [0-9a-f]{3} [0-9a-f]{8} [01]|"
                         r"check [0-9a-f]{3} [0-9a-f]{8}|chn [0-9a-f] \d+ \d+|sym [0-9a-f]{2} \d+ \d+|"
                         r"wait (chn|sym)|wait (status|blocks) \d+|commit_sync [0-9a-f] -?\d+|pop|gap \d+|"
                         r"sink_hold [01]|status_hold [01]|reset|drain \d+ \d+)$"),
    "chn": re.compile(r"^[01] [0-9a-f]{64}$"),
    "sym": re.compile(r"^[01] [0-9a-f]{64}$"),
    "ant": re.compile(r"^([0-9a-f]{3} [01] [0-9a-f]{64}|reset)$"),
    "status": re.compile(r"^([0-9a-f]{2} [0-9a-f] [01] [0-9a-f]{4} [0-9a-f]{2}|reset)$"),
    "power": re.compile(r"^([0-9a-f] [678] -?\d+( [0-9a-f]{4}){64}( [0-9a-f]{14}){64}|reset)$"),
}


def load(name):
    if name in OWN:
        return OWN[name]
    with open(os.path.join(CASE_DIR, name + ".json")) as f:
        return json.load(f)


@pytest.fixture(scope="module")
def built(tmp_path_factory):
    root = tmp_path_factory.mktemp("pc_cases")
    out = {}
    for name in NAMES:
        path = str(root / name.replace("/", "_"))
        out[name] = (gen.generate(load(name), path), path)
    return out


def read_lines(path, name):
    with open(os.path.join(path, name + ".txt")) as f:
        return f.read().splitlines()


@pytest.mark.parametrize("name", NAMES)
def test_files_are_well_formed(built, name):
    case, path = built[name]
    for kind, pattern in LINE.items():
        bad = [line for line in read_lines(path, kind) if not pattern.match(line)]
        assert not bad, bad[:3]
    with open(os.path.join(path, "meta.json")) as f:
        meta = json.load(f)
    assert meta["cycle_limit"] > 0 and meta["sink_mode"] in ("ready", "random")
    ant = [line for line in read_lines(path, "ant") if line != "reset"]
    assert len(ant) == meta["ant_beats"] == sum(8 * r.desc.n * r.sent for r in case.model.slots)
    assert sum(line.split()[1] == "1" for line in ant) == meta["blocks"]
    script = read_lines(path, "script")
    for kind in ("chn", "sym"):
        beats = sum(int(line.split()[2]) for line in script if line.startswith(kind + " "))
        assert beats == len(read_lines(path, kind))
    loaded = [r for r in case.model.slots if not r.erased]
    assert len([line for line in read_lines(path, "power") if line != "reset"]) == len(loaded)
    for r in loaded:
        assert r.prep.power_bound_holds()


def replay(path):
    """Run the model on the written stimulus alone and compare every result."""
    model = tlm.Precoder()
    streams = {kind: iter(read_lines(path, kind)) for kind in ("chn", "sym")}
    for line in read_lines(path, "script"):
        word = line.split()
        if word[0] == "push":
            assert model.push(int(word[1], 16), int(word[2], 16)) == int(word[3]), line
        elif word[0] in ("chn", "sym"):
            beats = []
            for _ in range(int(word[2])):
                last, data = next(streams[word[0]]).split()
                beats.append((int(last), int(data, 16)))
            getattr(model, word[0])(int(word[1], 16), beats)
        elif word[0] == "write":
            assert model.write(int(word[1], 16), int(word[2], 16)) == int(word[3]), line
        elif word[0] == "check":
            assert model.read(int(word[1], 16)) == (int(word[2], 16), 0), line
        elif word[0] == "commit_sync":
            model.commit_sync(int(word[1], 16), before=int(word[2]) < 0)
        elif word[0] == "pop":
            assert model.pop() is not None
        elif word[0] == "status_hold":
            model.hold_status(int(word[1]))
        elif word[0] == "reset":
            model.reset()
        elif word[0] == "wait" and word[1] == "status":
            assert model.pushed >= int(word[2]), line
        elif word[0] == "drain":
            assert model.counters_since_reset["beats"] == int(word[1]), line
    ant = ["reset" if x == "reset" else "{:03x} {} {:064x}".format(*x) for x in model.ant]
    status = ["reset" if x == "reset" else x.line() for x in model.status]
    assert ant == read_lines(path, "ant")
    assert status == read_lines(path, "status")
    assert model.power == read_lines(path, "power")


@pytest.mark.parametrize("name", NAMES)
def test_files_reproduce_results(built, name):
    replay(built[name][1])


def test_own_case_outcomes(built):
    damage = built["own_damage"][0].model
    # the channel without TLAST swallows slot 3's packet, so slot 4's tag erases slot 3
    assert damage.counters["err_chn"] == 3 and damage.counters["err_sym"] >= 4
    assert [s.erased for s in damage.slots] == [False, True, True, True, False]
    status = built["own_status"][0].model
    assert status.dropped_total == 2
    limits = built["own_limits"][0].model
    assert limits.slots[0].prep.beta["c"] == 3
    assert [s.limits[0] for s in limits.slots] == [65535, 65535, 65535, 900]
    assert limits.counters["err_desc"] == 1


def test_inverse_vectors(tmp_path):
    script = os.path.join(HERE, "..", "gen_inv.py")
    subprocess.run([sys.executable, script, "--count", "200", "--seed", "3", "--out", str(tmp_path)], check=True)
    ins = [list(map(int, line.split())) for line in open(tmp_path / "inv_in.txt")]
    outs = [list(map(int, line.split())) for line in open(tmp_path / "inv_out.txt")]
    assert len(ins) == len(outs) == 200
    assert {len(r) for r in ins} == {66} and {len(r) for r in outs} == {66}
    clamps = sum(r[65] != 0 for r in outs)
    masks = {r[0] for r in ins}
    assert clamps > 0 and len(masks) > 3
    for row_in, row_out in zip(ins, outs):
        mask, s = row_in[0], row_in[1]
        cd = [row_in[2:10]]
        co_re = [row_in[10::2]]
        co_im = [row_in[11::2]]
        inv = A.inverse(cd, co_re, co_im, [s], mask)
        d, o_re, o_im = A.am_packed(inv["am_re"], inv["am_im"])
        want = list(d[0]) + [v for pair in zip(o_re[0], o_im[0]) for v in pair] + [int(inv["ea"][0])]
        want.append(sum(1 << u for u in range(F.NUSR) if inv["clamp"][0, u]))
        assert row_out == want
        assert all(-(1 << 17) <= v < (1 << 17) for v in row_out[:64])
        assert all(0 <= v < (1 << 17) for v in row_in[2:10])


def test_close_limits_on_whole_slots():
    """Two antennas one limit code apart decide the limiting antenna, and the bound holds exactly."""
    import numpy as np
    from pcmodel import channel as CH
    rng = np.random.default_rng(12)
    for trial in range(60):
        ch = CH.Channel(rng, 64, spread_db=float(rng.uniform(0, 20)))
        desc = F.Desc(ncode=0, blocks=1, mask=0xFF, alpha=CH.alpha_for(30.0))
        probe = A.Slot(desc, ch.h_re, ch.h_im, [1] * F.NANT)
        first, second = (int(x) for x in rng.choice(F.NANT, 2, replace=False))
        table = gen.close_limits(probe.acc, first, second)
        slot = A.Slot(desc, ch.h_re, ch.h_im, table)
        assert slot.beta["c"] == first and slot.power_bound_holds()
        table[second] -= 1
        other = A.Slot(desc, ch.h_re, ch.h_im, table)
        assert other.beta["c"] in (second, min(first, second)) and other.power_bound_holds()
        assert other.beta["c"] == second or probe.acc[second] * table[first] == probe.acc[first] * table[second]
