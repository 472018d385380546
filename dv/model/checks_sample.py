#!/usr/bin/env python3
# ------------------------------------------------------------------------------
# checks_sample.py  Probed sample streams against the sample path model
# ------------------------------------------------------------------------------

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from mnm_model import fe  # noqa: E402
from mnm_model import samples  # noqa: E402

# Entry 0 after a refill is the pin sample of a fe_clk edge shortly after the
# write side leaves reset. The input register and the reset synchronizer set
# that latency, which the specification leaves open, so it is searched.
LATENCY_MAX = 8

# A count register may lag the slot strobe by a few cycles of pipeline.
COUNT_LAG_MAX = 8

# The core side may pop stale entries for a few slots after a front-end reset
# before the flush reaches it.
FLUSH_BEFORE = 4
FLUSH_AFTER = 16


# ------------------------------------------------------------------------------
# Run description
# ------------------------------------------------------------------------------

class Run:
    def __init__(self, folder):
        self.folder = folder
        self.plays = []
        self.refills = []
        self.counts = []
        self.agc = []
        self.values = {}
        with open(os.path.join(folder, "run.txt")) as handle:
            for line in handle:
                fields = line.split()
                if not fields:
                    continue
                key, numbers = fields[0], fields[1:]
                if key == "sky":
                    self.sky = numbers[0]
                elif key == "play":
                    self.plays.append(tuple(int(value) for value in numbers))
                elif key == "refill":
                    self.refills.append(tuple(int(value) for value in numbers))
                elif key == "count":
                    self.counts.append((numbers[0], int(numbers[1]), int(numbers[2])))
                elif key == "agc":
                    self.agc.append(tuple(int(value) for value in numbers))
                else:
                    self.values[key] = int(numbers[0], 0)
        self.tracking = read_stream(os.path.join(folder, "trk.txt"))
        self.snapshot = read_stream(os.path.join(folder, "snap.txt"))

    def config(self, agc_start):
        return fe.FeConfig.from_registers(self.values["fe_ctrl"], self.values.get("blank_cfg", 0),
                                          self.values.get("agc_window", 0), 0, agc_start)


def read_stream(path):
    index, value = [], []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) >= 2:
                index.append(int(fields[0]))
                value.append(int(fields[1], 16))
    return np.array(index, dtype=np.int64), np.array(value, dtype=np.uint8)


# ------------------------------------------------------------------------------
# Slot placement
# ------------------------------------------------------------------------------

def pin_samples(run, file_slots, edges):
    """Byte driven by the front-end model at each fe_clk edge, 0 when idle."""
    out = np.zeros(edges, dtype=np.uint8)
    for edge, file_index, count in run.plays:
        count = min(count, file_slots.size - file_index, edges - edge)
        if count > 0:
            out[edge:edge + count] = file_slots[file_index:file_index + count]
    return out


def place(run, pins, latency, flushes, total):
    """Slot bytes from receiver time 0.

    Refill i maps entry k to slot FE_START + k until the flush slot of the
    next refill. Every other slot is a gap.
    """
    out = np.zeros(total, dtype=np.uint8)
    for number, refill in enumerate(run.refills):
        fe_start, release_edge = refill[0], refill[1]
        end = flushes[number] if number < len(flushes) else total
        end = min(max(end, fe_start), total)
        edges = release_edge + latency + np.arange(end - fe_start)
        inside = edges < pins.size
        out[fe_start:end][inside] = pins[edges[inside]]
    return out


def stream_mismatch(expected, first, probed, limit):
    """First probed index whose value differs, among indices below limit."""
    index, value = probed
    keep = (index >= first) & (index < limit) & (index - first < expected.size)
    bad = np.nonzero(expected[index[keep] - first] != value[keep])[0]
    return None if bad.size == 0 else int(index[keep][bad[0]])


def count_matches(name, series, slot, value):
    """A count read at receiver time slot covers slots up to slot - lag."""
    totals = np.concatenate([[0], np.cumsum(series, dtype=np.int64)])
    allowed = {int(totals[max(min(slot - lag + 1, totals.size - 1), 0)]) for lag in range(COUNT_LAG_MAX + 1)}
    return value in allowed, sorted(allowed)


# ------------------------------------------------------------------------------
# Checks
# ------------------------------------------------------------------------------

class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, condition, text):
        print(("PASS " if condition else "FAIL ") + text)
        if condition:
            self.passed += 1
        else:
            self.failed += 1


def evaluate(run, pins, latency, flushes, total, agc_start):
    placed = place(run, pins, latency, flushes, total)
    result = fe.run(placed, run.config(agc_start))
    return placed, result


