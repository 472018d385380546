# ------------------------------------------------------------------------------
# loop.py  Fixed-point discriminators and the floating-point host loop
# ------------------------------------------------------------------------------

import dataclasses
import math

from . import trk

CORDIC_ANGLES = (8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1)
CORDIC_BITS = 24
INPUT_LIMIT = 1 << 19
HALF_TURN = 0x8000


def signed(value, bits):
    return trk.signed(value, bits)


# ------------------------------------------------------------------------------
# CORDIC
# ------------------------------------------------------------------------------

def cordic(x, y, z=0, four_quadrant=True):
    """Vectoring CORDIC. Returns (angle, magnitude), the angle in 2^-16 cycle."""
    if not (-INPUT_LIMIT <= x < INPUT_LIMIT and -INPUT_LIMIT <= y < INPUT_LIMIT):
        raise ValueError("CORDIC input wider than 20 bits")
    if x < 0:
        x, y = -x, -y
        if four_quadrant:
            z += HALF_TURN
    x = signed(x << 2, CORDIC_BITS)
    y = signed(y << 2, CORDIC_BITS)
    for step, angle in enumerate(CORDIC_ANGLES):
        x_shift = x >> step
        y_shift = y >> step
        if y >= 0:
            x, y, z = x + y_shift, y - x_shift, z + angle
        else:
            x, y, z = x - y_shift, y + x_shift, z - angle
        x = signed(x, CORDIC_BITS)
        y = signed(y, CORDIC_BITS)
    return signed(z, 16), x >> 2


def fit_shift(first, second):
    """Smallest arithmetic right shift that brings both into 20 bits."""
    shift = 0
    while not (-INPUT_LIMIT <= first >> shift < INPUT_LIMIT and -INPUT_LIMIT <= second >> shift < INPUT_LIMIT):
        shift += 1
    return shift


# ------------------------------------------------------------------------------
# Discriminators
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class Disc:
    pll: int
    fll: int
    fll_valid: bool
    dll: int
    prompt_magnitude: int


def discriminate(dump, previous=None):
    """Discriminators of a dump. previous is the channel's preceding dump."""
    p_i, p_q = dump.value("p_i"), dump.value("p_q")
    pll, prompt_magnitude = cordic(p_i, p_q, 0, four_quadrant=False)

    fll = 0
    fll_valid = previous is not None and previous.generation == dump.generation
    if fll_valid:
        i_1, q_1 = previous.value("p_i"), previous.value("p_q")
        cross = i_1 * p_q - q_1 * p_i
        dot = i_1 * p_i + q_1 * p_q
        shift = fit_shift(cross, dot)
        fll, _ = cordic(dot >> shift, cross >> shift, 0, four_quadrant=False)

    _, early = cordic(dump.value("e_i"), dump.value("e_q"))
    _, late = cordic(dump.value("l_i"), dump.value("l_q"))
    total = early + late
    if total == 0:
        dll = 0
    else:
        difference = early - late
        quotient = (abs(difference) << 15) // total
        dll = -quotient if difference < 0 else min(quotient, 0x7FFF)
    return Disc(pll=pll, fll=fll, fll_valid=fll_valid, dll=dll, prompt_magnitude=prompt_magnitude)


def discriminate_all(dumps):
    """Discriminators for every dump, in each channel's dump order."""
    previous = {}
    out = []
    for dump in sorted(dumps, key=lambda item: (item.channel, item.sample)):
        out.append((dump, discriminate(dump, previous.get(dump.channel))))
        previous[dump.channel] = dump
    out.sort(key=lambda pair: (pair[0].sample, pair[0].channel))
    return out


# ------------------------------------------------------------------------------
# Floating-point host loop
# ------------------------------------------------------------------------------
#
# The host-firmware model of the testbench repeats update() operation for
# operation in IEEE double, so both produce the same F and V words.

TRACKING_RATE_HZ = 4.092e6
CHIP_RATE_HZ = 1.023e6
CARRIER_PER_CHIP = 1540.0
WORD_PER_HZ = 4294967296.0 / TRACKING_RATE_HZ


@dataclasses.dataclass
class LoopConstants:
    period_s: float = 1.0e-3
    pll_bandwidth_hz: float = 15.0
    fll_bandwidth_hz: float = 10.0
    dll_bandwidth_hz: float = 1.0
    pll_damping: float = 1.414
    fll_hold_dumps: int = 100
    early_spacing_chips: float = 0.5


@dataclasses.dataclass
class LoopState:
    carrier_hz: float
    chip_rate_hz: float
    velocity_hz: float
    dumps: int = 0


def new_state(carrier_hz, chip_rate_hz=None):
    if chip_rate_hz is None:
        chip_rate_hz = CHIP_RATE_HZ + carrier_hz / CARRIER_PER_CHIP
    return LoopState(carrier_hz=carrier_hz, chip_rate_hz=chip_rate_hz, velocity_hz=carrier_hz)


def word(frequency_hz):
    """NCO word, floor(f x 2^32 / 4.092 MHz + 0.5), modulo 2^32."""
    return int(math.floor(frequency_hz * WORD_PER_HZ + 0.5)) & trk.MASK32


def update(state, disc, constants=LoopConstants()):
    """One loop step from one DISC. Returns the new (F, V) words.

    The PLL is second order with a first-order FLL into its integrator, and
    the FLL is used for the first fll_hold_dumps dumps after the start. The
    DLL is first order and carrier aided.
    """
    period = constants.period_s
    pll_natural = constants.pll_bandwidth_hz / 0.53
    fll_gain = 4.0 * constants.fll_bandwidth_hz
    dll_gain = 4.0 * constants.dll_bandwidth_hz

    phase_error = disc.pll / 65536.0
    frequency_error = 0.0
    if disc.fll_valid and state.dumps < constants.fll_hold_dumps:
        frequency_error = disc.fll / 65536.0 / period
    spacing = 2.0 * constants.early_spacing_chips
    code_error = disc.dll / 32768.0 * (2.0 - spacing) / 2.0

    state.velocity_hz = state.velocity_hz + period * (pll_natural * pll_natural * phase_error
                                                      + fll_gain * frequency_error)
    state.carrier_hz = state.velocity_hz + constants.pll_damping * pll_natural * phase_error
    state.chip_rate_hz = CHIP_RATE_HZ + state.carrier_hz / CARRIER_PER_CHIP + dll_gain * code_error
    state.dumps = state.dumps + 1
    return word(state.carrier_hz), word(state.chip_rate_hz)


class HostLoop:
    """Closes one channel's loop through RATE commits.

    latency gives the commit block for a dump, either a fixed block count
    after the dump's block or a list of blocks taken from a testbench log,
    one per update in order.
    """

    def __init__(self, channel, carrier_hz, latency=2, constants=LoopConstants(), chip_rate_hz=None):
        self.channel = channel
        self.state = new_state(carrier_hz, chip_rate_hz)
        self.latency = latency
        self.constants = constants
        self.previous = None
        self.history = []

    def __call__(self, dump):
        disc = discriminate(dump, self.previous)
        self.previous = dump
        if not dump.host_loop:
            return []
        carr_freq, code_rate = update(self.state, disc, self.constants)
        if isinstance(self.latency, int):
            block = dump.block + self.latency
        else:
            if len(self.history) >= len(self.latency):
                return []
            block = self.latency[len(self.history)]
        commit = trk.Commit(block=block, channel=self.channel, kind=trk.RATE, carr_freq=carr_freq, code_rate=code_rate)
        self.history.append((dump, disc, commit))
        return [commit]
