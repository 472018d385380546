# ------------------------------------------------------------------------------
# test_fe.py  Sample path against a slot-by-slot reference
# ------------------------------------------------------------------------------

import sys

import numpy as np

from check import expect, finish, run
from mnm_model import fe, samples, sky


def reference(slot_bytes, config, first_slot):
    """Slot-by-slot reading of the sample path, written apart from fe.py."""
    out_i, out_q, gaps, blanked_total = [], [], 0, 0
    history = []
    hold = 0
    agc = []
    window = [0, 0, 0, 0]
    window_start = config.agc_start
    for offset, byte in enumerate(slot_bytes):
        time = first_slot + offset
        valid = (byte >> 4) & 1
        i_mag = (byte >> 1) & 1 if config.mode_2bit else 0
        q_mag = (byte >> 3) & 1 if config.mode_2bit else 0
        i_value = (3 if i_mag else 1) * (-1 if byte & 1 else 1) if valid else 0
        q_value = (3 if q_mag else 1) * (-1 if (byte >> 2) & 1 else 1) if valid else 0
        turn = time % 4 if config.mix == 1 else (-time) % 4 if config.mix == 2 else 0
        for _ in range(turn):
            i_value, q_value = -q_value, i_value
        gaps += not valid

        is_high = bool(valid and (abs(i_value) == 3 or abs(q_value) == 3))
        active = config.blank_enable and config.mode_2bit and time >= config.blank_from
        history.append(is_high and active)
        width = config.blank_window_m1 + 1
        count = sum(history[-width:])
        blank = False
        if active and config.blank_threshold and count >= config.blank_threshold:
            blank = True
            hold = config.blank_hold
        elif hold:
            blank = True
            hold -= 1
        if blank:
            i_value = q_value = 0
            blanked_total += bool(valid)
        out_i.append(i_value)
        out_q.append(q_value)

        if config.agc_window and time >= window_start:
            window[0] += abs(i_value) == 3
            window[1] += i_value > 0
            window[2] += abs(q_value) == 3
            window[3] += q_value > 0
            if time == window_start + config.agc_window - 1:
                agc.append((window_start, *window))
                window = [0, 0, 0, 0]
                window_start = time + 1

    def decimate(factor, threshold):
        out = []
        for index in range(-(-first_slot // factor), (first_slot + len(slot_bytes)) // factor):
            base = index * factor - first_slot
            parts = []
            for values in (out_i, out_q):
                total = sum(values[base:base + factor])
                sign = 1 if total < 0 else 0 if total > 0 else index & 1
                parts += [sign, int(abs(total) >= threshold)]
            out.append(parts[0] | parts[1] << 1 | parts[2] << 2 | parts[3] << 3)
        return np.array(out, dtype=np.uint8)

    return (np.array(out_i), np.array(out_q), decimate(4, config.dec4_threshold),
            decimate(8, config.dec8_threshold), agc, gaps, blanked_total)


def compare(name, slot_bytes, config, first_slot):
    result = fe.run(slot_bytes, config, first_slot)
    ref_i, ref_q, ref_trk, ref_snap, ref_agc, ref_gaps, ref_blanked = reference(slot_bytes, config, first_slot)
    expect(np.array_equal(result.i_value, ref_i) and np.array_equal(result.q_value, ref_q), f"{name}: slot values")
    expect(np.array_equal(result.tracking, ref_trk), f"{name}: tracking stream")
    expect(np.array_equal(result.snapshot, ref_snap), f"{name}: snapshot stream")
    got_agc = [(window.first_slot, window.i_mag, window.i_pos, window.q_mag, window.q_pos) for window in result.agc]
    expect(got_agc == ref_agc, f"{name}: AGC windows", (len(got_agc), len(ref_agc)))
    expect(result.gaps == ref_gaps and result.blanked_count == ref_blanked, f"{name}: gap and blank counts",
           (result.gaps, ref_gaps, result.blanked_count, ref_blanked))
    return result


def random_slots(rng, count, valid_fraction=0.97, high_fraction=0.3):
    data = rng.integers(0, 16, size=count).astype(np.uint8) & ~np.uint8(0x0A)
    data |= (rng.random(count) < high_fraction).astype(np.uint8) << 1
    data |= (rng.random(count) < high_fraction).astype(np.uint8) << 3
    data |= (rng.random(count) < valid_fraction).astype(np.uint8) << 4
    return data


def check_against_reference():
    rng = np.random.default_rng(3)
    data = random_slots(rng, 6000)
    compare("defaults", data, fe.FeConfig(), 0)
    compare("mix up, odd start", data, fe.FeConfig(mix=1, dec4_threshold=4, dec8_threshold=7), 13)
    compare("mix down", data, fe.FeConfig(mix=2), 6)
    compare("1-bit", data, fe.FeConfig(mode_2bit=False, blank_enable=True, blank_threshold=1), 0)
    bursty = random_slots(rng, 6000, high_fraction=0.1)
    for start in range(500, 6000, 900):
        bursty[start:start + 40] |= 0x0A
    result = compare("blanking with hold", bursty, fe.FeConfig(
        blank_enable=True, blank_window_m1=7, blank_threshold=5, blank_hold=30, blank_from=300,
        agc_window=1000, agc_start=77), 0)
    expect(result.blanked_count > 200, "blanking acts on bursts", result.blanked_count)
    compare("hold 0, window 32", bursty, fe.FeConfig(
        blank_enable=True, blank_window_m1=31, blank_threshold=9, blank_hold=0), 0)
    compare("threshold 0 is off", bursty, fe.FeConfig(blank_enable=True, blank_threshold=0, dec4_threshold=0), 0)


def check_registers_and_placement():
    config = fe.FeConfig.from_registers(0x000A0601)
    expect(config.mode_2bit and config.mix == 0 and not config.blank_enable and config.dec4_threshold == 6
           and config.dec8_threshold == 10, "FE_CTRL reset value decodes")
    config = fe.FeConfig.from_registers(0x00130D0D, 0xABCD1F05)
    expect(config.fe_ctrl() == 0x00130D0D and config.blank_cfg() == 0xABCD1F05, "register round trip")

    data = np.arange(100, dtype=np.uint8) | samples.VALID
    placed = fe.place(data, [fe.Segment(37, 0, 50), fe.Segment(200, 60, 40)], 256)
    expect(not placed[:37].any() and np.array_equal(placed[37:87], data[:50]) and not placed[87:200].any()
           and np.array_equal(placed[200:240], data[60:100]), "segments place file slots at receiver times")


def check_zero_sum_sign():
    data = np.zeros(64, dtype=np.uint8)
    result = fe.run(data, fe.FeConfig(), 0)
    fields = samples.fields(result.tracking)
    expect(np.array_equal(fields["i_sign"], np.arange(16) & 1) and np.array_equal(fields["q_sign"], np.arange(16) & 1)
           and not fields["i_mag"].any(), "gap sums take the sample index parity as sign")


def check_sky_through_mix():
    """A sky at -fs/4 with MIX = 1 equals the same sky at 0 Hz turned by a constant."""
    base = sky.make_preset("clean_one", "selftest_fe_mix", 4096)
    at_if = sky.Sky(seed="selftest_fe_mix", slots=4096, satellites=base.satellites, if_hz=-sky.IF_HZ, noise=False, bits=1)
    flat = sky.Sky(seed="selftest_fe_mix", slots=4096, satellites=base.satellites, noise=False, bits=1)
    mixed = fe.run(sky.all_slots(at_if), fe.FeConfig(mix=1), 0)
    plain = fe.run(sky.all_slots(flat), fe.FeConfig(), 0)
    expect(np.array_equal(mixed.i_value, plain.i_value) and np.array_equal(mixed.q_value, plain.q_value),
           "MIX = 1 brings a -4.092 MHz sky to 0 Hz")


if __name__ == "__main__":
    run([check_against_reference, check_registers_and_placement, check_zero_sum_sign, check_sky_through_mix])
    sys.exit(finish())
