#!/usr/bin/env python3
# ==============================================================================
# trk_case.py : tracking stimulus and checks from the reference model
# ==============================================================================

import argparse
import contextlib
import dataclasses
import io
import json
import math
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))

from mnm_model import fe, gold, hwloop, loop, records, samples, sky, tbase, trk  # noqa: E402

_model_discriminate = loop.discriminate


def spec_discriminate(dump, previous=None):
    """The model's discriminators, with a DLL value of 2^15 saturated to
    32767 as the specification asks (the model writes it as 0x8000)."""
    disc = _model_discriminate(dump, previous)
    if disc.dll == 1 << 15:
        disc.dll = (1 << 15) - 1
    return disc


loop.discriminate = spec_discriminate

BLOCK = trk.BLOCK
SLOTS_PER_BLOCK = 256
SLOTS_PER_MS = sky.SLOTS_PER_MS
MASK32 = trk.MASK32
ENGINES = 2
LATCH_HOLD_BLOCKS = 3
HOLD_OFFSET = 64


# ------------------------------------------------------------------------------
# Case files
# ------------------------------------------------------------------------------

def parse_value(text):
    for convert in (lambda value: int(value, 0), float):
        try:
            return convert(text)
        except ValueError:
            pass
    return text


def read_case(path):
    """Lines of 'kind key=value ...' as (kind, dict) pairs."""
    entries = []
    with open(path) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            values = {}
            for field in fields[1:]:
                key, _, value = field.partition("=")
                values[key] = parse_value(value)
            entries.append((fields[0], values))
    return entries


def first(entries, kind):
    return next((values for name, values in entries if name == kind), None)


def channel_list(text):
    out = []
    for part in str(text).split(","):
        if "-" in part:
            low, high = part.split("-")
            out.extend(range(int(low), int(high) + 1))
        else:
            out.append(int(part))
    return out


def case_rng(entries, *path):
    source = first(entries, "sky") or first(entries, "replica") or {}
    return sky.generator(str(source.get("seed", "trk")), 7, *path)


# ------------------------------------------------------------------------------
# Streams
# ------------------------------------------------------------------------------

def sky_from_case(entries):
    """Sky of a case: a preset, explicit satellites or generated ones."""
    spec = first(entries, "sky")
    slots = int(round(float(spec["ms"]) * SLOTS_PER_MS))
    sats = []
    for kind, values in entries:
        if kind == "sat":
            sats.append(sky.Satellite(
                prn=int(values["prn"]),
                code_phase=float(values.get("phase", 0.0)),
                doppler=float(values.get("doppler", 0.0)),
                doppler_rate=float(values.get("rate", 0.0)),
                cn0=float(values.get("cn0", 45.0)),
                nav=str(values.get("nav", "gps")),
                carrier_phase=float(values.get("carrier", 0.0)),
                symbol_offset=int(values.get("offset", 0)),
            ))
    generated = first(entries, "sats")
    if generated:
        rng = sky.generator(str(spec["seed"]), 9)
        count = int(generated["count"])
        low, high = (float(value) for value in str(generated.get("cn0", "40:50")).split(":"))
        prns = [int(prn) for prn in rng.choice(np.arange(1, 33), size=min(count, 32), replace=False)]
        sbas = sorted(gold.SBAS_G2_DELAY)
        while len(prns) < count:
            prns.append(sbas[len(prns) - 32])
        for prn in prns:
            sats.append(sky.Satellite(
                prn=prn,
                code_phase=float(rng.uniform(0.0, gold.CODE_LENGTH)),
                doppler=float(rng.uniform(-4500.0, 4500.0)),
                doppler_rate=float(rng.uniform(-0.5, 0.5)),
                cn0=float(rng.uniform(low, high)),
                nav="sbas" if gold.is_sbas(prn) else "gps",
                carrier_phase=float(rng.uniform(0.0, 1.0)),
                symbol_offset=int(rng.integers(0, 20)),
            ))
    if sats:
        return sky.Sky(seed=str(spec["seed"]), slots=slots, satellites=sats, bits=int(spec.get("bits", 2)))
    return sky.make_preset(str(spec.get("preset", "four_sats")), str(spec["seed"]), slots,
                           bits=int(spec.get("bits", 2)))


def tracking_stream(made, time_start, mix=0):
    """Decimated stream from n = 0 of a sky played from time_start."""
    stimulus = sky.all_slots(made)
    placed = fe.place(stimulus, [fe.Segment(time_start, 0, stimulus.size)], time_start + stimulus.size)
    path = fe.run(placed, fe.FeConfig(mix=mix))
    if path.tracking_first != 0:
        raise ValueError("tracking stream does not start at sample 0")
    return stimulus, path.tracking


def replica_stream(values, samples_needed):
    """Noise-free stream that is one code at a fixed rate, I = Q = +-value."""
    code = gold.code_for_prn(int(values["prn"]))
    rate = int(round(float(values.get("rate", 0.25)) * 2**32))
    start = int(values.get("from_block", 0)) * BLOCK
    n = np.arange(samples_needed, dtype=np.int64)
    chips = (np.maximum(n - start, 0) * rate) >> 32
    sign = code[chips % gold.CODE_LENGTH] < 0
    magnitude = 1 if int(values.get("value", 3)) == 3 else 0
    bits = samples.pack_bits(sign, magnitude, sign, magnitude, 0)
    return bits


def write_stream(out, tracking):
    np.asarray(tracking, dtype=np.uint8).tofile(os.path.join(out, "tracking.bin"))
    with open(os.path.join(out, "tracking.hex"), "w") as handle:
        handle.write("\n".join(f"{value:x}" for value in np.asarray(tracking).tolist()) + "\n")


# ------------------------------------------------------------------------------
# Programs
# ------------------------------------------------------------------------------

def spacing_value(values, key, default, rng, limit):
    value = values.get(key, default)
    if value == "random":
        return int(rng.integers(0, limit))
    return int(value)


def program_for(values, made, block, time_start, rng):
    """FULL program of a case line, from the truth or random."""
    early = spacing_value(values, "early", 0x80, rng, 256)
    very_early = spacing_value(values, "very_early", 0x100, rng, 512)
    host_loop = str(values.get("loop", "host")) == "host"
    if "sat" in values:
        sat = made.satellites[int(values["sat"])]
        program = trk.program_from_truth(made, sat, block, time_start, 0, early=early, very_early=very_early,
                                         host_loop=host_loop,
                                         code_error=float(values.get("code_error", 0.0)),
                                         doppler_error=float(values.get("doppler_error", 0.0)))
    else:
        doppler = float(rng.uniform(-5000.0, 5000.0))
        program = trk.Program(
            g2_init=gold.g2_init(int(rng.integers(1, 33))),
            code_chip=int(rng.integers(0, gold.CODE_LENGTH)),
            code_frac=int(rng.integers(0, 1 << 32)),
            code_rate=trk.code_word(1.023e6 + doppler / 1540.0),
            carr_phase=int(rng.integers(0, 1 << 32)),
            carr_freq=trk.signed(trk.carrier_word(doppler), 32),
            early=early,
            very_early=very_early,
            host_loop=host_loop,
        )
    for key, field in (("chip", "code_chip"), ("frac", "code_frac"), ("rate", "code_rate"),
                       ("phase", "carr_phase"), ("prn", "g2_init")):
        if key in values:
            value = int(values[key])
            setattr(program, field, gold.g2_init(value) if key == "prn" else value)
    if "freq" in values:
        program.carr_freq = trk.signed(int(values["freq"]), 32)
    if "epoch_position" in values:
        place_first_epoch(program, int(values["epoch_position"]), int(values.get("epoch_blocks", 0)))
    program.code_frac &= MASK32
    program.code_rate &= MASK32
    return program


