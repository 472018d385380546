# ------------------------------------------------------------------------------
# records.py  Ring record formats
# ------------------------------------------------------------------------------

import dataclasses
import struct

MASK32 = (1 << 32) - 1

DUMP = 0x01
DISC = 0x02
MEAS_HDR = 0x03
MEAS = 0x04
ACQ = 0x05
EVENT = 0x06
BITS = 0x07

TYPE_NAMES = {DUMP: "DUMP", DISC: "DISC", MEAS_HDR: "MEAS_HDR", MEAS: "MEAS", ACQ: "ACQ", EVENT: "EVENT",
              BITS: "BITS"}

EVENT_TIMEMARK = 1
EVENT_CAPTURE = 2
EVENT_SKIPPED = 3
EVENT_LOSS_LOCK = 4
LOST_CODES = (EVENT_TIMEMARK, EVENT_SKIPPED)

# MEAS word 0 flags
MEAS_PHASE_LOCK = 1
MEAS_CODE_LOCK = 2
MEAS_BIT_SYNC = 4

ACQ_DETECTED = 0
ACQ_NOT_DETECTED = 1
ACQ_ABORTED = 2
ACQ_REJECTED = 3

ACC_BITS = 18


@dataclasses.dataclass
class Record:
    words: list

    def __post_init__(self):
        if len(self.words) != 8:
            raise ValueError("a record has eight words")
        self.words = [int(word) & MASK32 for word in self.words]

    @property
    def type(self):
        return self.words[0] & 0xFF

    @property
    def channel(self):
        return (self.words[0] >> 8) & 0x1F

    @property
    def flags(self):
        return (self.words[0] >> 13) & 0x7

    @property
    def generation(self):
        return (self.words[0] >> 16) & 0xFF

    @property
    def seq(self):
        return (self.words[0] >> 24) & 0xFF

    def without_seq(self):
        return [self.words[0] & 0x00FFFFFF] + self.words[1:]

    def to_bytes(self):
        return struct.pack("<8I", *self.words)

    def hex_line(self):
        return " ".join(f"{word:08x}" for word in self.words)

    def name(self):
        return TYPE_NAMES.get(self.type, f"0x{self.type:02x}")


def header(record_type, channel=0, generation=0, flags=0, seq=0):
    return ((record_type & 0xFF) | ((channel & 0x1F) << 8) | ((flags & 0x7) << 13)
            | ((generation & 0xFF) << 16) | ((seq & 0xFF) << 24))


def from_bytes(data):
    return Record(list(struct.unpack("<8I", bytes(data[:32]))))


def from_hex_line(line):
    return Record([int(token, 16) for token in line.split()])


def read_binary(path):
    with open(path, "rb") as handle:
        data = handle.read()
    if len(data) % 32:
        raise ValueError(f"{path} is not a whole number of records")
    return [from_bytes(data[offset:offset + 32]) for offset in range(0, len(data), 32)]


def read_hex(path):
    """One record per line, or eight words in any whitespace layout."""
    with open(path) as handle:
        tokens = [token for line in handle for token in line.split("//")[0].split()]
    if len(tokens) % 8:
        raise ValueError(f"{path} does not hold whole records")
    return [Record([int(token, 16) for token in tokens[offset:offset + 8]]) for offset in range(0, len(tokens), 8)]


def write_binary(path, records):
    with open(path, "wb") as handle:
        for record in records:
            handle.write(record.to_bytes())


def write_hex(path, records):
    with open(path, "w") as handle:
        for record in records:
            handle.write(record.hex_line() + "\n")


# ------------------------------------------------------------------------------
# Tracking records
# ------------------------------------------------------------------------------

def dump_location(dump):
    return (dump.block & 0xFFFF) | ((dump.position & 0x3F) << 16)


def pack_accumulators(values):
    total = 0
    for index, value in enumerate(values):
        total |= (int(value) & ((1 << ACC_BITS) - 1)) << (ACC_BITS * index)
    return [(total >> (32 * word)) & MASK32 for word in range(6)]


