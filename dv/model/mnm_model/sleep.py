# ------------------------------------------------------------------------------
# sleep.py  Sleep, wake time and propagation of the tracked channels
# ------------------------------------------------------------------------------

import dataclasses
import heapq

from . import gold
from . import hwloop
from . import records
from . import tbase
from . import trk

MASK32 = (1 << 32) - 1
RXTIME_MASK = (1 << 48) - 1
SLOTS_PER_BLOCK = 256
SAMPLES_PER_BLOCK = trk.BLOCK
CORE_PER_SLOT = 5
RESUME_BLOCKS = 8
CODE_LENGTH = gold.CODE_LENGTH


# ------------------------------------------------------------------------------
# Receiver time across a sleep
# ------------------------------------------------------------------------------

NOMINAL_CAL_VALUE = 639375
NOMINAL_CAL_LOG = 8


def elapsed_slots(ticks, cal_value, cal_log):
    """E x C / (5 x 2^D) rounded to the nearest slot, halves up, in the
    integer steps of the power unit."""
    return ((2 * ticks * cal_value >> cal_log) + 5) // 10


def wake_time(t0, ticks, cal_value, cal_log):
    return (t0 + elapsed_slots(ticks, cal_value, cal_log)) & RXTIME_MASK


def resume_block(t1):
    return t1 // SLOTS_PER_BLOCK + RESUME_BLOCKS


@dataclasses.dataclass
class Sleep:
    """One sleep as the block took it: the stop block S, receiver time t0
    noted at entry, the ticks E from the noted edge to the wake edge and the
    calibration in force (CAL_VALUE over 2^D ticks, D = CAL_K + CAL_AVG).
    t1 and R follow from them."""
    stop_block: int
    t0: int
    ticks: int
    cal_value: int = NOMINAL_CAL_VALUE
    cal_log: int = NOMINAL_CAL_LOG

    @property
    def t1(self):
        return wake_time(self.t0, self.ticks, self.cal_value, self.cal_log)

    @property
    def resume_block(self):
        return resume_block(self.t1)

    @property
    def samples(self):
        return SAMPLES_PER_BLOCK * (self.resume_block - self.stop_block)


# ------------------------------------------------------------------------------
# Propagation of one channel
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class Propagation:
    carr_phase: int
    carr_cycles: int
    code_chip: int
    code_frac: int
    chip_steps: int
    code_epochs: int
    chip_carries: int
    carr_freq: int = 0
    code_rate: int = 0


def propagate(carr_phase, carr_freq, code_chip, code_frac, code_rate, samples):
    """Channel NCO state at the stop block advanced by samples tracking
    samples at the propagation rates carr_freq and code_rate, with the
    whole carrier cycles and code epochs passed."""
    freq = trk.signed(carr_freq, 32)
    carrier = (carr_phase & MASK32) + freq * samples
    code = (code_frac & MASK32) + (code_rate & MASK32) * samples
    carries = code >> 32
    chips = code_chip + carries
    return Propagation(
        carr_phase=carrier & MASK32,
        carr_cycles=carrier >> 32,
        code_chip=chips % CODE_LENGTH,
        code_frac=code & MASK32,
        chip_steps=carries % CODE_LENGTH,
        code_epochs=chips // CODE_LENGTH,
        chip_carries=carries,
        carr_freq=carr_freq & MASK32,
        code_rate=code_rate & MASK32,
    )


def filter_rates(loop_state, config):
    """Rates that the loops of a channel would send for an interval with
    e_p = e_d = 0: F = B[47:16] and V from V0, C and the code aiding of
    F - F0. A floating-point loop state gives them rounded to NCO words."""
    if isinstance(loop_state.b, float):
        freq = loop_state.b / 65536.0
        step = max(-hwloop.FREQ_STEP_LIMIT, min(hwloop.FREQ_STEP_LIMIT - 1, freq - loop_state.f0))
        rate = loop_state.v0 + (loop_state.c + config.code_aid.value * step) / 65536.0
        return int(round(freq)) & MASK32, int(round(rate)) & MASK32
    freq = (loop_state.b & hwloop.MASK48) >> 16
    step = trk.signed(freq - loop_state.f0, 32)
    step = max(-hwloop.FREQ_STEP_LIMIT, min(hwloop.FREQ_STEP_LIMIT - 1, step))
    total = (loop_state.v0 << 16) + loop_state.c + config.code_aid(step)
    return freq, (total & hwloop.MASK48) >> 16


