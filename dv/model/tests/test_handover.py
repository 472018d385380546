# ------------------------------------------------------------------------------
# test_handover.py  FLL to PLL handover over the recommended gains
# ------------------------------------------------------------------------------

import math
import sys

import numpy as np

from check import expect, finish, run
import synthetic
from mnm_model import hwloop, trk

DOPPLER_HZ = 1523.7
RATE_HZ_PER_S = 0.4
RESIDUAL_HZ = 150.0
SEED_BITS = [int(bit) for bit in np.random.default_rng(71).integers(0, 2, size=400)]

# Bounds of Section 7.4.1 of the specification, in ms after the commit
LOCK_HELD_MS = 800.0
LOCK_EARLIEST_MS = 100.0
LOCK_FIRST_MS = 2000.0
RUN_DUMPS = {45.0: 1100, 35.0: 1600}
CODE_ERROR_CHIPS = {45.0: 0.5, 35.0: 0.2}


def butterworth_registers(pll_hz):
    """PLL_K1 to PLL_K3 of s^3 + 2 w s^2 + 2 w^2 s + w^3 at a noise bandwidth."""
    scale = 2.0**32 / 4.092e6
    w = pll_hz / (10.0 / 12.0)
    values = {"PLL_K1": w**3 * 1e-6 * scale, "PLL_K2": 2.0 * w**2 * 1e-3 * scale, "PLL_K3": 2.0 * w * scale}
    return {name: hwloop.coefficient_register(value) for name, value in values.items()}


GAINS = (
    ("reset gains", {}),
    ("Butterworth 15 Hz", butterworth_registers(15.0)),
    ("Butterworth 10 Hz", butterworth_registers(10.0)),
    ("Butterworth 5 Hz", butterworth_registers(5.0)),
)


def channel(seed, cn0):
    return synthetic.SyntheticChannel(
        seed, cn0, DOPPLER_HZ, synthetic.word(DOPPLER_HZ + RESIDUAL_HZ),
        synthetic.word(1.023e6 + DOPPLER_HZ / 1540.0), code_error_chips=CODE_ERROR_CHIPS[cn0], phase_cycles=0.3,
        rate_hz_per_s=RATE_HZ_PER_S, bits=SEED_BITS)


def make_dump(angle_cycles, block, amplitude=20000):
    p_i = int(round(amplitude * math.cos(2.0 * math.pi * angle_cycles)))
    p_q = int(round(amplitude * math.sin(2.0 * math.pi * angle_cycles)))
    dump = {"channel": 4, "generation": 2, "block": block, "position": 9, "host_loop": False, "sbas": False,
            "reacq_enable": False, "carr_freq": 0x00123456, "code_rate": 0x40000000}
    dump.update(zip(trk.ACC_NAMES, (p_i, p_q, 9000, 0, 9000, 0, 300, -200, 100, 50)))
    return dump


# ------------------------------------------------------------------------------
# Hold after a loss of phase lock
# ------------------------------------------------------------------------------

def check_hold():
    # The same dumps into units with and without the FLL, open loop. Ten dumps
    # on the I axis declare lock, then the prompt sits near 80 degrees, where
    # the flag clears and stays clear.
    angles = [0.0] * 10 + [0.2 + 0.001 * k for k in range(120)]
    dumps = [make_dump(angle, 100 + 64 * index) for index, angle in enumerate(angles)]
    with_fll = hwloop.LoopUnit()
    without = hwloop.LoopUnit(hwloop.LoopConfig.from_registers({"LOOP_CTRL": 0x00060500}))
    flags, differs, holds = [], [], []
    for dump in dumps:
        first = with_fll.process_dump(dict(dump))
        second = without.process_dump(dict(dump))
        flags.append(first.phase_lock)
        differs.append(first.update["carr_freq"] != second.update["carr_freq"])
        holds.append(with_fll.channels[4].unlocked)

    cleared = next(index for index in range(1, len(flags)) if flags[index - 1] and not flags[index])
    resumed = cleared + hwloop.FLL_HOLD_DUMPS
    expect(flags[0] and not any(flags[cleared:]), "lock declared at once and lost for good", cleared)
    expect(not any(differs[:resumed]) and differs[resumed],
           "the FLL is idle from the first lock until 64 dumps have left the flag clear",
           (cleared, differs.index(True) if True in differs else None))
    expect(holds[cleared - 1] == 0 and holds[resumed - 1] == hwloop.FLL_HOLD_DUMPS and max(holds) == hwloop.FLL_HOLD_DUMPS,
           "the hold count restarts at lock and saturates at 64", holds[cleared - 1:resumed + 1])
    expect(with_fll.channels[4].a_f != 0 and without.channels[4].a_f == 0,
           "only an assisting FLL keeps a frequency step of its own")


# ------------------------------------------------------------------------------
# Pull-in from the acquisition residual
# ------------------------------------------------------------------------------

def pull_in(registers, cn0, float_loop=False):
    """Closed loop from a commit at sample 0, with the epoch of each dump in ms."""
    unit = synthetic.loop_unit(registers, float_loop=float_loop)
    history = synthetic.run(channel(5, cn0), unit, RUN_DUMPS[cn0])
    flags = np.array([row[1].phase_lock for row in history])
    epochs = np.array([(row[0]["block"] * trk.BLOCK + row[0]["position"]) / 4092.0 for row in history])
    return unit, history, flags, epochs


def check_pull_in_45():
    for name, registers in GAINS:
        unit, history, flags, epochs = pull_in(registers, 45.0)
        state = unit.channels[0]
        tail = np.array([row[2] for row in history[-200:]])
        expect(flags[epochs >= LOCK_HELD_MS].all() and state.unlocked == 0 and state.a_f == 0,
               f"45 dB-Hz, {name}: phase lock held and the FLL handed over from {LOCK_HELD_MS:.0f} ms",
               epochs[~flags][-3:])
        expect(abs(tail.mean()) < 0.5, f"45 dB-Hz, {name}: carrier settled within 0.5 Hz", tail.mean())


def check_pull_in_35():
    for name, registers in GAINS:
        unit, history, flags, epochs = pull_in(registers, 35.0)
        # The first dump may declare lock from its own filters alone, so the
        # window starts after the pull-in has begun
        window = (epochs >= LOCK_EARLIEST_MS) & (epochs <= LOCK_FIRST_MS)
        expect(flags[window].any(), f"35 dB-Hz, {name}: phase lock set between {LOCK_EARLIEST_MS:.0f} and "
               f"{LOCK_FIRST_MS:.0f} ms", epochs[flags][:3])
        expect(flags[-1] and unit.channels[0].a_f == 0, f"35 dB-Hz, {name}: lock held and FLL idle at the end")


def check_float_pull_in():
    for name, registers in (GAINS[0], GAINS[3]):
        _, _, flags, epochs = pull_in(registers, 45.0, float_loop=True)
        expect(flags[epochs >= LOCK_HELD_MS].all(),
               f"45 dB-Hz, {name}: the float loop holds lock from {LOCK_HELD_MS:.0f} ms", epochs[~flags][-3:])


if __name__ == "__main__":
    run([check_hold, check_pull_in_45, check_pull_in_35, check_float_pull_in])
    sys.exit(finish())
