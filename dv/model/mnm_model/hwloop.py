# ------------------------------------------------------------------------------
# hwloop.py  Fixed-point hardware loops, lock detectors and C/N0
# ------------------------------------------------------------------------------

import dataclasses
import heapq
import math

from . import loop
from . import records
from . import tbase
from . import trk

MASK32 = (1 << 32) - 1
MASK48 = (1 << 48) - 1
UPDATE_DELAY_BLOCKS = 10
FREQ_STEP_LIMIT = 1 << 25
FLL_HOLD_DUMPS = 64
FLL_OFFSET_LIMIT = 1 << 20
PERIOD_SAMPLES = 4092

MEAS_RING = "meas"
BIT_RING = "bit"

ACC_NAMES = trk.ACC_NAMES

# Register name, offset and reset value
LOOP_REGISTERS = {
    "LOOP_CTRL":       (0x400, 0x00060501),
    "PLL_K1":          (0x404, 0x000DC3E1),
    "PLL_K2":          (0x408, 0x0006AA09),
    "PLL_K3":          (0x40C, 0x0000939A),
    "FLL_K1":          (0x410, 0x0007BAD4),
    "FLL_K2":          (0x414, 0x0001DACE),
    "DLL_K1":          (0x418, 0x00038333),
    "DLL_K2":          (0x41C, 0x000EEF24),
    "CODE_AID":        (0x420, 0x000AAA39),
    "PLOCK_THR":       (0x424, 0x004D0080),
    "CLOCK_THR":       (0x428, 0x019A0300),
    "PLL_BIT_K1":      (0x42C, 0x0012E828),
    "PLL_BIT_K2":      (0x430, 0x00099724),
    "PLL_BIT_K3":      (0x434, 0x0002C4CD),
    "FLL_BIT_K1":      (0x438, 0x000CEF24),
    "FLL_BIT_K2":      (0x43C, 0x0003AF0B),
    "BSYNC_CFG":       (0x440, 0x00000408),
    "LOSS_CFG":        (0x444, 0x00641900),
    "REACQ_STEP":      (0x448, 0x00100400),
    "REACQ_BINS":      (0x44C, 0x00000005),
    "REACQ_SEGMENT":   (0x450, 0x000107FE),
    "REACQ_CONTROL":   (0x454, 0x00000000),
    "REACQ_THRESHOLD": (0x458, 0x02000200),
}

# round(256 x log2(1 + (f + 0.5) / 32))
LOG_TABLE = (6, 17, 28, 38, 49, 59, 68, 78, 87, 96, 105, 113, 122, 130, 138, 146,
             154, 161, 169, 176, 183, 190, 197, 203, 210, 216, 223, 229, 235, 241, 247, 253)
CN0_LOG2_SCALE = 771
CN0_OFFSET = 8128
CN0_MAX = 65535

GPS_BIT_DUMPS = 20
GPS_BIT_SHIFT = 7
SBAS_BIT_DUMPS = 2
SBAS_BIT_SHIFT = 4


def signed(value, bits):
    return trk.signed(value, bits)


# ------------------------------------------------------------------------------
# Configuration
# ------------------------------------------------------------------------------

@dataclasses.dataclass(frozen=True)
class Coefficient:
    mantissa: int
    shift: int

    @classmethod
    def from_register(cls, value):
        return cls(mantissa=value & 0xFFFF, shift=(value >> 16) & 0x1F)

    def register(self):
        return (self.mantissa & 0xFFFF) | ((self.shift & 0x1F) << 16)

    def __call__(self, x):
        return (self.mantissa * x) >> self.shift

    @property
    def value(self):
        return self.mantissa / float(1 << self.shift)


@dataclasses.dataclass
class LoopConfig:
    fll_enable: bool
    dll_order2: bool
    bit_update: bool
    lock_shift: int
    cn0_log: int
    pll_k1: Coefficient
    pll_k2: Coefficient
    pll_k3: Coefficient
    fll_k1: Coefficient
    fll_k2: Coefficient
    pll_bit_k1: Coefficient
    pll_bit_k2: Coefficient
    pll_bit_k3: Coefficient
    fll_bit_k1: Coefficient
    fll_bit_k2: Coefficient
    dll_k1: Coefficient
    dll_k2: Coefficient
    code_aid: Coefficient
    plock_on: int
    plock_off: int
    clock_on: int
    clock_off: int
    bsync_count: int = 8
    bsync_margin: int = 4
    bsync_plock_required: bool = False
    loss_cn0_min: int = 0x1900
    loss_count: int = 100
    reacq_step: int = 0x00100400
    reacq_bins: int = 5
    reacq_length: int = 2046
    reacq_segments: int = 1
    reacq_energy_shift: int = 0
    reacq_checkpoint: int = 0
    reacq_coarse: int = 0x200
    reacq_fine: int = 0x200
    registers: dict = None

    def carrier_gains(self, length):
        """PLL_K1 to FLL_K2 for an interval of length code periods, from the
        bit set for every interval longer than one."""
        if length > 1:
            return self.pll_bit_k1, self.pll_bit_k2, self.pll_bit_k3, self.fll_bit_k1, self.fll_bit_k2
        return self.pll_k1, self.pll_k2, self.pll_k3, self.fll_k1, self.fll_k2

    @classmethod
    def from_registers(cls, values=None):
        """values maps register names to 32-bit values, the rest at reset."""
        values = dict(values or {})
        unknown = set(values) - set(LOOP_REGISTERS)
        if unknown:
            raise ValueError(f"unknown loop registers {sorted(unknown)}")
        regs = {name: values.get(name, reset) & MASK32 for name, (_, reset) in LOOP_REGISTERS.items()}
        control = regs["LOOP_CTRL"]
        cn0_log = (control >> 16) & 0xF
        if cn0_log > 8:
            raise ValueError("CN0_LOG above 8 is refused by the register")
        plock_on, plock_off = regs["PLOCK_THR"] & 0xFF, (regs["PLOCK_THR"] >> 16) & 0xFF
        clock_on, clock_off = regs["CLOCK_THR"] & 0xFFF, (regs["CLOCK_THR"] >> 16) & 0xFFF
        if plock_off > plock_on or clock_off > clock_on:
            raise ValueError("a lock threshold OFF above ON is refused by the register")
        return cls(
            fll_enable=bool(control & 1),
            dll_order2=bool(control & 2),
            bit_update=bool(control & 4),
            lock_shift=(control >> 8) & 0xF,
            cn0_log=cn0_log,
            pll_k1=Coefficient.from_register(regs["PLL_K1"]),
            pll_k2=Coefficient.from_register(regs["PLL_K2"]),
            pll_k3=Coefficient.from_register(regs["PLL_K3"]),
            fll_k1=Coefficient.from_register(regs["FLL_K1"]),
            fll_k2=Coefficient.from_register(regs["FLL_K2"]),
            pll_bit_k1=Coefficient.from_register(regs["PLL_BIT_K1"]),
            pll_bit_k2=Coefficient.from_register(regs["PLL_BIT_K2"]),
            pll_bit_k3=Coefficient.from_register(regs["PLL_BIT_K3"]),
            fll_bit_k1=Coefficient.from_register(regs["FLL_BIT_K1"]),
            fll_bit_k2=Coefficient.from_register(regs["FLL_BIT_K2"]),
            dll_k1=Coefficient.from_register(regs["DLL_K1"]),
            dll_k2=Coefficient.from_register(regs["DLL_K2"]),
            code_aid=Coefficient.from_register(regs["CODE_AID"]),
            plock_on=plock_on,
            plock_off=plock_off,
            clock_on=clock_on,
            clock_off=clock_off,
            bsync_count=regs["BSYNC_CFG"] & 0x3F,
            bsync_margin=(regs["BSYNC_CFG"] >> 8) & 0x3F,
            bsync_plock_required=bool((regs["BSYNC_CFG"] >> 16) & 1),
            loss_cn0_min=regs["LOSS_CFG"] & 0xFFFF,
            loss_count=(regs["LOSS_CFG"] >> 16) & 0xFFFF,
            reacq_step=regs["REACQ_STEP"],
            reacq_bins=regs["REACQ_BINS"] & 0xFF,
            reacq_length=regs["REACQ_SEGMENT"] & 0x7FFF,
            reacq_segments=(regs["REACQ_SEGMENT"] >> 16) & 0xFF,
            reacq_energy_shift=(regs["REACQ_CONTROL"] >> 8) & 0xF,
            reacq_checkpoint=(regs["REACQ_CONTROL"] >> 16) & 0xFF,
            reacq_coarse=regs["REACQ_THRESHOLD"] & 0xFFFF,
            reacq_fine=(regs["REACQ_THRESHOLD"] >> 16) & 0xFFFF,
            registers=regs,
        )


