#!/usr/bin/env python3
# ==============================================================================
# sleep_pps_case.py : checks of the PPS move at wake
# ==============================================================================

import argparse
import os
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "tb", "top"))

import sleep_case  # noqa: E402
from mnm_model import records, sleep  # noqa: E402

CORE_PER_SLOT = sleep.CORE_PER_SLOT
MASK32 = sleep.MASK32
REGISTER_NAMES = {sleep.PPS_TIME_LO: "PPS_TIME_LO", sleep.PPS_TIME_HI: "PPS_TIME_HI", sleep.PPS_PERIOD: "PPS_PERIOD",
                  sleep.PPS_CTRL: "PPS_CTRL"}

# A pulse rising this close to the end of the log may or may not be in it.
END_MARGIN = 8

# Writes logged against a wake: from its note to this many cycles after its set
WAKE_SPAN = 1000


# ------------------------------------------------------------------------------
# Sleeps
# ------------------------------------------------------------------------------

def wakes_from_log(tally, log):
    """Each sleep with t1 and R from the model, its strobes and registers."""
    notes = sleep_case.of_kind(log, "note")
    sets = sleep_case.of_kind(log, "set")
    starts = sleep_case.of_kind(log, "start")
    jumps = sleep_case.of_kind(log, "jump")
    woken = sleep_case.of_kind(log, "woken")
    count = len(woken)
    tally.check(count > 0 and len(notes) == len(sets) == len(starts) == len(jumps) == count,
                "one note, set, start, jump and register read per sleep",
                f"{len(notes)} notes, {len(sets)} sets, {len(starts)} starts, {len(jumps)} jumps, {count} reads")
    out = []
    for index in range(min(count, len(notes), len(sets), len(starts), len(jumps))):
        note_cycle, t0 = notes[index][:2]
        set_cycle, delta = sets[index][:2]
        jump_cycle, before, at_jump = jumps[index][:3]
        sleeps_seen, ticks, resume, wake_t1, skips = woken[index][:5]
        span = sleep.Sleep(stop_block=0, t0=t0, ticks=ticks)
        t1 = span.t1
        tally.check(sleeps_seen == index + 1, f"wake {index}: SLEEP_COUNT", f"seen {sleeps_seen}")
        tally.check(delta == t1 - t0, f"wake {index}: elapsed slots at the set", f"seen {delta} want {t1 - t0}")
        tally.check(wake_t1 == t1, f"wake {index}: WAKE_T1", f"seen {wake_t1} want {t1}")
        tally.check(at_jump == t1 and 2 <= jump_cycle - set_cycle < 2 + CORE_PER_SLOT,
                    f"wake {index}: receiver time t1 from the first slot strobe two cycles after the set",
                    f"{at_jump} in cycle {jump_cycle}, set in cycle {set_cycle}, t1 {t1}")
        tally.check(resume == span.resume_block & MASK32 and starts[index][1] == span.resume_block,
                    f"wake {index}: resume block", f"SLEEP_RESUME {resume}, start {starts[index][1]}, "
                    f"want {span.resume_block}")
        out.append({"span": span, "note": note_cycle, "set": set_cycle, "jump": (jump_cycle, at_jump),
                    "before": (jump_cycle - CORE_PER_SLOT, before), "skips": skips})
    return out


# ------------------------------------------------------------------------------
# Checks
# ------------------------------------------------------------------------------

def check_pulses(tally, log, run, end):
    """Every rise by slot and cycle, and every fall that no note cut short."""
    rises = [(values[1], values[0]) for values in sleep_case.of_kind(log, "pps")]
    falls = [values[0] for values in sleep_case.of_kind(log, "ppsfall")]
    want = [pulse for pulse in run.pulses if pulse.rise <= end - END_MARGIN]
    have = [rise for rise in rises if rise[1] <= end - END_MARGIN]
    sleep_case.trk_case.compare_lists(tally, "pps rises (slot, cycle)", have, [(pulse.slot, pulse.rise)
                                                                                for pulse in want])
    # Falls of the pulses whose rise was seen where expected
    seen_rises = {cycle for _, cycle in have}
    for pulse in want:
        if pulse.fall is None or pulse.fall > end - END_MARGIN or pulse.rise not in seen_rises:
            continue
        seen = next((cycle for cycle in falls if cycle > pulse.rise), None)
        tally.check(seen == pulse.fall, f"pps fall of the pulse at slot {pulse.slot}",
                    f"seen in cycle {seen}, want {pulse.fall}")
    return have


