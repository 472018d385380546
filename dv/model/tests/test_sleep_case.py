# ------------------------------------------------------------------------------
# test_sleep_case.py  The top-level sleep checks against a run of the model
# ------------------------------------------------------------------------------

import contextlib
import io
import os
import shutil
import sys

import numpy as np

from check import expect, finish, run, scratch_dir
from mnm_model import fe, hwloop, records, samples, sleep, tbase, trk

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "tb", "top"))

import sleep_case  # noqa: E402

CASE = os.path.join(ROOT, "dv", "tests", "cases", "top_sleep_gap.txt")
FILE_OFFSET = 3
POSITION_LAG = 5


def quiet(function, *args):
    with contextlib.redirect_stdout(io.StringIO()) as out:
        status = function(*args)
    return status, out.getvalue()


def loopback(out, plant=None):
    """Write the logs that a correct block would give, from the model."""
    settings = {}
    with open(os.path.join(out, "top.txt")) as handle:
        for line in handle:
            key, value = line.split()
            settings[key] = int(value)
    time_start = settings["time_start"]
    horizon = settings["horizon"]
    rows = {}
    with open(os.path.join(out, "programs.txt")) as handle:
        for line in handle:
            values = [int(value) for value in line.split()]
            rows.setdefault(values[0], values)
    commits = []
    with open(os.path.join(out, "commits.log"), "w") as handle:
        for channel, values in sorted(rows.items()):
            block = values[1]
            handle.write(" ".join(str(value) for value in [block, channel, 0] + values[2:] + [block * 256]) + "\n")
            commits.append(trk_case_commit(values))
    with open(os.path.join(out, "meas.log"), "w") as handle:
        handle.write(f"{settings['meas_write']} {settings['meas_write']}\n")

    stop = settings["sleep_start"] // 256 + 3
    t0 = stop * 256 + 300
    span = sleep.Sleep(stop_block=stop, t0=t0, ticks=settings["sleep_ticks"], cal_value=159_830, cal_log=6)
    new = span.t1
    file_first = new - time_start + FILE_OFFSET
    gap_first = file_first - 900
    gaps = [(gap_first, settings["gap_edges"])]
    data = sleep_case.with_gaps(samples.read(os.path.join(out, "stimulus.bin")), gaps)
    segments = [(time_start, 0), (new, file_first)]
    stream = sleep_case.tracking_stream(data, segments, (horizon + 16) * 256)
    epochs = tbase.epoch_slots(settings["meas_write"], settings["period_ms"], horizon * 256)
    kept, skipped = sleep.moved_epochs(epochs, [span])
    result = sleep.run_closed_loop(stream, commits, horizon, [span], latches=[tbase.latch_sample(s) for s in kept])

    lines = [f"held 100 {stop}", f"note 101 {t0}", f"set 200 {span.t1 - t0}", f"start 201 {span.resume_block}",
             f"jump 202 {t0 + 1400} {new} {file_first - POSITION_LAG}", f"gap {gap_first} {settings['gap_edges']}"]
    first = 64 * span.resume_block
    taken = stream_bytes(data, segments, 4 * (first + 1100))
    for n in range(first, first + 1100):
        lines.append(f"sample 0 {n} {taken[n]}")
    for wake in result.wakes:
        before, moved = wake.before, wake.propagation
        lines.append(f"req {wake.channel} {span.samples} {before.carr_phase} {before.carr_freq} {before.chip} "
                     f"{before.code_frac} {before.code_rate} {wake.start_epoch}")
        steps = moved.chip_steps if plant != "steps" else (moved.chip_steps + 1) % 1023
        lines.append(f"rsp {wake.channel} {moved.carr_phase} {moved.code_chip} {moved.code_frac} {steps} "
                     f"{moved.carr_cycles & 0xFFFFFFFF} {moved.code_epochs}")
        lines.append(f"rep {wake.channel} {wake.carr_cycles & 0xFFFFFFFF} {wake.epochs}")
    dumps = list(result.dumps)
    if plant == "dump":
        dumps = dumps[:5] + dumps[6:]
    for dump in dumps:
        acc = " ".join(str(dump[name] & 0x3FFFF) for name in trk.ACC_NAMES)
        lines.append(f"dump {dump['channel']} {dump['generation']} {dump['block']} {dump['position']} {acc}")
    lines.append(f"wake 0 {span.ticks} {span.resume_block} 0 159830 6")
    with open(os.path.join(out, "sleep.log"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    ring = [record for record in result.measurements(epochs)]
    ring.append(sleep.skipped_record(span, skipped[0], 0))
    with open(os.path.join(out, "ring.hex"), "w") as handle:
        for seq, record in enumerate(ring):
            words = list(record.words)
            words[0] = (words[0] & 0x00FFFFFF) | ((seq & 0xFF) << 24)
            if plant == "meas" and record.type == records.MEAS and seq == len(ring) - 3:
                words[3] ^= 1
            handle.write(" ".join(f"{word:08x}" for word in words) + "\n")
    return span, result


def stream_bytes(data, segments, last_slot):
    placed = []
    for number, (time_start, file_start) in enumerate(segments):
        length = data.size - file_start
        if number + 1 < len(segments):
            length = min(length, segments[number + 1][0] - time_start)
        placed.append(fe.Segment(time_start, file_start, max(length, 0)))
    path = fe.run(fe.place(data, placed, last_slot), fe.FeConfig())
    return path.tracking


def trk_case_commit(values):
    return sleep_case.trk_case.commit_from_log([values[1], values[0], 0] + values[2:])


def prepared(name):
    out = os.path.join(scratch_dir(), name)
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    status, _ = quiet(sleep_case.main, ["prep", "--case", CASE, "--out", out])
    expect(status == 0, f"{name}: stimulus prepared")
    return out


def check_loopback():
    out = prepared("sleep_case_loopback")
    span, result = loopback(out)
    status, text = quiet(sleep_case.main, ["check", "--dir", out])
    errors = [line for line in text.splitlines() if line.startswith("ERROR")]
    expect(status == 0 and not errors, "checks pass on the model's own run", errors[:5])
    expect(f"file slot {span.t1 - 16384 + FILE_OFFSET}" in text, "file slot after the jump found",
           [line for line in text.splitlines() if "file slot" in line])
    expect(len(result.wakes) == 3 and any(dump["block"] >= span.resume_block for dump in result.dumps),
           "three channels propagated and tracked after wake")


def check_planted():
    for plant, what in (("steps", "propagation answers"), ("dump", "dumps"), ("meas", "MEAS_HDR and MEAS")):
        out = prepared(f"sleep_case_{plant}")
        loopback(out, plant)
        status, text = quiet(sleep_case.main, ["check", "--dir", out])
        errors = [line for line in text.splitlines() if line.startswith("ERROR")]
        expect(status != 0 and any(what in line for line in errors), f"a wrong {plant} is reported", errors[:3])


if __name__ == "__main__":
    run([check_loopback, check_planted])
    sys.exit(finish())
