# ------------------------------------------------------------------------------
# test_loop.py  Discriminators, records and time base
# ------------------------------------------------------------------------------

import math
import sys

import numpy as np

from check import expect, finish, run
from mnm_model import loop, records, tbase, trk

GAIN = 1.646760258

# Residual of 14 steps plus the rounding of the angle table
ANGLE_BOUND = (math.atan(2.0**-13) / (2 * math.pi) * 65536
               + sum(abs(a - 65536 * math.atan(2.0**-i) / (2 * math.pi)) for i, a in enumerate(loop.CORDIC_ANGLES)))


def make_dump(acc, generation=1, sample=64 * 100 + 7, channel=4):
    return trk.Dump(channel=channel, generation=generation, sample=sample, acc=tuple(acc), host_loop=True)


def check_cordic():
    rng = np.random.default_rng(51)
    worst_angle = worst_magnitude = 0.0
    for _ in range(3000):
        x, y = (int(value) for value in rng.integers(-(1 << 19), 1 << 19, size=2))
        if math.hypot(x, y) < 2000:
            continue
        angle, magnitude = loop.cordic(x, y)
        exact = math.atan2(y, x) / (2 * math.pi) * 65536
        error = (angle - exact + 32768) % 65536 - 32768
        worst_angle = max(worst_angle, abs(error))
        worst_magnitude = max(worst_magnitude, abs(magnitude / (GAIN * math.hypot(x, y)) - 1))
    expect(worst_angle <= ANGLE_BOUND + 0.5, f"CORDIC angle within {ANGLE_BOUND + 0.5:.2f} LSB of atan2", worst_angle)
    expect(worst_magnitude < 2e-4, "CORDIC magnitude within 2e-4 of the gain times hypot", worst_magnitude)

    two, _ = loop.cordic(-1000, 1000, four_quadrant=False)
    four, _ = loop.cordic(-1000, 1000)
    expect(abs(two - (-8192)) <= 2 and abs(four - 24576) <= 2, "two- and four-quadrant angles of (-1, 1)", (two, four))
    expect(loop.cordic(0, 0) == (sum(loop.CORDIC_ANGLES), 0), "zero vector takes the y >= 0 branch at every step")
    try:
        loop.cordic(1 << 19, 0)
        expect(False, "inputs beyond 20 bits refused")
    except ValueError:
        expect(True, "inputs beyond 20 bits refused")


def check_discriminators():
    rng = np.random.default_rng(52)
    worst = {"pll": 0.0, "fll": 0.0, "dll": 0.0}
    invalid = 0
    for _ in range(400):
        acc = [int(value) for value in rng.integers(-60000, 60000, size=10)]
        previous_acc = [int(value) for value in rng.integers(-60000, 60000, size=10)]
        if min(math.hypot(acc[0], acc[1]), math.hypot(previous_acc[0], previous_acc[1])) < 5000:
            continue
        dump = make_dump(acc)
        previous = make_dump(previous_acc, sample=dump.sample - 4092)
        disc = loop.discriminate(dump, previous)

        p_i, p_q = acc[0], acc[1]
        pll = math.atan(p_q / p_i) / (2 * math.pi) * 65536 if p_i else math.copysign(16384, p_q)
        i_1, q_1 = previous_acc[0], previous_acc[1]
        cross, dot = i_1 * p_q - q_1 * p_i, i_1 * p_i + q_1 * p_q
        fll = math.atan(cross / dot) / (2 * math.pi) * 65536
        early, late = math.hypot(acc[2], acc[3]), math.hypot(acc[4], acc[5])
        dll = (early - late) / (early + late) * 32768
        worst["pll"] = max(worst["pll"], abs(disc.pll - pll))
        worst["fll"] = max(worst["fll"], abs(disc.fll - fll))
        worst["dll"] = max(worst["dll"], abs(disc.dll - dll))
        invalid += not disc.fll_valid
    expect(invalid == 0, "FLL valid with a previous dump of the same generation")
    expect(worst["pll"] <= ANGLE_BOUND + 0.5 and worst["fll"] <= ANGLE_BOUND + 1.5 and worst["dll"] <= 4,
           "PLL, FLL and DLL within the CORDIC bound of the float forms", worst)

    dump = make_dump([1000, 0, 0, 0, 0, 0, 0, 0, 0, 0])
    disc = loop.discriminate(dump, make_dump([1000, 0] + [0] * 8, generation=0))
    expect(not disc.fll_valid and disc.fll == 0 and disc.dll == 0, "new generation gives FLL 0 invalid, E + L = 0 gives DLL 0")
    disc = loop.discriminate(make_dump([900, 0, 700, 0, 0, 0, 0, 0, 0, 0]))
    expect(disc.dll == 32767, "DLL with L = 0 saturates to 2^15 - 1", disc.dll)
    disc = loop.discriminate(make_dump([900, 0, 0, 0, 300, 400, 0, 0, 0, 0]))
    expect(disc.dll == -32768, "DLL with E = 0 is -2^15")

    big = make_dump([131071, -131072] + [0] * 8)
    disc = loop.discriminate(big, make_dump([-131072, 131071] + [0] * 8))
    expect(disc.fll_valid and abs(disc.fll) <= 0x4000 + 2, "FLL shift handles full-scale products", disc.fll)
    expect(loop.fit_shift((1 << 19) - 1, -(1 << 19)) == 0 and loop.fit_shift(1 << 19, 0) == 1
           and loop.fit_shift(-(1 << 35), 5) == 16, "FLL shift is the smallest that fits 20 bits")


