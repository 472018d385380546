# ------------------------------------------------------------------------------
# cli.py  Command line for stimulus and expected files
# ------------------------------------------------------------------------------

import argparse
import dataclasses
import json
import os
import sys

import numpy as np

from . import fe
from . import hwloop
from . import loop
from . import records
from . import samples
from . import sky
from . import tbase
from . import trk

MS = sky.SLOTS_PER_MS


# ------------------------------------------------------------------------------
# Sky command
# ------------------------------------------------------------------------------

def parse_if(text):
    names = {"0": 0.0, "zero": 0.0, "plus": sky.IF_HZ, "minus": -sky.IF_HZ}
    if text in names:
        return names[text]
    value = float(text)
    for allowed in (0.0, sky.IF_HZ, -sky.IF_HZ):
        if abs(value - allowed) < 1.0:
            return allowed
    raise argparse.ArgumentTypeError("IF must be 0, plus, minus or +-4092000")


def add_sky_arguments(parser):
    parser.add_argument("--seed", required=True, help="seed name")
    parser.add_argument("--preset", default="four_sats", choices=sorted(sky.PRESETS))
    length = parser.add_mutually_exclusive_group()
    length.add_argument("--ms", type=float, default=20.0, help="duration in ms")
    length.add_argument("--slots", type=int, help="duration in slots")
    parser.add_argument("--if", dest="if_hz", type=parse_if, default=0.0)
    parser.add_argument("--bits", type=int, choices=(1, 2), default=2)
    parser.add_argument("--threshold", type=float, default=1.0, help="magnitude threshold in noise sigma")


def command_sky(args):
    slots = args.slots if args.slots is not None else int(round(args.ms * MS))
    made = sky.make_preset(args.preset, args.seed, slots, if_hz=args.if_hz, bits=args.bits,
                           threshold_sigma=args.threshold)
    sample_path, truth_path, seconds = sky.write(made, args.out, args.stem)
    print(f"{sample_path}: {made.slots} slots in {seconds:.2f} s")
    print(f"{truth_path}: {len(made.satellites)} satellites")
    return 0


# ------------------------------------------------------------------------------
# Case table
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class ChannelPlan:
    channel: int
    satellite: int
    block: int
    code_error: float = 0.0
    doppler_error: float = 0.0
    early: int = 0x80
    very_early: int = 0x100
    host_loop: bool = True


@dataclasses.dataclass
class Case:
    preset: str
    seed: str
    ms: float
    time_start: int = 4096
    if_hz: float = 0.0
    bits: int = 2
    path: fe.FeConfig = dataclasses.field(default_factory=fe.FeConfig)
    channels: list = dataclasses.field(default_factory=list)
    extra: list = dataclasses.field(default_factory=list)
    meas_period_ms: int = 0
    loop_latency: int = 0


def _four_channels(block=16, **fields):
    return [ChannelPlan(channel, index, block + index, **fields) for index, channel in enumerate((0, 5, 12, 23))]


def _commit_plan():
    """Channel 2 goes through every kind of commit around its epochs."""
    return [
        ("rate", 2, 90, -120.0, 0.0),
        ("rate", 2, 91, 35.0, 0.2),
        ("full", 2, 300, 1),
        ("disable", 2, 520),
        ("full", 2, 600, 1),
        ("rate", 7, 640, 60.0, -0.1),
    ]


