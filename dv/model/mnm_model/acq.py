# ------------------------------------------------------------------------------
# acq.py  Acquisition sums, peak list and ACQ records
# ------------------------------------------------------------------------------

import argparse
import dataclasses
import os
import sys

import numpy as np

from . import fe
from . import gold
from . import records
from . import samples
from . import sky

SNAPSHOT_SAMPLES = 40920
SNAPSHOT_RATE_HZ = 2.046e6
SLOTS_PER_SAMPLE = 8
PHASES = 2046
LANES = 256
BLOCKS = 8
SEGMENT_MIN = 256
SEGMENT_MAX = 20460
ENERGY_MAX = (1 << 32) - 1
MASK32 = (1 << 32) - 1
PEAKS = 5
PLACE_SEARCH = 256
PLACE_HEAD = 256

MODE_EXHAUSTIVE = 0

DETECTED = records.ACQ_DETECTED
NOT_DETECTED = records.ACQ_NOT_DETECTED
REJECTED = records.ACQ_REJECTED

COS = np.array([4, 3, 2, 1, -1, -2, -3, -4, -4, -3, -2, -1, 1, 2, 3, 4], dtype=np.int64)
SIN = np.array([1, 2, 3, 4, 4, 3, 2, 1, -1, -2, -3, -4, -4, -3, -2, -1], dtype=np.int64)


# ------------------------------------------------------------------------------
# Words and samples
# ------------------------------------------------------------------------------

def doppler_word(hz):
    """Doppler in Hz as cycles x 2^32 per snapshot sample, rounded."""
    return int(np.floor(hz * 2.0**32 / SNAPSHOT_RATE_HZ + 0.5)) & MASK32


def signed32(word):
    word &= MASK32
    return word - (1 << 32) if word >> 31 else word


def nibble_values(nibbles):
    """Snapshot nibbles (bit 0 I sign, 1 I mag, 2 Q sign, 3 Q mag) to I and Q."""
    i_value, q_value, _ = samples.values(np.asarray(nibbles, dtype=np.uint8) | samples.VALID)
    return i_value.astype(np.int64), q_value.astype(np.int64)


def wipe(i_value, q_value, doppler):
    """Wiped I and Q of samples 0 .. n - 1 at one Doppler word."""
    m = np.arange(i_value.size, dtype=np.uint64)
    theta = (m * np.uint64(doppler & MASK32)) & np.uint64(MASK32)
    sector = (theta >> np.uint64(28)).astype(np.int64)
    cos = COS[sector]
    sin = SIN[sector]
    return i_value * cos + q_value * sin, q_value * cos - i_value * sin


# ------------------------------------------------------------------------------
# Code
# ------------------------------------------------------------------------------

_CIRCULANT = {}


def half_chip_code(g2_init):
    """Code value of half-chip phase h = 0 .. 2045 (chip h / 2)."""
    return np.repeat(gold.ca_code(g2_init).astype(np.int64), 2)


def circulant(g2_init):
    """Matrix M[tau, r] = code at half-chip (r + tau) mod 2046."""
    if g2_init not in _CIRCULANT:
        code = half_chip_code(g2_init).astype(np.float64)
        index = (np.arange(PHASES)[:, None] + np.arange(PHASES)[None, :]) % PHASES
        _CIRCULANT.clear()
        _CIRCULANT[g2_init] = code[index]
    return _CIRCULANT[g2_init]


# ------------------------------------------------------------------------------
# Lane sums and energies
# ------------------------------------------------------------------------------