def unpack_accumulators(words):
    total = 0
    for index, word in enumerate(words):
        total |= (word & MASK32) << (32 * index)
    out = []
    for index in range(10):
        value = (total >> (ACC_BITS * index)) & ((1 << ACC_BITS) - 1)
        out.append(value - (1 << ACC_BITS) if value >> (ACC_BITS - 1) else value)
    return tuple(out)


def dump_record(dump, seq=0):
    words = [header(DUMP, dump.channel, dump.generation, seq=seq), dump_location(dump)]
    return Record(words + pack_accumulators(dump.acc))


def disc_record(dump, disc, seq=0):
    return Record([
        header(DISC, dump.channel, dump.generation, flags=int(disc.fll_valid), seq=seq),
        dump_location(dump),
        (disc.pll & 0xFFFF) | ((disc.fll & 0xFFFF) << 16),
        disc.dll & 0xFFFF,
        disc.prompt_magnitude & MASK32,
        0,
        0,
        0,
    ])


def meas_hdr_record(latch_time, epoch_count, channel_mask, seq=0):
    return Record([
        header(MEAS_HDR, seq=seq),
        latch_time & MASK32,
        ((latch_time >> 32) & 0xFFFF) | ((epoch_count & 0xFFFF) << 16),
        channel_mask & 0xFFFFFF,
        0,
        0,
        0,
        0,
    ])


def meas_flags(phase_lock, code_lock, bit_sync):
    return (MEAS_PHASE_LOCK if phase_lock else 0) | (MEAS_CODE_LOCK if code_lock else 0) | (
        MEAS_BIT_SYNC if bit_sync else 0)


def meas_record(channel, generation, code_epochs, chip, code_frac, carrier_cycles, carr_phase, carr_freq,
                epoch_count, seq=0, flags=0, cn0=0):
    return Record([
        header(MEAS, channel, generation, flags=flags, seq=seq),
        code_epochs & MASK32,
        chip & 0x3FF,
        code_frac & MASK32,
        carrier_cycles & MASK32,
        carr_phase & MASK32,
        carr_freq & MASK32,
        (epoch_count & 0xFFFF) | ((cn0 & 0xFFFF) << 16),
    ])


def decode_dump(record):
    return {
        "channel": record.channel,
        "generation": record.generation,
        "block": record.words[1] & 0xFFFF,
        "position": (record.words[1] >> 16) & 0x3F,
        "acc": unpack_accumulators(record.words[2:8]),
    }


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def decode_disc(record):
    return {
        "channel": record.channel,
        "generation": record.generation,
        "fll_valid": bool(record.flags & 1),
        "block": record.words[1] & 0xFFFF,
        "position": (record.words[1] >> 16) & 0x3F,
        "pll": signed16(record.words[2]),
        "fll": signed16(record.words[2] >> 16),
        "dll": signed16(record.words[3]),
        "prompt_magnitude": record.words[4],
    }


def decode_meas(record):
    cycles = record.words[4]
    return {
        "channel": record.channel,
        "generation": record.generation,
        "code_epochs": record.words[1],
        "chip": record.words[2] & 0x3FF,
        "code_frac": record.words[3],
        "carrier_cycles": cycles - (1 << 32) if cycles >> 31 else cycles,
        "carr_phase": record.words[5],
        "carr_freq": record.words[6],
        "epoch_count": record.words[7] & 0xFFFF,
        "phase_lock": bool(record.flags & MEAS_PHASE_LOCK),
        "code_lock": bool(record.flags & MEAS_CODE_LOCK),
        "bit_sync": bool(record.flags & MEAS_BIT_SYNC),
        "cn0": record.words[7] >> 16,
    }


def decode_meas_hdr(record):
    return {
        "latch_time": record.words[1] | ((record.words[2] & 0xFFFF) << 32),
        "epoch_count": (record.words[2] >> 16) & 0xFFFF,
        "channels": record.words[3] & 0xFFFFFF,
    }


# ------------------------------------------------------------------------------
# Acquisition and event records
# ------------------------------------------------------------------------------

