"""Checks of the known-failure judgement on made-up run logs."""

import os
import subprocess
import sys

import pytest

JUDGE = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "judge_runs.py")
ERRORS = "^E:"
CASE = "switch"
RUN = "switch@ready@1"

BACKPRESSURE = f"E: bz_tb.sv:1: [tb] case {CASE}: backpressure check: antenna backpressure 9 cycles"
SCOREBOARD = f"E: bz_tb_llr_sb.sv:1: [sb] case {CASE}: block 0 user 4 beat 62: expected 7f seen 7e"
ASSERTION = "E: bz_seq_chk.sv:1: solver issue closer than four cycles"


def judge(tmp_path, verdict, log_lines, known=f"{RUN} backpressure\nThe reason.\n"):
    (tmp_path / "known.txt").write_text(known)
    (tmp_path / f"{RUN}.result").write_text(verdict + "\n")
    (tmp_path / f"{RUN}.log").write_text("\n".join(log_lines) + "\n")
    return subprocess.run(
        [sys.executable, JUDGE, "--known", str(tmp_path / "known.txt"), "--errors", ERRORS,
         str(tmp_path / f"{RUN}.result")],
        capture_output=True, text=True)


def failed(*names):
    return [f"[tb] case {CASE}: FAILED, {len(names)} errors",
            f"[tb] case {CASE}: failed checks: " + " ".join(names)]


def test_listed_check_alone_is_excused(tmp_path):
    result = judge(tmp_path, "FAIL", [BACKPRESSURE] + failed("backpressure"))
    assert result.returncode == 0, result.stdout
    assert "known failure" in result.stdout


@pytest.mark.parametrize("lines", [
    # an LLR mismatch beside the listed check
    [SCOREBOARD, BACKPRESSURE] + failed("backpressure", "scoreboard"),
    # an assertion the testbench did not count
    [ASSERTION, BACKPRESSURE] + failed("backpressure"),
    # another check only
    [f"E: bz_tb.sv:1: [tb] case {CASE}: latency check: 13000 cycles"] + failed("latency"),
    # the run stopped before its result
    [BACKPRESSURE],
    # a result without the check's own message
    failed("backpressure"),
])
def test_other_failures_fail(tmp_path, lines):
    result = judge(tmp_path, "FAIL", lines)
    assert result.returncode == 1, result.stdout
    assert "fails otherwise" in result.stdout


def test_unlisted_failure_fails(tmp_path):
    result = judge(tmp_path, "FAIL", [BACKPRESSURE] + failed("backpressure"), known="other@ready@1 backpressure\n")
    assert result.returncode == 1


def test_pass_passes(tmp_path):
    result = judge(tmp_path, "PASS", [f"[tb] case {CASE}: PASSED"])
    assert result.returncode == 0
    assert "1 passed, 0 failed" in result.stdout
