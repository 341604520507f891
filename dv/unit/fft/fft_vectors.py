#!/usr/bin/env python3
"""FFT unit test vectors: windows, schedule and NumPy reference results."""
import argparse
import pathlib

import numpy as np

N = 256
FRAC = 1 << 13
IN_MAX = (1 << 15) - 1
IN_MIN = -(1 << 15)
OUT_MAX = (1 << 17) - 1


def quantize(x):
    re = np.clip(np.round(x.real * FRAC), IN_MIN, IN_MAX)
    im = np.clip(np.round(x.imag * FRAC), IN_MIN, IN_MAX)
    return re.astype(np.int64) + 1j * im.astype(np.int64)


def ofdm_like(rng, rms):
    spectrum = np.zeros(N, complex)
    used = [k for k in range(-100, 101) if k != 0]
    spectrum[used] = rng.normal(size=len(used)) + 1j * rng.normal(size=len(used))
    x = np.fft.ifft(spectrum)
    return x * rms / np.sqrt(np.mean(np.abs(x) ** 2))


def reference(samples, inverse):
    if inverse:
        value = np.fft.ifft(samples) * N / 16
    else:
        value = np.fft.fft(samples) / 16
    return np.clip(value.real, -OUT_MAX, OUT_MAX) + 1j * np.clip(value.imag, -OUT_MAX, OUT_MAX)


def build_windows(rng):
    n = np.arange(N)
    windows = []

    def add(x, inverse=False, gap=0, reset=False, raw=False, random=False):
        samples = x if raw else quantize(x)
        windows.append((gap, int(inverse), int(reset), int(random), samples))

    # Directed
    impulse = np.zeros(N, complex)
    impulse[0] = 1.0
    add(impulse)
    impulse = np.zeros(N, complex)
    impulse[37] = -0.75 + 0.5j
    add(impulse)
    add(np.full(N, 0.5 - 0.25j))
    for k in [1, 17, 64, 100, 128, 200, 255]:
        add(0.5 * np.exp(2j * np.pi * k * n / N + 0.4j))

    # Full scale and saturation
    add(np.full(N, IN_MAX - 1j * (1 << 15)), raw=True, gap=3)
    add(3.99 * np.exp(2j * np.pi * 3 * n / N))
    uniform = rng.integers(IN_MIN, IN_MAX + 1, size=(2, N))
    add(uniform[0] + 1j * uniform[1], raw=True)
    add(np.full(N, IN_MIN + 1j * IN_MIN), raw=True, inverse=True)

    # OFDM-like, both directions
    for k in range(12):
        add(ofdm_like(rng, 0.3), random=True, inverse=bool(k % 3 == 2))

    # Inverse of a section-B-like table, +/-1 on even used carriers
    table = np.zeros(N, complex)
    even = [k for k in range(-100, 101, 2) if k != 0]
    table[even] = rng.choice([-1.0, 1.0], size=len(even))
    add(table, inverse=True, gap=1)

    # Gaps between windows
    for gap in [1, 2, 5, 17, 127, 255, 256, 300, 700]:
        add(ofdm_like(rng, 0.3), random=True, inverse=bool(gap % 2), gap=gap)

    # Resets: one cuts a window's input, one hits windows inside the pipeline
    add(ofdm_like(rng, 0.3), random=True)
    add(ofdm_like(rng, 0.3), random=True, gap=100, reset=True)
    add(ofdm_like(rng, 0.3), random=True)
    add(ofdm_like(rng, 0.3), random=True, gap=400, reset=True)
    add(ofdm_like(rng, 0.3), random=True, inverse=True)
    return windows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    windows = build_windows(rng)
    lines = [str(len(windows))]
    for gap, inverse, reset, random, samples in windows:
        expected = reference(samples, inverse)
        lines.append(f"{gap} {inverse} {reset} {random}")
        lines += [f"{int(v.real)} {int(v.imag)}" for v in samples]
        lines += [f"{v.real:.4f} {v.imag:.4f}" for v in expected]
    path = pathlib.Path(args.out)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
