#!/usr/bin/env python3
# ==============================================================================
# meas_sleep_case.py : epochs across sleep with MEAS_CTRL writes
# ==============================================================================

import argparse
import itertools
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "tb", "top"))

import sleep_case  # noqa: E402
from mnm_model import records, sky, trk  # noqa: E402

SLOTS_PER_MS = 16368
SLOTS_PER_BLOCK = 256
CORE_PER_SLOT = 5
GUARD_SLOTS = 512

# Reports of a block come 64 (k + 1) to 64 (k + 1) + 96 cycles after its
# mask strobe, which is 2 to 10 cycles after the strobe of its last slot.
# An epoch is taken as complete a few cycles after its last report, and a
# clear between the two bounds may find it either way.
REPORT_FIRST = 2
REPORT_SPAN = 96 + 10
TAKE_CYCLES = 16

# The epoch move at the set ends at most this many cycles after the set
# strobe, and a clear that takes effect before its end leaves no epoch
# counted as skipped
MOVE_CYCLES = 82


# ------------------------------------------------------------------------------
# Expected epochs
# ------------------------------------------------------------------------------

def ceil_div(a, b):
    return -(-a // b)


class Window:
    """Slots after the strobe of a latch block's last slot, as seen in the
    cycle after a clear's access cycle, that decide the epoch at the clear."""

    def __init__(self, channels):
        last_place = ceil_div(channels, 2)
        earliest = 64 * last_place + REPORT_FIRST
        latest = 64 * last_place + REPORT_SPAN + TAKE_CYCLES
        # The access cycle lies up to 4 cycles after the strobe of its slot.
        self.cancel = (earliest - CORE_PER_SLOT) // CORE_PER_SLOT
        self.complete = ceil_div(latest, CORE_PER_SLOT) + 1

    def outcome(self, epoch, seen):
        end = SLOTS_PER_BLOCK * (epoch // SLOTS_PER_BLOCK) + SLOTS_PER_BLOCK - 1
        if seen <= end + self.cancel:
            return "cancel"
        if seen >= end + self.complete:
            return "complete"
        return "free"


def sleep_marks(log):
    """Note, set and resume cycles of each sleep, in order."""
    notes = sleep_case.of_kind(log, "note")
    sets = sleep_case.of_kind(log, "set")
    resumes = sleep_case.of_kind(log, "resume")
    marks = []
    for index, note in enumerate(notes):
        marks.append({"note": note[0],
                      "set": sets[index][0] if index < len(sets) else None,
                      "resume": resumes[index][0] if index < len(resumes) else None})
    return marks


def plan_epochs(tally, writes, sleeps, marks, channels, last_slot):
    """Epochs written, epochs whose outcome is free, and per sleep the
    skipped count, from the MEAS_CTRL writes and the sleeps."""
    window = Window(channels)
    # A write is logged in its ready cycle and acts in its access cycle.
    events = [(write[0] - 1, 1, "write", write) for write in writes]
    for index, mark in enumerate(marks):
        events.append((mark["note"], 0, "note", index))
        if mark["set"] is not None:
            events.append((mark["set"], 0, "set", index))
        if mark["resume"] is not None:
            events.append((mark["resume"], 0, "resume", index))
    events.sort(key=lambda event: event[:2])

    enabled = False
    period = 0
    armed = None
    written = []
    free = []
    notes = []
    skipped = [{0} for _ in sleeps]
    last_set = None
    upcoming = 0
    phase = "awake"

    def stop_block():
        return sleeps[upcoming].stop_block if upcoming < len(sleeps) else None

    def flush(seen):
        """Write every epoch sure to be complete by receiver time seen."""
        nonlocal armed
        stop = stop_block()
        while enabled and armed is not None and armed <= last_slot:
            block = armed // SLOTS_PER_BLOCK
            if stop is not None and block >= stop:
                return
            if window.outcome(armed, seen) != "complete":
                return
            written.append(armed)
            armed += period

    for cycle, _, kind, value in events:
        if kind == "note":
            # Entry completes every epoch whose latch block is before S.
            stop = sleeps[value].stop_block
            while enabled and armed is not None and armed // SLOTS_PER_BLOCK < stop:
                written.append(armed)
                armed += period
            phase = "asleep"
        elif kind == "set":
            span = sleeps[value]
            start = SLOTS_PER_BLOCK * span.resume_block
            if enabled and armed is not None and armed < start:
                steps = ceil_div(start - armed, period)
                skipped[value] = {steps}
                armed += steps * period
            last_set = (cycle, value)
            upcoming = value + 1
            phase = "propagate"
        elif kind == "resume":
            phase = "awake"
        else:
            _, seen, word, refused = value
            want_en = word & 1
            want_period = word >> 16
            expect_refusal = want_period == 0 or (want_en and enabled)
            tally.check(bool(refused) == bool(expect_refusal), f"MEAS_CTRL 0x{word:08x} in cycle {cycle}",
                        f"{'refused' if refused else 'accepted'} with MEAS_EN {int(enabled)}")
            if refused:
                continue
            if phase == "awake" or phase == "propagate":
                flush(seen - 1)
            if want_en:
                enabled = True
                period = want_period * SLOTS_PER_MS
                earliest = seen + GUARD_SLOTS
                if phase in ("propagate", "awake") and upcoming > 0:
                    # Set after the set strobe: not before the resume block
                    earliest = max(earliest, SLOTS_PER_BLOCK * sleeps[upcoming - 1].resume_block)
                armed = ceil_div(earliest, period) * period
                continue
            if last_set is not None and cycle + 1 - last_set[0] <= MOVE_CYCLES:
                skipped[last_set[1]] = skipped[last_set[1]] | {0}
            if enabled and armed is not None:
                stop = stop_block()
                if phase == "asleep" or (stop is not None and armed // SLOTS_PER_BLOCK >= stop):
                    outcome = "cancel"
                else:
                    outcome = window.outcome(armed, seen)
                if outcome == "complete":
                    written.append(armed)
                elif outcome == "free":
                    free.append(armed)
            enabled = False
            armed = None

    if enabled:
        notes.append("MEAS_EN still set at the end of the run")
    return written, free, skipped, notes


# ------------------------------------------------------------------------------
# Ring records
# ------------------------------------------------------------------------------

def ring_epochs(tally, got):
    """The MEAS_HDR and MEAS records as epochs, each checked to be whole."""
    epochs = []
    open_epoch = None
    for record in got:
        if record.type == records.MEAS_HDR:
            if open_epoch is not None:
                tally.check(not open_epoch["missing"], f"epoch at slot {open_epoch['slot']} whole",
                            f"MEAS of channels {open_epoch['missing']} not written")
            value = records.decode_meas_hdr(record)
            mask = value["channels"]
            open_epoch = {"slot": value["latch_time"], "count": value["epoch_count"], "mask": mask,
                          "missing": [channel for channel in range(24) if mask >> channel & 1]}
            epochs.append(open_epoch)
        elif record.type == records.MEAS:
            value = records.decode_meas(record)
            if not tally.check(open_epoch is not None, "MEAS record after a MEAS_HDR"):
                continue
            expected = open_epoch["missing"][0] if open_epoch["missing"] else None
            tally.check(value["channel"] == expected and value["epoch_count"] == open_epoch["count"] & 0xFFFF,
                        f"MEAS record of the epoch at slot {open_epoch['slot']}",
                        f"channel {value['channel']} epoch count {value['epoch_count']}, expected channel {expected} "
                        f"epoch count {open_epoch['count']}")
            if value["channel"] in open_epoch["missing"]:
                open_epoch["missing"].remove(value["channel"])
    if open_epoch is not None:
        tally.check(not open_epoch["missing"], f"epoch at slot {open_epoch['slot']} whole",
                    f"MEAS of channels {open_epoch['missing']} not written")
    for index, epoch in enumerate(epochs):
        tally.check(epoch["count"] == index, f"epoch count of the MEAS_HDR at slot {epoch['slot']}",
                    f"seen {epoch['count']} want {index}")
    return epochs


def check_skipped(tally, got, skipped):
    """Skipped counts per wake, each the one seen where it is allowed."""
    events = [record for record in got if record.type == records.EVENT
              and records.decode_event(record)["code"] == records.EVENT_SKIPPED]
    tally.check(len(events) == len(skipped), f"{len(events)} SKIPPED records for {len(skipped)} wakes")
    chosen = [max(counts) for counts in skipped]
    for index, (record, counts) in enumerate(zip(events, skipped)):
        seen = record.words[4] & 0xFFFF
        if tally.check(seen in counts, f"wake {index}: epochs skipped", f"seen {seen} want one of {sorted(counts)}"):
            chosen[index] = seen
    return chosen


# ------------------------------------------------------------------------------
# Check
# ------------------------------------------------------------------------------

def epoch_plan(tally, run_dir, settings, log, sleeps):
    """The epochs of the MEAS_CTRL writes in the log, with the outcome of
    each free epoch taken from the ring where it is one of those allowed."""
    writes = sleep_case.of_kind(log, "measw")
    tally.check(bool(writes), "MEAS_CTRL writes logged")
    commits = trk_case_rows(run_dir)
    channels = len({row[1] for row in commits if row[2] == trk.FULL})
    last_slot = settings["horizon"] * SLOTS_PER_BLOCK
    written, free, skipped, notes = plan_epochs(tally, writes, sleeps, sleep_marks(log), channels, last_slot)
    for text in notes:
        print(f"trk_case: {text}")

    ring_path = os.path.join(run_dir, "ring.hex")
    got = records.read_hex(ring_path) if os.path.exists(ring_path) else []
    seen = ring_epochs(tally, got)
    slots = [epoch["slot"] for epoch in seen]
    choices = [sorted(written + [slot for slot, take in zip(free, takes) if take])
               for takes in itertools.product((False, True), repeat=len(free))]
    match = next((choice for choice in choices if choice == slots), None)
    tally.check(match is not None, "MEAS_HDR latch slots", f"seen {slots} want {written} with any of {free}")
    kept = match if match is not None else sorted(written)
    tally.check(all(slot <= last_slot for slot in kept), "every epoch inside the compared span")
    counts = sleep_case.of_kind(log, "meascount")
    if tally.check(len(counts) == 1, "MEAS_COUNT read at the end"):
        tally.check(counts[0][0] == len(seen), "MEAS_COUNT", f"seen {counts[0][0]}, {len(seen)} epochs written")
    skipped = check_skipped(tally, got, skipped)
    tally.note(f"{len(kept)} epochs written, {len(free)} free at a clear, skipped per wake {skipped}")
    return kept, kept, skipped


def trk_case_rows(run_dir):
    return sleep_case.trk_case.read_rows(os.path.join(run_dir, "commits.log"))


def check(args):
    sleep_case.epoch_plan = epoch_plan
    return sleep_case.check(args)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="meas_sleep_case.py")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("check")
    command.add_argument("--dir", required=True)
    command.set_defaults(handler=check)
    args = parser.parse_args(argv)
    sky.tune_allocator()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
