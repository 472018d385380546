#!/usr/bin/env python3
# ==============================================================================
# sleep_case.py : sleep stimulus and checks from the reference model
# ==============================================================================

import argparse
import concurrent.futures
import contextlib
import itertools
import json
import math
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "tb", "trkeng"))

import hwloop_case  # noqa: E402
import trk_case  # noqa: E402
from mnm_model import fe, gold, hwloop, records, samples, sky, sleep, tbase, trk  # noqa: E402

SLOTS_PER_BLOCK = 256
SLOTS_PER_MS = sky.SLOTS_PER_MS
MASK32 = trk.MASK32
Tally = trk_case.Tally


# ------------------------------------------------------------------------------
# Preparation
# ------------------------------------------------------------------------------

def prep(args):
    status = trk_case.top_prep(args)
    if status:
        return status
    entries = trk_case.read_case(args.case)
    spec = trk_case.first(entries, "sleep") or {}
    settings = {
        "sleep_ticks": int(spec.get("ticks", 100)),
        "wake_ms": int(spec.get("wake_ms", 10)),
        "sleep_count": int(spec.get("count", 1)),
        "sleep_start": int(round(float(spec.get("start_ms", 20)) * SLOTS_PER_MS)),
        "duty": int(str(spec.get("mode", "request")) == "duty"),
        "cal_k": int(spec.get("cal_k", 11)),
        "gap_edges": int(spec.get("gap_edges", 0)),
        "pps_period": int(round(float(spec.get("pps_ms", 0)) * SLOTS_PER_MS)),
        "bit_ring": int(spec.get("bit_ring", 0)),
    }
    with open(os.path.join(args.out, "top.txt"), "a") as handle:
        for key, value in settings.items():
            handle.write(f"{key} {value}\n")
    with open(os.path.join(args.out, "loop_regs.txt"), "w") as handle:
        for name, value in hwloop_case.loop_registers(entries).items():
            handle.write(f"{hwloop.LOOP_REGISTERS[name][0]} {value}\n")
    plan_path = os.path.join(args.out, "plan.json")
    with open(plan_path) as handle:
        plan = json.load(handle)
    plan["settings"].update(settings)
    plan["sleep"] = spec
    with open(plan_path, "w") as handle:
        json.dump(plan, handle, indent=1)
    return 0


def loop_config(case_dir):
    """Loop configuration from the registers that the bench wrote."""
    names = {offset: name for name, (offset, _) in hwloop.LOOP_REGISTERS.items()}
    values = {}
    for offset, value in trk_case.read_rows(os.path.join(case_dir, "loop_regs.txt")):
        values[names[offset]] = value
    return hwloop.LoopConfig.from_registers(values)


# ------------------------------------------------------------------------------
# Log of the run
# ------------------------------------------------------------------------------

def read_log(path):
    """Lines of 'kind value value ...' as (kind, [int, ...])."""
    out = []
    if not os.path.exists(path):
        return out
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields:
                out.append((fields[0], [int(value) for value in fields[1:]]))
    return out


def of_kind(log, kind):
    return [values for name, values in log if name == kind]


def sleeps_from_log(tally, log):
    """The sleeps as the block took them, with t1 and R left to the model."""
    helds = of_kind(log, "held")
    notes = of_kind(log, "note")
    wakes = of_kind(log, "wake")
    out = []
    count = min(len(helds), len(notes), len(wakes))
    tally.check(len(helds) == len(notes) == len(wakes), "one stop, note and wake per sleep",
                f"{len(helds)} stops, {len(notes)} notes, {len(wakes)} wakes")
    for index in range(count):
        _, stop_block = helds[index][:2]
        _, t0 = notes[index][:2]
        _, ticks, _, _, cal_value, cal_log = wakes[index][:6]
        out.append(sleep.Sleep(stop_block=stop_block, t0=t0, ticks=ticks, cal_value=cal_value, cal_log=cal_log))
    return out


def check_wake_times(tally, log, sleeps):
    """t1, R and the slot count against the power unit's signals."""
    sets = of_kind(log, "set")
    starts = of_kind(log, "start")
    jumps = of_kind(log, "jump")
    wakes = of_kind(log, "wake")
    tally.check(len(jumps) == len(sleeps), f"{len(jumps)} jumps of receiver time in {len(sleeps)} sleeps")
    for index, span in enumerate(sleeps):
        want_delta = span.t1 - span.t0
        if tally.check(index < len(sets), f"sleep {index}: set strobe seen"):
            tally.check(sets[index][1] == want_delta, f"sleep {index}: elapsed slots",
                        f"seen {sets[index][1]} want {want_delta} (E {span.ticks}, C {span.cal_value}, "
                        f"D {span.cal_log})")
        if tally.check(index < len(jumps), f"sleep {index}: receiver time set"):
            tally.check(jumps[index][2] in (span.t1, span.t1 + 1), f"sleep {index}: receiver time after the set",
                        f"seen {jumps[index][2]} want t1 = {span.t1}")
        if tally.check(index < len(starts), f"sleep {index}: start strobe seen"):
            tally.check(starts[index][1] == span.resume_block, f"sleep {index}: resume block",
                        f"seen {starts[index][1]} want {span.resume_block}")
        tally.check(wakes[index][2] == span.resume_block & MASK32, f"sleep {index}: SLEEP_RESUME",
                    f"seen {wakes[index][2]} want {span.resume_block}")
        if len(wakes[index]) > 6:
            tally.check(wakes[index][6] == span.t1, f"sleep {index}: WAKE_T1", f"seen {wakes[index][6]} want {span.t1}")
        print(f"figure: sleep {index}: S {span.stop_block}, t0 {span.t0}, E {span.ticks} ticks, t1 {span.t1}, "
              f"R {span.resume_block}, {span.samples} samples propagated")