def coefficient_register(value):
    """Register word that holds value with the most mantissa bits."""
    if value <= 0:
        return 0
    shift = 0
    while shift < 31 and value * (1 << (shift + 1)) < 65535.5:
        shift += 1
    mantissa = int(round(value * (1 << shift)))
    return Coefficient(min(mantissa, 0xFFFF), shift).register()


def bandwidth_registers(pll_hz=15.0, fll_hz=10.0, dll_hz=1.0, dll_order2=False, pll_bit_hz=5.0, fll_bit_hz=2.0,
                        period_s=1.0e-3):
    """Coefficient registers for the noise bandwidths of the loop filters.
    The PLL closes as s^3 + 2 w s^2 + 2 w^2 s + w^3, whose noise bandwidth
    is 5 w / 6."""
    scale = 2.0**32 / 4.092e6
    w_d = dll_hz / 0.53
    values = {}
    for suffix, pll, fll in (("", pll_hz, fll_hz), ("_BIT", pll_bit_hz, fll_bit_hz)):
        w_p = 1.2 * pll
        w_f = fll / 0.53
        values[f"PLL{suffix}_K1"] = w_p**3 * period_s**2 * scale
        values[f"PLL{suffix}_K2"] = 2.0 * w_p**2 * period_s * scale
        values[f"PLL{suffix}_K3"] = 2.0 * w_p * scale
        values[f"FLL{suffix}_K1"] = w_f**2 * period_s * scale
        values[f"FLL{suffix}_K2"] = math.sqrt(2.0) * w_f * scale
    values["DLL_K1"] = (math.sqrt(2.0) * w_d if dll_order2 else 4.0 * dll_hz) * scale
    values["DLL_K2"] = w_d**2 * period_s * scale
    return {name: coefficient_register(value) for name, value in values.items()}


# ------------------------------------------------------------------------------
# Results
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class Interval:
    length: int
    inputs: tuple
    e_p: float
    e_f: float
    fll_valid: bool
    e_d: float


@dataclasses.dataclass
class LoopResult:
    channel: int
    generation: int
    block: int
    position: int
    first: bool
    host_loop: bool
    update: dict = None
    phase_lock: bool = False
    code_lock: bool = False
    cn0_valid: bool = False
    cn0: int = 0
    records: list = dataclasses.field(default_factory=list)
    acq_job: dict = None
    disc: object = None
    interval: Interval = None
    carr_freq: int = 0
    bit_sync: bool = False
    bits: list = dataclasses.field(default_factory=list)
    loss_of_lock: bool = False
    lost: bool = False


# ------------------------------------------------------------------------------
# Dumps
# ------------------------------------------------------------------------------

DUMP_KEYS = ("channel", "generation", "block", "position", "host_loop", "sbas", "reacq_enable", "carr_freq",
             "code_rate") + ACC_NAMES


def dump_dict(dump, carr_freq, code_rate, sbas=False, reacq_enable=False):
    """Loop input from a trk.Dump and the rates in force at its epoch."""
    out = {
        "channel": dump.channel,
        "generation": dump.generation,
        "block": dump.block,
        "position": dump.position,
        "host_loop": bool(dump.host_loop),
        "sbas": bool(sbas),
        "reacq_enable": bool(reacq_enable),
        "carr_freq": carr_freq & MASK32,
        "code_rate": code_rate & MASK32,
    }
    out.update(zip(ACC_NAMES, (int(value) for value in dump.acc)))
    return out


def as_trk_dump(dump, acc=None):
    values = tuple(dump[name] for name in ACC_NAMES) if acc is None else tuple(acc)
    return trk.Dump(channel=dump["channel"], generation=dump["generation"],
                    sample=dump["block"] * trk.BLOCK + dump["position"], acc=values, host_loop=dump["host_loop"])


def log_value(x):
    """L(x) of the C/N0 estimator, 256 x log2(x) by leading one and table."""
    exponent = x.bit_length() - 1
    if exponent >= 5:
        fraction = (x >> (exponent - 5)) & 31
    else:
        fraction = (x << (5 - exponent)) & 31
    return 256 * exponent + LOG_TABLE[fraction]


def cn0_estimate(sum_p, sum_n):
    total = sum_p - sum_n
    if total <= 0 or sum_n == 0:
        return 0
    value = (((log_value(total) - log_value(sum_n)) * CN0_LOG2_SCALE) >> 8) + CN0_OFFSET
    return min(CN0_MAX, max(0, value))


def lock_powers(dump):
    p = (dump["p_i"] ** 2 + dump["p_q"] ** 2) >> 12
    q = (dump["p_i"] ** 2 - dump["p_q"] ** 2) >> 12
    n = (dump["ve_i"] ** 2 + dump["ve_q"] ** 2 + dump["vl_i"] ** 2 + dump["vl_q"] ** 2) >> 13
    return p, q, n


def cn0_noise(dump):
    # Quadrature arms only, because in phase lock the code sidelobes put the
    # signal on the in-phase arm of the very early and very late correlators
    return (dump["ve_q"] ** 2 + dump["vl_q"] ** 2) >> 12


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


# ------------------------------------------------------------------------------
# Channel state
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class ChannelLoop:
    generation: int = None
    a: int = 0
    a_f: int = 0
    b: int = 0
    c: int = 0
    f0: int = 0
    v0: int = 0
    previous_prompt: tuple = None
    previous_length: int = 0
    p_f: int = 0
    q_f: int = 0
    n_f: int = 0
    phase_lock: bool = False
    code_lock: bool = False
    unlocked: int = FLL_HOLD_DUMPS
    cn0_sum_p: int = 0
    cn0_sum_n: int = 0
    cn0_count: int = 0
    cn0: int = 0
    bit_sums: list = None
    bit_count: int = 0


