# ------------------------------------------------------------------------------
# detect.py  Detection and false-alarm runs of the acquisition units
# ------------------------------------------------------------------------------

import argparse
import concurrent.futures
import hashlib
import json
import os
import resource
import subprocess
import sys
import time

# One BLAS thread per process. Set before NumPy loads, because the model's
# circulant products otherwise start a thread per core in every worker.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np

from . import acq
from . import fe
from . import gold
from . import sky

POINTS_DB_HZ = (40.0, 42.0, 44.0, 47.0)
SNAPSHOTS = 200
BINS = 5
STEP_HZ = 500.0
TRUTH_SPREAD_HZ = 750.0
CENTRE_SPAN_HZ = 5000.0
CHECKPOINT = 2
PRESENT_PRNS = tuple(range(1, 17))
ABSENT_PRNS = tuple(range(17, 33))
PHASE_TOLERANCE = 2
BIN_TOLERANCE = 1
DETECTION_MARGIN = 0.05
FALSE_ALARM_LIMIT = 0.01
CYCLES_PER_SNAPSHOT = 1000000

# Search spaces: the narrow one of the detection target, and the default
# space of 41 bins around 0 Hz with the truth anywhere in the 20 kHz range,
# which compares the cycles of the three modes
SPACES = {
    "narrow": {"bins": BINS, "cycles": CYCLES_PER_SNAPSHOT},
    "default": {"bins": 41, "range_hz": 10000.0, "cycles": 4000000},
}

# Jobs of every snapshot, in push order: (PRN kind, mode)
JOBS = (("present", acq.MODE_EXHAUSTIVE), ("present", acq.MODE_TWO_STEP), ("present", acq.MODE_FOLD),
        ("absent", acq.MODE_EXHAUSTIVE), ("absent", acq.MODE_TWO_STEP), ("absent", acq.MODE_FOLD))
FOLD_RATIO = 4
TARGET_MODES = (acq.MODE_EXHAUSTIVE, acq.MODE_TWO_STEP)
MODE_NAMES = {acq.MODE_EXHAUSTIVE: "exhaustive", acq.MODE_TWO_STEP: "two-step", acq.MODE_FOLD: "fold"}


# ------------------------------------------------------------------------------
# Skies
# ------------------------------------------------------------------------------

def snapshot_sky(cn0, number, space="narrow"):
    """One satellite with its truth, drawn from a seed named by point and number."""
    name = f"detect_{cn0:.1f}_{number}"
    rng = np.random.default_rng(sky.seed_from_name(name))
    centre = STEP_HZ * int(rng.integers(-CENTRE_SPAN_HZ / STEP_HZ, CENTRE_SPAN_HZ / STEP_HZ + 1))
    doppler = centre + float(rng.uniform(-TRUTH_SPREAD_HZ, TRUTH_SPREAD_HZ))
    if space == "default":
        centre = 0.0
        doppler = float(rng.uniform(-SPACES[space]["range_hz"], SPACES[space]["range_hz"]))
    present = PRESENT_PRNS[number % len(PRESENT_PRNS)]
    absent = ABSENT_PRNS[number % len(ABSENT_PRNS)]
    satellite = sky.Satellite(prn=present, code_phase=float(rng.uniform(0.0, gold.CODE_LENGTH)), doppler=doppler,
                              cn0=cn0, nav="gps", symbol_offset=int(rng.integers(0, 20)))
    made = sky.Sky(seed=name, slots=22 * sky.SLOTS_PER_MS, satellites=[satellite])
    return made, {"cn0": cn0, "number": number, "present": present, "absent": absent, "centre_hz": centre,
                  "doppler_hz": doppler, "code_phase": satellite.code_phase, "space": space,
                  "bins": SPACES[space]["bins"]}


def snapshot_jobs(truth):
    jobs = []
    for index, (kind, mode) in enumerate(JOBS):
        jobs.append(acq.Job(g2_init=gold.g2_init(truth[kind]), tag=index + 1,
                            doppler_centre=acq.doppler_word(truth["centre_hz"]), doppler_step=acq.doppler_word(STEP_HZ),
                            bins=truth.get("bins", BINS), checkpoint=CHECKPOINT, mode=mode, fold_ratio=FOLD_RATIO))
    return jobs