def propagation_rates(unit, channel, generation, host_loop, carr_freq, code_rate):
    """The rates a channel is propagated with and resumes with: the filter
    rates of a hardware-loop channel whose loop state belongs to its current
    generation, else F and V of the context after a merged update."""
    loop_state = unit.channels.get(channel) if unit is not None else None
    if host_loop or loop_state is None or loop_state.generation != generation:
        return carr_freq & MASK32, code_rate & MASK32
    return filter_rates(loop_state, unit.config)


def gold_jump(g1, g2, steps):
    """Generator registers after steps chips (modulo the code length)."""
    return (gold.jump_register(g1, gold.G1_TAP_MASK, steps), gold.jump_register(g2, gold.G2_TAP_MASK, steps))


def gold_state_at(g2_init, chip):
    """Generator registers whose output is chip index chip of the code."""
    return gold_jump(gold.ALL_ONES, g2_init, chip)


# ------------------------------------------------------------------------------
# Measurement epochs and PPS moved past the resume block
# ------------------------------------------------------------------------------

def moved_epochs(epochs, sleeps):
    """Epoch slots that are still produced, and per sleep the skipped count.

    An epoch whose latch block is at or after S and whose slot lies before
    the start of block R falls in the sleep and is not produced.
    """
    kept = []
    skipped = [0] * len(sleeps)
    for slot in epochs:
        block = tbase.latch_sample(slot) // SAMPLES_PER_BLOCK
        inside = None
        for index, sleep in enumerate(sleeps):
            if block >= sleep.stop_block and slot < SLOTS_PER_BLOCK * sleep.resume_block:
                inside = index
                break
        if inside is None:
            kept.append(slot)
        else:
            skipped[inside] += 1
    return kept, skipped


def moved_pulses(pulses, sleeps):
    """PPS pulses still driven, and per sleep the pulses skipped, for a
    PPS_PERIOD that no write changes across the sleeps (pps_run takes the
    writes).

    No pulse starts from the note until the move at the set, and the next
    pulse not made moves to its first slot at or after the start of block
    R, so a pulse due after t0 and before that slot is skipped.
    """
    kept = []
    skipped = [0] * len(sleeps)
    for pulse in pulses:
        inside = None
        for index, sleep in enumerate(sleeps):
            if sleep.t0 < pulse.rise_slot < SLOTS_PER_BLOCK * sleep.resume_block:
                inside = index
                break
        if inside is None:
            kept.append(pulse)
        else:
            skipped[inside] += 1
    return kept, skipped


# ------------------------------------------------------------------------------
# PPS by core cycle through register writes and sleeps
# ------------------------------------------------------------------------------

PPS_TIME_LO = 0x090
PPS_TIME_HI = 0x094
PPS_PERIOD = 0x098
PPS_CTRL = 0x09C
PPS_PERIOD_RESET = 0x00F9C180
PPS_CTRL_RESET = 0x003FF000

# A PPS_PERIOD write sets the distance after the first pulse rising this
# many cycles after its access cycle or later.
PPS_PERIOD_LEAD = 3

# The move takes P from writes up to this many cycles after the set strobe,
# and ends this many cycles after it when it divides, or when it does not.
PPS_MOVE_TAKES = 1
PPS_MOVE_CYCLES = 52
PPS_MOVE_CYCLES_UNDIVIDED = 3


class SlotClock:
    """Slot strobes by core cycle: one strobe of the stretch of receiver
    time before the first wake, and the strobe that carries t1 at each
    wake. Strobes are five cycles apart throughout, and every jump is
    forwards."""

    def __init__(self, first, jumps):
        self.first = first
        self.jumps = sorted(jumps)

    def strobe(self, slot):
        cycle, base = self.first
        for jump_cycle, t1 in self.jumps:
            if slot >= t1:
                cycle, base = jump_cycle, t1
        return cycle + CORE_PER_SLOT * (slot - base)


