"""Test signals, LUT contents and beam schedules."""

from dataclasses import dataclass

import numpy as np

from .params import LUT_ENTRIES, NUM_BRANCHES, PULSE_TAPS

FULL_SCALE = 32768.0


@dataclass(frozen=True)
class Carrier:
    fft_size: int
    resource_blocks: int
    cp_length: int
    sample_rate: float
    spacing: float = 120e3

    @property
    def subcarriers(self):
        return 12 * self.resource_blocks


CARRIERS = {
    "large": Carrier(fft_size=4096, resource_blocks=264, cp_length=288, sample_rate=491.52e6),
    "small": Carrier(fft_size=2048, resource_blocks=132, cp_length=144, sample_rate=245.76e6),
}

QAM_ORDERS = {4: 2, 16: 4, 64: 6, 256: 8}


def qam(rng, count, order=256):
    side = 1 << (QAM_ORDERS[order] // 2)
    levels = 2 * np.arange(side) - (side - 1)
    symbols = rng.choice(levels, count) + 1j * rng.choice(levels, count)
    return symbols / np.sqrt(2 * (side * side - 1) / 3)


def ofdm(carrier, symbols, seed, order=256):
    """Complex baseband OFDM at the input rate, unit rms, with its frequency-domain symbols."""
    rng = np.random.default_rng(seed)
    used = carrier.subcarriers
    bins = np.arange(-used // 2, used // 2) % carrier.fft_size
    grid = np.zeros((symbols, carrier.fft_size), dtype=np.complex128)
    data = qam(rng, symbols * used, order).reshape(symbols, used)
    grid[:, bins] = data
    body = np.fft.ifft(grid, axis=1) * np.sqrt(carrier.fft_size ** 2 / used)
    with_cp = np.concatenate((body[:, -carrier.cp_length:], body), axis=1)
    return with_cp.reshape(-1), data, bins


def quantize(signal, rms_dbfs):
    """Scales a unit-rms complex signal to rms_dbfs of full scale and rounds to 16 bits."""
    scaled = signal / np.sqrt(np.mean(np.abs(signal) ** 2)) * FULL_SCALE * 10 ** (rms_dbfs / 20)
    i = np.clip(np.round(scaled.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(scaled.imag), -32768, 32767).astype(np.int64)
    return i, q


def tone(frequency, count, amplitude, phase=0.0):
    """Complex tone, frequency as a fraction of the input rate."""
    n = np.arange(count)
    signal = amplitude * FULL_SCALE * np.exp(1j * (2 * np.pi * frequency * n + phase))
    i = np.clip(np.round(signal.real), -32768, 32767).astype(np.int64)
    q = np.clip(np.round(signal.imag), -32768, 32767).astype(np.int64)
    return i, q


def random_samples(rng, count, scale=20000):
    i = rng.integers(-scale, scale + 1, count)
    q = rng.integers(-scale, scale + 1, count)
    return i.astype(np.int64), q.astype(np.int64)


def random_lut(rng, full_scale_steps=4):
    """Random LUT set around unity on the main tap, small cross terms, and a few
    entries that jump between the extreme codes to exercise the halved slope."""
    lut = np.zeros((NUM_BRANCHES, LUT_ENTRIES, 2), dtype=np.int64)
    lut[0, :, 0] = 0x4000
    lut += rng.integers(-3000, 3001, lut.shape)
    for _ in range(full_scale_steps):
        branch = rng.integers(NUM_BRANCHES)
        entry = rng.integers(LUT_ENTRIES - 1)
        component = rng.integers(2)
        low_first = rng.integers(2)
        lut[branch, entry, component] = -32768 if low_first else 32767
        lut[branch, entry + 1, component] = 32767 if low_first else -32768
    return np.clip(lut, -32768, 32767)


def pa_inverse_lut(rng, strength=0.08):
    """A smooth LUT set like a predistorter for a mildly compressive PA."""
    levels = np.arange(LUT_ENTRIES) / LUT_ENTRIES
    lut = np.zeros((NUM_BRANCHES, LUT_ENTRIES), dtype=np.complex128)
    lut[0] = 1 + strength * levels ** 2 * np.exp(0.3j) + 0.5 * strength * levels ** 4
    for branch in range(1, NUM_BRANCHES):
        coeff = (rng.normal() + 1j * rng.normal()) * strength / 4
        lut[branch] = coeff * (levels + levels ** 2) / (1 + branch)
    words = np.round(lut * 0x4000)
    out = np.stack((words.real, words.imag), axis=-1).astype(np.int64)
    return np.clip(out, -32768, 32767)


def cfr_pulse(occupied_half_width, taps=PULSE_TAPS):
    """Complex pulse: a Kaiser-windowed low-pass at the occupied band, centre tap 0x7FFF.

    occupied_half_width is the one-sided edge as a fraction of the DPD rate.
    """
    n = np.arange(taps) - taps // 2
    ideal = 2 * occupied_half_width * np.sinc(2 * occupied_half_width * n)
    shaped = ideal * np.kaiser(taps, 6.0)
    shaped = shaped / shaped[taps // 2]
    words = np.round(shaped * 0x7FFF).astype(np.int64)
    return np.stack((words, np.zeros_like(words)), axis=-1)


def fractional_delay(signal, delay, half_width=128, beta=11.0):
    """signal delayed by a real number of samples through a Kaiser-windowed sinc.

    out[n] = sum_k h(k) signal[n - k] over the 2*half_width taps nearest the
    delay, with zero history. For content up to 0.2 of the sample rate the
    error is below -120 dB, far under the 16-bit floor of our test signals.
    """
    signal = np.asarray(signal, dtype=np.complex128)
    first = int(np.floor(delay)) - half_width + 1
    lags = np.arange(first, first + 2 * half_width)
    offset = lags - delay
    position = np.clip(offset / (half_width + 1), -1.0, 1.0)
    taps = np.sinc(offset) * np.i0(beta * np.sqrt(1 - position ** 2)) / np.i0(beta)
    out = np.zeros(len(signal), dtype=np.complex128)
    for lag, tap in zip(lags, taps):
        if lag >= 0:
            out[lag:] += tap * signal[:len(signal) - lag]
        else:
            out[:lag] += tap * signal[-lag:]
    return out
