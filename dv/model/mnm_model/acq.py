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
TRUTH_BINS = 1
TRUTH_PHASES = 2

MODE_EXHAUSTIVE = 0
MODE_TWO_STEP = 1
MODE_FOLD = 2
FACTORS = (8, 6, 4, 2)
TWO_STEP_DWELL_MAX = 40448
TWO_STEP_BINS_MAX = 236
FOLD_RATIOS = (2, 4)

# STEP field of the ACQ record
STEP_SEARCH = 0
STEP_COARSE = 1
STEP_FINE = 2

DETECTED = records.ACQ_DETECTED
NOT_DETECTED = records.ACQ_NOT_DETECTED
ABORTED = records.ACQ_ABORTED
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
CIRCULANT_CACHE = 2


def half_chip_code(g2_init):
    """Code value of half-chip phase h = 0 .. 2045 (chip h / 2)."""
    return np.repeat(gold.ca_code(g2_init).astype(np.int64), 2)


def circulant(g2_init):
    """Matrix M[tau, r] = code at half-chip (r + tau) mod 2046."""
    if g2_init not in _CIRCULANT:
        code = half_chip_code(g2_init).astype(np.float64)
        index = (np.arange(PHASES)[:, None] + np.arange(PHASES)[None, :]) % PHASES
        if len(_CIRCULANT) >= CIRCULANT_CACHE:
            del _CIRCULANT[next(iter(_CIRCULANT))]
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
    code_base: int = None
    fold: int = 0
    fold_step: int = 0

    @property
    def samples(self):
        return self.segment_length * self.segment_count

    @property
    def base(self):
        """Code phase of lane 0: the block start, or the start of a centred pass."""
        return LANES * self.code_block if self.code_base is None else self.code_base % PHASES

    @property
    def dopplers(self):
        """Doppler word of each NCO in use, fold + 1 of them."""
        return [(self.doppler + nco * self.fold_step) & MASK32 for nco in range(self.fold + 1)]

    def lanes(self, count=LANES):
        """Code phase of every live lane. Block 7 masks lanes 254 and 255.

        A correlator built with fewer lanes gives the first count lanes of
        the same pass, and blocks stay LANES phases apart.
        """
        lane = np.arange(count)
        if self.code_block == BLOCKS - 1:
            lane = lane[:PHASES - LANES * (BLOCKS - 1)]
        return lane, (self.base + lane) % PHASES


@dataclasses.dataclass
class DrainEntry:
    checkpoint: int
    last: bool
    lane: int
    energy: int


class SumCache:
    """Coherent sums per Doppler word for one code, segment length and count."""

    def __init__(self, nibbles, g2_init, segment_length, segment_count):
        self.nibbles = nibbles
        self.key = (g2_init, segment_length, segment_count)
        self.sums = {}

    def get(self, dopplers):
        missing = [word for word in dict.fromkeys(dopplers) if word not in self.sums]
        if missing:
            i_sums, q_sums = coherent_sums(self.nibbles, missing, *self.key)
            for row, word in enumerate(missing):
                self.sums[word] = (i_sums[row], q_sums[row])
        i_total = sum(self.sums[word][0] for word in dopplers)
        q_total = sum(self.sums[word][1] for word in dopplers)
        return i_total, q_total


_CACHES = {}


def sum_cache(nibbles, g2_init, segment_length, segment_count):
    key = (id(nibbles), g2_init, segment_length, segment_count)
    if key not in _CACHES:
        if len(_CACHES) > 64:
            _CACHES.clear()
        _CACHES[key] = SumCache(nibbles, g2_init, segment_length, segment_count)
    return _CACHES[key]


def pass_energy(pass_, nibbles):
    """Running energies (segments, 2046) of a pass, folded NCOs summed first.

    The wiped sample of a folded pass is the sum of the wiped values of its
    NCOs, and correlation is linear, so the folded lane sums are the sums of
    the single-NCO lane sums.
    """
    cache = sum_cache(nibbles, pass_.g2_init, pass_.segment_length, pass_.segment_count)
    i_sums, q_sums = cache.get(pass_.dopplers)
    return running_energy(i_sums, q_sums, pass_.energy_shift)


