#!/usr/bin/env python3
# ==============================================================================
# sleep_fast_case.py : checks of the wakes with nothing to propagate
# ==============================================================================

import argparse
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "tb", "top"))

import sleep_case  # noqa: E402
from mnm_model import sleep  # noqa: E402

CORE_PER_SLOT = sleep.CORE_PER_SLOT
MASK32 = (1 << 32) - 1
RXTIME_MASK = sleep.RXTIME_MASK

STATE_AWAKE = 0
STATE_WAKE_TIME = 7
STATE_PROPAGATE = 8
STATE_RESUME = 9
TIME_UNKNOWN = 1 << 8
NOMINAL = 1 << 9

EVENT = 0x06
SKIPPED = 3

# A read returns the value of its access cycle, which is the cycle before
# the one logged with it.
READ_LATENCY = 1

# The SoC model stops the clock at the tick after the AON domain takes the
# sleep, two or three ticks after the note, and restarts it at the tick
# after core_clk_req rises again. Steps a and b are the next two ticks, so
# E is M + 6 or M + 7.
TICKS_AFTER_SLEEP = (6, 7)


# ------------------------------------------------------------------------------
# Log
# ------------------------------------------------------------------------------

def wake_spans(log):
    """The log lines of each wake, from its request to the next request."""
    spans = []
    for kind, values in log:
        if kind == "request":
            spans.append({"request": values})
        elif spans and kind != "record":
            spans[-1].setdefault(kind, []).append(values)
    return spans


def skipped_records(tally, log):
    out = []
    for words in sleep_case.of_kind(log, "record"):
        is_skipped = (words[0] & 0xFF) == EVENT and (words[1] & 0xFF) == SKIPPED
        tally.check(is_skipped, "only SKIPPED records with no channel, epoch or pulse",
                    f"record {' '.join(f'{word:08x}' for word in words)}")
        if is_skipped:
            out.append(words)
    return out


# ------------------------------------------------------------------------------
# Receiver time
# ------------------------------------------------------------------------------

def strobes_between(first, last, anchor):
    """Slot strobes in the cycles after first up to last, with one in cycle
    anchor and one every five cycles."""
    return (last - anchor) // CORE_PER_SLOT - (first - anchor) // CORE_PER_SLOT


