#!/usr/bin/env python3
# ==============================================================================
# trk_path_case.py : closed-loop tracking stimulus and checks from the model
# ==============================================================================

import argparse
import dataclasses
import itertools
import json
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "tb", "trkeng"))

import trk_case  # noqa: E402
from mnm_model import hwloop, sky, trk  # noqa: E402

BLOCK = trk.BLOCK
SLOTS_PER_BLOCK = 256
SLOTS_PER_MS = sky.SLOTS_PER_MS
MASK32 = trk.MASK32
NUM_CHANNELS = trk.NUM_CHANNELS
UPDATE_DELAY = 10
LATCH_SPACING = 6
DRAIN_BLOCKS = 12
LATCH_HOLD_BLOCKS = 3

# A commit at slot offset s of its block is seen 5s + 1 cycles after the
# first slot of the block, and the model takes it within WRITE_MARGIN cycles
# of that on either side.
SLOT_CYCLES = 5
BLOCK_CYCLES = SLOT_CYCLES * SLOTS_PER_BLOCK
WRITE_MARGIN = 8
MAX_ALTERNATIVES = 64

# Loop registers by name, with their offsets and reset values
REGISTERS = hwloop.LOOP_REGISTERS

MODE_REACQ = 4

ACC_KEYS = ("p_i", "p_q", "e_i", "e_q", "l_i", "l_q", "ve_i", "ve_q", "vl_i", "vl_q")
RECORD_NAMES = {0x01: "DUMP", 0x02: "DISC", 0x06: "EVENT", 0x07: "BITS"}


# ------------------------------------------------------------------------------
# Case
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class HostCommit:
    """A host commit at the block where it is meant to take effect."""
    block: int
    channel: int
    kind: int
    slot: int
    program: trk.Program = None
    reacq: bool = False
    carr_freq: int = 0
    code_rate: int = 0
    window: str = None
    cycle: int = None

    def write(self):
        """Earliest and latest core cycle of the write, from the strobe of
        slot 0. A commit with its own cycle is written in exactly that one."""
        if self.cycle is not None:
            return self.cycle, self.cycle
        seen = SLOT_CYCLES * self.slot + 1
        return seen - WRITE_MARGIN, seen + WRITE_MARGIN

    def mode(self):
        if self.program is None:
            return 0
        return self.program.mode() | (MODE_REACQ if self.reacq else 0)

    def row(self):
        if self.kind == trk.FULL:
            registers = trk_case.register_row(self.program)
            registers[7] = self.mode()
            return registers
        if self.kind == trk.RATE:
            return [0, 0, 0, self.code_rate, 0, self.carr_freq, 0, 0]
        return [0] * 8


def register_values(entries):
    values = {name: reset for name, (_, reset) in REGISTERS.items()}
    for kind, fields in entries:
        if kind != "reg":
            continue
        for name, value in fields.items():
            if name not in REGISTERS:
                raise ValueError(f"unknown loop register {name}")
            values[name] = int(value) & MASK32
    return values


def removal_block(entries):
    spec = trk_case.first(entries, "remove")
    return None if spec is None else int(spec["block"])


def case_stream(entries, needed, time_start):
    """Tracking stream of the sky, with the removed satellites gone from the
    stated block on. Both skies share one seed, so their noise is the same."""
    made = trk_case.sky_from_case(entries)
    _, tracking = trk_case.tracking_stream(made, time_start)
    spec = trk_case.first(entries, "remove")
    if spec is not None:
        gone = {int(index) for index in str(spec["sats"]).split(",")}
        kept = [sat for index, sat in enumerate(made.satellites) if index not in gone]
        quiet = sky.Sky(seed=made.seed, slots=made.slots, satellites=kept, bits=made.bits)
        _, silent = trk_case.tracking_stream(quiet, time_start)
        start = int(spec["block"]) * BLOCK
        tracking = np.concatenate([tracking[:start], silent[start:]])
    if tracking.size < needed:
        raise ValueError(f"stream holds {tracking.size} samples, {needed} needed")
    return made, tracking[:needed]


RECORD_TYPES = {"loss": 0x06, "bits": 0x07}


def record_dump(stream, commits, horizon, config, channel, values):
    """Block of the dump that makes record number index (from 0) of the
    type at_record since the channel's last FULL commit, from the commits
    planned before it, looked for up to within blocks after the last of
    them."""
    kind = RECORD_TYPES[str(values["at_record"])]
    index = int(values.get("index", 0))
    start = max(commit.block for commit in commits if commit.channel == channel and commit.kind == trk.FULL)
    last = max(commit.block for commit in commits) + int(values.get("within", 400))
    found = []
    for result in closed_loop(stream, commits, min(horizon, last), config).results:
        if result.channel == channel and result.block >= start and \
                any(words[0] & 0xFF == kind for _, words in result.records):
            found.append(result.block)
    if len(found) <= index:
        raise ValueError(f"channel {channel} makes {len(found)} records of type {values['at_record']} "
                         f"after block {start}")
    return found[index]


