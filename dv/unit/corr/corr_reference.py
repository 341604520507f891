#!/usr/bin/env python3
"""Stimulus and expected results for the correlator unit test."""

import argparse
import pathlib

import numpy as np

SEED = 20261220
NUM_SLOTS = 32
SUM_W = 40
MANT_W = 18
INDEX_W = 32

ST_IDLE, ST_SEARCH, ST_PLATEAU, ST_WAIT_B, ST_JOB, ST_TRACK = range(6)
WAIT_B_SAMPLES = 200
PLATEAU_HOLD = 16
TRACK_SAMPLES = 150

# Stream slot, prefix, signal level (LSB), SNR (dB), lag-64 threshold (Q0.16),
# clean tone at the end, states drawn at random instead of following the metric
STREAMS = [
    (0, 64, 3000.0, 15.0, 0x8000, True, False),
    (5, 32, 9000.0, 20.0, 0x9000, False, False),
    (9, 16, 22000.0, 25.0, 0x7000, False, True),
    (17, 8, 300.0, 12.0, 0x8000, False, True),
    (26, 64, 40.0, 10.0, 0x6000, False, False),
    (31, 8, 1200.0, 30.0, 0xA000, True, False),
]
TONE_SAMPLES = 600

# Silence at the start, long enough for the gate to open on all-zero windows
LEAD_SAMPLES = 400


def complex_noise(rng, count, sigma):
    return sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count)) / np.sqrt(2)


def symbol_with_prefix(body, cp):
    return np.concatenate([body[-cp:], body])


def preamble(rng, cp, level):
    part_a = complex_noise(rng, 64, level)
    part_b = complex_noise(rng, 128, level)
    section_a = symbol_with_prefix(np.tile(part_a, 4), cp)
    section_b = symbol_with_prefix(np.tile(part_b, 2), cp)
    return np.concatenate([section_a, section_b])


def data_symbols(rng, cp, level, count):
    return np.concatenate([symbol_with_prefix(complex_noise(rng, 256, level), cp)
                           for _ in range(count)])