# ------------------------------------------------------------------------------
# Samples after each wake
# ------------------------------------------------------------------------------

SEARCH_BEFORE = 32
SEARCH_AFTER = 160
MATCH_SAMPLES = 1024
MATCH_TAIL = 512


def with_gaps(made_slots, gaps):
    data = np.array(made_slots, dtype=np.uint8)
    for first, count in gaps:
        data[first:first + count] &= ~np.uint8(samples.VALID)
    return data


def decimated(data, file_first, time_first, sample_first, count):
    """Tracking samples sample_first onward with slot t holding file slot
    file_first + (t - time_first)."""
    start = 4 * sample_first
    index = file_first + np.arange(start, start + 4 * count, dtype=np.int64) - time_first
    if index[0] < 0 or index[-1] >= data.size:
        return None
    path = fe.run(data[index], fe.FeConfig(), first_slot=start)
    return path.tracking[:count]


def place_gap(tally, index, data, gaps, file_first, time_first, seen):
    """The file slots of a gap that the front end drove at wake, from the
    tracking samples of block R. The bench logs where it started the gap,
    but when it starts it at the first fe_clk edge after a stop it can log
    the file position before the edge that skipped the stopped time, so the
    gap end is searched among the slots that these samples cover."""
    first = seen[0][0]
    want = np.array([value for _, value in seen], dtype=np.uint8)
    count = len(want)
    if not gaps:
        return data
    logged, length = gaps[0]
    start = file_first + 4 * first - time_first
    found = []
    for end in range(start - 4, start + 4 * count + 4):
        trial = np.array(data[start - length - 16:start + 4 * count + 16], dtype=np.uint8)
        base = start - length - 16
        low = max(end - length, base)
        trial[low - base:end - base] &= ~np.uint8(samples.VALID)
        index_slots = np.arange(4 * first, 4 * (first + count), dtype=np.int64) + file_first - time_first - base
        path = fe.run(trial[index_slots], fe.FeConfig(), first_slot=4 * first)
        if np.array_equal(path.tracking[:count], want):
            found.append(end - length)
    if tally.check(len(found) >= 1, f"sleep {index}: gap of {length} slots placed against the samples of block R"):
        tally.note(f"sleep {index}: gap starts at file slot {found[0]}, logged at {logged}")
        out = np.array(data, dtype=np.uint8)
        out[found[0]:found[0] + length] &= ~np.uint8(samples.VALID)
        return out
    return data


def file_map(tally, log, settings, sleeps, data, gaps=()):
    """Segments of the sky file by receiver time: from the start, and from
    every jump of receiver time at a wake. The file slot of the first
    slot after a jump depends on the phase of the FIFO refill, so it is
    found among the slots written just after the jump by matching the
    tracking samples that the engines took from block R."""
    jumps = of_kind(log, "jump")
    taken = {}
    for values in of_kind(log, "sample"):
        taken.setdefault(values[0], []).append((values[1], values[2]))
    segments = [(settings["time_start"], 0)]
    for index, span in enumerate(sleeps):
        if not tally.check(index < len(jumps), f"sleep {index}: jump of receiver time seen"):
            break
        _, _, new, position = jumps[index][:4]
        seen = sorted(taken.get(index, []))
        if not tally.check(len(seen) >= MATCH_SAMPLES, f"sleep {index}: {len(seen)} samples from block R logged"):
            break
        # Match on the later samples, which a gap at wake no longer reaches
        late = seen[len(seen) - MATCH_TAIL:]
        first = late[0][0]
        want = np.array([value for _, value in late], dtype=np.uint8)
        found = []
        for file_first in range(position - SEARCH_BEFORE, position + SEARCH_AFTER):
            stream = decimated(data, file_first, new, first, len(want))
            if stream is not None and np.array_equal(stream, want):
                found.append(file_first)
        if tally.check(len(found) == 1, f"sleep {index}: file slot of receiver time t1 found once",
                       f"found {found[:4]} near file slot {position}"):
            segments.append((new, found[0]))
            tally.note(f"sleep {index}: slot {new} holds file slot {found[0]}, "
                       f"{found[0] - position} after the slot written at the jump")
            head = seen[:MATCH_SAMPLES]
            stream = decimated(data, found[0], new, head[0][0], len(head))
            if not np.array_equal(stream, np.array([value for _, value in head], dtype=np.uint8)):
                data = place_gap(tally, index, data, gaps, found[0], new, head)
    return segments, data