def plan_commits(entries, made, stream, time_start, config, rng, horizon):
    """Host commits in issue order. A commit placed against a dump
    (at_dump) is put in the block after that dump's epoch, found by running
    the closed loop over the commits planned before it. at_record places
    it against the dump that makes a record."""
    commits = []
    for kind, values in entries:
        if kind == "auto":
            channels = trk_case.channel_list(values["channels"])
            positions = [int(p) for p in str(values.get("epoch_positions", "0")).split(",")]
            target = int(values["epoch_block"]) if "epoch_block" in values else None
            step = int(values.get("step", 2))
            for index, channel in enumerate(channels):
                block = int(values["block"]) + index * step
                line = dict(values)
                line.pop("channels")
                if "sats" in values:
                    line["sat"] = index % int(values["sats"])
                if target is not None:
                    line["epoch_position"] = positions[index % len(positions)]
                    line["epoch_blocks"] = target - block
                commits.append(full_commit(line, channel, block, made, time_start, rng))
            continue
        if kind == "sweep":
            commits.extend(sweep_commits(values, made, time_start, rng))
            continue
        if kind not in ("full", "rate", "disable"):
            continue
        channel = int(values["ch"])
        anchor = None
        if "at_dump" in values:
            dumps = closed_loop(stream, commits, int(values["at_dump"]) + 200, config).dumps
            after = [dump for dump in dumps if dump["channel"] == channel and dump["block"] >= int(values["at_dump"])]
            if not after:
                raise ValueError(f"channel {channel} has no dump after block {values['at_dump']}")
            block = after[0]["block"] + int(values.get("delta", 1))
        elif "at_record" in values:
            anchor = record_dump(stream, commits, horizon, config, channel, values)
            block = anchor + int(values.get("delta", 1))
        else:
            block = int(values["block"])
        if kind == "full":
            commits.append(full_commit(values, channel, block, made, time_start, rng))
        elif kind == "rate":
            freq, rate = trk_case.rate_words(values, made, values.get("sat"), block, time_start)
            commits.append(HostCommit(block=block, channel=channel, kind=trk.RATE, slot=commit_slot(values, block, rng),
                                      carr_freq=freq, code_rate=rate))
        elif values.get("at") in WINDOW_ENDS:
            if anchor is None:
                raise ValueError(f"DISABLE of channel {channel} at {values['at']} needs at_record")
            offset = window_slot(stream, commits, horizon, config, channel, anchor, block, values["at"])
            if not 0 <= offset < SLOTS_PER_BLOCK:
                raise ValueError(f"DISABLE of channel {channel} for block {block}: offset {offset} of "
                                 f"{values['at']} lies outside the block")
            commits.append(HostCommit(block=block, channel=channel, kind=trk.DISABLE,
                                      slot=block * SLOTS_PER_BLOCK + offset, window=values["at"]))
        else:
            commits.append(HostCommit(block=block, channel=channel, kind=trk.DISABLE,
                                      slot=commit_slot(values, block, rng)))

    # The write of a DISABLE is timed only when the commit before it is
    # done by then
    for commit in commits:
        earlier = [other.block for other in commits if other.slot < commit.slot]
        if commit.kind == trk.DISABLE and earlier and max(earlier) > commit.block - 2:
            raise ValueError(f"DISABLE of channel {commit.channel} for block {commit.block} follows a commit for "
                             f"block {max(earlier)}")
    return commits


WINDOW_ENDS = ("window_before", "window_start", "window_end", "window_past")
WINDOW_OPEN = ("window_start", "window_end")

# Sweep pairs: a DISABLE every SWEEP_SPACING blocks, the FULL commits of
# later pairs two blocks after each, and a free block before every DISABLE
# so that its write is not held by the commit before it.
SWEEP_SPACING = 4
SWEEP_FULL_AFTER = 2
CODE_PERIOD_SAMPLES = 4092


