# ------------------------------------------------------------------------------
# test_sleep.py  Wake time, propagation and tracking across sleep
# ------------------------------------------------------------------------------

import sys

import numpy as np

from check import expect, finish, run
from mnm_model import fe, gold, hwloop, records, sky, sleep, tbase, trk

MASK32 = (1 << 32) - 1


# ------------------------------------------------------------------------------
# Receiver time at wake
# ------------------------------------------------------------------------------

def check_wake_time():
    # 2^11 ticks of 32.768 kHz are 62.5 ms, or 5,115,000 core cycles
    cal = 5_115_000
    expect(sleep.elapsed_slots(2048, cal, 11) == 1_023_000, "one window of ticks gives its slots")
    expect(sleep.elapsed_slots(1, cal, 11) == 500, "one tick is 499.51 slots, rounded to 500")
    expect(sleep.elapsed_slots(3, 5 * 2048 + 5 * 1024, 11) == 5, "a half slot rounds up",
           sleep.elapsed_slots(3, 5 * 2048 + 5 * 1024, 11))
    expect(sleep.elapsed_slots(4096, 4 * cal, 13) == 2 * 1_023_000, "CAL_AVG windows divide the count")
    expect(sleep.elapsed_slots(1000, sleep.NOMINAL_CAL_VALUE, sleep.NOMINAL_CAL_LOG) == 499_512,
           "nominal calibration is 499.51171875 slots per tick")
    t1 = sleep.wake_time((1 << 48) - 10, 1, cal, 11)
    expect(t1 == 490, "receiver time wraps at 2^48", t1)
    expect(sleep.resume_block(255) == 8 and sleep.resume_block(256) == 9, "R is floor(t1 / 256) + 8")
    span = sleep.Sleep(stop_block=1000, t0=1000 * 256 + 37, ticks=9830, cal_value=cal, cal_log=11)
    expect(span.samples == 64 * (span.resume_block - 1000) and span.t1 == 1000 * 256 + 37 + 4_910_200,
           "sleep of 9830 ticks", (span.t1, span.resume_block))


# ------------------------------------------------------------------------------
# Propagation against stepping one sample at a time
# ------------------------------------------------------------------------------

def step_reference(phase, freq, chip, frac, rate, count):
    """Section 6.2 step 4 and the wrap and epoch rules of Section 6.3,
    applied sample by sample."""
    freq = trk.signed(freq, 32)
    wraps = epochs = carries = 0
    for _ in range(count):
        new_phase = (phase + freq) & MASK32
        if freq >= 0 and new_phase < phase:
            wraps += 1
        elif freq < 0 and new_phase > phase:
            wraps -= 1
        phase = new_phase
        frac += rate
        if frac >> 32:
            frac &= MASK32
            carries += 1
            chip += 1
            if chip == gold.CODE_LENGTH:
                chip = 0
                epochs += 1
    return phase, wraps, chip, frac, epochs, carries


PROPAGATION_CASES = (
    # phase, freq (signed), chip, frac, rate, samples
    (0x12345678, 1_570_000, 1022, 0xFFFFFF00, 0x40000000, 4096),
    (0x00000010, -1_570_000, 1022, 0xC0000000, 0x40000000 + 3000, 3072),
    (0xFFFFFFF0, 0, 0, 0, 0x3FFFF000, 2048),
    (0x80000000, -2_000_000_000, 511, 0x7FFFFFFF, 0x40001234, 5000),
    (0x00000000, 2_147_483_647, 1021, 0xFFFFFFFF, 0xFFFFFFFF, 1030),
    (0x00000001, -1, 1022, 0, 1 << 30, 64),
)


def check_propagation_arithmetic():
    for case in PROPAGATION_CASES:
        phase, freq, chip, frac, rate, count = case
        moved = sleep.propagate(phase, freq & MASK32, chip, frac, rate, count)
        want = step_reference(phase, freq, chip, frac, rate, count)
        got = (moved.carr_phase, moved.carr_cycles, moved.code_chip, moved.code_frac, moved.code_epochs,
               moved.chip_carries)
        expect(got == want and moved.chip_steps == want[5] % gold.CODE_LENGTH,
               f"propagation over {count} samples at F = {freq}, chip {chip}", (got, want))