def tracking_stream(data, segments, last_slot):
    placed = []
    for number, (time_start, file_start) in enumerate(segments):
        length = data.size - file_start
        if number + 1 < len(segments):
            length = min(length, segments[number + 1][0] - time_start)
        placed.append(fe.Segment(time_start, file_start, max(length, 0)))
    slots = fe.place(data, placed, last_slot)
    path = fe.run(slots, fe.FeConfig())
    return trk.Stream(path.tracking, path.tracking_first)


def sky_slot(segments, time):
    """Sky file slot that the block holds at receiver time (fractional)."""
    chosen = segments[0]
    for segment in segments:
        if segment[0] <= time:
            chosen = segment
    return chosen[1] + (time - chosen[0])


# ------------------------------------------------------------------------------
# Checks
# ------------------------------------------------------------------------------

def check_propagation(tally, log, result, sleeps, offsets):
    requests = of_kind(log, "req")
    answers = of_kind(log, "rsp")
    reports = of_kind(log, "rep")
    want_requests = []
    want_answers = []
    want_reports = []
    for wake in result.wakes:
        before = wake.before
        moved = wake.propagation
        generation = (wake.generation + offsets.get(wake.channel, 0)) & 0xFF
        want_requests.append([wake.channel, wake.after.sample - before.sample, before.carr_phase, before.carr_freq,
                              before.chip, before.code_frac, before.code_rate, wake.start_epoch, int(wake.host_loop),
                              generation])
        want_answers.append([wake.channel, moved.carr_phase, moved.code_chip, moved.code_frac, moved.chip_steps,
                             moved.carr_cycles & MASK32, moved.code_epochs, moved.carr_freq, moved.code_rate])
        want_reports.append([wake.channel, wake.carr_cycles & MASK32, wake.epochs])
    trk_case.compare_lists(tally, "propagation requests", [row[:10] for row in requests], want_requests)
    trk_case.compare_lists(tally, "propagation answers", [row[:9] for row in answers], want_answers)
    trk_case.compare_lists(tally, "wide reports to the receiver time unit", [row[:3] for row in reports],
                           want_reports)
    for wake in result.wakes:
        print(f"figure: sleep {wake.sleep} channel {wake.channel}: {wake.carr_cycles} carrier cycles, "
              f"{wake.epochs} code epochs, chip {wake.before.chip} to {wake.after.chip}")


def check_dumps(tally, log, result, offsets):
    """Every dump delivered once, in epoch order, equal to the model."""
    got = {}
    for values in of_kind(log, "dump"):
        channel, generation, block, position = values[:4]
        got.setdefault(channel, []).append((generation, block, position, tuple(trk.signed(v, 18)
                                                                               for v in values[4:14])))
    want = {}
    for dump in result.dumps:
        generation = (dump["generation"] + offsets.get(dump["channel"], 0)) & 0xFF
        acc = tuple(dump[name] for name in trk.ACC_NAMES)
        want.setdefault(dump["channel"], []).append((generation, dump["block"], dump["position"], acc))
    total = 0
    for channel in sorted(set(got) | set(want)):
        mine = want.get(channel, [])
        theirs = got.get(channel, [])[:len(mine)]
        total += len(mine)
        trk_case.compare_lists(tally, f"channel {channel} dumps", theirs, mine)
        order = [(block, position) for _, block, position, _ in got.get(channel, [])]
        tally.check(len(set(order)) == len(order) and order == sorted(order),
                    f"channel {channel}: dumps once and in epoch order")
    tally.note(f"{total} dumps compared")


