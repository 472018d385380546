# ------------------------------------------------------------------------------
# sky.py  Sky generation with known truth
# ------------------------------------------------------------------------------

import dataclasses
import hashlib
import json
import math
import os
import time

import numpy as np

from . import gold
from . import samples

# ------------------------------------------------------------------------------
# Constants
# ------------------------------------------------------------------------------

SLOT_RATE_HZ = 16.368e6
CHIP_RATE_HZ = 1.023e6
L1_HZ = 1575.42e6
SLOTS_PER_CHIP = 16
CYCLES_PER_CHIP = 1540
SLOTS_PER_CODE = SLOTS_PER_CHIP * gold.CODE_LENGTH
SLOTS_PER_MS = SLOTS_PER_CODE
IF_HZ = SLOT_RATE_HZ / 4

NAV_PERIOD_EPOCHS = {"gps": 20, "sbas": 2, "none": 1}

CHUNK_SLOTS = 1 << 18


def tune_allocator():
    """Keep freed chunk buffers in the heap.

    glibc returns large blocks to the system on free, and faulting them in
    again doubles the time per chunk, so its mmap and trim thresholds are
    raised where that library is present.
    """
    try:
        import ctypes
        libc = ctypes.CDLL("libc.so.6")
        libc.mallopt(-1, 1 << 30)
        libc.mallopt(-3, 1 << 30)
    except (OSError, AttributeError):
        pass


def seed_from_name(name):
    digest = hashlib.sha256(name.encode("utf-8")).digest()
    return int.from_bytes(digest[:8], "little")


def generator(name, *path):
    """NumPy Generator for a named seed and a sub-stream path."""
    words = [seed_from_name(name)] + [int(value) for value in path]
    return np.random.default_rng(np.random.SeedSequence(words))


# ------------------------------------------------------------------------------
# Sky description
# ------------------------------------------------------------------------------

@dataclasses.dataclass
class Satellite:
    prn: int
    code_phase: float
    doppler: float
    doppler_rate: float = 0.0
    cn0: float = 45.0
    nav: str = "gps"
    carrier_phase: float = 0.0
    symbol_offset: int = 0
    symbols: list = None
    g2_init: int = None
    stop_slot: int = None

    def __post_init__(self):
        if self.g2_init is None:
            self.g2_init = gold.g2_init(self.prn)
        if self.nav not in NAV_PERIOD_EPOCHS:
            raise ValueError(f"unknown navigation kind {self.nav}")
        if not 0.0 <= self.code_phase < gold.CODE_LENGTH:
            raise ValueError("code phase must be in [0, 1023)")

    @property
    def nav_period(self):
        return NAV_PERIOD_EPOCHS[self.nav]

    def doppler_cycles(self, slot):
        """Carrier cycles from Doppler alone, from slot 0, closed form."""
        n = np.asarray(slot, dtype=np.float64)
        return (self.doppler / SLOT_RATE_HZ) * n + (0.5 * self.doppler_rate / SLOT_RATE_HZ**2) * n * n

    def code_position(self, slot):
        """Whole chips since code start (int64) and chip fraction at slot."""
        slot = np.asarray(slot, dtype=np.int64)
        whole = slot >> 4
        partial = self.code_phase + (slot & 15) / SLOTS_PER_CHIP + self.doppler_cycles(slot) / CYCLES_PER_CHIP
        floor = np.floor(partial)
        return whole + floor.astype(np.int64), partial - floor

    def code_phase_at(self, slot):
        chips, fraction = self.code_position(slot)
        return (chips % gold.CODE_LENGTH) + fraction

    def code_epoch_at(self, slot):
        chips, _ = self.code_position(slot)
        return chips // gold.CODE_LENGTH

    def carrier_cycles_at(self, slot):
        """Carrier phase in cycles without the IF term."""
        return self.carrier_phase + self.doppler_cycles(slot)

    def doppler_at(self, slot):
        return self.doppler + self.doppler_rate * np.asarray(slot, dtype=np.float64) / SLOT_RATE_HZ

    def symbol_index(self, epoch):
        return (np.asarray(epoch) + self.symbol_offset) // self.nav_period

    def amplitude(self, noise_sigma):
        # Complex noise of variance 2 sigma^2 over the slot rate gives N0.
        return math.sqrt(10.0 ** (self.cn0 / 10.0) * 2.0 * noise_sigma**2 / SLOT_RATE_HZ)