def check_filter_rates():
    config = hwloop.LoopConfig.from_registers()

    # d = 0x3C28 = 15400, CODE_AID(d) = (43577 x 15400) >>> 10 = 655357 and
    # X = 0x40000000 x 2^16 - 70000 + 655357 = 0x40000000 x 2^16 + 585357
    state = hwloop.ChannelLoop(generation=4, b=(0x01003C28 << 16) | 0xBEEF, c=-70000, f0=0x01000000,
                               v0=0x40000000, a=123456)
    got = sleep.filter_rates(state, config)
    expect(got == (0x01003C28, 0x40000008), "filter rates from B, F0, V0 and C", [hex(value) for value in got])

    # B = -327681 gives F = floor(B / 2^16) = -6. F - F0 wraps to -2^31 and
    # is clamped to -2^25, so CODE_AID gives -43577 x 2^15 and V = 0x40000000 -
    # ceil(1427931136 / 2^16) = 0x40000000 - 21789
    state = hwloop.ChannelLoop(generation=4, b=-327681, c=0, f0=0x7FFFFFFA, v0=0x40000000)
    got = sleep.filter_rates(state, config)
    expect(got == (0xFFFFFFFA, 0x3FFFAAE3), "negative filter rate and clamped code aiding",
           [hex(value) for value in got])

    # Which rates a channel is propagated with
    unit = hwloop.LoopUnit(config)
    unit.channels[5] = hwloop.ChannelLoop(generation=4, b=(0x01003C28 << 16) | 0xBEEF, c=-70000, f0=0x01000000,
                                          v0=0x40000000)
    context = (0x00FFF000, 0x40000123)
    cases = (
        ("hardware loop with current loop state", 5, 4, False, (0x01003C28, 0x40000008)),
        ("host loop", 5, 4, True, context),
        ("loop state of an older generation", 5, 5, False, context),
        ("no loop state", 6, 4, False, context),
    )
    for name, channel, generation, host_loop, want in cases:
        got = sleep.propagation_rates(unit, channel, generation, host_loop, *context)
        expect(got == want, f"propagation rates: {name}", [hex(value) for value in got])

    moved = sleep.propagate(0x10000000, 0xFFFFFFFA, 1000, 0, 0x40000008, 1 << 26)
    expect((moved.carr_phase, moved.carr_cycles, moved.carr_freq, moved.code_rate)
           == (0xF8000000, -1, 0xFFFFFFFA, 0x40000008), "answer carries the propagation rates",
           (hex(moved.carr_phase), moved.carr_cycles))


def check_propagation_engine():
    """The engine model run over the same blocks sums the same wraps and
    epochs and ends at the same phases."""
    blocks = 48
    zeros = np.zeros(blocks * trk.BLOCK, dtype=np.uint8)
    stream = trk.Stream(zeros, 0)
    for case in PROPAGATION_CASES[:4]:
        phase, freq, chip, frac, rate, _ = case
        count = blocks * trk.BLOCK
        program = trk.Program(g2_init=gold.g2_init(9), code_chip=chip, code_frac=frac, code_rate=rate,
                              carr_phase=phase, carr_freq=freq)
        state = trk.ChannelState(channel=0)
        state.full(0, program)
        trk.advance(state, stream, count)
        # The flags of sample 0 are clear after a commit, and those of the
        # sample after the run belong to the propagated interval.
        engine = (state.phase, state.wraps + state.wrap_flag, state.chip, state.frac,
                  state.epochs + int(state.epoch_flag))
        moved = sleep.propagate(phase, freq & MASK32, chip, frac, rate, count)
        got = (moved.carr_phase, moved.carr_cycles, moved.code_chip, moved.code_frac, moved.code_epochs)
        expect(got == engine, f"propagation equals the engine model over {blocks} blocks at F = {freq}",
               (got, engine))


def check_gold_jump():
    for prn, chip, steps in ((1, 1020, 3), (14, 1022, 1022), (22, 0, 517), (131, 700, 1000), (31, 5, 0)):
        g2_init = gold.g2_init(prn)
        g1, g2 = sleep.gold_state_at(g2_init, chip)
        generator = gold.GoldGenerator(g2_init)
        for _ in range(chip):
            generator.step()
        expect((g1, g2) == generator.state(), f"PRN {prn}: registers for chip {chip} by jump and by stepping")
        for _ in range(steps):
            generator.step()
        jumped = sleep.gold_jump(g1, g2, steps)
        code = gold.ca_bits(g2_init)
        expect(jumped == generator.state() and (jumped[0] ^ jumped[1]) & 1 == code[(chip + steps) % 1023],
               f"PRN {prn}: jump of {steps} chips equals single steps and gives chip {(chip + steps) % 1023}")