CASES = {
    "fe_default": Case("four_sats", "fe_default", 20.0),
    "fe_mix_up": Case("four_sats", "fe_mix_up", 10.0, if_hz=-sky.IF_HZ, path=fe.FeConfig(mix=1)),
    "fe_mix_down": Case("four_sats", "fe_mix_down", 10.0, if_hz=sky.IF_HZ, path=fe.FeConfig(mix=2)),
    "fe_one_bit": Case("four_sats", "fe_one_bit", 10.0, bits=1,
                       path=fe.FeConfig(mode_2bit=False, dec4_threshold=3, dec8_threshold=5)),
    "fe_blank": Case("blank_pulses", "fe_blank", 20.0, path=fe.FeConfig(
        blank_enable=True, blank_window_m1=31, blank_threshold=26, blank_hold=200, blank_from=4096,
        agc_window=16368, agc_start=4096)),
    "fe_gaps": Case("gaps", "fe_gaps", 20.0, path=fe.FeConfig(dec4_threshold=5, dec8_threshold=9,
                                                             agc_window=5000, agc_start=5000)),
    "trk_four_open": Case("four_sats", "trk_four_open", 100.0, channels=_four_channels(), meas_period_ms=10),
    "trk_commits": Case("four_sats", "trk_commits", 100.0, meas_period_ms=5, channels=[
        ChannelPlan(2, 0, 20, code_error=0.1, doppler_error=20.0),
        ChannelPlan(7, 1, 21, early=0x40, very_early=0x1FF),
        ChannelPlan(9, 2, 22, host_loop=False),
        ChannelPlan(14, 3, 23, early=0xFF, very_early=0x80),
    ], extra=_commit_plan()),
    "trk_mix_down": Case("four_sats", "trk_mix_down", 60.0, if_hz=sky.IF_HZ, path=fe.FeConfig(mix=2),
                         channels=_four_channels(), meas_period_ms=20),
    "trk_blank": Case("blank_pulses", "trk_blank", 60.0, path=fe.FeConfig(
        blank_enable=True, blank_window_m1=31, blank_threshold=28, blank_hold=64, blank_from=4096),
        channels=[ChannelPlan(3, 0, 16), ChannelPlan(4, 1, 17)], meas_period_ms=20),
    "trk_gaps": Case("gaps", "trk_gaps", 60.0, path=fe.FeConfig(dec4_threshold=5),
                     channels=[ChannelPlan(10, 0, 16), ChannelPlan(11, 1, 40)], meas_period_ms=7),
    "trk_closed": Case("four_sats", "trk_closed", 300.0, channels=_four_channels(
        code_error=0.2, doppler_error=100.0), meas_period_ms=100, loop_latency=2),
}


# ------------------------------------------------------------------------------
# Building a case
# ------------------------------------------------------------------------------

def build_sky(case):
    slots = int(round(case.ms * MS))
    return sky.make_preset(case.preset, case.seed, slots, if_hz=case.if_hz, bits=case.bits)


def plan_commits(case, made):
    commits = []
    programs = {}
    for plan in case.channels:
        sat = made.satellites[plan.satellite]
        program = trk.program_from_truth(made, sat, plan.block, case.time_start, case.path.mix, early=plan.early,
                                         very_early=plan.very_early, host_loop=plan.host_loop,
                                         code_error=plan.code_error, doppler_error=plan.doppler_error)
        programs[plan.channel] = (plan, sat)
        commits.append(trk.Commit(block=plan.block, channel=plan.channel, kind=trk.FULL, program=program))

    for entry in case.extra:
        kind, channel, block = entry[:3]
        plan, sat = programs[channel]
        if kind == "rate":
            doppler_error, code_rate_error = entry[3], entry[4]
            doppler = float(sat.doppler_at(block * 256 + 6 - case.time_start)) + doppler_error
            commits.append(trk.Commit(
                block=block, channel=channel, kind=trk.RATE,
                carr_freq=trk.carrier_word(doppler),
                code_rate=trk.code_word(1.023e6 + doppler / 1540.0 + code_rate_error)))
        elif kind == "full":
            program = trk.program_from_truth(made, sat, block, case.time_start, case.path.mix, early=plan.early,
                                             very_early=plan.very_early, host_loop=plan.host_loop)
            commits.append(trk.Commit(block=block, channel=channel, kind=trk.FULL, program=program))
        elif kind == "disable":
            commits.append(trk.Commit(block=block, channel=channel, kind=trk.DISABLE))
    return sorted(commits, key=lambda commit: (commit.block, commit.channel))


def host_loops(case, made, latency):
    loops = {}
    for plan in case.channels:
        sat = made.satellites[plan.satellite]
        loops[plan.channel] = loop.HostLoop(plan.channel, float(sat.doppler) + plan.doppler_error, latency=latency)
    return loops


def expected_records(result):
    """Loop records (DUMP, DISC) and time-base records, SEQ left at 0."""
    loop_records = []
    for dump, disc in loop.discriminate_all(result.dumps):
        if dump.host_loop:
            loop_records.append(records.dump_record(dump))
            loop_records.append(records.disc_record(dump, disc))
    return loop_records


# ------------------------------------------------------------------------------
# Files
# ------------------------------------------------------------------------------

def write_lines(path, rows):
    with open(path, "w") as handle:
        for row in rows:
            handle.write(" ".join(str(int(value)) for value in row) + "\n")


def write_nibbles(stem, values):
    values = np.asarray(values, dtype=np.uint8)
    values.tofile(stem + ".bin")
    with open(stem + ".hex", "w") as handle:
        handle.write("\n".join(f"{value:x}" for value in values.tolist()) + "\n")