def stream_errors(run, result, slot_limit):
    trk = stream_mismatch(result.tracking, result.tracking_first, run.tracking, slot_limit // 4)
    snap = stream_mismatch(result.snapshot, result.snapshot_first, run.snapshot, slot_limit // 8)
    return trk, snap


def count_errors(run, placed, result, limit):
    series = {
        "gaps": ~samples.values(placed)[2],
        "blanked": result.blanked & ~result.gap,
        "overflows": np.zeros(placed.size, dtype=bool),
    }
    out = []
    for name, slot, value in run.counts:
        if slot >= limit:
            continue
        good, allowed = count_matches(name, series[name], slot, value)
        if not good:
            out.append(f"{name} read {value} at slot {slot}, model allows {allowed}")
    return out


def agc_errors(run, result):
    out = []
    for slot, *counts in run.agc:
        done = [window for window in result.agc if window.last_slot < slot]
        if not done:
            out.append(f"AGC read at slot {slot} before any window ended")
            continue
        window = done[-1]
        want = [window.i_mag, window.i_pos, window.q_mag, window.q_pos]
        if list(counts) != want:
            out.append(f"AGC window {window.first_slot}..{window.last_slot}: read {counts}, model {want}")
    return out


def main():
    parser = argparse.ArgumentParser(description="compare probed sample streams with the model")
    parser.add_argument("folder", help="run folder with run.txt, trk.txt and snap.txt")
    args = parser.parse_args()

    run = Run(args.folder)
    tally = Tally()
    file_slots = samples.read(run.sky)
    last_slot = int(max(run.tracking[0].max(initial=0) * 4 + 3, run.snapshot[0].max(initial=0) * 8 + 7,
                        max((slot for _, slot, _ in run.counts), default=0)))
    total = last_slot + 1
    pins = pin_samples(run, file_slots, run.values["edges"] + LATENCY_MAX + 1)
    agc_start = run.values.get("agc_start", 0)
    tally.check(run.tracking[0].size > 0 and run.snapshot[0].size > 0,
                f"{run.tracking[0].size} tracking and {run.snapshot[0].size} snapshot samples probed")
    tally.check(len(run.refills) > 0, f"{len(run.refills)} refills logged")
    if tally.failed:
        return finish(tally)

    # Entry latency, from the stream before the first front-end reset
    first_limit = run.refills[1][2] - FLUSH_BEFORE if len(run.refills) > 1 else total
    matches = []
    for latency in range(LATENCY_MAX + 1):
        flushes = [refill[2] for refill in run.refills[1:]]
        _, result = evaluate(run, pins, latency, flushes, total, agc_start)
        if stream_errors(run, result, first_limit) == (None, None):
            matches.append(latency)
    tally.check(len(matches) == 1, f"entry latency after reset matches exactly one value in 0..{LATENCY_MAX}: "
                                   f"{matches}")
    if len(matches) != 1:
        for latency in range(LATENCY_MAX + 1):
            _, result = evaluate(run, pins, latency, [], total, agc_start)
            trk, snap = stream_errors(run, result, first_limit)
            print(f"  latency {latency}: first tracking mismatch {trk}, first snapshot mismatch {snap}")
        return finish(tally)
    latency = matches[0]

    # Flush slot of each front-end reset, searched in a window around it
    flushes = []
    for number, refill in enumerate(run.refills[1:], 1):
        limit = run.refills[number + 1][2] - FLUSH_BEFORE if number + 1 < len(run.refills) else total
        good = []
        for flush in range(refill[2] - FLUSH_BEFORE, refill[2] + FLUSH_AFTER + 1):
            candidate = flushes + [flush] + [later[2] for later in run.refills[number + 1:]]
            placed, result = evaluate(run, pins, latency, candidate, total, agc_start)
            if stream_errors(run, result, limit) == (None, None) and not count_errors(run, placed, result, limit):
                good.append(flush)
        tally.check(bool(good), f"refill {number} at FE_START {refill[0]}: stream resumes with entry latency "
                                f"{latency}, flush slots {good[:1]}..{good[-1:]}")
        if not good:
            return finish(tally)
        flushes.append(good[0])

    # Whole run with the chosen placement
    placed, result = evaluate(run, pins, latency, flushes, total, agc_start)
    trk, snap = stream_errors(run, result, total)
    tally.check(trk is None, f"tracking stream, {run.tracking[0].size} samples, bit for bit"
                + ("" if trk is None else f", first difference at n = {trk}"))
    tally.check(snap is None, f"snapshot stream, {run.snapshot[0].size} samples, bit for bit"
                + ("" if snap is None else f", first difference at m = {snap}"))
    errors = count_errors(run, placed, result, total + COUNT_LAG_MAX)
    tally.check(not errors, f"{len(run.counts)} counter reads" + "".join("\n  " + text for text in errors))
    errors = agc_errors(run, result)
    tally.check(not errors, f"{len(run.agc)} AGC window reads" + "".join("\n  " + text for text in errors))
    blanked = int((result.blanked & ~result.gap).sum())
    config = run.config(agc_start)
    if config.blank_enable and config.mode_2bit and config.blank_threshold:
        tally.check(blanked > 0, f"blanking exercised, {blanked} slots blanked")
    print(f"slots {total}, gaps {int((~samples.values(placed)[2]).sum())}, blanked {blanked}, "
          f"AGC windows {len(result.agc)}")
    return finish(tally)


def finish(tally):
    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed or not tally.passed else 0


if __name__ == "__main__":
    sys.exit(main())