@dataclasses.dataclass
class PpsWrite:
    cycle: int
    address: int
    value: int


@dataclasses.dataclass
class PpsWake:
    note_cycle: int
    set_cycle: int
    resume_block: int


@dataclasses.dataclass
class PpsPulse:
    slot: int
    rise: int
    fall: int = None


@dataclasses.dataclass
class PpsMove:
    """The move of one wake: Q, P, the moved slot, the skipped counts
    allowed in the SKIPPED record and the cycle in which the move ends."""
    due: int = None
    period: int = 0
    moved: int = None
    skipped: set = dataclasses.field(default_factory=lambda: {0})
    end: int = 0


@dataclasses.dataclass
class PpsRun:
    pulses: list
    moves: list
    undecided: list


def pps_run(writes, wakes, clock, last_cycle):
    """Pulses on pps and the move of each wake for the PPS register writes
    (by access cycle) and the note and set strobes of the wakes.

    A PPS_PERIOD write sets the distance after every pulse rising three
    cycles or more after its access cycle. At the set, the pulse not made
    at the note moves by P, the PPS_PERIOD written last up to the cycle
    after the strobe. An EN clear taking effect before the cycle in which
    the move ends cancels it and leaves no pulse counted as skipped. Cases
    that the rules leave open to one cycle are listed in undecided rather
    than guessed.
    """
    writes = sorted(writes, key=lambda write: write.cycle)
    periods = [(write.cycle, write.value) for write in writes if write.address == PPS_PERIOD]

    def period_at(cycle):
        value = PPS_PERIOD_RESET
        for access, written in periods:
            if access <= cycle:
                value = written
        return value

    events = [(write.cycle, 1, "write", write) for write in writes if write.address != PPS_PERIOD]
    for index, wake in enumerate(wakes):
        events.append((wake.note_cycle, 0, "note", index))
        events.append((wake.set_cycle, 0, "set", index))
    events.sort(key=lambda event: event[:2])

    control = PPS_CTRL_RESET
    pps_time = 0
    due = None
    held = False
    pulses = []
    moves = [PpsMove() for _ in wakes]
    undecided = []
    last_move = None

    def enabled():
        return bool(control & 1)

    def rise_of(slot):
        return clock.strobe(slot) + (control >> 4 & 0x7)

    def advance(before):
        """Make every pulse that rises before cycle before."""
        nonlocal due
        while enabled() and not held and due is not None and rise_of(due) < before:
            rise = rise_of(due)
            width = (control >> 8) or 1
            pulses.append(PpsPulse(due, rise, clock.strobe(due + width) + (control >> 4 & 0x7)))
            step = period_at(rise - PPS_PERIOD_LEAD)
            due = due + step if step else None

    def near(cycle, what):
        if enabled() and not held and due is not None and abs(rise_of(due) - cycle) <= PPS_PERIOD_LEAD:
            undecided.append(f"pulse at slot {due} rises in cycle {rise_of(due)}, next to {what} in cycle {cycle}")

    for cycle, _, kind, value in events:
        if kind == "write":
            if value.address == PPS_TIME_LO:
                pps_time = (pps_time & ~MASK32) | value.value
                continue
            if value.address == PPS_TIME_HI:
                pps_time = (pps_time & MASK32) | (value.value & 0xFFFF) << 32
                continue
            near(cycle + 1, "a PPS_CTRL write")
            advance(cycle + 1)
            was = enabled()
            if was and value.value & 1 and (value.value ^ control) & ~1:
                undecided.append(f"OFFSET or WIDTH changed while EN is 1 in cycle {cycle}")
            control = value.value
            if was and not enabled():
                due = None
                if last_move is not None:
                    move = moves[last_move]
                    if cycle + 1 < move.end:
                        move.skipped = {0}
            elif enabled() and not was:
                due = pps_time
                if rise_of(due) <= cycle + PPS_PERIOD_LEAD:
                    undecided.append(f"EN set in cycle {cycle} with the first pulse at slot {due} already due")
        elif kind == "note":
            near(cycle, "the note")
            advance(cycle + 1)
            for pulse in pulses:
                if pulse.rise <= cycle < pulse.fall:
                    pulse.fall = None
            held = True
        else:
            start = SLOTS_PER_BLOCK * wakes[value].resume_block
            period = period_at(cycle + PPS_MOVE_TAKES)
            move = PpsMove(due=due if enabled() else None, period=period, end=cycle + PPS_MOVE_CYCLES_UNDIVIDED)
            if move.due is None or move.due >= start:
                move.moved = move.due
            elif period == 0:
                move.skipped = {1}
                due = None
            else:
                steps = -(-(start - due) // period)
                due += steps * period
                move.moved = due
                move.skipped = {steps}
                move.end = cycle + PPS_MOVE_CYCLES
            moves[value] = move
            last_move = value
            held = False
    advance(last_cycle + 1)
    return PpsRun(pulses=pulses, moves=moves, undecided=undecided)


def skipped_record(sleep, epochs, pulses, lost_count=0):
    """EVENT SKIPPED of one wake: t1, the epochs and pulses skipped and t0."""
    words = records.event_record(records.EVENT_SKIPPED, sleep.t1, lost_count=lost_count).words
    words[4] = min(epochs, 0xFFFF) | (min(pulses, 0xFFFF) << 16)
    words[5] = sleep.t0 & MASK32
    words[6] = (sleep.t0 >> 32) & 0xFFFF
    return records.Record(words)


# ------------------------------------------------------------------------------
# Engines and loop across sleeps
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class PropReport:
    """Wide report of one channel at wake, taken by the receiver time unit
    as if it were a block report of the stop block."""
    channel: int
    block: int
    generation: int
    wraps: int
    epoch: int
    restart: bool = False
    latch: bool = False
    wraps_after: int = 0
    epoch_after: bool = False


@dataclasses.dataclass
class ChannelWake:
    """A channel's state at the resume block after one sleep."""
    channel: int
    generation: int
    sleep: int
    stop_block: int
    resume_block: int
    before: hwloop.NcoState
    after: hwloop.NcoState
    propagation: Propagation
    gold_before: tuple
    gold_after: tuple
    updates_merged: list
    start_epoch: int = 0
    start_wrap: int = 0
    host_loop: bool = True

    @property
    def epochs(self):
        """E = N + a, the epochs of samples 64S to 64R."""
        return self.propagation.code_epochs + self.start_epoch

    @property
    def carr_cycles(self):
        return self.propagation.carr_cycles + self.start_wrap


class SleepRunner(hwloop.ChannelRunner):
    """A channel on the engine model that stops at every stop block,
    merges its pending loop updates there, and resumes at block R with its
    phases propagated and its accumulators restarted."""

    def __init__(self, stream, channel, commits, last_block, sleeps, latches=(), host_loop=None, unit=None):
        super().__init__(stream, channel, commits, last_block, latches, host_loop)
        self.unit = unit
        self.sleeps = sorted(sleeps, key=lambda item: item.stop_block)
        self.wakes = []
        self.prop_reports = []

    def next_sleep(self):
        return next((sleep for sleep in self.sleeps if sleep.stop_block >= self.block), None)

    def sleep_now(self, sleep):
        state = self.state
        merged = []
        for update in self.updates:
            update["applied"] = state.enabled and state.generation == update["generation"]
            update["merged_at_stop"] = True
            if update["applied"]:
                state.freq = trk.signed(update["carr_freq"], 32)
                state.rate = update["code_rate"] & MASK32
            merged.append(update)
        self.updates = []
        resume = sleep.resume_block
        if not state.enabled:
            self.block = resume
            return

        # The loop state holds every dump of this channel before S, because
        # the runner is only stepped once its dumps have been processed.
        before = hwloop.NcoState.of(state)
        carr_freq, code_rate = propagation_rates(self.unit, state.channel, state.generation,
                                                 state.program.host_loop, state.freq, state.rate)
        moved = propagate(state.phase, carr_freq, state.chip, state.frac, code_rate, sleep.samples)
        gold_before = gold_state_at(state.program.g2_init, (state.chip + 2) % CODE_LENGTH)
        gold_after = gold_jump(*gold_before, moved.chip_steps)

        # The flags of sample 64S join the wide report, because block S is
        # never processed.
        start_epoch = int(state.epoch_flag)
        start_wrap = state.wrap_flag
        state.phase = moved.carr_phase
        state.freq = trk.signed(moved.carr_freq, 32)
        state.rate = moved.code_rate
        state.chip = moved.code_chip
        state.frac = moved.code_frac
        state.sample = resume * SAMPLES_PER_BLOCK
        state.epochs += moved.code_epochs + start_epoch
        state.wraps += moved.carr_cycles + start_wrap
        state.epoch_flag = False
        state.wrap_flag = 0
        state.seen_epoch = False
        state.acc = state.acc * 0
        self.block = resume

        after = hwloop.NcoState.of(state)
        self.wakes.append(ChannelWake(channel=state.channel, generation=state.generation,
                                      sleep=self.sleeps.index(sleep), stop_block=sleep.stop_block,
                                      resume_block=resume, before=before, after=after, propagation=moved,
                                      gold_before=gold_before, gold_after=gold_after, updates_merged=merged,
                                      start_epoch=start_epoch, start_wrap=start_wrap,
                                      host_loop=bool(state.program.host_loop)))
        self.prop_reports.append(PropReport(channel=state.channel, block=sleep.stop_block,
                                            generation=state.generation, wraps=moved.carr_cycles + start_wrap,
                                            epoch=moved.code_epochs + start_epoch))

    def break_block(self):
        sleep = self.next_sleep()
        return None if sleep is None else sleep.stop_block

    def take_break(self):
        sleep = self.next_sleep()
        if sleep is None or sleep.stop_block != self.block:
            return False
        if self.pending and self.pending[0].block < sleep.resume_block:
            raise ValueError("host commit inside a sleep")
        self.sleep_now(sleep)
        return True


@dataclasses.dataclass
class SleepLoopResult(hwloop.ClosedLoopResult):
    wakes: list = None
    prop_reports: list = None
    sleeps: list = None
    partial_records: list = None

    def measurements(self, epochs, epoch_count_base=0):
        """MEAS_HDR and MEAS records of the epochs that are still produced,
        with the wide reports of every wake added to the counts."""
        kept, _ = moved_epochs(epochs, self.sleeps)
        reports = sorted(self.reports + self.prop_reports, key=lambda report: (report.block, report.channel))
        return tbase.measurements(reports, kept, epoch_count_base, self.history().meas_status)

    def history(self):
        return SleepStatusHistory(self.results, self.sleeps, self.delay_blocks)

    def wakes_of(self, sleep_index):
        return [wake for wake in self.wakes if wake.sleep == sleep_index]


class SleepBitStage(hwloop.BitStage):
    """Bit and lock stage with the partial records of sleep entry and the
    advance at propagation: the dump number moves on by E + 1, the first
    dump after wake counts no transition, and the bits around the sleep are
    discarded so that every BITS record after wake holds 32 whole bits."""

    def entry(self):
        """Partial BITS records of the channels whose record being filled
        holds whole bits, in ascending channel order, once every dump before
        the stop block has been handled."""
        out = []
        for channel in sorted(self.channels):
            state = self.channels[channel]
            count = getattr(state, "record_bits", 0)
            if not state.synced or count == 0:
                continue
            sbas = len(state.histogram) == hwloop.SBAS_BIT_DUMPS
            first_bit = (state.bit_number - count) & MASK32
            words = records.bits_record(channel, state.generation, sbas, first_bit, state.record_time, state.word,
                                        count=count).words
            out.append((hwloop.BIT_RING, words))
            state.record_bits = 0
            state.word = 0
        return out

    def wake(self, channel, generation, epochs):
        state = self.channels.get(channel)
        if state is None or state.generation != generation:
            return
        period = len(state.histogram)
        if state.synced:
            last = state.count - 1
            index = (last - state.lead) % period
            containing = state.bit_number - (1 if index == period - 1 else 0)
            first_after = containing + (index + epochs + 2) // period
            state.bit_number = first_after & hwloop.MASK32
            state.discard_bit = True
            state.record_base = (first_after + 1) & hwloop.MASK32
            state.bit_sum = 0
            state.word = 0
            state.record_bits = 0
        state.count += epochs + 1
        state.no_transition = True

    def process(self, dump, result):
        state = self.channel(dump["channel"])
        if getattr(state, "no_transition", False):
            state.no_transition = False
            if state.generation == dump["generation"]:
                state.negative = dump["p_i"] < 0
        super().process(dump, result)

    def restart(self, state, dump):
        super().restart(state, dump)
        state.discard_bit = False
        state.record_base = 0
        state.record_bits = 0

    def finish_bit(self, state, dump, result):
        if getattr(state, "discard_bit", False):
            state.discard_bit = False
            state.bit_number = (state.bit_number + 1) & hwloop.MASK32
            return
        base = getattr(state, "record_base", 0)
        position = (state.bit_number - base) % 32
        if position == 0:
            state.word = 0
            state.record_time = state.bit_start
        if state.bit_sum < 0:
            state.word |= 1 << position
        result.bits.append((state.bit_number, int(state.bit_sum < 0)))
        state.record_bits = position + 1
        if position == 31:
            words = records.bits_record(dump["channel"], dump["generation"], dump["sbas"],
                                        (state.bit_number - 31) & MASK32, state.record_time, state.word).words
            result.records.append((hwloop.BIT_RING, words))
            state.record_bits = 0
        state.bit_number = (state.bit_number + 1) & MASK32


def wake_loop_state(unit, wakes):
    """Loop state of Section 9.8.2 and the bit advance of Section 9.8.3 at
    the propagation of each channel."""
    for wake in wakes:
        loop_state = unit.channel_state(wake.channel)
        if loop_state.generation == wake.generation:
            loop_state.previous_prompt = None
            loop_state.previous_length = 0
            loop_state.bit_sums = None
            loop_state.bit_count = 0
        if isinstance(unit.bit_stage, SleepBitStage):
            unit.bit_stage.wake(wake.channel, wake.generation, wake.epochs)


def sleep_unit(config=None, unit=None):
    """A loop unit whose bit and lock stage takes the propagation advance."""
    unit = unit if unit is not None else hwloop.LoopUnit(config)
    stage = SleepBitStage(unit)
    stage.channels = unit.bit_stage.channels
    stage.commits = unit.bit_stage.commits
    stage.counters = unit.bit_stage.counters
    stage.jobs = unit.bit_stage.jobs
    unit.bit_stage = stage
    return unit


class SleepStatusHistory(hwloop.StatusHistory):
    """Loop status with the values of dumps before a stop block taken at the
    mask strobe of block R."""

    def __init__(self, results, sleeps, delay_blocks=hwloop.UPDATE_DELAY_BLOCKS):
        super().__init__(results, delay_blocks)
        self.sleeps = sleeps

    def boundary(self, block):
        edge = block - self.delay_blocks + 1
        for sleep in self.sleeps:
            if block >= sleep.resume_block:
                edge = max(edge, sleep.stop_block)
        return edge

    def status_at(self, channel, block):
        last = self.held(channel, self.boundary(block))
        return (False, False, 0) if last is None else (last.phase_lock, last.code_lock, int(last.cn0))

    def meas_status(self, channel, latch_block):
        last = self.held(channel, self.boundary(latch_block))
        if last is None:
            return 0, 0
        return records.meas_flags(last.phase_lock, last.code_lock, last.bit_sync), int(last.cn0)


def run_closed_loop(stream, commits, last_block, sleeps, config=None, unit=None, latches=(), host_loops=None,
                    wake_rule=wake_loop_state, cuts=None):
    """hwloop.run_closed_loop with the engines and the loop taken through
    every sleep. Dumps are processed in arrival order. A sleep waits for
    every dump made before its stop block, so the wake rule for the loop
    state is applied once no such dump remains.

    cuts maps (channel, block) of a DISABLE with a write time to the number
    of its open events that come before its acceptance: the dumps of its
    channel not certainly finished by the write, in order, then the
    channel's partial BITS record at entry. A DISABLE missing from cuts is
    accepted after all of them, at the block before it takes effect."""
    unit = sleep_unit(config, unit)
    host_loops = host_loops or {}
    sleeps = sorted(sleeps, key=lambda item: item.stop_block)
    history = hwloop.enable_history(commits)
    runners = {}
    for channel in sorted({commit.channel for commit in commits}):
        mine = [commit for commit in commits if commit.channel == channel]
        runners[channel] = SleepRunner(stream, channel, mine, last_block, sleeps, latches, host_loops.get(channel),
                                       unit=unit)

    queue = []
    for channel, runner in runners.items():
        for dump in runner.next_dumps():
            heapq.heappush(queue, (hwloop.dump_order(history, dump), channel, dump))

    accepts = hwloop.commit_accepts(commits)
    early = {}
    for accept in accepts:
        key = (accept[2], accept[0] + 1)
        if accept[1] == trk.DISABLE and accept[5] is not None and key in (cuts or {}):
            early[key] = [accept, cuts[key]]

    def take_early(key):
        accept = early.pop(key)[0]
        accepts.remove(accept)
        hwloop.accept_commit(unit, accept)

    def before_event(key, side):
        """Accept a held DISABLE ahead of an event of its channel that comes
        after the write, or that is open once its cut is used up."""
        if side == hwloop.HANDLED:
            return
        if side == hwloop.IGNORED or early[key][1] == 0:
            take_early(key)
        else:
            early[key][1] -= 1

    out = SleepLoopResult(dumps=[], results=[], updates=[], records=[], reports=[], latches=[], commits=[], nco=[],
                          unit=unit, delay_blocks=unit.delay_blocks, wakes=[], prop_reports=[], sleeps=sleeps,
                          partial_records=[])
    entered = set()
    woken = set()

    def wake_pending(before_block):
        for index, sleep in enumerate(sleeps):
            if index in entered or sleep.stop_block > before_block:
                continue
            entered.add(index)
            while accepts and accepts[0][0] < sleep.stop_block:
                hwloop.accept_commit(unit, accepts.pop(0))
            for key in [key for key in early if key[1] == sleep.resume_block]:
                before_event(key, hwloop.OPEN)
            if isinstance(unit.bit_stage, SleepBitStage):
                made = unit.bit_stage.entry()
                out.records.extend(made)
                out.partial_records.append(made)
        for index, sleep in enumerate(sleeps):
            if index in woken or sleep.resume_block > before_block:
                continue
            woken.add(index)
            wake_rule(unit, [wake for runner in runners.values() for wake in runner.wakes if wake.sleep == index])

    timing = hwloop.DumpTimes(history)
    while queue:
        _, channel, dump = heapq.heappop(queue)
        runner = runners[channel]
        wake_pending(dump["block"])
        coming = [item[2] for item in queue if item[2]["block"] <= dump["block"] + 1]
        times = timing.add(dump, coming)
        for key, item in list(early.items()):
            if key[0] == channel:
                before_event(key, hwloop.disable_side(item[0][5], times))
        while accepts and accepts[0][0] <= dump["block"]:
            accept = accepts.pop(0)
            early.pop((accept[2], accept[0] + 1), None)
            hwloop.accept_commit(unit, accept)
        result = unit.process_dump(dump)
        out.dumps.append(dump)
        out.results.append(result)
        out.records.extend(result.records)
        if result.update is not None:
            update = dict(result.update, applied=False)
            out.updates.append(update)
            runner.add_update(update)
        runner.host_commits(dump)
        if not any(item[1] == channel for item in queue):
            for dump in runner.next_dumps():
                heapq.heappush(queue, (hwloop.dump_order(history, dump), channel, dump))
    wake_pending(last_block + 1)

    for runner in runners.values():
        out.reports.extend(runner.reports)
        out.latches.extend(runner.latch_values)
        out.commits.extend(runner.applied)
        out.nco.extend(runner.nco)
        out.wakes.extend(runner.wakes)
        out.prop_reports.extend(runner.prop_reports)
    out.reports.sort(key=lambda report: (report.block, report.channel))
    out.latches.sort(key=lambda value: (value.sample, value.channel))
    out.commits.sort(key=lambda commit: (commit.block, commit.channel))
    out.wakes.sort(key=lambda wake: (wake.sleep, wake.channel))
    return out
