# ------------------------------------------------------------------------------
# trk.py  Tracking channel datapath, dumps and block reports
# ------------------------------------------------------------------------------

import dataclasses

import numpy as np

from . import gold
from . import samples

MASK32 = (1 << 32) - 1
BLOCK = 64
NUM_CHANNELS = 24
ACC_BITS = 18
MAX_RUN_BLOCKS = 1024
CODE_LENGTH = gold.CODE_LENGTH

COS = np.array([4, 3, 2, 1, -1, -2, -3, -4, -4, -3, -2, -1, 1, 2, 3, 4], dtype=np.int64)
SIN = np.array([1, 2, 3, 4, 4, 3, 2, 1, -1, -2, -3, -4, -4, -3, -2, -1], dtype=np.int64)

FULL = 0
RATE = 1
DISABLE = 2

# Accumulator order of the DUMP record
ACC_NAMES = ("p_i", "p_q", "e_i", "e_q", "l_i", "l_q", "ve_i", "ve_q", "vl_i", "vl_q")


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def wrap_acc(values):
    half = 1 << (ACC_BITS - 1)
    return ((np.asarray(values, dtype=np.int64) + half) & ((1 << ACC_BITS) - 1)) - half


# ------------------------------------------------------------------------------
# Programming
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class Program:
    """Shadow register values of one channel."""
    g2_init: int
    code_chip: int = 0
    code_frac: int = 0
    code_rate: int = 0x40000000
    carr_phase: int = 0
    carr_freq: int = 0
    early: int = 0x80
    very_early: int = 0x100
    host_loop: bool = True
    sbas: bool = False
    reacq_enable: bool = False

    def __post_init__(self):
        self.g2_init &= 0x3FF
        self.code_frac &= MASK32
        self.code_rate &= MASK32
        self.carr_phase &= MASK32
        self.carr_freq = signed(self.carr_freq, 32)
        if not 0 <= self.code_chip < CODE_LENGTH:
            raise ValueError("chip index above 1022")
        if not 0 <= self.early < 256 or not 0 <= self.very_early < 512:
            raise ValueError("spacing out of range")

    def spacing(self):
        return self.early | (self.very_early << 16)

    def mode(self):
        return int(self.host_loop) | (int(self.sbas) << 1) | (int(self.reacq_enable) << 2)

    def registers(self):
        """Shadow registers in write order, as (offset, value)."""
        return [
            (0x200, self.g2_init),
            (0x204, self.code_chip),
            (0x208, self.code_frac),
            (0x20C, self.code_rate),
            (0x210, self.carr_phase),
            (0x214, self.carr_freq & MASK32),
            (0x218, self.spacing()),
            (0x21C, self.mode()),
        ]

    @classmethod
    def from_registers(cls, prn, chip, frac, rate, phase, freq, spacing=0x01000080, mode=1):
        return cls(
            g2_init=prn & 0x3FF,
            code_chip=chip & 0x3FF,
            code_frac=frac,
            code_rate=rate,
            carr_phase=phase,
            carr_freq=freq,
            early=spacing & 0xFF,
            very_early=(spacing >> 16) & 0x1FF,
            host_loop=bool(mode & 1),
            sbas=bool(mode & 2),
            reacq_enable=bool(mode & 4),
        )


@dataclasses.dataclass
class Commit:
    """A commit as it takes effect at the start of a block.

    write, when known, gives the earliest and latest commit cycle (the
    cycle after the access phase of the CH_COMMIT write), counted from the
    strobe of slot 0.
    """
    block: int
    channel: int
    kind: int
    program: Program = None
    carr_freq: int = None
    code_rate: int = None
    write: tuple = None


# ------------------------------------------------------------------------------
# Outputs
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class Dump:
    channel: int
    generation: int
    sample: int
    acc: tuple
    host_loop: bool

    @property
    def block(self):
        return self.sample // BLOCK

    @property
    def position(self):
        return self.sample % BLOCK

    def value(self, name):
        return self.acc[ACC_NAMES.index(name)]


