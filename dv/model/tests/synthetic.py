# ------------------------------------------------------------------------------
# synthetic.py  Correlator dumps of one channel from closed-form signal
# ------------------------------------------------------------------------------

import math

import numpy as np

from mnm_model import hwloop, trk

SAMPLE_RATE_HZ = 4.092e6
WORD_PER_HZ = 2.0**32 / SAMPLE_RATE_HZ
CHIPS = 1023
OFFSETS_CHIPS = (0.0, 0.5, -0.5, 1.0, -1.0)


def triangle(x):
    return np.maximum(0.0, 1.0 - np.abs(x))


class SyntheticChannel:
    """A channel whose dumps are the exact correlations of a carrier and a
    code with the NCO, plus Gaussian noise, sample by sample.

    The truth has a carrier frequency, a frequency rate and a code phase
    that follows the carrier (1540 cycles per chip). The NCO starts from
    the programmed words, and an update is applied UPDATE_DELAY_BLOCKS
    blocks after the epoch of the dump that made it, as in the engines.
    """

    def __init__(self, seed, cn0_db, doppler_hz, carr_freq_word, code_rate_word, code_error_chips=0.0,
                 phase_cycles=0.0, rate_hz_per_s=0.0, noise_sigma=500.0, bits=None, bit_period=20, channel=0,
                 host_loop=False, sbas=False):
        self.rng = np.random.default_rng(seed)
        self.cn0_db = cn0_db
        self.doppler = doppler_hz
        self.rate = rate_hz_per_s
        self.phase0 = phase_cycles
        self.code0 = code_error_chips
        self.noise = noise_sigma
        self.bits = bits
        self.bit_period = bit_period
        self.channel = channel
        self.host_loop = host_loop
        self.sbas = sbas
        self.carr_freq = carr_freq_word & trk.MASK32
        self.code_rate = code_rate_word & trk.MASK32
        self.nco_phase = 0.0
        self.nco_code = 0.0
        self.sample = 0
        self.pending = []
        self.dumps = 0
        self.signal_on = True

    def true_phase(self, n):
        t = n / SAMPLE_RATE_HZ
        return self.phase0 + self.doppler * t + 0.5 * self.rate * t * t

    def true_code(self, n):
        t = n / SAMPLE_RATE_HZ
        cycles = self.doppler * t + 0.5 * self.rate * t * t
        return self.code0 + 1.023e6 * t + cycles / 1540.0

    def apply(self, update):
        self.pending.append((update["target_block"] * trk.BLOCK, update["carr_freq"], update["code_rate"]))

    def next_dump(self):
        """Advance one NCO code period and return the loop input dict."""
        start = self.sample
        freq = trk.signed(self.carr_freq, 32) / 2.0**32
        chips = self.code_rate / 2.0**32
        phase = []
        code = []
        position = 0
        nco_phase, nco_code = self.nco_phase, self.nco_code
        while True:
            limit = self.pending[0][0] - start - position if self.pending else None
            remaining = math.ceil((CHIPS - nco_code) / chips)
            count = remaining if limit is None else min(remaining, limit)
            k = np.arange(count)
            phase.append(nco_phase + freq * k)
            code.append(nco_code + chips * k)
            nco_phase += freq * count
            nco_code += chips * count
            position += count
            if count == remaining:
                break
            _, carr_freq, code_rate = self.pending.pop(0)
            self.carr_freq, self.code_rate = carr_freq, code_rate
            freq = trk.signed(carr_freq, 32) / 2.0**32
            chips = code_rate / 2.0**32
        nco_code -= CHIPS
        phase = np.concatenate(phase)
        code = np.concatenate(code)
        n = start + np.arange(position)
        self.sample = start + position
        self.nco_phase, self.nco_code = nco_phase, nco_code

        residual = np.exp(2j * math.pi * (self.true_phase(n) - phase))
        error = (self.true_code(n) - code + CHIPS / 2) % CHIPS - CHIPS / 2
        amplitude = math.sqrt(10.0 ** (self.cn0_db / 10.0) * 1e-3 * 2.0 * self.noise**2) / 4092.0
        if not self.signal_on:
            amplitude = 0.0
        if self.bits is not None:
            amplitude *= 1 - 2 * self.bits[(self.dumps // self.bit_period) % len(self.bits)]
        values = []
        for offset in OFFSETS_CHIPS:
            total = amplitude * np.sum(residual * triangle(error - offset))
            total += self.rng.normal(0.0, self.noise) + 1j * self.rng.normal(0.0, self.noise)
            values += [int(round(total.real)), int(round(total.imag))]
        acc = trk.wrap_acc(values)
        block, pos = divmod(self.sample, trk.BLOCK)
        dump = {
            "channel": self.channel, "generation": 1, "block": block, "position": pos,
            "host_loop": self.host_loop, "sbas": self.sbas, "reacq_enable": False,
            "carr_freq": self.carr_freq, "code_rate": self.code_rate,
        }
        dump.update(zip(("p_i", "p_q", "e_i", "e_q", "l_i", "l_q", "ve_i", "ve_q", "vl_i", "vl_q"),
                        (int(value) for value in acc)))
        self.dumps += 1
        return dump

    def carrier_error_hz(self):
        t = self.sample / SAMPLE_RATE_HZ
        return self.doppler + self.rate * t - trk.signed(self.carr_freq, 32) / WORD_PER_HZ

    def code_error_chips(self):
        return (self.true_code(self.sample) - self.nco_code + CHIPS / 2) % CHIPS - CHIPS / 2


def word(hz):
    return int(math.floor(hz * WORD_PER_HZ + 0.5)) & trk.MASK32


def run(channel, unit, dumps):
    """Close the loop of unit over a synthetic channel for a number of dumps."""
    history = []
    for _ in range(dumps):
        dump = channel.next_dump()
        result = unit.process_dump(dump)
        if result.update is not None:
            channel.apply(result.update)
        history.append((dump, result, channel.carrier_error_hz(), channel.code_error_chips()))
    return history


def loop_unit(values=None, float_loop=False):
    config = hwloop.LoopConfig.from_registers(values or {})
    return hwloop.FloatLoop(config) if float_loop else hwloop.LoopUnit(config)
