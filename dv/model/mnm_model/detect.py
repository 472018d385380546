# ------------------------------------------------------------------------------
# detect.py  Detection and false-alarm runs of the acquisition units
# ------------------------------------------------------------------------------

import argparse
import concurrent.futures
import json
import os
import subprocess
import sys
import time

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
    seen = {}
    for name in sorted(os.listdir(folder)):
        if not (name.startswith("records_") and name.endswith(".txt")):
            continue
        with open(os.path.join(folder, name)) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 10:
                    seen[(int(words[0]), int(words[1]))] = [int(word, 16) for word in words[2:]]
    return seen


def result_of(words):
    record = acq.records.Record(words)
    fields = acq.records.decode_acq(record)
    bin_index = fields["bin"] - 256 if fields["bin"] & 0x80 else fields["bin"]
    return acq.Result(fields["status"], fields["tag"], fields["snapshot"], fields["code_phase"], bin_index,
                      fields["segments"], fields["energies"], step=fields["step"]), fields["cycles"]


def command_score(args):
    with open(os.path.join(args.dir, "plan.json")) as handle:
        plan = json.load(handle)
    seen = read_records(args.dir)
    mismatched = missing = unrun = unmodelled = 0
    table = {}
    cycles = {job: [] for job in JOBS}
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
            got = list(words)
            got[2] &= 0xFF
            if got != want:
                mismatched += 1
                if mismatched <= 5:
                    print(f"snapshot {index} job {number}: record differs from the model\n"
                          f"   got  {' '.join(f'{word:08x}' for word in words)}\n"
                          f"   want {' '.join(f'{word:08x}' for word in want)}")
            result, used = result_of(words)
            cycles[(kind, mode)].append(used)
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

    scored = plan["count"] - unrun - unmodelled
    space = plan.get("space", "narrow")
    where = (f"{BINS} bins of {STEP_HZ:.0f} Hz around a centre within {TRUTH_SPREAD_HZ:.0f} Hz of the truth"
             if space == "narrow" else
             f"{SPACES[space]['bins']} bins of {STEP_HZ:.0f} Hz around 0 Hz with the truth anywhere in "
             f"{2 * SPACES[space]['range_hz'] / 1000:.0f} kHz")
    print(f"Detection on {plan['snapshots']} snapshots per point ({scored} of {plan['count']} scored), {where}, "
          f"one 2046-sample segment, CHECKPOINT {CHECKPOINT}, default thresholds. A detection is the true cell within {PHASE_TOLERANCE} half chips and "
          f"{BIN_TOLERANCE} bin.")
    print(f"{'C/N0':>6} {'mode':>10} {'trials':>6} {'RTL':>7} {'float':>7} {'diff':>6} {'false':>7} {'float':>7}  result")
    failed = mismatched != 0 or missing != 0 or unrun != 0 or unmodelled != 0
    for (cn0, mode), entry in sorted(table.items()):
        rtl = entry["rtl"] / max(1, entry["trials"])
        floating = entry["float"] / max(1, entry["trials"])
        false_rate = entry["false"] / max(1, entry["absent"])
        float_false = entry["float_false"] / max(1, entry["absent"])
        ok = abs(rtl - floating) <= DETECTION_MARGIN and false_rate <= FALSE_ALARM_LIMIT
        verdict = "pass" if ok else "FAIL"
        if mode in TARGET_MODES:
            failed |= not ok
        else:
            verdict = "figure only"
        print(f"{cn0:6.1f} {MODE_NAMES[mode]:>10} {entry['trials']:6d} {100 * rtl:6.1f}% {100 * floating:6.1f}% "
              f"{100 * (rtl - floating):+5.1f} {100 * false_rate:6.1f}% {100 * float_false:6.1f}%  "
              f"{verdict}")

    # Cycles against exhaustive search on the same skies, a figure only
    print(f"{'PRNs':>8} {'mode':>10} {'jobs':>6} {'mean':>10} {'least':>10} {'most':>10}  cycles from the ACQ records")
    for kinds, name in ((("present",), "present"), (("absent",), "absent")):
        for _, mode in JOBS[:len(JOBS) // 2]:
            used = [value for kind in kinds for value in cycles[(kind, mode)]]
            if used:
                print(f"{name:>8} {MODE_NAMES[mode]:>10} {len(used):6d} {sum(used) / len(used):10.0f} "
                      f"{min(used):10d} {max(used):10d}")
    for kinds, name in ((("present", "absent"), "all"), (("present",), "present"), (("absent",), "absent")):
        used = {mode: sum(sum(cycles[(kind, mode)]) for kind in kinds) for _, mode in JOBS}
        exhaustive = used[acq.MODE_EXHAUSTIVE]
        for mode in (acq.MODE_TWO_STEP, acq.MODE_FOLD):
            if exhaustive:
                print(f"{name} PRNs: {MODE_NAMES[mode]} jobs {used[mode]} cycles, exhaustive jobs {exhaustive} "
                      f"({100.0 * used[mode] / exhaustive:.1f} % of exhaustive)")
    print(f"{len(seen)} RTL records, {mismatched} differ from the fixed-point model, {missing} missing, "
          f"{unrun} snapshots not run, {unmodelled} run but without model results")
    print("detection targets " + ("FAILED" if failed else "met"))
    return 1 if failed else 0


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
    args = parser.parse_args(argv)
    sky.tune_allocator()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