def true_phase(truth):
    """Half-chip phase of snapshot sample 0, at the centre of its eight slots."""
    return (2.0 * (truth["code_phase"] + 3.5 / 16.0)) % acq.PHASES


def doppler_of_result(result, job):
    """Doppler in Hz of the first peak, from the BIN field of its mode."""
    if job.mode == acq.MODE_TWO_STEP:
        offset = result.bin_index
    elif job.mode == acq.MODE_FOLD and result.step == acq.STEP_COARSE:
        offset = result.bin_index * job.fold_ratio - job.bins // 2
    else:
        offset = result.bin_index - job.bins // 2
    return acq.signed32(job.doppler_centre) * acq.SNAPSHOT_RATE_HZ / 2.0**32 + offset * STEP_HZ


def correct(result, job, truth):
    """Detected at the true cell, within the phase and bin tolerances."""
    if result.status != acq.DETECTED:
        return False
    distance = abs(result.phase - true_phase(truth)) % acq.PHASES
    distance = min(distance, acq.PHASES - distance)
    return distance <= PHASE_TOLERANCE and abs(doppler_of_result(result, job) - truth["doppler_hz"]) <= \
        BIN_TOLERANCE * STEP_HZ


# ------------------------------------------------------------------------------
# Prepare: snapshot folders and model results
# ------------------------------------------------------------------------------

def snapshot_nibbles(cn0, number, space="narrow"):
    made, truth = snapshot_sky(cn0, number, space)
    return acq.snapshot_stream(sky.all_slots(made), fe.FeConfig(), 0, acq.SNAPSHOT_SAMPLES), truth


def prepare_one(task):
    out, number, cn0, index, space = task
    nibbles, truth = snapshot_nibbles(cn0, number, space)
    folder = os.path.join(out, f"snap_{index}")
    os.makedirs(folder, exist_ok=True)
    acq.write_hex_nibbles(os.path.join(folder, "samples.hex"), nibbles)
    acq.write_lines(os.path.join(folder, "jobs.txt"),
                    [[f"{word:08x}" for word in job.registers()] + [-1, 0, 0, 0] for job in snapshot_jobs(truth)])
    truth["index"] = index
    with open(os.path.join(folder, "truth.json"), "w") as handle:
        json.dump(truth, handle)

    # Results of an earlier snapshot in this folder are stale
    stale = os.path.join(folder, "expected.json")
    if os.path.exists(stale):
        os.remove(stale)
    return index


def expect_one(folder):
    """Fixed-point records and float results of the jobs of one snapshot."""
    with open(os.path.join(folder, "truth.json")) as handle:
        truth = json.load(handle)
    nibbles = acq.read_hex_nibbles(os.path.join(folder, "samples.hex"))
    floating = acq.float_energy(nibbles)
    fixed = []
    model = []
    for job in snapshot_jobs(truth):
        result = acq.run_job(job, nibbles, snapshot=1)
        fixed.append([f"{word:08x}" for word in result.record().words])
        float_result = acq.search(job, nibbles, snapshot=1, energy_of=floating).result
        model.append({"status": float_result.status, "correct": correct(float_result, job, truth),
                      "fixed_correct": correct(result, job, truth)})
    with open(os.path.join(folder, "expected.json"), "w") as handle:
        json.dump({"expected": fixed, "float": model}, handle)
    return folder


def command_prepare(args):
    points = [float(value) for value in args.points.split(",")]

    # Points interleaved, so that every run and every partial result
    # covers all points alike
    tasks = []
    for number in range(args.snapshots):
        for cn0 in points:
            tasks.append((args.out, number, cn0, len(tasks), args.space))
    os.makedirs(args.out, exist_ok=True)

    # Records and logs of an earlier run in this folder are stale
    for name in os.listdir(args.out):
        if name.startswith(("records_", "run_")) and name.endswith((".txt", ".log")):
            os.remove(os.path.join(args.out, name))

    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for done, _ in enumerate(pool.map(prepare_one, tasks, chunksize=8), 1):
            if done % 200 == 0 or done == len(tasks):
                print(f"{done} of {len(tasks)} snapshots prepared", flush=True)
    with open(os.path.join(args.out, "plan.json"), "w") as handle:
        json.dump({"points": points, "snapshots": args.snapshots, "count": len(tasks), "space": args.space}, handle)
    return 0


# ------------------------------------------------------------------------------
# Run: the snapshots split over parallel simulations
# ------------------------------------------------------------------------------