def pass_drain(pass_, nibbles, energy=None, lanes=LANES):
    """Drain entries of one pass in output order: checkpoints, then lanes.

    The two masked lanes of block 7 give no entry.
    """
    if energy is None:
        energy = pass_energy(pass_, nibbles)
    lanes, phases = pass_.lanes(lanes)
    out = []
    for segment in checkpoints(pass_.segment_count, pass_.checkpoint):
        last = segment == pass_.segment_count - 1
        for lane, phase in zip(lanes, phases):
            out.append(DrainEntry(segment, last, int(lane), int(energy[segment, phase])))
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

    def offer_cells(self, phases, bin_index, energies):
        """Offer one checkpoint of a pass, lanes in order, all in one bin."""
        energies = np.asarray(energies)
        position = 0
        while position < energies.size and not self.full():
            self.offer(int(phases[position]), bin_index, energies[position].item())
            position += 1
        if position < energies.size:
            for index in np.flatnonzero(energies[position:] > self.floor()):
                cell = position + int(index)
                if energies[cell] > self.floor():
                    self.offer(int(phases[cell]), bin_index, energies[cell].item())

    def passes(self, threshold, rank):
        """E1 not 0 and E1 x 256 >= threshold x E(rank)."""
        energies = self.energies()
        return energies[0] != 0 and energies[0] * 256 >= threshold * energies[rank - 1]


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
    threshold_coarse: int = 0x220
    threshold_fine: int = 0x280
    fold_ratio: int = 2

    # Register images, in the JOB_* layout, JOB_FOLD last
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
            self.fold_ratio & 0x7,
        ]

    def bin_words(self):
        half = self.bins // 2
        return [(self.doppler_centre + (index - half) * signed32(self.doppler_step)) & MASK32
                for index in range(self.bins)]

    def rejected(self, snapshot_valid=True):
        if (self.segment_length < SEGMENT_MIN or self.segment_length > SEGMENT_MAX
                or self.segment_count == 0 or self.bins == 0
                or self.segment_length * self.segment_count > SNAPSHOT_SAMPLES
                or self.g2_init == 0 or self.mode == 3 or not snapshot_valid):
            return True
        if self.mode == MODE_TWO_STEP:
            return (self.bins > TWO_STEP_BINS_MAX
                    or any(coarse_length(factor) * self.coarse_count(factor) > SNAPSHOT_SAMPLES
                           for factor in FACTORS))
        if self.mode == MODE_FOLD:
            return self.fold_ratio not in FOLD_RATIOS
        return False

    @property
    def pass_samples(self):
        return self.segment_length * self.segment_count

    # Two-step coarse grid
    def coarse_bins(self, factor):
        return (self.bins - 1 + factor // 2) // factor + 2

    def coarse_count(self, factor):
        return -(-self.pass_samples // coarse_length(factor))

    def coarse_offset(self, factor, coarse_bin):
        """Coarse bin centre in steps of JOB_STEP from JOB_DOPPLER."""
        return (2 * coarse_bin - (self.coarse_bins(factor) - 1)) * (factor // 2)

    def offset_word(self, offset):
        return (self.doppler_centre + offset * signed32(self.doppler_step)) & MASK32


def coarse_length(factor):
    return -(-PHASES // factor)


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
    step: int = STEP_SEARCH
    factor: int = 0

    def record(self, cycles=0):
        return records.acq_record(self.status, self.tag, self.phase, self.bin_index & 0xFF, self.segments,
                                  self.step, self.snapshot, cycles, self.energies, factor=self.factor)


# ------------------------------------------------------------------------------
# Search steps
# ------------------------------------------------------------------------------

PASS_RUN = 0
PASS_DECIDING = 1
PASS_SPECULATIVE = 2
PASS_EXTENSION = 3


@dataclasses.dataclass
class SearchPass:
    """A pass as the control issues it, with the step it belongs to.

    A deciding pass ends the scan of a coarse step at its checkpoint number
    entered, and a speculative pass follows one in the same step, so it may
    be issued and then flushed, or never issued. An extension pass runs a
    coarse bin above the deciding one and enters its last checkpoint only.
    """
    spec: Pass
    step: int
    factor: int
    bin_index: int
    coarse: bool
    kind: int = PASS_RUN
    entered: int = None


@dataclasses.dataclass
class ListTest:
    step: int
    factor: int
    pass_index: int
    segment: int
    passed: bool
    energies: list


@dataclasses.dataclass
class Search:
    result: Result
    passes: list
    tests: list


def fixed_energy(nibbles):
    return lambda pass_: pass_energy(pass_, nibbles)


def result_from(peak_list, status, job, snapshot, step, factor, bin_index, segments):
    phase, _, _ = peak_list.peaks[0]
    return Result(status, job.tag, snapshot, phase, bin_index, segments, peak_list.energies(),
                  list(peak_list.peaks), step, factor)


def block_passes(job, doppler, segment_length, segment_count, fold=0):
    return [Pass(doppler, block, job.g2_init, segment_length, segment_count, job.checkpoint, job.energy_shift,
                 fold=fold, fold_step=job.doppler_step if fold else 0)
            for block in range(BLOCKS)]


def centred_pass(job, doppler, centre):
    return Pass(doppler, 0, job.g2_init, job.segment_length, job.segment_count, job.checkpoint, job.energy_shift,
                code_base=(centre - LANES // 2) % PHASES)


def enter_last(peak_list, search_pass, energy):
    lanes, phases = search_pass.spec.lanes()
    peak_list.offer_cells(phases, search_pass.bin_index, energy[search_pass.spec.segment_count - 1, phases])


def exhaustive(job, energy_of, snapshot):
    passes = []
    peak_list = PeakList()
    for index, word in enumerate(job.bin_words()):
        for spec in block_passes(job, word, job.segment_length, job.segment_count):
            passes.append(SearchPass(spec, STEP_SEARCH, 0, index, False))
            enter_last(peak_list, passes[-1], energy_of(spec))
    energies = peak_list.energies()
    status = DETECTED if peak_list.passes(job.threshold_coarse, PEAKS) else NOT_DETECTED
    _, first_bin, _ = peak_list.peaks[0]
    tests = [ListTest(STEP_SEARCH, 0, len(passes) - 1, job.segment_count - 1, status == DETECTED, energies)]
    return Search(result_from(peak_list, status, job, snapshot, STEP_SEARCH, 0, first_bin, job.segment_count),
                  passes, tests)


def extension(job, coarse_list, factor, newest, segments, energy_of):
    """Coarse bins above the passing one, while the first peak lies in the newest.

    Each runs its eight block passes with the segments of the passing test,
    and only the last segment enters the list, untested. The passes of the
    bin above the last one may be issued ahead and flushed.
    """
    passes = []
    extending = True
    while newest < job.coarse_bins(factor) - 1:
        word = job.offset_word(job.coarse_offset(factor, newest + 1))
        kind = PASS_EXTENSION if extending else PASS_SPECULATIVE
        for spec in block_passes(job, word, coarse_length(factor), segments):
            passes.append(SearchPass(spec, STEP_COARSE, factor, newest + 1, False, kind))
            if extending:
                enter_last(coarse_list, passes[-1], energy_of(spec))
        if not extending:
            break
        newest += 1
        extending = coarse_list.peaks[0][1] == newest
    return passes


def two_step(job, energy_of, snapshot):
    passes = []
    tests = []
    segments = 0
    for factor in FACTORS:
        length = coarse_length(factor)
        count = job.coarse_count(factor)
        step_passes = []
        for coarse_bin in range(job.coarse_bins(factor)):
            word = job.offset_word(job.coarse_offset(factor, coarse_bin))
            for spec in block_passes(job, word, length, count):
                step_passes.append(SearchPass(spec, STEP_COARSE, factor, coarse_bin, True))

        # Coarse step, tested at every checkpoint
        coarse_list = PeakList()
        decided = False
        for number, search_pass in enumerate(step_passes):
            passes.append(search_pass)
            energy = energy_of(search_pass.spec)
            _, phases = search_pass.spec.lanes()
            for entered, segment in enumerate(checkpoints(count, job.checkpoint), 1):
                coarse_list.offer_cells(phases, search_pass.bin_index, energy[segment, phases])
                segments = segment + 1
                decided = coarse_list.passes(job.threshold_coarse, PEAKS)
                tests.append(ListTest(STEP_COARSE, factor, len(passes) - 1, segment, decided,
                                      coarse_list.energies()))
                if decided:
                    search_pass.kind = PASS_DECIDING
                    search_pass.entered = entered
                    break
            if decided:
                for later in step_passes[number + 1:]:
                    later.kind = PASS_SPECULATIVE
                    passes.append(later)
                passes.extend(extension(job, coarse_list, factor, search_pass.bin_index, segments, energy_of))
                break
        if not decided:
            if factor == FACTORS[-1]:
                phase, coarse_bin, _ = coarse_list.peaks[0]
                bin_offset = job.coarse_offset(factor, coarse_bin)
                return Search(result_from(coarse_list, NOT_DETECTED, job, snapshot, STEP_COARSE, factor // 2,
                                          bin_offset, segments), passes, tests)
            continue

        # Fine step around the first coarse peak after the extension
        centre, coarse_bin, _ = coarse_list.peaks[0]
        centre_offset = job.coarse_offset(factor, coarse_bin)
        fine_list = PeakList()
        for fine_bin in range(factor + 3):
            word = job.offset_word(centre_offset + fine_bin - factor // 2 - 1)
            passes.append(SearchPass(centred_pass(job, word, centre), STEP_FINE, factor, fine_bin, False))
            enter_last(fine_list, passes[-1], energy_of(passes[-1].spec))
        detected = fine_list.passes(job.threshold_fine, 3)
        tests.append(ListTest(STEP_FINE, factor, len(passes) - 1, job.segment_count - 1, detected,
                              fine_list.energies()))
        if detected or factor == FACTORS[-1]:
            _, fine_bin, _ = fine_list.peaks[0]
            bin_offset = centre_offset + fine_bin - factor // 2 - 1
            return Search(result_from(fine_list, DETECTED if detected else NOT_DETECTED, job, snapshot, STEP_FINE,
                                      factor // 2, bin_offset, segments), passes, tests)
    raise AssertionError("two-step search ended without a result")


def fold(job, energy_of, snapshot):
    ratio = job.fold_ratio
    words = job.bin_words()
    groups = -(-job.bins // ratio)
    passes = []
    tests = []
    group_list = PeakList()
    for group in range(groups):
        members = range(group * ratio, min(job.bins, group * ratio + ratio))
        for spec in block_passes(job, words[members[0]], job.segment_length, job.segment_count, len(members) - 1):
            passes.append(SearchPass(spec, STEP_COARSE, ratio, group, False))
            enter_last(group_list, passes[-1], energy_of(spec))
    found = group_list.passes(job.threshold_coarse, PEAKS)
    tests.append(ListTest(STEP_COARSE, ratio, len(passes) - 1, job.segment_count - 1, found, group_list.energies()))
    if not found:
        _, group, _ = group_list.peaks[0]
        return Search(result_from(group_list, NOT_DETECTED, job, snapshot, STEP_COARSE, ratio // 2, group,
                                  job.segment_count), passes, tests)

    # Resolution step, one unfolded pass per bin of the group
    centre, group, _ = group_list.peaks[0]
    resolution_list = PeakList()
    for index in range(group * ratio, min(job.bins, group * ratio + ratio)):
        passes.append(SearchPass(centred_pass(job, words[index], centre), STEP_FINE, ratio, index, False))
        enter_last(resolution_list, passes[-1], energy_of(passes[-1].spec))
    detected = resolution_list.passes(job.threshold_fine, 3)
    tests.append(ListTest(STEP_FINE, ratio, len(passes) - 1, job.segment_count - 1, detected,
                          resolution_list.energies()))
    _, index, _ = resolution_list.peaks[0]
    return Search(result_from(resolution_list, DETECTED if detected else NOT_DETECTED, job, snapshot, STEP_FINE,
                              ratio // 2, index, job.segment_count), passes, tests)


def search(job, nibbles, snapshot=0, snapshot_valid=True, energy_of=None):
    """Every pass, every list test and the result of one job."""
    if job.rejected(snapshot_valid):
        return Search(Result(REJECTED, job.tag, snapshot), [], [])
    energy_of = energy_of or fixed_energy(nibbles)
    runner = {MODE_EXHAUSTIVE: exhaustive, MODE_TWO_STEP: two_step, MODE_FOLD: fold}[job.mode]
    return runner(job, energy_of, snapshot)


def run_job(job, nibbles, snapshot=0, snapshot_valid=True):
    return search(job, nibbles, snapshot, snapshot_valid).result


def aborted_result(job, search_pass, snapshot):
    """Record fields that an abort during search_pass predicts. SEGMENTS is
    0 for an exhaustive job and N for a fold job. A two-step job reports
    the coarse checkpoints tested before the abort, which depend on its cycle
    and are left 0 here."""
    factor = search_pass.factor // 2 if search_pass.step != STEP_SEARCH else 0
    segments = job.segment_count if job.mode == MODE_FOLD else 0
    return Result(ABORTED, job.tag, snapshot, segments=segments, step=search_pass.step, factor=factor)


def job_surface(job, nibbles):
    """Cell energies (bins, 2046) at the end of the dwell of an exhaustive job."""
    i_sums, q_sums = coherent_sums(nibbles, job.bin_words(), job.g2_init, job.segment_length, job.segment_count)
    return running_energy(i_sums, q_sums, job.energy_shift)[:, -1, :]


# ------------------------------------------------------------------------------
# Floating-point search
# ------------------------------------------------------------------------------

def float_energy(nibbles):
    """Energies of a pass with an exact complex wipeoff and no shift or limit."""
    i_value, q_value = nibble_values(nibbles)
    value = i_value.astype(np.float64) + 1j * q_value.astype(np.float64)
    cache = {}

    def sums(word, pass_):
        key = (word, pass_.g2_init, pass_.segment_length, pass_.segment_count)
        if key not in cache:
            total = pass_.samples
            m = np.arange(total, dtype=np.float64)
            cycles = np.mod(m * word, 2.0**32) / 2.0**32
            wiped = value[:total] * np.exp(-2j * np.pi * cycles)
            key_index = (np.arange(total) // pass_.segment_length) * PHASES + np.arange(total) % PHASES
            size = pass_.segment_count * PHASES
            folded = (np.bincount(key_index, weights=wiped.real, minlength=size)
                      + 1j * np.bincount(key_index, weights=wiped.imag, minlength=size))
            folded = folded.reshape(pass_.segment_count, PHASES)
            matrix = circulant(pass_.g2_init)
            cache[key] = (matrix @ folded.real.T + 1j * (matrix @ folded.imag.T)).T
        return cache[key]

    def energy_of(pass_):
        total = sum(sums(word, pass_) for word in pass_.dopplers)
        return np.cumsum(np.abs(total) ** 2, axis=0)

    return energy_of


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
        threshold_coarse=parse_number(fields.get("coarse", "0x220")),
        threshold_fine=parse_number(fields.get("fine", "0x280")),
        fold_ratio=int(fields.get("fold", 2)),
    )


def job_controls(fields):
    """Testbench controls of a job: abort after a pass of its own, and flush."""
    return {"abort": int(fields.get("abort", -1)), "delay": int(fields.get("delay", 0)),
            "flush": int(fields.get("flush", 0)), "want": int(fields.get("want", -1)),
            "truth": int(fields.get("truth", 0)), "first": int(fields.get("first", 0))}


@dataclasses.dataclass
class Case:
    sky: object
    fe_config: object
    passes: list
    pass_controls: list
    jobs: list
    job_controls: list
    skies: list = None
    job_skies: list = None


def sky_from(fields, satellites):
    return sky.Sky(
        seed=fields["seed"],
        slots=int(round(float(fields.get("ms", 24.0)) * sky.SLOTS_PER_MS)),
        satellites=satellites,
        bits=int(fields.get("bits", 2)),
        threshold_sigma=float(fields.get("threshold", 1.0)),
        noise=bool(int(fields.get("noise", 1))),
    )


def load_case(path):
    """A case of one or more skies. Satellites and jobs belong to the sky
    line above them."""
    sky_lines = []
    job_skies = []
    fe_ctrl = 0x000A0601
    passes = []
    controls = []
    jobs = []
    job_control = []
    for kind, fields, where in read_case(path):
        if kind == "sky":
            sky_lines.append((fields, []))
        elif kind == "sat":
            if not sky_lines:
                raise ValueError(f"{where}: satellite before the first sky line")
            sky_lines[-1][1].append(satellite_from(fields))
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
                code_base=int(fields["base"]) if "base" in fields else None,
                fold=int(fields.get("fold", 0)),
                fold_step=doppler_of(fields, "fold_step", "fold_step_hz"),
            ))
            controls.append({key: int(fields.get(key, 0)) for key in
                             ("stall", "wait", "run", "abort", "abort_next", "reset")})
        elif kind == "job":
            jobs.append(job_from(fields, len(jobs) + 1))
            job_control.append(job_controls(fields))
            job_skies.append(max(0, len(sky_lines) - 1))
        else:
            raise ValueError(f"{where}: unknown line kind {kind}")
    if not sky_lines:
        raise ValueError(f"{path}: no sky line")
    skies = [sky_from(fields, satellites) for fields, satellites in sky_lines]
    config = fe.FeConfig.from_registers(fe_ctrl)
    return Case(skies[0], config, passes, controls, jobs, job_control, skies, job_skies)


def single_sky(case, path):
    if len(case.skies) != 1:
        raise ValueError(f"{path}: only job cases may hold more than one sky")
    return case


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
    if not 0 < args.lanes <= LANES:
        raise ValueError(f"lane count {args.lanes} outside 1 to {LANES}")
    case = single_sky(load_case(args.case), args.case)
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
        entries = pass_drain(pass_, nibbles, lanes=args.lanes)
        pass_lines.append([pass_.doppler, pass_.code_block, pass_.g2_init, new_code, pass_.segment_length,
                           pass_.segment_count, pass_.checkpoint, pass_.energy_shift, control["stall"],
                           control["wait"], control["run"], control["abort"], control["abort_next"],
                           control["reset"], len(entries), pass_.base, pass_.fold, pass_.fold_step])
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
# Job testbench files
# ------------------------------------------------------------------------------

def pass_entries(search_pass, nibbles):
    """Drain entries of a search pass, each with an optional flag.

    Only coarse passes use their earlier checkpoints. Whether the others
    stream them as well is left open, so those entries are optional.
    """
    entries = pass_drain(search_pass.spec, nibbles)
    last_only = not search_pass.coarse
    return [(entry, last_only and not entry.last) for entry in entries]


def required_entries(search_pass, entries):
    if search_pass.kind == PASS_SPECULATIVE:
        return 0
    if search_pass.kind == PASS_DECIDING:
        lanes = len(search_pass.spec.lanes()[0])
        return search_pass.entered * lanes
    return sum(1 for _, optional in entries if not optional)


# How much of an expected record the testbench compares
EXPECT_FULL = 0
EXPECT_ABORTED = 1
EXPECT_STATUS = 2
EXPECT_FLUSHED = 3
EXPECT_TAKEN = 4


def sky_truth(made, job):
    """Half-chip phase and Doppler offset in JOB_STEP of the job's satellite.

    The phase is that of snapshot sample 0, at the centre of its eight
    slots, and the Doppler is taken at the middle of the job's dwell.
    """
    matches = [sat for sat in made.satellites if sat.g2_init == job.g2_init]
    if len(matches) != 1:
        raise ValueError(f"job of G2_INIT {job.g2_init:03x} checks the truth but has {len(matches)} satellites")
    sat = matches[0]
    phase = (2.0 * (sat.code_phase + 3.5 / 16.0)) % PHASES
    doppler = sat.doppler + sat.doppler_rate * job.pass_samples / 2.0 / SNAPSHOT_RATE_HZ
    hz_per_word = SNAPSHOT_RATE_HZ / 2.0**32
    offset = (doppler - signed32(job.doppler_centre) * hz_per_word) / (signed32(job.doppler_step) * hz_per_word)
    return phase, offset


def truth_offset(result, job):
    """Doppler offset in JOB_STEP of a result's first peak, None for a fold group."""
    if job.mode == MODE_TWO_STEP:
        return result.bin_index
    if job.mode == MODE_FOLD and result.step == STEP_COARSE:
        return None
    return result.bin_index - job.bins // 2


def near_truth(result, job, phase, offset):
    reported = truth_offset(result, job)
    distance = abs(result.phase - phase) % PHASES
    return (result.status == DETECTED and reported is not None and abs(reported - offset) <= TRUTH_BINS
            and min(distance, PHASES - distance) <= TRUTH_PHASES)


def first_factor(found):
    """Factor of the first passing coarse test of a two-step search, or 0."""
    return next((test.factor for test in found.tests if test.step == STEP_COARSE and test.passed), 0)


def write_lines(path, lines):
    with open(path, "w") as handle:
        for line in lines:
            handle.write(" ".join(str(value) for value in line) + "\n")


def command_job(args):
    from . import fft

    case = load_case(args.case)
    os.makedirs(args.out, exist_ok=True)
    snapshots = []
    for number, made in enumerate(case.skies):
        snapshots.append(snapshot_stream(sky.all_slots(made), case.fe_config, 0, SNAPSHOT_SAMPLES))
        write_hex_nibbles(os.path.join(args.out, "samples.hex" if number == 0 else f"samples_{number}.hex"),
                          snapshots[-1])
    write_lines(os.path.join(args.out, "skies.txt"),
                [[number, case.job_skies.index(number) if number in case.job_skies else len(case.jobs),
                  case.job_skies.count(number)] for number in range(len(case.skies))])

    job_lines = []
    pass_lines = []
    entry_lines = []
    expected_lines = []
    truth_lines = []
    status = 0
    flushed = False
    for job_index, (job, control) in enumerate(zip(case.jobs, case.job_controls)):
        nibbles = snapshots[case.job_skies[job_index]]
        found = search(job, nibbles, snapshot=1)
        result = found.result
        kind = EXPECT_FULL
        if flushed:
            result = Result(ABORTED, job.tag, 1)
            kind = EXPECT_STATUS
        elif control["abort"] >= 0:
            result = aborted_result(job, found.passes[control["abort"]], 1)
            kind = EXPECT_ABORTED
            flushed = bool(control["flush"])
        job_lines.append([f"{word:08x}" for word in job.registers()]
                         + [control["abort"], control["delay"], control["flush"], len(found.passes)])
        for search_pass in found.passes:
            entries = pass_entries(search_pass, nibbles)
            spec = search_pass.spec
            pass_lines.append([job_index, search_pass.step, search_pass.factor, search_pass.bin_index,
                               search_pass.kind, int(search_pass.coarse), spec.doppler, spec.base, spec.code_block,
                               spec.segment_length, spec.segment_count, spec.checkpoint, spec.energy_shift,
                               spec.fold, spec.fold_step, len(entries), required_entries(search_pass, entries)])
            for entry, optional in entries:
                entry_lines.append([len(pass_lines) - 1, entry.checkpoint, int(entry.last), entry.lane,
                                    entry.energy, int(optional)])
        expected_lines.append([job_index, kind]
                              + [f"{word:08x}" for word in result.record().words])

        if control["truth"]:
            phase, offset = sky_truth(case.skies[case.job_skies[job_index]], job)
            truth_lines.append([job_index, f"{phase:.4f}", f"{offset:.4f}"])
            print(f"job {job_index}: truth phase {phase:.2f} offset {offset:+.2f}, the model's first peak "
                  f"{'is' if near_truth(result, job, phase, offset) else 'is not'} within {TRUTH_BINS} bin and "
                  f"{TRUTH_PHASES} half chips")

        if control["want"] >= 0 and result.status != control["want"]:
            print(f"job {job_index}: the model gives status {result.status}, the case wants {control['want']}")
            status = 1
        first = first_factor(found)
        if control["first"] and first != control["first"]:
            print(f"job {job_index}: the first coarse test passes at factor {first}, the case wants "
                  f"{control['first']}")
            status = 1

        # Independent check of every surface the search used
        compared, mismatched, worst = fft.check_search(found, nibbles)
        if mismatched or worst > 1e-3:
            print(f"job {job_index}: FFT check found {mismatched} of {compared} sums differing")
            status = 1
        passed = [test for test in found.tests if test.passed]
        extended = sum(1 for search_pass in found.passes if search_pass.kind == PASS_EXTENSION) // BLOCKS
        print(f"job {job_index}: tag {job.tag} mode {job.mode} status {result.status} step {result.step} "
              f"factor {result.factor} phase {result.phase} bin {result.bin_index} segments {result.segments}, "
              f"{len(found.passes)} passes, {len(found.tests)} tests, {len(passed)} passed, "
              f"{extended} bins extended, FFT {compared} sums equal")

    write_lines(os.path.join(args.out, "jobs.txt"), job_lines)
    write_lines(os.path.join(args.out, "passes.txt"), pass_lines)
    write_lines(os.path.join(args.out, "drain.txt"), entry_lines)
    write_lines(os.path.join(args.out, "expected.txt"), expected_lines)
    write_lines(os.path.join(args.out, "truth.txt"), truth_lines)
    print(f"{args.case}: {len(job_lines)} jobs, {len(pass_lines)} passes, {len(entry_lines)} drain entries")
    return status


# ------------------------------------------------------------------------------
# Job order testbench files
# ------------------------------------------------------------------------------

QUEUE_PLACES = 8
ORDER_KINDS = ("capture", "host", "reacq", "timed", "flush", "abort", "started", "idle")


def reacq_job(fields, tag):
    """A reacquisition job as the loop unit forms it: exhaustive, FRESH = 1."""
    job = job_from(fields, tag)
    job.mode = MODE_EXHAUSTIVE
    job.fresh = True
    job.fold_ratio = 0
    return job


def load_order_case(path):
    """Skies, one per snapshot number in turn, and rounds of queue steps.

    A round line starts a round, which begins from reset. With offsets=a,b
    its steps up to the end line are repeated once for each offset, which
    places the push of the timed line that many cycles after the flush
    before it (before the flush when negative).
    """
    sky_lines = []
    rounds = []
    body = None
    offsets = None
    for kind, fields, where in read_case(path):
        if kind == "sky":
            sky_lines.append((fields, []))
        elif kind == "sat":
            if not sky_lines:
                raise ValueError(f"{where}: satellite before the first sky line")
            sky_lines[-1][1].append(satellite_from(fields))
        elif kind == "round":
            if body is not None:
                raise ValueError(f"{where}: round inside a round")
            body = []
            offsets = [int(value) for value in fields["offsets"].split(",")] if "offsets" in fields else [0]
        elif kind == "end":
            if body is None:
                raise ValueError(f"{where}: end without a round")
            for offset in offsets:
                rounds.append((offset, body))
            body = None
        elif kind in ORDER_KINDS:
            if body is None:
                raise ValueError(f"{where}: {kind} outside a round")
            body.append((kind, fields, where))
        else:
            raise ValueError(f"{where}: unknown line kind {kind}")
    if body is not None:
        raise ValueError(f"{path}: round without an end line")
    if not sky_lines or not rounds:
        raise ValueError(f"{path}: no sky or no round")
    return [sky_from(fields, satellites) for fields, satellites in sky_lines], rounds


def last_pass(queue, where):
    """Passes of the round up to the running job's last, all exhaustive."""
    from . import jobqueue

    jobs = [item.entry.job for item in queue.ended]
    if queue.running is None or any(item.how != jobqueue.ENDED_FULL for item in queue.ended):
        raise ValueError(f"{where}: a late flush needs a running job and no aborted job before it")
    jobs.append(queue.running.job)
    if any(job.mode != MODE_EXHAUSTIVE for job in jobs):
        raise ValueError(f"{where}: a late flush counts the passes of exhaustive jobs only")
    return sum(job.bins * BLOCKS for job in jobs)


def flush_end(queue, before, records_before):
    """Records made once every job of the last flush has ended, or -1."""
    flushed = sum(not item.running for item in queue.ended[before:]) + len(queue.flushing)
    if not flushed:
        return -1
    return records_before + len(queue.ended) + (1 + len(queue.flushing) if queue.flushing else 0)


def command_order(args):
    from . import fft
    from . import jobqueue

    skies, rounds = load_order_case(args.case)
    os.makedirs(args.out, exist_ok=True)
    config = fe.FeConfig.from_registers(0x000A0601)
    streams = [snapshot_stream(sky.all_slots(made), config, 0, SNAPSHOT_SAMPLES) for made in skies]

    script = []
    job_lines = []
    expected_lines = []
    searched = {}
    bounds = []
    records_before = 0
    highest = 0
    status = 0

    def ended_lines(queue, first):
        nonlocal status
        lines = []
        for ended in queue.ended[first:]:
            entry = ended.entry
            job = entry.job
            if ended.how == jobqueue.ENDED_ABORTED:
                if ended.running:
                    kind = EXPECT_ABORTED
                else:
                    kind = EXPECT_TAKEN if ended.taken else EXPECT_FLUSHED
                result = Result(ABORTED, job.tag, entry.snapshot)
            else:
                key = (tuple(job.registers()), (entry.snapshot - 1) % len(streams))
                if key not in searched:
                    nibbles = streams[key[1]]
                    found = search(job, nibbles, snapshot=entry.snapshot)
                    compared, mismatched, worst = fft.check_search(found, nibbles)
                    if mismatched or worst > 1e-3:
                        print(f"job {entry.index}: FFT check found {mismatched} of {compared} sums differing")
                        status = 1
                    searched[key] = found.result
                result = dataclasses.replace(searched[key], snapshot=entry.snapshot)
                kind = EXPECT_FULL
            aborted[global_index[id(entry)]] = ended.how == jobqueue.ENDED_ABORTED
            lines.append([global_index[id(entry)], kind] + [f"{word:08x}" for word in result.record().words])
            print(f"record {len(expected_lines) + len(lines) - 1}: job {global_index[id(entry)]} tag "
                  f"{job.tag:#04x} {'host' if entry.source == jobqueue.HOST else 'loop'} fresh {int(entry.fresh)} "
                  f"snapshot {entry.snapshot} {'aborted' if ended.how == jobqueue.ENDED_ABORTED else 'searched'}"
                  f"{' (running)' if ended.how == jobqueue.ENDED_ABORTED and ended.running else ''}"
                  f"{' (taken for the next search)' if ended.taken else ''}")
        return lines

    global_index = {}
    aborted = {}
    for number, (offset, body) in enumerate(rounds):
        print(f"round {number}, offset {offset}")
        queue = jobqueue.JobQueue()
        script.append(["reset", records_before])
        seen = 0
        step = 0

        def push(kind, fields, where):
            nonlocal highest
            tag = len(job_lines) + 1
            if kind == "reacq":
                job = reacq_job(fields, tag)
                source = jobqueue.LOOP
            else:
                job = job_from(fields, tag)
                source = jobqueue.HOST
            bound = None
            if source == jobqueue.HOST and not job.fresh and queue.host_newest == queue.current \
                    and queue.fresh_waiting():
                held = queue.holding()
                if not held:
                    raise ValueError(f"{where}: the snapshot this job names depends on timing")
                bound = held
            entry = queue.push(job, source)
            highest = max(highest, entry.snapshot)
            global_index[id(entry)] = len(job_lines)
            job_lines.append([f"{word:08x}" for word in job.registers()] + [-1, 0, 0, 0])
            script.append(["host" if source == jobqueue.HOST else "reacq"]
                          + [f"{word:08x}" for word in job.registers()] + [global_index[id(entry)], -1])
            if bound is not None:
                bounds.append((len(script) - 1, bound))

        while step < len(body):
            kind, fields, where = body[step]
            step += 1
            if kind == "capture":
                queue.capture()
                highest = max(highest, queue.current)
                script.append(["capture", records_before + len(queue.ended)])
            elif kind in ("host", "reacq"):
                for copy in range(int(fields.get("copies", 1))):
                    copied = dict(fields)
                    if "tag" in fields:
                        copied["tag"] = str(parse_number(fields["tag"]) + copy)
                    push(kind, copied, where)
            elif kind in ("flush", "abort"):
                strobe_flush = int(kind == "flush")
                strobe_abort = int(fields.get("abort", 1)) if kind == "flush" else 1
                if strobe_abort and queue.running is not None and queue.running.job.mode != MODE_EXHAUSTIVE:
                    raise ValueError(f"{where}: only an exhaustive job's aborted record is predicted here")
                running = int(queue.running is not None)
                records = records_before + len(queue.ended)
                queued = len(queue.waiting)
                late = bool(int(fields.get("late", 0)))
                passes = last_pass(queue, where) if late else -1
                timed = step < len(body) and body[step][0] == "timed"
                if not timed:
                    script.append(["abort", strobe_flush, strobe_abort, running, records, queued, passes])
                    before = len(queue.ended)
                    held = queue.abort(strobe_flush, strobe_abort, late)
                    script[-1] += [flush_end(queue, before, records_before), held]
                    expected_lines.extend(ended_lines(queue, seen))
                    seen = len(queue.ended)
                    continue
                timed_kind, timed_fields, timed_where = body[step]
                step += 1
                shift = int(timed_fields.get("offset", offset))
                source = timed_fields.get("source", "host")
                if source not in ("host", "reacq"):
                    raise ValueError(f"{timed_where}: unknown source {source}")
                if source == "host" and abs(shift) < 2:
                    raise ValueError(f"{timed_where}: a push and an ACQ_ABORT write are at least two cycles apart")
                flushed = len(queue.waiting) if strobe_flush else 0
                refused = int(source == "reacq" and strobe_flush and (0 <= shift <= 1 or (shift == 2 and flushed >= 2)))
                script.append(["timed", shift, strobe_flush, strobe_abort, running, records, refused, queued,
                               passes])
                timed_line = script[-1]
                if shift < 0:
                    loop_jobs = sum(entry.source == jobqueue.LOOP for entry in queue.waiting)
                    if source == "reacq" and (len(queue.waiting) > QUEUE_PLACES - 2 or loop_jobs >= 4):
                        raise ValueError(f"{timed_where}: the queue refuses this offer before the flush")
                    push(source, timed_fields, timed_where)
                    before = len(queue.ended)
                    held = queue.abort(strobe_flush, strobe_abort, late)
                    timed_line += [flush_end(queue, before, records_before), held]
                else:
                    before = len(queue.ended)
                    held = queue.abort(strobe_flush, strobe_abort, late)
                    timed_line += [flush_end(queue, before, records_before), held]
                    push(source, timed_fields, timed_where)
            elif kind == "timed":
                raise ValueError(f"{where}: a timed push must follow a flush or abort line")
            elif kind == "started":
                snapshot = int(fields["snapshot"])
                queue.run_until_started(snapshot)
                script.append(["started", snapshot, records_before + len(queue.ended)])
            elif kind == "idle":
                queue.run_all()
                script.append(["idle", records_before + len(queue.ended)])
            expected_lines.extend(ended_lines(queue, seen))
            seen = len(queue.ended)
        if queue.running is not None or queue.waiting:
            raise ValueError(f"{args.case}: round {number} does not end idle")
        records_before += len(queue.ended)

    # A push that names the current snapshot while a fresh job waits must
    # come before the last job of that snapshot has made its record. A job
    # that a later step aborts cannot end before it.
    position = {line[0]: index for index, line in enumerate(expected_lines)}
    for line, held in bounds:
        if any(aborted[global_index[id(entry)]] for entry in held):
            continue
        script[line][-1] = max(position[global_index[id(entry)]] for entry in held) + 1

    for number in range(1, highest + 1):
        write_hex_nibbles(os.path.join(args.out, f"snapshot_{number}.hex"), streams[(number - 1) % len(streams)])
    write_lines(os.path.join(args.out, "order.txt"), script)
    write_lines(os.path.join(args.out, "jobs.txt"), job_lines)
    write_lines(os.path.join(args.out, "expected.txt"), expected_lines)
    print(f"{args.case}: {len(rounds)} rounds, {len(job_lines)} jobs, {len(expected_lines)} records, "
          f"snapshots 1 to {highest}")
    return status


# ------------------------------------------------------------------------------
# Top-level files
# ------------------------------------------------------------------------------

def command_top(args):
    case = single_sky(load_case(args.case), args.case)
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
    case = single_sky(load_case(args.case), args.case)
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
    corr.add_argument("--lanes", type=int, default=LANES, help="lane count of the correlator under test")
    corr.set_defaults(handler=command_corr)

    top = commands.add_parser("top", help="sky and job registers for a top-level test")
    top.add_argument("--case", required=True, help="case file")
    top.add_argument("--out", required=True, help="output folder")
    top.set_defaults(handler=command_top)

    job = commands.add_parser("job", help="samples, passes, drain entries and records for the job testbench")
    job.add_argument("--case", required=True, help="case file")
    job.add_argument("--out", required=True, help="output folder")
    job.set_defaults(handler=command_job)

    order = commands.add_parser("order", help="queue steps, snapshots and records for the job order tests")
    order.add_argument("--case", required=True, help="case file")
    order.add_argument("--out", required=True, help="output folder")
    order.set_defaults(handler=command_order)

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