def commit_row(commit):
    program = commit.program
    if commit.kind == trk.FULL:
        return [commit.block, commit.channel, commit.kind, program.g2_init, program.code_chip, program.code_frac,
                program.code_rate, program.carr_phase, program.carr_freq & trk.MASK32, program.spacing(),
                program.mode()]
    freq = commit.carr_freq if commit.carr_freq is not None else 0
    rate = commit.code_rate if commit.code_rate is not None else 0
    return [commit.block, commit.channel, commit.kind, 0, 0, 0, rate & trk.MASK32, 0, freq & trk.MASK32, 0, 0]


def commit_from_row(row):
    block, channel, kind, g2_init, chip, frac, rate, phase, freq, spacing, mode = (int(value) for value in row[:11])
    if kind == trk.FULL:
        program = trk.Program.from_registers(g2_init, chip, frac, rate, phase, freq, spacing, mode)
        return trk.Commit(block=block, channel=channel, kind=kind, program=program)
    if kind == trk.RATE:
        return trk.Commit(block=block, channel=channel, kind=kind, carr_freq=freq, code_rate=rate)
    return trk.Commit(block=block, channel=channel, kind=kind)


def read_commits(path):
    with open(path) as handle:
        rows = [line.split("#")[0].split() for line in handle]
    return [commit_from_row(row) for row in rows if row]


def dump_rows(result):
    rows = []
    for dump, disc in loop.discriminate_all(result.dumps):
        rows.append([dump.channel, dump.generation, dump.block, dump.position, *dump.acc, disc.pll, disc.fll,
                     int(disc.fll_valid), disc.dll, disc.prompt_magnitude])
    return rows


def report_rows(result):
    return [[report.block, report.channel, report.generation, int(report.restart), report.wraps, int(report.epoch),
             int(report.latch), report.wraps_after, int(report.epoch_after), report.latch_carr_phase,
             report.latch_chip, report.latch_code_frac, report.latch_carr_freq] for report in result.reports]


def run_tracking(case_dir, info, commits, latency=None):
    tracking = np.fromfile(os.path.join(case_dir, "tracking.bin"), dtype=np.uint8)
    stream = trk.Stream(tracking, info["tracking_first"])
    epochs = info["epochs"]
    latches = [tbase.latch_sample(slot) for slot in epochs]
    loops = None
    if latency is not None:
        made = sky.load_truth(os.path.join(case_dir, "truth.json"))
        case = CASES[info["case"]]
        loops = host_loops(case, made, latency)
    closed = hwloop.run_closed_loop(stream, commits, info["last_block"], latches=latches, host_loops=loops)
    result = closed.tracking()
    result.closed = closed
    return result, epochs, loops