def expect_all(directory, order, jobs):
    """Model results of every snapshot that has none yet."""
    folders = [os.path.join(directory, f"snap_{index}") for index in order]
    folders = [folder for folder in folders if not os.path.exists(os.path.join(folder, "expected.json"))]
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        for done, _ in enumerate(pool.map(expect_one, folders), 1):
            if done % 200 == 0 or done == len(folders):
                print(f"model results of {done} of {len(folders)} snapshots", flush=True)


def command_run(args):
    with open(os.path.join(args.dir, "plan.json")) as handle:
        plan = json.load(handle)
    total = plan["count"]
    budget = SPACES[plan.get("space", "narrow")]["cycles"]
    share = -(-total // args.runs)
    started = time.monotonic()
    processes = []
    for run in range(args.runs):
        first = run * share
        count = min(share, total - first)
        if count <= 0:
            break
        log = open(os.path.join(args.dir, f"run_{run}.log"), "w")
        command = [args.bench, "+test=detection", f"+detect={args.dir}", f"+first={first}", f"+count={count}",
                   f"+max_cycles={count * budget}", f"+verilator+seed+{run + 1}",
                   "+verilator+rand+reset+2"]
        processes.append((run, count, log, subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)))

    # The model runs beside the simulations, at a lower priority, and keeps
    # to the order in which the runs reach the snapshots
    order = [run * share + offset for offset in range(share) for run in range(len(processes))]
    os.nice(5)
    expect_all(args.dir, [index for index in order if index < total], args.model_jobs)
    print(f"model results ready after {time.monotonic() - started:.0f} s", flush=True)

    failed = 0
    for run, count, log, process in processes:
        process.wait()
        log.close()
        with open(log.name) as handle:
            text = handle.read()
        passed = process.returncode == 0 and "TEST PASSED detection" in text
        failed += not passed
        cycles = [line.split()[0] for line in text.splitlines() if line.endswith(" cycles")]
        print(f"run {run}: {count} snapshots, {cycles[-1] if cycles else '?'} cycles, "
              f"{'passed' if passed else 'FAILED, see ' + log.name}")
    print(f"{len(processes)} parallel runs, budget {budget} cycles per snapshot, "
          f"{time.monotonic() - started:.0f} s")
    return 1 if failed else 0


# ------------------------------------------------------------------------------
# Score: RTL records against the fixed model and the float model
# ------------------------------------------------------------------------------

def read_records(folder):
    """RTL records by snapshot and job, and the lines that could not be read."""
    seen = {}
    unread = []
    for name in sorted(os.listdir(folder)):
        if not (name.startswith("records_") and name.endswith(".txt")):
            continue
        with open(os.path.join(folder, name)) as handle:
            for line_number, line in enumerate(handle, 1):
                words = line.split()
                try:
                    key = (int(words[0]), int(words[1]))
                    record = [int(word, 16) for word in words[2:]]
                except (IndexError, ValueError):
                    record = []
                if len(words) != 10 or len(record) != 8:
                    unread.append(f"{name} line {line_number}: not a record: {line.rstrip()[:60]}")
                elif key in seen:
                    unread.append(f"{name} line {line_number}: second record of snapshot {key[0]} job {key[1]}")
                else:
                    seen[key] = record
    return seen, unread


def same_record(rtl, model):
    """Equal but for the cycle count, which the model does not predict."""
    return rtl[:2] + [rtl[2] & 0xFF] + rtl[3:] == list(model)


def alarm_limit(jobs):
    """Most false alarms in a row that stay at or under the limit."""
    return int(FALSE_ALARM_LIMIT * jobs + 1e-9)


def result_of(words):
    record = acq.records.Record(words)
    fields = acq.records.decode_acq(record)
    bin_index = fields["bin"] - 256 if fields["bin"] & 0x80 else fields["bin"]
    return acq.Result(fields["status"], fields["tag"], fields["snapshot"], fields["code_phase"], bin_index,
                      fields["segments"], fields["energies"], step=fields["step"]), fields["cycles"]


def describe_space(space):
    if space == "narrow":
        return f"{BINS} bins of {STEP_HZ:.0f} Hz around a centre within {TRUTH_SPREAD_HZ:.0f} Hz of the truth"
    return (f"{SPACES[space]['bins']} bins of {STEP_HZ:.0f} Hz around 0 Hz with the truth anywhere in "
            f"{2 * SPACES[space]['range_hz'] / 1000:.0f} kHz")