def check_records():
    acc = (1, -1, 131071, -131072, 5, -5, 77, -77, 0, -2)
    dump = make_dump(acc, generation=0x5A, sample=64 * 0x12345 + 42, channel=23)
    record = records.dump_record(dump, seq=0x9C)
    expect(record.words[0] == 0x9C5A1701 and record.words[1] == (0x2345 | (42 << 16)), "DUMP header and location",
           [hex(word) for word in record.words[:2]])
    total = sum((value & 0x3FFFF) << (18 * index) for index, value in enumerate(acc))
    expect(record.words[2:] == [(total >> (32 * k)) & 0xFFFFFFFF for k in range(6)] and record.words[2] & 0x3FFFF == 1
           and (record.words[2] >> 18) == 0x3FFF and record.words[3] & 0xF == 0xF, "accumulators packed from bit 0 of word 2")
    expect(records.decode_dump(record)["acc"] == acc and records.from_bytes(record.to_bytes()).words == record.words,
           "DUMP round trip")
    expect(records.from_hex_line(record.hex_line()).words == record.words, "hex line round trip")

    disc = loop.Disc(pll=-3, fll=200, fll_valid=True, dll=-32768, prompt_magnitude=123456)
    record = records.disc_record(dump, disc)
    decoded = records.decode_disc(record)
    expect(record.words[0] & 0xE000 == 0x2000 and record.words[2] == 0x00C8FFFD and record.words[3] == 0x8000
           and decoded["pll"] == -3 and decoded["fll"] == 200 and decoded["prompt_magnitude"] == 123456,
           "DISC fields")

    header = records.meas_hdr_record(0x123456789ABC, 0x10007, 0x800021)
    expect(header.words[1] == 0x56789ABC and header.words[2] == 0x00071234 and header.words[3] == 0x800021,
           "MEAS_HDR fields")
    meas = records.meas_record(9, 3, 1234, 1022, 0xFFFFFFFF, -5, 7, (-99) & 0xFFFFFFFF, 0x10002)
    expect(records.decode_meas(meas)["carrier_cycles"] == -5 and meas.words[7] == 2 and meas.channel == 9,
           "MEAS fields")
    acq = records.acq_record(records.ACQ_NOT_DETECTED, 0xAB, 2045, 40, 20, 0, 7, 1 << 30, [5, 4, 3, 2, 1])
    decoded = records.decode_acq(acq)
    expect(decoded["status"] == 1 and decoded["tag"] == 0xAB and decoded["code_phase"] == 2045 and decoded["bin"] == 40
           and decoded["cycles"] == (1 << 24) - 1 and decoded["energies"] == [5, 4, 3, 2, 1]
           and decoded["factor"] == 0, "ACQ fields, cycles saturate")
    acq = records.acq_record(records.ACQ_DETECTED, 1, 0x7FF, 0xFF, 0xFF, 2, 0, 0, [], factor=4)
    expect(acq.words[1] == 0x97FFFFFF and records.decode_acq(acq)["factor"] == 4
           and records.decode_acq(acq)["step"] == 2, "ACQ word 1 with FACTOR in bits 31:29", hex(acq.words[1]))
    event = records.event_record(records.EVENT_TIMEMARK, 0xABCD00000001, phase=4)
    expect(records.decode_event(event) == {"code": 1, "time": 0xABCD00000001, "phase": 4, "value": 0, "lost": False,
                                           "lost_count": 0}, "EVENT fields")
    event = records.event_record(records.EVENT_TIMEMARK, 5, lost_count=3)
    expect(event.words[1] == 0x00030101 and records.decode_event(event)["lost"]
           and records.decode_event(event)["lost_count"] == 3, "TIMEMARK word 1 with LOST and LOST_COUNT",
           hex(event.words[1]))
    event = records.event_record(records.EVENT_SKIPPED, 5, lost_count=300)
    expect(event.words[1] == 0x00FF0103 and records.decode_event(event)["lost_count"] == 255,
           "SKIPPED LOST_COUNT saturates at 255", hex(event.words[1]))
    capture = records.decode_event(records.event_record(records.EVENT_CAPTURE, 5, value=9))
    expect("lost" not in capture and capture["value"] == 9, "CAPTURE has no LOST field", capture)


def check_time_base():
    slots = tbase.epoch_slots(16368 * 5 - 100, 2, 16368 * 20)
    expect(slots == [16368 * k for k in range(6, 21, 2)], "epochs start 512 slots after MEAS_EN", slots[:2])
    expect(tbase.epoch_slots(16368 * 4 - 512, 2, 16368 * 6)[0] == 16368 * 4, "an epoch exactly 512 slots later counts")

    pulses = tbase.pps_pulses(pps_time=1000, period=5000, width=0, offset=3, enable_time=7000, last_slot=30000)
    expect([pulse.rise_slot for pulse in pulses] == [11000, 16000, 21000, 26000] and pulses[0].fall_slot == 11001,
           "late enable skips past pulses, width 0 is one slot")
    expect(tbase.pps_level(pulses, 17 + 5 * 11000 + 3, 17) == 1 and tbase.pps_level(pulses, 17 + 5 * 11000 + 2, 17) == 0
           and tbase.pps_level(pulses, 17 + 5 * 11001 + 3, 17) == 0, "pps rises OFFSET cycles after the strobe")
    expect(tbase.timemark_candidates(100.5, 0) == [(20, 3)] and tbase.timemark_candidates(100, 0) == [(20, 2), (20, 3)],
           "timemark lies two to three cycles after the edge")


if __name__ == "__main__":
    run([check_cordic, check_discriminators, check_records, check_time_base])
    sys.exit(finish())
