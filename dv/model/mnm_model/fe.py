# ------------------------------------------------------------------------------
# fe.py  Sample path: slots, mix, blanking, AGC, decimation
# ------------------------------------------------------------------------------

import dataclasses

import numpy as np

from . import samples

SLOTS_PER_TRACKING = 4
SLOTS_PER_SNAPSHOT = 8
COUNT_MAX = (1 << 32) - 1
AGC_MAX = (1 << 24) - 1


# ------------------------------------------------------------------------------
# Configuration
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class FeConfig:
    mode_2bit: bool = True
    mix: int = 0
    blank_enable: bool = False
    blank_window_m1: int = 0
    blank_threshold: int = 0
    blank_hold: int = 0
    blank_from: int = 0
    agc_window: int = 0
    agc_start: int = 0
    dec4_threshold: int = 6
    dec8_threshold: int = 10

    @classmethod
    def from_registers(cls, fe_ctrl=0x000A0601, blank_cfg=0, agc_window=0, blank_from=0, agc_start=0):
        return cls(
            mode_2bit=bool(fe_ctrl & 1),
            mix=(fe_ctrl >> 1) & 3,
            blank_enable=bool((fe_ctrl >> 3) & 1),
            dec4_threshold=(fe_ctrl >> 8) & 0xF,
            dec8_threshold=(fe_ctrl >> 16) & 0x1F,
            blank_window_m1=blank_cfg & 0x1F,
            blank_threshold=(blank_cfg >> 8) & 0x3F,
            blank_hold=(blank_cfg >> 16) & 0xFFFF,
            blank_from=blank_from,
            agc_window=agc_window & 0xFFFFFF,
            agc_start=agc_start,
        )

    def fe_ctrl(self):
        return (int(self.mode_2bit) | (self.mix << 1) | (int(self.blank_enable) << 3)
                | (self.dec4_threshold << 8) | (self.dec8_threshold << 16))

    def blank_cfg(self):
        return self.blank_window_m1 | (self.blank_threshold << 8) | (self.blank_hold << 16)


@dataclasses.dataclass
class Segment:
    """File slots file_start .. file_start + length - 1 arrive at receiver
    times time_start onward."""
    time_start: int
    file_start: int
    length: int


def place(file_slots, segments, total_slots, first_slot=0):
    """Slot bytes at receiver times first_slot .. first_slot + total - 1.

    Times not covered by a segment are gap slots (refill, empty FIFO or an
    input that is not yet playing) and read as byte 0, whose valid bit is 0.
    """
    out = np.zeros(total_slots, dtype=np.uint8)
    for segment in segments:
        first = max(segment.time_start, first_slot)
        last = min(segment.time_start + segment.length, first_slot + total_slots)
        if first >= last:
            continue
        source = segment.file_start + first - segment.time_start
        out[first - first_slot:last - first_slot] = file_slots[source:source + last - first]
    return out


def restart_segments(starts, file_length):
    """Segments for a run with front-end restarts.

    starts lists (fe_start, file_index) pairs in time order: FE_START after a
    refill and the file slot of the first entry written after the FIFO was
    emptied. Each segment runs until the next restart takes over.
    """
    out = []
    for number, (time_start, file_index) in enumerate(starts):
        length = file_length - file_index
        if number + 1 < len(starts):
            length = min(length, starts[number + 1][0] - time_start)
        out.append(Segment(time_start, file_index, max(length, 0)))
    return out


# ------------------------------------------------------------------------------
# Result
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class AgcWindow:
    first_slot: int
    last_slot: int
    i_mag: int
    i_pos: int
    q_mag: int
    q_pos: int


@dataclasses.dataclass
class FeResult:
    first_slot: int
    i_value: np.ndarray
    q_value: np.ndarray
    gap: np.ndarray
    high: np.ndarray
    blanked: np.ndarray
    tracking: np.ndarray
    tracking_first: int
    snapshot: np.ndarray
    snapshot_first: int
    agc: list
    gaps: int
    blanked_count: int

    def tracking_values(self):
        i_value, q_value, _ = samples.values(self.tracking | samples.VALID)
        return i_value, q_value

    def snapshot_values(self):
        i_value, q_value, _ = samples.values(self.snapshot | samples.VALID)
        return i_value, q_value


# ------------------------------------------------------------------------------
# Sample path
# ------------------------------------------------------------------------------

def mix(i_value, q_value, times, mode):
    """Multiply by j^s (mode 1) or (-j)^s (mode 2), s being receiver time."""
    if mode not in (1, 2):
        return i_value.copy(), q_value.copy()
    quarter = (times & 3) if mode == 1 else ((-times) & 3)
    i_out = np.where(quarter == 0, i_value, np.where(quarter == 1, -q_value, np.where(quarter == 2, -i_value, q_value)))
    q_out = np.where(quarter == 0, q_value, np.where(quarter == 1, i_value, np.where(quarter == 2, -q_value, -i_value)))
    return i_out.astype(np.int8), q_out.astype(np.int8)