def command_case(args):
    if args.case not in CASES:
        print(f"unknown case {args.case}, known: {', '.join(sorted(CASES))}")
        return 2
    case = CASES[args.case]
    out = args.out
    os.makedirs(out, exist_ok=True)
    made = build_sky(case)

    # Stimulus and sample path
    sample_path, truth_path, _ = sky.write(made, out, "stimulus")
    os.replace(truth_path, os.path.join(out, "truth.json"))
    stimulus = samples.read(sample_path)
    run_slots = case.time_start + made.slots
    placed = fe.place(stimulus, [fe.Segment(case.time_start, 0, stimulus.size)], run_slots)
    path = fe.run(placed, case.path)
    write_nibbles(os.path.join(out, "tracking"), path.tracking)
    write_nibbles(os.path.join(out, "snapshot"), path.snapshot)
    write_lines(os.path.join(out, "agc.txt"), [[window.first_slot, window.last_slot, window.i_mag, window.i_pos,
                                                window.q_mag, window.q_pos] for window in path.agc])

    info = {
        "case": args.case,
        "time_start": case.time_start,
        "stimulus_slots": int(stimulus.size),
        "run_slots": run_slots,
        "fe_ctrl": case.path.fe_ctrl(),
        "blank_cfg": case.path.blank_cfg(),
        "agc_window": case.path.agc_window,
        "blank_from": case.path.blank_from,
        "agc_start": case.path.agc_start,
        "tracking_first": path.tracking_first,
        "tracking_count": int(path.tracking.size),
        "snapshot_first": path.snapshot_first,
        "snapshot_count": int(path.snapshot.size),
        "gaps_before": case.time_start,
        "gaps_in_stimulus": int((~samples.values(stimulus)[2]).sum()),
        "blanked": path.blanked_count,
        "agc_windows": len(path.agc),
        "last_block": path.tracking.size // trk.BLOCK - 1,
        "meas_period_ms": case.meas_period_ms,
        "loop_latency": case.loop_latency,
        "epochs": [],
    }

    # Tracking
    if case.channels:
        commits = plan_commits(case, made)
        if case.meas_period_ms:
            period = case.meas_period_ms * MS
            first_epoch = (commits[0].block * 256 // period + 1) * period
            info["meas_write_min"] = max(first_epoch - period - tbase.MEAS_GUARD_SLOTS + 1, 0)
            info["meas_write_max"] = first_epoch - tbase.MEAS_GUARD_SLOTS
            info["epochs"] = tbase.epoch_slots(info["meas_write_max"], case.meas_period_ms, info["last_block"] * 256)
        latency = case.loop_latency or None
        result, epochs, loops = run_tracking(out, info, commits, latency)
        applied = result.commits
        write_lines(os.path.join(out, "commits.txt"), [commit_row(commit) for commit in applied])
        write_lines(os.path.join(out, "dumps.txt"), dump_rows(result))
        write_lines(os.path.join(out, "reports.txt"), report_rows(result))
        write_lines(os.path.join(out, "epochs.txt"), [[slot] for slot in epochs])
        loop_records = expected_records(result)
        tbase_records = result.closed.measurements(epochs)
        records.write_hex(os.path.join(out, "records_loop.hex"), loop_records)
        records.write_hex(os.path.join(out, "records_tbase.hex"), tbase_records)
        info.update(commits=len(applied), dumps=len(result.dumps), loop_records=len(loop_records),
                    tbase_records=len(tbase_records))

    with open(os.path.join(out, "case.json"), "w") as handle:
        json.dump(info, handle, indent=1)
    with open(os.path.join(out, "case.txt"), "w") as handle:
        for key, value in info.items():
            if isinstance(value, (int, bool)):
                handle.write(f"{key} {int(value)}\n")
    print(f"{args.case}: {made.slots} slots, {info['tracking_count']} tracking samples, "
          f"{info.get('dumps', 0)} dumps, {info.get('tbase_records', 0)} time-base records in {out}")
    return 0


# ------------------------------------------------------------------------------
# Comparison
# ------------------------------------------------------------------------------

class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, condition, name, detail=""):
        if condition:
            self.passed += 1
            print(f"PASS {name}")
        else:
            self.failed += 1
            print(f"FAIL {name} {detail}")


def read_records(path):
    return records.read_binary(path) if path.endswith(".bin") else records.read_hex(path)


def compare_stream(tally, name, actual, expected, required):
    """actual must equal expected over its length and hold the first
    required entries."""
    mismatch = next((index for index, (got, want) in enumerate(zip(actual, expected)) if got != want), None)
    tally.check(mismatch is None, f"{name}: {min(len(actual), len(expected))} entries match",
                f"first difference at {mismatch}: got {actual[mismatch] if mismatch is not None else ''} "
                f"want {expected[mismatch] if mismatch is not None else ''}")
    tally.check(len(actual) >= required and len(actual) <= len(expected),
                f"{name}: {len(actual)} present, {required} required, {len(expected)} at most")


def command_compare(args):
    with open(os.path.join(args.case, "case.json")) as handle:
        info = json.load(handle)
    commits = read_commits(args.commits) if args.commits else read_commits(os.path.join(args.case, "commits.txt"))
    result, epochs, _ = run_tracking(args.case, info, commits, None)
    through = info["last_block"] - args.margin if args.through is None else args.through
    tally = Tally()

    if args.records:
        actual = read_records(args.records)
        expected_loop = {}
        for record in expected_records(result):
            expected_loop.setdefault(record.channel, []).append(record)
        actual_loop = {}
        actual_tbase = []
        for record in actual:
            if record.type in (records.DUMP, records.DISC):
                actual_loop.setdefault(record.channel, []).append(record)
            elif record.type in (records.MEAS_HDR, records.MEAS):
                actual_tbase.append(record)
        for channel in sorted(set(expected_loop) | set(actual_loop)):
            want = expected_loop.get(channel, [])
            got = actual_loop.get(channel, [])
            required = sum(1 for record in want if (record.words[1] & 0xFFFF) <= (through & 0xFFFF))
            compare_stream(tally, f"channel {channel} DUMP and DISC", [r.without_seq() for r in got],
                           [r.without_seq() for r in want], required)
        want_tbase = result.closed.measurements(epochs)
        required = 0
        for index, record in enumerate(want_tbase):
            if record.type == records.MEAS_HDR and records.decode_meas_hdr(record)["latch_time"] < through * 256:
                required = index + 1
            elif record.type == records.MEAS and required == index:
                required = index + 1
        compare_stream(tally, "MEAS_HDR and MEAS", [r.without_seq() for r in actual_tbase],
                       [r.without_seq() for r in want_tbase], required)
        if args.seq and actual:
            steps = {(b.seq - a.seq) & 0xFF for a, b in zip(actual, actual[1:])}
            tally.check(steps <= {1}, "SEQ increments by one from record to record", steps)

    if args.dumps:
        with open(args.dumps) as handle:
            got = [tuple(int(value) for value in line.split()[:14]) for line in handle if line.strip()]
        want = [tuple(row[:14]) for row in dump_rows(result)]
        key = lambda row: (row[0], row[2], row[3])
        for channel in sorted({row[0] for row in want} | {row[0] for row in got}):
            mine = sorted([row for row in got if row[0] == channel], key=key)
            theirs = [row for row in want if row[0] == channel]
            required = sum(1 for row in theirs if row[2] <= through)
            compare_stream(tally, f"channel {channel} dumps", mine, theirs, required)

    if args.check_loop:
        check_loop_commits(tally, args, info, commits)

    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed or not tally.passed else 0


