"""Numerology of the 256-point WirelessMAN-OFDM downlink."""

import numpy as np

FFT_SIZE = 256
USED_HALF = 100
PILOTS = (-88, -63, -38, -13, 13, 38, 63, 88)
USED = np.concatenate([np.arange(-USED_HALF, 0), np.arange(1, USED_HALF + 1)])
DATA = np.array([k for k in USED if k not in PILOTS])

# prefix ratio denominator to prefix length
CP_BY_PREFIX = {4: 64, 8: 32, 16: 16, 32: 8}

RATE_7MHZ = 8.0e6
RATE_10MHZ = 11.0e6
CLOCK_HZ = 425.0e6

MOBILE_DOPPLER_HZ = 277.8

# sign bit, two integer bits, the rest fraction
INT_BITS = 2
SAMPLE_W_DEFAULT = 16
TIME_BITS = 64
TIME_MASK = (1 << TIME_BITS) - 1


def bin_of(k):
    """FFT bin of subcarrier k (negative subcarriers sit at the top)."""
    return np.mod(k, FFT_SIZE)