class LoopUnit:
    """mnm_loop, one dump at a time in the order the unit takes them."""

    delay_blocks = UPDATE_DELAY_BLOCKS

    def __init__(self, config=None, queue_accepts=None):
        self.config = config if config is not None else LoopConfig.from_registers()
        self.channels = {}
        self.bit_stage = BitStage(self)
        self.queue_accepts = queue_accepts if queue_accepts is not None else (lambda job: True)

    def full_commit(self, channel, generation, g2_init):
        """A FULL commit accepted over APB, with the generation it will start."""
        self.bit_stage.full_commit(channel, generation, g2_init)

    def disable_commit(self, channel):
        """A DISABLE commit accepted over APB."""
        self.bit_stage.disable(channel)

    def registers(self):
        """Read-only registers 0x460 to 0x478 of the bit and lock stage."""
        stage = self.bit_stage
        return {
            "BSYNC_STATUS": sum(1 << channel for channel, state in stage.channels.items() if state.synced),
            "LOST_STATUS": stage.lost_channels(),
            "REACQ_PENDING": stage.pending_channels(),
            "REACQ_PUSHED": min(stage.counters["pushed"], MASK32),
            "REACQ_REFUSED": min(stage.counters["refused"], MASK32),
            "REACQ_CANCELLED": min(stage.counters["cancelled"], MASK32),
            "POST_DROPS": 0,
        }

    def status(self, channel):
        """(PHASE_LOCK, CODE_LOCK, BIT_SYNC, C/N0) as the unit holds them."""
        state = self.channel_state(channel)
        return (state.phase_lock, state.code_lock, self.bit_stage.synced(channel), int(state.cn0))

    def set_config(self, config):
        self.config = config

    def channel_state(self, channel):
        return self.channels.setdefault(channel, ChannelLoop())

    # Per-dump steps
    def process_dump(self, dump):
        missing = [key for key in DUMP_KEYS if key not in dump]
        if missing:
            raise ValueError(f"dump lacks {missing}")
        config = self.config
        state = self.channel_state(dump["channel"])
        first = state.generation is None or state.generation != dump["generation"]
        if first:
            self.start_generation(state, dump)
        result = LoopResult(channel=dump["channel"], generation=dump["generation"], block=dump["block"],
                            position=dump["position"], first=first, host_loop=dump["host_loop"],
                            carr_freq=dump["carr_freq"] & MASK32)

        if dump["host_loop"]:
            self.host_records(state, dump, result)

        # Loop filters
        assist = self.config.fll_enable and state.unlocked >= FLL_HOLD_DUMPS
        inputs, length = self.interval_inputs(state, dump)
        if inputs is not None:
            result.interval = self.discriminate(state, dump, inputs, length)
            if not dump["host_loop"]:
                carr_freq, code_rate = self.step_filters(state, result.interval, assist, dump["carr_freq"])
                result.update = {
                    "channel": dump["channel"],
                    "generation": dump["generation"],
                    "target_block": dump["block"] + self.delay_blocks,
                    "carr_freq": carr_freq,
                    "code_rate": code_rate,
                }
                result.carr_freq = carr_freq

        # Lock detectors and C/N0
        self.lock_step(state, dump, first)
        self.cn0_step(state, dump, result)
        result.phase_lock = state.phase_lock
        result.code_lock = state.code_lock
        result.cn0 = state.cn0
        self.after_dump(state, dump, result)
        return result

    def host_records(self, state, dump, result):
        """DUMP and DISC records of a host-loop dump."""
        trk_dump = as_trk_dump(dump)
        previous = None
        if state.previous_prompt is not None and state.previous_length == 1:
            previous = as_trk_dump(dump, state.previous_prompt + (0,) * 8)
        result.disc = loop.discriminate(trk_dump, previous)
        result.records.append((MEAS_RING, records.dump_record(trk_dump).words))
        result.records.append((MEAS_RING, records.disc_record(trk_dump, result.disc).words))

    def start_generation(self, state, dump):
        freq = signed(dump["carr_freq"], 32)
        state.generation = dump["generation"]
        state.a = 0
        state.a_f = 0
        state.c = 0
        state.b = freq << 16
        state.f0 = dump["carr_freq"] & MASK32
        state.v0 = dump["code_rate"] & MASK32
        state.previous_prompt = None
        state.previous_length = 0
        state.phase_lock = False
        state.code_lock = False
        state.unlocked = FLL_HOLD_DUMPS
        state.cn0_sum_p = state.cn0_sum_n = state.cn0_count = 0
        state.cn0 = 0
        state.bit_sums = None
        state.bit_count = 0
        p, q, n = lock_powers(dump)
        state.p_f, state.q_f, state.n_f = p << 8, q << 8, n << 8

    def bit_phase(self, state, dump):
        """Index of the dump in its bit once bit sync is found, else None."""
        return self.bit_stage.next_phase(dump)

    def interval_inputs(self, state, dump):
        """Prompt, early and late inputs and N of the interval that this dump
        closes, or (None, N) when it closes none."""
        own = tuple(dump[name] for name in ACC_NAMES[:6])
        phase = None
        if self.config.bit_update and not dump["host_loop"]:
            phase = self.bit_phase(state, dump)
        if phase is None:
            state.bit_sums = None
            state.bit_count = 0
            return own, 1

        length, shift = (SBAS_BIT_DUMPS, SBAS_BIT_SHIFT) if dump["sbas"] else (GPS_BIT_DUMPS, GPS_BIT_SHIFT)
        scaled = [round_shift(value, shift) for value in own]
        if phase == 0:
            state.bit_sums = scaled
            state.bit_count = 1
        elif state.bit_count == phase and state.bit_count != 0:
            state.bit_sums = [signed(total + value, 16) for total, value in zip(state.bit_sums, scaled)]
            state.bit_count += 1
        else:
            state.bit_sums = None
            state.bit_count = 0
            return own, 1
        if state.bit_count < length:
            return None, length
        inputs = tuple(state.bit_sums)
        state.bit_count = 0
        state.bit_sums = None
        return inputs, length

    def discriminate(self, state, dump, inputs, length):
        current = as_trk_dump(dump, inputs + (0,) * 4)
        previous = None
        if state.previous_prompt is not None and state.previous_length == length:
            previous = as_trk_dump(dump, state.previous_prompt + (0,) * 8)
        disc = loop.discriminate(current, previous)
        state.previous_prompt = inputs[:2]
        state.previous_length = length
        return Interval(length=length, inputs=inputs, e_p=disc.pll, e_f=disc.fll if disc.fll_valid else 0,
                        fll_valid=disc.fll_valid, e_d=disc.dll)

    def step_filters(self, state, interval, assist, dump_freq):
        config = self.config
        length = interval.length
        u = length * interval.e_p

        # FLL value against the filter frequency
        e_g = 0
        if interval.fll_valid:
            offset = signed(dump_freq - (state.b >> 16), 32)
            offset = max(-FLL_OFFSET_LIMIT, min(FLL_OFFSET_LIMIT - 1, offset))
            e_g = interval.e_f + length * ((offset * PERIOD_SAMPLES) >> 16)
        pll_k1, pll_k2, pll_k3, fll_k1, fll_k2 = config.carrier_gains(length)

        # Carrier
        state.a = signed(state.a + pll_k1(u), 32)
        state.a_f = signed(state.a_f + fll_k1(e_g), 32) if assist else 0
        b = state.b + length * (state.a + state.a_f) + pll_k2(u) + (fll_k2(e_g) if assist else 0)
        state.b = signed(b, 48)
        carr_freq = ((state.b + pll_k3(interval.e_p)) & MASK48) >> 16

        # Code
        v = length * interval.e_d
        if config.dll_order2:
            state.c = signed(state.c + config.dll_k2(v), 32)
        step = signed(carr_freq - state.f0, 32)
        step = max(-FREQ_STEP_LIMIT, min(FREQ_STEP_LIMIT - 1, step))
        total = (state.v0 << 16) + state.c + config.dll_k1(interval.e_d) + config.code_aid(step)
        code_rate = (total & MASK48) >> 16
        return carr_freq, code_rate

    def lock_step(self, state, dump, first):
        config = self.config
        p, q, n = lock_powers(dump)
        if not first:
            shift = config.lock_shift
            state.p_f += ((p << 8) - state.p_f) >> shift
            state.q_f += ((q << 8) - state.q_f) >> shift
            state.n_f += ((n << 8) - state.n_f) >> shift
        phase_level = (state.p_f >> 8)
        code_level = (state.n_f >> 8)
        if not state.phase_lock:
            state.phase_lock = state.q_f >= phase_level * config.plock_on
        else:
            state.phase_lock = not state.q_f < phase_level * config.plock_off
        if not state.code_lock:
            state.code_lock = state.p_f >= code_level * config.clock_on
        else:
            state.code_lock = not state.p_f < code_level * config.clock_off
        state.unlocked = 0 if state.phase_lock else min(FLL_HOLD_DUMPS, state.unlocked + 1)

    def cn0_step(self, state, dump, result):
        p = lock_powers(dump)[0]
        state.cn0_sum_p += p
        state.cn0_sum_n += cn0_noise(dump)
        state.cn0_count += 1
        if state.cn0_count >= 1 << self.config.cn0_log:
            state.cn0 = cn0_estimate(state.cn0_sum_p, state.cn0_sum_n)
            state.cn0_sum_p = state.cn0_sum_n = state.cn0_count = 0
            result.cn0_valid = True

    def after_dump(self, state, dump, result):
        self.bit_stage.process(dump, result)


