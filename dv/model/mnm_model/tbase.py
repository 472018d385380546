# ------------------------------------------------------------------------------
# tbase.py  Measurement epochs, PPS and timemark timing
# ------------------------------------------------------------------------------

import dataclasses
import math

from . import records
from . import trk

SLOTS_PER_MS = 16368
SLOTS_PER_SAMPLE = 4
CORE_PER_SLOT = 5
MEAS_GUARD_SLOTS = 512


# ------------------------------------------------------------------------------
# Measurement epochs
# ------------------------------------------------------------------------------

def epoch_slots(enable_time, period_ms, last_slot):
    """Slots of measurement epochs up to last_slot for MEAS_EN written at
    receiver time enable_time."""
    period = period_ms * SLOTS_PER_MS
    earliest = enable_time + MEAS_GUARD_SLOTS
    first = -(-earliest // period) * period
    return list(range(first, last_slot + 1, period))


def latch_sample(slot):
    return slot // SLOTS_PER_SAMPLE


# ------------------------------------------------------------------------------
# MEAS_EN cleared and set again
# ------------------------------------------------------------------------------

SLOTS_PER_BLOCK = 256
ENGINES = 2
BOUNDARY_MIN = 1
BOUNDARY_MAX = 9
REPORT_STEP = 64
REPORT_LATE = 96

# A clear this close to the window of the last report may meet that report
# inside mnm_tbase in either order, so the epoch is left open there.
CLEAR_MARGIN = 2

WRITTEN = "written"
OPEN = "open"
CANCELLED = "cancelled"


def last_report_window(block, channels):
    """First and last core cycle, counted from the slot 0 strobe, in which
    the last report of a block with the given number of channels scheduled
    can come. The boundary follows the strobe of the block's last slot by
    1 to 9 cycles, processing starts one cycle later, and place k reports
    64 (k + 1) to 64 (k + 1) + 96 cycles after that."""
    last_strobe = CORE_PER_SLOT * (SLOTS_PER_BLOCK * block + SLOTS_PER_BLOCK - 1)
    places = -(-channels // ENGINES)
    first = last_strobe + BOUNDARY_MIN + 1 + REPORT_STEP * places
    latest = last_strobe + BOUNDARY_MAX + 1 + REPORT_STEP * places + REPORT_LATE
    return first, latest


def epoch_outcomes(writes, period_ms, last_slot, channels_at):
    """Outcome of every epoch slot up to last_slot under a sequence of
    MEAS_CTRL writes.

    writes holds (enable, cycle, complete) in access order, cycle being the
    access cycle counted from the slot 0 strobe. complete marks a clear
    made after the records of the last epoch whose latch block has ended
    were seen leaving the block. channels_at(block) gives the number of
    channels scheduled in a block. An epoch that a clear finds with all its
    channels reported is written, one that it finds before the earliest
    last report is cancelled, and one in between is open. Every scheduled
    channel reports within its window, so the three-block rule closes no
    epoch here. A set arms the epochs from 512 slots after the receiver
    time of the cycle after its access cycle, which can arm again a slot
    that an earlier clear cancelled.
    """
    period = period_ms * SLOTS_PER_MS
    rank = {CANCELLED: 0, OPEN: 1, WRITTEN: 2}
    outcomes = {}

    def mark(slot, outcome):
        if slot not in outcomes or rank[outcome] > rank[outcomes[slot]]:
            outcomes[slot] = outcome

    first = None
    for enable, cycle, complete in writes:
        if enable:
            following = (cycle + 1) // CORE_PER_SLOT
            first = -(-(following + MEAS_GUARD_SLOTS) // period) * period
            continue
        if first is None:
            continue
        slots = list(range(first, last_slot + 1, period))
        ended = [slot for slot in slots
                 if CORE_PER_SLOT * (SLOTS_PER_BLOCK * (latch_sample(slot) // trk.BLOCK + 1)) <= cycle]
        for slot in slots:
            block = latch_sample(slot) // trk.BLOCK
            earliest, latest = last_report_window(block, channels_at(block))
            if cycle >= latest + CLEAR_MARGIN or (complete and ended and slot == ended[-1]):
                mark(slot, WRITTEN)
            elif cycle <= earliest - CLEAR_MARGIN:
                mark(slot, CANCELLED)
            else:
                mark(slot, OPEN)
        first = None
    if first is not None:
        for slot in range(first, last_slot + 1, period):
            mark(slot, WRITTEN)
    return outcomes


@dataclasses.dataclass
class Counts:
    code_epochs: int = 0
    carrier_cycles: int = 0


def measurements(reports, epochs, epoch_count_base=0, status=None):
    """MEAS_HDR and MEAS records from block reports, as mnm_tbase builds them.

    Counts follow the reports block by block. A restart clears a channel's
    counts before its block is added, and in a latch block the part up to
    the latch sample is added before the record is formed. status(channel,
    latch block) gives the lock flags and C/N0, which are 0 without it.
    """
    status = status or (lambda channel, block: (0, 0))
    by_block = {}
    for report in reports:
        by_block.setdefault(report.block, []).append(report)
    latch_blocks = {latch_sample(slot) // trk.BLOCK: slot for slot in epochs}
    counts = {}
    out = []
    epoch_index = {slot: index for index, slot in enumerate(sorted(epochs))}

    # A latch block with no channel scheduled still gives its MEAS_HDR
    for block in sorted(set(by_block) | set(latch_blocks)):
        block_reports = sorted(by_block.get(block, []), key=lambda report: report.channel)
        entries = []
        for report in block_reports:
            count = counts.setdefault(report.channel, Counts())
            if report.restart:
                count.code_epochs = 0
                count.carrier_cycles = 0
            count.code_epochs += int(report.epoch)
            count.carrier_cycles += report.wraps
            if report.latch:
                entries.append((report, count.code_epochs, count.carrier_cycles))
                count.code_epochs += int(report.epoch_after)
                count.carrier_cycles += report.wraps_after

        if block not in latch_blocks:
            continue
        slot = latch_blocks[block]
        epoch_count = epoch_index[slot] + epoch_count_base
        mask = 0
        for report, _, _ in entries:
            mask |= 1 << report.channel
        out.append(records.meas_hdr_record(slot, epoch_count, mask))
        for report, code_epochs, carrier_cycles in entries:
            flags, cn0 = status(report.channel, block)
            out.append(records.meas_record(
                channel=report.channel,
                generation=report.generation,
                code_epochs=code_epochs,
                chip=report.latch_chip,
                code_frac=report.latch_code_frac,
                carrier_cycles=carrier_cycles,
                carr_phase=report.latch_carr_phase,
                carr_freq=report.latch_carr_freq,
                epoch_count=epoch_count,
                flags=flags,
                cn0=cn0,
            ))
    return out


def measurements_direct(latch_values, epochs, schedule, epoch_count_base=0, status=None):
    """The same records from the sample-level latch values of trk."""
    status = status or (lambda channel, block: (0, 0))
    out = []
    by_sample = {}
    for value in latch_values:
        by_sample.setdefault(value.sample, []).append(value)
    for index, slot in enumerate(sorted(epochs)):
        sample = latch_sample(slot)
        values = sorted(by_sample.get(sample, []), key=lambda value: value.channel)
        scheduled = sorted(schedule.get(sample // trk.BLOCK, []))
        if [value.channel for value in values] != scheduled:
            raise ValueError(f"latch values at sample {sample} do not match the schedule")
        mask = sum(1 << channel for channel in scheduled)
        epoch_count = index + epoch_count_base
        out.append(records.meas_hdr_record(slot, epoch_count, mask))
        for value in values:
            flags, cn0 = status(value.channel, sample // trk.BLOCK)
            out.append(records.meas_record(
                channel=value.channel,
                generation=value.generation,
                code_epochs=value.code_epochs,
                chip=value.chip,
                code_frac=value.code_frac,
                carrier_cycles=value.carrier_cycles,
                carr_phase=value.carr_phase,
                carr_freq=value.carr_freq,
                epoch_count=epoch_count,
                flags=flags,
                cn0=cn0,
            ))
    return out


# ------------------------------------------------------------------------------
# PPS
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class Pulse:
    rise_slot: int
    fall_slot: int
    offset_cycles: int


def pps_pulses(pps_time, period, width, offset, enable_time, last_slot):
    """Pulses due after EN was set at receiver time enable_time.

    A pulse whose slot is at or before enable_time has passed and is skipped.
    Passed pulses are stepped over at one per slot, so the pulse at
    pps_time + k x period can be skipped as well when it is due within k
    slots of enable_time. Such a pulse is returned here as made.
    """
    width = width or 1
    pulses = []
    due = pps_time
    if period:
        while due <= enable_time:
            due += period
    elif due <= enable_time:
        return pulses
    while due <= last_slot:
        pulses.append(Pulse(due, due + width, offset))
        if not period:
            break
        due += period
    return pulses


def pps_level(pulses, core_cycle, slot_zero_cycle):
    """Expected pps level at a core cycle, the slot strobe of slot t being
    at cycle slot_zero_cycle + 5t."""
    for pulse in pulses:
        rise = slot_zero_cycle + CORE_PER_SLOT * pulse.rise_slot + pulse.offset_cycles
        fall = slot_zero_cycle + CORE_PER_SLOT * pulse.fall_slot + pulse.offset_cycles
        if rise <= core_cycle < fall:
            return 1
    return 0


# ------------------------------------------------------------------------------
# Timemark
# ------------------------------------------------------------------------------

def timemark_candidates(edge_time, slot_zero_cycle):
    """(time, phase) values allowed for an edge at edge_time, in core cycles
    (fractional for an edge between clock edges).

    The stored cycle lies two to three core cycles after the edge, and the
    phase counts core cycles since the slot strobe.
    """
    out = []
    first = math.ceil(edge_time + 2)
    last = math.floor(edge_time + 3)
    for cycle in range(first, last + 1):
        offset = cycle - slot_zero_cycle
        out.append((offset // CORE_PER_SLOT, offset % CORE_PER_SLOT))
    return out
