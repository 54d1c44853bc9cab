# OSC1 reference model tests
PY_TESTS += py:dv/model/tests/test_osc.py py:dv/unit/osc/test_osc_exact_tones.py
