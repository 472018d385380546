#!/usr/bin/env python3
# ==============================================================================
# accuracy.py : tracking error of the RTL loops against the float loop
# ==============================================================================

import argparse
import concurrent.futures
import json
import math
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv"))

import run_tests  # noqa: E402
import trk_path_case as case  # noqa: E402
from mnm_model import gold, hwloop, trk  # noqa: E402
from trk_path_case import trk_case  # noqa: E402

TARGET = 1.10
CHANNELS = 8
LATCH_EVERY_BLOCKS = 16
TIME_START = 4096

# The FLL is off: near 30 dB-Hz the phase lock detector never declares
# lock, so the FLL would stay engaged and slip cycles in both loops.
LOOP_CTRL = 0x00060500

# Loss of lock is off, because near 30 dB-Hz code lock is never declared
LOSS_CFG = 0x00001900


# ------------------------------------------------------------------------------
# Runs
# ------------------------------------------------------------------------------

def write_case(path, cn0, seed, run_ms):
    blocks = int(run_ms * case.SLOTS_PER_MS / case.SLOTS_PER_BLOCK)
    lines = [
        f"sky   seed=accuracy_{cn0:g}_{seed}  ms={run_ms + 10:g}",
        f"sats  count={CHANNELS}  cn0={cn0:g}:{cn0:g}",
        f"run   blocks={blocks}  time_start={TIME_START}",
        f"reg   LOOP_CTRL=0x{LOOP_CTRL:08x}  LOSS_CFG=0x{LOSS_CFG:08x}",
    ]
    for channel in range(CHANNELS):
        lines.append(f"full  ch={channel}  block={4 + 2 * channel}  sat={channel}  doppler_error=0  "
                     f"code_error=0  loop=hw")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return blocks


def simulate(binary, work, name, blocks, seed):
    cycles = (blocks + 16) * 1280
    command = [str(binary), f"+test={name}", f"+case={work}/case.txt", f"+work={work}", f"+max_cycles={cycles}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    # The bench empties its work folder of logs, so this one goes beside it
    with open(f"{work}.log", "w") as log:
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    with open(f"{work}.log") as log:
        passed = any(line.strip() == f"TEST PASSED {name}" for line in log)
    return result.returncode == 0 and passed


# ------------------------------------------------------------------------------
# Errors against the truth
# ------------------------------------------------------------------------------

def errors(latch_values, made, start_blocks, settle_block):
    """Carrier phase and code phase residuals per channel, each with its own
    mean removed. The carrier is taken modulo half a cycle, because the PLL
    discriminator has two quadrants."""
    carrier = {}
    code = {}
    for value in latch_values:
        if value.sample < settle_block * case.BLOCK or value.channel not in start_blocks:
            continue
        sat = made.satellites[value.channel]
        slot = value.sample * 4 + 1.5 - TIME_START
        start_slot = start_blocks[value.channel] * case.SLOTS_PER_BLOCK + 1.5 - TIME_START
        start_epoch = int(sat.code_epoch_at(int(math.floor(start_slot))))
        chips, fraction = sat.code_position(np.int64(math.floor(slot)))
        truth_chips = int(chips) + float(fraction) + (slot - math.floor(slot)) / 16.0 - start_epoch * gold.CODE_LENGTH
        nco_chips = value.code_epochs * gold.CODE_LENGTH + value.chip + value.code_frac / 2**32
        code.setdefault(value.channel, []).append(nco_chips - truth_chips)
        nco_cycles = value.carrier_cycles + value.carr_phase / 2**32
        carrier.setdefault(value.channel, []).append(nco_cycles - float(sat.carrier_cycles_at(slot)))
    carrier_out = []
    code_out = []
    for channel in sorted(carrier):
        residual = np.array(carrier[channel])
        centre = np.angle(np.mean(np.exp(4j * np.pi * residual))) / (4 * np.pi)
        folded = (residual - centre + 0.25) % 0.5 - 0.25
        carrier_out.append(folded - folded.mean())
        chips = np.array(code[channel])
        chips -= np.round(chips / gold.CODE_LENGTH) * gold.CODE_LENGTH
        code_out.append(chips - chips.mean())
    return carrier_out, code_out


def rtl_latches(work, stream, commits, horizon, latches):
    """NCO values of the RTL run: the host commits and every RTL update whose
    generation is current, replayed through the engine model. The bench has
    already matched each dump and update with the model bit for bit."""
    merged = list(commits)
    generations = {}
    for row in case.read_rows(os.path.join(work, "dumps.log")):
        generations.setdefault(row[1], row[2])
    for channel, generation, target, freq, rate, *_ in case.read_rows(os.path.join(work, "updates.log")):
        if target <= horizon and generations.get(channel) == generation:
            merged.append(trk.Commit(block=target, channel=channel, kind=trk.RATE, carr_freq=freq, code_rate=rate))
    merged.sort(key=lambda commit: (commit.block, commit.kind != trk.FULL))
    return trk.run(stream, merged, horizon, latches).latches


def analyse(work, settle_ms):
    with open(os.path.join(work, "plan.json")) as handle:
        plan = json.load(handle)
    horizon = plan["horizon"]
    entries = trk_case.read_case(os.path.join(work, "case.txt"))
    made = trk_case.sky_from_case(entries)
    stream = trk.Stream(np.fromfile(os.path.join(work, "tracking.bin"), dtype=np.uint8), 0)
    rng = trk_case.case_rng(entries, 1)
    commits = case.plan_commits(entries, made, stream, TIME_START, None, rng, horizon)
    start_blocks = {commit.channel: commit.block for commit in commits}
    settle_block = int(settle_ms * case.SLOTS_PER_MS / case.SLOTS_PER_BLOCK) + max(start_blocks.values())
    latches = [block * case.BLOCK for block in range(settle_block, horizon - 1, LATCH_EVERY_BLOCKS)]

    config = case.config_of(plan["registers"])
    floating = case.closed_loop(stream, commits, horizon, config, latches, hwloop.FloatLoop(config))
    rtl = rtl_latches(work, stream, case.model_commits(commits), horizon, latches)
    return {"rtl": errors(rtl, made, start_blocks, settle_block),
            "float": errors(floating.latches, made, start_blocks, settle_block)}


def pooled_std(parts):
    values = np.concatenate(parts) if parts else np.zeros(0)
    return float(np.sqrt(np.mean(values**2))) if values.size else float("nan")


# ------------------------------------------------------------------------------
# Main
# ------------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="RTL tracking error against the floating-point loop")
    parser.add_argument("--cn0", default="30,40", help="C/N0 points in dB-Hz")
    parser.add_argument("--seeds", type=int, default=4, help="runs per C/N0 point")
    parser.add_argument("--ms", type=float, default=400.0, help="signal per run")
    parser.add_argument("--settle-ms", type=float, default=100.0, help="pull-in left out of the figures")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "accuracy"))
    args = parser.parse_args()

    benches = run_tests.read_benches(run_tests.Path(ROOT) / "dv" / "tests" / "benches")
    build = run_tests.Path(ROOT) / "build" / "tests"
    binary, message = run_tests.build_bench(run_tests.Path(ROOT), build, "tb_trk_path", benches["tb_trk_path"],
                                            run_tests.Jobserver(args.jobs))
    print(f"bench tb_trk_path: {message}", flush=True)
    if binary is None:
        print("FAIL tracking accuracy: the bench did not build")
        return 1
    return measure(binary, args)