def check_loop_commits(tally, args, info, commits):
    """RATE values in a commit log against the model's host loop.

    The k-th RATE commit of a channel is paired with the model's update from
    the k-th host-loop dump of that channel, at the block the log gives.
    """
    by_channel = {}
    for commit in commits:
        if commit.kind == trk.RATE:
            by_channel.setdefault(commit.channel, []).append(commit)
    blocks = {channel: [commit.block for commit in logged] for channel, logged in by_channel.items()}
    full = [commit for commit in commits if commit.kind != trk.RATE]
    made = sky.load_truth(os.path.join(args.case, "truth.json"))
    case = CASES[info["case"]]
    loops = {}
    for plan in case.channels:
        sat = made.satellites[plan.satellite]
        loops[plan.channel] = loop.HostLoop(plan.channel, float(sat.doppler) + plan.doppler_error,
                                            latency=blocks.get(plan.channel, []))
    tracking = np.fromfile(os.path.join(args.case, "tracking.bin"), dtype=np.uint8)
    stream = trk.Stream(tracking, info["tracking_first"])
    trk.run(stream, full, info["last_block"], [], loops)
    for channel, logged in sorted(by_channel.items()):
        mine = [(commit.block, commit.carr_freq & trk.MASK32, commit.code_rate & trk.MASK32)
                for _, _, commit in loops[channel].history]
        theirs = [(commit.block, commit.carr_freq & trk.MASK32, commit.code_rate & trk.MASK32) for commit in logged]
        compare_stream(tally, f"channel {channel} host loop F and V", theirs, mine, len(mine))


# ------------------------------------------------------------------------------
# Entry
# ------------------------------------------------------------------------------

def build_parser():
    parser = argparse.ArgumentParser(prog="python3 -m mnm_model.cli")
    commands = parser.add_subparsers(dest="command", required=True)

    sky_parser = commands.add_parser("sky", help="write a sample file and its truth")
    add_sky_arguments(sky_parser)
    sky_parser.add_argument("--out", required=True, help="output folder")
    sky_parser.add_argument("--stem", default="sky", help="file name stem")
    sky_parser.set_defaults(handler=command_sky)

    case_parser = commands.add_parser("case", help="write the stimulus and expected files of a named case")
    case_parser.add_argument("--case", required=True, help=", ".join(sorted(CASES)))
    case_parser.add_argument("--out", required=True, help="output folder")
    case_parser.set_defaults(handler=command_case)

    list_parser = commands.add_parser("cases", help="list the named cases")
    list_parser.set_defaults(handler=lambda args: print("\n".join(sorted(CASES))) or 0)

    compare_parser = commands.add_parser("compare", help="check simulation output against the model")
    compare_parser.add_argument("--case", required=True, help="case folder written by the case command")
    compare_parser.add_argument("--records", help="measurement ring records, .bin or hex text")
    compare_parser.add_argument("--dumps", help="dump log in the dumps.txt layout")
    compare_parser.add_argument("--commits", help="commit log in the commits.txt layout, blocks as taken")
    compare_parser.add_argument("--check-loop", action="store_true",
                                help="check logged RATE values against the host loop")
    compare_parser.add_argument("--through", type=int, help="last block whose dumps must be present")
    compare_parser.add_argument("--margin", type=int, default=4, help="blocks at the end that may be missing")
    compare_parser.add_argument("--no-seq", dest="seq", action="store_false", help="records were dropped, skip SEQ")
    compare_parser.set_defaults(handler=command_compare)
    return parser


def main(argv=None):
    args = build_parser().parse_args(argv)
    sky.tune_allocator()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
