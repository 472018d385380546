# ------------------------------------------------------------------------------
# thresholds.py  False alarms of the detection thresholds on noise
# ------------------------------------------------------------------------------

import argparse
import concurrent.futures
import dataclasses
import json
import os
import sys

# One BLAS thread per worker process. Set before NumPy loads, because the
# model's circulant products otherwise start a thread per core in each worker.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np
from scipy import stats

from . import acq
from . import detect
from . import fe
from . import fft
from . import gold
from . import hwloop
from . import sky

BINS = 41
STEP_HZ = 500.0
SEGMENT = 2046
CHECKPOINT = detect.CHECKPOINT
FOLD_RATIO = detect.FOLD_RATIO
SNAPSHOT_USED = 2048
CONFIDENCE = 0.95
FALSE_ALARM_LIMIT = detect.FALSE_ALARM_LIMIT

# Seed sets, named apart from the detection snapshots (detect_*)
SWEEP_SEEDS = "thresholds_sweep"
CHECK_SEEDS = "thresholds_measure"
SIGNAL_SEEDS = "thresholds_signal"
REACQ_SEEDS = {"select": "thresholds_reacq_select", "measure": "thresholds_reacq_measure"}
REACQ_SIGNAL_SEEDS = "thresholds_reacq_signal"

COARSE_GRID = tuple(range(0x180, 0x381, 0x20))
FINE_GRID = tuple(range(0x180, 0x381, 0x20))
REACQ_GRID = tuple(range(0x180, 0x301, 0x10))
REACQ_CENTRE_HZ = 10000.0


# ------------------------------------------------------------------------------
# Noise snapshots and jobs
# ------------------------------------------------------------------------------

def noise_snapshot(seeds, number):
    """The first samples of a noise-only snapshot, and the PRN searched."""
    made = sky.Sky(seed=f"{seeds}_{number}", slots=2 * sky.SLOTS_PER_MS, satellites=[])
    nibbles = acq.snapshot_stream(sky.all_slots(made), fe.FeConfig(), 0, SNAPSHOT_USED)
    return nibbles, 1 + number % 32


def noise_job(prn, mode, coarse, fine, bins=BINS):
    return acq.Job(g2_init=gold.g2_init(prn), doppler_step=acq.doppler_word(STEP_HZ), bins=bins,
                   segment_length=SEGMENT, segment_count=1, checkpoint=CHECKPOINT, mode=mode,
                   threshold_coarse=coarse, threshold_fine=fine, fold_ratio=FOLD_RATIO)


def fft_energy(nibbles):
    """Running energies of a pass from FFT lane sums.

    The sums are rounded to the integers of the model and cached by Doppler
    word, and the energies by pass, so the eight blocks of a bin share them.
    The check command compares the outcome with the model's own sums.
    """
    sums = {}
    energies = {}
    codes = {}

    def energy_of(spec):
        key = (tuple(spec.dopplers), spec.g2_init, spec.segment_length, spec.segment_count, spec.energy_shift)
        if key in energies:
            return energies[key]
        if spec.g2_init not in codes:
            codes[spec.g2_init] = fft.upsampled_code(spec.g2_init)
        total = 0
        for word in spec.dopplers:
            word_key = (word,) + key[1:4]
            if word_key not in sums:
                wiped = fft.wiped_samples(nibbles[:spec.samples], word)
                sums[word_key] = np.rint(np.array([
                    fft.segment_sums(wiped, codes[spec.g2_init], segment * spec.segment_length, spec.segment_length)
                    for segment in range(spec.segment_count)]))
            total = total + sums[word_key]
        energies[key] = acq.running_energy(total.real.astype(np.int64), total.imag.astype(np.int64),
                                           spec.energy_shift)
        return energies[key]

    return energy_of


def passes(first, other, threshold):
    """E1 x 256 >= threshold x E(rank), with E1 not 0, as the list test."""
    return first != 0 and first * 256 >= threshold * other


# ------------------------------------------------------------------------------
# Two-step search, every stopping point of the coarse scan
# ------------------------------------------------------------------------------