def expected_time(cycle, note_cycle, t0, jump_cycle, t1):
    """Receiver time in a cycle: t0 at the note, running on through the
    stop of the clock, and t1 from the first slot strobe that carries it."""
    if cycle >= jump_cycle:
        return (t1 + (cycle - jump_cycle) // CORE_PER_SLOT) & RXTIME_MASK
    return (t0 + strobes_between(note_cycle, cycle, jump_cycle)) & RXTIME_MASK


def check_wake(tally, index, span, record):
    _, ticks, cal_value, cal_log = span["request"][:4]
    notes = span.get("note", [])
    sets = span.get("set", [])
    jumps = span.get("jump", [])
    reads = span.get("read", [])
    phase = span.get("phase", [[index, 0, -1, 0]])[0]
    regs = span.get("regs", [])
    ok = tally.check(len(notes) == 1 and len(sets) == 1 and len(jumps) == 1 and len(regs) == 1,
                     f"wake {index}: one note, set, jump and register read",
                     f"{len(notes)} notes, {len(sets)} sets, {len(jumps)} jumps, {len(regs)} reads")
    if not ok or record is None:
        return None
    note_cycle, t0_note = notes[0][:2]
    set_cycle, delta_set = sets[0][:2]
    jump_cycle, before_jump, at_jump = jumps[0][:3]
    _, count, elapsed, resume, wake_t1, _, _, _ = regs[0][:8]

    # t0, t1 and R from the model
    t0 = record[5] | (record[6] & 0xFFFF) << 32
    t1 = sleep.wake_time(t0, elapsed, cal_value, cal_log)
    tally.check(t0 == t0_note, f"wake {index}: SKIPPED t0 against the note", f"record {t0} note {t0_note}")
    tally.check(ticks + TICKS_AFTER_SLEEP[0] <= elapsed <= ticks + TICKS_AFTER_SLEEP[1],
                f"wake {index}: SLEEP_ELAPSED", f"{elapsed} after SLEEP_TICKS {ticks}")
    tally.check(wake_t1 == t1, f"wake {index}: WAKE_T1", f"seen {wake_t1} want {t1}")
    record_t1 = record[2] | (record[3] & 0xFFFF) << 32
    tally.check(record_t1 == t1, f"wake {index}: SKIPPED t1", f"seen {record_t1} want {t1}")
    tally.check(record[4] == 0 and (record[1] >> 8) & 1 == 0, f"wake {index}: SKIPPED counts and LOST",
                f"word 4 {record[4]:08x}, word 1 {record[1]:08x}")
    tally.check(delta_set == (t1 - t0) & RXTIME_MASK, f"wake {index}: elapsed slots at the set",
                f"seen {delta_set} want {t1 - t0}")

    # First slot strobe at least two cycles after the set
    tally.check(2 <= jump_cycle - set_cycle < 2 + CORE_PER_SLOT, f"wake {index}: slot strobe of t1",
                f"{jump_cycle - set_cycle} cycles after the set")
    tally.check(at_jump == t1, f"wake {index}: receiver time at the strobe of t1", f"seen {at_jump} want {t1}")
    want_before = expected_time(jump_cycle - CORE_PER_SLOT, note_cycle, t0, jump_cycle, t1)
    tally.check(before_jump == want_before, f"wake {index}: receiver time at the strobe before t1",
                f"seen {before_jump} want {want_before}, t0 {t0} at cycle {note_cycle}")
    running = expected_time(set_cycle + 1, note_cycle, t0, jump_cycle, t1)
    base = t1 if t1 > running else running
    tally.check(resume == sleep.resume_block(base) & MASK32, f"wake {index}: SLEEP_RESUME",
                f"seen {resume} want {sleep.resume_block(base)}")
    tally.check(phase[2] == (set_cycle - jump_cycle) % CORE_PER_SLOT, f"wake {index}: divider phase of the set",
                f"probe {phase[2]}, {jump_cycle - set_cycle} cycles to the strobe of t1")

    # Register samples
    states = []
    for status_cycle, status, time_cycle, seen in reads:
        cycle = time_cycle - READ_LATENCY
        want = expected_time(cycle, note_cycle, t0, jump_cycle, t1)
        tally.check(seen == want, f"wake {index}: RXTIME at cycle {cycle}",
                    f"seen {seen} want {want} (set at {set_cycle}, t1 at {jump_cycle})")
        cycle = status_cycle - READ_LATENCY
        state = status & 0xF
        tally.check(status & (TIME_UNKNOWN | NOMINAL) == 0, f"wake {index}: SLEEP_STATUS at cycle {cycle}",
                    f"0x{status:08x}")
        if cycle <= set_cycle:
            tally.check(state <= STATE_WAKE_TIME, f"wake {index}: state up to the set", f"{state} at cycle {cycle}")
        else:
            tally.check(state >= STATE_PROPAGATE or state == STATE_AWAKE, f"wake {index}: state after the set",
                        f"{state} at cycle {cycle}")
        if not states or states[-1] != state:
            states.append(state)
    sequence = list(states)
    while sequence and sequence[-1] == STATE_AWAKE:
        sequence.pop()
    tally.check(sequence == sorted(sequence) and STATE_AWAKE not in sequence, f"wake {index}: states in order",
                f"{states}")
    tally.check(STATE_WAKE_TIME in states and STATE_RESUME in states, f"wake {index}: WAKE_TIME and RESUME read",
                f"{states}")
    in_wake = [read for read in reads if jump_cycle <= read[2] - READ_LATENCY and read[1] & 0xF != STATE_AWAKE]
    tally.check(len(in_wake) > 0, f"wake {index}: receiver time read after t1 before AWAKE")

    print(f"figure: wake {index}: M {ticks}, E {elapsed}, t0 {t0}, t1 {t1}, R {resume}, set in phase {phase[2]}, "
          f"t1 {jump_cycle - set_cycle} cycles after the set, {len(reads)} reads")
    return phase[2]


def check(args):
    tally = sleep_case.Tally()
    log = sleep_case.read_log(os.path.join(args.dir, "sleep.log"))
    spans = wake_spans(log)
    records = skipped_records(tally, log)
    tally.check(len(spans) > 0, "wakes logged")
    tally.check(len(records) == len(spans), "one SKIPPED record per wake", f"{len(records)} in {len(spans)} wakes")
    phases = []
    for index, span in enumerate(spans):
        phase = check_wake(tally, index, span, records[index] if index < len(records) else None)
        if phase is not None:
            phases.append(phase)

    # Coverage of the slot divider at the set
    counts = [phases.count(phase) for phase in range(CORE_PER_SLOT)]
    print(f"figure: sets per divider phase 0 to 4: {counts}")
    tally.check(all(counts), "a set in every divider phase", f"{counts}")
    tally.check(counts[CORE_PER_SLOT - 1] >= 2, "sets in the last cycle before a slot strobe", f"{counts}")
    return tally.done()


def main(argv=None):
    parser = argparse.ArgumentParser(prog="sleep_fast_case.py")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("check")
    command.add_argument("--dir", required=True)
    command.set_defaults(handler=check)
    args = parser.parse_args(argv)
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
