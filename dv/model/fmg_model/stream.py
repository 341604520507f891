"""Per-stream sample sequences, fixed point, and AXI4-Stream interleaving."""

from dataclasses import dataclass, field

import numpy as np

from . import channel as ch
from .frames import LEVEL_DEFAULT, build_frame, preamble_table
from .params import CLOCK_HZ, INT_BITS, RATE_7MHZ, SAMPLE_W_DEFAULT, TIME_MASK


@dataclass
class StreamSpec:
    tid: int
    cp: int = 64
    frame_cps: tuple = None
    rate: float = RATE_7MHZ
    frames: int = 1
    data_symbols: int = 2
    lead: int = 400
    gap: int = 600
    gap_jitter: int = 64
    gaps: tuple = None
    sui: int = 0
    doppler_hz: float = None
    static_taps: tuple = None
    snr_db: float = None
    cfo: float = 0.0
    sfo_ppm: float = 0.0
    gain: float = 1.0
    level: float = LEVEL_DEFAULT
    rises_db: tuple = None
    time_start: int = 0
    time_step: int = 1
    sample_w: int = SAMPLE_W_DEFAULT
    seed: int = 1
    cycle_offset: int = None


@dataclass
class FrameTruth:
    tid: int
    frame: int
    start_index: int
    start_time: int
    cp: int
    spread: int
    cfo: float
    snr_db: float
    frame_data: object = None


@dataclass
class StreamData:
    spec: StreamSpec
    samples: np.ndarray
    codes: np.ndarray
    truth: list = field(default_factory=list)

    def time_of(self, index):
        return (self.spec.time_start + index * self.spec.time_step) & TIME_MASK


def quantize(samples, sample_w):
    """Round to sign, two integer bits and sample_w - 3 fraction bits, saturating."""
    scale = 2.0 ** (sample_w - 1 - INT_BITS)
    top = 2 ** (sample_w - 1) - 1
    re = np.clip(np.round(samples.real * scale), -top - 1, top).astype(np.int64)
    im = np.clip(np.round(samples.imag * scale), -top - 1, top).astype(np.int64)
    return np.stack([re, im], axis=1)


def pack_tdata(codes):
    re = codes[:, 0] & 0xFFFF
    im = codes[:, 1] & 0xFFFF
    return (im << 16) | re


def build_stream(spec, table=None):
    """Frames through the channel, plus noise, offset, gain and rounding."""
    if table is None:
        table = preamble_table()
    rng = np.random.default_rng(spec.seed)
    pieces = [np.zeros(spec.lead, dtype=complex)]
    position = spec.lead
    truth = []

    for index in range(spec.frames):
        cp = spec.cp if spec.frame_cps is None else spec.frame_cps[index]
        frame = build_frame(table, cp, spec.data_symbols, rng, spec.level)
        if spec.rises_db is not None:
            frame.samples[frame.symbol_starts[0] :] *= 10.0 ** (spec.rises_db[index] / 20.0)
        if spec.gaps is not None:
            gap = spec.gaps[index]
        else:
            gap = spec.gap + (int(rng.integers(0, spec.gap_jitter)) if spec.gap_jitter else 0)
        segment = np.concatenate([frame.samples, np.zeros(gap, dtype=complex)])
        spread = 0
        multipath = None
        if spec.static_taps is not None:
            delays_us, gains_db = spec.static_taps
            multipath = ch.StaticChannel(delays_us, gains_db, spec.rate)
        elif spec.sui:
            multipath = ch.SuiChannel(ch.SUI[spec.sui], spec.rate, rng, spec.doppler_hz)
        if multipath is not None:
            segment = multipath.apply(segment, position / spec.rate)
            spread = multipath.spread
        truth.append(
            FrameTruth(
                tid=spec.tid,
                frame=index,
                start_index=position,
                start_time=0,
                cp=cp,
                spread=spread,
                cfo=spec.cfo,
                snr_db=spec.snr_db,
                frame_data=frame,
            )
        )
        pieces.append(segment)
        position += len(segment)

    clean = np.concatenate(pieces)
    if spec.sfo_ppm:
        ratio = 1.0 + spec.sfo_ppm * 1e-6
        clean = ch.resample(clean, ratio)
        for item in truth:
            item.start_index = int(round(item.start_index / ratio))
    received = ch.rotate(clean, spec.cfo, phase=rng.uniform(0, 2 * np.pi))
    if spec.snr_db is not None:
        noise_power = spec.level**2 / 10.0 ** (spec.snr_db / 10.0)
        received = received + ch.awgn(len(received), noise_power, rng)
    received = received * spec.gain

    codes = quantize(received, spec.sample_w)
    data = StreamData(spec=spec, samples=received, codes=codes, truth=truth)
    for item in truth:
        item.start_time = data.time_of(item.start_index)
    return data