# ------------------------------------------------------------------------------
# Bit sync, bits, loss of lock and reacquisition
# ------------------------------------------------------------------------------

HISTOGRAM_MAX = 63
LOSS_COUNT_MAX = 65535
RXTIME_MASK = (1 << 48) - 1
REACQ_TAG = 0x80


def epoch_time(block, position):
    """Receiver time of the epoch sample of a dump."""
    return (4 * (trk.BLOCK * block + position)) & RXTIME_MASK


@dataclasses.dataclass
class BitChannel:
    generation: int = None
    count: int = 0
    negative: bool = False
    histogram: list = None
    synced: bool = False
    lead: int = 0
    previous_time: int = 0
    bit_number: int = 0
    bit_sum: int = 0
    bit_start: int = 0
    word: int = 0
    record_time: int = 0
    bad_count: int = 0
    lost: bool = False
    reacq_pending: bool = False
    cn0_estimated: bool = False
    closed: bool = False
    reopened: bool = False


class BitStage:
    """Bit and lock stage behind the loop datapath, fed with loop results."""

    def __init__(self, unit):
        self.unit = unit
        self.channels = {}
        self.commits = {}
        self.counters = {"pushed": 0, "refused": 0, "cancelled": 0}
        self.jobs = []

    def full_commit(self, channel, generation, g2_init):
        self.commits[channel] = (generation & 0xFF, g2_init & 0x3FF)
        self.channel(channel).reopened = True

    def disable(self, channel):
        """Section 7.12: the bit state is discarded without a record, and the
        channel's dumps are ignored up to the first dump of a generation whose
        FULL commit comes later. LOST_STATUS and a pending job are kept."""
        state = self.channel(channel)
        state.generation = None
        state.synced = False
        state.bit_sum = 0
        state.word = 0
        state.closed = True
        state.reopened = False

    def ignored(self, state, dump):
        if not state.closed:
            return False
        generation = self.commits.get(dump["channel"], (None, 0))[0]
        if state.reopened and generation == dump["generation"]:
            state.closed = False
            state.reopened = False
            return False
        return True

    def channel(self, channel):
        return self.channels.setdefault(channel, BitChannel())

    def synced(self, channel):
        return self.channel(channel).synced

    def lost_channels(self):
        return sum(1 << channel for channel, state in self.channels.items() if state.lost)

    def pending_channels(self):
        return sum(1 << channel for channel, state in self.channels.items() if state.reacq_pending)

    def next_phase(self, dump):
        """Index in its bit of the dump about to be handled, from the state
        after the channel's previous dump of the same generation."""
        state = self.channel(dump["channel"])
        if state.generation != dump["generation"] or not state.synced:
            return None
        period = SBAS_BIT_DUMPS if dump["sbas"] else GPS_BIT_DUMPS
        return (state.count - state.lead) % period

    def process(self, dump, result):
        config = self.unit.config
        state = self.channel(dump["channel"])
        if self.ignored(state, dump):
            result.bit_sync = False
            result.lost = state.lost
            return
        if state.generation != dump["generation"]:
            self.restart(state, dump)
        period = SBAS_BIT_DUMPS if dump["sbas"] else GPS_BIT_DUMPS
        time = epoch_time(dump["block"], dump["position"])
        m = state.count
        negative = dump["p_i"] < 0

        # Histogram
        if not state.synced and m >= 1 and negative != state.negative:
            if result.phase_lock or not config.bsync_plock_required:
                index = m % period
                state.histogram[index] = min(HISTOGRAM_MAX, state.histogram[index] + 1)
                ranked = sorted(state.histogram, reverse=True)
                first, second = ranked[0], ranked[1]
                if first >= config.bsync_count and first - second >= max(config.bsync_margin, 1):
                    state.synced = True
                    state.lead = state.histogram.index(first)

        # Bits
        if state.synced:
            phase = (m - state.lead) % period
            if phase == 0:
                state.bit_sum = 0
                state.bit_start = state.previous_time
            state.bit_sum += dump["p_i"]
            if phase == period - 1:
                self.finish_bit(state, dump, result)

        # Loss of lock
        state.cn0_estimated = state.cn0_estimated or result.cn0_valid
        if dump["host_loop"]:
            state.bad_count = 0
        else:
            bad = not result.code_lock or (state.cn0_estimated and result.cn0 < config.loss_cn0_min)
            if not bad:
                state.bad_count = 0
                state.lost = False
            else:
                # Declared once, when the count reaches COUNT, even if it then saturates at COUNT
                previous = state.bad_count
                state.bad_count = min(LOSS_COUNT_MAX, previous + 1)
                if config.loss_count != 0 and previous + 1 == config.loss_count:
                    self.declare_loss(state, dump, result, time)

        # Reacquisition offer
        if state.reacq_pending:
            result.acq_job = self.offer(state, dump, result)

        state.negative = negative
        state.previous_time = time
        state.count = m + 1
        result.bit_sync = state.synced
        result.lost = state.lost

    def restart(self, state, dump):
        if state.reacq_pending:
            self.counters["cancelled"] += 1
        state.generation = dump["generation"]
        state.count = 0
        state.histogram = [0] * (SBAS_BIT_DUMPS if dump["sbas"] else GPS_BIT_DUMPS)
        state.synced = False
        state.lead = 0
        state.bit_number = 0
        state.bit_sum = 0
        state.word = 0
        state.bad_count = 0
        state.lost = False
        state.reacq_pending = False
        state.cn0_estimated = False

    def finish_bit(self, state, dump, result):
        position = state.bit_number % 32
        if position == 0:
            state.word = 0
            state.record_time = state.bit_start
        if state.bit_sum < 0:
            state.word |= 1 << position
        result.bits.append((state.bit_number, int(state.bit_sum < 0)))
        if position == 31:
            words = records.bits_record(dump["channel"], dump["generation"], dump["sbas"],
                                        (state.bit_number - 31) & MASK32, state.record_time, state.word).words
            result.records.append((BIT_RING, words))
        state.bit_number = (state.bit_number + 1) & MASK32

    def declare_loss(self, state, dump, result, time):
        state.lost = True
        result.loss_of_lock = True
        made = False
        if dump["reacq_enable"] and not state.reacq_pending:
            state.reacq_pending = True
            made = True
        # The float loop holds C/N0 as a real number, so it is rounded into the record field
        cn0_field = min(max(int(round(result.cn0)), 0), 0xFFFF)
        words = records.loss_lock_record(dump["channel"], dump["generation"], time, cn0_field, state.cn0_estimated,
                                         result.phase_lock, made).words
        result.records.append((MEAS_RING, words))

    def offer(self, state, dump, result):
        config = self.unit.config
        channel = dump["channel"]
        generation, g2_init = self.commits.get(channel, (dump["generation"], dump.get("g2_init", 0)))
        if generation != dump["generation"]:
            return None
        job = {
            "channel": channel,
            "g2_init": g2_init,
            "tag": REACQ_TAG + channel,
            "doppler_centre": (2 * result.carr_freq) & MASK32,
            "doppler_step": config.reacq_step,
            "bin_count": config.reacq_bins,
            "segment_length": config.reacq_length,
            "segment_count": config.reacq_segments,
            "checkpoint_spacing": config.reacq_checkpoint,
            "energy_shift": config.reacq_energy_shift,
            "mode": 0,
            "fresh_capture": 1,
            "threshold_coarse": config.reacq_coarse,
            "threshold_fine": config.reacq_fine,
        }
        job["accepted"] = bool(self.unit.queue_accepts(job))
        if job["accepted"]:
            state.reacq_pending = False
            self.counters["pushed"] += 1
        else:
            self.counters["refused"] += 1
        self.jobs.append(job)
        return job