@dataclasses.dataclass
class Pulse:
    start: int
    length: int
    amplitude: float = 10.0
    frequency: float = 0.0
    phase: float = 0.0


@dataclasses.dataclass
class Gap:
    start: int
    length: int


@dataclasses.dataclass
class Sky:
    seed: str
    slots: int
    satellites: list
    if_hz: float = 0.0
    bits: int = 2
    threshold_sigma: float = 1.0
    noise_sigma: float = 1.0
    noise: bool = True
    pulses: list = dataclasses.field(default_factory=list)
    gaps: list = dataclasses.field(default_factory=list)
    preset: str = ""

    def __post_init__(self):
        if self.if_hz not in (0.0, IF_HZ, -IF_HZ):
            raise ValueError("IF must be 0 or +-4.092 MHz")
        if self.bits not in (1, 2):
            raise ValueError("quantization must be 1 or 2 bits")
        self.fill_symbols()

    @property
    def if_quarters(self):
        return int(round(4 * self.if_hz / SLOT_RATE_HZ))

    def fill_symbols(self):
        """Draw navigation symbols to cover the whole run, per satellite."""
        for index, sat in enumerate(self.satellites):
            if sat.symbols is not None:
                continue
            if sat.nav == "none":
                sat.symbols = []
                continue
            last_epoch = int(sat.code_epoch_at(max(self.slots - 1, 0)))
            count = int(sat.symbol_index(last_epoch)) + 2
            rng = generator(self.seed, 1, index, sat.prn)
            sat.symbols = [int(bit) for bit in rng.integers(0, 2, size=count)]

    @property
    def threshold(self):
        return self.threshold_sigma * self.noise_sigma


# ------------------------------------------------------------------------------
# Rendering
# ------------------------------------------------------------------------------

ROW = 1024