def target_verdict(rows_failed, snapshots, problems=()):
    if problems:
        return "FAILED, because " + ", ".join(problems)
    if rows_failed:
        return "FAILED"
    if snapshots < SNAPSHOTS:
        return f"not decided, because {snapshots} snapshots per point were run and the targets are set on {SNAPSHOTS}"
    return "met"


def command_score(args):
    with open(os.path.join(args.dir, "plan.json")) as handle:
        plan = json.load(handle)
    seen, unread = read_records(args.dir)
    extra = sum(1 for index, number in seen if not (0 <= index < plan["count"] and 0 <= number < len(JOBS)))
    mismatched = missing = unrun = unmodelled = 0
    table = {}
    cycles = {}
    for index in range(plan["count"]):
        if not any((index, number) in seen for number in range(len(JOBS))):
            unrun += 1
            continue
        folder = os.path.join(args.dir, f"snap_{index}")
        if not os.path.exists(os.path.join(folder, "expected.json")):
            unmodelled += 1
            continue
        with open(os.path.join(folder, "truth.json")) as handle:
            truth = json.load(handle)
        with open(os.path.join(folder, "expected.json")) as handle:
            truth.update(json.load(handle))
        jobs = snapshot_jobs(truth)
        for number, ((kind, mode), job) in enumerate(zip(JOBS, jobs)):
            words = seen.get((index, number))
            if words is None:
                missing += 1
                continue
            want = [int(word, 16) for word in truth["expected"][number]]
            if not same_record(words, want):
                mismatched += 1
                if mismatched <= 5:
                    print(f"snapshot {index} job {number}: record differs from the model\n"
                          f"   got  {' '.join(f'{word:08x}' for word in words)}\n"
                          f"   want {' '.join(f'{word:08x}' for word in want)}")
            result, used = result_of(words)
            cycles.setdefault((truth["cn0"], kind, mode), []).append(used)
            entry = table.setdefault((truth["cn0"], mode), {"trials": 0, "rtl": 0, "float": 0, "absent": 0,
                                                              "false": 0, "float_false": 0})
            if kind == "present":
                entry["trials"] += 1
                entry["rtl"] += int(correct(result, job, truth))
                entry["float"] += int(truth["float"][number]["correct"])
            else:
                entry["absent"] += 1
                entry["false"] += int(result.status == acq.DETECTED)
                entry["float_false"] += int(truth["float"][number]["status"] == acq.DETECTED)
    for line in unread[:5]:
        print(line)

    scored = plan["count"] - unrun - unmodelled
    print(f"Detection on {plan['snapshots']} snapshots per point ({scored} of {plan['count']} scored), "
          f"{describe_space(plan.get('space', 'narrow'))}, one 2046-sample segment, CHECKPOINT {CHECKPOINT}, "
          f"default thresholds. A detection is the true cell within {PHASE_TOLERANCE} half chips and "
          f"{BIN_TOLERANCE} bin. False alarms are counted on the absent PRNs, RTL and float, against the "
          f"limit of {100 * FALSE_ALARM_LIMIT:g} % as a count.")
    print(f"{'C/N0':>6} {'mode':>10} {'trials':>6} {'RTL':>7} {'float':>7} {'diff':>6} {'absent':>6} {'false':>5} "
          f"{'limit':>5} {'float':>5}  result")
    rows_failed = False
    for (cn0, mode), entry in sorted(table.items()):
        rtl = entry["rtl"] / max(1, entry["trials"])
        floating = entry["float"] / max(1, entry["trials"])
        limit = alarm_limit(entry["absent"])
        ok = abs(rtl - floating) <= DETECTION_MARGIN and entry["false"] <= limit
        verdict = "pass" if ok else "FAIL"
        if mode in TARGET_MODES:
            rows_failed |= not ok
        else:
            verdict = "figure only"
        print(f"{cn0:6.1f} {MODE_NAMES[mode]:>10} {entry['trials']:6d} {100 * rtl:6.1f}% {100 * floating:6.1f}% "
              f"{100 * (rtl - floating):+6.1f} {entry['absent']:6d} {entry['false']:5d} {limit:5d} "
              f"{entry['float_false']:5d}  {verdict}")

    # Cycles against exhaustive search on the same skies, a figure only
    print(f"{'PRNs':>12} {'mode':>10} {'jobs':>6} {'mean':>10} {'least':>10} {'most':>10} {'of exhaustive':>14}  "
          f"cycles from the ACQ records")
    points = sorted({cn0 for cn0, _, _ in cycles})
    groups = [(f"present {cn0:g}", [(cn0, "present")]) for cn0 in points]
    groups += [("present", [(cn0, "present") for cn0 in points]), ("absent", [(cn0, "absent") for cn0 in points]),
               ("all", [(cn0, kind) for cn0 in points for kind in ("present", "absent")])]
    for name, keys in groups:
        means = {}
        for _, mode in JOBS[:len(JOBS) // 2]:
            used = [value for cn0, kind in keys for value in cycles.get((cn0, kind, mode), [])]
            if not used:
                continue
            means[mode] = sum(used) / len(used)
            share = ""
            if mode != acq.MODE_EXHAUSTIVE and means.get(acq.MODE_EXHAUSTIVE):
                share = f"{100.0 * means[mode] / means[acq.MODE_EXHAUSTIVE]:.1f} %"
            print(f"{name:>12} {MODE_NAMES[mode]:>10} {len(used):6d} {means[mode]:10.0f} {min(used):10d} "
                  f"{max(used):10d} {share:>14}".rstrip())

    problems = [f"{count} {what}" for count, what in (
        (mismatched, "records differ from the fixed-point model"), (missing, "records are missing"),
        (unrun, "snapshots were not run"), (unmodelled, "snapshots were run without model results"),
        (len(unread), "lines of the record files were not read"), (extra, "records lie outside the plan")) if count]
    print(f"{len(seen)} RTL records: " + (", ".join(problems) if problems else
                                          "every record of every snapshot equal to the fixed-point model"))
    verdict = target_verdict(rows_failed, plan["snapshots"], problems)
    print("detection targets " + verdict)
    return 0 if verdict == "met" else 1


# ------------------------------------------------------------------------------
# Model: false alarms of the default space in the fixed-point model
# ------------------------------------------------------------------------------

def sample_digest(nibbles):
    return hashlib.sha256(np.asarray(nibbles, dtype=np.uint8).tobytes()).hexdigest()


def test_counts(tests):
    """Tests made and passed in the first step and in the second.

    The first step is the search of an exhaustive job, the coarse steps of
    a two-step job or the group step of a fold job, and the second the fine
    or resolution steps.
    """
    first = [test.passed for test in tests if test.step != acq.STEP_FINE]
    second = [test.passed for test in tests if test.step == acq.STEP_FINE]
    return [len(first), sum(first), len(second), sum(second)]


def model_one(task):
    """Fixed-point records, outcomes and list tests of the six jobs of one default-space sky.

    The lane sums come from FFT correlation rounded to integers, which is
    many times faster than the model's circulant products. On a sky with
    own_sums set the jobs are also run on the model's own sums, and every
    record that differs is counted.
    """
    # Imported here, because thresholds imports this module
    from .thresholds import fft_energy

    cn0, number, own_sums = task
    nibbles, truth = snapshot_nibbles(cn0, number, "default")
    energy_of = fft_energy(nibbles)
    out = {"cn0": cn0, "number": number, "truth": truth, "digest": sample_digest(nibbles), "records": [],
           "hits": [], "tests": [], "own_sums": own_sums, "differ": 0}
    for (kind, _), job in zip(JOBS, snapshot_jobs(truth)):
        found = acq.search(job, nibbles, snapshot=1, energy_of=energy_of)
        words = found.result.record().words
        if own_sums:
            out["differ"] += int(acq.run_job(job, nibbles, snapshot=1).record().words != words)
        out["records"].append([f"{word:08x}" for word in words])
        out["hits"].append(bool(correct(found.result, job, truth)) if kind == "present"
                           else found.result.status == acq.DETECTED)
        out["tests"].append(test_counts(found.tests))
    return out


def check_rtl(directory, models):
    """RTL records of a default-space run against the model's skies and records."""
    plan_path = os.path.join(directory, "plan.json")
    if not os.path.exists(plan_path):
        return 0, [f"no run of make detection in {directory}"]
    with open(plan_path) as handle:
        plan = json.load(handle)
    problems = []
    if plan.get("space") != "default":
        problems.append(f"{directory} holds a run of the {plan.get('space', 'narrow')} space")
    seen, unread = read_records(directory)
    problems += unread
    equal = 0
    for index in range(plan["count"]):
        folder = os.path.join(directory, f"snap_{index}")
        with open(os.path.join(folder, "truth.json")) as handle:
            truth = json.load(handle)
        model = models.get((truth["cn0"], truth["number"]))
        if model is None:
            problems.append(f"snapshot {index} (detect_{truth['cn0']:.1f}_{truth['number']}) is not among the "
                            f"model's skies")
            continue
        if any(truth.get(field) != value for field, value in model["truth"].items()):
            problems.append(f"snapshot {index}: truth differs from the model's sky")
        if sample_digest(acq.read_hex_nibbles(os.path.join(folder, "samples.hex"))) != model["digest"]:
            problems.append(f"snapshot {index}: samples differ from the model's sky")
        for number, words in enumerate(model["records"]):
            rtl = seen.get((index, number))
            if rtl is None:
                problems.append(f"snapshot {index} job {number}: no RTL record")
            elif not same_record(rtl, [int(word, 16) for word in words]):
                problems.append(f"snapshot {index} job {number}: RTL record differs from the model's")
            else:
                equal += 1
    extra = sum(1 for index, number in seen if not (0 <= index < plan["count"] and 0 <= number < len(JOBS)))
    if extra:
        problems.append(f"{extra} RTL records lie outside the plan")
    return equal, problems


def load_models(path):
    """Skies already modelled in a save file, by point and number."""
    models = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip():
                    model = json.loads(line)
                    models[(model["cn0"], model["number"])] = model
    return models


def run_models(args, points):
    """Model every sky not yet in the save file, adding each as it ends.

    Skies go in number order with the points interleaved, so a run that is
    stopped early still covers every point alike.
    """
    models = load_models(args.save)
    tasks = [(cn0, number, args.own_sums > 0 and number % args.own_sums == 0)
             for number in range(args.snapshots) for cn0 in points if (cn0, number) not in models]
    if args.report_only or not tasks:
        return models
    started = time.monotonic()
    handle = open(args.save, "a") if args.save else None
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for done, model in enumerate(pool.map(model_one, tasks), 1):
            models[(model["cn0"], model["number"])] = model
            if handle:
                handle.write(json.dumps(model) + "\n")
                handle.flush()
            if done % 20 == 0 or done == len(tasks):
                print(f"{done} of {len(tasks)} skies, {time.monotonic() - started:.0f} s", flush=True)
    if handle:
        handle.close()
    used = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"{len(tasks)} skies on {args.jobs} processes in {time.monotonic() - started:.0f} s, "
          f"{used.ru_utime + used.ru_stime:.0f} s of CPU time")
    return models