def check_records(tally, log, wakes, run):
    """One SKIPPED record per wake with the count of its move, SKIP_COUNT
    equal to its word 4, and no other record."""
    got = [records.Record(list(values[:8])) for values in sleep_case.of_kind(log, "record")]
    skipped = [record for record in got
               if record.type == records.EVENT and records.decode_event(record)["code"] == records.EVENT_SKIPPED]
    tally.check(len(skipped) == len(got), "only SKIPPED records in the ring", f"{len(got) - len(skipped)} others")
    tally.check(len(skipped) == len(wakes), f"{len(skipped)} SKIPPED records for {len(wakes)} wakes")
    for index, (record, wake) in enumerate(zip(skipped, wakes)):
        allowed = sorted(run.moves[index].skipped)
        wants = [sleep.skipped_record(wake["span"], 0, count).without_seq() for count in allowed]
        tally.check(record.without_seq() in wants, f"wake {index}: SKIPPED record",
                    f"seen {[f'{word:08x}' for word in record.without_seq()]}, pulses skipped one of {allowed}")
        tally.check(wake["skips"] == record.words[4], f"wake {index}: SKIP_COUNT",
                    f"0x{wake['skips']:08x}, record word 4 0x{record.words[4]:08x}")


def check(args):
    tally = sleep_case.Tally()
    log = sleep_case.read_log(os.path.join(args.dir, "sleep.log"))
    tally.check(bool(log), "sleep log written")
    ends = sleep_case.of_kind(log, "end")
    if not tally.check(len(ends) == 1, "end of the run logged"):
        return tally.done()
    end = ends[0][0]
    wakes = wakes_from_log(tally, log)
    if not wakes:
        return tally.done()

    writes = []
    for access, address, value, refused in sleep_case.of_kind(log, "ppsw"):
        tally.check(not refused, f"{REGISTER_NAMES.get(address, address)} write in cycle {access} accepted")
        writes.append(sleep.PpsWrite(access, address, value))
    clock = sleep.SlotClock(wakes[0]["before"], [wake["jump"] for wake in wakes])
    marks = [sleep.PpsWake(note_cycle=wake["note"], set_cycle=wake["set"], resume_block=wake["span"].resume_block)
             for wake in wakes]
    run = sleep.pps_run(writes, marks, clock, end)
    for text in run.undecided:
        tally.check(False, "case decided by the rules", text)

    have = check_pulses(tally, log, run, end)
    check_records(tally, log, wakes, run)

    # Writes against each set, and the move they gave
    straddled = False
    for index, (wake, move) in enumerate(zip(wakes, run.moves)):
        near = [(write.cycle - wake["set"], REGISTER_NAMES[write.address], write.value) for write in writes
                if wake["note"] < write.cycle <= wake["set"] + WAKE_SPAN]
        offsets = [offset for offset, name, _ in near if name == "PPS_PERIOD"]
        straddled |= any(-2 <= offset <= 1 for offset in offsets) and any(2 <= offset <= 4 for offset in offsets)
        seen = next((slot for slot, cycle in have if cycle > wake["set"]), None)
        span = wake["span"]
        print(f"figure: wake {index}: t0 {span.t0}, t1 {span.t1}, T_R {256 * span.resume_block}, Q {move.due}, "
              f"P {move.period}, moved to {move.moved}, skipped {sorted(move.skipped)}, first rise after the set at "
              f"slot {seen}, writes {', '.join(f'{name} {value} at {offset:+d}' for offset, name, value in near)}")
    if args.test in ("top_sleep_pps_shorter", "top_sleep_pps_longer"):
        tally.check(straddled, "PPS_PERIOD written in the cycle after the set strobe or before it and again 2 to 4 "
                    "cycles after it in one wake")
    print(f"figure: {len(have)} pulses compared over {len(wakes)} wakes")
    return tally.done()


def main(argv=None):
    parser = argparse.ArgumentParser(prog="sleep_pps_case.py")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("check")
    command.add_argument("--dir", required=True)
    command.add_argument("--test", default="")
    command.set_defaults(handler=check)
    args = parser.parse_args(argv)
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
