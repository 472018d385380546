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
import trk_case  # noqa: E402

CASE = os.path.join(ROOT, "dv", "tests", "cases", "top_sleep_gap.txt")
FILE_OFFSET = 3
POSITION_LAG = 5


def quiet(function, *args):
    with contextlib.redirect_stdout(io.StringIO()) as out:
        status = function(*args)
    return status, out.getvalue()


def loopback(out, plant=None, count=1, disable=None):
    """Write the logs that a correct block would give, from the model. With
    disable, that channel is disabled by a write in the entry of the first
    sleep, and the model accepts it before the channel's open events."""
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

    spans = []
    segments = [(time_start, 0)]
    gaps = []
    stop = settings["sleep_start"] // 256 + 3
    for index in range(count):
        t0 = stop * 256 + 300 + 17 * index
        span = sleep.Sleep(stop_block=stop, t0=t0, ticks=settings["sleep_ticks"] + index, cal_value=159_830,
                           cal_log=6)
        spans.append(span)
        file_first = span.t1 - time_start + FILE_OFFSET + index
        segments.append((span.t1, file_first))
        gaps.append((file_first - 900, settings["gap_edges"]))
        stop = span.resume_block + 20
    cuts = {}
    if disable is not None:
        written = spans[0].stop_block * 256 + 2
        commits.append(trk.Commit(block=spans[0].resume_block, channel=disable, kind=trk.DISABLE,
                                  write=(5 * written, 5 * written + sleep_case.WRITE_SPAN)))
        cuts[(disable, spans[0].resume_block)] = 0
        with open(os.path.join(out, "commits.log"), "a") as handle:
            handle.write(" ".join(str(value) for value in [spans[0].resume_block, disable, trk.DISABLE] + [0] * 8
                                  + [written]) + "\n")
    data = sleep_case.with_gaps(samples.read(os.path.join(out, "stimulus.bin")), gaps)
    stream = sleep_case.tracking_stream(data, segments, (horizon + 16) * 256)
    epochs = tbase.epoch_slots(settings["meas_write"], settings["period_ms"], horizon * 256)
    kept, skipped = sleep.moved_epochs(epochs, spans)
    result = sleep.run_closed_loop(stream, commits, horizon, spans, latches=[tbase.latch_sample(s) for s in kept],
                                   cuts=cuts)

    lines = []
    taken = stream_bytes(data, segments, 4 * (64 * spans[-1].resume_block + 1100))
    for index, span in enumerate(spans):
        lines += [f"held 100 {span.stop_block}", f"note 101 {span.t0}", f"set 200 {span.t1 - span.t0}",
                  f"start 201 {span.resume_block}",
                  f"jump 202 {span.t0 + 1400} {span.t1} {segments[index + 1][1] - POSITION_LAG}",
                  f"gap {gaps[index][0]} {gaps[index][1]}",
                  f"wake {index} {span.ticks} {span.resume_block} 0 159830 6"]
        first = 64 * span.resume_block
        for n in range(first, first + 1100):
            lines.append(f"sample {index} {n} {taken[n]}")
    for wake in result.wakes:
        before, moved = wake.before, wake.propagation
        lines.append(f"req {wake.channel} {spans[wake.sleep].samples} {before.carr_phase} {before.carr_freq} {before.chip} "
                     f"{before.code_frac} {before.code_rate} {wake.start_epoch} {int(wake.host_loop)} "
                     f"{wake.generation}")
        steps = moved.chip_steps if plant != "steps" else (moved.chip_steps + 1) % 1023
        rates = (moved.carr_freq, moved.code_rate) if plant != "rates" else (before.carr_freq, before.code_rate)
        lines.append(f"rsp {wake.channel} {moved.carr_phase} {moved.code_chip} {moved.code_frac} {steps} "
                     f"{moved.carr_cycles & 0xFFFFFFFF} {moved.code_epochs} {rates[0]} {rates[1]}")
        lines.append(f"rep {wake.channel} {wake.carr_cycles & 0xFFFFFFFF} {wake.epochs}")
    dumps = list(result.dumps)
    if plant == "dump":
        dumps = dumps[:5] + dumps[6:]
    for dump in dumps:
        acc = " ".join(str(dump[name] & 0x3FFFF) for name in trk.ACC_NAMES)
        lines.append(f"dump {dump['channel']} {dump['generation']} {dump['block']} {dump['position']} {acc}")
    with open(os.path.join(out, "sleep.log"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    ring = [record for record in result.measurements(epochs)]
    ring += [sleep.skipped_record(span, skipped[index], 0) for index, span in enumerate(spans)]
    with open(os.path.join(out, "ring.hex"), "w") as handle:
        for seq, record in enumerate(ring):
            words = list(record.words)
            words[0] = (words[0] & 0x00FFFFFF) | ((seq & 0xFF) << 24)
            if plant == "meas" and record.type == records.MEAS and seq == len(ring) - 3:
                words[3] ^= 1
            handle.write(" ".join(f"{word:08x}" for word in words) + "\n")
    return spans, result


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
    for count in (1, 2):
        out = prepared(f"sleep_case_loopback{count}")
        spans, result = loopback(out, count=count)
        status, text = quiet(sleep_case.main, ["check", "--dir", out])
        errors = [line for line in text.splitlines() if line.startswith("ERROR")]
        expect(status == 0 and not errors, f"{count} sleeps: checks pass on the model's own run", errors[:5])
        expect(all(f"file slot {span.t1 - 16384 + FILE_OFFSET + index}" in text for index, span in enumerate(spans)),
               f"{count} sleeps: file slot after each jump found",
               [line for line in text.splitlines() if "file slot" in line])
        expect(len(result.wakes) == 3 * count and any(dump["block"] >= spans[-1].resume_block
                                                      for dump in result.dumps),
               f"{count} sleeps: three channels propagated and tracked after wake")


def check_planted():
    for plant, what in (("steps", "propagation answers"), ("rates", "propagation answers"), ("dump", "dumps"),
                        ("meas", "MEAS_HDR and MEAS")):
        out = prepared(f"sleep_case_{plant}")
        loopback(out, plant)
        status, text = quiet(sleep_case.main, ["check", "--dir", out])
        errors = [line for line in text.splitlines() if line.startswith("ERROR")]
        expect(status != 0 and any(what in line for line in errors), f"a wrong {plant} is reported", errors[:3])


def check_entry_disable():
    out = prepared("sleep_case_entry_disable")
    spans, result = loopback(out, disable=1)
    status, text = quiet(sleep_case.main, ["check", "--dir", out])
    errors = [line for line in text.splitlines() if line.startswith("ERROR")]
    expect(status == 0 and not errors, "a DISABLE written in entry and accepted before its open events passes",
           errors[:5])
    expect(f"DISABLE of channel 1 written in entry, taking effect at block {spans[0].resume_block}" in text
           and "allowed outcomes of DISABLE commits written in entry" in text,
           "the DISABLE is checked against each allowed outcome")
    expect(not any(dump["channel"] == 1 and dump["block"] >= spans[0].resume_block for dump in result.dumps),
           "the channel makes no dump after the resume block")


def check_sweep_case():
    entries = trk_case.read_case(os.path.join(ROOT, "dv", "tests", "cases", "top_sleep_proof.txt"))
    text = sleep_case.sweep_case(entries, 80, 35.0, 2)
    path = os.path.join(scratch_dir(), "sweep_case.txt")
    with open(path, "w") as handle:
        handle.write(text)
    changed = trk_case.read_case(path)
    sats = [values for kind, values in changed if kind == "sat"]
    expect(len(sats) == 4 and all(values["cn0"] == 35.0 for values in sats), "every satellite of the sweep at 35 dB-Hz")
    expect(trk_case.first(changed, "sleep")["wake_ms"] == 80, "the sweep case wakes for 80 ms")
    # 300 ms to the duty cycle, three wakes and sleeps of 9,830 ticks, then a whole wake and 20 ms
    expect(trk_case.first(changed, "top")["end_ms"] == 1540, "the sweep case ends a wake period after the last sleep",
           trk_case.first(changed, "top"))
    expect(trk_case.first(changed, "sky")["seed"] == "top_sleep_proof_35_2", "each sweep run has a sky of its own")


if __name__ == "__main__":
    run([check_loopback, check_planted, check_entry_disable, check_sweep_case])
    sys.exit(finish())