# ------------------------------------------------------------------------------
# Floating-point loop
# ------------------------------------------------------------------------------

TWO_PI = 2.0 * math.pi


def float_angle(x, y):
    """Two-quadrant angle of (x, y) in units of 2^-16 cycle."""
    if x == 0:
        return 0.0 if y == 0 else math.copysign(16384.0, y)
    return math.atan(y / x) / TWO_PI * 65536.0


@dataclasses.dataclass
class FloatChannel:
    generation: int = None
    a: float = 0.0
    a_f: float = 0.0
    b: float = 0.0
    c: float = 0.0
    f0: float = 0.0
    v0: float = 0.0
    previous_prompt: tuple = None
    previous_length: int = 0
    p_f: float = 0.0
    q_f: float = 0.0
    n_f: float = 0.0
    phase_lock: bool = False
    code_lock: bool = False
    unlocked: int = FLL_HOLD_DUMPS
    cn0_sum_p: float = 0.0
    cn0_sum_n: float = 0.0
    cn0_count: int = 0
    cn0: float = 0.0
    bit_sums: list = None
    bit_count: int = 0
    rates: tuple = (0.0, 0.0)


class FloatLoop(LoopUnit):
    """The same loops in double precision, with the gains M / 2^S and the
    thresholds of the registers. Rates are rounded to NCO words only where
    the engine takes them. No records are made."""

    def channel_state(self, channel):
        return self.channels.setdefault(channel, FloatChannel())

    def host_records(self, state, dump, result):
        """The float loop writes no records."""

    def process_dump(self, dump):
        result = super().process_dump(dump)
        result.records = []
        if result.update is not None:
            state = self.channels[dump["channel"]]
            result.update["carr_freq_real"], result.update["code_rate_real"] = state.rates
        return result

    def start_generation(self, state, dump):
        state.generation = dump["generation"]
        state.a = 0.0
        state.a_f = 0.0
        state.c = 0.0
        state.b = float(signed(dump["carr_freq"], 32)) * 65536.0
        state.f0 = float(signed(dump["carr_freq"], 32))
        state.v0 = float(dump["code_rate"] & MASK32)
        state.previous_prompt = None
        state.previous_length = 0
        state.phase_lock = False
        state.code_lock = False
        state.unlocked = FLL_HOLD_DUMPS
        state.cn0_sum_p = state.cn0_sum_n = 0.0
        state.cn0_count = 0
        state.cn0 = 0.0
        state.bit_sums = None
        state.bit_count = 0
        p, q, n = self.powers(dump)
        state.p_f, state.q_f, state.n_f = p, q, n

    @staticmethod
    def powers(dump):
        p = (float(dump["p_i"]) ** 2 + float(dump["p_q"]) ** 2) / 4096.0
        q = (float(dump["p_i"]) ** 2 - float(dump["p_q"]) ** 2) / 4096.0
        n = (float(dump["ve_i"]) ** 2 + float(dump["ve_q"]) ** 2 + float(dump["vl_i"]) ** 2
             + float(dump["vl_q"]) ** 2) / 8192.0
        return p, q, n

    def interval_inputs(self, state, dump):
        own = tuple(float(dump[name]) for name in ACC_NAMES[:6])
        phase = None
        if self.config.bit_update and not dump["host_loop"]:
            phase = self.bit_phase(state, dump)
        if phase is None:
            state.bit_sums = None
            state.bit_count = 0
            return own, 1
        length = SBAS_BIT_DUMPS if dump["sbas"] else GPS_BIT_DUMPS
        if phase == 0:
            state.bit_sums = list(own)
            state.bit_count = 1
        elif state.bit_count == phase and state.bit_count != 0:
            state.bit_sums = [total + value for total, value in zip(state.bit_sums, own)]
            state.bit_count += 1
        else:
            state.bit_sums = None
            state.bit_count = 0
            return own, 1
        if state.bit_count < length:
            return None, length
        inputs = tuple(state.bit_sums)
        state.bit_count = 0
        state.bit_sums = None
        return inputs, length

    def discriminate(self, state, dump, inputs, length):
        p_i, p_q, e_i, e_q, l_i, l_q = inputs
        e_p = float_angle(p_i, p_q)
        fll_valid = state.previous_prompt is not None and state.previous_length == length
        e_f = 0.0
        if fll_valid:
            i_1, q_1 = state.previous_prompt
            e_f = float_angle(i_1 * p_i + q_1 * p_q, i_1 * p_q - q_1 * p_i)
        early = math.hypot(e_i, e_q)
        late = math.hypot(l_i, l_q)
        e_d = 0.0 if early + late == 0 else (early - late) / (early + late) * 32768.0
        state.previous_prompt = (p_i, p_q)
        state.previous_length = length
        return Interval(length=length, inputs=inputs, e_p=e_p, e_f=e_f, fll_valid=fll_valid, e_d=e_d)

    def step_filters(self, state, interval, assist, dump_freq):
        config = self.config
        length = interval.length
        u = length * interval.e_p
        e_g = 0.0
        if interval.fll_valid:
            offset = float(signed(dump_freq, 32)) - state.b / 65536.0
            offset = max(-FLL_OFFSET_LIMIT, min(FLL_OFFSET_LIMIT - 1, offset))
            e_g = interval.e_f + length * offset * PERIOD_SAMPLES / 65536.0
        pll_k1, pll_k2, pll_k3, fll_k1, fll_k2 = config.carrier_gains(length)
        state.a += pll_k1.value * u
        state.a_f = state.a_f + fll_k1.value * e_g if assist else 0.0
        state.b += length * (state.a + state.a_f) + pll_k2.value * u
        if assist:
            state.b += fll_k2.value * e_g
        carr_freq = (state.b + pll_k3.value * interval.e_p) / 65536.0
        v = length * interval.e_d
        if config.dll_order2:
            state.c += config.dll_k2.value * v
        step = max(-FREQ_STEP_LIMIT, min(FREQ_STEP_LIMIT - 1, carr_freq - state.f0))
        code_rate = state.v0 + (state.c + config.dll_k1.value * interval.e_d
                                + config.code_aid.value * step) / 65536.0
        state.rates = (carr_freq, code_rate)
        return int(math.floor(carr_freq + 0.5)) & MASK32, int(math.floor(code_rate + 0.5)) & MASK32

    def lock_step(self, state, dump, first):
        config = self.config
        p, q, n = self.powers(dump)
        if not first:
            weight = 1.0 / (1 << config.lock_shift)
            state.p_f += (p - state.p_f) * weight
            state.q_f += (q - state.q_f) * weight
            state.n_f += (n - state.n_f) * weight
        if not state.phase_lock:
            state.phase_lock = state.q_f >= state.p_f * config.plock_on / 256.0
        else:
            state.phase_lock = not state.q_f < state.p_f * config.plock_off / 256.0
        if not state.code_lock:
            state.code_lock = state.p_f >= state.n_f * config.clock_on / 256.0
        else:
            state.code_lock = not state.p_f < state.n_f * config.clock_off / 256.0
        state.unlocked = 0 if state.phase_lock else min(FLL_HOLD_DUMPS, state.unlocked + 1)

    def cn0_step(self, state, dump, result):
        p = self.powers(dump)[0]
        state.cn0_sum_p += p
        state.cn0_sum_n += (float(dump["ve_q"]) ** 2 + float(dump["vl_q"]) ** 2) / 4096.0
        state.cn0_count += 1
        if state.cn0_count >= 1 << self.config.cn0_log:
            total = state.cn0_sum_p - state.cn0_sum_n
            if total > 0 and state.cn0_sum_n > 0:
                state.cn0 = 10.0 * math.log10(total / state.cn0_sum_n) * 256.0 + CN0_OFFSET
            else:
                state.cn0 = 0.0
            state.cn0_sum_p = state.cn0_sum_n = 0.0
            state.cn0_count = 0
            result.cn0_valid = True


