# ------------------------------------------------------------------------------
# test_sky.py  Sample format and sky generator checks
# ------------------------------------------------------------------------------

import math
import os
import sys
from fractions import Fraction

import numpy as np
from scipy import integrate, stats

from check import expect, finish, run, scratch_dir
from mnm_model import gold, samples, sky

MS = sky.SLOTS_PER_MS


def check_format():
    i_value, q_value = np.meshgrid([-3, -1, 1, 3], [-3, -1, 1, 3])
    i_value = np.tile(i_value.ravel(), 2)
    q_value = np.tile(q_value.ravel(), 2)
    valid = np.repeat([1, 0], 16)
    packed = samples.pack(i_value, q_value, valid)
    expect(np.array_equal(packed[:16] & 0x0F, np.array(
        [(i < 0) | ((abs(i) == 3) << 1) | ((q < 0) << 2) | ((abs(q) == 3) << 3) for i, q in zip(i_value[:16], q_value[:16])])),
        "slot byte bit layout")
    back_i, back_q, back_valid = samples.values(packed)
    expect(np.array_equal(back_i, i_value) and np.array_equal(back_q, q_value) and np.array_equal(back_valid, valid),
           "pack and unpack round trip")
    zero_i, zero_q, _ = samples.values(packed, zero_gaps=True)
    expect(not zero_i[16:].any() and not zero_q[16:].any(), "gaps read as zero")
    one_bit_i, one_bit_q, _ = samples.values(samples.to_one_bit(packed))
    expect(set(np.abs(one_bit_i)) == {1} and set(np.abs(one_bit_q)) == {1}, "1-bit mode values are +-1")

    path = os.path.join(scratch_dir(), "format.bin")
    samples.write(path, packed)
    expect(np.array_equal(samples.read(path), packed) and np.array_equal(samples.read(path, 5, 7), packed[5:12]),
           "file write and read")
    try:
        samples.write(path, np.array([0x20], dtype=np.uint8))
        expect(False, "bits above bit 4 refused")
    except ValueError:
        expect(True, "bits above bit 4 refused")


