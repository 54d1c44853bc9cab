"""Checks of the SNR test scripts on model bitstreams, and how their known failures are judged."""

import pathlib
import sys

import numpy as np
import pytest

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "scripts"))

import run_tests  # noqa: E402
import snr_run  # noqa: E402


def quarter_bitstream(extra):
    case = snr_run.quarter_case()
    samples = snr_run.SAMPLES
    tone_bin = int(round((case.center + case.bandwidth / 4) * samples)) | 1
    x = snr_run.tone_x(snr_run.level_amplitude(case.peak_db - 10), tone_bin, samples)
    x = x + np.round(extra * snr_run.X_ONE * np.cos(np.pi / 2 * np.arange(samples) + 0.3))
    run = snr_run.float_run(case.image, x.astype(np.int64))
    return snr_run.spur_figures(run.y, case, tone_bin)


def test_quarter_spur_is_seen():
    # A -50 dBFS tone at fs/4 passes the loop unchanged, so the check must flag it
    assert quarter_bitstream(0.0)[0] <= snr_run.SPUR_MARGIN_DB
    assert quarter_bitstream(10 ** -2.5)[0] > snr_run.SPUR_MARGIN_DB


def test_recovery_check_passes_on_model(capsys):
    runs = snr_run.plan_recovery()
    swap_block = 1240
    results = []
    for run in runs:
        case = snr_run.case_by_label(run["case"])
        y, flags = snr_run.model_bits(case.image, run["x"], swap_block)
        events = {"swap": swap_block, "restart": flags, "overload": flags}
        results.append((y, events))
    assert snr_run.check_recovery(runs, results) == []
    assert "samples to match again after a flag: 0 at most" in capsys.readouterr().out


def test_recovery_check_sees_a_late_recovery():
    runs = snr_run.plan_recovery()
    case = snr_run.case_by_label(runs[0]["case"])
    y, flags = snr_run.model_bits(case.image, runs[0]["x"], 0)
    broken = y.copy()
    broken[4 * flags[0] + 100] *= -1
    events = {"swap": 0, "restart": flags, "overload": flags}
    failures = snr_run.check_recovery(runs, [(broken, events)])
    assert any("recovery takes" in failure for failure in failures)


def dual_group(image_change=None):
    """The four phases of the first dual-band point at its first level, run on the float loop."""
    runs = snr_run.plan_dual_points()
    first = (runs[0]["case"], runs[0]["level_db"])
    runs = [run for run in runs if (run["case"], run["level_db"]) == first]
    case = snr_run.case_by_label(runs[0]["case"])
    image = dict(case.image, **(image_change or {}))
    events = {"swap": 0, "restart": [], "overload": []}
    return runs, [(snr_run.float_run(image, run["x"]).y, events) for run in runs]


def test_dual_points_check_passes_on_float():
    runs, results = dual_group()
    assert snr_run.check_dual_points(runs, results) == []


def test_dual_points_check_sees_a_lost_second_center(monkeypatch):
    # A loop that ignores KC2 and KC3 puts the second band's zeros near DC.
    # The check then counts samples unlike the bit-exact model, which we skip.
    monkeypatch.setattr(snr_run, "model_bits", lambda image, x, swap: (np.zeros(len(x)), []))
    runs, results = dual_group({"KC2": 0, "KC3": 0})
    failures = snr_run.check_dual_points(runs, results)
    assert any("band 0.35" in failure for failure in failures)


# Known failures

def point_record(label, level_db, figure, measure="snr"):
    case = snr_run.case_by_label(label)
    return snr_run.check_record(case, level_db, False, measure, figure, snr_run.SNR_LIMIT_DB)


def run_log(records, complete=True):
    lines = ["run 0 done, 16384 blocks"] + [snr_run.check_line(record) for record in records]
    failed = sum(not record.ok for record in records)
    if complete:
        lines.append(f"CHECKS COMPLETE test=points checks={len(records)} failed={failed}")
    lines.append("TEST FAILED: bitstream check failed (status 1)" if failed else "TEST PASSED")
    return "\n".join(lines) + "\n"


def listed(tmp_path, text):
    path = tmp_path / "known_failures.txt"
    path.write_text("# test, check fields, bound, reason\n" + text)
    return run_tests.read_known_failures(path)["snr_points"]


ENTRY = ("snr_points point=cheby2 order=4 level=-10 dither=off measure=snr figure>=-4.82 "
         "phase scatter\n")


def known_run(figure, other=0.3, complete=True):
    records = [point_record("butter_4", -4, other), point_record("cheby2_4", -10, figure),
               point_record("cheby2_4", -10, 0, measure="bitexact")]
    return run_log(records, complete)


def test_check_line_reads_back():
    record = point_record("cheby2_4", -10, -4.7712)
    line = snr_run.check_line(record)
    assert line == ("CHECK point=cheby2 order=4 level=-10 dither=off measure=snr "
                    "figure=-4.771 target=-1..1 fail")
    checks, complete, error = run_tests.read_checks(line + "\n")
    assert error is None and complete is None
    assert checks[0]["fields"] == {"point": "cheby2", "order": "4", "level": "-10",
                                   "dither": "off", "measure": "snr"}
    assert checks[0]["figure"] == -4.771 and not checks[0]["ok"]


def test_listed_miss_inside_its_bound_is_known(tmp_path):
    tag, findings = run_tests.judge_known(listed(tmp_path, ENTRY), 2, known_run(-4.77))
    assert tag == "KNOWN", findings


def test_listed_miss_beyond_its_bound_fails(tmp_path):
    tag, findings = run_tests.judge_known(listed(tmp_path, ENTRY), 2, known_run(-4.90))
    assert tag == "FAIL" and "beyond its bound" in findings[0]


def test_listed_check_failing_on_the_other_side_fails(tmp_path):
    tag, _ = run_tests.judge_known(listed(tmp_path, ENTRY), 2, known_run(1.5))
    assert tag == "FAIL"


def test_another_failing_check_fails(tmp_path):
    tag, findings = run_tests.judge_known(listed(tmp_path, ENTRY), 2, known_run(-4.77, other=-1.2))
    assert tag == "FAIL" and "not listed" in findings[0]


def test_run_that_does_not_complete_fails(tmp_path):
    entries = listed(tmp_path, ENTRY)
    scipy_missing = "run 0 done, 16384 blocks\nModuleNotFoundError: No module named 'scipy'\n"
    assert run_tests.judge_known(entries, 2, known_run(-4.77, complete=False))[0] == "FAIL"
    assert run_tests.judge_known(entries, 2, scipy_missing)[0] == "FAIL"
    assert run_tests.judge_known(entries, 2, None)[0] == "FAIL"
    assert run_tests.judge_known(entries, None, known_run(-4.77))[0] == "FAIL"


def test_listed_check_that_passes_is_stale(tmp_path):
    records = [point_record("butter_4", -4, 0.3), point_record("cheby2_4", -10, -0.5)]
    tag, findings = run_tests.judge_known(listed(tmp_path, ENTRY), 0, run_log(records))
    assert tag == "STALE" and "passes" in findings[0]


def test_entry_without_a_check_is_refused(tmp_path):
    with pytest.raises(run_tests.ListError):
        listed(tmp_path, "snr_points a reason without a check or a bound\n")


def test_shipped_list_reads():
    known = run_tests.read_known_failures(run_tests.KNOWN_FAILURES)
    assert {"snr_points", "snr_shape"} <= set(known)
