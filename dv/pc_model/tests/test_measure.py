"""The accuracy measurement on one small point, and its verdicts."""

import importlib.util
import os

import numpy as np

# by path, because the detector's model has a measure.py of its own
SPEC = importlib.util.spec_from_file_location("pc_measure", os.path.join(os.path.dirname(__file__), "..", "measure.py"))
measure = importlib.util.module_from_spec(SPEC)
SPEC.loader.exec_module(measure)


def test_small_point_passes():
    point = measure.grid([64], [30.0], [20.0], [])[0]
    result = measure.run_point(point, slots=2, blocks=2, seed=3)
    worst, ok, why = measure.judge(result)
    assert ok, why
    assert abs(worst) < measure.SINR_TARGET_DB and result["bound_ok"]
    assert 0.98 <= result["limiting_min"] <= 1.0


def test_verdicts_fail_on_misses():
    point = measure.grid([64], [0.0], [0.0], [])[0]
    result = measure.run_point(point, slots=1, blocks=1, seed=4)
    for key, value, name in (("sinr_t", result["sinr_m"] + 0.2, "SINR"), ("bound_ok", False, "bound"),
                             ("limiting_min", 0.97, "limiting"),
                             ("power_ratio", result["power_ratio"] + 1.0, "power"),
                             ("sinr_m", result["sinr_m"] * np.nan, "finite")):
        broken = dict(result, **{key: value})
        worst, ok, why = measure.judge(broken)
        assert not ok and name in why
