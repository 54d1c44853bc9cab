"""Checks of the SNR test scripts on model bitstreams."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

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