def check_truth(tally, plan, result, segments, made, meas, sleeps, flags=True):
    """Code and carrier of the MEAS records after every wake against the
    sky, read at the file slot that the block holds. Without flags the
    phase lock flags are counted but not checked."""
    limits = plan["checks"].get("truth", {})
    code_limit = float(limits.get("code_chips", 0.5))
    freq_limit = float(limits.get("freq_hz", 15.0))
    phase_limit = float(limits.get("phase_cycles", 0.25))
    sats = {channel: sat for channel, _, _, sat in plan["loop_init"]}
    for index, span in enumerate(sleeps):
        resume_slot = span.resume_block * SLOTS_PER_BLOCK
        for channel, sat_index in sorted(sats.items()):
            sat = made.satellites[sat_index]
            wake = next((w for w in result.wakes if w.sleep == index and w.channel == channel), None)
            if not tally.check(wake is not None, f"sleep {index} channel {channel} propagated"):
                continue
            # The carrier phase error at S is taken modulo half a cycle, for
            # the sign of the data, and carried to R with the truth's and the
            # propagation's whole cycles, so that a slip over the sleep shows.
            carrier = []
            for state, at in ((wake.before, span.stop_block), (wake.after, span.resume_block)):
                offset = at * SLOTS_PER_BLOCK - sky_slot(segments, at * SLOTS_PER_BLOCK)
                point = state.sample * 4 + 1.5 - offset
                carrier.append(float(sat.carrier_cycles_at(point)) + trk.carrier_offset(made, 0, offset, point))
            phase_at_stop = hwloop.truth_errors([wake.before], made, sat, span.stop_block * SLOTS_PER_BLOCK
                                                - sky_slot(segments, span.stop_block * SLOTS_PER_BLOCK))[0][1]
            advance = trk.signed(wake.propagation.carr_freq, 32) * (wake.after.sample - wake.before.sample) / 2.0**32
            phase_at_resume = phase_at_stop + carrier[1] - carrier[0] - advance
            tally.check(abs(phase_at_resume) <= phase_limit,
                        f"sleep {index} channel {channel}: carrier phase error at R {phase_at_resume:+.3f} cycle",
                        f"limit {phase_limit}, {phase_at_stop:+.3f} cycle at S")
            held = [item for item in result.results_of(channel) if item.block < span.stop_block]
            locked = bool(held) and held[-1].phase_lock
            slot = sky_slot(segments, resume_slot) + 1.5
            code_truth = float(sat.code_phase_at(slot))
            code = wake.after.chip + wake.after.code_frac / 2.0**32
            error = (code_truth - code + 511.5) % 1023.0 - 511.5
            freq = trk.signed(wake.after.carr_freq, 32) * trk.TRACKING_RATE_HZ / 2.0**32
            freq_error = freq - float(sat.doppler_at(slot))
            tally.check(abs(error) <= code_limit, f"sleep {index} channel {channel}: code error at R {error:.3f} chip",
                        f"limit {code_limit}")
            tally.check(abs(freq_error) <= freq_limit,
                        f"sleep {index} channel {channel}: frequency error at R {freq_error:.2f} Hz",
                        f"limit {freq_limit}")
            print(f"figure: sleep {index} channel {channel}: at R code error {error:+.4f} chip, frequency error "
                  f"{freq_error:+.2f} Hz and carrier phase error {phase_at_resume:+.3f} cycle "
                  f"({phase_at_stop:+.3f} at S, {'phase-locked' if locked else 'not phase-locked'} there)")
    by_channel = {}
    header = None
    for record in meas:
        if record.type == records.MEAS_HDR:
            header = records.decode_meas_hdr(record)
        elif header is not None:
            value = records.decode_meas(record)
            by_channel.setdefault(value["channel"], []).append((header["latch_time"], value, record.flags))
    resumes = [span.resume_block * SLOTS_PER_BLOCK for span in sleeps]
    totals = [0, 0]
    for channel, sat_index in sorted(sats.items()):
        sat = made.satellites[sat_index]
        worst = 0.0
        seen = [0] * len(sleeps)
        code_locked = [0] * len(sleeps)
        phase_locked = [0] * len(sleeps)
        for latch_time, value, flags in by_channel.get(channel, []):
            woken = [index for index, start in enumerate(resumes) if start <= latch_time]
            if not woken:
                continue
            index = woken[-1]
            seen[index] += 1
            slot = sky_slot(segments, latch_time) + 1.5
            error = (float(sat.code_phase_at(slot)) - value["chip"] - value["code_frac"] / 2.0**32 + 511.5) % 1023.0
            worst = max(worst, abs(error - 511.5))
            code_locked[index] += bool(flags & records.MEAS_CODE_LOCK)
            phase_locked[index] += bool(flags & records.MEAS_PHASE_LOCK)
        for index in range(len(sleeps)):
            tally.check(seen[index] > 0, f"channel {channel}: MEAS records after wake {index}")
            tally.check(code_locked[index] == seen[index],
                        f"channel {channel}: {seen[index] - code_locked[index]} of {seen[index]} MEAS records after "
                        f"wake {index} without code lock")
            tally.check(not flags or phase_locked[index] == seen[index],
                        f"channel {channel}: {seen[index] - phase_locked[index]} of {seen[index]} MEAS records after "
                        f"wake {index} without phase lock")
        tally.check(worst <= code_limit, f"channel {channel}: code error after wake {worst:.3f} chip",
                    f"limit {code_limit}")
        totals[0] += sum(phase_locked)
        totals[1] += sum(seen)
        print(f"figure: channel {channel}: worst code error {worst:.3f} chip over {sum(seen)} MEAS records after "
              f"wake, code lock in {sum(code_locked)} and phase lock in {sum(phase_locked)} of them "
              f"(per wake {', '.join(f'{p}/{n}' for p, n in zip(phase_locked, seen))} phase-locked)")
    return totals


