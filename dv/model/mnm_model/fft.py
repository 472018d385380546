# ------------------------------------------------------------------------------
# fft.py  FFT correlation check of the acquisition lane sums
# ------------------------------------------------------------------------------

import numpy as np

from . import acq
from . import gold

PHASES = 2046
MASK32 = (1 << 32) - 1

# Wipeoff tables rebuilt from their definition rather than copied
SECTOR = np.arange(16)
COS = np.rint(4.0 * np.cos((SECTOR + 0.5) * np.pi / 8.0)).astype(np.int64)
SIN = np.rint(4.0 * np.sin((SECTOR + 0.5) * np.pi / 8.0)).astype(np.int64)


def wiped_samples(nibbles, doppler):
    """Complex wiped samples as exact integers."""
    nibbles = np.asarray(nibbles, dtype=np.int64)
    i_value = np.where(nibbles & 1, -1, 1) * np.where(nibbles & 2, 3, 1)
    q_value = np.where(nibbles & 4, -1, 1) * np.where(nibbles & 8, 3, 1)
    phase = (np.arange(nibbles.size, dtype=np.int64) * (doppler & MASK32)) % (1 << 32)
    sector = phase >> 28
    return (i_value + 1j * q_value) * (COS[sector] - 1j * SIN[sector])


def upsampled_code(g2_init):
    """Half-chip code of one period, from a generator stepped chip by chip."""
    generator = gold.GoldGenerator(g2_init)
    chips = np.array([generator.next_bit() for _ in range(gold.CODE_LENGTH)], dtype=np.int64)
    return np.repeat(1 - 2 * chips, 2)


def segment_sums(wiped, code, start, length):
    """Sums over samples start .. start + length - 1 for tau = 0 .. 2045.

    The sum over m of x[m] c[(m + tau) mod 2046] is a linear correlation of
    the segment with the code repeated from phase start, taken by FFT over a
    length that covers every lag without wrap. The code is real, so the
    conjugate of the transform of conj(x) gives the sum of x c.
    """
    size = 1 << int(np.ceil(np.log2(length + PHASES)))
    segment = wiped[start:start + length]
    extended = code[(start + np.arange(length + PHASES)) % PHASES].astype(np.float64)
    lags = np.fft.ifft(np.conj(np.fft.fft(segment, size)) * np.fft.fft(extended, size))[:PHASES]
    return np.conj(lags)


def check_job(job, nibbles):
    """Compare every phase of every segment and bin with acq.coherent_sums.

    Returns the number of sums compared, the number that differ and the
    largest distance of an FFT value from its nearest integer.
    """
    i_model, q_model = acq.coherent_sums(nibbles, job.bin_words(), job.g2_init, job.segment_length,
                                         job.segment_count)
    code = upsampled_code(job.g2_init)
    compared = mismatched = 0
    worst = 0.0
    for row, doppler in enumerate(job.bin_words()):
        wiped = wiped_samples(nibbles[:job.pass_samples], doppler)
        for segment in range(job.segment_count):
            sums = segment_sums(wiped, code, segment * job.segment_length, job.segment_length)
            i_fft = np.rint(sums.real).astype(np.int64)
            q_fft = np.rint(sums.imag).astype(np.int64)
            worst = max(worst, float(np.max(np.abs(sums - (i_fft + 1j * q_fft)))))
            compared += 2 * PHASES
            mismatched += int(np.count_nonzero(i_fft != i_model[row, segment]))
            mismatched += int(np.count_nonzero(q_fft != q_model[row, segment]))
    return compared, mismatched, worst


def check_search(found, nibbles):
    """Compare the sums behind every pass of a search, folded or not.

    A folded pass is checked on the sum of its NCOs' FFT sums, so the fold
    of the model is checked against a sum formed here on its own.
    """
    compared = mismatched = 0
    worst = 0.0
    computed = {}
    codes = {}
    for search_pass in found.passes:
        spec = search_pass.spec
        if spec.g2_init not in codes:
            codes[spec.g2_init] = upsampled_code(spec.g2_init)
        total = np.zeros((spec.segment_count, PHASES), dtype=np.complex128)
        for nco in range(spec.fold + 1):
            doppler = (spec.doppler + nco * spec.fold_step) & MASK32
            key = (doppler, spec.g2_init, spec.segment_length, spec.segment_count)
            if key not in computed:
                wiped = wiped_samples(nibbles[:spec.samples], doppler)
                computed[key] = np.array([segment_sums(wiped, codes[spec.g2_init], segment * spec.segment_length,
                                                       spec.segment_length)
                                          for segment in range(spec.segment_count)])
            total += computed[key]
        fold_key = ("pass", tuple(spec.dopplers), spec.g2_init, spec.segment_length, spec.segment_count)
        if fold_key in computed:
            continue
        computed[fold_key] = True
        cache = acq.sum_cache(nibbles, spec.g2_init, spec.segment_length, spec.segment_count)
        i_model, q_model = cache.get(spec.dopplers)
        i_fft = np.rint(total.real).astype(np.int64)
        q_fft = np.rint(total.imag).astype(np.int64)
        worst = max(worst, float(np.max(np.abs(total - (i_fft + 1j * q_fft)))))
        compared += 2 * total.size
        mismatched += int(np.count_nonzero(i_fft != i_model)) + int(np.count_nonzero(q_fft != q_model))
    return compared, mismatched, worst