def quantize(values):
    re = np.clip(np.round(values.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(values.imag), -32768, 32767).astype(np.int64)
    return re, im


def build_stream(rng, cp, level, snr_db, tone):
    """Samples and the indices at which a clear is issued."""
    noise = level * 10.0 ** (-snr_db / 20.0)
    parts = [np.zeros(LEAD_SAMPLES, dtype=complex),
             complex_noise(rng, 300, noise),
             preamble(rng, cp, level),
             data_symbols(rng, cp, level, 3),
             complex_noise(rng, 200, noise)]
    clear_at = [0, sum(len(p) for p in parts)]
    # A preamble right on the first sample after the mid-stream clear
    parts += [preamble(rng, cp, level),
              data_symbols(rng, cp, level, 2),
              complex_noise(rng, 150, noise)]
    signal = np.concatenate(parts)
    signal[LEAD_SAMPLES:] += complex_noise(rng, len(signal) - LEAD_SAMPLES, noise)
    # A noise-free tone of period 64 makes both metrics exactly 1, so every
    # plateau sample ties with the best one
    if tone:
        steps = np.arange(TONE_SAMPLES)
        signal = np.concatenate([signal, level * np.exp(2j * np.pi * 5 * steps / 64),
                                 complex_noise(rng, 100, noise)])
    re, im = quantize(signal)
    return re, im, clear_at


def bit_length(value):
    return int(value).bit_length()


def mantissas(p_re, p_im, r):
    """Shared-exponent mantissas of |P|^2 and R^2, both shifts truncating."""
    magnitude = (p_re ^ (p_re >> 63)) | (p_im ^ (p_im >> 63)) | (r ^ (r >> 63))
    shift = max(bit_length(magnitude) - (MANT_W - 1), 0)
    p_re_m, p_im_m, r_m = p_re >> shift, p_im >> shift, r >> shift
    a = p_re_m * p_re_m + p_im_m * p_im_m
    b = r_m * r_m
    shift = max(bit_length(a | b) - MANT_W, 0)
    return a >> shift, b >> shift


def window_sums(re, im, start, end, cp):
    """Exact P and R at both lags for every n in [start, end), zeros before start."""
    length = end - start
    x_re = np.concatenate([np.zeros(256 + cp, np.int64), re[start:end]])
    x_im = np.concatenate([np.zeros(256 + cp, np.int64), im[start:end]])
    base = 256 + cp
    result = {}
    for lag, window in ((64, 192 + cp), (128, 128 + cp)):
        old_re = np.concatenate([np.zeros(lag, np.int64), x_re[:-lag]])
        old_im = np.concatenate([np.zeros(lag, np.int64), x_im[:-lag]])
        prod_re = x_re * old_re + x_im * old_im
        prod_im = x_im * old_re - x_re * old_im
        power = x_re * x_re + x_im * x_im
        sums = []
        for series in (prod_re, prod_im, power):
            total = np.concatenate([[0], np.cumsum(series)])
            ends = np.arange(base, base + length) + 1
            sums.append(total[ends] - total[ends - window])
        result[lag] = sums
    return result


def tap(re, im, k, corr_from):
    if k < corr_from:
        return 0, 0
    return int(re[k]), int(im[k])


def pack(fields):
    value = 0
    for width, field in fields:
        value = (value << width) | (int(field) & ((1 << width) - 1))
    return value


def pack_cplx(pair):
    return pack([(16, pair[1]), (16, pair[0])])


def pack_csum(re, im):
    return pack([(SUM_W, im), (SUM_W, re)])


def stream_items(rng, events, slot, cp, level, snr_db, thr64, tone, random_states):
    re, im, clear_at = build_stream(rng, cp, level, snr_db, tone)
    count = len(re)
    bounds = clear_at + [count]
    sums = {}
    for start, end in zip(bounds[:-1], bounds[1:]):
        part = window_sums(re, im, start, end, cp)
        for offset in range(end - start):
            sums[start + offset] = {lag: [int(s[offset]) for s in part[lag]] for lag in part}

    items = []
    state = ST_SEARCH
    countdown = 0
    above_prev = False
    below_run = 0
    best = None
    corr_from = 0
    for n in range(count):
        clear = n in clear_at
        if clear:
            corr_from = n
            state = ST_SEARCH
            above_prev = False
        elif random_states:
            if rng.random() < 1.0 / 40.0:
                state = int(rng.integers(ST_IDLE, ST_TRACK + 1))
        elif state == ST_SEARCH and above_prev:
            state = ST_PLATEAU
            below_run = 0
        elif state == ST_PLATEAU:
            below_run = 0 if above_prev else below_run + 1
            if below_run == PLATEAU_HOLD:
                state, countdown = ST_WAIT_B, WAIT_B_SAMPLES
        elif state == ST_WAIT_B:
            countdown -= 1
            if countdown == 0:
                state, countdown = ST_TRACK, TRACK_SAMPLES
        elif state == ST_TRACK:
            countdown -= 1
            if countdown == 0:
                state = ST_SEARCH
        gate = n >= corr_from + 255 + cp

        taps = [tap(re, im, n, corr_from), tap(re, im, n - 64, corr_from),
                tap(re, im, n - 128, corr_from), tap(re, im, n - 128 - cp, corr_from),
                tap(re, im, n - 192 - cp, corr_from), tap(re, im, n - 256 - cp, corr_from)]
        in_word = pack([(5, slot), (INDEX_W, n), (3, state), (1, clear), (1, gate),
                        (16, thr64)] + [(32, pack_cplx(t)) for t in taps])

        p64_re, p64_im, r64 = sums[n][64]
        p128_re, p128_im, r128 = sums[n][128]
        a64, b64 = mantissas(p64_re, p64_im, r64)
        a128, b128 = mantissas(p128_re, p128_im, r128)
        above64 = gate and r64 > 0 and a64 * 65536 >= thr64 * b64

        if clear or best is None:
            best = dict(index=0, a128=0, b128=0, p64=(0, 0), p128=(0, 0), r128=0)
        current = dict(index=n, a128=a128, b128=b128, p64=(p64_re, p64_im),
                       p128=(p128_re, p128_im), r128=r128)
        if above64 and state in (ST_SEARCH, ST_TRACK):
            best = current
            events["search"] += 1
        elif state == ST_PLATEAU:
            new, old = a128 * best["b128"], best["a128"] * b128
            if new > old:
                best = current
                events["plateau"] += 1
            elif new == old:
                events["tie"] += 1
        elif above64:
            events["frozen"] += 1

        out_word = pack([(5, slot), (1, above64), (INDEX_W, best["index"]),
                         (2 * SUM_W, pack_csum(*best["p64"])),
                         (2 * SUM_W, pack_csum(*best["p128"])),
                         (SUM_W, best["r128"]),
                         (2 * SUM_W, pack_csum(p128_re, p128_im)),
                         (SUM_W, r128)])
        sums_word = pack([(2 * SUM_W, pack_csum(p64_re, p64_im)), (SUM_W, r64),
                          (2 * SUM_W, pack_csum(p128_re, p128_im)), (SUM_W, r128)])
        mant_word = pack([(MANT_W, a64), (MANT_W, b64), (MANT_W, a128), (MANT_W, b128)])
        items.append((in_word, f"{out_word:090x} {sums_word:060x} {mant_word:018x}", above64))
        above_prev = above64
    return items


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out_dir", type=pathlib.Path)
    args = parser.parse_args()
    rng = np.random.default_rng(SEED)

    queues = {}
    events = dict(search=0, plateau=0, tie=0, frozen=0)
    for slot, *settings in STREAMS:
        queues[slot] = stream_items(rng, events, slot, *settings)

    # Slot round with about one skipped slot in six, as an 11 Msps stream sees
    inputs = []
    expected = []
    gap = 0
    cycle = 0
    while any(queues.values()):
        slot = cycle % NUM_SLOTS
        if queues.get(slot) and rng.random() < 0.83:
            in_word, out_word, _ = queues[slot].pop(0)
            inputs.append(f"{gap} {in_word:063x}")
            expected.append(out_word)
            gap = 0
        else:
            gap += 1
        cycle += 1

    args.out_dir.mkdir(parents=True, exist_ok=True)
    (args.out_dir / "corr_in.txt").write_text("\n".join(inputs) + "\n")
    (args.out_dir / "corr_expected.txt").write_text("\n".join(expected) + "\n")
    print(f"{len(inputs)} inputs over {cycle} cycles, best taken {events['search']} times in "
          f"search and {events['plateau']} in plateau, {events['tie']} plateau ties kept, "
          f"{events['frozen']} samples above the threshold in other states")


if __name__ == "__main__":
    main()
