# ------------------------------------------------------------------------------
# cn0.py  C/N0 estimate of the hardware loops against the sky
# ------------------------------------------------------------------------------

import argparse
import concurrent.futures
import dataclasses
import math
import os
import sys

os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np

from . import fe
from . import hwloop
from . import sky
from . import trk

START_BLOCK = 20
SETTLE_MS = 1000.0
WINDOWS = (32, 64, 256)
ACCURACY_DB = 1.0

# The FLL is off, because near 30 dB-Hz phase lock is not declared, so the FLL
# stays engaged and can pull the carrier away. Loss of lock is off, because
# code lock is not declared there either.
REGISTERS = {"LOOP_CTRL": 0x00060500, "LOSS_CFG": 0x00001900}


@dataclasses.dataclass
class Run:
    cn0: float
    seed: str
    estimates: dict
    whole: list
    four_arms: list
    copy: list


def sky_of(cn0, seed, ms, count=1):
    rng = sky.generator(seed, 0)
    prns = [int(prn) for prn in rng.choice(np.arange(1, 33), size=count, replace=False)]
    satellites = [sky._random_satellite(rng, prn, cn0) for prn in prns]
    return sky.Sky(seed=seed, slots=int(sky.SLOTS_PER_MS * ms), satellites=satellites)


def window_estimates(dumps, size):
    """Estimates of consecutive windows of size dumps from the first dump of
    the generation, as the loop unit forms them with CN0_LOG = log2(size)."""
    out = []
    for first in range(0, len(dumps) - size + 1, size):
        window = dumps[first:first + size]
        sum_p = sum(hwloop.lock_powers(dump)[0] for dump in window)
        sum_n = sum(hwloop.cn0_noise(dump) for dump in window)
        out.append((window[0]["block"], hwloop.cn0_estimate(sum_p, sum_n) / 256.0))
    return out


def measure(cn0, seed, ms, count=1, settle_ms=SETTLE_MS, doppler_error=20.0, code_error=0.1):
    """Window estimates of every channel after the pull-in, per window size,
    and the estimate over all settled dumps of each channel."""
    made = sky_of(cn0, seed, ms, count)
    path = fe.stream_from_sky(made, fe.FeConfig(), 0, made.slots)
    stream = trk.Stream(path.tracking, path.tracking_first)
    commits = [trk.Commit(block=START_BLOCK + index, channel=index, kind=trk.FULL,
                          program=trk.program_from_truth(made, sat, START_BLOCK + index, 0, 0, host_loop=False,
                                                         code_error=code_error, doppler_error=doppler_error))
               for index, sat in enumerate(made.satellites)]
    config = hwloop.LoopConfig.from_registers(REGISTERS)
    closed = hwloop.run_closed_loop(stream, commits, path.tracking.size // trk.BLOCK - 1, config=config)

    settle_block = int(settle_ms * sky.SLOTS_PER_MS / (trk.BLOCK * fe.SLOTS_PER_TRACKING)) + START_BLOCK
    estimates = {size: [] for size in WINDOWS}
    whole = []
    four_arms = []
    copy = []
    for channel in range(len(made.satellites)):
        dumps = [dump for dump in closed.dumps if dump["channel"] == channel]
        results = closed.results_of(channel)
        unit_values = [result.cn0 / 256.0 for result in results if result.cn0_valid]
        for size in WINDOWS:
            values = window_estimates(dumps, size)
            if size == 1 << config.cn0_log and [value for _, value in values] != unit_values[:len(values)]:
                raise RuntimeError(f"window estimates of channel {channel} differ from the loop unit's")
            estimates[size] += [value for block, value in values if block >= settle_block]
        settled = [dump for dump in dumps if dump["block"] >= settle_block]
        sum_p = sum(hwloop.lock_powers(dump)[0] for dump in settled)
        sum_n = sum(hwloop.cn0_noise(dump) for dump in settled)
        whole.append(hwloop.cn0_estimate(sum_p, sum_n) / 256.0)

        # Noise of all four arms, as the lock detector takes it
        sum_all = sum(hwloop.lock_powers(dump)[2] for dump in settled)
        four_arms.append(hwloop.cn0_estimate(sum_p, sum_all) / 256.0)

        # Noise is balanced between the arms, so the in-phase excess is the
        # copy of the prompt signal, here per correlator
        in_phase = sum(dump["ve_i"] ** 2 + dump["vl_i"] ** 2 for dump in settled)
        quadrature = sum(dump["ve_q"] ** 2 + dump["vl_q"] ** 2 for dump in settled)
        prompt = sum(dump["p_i"] ** 2 + dump["p_q"] ** 2 for dump in settled)
        copy.append((in_phase - quadrature) / (2.0 * (prompt - quadrature)))
    return Run(cn0=cn0, seed=seed, estimates=estimates, whole=whole, four_arms=four_arms, copy=copy)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m mnm_model.cn0")
    parser.add_argument("--points", default="30,35,40,45,50", help="C/N0 points in dB-Hz")
    parser.add_argument("--runs", type=int, default=8, help="skies per point")
    parser.add_argument("--satellites", type=int, default=1, help="satellites per sky, all at the point's C/N0")
    parser.add_argument("--ms", type=float, default=3000.0, help="signal per sky")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args(argv)

    points = [float(value) for value in args.points.split(",")]
    jobs = [(cn0, f"cn0_accuracy_{cn0:g}_{number}", args.ms, args.satellites)
            for cn0 in points for number in range(args.runs)]
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        runs = list(pool.map(measure, *zip(*jobs)))

    settled_ms = args.ms - SETTLE_MS - START_BLOCK * trk.BLOCK / 4092.0
    print(f"C/N0 estimate against the sky, {args.runs} skies x {args.satellites} channels x {settled_ms:.0f} ms "
          f"per point after {SETTLE_MS:.0f} ms of pull-in, limit {ACCURACY_DB:g} dB on the mean")
    header = f"{'sky dB-Hz':>9} {'all dumps':>9} {'4 arms':>6} {'copy %':>13}"
    for size in WINDOWS:
        header += f" {f'W={size} mean':>11} {'std':>5} {'n':>5} {'zeros':>5}"
    print(header + "  result")
    failed = False
    for cn0 in points:
        mine = [run for run in runs if run.cn0 == cn0]
        whole = np.mean([value for run in mine for value in run.whole])
        four_arms = np.mean([value for run in mine for value in run.four_arms])
        copy = 100.0 * np.array([value for run in mine for value in run.copy])
        line = f"{cn0:9.1f} {whole - cn0:+9.2f} {four_arms - cn0:+6.2f} {copy.min():6.2f}-{copy.max():<6.2f}"
        good = True
        for size in WINDOWS:
            values = np.array([value for run in mine for value in run.estimates[size]])
            estimated = values[values > 0]
            mean = float(estimated.mean()) if estimated.size else math.nan
            good = good and abs(mean - cn0) <= ACCURACY_DB
            line += f" {mean - cn0:+11.2f} {estimated.std():5.2f} {values.size:5d} {values.size - estimated.size:5d}"
        failed = failed or not good
        print(f"{line}  {'PASS' if good else 'FAIL'}", flush=True)
    print("Means are those of the nonzero estimates less the sky's C/N0 in dB, std the deviation of one of them,")
    print("n the windows and zeros the windows with S <= 0. All dumps and 4 arms are the estimates over every")
    print("settled dump with the quadrature noise and with the noise of all four arms, and copy the range over")
    print("the channels of the in-phase signal copy per very early or very late correlator, in % of the prompt.")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
