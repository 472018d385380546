# ------------------------------------------------------------------------------
# gold.py  C/A Gold code generator and PRN table
# ------------------------------------------------------------------------------

import numpy as np

CODE_LENGTH = 1023
STAGES = 10
ALL_ONES = (1 << STAGES) - 1

# Register states are held in G2_INIT order: bit k is stage 10 - k, so bit 0
# is stage 10 (the output) and bit 9 is stage 1 (the input).
G1_TAP_STAGES = (3, 10)
G2_TAP_STAGES = (2, 3, 6, 8, 9, 10)


def _tap_mask(stages):
    mask = 0
    for stage in stages:
        mask |= 1 << (STAGES - stage)
    return mask


G1_TAP_MASK = _tap_mask(G1_TAP_STAGES)
G2_TAP_MASK = _tap_mask(G2_TAP_STAGES)


# ------------------------------------------------------------------------------
# Register stepping
# ------------------------------------------------------------------------------

def parity(value):
    return bin(value).count("1") & 1


def step_register(state, tap_mask):
    feedback = parity(state & tap_mask)
    return (state >> 1) | (feedback << (STAGES - 1))


def stage(state, number):
    return (state >> (STAGES - number)) & 1


def register_from_stages(bits):
    """bits[s - 1] is stage s."""
    state = 0
    for number, bit in enumerate(bits, start=1):
        state |= (bit & 1) << (STAGES - number)
    return state


def stages_from_register(state):
    return [stage(state, number) for number in range(1, STAGES + 1)]


class GoldGenerator:
    """C/A generator as the hardware runs it, one chip per step."""

    def __init__(self, g2_init, g1_init=ALL_ONES):
        self.g1 = g1_init & ALL_ONES
        self.g2 = g2_init & ALL_ONES

    def chip_bit(self):
        return (self.g1 ^ self.g2) & 1

    def step(self):
        self.g1 = step_register(self.g1, G1_TAP_MASK)
        self.g2 = step_register(self.g2, G2_TAP_MASK)

    def next_bit(self):
        bit = self.chip_bit()
        self.step()
        return bit

    def state(self):
        return self.g1, self.g2


def register_sequence(initial, tap_mask, length=CODE_LENGTH):
    out = np.empty(length, dtype=np.uint8)
    state = initial
    for index in range(length):
        out[index] = state & 1
        state = step_register(state, tap_mask)
    return out


# ------------------------------------------------------------------------------
# Whole codes
# ------------------------------------------------------------------------------

_CODE_CACHE = {}


def ca_bits(g2_init):
    """1023 chip bits (0 or 1) of the code started from G2_INIT."""
    g2_init &= ALL_ONES
    if g2_init not in _CODE_CACHE:
        g1 = register_sequence(ALL_ONES, G1_TAP_MASK)
        g2 = register_sequence(g2_init, G2_TAP_MASK)
        bits = g1 ^ g2
        bits.setflags(write=False)
        _CODE_CACHE[g2_init] = bits
    return _CODE_CACHE[g2_init]


def chip_values(bits):
    """Chip bit 0 is +1 and chip bit 1 is -1."""
    return (1 - 2 * np.asarray(bits, dtype=np.int8)).astype(np.int8)


def ca_code(g2_init):
    return chip_values(ca_bits(g2_init))


# ------------------------------------------------------------------------------
# Jumps over GF(2)
# ------------------------------------------------------------------------------

def _step_matrix(tap_mask):
    columns = []
    for bit in range(STAGES):
        columns.append(step_register(1 << bit, tap_mask))
    return columns


def _apply(columns, state):
    out = 0
    for bit in range(STAGES):
        if (state >> bit) & 1:
            out ^= columns[bit]
    return out


def _compose(outer, inner):
    return [_apply(outer, column) for column in inner]


def jump_register(state, tap_mask, count):
    """State after count single steps, by repeated squaring."""
    count %= CODE_LENGTH
    power = _step_matrix(tap_mask)
    while count:
        if count & 1:
            state = _apply(power, state)
        power = _compose(power, power)
        count >>= 1
    return state


# ------------------------------------------------------------------------------
# PRN assignment
# ------------------------------------------------------------------------------

# G2 delays in chips (IS-GPS-200, Table 3-I)
GPS_G2_DELAY = {
    1: 5,     2: 6,     3: 7,     4: 8,     5: 17,    6: 18,    7: 139,   8: 140,
    9: 141,   10: 251,  11: 252,  12: 254,  13: 255,  14: 256,  15: 257,  16: 258,
    17: 469,  18: 470,  19: 471,  20: 472,  21: 473,  22: 474,  23: 509,  24: 512,
    25: 513,  26: 514,  27: 515,  28: 516,  29: 859,  30: 860,  31: 861,  32: 862,
}

# G2 delays in chips (RTCA DO-229, Appendix A, SBAS PRN code table)
SBAS_G2_DELAY = {
    120: 145,  121: 175,  122: 52,   123: 21,   124: 237,  125: 235,  126: 886,
    127: 657,  128: 634,  129: 762,  130: 355,  131: 1012, 132: 176,  133: 603,
    134: 130,  135: 359,  136: 595,  137: 68,   138: 386,  139: 797,  140: 456,
    141: 499,  142: 883,  143: 307,  144: 127,  145: 211,  146: 121,  147: 118,
    148: 163,  149: 628,  150: 853,  151: 484,  152: 289,  153: 811,  154: 202,
    155: 1021, 156: 463,  157: 568,  158: 904,
}

G2_DELAY = {**GPS_G2_DELAY, **SBAS_G2_DELAY}


def g2_init_from_delay(delay):
    """G2_INIT whose output is the all-ones G2 sequence delayed by delay chips.

    The delayed sequence at chip t is G2(t - delay), which is G2 started
    1023 - delay chips late, so the register is run that far from all ones.
    """
    return jump_register(ALL_ONES, G2_TAP_MASK, CODE_LENGTH - delay % CODE_LENGTH)


def g2_init_by_running(delay):
    state = ALL_ONES
    for _ in range((CODE_LENGTH - delay) % CODE_LENGTH):
        state = step_register(state, G2_TAP_MASK)
    return state


def g2_init(prn):
    if prn not in G2_DELAY:
        raise ValueError(f"no G2 delay for PRN {prn}")
    return g2_init_by_running(G2_DELAY[prn])


def is_sbas(prn):
    return prn in SBAS_G2_DELAY


def code_for_prn(prn):
    return ca_code(g2_init(prn))