def acq_record(status, tag, code_phase, bin_index, segments, step, snapshot, cycles, energies, seq=0, factor=0):
    energies = list(energies) + [0] * (5 - len(energies))
    return Record([
        header(ACQ, 0, tag, flags=status, seq=seq),
        (code_phase & 0x7FF) | ((bin_index & 0xFF) << 11) | ((segments & 0xFF) << 19) | ((step & 0x3) << 27)
        | ((factor & 0x7) << 29),
        (snapshot & 0xFF) | (min(cycles, (1 << 24) - 1) << 8),
    ] + [energy & MASK32 for energy in energies[:5]])


def decode_acq(record):
    word = record.words[1]
    return {
        "status": record.flags,
        "tag": record.generation,
        "code_phase": word & 0x7FF,
        "bin": (word >> 11) & 0xFF,
        "segments": (word >> 19) & 0xFF,
        "step": (word >> 27) & 0x3,
        "factor": (word >> 29) & 0x7,
        "snapshot": record.words[2] & 0xFF,
        "cycles": record.words[2] >> 8,
        "energies": list(record.words[3:8]),
    }


def event_record(code, time, phase=0, value=0, seq=0, lost_count=0):
    """EVENT record other than LOSS_LOCK. Only TIMEMARK and SKIPPED carry
    lost_count, the timemarks lost since the unit's previous EVENT record."""
    if lost_count and code not in LOST_CODES:
        raise ValueError(f"event code {code} carries no lost timemarks")
    return Record([
        header(EVENT, seq=seq),
        (code & 0xFF) | (int(lost_count > 0) << 8) | (min(lost_count, 255) << 16),
        time & MASK32,
        ((time >> 32) & 0xFFFF) | ((phase & 0x7) << 16),
        value & 0xFF,
        0,
        0,
        0,
    ])


def loss_lock_record(channel, generation, time, cn0, cn0_valid, phase_lock, reacq, seq=0):
    return Record([
        header(EVENT, channel, generation, seq=seq),
        EVENT_LOSS_LOCK,
        time & MASK32,
        (time >> 32) & 0xFFFF,
        (cn0 & 0xFFFF) | (int(bool(cn0_valid)) << 16) | (int(bool(phase_lock)) << 17) | (int(bool(reacq)) << 18),
        0,
        0,
        0,
    ])


def decode_event(record):
    out = {
        "code": record.words[1] & 0xFF,
        "time": record.words[2] | ((record.words[3] & 0xFFFF) << 32),
        "phase": (record.words[3] >> 16) & 0x7,
        "value": record.words[4] & 0xFF,
    }
    if out["code"] in LOST_CODES:
        out.update(lost=bool(record.words[1] >> 8 & 1), lost_count=(record.words[1] >> 16) & 0xFF)
    if out["code"] == EVENT_LOSS_LOCK:
        out.update(channel=record.channel, generation=record.generation, cn0=record.words[4] & 0xFFFF,
                   cn0_valid=bool(record.words[4] >> 16 & 1), phase_lock=bool(record.words[4] >> 17 & 1),
                   reacq=bool(record.words[4] >> 18 & 1))
    return out


# ------------------------------------------------------------------------------
# Bit records
# ------------------------------------------------------------------------------

BITS_PER_RECORD = 32


def bits_record(channel, generation, sbas, first_bit, time, bits, seq=0, count=BITS_PER_RECORD):
    """BITS record of count bits, 32 except in a partial record of sleep
    entry, whose bits beyond the count are 0."""
    return Record([
        header(BITS, channel, generation, flags=int(bool(sbas)), seq=seq),
        first_bit & MASK32,
        time & MASK32,
        (time >> 32) & 0xFFFF,
        bits & MASK32 & ((1 << count) - 1),
        count & 0x3F,
        0,
        0,
    ])


def decode_bits(record):
    return {
        "channel": record.channel,
        "generation": record.generation,
        "sbas": bool(record.flags & 1),
        "first_bit": record.words[1],
        "time": record.words[2] | ((record.words[3] & 0xFFFF) << 32),
        "bits": record.words[4],
        "count": record.words[5] & 0x3F,
    }


DECODERS = {
    DUMP: decode_dump,
    DISC: decode_disc,
    MEAS_HDR: decode_meas_hdr,
    MEAS: decode_meas,
    ACQ: decode_acq,
    EVENT: decode_event,
    BITS: decode_bits,
}


def decode(record):
    return DECODERS[record.type](record) if record.type in DECODERS else {}
