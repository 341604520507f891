#!/usr/bin/env python3
"""Fine-timing test cases and their expected decisions, in floating point."""

import argparse
import os
from dataclasses import dataclass, field

import numpy as np

FFT_N = 256
SCALE = 1 << 13
CP_LENGTH = {0: 64, 1: 32, 2: 16, 3: 8}
DECISION_LATENCY = 26400
FAR_MAX = 224
CYCLE_MOD = 1 << 20
TIME_MOD = 1 << 64
INDEX_MOD = 1 << 32
HISTORY = 1024
SEED = 20261220

# Peak and threshold margins below which the fixed-point result may differ
PEAK_MARGIN = 1e-3
ARRIVAL_MARGIN = 2e-3

# Jobs whose start follows the metric peak, to observe the pseudo-path
PSEUDO_PROBES = (16, 18, 19, 23)

# Without a reference this job's input is periodic, so every position ties
TIE_JOB = 31


@dataclass
class Job:
    stream: int
    epoch: int
    predicted_end: int
    valid_from: int
    cfo: int
    rms_exponent: int
    cp_sel: int
    thr128: int
    alpha_shift: int
    pseudo_enable: int
    lam: int
    search_half: int
    xcorr_early: int
    arrival_shift: int
    backoff: int
    symbols: int
    far_reach: int = 224
    push_cycle: int = 0
    stale: int = 0
    # 0: sample F must still be in the history, 1: must be gone, 2: either
    lost_rule: int = 0


@dataclass
class Stream:
    index0: int
    time0: int
    time_step: int
    arrival0: int
    arrival_step: int
    samples: np.ndarray = field(default_factory=lambda: np.zeros(0, dtype=complex))
    start_count: int = 0
    cap_count: int = 0
    # Leading samples the history has not written since reset, index0 onwards
    fresh: int = 0