def command_model(args):
    # Imported here, because thresholds imports this module
    from .thresholds import upper_bound

    points = [float(value) for value in args.points.split(",")]
    models = run_models(args, points)

    # Whole numbers from 0 at every point, so that the points stay alike
    counts = {cn0: 0 for cn0 in points}
    for cn0 in points:
        while (cn0, counts[cn0]) in models and counts[cn0] < args.snapshots:
            counts[cn0] += 1
    skies = min(counts.values())
    if skies == 0:
        print("false-alarm limit FAILED, because no sky has been modelled at every point")
        return 1
    used = [models[(cn0, number)] for cn0 in points for number in range(skies)]

    # False alarms on the absent PRNs, detection on the present ones
    limit = alarm_limit(skies)
    print(f"\nFixed-point model on {skies} skies per point of make detection (detect_<C/N0>_0 to _{skies - 1}), "
          f"{describe_space('default')}, one 2046-sample segment, CHECKPOINT {CHECKPOINT}, fold ratio "
          f"{FOLD_RATIO}, default thresholds. A false alarm is an absent-PRN job that ends detected, which a "
          f"two-step job can do at the fine test of any factor and a fold job at its resolution test. First-step "
          f"passes are absent-PRN jobs in which a coarse, group or exhaustive test passed. False alarms are "
          f"counted against the limit of {100 * FALSE_ALARM_LIMIT:g} % as a count, with the one-sided 95 % "
          f"Clopper-Pearson bound of the rate.")
    print(f"{'C/N0':>6} {'mode':>10} {'jobs':>5} {'tests/job':>9} {'first':>5} {'false':>5} {'limit':>5} "
          f"{'rate':>7} {'bound':>7} {'detected':>8}  result")
    rows_failed = False
    for cn0 in points:
        for number, (_, mode) in enumerate(JOBS[:len(JOBS) // 2]):
            absent = number + len(JOBS) // 2
            rows = [model for model in used if model["cn0"] == cn0]
            alarms = sum(model["hits"][absent] for model in rows)
            detected = sum(model["hits"][number] for model in rows)
            tests = sum(model["tests"][absent][0] + model["tests"][absent][2] for model in rows)
            first = sum(model["tests"][absent][1] > 0 for model in rows)
            verdict = "pass" if alarms <= limit else "FAIL"
            if mode in TARGET_MODES:
                rows_failed |= alarms > limit
            else:
                verdict = "figure only"
            print(f"{cn0:6.1f} {MODE_NAMES[mode]:>10} {skies:5d} {tests / max(1, skies):9.1f} {first:5d} "
                  f"{alarms:5d} {limit:5d} {100 * alarms / max(1, skies):6.2f}% "
                  f"{100 * upper_bound(alarms, skies):6.2f}% {100 * detected / max(1, skies):7.1f}%  {verdict}")

    # Sums of the model against the FFT sums
    problems = []
    own = [model for model in used if model["own_sums"]]
    differ = sum(model["differ"] for model in own)
    print(f"on {len(own)} skies the records on FFT sums and on the model's own sums differ in {differ} of "
          f"{len(JOBS) * len(own)} jobs")
    if differ:
        problems.append(f"{differ} records on FFT sums differ from the model's own")

    # The RTL sample of a default-space run, on the same skies
    if args.rtl:
        equal, found = check_rtl(args.rtl, models)
        for line in found[:10]:
            print(line)
        print(f"RTL run in {args.rtl}: {equal} records equal to the model's on the same skies, "
              f"{len(found)} problems")
        if found:
            problems.append(f"{len(found)} problems in the RTL sample")
    else:
        print("RTL sample not checked, because no default-space run was given (--rtl)")
    verdict = target_verdict(rows_failed, skies, problems)
    print("false-alarm limit " + verdict)
    return 0 if verdict == "met" else 1


# ------------------------------------------------------------------------------
# Entry
# ------------------------------------------------------------------------------

def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m mnm_model.detect")
    commands = parser.add_subparsers(dest="command", required=True)
    prepare = commands.add_parser("prepare", help="snapshot folders, expected records and float results")
    prepare.add_argument("--out", required=True)
    prepare.add_argument("--points", default=",".join(f"{value:g}" for value in POINTS_DB_HZ))
    prepare.add_argument("--snapshots", type=int, default=SNAPSHOTS)
    prepare.add_argument("--jobs", type=int, default=3)
    prepare.add_argument("--space", choices=sorted(SPACES), default="narrow",
                         help="narrow: the detection target, default: 41 bins over the 20 kHz range")
    prepare.set_defaults(handler=command_prepare)
    run = commands.add_parser("run", help="split the snapshots over parallel runs of the testbench")
    run.add_argument("--dir", required=True)
    run.add_argument("--bench", required=True)
    run.add_argument("--runs", type=int, default=3)
    run.add_argument("--model-jobs", type=int, default=1)
    run.set_defaults(handler=command_run)
    score = commands.add_parser("score", help="detection and false alarms of the RTL records")
    score.add_argument("--dir", required=True)
    score.set_defaults(handler=command_score)
    model = commands.add_parser("model", help="false alarms of the default space in the fixed-point model")
    model.add_argument("--points", default=",".join(f"{value:g}" for value in POINTS_DB_HZ))
    model.add_argument("--snapshots", type=int, default=SNAPSHOTS)
    model.add_argument("--jobs", type=int, default=3)
    model.add_argument("--rtl", help="folder of a default-space run whose records are checked on the same skies")
    model.add_argument("--save", help="file of modelled skies, added to as each ends and resumed from")
    model.add_argument("--own-sums", type=int, default=50,
                       help="every how many sky numbers the model's own sums also run, 0 for none")
    model.add_argument("--report-only", action="store_true", help="report the skies of the save file, run none")
    model.set_defaults(handler=command_model)
    args = parser.parse_args(argv)
    sky.tune_allocator()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
