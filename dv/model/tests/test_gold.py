# ------------------------------------------------------------------------------
# test_gold.py  Gold generator and PRN table checks
# ------------------------------------------------------------------------------

import sys

import numpy as np

from check import expect, finish, run
from mnm_model import gold

# First ten chips in octal (IS-GPS-200, Table 3-I)
FIRST_CHIPS_OCTAL = {
    1: "1440",  2: "1620",  3: "1710",  4: "1744",  5: "1133",  6: "1455",  7: "1131",  8: "1454",
    9: "1626",  10: "1504", 11: "1642", 12: "1750", 13: "1764", 14: "1772", 15: "1775", 16: "1776",
    17: "1156", 18: "1467", 19: "1633", 20: "1715", 21: "1746", 22: "1763", 23: "1063", 24: "1706",
    25: "1743", 26: "1761", 27: "1770", 28: "1774", 29: "1127", 30: "1453", 31: "1625", 32: "1712",
}


def periodic_correlation(a, b):
    spectrum = np.fft.fft(a.astype(float)) * np.conj(np.fft.fft(b.astype(float)))
    return np.rint(np.fft.ifft(spectrum).real).astype(int)


def check_first_chips():
    bad = []
    for prn, text in FIRST_CHIPS_OCTAL.items():
        bits = gold.ca_bits(gold.g2_init(prn))[:10]
        word = int("".join(str(int(bit)) for bit in bits), 2)
        if word != int(text, 8):
            bad.append(prn)
    expect(not bad, "first ten chips of PRN 1..32 match the octal table", bad)


def check_delay_derivations():
    g2_sequence = gold.register_sequence(gold.ALL_ONES, gold.G2_TAP_MASK)
    bad = []
    for prn, delay in gold.G2_DELAY.items():
        by_output = 0
        for k in range(10):
            by_output |= int(g2_sequence[(k - delay) % 1023]) << k
        running = gold.g2_init_by_running(delay)
        jumped = gold.g2_init_from_delay(delay)
        if not by_output == running == jumped == gold.g2_init(prn):
            bad.append(prn)
    expect(not bad, "G2 state from delay agrees three ways for all 71 PRNs", bad)
    states = {gold.g2_init(prn) for prn in gold.G2_DELAY}
    expect(len(states) == len(gold.G2_DELAY) and 0 not in states, "G2 states distinct and nonzero")


def check_register_model():
    for prn in (1, 17, 32, 120, 158):
        state = gold.g2_init(prn)
        generator = gold.GoldGenerator(state)
        stepped = np.array([generator.next_bit() for _ in range(2 * 1023)], dtype=np.uint8)
        expect(np.array_equal(stepped, np.tile(gold.ca_bits(state), 2)), f"PRN {prn} stepped generator matches, period 1023")
        expect(generator.state() == (gold.ALL_ONES, state), f"PRN {prn} registers return after two periods")

        g2 = gold.stages_from_register(state)
        expect(gold.register_from_stages(g2) == state, f"PRN {prn} stage mapping round trip")
        expect(all(g2[10 - k - 1] == (state >> k) & 1 for k in range(10)), f"PRN {prn} g2[s] = G2_INIT[10 - s]")

    rng = np.random.default_rng(11)
    bad = 0
    for _ in range(50):
        state = int(rng.integers(1, 1024))
        count = int(rng.integers(0, 1023))
        expected = state
        for _ in range(count):
            expected = gold.step_register(expected, gold.G2_TAP_MASK)
        bad += gold.jump_register(state, gold.G2_TAP_MASK, count) != expected
    expect(bad == 0, "matrix-power jump equals single steps", bad)


def check_correlation():
    codes = {prn: gold.code_for_prn(prn) for prn in gold.G2_DELAY}
    pairs = [(1, 2), (3, 19), (7, 31), (12, 120), (24, 138), (125, 158), (5, 6)]
    for a, b in pairs:
        values = set(periodic_correlation(codes[a], codes[b]).tolist())
        expect(values <= {-65, -1, 63}, f"cross-correlation PRN {a} and {b} is three-valued", values)
    for prn in (1, 133):
        auto = periodic_correlation(codes[prn], codes[prn])
        expect(auto[0] == 1023 and set(auto[1:].tolist()) <= {-65, -1, 63}, f"PRN {prn} autocorrelation")


if __name__ == "__main__":
    run([check_first_chips, check_delay_derivations, check_register_model, check_correlation])
    sys.exit(finish())
