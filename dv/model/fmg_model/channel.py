"""SUI channels with Jakes fading, AWGN and carrier offset."""

from dataclasses import dataclass

import numpy as np

from .params import FFT_SIZE


@dataclass(frozen=True)
class SuiProfile:
    name: str
    delays_us: tuple
    powers_db: tuple
    k_factors: tuple
    doppler_hz: tuple


# Delays, powers and Doppler are typed from Data-Aided Frame Timing
# Synchronization for IEEE 802.16e TDD OFDM Downlink, section 4.1.1 (tables
# 4.1.1-3 to 4.1.1-8). The thesis gives no K-factors, so we take the
# omnidirectional 90% cell-coverage K-factors from the SUI-1 to SUI-6 tables
# of Channel Models for Fixed Wireless Applications.
SUI = {
    1: SuiProfile("SUI-1", (0.0, 0.4, 0.9), (0.0, -15.0, -20.0), (4.0, 0.0, 0.0), (0.4, 0.4, 0.4)),
    2: SuiProfile("SUI-2", (0.0, 0.4, 1.1), (0.0, -12.0, -15.0), (2.0, 0.0, 0.0), (0.2, 0.2, 0.2)),
    3: SuiProfile("SUI-3", (0.0, 0.4, 0.9), (0.0, -5.0, -10.0), (1.0, 0.0, 0.0), (0.4, 0.4, 0.4)),
    4: SuiProfile("SUI-4", (0.0, 1.5, 4.0), (0.0, -4.0, -8.0), (0.0, 0.0, 0.0), (0.2, 0.15, 0.25)),
    5: SuiProfile("SUI-5", (0.0, 4.0, 10.0), (0.0, -5.0, -10.0), (0.0, 0.0, 0.0), (2.0, 2.0, 2.5)),
    6: SuiProfile("SUI-6", (0.0, 14.0, 20.0), (0.0, -10.0, -14.0), (0.0, 0.0, 0.0), (0.4, 0.4, 0.4)),
}

SINUSOIDS = 16
INTERP_HALF = 8


def tap_powers(profile):
    """Linear tap powers normalized to a total of one."""
    linear = 10.0 ** (np.asarray(profile.powers_db) / 10.0)
    return linear / linear.sum()


def fractional_delay(delay):
    """Blackman-windowed sinc placing one tap at a fractional delay.

    Returns (first_index, coefficients). An integer delay gives a single
    coefficient, so the first path stays a clean impulse.
    """
    whole = int(np.floor(delay))
    fraction = delay - whole
    if fraction < 1e-9:
        return whole, np.ones(1)
    offsets = np.arange(-INTERP_HALF + 1, INTERP_HALF + 1)
    t = offsets - fraction
    window = 0.42 + 0.5 * np.cos(np.pi * t / INTERP_HALF) + 0.08 * np.cos(2 * np.pi * t / INTERP_HALF)
    coefficients = np.sinc(t) * window
    coefficients /= coefficients.sum()
    return whole + offsets[0], coefficients


def delay_line(samples, delay):
    """samples delayed by a fractional number of samples, same length."""
    count = len(samples)
    out = np.zeros(count, dtype=complex)
    first, coefficients = fractional_delay(delay)
    for offset, coefficient in enumerate(coefficients):
        shift = first + offset
        if abs(shift) >= count:
            continue
        if shift >= 0:
            out[shift:] += coefficient * samples[: count - shift]
        else:
            out[: count + shift] += coefficient * samples[-shift:]
    return out