def fold_segments(wiped, segment_length, segment_count):
    """Per segment, the sum of wiped samples of each residue m mod 2046.

    wiped has one row per bin. The result is (bins, segments, 2046).
    """
    rows = wiped.shape[0]
    total = segment_length * segment_count
    m = np.arange(total, dtype=np.int64)
    key = (m // segment_length) * PHASES + m % PHASES
    out = np.empty((rows, segment_count, PHASES), dtype=np.int64)
    for row in range(rows):
        folded = np.bincount(key, weights=wiped[row, :total].astype(np.float64), minlength=segment_count * PHASES)
        out[row] = np.rint(folded).astype(np.int64).reshape(segment_count, PHASES)
    return out


def coherent_sums(nibbles, dopplers, g2_init, segment_length, segment_count):
    """I_s(tau) and Q_s(tau) for every Doppler word, shape (bins, segments, 2046).

    Each segment is folded modulo one code period and correlated with the
    half-chip code by one circulant product. Every value stays far below
    2^53, so the float product is exact.
    """
    total = segment_length * segment_count
    i_value, q_value = nibble_values(nibbles[:total])
    if i_value.size < total:
        raise ValueError(f"dwell of {total} samples exceeds the {i_value.size} given")
    dopplers = [int(word) & MASK32 for word in dopplers]
    i_wiped = np.empty((len(dopplers), total), dtype=np.int64)
    q_wiped = np.empty((len(dopplers), total), dtype=np.int64)
    for row, word in enumerate(dopplers):
        i_wiped[row], q_wiped[row] = wipe(i_value, q_value, word)

    folded = np.concatenate([fold_segments(i_wiped, segment_length, segment_count),
                             fold_segments(q_wiped, segment_length, segment_count)])
    columns = folded.reshape(-1, PHASES).T.astype(np.float64)
    product = circulant(g2_init) @ columns
    sums = np.rint(product.T).astype(np.int64).reshape(2, len(dopplers), segment_count, PHASES)
    return sums[0], sums[1]


def segment_energy(i_sum, q_sum, shift):
    power = i_sum * i_sum + q_sum * q_sum
    return np.minimum(power >> shift, ENERGY_MAX)


def running_energy(i_sums, q_sums, shift):
    """E_s for every segment, saturating, along axis -2."""
    energy = segment_energy(i_sums, q_sums, shift)
    out = np.empty_like(energy)
    total = np.zeros(energy.shape[:-2] + energy.shape[-1:], dtype=np.int64)
    for segment in range(energy.shape[-2]):
        total = np.minimum(total + energy[..., segment, :], ENERGY_MAX)
        out[..., segment, :] = total
    return out


def checkpoints(segment_count, spacing):
    """Segment indices after which the energies are streamed."""
    out = []
    for segment in range(segment_count):
        if (spacing and (segment + 1) % spacing == 0) or segment == segment_count - 1:
            out.append(segment)
    return out


def lane_phases(code_block):
    """Code phase of each lane of a block, and whether the lane is live."""
    tau = LANES * code_block + np.arange(LANES)
    return tau, tau < PHASES


# ------------------------------------------------------------------------------
# Passes (correlator level)
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class Pass:
    doppler: int
    code_block: int
    g2_init: int
    segment_length: int
    segment_count: int
    checkpoint: int = 0
    energy_shift: int = 0

    @property
    def samples(self):
        return self.segment_length * self.segment_count


@dataclasses.dataclass
class DrainEntry:
    checkpoint: int
    last: bool
    lane: int
    energy: int


def pass_drain(pass_, nibbles):
    """Drain entries of one pass in output order: checkpoints, then lanes.

    The two masked lanes of block 7 give no entry.
    """
    i_sums, q_sums = coherent_sums(nibbles, [pass_.doppler], pass_.g2_init, pass_.segment_length,
                                   pass_.segment_count)
    energy = running_energy(i_sums[0], q_sums[0], pass_.energy_shift)
    tau, live = lane_phases(pass_.code_block)
    out = []
    for segment in checkpoints(pass_.segment_count, pass_.checkpoint):
        for lane in np.flatnonzero(live):
            out.append(DrainEntry(segment, segment == pass_.segment_count - 1, int(lane),
                                  int(energy[segment, tau[lane]])))
    return out


# ------------------------------------------------------------------------------
# Peak list
# ------------------------------------------------------------------------------

def is_neighbour(phase_a, bin_a, phase_b, bin_b):
    distance = abs(phase_a - phase_b) % PHASES
    return min(distance, PHASES - distance) <= 2 and abs(bin_a - bin_b) <= 1


class PeakList:
    """Up to five peaks (phase, bin, energy), highest energy first."""

    def __init__(self):
        self.peaks = []

    def full(self):
        return len(self.peaks) == PEAKS

    def floor(self):
        return self.peaks[-1][2] if self.full() else -1

    def offer(self, phase, bin_index, energy):
        for rank, (peak_phase, peak_bin, peak_energy) in enumerate(self.peaks):
            if is_neighbour(phase, bin_index, peak_phase, peak_bin):
                if energy > peak_energy:
                    del self.peaks[rank]
                    above = sum(1 for peak in self.peaks[:rank] if peak[2] >= energy)
                    self.peaks.insert(above, (phase, bin_index, energy))
                return
        if len(self.peaks) < PEAKS or energy > self.peaks[-1][2]:
            position = sum(1 for peak in self.peaks if peak[2] >= energy)
            self.peaks.insert(position, (phase, bin_index, energy))
            del self.peaks[PEAKS:]

    def energies(self):
        return [peak[2] for peak in self.peaks] + [0] * (PEAKS - len(self.peaks))

    def feed(self, cell_energy):
        """Offer cells (bins, 2046) in search order: bins, then phases.

        Once the list is full, a cell at or below the fifth energy changes
        nothing, and the fifth energy never falls, so only cells above the
        current fifth energy are offered one by one.
        """
        flat = np.asarray(cell_energy, dtype=np.int64).reshape(-1)
        position = 0
        while position < flat.size and not self.full():
            self.offer(int(position % PHASES), int(position // PHASES), int(flat[position]))
            position += 1
        while position < flat.size:
            above = np.flatnonzero(flat[position:] > self.floor())
            if above.size == 0:
                break
            for index in above[:64]:
                cell = position + int(index)
                if flat[cell] > self.floor():
                    self.offer(cell % PHASES, cell // PHASES, int(flat[cell]))
            position += int(above[min(63, above.size - 1)]) + 1


# ------------------------------------------------------------------------------
# Jobs
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class Job:
    g2_init: int
    tag: int = 0
    doppler_centre: int = 0
    doppler_step: int = doppler_word(500.0)
    bins: int = 41
    segment_length: int = 2046
    segment_count: int = 1
    checkpoint: int = 0
    energy_shift: int = 0
    mode: int = MODE_EXHAUSTIVE
    fresh: bool = False
    threshold_coarse: int = 0x200
    threshold_fine: int = 0x200

    # Register images, in the JOB_* layout
    def registers(self):
        return [
            (self.g2_init & 0x3FF) | ((self.tag & 0xFF) << 16),
            self.doppler_centre & MASK32,
            self.doppler_step & MASK32,
            self.bins & 0xFF,
            (self.segment_length & 0x7FFF) | ((self.segment_count & 0xFF) << 16),
            (self.mode & 3) | (int(self.fresh) << 2) | ((self.energy_shift & 0xF) << 8)
            | ((self.checkpoint & 0xFF) << 16),
            (self.threshold_coarse & 0xFFFF) | ((self.threshold_fine & 0xFFFF) << 16),
        ]

    def bin_words(self):
        half = self.bins // 2
        return [(self.doppler_centre + (index - half) * signed32(self.doppler_step)) & MASK32
                for index in range(self.bins)]

    def rejected(self, snapshot_valid=True):
        return (self.segment_length < SEGMENT_MIN or self.segment_length > SEGMENT_MAX
                or self.segment_count == 0 or self.bins == 0
                or self.segment_length * self.segment_count > SNAPSHOT_SAMPLES
                or self.g2_init == 0 or self.mode != MODE_EXHAUSTIVE or not snapshot_valid)

    @property
    def pass_samples(self):
        return self.segment_length * self.segment_count


@dataclasses.dataclass
class Result:
    status: int
    tag: int
    snapshot: int
    phase: int = 0
    bin_index: int = 0
    segments: int = 0
    energies: list = dataclasses.field(default_factory=lambda: [0] * PEAKS)
    peaks: list = dataclasses.field(default_factory=list)

    def record(self, cycles=0):
        return records.acq_record(self.status, self.tag, self.phase, self.bin_index, self.segments, 0,
                                  self.snapshot, cycles, self.energies)


def job_surface(job, nibbles):
    """Cell energies (bins, 2046) at the end of the dwell."""
    i_sums, q_sums = coherent_sums(nibbles, job.bin_words(), job.g2_init, job.segment_length, job.segment_count)
    return running_energy(i_sums, q_sums, job.energy_shift)[:, -1, :]


def decide(peak_list, threshold_coarse):
    energies = peak_list.energies()
    return DETECTED if energies[0] * 256 >= threshold_coarse * energies[PEAKS - 1] else NOT_DETECTED


def run_job(job, nibbles, snapshot=0, snapshot_valid=True):
    if job.rejected(snapshot_valid):
        return Result(REJECTED, job.tag, snapshot)
    peak_list = PeakList()
    peak_list.feed(job_surface(job, nibbles))
    first_phase, first_bin, _ = peak_list.peaks[0]
    return Result(decide(peak_list, job.threshold_coarse), job.tag, snapshot, first_phase, first_bin,
                  job.segment_count, peak_list.energies(), list(peak_list.peaks))


# ------------------------------------------------------------------------------
# Case files
# ------------------------------------------------------------------------------

def parse_number(text):
    text = text.strip()
    if text.lower().startswith(("0x", "-0x")):
        return int(text, 16)
    if any(mark in text for mark in ".eE") and not text.lower().startswith("0x"):
        return float(text)
    return int(text)


def read_case(path):
    """Lines of 'kind key=value ...', '#' starts a comment."""
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            fields = {}
            for word in words[1:]:
                if "=" not in word:
                    raise ValueError(f"{path}:{number}: expected key=value, got {word}")
                key, value = word.split("=", 1)
                fields[key] = value
            entries.append((words[0], fields, f"{path}:{number}"))
    return entries


def g2_of(fields):
    if "g2" in fields:
        return parse_number(fields["g2"])
    return gold.g2_init(int(fields["prn"]))


def doppler_of(fields, word_key, hz_key, default=0):
    if word_key in fields:
        return parse_number(fields[word_key]) & MASK32
    if hz_key in fields:
        return doppler_word(float(fields[hz_key]))
    return default


def satellite_from(fields):
    symbols = None
    if "symbols" in fields:
        symbols = [int(bit) for bit in fields["symbols"]]
    return sky.Satellite(
        prn=int(fields["prn"]),
        code_phase=float(fields.get("phase", 0.0)),
        doppler=float(fields.get("doppler", 0.0)),
        doppler_rate=float(fields.get("rate", 0.0)),
        cn0=float(fields.get("cn0", 45.0)),
        nav=fields.get("nav", "none"),
        carrier_phase=float(fields.get("carrier", 0.0)),
        symbol_offset=int(fields.get("offset", 0)),
        symbols=symbols,
    )


def job_from(fields, tag):
    return Job(
        g2_init=g2_of(fields),
        tag=parse_number(str(fields.get("tag", tag))),
        doppler_centre=doppler_of(fields, "centre", "centre_hz"),
        doppler_step=doppler_of(fields, "step", "step_hz", doppler_word(500.0)),
        bins=int(fields.get("bins", 41)),
        segment_length=int(fields.get("length", 2046)),
        segment_count=int(fields.get("count", 1)),
        checkpoint=int(fields.get("checkpoint", 0)),
        energy_shift=int(fields.get("shift", 0)),
        mode=int(fields.get("mode", MODE_EXHAUSTIVE)),
        fresh=bool(int(fields.get("fresh", 0))),
        threshold_coarse=parse_number(fields.get("coarse", "0x200")),
        threshold_fine=parse_number(fields.get("fine", "0x200")),
    )


@dataclasses.dataclass
class Case:
    sky: object
    fe_config: object
    passes: list
    pass_controls: list
    jobs: list


def load_case(path):
    sky_fields = None
    satellites = []
    fe_ctrl = 0x000A0601
    passes = []
    controls = []
    jobs = []
    for kind, fields, where in read_case(path):
        if kind == "sky":
            sky_fields = fields
        elif kind == "sat":
            satellites.append(satellite_from(fields))
        elif kind == "fe":
            fe_ctrl = parse_number(fields.get("ctrl", "0x000A0601"))
        elif kind == "pass":
            passes.append(Pass(
                doppler=doppler_of(fields, "doppler", "doppler_hz"),
                code_block=int(fields["block"]),
                g2_init=g2_of(fields),
                segment_length=int(fields.get("length", 2046)),
                segment_count=int(fields.get("count", 1)),
                checkpoint=int(fields.get("checkpoint", 0)),
                energy_shift=int(fields.get("shift", 0)),
            ))
            controls.append({key: int(fields.get(key, 0)) for key in
                             ("stall", "wait", "run", "abort", "abort_next", "reset")})
        elif kind == "job":
            jobs.append(job_from(fields, len(jobs) + 1))
        else:
            raise ValueError(f"{where}: unknown line kind {kind}")
    if sky_fields is None:
        raise ValueError(f"{path}: no sky line")
    ms = float(sky_fields.get("ms", 24.0))
    made = sky.Sky(
        seed=sky_fields["seed"],
        slots=int(round(ms * sky.SLOTS_PER_MS)),
        satellites=satellites,
        bits=int(sky_fields.get("bits", 2)),
        threshold_sigma=float(sky_fields.get("threshold", 1.0)),
        noise=bool(int(sky_fields.get("noise", 1))),
    )
    config = fe.FeConfig.from_registers(fe_ctrl)
    return Case(made, config, passes, controls, jobs)


# ------------------------------------------------------------------------------
# Snapshots through the sample path model
# ------------------------------------------------------------------------------

def snapshot_stream(file_slots, config, time_start, count):
    """Snapshot samples m = 0 .. count - 1 with the file placed at time_start."""
    total = (count + 1) * SLOTS_PER_SAMPLE
    placed = fe.place(file_slots, [fe.Segment(time_start, 0, file_slots.size)], total)
    result = fe.run(placed, config)
    if result.snapshot_first != 0:
        raise ValueError("sample path model did not start at sample 0")
    return result.snapshot[:count]


def write_hex_nibbles(path, nibbles):
    with open(path, "w") as handle:
        handle.write("\n".join(f"{int(value):x}" for value in nibbles) + "\n")


def read_hex_nibbles(path):
    with open(path) as handle:
        return np.array([int(token, 16) for token in handle.read().split()], dtype=np.uint8)


# ------------------------------------------------------------------------------
# Correlator testbench files
# ------------------------------------------------------------------------------

def command_corr(args):
    case = load_case(args.case)
    os.makedirs(args.out, exist_ok=True)
    file_slots = sky.all_slots(case.sky)
    nibbles = snapshot_stream(file_slots, case.fe_config, 0, SNAPSHOT_SAMPLES)
    write_hex_nibbles(os.path.join(args.out, "samples.hex"), nibbles)

    previous_g2 = None
    after_break = True
    pass_lines = []
    entry_lines = []
    for index, (pass_, control) in enumerate(zip(case.passes, case.pass_controls)):
        if pass_.samples > SNAPSHOT_SAMPLES:
            raise ValueError(f"pass {index} is longer than the snapshot")
        new_code = int(after_break or pass_.g2_init != previous_g2)
        previous_g2 = pass_.g2_init
        after_break = bool(control["abort"] or control["reset"])
        if control["abort_next"]:
            after_break = False
        entries = pass_drain(pass_, nibbles)
        pass_lines.append([pass_.doppler, pass_.code_block, pass_.g2_init, new_code, pass_.segment_length,
                           pass_.segment_count, pass_.checkpoint, pass_.energy_shift, control["stall"],
                           control["wait"], control["run"], control["abort"], control["abort_next"],
                           control["reset"], len(entries)])
        for entry in entries:
            entry_lines.append([index, entry.checkpoint, int(entry.last), entry.lane, entry.energy])

    # A pass skipped by abort_next breaks the code chain as well.
    for index, control in enumerate(case.pass_controls):
        if control["abort_next"] and index + 2 < len(pass_lines):
            pass_lines[index + 2][3] = 1

    with open(os.path.join(args.out, "passes.txt"), "w") as handle:
        for line in pass_lines:
            handle.write(" ".join(str(value) for value in line) + "\n")
    with open(os.path.join(args.out, "drain.txt"), "w") as handle:
        for line in entry_lines:
            handle.write(" ".join(str(value) for value in line) + "\n")
    print(f"{args.case}: {len(pass_lines)} passes, {len(entry_lines)} drain entries, "
          f"{sum(p.samples for p in case.passes)} samples in {args.out}")
    return 0


# ------------------------------------------------------------------------------
# Top-level files
# ------------------------------------------------------------------------------

def command_top(args):
    case = load_case(args.case)
    os.makedirs(args.out, exist_ok=True)
    sky.write(case.sky, args.out, "sky")
    with open(os.path.join(args.out, "jobs.txt"), "w") as handle:
        for job in case.jobs:
            handle.write(" ".join(f"{word:08x}" for word in job.registers()) + "\n")
    print(f"{args.case}: {case.sky.slots} slots, {len(case.jobs)} jobs in {args.out}")
    return 0


def read_observation(path):
    """Lines written by the testbench: fe_gaps, snapshot, and job with the
    job index, the snapshot it names, whether that snapshot is valid and
    whether the job is aborted."""
    seen = {"fe_gaps": None, "snapshots": {}, "jobs": []}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "fe_gaps":
                seen["fe_gaps"] = int(words[1])
            elif words[0] == "snapshot":
                seen["snapshots"][int(words[1])] = int(words[2])
            elif words[0] == "job":
                aborted = len(words) > 4 and int(words[4]) != 0
                seen["jobs"].append((int(words[1]), int(words[2]), int(words[3]), aborted))
    return seen


def window_stream(file_slots, config, time_start, first, count):
    """Snapshot samples first .. first + count - 1 alone."""
    placed = fe.place(file_slots, [fe.Segment(time_start, 0, file_slots.size)], count * SLOTS_PER_SAMPLE,
                      first * SLOTS_PER_SAMPLE)
    return fe.run(placed, config, first * SLOTS_PER_SAMPLE).snapshot


def place_file(file_slots, config, fe_gaps, t0, probe):
    """Receiver time of file slot 0, from FE_GAPS, confirmed on the decimator.

    Every slot before the file is a gap, so FE_GAPS read while the file plays
    is about its start time. Start times near it are tried, nearest first,
    against the snapshot samples seen at the sample path output.
    """
    first = t0 // SLOTS_PER_SAMPLE
    if probe is None or probe.size == 0:
        return fe_gaps, snapshot_stream(file_slots, config, fe_gaps, first + SNAPSHOT_SAMPLES)[first:]
    head = probe[:PLACE_HEAD]
    for offset in sorted(range(-PLACE_SEARCH, PLACE_SEARCH + 1), key=abs):
        time_start = fe_gaps + offset
        if time_start < 0 or not np.array_equal(window_stream(file_slots, config, time_start, first, head.size), head):
            continue
        stream = snapshot_stream(file_slots, config, time_start, first + SNAPSHOT_SAMPLES)[first:]
        if np.array_equal(stream[:probe.size], probe):
            return time_start, stream
    return None, None


def command_expect(args):
    case = load_case(args.case)
    seen = read_observation(os.path.join(args.dir, "observe.txt"))
    file_slots = samples.read(os.path.join(args.dir, "sky.bin"))
    cache = {}
    lines = []
    status = 0
    for number, t0 in sorted(seen["snapshots"].items()):
        probe_path = os.path.join(args.dir, f"probe_{number}.hex")
        probe = read_hex_nibbles(probe_path) if os.path.exists(probe_path) else None
        time_start, stream = place_file(file_slots, case.fe_config, seen["fe_gaps"], t0, probe)
        if stream is None:
            print(f"snapshot {number}: no file placement near FE_GAPS {seen['fe_gaps']} matches the "
                  f"sample path output, using that output")
            status = 1
            stream = probe
        else:
            print(f"snapshot {number}: T0 {t0}, file starts at receiver time {time_start}")
        cache[number] = stream
        lines.append(f"placement {number} {time_start if time_start is not None else -1}")

    for job_index, snapshot, valid, aborted in seen["jobs"]:
        job = case.jobs[job_index]
        if aborted:
            continue
        nibbles = cache.get(snapshot)
        if nibbles is None and not job.rejected(bool(valid)):
            print(f"job {job_index}: snapshot {snapshot} was not observed")
            status = 1
            continue
        result = run_job(job, nibbles, snapshot, bool(valid))
        words = result.record().words
        lines.append(f"record {job_index} " + " ".join(f"{word:08x}" for word in words))
        peaks = ", ".join(f"({phase} {bin_index} {energy})" for phase, bin_index, energy in result.peaks)
        print(f"job {job_index}: tag {job.tag} status {result.status} peaks {peaks}")
    with open(os.path.join(args.dir, "expected.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return status


# ------------------------------------------------------------------------------
# Entry
# ------------------------------------------------------------------------------

def build_parser():
    parser = argparse.ArgumentParser(prog="python3 -m mnm_model.acq")
    commands = parser.add_subparsers(dest="command", required=True)

    corr = commands.add_parser("corr", help="samples, passes and drain entries for the correlator testbench")
    corr.add_argument("--case", required=True, help="case file")
    corr.add_argument("--out", required=True, help="output folder")
    corr.set_defaults(handler=command_corr)

    top = commands.add_parser("top", help="sky and job registers for a top-level test")
    top.add_argument("--case", required=True, help="case file")
    top.add_argument("--out", required=True, help="output folder")
    top.set_defaults(handler=command_top)

    expect = commands.add_parser("expect", help="ACQ records for the snapshots a top-level test captured")
    expect.add_argument("--case", required=True, help="case file")
    expect.add_argument("--dir", required=True, help="folder of the top command, holding observe.txt")
    expect.set_defaults(handler=command_expect)
    return parser


def main(argv=None):
    args = build_parser().parse_args(argv)
    sky.tune_allocator()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
