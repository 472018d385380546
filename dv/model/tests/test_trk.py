# ------------------------------------------------------------------------------
# test_trk.py  Tracking datapath against a sample-by-sample reference
# ------------------------------------------------------------------------------

import sys

import numpy as np

from check import expect, finish, run
from mnm_model import fe, gold, loop, records, sky, tbase, trk

COS = [4, 3, 2, 1, -1, -2, -3, -4, -4, -3, -2, -1, 1, 2, 3, 4]
SIN = [1, 2, 3, 4, 4, 3, 2, 1, -1, -2, -3, -4, -4, -3, -2, -1]
M32 = (1 << 32) - 1


def wrap18(value):
    return ((value + (1 << 17)) & ((1 << 18) - 1)) - (1 << 17)


def reference_channel(i_values, q_values, first, commits, last_block, latch_samples):
    """One channel sample by sample from the text of the specification.

    Chips come from a stepped Gold generator, accumulators wrap at every add.
    """
    commits = {commit.block: commit for commit in commits}
    enabled = False
    generation = 0
    dumps, reports, latches = [], [], []
    code = None
    epochs_total = wraps_total = 0
    for n in range(first, (last_block + 1) * 64):
        block, position = divmod(n, 64)
        if position == 0:
            commit = commits.get(block)
            restart = False
            if commit is not None and commit.kind == trk.FULL:
                program = commit.program
                generator = gold.GoldGenerator(program.g2_init)
                code = [1 - 2 * generator.next_bit() for _ in range(1023)]
                enabled, restart = True, True
                generation = (generation + 1) % 256
                phase, freq = program.carr_phase, program.carr_freq
                chip, frac, rate = program.code_chip, program.code_frac, program.code_rate
                acc = [0] * 10
                seen = False
                epoch_flag, wrap_flag = False, 0
                epochs_total = wraps_total = 0
            elif commit is not None and commit.kind == trk.RATE:
                freq, rate = trk.signed(commit.carr_freq, 32), commit.code_rate
            elif commit is not None and commit.kind == trk.DISABLE:
                enabled = False
            if enabled:
                report = dict(block=block, generation=generation, restart=restart, wraps=0, epoch=False,
                              latch=False, wraps_after=0, epoch_after=False)
                reports.append(report)
                after = False
        if not enabled:
            continue

        index = phase >> 28
        i_in, q_in = int(i_values[n - first]), int(q_values[n - first])
        i_wiped = i_in * COS[index] + q_in * SIN[index]
        q_wiped = q_in * COS[index] - i_in * SIN[index]
        top = frac >> 24
        contribution = []
        for offset in (0, program.early, -program.early, program.very_early, -program.very_early):
            value = code[(chip + (top + offset) // 256) % 1023]
            contribution += [i_wiped * value, q_wiped * value]
        if epoch_flag:
            if seen:
                dumps.append((n, generation, tuple(acc)))
            seen = True
            acc = [wrap18(value) for value in contribution]
        else:
            acc = [wrap18(a + b) for a, b in zip(acc, contribution)]

        key = "_after" if after else ""
        report["wraps" + key] += wrap_flag
        report["epoch" + key] |= epoch_flag
        epochs_total += epoch_flag
        wraps_total += wrap_flag
        if n in latch_samples:
            report.update(latch=True, latch_carr_phase=phase, latch_chip=chip, latch_code_frac=frac,
                          latch_carr_freq=freq & M32)
            latches.append((n, epochs_total, wraps_total, chip, frac, phase))
            after = True

        new_phase = (phase + freq) & M32
        total = frac + rate
        carry = total >> 32
        epoch_flag = bool(carry) and chip == 1022
        chip = (chip + carry) % 1023
        frac = total & M32
        if freq >= 0:
            wrap_flag = 1 if new_phase < phase else 0
        else:
            wrap_flag = -1 if new_phase > phase else 0
        phase = new_phase
    return dumps, reports, latches


def scenario(seed, blocks):
    rng = np.random.default_rng(seed)
    data = rng.integers(0, 16, size=blocks * 64).astype(np.uint8)
    return data, trk.Stream(data, 0)


def program(rng, **fields):
    values = dict(
        g2_init=gold.g2_init(int(rng.choice(sorted(gold.G2_DELAY)))),
        code_chip=int(rng.integers(0, 1023)),
        code_frac=int(rng.integers(0, 1 << 32)),
        code_rate=int(rng.integers(0x3FF00000, 0x40100000)),
        carr_phase=int(rng.integers(0, 1 << 32)),
        carr_freq=int(rng.integers(-(1 << 26), 1 << 26)),
        early=int(rng.integers(0, 256)),
        very_early=int(rng.integers(0, 512)),
    )
    values.update(fields)
    return trk.Program(**values)


def compare_channel(name, stream, data, commits, last_block, latch_samples):
    dumps, reports, latches, _, _ = trk.run_channel(stream, 3, commits, last_block, latch_samples)
    i_values, q_values, _ = __import__("mnm_model.samples", fromlist=["values"]).values(data | 0x10)
    first = min(commit.block for commit in commits) * 64
    ref_dumps, ref_reports, ref_latches = reference_channel(
        i_values[first:], q_values[first:], first, commits, last_block, set(latch_samples))
    got = [(dump.sample, dump.generation, dump.acc) for dump in dumps]
    expect(got == ref_dumps and len(got) > 0, f"{name}: {len(got)} dumps bit exact", (len(got), len(ref_dumps)))
    fields = ("block", "generation", "restart", "wraps", "epoch", "latch", "wraps_after", "epoch_after")
    got_reports = [tuple(getattr(report, field) for field in fields) for report in reports]
    want_reports = [tuple(report[field] for field in fields) for report in ref_reports]
    expect(got_reports == want_reports, f"{name}: {len(got_reports)} block reports")
    latch_fields = [(r.latch_carr_phase, r.latch_chip, r.latch_code_frac, r.latch_carr_freq) for r in reports if r.latch]
    want_latch = [(r["latch_carr_phase"], r["latch_chip"], r["latch_code_frac"], r["latch_carr_freq"])
                  for r in ref_reports if r["latch"]]
    expect(latch_fields == want_latch, f"{name}: latch captures")
    got_latches = [(v.sample, v.code_epochs, v.carrier_cycles, v.chip, v.code_frac, v.carr_phase) for v in latches]
    expect(got_latches == ref_latches, f"{name}: counts at latch samples")
    return dumps, reports


def check_random_channels():
    data, stream = scenario(21, 1300)
    rng = np.random.default_rng(22)
    latches = sorted({int(value) for value in rng.integers(64 * 3, 1300 * 64, size=40)})
    for trial in range(4):
        first = program(rng)
        second = program(rng, carr_freq=-int(rng.integers(1, 1 << 27)))
        commits = [
            trk.Commit(block=2, channel=3, kind=trk.FULL, program=first),
            trk.Commit(block=150, channel=3, kind=trk.RATE, carr_freq=(-(1 << 25)) & M32, code_rate=0x40040000),
            trk.Commit(block=151, channel=3, kind=trk.RATE, carr_freq=(1 << 24), code_rate=0x3FFF0000),
            trk.Commit(block=400, channel=3, kind=trk.FULL, program=second),
            trk.Commit(block=700, channel=3, kind=trk.DISABLE),
            trk.Commit(block=720, channel=3, kind=trk.FULL, program=first),
        ]
        compare_channel(f"random channel {trial}", stream, data, commits, 1299, latches)


def check_corner_cases():
    data, stream = scenario(31, 400)
    rng = np.random.default_rng(32)

    # The first update after the commit carries C to 0, so sample 64b + 1 has
    # the first epoch and gives no dump.
    edge = program(rng, code_chip=1022, code_frac=M32 - 5, code_rate=0x40000000, carr_phase=M32 - 3)
    dumps, reports = compare_channel("epoch on the sample after a full commit", stream, data,
                                     [trk.Commit(block=5, channel=3, kind=trk.FULL, program=edge)], 120, [])
    expect(reports[0].restart and reports[0].epoch and not dumps[0].sample == 5 * 64 + 1,
           "first epoch is counted and gives no dump")

    # Epoch on the first sample of a block whose FULL commit discards it
    near = program(rng, code_chip=1020, code_frac=0, code_rate=1 << 28)
    again = program(rng)
    compare_channel("full commit on an epoch sample", stream, data, [
        trk.Commit(block=5, channel=3, kind=trk.FULL, program=near),
        trk.Commit(block=6, channel=3, kind=trk.FULL, program=again)], 300, [64 * 6, 64 * 6 + 63])

    # Fast code, widest spacing, carrier at the largest negative rate
    fast = program(rng, code_rate=M32, early=255, very_early=511, carr_freq=-(1 << 31))
    compare_channel("fast code, widest spacing", stream, data,
                    [trk.Commit(block=1, channel=3, kind=trk.FULL, program=fast)], 200, [64 * 20 + 5, 64 * 40 + 63])

    # Latch on an epoch sample and on a wrap
    slow = program(rng, code_chip=1022, code_frac=0, code_rate=1 << 30, carr_phase=M32 - (1 << 30) + 1,
                   carr_freq=1 << 30)
    for latch in (640 + 1, 640 + 4):
        compare_channel(f"latch on sample {latch}, wrap at 641, epoch at 644", stream, data,
                        [trk.Commit(block=10, channel=3, kind=trk.FULL, program=slow)], 200, [latch, 64 * 12 + 1])


def check_measurements():
    data, stream = scenario(41, 900)
    rng = np.random.default_rng(42)
    commits = []
    for channel in (0, 5, 17, 23):
        commits.append(trk.Commit(block=3 + channel, channel=channel, kind=trk.FULL, program=program(rng)))
    commits.append(trk.Commit(block=500, channel=5, kind=trk.FULL, program=program(rng)))
    commits.append(trk.Commit(block=300, channel=17, kind=trk.DISABLE))
    epochs = tbase.epoch_slots(3000, 1, 899 * 256)
    latches = [tbase.latch_sample(slot) for slot in epochs]
    result = trk.run(stream, commits, 899, latches)
    from_reports = tbase.measurements(result.reports, epochs)
    direct = tbase.measurements_direct(result.latches, epochs, result.schedule)
    expect(len(from_reports) == len(direct) > 20 and all(a.words == b.words for a, b in zip(from_reports, direct)),
           "MEAS records from block reports equal the sample-level counts", len(from_reports))
    expect(from_reports[0].words[3] == (1 << 0) | (1 << 5) | (1 << 17) | (1 << 23), "first epoch has four channels")


def check_empty_epoch():
    data, stream = scenario(43, 400)
    rng = np.random.default_rng(44)
    commits = [trk.Commit(block=3, channel=2, kind=trk.FULL, program=program(rng)),
               trk.Commit(block=100, channel=2, kind=trk.DISABLE)]
    epochs = tbase.epoch_slots(3000, 1, 399 * 256)
    latches = [tbase.latch_sample(slot) for slot in epochs]
    result = trk.run(stream, commits, 399, latches)
    from_reports = tbase.measurements(result.reports, epochs)
    direct = tbase.measurements_direct(result.latches, epochs, result.schedule)
    headers = [record for record in from_reports if record.words[0] & 0xFF == records.MEAS_HDR]
    expect(len(headers) == len(epochs) and [a.words for a in from_reports] == [b.words for b in direct],
           "every epoch gives a MEAS_HDR, also with no channel scheduled", len(headers))
    expect(headers[-1].words[3] == 0, "the header of an epoch after the DISABLE has an empty channel mask")


def check_tracks_a_sky():
    made = sky.make_preset("four_sats", "selftest_trk_sky", 120 * sky.SLOTS_PER_MS)
    time_start = 1024
    result = fe.stream_from_sky(made, fe.FeConfig(), time_start, time_start + made.slots)
    stream = trk.Stream(result.tracking, result.tracking_first)
    commits, loops = [], {}
    for channel, sat in enumerate(made.satellites):
        prog = trk.program_from_truth(made, sat, 8, time_start, 0, code_error=0.15, doppler_error=80.0)
        commits.append(trk.Commit(block=8, channel=channel, kind=trk.FULL, program=prog))
        loops[channel] = loop.HostLoop(channel, float(sat.doppler) + 80.0)
    trk.run(stream, commits, result.tracking.size // 64 - 1, loops=loops)
    for channel, sat in enumerate(made.satellites):
        history = loops[channel].history
        last = history[-1]
        error = trk.signed(last[2].carr_freq, 32) * 4.092e6 / 2**32 - float(sat.doppler_at(last[0].sample * 4 - time_start))
        power = np.mean([disc.prompt_magnitude for _, disc, _ in history[-20:]])
        expect(abs(error) < 8.0 and len(history) > 100, f"PRN {sat.prn} at {sat.cn0:.0f} dB-Hz pulled in by the host loop",
               (error, power))


def check_against_float_correlation():
    """Dumps against a float correlation with an exact carrier phasor.

    The wipeoff table differs from 4 exp(-j theta) by d(theta), whose mean
    over a turn is a gain g and whose rest behaves as noise. Each sum must
    lie within six standard deviations of g times the float sum.
    """
    theta = (np.arange(1 << 16) + 0.5) / (1 << 16)
    index = (theta * 16).astype(int)
    table = np.array(COS)[index] - 1j * np.array(SIN)[index]
    exact = 4 * np.exp(-2j * np.pi * theta)
    gain = np.mean(table / exact)
    spread = np.mean(np.abs(table - gain * exact) ** 2)

    made = sky.make_preset("four_sats", "selftest_trk_float", 40 * sky.SLOTS_PER_MS)
    result = fe.stream_from_sky(made, fe.FeConfig(), 0, made.slots)
    stream = trk.Stream(result.tracking, result.tracking_first)
    i_all, q_all = stream.i_value, stream.q_value
    worst = 0.0
    count = 0
    for channel, sat in enumerate(made.satellites):
        prog = trk.program_from_truth(made, sat, 4, 0, 0, early=0x60)
        dumps, _, _, _, _ = trk.run_channel(stream, channel, [trk.Commit(4, channel, trk.FULL, prog)],
                                            result.tracking.size // 64 - 1)
        code = gold.ca_code(prog.g2_init)
        for previous, dump in zip(dumps, dumps[1:]):
            k = np.arange(previous.sample - 256, dump.sample - 256, dtype=np.int64)
            phase = ((prog.carr_phase + k * prog.carr_freq) % (1 << 32)) / 2.0**32
            chips = prog.code_chip + (prog.code_frac + k * prog.code_rate) / 2.0**32
            received = (i_all[k + 256] + 1j * q_all[k + 256]) * np.exp(-2j * np.pi * phase)
            limit = 6 * np.sqrt(spread * np.sum(i_all[k + 256] ** 2 + q_all[k + 256] ** 2))
            for name, offset in (("p", 0), ("e", 0x60), ("l", -0x60)):
                replica = code[np.floor(chips + offset / 256).astype(np.int64) % 1023]
                expected = gain * 4 * np.sum(received * replica)
                got = dump.value(name + "_i") + 1j * dump.value(name + "_q")
                worst = max(worst, abs(got - expected) / limit)
                count += 1
    expect(count > 100 and worst < 1.0, f"{count} sums within six sigma of the float correlation (worst {worst:.2f})", worst)


if __name__ == "__main__":
    run([check_random_channels, check_corner_cases, check_measurements, check_empty_epoch, check_tracks_a_sky,
         check_against_float_correlation])
    sys.exit(finish())
