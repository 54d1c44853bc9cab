"""Banks at both ends of the carrier range, designed and prepared."""
import pathlib
import sys

import numpy as np
import pytest

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "eng"))

from hkmodel import coef, floatloop, loop  # noqa: E402
import eng_ref  # noqa: E402

SAMPLES = 1 << 16
LEVELS_DBFS = (-40, -20, -6)
RUN_DBFS = -20

# A float loop whose quantizer input stays above this at every level is
# unstable, and the specification lets its bank end with PREP_ERROR.
UNSTABLE_V = 100.0

# Stable in floating point, but SG > THR, so preparation refuses them
REFUSED = [("cheby2", center, 0.01, order) for center in coef.EDGE_CENTERS for order in (4, 8)]


def tone(center, dbfs):
    tone_bin = int(round(center * SAMPLES)) | 1
    return 10 ** (dbfs / 20) * np.cos(2 * np.pi * tone_bin / SAMPLES * np.arange(SAMPLES))


def float_unstable(design):
    m = design.order // 2
    for dbfs in LEVELS_DBFS:
        run = floatloop.run_real(design.k, design.alpha, design.beta, [0] * m,
                                 tone(design.center, dbfs), blow=1e14)
        if not run.blown and np.abs(run.v).max() <= UNSTABLE_V:
            return False
    return True


def engine_bank(image):
    words = [image.get(name, 0) for name in loop.BANK_FIELDS]
    return eng_ref.Bank(words[0], words[1:3], words[3:7], words[7:11], words[11:15])


@pytest.mark.parametrize("point", coef.edge_set(), ids=lambda point: coef.edge_name(*point))
def test_edge_bank(point):
    design = coef.band_design(*point)
    realized = coef.design_scaled(design)
    reference = eng_ref.prepare(engine_bank(realized.image))
    assert reference["error"] == realized.prep_error
    assert reference["cause"] == realized.prep_cause
    if realized.prep_cause in (0, loop.CAUSE_INPUT_SUM):
        assert reference["thr"] == realized.thr
    if point in REFUSED:
        assert realized.prep_cause == loop.CAUSE_INPUT_SUM
        return
    if float_unstable(design):
        return

    # Any other stable loop must prepare and run without overload restarts
    assert not realized.prep_error
    run = floatloop.run_bank(realized.image, tone(design.center, RUN_DBFS))
    assert not run.blown
    assert run.restarts == 0