def sweep_commits(values, made, time_start, rng):
    """FULL and DISABLE pairs with the DISABLE written at every cycle offset
    of offsets (start:stop or start:stop:step, from the strobe of slot 0 of
    its block), highest first. The FULL places the channel's first epoch so that its first dump,
    at the next epoch, falls delta blocks before the DISABLE, at a position
    that moves by 13 samples from pair to pair."""
    channels = trk_case.channel_list(values["channels"])
    start, stop, *step = (int(value) for value in str(values["offsets"]).split(":"))
    deltas = [int(delta) for delta in str(values.get("delta", "1")).split(",")]
    first = int(values["first"])
    lead = -(-(CODE_PERIOD_SAMPLES // BLOCK + 3 + max(deltas) + SWEEP_FULL_AFTER) // SWEEP_SPACING) * SWEEP_SPACING
    if len(channels) * SWEEP_SPACING <= lead:
        raise ValueError(f"a sweep with delta up to {max(deltas)} needs more than {lead // SWEEP_SPACING} channels")
    if first + SWEEP_FULL_AFTER - lead < 1:
        raise ValueError(f"sweep starts at block {first}, its first FULL would be before block 1")
    out = []
    for index, offset in enumerate(reversed(range(start, stop, step[0] if step else 1))):
        channel = channels[index % len(channels)]
        block = first + SWEEP_SPACING * index
        dump = (block - deltas[index % len(deltas)]) * BLOCK + (13 * index + 5) % BLOCK
        epoch = dump - CODE_PERIOD_SAMPLES
        full_block = block + SWEEP_FULL_AFTER - lead
        line = {key: values[key] for key in ("prn", "loop", "early", "very_early") if key in values}
        line["epoch_position"] = epoch % BLOCK
        line["epoch_blocks"] = epoch // BLOCK - full_block
        program = trk_case.program_for(line, made, full_block, time_start, rng)
        full_slot = full_block * SLOTS_PER_BLOCK + int(rng.integers(20, 200))
        out.append(HostCommit(block=full_block, channel=channel, kind=trk.FULL, slot=full_slot, program=program,
                              reacq=bool(int(values.get("reacq", 0)))))
        cycle = block * BLOCK_CYCLES + offset
        out.append(HostCommit(block=block, channel=channel, kind=trk.DISABLE, slot=cycle // SLOT_CYCLES - 1,
                              cycle=cycle))
    return out


def window_slot(stream, commits, horizon, config, channel, anchor, block, at):
    """Slot offset in block for a DISABLE at one end of the open window of
    the channel's dump of block anchor, from the commits planned before it:
    the last slot at which the dump is ignored for certain (window_before),
    the first and last at which it is open (window_start, window_end), and
    the first at which it is handled for certain (window_past)."""
    loop = closed_loop(stream, commits, min(horizon, block + 2), config)
    mine = [times for dump, times in zip(loop.dumps, loop.dump_times)
            if dump["channel"] == channel and dump["block"] == anchor]
    if not mine:
        raise ValueError(f"channel {channel} has no dump in block {anchor}")
    leave, handled = mine[0]
    first = (leave[0] - 1 - WRITE_MARGIN) // SLOT_CYCLES + 1
    last = (handled + WRITE_MARGIN - 1) // SLOT_CYCLES
    slot = {"window_before": first - 1, "window_start": first, "window_end": last, "window_past": last + 1}[at]
    return slot - block * SLOTS_PER_BLOCK


def commit_slot(values, block, rng):
    at = int(values["at"]) if "at" in values else int(rng.integers(0, 200))
    return block * SLOTS_PER_BLOCK + at


def full_commit(values, channel, block, made, time_start, rng):
    line = dict(values)
    program = trk_case.program_for(line, made, block, time_start, rng)
    program.sbas = bool(int(values.get("sbas", 0)))
    return HostCommit(block=block, channel=channel, kind=trk.FULL, slot=commit_slot(values, block, rng),
                      program=program, reacq=bool(int(values.get("reacq", 0))))


# ------------------------------------------------------------------------------
# Closed loop: the engine model driven by the fixed-point loop model
# ------------------------------------------------------------------------------

RINGS = {hwloop.MEAS_RING: 0, hwloop.BIT_RING: 1}


def config_of(registers):
    return hwloop.LoopConfig.from_registers(dict(registers))


def model_commits(commits):
    out = []
    for commit in commits:
        program = commit.program
        if program is not None:
            program = dataclasses.replace(program)
            program.reacq_enable = commit.reacq
        out.append(trk.Commit(block=commit.block, channel=commit.channel, kind=commit.kind, program=program,
                              carr_freq=commit.carr_freq, code_rate=commit.code_rate,
                              write=commit.write() if commit.kind == trk.DISABLE else None))
    return out


def closed_loop(stream, commits, last_block, config, latches=(), unit=None, cuts=None):
    """Engines and loop of the model from the host commits to last_block."""
    return hwloop.run_closed_loop(stream, model_commits(commits), last_block, config=config, unit=unit,
                                  latches=latches, cuts=cuts)


def latch_blocks(updates, horizon):
    """Target blocks of loop updates, at least LATCH_SPACING apart, where the
    engines capture the NCO state at the first sample of the block."""
    out = []
    for target in sorted({update["target_block"] for update in updates}):
        if target <= horizon - 2 and (not out or target >= out[-1] + LATCH_SPACING):
            out.append(target)
    return out


# ------------------------------------------------------------------------------
# Expected values
# ------------------------------------------------------------------------------

def expected_from(loop):
    """Per channel: dumps, updates, records by type, status changes, jobs."""
    dumps = {}
    for fields in loop.dumps:
        dumps.setdefault(fields["channel"], []).append(
            [int(fields[key]) for key in ("generation", "block", "position", "host_loop", "sbas", "reacq_enable",
                                          "carr_freq", "code_rate")] + [int(fields[key]) for key in ACC_KEYS])
    updates = {}
    for update in loop.updates:
        updates.setdefault(update["channel"], []).append(
            [int(update[key]) for key in ("generation", "target_block", "carr_freq", "code_rate")])
    records = {}
    status = {}
    jobs = []
    for result in loop.results:
        for ring, words in result.records:
            words = [int(word) & MASK32 for word in words]
            records.setdefault(str(words[0] & 0xFF), []).append([RINGS[ring]] + words)
        status.setdefault(result.channel, []).append([result.block + loop.delay_blocks, result.block,
                                                      result.position, int(result.phase_lock),
                                                      int(result.code_lock), int(result.cn0) & 0xFFFF,
                                                      int(result.cn0_valid), int(result.generation)])
        if result.acq_job is not None:
            jobs.append({"channel": result.channel, "block": result.block, "generation": int(result.generation),
                         "fields": {key: int(value) for key, value in dict(result.acq_job).items()}})
    latched = [[value.sample // BLOCK, value.channel, value.generation, value.carr_phase, value.chip,
                value.code_frac, value.carr_freq] for value in loop.latches]
    return {"dumps": dumps, "updates": updates, "records": records, "status": status, "jobs": jobs,
            "latches": latched}


# ------------------------------------------------------------------------------
# Carrier phase against the truth
# ------------------------------------------------------------------------------

def truth_cycles(sat, block, time_start):
    """Carrier of the sky at the first sample of a block, in cycles."""
    return float(sat.carrier_cycles_at(block * BLOCK * 4 + 1.5 - time_start))


def carrier_plan(entries, made, stream, commits, horizon, config, samples, time_start):
    """For a case with a carrier item: the truth at every latch block of each
    channel, and the carrier residuals of the floating-point loop on the same
    samples and commits."""
    spec = trk_case.first(entries, "carrier")
    if spec is None:
        return None
    sats = {int(values["ch"]): int(values["sat"]) for kind, values in entries if kind == "full"}
    floating = closed_loop(stream, commits, horizon, config, samples, hwloop.FloatLoop(config))
    truth = {}
    float_residuals = {}
    for value in floating.latches:
        if value.channel not in sats:
            continue
        block = value.sample // BLOCK
        cycles = truth_cycles(made.satellites[sats[value.channel]], block, time_start)
        truth.setdefault(value.channel, []).append([block, cycles])
        nco = value.carrier_cycles + value.carr_phase / 2**32
        float_residuals.setdefault(value.channel, []).append([block, nco - cycles])
    return {"bit_ms": float(spec.get("bit_ms", 1000.0)), "phase_cycles": float(spec["phase_cycles"]),
            "truth": truth, "float": float_residuals}


def bit_period_start(updates):
    """Target block of the first update after a gap of more than one code
    period, and whether every later gap is one too."""
    targets = [row[1] for row in updates]
    gaps = [later - earlier for earlier, later in zip(targets, targets[1:])]
    first = next((index for index, gap in enumerate(gaps) if gap > 4 * BLOCK), None)
    if first is None:
        return None, False
    return targets[first + 1], all(gap > 4 * BLOCK for gap in gaps[first:])


def phase_spread(blocks, residuals, start):
    """Largest distance of the residual from its median from block start on,
    the residual unwrapped over whole cycles first. A slip of half a cycle
    or more therefore shows as a spread of at least a quarter cycle."""
    kept = np.array([value for block, value in zip(blocks, residuals) if block >= start])
    if kept.size < 2:
        return None, 0
    unwrapped = np.unwrap(kept * 2 * np.pi) / (2 * np.pi)
    return float(np.max(np.abs(unwrapped - np.median(unwrapped)))), kept.size


def carrier_checks(tally, plan, want_updates, rtl_latches, rtl_status):
    """Phase lock and the carrier phase error of each channel over the bit
    period intervals, in the RTL run and in the floating-point loop."""
    spec = plan["carrier"]
    limit = spec["phase_cycles"]
    span = spec["bit_ms"] * SLOTS_PER_MS / SLOTS_PER_BLOCK
    horizon = plan["horizon"]
    for key, truth in spec["truth"].items():
        channel = int(key)
        start, steady = bit_period_start(want_updates.get(channel, []))
        if not tally.check(start is not None, f"channel {channel}: no bit-period interval in the model"):
            continue
        tally.check(steady, f"channel {channel}: one-period intervals after the first bit-period interval")
        held = (horizon - start) * SLOTS_PER_BLOCK / SLOTS_PER_MS
        tally.check(horizon - start >= span, f"channel {channel}: bit-period intervals over {held:.0f} ms",
                    f"{spec['bit_ms']:.0f} ms required")

        rows = [row for row in rtl_status if start <= row[0] <= horizon]
        unlocked = [row[0] for row in rows if not (row[1] >> channel) & 1]
        tally.check(len(rows) >= horizon - start, f"channel {channel}: loop status sampled in {len(rows)} blocks "
                    f"from block {start}")
        tally.check(not unlocked, f"channel {channel}: PHASE_LOCK clear with bit-period intervals",
                    f"in {len(unlocked)} blocks from block {unlocked[0] if unlocked else 0}")

        cycles = dict((block, value) for block, value in truth)
        mine = [row for row in rtl_latches if row[1] == channel and row[0] in cycles]
        blocks = [row[0] for row in mine]
        residuals = [row[3] / 2**32 - cycles[row[0]] for row in mine]
        worst, count = phase_spread(blocks, residuals, start)
        if tally.check(worst is not None, f"channel {channel}: {count} latched carrier phases with bit-period "
                       "intervals"):
            tally.check(worst <= limit, f"channel {channel}: carrier phase error {worst:.3f} cycle",
                        f"limit {limit}")
        floating = spec["float"].get(key, [])
        worst_float, _ = phase_spread([row[0] for row in floating], [row[1] for row in floating], start)
        if tally.check(worst_float is not None, f"channel {channel}: floating-point loop latches"):
            tally.check(worst_float <= limit, f"channel {channel}: floating-point loop carrier phase error "
                        f"{worst_float:.3f} cycle", f"limit {limit}")
        print(f"figure: channel {channel}: {held:.0f} ms of bit-period intervals from block {start}, phase lock in "
              f"{len(rows) - len(unlocked)} of {len(rows)} blocks, carrier phase error at most "
              f"{worst if worst is not None else float('nan'):.3f} cycle over {count} latches "
              f"(floating-point loop {worst_float if worst_float is not None else float('nan'):.3f})")


# ------------------------------------------------------------------------------
# Preparation
# ------------------------------------------------------------------------------

def prepare(case_path, out_dir, overrides=None):
    entries = trk_case.read_case(case_path)
    if overrides:
        entries = overrides(entries)
    os.makedirs(out_dir, exist_ok=True)
    run = trk_case.first(entries, "run")
    horizon = int(run["blocks"])
    time_start = int(run.get("time_start", 4096))
    needed = (horizon + DRAIN_BLOCKS + 4) * BLOCK
    rng = trk_case.case_rng(entries, 1)

    made, tracking = case_stream(entries, needed, time_start)
    trk_case.write_stream(out_dir, tracking)
    stream = trk.Stream(tracking, 0)
    registers = register_values(entries)
    config = config_of(registers)
    commits = plan_commits(entries, made, stream, time_start, config, rng, horizon)
    # A first pass finds the update targets, and the second captures the NCO
    # state there. Latches change no result of the loop.
    latches = latch_blocks(closed_loop(stream, commits, horizon, config).updates, horizon)
    samples = [block * BLOCK for block in latches]
    loop = closed_loop(stream, commits, horizon, config, samples)
    check_windows(commits, loop.disable_orders)
    independent = any(commit.cycle is not None for commit in commits)
    if independent:
        alternatives = sweep_outcomes(stream, commits, horizon, config, samples, loop)
    else:
        alternatives = [outcome(loop, {}, horizon)]
        for cuts in open_cuts(loop.disable_orders)[1:]:
            alternatives.append(outcome(closed_loop(stream, commits, horizon, config, samples, cuts=cuts), cuts,
                                        horizon))

    carrier = carrier_plan(entries, made, stream, commits, horizon, config, samples, time_start)

    sink = trk_case.first(entries, "sink") or {}
    lines = [f"R {REGISTERS[name][0]} {value}" for name, value in registers.items()]
    lines.append(f"K {int(sink.get('ready', 100))}")
    issued = sorted(commits, key=lambda commit: commit.slot)
    for commit in issued:
        cycle = -1 if commit.cycle is None else commit.cycle
        lines.append(f"C {commit.slot} {commit.channel} {commit.kind} " + " ".join(str(int(v)) for v in commit.row())
                     + f" {cycle}")
    switch = 0
    for block in latches:
        lines.append(f"L {switch} {block} 0")
        switch = (block + LATCH_HOLD_BLOCKS) * SLOTS_PER_BLOCK
    lines.append(f"L {switch} -1 0")
    lines.append(f"E {(horizon + DRAIN_BLOCKS) * SLOTS_PER_BLOCK}")
    with open(os.path.join(out_dir, "stimulus.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    plan = {
        "case": os.path.basename(case_path),
        "horizon": horizon,
        "time_start": time_start,
        "registers": registers,
        "commits": [[commit.block, commit.channel, commit.kind] for commit in issued],
        "covers": [values.get("name") for kind, values in entries if kind == "cover"],
        "truth": [dataclasses.asdict(sat) for sat in made.satellites],
        "removed": removal_block(entries),
        "latches": latches,
        "alternatives": alternatives,
        "independent": independent,
        "writes": [list(commit.write()) if commit.kind == trk.DISABLE else None for commit in issued],
        "carrier": carrier,
    }
    with open(os.path.join(out_dir, "plan.json"), "w") as handle:
        json.dump(plan, handle)
    expected = alternatives[0]["expected"]
    print(f"trk_path_case: {len(commits)} commits, {len(loop.dumps)} dumps, {len(loop.updates)} updates, "
          f"{sum(len(value) for value in expected['records'].values())} records, {len(expected['jobs'])} jobs "
          f"over {horizon} blocks, {len(alternatives)} allowed outcomes")
    for order in loop.disable_orders:
        side = "open" if order["open"] else "ignored" if order["ignored"] else "handled"
        print(f"trk_path_case: DISABLE of channel {order['channel']} at block {order['block']}: its dump at block "
              f"{order['dump_block']} position {order['position']} {side}")
    return plan, loop


def check_windows(commits, orders):
    """A DISABLE placed at an end of the open window of its channel's dump
    must find that dump open (window_start, window_end), ignored for certain
    (window_before) or handled for certain (window_past)."""
    for commit in commits:
        if commit.window is None:
            continue
        mine = [order for order in orders if order["channel"] == commit.channel and order["block"] == commit.block]
        opened = any(order["open"] for order in mine)
        if commit.window in WINDOW_OPEN:
            good = opened
        elif commit.window == "window_before":
            good = not opened and any(order["ignored"] for order in mine)
        else:
            good = bool(mine) and not opened and not any(order["ignored"] for order in mine)
        if not good:
            raise ValueError(f"DISABLE of channel {commit.channel} for block {commit.block} at {commit.window} "
                             f"finds its dumps {mine}")


def open_cuts(orders):
    """Every consistent set of outcomes for the open dumps. For each DISABLE
    the open dumps of its channel are handled up to a cut and ignored from
    there on, because the acceptance is one instant."""
    counts = {}
    for order in orders:
        if order["open"]:
            key = (order["channel"], order["block"])
            counts[key] = counts.get(key, 0) + 1
    keys = sorted(counts)
    choices = list(itertools.product(*[range(counts[key], -1, -1) for key in keys]))
    if len(choices) > MAX_ALTERNATIVES:
        raise ValueError(f"{len(choices)} outcomes of open dumps, at most {MAX_ALTERNATIVES} are run")
    return [dict(zip(keys, cuts)) for cuts in choices]


def outcome(loop, cuts, horizon):
    """Expected values of one allowed outcome."""
    applied = [update for update in loop.updates if update.get("applied")]
    dropped = [update for update in loop.updates if not update.get("applied") and update["target_block"] <= horizon]
    return {
        "cuts": [[channel, block, cut] for (channel, block), cut in sorted(cuts.items())],
        "expected": expected_from(loop),
        "applied": len(applied),
        "dropped": [[update["channel"], update["target_block"]] for update in dropped],
        "disable_orders": loop.disable_orders,
    }


def commit_keys(issued):
    """(channel, model generation) of every commit in issue order. A DISABLE
    belongs to the generation of the FULL commit before it."""
    generations = {}
    keys = []
    for commit in issued:
        if commit.kind == trk.FULL:
            generations[commit.channel] = (generations.get(commit.channel, 0) + 1) & 0xFF
        keys.append([commit.channel, generations.get(commit.channel, 0)])
    return keys


def sweep_outcomes(stream, commits, horizon, config, samples, loop):
    """Allowed outcomes of a sweep, each DISABLE on a generation of its own.
    The block of effect and the side of an open dump are chosen per
    generation when the run is checked, so one model run covers every
    DISABLE for each choice."""
    issued = sorted(commits, key=lambda commit: commit.slot)
    keys = commit_keys(issued)
    check_sweep(issued, keys, loop)
    moved = []
    for commit in commits:
        blocks = hwloop.commit_blocks(commit.write()) if commit.cycle is not None else [commit.block]
        if commit.block not in blocks:
            raise ValueError(f"DISABLE of channel {commit.channel} written at cycle {commit.cycle} cannot take "
                             f"effect at block {commit.block}")
        moved.append(dataclasses.replace(commit, block=[block for block in blocks if block != commit.block][0])
                     if len(blocks) > 1 else commit)
    variants = [("planned block", commits, loop)]
    if any(other is not commit for other, commit in zip(moved, commits)):
        variants.append(("other block", moved, closed_loop(stream, moved, horizon, config, samples)))
    out = []
    for name, chosen, run in variants:
        open_keys = sorted({(order["channel"], order["block"]) for order in run.disable_orders if order["open"]})
        runs = [("handled", run)]
        if open_keys:
            runs.append(("ignored", closed_loop(stream, chosen, horizon, config, samples,
                                                cuts={key: 0 for key in open_keys})))
        index = {id(commit): position for position, commit in enumerate(commits)}
        ranked = [chosen[index[id(commit)]] for commit in issued]
        for side, result in runs:
            alternative = outcome(result, {}, horizon)
            alternative["name"] = f"{name}, open dumps {side}"
            alternative["commits"] = [[commit.block, commit.channel, commit.kind] for commit in ranked]
            alternative["keys"] = keys
            out.append(alternative)
    return out


def check_sweep(issued, keys, loop):
    """Every swept DISABLE must find its channel's first dump where the
    sweep placed it, or the sweep tests nothing."""
    dumps = {}
    for dump in loop.dumps:
        dumps.setdefault((dump["channel"], dump["generation"]), []).append(dump["block"])
    for commit, key in zip(issued, keys):
        if commit.cycle is None or commit.kind != trk.DISABLE:
            continue
        mine = dumps.get(tuple(key), [])
        if len(mine) != 1 or not 1 <= commit.block - mine[0] <= 4:
            raise ValueError(f"DISABLE of channel {commit.channel} at block {commit.block} finds dumps at blocks "
                             f"{mine} of its generation")


def prep_command(args):
    prepare(args.case, args.out)
    return 0


# ------------------------------------------------------------------------------
# Checks
# ------------------------------------------------------------------------------

def read_rows(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [[int(value) for value in line.split()] for line in handle if line.strip()]


def generation_offsets(rtl_dumps, expected):
    """Per channel, the RTL generation of its first dump minus the model's.
    The generation after reset is not specified, only its steps."""
    offsets = {}
    for row in rtl_dumps:
        channel = row[1]
        want = expected["dumps"].get(str(channel)) or expected["dumps"].get(channel)
        if channel not in offsets and want:
            offsets[channel] = (row[2] - want[0][0]) & 0xFF
    return offsets


def shifted(generation, channel, offsets):
    return (generation + offsets.get(channel, 0)) & 0xFF


def check_command(args):
    """Compare the run with every allowed outcome of the open dumps and keep
    the one that matches, or else the closest."""
    with open(os.path.join(args.dir, "plan.json")) as handle:
        plan = json.load(handle)
    logs = {name: read_rows(os.path.join(args.dir, f"{name}.log")) for name in RUN_LOGS}
    alternatives = plan["alternatives"]
    if plan.get("independent"):
        alternatives = [merge_outcomes(logs, plan)]
    tally, alternative, passing = trk_case.best_outcome(
        lambda tally, alternative: judge(tally, logs, plan, alternative), alternatives)
    if plan.get("independent"):
        report_sweep(tally, plan, alternative)
    for order in alternative["disable_orders"]:
        if order["open"]:
            tally.note(f"DISABLE of channel {order['channel']} at block {order['block']}: open dump at block "
                       f"{order['dump_block']} taken as {'ignored' if order['ignored'] else 'handled'}")
    if len(alternatives) > 1:
        tally.note(f"{passing} of {len(alternatives)} allowed outcomes match"
                   + ("" if passing else ", the closest is shown"))
    return tally.done()


RUN_LOGS = ("commits", "dumps", "updates", "records", "status", "jobs", "latches")


# ------------------------------------------------------------------------------
# Sweeps: one outcome chosen per generation
# ------------------------------------------------------------------------------

def keyed_expected(expected, commits, keys, offsets, horizon):
    """Rows of one outcome grouped by (channel, model generation), in the
    form that the run logs give them."""
    groups = {}

    def add(key, kind, row):
        groups.setdefault(tuple(key), {}).setdefault(kind, []).append(row)

    for channel, rows in expected["dumps"].items():
        for row in rows:
            add((int(channel), row[0]), "dumps", [shifted(row[0], int(channel), offsets)] + row[1:])
    for channel, rows in expected["updates"].items():
        for row in rows:
            add((int(channel), row[0]), "updates", [shifted(row[0], int(channel), offsets)] + row[1:])
    for entries in expected["records"].values():
        for entry in entries:
            words = list(entry[1:])
            channel, generation = (words[0] >> 8) & 0x1F, (words[0] >> 16) & 0xFF
            words[0] = (words[0] & 0x0000FFFF) | (shifted(generation, channel, offsets) << 16)
            add((channel, generation), "records", [entry[0]] + words)
    for row in expected["latches"]:
        add((row[1], row[2]), "latches", [row[0], row[1], shifted(row[2], row[1], offsets)] + row[3:])
    for commit, key in zip(commits, keys):
        add(key, "commits", commit)
    return groups


def keyed_run(logs, keys, offsets, horizon):
    """The run logs grouped as keyed_expected groups an outcome."""
    groups = {}

    def add(channel, generation, kind, row):
        key = (channel, (generation - offsets.get(channel, 0)) & 0xFF)
        groups.setdefault(key, {}).setdefault(kind, []).append(row)

    for row in logs["dumps"]:
        if row[3] <= horizon:
            add(row[1], row[2], "dumps", row[2:20])
    for row in logs["updates"]:
        if row[2] <= horizon + UPDATE_DELAY:
            add(row[0], row[1], "updates", row[1:5])
    for row in logs["records"]:
        words = row[2:10]
        if record_block(words, horizon) <= horizon:
            words[0] &= 0x00FFFFFF
            add((words[0] >> 8) & 0x1F, (words[0] >> 16) & 0xFF, "records", [row[1]] + words)
    for row in logs["latches"]:
        if row[0] <= horizon:
            add(row[1], row[2], "latches", row[:7])
    for row, key in zip(logs["commits"], keys):
        groups.setdefault(tuple(key), {}).setdefault("commits", []).append(row[:3])
    return groups


def merge_outcomes(logs, plan):
    """One outcome built from the allowed outcomes of a sweep, taking for
    every generation the first outcome that matches the run in every row of
    that generation, or the first outcome where none does."""
    alternatives = plan["alternatives"]
    horizon = plan["horizon"]
    keys = [tuple(key) for key in alternatives[0]["keys"]]
    offsets = generation_offsets(logs["dumps"], alternatives[0]["expected"])
    grouped = [keyed_expected(alternative["expected"], alternative["commits"], keys, offsets, horizon)
               for alternative in alternatives]
    run = keyed_run(logs, keys, offsets, horizon)
    chosen = {}
    matches = {}
    for key in sorted(set().union(*grouped) | set(run)):
        have = {kind: sorted(rows) for kind, rows in run.get(key, {}).items()}
        matching = [index for index, groups in enumerate(grouped)
                    if {kind: sorted(rows) for kind, rows in groups.get(key, {}).items()} == have]
        chosen[key] = matching[0] if matching else 0
        matches[key] = len({alternatives[index]["name"].split()[-1] for index in matching})

    def pick(key):
        return alternatives[chosen.get(tuple(key), 0)]

    def mine(key, index):
        return chosen.get(tuple(key), 0) == index

    expected = {"dumps": {}, "updates": {}, "records": {}, "status": {}, "jobs": [], "latches": []}
    for index, alternative in enumerate(alternatives):
        source = alternative["expected"]
        for name in ("dumps", "updates"):
            for channel, rows in source[name].items():
                expected[name].setdefault(channel, []).extend(row for row in rows if mine((int(channel), row[0]), index))
        for channel, rows in source["status"].items():
            expected["status"].setdefault(channel, []).extend(row for row in rows if mine((int(channel), row[7]), index))
        for type_key, entries in source["records"].items():
            expected["records"].setdefault(type_key, []).extend(
                entry for entry in entries if mine(((entry[1] >> 8) & 0x1F, (entry[1] >> 16) & 0xFF), index))
        expected["jobs"].extend(job for job in source["jobs"] if mine((job["channel"], job["generation"]), index))
        expected["latches"].extend(row for row in source["latches"] if mine((row[1], row[2]), index))
    for name, column in (("dumps", 0), ("updates", 0), ("status", 7)):
        for rows in expected[name].values():
            rows.sort(key=lambda row: row[column])
    for entries in expected["records"].values():
        entries.sort(key=lambda entry: (entry[1] >> 16) & 0xFF)
    expected["jobs"].sort(key=lambda job: (job["block"], job["channel"]))

    orders = []
    for index, alternative in enumerate(alternatives):
        disables = {(commit[1], commit[0]): key for commit, key in zip(alternative["commits"], keys)
                    if commit[2] == trk.DISABLE}
        for order in alternative["disable_orders"]:
            key = disables.get((order["channel"], order["block"]))
            if key is not None and mine(key, index):
                orders.append(dict(order, outcome=alternative["name"], key=list(key)))
    return {
        "cuts": [],
        "expected": expected,
        "applied": alternatives[0]["applied"],
        "dropped": alternatives[0]["dropped"],
        "disable_orders": orders,
        "commits": [pick(key)["commits"][position] for position, key in enumerate(keys)],
        "chosen": [[key[0], key[1], chosen.get(key, 0), matches.get(key, 0)] for key in keys],
    }


def report_sweep(tally, plan, alternative):
    """Which allowed outcome each swept DISABLE took, by write offset."""
    names = [other["name"] for other in plan["alternatives"]]
    chosen = {(channel, generation): index for channel, generation, index, _ in alternative["chosen"]}
    alike = {(channel, generation) for channel, generation, _, count in alternative["chosen"] if count > 1}
    keys = [tuple(key) for key in plan["alternatives"][0]["keys"]]
    taken = {}
    for commit, key, write in zip(plan["alternatives"][0]["commits"], keys, plan["writes"]):
        if commit[2] != trk.DISABLE or write is None or write[0] != write[1]:
            continue
        offset = write[0] - commit[0] * BLOCK_CYCLES
        name = names[chosen.get(key, 0)]
        orders = [order for order in alternative["disable_orders"] if tuple(order["key"]) == key]
        if any(order["open"] for order in orders):
            side = "its dump open and " + name.split()[-1]
            side += ", both outcomes alike" if key in alike else ""
        elif orders:
            side = "its dump " + ("ignored" if any(order["ignored"] for order in orders) else "handled") + \
                " for certain"
        else:
            side = "no dump of its generation in flight"
        taken.setdefault(f"{name.split(',')[0]}, {side}", []).append(offset)
    for name, offsets in sorted(taken.items()):
        tally.note(f"{len(offsets)} DISABLE commits at the {name}: offsets {spans(sorted(offsets))}")


def spans(values):
    out = []
    for value in values:
        if out and value == out[-1][1] + 1:
            out[-1][1] = value
        else:
            out.append([value, value])
    return ",".join(str(low) if low == high else f"{low}-{high}" for low, high in out)


def judge(tally, logs, plan, alternative):
    expected = alternative["expected"]
    horizon = plan["horizon"]
    by_channel = lambda table: {int(key): value for key, value in table.items()}
    want_dumps = by_channel(expected["dumps"])
    want_updates = by_channel(expected["updates"])
    want_status = by_channel(expected["status"])

    commits = logs["commits"]
    rtl_dumps_all = logs["dumps"]
    rtl_dumps = [row for row in rtl_dumps_all if row[3] <= horizon]
    rtl_updates = logs["updates"]
    rtl_records = logs["records"]
    rtl_status = logs["status"]
    rtl_jobs = logs["jobs"]
    rtl_latches = logs["latches"]

    # Commits took effect where the model put them, and each DISABLE was
    # written within the cycles that the model assumed
    got_blocks = [[row[0], row[1], row[2]] for row in commits]
    trk_case.compare_lists(tally, "commit blocks (block, channel, kind)", got_blocks,
                           alternative.get("commits", plan["commits"]))
    late = [(row[1], row[3], write) for row, write in zip(commits, plan.get("writes", [])) if write is not None
            and not write[0] <= row[3] <= write[1]]
    tally.check(not late, f"{len(late)} DISABLE writes outside the cycles of the model",
                "first (channel, cycle, allowed) " + str(late[:1]))

    offsets = generation_offsets(rtl_dumps, expected)

    # Dumps, with the rates in force, per channel in epoch order
    got = {}
    for row in rtl_dumps:
        got.setdefault(row[1], []).append(row[2:20])
    total = 0
    for channel in sorted(set(want_dumps) | set(got)):
        want = [[shifted(row[0], channel, offsets)] + row[1:] for row in want_dumps.get(channel, [])]
        total += len(want)
        trk_case.compare_lists(tally, f"channel {channel} dumps (generation, block, position, host_loop, sbas, "
                               "reacq_enable, carr_freq, code_rate, P E L VE VL)", got.get(channel, []), want)
    tally.note(f"{total} dumps compared")

    # Loop updates, and each one before the processing of its target block
    got = {}
    for row in rtl_updates:
        channel, generation, target, freq, rate, processed = row[:6]
        if target > horizon + UPDATE_DELAY:
            continue
        got.setdefault(channel, []).append([generation, target, freq, rate])
        tally.check(processed < target, f"channel {channel} update for block {target} arrived while block "
                    f"{processed} was processed")
    total = 0
    for channel in sorted(set(want_updates) | set(got)):
        want = [[shifted(row[0], channel, offsets)] + row[1:] for row in want_updates.get(channel, [])]
        total += len(want)
        trk_case.compare_lists(tally, f"channel {channel} updates (generation, target, carr_freq, code_rate)",
                               got.get(channel, []), want)
    tally.note(f"{total} loop updates compared, {alternative['applied']} applied in the model, "
               f"{len(alternative['dropped'])} dropped")

    # NCO state at the first sample of update target blocks, which shows
    # each update merged at its target block and not a block early or late
    want = sorted([row[0], row[1], shifted(row[2], row[1], offsets)] + row[3:] for row in expected["latches"])
    have = sorted(row[:7] for row in rtl_latches if row[0] <= horizon)
    trk_case.compare_lists(tally, "latched NCO state (block, channel, generation, carr_phase, chip, code_frac, "
                           "carr_freq)", have, want)
    tally.note(f"NCO state latched at {len(plan['latches'])} update target blocks, {len(want)} channel values")

    # Records by type and channel, in the order of their source
    want_records = {}
    for type_key, entries in expected["records"].items():
        for entry in entries:
            ring, words = entry[0], list(entry[1:])
            channel = (words[0] >> 8) & 0x1F
            generation = shifted((words[0] >> 16) & 0xFF, channel, offsets)
            words[0] = (words[0] & 0x0000FFFF) | (generation << 16)
            want_records.setdefault((int(type_key), channel), []).append([ring] + words)
    got_records = {}
    for row in rtl_records:
        ring, words = row[1], row[2:10]
        if record_block(words, horizon) > horizon:
            continue
        words[0] &= 0x00FFFFFF
        got_records.setdefault((words[0] & 0xFF, (words[0] >> 8) & 0x1F), []).append([ring] + words)
    total = 0
    for key in sorted(set(want_records) | set(got_records)):
        name = RECORD_NAMES.get(key[0], f"type 0x{key[0]:02x}")
        want = want_records.get(key, [])
        total += len(want)
        trk_case.compare_lists(tally, f"channel {key[1]} {name} records (ring, words)", got_records.get(key, []), want)
    tally.note(f"{total} records compared")

    # Loop status in every processed block
    changes = {channel: sorted(rows) for channel, rows in want_status.items()}
    bad = 0
    for row in rtl_status:
        block, phase_mask, code_mask = row[:3]
        cn0 = row[3:3 + NUM_CHANNELS]
        if block > horizon:
            continue
        for channel in range(NUM_CHANNELS):
            want = (0, 0, 0)
            known = [entry for entry in changes.get(channel, []) if entry[0] <= block]
            if known:
                want = tuple(known[-1][3:6])
            have = ((phase_mask >> channel) & 1, (code_mask >> channel) & 1, cn0[channel])
            if have != want:
                bad += 1
                tally.check(False, f"loop status of channel {channel} in block {block} (phase_lock, code_lock, cn0)",
                            f"got {have} want {want}")
    tally.check(len(rtl_status) > 0, "no loop status sampled")
    tally.note(f"loop status compared in {len(rtl_status)} blocks, {bad} differ")

    # Reacquisition jobs in order
    late = min((row[-1] for row in rtl_dumps_all if row[3] > horizon), default=None)
    rtl_jobs = [row for row in rtl_jobs if late is None or row[-1] < late]
    keys = [key for key in JOB_FIELDS if expected["jobs"] and key in expected["jobs"][0]["fields"]]
    want = [[job["fields"][key] for key in keys] for job in expected["jobs"]]
    tally.check(not expected["jobs"] or len(keys) == len(JOB_FIELDS), "the model's job lacks acq_job_t fields",
                f"has {sorted(expected['jobs'][0]['fields']) if expected['jobs'] else []}")
    have = [job_row(row, keys) for row in rtl_jobs]
    trk_case.compare_lists(tally, f"reacquisition jobs ({', '.join(keys)})", have, want)

    if plan.get("carrier"):
        carrier_checks(tally, plan, want_updates, rtl_latches, rtl_status)

    covers(tally, plan, alternative)


def record_block(words, horizon):
    """Block of the dump that made a record. The testbench runs past the
    horizon so that everything due from earlier dumps is out, and records of
    later dumps are left out of the comparison."""
    kind = words[0] & 0xFF
    if kind in (0x01, 0x02):
        low = words[1] & 0xFFFF
        block = (horizon & ~0xFFFF) | low
        return block - 0x10000 if block > horizon + 0x8000 else block
    time = words[2] | ((words[3] & 0xFFFF) << 32)
    if kind == 0x07:
        period = 2 if (words[0] >> 13) & 1 else 20
        time += (words[5] & 0x3F or 32) * period * SLOTS_PER_MS
    return time // SLOTS_PER_BLOCK


JOB_FIELDS = ("bin_count", "checkpoint_spacing", "doppler_centre", "doppler_step", "energy_shift", "fresh_capture",
              "g2_init", "mode", "segment_count", "segment_length", "tag", "threshold_coarse", "threshold_fine")


def job_row(row, keys):
    """jobs.log holds the acq_job_t fields in JOB_FIELDS order."""
    values = dict(zip(JOB_FIELDS, row))
    return [values[key] for key in keys]


def covers(tally, plan, alternative):
    """Situations the case must reach, from the expected values of the
    outcome taken."""
    expected = alternative["expected"]
    orders = alternative["disable_orders"]
    status = [row for rows in expected["status"].values() for row in rows]
    blocks = {}
    for rows in expected["dumps"].values():
        for row in rows:
            blocks[row[1]] = blocks.get(row[1], 0) + 1
    records = expected["records"]
    gaps = [later[1] - earlier[1] for rows in expected["updates"].values() for earlier, later in zip(rows, rows[1:])]
    facts = {
        "phase_lock": any(row[3] for row in status),
        "code_lock": any(row[4] for row in status),
        "cn0": any(row[6] for row in status),
        "bits": bool(records.get(str(0x07))),
        "loss_of_lock": bool(records.get(str(0x06))),
        "reacq_job": bool(expected["jobs"]),
        "update_dropped": bool(alternative["dropped"]),
        "bit_update": any(gap > 4 * BLOCK for gap in gaps),
        "epochs24": any(count >= NUM_CHANNELS for count in blocks.values()),
        "host_and_hw": any(len({row[3] for row in rows}) == 2 for rows in expected["dumps"].values()),
        "sbas": any(row[4] for rows in expected["dumps"].values() for row in rows),
        "disable_after_dump": any(not order["ignored"] and not order["open"] for order in orders),
        "disable_before_dump": any(order["ignored"] and not order["open"] for order in orders),
        "disable_open": any(order["open"] for order in orders),
    }
    for name in plan["covers"]:
        tally.check(facts.get(name, False), f"cover {name} not reached")


# ------------------------------------------------------------------------------
# Entry
# ------------------------------------------------------------------------------

def main(argv=None):
    parser = argparse.ArgumentParser(prog="trk_path_case.py")
    commands = parser.add_subparsers(dest="command", required=True)
    command = commands.add_parser("prep")
    command.add_argument("--case", required=True)
    command.add_argument("--out", required=True)
    command.set_defaults(handler=prep_command)
    command = commands.add_parser("check")
    command.add_argument("--dir", required=True)
    command.set_defaults(handler=check_command)
    args = parser.parse_args(argv)
    sky.tune_allocator()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
