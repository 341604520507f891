"""Start-error statistics and the ISI-free window test."""

import numpy as np


# Data-Aided Frame Timing Synchronization for IEEE 802.16e TDD OFDM Downlink,
# section 5.1, equation 5.1-3
def start_error_rms(estimated, ideal):
    error = np.asarray(estimated, dtype=float) - np.asarray(ideal, dtype=float)
    return float(np.sqrt(np.mean(error**2)))


# same section, equation 5.1-4
def start_error_mean(estimated, ideal):
    error = np.asarray(estimated, dtype=float) - np.asarray(ideal, dtype=float)
    return float(np.mean(error))


def isi_free(error, cp, spread):
    """True where a window error (against the ideal window start) sees no ISI.

    The window may start up to cp - spread samples early, where the last
    path of the previous symbol has ended, and never late.
    """
    error = np.asarray(error)
    return (error >= spread - cp) & (error <= 0)


def isi_free_fraction(error, cp, spread):
    return float(np.mean(isi_free(error, cp, spread)))
