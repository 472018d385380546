# ------------------------------------------------------------------------------
# test_acq.py  Self-checks of the acquisition model
# ------------------------------------------------------------------------------

import numpy as np

from check import expect, finish, run

from mnm_model import acq, fe, fft, gold, records, sky

MS = sky.SLOTS_PER_MS


# ------------------------------------------------------------------------------
# Shared sky
# ------------------------------------------------------------------------------

SATELLITES = [
    sky.Satellite(prn=5, code_phase=300.25, doppler=1500.0, cn0=52.0, nav="none"),
    sky.Satellite(prn=12, code_phase=1022.6, doppler=-2250.0, cn0=52.0, nav="none"),
    sky.Satellite(prn=23, code_phase=80.4, doppler=750.0, cn0=50.0, nav="gps", symbol_offset=17, symbols=[0, 1, 1]),
]
_SNAPSHOT = {}


def snapshot():
    if "nibbles" not in _SNAPSHOT:
        made = sky.Sky(seed="test_acq", slots=22 * MS, satellites=SATELLITES)
        slots = sky.all_slots(made)
        _SNAPSHOT["nibbles"] = acq.snapshot_stream(slots, fe.FeConfig(), 0, acq.SNAPSHOT_SAMPLES)
    return _SNAPSHOT["nibbles"]


def expected_phase(sat):
    """Half-chip phase of snapshot sample 0, at the centre of its eight slots."""
    return (2.0 * (sat.code_phase + 3.5 / 16.0)) % acq.PHASES


def phase_error(phase, sat):
    distance = abs(phase - expected_phase(sat)) % acq.PHASES
    return min(distance, acq.PHASES - distance)


# ------------------------------------------------------------------------------
# Words, tables and records
# ------------------------------------------------------------------------------

def check_words():
    expect(acq.doppler_word(500.0) == 1049601, "500 Hz step word", acq.doppler_word(500.0))
    expect(acq.doppler_word(-500.0) == (1 << 32) - 1049601, "negative Doppler word")
    job = acq.Job(g2_init=1, doppler_centre=acq.doppler_word(1000.0), bins=5)
    words = job.bin_words()
    expect(words[2] == acq.doppler_word(1000.0) and words[0] == (words[2] - 2 * 1049601) & acq.MASK32,
           "bin words around the centre", words)
    expect(len(acq.Job(g2_init=1, bins=4).bin_words()) == 4 and acq.Job(g2_init=1, bins=4).bin_words()[2] == 0,
           "even bin count puts the centre at floor(B / 2)")
    expect(np.array_equal(fft.COS, acq.COS) and np.array_equal(fft.SIN, acq.SIN), "wipeoff tables from definition")


def check_checkpoints():
    expect(acq.checkpoints(8, 3) == [2, 5, 7], "checkpoints every three segments and at the end")
    expect(acq.checkpoints(4, 0) == [3], "no spacing, last segment only")
    expect(acq.checkpoints(4, 1) == [0, 1, 2, 3], "spacing one")
    expect(acq.checkpoints(1, 5) == [0], "one segment")


def check_energy():
    big = np.array([[[300000, 1000]]], dtype=np.int64)
    energy = acq.running_energy(big, big, 0)
    expect(energy[0, 0, 0] == acq.ENERGY_MAX, "segment energy saturates")
    expect(energy[0, 0, 1] == 2 * 1000 * 1000, "small energy unchanged")
    two = np.array([[[40000], [40000]]], dtype=np.int64)
    running = acq.running_energy(two, two, 0)
    expect(running[0, 0, 0] == 3200000000 and running[0, 1, 0] == acq.ENERGY_MAX, "noncoherent sum saturates")
    expect(acq.running_energy(np.array([[[7]]]), np.array([[[1]]]), 3)[0, 0, 0] == 50 >> 3, "energy shift")