# ------------------------------------------------------------------------------
# Closed loop with the engine model
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class NcoState:
    """NCO of a channel at the first sample after a run, for truth checks."""
    channel: int
    generation: int
    sample: int
    carr_phase: int
    chip: int
    code_frac: int
    carr_freq: int
    code_rate: int

    @classmethod
    def of(cls, state):
        """The NCO of an engine-model channel as it stands."""
        return cls(channel=state.channel, generation=state.generation, sample=state.sample,
                   carr_phase=state.phase, chip=state.chip, code_frac=state.frac,
                   carr_freq=state.freq & MASK32, code_rate=state.rate & MASK32)


class StatusHistory:
    """Loop status as the loop unit holds it, per channel and dump."""

    def __init__(self, results, delay_blocks=UPDATE_DELAY_BLOCKS):
        self.delay_blocks = delay_blocks
        self.by_channel = {}
        for result in results:
            self.by_channel.setdefault(result.channel, []).append(result)

    def held(self, channel, block):
        """Result of the channel's last dump with its epoch before block."""
        last = None
        for result in self.by_channel.get(channel, []):
            if result.block >= block:
                break
            last = result
        return last

    def status_at(self, channel, block):
        """(PHASE_LOCK, CODE_LOCK, C/N0) of the loop status at the start of
        processing of block."""
        last = self.held(channel, block - self.delay_blocks + 1)
        return (False, False, 0) if last is None else (last.phase_lock, last.code_lock, int(last.cn0))

    def meas_status(self, channel, latch_block):
        """(MEAS flags, C/N0) for a MEAS record of latch_block: the loop
        status and bit sync flag in force at the start of processing of the
        latch block."""
        last = self.held(channel, latch_block - self.delay_blocks + 1)
        if last is None:
            return 0, 0
        return records.meas_flags(last.phase_lock, last.code_lock, last.bit_sync), int(last.cn0)


def status_from_dumps(dumps, config=None, rates=None, sbas_channels=()):
    """Loop results and status of trk.Dump objects (host-loop channels, or
    any channel whose rates are given as a map of dump to (F, V))."""
    unit = LoopUnit(config)
    results = []
    for dump in sorted(dumps, key=lambda item: (item.sample, item.channel)):
        carr_freq, code_rate = (rates or {}).get(id(dump), (0, 0))
        results.append(unit.process_dump(dump_dict(dump, carr_freq, code_rate, sbas=dump.channel in sbas_channels)))
    return StatusHistory(results), results


@dataclasses.dataclass
class ClosedLoopResult:
    dumps: list
    results: list
    updates: list
    records: list
    reports: list
    latches: list
    commits: list
    nco: list
    unit: object = None
    delay_blocks: int = UPDATE_DELAY_BLOCKS
    disable_orders: list = dataclasses.field(default_factory=list)

    def results_of(self, channel):
        return [result for result in self.results if result.channel == channel]

    def records_of(self, ring):
        return [words for name, words in self.records if name == ring]

    def history(self):
        return StatusHistory(self.results, self.delay_blocks)

    def status_at(self, channel, block):
        return self.history().status_at(channel, block)

    def tracking(self):
        """The engine side as a trk.TrackResult, as trk.run gives it."""
        dumps = sorted((as_trk_dump(dump) for dump in self.dumps), key=lambda item: (item.sample, item.channel))
        schedule = {}
        for report in self.reports:
            schedule.setdefault(report.block, []).append(report.channel)
        return trk.TrackResult(dumps=dumps, reports=self.reports, latches=self.latches, commits=self.commits,
                               schedule=schedule)

    def measurements(self, epochs, epoch_count_base=0):
        """MEAS_HDR and MEAS records with the loop status."""
        return tbase.measurements(self.reports, epochs, epoch_count_base, self.history().meas_status)


def enable_history(commits):
    """Per channel, (block, enabled) after every FULL and DISABLE commit."""
    history = {}
    for commit in sorted(commits, key=lambda item: item.block):
        if commit.kind == trk.FULL:
            history.setdefault(commit.channel, []).append((commit.block, True))
        elif commit.kind == trk.DISABLE:
            history.setdefault(commit.channel, []).append((commit.block, False))
    return history


def scheduled_channels(history, block):
    out = []
    for channel, changes in history.items():
        enabled = False
        for start, state in changes:
            if start > block:
                break
            enabled = state
        if enabled:
            out.append(channel)
    return sorted(out)