@dataclass
class Beats:
    cycle: np.ndarray
    tid: np.ndarray
    tdata: np.ndarray
    tuser: np.ndarray
    index: np.ndarray


def ideal_cycles(count, rate, offset):
    """Arrival cycle of each sample for a jitter-free stream at rate."""
    step = np.arange(count, dtype=np.int64) * int(CLOCK_HZ)
    return offset + step // int(rate)


def interleave(streams, idle_gaps=()):
    """Merge streams onto one bus, one beat a cycle.

    A beat that meets a busy cycle or an idle gap moves to the next free
    cycle. Ties go to the lower stream number.
    """
    cycles = []
    tids = []
    indices = []
    for data in streams:
        spec = data.spec
        offset = spec.tid if spec.cycle_offset is None else spec.cycle_offset
        count = len(data.codes)
        cycles.append(ideal_cycles(count, spec.rate, offset))
        tids.append(np.full(count, spec.tid))
        indices.append(np.arange(count))
    cycle = np.concatenate(cycles)
    tid = np.concatenate(tids)
    index = np.concatenate(indices)
    order = np.lexsort((index, tid, cycle))
    cycle, tid, index = cycle[order], tid[order], index[order]

    gaps = sorted(idle_gaps)
    actual = np.empty_like(cycle)
    free = 0
    gap_pos = 0
    for position, wanted in enumerate(cycle.tolist()):
        slot = max(wanted, free)
        while gap_pos < len(gaps) and slot >= gaps[gap_pos][1]:
            gap_pos += 1
        if gap_pos < len(gaps) and gaps[gap_pos][0] <= slot:
            slot = gaps[gap_pos][1]
        actual[position] = slot
        free = slot + 1

    by_tid = {data.spec.tid: data for data in streams}
    tdata = np.empty(len(cycle), dtype=np.int64)
    tuser = np.empty(len(cycle), dtype=object)
    for stream_tid, data in by_tid.items():
        mask = tid == stream_tid
        packed = pack_tdata(data.codes)
        tdata[mask] = packed[index[mask]]
        spec = data.spec
        tuser[mask] = [(spec.time_start + i * spec.time_step) & TIME_MASK for i in index[mask].tolist()]
    return Beats(cycle=actual, tid=tid, tdata=tdata, tuser=tuser, index=index)


def ingress_accepts(beats, depth=4, slots=32, phase=0):
    """Which beats the input FIFOs take, for a case whose cycle 0 has slot phase.

    In every cycle the pop and the full check both see the count from before
    the cycle, so a pop does not make room for a beat in the same cycle. Only
    a burst that fills a FIFO depends on this rule.
    """
    count = {}
    next_cycle = {}
    accepted = np.ones(len(beats.cycle), dtype=bool)

    def slots_between(tid, first, last):
        """Slot cycles of tid in [first, last)."""
        if last <= first:
            return 0
        first_slot = first + ((tid + phase - first) % slots)
        return 0 if first_slot >= last else (last - 1 - first_slot) // slots + 1

    for position, (cycle, tid) in enumerate(zip(beats.cycle.tolist(), beats.tid.tolist())):
        queued = count.get(tid, 0)
        queued = max(0, queued - slots_between(tid, next_cycle.get(tid, 0), cycle))
        before = queued
        if (cycle - tid - phase) % slots == 0 and before:
            queued -= 1
        if before < depth:
            queued += 1
        else:
            accepted[position] = False
        count[tid] = queued
        next_cycle[tid] = cycle + 1
    return accepted