def check_determinism_and_chunks():
    made = sky.make_preset("four_sats", "selftest_chunks", 3 * sky.CHUNK_SLOTS // 2)
    whole = sky.all_slots(made)
    again = sky.all_slots(sky.make_preset("four_sats", "selftest_chunks", 3 * sky.CHUNK_SLOTS // 2))
    other = sky.all_slots(sky.make_preset("four_sats", "selftest_chunks_b", 3 * sky.CHUNK_SLOTS // 2))
    expect(np.array_equal(whole, again), "same seed name gives the same file")
    expect(np.mean(whole != other) > 0.3, "another seed name gives another file")
    start = sky.CHUNK_SLOTS - 777
    expect(np.array_equal(sky.render(made, start, 5000), whole[start:start + 5000]), "render across a chunk edge equals the file")

    out = scratch_dir()
    sample_path, truth_path, _ = sky.write(made, out, "roundtrip")
    reread = sky.load_truth(truth_path)
    expect(np.array_equal(samples.read(sample_path), whole), "sample file holds the rendered slots")
    expect(np.array_equal(sky.render(reread, 0, 20000), whole[:20000]), "sky rebuilt from truth renders the same")


def check_phase_precision():
    sat = sky.Satellite(prn=7, code_phase=511.3, doppler=-4321.123, doppler_rate=-0.73, nav="none", carrier_phase=0.25)
    slot = 3 * 1000 * MS + 12345
    fs = Fraction(16368000)
    exact = Fraction(sat.carrier_phase) + Fraction(sat.doppler) * slot / fs + Fraction(sat.doppler_rate) / 2 * slot**2 / fs**2
    error = abs(float(sat.carrier_cycles_at(slot) - exact))
    expect(error < 1e-9, "carrier phase after 3 s exact to 1e-9 cycles", error)

    code_exact = Fraction(sat.code_phase) + Fraction(slot, 16) + (exact - Fraction(sat.carrier_phase)) / 1540
    code_exact -= 1023 * math.floor(code_exact / 1023)
    error = abs(float(sat.code_phase_at(slot) - code_exact))
    expect(error < 1e-9, "code phase after 3 s exact to 1e-9 chips", error)

    rate = lambda t: 1.023e6 * (1.0 + (sat.doppler + sat.doppler_rate * t) / 1575.42e6)
    seconds = slot / 16.368e6
    integral, _ = integrate.quad(rate, 0.0, seconds, epsabs=1e-9)
    expected = (sat.code_phase + integral) % 1023
    expect(abs(sat.code_phase_at(slot) - expected) < 1e-6, "code phase follows the carrier-aided code rate")

    made = sky.Sky(seed="selftest_phase", slots=slot + 10, satellites=[sat], noise=False)
    phasor = sky.carrier_phasor(made, sat, slot - 5000, 5000)
    direct = np.exp(2j * np.pi * sat.carrier_cycles_at(np.arange(slot - 5000, slot)))
    expect(np.abs(phasor - direct).max() < 1e-10, "chunked phasor equals the closed form")


def independent_replica(sat, slot, if_hz=0.0):
    """Per-slot signal from the truth formulas, without the chunk renderer."""
    chips, _ = sat.code_position(slot)
    code = gold.ca_code(sat.g2_init)[chips % 1023].astype(float)
    if sat.nav != "none":
        code *= 1 - 2 * np.asarray(sat.symbols)[sat.symbol_index(chips // 1023)]
    phase = sat.carrier_cycles_at(slot) + if_hz * slot / 16.368e6
    return code * np.exp(2j * np.pi * phase)


def check_signal_shape():
    made = sky.make_preset("four_sats", "selftest_shape", 20 * MS)
    made.noise = False
    rng = np.random.default_rng(5)
    for sat in made.satellites:
        start = int(rng.integers(0, made.slots - 40000))
        slot = np.arange(start, start + 40000)
        mine = sky.satellite_signal(made, sat, start, slot.size) / sat.amplitude(1.0)
        expect(np.abs(mine - independent_replica(sat, slot)).max() < 1e-9, f"PRN {sat.prn} signal equals truth formulas")
        epochs = sat.code_epoch_at(slot)
        symbols = sat.symbol_index(epochs)
        edges = np.flatnonzero(np.diff(symbols))
        expect(np.all((epochs[edges + 1] + sat.symbol_offset) % 20 == 0), f"PRN {sat.prn} symbol edges on 20th code epochs")

    single = sky.make_preset("clean_one", "selftest_if", 2 * MS)
    plus = sky.Sky(seed="selftest_if", slots=2 * MS, satellites=single.satellites, if_hz=sky.IF_HZ, noise=False)
    minus = sky.Sky(seed="selftest_if", slots=2 * MS, satellites=single.satellites, if_hz=-sky.IF_HZ, noise=False)
    base = sky.analog(single, 0, 2 * MS)
    turn = np.array([1, 1j, -1, -1j])[np.arange(2 * MS) % 4]
    expect(np.abs(sky.analog(plus, 0, 2 * MS) - base * turn).max() < 1e-12, "IF +fs/4 is a quarter turn per slot")
    expect(np.abs(sky.analog(minus, 0, 2 * MS) - base * np.conj(turn)).max() < 1e-12, "IF -fs/4 is a quarter turn back")

    one_bit = sky.Sky(seed="selftest_if", slots=2 * MS, satellites=single.satellites, bits=1, noise=False)
    i_value, q_value, _ = samples.values(sky.all_slots(one_bit))
    expect(np.array_equal(i_value < 0, base.real < 0) and np.array_equal(q_value < 0, base.imag < 0)
           and set(np.abs(i_value)) == {1}, "1-bit samples are the signs of the signal")


def check_statistics():
    for threshold in (1.0, 1.5):
        made = sky.make_preset("noise_only", "selftest_noise", 200000, threshold_sigma=threshold)
        bits = samples.fields(sky.all_slots(made))
        expected = 2 * stats.norm.sf(threshold)
        high = np.concatenate([bits["i_mag"], bits["q_mag"]]).mean()
        expect(abs(high - expected) < 0.004, f"magnitude-high fraction at {threshold} sigma", (high, expected))
        expect(abs(bits["i_sign"].mean() - 0.5) < 0.005, f"sign balance at {threshold} sigma")

    pulses = sky.make_preset("blank_pulses", "selftest_pulses", 5 * MS)
    fields = samples.fields(sky.all_slots(pulses))
    inside = np.zeros(pulses.slots, dtype=bool)
    for pulse in pulses.pulses:
        inside[pulse.start:pulse.start + pulse.length] = True
    expect(len(pulses.pulses) > 3 and fields["i_mag"][inside].mean() > 0.85, "pulses drive the magnitude high")

    gapped = sky.make_preset("gaps", "selftest_gaps", 20 * MS)
    valid = samples.fields(sky.all_slots(gapped))["valid"].astype(bool)
    expected = np.ones(gapped.slots, dtype=bool)
    for gap in gapped.gaps:
        expected[gap.start:gap.start + gap.length] = False
    expect(len(gapped.gaps) > 2 and np.array_equal(valid, expected), "valid bit low exactly on gap slots")


def check_correlation():
    made = sky.make_preset("four_sats", "selftest_corr", 10 * MS)
    i_value, q_value, _ = samples.values(sky.all_slots(made))
    received = i_value + 1j * q_value
    gain = 2 * stats.norm.pdf(0.0) + 4 * stats.norm.pdf(1.0)
    noise = math.sqrt(MS * np.mean(np.abs(received) ** 2) / 2)
    for sat in made.satellites:
        slot = np.arange(made.slots)
        replica = independent_replica(sat, slot)
        blocks = (received * np.conj(replica)).reshape(-1, MS).sum(axis=1)
        power = np.mean(np.abs(blocks) ** 2) - 2 * noise**2
        measured = math.sqrt(max(power, 0.0))
        expected = gain * sat.amplitude(1.0) * MS
        wrong = sat.code_phase - 7.0 if sat.code_phase >= 7.0 else sat.code_phase + 7.0
        shifted = sky.Satellite(**{**sat.__dict__, "code_phase": wrong})
        off = (received * np.conj(independent_replica(shifted, slot))).reshape(-1, MS).sum(axis=1)
        tolerance = 4 * noise / math.sqrt(blocks.size) + 0.05 * expected
        expect(abs(measured - expected) < tolerance, f"PRN {sat.prn} at {sat.cn0:.0f} dB-Hz correlates as predicted",
               (measured, expected))
        expect(np.abs(off).mean() < 2 * noise, f"PRN {sat.prn} seven chips off stays in the noise")


def check_signal_stop():
    sat = sky.Satellite(prn=9, code_phase=100.25, doppler=1234.5, doppler_rate=0.2, carrier_phase=0.4)
    stop = 3 * MS + 77
    ended = sky.Satellite(**{**sat.__dict__, "symbols": None, "stop_slot": stop})
    made = sky.Sky(seed="stop", slots=5 * MS, satellites=[sat], noise=False)
    cut = sky.Sky(seed="stop", slots=5 * MS, satellites=[ended], noise=False)
    for start, count in ((0, 5 * MS), (stop - 10, 20), (stop + 5, 100)):
        whole = sky.analog(made, start, count)
        mine = sky.analog(cut, start, count)
        before = max(0, min(stop - start, count))
        expect(np.array_equal(mine[:before], whole[:before]), f"signal unchanged before its stop ({start}, {count})")
        expect(not np.any(mine[before:]), f"signal is zero from its stop slot ({start}, {count})")
    reread = sky.from_truth(sky.truth(cut))
    expect(reread.satellites[0].stop_slot == stop, "stop slot kept in the truth")


if __name__ == "__main__":
    run([check_format, check_determinism_and_chunks, check_phase_precision, check_signal_shape,
         check_statistics, check_correlation, check_signal_stop])
    sys.exit(finish())