class JakesTap:
    """Rician tap: a fixed part plus a sum of sinusoids at the Doppler."""

    def __init__(self, power, k_factor, doppler_hz, rng):
        self.power = power
        self.k_factor = k_factor
        self.doppler_hz = doppler_hz
        offset = rng.uniform(0, 2 * np.pi)
        angles = (2 * np.pi * np.arange(SINUSOIDS) + offset) / SINUSOIDS
        self.frequencies = doppler_hz * np.cos(angles)
        self.phases = rng.uniform(0, 2 * np.pi, size=SINUSOIDS)
        self.los_phase = rng.uniform(0, 2 * np.pi)

    def gains(self, times):
        scatter = np.exp(1j * (2 * np.pi * np.outer(times, self.frequencies) + self.phases)).sum(axis=1)
        scatter /= np.sqrt(SINUSOIDS)
        los = np.sqrt(self.k_factor / (self.k_factor + 1.0)) * np.exp(1j * self.los_phase)
        diffuse = np.sqrt(1.0 / (self.k_factor + 1.0)) * scatter
        return np.sqrt(self.power) * (los + diffuse)


class SuiChannel:
    """One realization of a SUI profile at a given sample rate."""

    def __init__(self, profile, rate, rng, doppler_hz=None):
        self.profile = profile
        self.rate = rate
        powers = tap_powers(profile)
        self.taps = []
        for index, delay_us in enumerate(profile.delays_us):
            doppler = profile.doppler_hz[index] if doppler_hz is None else doppler_hz
            tap = JakesTap(powers[index], profile.k_factors[index], doppler, rng)
            self.taps.append((delay_us * 1e-6 * rate, tap))

    @property
    def spread(self):
        """Last tap delay in whole samples, rounded up."""
        return int(np.ceil(max(delay for delay, _ in self.taps) - 1e-9))

    def apply(self, samples, time0=0.0):
        """Faded multipath copy of samples, same length, causal at the first path."""
        count = len(samples)
        times = time0 + np.arange(count) / self.rate
        out = np.zeros(count, dtype=complex)
        for delay, tap in self.taps:
            out += tap.gains(times) * delay_line(samples, delay)
        return out


def awgn(count, power, rng):
    scale = np.sqrt(power / 2.0)
    return scale * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


def rotate(samples, cfo, first_index=0, phase=0.0):
    """Carrier offset of cfo subcarrier spacings from sample first_index on."""
    n = first_index + np.arange(len(samples))
    return samples * np.exp(1j * (2 * np.pi * cfo * n / FFT_SIZE + phase))


class StaticChannel:
    """Fixed taps with no fading, for directed cases such as a strong echo."""

    def __init__(self, delays_us, gains_db, rate, phases=None):
        self.rate = rate
        count = len(delays_us)
        phases = np.zeros(count) if phases is None else np.asarray(phases)
        amplitudes = 10.0 ** (np.asarray(gains_db) / 20.0)
        amplitudes /= np.sqrt(np.sum(amplitudes**2))
        self.delays = [delay_us * 1e-6 * rate for delay_us in delays_us]
        self.gains = amplitudes * np.exp(1j * phases)

    @property
    def spread(self):
        return int(np.ceil(max(self.delays) - 1e-9))

    def apply(self, samples, time0=0.0):
        count = len(samples)
        out = np.zeros(count, dtype=complex)
        for delay, gain in zip(self.delays, self.gains):
            out += gain * delay_line(samples, delay)
        return out


def resample(samples, ratio):
    """Read samples at times n * ratio, as a digitizer clock off by ratio - 1 would."""
    count = int(np.floor((len(samples) - 1) / ratio)) + 1
    times = np.arange(count) * ratio
    whole = np.floor(times).astype(np.int64)
    fraction = times - whole
    out = np.zeros(count, dtype=complex)
    padded = np.concatenate([np.zeros(INTERP_HALF, dtype=complex), samples, np.zeros(INTERP_HALF, dtype=complex)])
    for offset in range(-INTERP_HALF + 1, INTERP_HALF + 1):
        t = offset - fraction
        window = 0.42 + 0.5 * np.cos(np.pi * t / INTERP_HALF) + 0.08 * np.cos(2 * np.pi * t / INTERP_HALF)
        out += padded[whole + offset + INTERP_HALF] * np.sinc(t) * window
    return out