def check_bits(tally, plan, made, segments, meas, bits, sleeps):
    """BITS records against the sky's navigation bits, with the partial
    records of sleep entry among them."""
    series = hwloop_case.meas_series(meas)
    hwloop_case.bit_checks(tally, plan, made, series, bits, slot_of=lambda time: sky_slot(segments, time))
    partial = [record for record in bits if record.words[5] & 0x3F != 32]
    awake = []
    start = 0
    for span in sleeps:
        awake.append((start, span.stop_block * SLOTS_PER_BLOCK))
        start = span.resume_block * SLOTS_PER_BLOCK
    entered = set()
    for record in partial:
        value = records.decode_bits(record)
        end = value["time"] + value["count"] * hwloop_case.GPS_BIT_MS * SLOTS_PER_MS
        index = next((index for index, (low, high) in enumerate(awake) if low <= value["time"] and end <= high), None)
        tally.check(index is not None and (value["channel"], index) not in entered,
                    f"channel {value['channel']}: partial BITS record of {value['count']} bits at {value['time']} "
                    f"is the only one of its channel before a stop block")
        entered.add((value["channel"], index))
    tally.check(len(partial) >= 1, f"{len(partial)} partial BITS records at sleep entry")
    print(f"figure: {len(bits)} BITS records, {len(partial)} of them partial "
          f"({', '.join(str(record.words[5] & 0x3F) for record in partial)} bits)")


def check(args):
    tally = Tally()
    with open(os.path.join(args.dir, "plan.json")) as handle:
        plan = json.load(handle)
    settings = plan["settings"]
    horizon = settings["horizon"]
    log = read_log(os.path.join(args.dir, "sleep.log"))
    tally.check(bool(log), "sleep log written")
    sleeps = sleeps_from_log(tally, log)
    tally.check(len(sleeps) >= int(settings.get("sleep_count", 1)), f"{len(sleeps)} sleeps completed",
                f"{settings.get('sleep_count')} expected")
    check_wake_times(tally, log, sleeps)

    made = sky.load_truth(os.path.join(args.dir, "truth.json"))
    gaps = [tuple(values[:2]) for values in of_kind(log, "gap")]
    data = with_gaps(samples.read(os.path.join(args.dir, "stimulus.bin")), gaps)
    segments, data = file_map(tally, log, settings, sleeps, data, gaps)
    stream = tracking_stream(data, segments, (horizon + 16) * SLOTS_PER_BLOCK)

    rows = trk_case.read_rows(os.path.join(args.dir, "commits.log"))
    tally.check(len(rows) > 0, "commit log is empty")
    commits = [commit for commit in entry_writes(rows, sleeps) if commit.block <= horizon]
    ring_path = os.path.join(args.dir, "ring.hex")
    got = records.read_hex(ring_path) if os.path.exists(ring_path) else []
    bits_path = os.path.join(args.dir, "bits.hex")
    got_bits = records.read_hex(bits_path) if os.path.exists(bits_path) else []
    offsets = trk_case.record_offsets(commits, got, horizon)

    epochs, kept, skipped = epoch_plan(tally, args.dir, settings, log, sleeps)
    latches = [tbase.latch_sample(slot) for slot in kept]
    config = loop_config(args.dir)

    # A DISABLE written in entry may be accepted before or after each of its
    # channel's events still open at the write, so every such outcome is
    # compared and the first one that matches is kept.
    def judge_cuts(trial, cuts):
        result = sleep.run_closed_loop(stream, commits, horizon, sleeps, config=config, latches=latches, cuts=cuts)
        judge(trial, args.dir, plan, settings, log, sleeps, result, offsets, got, got_bits, epochs, skipped,
              segments, made)

    outcomes = entry_cuts(commits)
    trial, cuts, passing = trk_case.best_outcome(judge_cuts, outcomes)
    tally.passed += trial.passed
    tally.failed += trial.failed
    for commit in commits:
        if commit.write is not None:
            cut = cuts.get((commit.channel, commit.block))
            tally.note(f"DISABLE of channel {commit.channel} written in entry, taking effect at block {commit.block}: "
                       f"accepted after {'all' if cut is None else cut} of its open events")
    if len(outcomes) > 1:
        tally.note(f"{passing} of {len(outcomes)} allowed outcomes of DISABLE commits written in entry match"
                   + ("" if passing else ", the closest is shown"))
    return tally.done()


def epoch_plan(tally, run_dir, settings, log, sleeps):
    """Epochs of a MEAS_EN set once and never cleared: every slot from the
    write on, those still made after the sleeps, and per sleep the skipped
    count."""
    meas_rows = trk_case.read_rows(os.path.join(run_dir, "meas.log"))
    epochs = []
    if meas_rows:
        epochs = tbase.epoch_slots(meas_rows[0][0], settings["period_ms"], settings["horizon"] * SLOTS_PER_BLOCK)
    kept, skipped = sleep.moved_epochs(epochs, sleeps)
    return epochs, kept, skipped