def preamble(rng):
    """Section A and B bodies from a random QPSK table, unit RMS.

    Section A takes the conjugated table, as the standard does, so the far
    scan sees no correlation with section B's reference ahead of a path.
    """
    k = np.arange(FFT_N)
    signed = np.where(k < FFT_N // 2, k, k - FFT_N)
    used = (np.abs(signed) <= 100) & (signed != 0)
    table = np.where(used, rng.choice([-1, 1], FFT_N) + 1j * rng.choice([-1, 1], FFT_N), 0)
    section_a = np.fft.ifft(np.where(signed % 4 == 0, np.conj(table), 0))
    section_b = np.fft.ifft(np.where(signed % 2 == 0, table, 0))
    section_a /= np.sqrt(np.mean(np.abs(section_a) ** 2))
    section_b /= np.sqrt(np.mean(np.abs(section_b) ** 2))
    return section_a, section_b


def with_prefix(body, cp):
    return np.concatenate([body[FFT_N - cp:], body])


def quantize(values):
    re = np.clip(np.round(values.real * SCALE), -32768, 32767)
    im = np.clip(np.round(values.imag * SCALE), -32768, 32767)
    return re + 1j * im


def rms_exponent(samples, end, cp):
    """As the scheduler derives it from R128 at the first peak."""
    window = samples[end - 127 - cp:end + 1]
    energy = int(np.sum(window.real.astype(np.int64) ** 2 + window.imag.astype(np.int64) ** 2))
    if energy == 0:
        return -12
    top = energy.bit_length() - 1
    return int(min(2, max(-12, (top - 33) // 2)))


def sign(values):
    return np.where(values >= 0, 1.0, -1.0)


def expected_decision(job, stream, ref, ref_ready=True):
    cp = CP_LENGTH[job.cp_sel]
    search = min(job.search_half, 32)
    early = min(job.xcorr_early, 48)
    end = (job.predicted_end - stream.index0) % INDEX_MOD
    valid_from = (job.valid_from - stream.index0 + (1 << 31)) % INDEX_MOD - (1 << 31)
    first = end - search - early - 511 - 2 * cp

    # Derotated buffer y and its pseudo-path copy z, by relative index
    count = len(stream.samples)
    index = np.arange(count)
    increment = job.cfo * 8
    y = stream.samples * np.exp(-2j * np.pi * increment * (index - first) / (1 << 24))
    y = np.where(index >= valid_from, y, 0)
    gain = 2.0 ** (job.rms_exponent - job.alpha_shift) if (job.pseudo_enable and ref_ready) else 0.0
    start = end - 255 - cp - job.lam
    z = y.copy()
    for m in range(256 + cp):
        z[start + m] += gain * ref[(m - cp) % 256]

    # Combined metric over the search range
    positions = np.arange(end - search, end + search + 1)
    metric = np.zeros(len(positions))
    for n, d in enumerate(positions):
        k = np.arange(128 + cp)
        a = y[d - 256 - cp - k]
        a_lag = y[d - 384 - cp - k]
        b = z[d - k]
        b_lag = z[d - k - 128]
        p = np.sum(a * np.conj(a_lag)) + np.sum(b * np.conj(b_lag))
        r = np.sum(np.abs(a) ** 2) + np.sum(np.abs(b) ** 2)
        metric[n] = np.abs(p) ** 2 / r ** 2 if r > 0 else 0.0
    # An exact tie, as a periodic input gives, goes to the earliest position
    tied = np.flatnonzero(metric >= metric.max() * (1 - 1e-12))
    best = int(tied[0])
    peak = int(positions[best])
    peak_metric = metric[best]
    others = np.delete(metric, best)
    if len(tied) > 1 or len(others) == 0 or peak_metric == 0:
        peak_margin = 1.0
    else:
        peak_margin = (peak_metric - others.max()) / peak_metric
    threshold = job.thr128 / 65536.0
    found = peak_metric >= threshold and peak_metric > 0
    found_margin = abs(peak_metric - threshold) / max(threshold, 1e-12)

    result = dict(found=int(found), check=1, frac=0, start_index=0, window_index=0, far=0,
                  near_start_index=0, near_start_time=0, near_frac=0, near_release=0,
                  start_time=0, release=0, metric=0, metric_exact=0, low_metric=0,
                  peak_margin=peak_margin, found_margin=found_margin,
                  peak_pos=peak - (first - 4))
    if found_margin < PEAK_MARGIN:
        result["check"] = 0
    if not found:
        return result
    if peak_margin < PEAK_MARGIN:
        result["check"] = 0

    # First arrival on the clean buffer
    frac = 0
    arrival = 0
    if ref_ready:
        taps = sign(ref[:128].real) - 1j * sign(ref[:128].imag)
        lags = np.arange(-early, 16)
        power = np.zeros(len(lags))
        for n, lag in enumerate(lags):
            window = y[peak - 255 + lag:peak - 255 + lag + 128]
            power[n] = np.abs(np.sum(window * taps)) ** 2
        largest = power.max()
        level = largest * 2.0 ** (-job.arrival_shift)
        hit = int(np.argmax(power >= level))
        arrival = int(lags[hit])
        if level > 0:
            near = np.abs(power - level) / level < ARRIVAL_MARGIN
            if job.arrival_shift == 0:
                near[int(np.argmax(power))] = False
            if np.any(near):
                result["check"] = 0
        if 0 < hit < len(lags) - 1:
            before, at, after = power[hit - 1], power[hit], power[hit + 1]
            curvature = before - 2 * at + after
            if curvature < 0:
                delta = (before - after) / (2 * curvature)
                delta = min(max(delta, -0.5), 0.5 - 1e-12)
                frac = int(np.floor(delta * 128 + 0.5))
                frac = min(max(frac, -64), 63)
    # Far lags: both 64-tap halves must reach half the maximum, 4 |cf|^2 each
    reach = min(job.far_reach, FAR_MAX)
    far = 0
    far_arrival = 0
    far_frac = 0
    if ref_ready and reach > early and largest > 0:
        far_lags = np.arange(-reach, -early)
        halves = np.zeros((2, len(far_lags)))
        for half in range(2):
            half_taps = taps[64 * half:64 * half + 64]
            for n, lag in enumerate(far_lags):
                start = peak - 255 + lag + 64 * half
                halves[half, n] = 4 * np.abs(np.sum(y[start:start + 64] * half_taps)) ** 2
        far_level = largest / 2
        weaker = halves.min(axis=0)
        if np.any(np.abs(weaker - far_level) / far_level < ARRIVAL_MARGIN):
            result["check"] = 0
        hits = np.flatnonzero(weaker >= far_level)
        if len(hits):
            far = 1
            hit = int(hits[0])
            far_arrival = int(far_lags[hit])
            far_sum = halves.sum(axis=0)
            if 0 < hit < len(far_lags) - 1:
                before, at, after = far_sum[hit - 1], far_sum[hit], far_sum[hit + 1]
                curvature = before - 2 * at + after
                if curvature < 0:
                    delta = (before - after) / (2 * curvature)
                    delta = min(max(delta, -0.5), 0.5 - 1e-12)
                    far_frac = int(np.floor(delta * 128 + 0.5))
                    far_frac = min(max(far_frac, -64), 63)

    # A start never written since reset takes the time of the stream's first sample
    def placement(lag):
        body_rel = peak - 255 + lag
        start_rel = body_rel - 256 - 2 * cp
        end_rel = body_rel + 255
        timed_rel = max(start_rel, stream.fresh)
        return (start_rel,
                (stream.index0 + start_rel) % INDEX_MOD,
                (stream.time0 + timed_rel * stream.time_step) % TIME_MOD,
                (stream.arrival0 + end_rel * stream.arrival_step + DECISION_LATENCY) % CYCLE_MOD)

    # With a far path the windows, and a lost start, go to the near peak
    near_lag = arrival
    near_frac = frac
    if far:
        best = int(np.argmax(power))
        near_lag = int(lags[best])
        ordered = np.sort(power)
        if ordered[-1] > 0 and (ordered[-1] - ordered[-2]) / ordered[-1] < ARRIVAL_MARGIN:
            result["check"] = 0
        near_frac = 0
        if 0 < best < len(lags) - 1:
            before, at, after = power[best - 1], power[best], power[best + 1]
            curvature = before - 2 * at + after
            if curvature < 0:
                delta = (before - after) / (2 * curvature)
                delta = min(max(delta, -0.5), 0.5 - 1e-12)
                near_frac = min(max(int(np.floor(delta * 128 + 0.5)), -64), 63)
    near_start_rel, near_start, near_time, near_release = placement(near_lag)
    start_rel, start_index, start_time, release = placement(far_arrival if far else arrival)
    body = peak - 255 + near_lag
    result.update(
        far=far,
        far_arrival=far_arrival,
        start_rel=start_rel,
        near_start_rel=near_start_rel,
        near_start_index=near_start,
        near_start_time=near_time,
                near_frac=near_frac,
        near_release=near_release,
        frac=far_frac if far else frac,
        arrival=arrival,
        start_index=start_index,
        window_index=(stream.index0 + body - job.backoff) % INDEX_MOD,
        start_time=start_time,
        release=release,
        metric=min(31, int(np.floor(32 * peak_metric))),
        metric_exact=int(32 * peak_metric >= 32.02 or
                         0.02 <= 32 * peak_metric - np.floor(32 * peak_metric) <= 0.98),
        low_metric=int(peak_metric < 2 * threshold),
    )
    return result


def probe_pseudo_path(job, stream, ref):
    """Pick lambda and alpha so the decision moves with the pseudo-path.

    With no early reach and the smallest arrival fraction, the first lag
    passes and the start follows the metric peak itself, so a wrong gain or
    offset of the injected copy shows up in the start index. A halved gain
    counts twice.
    """
    job.xcorr_early = 0
    job.arrival_shift = 7
    job.pseudo_enable = 1
    best = (-1, 0, 0)
    for alpha in range(2):
        for lam in range(0, 48, 3):
            job.alpha_shift = alpha
            job.lam = lam
            nominal = expected_decision(job, stream, ref)
            if not (nominal["found"] and nominal["check"]):
                continue
            score = 0
            for exponent, offset, weight in ((-1, 0, 2), (1, 0, 1), (0, 1, 1), (0, -1, 1)):
                job.rms_exponent += exponent
                job.lam += offset
                other = expected_decision(job, stream, ref)
                job.rms_exponent -= exponent
                job.lam -= offset
                score += weight * int(other["start_index"] != nominal["start_index"])
            if score > best[0]:
                best = (score, alpha, lam)
    job.alpha_shift = best[1]
    job.lam = best[2]


def make_stream(rng, section_a, section_b, cp, level, paths, snr_db, cfo, pre, index0):
    """Noise, then a long preamble and a few data symbols through the paths."""
    data = []
    for _ in range(4):
        symbol = np.fft.ifft(rng.choice([-1, 1], FFT_N) + 1j * rng.choice([-1, 1], FFT_N))
        data.append(with_prefix(symbol / np.sqrt(np.mean(np.abs(symbol) ** 2)), cp))
    frame = np.concatenate([with_prefix(section_a, cp), with_prefix(section_b, cp)] + data)
    total = pre + len(frame) + 300
    sent = np.zeros(total, dtype=complex)
    sent[pre:pre + len(frame)] = frame * level
    received = np.zeros(total, dtype=complex)
    for delay, gain in paths:
        received[delay:] += gain * sent[:total - delay]
    n = np.arange(total)
    received *= np.exp(2j * np.pi * cfo * (n + index0) / FFT_N)
    if snr_db is not None:
        noise_rms = level / (10 ** (snr_db / 20))
        received += noise_rms / np.sqrt(2) * (rng.standard_normal(total) + 1j * rng.standard_normal(total))
    return quantize(received)


def build_cases(seed, worst=False, ref_ready=True):
    rng = np.random.default_rng(seed)
    # A separate generator, so the older cases keep their samples
    reach_rng = np.random.default_rng(seed + 1)
    section_a, section_b = preamble(rng)
    ref = quantize(section_b * 0.5)
    jobs = []
    streams = []
    expected = []

    # Per case: cp_sel, alpha, lambda, paths, snr, pseudo, arrival shift
    settings = []
    for cp_sel in range(4):
        for alpha in range(4):
            settings.append((cp_sel, alpha, [17, 33, 6, 50][alpha], "single", 30.0, 1, 2))
    settings += [
        (1, 1, 33, "two", 10.0, 1, 2),
        (1, 1, 33, "two", 20.0, 1, 3),
        (0, 1, 33, "two", 10.0, 1, 2),
        (2, 2, 20, "two", 15.0, 1, 2),
        (3, 3, 10, "two", None, 1, 1),
        (0, 0, 0, "single", None, 0, 2),
        (1, 2, 33, "single", 5.0, 1, 2),
        (2, 1, 40, "two", 10.0, 1, 4),
        (3, 0, 64, "single", 12.0, 1, 2),
        (0, 3, 120, "two", 18.0, 1, 2),
        (1, 1, 33, "strong_echo", 25.0, 1, 2),
        (2, 0, 8, "single", 20.0, 0, 0),
        (3, 2, 33, "two", 10.0, 1, 3),
        (0, 1, 33, "single", 10.0, 1, 2),
        (1, 0, 33, "noise", 10.0, 1, 2),
        (2, 3, 33, "single", 10.0, 1, 2),
    ]
    if worst:
        settings = [(0, s[1], s[2], s[3], s[4], s[5], s[6]) for s in settings]
    for number, (cp_sel, alpha, lam, kind, snr, pseudo, shift) in enumerate(settings):
        stream_id = number % 32
        cp = CP_LENGTH[cp_sel]
        level = float(rng.uniform(0.08, 0.4))
        cfo = float(rng.uniform(-0.3, 0.3))
        if kind == "single":
            paths = [(0, np.exp(2j * np.pi * rng.uniform()))]
        elif kind == "two":
            paths = [(0, 0.8 * np.exp(2j * np.pi * rng.uniform())),
                     (int(rng.integers(2, max(3, cp // 2))), 0.5 * np.exp(2j * np.pi * rng.uniform()))]
        elif kind == "strong_echo":
            paths = [(0, 0.4 * np.exp(2j * np.pi * rng.uniform())),
                     (5, 0.9 * np.exp(2j * np.pi * rng.uniform()))]
        else:
            paths = [(0, 0.0)]
        pre = int(rng.integers(300, 500))
        index0 = int(rng.integers(0, INDEX_MOD)) if number % 5 else INDEX_MOD - pre - 300
        samples = make_stream(rng, section_a, section_b, cp, level, paths, snr, cfo, pre, index0)
        if number == TIE_JOB and not ref_ready:
            cfo = 0.0
            period = quantize(level * (rng.choice([-1, 1], 128) + 1j * rng.choice([-1, 1], 128)))
            samples = np.tile(period, len(samples) // 128 + 1)[:len(samples)]

        # Time counters cross a 2^32 boundary or wrap between the start and the latest sample
        step = int(rng.integers(1, 8))
        if number % 7 == 0:
            time0 = TIME_MOD - (pre + 200) * step
        elif number % 7 == 3:
            time0 = (int(rng.integers(1, 1 << 31)) << 32) - (pre + 200) * step
        else:
            time0 = int(rng.integers(0, 1 << 62)) * 4
        stream = Stream(index0=index0, time0=time0, time_step=step,
                        arrival0=int(rng.integers(0, CYCLE_MOD)), arrival_step=38, samples=samples)
        true_end = pre + 2 * cp + 511
        end = true_end + int(rng.integers(-4, 5))
        search = int(rng.choice([0, 8, 16, 24, 32, 40]))
        early = int(rng.choice([8, 16, 24, 32, 48, 60]))
        if worst:
            search, early = 32, 48
        search_used = min(search, 32)
        early_used = min(early, 48)
        stream.start_count = end + search_used + 17
        oldest = end - search_used - early_used - 515 - 2 * cp
        stream.cap_count = min(len(samples), oldest + HISTORY)
        valid_from = index0 + (pre + 100 if number % 6 == 3 else 0)
        job = Job(stream=stream_id, epoch=number % 16, predicted_end=(index0 + end) % INDEX_MOD,
                  valid_from=valid_from % INDEX_MOD,
                  cfo=int(round(cfo * (1 << 13))), rms_exponent=rms_exponent(samples, true_end, cp),
                  cp_sel=cp_sel, thr128=int(0.4 * 65536), alpha_shift=alpha, pseudo_enable=pseudo,
                  lam=lam, search_half=search, xcorr_early=early, arrival_shift=shift,
                  backoff=int(rng.integers(0, 8)), symbols=4,
                  far_reach=int(reach_rng.choice([224, 224, 255, 200, 160, 40, 0])))
        if worst:
            job.far_reach = 224
        job.stale = 1 if number in (9, 21) and not worst else 0
        # M is exactly 1 on the periodic input, so a THR128 of one half puts
        # it exactly on the low-metric boundary (2 THR128 = 1 is not low)
        if number == TIE_JOB and not ref_ready:
            job.thr128 = 0x8000
        if number in PSEUDO_PROBES and not worst and ref_ready:
            probe_pseudo_path(job, stream, ref)
        jobs.append(job)
        streams.append(stream)
        result = expected_decision(job, stream, ref, ref_ready)
        if result["far"]:
            stream.cap_count = min(stream.cap_count, result["start_rel"] + HISTORY)
        expected.append(result)
    return jobs, streams, expected, ref


# Far cases: cp_sel, lead of the first path, cycles a sample, E, R, S, kind, lost rule
FAR_CASES = (
        # First path 0 to 220 samples ahead of an echo 1.4 dB stronger, 11 Msps
    [(1, lead, 38, 32, 224, 16, "far", 0) for lead in (0, 20, 40, 60, 80, 100, 120, 150, 180, 200, 220)]
    # and at 8 Msps, up to 160
    + [(1, lead, 53, 32, 224, 16, "far", 0) for lead in (10, 45, 90, 136, 160)]
    + [(0, lead, 53, 48, 224, 32, "far", 0) for lead in (70, 140, 160)]
    # A strong single path: its replicas 128 and 64 + CP lags ahead must not fire
    + [(0, 0, 38, 16, 224, 16, "single", 0), (1, 0, 53, 16, 224, 32, "single", 0)]
    # Metric peak at the late edge and a late arrival, e beyond the buffer
    + [(0, 0, 38, 48, 224, 32, "edge", 0), (0, 0, 53, 48, 224, 32, "edge", 0)]
    # Noise, a first path too weak, the scan turned off, a path beyond the reach
    + [(1, 0, 38, 32, 224, 16, "noise", 0), (1, 100, 38, 32, 224, 16, "weak", 0),
       (1, 100, 38, 32, 32, 16, "far", 0), (1, 150, 38, 32, 100, 16, "far", 0)]
    # More prefixes and the first lag past the early reach
    + [(2, 110, 38, 24, 224, 8, "far", 0), (3, 50, 38, 8, 224, 24, "far", 0),
       (0, 200, 53, 32, 224, 24, "far", 0), (1, 33, 38, 32, 224, 0, "far", 0)]
    # Last in the queue with its far start overwritten before it is read
    + [(0, 220, 38, 16, 224, 32, "far", 1)]
)


# Aligned far load: 32 jobs at the largest settings, a first path 220
# samples ahead at 11 Msps or 160 ahead at 8 Msps, the start lost or not
ALIGNED_FAR = {11: (220, 38), 8: (160, 53)}

# Early reaches of the two sweep sets, odd values included, 32 jobs each
SWEEP_EARLY = (range(0, 32), range(17, 49))


def build_far_cases(seed, worst=False, sweep=None, aligned=None):
    rng = np.random.default_rng(seed)
    section_a, section_b = preamble(rng)
    ref = quantize(section_b * 0.5)
    jobs, streams, expected = [], [], []
    cases = FAR_CASES
    if worst:
        # Largest settings, first path just past the early reach: the far hit
        # comes in the last groups and every job reads its start from the history
        cases = [(0, int(lead), 38, 48, 224, 32, "far", 2) for lead in rng.integers(62, 72, 32)]
    elif aligned is not None:
        lead, step = ALIGNED_FAR[aligned]
        cases = [(0, lead, step, 48, 224, 32, "far", 2)] * 32
    elif sweep is not None:
        # Every early reach at the largest other settings, with a first path
        # 12 to 20 samples past it, so every pairing of lags and every far
        # boundary is met and most jobs read their far start
        cases = [(0, early + int(rng.integers(12, 21)), 38, early, 224, 32, "far", 2)
                 for early in SWEEP_EARLY[sweep]]
    for number, (cp_sel, lead, step, early, reach, search, kind, lost_rule) in enumerate(cases):
        cp = CP_LENGTH[cp_sel]
        level = float(rng.uniform(0.15, 0.35))
        cfo = float(rng.uniform(-0.3, 0.3))
        phase = np.exp(2j * np.pi * rng.uniform(size=2))
        if kind == "far":
            paths = [(0, 0.85 * phase[0]), (lead, phase[1])]
        elif kind == "weak":
            paths = [(0, 0.6 * phase[0]), (lead, phase[1])]
        elif kind == "noise":
            paths = [(0, 0.0)]
        else:
            paths = [(0, phase[0])]
        if lead == 0 and kind == "far":
            paths = [(0, phase[0])]
        pre = int(rng.integers(300, 400))
        index0 = int(rng.integers(0, INDEX_MOD))
        samples = make_stream(rng, section_a, section_b, cp, level, paths, 25.0, cfo, pre, index0)
        time_step = int(rng.integers(1, 8))
        stream = Stream(index0=index0, time0=int(rng.integers(0, 1 << 62)) * 4, time_step=time_step,
                        arrival0=int(rng.integers(0, CYCLE_MOD)), arrival_step=step, samples=samples)
        # The correlator's prediction follows the stronger, later path
        end = pre + 2 * cp + 511 + max(delay for delay, _ in paths)
        if kind == "edge":
            end -= search + 14
        else:
            end += int(rng.integers(-3, 4))
        stream.start_count = end + search + 17
        oldest = end - search - early - 515 - 2 * cp
        stream.cap_count = min(len(samples), oldest + HISTORY)
        job = Job(stream=number, epoch=number % 16, predicted_end=(index0 + end) % INDEX_MOD,
                  valid_from=index0, cfo=int(round(cfo * (1 << 13))),
                  rms_exponent=rms_exponent(samples, end, cp), cp_sel=cp_sel,
                  thr128=int(0.4 * 65536), alpha_shift=1, pseudo_enable=1, lam=33,
                  search_half=search, xcorr_early=early, arrival_shift=2,
                  backoff=int(rng.integers(0, 8)), symbols=4, far_reach=reach, lost_rule=lost_rule)
        result = expected_decision(job, stream, ref)
        if result["far"] and lost_rule == 0:
            stream.cap_count = min(stream.cap_count, result["start_rel"] + HISTORY)
        elif lost_rule == 1:
            stream.cap_count = len(samples)
        jobs.append(job)
        streams.append(stream)
        expected.append(result)
    return jobs, streams, expected, ref


# Streams fresh from reset: cp_sel, paths as (delay, gain), E, R, S, and the
# position of the stream's first sample relative to the first path's preamble
FRESH_CASES = (
    # Preamble 2 samples after the first sample, the early reach looks before it
    (1, ((0, 1.0),), 48, 224, 16, -2),
    (3, ((0, 1.0),), 32, 224, 32, 0),
    # Section A's prefix cut by the reset: the near start was never written
    (1, ((0, 1.0),), 32, 224, 16, 5),
    (0, ((0, 1.0),), 48, 224, 32, 40),
    # A far first path whose start was never written, so near placement
    (1, ((0, 0.85), (100, 1.0)), 32, 224, 16, 30),
    (0, ((0, 0.85), (150, 1.0)), 48, 224, 32, 10),
    # and one whose near start is before the first sample too
    (1, ((0, 0.85), (60, 1.0)), 32, 224, 16, 80),
    # A far first path just after the first sample, the span starts before it
    (1, ((0, 0.85), (100, 1.0)), 32, 224, 16, -10),
    (2, ((0, 0.85), (120, 1.0)), 24, 224, 8, -3),
)

# Leading samples before the first preamble, enough for the widest reach
FRESH_PAD = 600


def build_fresh_cases(seed):
    rng = np.random.default_rng(seed)
    section_a, section_b = preamble(rng)
    ref = quantize(section_b * 0.5)
    jobs, streams, expected = [], [], []
    for number, (cp_sel, delays, early, reach, search, cut) in enumerate(FRESH_CASES):
        cp = CP_LENGTH[cp_sel]
        level = float(rng.uniform(0.15, 0.35))
        cfo = float(rng.uniform(-0.3, 0.3))
        paths = [(delay, gain * np.exp(2j * np.pi * rng.uniform())) for delay, gain in delays]
        pre = FRESH_PAD
        fresh = pre + cut
        samples = make_stream(rng, section_a, section_b, cp, level, paths, 25.0, cfo, pre, 0)
        # The sample index starts at 0 on the first sample written, and what the
        # history holds before it is left random by the testbench
        samples[:fresh] = 0
        index0 = (INDEX_MOD - fresh) % INDEX_MOD
        stream = Stream(index0=index0, time0=int(rng.integers(0, 1 << 62)) * 4,
                        time_step=int(rng.integers(1, 8)), arrival0=int(rng.integers(0, CYCLE_MOD)),
                        arrival_step=38, samples=samples, fresh=fresh)
        end = pre + 2 * cp + 511 + max(delay for delay, _ in delays) + int(rng.integers(-3, 4))
        stream.start_count = end + search + 17
        stream.cap_count = len(samples)
        job = Job(stream=number, epoch=number % 16, predicted_end=(index0 + end) % INDEX_MOD,
                  valid_from=0, cfo=int(round(cfo * (1 << 13))),
                  rms_exponent=rms_exponent(samples, end, cp), cp_sel=cp_sel,
                  thr128=int(0.4 * 65536), alpha_shift=1, pseudo_enable=1, lam=33,
                  search_half=search, xcorr_early=early, arrival_shift=2,
                  backoff=int(rng.integers(0, 8)), symbols=4, far_reach=reach)
        result = expected_decision(job, stream, ref)
        # A start before the first sample sets lost, a far one with near placement
        job.lost_rule = int(result["found"] and result["start_rel"] < fresh)
        jobs.append(job)
        streams.append(stream)
        expected.append(result)
    return jobs, streams, expected, ref


def write_cases(out, jobs, streams, expected, ref):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "ref.txt"), "w") as handle:
        for value in ref:
            handle.write(f"{int(value.real)} {int(value.imag)}\n")
    with open(os.path.join(out, "jobs.txt"), "w") as handle:
        handle.write(f"{len(jobs)}\n")
        for job, stream in zip(jobs, streams):
            handle.write(
                f"{job.stream} {job.epoch} {job.predicted_end} {job.valid_from} {job.cfo} "
                f"{job.rms_exponent} {job.cp_sel} {job.thr128} {job.alpha_shift} "
                f"{job.pseudo_enable} {job.lam} {job.search_half} {job.xcorr_early} "
                f"{job.arrival_shift} {job.backoff} {job.symbols} {job.stale} "
                f"{stream.index0} {stream.time0:x} {stream.time_step} {stream.arrival0} "
                f"{stream.arrival_step} {len(stream.samples)} {stream.start_count} "
                f"{stream.cap_count} {job.far_reach} {stream.fresh}\n")
    with open(os.path.join(out, "samples.txt"), "w") as handle:
        for stream in streams:
            for value in stream.samples:
                handle.write(f"{int(value.real)} {int(value.imag)}\n")
    with open(os.path.join(out, "expected.txt"), "w") as handle:
        for job, result in zip(jobs, expected):
            handle.write(
                f"{job.stale} {result['found']} {result['check']} {result['start_index']} "
                f"{result['window_index']} {result['start_time']:x} {result['frac']} "
                f"{result['release']} {result['metric']} {result['low_metric']} "
                f"{result['metric_exact']} {result['far']} {job.lost_rule} "
                f"{result['near_start_index']} {result['near_start_time']:x} "
                f"{result['near_frac']} {result['near_release']}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--worst", action="store_true",
                        help="widest search, reach and prefix on every job")
    parser.add_argument("--no-reference", action="store_true",
                        help="jobs served before any reference is built")
    parser.add_argument("--far", action="store_true",
                        help="first paths ahead of a stronger echo, replicas and edges")
    parser.add_argument("--sweep", type=int, choices=range(len(SWEEP_EARLY)),
                        help="early reach sweep set at the largest other settings")
    parser.add_argument("--aligned-far", type=int, choices=sorted(ALIGNED_FAR),
                        help="32 aligned far jobs at this rate in Msps")
    parser.add_argument("--fresh", action="store_true",
                        help="streams whose first sample since reset falls near the preamble")
    args = parser.parse_args()
    if args.fresh:
        jobs, streams, expected, ref = build_fresh_cases(args.seed)
    elif args.far or args.sweep is not None or args.aligned_far is not None:
        jobs, streams, expected, ref = build_far_cases(args.seed, args.worst, args.sweep,
                                                       args.aligned_far)
    else:
        jobs, streams, expected, ref = build_cases(args.seed, args.worst, not args.no_reference)
    write_cases(args.out, jobs, streams, expected, ref)
    for number, (job, result) in enumerate(zip(jobs, expected)):
        print(f"job {number:2d} stream {job.stream:2d} cp {CP_LENGTH[job.cp_sel]:2d} "
              f"found {result['found']} check {result['check']} arrival {result.get('arrival', 0):3d} "
              f"far {result['far']} {result.get('far_arrival', 0):4d} "
              f"frac {result['frac']:4d} metric {result['metric']:2d} "
              f"peak margin {result['peak_margin']:.4f} peak pos {result['peak_pos']}")


if __name__ == "__main__":
    main()