def check_rejections():
    base = dict(g2_init=gold.g2_init(1))
    expect(acq.Job(segment_length=255, **base).rejected(), "segment below 256 rejected")
    expect(not acq.Job(segment_length=256, **base).rejected(), "segment of 256 accepted")
    expect(acq.Job(segment_length=20461, **base).rejected(), "segment above 20460 rejected")
    expect(acq.Job(segment_count=0, **base).rejected(), "zero segments rejected")
    expect(acq.Job(bins=0, **base).rejected(), "zero bins rejected")
    expect(acq.Job(segment_length=20460, segment_count=2, **base).rejected() is False, "whole snapshot accepted")
    expect(acq.Job(segment_length=10231, segment_count=4, **base).rejected(), "dwell beyond the snapshot rejected")
    expect(acq.Job(g2_init=0).rejected(), "zero G2_INIT rejected")
    expect(not acq.Job(mode=1, **base).rejected(), "two-step mode accepted")
    expect(acq.Job(mode=3, **base).rejected(), "mode 3 rejected")
    expect(acq.Job(mode=2, fold_ratio=3, **base).rejected() and acq.Job(mode=2, fold_ratio=0, **base).rejected()
           and not acq.Job(mode=2, fold_ratio=4, **base).rejected(), "fold ratio 2 or 4 only")
    expect(acq.Job(mode=1, bins=237, **base).rejected() and not acq.Job(mode=1, bins=236, **base).rejected(),
           "two-step bin limit of 236")
    limit_ok = True
    for length in range(256, 20461, 97):
        for count in range(1, 41920 // length + 1):
            job = acq.Job(mode=1, segment_length=length, segment_count=count, **base)
            if length * count <= acq.SNAPSHOT_SAMPLES and job.rejected() != (length * count > 40448):
                limit_ok = False
    expect(limit_ok, "a coarse dwell exceeds the snapshot exactly when S x N is above 40448")
    expect(acq.Job(**base).rejected(snapshot_valid=False), "invalid snapshot rejected")
    result = acq.run_job(acq.Job(g2_init=0, tag=9), snapshot(), 4)
    fields = records.decode_acq(result.record())
    expect(fields["status"] == acq.REJECTED and fields["tag"] == 9 and fields["snapshot"] == 4, "rejected record")


def check_record_layout():
    result = acq.Result(acq.DETECTED, 0x5A, 7, phase=2045, bin_index=40, segments=20,
                        energies=[9, 8, 7, 6, 5])
    record = result.record(cycles=1 << 30)
    fields = records.decode_acq(record)
    expect(record.type == records.ACQ and fields["code_phase"] == 2045 and fields["bin"] == 40
           and fields["segments"] == 20 and fields["step"] == 0 and fields["snapshot"] == 7
           and fields["cycles"] == (1 << 24) - 1 and fields["energies"] == [9, 8, 7, 6, 5], "ACQ record fields", fields)


# ------------------------------------------------------------------------------
# Peak list
# ------------------------------------------------------------------------------

def reference_peaks(cells):
    """Plain sequential list over every cell, without the prefilter."""
    peak_list = acq.PeakList()
    flat = np.asarray(cells).reshape(-1)
    for index, energy in enumerate(flat):
        peak_list.offer(index % acq.PHASES, index // acq.PHASES, int(energy))
    return peak_list.peaks


def check_peak_rules():
    peaks = acq.PeakList()
    for phase, energy in ((100, 50), (101, 60), (102, 55)):
        peaks.offer(phase, 3, energy)
    expect(peaks.peaks == [(101, 3, 60)], "neighbour replaces a smaller peak and smaller neighbours drop",
           peaks.peaks)

    peaks = acq.PeakList()
    peaks.offer(2045, 0, 10)
    peaks.offer(1, 0, 20)
    peaks.offer(2, 1, 15)
    expect(peaks.peaks == [(1, 0, 20)], "neighbours across the 2045-to-0 wrap", peaks.peaks)

    peaks = acq.PeakList()
    peaks.offer(10, 0, 30)
    peaks.offer(10, 2, 30)
    peaks.offer(500, 5, 30)
    expect(peaks.peaks == [(10, 0, 30), (10, 2, 30), (500, 5, 30)], "ties keep the earlier cell higher", peaks.peaks)

    peaks = acq.PeakList()
    for index, energy in enumerate((10, 20, 30, 40, 50, 5, 60)):
        peaks.offer(100 * index, 0, energy)
    expect([peak[2] for peak in peaks.peaks] == [60, 50, 40, 30, 20], "sixth peak falls out", peaks.peaks)
    peaks.offer(100 * 6 + 2, 1, 45)
    expect([peak[2] for peak in peaks.peaks] == [60, 50, 40, 30, 20], "neighbour below its peak dropped")
    peaks.offer(100 * 4 + 1, 1, 70)
    expect(peaks.peaks[0] == (401, 1, 70) and [peak[2] for peak in peaks.peaks] == [70, 60, 40, 30, 20],
           "replaced peak moves up past smaller peaks", peaks.peaks)
    peaks.offer(300, 0, 20)
    expect([peak[2] for peak in peaks.peaks] == [70, 60, 40, 30, 20], "equal to the fifth is not inserted")

    peaks = acq.PeakList()
    peaks.offer(100, 0, 50)
    peaks.offer(104, 0, 40)
    peaks.offer(102, 0, 60)
    expect(peaks.peaks == [(102, 0, 60), (104, 0, 40)], "cell near two peaks updates the higher-ranked one",
           peaks.peaks)


def check_peak_prefilter():
    rng = np.random.default_rng(7)
    for trial in range(4):
        cells = rng.integers(0, 1000 if trial < 2 else 20, size=(5, acq.PHASES))
        if trial == 3:
            cells[2, 2045] = cells[2, 0] = 5000
        fast = acq.PeakList()
        fast.feed(cells)
        expect(fast.peaks == reference_peaks(cells), f"prefiltered list equals the plain list, trial {trial}")


# ------------------------------------------------------------------------------
# Sums against the FFT check and the sky truth
# ------------------------------------------------------------------------------

def check_fft():
    nibbles = snapshot()
    jobs = [
        acq.Job(g2_init=SATELLITES[0].g2_init, bins=41),
        acq.Job(g2_init=SATELLITES[1].g2_init, bins=3, doppler_centre=acq.doppler_word(-2250.0),
                segment_length=1023, segment_count=20),
        acq.Job(g2_init=SATELLITES[2].g2_init, bins=2, doppler_centre=acq.doppler_word(750.0),
                segment_length=20460, segment_count=2, energy_shift=8),
        acq.Job(g2_init=SATELLITES[2].g2_init, bins=3, segment_length=341, segment_count=6),
        acq.Job(g2_init=gold.g2_init(30), bins=2, segment_length=256, segment_count=150),
    ]
    for job in jobs:
        compared, mismatched, worst = fft.check_job(job, nibbles)
        expect(compared > 0 and mismatched == 0 and worst < 1e-3,
               f"FFT sums equal the lane sums, S {job.segment_length} N {job.segment_count} B {job.bins}",
               f"{mismatched} of {compared} differ, rounding {worst:.2e}")


def check_pass_drain():
    nibbles = snapshot()
    job = acq.Job(g2_init=SATELLITES[1].g2_init, bins=1, doppler_centre=acq.doppler_word(-2000.0),
                  segment_length=1023, segment_count=4, checkpoint=2, energy_shift=2)
    i_sums, q_sums = acq.coherent_sums(nibbles, job.bin_words(), job.g2_init, 1023, 4)
    running = acq.running_energy(i_sums, q_sums, 2)[0]
    entries = acq.pass_drain(acq.Pass(job.bin_words()[0], 7, job.g2_init, 1023, 4, 2, 2), nibbles)
    expect(len(entries) == 2 * 254, "block 7 drains 254 lanes per checkpoint", len(entries))
    expect(all(entry.lane < 254 for entry in entries), "masked lanes give no entry")
    expect([entry.checkpoint for entry in entries[::254]] == [1, 3] and entries[-1].last and not entries[0].last,
           "checkpoint indices and last flag")
    expect(all(entry.energy == running[entry.checkpoint, 1792 + entry.lane] for entry in entries),
           "drain energies are the running energies of the lanes")


def check_two_step_grid():
    job = acq.Job(g2_init=1, bins=41)
    table = [(factor, job.coarse_bins(factor), acq.coarse_length(factor), job.coarse_count(factor))
             for factor in acq.FACTORS]
    expect(table == [(8, 7, 256, 8), (6, 9, 341, 6), (4, 12, 512, 4), (2, 22, 1023, 2)],
           "coarse bins, segments and counts for 41 bins and 2046 samples", table)
    centres = [(job.coarse_offset(factor, 0) * 500, job.coarse_offset(factor, job.coarse_bins(factor) - 1) * 500)
               for factor in acq.FACTORS]
    expect(centres == [(-12000, 12000), (-12000, 12000), (-11000, 11000), (-10500, 10500)],
           "coarse centres for 500 Hz steps", centres)
    expect(all((job.coarse_offset(factor, 1) - job.coarse_offset(factor, 0)) == factor for factor in acq.FACTORS),
           "coarse bins F steps apart")
    folded = acq.Job(g2_init=1, bins=41, mode=2, fold_ratio=4)
    passes = acq.search(folded, snapshot(), energy_of=lambda spec: np.zeros((1, acq.PHASES), dtype=np.int64)).passes
    groups = [spec.spec.fold for spec in passes[::8]][:11]
    expect(groups == [3] * 10 + [0], "eleven groups of four NCOs, the last with one", groups)
    expect(all(spec.spec.fold_step == folded.doppler_step for spec in passes[:80]), "fold step is JOB_STEP")


def check_result_fields():
    result = acq.Result(acq.DETECTED, 3, 1, phase=17, bin_index=-5, segments=6, step=acq.STEP_FINE, factor=3)
    word = result.record().words[1]
    expect(word & 0x7FF == 17 and (word >> 11) & 0xFF == 0xFB and (word >> 19) & 0xFF == 6
           and (word >> 27) & 3 == 2 and word >> 29 == 3, "ACQ word 1 with a signed bin, STEP and FACTOR",
           hex(word))


def check_offer_cells():
    rng = np.random.default_rng(11)
    for trial in range(3):
        energies = rng.integers(0, 50 if trial else 5000, size=(6, acq.LANES))
        phases = (rng.integers(0, acq.PHASES) + np.arange(acq.LANES)) % acq.PHASES
        fast = acq.PeakList()
        plain = acq.PeakList()
        for bin_index, row in enumerate(energies):
            fast.offer_cells(phases, bin_index, row)
            for phase, energy in zip(phases, row):
                plain.offer(int(phase), bin_index, int(energy))
        expect(fast.peaks == plain.peaks, f"checkpoint offers equal single offers, trial {trial}")


def check_searches():
    nibbles = snapshot()
    sat = SATELLITES[0]
    for mode, ratio in ((acq.MODE_TWO_STEP, 2), (acq.MODE_FOLD, 2)):
        job = acq.Job(g2_init=sat.g2_init, bins=41, mode=mode, fold_ratio=ratio, checkpoint=2)
        found = acq.search(job, nibbles)
        result = found.result
        doppler = result.bin_index * 500 if mode == acq.MODE_TWO_STEP else (result.bin_index - 20) * 500
        expect(result.status == acq.DETECTED and result.step == acq.STEP_FINE and phase_error(result.phase, sat) <= 1.0
               and doppler == sat.doppler, f"mode {mode} finds PRN {sat.prn}",
               (result.status, result.step, result.phase, result.bin_index))
        compared, mismatched, worst = fft.check_search(found, nibbles)
        expect(compared > 0 and mismatched == 0 and worst < 1e-3, f"FFT sums equal the sums of every mode {mode} pass",
               f"{mismatched} of {compared}")
        floating = acq.search(job, nibbles, energy_of=acq.float_energy(nibbles)).result
        expect(floating.status == acq.DETECTED and phase_error(floating.phase, sat) <= 1.0,
               f"floating-point search of mode {mode} agrees", (floating.status, floating.phase))

    # Early decision flushes the rest of the coarse step
    job = acq.Job(g2_init=sat.g2_init, bins=41, mode=acq.MODE_TWO_STEP, checkpoint=2)
    found = acq.search(job, nibbles)
    kinds = [search_pass.kind for search_pass in found.passes if search_pass.step == acq.STEP_COARSE]
    deciding = kinds.index(acq.PASS_DECIDING)
    extending = kinds.index(acq.PASS_EXTENSION) if acq.PASS_EXTENSION in kinds else len(kinds)
    ahead = kinds[extending:].count(acq.PASS_SPECULATIVE)
    expect(kinds.count(acq.PASS_DECIDING) == 1 and set(kinds[deciding + 1:extending]) <= {acq.PASS_SPECULATIVE}
           and set(kinds[extending:len(kinds) - ahead]) <= {acq.PASS_EXTENSION} and ahead in (0, acq.BLOCKS)
           and set(kinds[len(kinds) - ahead:]) <= {acq.PASS_SPECULATIVE} and set(kinds[:deciding]) <= {acq.PASS_RUN},
           "one deciding pass, speculative passes, extension passes, and the next bin's passes speculative",
           kinds[deciding:])
    fine = [search_pass for search_pass in found.passes if search_pass.step == acq.STEP_FINE]
    expect(len(fine) == fine[0].factor + 3 and all(search_pass.spec.base == fine[0].spec.base for search_pass in fine),
           "F + 3 fine passes centred on one phase")

    absent = acq.search(acq.Job(g2_init=gold.g2_init(17), bins=9, mode=acq.MODE_TWO_STEP), nibbles).result
    expect(absent.status == acq.NOT_DETECTED and absent.factor == 1, "absent PRN runs to factor 2",
           (absent.status, absent.step, absent.factor))


def check_border():
    """A strong signal on a coarse border, a quarter chip from a cell (DR8)."""
    sat = sky.Satellite(prn=7, code_phase=400.03125, doppler=2000.0, cn0=54.0, nav="none")
    made = sky.Sky(seed="test_acq_border", slots=22 * MS, satellites=[sat])
    nibbles = acq.snapshot_stream(sky.all_slots(made), fe.FeConfig(), 0, acq.SNAPSHOT_SAMPLES)
    result = acq.run_job(acq.Job(g2_init=sat.g2_init, bins=41, mode=acq.MODE_TWO_STEP), nibbles)
    expect(result.status == acq.DETECTED and result.bin_index == 4 and phase_error(result.phase, sat) <= 1.0,
           "two-step detection on a coarse-bin border", (result.status, result.phase, result.bin_index))


# ------------------------------------------------------------------------------
# Extension of a passing coarse bin
# ------------------------------------------------------------------------------

FLOOR = 10
SIGNAL_PHASE = 300
FINE_LEVEL = 100


def synthetic_energy(job, factor, amplitudes, fine_word=None):
    """Energies of a flat floor and one cell whose level depends on the bin.

    The floor stays constant and the cell grows by its level at every
    segment, so a coarse test passes at the first checkpoint at which the
    cell reaches twice the floor. A fine pass at fine_word sees the cell at
    FINE_LEVEL.
    """
    levels = {job.offset_word(job.coarse_offset(factor, coarse_bin)): level
              for coarse_bin, level in amplitudes.items()}

    def energy_of(spec):
        energy = np.full((spec.segment_count, acq.PHASES), FLOOR, dtype=np.int64)
        if spec.segment_length == acq.coarse_length(factor) and spec.doppler in levels:
            energy[:, SIGNAL_PHASE] = levels[spec.doppler] * np.arange(1, spec.segment_count + 1)
        elif spec.segment_length == job.segment_length and spec.doppler == fine_word:
            energy[:, SIGNAL_PHASE] = FINE_LEVEL
        return energy

    return energy_of


def coarse_runs(found, kind):
    return [(search_pass.bin_index, search_pass.spec.code_block, search_pass.spec.segment_count)
            for search_pass in found.passes if search_pass.kind == kind and search_pass.factor == 8]


def check_extension_rule():
    job = acq.Job(g2_init=1, bins=41, mode=acq.MODE_TWO_STEP, checkpoint=1)
    blocks = list(range(acq.BLOCKS))

    # Pass on the skirt of bin 3, move to bin 4, stop after bin 5
    truth_word = job.offset_word(job.coarse_offset(8, 4))
    energy_of = synthetic_energy(job, 8, {3: 30, 4: 50, 5: 20}, truth_word)
    found = acq.search(job, None, energy_of=energy_of)
    kinds = [search_pass.kind for search_pass in found.passes]
    deciding = kinds.index(acq.PASS_DECIDING)
    expect(coarse_runs(found, acq.PASS_DECIDING) == [(3, 1, 8)] and found.passes[deciding].entered == 1,
           "coarse test passes after the first segment of bin 3, block 1", coarse_runs(found, acq.PASS_DECIDING))
    extended = coarse_runs(found, acq.PASS_EXTENSION)
    expect(extended == [(4, block, 1) for block in blocks] + [(5, block, 1) for block in blocks],
           "bins 4 and 5 extend with one segment each, blocks in order", extended)
    expect(kinds[deciding + 1:kinds.index(acq.PASS_EXTENSION)] == [acq.PASS_SPECULATIVE] * 30,
           "the rest of the step is speculative, ahead of the extension")
    ahead = [(search_pass.bin_index, search_pass.spec.segment_count) for search_pass in found.passes
             if search_pass.step == acq.STEP_COARSE and search_pass.factor == 8][-acq.BLOCKS:]
    expect(ahead == [(6, 1)] * acq.BLOCKS and kinds[kinds.index(acq.PASS_EXTENSION) + 16] == acq.PASS_SPECULATIVE,
           "the passes of bin 6 may be issued ahead and flushed", ahead)
    fine = [search_pass for search_pass in found.passes if search_pass.step == acq.STEP_FINE]
    expect(len(fine) == 11 and fine[5].spec.doppler == truth_word
           and all(search_pass.spec.base == SIGNAL_PHASE - acq.LANES // 2 for search_pass in fine),
           "fine step around the first peak, in bin 4")
    coarse_tests = [test for test in found.tests if test.step == acq.STEP_COARSE]
    expect(coarse_tests[-1].passed and coarse_tests[-1].pass_index == deciding,
           "extension cells are not tested")
    result = found.result
    expect(result.status == acq.DETECTED and result.bin_index == 8 and result.phase == SIGNAL_PHASE
           and result.segments == 1 and result.factor == 4,
           "detected in bin 4, SEGMENTS of the passing test", (result.status, result.bin_index, result.segments))
    ext = [search_pass for search_pass in found.passes if search_pass.kind == acq.PASS_EXTENSION]
    expect(all(not search_pass.coarse for search_pass in ext),
           "extension passes enter their last checkpoint only")

    # Rising to the top bin, which ends the extension
    found = acq.search(job, None, energy_of=synthetic_energy(job, 8, {3: 30, 4: 40, 5: 50, 6: 60}))
    extended = coarse_runs(found, acq.PASS_EXTENSION)
    expect([run[0] for run in extended[::8]] == [4, 5, 6] and len(extended) == 24
           and found.passes[[p.kind for p in found.passes].index(acq.PASS_EXTENSION) + 24].step == acq.STEP_FINE,
           "extension stops at bin N_F - 1, with no pass issued ahead", extended[::8])

    # Passing in the last bin runs no extension
    found = acq.search(job, None, energy_of=synthetic_energy(job, 8, {6: 30}))
    expect(coarse_runs(found, acq.PASS_DECIDING) == [(6, 1, 8)] and not coarse_runs(found, acq.PASS_EXTENSION),
           "no extension above the last coarse bin")

    # Segments of the passing checkpoint, counted in coarse segments
    job = acq.Job(g2_init=1, bins=41, mode=acq.MODE_TWO_STEP, checkpoint=3)
    found = acq.search(job, None, energy_of=synthetic_energy(job, 8, {2: 30, 3: 25}))
    extended = coarse_runs(found, acq.PASS_EXTENSION)
    expect(extended == [(3, block, 3) for block in blocks],
           "extension count is q + 1 of the passing checkpoint, and a weaker bin ends it", extended)


def sweep_sky(seed, dopplers, cn0):
    satellites = [sky.Satellite(prn=prn, code_phase=97.3 * prn + 0.11, doppler=float(doppler), cn0=cn0, nav="none")
                  for prn, doppler in zip(range(1, 33), dopplers)]
    made = sky.Sky(seed=seed, slots=22 * MS, satellites=satellites)
    return satellites, acq.snapshot_stream(sky.all_slots(made), fe.FeConfig(), 0, acq.SNAPSHOT_SAMPLES)


def check_extension_sweep():
    """56 dB-Hz stepped by a quarter of a factor-8 bin over the whole range."""
    misses = []
    for part, dopplers in enumerate((range(-10000, -2999, 1000), range(-2000, 4001, 1000), range(5000, 10001, 1000))):
        satellites, nibbles = sweep_sky(f"test_acq_sweep_{part}", dopplers, 56.0)
        for sat in satellites:
            job = acq.Job(g2_init=sat.g2_init, bins=41, mode=acq.MODE_TWO_STEP, checkpoint=1)
            result = acq.run_job(job, nibbles)
            if not (result.status == acq.DETECTED and abs(result.bin_index * 500.0 - sat.doppler) <= 500.0
                    and phase_error(result.phase, sat) <= 2.0):
                misses.append((sat.doppler, result.status, result.bin_index * 500, result.phase))
    expect(not misses, "every 56 dB-Hz two-step job within one fine bin and two half chips", misses)

    # Fixed-point sums of every pass, extension passes included, against the FFT
    satellites, nibbles = sweep_sky("test_acq_sweep_0", range(-10000, -2999, 1000), 56.0)
    for sat in satellites[1:3]:
        job = acq.Job(g2_init=sat.g2_init, bins=41, mode=acq.MODE_TWO_STEP, checkpoint=2)
        found = acq.search(job, nibbles)
        extended = [p for p in found.passes if p.kind == acq.PASS_EXTENSION]
        compared, mismatched, worst = fft.check_search(found, nibbles)
        expect(extended and compared > 0 and mismatched == 0 and worst < 1e-3,
               f"FFT sums equal the sums of every pass at {sat.doppler:.0f} Hz, {len(extended)} extension passes",
               f"{mismatched} of {compared}")
        floating = acq.search(job, nibbles, energy_of=acq.float_energy(nibbles)).result
        expect(floating.status == acq.DETECTED and abs(floating.bin_index - found.result.bin_index) <= 1
               and phase_error(floating.phase, sat) <= 2.0,
               f"floating-point two-step search agrees at {sat.doppler:.0f} Hz",
               (floating.status, floating.bin_index, found.result.bin_index, floating.phase))


def check_truth():
    nibbles = snapshot()
    for sat in SATELLITES[:2]:
        job = acq.Job(g2_init=sat.g2_init, bins=41)
        result = acq.run_job(job, nibbles)
        true_bin = 20 + sat.doppler / 500.0
        expect(result.status == acq.DETECTED and phase_error(result.phase, sat) <= 1.0
               and abs(result.bin_index - true_bin) <= 0.5,
               f"PRN {sat.prn} found at its phase and bin", (result.status, result.phase, result.bin_index))
    absent = acq.run_job(acq.Job(g2_init=gold.g2_init(17), bins=41), nibbles)
    expect(absent.status == acq.NOT_DETECTED, "absent PRN not detected", absent.energies)

    # Bit edge at 3 ms inside a 10 ms segment
    sat = SATELLITES[2]
    coherent = acq.Job(g2_init=sat.g2_init, bins=1, doppler_centre=acq.doppler_word(750.0),
                       segment_length=20460, segment_count=1, energy_shift=8)
    result = acq.run_job(coherent, nibbles)
    expect(result.status == acq.DETECTED and phase_error(result.phase, sat) <= 1.0,
           "10 ms dwell across a bit edge still finds the peak", (result.phase, result.energies))


if __name__ == "__main__":
    run([check_words, check_checkpoints, check_energy, check_rejections, check_record_layout, check_peak_rules,
         check_peak_prefilter, check_fft, check_pass_drain, check_truth, check_two_step_grid, check_result_fields,
         check_offer_cells, check_searches, check_border, check_extension_rule, check_extension_sweep])
    raise SystemExit(finish())