def carrier_phasor(sky, sat, start, count):
    """exp(j 2 pi phase) over a slot range, from the closed-form phase.

    The range is cut into rows of 1024 slots, and each phasor is the product
    of a row term, a column term and the Doppler-rate cross term. Row terms
    come from the closed form at the row start, so no error builds up across
    chunks. Powers of the cross term are formed by a running product down the
    rows, whose rounding stays near 1e-14 over a chunk.
    """
    rows = -(-count // ROW)
    quad = 0.5 * sat.doppler_rate / SLOT_RATE_HZ**2
    slope = sat.doppler / SLOT_RATE_HZ + 2.0 * quad * start

    row_slot = start + ROW * np.arange(rows, dtype=np.int64)
    row_phase = sat.carrier_cycles_at(row_slot)
    row_phase -= np.floor(row_phase)
    row_term = np.exp(2j * np.pi * row_phase)

    column = np.arange(ROW, dtype=np.float64)
    column_phase = slope * column + quad * column * column
    column_phase += (sky.if_quarters * ((start + np.arange(ROW)) & 3)) / 4.0
    column_phase -= np.floor(column_phase)
    column_term = np.exp(2j * np.pi * column_phase)

    phasor = np.empty((rows, ROW), dtype=np.complex128)
    if quad != 0.0 and rows > 1:
        phasor[0] = 1.0
        phasor[1:] = np.exp(2j * np.pi * (2.0 * quad * ROW) * column)
        np.cumprod(phasor, axis=0, out=phasor)
        phasor *= column_term[None, :]
    else:
        phasor[:] = column_term[None, :]
    phasor *= row_term[:, None]
    return phasor.reshape(-1)[:count]


def code_chips(sat, start, count):
    """Whole chips since code start for each slot of a range."""
    quad = 0.5 * sat.doppler_rate / SLOT_RATE_HZ**2
    slope = sat.doppler / SLOT_RATE_HZ + 2.0 * quad * start
    base = start >> 4
    offset = (start & 15) / SLOTS_PER_CHIP
    partial0 = sat.code_phase + offset + float(sat.doppler_cycles(start)) / CYCLES_PER_CHIP

    k = np.arange(count, dtype=np.float64)
    partial = k * (1.0 / SLOTS_PER_CHIP + slope / CYCLES_PER_CHIP)
    if quad != 0.0:
        partial += (quad / CYCLES_PER_CHIP) * k * k
    partial += partial0
    return base + np.floor(partial).astype(np.int64)


def satellite_signal(sky, sat, start, count):
    """Complex signal of one satellite over slots start .. start + count - 1."""
    chips = code_chips(sat, start, count)
    code = gold.ca_code(sat.g2_init).astype(np.float64) * sat.amplitude(sky.noise_sigma)
    if sat.nav == "none":
        value = code[chips % gold.CODE_LENGTH]
    else:
        # Code and symbol sign share one table over a symbol period.
        period = sat.nav_period
        first_symbol = int(sat.symbol_index(chips[0] // gold.CODE_LENGTH))
        last_symbol = int(sat.symbol_index(chips[-1] // gold.CODE_LENGTH))
        signs = 1.0 - 2.0 * np.asarray(sat.symbols[first_symbol:last_symbol + 1], dtype=np.float64)
        span = period * gold.CODE_LENGTH
        table = (signs[:, None] * np.tile(code, period)[None, :]).reshape(-1)
        index = chips + sat.symbol_offset * gold.CODE_LENGTH - first_symbol * span
        value = table[index]
    phasor = carrier_phasor(sky, sat, start, count)
    phasor *= value

    # Signal ends
    if sat.stop_slot is not None and sat.stop_slot < start + count:
        phasor[max(sat.stop_slot - start, 0):] = 0.0
    return phasor


def pulse_signal(sky, start, count):
    out = np.zeros(count, dtype=np.complex128)
    for pulse in sky.pulses:
        first = max(pulse.start, start)
        last = min(pulse.start + pulse.length, start + count)
        if first >= last:
            continue
        slot = np.arange(first, last, dtype=np.int64)
        cycles = pulse.phase + pulse.frequency / SLOT_RATE_HZ * (slot - pulse.start)
        out[first - start:last - start] += pulse.amplitude * sky.noise_sigma * np.exp(2j * np.pi * cycles)
    return out


def noise_signal(sky, chunk):
    rng = generator(sky.seed, 2, chunk)
    draw = np.empty(2 * CHUNK_SLOTS, dtype=np.float64)
    rng.standard_normal(out=draw)
    draw *= sky.noise_sigma
    return draw.view(np.complex128)


def analog(sky, start, count):
    """Unquantized front-end output over a slot range."""
    out = np.zeros(count, dtype=np.complex128)
    for sat in sky.satellites:
        out += satellite_signal(sky, sat, start, count)
    if sky.pulses:
        out += pulse_signal(sky, start, count)

    if sky.noise:
        first_chunk = start // CHUNK_SLOTS
        last_chunk = (start + count - 1) // CHUNK_SLOTS
        for chunk in range(first_chunk, last_chunk + 1):
            base = chunk * CHUNK_SLOTS
            first = max(base, start)
            last = min(base + CHUNK_SLOTS, start + count)
            noise = noise_signal(sky, chunk)
            out[first - start:last - start] += noise[first - base:last - base]
    return out


def valid_mask(sky, start, count):
    valid = np.ones(count, dtype=np.uint8)
    for gap in sky.gaps:
        first = max(gap.start, start)
        last = min(gap.start + gap.length, start + count)
        if first < last:
            valid[first - start:last - start] = 0
    return valid


def quantize(sky, x, valid):
    """Sign and magnitude bits per component. A gap keeps its data bits."""
    real = x.real
    imag = x.imag
    if sky.bits == 2:
        i_mag = np.abs(real) >= sky.threshold
        q_mag = np.abs(imag) >= sky.threshold
    else:
        i_mag = np.zeros(x.size, dtype=bool)
        q_mag = np.zeros(x.size, dtype=bool)
    return samples.pack_bits(real < 0, i_mag, imag < 0, q_mag, valid)


def render(sky, start, count):
    return quantize(sky, analog(sky, start, count), valid_mask(sky, start, count))


def iter_chunks(sky, start=0, count=None):
    count = sky.slots - start if count is None else count
    position = start
    while position < start + count:
        size = min(CHUNK_SLOTS - position % CHUNK_SLOTS, start + count - position)
        yield position, render(sky, position, size)
        position += size


def all_slots(sky):
    out = np.empty(sky.slots, dtype=np.uint8)
    for position, chunk in iter_chunks(sky):
        out[position:position + chunk.size] = chunk
    return out


# ------------------------------------------------------------------------------
# Truth
# ------------------------------------------------------------------------------

def truth(sky, step_slots=SLOTS_PER_MS):
    table_slots = np.arange(0, sky.slots, step_slots, dtype=np.int64)
    sats = []
    for sat in sky.satellites:
        entry = dataclasses.asdict(sat)
        entry["g2_delay"] = gold.G2_DELAY.get(sat.prn)
        entry["amplitude"] = sat.amplitude(sky.noise_sigma)
        entry["nav_period_epochs"] = sat.nav_period
        entry["table"] = {
            "slot": table_slots.tolist(),
            "code_phase": [float(v) for v in sat.code_phase_at(table_slots)],
            "code_epoch": [int(v) for v in sat.code_epoch_at(table_slots)],
            "carrier_cycles": [float(v) for v in sat.carrier_cycles_at(table_slots)],
            "doppler": [float(v) for v in sat.doppler_at(table_slots)],
        }
        sats.append(entry)

    return {
        "seed": sky.seed,
        "seed_value": seed_from_name(sky.seed),
        "preset": sky.preset,
        "slot_rate_hz": SLOT_RATE_HZ,
        "slots": sky.slots,
        "if_hz": sky.if_hz,
        "bits": sky.bits,
        "threshold_sigma": sky.threshold_sigma,
        "noise_sigma": sky.noise_sigma,
        "noise": sky.noise,
        "pulses": [dataclasses.asdict(pulse) for pulse in sky.pulses],
        "gaps": [dataclasses.asdict(gap) for gap in sky.gaps],
        "satellites": sats,
    }


def from_truth(record):
    """Rebuild a Sky from its truth file, for tests that reread it."""
    sats = []
    for entry in record["satellites"]:
        fields = {field.name: entry[field.name] for field in dataclasses.fields(Satellite) if field.name in entry}
        sats.append(Satellite(**fields))
    return Sky(
        seed=record["seed"],
        slots=record["slots"],
        satellites=sats,
        if_hz=record["if_hz"],
        bits=record["bits"],
        threshold_sigma=record["threshold_sigma"],
        noise_sigma=record["noise_sigma"],
        noise=record["noise"],
        pulses=[Pulse(**pulse) for pulse in record["pulses"]],
        gaps=[Gap(**gap) for gap in record["gaps"]],
        preset=record.get("preset", ""),
    )


def write(sky, out_dir, stem="sky"):
    os.makedirs(out_dir, exist_ok=True)
    sample_path = os.path.join(out_dir, stem + ".bin")
    truth_path = os.path.join(out_dir, stem + ".json")
    started = time.monotonic()
    with samples.Writer(sample_path) as writer:
        for _, chunk in iter_chunks(sky):
            writer.append(chunk)
    with open(truth_path, "w") as handle:
        json.dump(truth(sky), handle, indent=1)
    return sample_path, truth_path, time.monotonic() - started


def load_truth(path):
    with open(path) as handle:
        return from_truth(json.load(handle))


# ------------------------------------------------------------------------------
# Presets
# ------------------------------------------------------------------------------

def _random_satellite(rng, prn, cn0, nav="gps", max_doppler=4500.0, max_rate=0.5):
    period = NAV_PERIOD_EPOCHS[nav]
    return Satellite(
        prn=prn,
        code_phase=float(rng.uniform(0.0, gold.CODE_LENGTH)),
        doppler=float(rng.uniform(-max_doppler, max_doppler)),
        doppler_rate=float(rng.uniform(-max_rate, max_rate)),
        cn0=float(cn0),
        nav=nav,
        carrier_phase=float(rng.uniform(0.0, 1.0)),
        symbol_offset=int(rng.integers(0, period)),
    )


def _gps_prns(rng, count):
    return [int(prn) for prn in rng.choice(np.arange(1, 33), size=count, replace=False)]


def preset_four_sats(seed, slots, rng):
    prns = _gps_prns(rng, 4)
    cn0 = [48.0, 45.0, 42.0, 39.0]
    return dict(satellites=[_random_satellite(rng, prn, c) for prn, c in zip(prns, cn0)])


def preset_single_strong(seed, slots, rng):
    prn = _gps_prns(rng, 1)[0]
    return dict(satellites=[_random_satellite(rng, prn, 52.0)])


def preset_blank_pulses(seed, slots, rng):
    prns = _gps_prns(rng, 2)
    sats = [_random_satellite(rng, prn, 46.0) for prn in prns]
    pulses = []
    start = int(rng.integers(1000, 4000))
    while start < slots:
        length = int(rng.integers(64, 400))
        pulses.append(Pulse(
            start=start,
            length=length,
            amplitude=float(rng.uniform(6.0, 12.0)),
            frequency=float(rng.uniform(-2.0e6, 2.0e6)),
            phase=float(rng.uniform(0.0, 1.0)),
        ))
        start += length + int(rng.integers(4000, 20000))
    return dict(satellites=sats, pulses=pulses)


def preset_gaps(seed, slots, rng):
    prns = _gps_prns(rng, 2)
    sats = [_random_satellite(rng, prn, 46.0) for prn in prns]
    gaps = []
    start = int(rng.integers(2000, 8000))
    while start < slots:
        length = int(rng.integers(1, 200))
        gaps.append(Gap(start=start, length=length))
        start += length + int(rng.integers(10000, 60000))
    return dict(satellites=sats, gaps=gaps)


def preset_sbas(seed, slots, rng):
    gps = _gps_prns(rng, 1)[0]
    sbas = int(rng.choice(sorted(gold.SBAS_G2_DELAY)))
    return dict(satellites=[
        _random_satellite(rng, gps, 46.0),
        _random_satellite(rng, sbas, 45.0, nav="sbas", max_doppler=200.0, max_rate=0.01),
    ])


def preset_noise_only(seed, slots, rng):
    return dict(satellites=[])


def preset_clean_one(seed, slots, rng):
    prn = _gps_prns(rng, 1)[0]
    sat = _random_satellite(rng, prn, 60.0, nav="none")
    return dict(satellites=[sat], noise=False)


PRESETS = {
    "four_sats": preset_four_sats,
    "single_strong": preset_single_strong,
    "blank_pulses": preset_blank_pulses,
    "gaps": preset_gaps,
    "sbas": preset_sbas,
    "noise_only": preset_noise_only,
    "clean_one": preset_clean_one,
}


def make_preset(name, seed, slots, if_hz=0.0, bits=2, threshold_sigma=1.0):
    if name not in PRESETS:
        raise ValueError(f"unknown preset {name}, known: {', '.join(sorted(PRESETS))}")
    rng = generator(seed, 0)
    parts = PRESETS[name](seed, slots, rng)
    return Sky(
        seed=seed,
        slots=slots,
        if_hz=if_hz,
        bits=bits,
        threshold_sigma=threshold_sigma,
        preset=name,
        **parts,
    )