def place_first_epoch(program, position, blocks):
    """Nominal code rate, with the first epoch after the commit at a given
    position of the block that lies blocks blocks after the commit block."""
    quarter = (-position) % 4
    steps = blocks * BLOCK + position + quarter
    program.code_rate = 1 << 30
    program.code_frac = quarter << 30
    program.code_chip = (gold.CODE_LENGTH - steps // 4) % gold.CODE_LENGTH


def rate_words(values, made, sat_index, block, time_start):
    if "freq" in values:
        return int(values["freq"]) & MASK32, int(values.get("rate", 0x40000000)) & MASK32
    doppler = 0.0
    if sat_index is not None:
        doppler = float(made.satellites[sat_index].doppler_at(block * SLOTS_PER_BLOCK + 1.5 - time_start))
    doppler += float(values.get("doppler_error", 0.0))
    code_rate = 1.023e6 + doppler / 1540.0 + float(values.get("code_rate_error", 0.0))
    return trk.carrier_word(doppler), trk.code_word(code_rate)


def register_row(program):
    return [program.g2_init, program.code_chip, program.code_frac, program.code_rate, program.carr_phase,
            program.carr_freq & MASK32, program.spacing(), program.mode()]


# ------------------------------------------------------------------------------
# Engine testbench: stimulus
# ------------------------------------------------------------------------------

def latch_list(entries, horizon, rng):
    spec = first(entries, "latch")
    if spec is None:
        return []
    block = int(spec["first"])
    every = int(spec.get("every", 8))
    if every < LATCH_HOLD_BLOCKS + 2:
        raise ValueError("latches must be at least five blocks apart")
    positions = str(spec.get("positions", "all"))
    if positions == "all":
        order = list(range(BLOCK))
        rng.shuffle(order)
        order = [0, BLOCK - 1] + [p for p in order if p not in (0, BLOCK - 1)]
    else:
        order = [int(p) for p in positions.split(",")]
    out = []
    index = 0
    while block <= horizon - 2:
        out.append((block, order[index % len(order)]))
        index += 1
        block += every
    return out


def random_lines(values, sat_count, rng):
    """Commits and loop updates at random blocks, each legal in issue order:
    RATE only to an enabled channel, one loop update in flight per channel."""
    block = int(values["from"])
    last = int(values["to"])
    channels = channel_list(values.get("channels", "0-23"))
    enabled = set()
    update_free = {channel: 0 for channel in channels}
    lines = []
    while True:
        block += int(rng.integers(1, 7))
        if block > last:
            break
        channel = int(rng.choice(channels))
        at = int(rng.integers(0, 256))
        draw = rng.random()
        if channel not in enabled or draw < 0.3:
            kind = "disable" if channel not in enabled and draw < 0.15 else "full"
        else:
            kind = "rate" if draw < 0.8 else "disable"
        line = {"ch": channel, "block": block, "at": at}
        if kind == "full":
            if rng.random() < 0.5 and sat_count:
                line["sat"] = int(rng.integers(0, sat_count))
                line["code_error"] = float(rng.uniform(-0.5, 0.5))
                line["doppler_error"] = float(rng.uniform(-200.0, 200.0))
            line["early"] = "random"
            line["very_early"] = "random"
            line["loop"] = "host" if rng.random() < 0.5 else "hw"
            enabled.add(channel)
        elif kind == "rate":
            line["freq"] = int(rng.integers(-0x00600000, 0x00600000)) & MASK32
            line["rate"] = 0x40000000 + int(rng.integers(-0x4000, 0x4000))
        else:
            enabled.discard(channel)
        lines.append((kind, line))

        if channel in enabled and rng.random() < 0.5:
            lead = int(rng.integers(0, 6))
            target = block + int(rng.integers(1, 9))
            if target - lead > update_free[channel] and target <= last:
                lines.append(("update", {"ch": channel, "target": target, "lead": lead,
                                         "at": int(rng.integers(0, 256)),
                                         "stale": int(rng.random() < 0.2),
                                         "freq": int(rng.integers(-0x00600000, 0x00600000)) & MASK32,
                                         "rate": 0x40000000 + int(rng.integers(-0x4000, 0x4000))}))
                update_free[channel] = target + 2
    return lines


def stream_of(tracking):
    return trk.Stream(tracking, 0)


def epoch_block(stream, planned, channel, after):
    """Block of the channel's first epoch at or after a block, with the
    commits planned so far taking effect at their intended blocks."""
    commits = sorted((commit for commit in planned if commit.channel == channel), key=lambda commit: commit.block)
    reports = trk.run(stream, commits, after + 70).reports
    blocks = [report.block for report in reports if report.epoch and report.block >= after]
    if not blocks:
        raise ValueError(f"channel {channel} has no epoch after block {after}")
    return blocks[0]


def engine_prep(args):
    entries = read_case(args.case)
    os.makedirs(args.out, exist_ok=True)
    run = first(entries, "run")
    horizon = int(run["blocks"])
    needed = (horizon + 8) * BLOCK
    time_start = int(run.get("time_start", 4096))
    rng = case_rng(entries, 1)

    made = None
    if first(entries, "sky"):
        made = sky_from_case(entries)
        _, tracking = tracking_stream(made, time_start)
    else:
        tracking = replica_stream(first(entries, "replica"), needed)
    if tracking.size < needed:
        raise ValueError(f"stream holds {tracking.size} samples, {needed} needed")
    tracking = tracking[:needed]
    write_stream(args.out, tracking)

    # Random sections become ordinary lines
    expanded = []
    for kind, values in entries:
        if kind == "random":
            expanded.extend(random_lines(values, len(made.satellites) if made else 0, rng))
        else:
            expanded.append((kind, values))
    entries = expanded

    # Commits and loop updates in issue order
    events = []
    planned = []
    channel_sat = {}
    order = 0
    for kind, values in entries:
        if kind not in ("full", "rate", "disable", "update", "auto"):
            continue
        if kind == "auto":
            for channel in channel_list(values["channels"]):
                block = int(values["block"]) + (channel if values.get("stagger") else 0)
                line = dict(values)
                line.pop("channels")
                if "sats" in values:
                    line["sat"] = channel % int(values["sats"])
                if "epoch_positions" in values:
                    positions = [int(p) for p in str(values["epoch_positions"]).split(",")]
                    line["epoch_position"] = positions[channel_list(values["channels"]).index(channel) % len(positions)]
                    line["epoch_blocks"] = 1
                program = program_for(line, made, block, time_start, rng)
                channel_sat[channel] = line.get("sat")
                at = int(values.get("at", rng.integers(0, 200)))
                events.append((block * SLOTS_PER_BLOCK + at, order, "C", channel, trk.FULL, register_row(program)))
                planned.append(trk.Commit(block=block, channel=channel, kind=trk.FULL, program=program))
                order += 1
            continue

        channel = int(values["ch"])
        at = int(values["at"]) if "at" in values else int(rng.integers(0, 200))
        if "at_epoch" in values:
            block = epoch_block(stream_of(tracking), planned, channel, int(values["at_epoch"]))
            block += int(values.get("delta", 0))
        else:
            block = int(values.get("block", values.get("target", 0)))
        if kind == "full":
            program = program_for(values, made, block, time_start, rng)
            channel_sat[channel] = values.get("sat")
            events.append((block * SLOTS_PER_BLOCK + at, order, "C", channel, trk.FULL, register_row(program)))
            planned.append(trk.Commit(block=block, channel=channel, kind=trk.FULL, program=program))
        elif kind == "rate":
            freq, rate = rate_words(values, made, channel_sat.get(channel), block, time_start)
            events.append((block * SLOTS_PER_BLOCK + at, order, "C", channel, trk.RATE,
                           [0, 0, 0, rate, 0, freq, 0, 0]))
            planned.append(trk.Commit(block=block, channel=channel, kind=trk.RATE, carr_freq=freq, code_rate=rate))
        elif kind == "disable":
            events.append((block * SLOTS_PER_BLOCK + at, order, "C", channel, trk.DISABLE, [0] * 8))
            planned.append(trk.Commit(block=block, channel=channel, kind=trk.DISABLE))
        else:
            target = block
            lead = int(values.get("lead", 2))
            freq, rate = rate_words(values, made, channel_sat.get(channel), target, time_start)
            events.append(((target - lead) * SLOTS_PER_BLOCK + at, order, "U", channel,
                           int(values.get("stale", 0)), [target, freq, rate]))
        order += 1

    # A sleep holds the engines during the fill of its stop block, so that
    # block is the first left unprocessed.
    for kind, values in entries:
        if kind == "sleep":
            slot = int(values["block"]) * SLOTS_PER_BLOCK + HOLD_OFFSET
            jump = int(values.get("jump", 0)) * SLOTS_PER_BLOCK + int(values.get("jump_slots", 0))
            events.append((slot, order, "S", jump, int(values.get("again", 0)), [int(values.get("answer", 0))]))
            order += 1

    latches = latch_list(entries, horizon, rng)
    lines = []
    for slot, _, tag, channel, kind, row in sorted(events, key=lambda event: (event[0], event[1])):
        lines.append(f"{tag} {slot} {channel} {kind} " + " ".join(str(int(value)) for value in row))
    switch = 0
    for block, position in latches:
        lines.append(f"L {switch} {block} {position}")
        switch = (block + LATCH_HOLD_BLOCKS) * SLOTS_PER_BLOCK
    lines.append(f"L {switch} -1 0")
    lines.append(f"E {(horizon + 4) * SLOTS_PER_BLOCK}")
    with open(os.path.join(args.out, "stimulus.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    plan = {
        "case": os.path.basename(args.case),
        "horizon": horizon,
        "latches": latches,
        "covers": [values.get("name") for kind, values in entries if kind == "cover"],
        "replica": first(entries, "replica"),
    }
    with open(os.path.join(args.out, "plan.json"), "w") as handle:
        json.dump(plan, handle, indent=1)
    print(f"trk_case: {len(events)} commits and updates, {len(latches)} latches, {tracking.size} samples")
    return 0


# ------------------------------------------------------------------------------
# Checks
# ------------------------------------------------------------------------------

class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.reported = 0

    def check(self, condition, name, detail=""):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            if self.reported < 40:
                print(f"ERROR {name} {detail}".rstrip())
            self.reported += 1
        return condition

    def note(self, text):
        print(f"trk_case: {text}")

    def done(self):
        print(f"trk_case: {self.passed} checks passed, {self.failed} failed")
        return 1 if self.failed or not self.passed else 0


def best_outcome(judge, outcomes):
    """Judge every allowed outcome on a tally of its own, holding back its
    report, and print the report of the first that passes or else of the
    closest. Returns that tally and outcome and the number that pass."""
    judged = []
    for outcome in outcomes:
        tally = Tally()
        text = io.StringIO()
        with contextlib.redirect_stdout(text):
            judge(tally, outcome)
        judged.append((tally, text.getvalue(), outcome))
    passing = [item for item in judged if not item[0].failed]
    tally, text, outcome = passing[0] if passing else min(judged, key=lambda item: item[0].failed)
    sys.stdout.write(text)
    return tally, outcome, len(passing)


def read_rows(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [[int(value) for value in line.split()] for line in handle if line.strip()]


def commit_from_log(row):
    block, channel, kind, g2_init, chip, frac, rate, phase, freq, spacing, mode = row[:11]
    if kind == trk.FULL:
        return trk.Commit(block=block, channel=channel, kind=kind,
                          program=trk.Program.from_registers(g2_init, chip, frac, rate, phase, freq, spacing, mode))
    if kind == trk.RATE:
        return trk.Commit(block=block, channel=channel, kind=kind, carr_freq=freq, code_rate=rate)
    return trk.Commit(block=block, channel=channel, kind=kind)


@dataclasses.dataclass
class ChannelHistory:
    """Generation and enable state per block from the host commits alone."""
    commits: list

    def state_at(self, channel, block):
        generation = 0
        enabled = False
        for commit in self.commits:
            if commit.channel != channel or commit.block > block:
                continue
            if commit.kind == trk.FULL:
                generation = (generation + 1) & 0xFF
                enabled = True
            elif commit.kind == trk.DISABLE:
                enabled = False
        return generation, enabled


def merge_updates(commits, updates, offsets):
    """Loop updates as RATE commits at their target block, after the host
    commits of that block, when their generation is still current."""
    history = ChannelHistory(commits)
    merged = list(commits)
    applied = []
    dropped = []
    for channel, generation, target, freq, rate in updates:
        model_generation, enabled = history.state_at(channel, target)
        current = enabled and ((model_generation + offsets.get(channel, 0)) & 0xFF) == generation
        if current:
            merged.append(trk.Commit(block=target, channel=channel, kind=trk.RATE, carr_freq=freq, code_rate=rate))
            applied.append((channel, target))
        else:
            dropped.append((channel, target))
    order = {id(commit): index for index, commit in enumerate(merged)}
    merged.sort(key=lambda commit: (commit.block, order[id(commit)]))
    return merged, applied, dropped


def generation_offsets(commits, rtl_reports):
    """Per channel, RTL generation minus model generation at the first FULL."""
    offsets = {}
    first_full = {}
    for commit in commits:
        if commit.kind == trk.FULL and commit.channel not in first_full:
            first_full[commit.channel] = commit.block
    for row in rtl_reports:
        _, block, channel, generation = row[:4]
        if channel in first_full and block == first_full[channel] and channel not in offsets:
            offsets[channel] = (generation - 1) & 0xFF
    return offsets


def deal(channels):
    """Engine of each scheduled channel: alternately, in ascending order."""
    return {channel: index % ENGINES for index, channel in enumerate(sorted(channels))}


def compare_lists(tally, name, got, want):
    mismatch = next((index for index, (a, b) in enumerate(zip(got, want)) if a != b), None)
    ok = tally.check(mismatch is None, f"{name}: first difference at entry {mismatch}",
                     f"got {got[mismatch] if mismatch is not None else ''} "
                     f"want {want[mismatch] if mismatch is not None else ''}")
    tally.check(len(got) == len(want), f"{name}: {len(got)} entries, {len(want)} expected")
    return ok and len(got) == len(want)


def rtl_report_key(row):
    return (row[1], row[2])


def engine_check(args):
    tally = Tally()
    with open(os.path.join(args.dir, "plan.json")) as handle:
        plan = json.load(handle)
    horizon = plan["horizon"]
    tracking = np.fromfile(os.path.join(args.dir, "tracking.bin"), dtype=np.uint8)
    stream = trk.Stream(tracking, 0)
    latches = [block * BLOCK + position for block, position in plan["latches"]]

    commits = [commit_from_log(row) for row in read_rows(os.path.join(args.dir, "commits.log"))]
    commits = [commit for commit in commits if commit.block <= horizon]
    updates = [tuple(row[:6]) for row in read_rows(os.path.join(args.dir, "updates.log"))]
    rtl_dumps = read_rows(os.path.join(args.dir, "dumps.log"))
    rtl_reports = read_rows(os.path.join(args.dir, "reports.log"))
    rtl_masks = read_rows(os.path.join(args.dir, "masks.log"))
    rtl_busy = read_rows(os.path.join(args.dir, "busy.log"))
    tally.check(len(commits) > 0, "commit log is empty")

    sleep_rows = read_rows(os.path.join(args.dir, "sleeps.log"))
    sleeps = [trk.Sleep(stop=row[0], resume=row[1]) for row in sleep_rows]
    starts = [row[2] for row in sleep_rows]

    offsets = generation_offsets(commits, rtl_reports)
    for channel, offset in sorted(offsets.items()):
        if offset:
            tally.note(f"channel {channel} starts at generation {(offset + 1) & 0xFF} after its first FULL commit")
    updates, moved = updates_at_stop(updates, sleeps, starts)
    merged, applied, dropped = merge_updates(commits, updates, offsets)
    prop_rows = read_rows(os.path.join(args.dir, "props.log"))
    merged = resume_rates(merged, prop_rows, sleep_rows)
    result = trk.run(stream, merged, horizon, latches, sleeps=sleeps)
    tally.note(f"model: {len(result.dumps)} dumps, {len(result.reports)} reports, "
               f"{len(applied)} loop updates applied, {len(dropped)} dropped")

    # Schedule and masks
    schedule = {block: sorted(channels) for block, channels in result.schedule.items()}
    first_block = min((commit.block for commit in commits), default=0)
    masks = {}
    for block, mask, _ in rtl_masks:
        tally.check(block not in masks, f"mask for block {block} given twice")
        masks[block] = mask
    for block in range(first_block, horizon + 1):
        want = sum(1 << channel for channel in schedule.get(block, []))
        if block in masks or want:
            tally.check(masks.get(block) == want, f"mask of block {block}",
                        f"got {masks.get(block, 'none'):} want {want:06x}")

    # Block reports
    want_reports = {}
    for report in result.reports:
        if report.block > horizon:
            continue
        wraps = report.wraps + report.wraps_after if report.latch else report.wraps
        epoch = report.epoch or report.epoch_after if report.latch else report.epoch
        generation = (report.generation + offsets.get(report.channel, 0)) & 0xFF
        fields = [generation, int(report.restart), wraps, int(epoch), int(report.latch)]
        if report.latch:
            fields += [report.wraps_after, int(report.epoch_after), report.latch_carr_phase, report.latch_chip,
                       report.latch_code_frac, report.latch_carr_freq]
        want_reports[(report.block, report.channel)] = fields
    got_reports = {}
    for row in rtl_reports:
        engine, block, channel = row[0], row[1], row[2]
        if block > horizon:
            continue
        key = (block, channel)
        tally.check(key not in got_reports, f"report for block {block} channel {channel} given twice")
        fields = row[3:8]
        if row[7]:
            fields = row[3:14]
        got_reports[key] = fields
        expected_engine = deal(schedule.get(block, [])).get(channel)
        tally.check(engine == expected_engine, f"report of channel {channel} block {block} from engine {engine}",
                    f"dealing gives engine {expected_engine}")
    missing = sorted(set(want_reports) - set(got_reports))
    extra = sorted(set(got_reports) - set(want_reports))
    tally.check(not missing, f"{len(missing)} block reports missing", f"first {missing[:3]}")
    tally.check(not extra, f"{len(extra)} unexpected block reports", f"first {extra[:3]}")
    names = "generation restart wraps epoch latch wraps_after epoch_after phase chip frac freq".split()
    bad = 0
    for key in sorted(set(want_reports) & set(got_reports)):
        got, want = got_reports[key], want_reports[key]
        if got != want:
            field = next(index for index, (a, b) in enumerate(zip(got, want)) if a != b) if len(got) == len(want) \
                else 4
            bad += 1
            tally.check(False, f"report block {key[0]} channel {key[1]}: {names[field]}", f"got {got} want {want}")
    tally.check(bad == 0 and len(want_reports) > 0, f"{len(want_reports)} block reports compared, {bad} differ")

    # Dumps, per channel in epoch order
    want_dumps = {}
    for dump in result.dumps:
        if dump.block <= horizon:
            generation = (dump.generation + offsets.get(dump.channel, 0)) & 0xFF
            want_dumps.setdefault(dump.channel, []).append(
                (generation, dump.block, dump.position, int(dump.host_loop)) + tuple(dump.acc))
    got_dumps = {}
    for row in rtl_dumps:
        engine, channel, generation, block, position, host_loop = row[:6]
        if block > horizon:
            continue
        got_dumps.setdefault(channel, []).append((generation, block, position, host_loop) + tuple(row[6:16]))
        expected_engine = deal(schedule.get(block, [])).get(channel)
        tally.check(engine == expected_engine, f"dump of channel {channel} block {block} from engine {engine}",
                    f"dealing gives engine {expected_engine}")
    total = 0
    for channel in sorted(set(want_dumps) | set(got_dumps)):
        total += len(want_dumps.get(channel, []))
        compare_lists(tally, f"channel {channel} dumps (generation, block, position, mode, P E L VE VL)",
                      got_dumps.get(channel, []), want_dumps.get(channel, []))
    tally.check(total > 0, "no dump expected in the run")
    tally.note(f"{total} dumps compared over blocks {first_block} to {horizon}")

    # Engine clock: 64 cycles per dealt channel in every block window, and
    # under 64 more for the first fetch and the last write-back, which is what
    # keeps four channels per engine within a quarter of the cycles.
    overhead = []
    for block, busy0, busy1 in rtl_busy:
        if block < first_block or block > horizon:
            continue
        dealt = deal(schedule.get(block, []))
        for engine, busy in enumerate((busy0, busy1)):
            work = 64 * sum(1 for value in dealt.values() if value == engine)
            tally.check(work <= busy < work + 64, f"engine {engine} busy {busy} cycles in block {block}",
                        f"{work} needed for its channels")
            if work:
                overhead.append(busy - work)
    if overhead:
        tally.note(f"engine busy beyond 64 cycles per channel: at most {max(overhead)} cycles per block")

    if plan.get("replica"):
        replica_check(tally, plan["replica"], rtl_dumps, horizon)
    sleep_check(tally, args.dir, sleeps, result, offsets)
    covers(tally, plan, result, commits, applied, dropped, sleeps, moved, prop_rows)
    return tally.done()


# ------------------------------------------------------------------------------
# Sleep checks
# ------------------------------------------------------------------------------

def updates_at_stop(updates, sleeps, starts):
    """A loop update stored before a propagation starts and aimed at the
    stop block or later is merged as if its target were the stop block."""
    out = []
    moved = []
    for channel, generation, target, freq, rate, slot in updates:
        for span, start in zip(sleeps, starts):
            if slot < start and target >= span.stop:
                moved.append((channel, target, span.stop))
                target = span.stop
                break
        out.append((channel, generation, target, freq, rate))
    return out, moved


def resume_rates(commits, props, sleep_rows):
    """The rates of each propagation answer as a RATE commit at block R,
    ahead of the host commits of that block. The bench answers with rates
    of its own for a hardware-loop channel, and the channel resumes with
    them. A request belongs to the sleep whose propagation cycles hold it."""
    merged = []
    for row in props:
        channel, cycle, carr_freq, code_rate = row[0], row[14], row[17], row[18]
        resume = [sleep[1] for sleep in sleep_rows if sleep[5] <= cycle <= sleep[6]][0]
        merged.append(trk.Commit(block=resume, channel=channel, kind=trk.RATE, carr_freq=carr_freq,
                                 code_rate=code_rate))
    merged.extend(commits)
    order = {id(commit): index for index, commit in enumerate(merged)}
    merged.sort(key=lambda commit: (commit.block, order[id(commit)]))
    return merged


def gold_at(g2_init, chip):
    """Registers after chip + 2 single steps from chip 0, and the history."""
    g1 = gold.ALL_ONES
    g2 = g2_init
    code = []
    for _ in range(gold.CODE_LENGTH):
        code.append(gold.stage(g1, 10) ^ gold.stage(g2, 10))
        g1 = gold.step_register(g1, gold.G1_TAP_MASK)
        g2 = gold.step_register(g2, gold.G2_TAP_MASK)
    g1 = gold.ALL_ONES
    g2 = g2_init
    for _ in range((chip + 2) % gold.CODE_LENGTH):
        g1 = gold.step_register(g1, gold.G1_TAP_MASK)
        g2 = gold.step_register(g2, gold.G2_TAP_MASK)
    history = [code[(chip + offset) % gold.CODE_LENGTH] for offset in (-2, -1, 0, 1)]
    return g1, g2, history


def sleep_check(tally, case_dir, sleeps, result, offsets):
    """Requests, answers, reports and context write-backs of every
    propagation against the model, channel by channel in ascending order."""
    props = read_rows(os.path.join(case_dir, "props.log"))
    reports = read_rows(os.path.join(case_dir, "prop_reports.log"))
    writes = read_rows(os.path.join(case_dir, "prop_writes.log"))
    want = result.propagations
    if not sleeps:
        tally.check(not props and not reports and not writes, "propagation without a sleep")
        return
    tally.check(len(props) == len(want), f"{len(props)} propagation requests, {len(want)} expected")
    tally.check(len(reports) == len(want), f"{len(reports)} propagation reports, {len(want)} expected")
    tally.check(len(writes) == trk_context_words() * len(want),
                f"{len(writes)} context words written, {trk_context_words() * len(want)} expected")

    programs = {}
    for prop, row, report in zip(want, props, reports):
        name = f"propagation of channel {prop.channel} at stop block {prop.stop}"
        request = [prop.channel, prop.samples, prop.carr_phase, prop.carr_freq, prop.code_chip, prop.code_frac,
                   prop.code_rate, int(prop.start_epoch)]
        tally.check(row[:8] == request, f"{name}: request", f"got {row[:8]} want {request}")
        program = [commit.program for commit in result.commits
                   if commit.kind == trk.FULL and commit.channel == prop.channel and commit.block <= prop.stop][-1]
        generation, _ = ChannelHistory(result.commits).state_at(prop.channel, prop.stop)
        mode = [int(program.host_loop), (generation + offsets.get(prop.channel, 0)) & 0xFF]
        tally.check(row[15:17] == mode, f"{name}: mode and generation", f"got {row[15:17]} want {mode}")
        rates = [prop.carr_freq, prop.code_rate]
        if not program.host_loop:
            rates = [(prop.carr_freq + 64 * (prop.channel + 1)) & MASK32, (prop.code_rate + prop.channel + 1) & MASK32]
        tally.check(row[17:19] == rates, f"{name}: bench rates", f"got {row[17:19]} want {rates}")
        answer = [prop.new_carr_phase, prop.new_code_chip, prop.new_code_frac, prop.chip_steps, prop.carr_cycles,
                  prop.code_epochs]
        tally.check(row[8:14] == answer, f"{name}: bench answer", f"got {row[8:14]} want {answer}")
        tally.check(report[:3] == [prop.channel, prop.report_cycles, prop.report_epochs], f"{name}: report",
                    f"got {report[:3]} want {[prop.channel, prop.report_cycles, prop.report_epochs]}")
        tally.check((prop.code_chip + prop.chip_steps) % gold.CODE_LENGTH == prop.new_code_chip,
                    f"{name}: chip steps do not lead to the new chip")
    tally.note(f"{len(want)} propagations over {len(sleeps)} sleeps compared")

    # Context words, in word order per channel
    for commit in result.commits:
        if commit.kind == trk.FULL:
            programs.setdefault(commit.channel, []).append(commit)
    for index, prop in enumerate(want):
        rows = writes[index * trk_context_words():(index + 1) * trk_context_words()]
        name = f"context of channel {prop.channel} after stop block {prop.stop}"
        if len(rows) < trk_context_words() or index >= len(props):
            break
        tally.check([row[0] for row in rows] == [prop.channel] * len(rows), f"{name}: channel of the writes")
        tally.check([row[1] for row in rows] == list(range(len(rows))), f"{name}: word order")
        words = [row[2] for row in rows]
        program = [commit.program for commit in programs.get(prop.channel, []) if commit.block <= prop.stop][-1]
        g1, g2, history = gold_at(program.g2_init, prop.new_code_chip)
        code_word = prop.new_code_chip | (g1 << 10) | (g2 << 20)
        history_bits = sum(bit << position for position, bit in enumerate(history))
        dynamic = history_bits | (1 << CTX_FIRST_EPOCH_BIT)
        expected = [prop.new_carr_phase, props[index][17], prop.new_code_frac, props[index][18], code_word]
        tally.check(words[:5] == expected, f"{name}: phases, rates and Gold state",
                    f"got {[hex(w) for w in words[:5]]} want {[hex(w) for w in expected]}")
        tally.check(words[5] & 0x3FF == program.g2_init, f"{name}: G2_INIT kept")
        tally.check(words[6] == dynamic, f"{name}: history and flags", f"got {words[6]:#x} want {dynamic:#x}")
        tally.check(all(word == 0 for word in words[7:]), f"{name}: accumulators not cleared")


CTX_FIRST_EPOCH_BIT = 7


def trk_context_words():
    return 13


def replica_check(tally, replica, rtl_dumps, horizon):
    """Prompt sums of a channel aligned with a noise-free code stream, from
    the wipeoff table at phase 0 alone: I' = 5v and Q' = 3v per chip."""
    channel = int(replica["channel"])
    value = int(replica.get("value", 3))
    length = int(round(gold.CODE_LENGTH / float(replica["rate"])))
    half = 1 << (trk.ACC_BITS - 1)
    wrap = lambda total: ((total + half) % (2 * half)) - half
    want = (wrap(5 * value * length), wrap(3 * value * length))
    got = [tuple(row[6:8]) for row in rtl_dumps if row[1] == channel and row[3] <= horizon]
    tally.check(len(got) > 0, f"no dump of replica channel {channel}")
    for index, sums in enumerate(got):
        tally.check(sums == want, f"replica channel {channel} dump {index}: prompt {sums}", f"want {want}")
    tally.note(f"replica channel {channel}: {len(got)} dumps with prompt {want} "
               f"from {length} samples of {5 * value * length} and {3 * value * length}")


def covers(tally, plan, result, commits, applied, dropped, sleeps=(), moved=(), prop_rows=()):
    """Stimulus goals of the case, from the model run with the logged blocks."""
    props = result.propagations
    resumes = {span.resume for span in sleeps}
    stops = {span.stop for span in sleeps}
    latch_reports = [report for report in result.reports if report.latch]
    dump_blocks = {(dump.channel, dump.block) for dump in result.dumps}
    full_blocks = [(commit.channel, commit.block) for commit in commits if commit.kind == trk.FULL]
    host_blocks = {(commit.channel, commit.block, commit.kind) for commit in commits}
    facts = {
        "dump_positions": len({dump.position for dump in result.dumps}) == BLOCK,
        "latch_positions": len({position for _, position in plan["latches"]}) == BLOCK,
        "epoch_after_latch": any(report.epoch_after for report in latch_reports),
        "epoch_before_latch": any(report.epoch for report in latch_reports),
        "wraps_after_latch": any(report.wraps_after for report in latch_reports),
        "negative_wraps": any(report.wraps < 0 for report in result.reports),
        "full_after_dump": any((channel, block - 1) in dump_blocks for channel, block in full_blocks),
        "rate": any(commit.kind == trk.RATE for commit in commits),
        "disable": any(commit.kind == trk.DISABLE for commit in commits),
        "update_applied": bool(applied),
        "update_dropped": bool(dropped),
        "update_meets_rate": any((channel, block, trk.RATE) in host_blocks for channel, block in applied),
        "update_meets_full": any((channel, block, trk.FULL) in host_blocks for channel, block in dropped),
        "sleep": bool(props),
        "sleep_twice": len(sleeps) >= 2,
        "sleep_short": any(span.resume - span.stop <= 9 for span in sleeps),
        "sleep_restop": bool(resumes & stops),
        "start_epoch": any(prop.start_epoch for prop in props),
        "start_wrap_up": any(prop.start_wrap > 0 for prop in props),
        "start_wrap_down": any(prop.start_wrap < 0 for prop in props),
        "negative_cycles": any(prop.carr_cycles < 0 for prop in props),
        "update_at_stop": any((channel, stop) in applied for channel, _, stop in moved),
        "commit_at_resume": any(commit.block in resumes for commit in commits),
        "full_at_resume": any(commit.block in resumes and commit.kind == trk.FULL for commit in commits),
        "disable_at_resume": any(commit.block in resumes and commit.kind == trk.DISABLE for commit in commits),
        "dump_after_resume": any(any(span.resume <= dump.block for span in sleeps) for dump in result.dumps),
        "prop_hardware_loop": any(row[15] == 0 for row in prop_rows),
        "prop_host_loop": any(row[15] == 1 for row in prop_rows),
        "prop_negative_freq": any(row[15] == 0 and trk.signed(row[17], 32) < 0 for row in prop_rows),
    }
    for name in plan["covers"]:
        tally.check(facts.get(name, False), f"cover {name} not reached")


# ------------------------------------------------------------------------------
# Top level: stimulus
# ------------------------------------------------------------------------------

# Anchors of a MEAS_EN clear: the strobe of the epoch slot, the strobe of the
# last slot of the latch block, and the epoch's MEAS_HDR offered on W
CLEAR_ANCHORS = {"epoch": 0, "last": 1, "header": 2}


def place_epoch(made, sat_index, sample, time_start):
    """Set a satellite's code phase so that its code epoch falls between
    tracking samples sample - 1 and sample (sample centres)."""
    sat = made.satellites[sat_index]
    slot = 4 * sample - 0.5 - time_start
    chips = slot / sky.SLOTS_PER_CHIP + float(sat.doppler_cycles(slot)) / sky.CYCLES_PER_CHIP
    sat.code_phase = float((-chips) % gold.CODE_LENGTH)


def place_wrap(made, sat_index, sample, time_start):
    """Set a satellite's carrier phase so that it crosses a whole cycle
    between tracking samples sample - 1 and sample."""
    sat = made.satellites[sat_index]
    slot = 4 * sample - 0.5 - time_start
    sat.carrier_phase = float((-sat.doppler_cycles(slot)) % 1.0)


def top_prep(args):
    entries = read_case(args.case)
    os.makedirs(args.out, exist_ok=True)
    top = first(entries, "top")
    time_start = int(top["time_start"])
    period = int(top.get("period_ms", 0))
    first_epoch = int(top.get("first_epoch_ms", 0)) * SLOTS_PER_MS
    made = sky_from_case(entries)

    # Epoch placements for the latch split
    for kind, values in entries:
        if kind in ("epoch_after", "wrap_after"):
            epoch_slot = first_epoch + int(values.get("epoch", 0)) * period * SLOTS_PER_MS
            sample = epoch_slot // 4 + int(values["samples"])
            if "doppler" in values:
                made.satellites[int(values["sat"])].doppler = float(values["doppler"])
            if kind == "epoch_after":
                place_epoch(made, int(values["sat"]), sample, time_start)
            else:
                place_wrap(made, int(values["sat"]), sample, time_start)
    made.fill_symbols()

    stimulus, tracking = tracking_stream(made, time_start)
    samples.write(os.path.join(args.out, "stimulus.bin"), stimulus)
    write_stream(args.out, tracking)
    with open(os.path.join(args.out, "truth.json"), "w") as handle:
        json.dump(sky.truth(made), handle)

    # Channel programs for a few candidate blocks around each intended one
    rng = case_rng(entries, 2)
    programs = []
    loop_init = []
    for kind, values in entries:
        if kind != "channels":
            continue
        channels = channel_list(values["list"])
        block = int(values["block"])
        step = int(values.get("step", 2))
        for index, channel in enumerate(channels):
            line = dict(values)
            line["sat"] = int(values.get("sat_first", 0)) + index
            if line["sat"] >= len(made.satellites):
                raise ValueError(f"channel {channel} has no satellite")
            if "loop" in values and values["loop"] == "alternate":
                line["loop"] = "host" if index % 2 == 0 else "hw"
            intended = block + index * step
            for candidate in range(intended, intended + 6):
                program = program_for(line, made, candidate, time_start, rng)
                programs.append([channel, candidate] + register_row(program))
            sat = made.satellites[line["sat"]]
            carrier_hz = float(sat.doppler) + float(line.get("doppler_error", 0.0))
            loop_init.append((channel, intended, carrier_hz, line["sat"]))

    with open(os.path.join(args.out, "programs.txt"), "w") as handle:
        for row in programs:
            handle.write(" ".join(str(int(value)) for value in row) + "\n")
    with open(os.path.join(args.out, "loop_init.txt"), "w") as handle:
        for channel, intended, carrier_hz, _ in loop_init:
            bits = int.from_bytes(np.float64(carrier_hz).tobytes(), "little")
            handle.write(f"{channel} {intended} {bits:016x}\n")

    settings = {
        "time_start": time_start,
        "period_ms": period,
        "first_epoch": first_epoch,
        "meas_write": first_epoch - SLOTS_PER_MS // 2 if period else 0,
        "end_slot": int(round(float(top["end_ms"]) * SLOTS_PER_MS)),
        "horizon": int(round(float(top["end_ms"]) * SLOTS_PER_MS)) // SLOTS_PER_BLOCK - 8,
        "ring_size": int(top.get("ring_size", 1024)),
        "dummy_slots": int(top.get("dummy_slots", 2048)),
    }
    if settings["horizon"] * BLOCK + 8 * BLOCK > tracking.size:
        raise ValueError("sky shorter than the run")
    with open(os.path.join(args.out, "top.txt"), "w") as handle:
        for key, value in settings.items():
            handle.write(f"{key} {value}\n")

    # MEAS_EN clears, each placed against an epoch and followed by a set
    with open(os.path.join(args.out, "clears.txt"), "w") as handle:
        for kind, values in entries:
            if kind == "clear":
                anchor = CLEAR_ANCHORS[values["anchor"]]
                handle.write(f"{int(values['epoch_ms']) * SLOTS_PER_MS} {anchor} {int(values.get('offset', 0))} "
                             f"{int(values.get('set_after', 300))}\n")
    meta = {"case": os.path.basename(args.case), "settings": settings, "loop_init": loop_init,
            "checks": {values.get("name"): values for kind, values in entries if kind == "check"},
            "covers": [values.get("name") for kind, values in entries if kind == "cover"]}
    with open(os.path.join(args.out, "plan.json"), "w") as handle:
        json.dump(meta, handle, indent=1)
    print(f"trk_case: {len(made.satellites)} satellites, {len(loop_init)} channels, "
          f"{stimulus.size} slots from {time_start}")
    return 0


# ------------------------------------------------------------------------------
# Top level: checks
# ------------------------------------------------------------------------------

def record_offsets(commits, got, horizon):
    """Per channel, the RTL generation of its first record minus the model's."""
    offsets = {}
    for record in got:
        if record.type not in (records.DUMP, records.MEAS) or record.channel in offsets:
            continue
        if record.type == records.DUMP:
            block = block_of(record, horizon)
        else:
            block = horizon
        fulls = sum(1 for commit in commits if commit.kind == trk.FULL and commit.channel == record.channel
                    and commit.block <= block)
        offsets[record.channel] = (record.generation - fulls) & 0xFF
    return offsets


def top_check(args):
    tally = Tally()
    with open(os.path.join(args.dir, "plan.json")) as handle:
        plan = json.load(handle)
    settings = plan["settings"]
    horizon = settings["horizon"]
    # A loop started from an acquisition result has its start frequency logged
    started = {row[0]: np.frombuffer(row[1].to_bytes(8, "little"), dtype=np.float64)[0]
               for row in read_rows(os.path.join(args.dir, "loop_start.txt"))}
    plan["loop_init"] = [(channel, block, float(started.get(channel, carrier_hz)), sat)
                         for channel, block, carrier_hz, sat in plan["loop_init"]]
    tracking = np.fromfile(os.path.join(args.dir, "tracking.bin"), dtype=np.uint8)
    stream = trk.Stream(tracking, 0)

    commits = [commit_from_log(row) for row in read_rows(os.path.join(args.dir, "commits.log"))]
    tally.check(len(commits) > 0, "commit log is empty")
    ring_path = os.path.join(args.dir, "ring.hex")
    got = records.read_hex(ring_path) if os.path.exists(ring_path) else []
    tally.check(len(got) > 0, "no record in the measurement ring")
    meas_rows = read_rows(os.path.join(args.dir, "meas.log"))
    ctrl_rows = read_rows(os.path.join(args.dir, "meas_ctrl.log"))
    epochs = []
    if ctrl_rows:
        epochs = clear_outcomes(tally, settings, commits, ctrl_rows, got, horizon)
    elif meas_rows:
        before, after = meas_rows[0][:2]
        epochs = tbase.epoch_slots(before, settings["period_ms"], horizon * SLOTS_PER_BLOCK)
        tally.check(epochs == tbase.epoch_slots(after, settings["period_ms"], horizon * SLOTS_PER_BLOCK),
                    "MEAS_EN write too close to an epoch boundary")
        tally.check(bool(epochs) and epochs[0] == settings["first_epoch"], "first measurement epoch",
                    f"{epochs[:1]} want {settings['first_epoch']}")

    # SEQ steps by one over the whole ring
    steps = {(b.seq - a.seq) & 0xFF for a, b in zip(got, got[1:])}
    tally.check(steps <= {1}, "SEQ does not step by one", f"steps {sorted(steps)}")

    offsets = record_offsets(commits, got, horizon)
    for channel, offset in sorted(offsets.items()):
        if offset:
            tally.note(f"channel {channel} starts at generation {(offset + 1) & 0xFF} after its first FULL commit")
    in_range = [commit for commit in commits if commit.block <= horizon]
    expected = hwloop.expected_records(stream, in_range, horizon, epochs, offsets)
    result = expected["closed"].tracking()
    want_loop, want_tbase = expected["loop"], expected["tbase"]

    # DUMP and DISC per channel, in epoch order and exactly once
    got_loop = {}
    got_tbase = []
    for record in got:
        if record.type in (records.DUMP, records.DISC):
            if block_of(record, horizon) <= horizon:
                got_loop.setdefault(record.channel, []).append(record)
        elif record.type in (records.MEAS_HDR, records.MEAS):
            got_tbase.append(record)
    total = 0
    for channel in sorted(set(want_loop) | set(got_loop)):
        want = [record.without_seq() for record in want_loop.get(channel, [])]
        have = [record.without_seq() for record in got_loop.get(channel, [])]
        total += len(want)
        compare_lists(tally, f"channel {channel} DUMP and DISC records", have, want)
        blocks = [block_of(record, horizon) for record in got_loop.get(channel, []) if record.type == records.DUMP]
        tally.check(all(b > a for a, b in zip(blocks, blocks[1:])), f"channel {channel} DUMP blocks not increasing")
    tally.note(f"{total} DUMP and DISC records compared")

    # MEAS_HDR and MEAS in epoch order
    if epochs:
        want = [record.without_seq() for record in want_tbase]
        have = [record.without_seq() for record in got_tbase][:len(want)]
        compare_lists(tally, "MEAS_HDR and MEAS records", have, want)
        count = sum(1 for record in want_tbase if record.type == records.MEAS_HDR)
        tally.note(f"{count} measurement epochs compared, {len(want)} records")
        split_cases(tally, plan, result)

    if "truth" in plan["checks"]:
        truth_checks(tally, args.dir, plan, got_tbase, commits)
    if "loop" in plan["checks"]:
        loop_checks(tally, plan, stream, commits, horizon)
    return tally.done()


def scheduled_count(commits):
    """Channels scheduled per block from the logged commits."""
    changes = sorted((commit.block, commit.kind, commit.channel) for commit in commits if commit.kind != trk.RATE)

    def count(block):
        enabled = set()
        for start, kind, channel in changes:
            if start > block:
                break
            if kind == trk.FULL:
                enabled.add(channel)
            else:
                enabled.discard(channel)
        return len(enabled)
    return count


def clear_outcomes(tally, settings, commits, rows, got, horizon):
    """Epochs written under the logged MEAS_CTRL writes. An open epoch
    counts as written when its MEAS_HDR is in the ring, and the comparison
    then asks for every one of its records."""
    writes = [(bool(row[0]), row[1], bool(row[2])) for row in rows]
    last_slot = horizon * SLOTS_PER_BLOCK
    outcomes = tbase.epoch_outcomes(writes, settings["period_ms"], last_slot, scheduled_count(commits))
    seen = {records.decode_meas_hdr(record)["latch_time"] for record in got if record.type == records.MEAS_HDR}
    epochs = []
    for slot, outcome in sorted(outcomes.items()):
        written = slot in seen
        if outcome == tbase.WRITTEN:
            tally.check(written, f"epoch at slot {slot} has no MEAS_HDR")
        elif outcome == tbase.CANCELLED:
            tally.check(not written, f"cancelled epoch at slot {slot} has a MEAS_HDR")
        tally.note(f"epoch at slot {slot}: {outcome}, {'written' if written else 'not written'}")
        if written and outcome != tbase.CANCELLED:
            epochs.append(slot)
    for slot in sorted(seen):
        if slot <= last_slot:
            tally.check(slot in outcomes, f"MEAS_HDR at slot {slot}, which is no epoch")
    tally.check(any(outcome == tbase.WRITTEN for outcome in outcomes.values()), "no epoch must be written")
    return epochs


def block_of(record, horizon):
    """Full block number of a DUMP or DISC record from its 16-bit field."""
    low = record.words[1] & 0xFFFF
    block = (horizon & ~0xFFFF) | low
    if block > horizon + 0x8000:
        block -= 0x10000
    return block


def split_cases(tally, plan, result):
    latch_reports = [report for report in result.reports if report.latch]
    for name in plan["covers"]:
        if name == "epoch_after_latch":
            tally.check(any(report.epoch_after for report in latch_reports), "cover epoch_after_latch not reached")
        elif name == "wraps_after_latch":
            tally.check(any(report.wraps_after for report in latch_reports), "cover wraps_after_latch not reached")
        elif name == "epoch_at_latch":
            tally.check(any(report.epoch and not report.epoch_after for report in latch_reports),
                        "cover epoch_at_latch not reached")


def truth_checks(tally, case_dir, plan, got_tbase, commits):
    """Measurement records against the sky truth within the case tolerances."""
    limits = plan["checks"]["truth"]
    made = sky.load_truth(os.path.join(case_dir, "truth.json"))
    time_start = plan["settings"]["time_start"]
    settle = float(limits.get("settle_ms", 50.0)) * SLOTS_PER_MS
    phase_settle = float(limits.get("phase_settle_ms", 150.0)) * SLOTS_PER_MS
    code_limit = float(limits.get("code_chips", 0.2))
    freq_limit = float(limits.get("freq_hz", 15.0))
    phase_limit = float(limits.get("phase_cycles", 0.15))
    lock_ms = float(limits.get("lock_ms", 300.0))
    sats = {channel: sat_index for channel, _, _, sat_index in plan["loop_init"]}
    starts = {}
    for commit in commits:
        if commit.kind == trk.FULL:
            starts[commit.channel] = commit.block

    header = None
    series = {}
    for record in got_tbase:
        if record.type == records.MEAS_HDR:
            header = records.decode_meas_hdr(record)
            continue
        meas = records.decode_meas(record)
        channel = meas["channel"]
        if channel not in sats or header is None:
            continue
        series.setdefault(channel, []).append((header["latch_time"], meas))

    for channel, sat_index in sorted(sats.items()):
        sat = made.satellites[sat_index]
        start_block = starts[channel]
        start_slot = start_block * SLOTS_PER_BLOCK + 1.5 - time_start
        start_epoch = int(sat.code_epoch_at(int(math.floor(start_slot))))
        locked_from = start_block * SLOTS_PER_BLOCK + settle
        phase_from = start_block * SLOTS_PER_BLOCK + phase_settle
        code_offsets = []
        phase_residuals = []
        freq_errors = []
        span = []
        phase_span = []
        for latch_time, meas in series.get(channel, []):
            if latch_time < locked_from:
                continue
            slot = latch_time + 1.5 - time_start
            chips, fraction = sat.code_position(np.int64(math.floor(slot)))
            whole = int(chips) + float(fraction) + (slot - math.floor(slot)) / 16.0
            truth_chips = whole - start_epoch * gold.CODE_LENGTH
            nco_chips = meas["code_epochs"] * gold.CODE_LENGTH + meas["chip"] + meas["code_frac"] / 2**32
            code_offsets.append(nco_chips - truth_chips)
            freq = trk.signed(meas["carr_freq"], 32) * 4.092e6 / 2**32
            freq_errors.append(freq - float(sat.doppler_at(slot)))
            nco_cycles = meas["carrier_cycles"] + meas["carr_phase"] / 2**32
            if latch_time >= phase_from:
                phase_residuals.append(nco_cycles - float(sat.carrier_cycles_at(slot)))
                phase_span.append(latch_time)
            span.append(latch_time)
        if not tally.check(len(span) >= 2, f"channel {channel}: too few measurements to judge lock"):
            continue
        locked = (phase_span[-1] - phase_span[0]) / SLOTS_PER_MS if len(phase_span) >= 2 else 0.0
        tally.check(locked >= lock_ms - 1e-6, f"channel {channel}: carrier phase lock shown over {locked:.0f} ms",
                    f"{lock_ms:.0f} ms required")
        # A commit near the end of a code period may count one epoch more
        # or less than the truth, which is a constant whole code.
        code = np.array(code_offsets)
        codes = np.round(code / gold.CODE_LENGTH)
        tally.check(bool(np.all(codes == codes[0])), f"channel {channel}: code epoch count slipped",
                    f"whole codes {sorted(set(codes.tolist()))}")
        code -= codes[0] * gold.CODE_LENGTH
        worst_code = float(np.max(np.abs(code)))
        tally.check(worst_code <= code_limit, f"channel {channel}: code error {worst_code:.3f} chip",
                    f"limit {code_limit}")
        worst_freq = float(np.max(np.abs(freq_errors)))
        tally.check(worst_freq <= freq_limit, f"channel {channel}: frequency error {worst_freq:.2f} Hz",
                    f"limit {freq_limit}")
        worst_phase = float("nan")
        residual = np.array(phase_residuals)
        if tally.check(residual.size >= 2, f"channel {channel}: too few measurements after the phase settles"):
            # Two-quadrant PLL: the carrier is known modulo half a cycle.
            centre = np.angle(np.mean(np.exp(4j * np.pi * residual))) / (4 * np.pi)
            folded = (residual - centre + 0.25) % 0.5 - 0.25
            worst_phase = float(np.max(np.abs(folded)))
            step = float(np.max(np.abs(np.diff(residual))))
            tally.check(worst_phase <= phase_limit, f"channel {channel}: carrier phase residual {worst_phase:.3f} cycle",
                        f"limit {phase_limit}")
            tally.check(step < 0.5 - phase_limit, f"channel {channel}: carrier cycle slip",
                        f"largest step {step:.3f} cycle")
        print(f"figure: channel {channel} (C/N0 {sat.cn0:.0f} dB-Hz): code error at most {worst_code:.3f} chip and "
              f"frequency error at most {worst_freq:.2f} Hz over {(span[-1] - span[0]) / SLOTS_PER_MS:.0f} ms, "
              f"carrier phase residual at most {worst_phase:.3f} cycle over {locked:.0f} ms")


def loop_checks(tally, plan, stream, commits, horizon):
    """RATE words of the host-firmware model against loop.py, driven by the
    model's own discriminators and the logged commit blocks."""
    by_channel = {}
    for commit in commits:
        if commit.kind == trk.RATE:
            by_channel.setdefault(commit.channel, []).append(commit)
    full = [commit for commit in commits if commit.kind != trk.RATE]
    loops = {}
    for channel, _, carrier_hz, _ in plan["loop_init"]:
        loops[channel] = loop.HostLoop(channel, carrier_hz, latency=[c.block for c in by_channel.get(channel, [])])
    trk.run(stream, full, horizon, [], loops)
    for channel, logged in sorted(by_channel.items()):
        mine = [(c.block, c.carr_freq & MASK32, c.code_rate & MASK32) for _, _, c in loops[channel].history]
        theirs = [(c.block, c.carr_freq & MASK32, c.code_rate & MASK32) for c in logged if c.block <= horizon]
        compare_lists(tally, f"channel {channel} host loop F and V", theirs, mine[:len(theirs)])
        tally.check(len(theirs) >= 200, f"channel {channel}: only {len(theirs)} loop updates")


# ------------------------------------------------------------------------------
# Entry
# ------------------------------------------------------------------------------

def main(argv=None):
    parser = argparse.ArgumentParser(prog="trk_case.py")
    commands = parser.add_subparsers(dest="command", required=True)
    for name, handler in (("engine-prep", engine_prep), ("top-prep", top_prep)):
        command = commands.add_parser(name)
        command.add_argument("--case", required=True)
        command.add_argument("--out", required=True)
        command.set_defaults(handler=handler)
    for name, handler in (("engine-check", engine_check), ("top-check", top_check)):
        command = commands.add_parser(name)
        command.add_argument("--dir", required=True)
        command.set_defaults(handler=handler)
    args = parser.parse_args(argv)
    sky.tune_allocator()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
