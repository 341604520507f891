import numpy as np
import pytest
from scipy import special

from fmg_model import channel as ch
from fmg_model.params import MOBILE_DOPPLER_HZ, RATE_7MHZ, RATE_10MHZ


@pytest.mark.parametrize("number", range(1, 7))
def test_tap_powers_match_table(number):
    profile = ch.SUI[number]
    expected = ch.tap_powers(profile)
    assert abs(expected.sum() - 1.0) < 1e-12
    assert np.allclose(10 * np.log10(expected / expected[0]), profile.powers_db)

    # ensemble average over independent realizations at a few instants
    rng = np.random.default_rng(100 + number)
    times = np.array([0.0, 1e-3, 2.5e-3])
    measured = np.zeros(len(expected))
    realizations = 1500
    for _ in range(realizations):
        fading = ch.SuiChannel(profile, RATE_7MHZ, rng)
        for index, (_, tap) in enumerate(fading.taps):
            measured[index] += np.mean(np.abs(tap.gains(times)) ** 2)
    measured /= realizations
    assert np.allclose(measured, expected, rtol=0.08)


def test_mobile_tap_follows_jakes_autocorrelation():
    # ensemble over realizations of the normalized autocorrelation J0(2 pi fd tau)
    rng = np.random.default_rng(7)
    lags = np.array([0.0, 0.2, 0.5, 1.0, 2.0]) / MOBILE_DOPPLER_HZ
    times = np.concatenate([[0.0], lags])
    total = np.zeros(len(lags), dtype=complex)
    realizations = 3000
    for _ in range(realizations):
        gains = ch.JakesTap(1.0, 0.0, MOBILE_DOPPLER_HZ, rng).gains(times)
        total += gains[1:] * np.conj(gains[0])
    measured = (total / realizations).real
    expected = special.j0(2 * np.pi * MOBILE_DOPPLER_HZ * lags)
    assert np.allclose(measured, expected, atol=0.06)


def test_rician_tap_keeps_a_fixed_part():
    rng = np.random.default_rng(8)
    tap = ch.JakesTap(1.0, 4.0, 0.4, rng)
    gains = tap.gains(np.linspace(0, 10.0, 2000))
    # K = 4 puts 80% of the power in the fixed part
    assert abs(np.abs(np.mean(gains)) ** 2 - 0.8) < 0.1


def test_fractional_delay():
    first, coefficients = ch.fractional_delay(5.0)
    assert first == 5 and np.array_equal(coefficients, [1.0])
    first, coefficients = ch.fractional_delay(3.2)
    assert abs(coefficients.sum() - 1.0) < 1e-12
    assert first + int(np.argmax(coefficients)) == 3


@pytest.mark.parametrize("rate,number,spread", [(RATE_7MHZ, 3, 8), (RATE_10MHZ, 3, 10), (RATE_7MHZ, 6, 160), (RATE_10MHZ, 6, 220)])
def test_spread(rate, number, spread):
    fading = ch.SuiChannel(ch.SUI[number], rate, np.random.default_rng(0))
    assert fading.spread == spread


def test_impulse_response_places_taps():
    rng = np.random.default_rng(9)
    fading = ch.SuiChannel(ch.SUI[4], RATE_7MHZ, rng)
    impulse = np.zeros(200, dtype=complex)
    impulse[50] = 1.0
    response = fading.apply(impulse)

    # SUI-4 delays 0, 1.5 and 4 us are 0, 12 and 32 samples at 8 Msps
    assert np.abs(response[50]) > 0
    assert np.all(np.abs(response[:50 - ch.INTERP_HALF]) == 0)
    for (_, tap), position in zip(fading.taps, (50, 62, 82)):
        gain = tap.gains(np.array([position / RATE_7MHZ]))[0]
        assert np.isclose(response[position], gain, rtol=1e-9)


def test_awgn_power():
    noise = ch.awgn(200000, 0.01, np.random.default_rng(10))
    assert abs(np.mean(np.abs(noise) ** 2) / 0.01 - 1.0) < 0.02


def test_rotate_is_a_subcarrier_shift():
    samples = np.ones(256, dtype=complex)
    rotated = ch.rotate(samples, 3.0)
    spectrum = np.abs(np.fft.fft(rotated))
    assert int(np.argmax(spectrum)) == 3
