# ------------------------------------------------------------------------------
# test_hwloop_case.py  C/N0 reference and spread of the top-level checks
# ------------------------------------------------------------------------------

import os
import sys

from check import expect, finish, run
from mnm_model import sky

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "tb", "top"))

import hwloop_case  # noqa: E402


def sky_of(levels):
    satellites = [sky.Satellite(prn=index + 1, code_phase=0.0, doppler=0.0, cn0=level)
                  for index, level in enumerate(levels)]
    return sky.Sky(seed="hwloop_case", slots=16368, satellites=satellites)


def check_reference():
    made = sky_of([50.0, 50.0, 50.0, 50.0])
    lowered = 50.0 - hwloop_case.cn0_reference(made, 0)
    expect(1.0 < lowered < 1.2, "three other satellites of 50 dB-Hz lower a fourth by about 1 dB", f"{lowered:.3f}")
    alone = hwloop_case.cn0_reference(sky_of([35.0]), 0)
    expect(abs(alone - 35.0) < 1e-9, "a lone satellite keeps its own C/N0", f"{alone:.3f}")


def check_sigma():
    # Rows of the table in the C/N0 section of the specification
    for cn0, window, want in ((35.0, 64, 1.0), (40.0, 256, 0.35), (45.0, 64, 0.59), (50.0, 32, 0.79)):
        sigma = hwloop_case.cn0_sigma(cn0, window)
        expect(abs(sigma - want) <= 0.011, f"sigma at {cn0:g} dB-Hz over {window} dumps", f"{sigma:.3f} dB")


if __name__ == "__main__":
    run([check_reference, check_sigma])
    sys.exit(finish())