def fine_energies(job, energy_of, factor, peaks, coarse_bin, segment):
    """E1 and E3 of the fine step that follows a coarse test passing here.

    The extension of the model runs on a copy of the coarse list.
    """
    coarse_list = acq.PeakList()
    coarse_list.peaks = list(peaks)
    acq.extension(job, coarse_list, factor, coarse_bin, segment + 1, energy_of)

    centre, chosen, _ = coarse_list.peaks[0]
    offset = job.coarse_offset(factor, chosen)
    fine_list = acq.PeakList()
    for fine_bin in range(factor + 3):
        spec = acq.centred_pass(job, job.offset_word(offset + fine_bin - factor // 2 - 1), centre)
        _, phases = spec.lanes()
        fine_list.offer_cells(phases, fine_bin, energy_of(spec)[job.segment_count - 1, phases])
    energies = fine_list.energies()
    return energies[0], energies[2]


def higher(first, fifth, best):
    """Whether E1 / E5 exceeds the best ratio so far, E5 = 0 being infinite."""
    if best is None:
        return True
    best_first, best_fifth = best
    if fifth == 0:
        return best_fifth != 0
    return first * best_fifth > best_first * fifth


def two_step_stops(job, energy_of):
    """Per factor, the coarse tests that set a new highest E1 / E5.

    For any COARSE, the coarse step stops at the first of them that passes,
    and the fine step that follows is the one recorded with it. A job is a
    false alarm when, at some factor, the coarse step stops and the fine
    test then passes.
    """
    out = []
    for factor in acq.FACTORS:
        length = acq.coarse_length(factor)
        count = job.coarse_count(factor)
        coarse_list = acq.PeakList()
        best = None
        stops = []
        for coarse_bin in range(job.coarse_bins(factor)):
            word = job.offset_word(job.coarse_offset(factor, coarse_bin))
            for spec in acq.block_passes(job, word, length, count):
                energy = energy_of(spec)
                _, phases = spec.lanes()
                for segment in acq.checkpoints(count, job.checkpoint):
                    coarse_list.offer_cells(phases, coarse_bin, energy[segment, phases])
                    energies = coarse_list.energies()
                    if energies[0] == 0 or not higher(energies[0], energies[4], best):
                        continue
                    best = (energies[0], energies[4])
                    fine = fine_energies(job, energy_of, factor, coarse_list.peaks, coarse_bin, segment)
                    stops.append([energies[0], energies[4], fine[0], fine[1]])
        out.append(stops)
    return out


def two_step_alarm(stops, coarse, fine):
    for factor_stops in stops:
        for first, fifth, fine_first, fine_third in factor_stops:
            if passes(first, fifth, coarse):
                if passes(fine_first, fine_third, fine):
                    return True
                break
    return False


# ------------------------------------------------------------------------------
# Statistics of one trial
# ------------------------------------------------------------------------------

def statistics(nibbles, prn, bins):
    """List energies of every mode on one noise snapshot."""
    energy_of = fft_energy(nibbles)
    exhaustive = acq.search(noise_job(prn, acq.MODE_EXHAUSTIVE, 0, 0, bins), nibbles,
                            energy_of=energy_of).tests[0].energies

    # COARSE of 0 passes every group test, so the resolution step always runs
    group, resolution = acq.search(noise_job(prn, acq.MODE_FOLD, 0, 0, bins), nibbles, energy_of=energy_of).tests
    stops = two_step_stops(noise_job(prn, acq.MODE_TWO_STEP, 0, 0, bins), energy_of)
    return {"prn": prn, "exhaustive": [exhaustive[0], exhaustive[4]],
            "fold": [group.energies[0], group.energies[4], resolution.energies[0], resolution.energies[2]],
            "two_step": stops}


def trial(task):
    seeds, number, bins = task
    nibbles, prn = noise_snapshot(seeds, number)
    return statistics(nibbles, prn, bins)


def alarms(result, coarse, fine):
    """False alarm of each mode at COARSE and FINE."""
    first, fifth = result["exhaustive"]
    group_first, group_fifth, resolution_first, resolution_third = result["fold"]
    return {acq.MODE_EXHAUSTIVE: passes(first, fifth, coarse),
            acq.MODE_TWO_STEP: two_step_alarm(result["two_step"], coarse, fine),
            acq.MODE_FOLD: passes(group_first, group_fifth, coarse)
            and passes(resolution_first, resolution_third, fine)}


def upper_bound(count, trials):
    """One-sided Clopper-Pearson upper bound of a rate."""
    return 1.0 if count >= trials else float(stats.beta.ppf(CONFIDENCE, count + 1, trials - count))


def run_trials(seeds, first, count, jobs, bins, save=None):
    tasks = [(seeds, number, bins) for number in range(first, first + count)]
    results = []
    handle = open(save, "a") if save else None
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        for done, result in enumerate(pool.map(trial, tasks, chunksize=4), 1):
            results.append(result)
            if handle:
                handle.write(json.dumps(result) + "\n")
                handle.flush()
            if done % 250 == 0 or done == count:
                print(f"{done} of {count} noise snapshots", flush=True)
    if handle:
        handle.close()
    return results


# ------------------------------------------------------------------------------
# Sweep: rates over a grid of thresholds
# ------------------------------------------------------------------------------

def command_sweep(args):
    if args.load:
        with open(args.load) as handle:
            results = [json.loads(line) for line in handle if line.strip()]
    else:
        results = run_trials(SWEEP_SEEDS, args.first, args.trials, args.jobs, args.bins, args.save)

    print(f"False alarms in {len(results)} noise-only jobs of each mode")
    for mode in (acq.MODE_EXHAUSTIVE, acq.MODE_FOLD, acq.MODE_TWO_STEP):
        print(f"\n{detect.MODE_NAMES[mode]}: count of false alarms, COARSE across, FINE down")
        print("  FINE " + " ".join(f"{coarse:5x}" for coarse in COARSE_GRID))
        for fine in FINE_GRID:
            counts = [sum(alarms(result, coarse, fine)[mode] for result in results) for coarse in COARSE_GRID]
            print(f" {fine:5x} " + " ".join(f"{value:5d}" for value in counts))
            if mode == acq.MODE_EXHAUSTIVE:
                break
    return 0


# ------------------------------------------------------------------------------
# Check: the model's own jobs at the chosen thresholds
# ------------------------------------------------------------------------------

def check_one(task):
    """The model's jobs on FFT sums, and on its own sums where asked."""
    seeds, number, bins, coarse, fine, own_sums = task
    nibbles, prn = noise_snapshot(seeds, number)
    energy_of = fft_energy(nibbles)
    out = {}
    differ = 0
    for mode in (acq.MODE_EXHAUSTIVE, acq.MODE_TWO_STEP, acq.MODE_FOLD):
        job = noise_job(prn, mode, coarse, fine, bins)
        found = acq.search(job, nibbles, energy_of=energy_of)
        out[mode] = (found.result.status == acq.DETECTED, len(found.tests))
        if own_sums:
            differ += acq.search(job, nibbles).result.record().words != found.result.record().words
    return out, statistics(nibbles, prn, bins) if own_sums else None, differ


def command_check(args):
    tasks = [(CHECK_SEEDS, number, args.bins, args.coarse, args.fine, number % args.own_sums == 0)
             for number in range(args.trials)]
    counts = {mode: 0 for mode in detect.MODE_NAMES}
    tests = {mode: 0 for mode in detect.MODE_NAMES}
    disagree = differ = 0
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for done, (found, energies, records) in enumerate(pool.map(check_one, tasks, chunksize=4), 1):
            differ += records
            predicted = alarms(energies, args.coarse, args.fine) if energies else None
            for mode, (alarm, count) in found.items():
                counts[mode] += alarm
                tests[mode] += count
                disagree += predicted is not None and alarm != predicted[mode]
            if done % 250 == 0 or done == args.trials:
                print(f"{done} of {args.trials} noise snapshots", flush=True)

    print(f"\nCOARSE 0x{args.coarse:x} and FINE 0x{args.fine:x}, {args.bins} bins of {STEP_HZ:.0f} Hz, "
          f"one {SEGMENT}-sample segment, CHECKPOINT {CHECKPOINT}, fold ratio {FOLD_RATIO}, "
          f"seeds {CHECK_SEEDS}_0 to _{args.trials - 1}")
    print(f"{'mode':>10} {'tests/job':>9} {'trials':>6} {'alarms':>6} {'rate':>7} {'bound':>7}  result")
    failed = disagree != 0
    for mode in (acq.MODE_EXHAUSTIVE, acq.MODE_TWO_STEP, acq.MODE_FOLD):
        rate = counts[mode] / args.trials
        bound = upper_bound(counts[mode], args.trials)
        ok = bound <= FALSE_ALARM_LIMIT
        failed |= not ok
        print(f"{detect.MODE_NAMES[mode]:>10} {tests[mode] / args.trials:9.1f} {args.trials:6d} {counts[mode]:6d} "
              f"{100 * rate:6.2f}% {100 * bound:6.2f}%  {'pass' if ok else 'FAIL'}")
    own = len(range(0, args.trials, args.own_sums))
    print(f"on every {args.own_sums}th snapshot, the records on FFT sums and on the model's own sums differ in "
          f"{differ} of {3 * own} jobs, and the stopping-point statistics disagree with the model on {disagree}")
    failed |= differ != 0
    print("false-alarm bound " + ("FAILED" if failed else "met"))
    return 1 if failed else 0


# ------------------------------------------------------------------------------
# Detection: skies of the detection runs on seeds of their own
# ------------------------------------------------------------------------------

def signal_sky(cn0, number, seeds=SIGNAL_SEEDS):
    """A sky as in the detection runs, its truth drawn from the whole seed name."""
    name = f"{seeds}_{cn0:.1f}_{number}"
    rng = sky.generator(name, 0)
    span = int(detect.CENTRE_SPAN_HZ / detect.STEP_HZ)
    centre = detect.STEP_HZ * int(rng.integers(-span, span + 1))
    doppler = centre + float(rng.uniform(-detect.TRUTH_SPREAD_HZ, detect.TRUTH_SPREAD_HZ))
    present = detect.PRESENT_PRNS[number % len(detect.PRESENT_PRNS)]
    absent = detect.ABSENT_PRNS[number % len(detect.ABSENT_PRNS)]
    satellite = sky.Satellite(prn=present, code_phase=float(rng.uniform(0.0, gold.CODE_LENGTH)), doppler=doppler,
                              cn0=cn0, nav="gps", symbol_offset=int(rng.integers(0, 20)))
    made = sky.Sky(seed=name, slots=2 * sky.SLOTS_PER_MS, satellites=[satellite])
    return made, {"present": present, "absent": absent, "centre_hz": centre, "doppler_hz": doppler,
                  "code_phase": satellite.code_phase}


def detection_one(task):
    """Correct detections and false alarms of one sky at each threshold pair."""
    cn0, number, pairs = task
    made, truth = signal_sky(cn0, number)
    nibbles = acq.snapshot_stream(sky.all_slots(made), fe.FeConfig(), 0, SNAPSHOT_USED)
    sums = {"fixed": fft_energy(nibbles), "float": acq.float_energy(nibbles)}
    out = []
    for coarse, fine in pairs:
        for name, energy_of in sums.items():
            for (kind, mode), job in zip(detect.JOBS, detect.snapshot_jobs(truth)):
                job = dataclasses.replace(job, threshold_coarse=coarse, threshold_fine=fine)
                result = acq.search(job, nibbles, snapshot=1, energy_of=energy_of).result
                hit = detect.correct(result, job, truth) if kind == "present" else result.status == acq.DETECTED
                out.append(((coarse, fine), name, kind, mode, hit))
    return cn0, out


def command_detection(args):
    pairs = [tuple(int(value, 0) for value in pair.split(",")) for pair in args.pairs.split(":")]
    points = [float(value) for value in args.points.split(",")]
    tasks = [(cn0, number, pairs) for number in range(args.snapshots) for cn0 in points]
    counts = {}
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for done, (cn0, out) in enumerate(pool.map(detection_one, tasks, chunksize=2), 1):
            for pair, name, kind, mode, hit in out:
                counts[(cn0, pair, name, kind, mode)] = counts.get((cn0, pair, name, kind, mode), 0) + int(hit)
            if done % 100 == 0 or done == len(tasks):
                print(f"{done} of {len(tasks)} skies", flush=True)

    print(f"\n{args.snapshots} skies per point as in make detection ({detect.BINS} bins of {detect.STEP_HZ:.0f} Hz, "
          f"CHECKPOINT {detect.CHECKPOINT}, fold ratio {detect.FOLD_RATIO}), seeds {SIGNAL_SEEDS}_*, "
          f"detection rate fixed / float, then false alarms on the absent PRN fixed / float")
    print(f"{'C/N0':>6} {'COARSE':>7} {'FINE':>6} " + " ".join(f"{detect.MODE_NAMES[mode]:>15}" for _, mode in
                                                             detect.JOBS[:3]) + "   false alarms")
    for cn0 in points:
        for pair in pairs:
            cells = []
            for kind in ("present", "absent"):
                for _, mode in detect.JOBS[:3]:
                    fixed, floating = (100.0 * counts.get((cn0, pair, name, kind, mode), 0) / args.snapshots
                                       for name in ("fixed", "float"))
                    cells.append(f"{fixed:6.1f} / {floating:5.1f}")
            print(f"{cn0:6.1f} {pair[0]:#7x} {pair[1]:#6x} " + " ".join(f"{cell:>15}" for cell in cells))
    return 0


# ------------------------------------------------------------------------------
# Reacquisition job of the loop unit
# ------------------------------------------------------------------------------

def reacq_job(prn, centre, coarse=None):
    """The job that the loop unit offers with its registers at reset."""
    config = hwloop.LoopConfig.from_registers()
    return acq.Job(g2_init=gold.g2_init(prn), tag=hwloop.REACQ_TAG, doppler_centre=centre,
                   doppler_step=config.reacq_step, bins=config.reacq_bins, segment_length=config.reacq_length,
                   segment_count=config.reacq_segments, checkpoint=config.reacq_checkpoint,
                   energy_shift=config.reacq_energy_shift, mode=acq.MODE_EXHAUSTIVE, fresh=True,
                   threshold_coarse=config.reacq_coarse if coarse is None else coarse,
                   threshold_fine=config.reacq_fine)


def passes_exhaustive(first, fifth, threshold):
    """E1 x 256 >= threshold x E5, the exhaustive decision, E1 = 0 included."""
    return first * 256 >= threshold * fifth


def reacq_one(task):
    """E1 and E5 of the reacquisition job on one noise snapshot.

    The Doppler centre stands for twice the tracking word at the loss of
    lock, drawn anywhere in the Doppler range.
    """
    seeds, number, own_sums = task
    nibbles, prn = noise_snapshot(seeds, number)
    rng = sky.generator(f"{seeds}_{number}", 1)
    centre = acq.doppler_word(float(rng.uniform(-REACQ_CENTRE_HZ, REACQ_CENTRE_HZ)))
    job = reacq_job(prn, centre)
    if job.pass_samples > SNAPSHOT_USED:
        raise ValueError(f"a dwell of {job.pass_samples} samples is longer than the noise snapshot")
    found = acq.search(job, nibbles, energy_of=fft_energy(nibbles))
    differ = own_sums and acq.search(job, nibbles).result.record().words != found.result.record().words
    energies = found.tests[0].energies
    return {"number": number, "first": energies[0], "fifth": energies[4],
            "detected": found.result.status == acq.DETECTED, "own_sums": bool(own_sums), "differ": bool(differ)}


def reacq_set(seeds, count, jobs, own_sums, save):
    """Results of noise snapshots 0 to count - 1 of a seed set.

    Each result is added to the save file as it ends, and a later run
    resumes from the results already there.
    """
    results = {}
    if save and os.path.exists(save):
        with open(save) as handle:
            for line in handle:
                if line.strip():
                    result = json.loads(line)
                    results[result["number"]] = result
    tasks = [(seeds, number, own_sums > 0 and number % own_sums == 0)
             for number in range(count) if number not in results]
    handle = open(save, "a") if save and tasks else None
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        for done, result in enumerate(pool.map(reacq_one, tasks, chunksize=16), 1):
            results[result["number"]] = result
            if handle:
                handle.write(json.dumps(result) + "\n")
                handle.flush()
            if done % 1000 == 0 or done == len(tasks):
                print(f"{seeds}: {done} of {len(tasks)} noise snapshots", flush=True)
    if handle:
        handle.close()
    return [results[number] for number in range(count)]


def reacq_alarms(results, coarse):
    return sum(passes_exhaustive(result["first"], result["fifth"], coarse) for result in results)


def command_reacq(args):
    job = reacq_job(1, 0)
    reset = job.threshold_coarse
    sets = {}
    for name, count in (("select", args.select), ("measure", args.trials)):
        save = os.path.join(args.save_dir, f"reacq_{name}.jsonl") if args.save_dir else None
        sets[name] = reacq_set(REACQ_SEEDS[name], count, args.jobs, args.own_sums, save)
    select, measure = sets["select"], sets["measure"]

    # Smallest COARSE of the grid whose bound meets the limit on the selection set
    derived = next((value for value in REACQ_GRID
                    if upper_bound(reacq_alarms(select, value), len(select)) <= FALSE_ALARM_LIMIT), None)

    print(f"\nReacquisition job at reset: {job.bins} bins of word 0x{job.doppler_step:08x}, "
          f"{job.segment_count} segment of {job.segment_length} samples, CHECKPOINT {job.checkpoint}, "
          f"ENERGY_SHIFT {job.energy_shift}, exhaustive, Doppler centre anywhere within "
          f"{REACQ_CENTRE_HZ / 1000:.0f} kHz. COARSE is chosen on seeds {REACQ_SEEDS['select']}_0 to "
          f"_{len(select) - 1} and measured on {REACQ_SEEDS['measure']}_0 to _{len(measure) - 1}. A false alarm "
          f"is E1 x 256 >= COARSE x E5, given with the one-sided 95 % Clopper-Pearson bound of its rate.")
    print(f"{'COARSE':>7} {'ratio':>6} {'select':>6} {'bound':>7} {'measure':>7} {'rate':>7} {'bound':>7}")
    for value in sorted(set(REACQ_GRID) | {reset}):
        chosen = reacq_alarms(select, value)
        measured = reacq_alarms(measure, value)
        notes = [note for note, match in (("reset value", value == reset), ("derived", value == derived)) if match]
        print(f"{value:#7x} {value / 256:6.3f} {chosen:6d} {100 * upper_bound(chosen, len(select)):6.2f}% "
              f"{measured:7d} {100 * measured / len(measure):6.2f}% "
              f"{100 * upper_bound(measured, len(measure)):6.2f}%  {', '.join(notes)}".rstrip())

    # Reset value against the derived one, and on the measurement set
    failed = False
    if derived is None:
        print(f"no COARSE up to {REACQ_GRID[-1]:#x} meets the limit on the selection set")
        failed = True
    else:
        margin = 10 * np.log10(reset / derived)
        relation = "equals" if reset == derived else ("lies above" if reset > derived else "lies below")
        print(f"derived COARSE {derived:#x} (ratio {derived / 256:.4f}); the reset value {reset:#x} {relation} it, "
              f"a margin of {margin:+.2f} dB in E1 / E5")
        failed |= reset < derived
    measured = reacq_alarms(measure, reset)
    bound = upper_bound(measured, len(measure))
    failed |= bound > FALSE_ALARM_LIMIT
    print(f"COARSE {reset:#x} at reset on the measurement set: {measured} false alarms in {len(measure)} jobs, "
          f"rate {100 * measured / len(measure):.2f} %, 95 % bound {100 * bound:.2f} %, limit "
          f"{100 * FALSE_ALARM_LIMIT:.0f} %")

    # Decisions of the model against the ratio, and FFT sums against its own
    everything = select + measure
    disagree = sum(result["detected"] != passes_exhaustive(result["first"], result["fifth"], reset)
                   for result in everything)
    own = [result for result in everything if result["own_sums"]]
    differ = sum(result["differ"] for result in own)
    print(f"on {len(own)} snapshots the records on FFT sums and on the model's own sums differ in {differ}, "
          f"and the ratio disagrees with the model's decision on {disagree} of {len(everything)}")
    failed |= differ != 0 or disagree != 0
    print(f"FINE {job.threshold_fine:#x} at reset is not used, because the reacquisition job is exhaustive")
    print("reacquisition threshold " + ("FAILED" if failed else "met"))
    return 1 if failed else 0


def reacq_detection_one(task):
    """Correct detections and false alarms of one sky at each COARSE."""
    cn0, number, values = task
    made, truth = signal_sky(cn0, number, REACQ_SIGNAL_SEEDS)
    nibbles = acq.snapshot_stream(sky.all_slots(made), fe.FeConfig(), 0, SNAPSHOT_USED)
    energy_of = fft_energy(nibbles)
    out = []
    for value in values:
        for kind in ("present", "absent"):
            job = reacq_job(truth[kind], acq.doppler_word(truth["centre_hz"]), value)
            result = acq.search(job, nibbles, snapshot=1, energy_of=energy_of).result
            hit = detect.correct(result, job, truth) if kind == "present" else result.status == acq.DETECTED
            out.append((value, kind, hit))
    return cn0, out


def command_reacq_detection(args):
    values = [int(value, 0) for value in args.coarse.split(",")]
    points = [float(value) for value in args.points.split(",")]
    tasks = [(cn0, number, values) for number in range(args.snapshots) for cn0 in points]
    counts = {}
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for done, (cn0, out) in enumerate(pool.map(reacq_detection_one, tasks, chunksize=8), 1):
            for value, kind, hit in out:
                counts[(cn0, value, kind)] = counts.get((cn0, value, kind), 0) + int(hit)
            if done % 1000 == 0 or done == len(tasks):
                print(f"{done} of {len(tasks)} skies", flush=True)

    print(f"\n{args.snapshots} skies per point as in make detection (truth within {detect.TRUTH_SPREAD_HZ:.0f} Hz "
          f"of the job's centre), seeds {REACQ_SIGNAL_SEEDS}_*, reacquisition job at reset but for COARSE, "
          f"fixed-point model, detection rate of the present PRN and false alarms on the absent one")
    print(f"{'C/N0':>6} " + " ".join(f"{'detected ' + hex(value):>15}" for value in values) + " "
          + " ".join(f"{'false ' + hex(value):>12}" for value in values))
    for cn0 in points:
        cells = [f"{100.0 * counts.get((cn0, value, 'present'), 0) / args.snapshots:14.1f}%" for value in values]
        cells += [f"{100.0 * counts.get((cn0, value, 'absent'), 0) / args.snapshots:11.1f}%" for value in values]
        print(f"{cn0:6.1f} " + " ".join(cells))
    return 0


# ------------------------------------------------------------------------------
# Entry
# ------------------------------------------------------------------------------

def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m mnm_model.thresholds")
    commands = parser.add_subparsers(dest="command", required=True)
    sweep = commands.add_parser("sweep", help="false alarms over a grid of COARSE and FINE")
    sweep.add_argument("--trials", type=int, default=1500)
    sweep.add_argument("--first", type=int, default=0, help="number of the first noise snapshot")
    sweep.add_argument("--save", help="file to which the list energies of every trial are added")
    sweep.add_argument("--load", help="report a saved sweep instead of running one")
    sweep.set_defaults(handler=command_sweep)
    check = commands.add_parser("check", help="false alarms of the model's jobs at one COARSE and FINE")
    check.add_argument("--trials", type=int, default=3000)
    check.add_argument("--coarse", type=lambda text: int(text, 0), default=acq.Job.threshold_coarse)
    check.add_argument("--fine", type=lambda text: int(text, 0), default=acq.Job.threshold_fine)
    check.add_argument("--own-sums", type=int, default=10, help="every how many trials the model's own sums and the statistics run")
    check.set_defaults(handler=command_check)
    detection = commands.add_parser("detection", help="detection rates at threshold pairs on skies of make detection")
    detection.add_argument("--pairs", default=f"{acq.Job.threshold_coarse:#x},{acq.Job.threshold_fine:#x}",
                           help="COARSE,FINE pairs separated by colons")
    detection.add_argument("--points", default=",".join(f"{value:g}" for value in detect.POINTS_DB_HZ))
    detection.add_argument("--snapshots", type=int, default=200)
    detection.set_defaults(handler=command_detection)
    reacq = commands.add_parser("reacq", help="COARSE of the reacquisition job, chosen and measured on noise")
    reacq.add_argument("--select", type=int, default=10000, help="noise snapshots of the selection set")
    reacq.add_argument("--trials", type=int, default=20000, help="noise snapshots of the measurement set")
    reacq.add_argument("--own-sums", type=int, default=50, help="every how many trials the model's own sums run")
    reacq.add_argument("--save-dir", help="folder of the result files, added to and resumed from")
    reacq.set_defaults(handler=command_reacq)
    reacq_detection = commands.add_parser("reacq-detection", help="detection rates of the reacquisition job")
    reacq_detection.add_argument("--coarse", default=f"{reacq_job(1, 0).threshold_coarse:#x}",
                                 help="COARSE values separated by commas")
    reacq_detection.add_argument("--points", default=",".join(f"{value:g}" for value in detect.POINTS_DB_HZ))
    reacq_detection.add_argument("--snapshots", type=int, default=1000)
    reacq_detection.set_defaults(handler=command_reacq_detection)
    for command in (sweep, check):
        command.add_argument("--bins", type=int, default=BINS)
    for command in (sweep, check, detection, reacq, reacq_detection):
        command.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args(argv)
    sky.tune_allocator()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