# Cycles after the strobe of the logged slot within which the CH_COMMIT write
# of a commit is taken to arrive.
WRITE_SPAN = 64


def entry_writes(rows, sleeps):
    """Commits from the log. A DISABLE written before the note of the sleep
    at whose resume block it takes effect carries its write time, because
    its channel's dumps and partial record may still be open at the write."""
    commits = []
    for row in rows:
        commit = trk_case.commit_from_log(row)
        written = row[11]
        if commit.kind == trk.DISABLE and any(commit.block == span.resume_block and written < span.t0
                                              for span in sleeps):
            commit.write = (hwloop.SLOT_CYCLES * written, hwloop.SLOT_CYCLES * written + WRITE_SPAN)
        commits.append(commit)
    return commits


def entry_cuts(commits):
    """Cuts of sleep.run_closed_loop for every outcome of the DISABLE commits
    written in entry, the first accepting each after all its open events. A
    channel's dumps are at least 63 blocks apart, so at most one of them can
    still be in the loop at such a write, and its partial record follows."""
    keys = sorted((commit.channel, commit.block) for commit in commits if commit.write is not None)
    return [{}] + [dict(zip(keys, cuts)) for cuts in itertools.product(range(2), repeat=len(keys))]


def judge(tally, run_dir, plan, settings, log, sleeps, result, offsets, got, got_bits, epochs, skipped, segments,
          made):
    """The checks of one outcome of the loop model against the run."""
    horizon = settings["horizon"]
    check_propagation(tally, log, result, sleeps, offsets)
    check_dumps(tally, log, result, offsets)

    # Ring records of each source in order
    steps = {(b.seq - a.seq) & 0xFF for a, b in zip(got, got[1:])}
    tally.check(steps <= {1}, "SEQ does not step by one", f"steps {sorted(steps)}")

    def shifted(words):
        record = records.Record(list(words))
        offset = offsets.get(record.channel, 0)
        if record.type in (records.DUMP, records.DISC, records.BITS, records.EVENT, records.MEAS):
            generation = (record.generation + offset) & 0xFF
            record.words[0] = (record.words[0] & ~0x00FF0000) | (generation << 16)
        return record.without_seq()

    want_loop = [shifted(words) for ring, words in result.records if ring == hwloop.MEAS_RING]
    have_loop = [record.without_seq() for record in got
                 if (record.type in (records.DUMP, records.DISC) and trk_case.block_of(record, horizon) <= horizon)
                 or (record.type == records.EVENT and records.decode_event(record)["code"] == records.EVENT_LOSS_LOCK)]
    trk_case.compare_lists(tally, "DUMP, DISC and LOSS_LOCK records", have_loop, want_loop)

    want_bits = [shifted(words) for ring, words in result.records if ring == hwloop.BIT_RING]
    if settings.get("bit_ring"):
        # Records whose last bit ends past the horizon come from dumps that
        # the model does not run.
        ends = []
        for record in got_bits:
            value = records.decode_bits(record)
            period = 2 if value["sbas"] else hwloop_case.GPS_BIT_MS
            ends.append(value["time"] + (value["count"] or 32) * period * SLOTS_PER_MS)
        have_bits = [record.without_seq() for record, end in zip(got_bits, ends)
                     if record.type == records.BITS and end <= horizon * SLOTS_PER_BLOCK]
        trk_case.compare_lists(tally, "BITS records", have_bits, want_bits)
        tally.note(f"{len(want_bits)} BITS records compared")

    if epochs:
        want = [shifted(record.words) for record in result.measurements(epochs)]
        have = [record.without_seq() for record in got if record.type in (records.MEAS_HDR, records.MEAS)][:len(want)]
        trk_case.compare_lists(tally, "MEAS_HDR and MEAS records", have, want)
        tally.note(f"{sum(1 for words in want if words[0] & 0xFF == records.MEAS_HDR)} measurement epochs compared, "
                   f"{sum(skipped)} skipped in sleep")

    # One SKIPPED record per wake
    pulses = []
    if settings.get("pps_period"):
        pulse_rows = trk_case.read_rows(os.path.join(run_dir, "pps.log"))
        if pulse_rows:
            first, period, width, offset, enabled_at = pulse_rows[0][:5]
            last_rise = max([values[1] for values in of_kind(log, "pps")] + [horizon * SLOTS_PER_BLOCK])
            pulses = tbase.pps_pulses(first, period, width, offset, enabled_at, last_rise)
    _, pulses_skipped = sleep.moved_pulses(pulses, sleeps)
    lost = {}
    for index, count in of_kind(log, "tmark_lost"):
        lost[index] = lost.get(index, 0) + count
    want = [sleep.skipped_record(span, skipped[index] if epochs else 0, pulses_skipped[index],
                                 lost.get(index, 0)).without_seq() for index, span in enumerate(sleeps)]
    have = [record.without_seq() for record in got if record.type == records.EVENT
            and records.decode_event(record)["code"] == records.EVENT_SKIPPED]
    trk_case.compare_lists(tally, "EVENT SKIPPED records", have, want)
    if pulses:
        kept_pulses, _ = sleep.moved_pulses(pulses, sleeps)
        rises = [values[1] for values in of_kind(log, "pps")]
        last = rises[-1] if rises else 0
        trk_case.compare_lists(tally, "PPS rise slots", rises,
                               [pulse.rise_slot for pulse in kept_pulses if pulse.rise_slot <= last])
        tally.check(len(rises) >= 2, f"{len(rises)} pulses seen")

    losses = [record for record in got if record.type == records.EVENT
              and records.decode_event(record)["code"] == records.EVENT_LOSS_LOCK]
    tally.check(not losses, f"{len(losses)} LOSS_LOCK events")
    meas = [record for record in got if record.type in (records.MEAS_HDR, records.MEAS)]
    if "truth" in plan["checks"]:
        check_truth(tally, plan, result, segments, made, meas, sleeps)
    if "bits" in plan["checks"]:
        check_bits(tally, plan, made, segments, meas, [record for record in got_bits if record.type == records.BITS],
                   sleeps)