def measure(binary, args):
    points = [float(value) for value in args.cn0.split(",")]
    runs = []
    for cn0 in points:
        for seed in range(args.seeds):
            name = f"accuracy_{cn0:g}_{seed}"
            work = os.path.join(args.build_dir, name)
            os.makedirs(work, exist_ok=True)
            blocks = write_case(os.path.join(work, "case.txt"), cn0, seed, args.ms)
            runs.append((cn0, name, work, blocks, seed + 1))

    failed = False
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(simulate, binary, work, name, blocks, seed): (cn0, name, work)
                   for cn0, name, work, blocks, seed in runs}
        outcome = {}
        for future in concurrent.futures.as_completed(futures):
            cn0, name, work = futures[future]
            outcome[name] = future.result()
            print(f"{'PASS' if outcome[name] else 'FAIL'} {name} (log {work}.log)", flush=True)
    if not all(outcome.values()):
        print("FAIL tracking accuracy: a run did not pass its bit-exact checks")
        failed = True

    print(f"\nSteady-tracking error standard deviation, {CHANNELS} channels x {args.seeds} runs x "
          f"{args.ms - args.settle_ms:g} ms per point, target: RTL within {100 * (TARGET - 1):.0f} % of the float loop")
    print(f"{'C/N0 dB-Hz':>10} {'carrier RTL':>12} {'carrier float':>14} {'ratio':>6} "
          f"{'code RTL':>10} {'code float':>11} {'ratio':>6}  result")
    for cn0 in points:
        parts = {"rtl": ([], []), "float": ([], [])}
        for point, name, work, _, _ in runs:
            if point != cn0 or not outcome.get(name):
                continue
            result = analyse(work, args.settle_ms)
            for key in parts:
                parts[key][0].extend(result[key][0])
                parts[key][1].extend(result[key][1])
        carrier = [pooled_std(parts[key][0]) for key in ("rtl", "float")]
        code = [pooled_std(parts[key][1]) for key in ("rtl", "float")]
        ratios = [carrier[0] / carrier[1] if carrier[1] else float("inf"), code[0] / code[1] if code[1] else float("inf")]
        good = all(ratio <= TARGET for ratio in ratios) and all(math.isfinite(value) for value in carrier + code)
        failed |= not good
        print(f"{cn0:>10g} {1000 * carrier[0]:>9.2f} mc {1000 * carrier[1]:>11.2f} mc {ratios[0]:>6.3f} "
              f"{1000 * code[0]:>7.2f} mc {1000 * code[1]:>8.2f} mc {ratios[1]:>6.3f}  {'pass' if good else 'FAIL'}")
    print("(carrier in millicycles, code in millichips)")
    print(f"tracking accuracy: {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
