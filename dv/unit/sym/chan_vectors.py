#!/usr/bin/env python3
"""Channel estimator test windows and the expected records, in floating point."""
import argparse
import pathlib

import numpy as np

N = 256
FRAC = 1 << 13
Y_MAX = (1 << 17) - 1
OUT_MAX = (1 << 15) - 1
OUT_MIN = -(1 << 15)
EQ_MAX = ((1 << 17) - 1) / (1 << 14)
USED = [k for k in range(-100, 0)] + [k for k in range(1, 101)]
PILOTS = [13, 38, 63, 88, -88, -63, -38, -13]
DATA_KIND = {"preamble": 0, "symbol": 1, "build": 2}


def quantize(values, limit):
    re = np.clip(np.round(values.real * FRAC), -limit, limit)
    im = np.clip(np.round(values.imag * FRAC), -limit, limit)
    return re.astype(np.int64) + 1j * im.astype(np.int64)


def sat8(value):
    return np.clip(value.real, -EQ_MAX, EQ_MAX) + 1j * np.clip(value.imag, -EQ_MAX, EQ_MAX)


def channel(rng, gain):
    taps = (rng.normal(size=4) + 1j * rng.normal(size=4)) * np.array([1.0, 0.5, 0.3, 0.2])
    delays = np.array([0, 3, 7, 12])
    taps *= gain / np.sqrt(np.sum(np.abs(taps) ** 2))
    k = np.arange(N)
    return np.array([np.sum(taps * np.exp(-2j * np.pi * kk * delays / N)) for kk in k])