@dataclasses.dataclass
class BlockReport:
    """In the latch block, wraps and epoch cover samples up to and including
    the latch sample, and the _after fields the rest of the block."""
    channel: int
    block: int
    generation: int
    restart: bool
    wraps: int
    epoch: bool
    latch: bool = False
    wraps_after: int = 0
    epoch_after: bool = False
    latch_carr_phase: int = 0
    latch_chip: int = 0
    latch_code_frac: int = 0
    latch_carr_freq: int = 0


@dataclasses.dataclass
class LatchValues:
    """Counts and phases at a latch sample, straight from the sample history."""
    channel: int
    generation: int
    sample: int
    code_epochs: int
    chip: int
    code_frac: int
    carrier_cycles: int
    carr_phase: int
    carr_freq: int


# ------------------------------------------------------------------------------
# Channel state
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class ChannelState:
    channel: int
    enabled: bool = False
    generation: int = 0
    program: Program = None
    code: np.ndarray = None
    phase: int = 0
    freq: int = 0
    chip: int = 0
    frac: int = 0
    rate: int = 0
    sample: int = 0
    epoch_flag: bool = False
    wrap_flag: int = 0
    acc: np.ndarray = None
    seen_epoch: bool = False
    epochs: int = 0
    wraps: int = 0
    restart_block: int = -1

    def full(self, block, program):
        self.enabled = True
        self.generation = (self.generation + 1) & 0xFF
        self.program = program
        self.code = gold.ca_code(program.g2_init).astype(np.int64)
        self.phase = program.carr_phase
        self.freq = program.carr_freq
        self.chip = program.code_chip
        self.frac = program.code_frac
        self.rate = program.code_rate
        self.sample = block * BLOCK
        self.epoch_flag = False
        self.wrap_flag = 0
        self.acc = np.zeros(len(ACC_NAMES), dtype=np.int64)
        self.seen_epoch = False
        self.epochs = 0
        self.wraps = 0
        self.restart_block = block

    def apply(self, commit):
        if commit.kind == FULL:
            self.full(commit.block, commit.program)
        elif commit.kind == RATE:
            if not self.enabled:
                raise ValueError(f"RATE commit to disabled channel {self.channel}")
            if self.sample != commit.block * BLOCK:
                raise ValueError("RATE commit not at the channel's next block")
            self.freq = signed(commit.carr_freq, 32)
            self.rate = commit.code_rate & MASK32
        elif commit.kind == DISABLE:
            self.enabled = False
        else:
            raise ValueError(f"commit kind {commit.kind}")

    def next_epoch_sample(self):
        """First sample after the current one whose update carries C to 0."""
        if self.epoch_flag:
            return self.sample
        if self.rate == 0:
            return None
        needed = (CODE_LENGTH - self.chip) << 32
        steps = -(-(needed - self.frac) // self.rate)
        return self.sample + steps


# ------------------------------------------------------------------------------
# Datapath over a run of samples with fixed F and V
# ------------------------------------------------------------------------------

class Stream:
    """Decimated tracking samples with their first sample index."""

    def __init__(self, tracking_bytes, first_sample):
        i_value, q_value, _ = samples.values(np.asarray(tracking_bytes, dtype=np.uint8) | samples.VALID)
        self.i_value = i_value.astype(np.int64)
        self.q_value = q_value.astype(np.int64)
        self.first = first_sample
        self.last = first_sample + i_value.size

    def window(self, start, stop):
        if start < self.first or stop > self.last:
            raise ValueError(f"samples {start}..{stop} outside stream {self.first}..{self.last}")
        return self.i_value[start - self.first:stop - self.first], self.q_value[start - self.first:stop - self.first]


def advance(state, stream, stop, latches=()):
    """Process samples state.sample .. stop - 1, both block aligned.

    Returns the dumps, block reports and latch values, and leaves the state
    at sample stop.
    """
    start = state.sample
    count = stop - start
    if count <= 0 or start % BLOCK or stop % BLOCK:
        raise ValueError("runs must be whole blocks")

    k = np.arange(count, dtype=np.int64)
    phase = (state.phase + k * state.freq) & MASK32
    total = state.frac + k * state.rate
    carries = total >> 32
    chip = (state.chip + carries) % CODE_LENGTH
    frac = total & MASK32

    epoch = np.empty(count, dtype=bool)
    epoch[0] = state.epoch_flag
    epoch[1:] = (carries[1:] != carries[:-1]) & (chip[1:] == 0)
    wrap = np.empty(count, dtype=np.int64)
    wrap[0] = state.wrap_flag
    if state.freq >= 0:
        wrap[1:] = (phase[1:] < phase[:-1]).astype(np.int64)
    else:
        wrap[1:] = -(phase[1:] > phase[:-1]).astype(np.int64)

    # Wipeoff and replicas
    i_value, q_value = stream.window(start, stop)
    index = phase >> 28
    i_wiped = i_value * COS[index] + q_value * SIN[index]
    q_wiped = q_value * COS[index] - i_value * SIN[index]
    top = frac >> 24
    program = state.program
    offsets = (0, program.early, -program.early, program.very_early, -program.very_early)
    contributions = np.empty((len(ACC_NAMES), count), dtype=np.int64)
    for replica, offset in enumerate(offsets):
        code = state.code[(chip + ((top + offset) >> 8)) % CODE_LENGTH]
        contributions[2 * replica] = i_wiped * code
        contributions[2 * replica + 1] = q_wiped * code
    running = np.zeros((len(ACC_NAMES), count + 1), dtype=np.int64)
    np.cumsum(contributions, axis=1, out=running[:, 1:])

    # Dumps at epochs
    dumps = []
    segment_start = 0
    acc = state.acc
    for position in np.flatnonzero(epoch):
        position = int(position)
        acc = acc + running[:, position] - running[:, segment_start]
        if state.seen_epoch:
            dumps.append(Dump(
                channel=state.channel,
                generation=state.generation,
                sample=start + position,
                acc=tuple(int(value) for value in wrap_acc(acc)),
                host_loop=program.host_loop,
            ))
        state.seen_epoch = True
        acc = np.zeros(len(ACC_NAMES), dtype=np.int64)
        segment_start = position
    acc = acc + running[:, count] - running[:, segment_start]

    # Block reports
    reports = []
    latch_values = []
    epoch_count = np.cumsum(epoch)
    wrap_count = np.cumsum(wrap)
    blocks = count // BLOCK
    block_wraps = wrap.reshape(blocks, BLOCK).sum(axis=1)
    block_epoch = epoch.reshape(blocks, BLOCK).any(axis=1)
    latch_set = {int(latch) for latch in latches if start <= latch < stop}
    for number in range(blocks):
        block = start // BLOCK + number
        report = BlockReport(
            channel=state.channel,
            block=block,
            generation=state.generation,
            restart=block == state.restart_block,
            wraps=int(block_wraps[number]),
            epoch=bool(block_epoch[number]),
        )
        for latch in latch_set:
            if latch // BLOCK != block:
                continue
            at = latch - start
            first = number * BLOCK
            last = first + BLOCK
            report.latch = True
            report.wraps = int(wrap[first:at + 1].sum())
            report.wraps_after = int(wrap[at + 1:last].sum())
            report.epoch = bool(epoch[first:at + 1].any())
            report.epoch_after = bool(epoch[at + 1:last].any())
            report.latch_carr_phase = int(phase[at])
            report.latch_chip = int(chip[at])
            report.latch_code_frac = int(frac[at])
            report.latch_carr_freq = state.freq & MASK32
            latch_values.append(LatchValues(
                channel=state.channel,
                generation=state.generation,
                sample=latch,
                code_epochs=state.epochs + int(epoch_count[at]),
                chip=int(chip[at]),
                code_frac=int(frac[at]),
                carrier_cycles=state.wraps + int(wrap_count[at]),
                carr_phase=int(phase[at]),
                carr_freq=state.freq & MASK32,
            ))
        reports.append(report)

    # State at sample stop, with the flags of the update into it
    total_end = state.frac + count * state.rate
    carried = (total_end >> 32) != carries[-1]
    phase_end = (state.phase + count * state.freq) & MASK32
    chip_end = (state.chip + (total_end >> 32)) % CODE_LENGTH
    last_phase = int(phase[-1])
    if state.freq >= 0:
        state.wrap_flag = 1 if phase_end < last_phase else 0
    else:
        state.wrap_flag = -1 if phase_end > last_phase else 0
    state.epoch_flag = bool(carried and chip_end == 0)
    state.epochs += int(epoch_count[-1])
    state.wraps += int(wrap_count[-1])
    state.phase = phase_end
    state.chip = int(chip_end)
    state.frac = total_end & MASK32
    state.sample = stop
    state.acc = acc
    return dumps, reports, latch_values


# ------------------------------------------------------------------------------
# Sleep: stop, propagation and resume
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class Sleep:
    """Engines stopped from block stop to block resume, exclusive."""
    stop: int
    resume: int

    @property
    def samples(self):
        return (self.resume - self.stop) * BLOCK


@dataclasses.dataclass
class Propagation:
    """One channel over a sleep: the request, the answer and the report."""
    channel: int
    stop: int
    samples: int
    carr_phase: int
    carr_freq: int
    code_chip: int
    code_frac: int
    code_rate: int
    start_epoch: bool
    start_wrap: int
    new_carr_phase: int = 0
    new_code_chip: int = 0
    new_code_frac: int = 0
    chip_steps: int = 0
    carr_cycles: int = 0
    code_epochs: int = 0

    @property
    def report_cycles(self):
        """Whole carrier cycles of samples 64S to 64R, as reported."""
        return self.carr_cycles + self.start_wrap

    @property
    def report_epochs(self):
        return self.code_epochs + int(self.start_epoch)


def propagate(carr_phase, carr_freq, code_chip, code_frac, code_rate, samples):
    """Exact arithmetic over n samples: P', W, Rc', C', K mod 1023, N."""
    carrier = (carr_phase & MASK32) + signed(carr_freq, 32) * samples
    code = (code_frac & MASK32) + (code_rate & MASK32) * samples
    carries = code >> 32
    chips = code_chip + carries
    return {
        "carr_phase": carrier & MASK32,
        "carr_cycles": carrier >> 32,
        "code_frac": code & MASK32,
        "code_chip": chips % CODE_LENGTH,
        "chip_steps": carries % CODE_LENGTH,
        "code_epochs": chips // CODE_LENGTH,
    }


def sleep_channel(state, sleep):
    """Carry a channel held at sample 64S over to sample 64R and set it up
    to resume there: accumulators cleared, no epoch or wrap on sample 64R,
    and no dump at the first epoch after it."""
    if state.sample != sleep.stop * BLOCK:
        raise ValueError(f"channel {state.channel} not held at block {sleep.stop}")
    prop = Propagation(
        channel=state.channel,
        stop=sleep.stop,
        samples=sleep.samples,
        carr_phase=state.phase,
        carr_freq=state.freq & MASK32,
        code_chip=state.chip,
        code_frac=state.frac,
        code_rate=state.rate,
        start_epoch=state.epoch_flag,
        start_wrap=state.wrap_flag,
    )
    answer = propagate(state.phase, state.freq, state.chip, state.frac, state.rate, sleep.samples)
    prop.new_carr_phase = answer["carr_phase"]
    prop.new_code_chip = answer["code_chip"]
    prop.new_code_frac = answer["code_frac"]
    prop.chip_steps = answer["chip_steps"]
    prop.carr_cycles = answer["carr_cycles"]
    prop.code_epochs = answer["code_epochs"]

    state.wraps += prop.report_cycles
    state.epochs += prop.report_epochs
    state.phase = prop.new_carr_phase
    state.chip = prop.new_code_chip
    state.frac = prop.new_code_frac
    state.sample = sleep.resume * BLOCK
    state.epoch_flag = False
    state.wrap_flag = 0
    state.acc = np.zeros(len(ACC_NAMES), dtype=np.int64)
    state.seen_epoch = False
    return prop


# ------------------------------------------------------------------------------
# Channel runs
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class TrackResult:
    dumps: list
    reports: list
    latches: list
    commits: list
    schedule: dict
    propagations: list = dataclasses.field(default_factory=list)

    def dumps_of(self, channel):
        return [dump for dump in self.dumps if dump.channel == channel]


def run_channel(stream, channel, commits, last_block, latches=(), loop=None, generation=0, sleeps=(),
                propagations=None):
    """Run one channel from its commits up to the end of last_block.

    commits are this channel's commits in block order. loop, when given, is
    called with each dump and returns commits (RATE) to take effect later.
    sleeps are Sleep spans in block order. Commits taking effect at a stop
    block (loop updates merged there) are applied before the propagation,
    which is appended to propagations.
    """
    state = ChannelState(channel=channel, generation=generation)
    pending = sorted(commits, key=lambda commit: commit.block)
    sleeps = sorted(sleeps, key=lambda span: span.stop)
    applied = []
    dumps = []
    reports = []
    latch_values = []
    scheduled = []
    block = pending[0].block if pending else last_block + 1

    while block <= last_block:
        asleep = next((span for span in sleeps if span.stop < block < span.resume), None)
        if asleep is not None:
            raise ValueError(f"channel {channel} runs block {block} inside a sleep")
        while pending and pending[0].block == block:
            commit = pending.pop(0)
            if state.enabled and state.sample != block * BLOCK and commit.kind != FULL:
                raise ValueError("commit does not meet the channel's next block")
            state.apply(commit)
            applied.append(commit)
        if pending and pending[0].block < block:
            raise ValueError(f"commit for block {pending[0].block} comes after block {block}")

        if not state.enabled:
            if not pending:
                break
            block = pending[0].block
            continue

        span = next((span for span in sleeps if span.stop == block), None)
        if span is not None:
            prop = sleep_channel(state, span)
            if propagations is not None:
                propagations.append(prop)
            block = span.resume
            continue

        stop_block = min(last_block + 1, block + MAX_RUN_BLOCKS)
        if pending:
            stop_block = min(stop_block, pending[0].block)
        later = [span.stop for span in sleeps if span.stop > block]
        if later:
            stop_block = min(stop_block, later[0])
        if loop is not None:
            # Stop at the end of the block of the next epoch, so that an
            # update from its dump is in place before its target block.
            epoch_sample = state.next_epoch_sample()
            if epoch_sample is not None:
                stop_block = min(stop_block, epoch_sample // BLOCK + 1)
        stop_block = max(stop_block, block + 1)

        new_dumps, new_reports, new_latches = advance(state, stream, stop_block * BLOCK, latches)
        dumps.extend(new_dumps)
        reports.extend(new_reports)
        latch_values.extend(new_latches)
        scheduled.extend(range(block, stop_block))

        if loop is not None:
            for dump in new_dumps:
                for update in loop(dump):
                    if update.block < stop_block:
                        raise ValueError("loop update aimed before the end of the processed run")
                    pending.append(update)
            pending.sort(key=lambda commit: commit.block)
        block = stop_block

    return dumps, reports, latch_values, applied, scheduled


def run(stream, commits, last_block, latches=(), loops=None, sleeps=()):
    """All channels. loops maps a channel to its loop callback."""
    loops = loops or {}
    result = TrackResult(dumps=[], reports=[], latches=[], commits=[], schedule={})
    for channel in range(NUM_CHANNELS):
        mine = [commit for commit in commits if commit.channel == channel]
        if not mine:
            continue
        dumps, reports, latch_values, applied, scheduled = run_channel(
            stream, channel, mine, last_block, latches, loops.get(channel), sleeps=sleeps,
            propagations=result.propagations)
        result.dumps.extend(dumps)
        result.reports.extend(reports)
        result.latches.extend(latch_values)
        result.commits.extend(applied)
        for block in scheduled:
            result.schedule.setdefault(block, []).append(channel)
    result.dumps.sort(key=lambda dump: (dump.sample, dump.channel))
    result.reports.sort(key=lambda report: (report.block, report.channel))
    result.latches.sort(key=lambda value: (value.sample, value.channel))
    result.commits.sort(key=lambda commit: (commit.block, commit.channel))
    result.propagations.sort(key=lambda prop: (prop.stop, prop.channel))
    return result


# ------------------------------------------------------------------------------
# Programming from truth
# ------------------------------------------------------------------------------

TRACKING_RATE_HZ = 4.092e6
SLOTS_PER_SAMPLE = 4


def carrier_word(frequency_hz):
    """Carrier NCO word in cycles x 2^32 per tracking sample."""
    return int(np.floor(frequency_hz * (2.0**32 / TRACKING_RATE_HZ) + 0.5)) & MASK32


def code_word(chip_rate_hz):
    return int(np.floor(chip_rate_hz * (2.0**32 / TRACKING_RATE_HZ) + 0.5)) & MASK32


def program_from_truth(sky_model, sat, block, time_start, mix, early=0x80, very_early=0x100, host_loop=True,
                       code_error=0.0, doppler_error=0.0, phase_error=0.0):
    """Channel program that matches a sky satellite at sample 64 x block.

    time_start is the receiver time of the sky's slot 0. A tracking sample
    is the sum of its four slots, so it is read at its centre, 1.5 slots in.
    """
    sample = block * BLOCK
    sky_slot = sample * SLOTS_PER_SAMPLE + 1.5 - time_start
    code_phase = float(sat.code_phase_at(sky_slot)) + code_error
    code_phase %= CODE_LENGTH
    chip = int(np.floor(code_phase))
    frac = int(np.floor((code_phase - chip) * 2.0**32)) & MASK32
    doppler = float(sat.doppler_at(sky_slot)) + doppler_error
    carrier = float(sat.carrier_cycles_at(sky_slot)) + phase_error
    carrier += carrier_offset(sky_model, mix, time_start, sky_slot)
    carrier -= np.floor(carrier)
    phase = int(np.floor(carrier * 2.0**32)) & MASK32
    return Program(
        g2_init=sat.g2_init,
        code_chip=chip,
        code_frac=frac,
        code_rate=code_word(1.023e6 * (1.0 + doppler / 1575.42e6)),
        carr_phase=phase,
        carr_freq=signed(carrier_word(doppler), 32),
        early=early,
        very_early=very_early,
        host_loop=host_loop,
    )


def carrier_offset(sky_model, mix, time_start, sky_slot):
    """Carrier cycles that the IF and the fs/4 mix add at a sky slot.

    The sky carries if_quarters / 4 cycles per slot and the mix adds
    +1/4 (MIX = 1) or -1/4 (MIX = 2) per slot of receiver time. A mix that
    matches the IF leaves only a constant from the receiver time offset.
    """
    mix_quarters = {1: 1, 2: -1}.get(mix, 0)
    total = sky_model.if_quarters + mix_quarters
    return (total * sky_slot + mix_quarters * time_start) / 4.0