# ------------------------------------------------------------------------------
# The case run on the model alone
# ------------------------------------------------------------------------------

NOTE_SLOTS = 300
WAKE_TICKS = 6
CAL_VALUE_2K = 5_115_000


def model_schedule(settings):
    """Sleeps of a duty-cycle case as the power unit would take them, with
    the note a few hundred slots into the stop block and E a few ticks
    above SLEEP_TICKS. Only the run on the model uses this."""
    sleeps = []
    wake_period = settings["wake_ms"] * SLOTS_PER_MS
    request = settings["sleep_start"] + (wake_period if settings["duty"] else 0)
    for _ in range(settings["sleep_count"]):
        stop = -(-request // SLOTS_PER_BLOCK) + 1
        span = sleep.Sleep(stop_block=stop, t0=stop * SLOTS_PER_BLOCK + NOTE_SLOTS,
                           ticks=settings["sleep_ticks"] + WAKE_TICKS, cal_value=CAL_VALUE_2K, cal_log=11)
        sleeps.append(span)
        request = span.resume_block * SLOTS_PER_BLOCK + wake_period
    return sleeps


def model(args):
    """The case on the model alone, with the sky file continuing at receiver
    time t1 after every wake, and the checks of the proof on its records."""
    status = prep(args)
    if status:
        return status
    tally, _ = model_checks(args.out)
    return tally.done()


def model_checks(out, flags=True):
    """Tally of the proof checks on the model's run of a prepared case, and
    the phase-locked and total MEAS records after wake."""
    tally = Tally()
    with open(os.path.join(out, "plan.json")) as handle:
        plan = json.load(handle)
    settings = plan["settings"]
    horizon = settings["horizon"]
    time_start = settings["time_start"]
    intended = {channel: block for channel, block, _, _ in plan["loop_init"]}
    commits = []
    for row in trk_case.read_rows(os.path.join(out, "programs.txt")):
        if intended.get(row[0]) == row[1]:
            commits.append(trk_case.commit_from_log([row[1], row[0], trk.FULL] + row[2:]))
    sleeps = model_schedule(settings)
    segments = [(time_start, 0)] + [(span.t1, span.t1 - time_start) for span in sleeps]
    data = samples.read(os.path.join(out, "stimulus.bin"))
    stream = tracking_stream(data, segments, (horizon + 16) * SLOTS_PER_BLOCK)
    epochs = tbase.epoch_slots(settings["meas_write"], settings["period_ms"], horizon * SLOTS_PER_BLOCK)
    kept, skipped = sleep.moved_epochs(epochs, sleeps)
    result = sleep.run_closed_loop(stream, commits, horizon, sleeps, config=loop_config(out),
                                   latches=[tbase.latch_sample(slot) for slot in kept])
    made = sky.load_truth(os.path.join(out, "truth.json"))
    meas = result.measurements(epochs)
    for index, span in enumerate(sleeps):
        print(f"figure: sleep {index}: S {span.stop_block}, t0 {span.t0}, t1 {span.t1}, R {span.resume_block}")
    bits = [records.Record(words) for ring, words in result.records if ring == hwloop.BIT_RING]
    print(f"figure: model: {len(result.wakes)} propagations, {len(result.dumps)} dumps, "
          f"{sum(1 for record in meas if record.type == records.MEAS_HDR)} measurement epochs "
          f"({sum(skipped)} skipped in sleep), {len(bits)} BITS records "
          f"({sum(1 for record in bits if record.words[5] != 32)} partial)")
    locked = check_truth(tally, plan, result, segments, made, meas, sleeps, flags)
    if "bits" in plan["checks"]:
        check_bits(tally, plan, made, segments, meas, bits, sleeps)
    return tally, locked


# ------------------------------------------------------------------------------
# Wake-period sweep
# ------------------------------------------------------------------------------

AON_HZ = 32768

# Phase lock must be kept in every dump only from this C/N0 on. Below it the
# detector can drop the flag in steady tracking, and the carrier phase at the
# resume block and the bits after wake decide.
FLAG_CN0 = 45.0


def sweep_case(entries, wake_ms, cn0, seed):
    """The case with every satellite at cn0 on a sky of its own, waking for
    wake_ms, and run for one whole wake period after the last sleep."""
    spec = trk_case.first(entries, "sleep")
    asleep_ms = float(spec["ticks"]) * 1000.0 / AON_HZ
    end_ms = float(spec["start_ms"]) + int(spec["count"]) * (wake_ms + asleep_ms) + wake_ms + 20.0
    lines = []
    for kind, values in entries:
        values = dict(values)
        if kind == "sky":
            values["seed"] = f"{values['seed']}_{cn0:g}_{seed}"
            values["ms"] = math.ceil(end_ms) + 10
        elif kind == "sat":
            values["cn0"] = cn0
        elif kind == "top":
            values["end_ms"] = math.ceil(end_ms)
        elif kind == "sleep":
            values["wake_ms"] = wake_ms
        lines.append(" ".join([kind] + [f"{key}={value}" for key, value in values.items()]))
    return "\n".join(lines) + "\n"


def sweep_point(case_text, out, flags):
    """One run of the model, its report kept in out/model.log."""
    os.makedirs(out, exist_ok=True)
    case_path = os.path.join(out, "case.txt")
    with open(case_path, "w") as handle:
        handle.write(case_text)
    with open(os.path.join(out, "model.log"), "w") as log, contextlib.redirect_stdout(log):
        prep(argparse.Namespace(case=case_path, out=out))
        tally, locked = model_checks(out, flags)
        tally.done()
    return tally.failed, locked


def sweep(args):
    """Every wake period at every C/N0 point over a number of skies. A wake
    period passes when every run passes every check of the proof, the lock
    flags after wake only from FLAG_CN0 on."""
    entries = trk_case.read_case(args.case)
    wakes = sorted(int(value) for value in args.wake_ms.split(","))
    points = [float(value) for value in args.cn0.split(",")]
    runs = {}
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for wake_ms in wakes:
            for cn0 in points:
                for seed in range(args.seeds):
                    out = os.path.join(args.out, f"wake{wake_ms}_cn0{cn0:g}_{seed}")
                    text = sweep_case(entries, wake_ms, cn0, seed)
                    runs[(wake_ms, cn0, seed)] = pool.submit(sweep_point, text, out, cn0 >= FLAG_CN0)

    print(f"{'wake ms':>8} {'C/N0':>6} {'runs passed':>12} {'phase lock after wake':>22}")
    shortest = None
    for wake_ms in wakes:
        clean = True
        for cn0 in points:
            results = [runs[(wake_ms, cn0, seed)].result() for seed in range(args.seeds)]
            passed = sum(1 for failed, _ in results if failed == 0)
            locked = sum(counts[0] for _, counts in results)
            seen = sum(counts[1] for _, counts in results)
            clean &= passed == args.seeds
            print(f"{wake_ms:>8} {cn0:>6g} {passed:>6} of {args.seeds:<3} {locked:>11} of {seen:<8}")
        if clean and shortest is None:
            shortest = wake_ms
        elif not clean:
            shortest = None
    if shortest is None:
        print("wake sweep: no wake period passes at every point")
        return 1
    print(f"wake sweep: {shortest} ms is the shortest wake period from which every longer one tried passes")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="sleep_case.py")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("prep")
    command.add_argument("--case", required=True)
    command.add_argument("--out", required=True)
    command.set_defaults(handler=prep)
    command = commands.add_parser("check")
    command.add_argument("--dir", required=True)
    command.set_defaults(handler=check)
    command = commands.add_parser("model")
    command.add_argument("--case", required=True)
    command.add_argument("--out", required=True)
    command.set_defaults(handler=model)
    command = commands.add_parser("sweep")
    command.add_argument("--case", required=True)
    command.add_argument("--out", required=True)
    command.add_argument("--wake-ms", default="50,60,70,80,100,120,150")
    command.add_argument("--cn0", default="35,45")
    command.add_argument("--seeds", type=int, default=3)
    command.add_argument("--jobs", type=int, default=2)
    command.set_defaults(handler=sweep)
    args = parser.parse_args(argv)
    sky.tune_allocator()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
