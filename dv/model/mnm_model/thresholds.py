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

COARSE_GRID = tuple(range(0x180, 0x381, 0x20))
FINE_GRID = tuple(range(0x180, 0x381, 0x20))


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

def signal_sky(cn0, number):
    """A sky as in the detection runs, its truth drawn from the whole seed name."""
    name = f"{SIGNAL_SEEDS}_{cn0:.1f}_{number}"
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
    for command in (sweep, check):
        command.add_argument("--bins", type=int, default=BINS)
    for command in (sweep, check, detection):
        command.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args(argv)
    sky.tune_allocator()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