def window_count(flags, width):
    """Number of set flags among the last width entries, per entry."""
    running = np.concatenate([[0], np.cumsum(flags, dtype=np.int64)])
    index = np.arange(flags.size)
    return running[index + 1] - running[np.maximum(index + 1 - width, 0)]


def blanking(high, gap, times, config):
    """Blanked flags per slot."""
    count = times.size
    if not (config.blank_enable and config.mode_2bit) or config.blank_threshold == 0:
        return np.zeros(count, dtype=bool)

    enabled = times >= config.blank_from
    counted = high & enabled
    window = config.blank_window_m1 + 1
    trigger = enabled & (window_count(counted, window) >= config.blank_threshold)

    # A trigger blanks itself and HOLD slots after it, and a trigger in a
    # hold restarts it, so a slot is blanked when a trigger lies within the
    # HOLD slots before it or on it.
    return window_count(trigger, config.blank_hold + 1) > 0


def requantize(total, index, threshold):
    """2-bit sign and magnitude of a decimator sum."""
    sign = np.where(total < 0, 1, np.where(total > 0, 0, index & 1)).astype(np.uint8)
    magnitude = (np.abs(total) >= threshold).astype(np.uint8)
    return sign, magnitude


def decimate(i_value, q_value, times, factor, threshold):
    """Box sums over whole groups of factor slots, aligned to receiver time."""
    first = -(-int(times[0]) // factor)
    last = (int(times[-1]) + 1) // factor
    if last <= first:
        return np.zeros(0, dtype=np.uint8), first
    start = first * factor - int(times[0])
    stop = last * factor - int(times[0])
    i_sum = i_value[start:stop].astype(np.int32).reshape(-1, factor).sum(axis=1)
    q_sum = q_value[start:stop].astype(np.int32).reshape(-1, factor).sum(axis=1)
    index = np.arange(first, last, dtype=np.int64)
    i_sign, i_mag = requantize(i_sum, index, threshold)
    q_sign, q_mag = requantize(q_sum, index, threshold)
    return samples.pack_bits(i_sign, i_mag, q_sign, q_mag, 0), first


def agc_windows(i_value, q_value, times, config):
    if config.agc_window == 0:
        return []
    events = np.stack([np.abs(i_value) == 3, i_value > 0, np.abs(q_value) == 3, q_value > 0]).astype(np.int64)
    running = np.concatenate([np.zeros((4, 1), dtype=np.int64), np.cumsum(events, axis=1)], axis=1)
    out = []
    start = config.agc_start
    while start + config.agc_window - 1 <= times[-1]:
        if start >= times[0]:
            first = start - int(times[0])
            last = first + config.agc_window
            totals = np.minimum(running[:, last] - running[:, first], AGC_MAX)
            out.append(AgcWindow(start, start + config.agc_window - 1, *[int(value) for value in totals]))
        start += config.agc_window
    return out


def run(slot_bytes, config, first_slot=0):
    """Model the sample path over slots of receiver time first_slot onward."""
    slot_bytes = np.asarray(slot_bytes, dtype=np.uint8)
    times = np.arange(first_slot, first_slot + slot_bytes.size, dtype=np.int64)
    if not config.mode_2bit:
        slot_bytes = samples.to_one_bit(slot_bytes)
    i_value, q_value, valid = samples.values(slot_bytes, zero_gaps=True)
    gap = ~valid

    i_value, q_value = mix(i_value, q_value, times, config.mix)
    high = valid & ((np.abs(i_value) == 3) | (np.abs(q_value) == 3))
    blanked = blanking(high, gap, times, config)
    i_value = np.where(blanked, 0, i_value).astype(np.int8)
    q_value = np.where(blanked, 0, q_value).astype(np.int8)

    tracking, tracking_first = decimate(i_value, q_value, times, SLOTS_PER_TRACKING, config.dec4_threshold)
    snapshot, snapshot_first = decimate(i_value, q_value, times, SLOTS_PER_SNAPSHOT, config.dec8_threshold)

    return FeResult(
        first_slot=first_slot,
        i_value=i_value,
        q_value=q_value,
        gap=gap,
        high=high,
        blanked=blanked,
        tracking=tracking,
        tracking_first=tracking_first,
        snapshot=snapshot,
        snapshot_first=snapshot_first,
        agc=agc_windows(i_value, q_value, times, config),
        gaps=min(int(gap.sum()), COUNT_MAX),
        blanked_count=min(int((blanked & ~gap).sum()), COUNT_MAX),
    )


def stream_from_sky(sky_model, config, time_start, total_slots):
    """Tracking and snapshot streams of a sky played from receiver time
    time_start, with gap slots before it."""
    from . import sky as sky_module
    file_slots = sky_module.all_slots(sky_model)
    placed = place(file_slots, [Segment(time_start, 0, file_slots.size)], total_slots)
    return run(placed, config)