class ChannelRunner:
    """One channel on the engine model, run from epoch to epoch so that every
    loop update is known before its target block is processed."""

    def __init__(self, stream, channel, commits, last_block, latches=(), host_loop=None):
        self.stream = stream
        self.state = trk.ChannelState(channel=channel)
        self.pending = sorted(commits, key=lambda commit: commit.block)
        self.updates = []
        self.last_block = last_block
        self.latches = latches
        self.host_loop = host_loop
        self.block = self.pending[0].block if self.pending else last_block + 1
        self.applied = []
        self.reports = []
        self.latch_values = []
        self.nco = []

    def add_update(self, update):
        self.updates.append(update)
        self.updates.sort(key=lambda item: item["target_block"])

    def take_updates(self, block):
        """Merge the loop updates aimed at block, after the host commits."""
        while self.updates and self.updates[0]["target_block"] <= block:
            update = self.updates.pop(0)
            state = self.state
            update["applied"] = (update["target_block"] == block and state.enabled
                                 and state.generation == update["generation"])
            if update["applied"]:
                state.freq = signed(update["carr_freq"], 32)
                state.rate = update["code_rate"] & MASK32

    def break_block(self):
        """First block at which the run must stop for an outside event, or None."""
        return None

    def take_break(self):
        """Handle an outside event at the current block; True when one was taken."""
        return False

    def next_dumps(self):
        state = self.state
        while self.block <= self.last_block:
            if self.take_break():
                continue
            break_block = self.break_block()
            block = self.block
            while self.pending and self.pending[0].block == block:
                commit = self.pending.pop(0)
                state.apply(commit)
                self.applied.append(commit)
            if self.pending and self.pending[0].block < block:
                raise ValueError(f"commit for block {self.pending[0].block} comes after block {block}")
            self.take_updates(block)

            if not state.enabled:
                self.block = self.pending[0].block if self.pending else self.last_block + 1
                if break_block is not None and break_block < self.block:
                    self.block = break_block
                self.take_updates(self.block - 1)
                continue

            stop = min(self.last_block + 1, block + trk.MAX_RUN_BLOCKS)
            if break_block is not None:
                stop = min(stop, break_block)
            if self.pending:
                stop = min(stop, self.pending[0].block)
            if self.updates:
                stop = min(stop, self.updates[0]["target_block"])
            epoch_sample = state.next_epoch_sample()
            if epoch_sample is not None:
                stop = min(stop, epoch_sample // trk.BLOCK + 1)
            stop = max(stop, block + 1)

            carr_freq, code_rate = state.freq & MASK32, state.rate & MASK32
            dumps, reports, latch_values = trk.advance(state, self.stream, stop * trk.BLOCK, self.latches)
            self.reports.extend(reports)
            self.latch_values.extend(latch_values)
            self.nco.append(NcoState.of(state))
            self.block = stop
            if dumps:
                program = state.program
                return [dump_dict(dump, carr_freq, code_rate, sbas=program.sbas, reacq_enable=program.reacq_enable)
                        for dump in dumps]
        return []

    def host_commits(self, dump):
        """RATE commits of a host loop callback for a host-loop dump."""
        if self.host_loop is None or not dump["host_loop"]:
            return
        for commit in self.host_loop(as_trk_dump(dump)):
            if commit.block < self.block:
                raise ValueError("host commit aimed before the end of the processed run")
            self.pending.append(commit)
        self.pending.sort(key=lambda commit: commit.block)


def dump_order(history, dump):
    """Arrival order in the loop's channel queue.

    Within a block the engines take the scheduled channels alternately in
    ascending order, 64 cycles each, and a dump leaves at its epoch position.
    """
    scheduled = scheduled_channels(history, dump["block"])
    rank = scheduled.index(dump["channel"]) if dump["channel"] in scheduled else 0
    return (dump["block"], (rank // 2) * trk.BLOCK + dump["position"], rank % 2, dump["channel"])


# ------------------------------------------------------------------------------
# DISABLE write against the dumps in flight
# ------------------------------------------------------------------------------

# Cycles from the strobe of slot 0, which comes at cycle 5k for slot k. The
# commit cycle of a write is the cycle after its access phase.
SLOT_CYCLES = 5
BLOCK_CYCLES = 1280
BOUNDARY_DELAY = (1, 9)
PLACE_CYCLES = 64
SEND_SLACK = 96
LOOP_CYCLES = 320
HOST_RECORD_CYCLES = 96
QUEUE_CYCLES = 8
HANDLE_SLACK = 40

# Dumps further apart than this never share a busy period of the loop unit
BUSY_BLOCKS = 8

HANDLED = "handled"
IGNORED = "ignored"
OPEN = "open"


def last_strobe(block):
    """Cycle of the strobe of slot 256 block + 255."""
    return (block + 1) * BLOCK_CYCLES - SLOT_CYCLES


def commit_window(block):
    """Earliest and latest commit cycle of a commit that takes effect at
    block: the first block whose boundary, 1 to 9 cycles after the strobe
    of its last slot, comes after the commit cycle (Section 6.5)."""
    return last_strobe(block - 1) + BOUNDARY_DELAY[0], last_strobe(block) + BOUNDARY_DELAY[1] - 1


def commit_blocks(write):
    """Blocks at which a commit with its commit cycle in write can take
    effect."""
    blocks = range(write[0] // BLOCK_CYCLES - 2, write[1] // BLOCK_CYCLES + 3)
    return [block for block in blocks if write[1] >= commit_window(block)[0] and write[0] <= commit_window(block)[1]]


def dump_leaving(dump, place):
    """Earliest and latest cycle in which a dump leaves the engines, for a
    channel dealt to its engine in place (from 0). The mask strobe of the
    block comes one cycle after its boundary (Section 6.1)."""
    mask = last_strobe(dump["block"]) + 1
    send = PLACE_CYCLES * (place + 1)
    return mask + BOUNDARY_DELAY[0] + send, mask + BOUNDARY_DELAY[1] + send + SEND_SLACK


def dump_cost(dump):
    """Loop unit time of a dump and the queue cycles that go with it."""
    return LOOP_CYCLES + (HOST_RECORD_CYCLES if dump["host_loop"] else 0) + QUEUE_CYCLES


class DumpTimes:
    """When each dump leaves the engines and the latest cycle in which the
    bit and lock stage handles it (Section 7.12). A dump counts the loop
    time of every dump that may have left before it and may not yet be
    handled when it leaves, its own included."""

    def __init__(self, history):
        self.history = history
        self.recent = []

    def place(self, dump):
        scheduled = scheduled_channels(self.history, dump["block"])
        if dump["channel"] not in scheduled:
            return trk.NUM_CHANNELS // 2 - 1
        return scheduled.index(dump["channel"]) // 2

    def leaving(self, dump):
        return dump_leaving(dump, self.place(dump))

    def add(self, dump, coming=()):
        """Times of a dump taken by the loop unit. coming holds the dumps
        still to be taken, which may leave the engines first."""
        leave = self.leaving(dump)
        self.recent = [item for item in self.recent if item[1] >= leave[0] - BLOCK_CYCLES]
        queued = [item[2] for item in self.recent if item[0][0] <= leave[1] and item[1] >= leave[0]]
        queued += [other for other in coming if other is not dump and self.leaving(other)[0] <= leave[1]]
        handled = leave[1] + HANDLE_SLACK + dump_cost(dump) + sum(dump_cost(other) for other in queued)
        self.recent.append((leave, handled, dump))
        return leave, handled


def disable_side(write, times):
    """Where the acceptance of a DISABLE with its commit cycle in write falls
    against a dump of its channel with times (leave, handled) from
    DumpTimes: after a dump surely handled before the commit cycle, before
    one that leaves the engines in the commit cycle or later, and either way
    in between (Section 7.12)."""
    leave, handled = times
    if handled < write[0]:
        return HANDLED
    if leave[0] >= write[1]:
        return IGNORED
    return OPEN


def commit_accepts(commits):
    """FULL and DISABLE commits as accepted by the bit and lock stage, each
    placed at the block before it takes effect and with the generation that
    a FULL commit will start.

    A DISABLE is placed against the dumps by its commit cycle, which is its
    write time when known and otherwise the window of Section 6.5 for its
    block of effect. A FULL commit comes before every dump of the block
    before it takes effect and after every earlier dump.
    """
    accepts = []
    generations = {}
    for commit in sorted(commits, key=lambda item: item.block):
        if commit.kind == trk.FULL:
            generations[commit.channel] = (generations.get(commit.channel, 0) + 1) & 0xFF
            accepts.append((commit.block - 1, commit.kind, commit.channel, generations[commit.channel],
                            commit.program.g2_init, None))
        elif commit.kind == trk.DISABLE:
            write = commit.write if commit.write is not None else commit_window(commit.block)
            accepts.append((commit.block - 1, commit.kind, commit.channel, None, None, write))
    return accepts


def accept_commit(unit, accept):
    kind, channel, generation, g2_init = accept[1:5]
    if kind == trk.FULL:
        unit.full_commit(channel, generation, g2_init)
    else:
        unit.disable_commit(channel)


class OpenChoices:
    """The outcome taken for every dump whose order against a DISABLE is
    open. cuts maps (channel, block of the DISABLE) to the number of its
    open dumps handled before the acceptance, the rest being ignored. A
    DISABLE missing from cuts has all its open dumps handled."""

    def __init__(self, cuts=None):
        self.cuts = dict(cuts or {})
        self.seen = {}
        self.orders = []

    def before(self, accept, dump, times):
        """Whether an accepted commit comes before the loop unit handles a
        dump. A DISABLE without a write time comes before every dump of the
        block before its own and after every earlier dump."""
        block, _, channel, _, _, write = accept
        if write is None:
            return block <= dump["block"]
        side = disable_side(write, times)
        if channel != dump["channel"]:
            return side == IGNORED
        key = (channel, block + 1)
        if side == OPEN:
            index = self.seen.get(key, 0)
            self.seen[key] = index + 1
            cut = self.cuts.get(key)
            side = IGNORED if cut is not None and index >= cut else HANDLED
            opened = True
        else:
            opened = False
        if dump["block"] >= block - BUSY_BLOCKS:
            self.orders.append({"channel": channel, "block": block + 1, "dump_block": dump["block"],
                                "position": dump["position"], "open": opened, "ignored": side == IGNORED})
        return side == IGNORED


def take_accepts(unit, accepts, dump, times, choices):
    """Apply the accepted commits that come before a dump, in order per
    channel."""
    held = set()
    remaining = []
    for accept in accepts:
        channel = accept[2]
        if channel not in held and choices.before(accept, dump, times):
            accept_commit(unit, accept)
        else:
            held.add(channel)
            remaining.append(accept)
    accepts[:] = remaining


def run_closed_loop(stream, commits, last_block, config=None, unit=None, latches=(), host_loops=None, cuts=None):
    """Engines and loop together from the host commits up to last_block.

    stream is a trk.Stream, commits the host commits as they take effect,
    unit a LoopUnit or FloatLoop (a new LoopUnit from config by default),
    latches the latch samples of measurement epochs, host_loops an
    optional map of channel to a host loop callback (as for trk.run) and
    cuts the outcomes of open dumps (OpenChoices).
    """
    unit = unit if unit is not None else LoopUnit(config)
    host_loops = host_loops or {}
    history = enable_history(commits)
    runners = {}
    for channel in sorted({commit.channel for commit in commits}):
        mine = [commit for commit in commits if commit.channel == channel]
        runners[channel] = ChannelRunner(stream, channel, mine, last_block, latches, host_loops.get(channel))

    queue = []
    for channel, runner in runners.items():
        for dump in runner.next_dumps():
            heapq.heappush(queue, (dump_order(history, dump), channel, dump))

    accepts = commit_accepts(commits)
    choices = OpenChoices(cuts)

    out = ClosedLoopResult(dumps=[], results=[], updates=[], records=[], reports=[], latches=[], commits=[], nco=[],
                           unit=unit, delay_blocks=unit.delay_blocks)
    timing = DumpTimes(history)
    out.dump_times = []
    while queue:
        _, channel, dump = heapq.heappop(queue)
        runner = runners[channel]
        coming = [item[2] for item in queue if item[2]["block"] <= dump["block"] + 1]
        times = timing.add(dump, coming)
        out.dump_times.append(times)
        take_accepts(unit, accepts, dump, times, choices)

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
                heapq.heappush(queue, (dump_order(history, dump), channel, dump))

    out.disable_orders = choices.orders
    for runner in runners.values():
        out.reports.extend(runner.reports)
        out.latches.extend(runner.latch_values)
        out.commits.extend(runner.applied)
        out.nco.extend(runner.nco)
    out.reports.sort(key=lambda report: (report.block, report.channel))
    out.latches.sort(key=lambda value: (value.sample, value.channel))
    out.commits.sort(key=lambda commit: (commit.block, commit.channel))
    return out


# ------------------------------------------------------------------------------
# Expected ring records of a run
# ------------------------------------------------------------------------------

def expected_records(stream, commits, last_block, epochs, offsets=None, config=None, host_loops=None, closed=None):
    """Ring records that a run of the whole block must write.

    offsets maps a channel to the number to add to the model's generation
    (an RTL channel that had FULL commits before the run). The result holds
    per channel the DUMP and DISC records and the BITS and LOSS_LOCK
    records, the MEAS_HDR and MEAS records in epoch order, and the
    closed-loop run. closed may give that run, made beforehand by
    run_closed_loop from the same arguments.
    """
    offsets = offsets or {}
    if closed is None:
        latches = [tbase.latch_sample(slot) for slot in epochs]
        closed = run_closed_loop(stream, commits, last_block, config=config, latches=latches, host_loops=host_loops)

    def shifted(words):
        record = records.Record(words)
        offset = offsets.get(record.channel, 0)
        if record.type in (records.DUMP, records.DISC, records.BITS, records.EVENT, records.MEAS):
            generation = (record.generation + offset) & 0xFF
            record.words[0] = (record.words[0] & ~0x00FF0000) | (generation << 16)
        return record

    loop_records = {}
    bit_records = {}
    events = {}
    for ring, words in closed.records:
        record = shifted(words)
        if record.type in (records.DUMP, records.DISC):
            loop_records.setdefault(record.channel, []).append(record)
        elif record.type == records.BITS:
            bit_records.setdefault(record.channel, []).append(record)
        else:
            events.setdefault(record.channel, []).append(record)
    tbase_records = [shifted(record.words) for record in closed.measurements(epochs)]
    return {"loop": loop_records, "bits": bit_records, "events": events, "tbase": tbase_records, "closed": closed}


# ------------------------------------------------------------------------------
# Tracking errors against the sky truth
# ------------------------------------------------------------------------------

def truth_errors(nco_states, sky_model, sat, time_start=0, mix=0):
    """Carrier phase error (cycles, modulo a half cycle because of the data
    sign), carrier frequency error (Hz) and code error (chips) of NCO states
    against a satellite's truth, one row per state.

    A tracking sample is read at its centre, 1.5 slots into its four slots,
    as trk.program_from_truth programs it.
    """
    rows = []
    for state in nco_states:
        slot = state.sample * 4 + 1.5 - time_start
        code_truth = float(sat.code_phase_at(slot))
        code_nco = state.chip + state.code_frac / 2.0**32
        code_error = (code_truth - code_nco + 511.5) % 1023.0 - 511.5
        carrier = float(sat.carrier_cycles_at(slot)) + trk.carrier_offset(sky_model, mix, time_start, slot)
        phase_error = (carrier - state.carr_phase / 2.0**32 + 0.25) % 0.5 - 0.25
        freq_error = float(sat.doppler_at(slot)) - signed(state.carr_freq, 32) * trk.TRACKING_RATE_HZ / 2.0**32
        rows.append((state.sample, phase_error, freq_error, code_error))
    return rows