# ------------------------------------------------------------------------------
# Epochs and pulses in a sleep
# ------------------------------------------------------------------------------

def check_moved_events():
    period = 10 * sky.SLOTS_PER_MS
    epochs = list(range(0, 60 * period + 1, period))
    span = sleep.Sleep(stop_block=(12 * period) // 256, t0=(12 * period) // 256 * 256 + 100, ticks=10000,
                       cal_value=5_115_000, cal_log=11)
    kept, skipped = sleep.moved_epochs(epochs, [span])
    start = 256 * span.resume_block
    inside = [slot for slot in epochs if slot // 4 // 64 >= span.stop_block and slot < start]
    expect(skipped == [len(inside)] and len(inside) == 31 and kept[11] == 11 * period
           and kept[12] == -(-start // period) * period, "epochs in the sleep skipped, next at a multiple after R",
           (skipped, kept[11:13]))
    # An epoch whose latch block is the block before S is still produced
    last = (12 * period) // 256
    edge = sleep.Sleep(stop_block=last + 1, t0=(last + 1) * 256, ticks=100, cal_value=5_115_000, cal_log=11)
    kept, skipped = sleep.moved_epochs([12 * period, 13 * period], [edge])
    expect(kept == [12 * period, 13 * period] and skipped == [0], "epoch latched in the block before S kept")
    edge = sleep.Sleep(stop_block=last, t0=last * 256, ticks=100, cal_value=5_115_000, cal_log=11)
    kept, skipped = sleep.moved_epochs([12 * period, 13 * period], [edge])
    expect(kept == [13 * period] and skipped == [1], "epoch latched in block S skipped")
    pulses = tbase.pps_pulses(3 * period, 25 * period, 10, 2, 0, 60 * period)
    kept, skipped = sleep.moved_pulses(pulses, [span])
    expect([pulse.rise_slot for pulse in kept] == [3 * period, 53 * period] and skipped == [1],
           "pulse in the sleep skipped", ([pulse.rise_slot for pulse in kept], skipped))
    record = sleep.skipped_record(span, 31, 1, lost_count=300)
    expect(record.words[1] == 3 | 1 << 8 | 255 << 16 and record.words[2] | record.words[3] << 32 == span.t1
           and record.words[4] == 31 | 1 << 16 and record.words[5] | record.words[6] << 32 == span.t0,
           "SKIPPED record words", record.words)


# ------------------------------------------------------------------------------
# PPS move with PPS_PERIOD and PPS_CTRL writes around the set
# ------------------------------------------------------------------------------

def pps_case(extra, set_cycle=50000):
    """Pulses due at 344 + k x 2679 with OFFSET 3 and WIDTH 27, slot 0 at
    cycle 0, and a sleep noted at t0 = 8983 whose set gives t1 = 26466, so
    Q = 11060 and T_R = 28416. extra holds (cycle after the set, address,
    value)."""
    writes = [sleep.PpsWrite(10, sleep.PPS_PERIOD, 2679), sleep.PpsWrite(11, sleep.PPS_TIME_LO, 344),
              sleep.PpsWrite(20, sleep.PPS_CTRL, 27 << 8 | 3 << 4 | 1)]
    writes += [sleep.PpsWrite(set_cycle + offset, address, value) for offset, address, value in extra]
    clock = sleep.SlotClock((0, 0), [(set_cycle + 3, 26466)])
    wake = sleep.PpsWake(note_cycle=5 * 8983 + 1, set_cycle=set_cycle, resume_block=sleep.resume_block(26466))
    return sleep.pps_run(writes, [wake], clock, set_cycle + 5 * 40000)


def rises(run, after=0):
    return [pulse.slot for pulse in run.pulses if pulse.slot > after]


def check_pps_moves():
    run = pps_case([])
    expect(rises(run, 0)[:4] == [344, 3023, 5702, 8381] and run.moves[0].due == 11060 and not run.undecided,
           "PPS before the sleep, Q = 11060", (rises(run)[:5], run.moves[0]))
    expect(run.moves[0].moved == 29813 and run.moves[0].skipped == {7} and rises(run, 8381)[:2] == [29813, 32492],
           "Q moved on the grid of 2679 to 29813 with 7 skipped", (run.moves[0], rises(run, 8381)[:2]))
    expect(run.pulses[3].fall == 5 * (8381 + 27) + 3, "pulse falls WIDTH slots after its rise")
    for offset in (2, 48, 52):
        run = pps_case([(offset, sleep.PPS_PERIOD, 352)])
        expect(run.moves[0].moved == 29813 and run.moves[0].skipped == {7}
               and rises(run, 8381)[:3] == [29813, 30165, 30517],
               f"PPS_PERIOD 352 written {offset} cycles after the set keeps P and sets the next distance",
               (run.moves[0], rises(run, 8381)[:3]))
    for offset in (-12, 1):
        run = pps_case([(offset, sleep.PPS_PERIOD, 352)])
        expect(run.moves[0].moved == 28660 and run.moves[0].skipped == {50} and rises(run, 8381)[:2] == [28660, 29012],
               f"PPS_PERIOD 352 written {offset} cycles from the set is P", (run.moves[0], rises(run, 8381)[:2]))
    run = pps_case([(1, sleep.PPS_PERIOD, 0)])
    expect(run.moves[0].skipped == {1} and rises(run, 8381) == [], "P = 0 skips the pulse and none follows",
           (run.moves[0], rises(run, 8381)))
    run = pps_case([(20, sleep.PPS_PERIOD, 0)])
    expect(run.moves[0].skipped == {7} and rises(run, 8381) == [29813], "0 written after the set ends with the moved pulse",
           rises(run, 8381))
    for offset, counts in ((10, {0}), (49, {0}), (50, {0}), (51, {7}), (60, {7})):
        run = pps_case([(offset, sleep.PPS_CTRL, 27 << 8 | 3 << 4)])
        expect(run.moves[0].skipped == counts and rises(run, 8381) == [],
               f"EN cleared {offset} cycles after the set", (run.moves[0], rises(run, 8381)))
    run = pps_case([(10, sleep.PPS_CTRL, 27 << 8 | 3 << 4), (14, sleep.PPS_TIME_LO, 27000),
                    (30, sleep.PPS_CTRL, 27 << 8 | 3 << 4 | 1)])
    expect(run.moves[0].skipped == {0} and rises(run, 8381)[:2] == [27000, 29679],
           "EN set again after a clear in the move starts from PPS_TIME", (run.moves[0], rises(run, 8381)[:2]))

    # A write three cycles before a rise sets the distance after that pulse
    rise = 5 * 3023 + 3
    run = pps_case([(rise - 3 - 50000, sleep.PPS_PERIOD, 1000)])
    expect(rises(run)[:4] == [344, 3023, 4023, 5023], "write 3 cycles before a rise", rises(run)[:4])
    run = pps_case([(rise - 2 - 50000, sleep.PPS_PERIOD, 1000)])
    expect(rises(run)[:4] == [344, 3023, 5702, 6702], "write 2 cycles before a rise", rises(run)[:4])
    run = pps_case([(-(50000 - 5 * 8983 - 1), sleep.PPS_PERIOD, 352)])
    expect(run.moves[0].due == 11060 and run.moves[0].moved == 28660, "write at the note cycle is P", run.moves[0])


# ------------------------------------------------------------------------------
# Tracking across a sleep on a sky
# ------------------------------------------------------------------------------

def sleep_sky(ms, seed):
    made = sky.make_preset("four_sats", seed, int(sky.SLOTS_PER_MS * ms))
    path = fe.stream_from_sky(made, fe.FeConfig(), 0, made.slots)
    return made, trk.Stream(path.tracking, path.tracking_first), path.tracking.size // trk.BLOCK - 1


def check_truth_after_sleep():
    """Channels programmed from the truth, propagated over 300 ms with the
    wake time from the calibration, stay within the pull-in range."""
    made = sky.make_preset("four_sats", "sleep_truth", int(sky.SLOTS_PER_MS * 10))
    cal = 5_115_000
    worst_code = worst_freq = worst_phase = 0.0
    for index, sat in enumerate(made.satellites):
        block = 100 + index
        program = trk.program_from_truth(made, sat, block, 0, 0, host_loop=False)
        ticks = 9830 + 7 * index
        t0 = block * 256 + 13 * index
        span = sleep.Sleep(stop_block=block, t0=t0, ticks=ticks, cal_value=cal, cal_log=11)
        true_slots = ticks * sky.SLOT_RATE_HZ / 32768.0
        expect(abs(span.t1 - t0 - true_slots) <= 0.5, f"satellite {index}: t1 within half a slot of the truth",
               span.t1 - t0 - true_slots)
        moved = sleep.propagate(program.carr_phase, program.carr_freq & MASK32, program.code_chip,
                                program.code_frac, program.code_rate, span.samples)
        state = hwloop.NcoState(channel=index, generation=1, sample=span.resume_block * trk.BLOCK,
                                carr_phase=moved.carr_phase, chip=moved.code_chip, code_frac=moved.code_frac,
                                carr_freq=program.carr_freq & MASK32, code_rate=program.code_rate)
        (_, phase, freq, code), = hwloop.truth_errors([state], made, sat)
        # Whole epochs against the truth's code count
        start_slot = block * 256 + 1.5
        end_slot = span.resume_block * 256 + 1.5
        truth_epochs = int(sat.code_epoch_at(int(end_slot))) - int(sat.code_epoch_at(int(start_slot)))
        truth_cycles = float(sat.carrier_cycles_at(end_slot) - sat.carrier_cycles_at(start_slot))
        cycles = moved.carr_cycles + (moved.carr_phase - program.carr_phase) / 2.0**32
        expect(abs(moved.code_epochs - truth_epochs) <= 1 and abs(cycles - truth_cycles) < 0.25,
               f"satellite {index}: {moved.code_epochs} epochs and {cycles:.2f} cycles against the truth",
               (truth_epochs, truth_cycles))
        worst_code = max(worst_code, abs(code))
        worst_freq = max(worst_freq, abs(freq))
        worst_phase = max(worst_phase, abs(phase))
    # A DLL with one-chip spacing pulls in from half a chip, and the carrier
    # was not moved by a rate, so only the Doppler rate is left.
    expect(worst_code < 0.1 and worst_freq < 1.0, "code and frequency after 300 ms of sleep inside the pull-in range",
           (worst_code, worst_freq, worst_phase))


def check_closed_loop_sleep():
    made, stream, last_block = sleep_sky(260, "sleep_closed")
    commits = [trk.Commit(block=20 + channel, channel=channel, kind=trk.FULL,
                          program=trk.program_from_truth(made, made.satellites[channel], 20 + channel, 0, 0,
                                                         host_loop=False, code_error=0.05, doppler_error=5.0))
               for channel in range(2)]
    cal = 5_115_000
    stop = 1500
    ticks = 130
    spans = [sleep.Sleep(stop_block=stop, t0=stop * 256 + 40, ticks=ticks, cal_value=cal, cal_log=11)]
    resume = spans[0].resume_block
    out = sleep.run_closed_loop(stream, commits, last_block, spans)
    plain = hwloop.run_closed_loop(stream, commits, stop - 1)

    expect(len(out.wakes) == 2 and all(wake.resume_block == resume for wake in out.wakes),
           "both channels propagated to R", [wake.resume_block for wake in out.wakes])
    expect([dump["block"] for dump in out.dumps if dump["block"] < stop]
           == [dump["block"] for dump in plain.dumps if dump["block"] < stop], "dumps before S unchanged")
    expect(not [dump for dump in out.dumps if stop <= dump["block"] < resume], "no dump between S and R")
    for channel in range(2):
        dumps = [dump for dump in out.dumps if dump["channel"] == channel]
        blocks = [dump["block"] * 64 + dump["position"] for dump in dumps]
        first_after = next(dump for dump in dumps if dump["block"] >= resume)
        wake = next(wake for wake in out.wakes if wake.channel == channel)
        epoch_after_r = resume * 64 + -(-((gold.CODE_LENGTH - wake.after.chip << 32) - wake.after.code_frac)
                                           // wake.after.code_rate)
        expect(all(b > a for a, b in zip(blocks, blocks[1:])), f"channel {channel}: dumps in epoch order once")
        expect(first_after["block"] * 64 + first_after["position"] > epoch_after_r,
               f"channel {channel}: first epoch after R gives no dump")
        merged = [update for update in wake.updates_merged if update["applied"]]
        expect(wake.before.carr_freq == (merged[-1]["carr_freq"] if merged else wake.before.carr_freq),
               f"channel {channel}: pending update merged at S")

        # The loop state at S from a run that ends before S
        loop_state = plain.unit.channels[channel]
        freq = (loop_state.b & hwloop.MASK48) >> 16
        step = max(-(1 << 25), min((1 << 25) - 1, trk.signed(freq - loop_state.f0, 32)))
        rate = (((loop_state.v0 << 16) + loop_state.c + ((43577 * step) >> 10)) & hwloop.MASK48) >> 16
        moved = wake.propagation
        samples = 64 * (resume - stop)
        expect((moved.carr_freq, moved.code_rate) == (freq, rate),
               f"channel {channel}: propagated with the filter rates",
               (moved.carr_freq, moved.code_rate, freq, rate))
        expect(moved.carr_phase == (wake.before.carr_phase + trk.signed(freq, 32) * samples) & MASK32
               and (wake.after.carr_freq, wake.after.code_rate) == (freq, rate),
               f"channel {channel}: phase advanced and channel resumed at the filter rates")
        expect(freq != wake.before.carr_freq, f"channel {channel}: filter rate differs from the context rate",
               (freq, wake.before.carr_freq))
        expect((first_after["carr_freq"], first_after["code_rate"]) == (freq, rate),
               f"channel {channel}: first dump after wake carries the filter rates",
               (first_after["carr_freq"], first_after["code_rate"], freq, rate))
        rows = hwloop.truth_errors([state for state in out.nco if state.channel == channel
                                    and state.sample > resume * 64 + 70 * 64], made, made.satellites[channel])
        codes = np.array([row[3] for row in rows])
        results = [result for result in out.results_of(channel) if result.block >= resume]
        expect(len(rows) > 100 and np.max(np.abs(codes)) < 0.25 and all(result.code_lock for result in results),
               f"channel {channel}: code error after wake within 0.25 chip and code lock kept",
               (float(np.max(np.abs(codes))), sum(result.code_lock for result in results), len(results)))


# ------------------------------------------------------------------------------
# Bit and lock stage across a sleep
# ------------------------------------------------------------------------------

def sign_dump(m, sign, channel=3, generation=1):
    dump = {"channel": channel, "generation": generation, "block": 1000 + 64 * m, "position": m % 64,
            "host_loop": True, "sbas": False, "reacq_enable": False, "carr_freq": 0, "code_rate": 1 << 30}
    dump.update(zip(trk.ACC_NAMES, [20000 * sign, 500, 0, 0, 0, 0, 300, -200, 100, 50]))
    return dump


def check_bits_across_sleep():
    # Bit edges at dumps with m mod 20 = 7
    bits = [int(bit) for bit in np.random.default_rng(11).integers(0, 2, size=260)]
    signs = [1 - 2 * bits[(m + 13) // 20] for m in range(5000)]
    for last, epochs in ((900, 317), (911, 0), (926, 19), (906, 40)):
        unit = sleep.sleep_unit()
        results = [unit.process_dump(sign_dump(m, signs[m])) for m in range(last + 1)]
        sync = next(index for index, result in enumerate(results) if result.bit_sync)
        first_bit = (sync + 13) // 20
        state = unit.bit_stage.channel(3)

        # Bit j of the sky covers dumps 20j - 13 to 20j + 6, so the bits
        # completed by dump last are numbered 0 to (last - 6) // 20 - first_bit
        completed = (last - 6) // 20 - first_bit + 1
        count = completed % 32
        partial = [records.decode(records.Record(words)) for ring, words in unit.bit_stage.entry()]
        want = []
        if count:
            number = completed - count
            before = sign_dump(20 * (first_bit + number) - 14, 1)
            want.append({"first_bit": number, "count": count, "time": 4 * (64 * before["block"] + before["position"]),
                         "bits": sum(bits[first_bit + number + i] << i for i in range(count))})
        got = [{key: record[key] for key in ("first_bit", "count", "time", "bits")} for record in partial]
        expect(got == want, f"dump {last}: partial BITS record at entry holds {count} bits", (got, want))
        expect(not unit.bit_stage.entry(), f"dump {last}: record being filled is empty after entry")
        unit.bit_stage.wake(3, 1, epochs)
        first_after = last + epochs + 2
        expect(unit.bit_stage.next_phase(sign_dump(first_after, 1)) == (first_after - 7) % 20,
               f"dump {last} and {epochs} epochs: phase of the first dump after wake")
        after = [unit.process_dump(sign_dump(m, signs[m])) for m in range(first_after, first_after + 700)]
        made = [records.decode(records.Record(words)) for result in after for ring, words in result.records
                if ring == hwloop.BIT_RING]
        start = (first_after + 13) // 20 - first_bit + 1
        want = []
        for k in range(len(made)):
            number = start + 32 * k
            begin = 20 * (first_bit + number) - 13
            before = sign_dump(begin - 1, 1)
            want.append({"first_bit": number, "bits": sum(bits[first_bit + number + i] << i for i in range(32)),
                         "time": 4 * (64 * before["block"] + before["position"]), "count": 32})
        got = [{key: record[key] for key in ("first_bit", "bits", "time", "count")} for record in made]
        expect(len(made) >= 1 and got == want, f"dump {last} and {epochs} epochs: BITS records after wake",
               (got[:1], want[:1]))
        expect(state.synced and all(result.bit_sync for result in after), "bit sync kept across the sleep")

    # Without sync the first dump after wake counts no transition
    unit = sleep.sleep_unit()
    unit.process_dump(sign_dump(0, 1))
    unit.process_dump(sign_dump(1, 1))
    unit.bit_stage.wake(3, 1, 5)
    unit.process_dump(sign_dump(8, -1))
    unit.process_dump(sign_dump(9, 1))
    histogram = unit.bit_stage.channel(3).histogram
    expect(sum(histogram) == 1 and histogram[9] == 1, "no transition at the first dump after wake, dump 9 in bin 9",
           histogram)


def bit_records(result):
    return [records.decode(records.Record(words)) for ring, words in result.records if ring == hwloop.BIT_RING]


def check_disable_bits():
    # Bit edges at dumps with m mod 20 = 7. After dump 910 the record being
    # filled holds whole bits, and a DISABLE discards them.
    bits = [int(bit) for bit in np.random.default_rng(13).integers(0, 2, size=260)]
    signs = [1 - 2 * bits[(m + 13) // 20] for m in range(2000)]
    unit = sleep.sleep_unit()
    results = [unit.process_dump(sign_dump(m, signs[m])) for m in range(911)]
    state = unit.bit_stage.channel(3)
    expect(results[-1].bit_sync and state.record_bits > 0, "synchronized with a partly filled record",
           state.record_bits)
    unit.disable_commit(3)
    expect(unit.registers()["BSYNC_STATUS"] == 0 and unit.bit_stage.next_phase(sign_dump(911, 1)) is None,
           "DISABLE clears the sync flag and the bit index")

    # A dump already made is ignored, and sleep entry makes no partial record
    late = unit.process_dump(sign_dump(911, signs[911]))
    count = state.count
    expect(not bit_records(late) and not late.bit_sync and not unit.bit_stage.entry(),
           "no record from a dump in flight or at sleep entry after DISABLE")
    unit.bit_stage.wake(3, 1, 40)
    expect(state.count == count and not state.synced, "a propagation changes nothing after DISABLE")

    # A new FULL commit: a dump of the old generation is still ignored, and
    # the new generation synchronizes afresh from bit 0
    unit.full_commit(3, 2, 77)
    stale = unit.process_dump(sign_dump(912, signs[912]))
    expect(not bit_records(stale) and state.count == count,
           "an old-generation dump after the FULL commit is ignored")
    after = [unit.process_dump(sign_dump(m, signs[m], generation=2)) for m in range(1000, 2000)]
    made = [record for result in after for record in bit_records(result)]
    sync = next(index for index, result in enumerate(after) if result.bit_sync)
    first_bit = (1000 + sync + 13) // 20
    expect(made and made[0]["first_bit"] == 0 and made[0]["generation"] == 2
           and made[0]["bits"] == sum(bits[first_bit + i] << i for i in range(32)),
           "the next generation numbers its bits from 0", made[:1])


if __name__ == "__main__":
    run([check_wake_time, check_propagation_arithmetic, check_filter_rates, check_propagation_engine, check_gold_jump,
         check_moved_events, check_pps_moves, check_bits_across_sleep, check_disable_bits, check_truth_after_sleep,
         check_closed_loop_sleep])
    sys.exit(finish())
