"""Preamble table and burst frames."""

from dataclasses import dataclass, field

import numpy as np

from .params import DATA, FFT_SIZE, PILOTS, USED, bin_of

TABLE_SEED = 0x0F16
LEVEL_DEFAULT = 0.25

# pilots sent with the PRBS bit itself, the others with its complement
PILOTS_DIRECT = (-88, -38, 63, 88)


def preamble_table(seed=TABLE_SEED):
    """QPSK (+-1 +-j) on every used subcarrier, indexed by FFT bin."""
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, size=(len(USED), 2))
    table = np.zeros(FFT_SIZE, dtype=complex)
    table[bin_of(USED)] = (1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])
    return table


def section_a_freq(table):
    """Multiples of 4 only, giving four repeats of 64 samples.

    The table is conjugated here, as the standard does. Without it section B
    carries a scaled copy of section A, and the lag-128 metric peaks several
    samples past the end of section A.
    """
    k = np.arange(FFT_SIZE)
    keep = (k % 4) == 0
    return np.where(keep, 2.0 * np.conj(table), 0)


def section_b_freq(table):
    """Even subcarriers only, giving two repeats of 128 samples."""
    k = np.arange(FFT_SIZE)
    keep = (k % 2) == 0
    return np.where(keep, np.sqrt(2.0) * table, 0)


def to_time(freq, level=LEVEL_DEFAULT):
    """Useful part of one symbol, scaled so a data symbol has RMS level."""
    scale = FFT_SIZE / np.sqrt(len(USED)) * level
    return np.fft.ifft(freq) * scale


def to_freq(samples, level=LEVEL_DEFAULT):
    """Inverse of to_time for one 256-sample window."""
    scale = FFT_SIZE / np.sqrt(len(USED)) * level
    return np.fft.fft(samples) / scale


def with_prefix(useful, cp):
    return np.concatenate([useful[FFT_SIZE - cp:], useful])


def pilot_prbs(count, state=0x7FF):
    """Bits of 1 + x^9 + x^11 from an all-ones start, one per symbol."""
    bits = np.zeros(count, dtype=int)
    for index in range(count):
        bit = ((state >> 10) ^ (state >> 8)) & 1
        bits[index] = bit
        state = ((state << 1) | bit) & 0x7FF
    return bits


def pilot_values(bit):
    values = {}
    for k in PILOTS:
        direct = k in PILOTS_DIRECT
        sign_bit = bit if direct else 1 - bit
        values[k] = 1.0 - 2.0 * sign_bit
    return values


@dataclass
class Frame:
    """One burst: section A, section B, FCH and data symbols."""

    cp: int
    samples: np.ndarray
    section_b_start: int
    symbol_starts: list
    symbol_freq: list = field(default_factory=list)

    @property
    def preamble_length(self):
        return self.section_b_start * 2


def symbol_freq(rng, bit, bpsk=False):
    freq = np.zeros(FFT_SIZE, dtype=complex)
    if bpsk:
        freq[bin_of(DATA)] = 1 - 2 * rng.integers(0, 2, size=len(DATA))
    else:
        bits = rng.integers(0, 2, size=(len(DATA), 2))
        freq[bin_of(DATA)] = ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / np.sqrt(2.0)
    for k, value in pilot_values(bit).items():
        freq[bin_of(k)] = value
    return freq


def build_frame(table, cp, data_symbols, rng, level=LEVEL_DEFAULT):
    """Preamble, FCH (BPSK) and data_symbols QPSK symbols, no gap."""
    section_a = with_prefix(to_time(section_a_freq(table), level), cp)
    section_b = with_prefix(to_time(section_b_freq(table), level), cp)
    parts = [section_a, section_b]
    starts = []
    freqs = []
    bits = pilot_prbs(1 + data_symbols)
    position = 2 * (FFT_SIZE + cp)
    for index in range(1 + data_symbols):
        freq = symbol_freq(rng, bits[index], bpsk=(index == 0))
        parts.append(with_prefix(to_time(freq, level), cp))
        freqs.append(freq)
        starts.append(position)
        position += FFT_SIZE + cp
    return Frame(
        cp=cp,
        samples=np.concatenate(parts),
        section_b_start=FFT_SIZE + cp,
        symbol_starts=starts,
        symbol_freq=freqs,
    )