class Stream:
    """Expected behaviour of one stream, written from the estimator's rules."""

    def __init__(self):
        self.hinv = None
        self.rel = None
        self.phase_prev = 0.0

    def preamble(self, y, x):
        h = np.zeros(N, complex)
        for k in range(-100, 101, 2):
            if k != 0:
                h[k % N] = y[k % N] * np.conj(x[k % N]) / abs(x[k % N]) ** 2
        for k in range(3, 100, 2):
            for sign in (1, -1):
                kk = sign * k
                h[kk % N] = (h[(kk - 1) % N] + h[(kk + 1) % N]) / 2
        h[1] = (h[N - 2] + 3 * h[2]) / 4
        h[N - 1] = (3 * h[N - 2] + h[2]) / 4
        sigma2 = sum(abs(y[k % N]) ** 2 for k in USED if k % 2) / 100
        self.hinv = np.zeros(N, complex)
        self.rel = np.zeros(N, np.int64)
        for k in USED:
            power = abs(h[k % N]) ** 2
            self.hinv[k % N] = np.conj(h[k % N]) / power if power > 0 else 0
            if sigma2 == 0:
                self.rel[k % N] = 65535
            else:
                self.rel[k % N] = min(65535, int(np.floor(16 * power / sigma2 + 0.5)))
        self.phase_prev = 0.0

    def symbol(self, y):
        z = {p: sat8(y[p % N] * self.hinv[p % N]) for p in PILOTS}
        stripped = {}
        margin = np.pi
        for p in PILOTS:
            rotated = (z[p] * np.exp(-1j * self.phase_prev)).real
            stripped[p] = z[p] if rotated >= 0 else -z[p]
            offset = np.angle(z[p] * np.exp(-1j * self.phase_prev))
            margin = min(margin, abs(abs(offset) - np.pi / 2))
        phase = np.angle(sum(stripped.values()))
        slope = np.angle(sum(stripped[p] * np.conj(stripped[-p]) for p in (13, 38, 63, 88)))
        delta = slope * 256 / (2 * np.pi * 101)
        out = {}
        for k in USED:
            value = sat8(y[k % N] * self.hinv[k % N]) * np.exp(-1j * (phase + 2 * np.pi * k * delta / 256))
            out[k] = value
        self.phase_prev = phase
        return phase, delta, out, margin


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)

    # Firmware table, QPSK of magnitude sqrt(2) with the 3 dB boost
    table = np.zeros(N, complex)
    for k in USED:
        table[k % N] = (rng.choice([-1, 1]) + 1j * rng.choice([-1, 1])) * 0.7 * np.sqrt(2)
    table_q = quantize(table, OUT_MAX)
    x = table_q / FRAC

    # Streams, epochs and channels. Stream 9 is 24 dB below the others.
    epochs = {3: 5, 7: 2, 9: 0, 12: 1}
    gains = {3: 0.6, 7: 1.1, 9: 0.04, 12: 0.8}
    noise = {3: 0.01, 7: 0.02, 9: 0.002, 12: 0.0}
    channels = {s: channel(rng, gains[s]) for s in epochs}
    models = {s: Stream() for s in epochs}
    symbol_count = {s: 0 for s in epochs}

    # Window plan: (kind, stream, common phase, drift in samples, stale, level,
    # noise). The last symbol of stream 12 comes 22 dB above its preamble. Its
    # pilots saturate at both ends of the real axis and the negative ones must
    # be turned over. The two frames of stream 7 at the end have noise under
    # one LSB, so 16 |H|^2 / sigma2 lies between 2^26 and 2^34 and every
    # carrier saturates its reliability. Their noise differs by 4 dB, so that
    # the estimator's reliability shift, which steps by two for each octave
    # of |H|, takes odd and even values near zero.
    plan = [
        ("preamble", 3, 0, 0, False),
        ("symbol", 3, 0.3, 0.1, False),
        ("preamble", 7, 0, 0, False),
        ("symbol", 3, 0.6, 0.2, False),
        ("symbol", 7, -0.5, -0.1, False),
        ("build", 0, 0, 0, False),
        ("symbol", 7, -0.6, 0.6, False),
        ("preamble", 9, 0, 0, False),
        ("symbol", 9, 2.0, 0.05, False),
        ("symbol", 3, 1.0, 0.3, False),
        ("symbol", 7, -0.7, -0.6, False),
        ("symbol", 3, 1.4, 0.3, True),
        ("preamble", 12, 0, 0, False),
        ("symbol", 12, 3.05, -0.3, False),
        ("symbol", 9, 2.4, -0.2, False),
        ("symbol", 12, -2.9, 0.0, False),
        ("symbol", 3, 1.5, 0.2, False),
        ("symbol", 7, -0.75, 0.54, False),
        ("symbol", 3, 1.6, 0.46, False),
        ("symbol", 12, -2.8, -0.54, False),
        ("symbol", 9, 2.5, -0.46, False),
        ("preamble", 12, 0, 0, False),
        ("symbol", 12, 0.0, 0.0, False, 12.0),
        ("preamble", 7, 0, 0, False, 1.0, 8e-5),
        ("symbol", 7, 0.4, 0.15, False, 1.0, 8e-5),
        ("preamble", 7, 0, 0, False, 1.0, 5e-5),
        ("symbol", 7, -0.3, -0.2, False, 1.0, 5e-5),
    ]

    windows = []
    records = []
    slips = []
    stale = 0
    for kind, stream, phase, drift, is_stale, *extra in plan:
        level = extra[0] if extra else 1.0
        sigma = extra[1] if len(extra) > 1 else noise.get(stream, 0.0)
        y = np.zeros(N, complex)
        epoch = epochs.get(stream, 0)
        if is_stale:
            epoch = (epoch + 1) % 16
        if kind == "preamble":
            for k in range(-100, 101, 2):
                if k != 0:
                    y[k % N] = channels[stream][k % N] * x[k % N]
        elif kind == "symbol":
            signs = rng.choice([-1, 1], size=8)
            for k in USED:
                if k in PILOTS:
                    value = signs[PILOTS.index(k)] * (1.0 + 0j)
                else:
                    value = (rng.choice([-1, 1]) + 1j * rng.choice([-1, 1])) * 0.7
                y[k % N] = level * channels[stream][k % N] * value * np.exp(
                    1j * (phase + 2 * np.pi * k * drift / 256))
        else:
            y = (rng.normal(size=N) + 1j * rng.normal(size=N)) * 0.1
        if kind != "build":
            y = y + (rng.normal(size=N) + 1j * rng.normal(size=N)) * sigma / np.sqrt(2)
        y_q = quantize(y, Y_MAX)
        symbol = symbol_count.get(stream, 0) if kind == "symbol" else 0
        tag = {
            "kind": DATA_KIND[kind],
            "stream": stream,
            "epoch": epoch,
            "symbol": symbol,
            "start_time": int(rng.integers(0, 1 << 62)) * 4 + 3,
            "cfo": int(rng.integers(-30000, 30000)),
            "frame_count": int(rng.integers(0, 65536)),
        }
        windows.append((tag, y_q))
        if is_stale:
            stale += 1
            continue
        if kind == "preamble":
            models[stream].preamble(y_q / FRAC, x)
        elif kind == "symbol":
            symbol_count[stream] += 1
            got_phase, delta, out, margin = models[stream].symbol(y_q / FRAC)
            assert margin > 0.05, "pilot sign decision too close to call"
            threshold_margin = abs(abs(delta) - 0.5)
            assert threshold_margin > 0.02, "drift too close to the slip threshold"
            frac = int(np.clip(np.floor(delta * 128 + 0.5), -128, 127))
            common = int(np.floor(got_phase / np.pi * 32768 + 0.5))
            common = ((common + 32768) % 65536) - 32768
            records.append((tag, frac, common, delta, out, models[stream].rel))
            if delta > 0.5:
                slips.append((stream, epoch, tag["frame_count"], symbol, 0))
            elif delta < -0.5:
                slips.append((stream, epoch, tag["frame_count"], symbol, 1))

    with open(args.out / "chan_windows.txt", "w") as handle:
        handle.write(f"{len(epochs)}\n")
        for stream, epoch in epochs.items():
            handle.write(f"{stream} {epoch}\n")
        for b in range(N):
            handle.write(f"{int(table_q[b].real)} {int(table_q[b].imag)}\n")
        handle.write(f"{len(windows)}\n")
        for tag, y_q in windows:
            handle.write(f"{tag['kind']} {tag['stream']} {tag['epoch']} {tag['symbol']} "
                         f"{tag['start_time']:x} {tag['cfo']} {tag['frame_count']}\n")
            for b in range(N):
                handle.write(f"{int(y_q[b].real)} {int(y_q[b].imag)}\n")

    with open(args.out / "chan_expected.txt", "w") as handle:
        handle.write(f"{len(records)} {len(slips)} {stale}\n")
        for tag, frac, common, delta, out, rel in records:
            handle.write(f"{tag['stream']} {tag['epoch']} {tag['symbol']} {tag['start_time']:x} "
                         f"{tag['cfo']} {tag['frame_count']} {frac} {common}\n")
            for k in USED:
                value = out[k]
                re = int(np.clip(np.floor(value.real * FRAC + 0.5), OUT_MIN, OUT_MAX))
                im = int(np.clip(np.floor(value.imag * FRAC + 0.5), OUT_MIN, OUT_MAX))
                exact_re = np.clip(value.real * FRAC, OUT_MIN, OUT_MAX)
                exact_im = np.clip(value.imag * FRAC, OUT_MIN, OUT_MAX)
                handle.write(f"{k} {rel[k % N]} {re} {im} {exact_re:.3f} {exact_im:.3f}\n")
        for stream, epoch, frame_count, symbol, later in slips:
            handle.write(f"{stream} {epoch} {frame_count} {symbol} {later}\n")


if __name__ == "__main__":
    main()
