#!/usr/bin/env python3
"""Writes the model-checked test cases of Flamingo-OFDMRX."""

import argparse
import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from fmg_model import casefile  # noqa: E402
from fmg_model.expected import stream_records  # noqa: E402
from fmg_model.frames import preamble_table, section_b_freq  # noqa: E402
from fmg_model.params import CLOCK_HZ, MOBILE_DOPPLER_HZ, RATE_7MHZ, RATE_10MHZ, TIME_MASK  # noqa: E402
from fmg_model.receiver import DECISION_LATENCY, WINDOW_CYCLES, Reference, StreamConfig, StreamModel, table_codes_from  # noqa: E402
from fmg_model.stream import StreamSpec, build_stream, ingress_accepts, interleave  # noqa: E402

CP_SEL = {64: 0, 32: 1, 16: 2, 8: 3}

# search restarts only after the FRAME has left and the last window is read,
# and the next preamble must start well after that
SETTLE_SAMPLES = 700


@dataclass
class CaseStream:
    spec: StreamSpec
    config: StreamConfig
    next_config: StreamConfig = None


@dataclass
class Case:
    name: str
    about: str
    streams: list = field(default_factory=list)
    sample_w: int = 16
    idle_gaps: tuple = ()
    large: bool = False
    committed: bool = False


def stream(tid, cp=64, rate=RATE_7MHZ, frames=2, config=None, next_cp=None, **options):
    """A stream spec and its register set, with a gap long enough to re-arm.

    next_cp changes the prefix of every frame after the first, with the
    CONFIG write that the testbench makes when the first FRAME arrives.
    """
    config = config or StreamConfig()
    config.cp_sel = CP_SEL[cp]
    longest = max(cp, next_cp or cp)
    period = 256 + longest
    latency = int(np.ceil(DECISION_LATENCY * rate / CLOCK_HZ))
    gap = SETTLE_SAMPLES + max(0, latency - config.symbols * period)
    options.setdefault("gap", gap)
    options.setdefault("seed", 1000 + tid)
    next_config = None
    if next_cp is not None:
        next_config = replace(config, cp_sel=CP_SEL[next_cp])
        options["frame_cps"] = (cp,) + (next_cp,) * (frames - 1)
    spec = StreamSpec(tid=tid, cp=cp, rate=rate, frames=frames, data_symbols=config.symbols - 1, **options)
    return CaseStream(spec, config, next_config)


def small_cases():
    cases = [
        Case("smoke", "one stream, 8 Msps, 1/4 prefix, 30 dB, small CFO", [stream(0, snr_db=30.0, cfo=0.1)], committed=True),
        Case(
            "prefixes",
            "the four prefixes side by side at 8 Msps and 25 dB",
            [stream(tid, cp=cp, snr_db=25.0, cfo=-0.2) for tid, cp in enumerate((64, 32, 16, 8))],
            committed=True,
        ),
        Case(
            "prefix_change",
            "stream 1 moves from a 1/4 to a 1/16 prefix after its first frame while stream 0 runs on",
            [stream(0, snr_db=25.0, frames=3), stream(1, snr_db=25.0, frames=3, next_cp=16)],
        ),
        Case(
            "rates",
            "8 and 11 Msps streams in SUI-1 at 20 dB",
            [stream(0, rate=RATE_7MHZ, sui=1, snr_db=20.0), stream(1, cp=16, rate=RATE_10MHZ, sui=1, snr_db=20.0)],
        ),
        Case(
            "sui3",
            "four streams of SUI-3 at 10 dB, the target condition on a few frames",
            [stream(tid, sui=3, snr_db=10.0, frames=3, cfo=0.05 * tid) for tid in range(4)],
        ),
        Case(
            "mobile",
            "SUI-3 at the mobile 277.8 Hz Doppler and 10 dB",
            [
                stream(0, sui=3, doppler_hz=MOBILE_DOPPLER_HZ, snr_db=10.0, cfo=0.7),
                stream(1, rate=RATE_10MHZ, sui=3, doppler_hz=MOBILE_DOPPLER_HZ, snr_db=10.0, cfo=-0.4),
            ],
        ),
        Case(
            "cfo_wrap",
            "offsets at the +-1 wrap of the lag-128 angle and near the +-2 range edge",
            [stream(tid, snr_db=30.0, cfo=cfo) for tid, cfo in enumerate((1.0, -1.0, 0.985, -1.02, 1.9))],
        ),
        Case(
            "time_wrap",
            "sample times that wrap through zero inside the preamble, steps 1 and 1000",
            [
                stream(0, snr_db=30.0, time_start=TIME_MASK - 499),
                stream(1, cp=32, snr_db=30.0, time_start=TIME_MASK - 400 * 1000, time_step=1000),
            ],
            committed=True,
        ),
        Case(
            "echo",
            "SUI-6 delays with the 14 us echo 1 dB above the first path, 1/8 prefix",
            [
                stream(0, cp=32, snr_db=25.0, static_taps=((0.0, 14.0, 20.0), (0.0, 1.0, -8.0))),
                stream(1, cp=32, rate=RATE_10MHZ, snr_db=25.0, static_taps=((0.0, 14.0, 20.0), (0.0, 1.0, -8.0))),
            ],
            committed=True,
        ),
        Case(
            "first_sample",
            "a preamble that starts on the first sample the stream processes",
            [stream(0, snr_db=30.0, lead=0), stream(1, cp=8, rate=RATE_10MHZ, snr_db=30.0, lead=0)],
            committed=True,
        ),
        Case(
            "first_sample_far",
            "preambles a few samples after the first sample, behind a first path the far scan finds",
            [
                stream(
                    0,
                    cp=32,
                    snr_db=25.0,
                    lead=4,
                    static_taps=((0.0, 14.0), (0.0, 1.0)),
                    config=StreamConfig(xcorr_early=48),
                ),
                stream(
                    1,
                    cp=8,
                    rate=RATE_10MHZ,
                    snr_db=25.0,
                    lead=6,
                    static_taps=((0.0, 20.0), (0.0, 1.0)),
                    config=StreamConfig(xcorr_early=48),
                ),
                stream(2, cp=16, rate=RATE_10MHZ, snr_db=25.0, lead=1, config=StreamConfig(xcorr_early=48)),
            ],
        ),
        Case(
            "levels",
            "SUI-3 at 15 dB with stream levels spread over 24 dB",
            [stream(tid, sui=3, snr_db=15.0, gain=2.0 ** (-tid)) for tid in range(5)],
        ),
        Case(
            "slip",
            "a 250 ppm digitizer clock error over twenty symbols, so the pilots call slips",
            [stream(0, snr_db=30.0, sfo_ppm=250.0, config=StreamConfig(symbols=20))],
        ),
        Case(
            "narrow",
            "SAMPLE_W = 12 build on two streams",
            [stream(0, snr_db=25.0), stream(1, cp=16, rate=RATE_10MHZ, snr_db=25.0)],
            sample_w=12,
        ),
        Case(
            "noise_only",
            "noise alone on two streams, which must give no record and no false detection",
            [stream(0, frames=0, lead=12000, snr_db=0.0), stream(1, rate=RATE_10MHZ, frames=0, lead=12000, snr_db=0.0)],
        ),
        Case(
            "burst",
            "an idle gap in the lead noise whose held beats overflow the input FIFOs",
            [stream(tid, rate=RATE_10MHZ, snr_db=25.0, frames=1) for tid in range(4)],
            idle_gaps=((3000, 3400),),
        ),
    ]
    return cases


def large_cases(part=0):
    """Cases generated at test time into build/, never committed."""
    seed = 50000 + 1000 * part
    return [
        Case(
            "load32",
            "32 streams at 11 Msps, 1/32 prefix, 20 dB, the full ingress and FFT load",
            [stream(tid, cp=8, rate=RATE_10MHZ, snr_db=20.0, seed=seed + tid) for tid in range(32)],
            large=True,
        ),
        Case(
            "aligned32",
            "32 streams at 11 Msps and 1/4 prefix with frames aligned to the same sample",
            [
                stream(tid, cp=64, rate=RATE_10MHZ, snr_db=25.0, gap_jitter=0, cycle_offset=0, seed=seed + tid)
                for tid in range(32)
            ],
            large=True,
        ),
        Case(
            "target_sui3",
            "SUI-3 at 10 dB on 4 streams, 50 frames each (one part of the target run)",
            [stream(tid, sui=3, snr_db=10.0, frames=50, seed=seed + tid, cfo=0.1) for tid in range(4)],
            large=True,
        ),
        Case(
            "target_mobile",
            "mobile SUI-3 at 10 dB on 4 streams, 50 frames each (residual CFO target)",
            [
                stream(tid, sui=3, doppler_hz=MOBILE_DOPPLER_HZ, snr_db=10.0, frames=50, seed=seed + tid, cfo=0.3)
                for tid in range(4)
            ],
            large=True,
        ),
    ]


# Top-level verification cases


def matrix_cases():
    return [
        Case(
            "matrix",
            "single-stream matrix: SUI-1 at 10 and 30 dB, SUI-3 at 30 dB and 11 Msps at 1/4, 1/8 and 1/32",
            [
                stream(0, sui=1, snr_db=10.0, frames=2, cfo=0.1),
                stream(1, sui=1, snr_db=30.0, frames=2, cfo=-0.3),
                stream(2, sui=3, snr_db=30.0, frames=2, cfo=0.2),
                stream(3, cp=64, rate=RATE_10MHZ, snr_db=25.0, frames=2, cfo=0.4),
                stream(4, cp=32, rate=RATE_10MHZ, snr_db=25.0, frames=2, cfo=-0.1),
                stream(5, cp=8, rate=RATE_10MHZ, snr_db=25.0, frames=2, cfo=0.6),
            ],
        ),
        Case(
            "restarts",
            "two streams with six frames each for restarts in every state and inside bursts, one undisturbed",
            [
                stream(0, cp=32, snr_db=25.0, frames=6, cfo=0.15),
                stream(1, cp=64, rate=RATE_10MHZ, snr_db=25.0, frames=6, cfo=-0.25),
                stream(2, cp=16, snr_db=25.0, frames=4, cfo=0.3),
            ],
        ),
        Case(
            "late",
            "one stream at 0.5 Msps, so every decision is ready after its release cycle",
            [stream(0, rate=0.5e6, snr_db=30.0, frames=1, lead=300, cfo=0.1)],
        ),
        Case(
            "sfo100",
            "a 100 ppm digitizer clock error over a burst of 100 symbols",
            [stream(0, snr_db=30.0, frames=1, sfo_ppm=100.0, config=StreamConfig(symbols=100))],
        ),
        Case(
            "slip_restart",
            "a 350 ppm clock error whose first slip is called well clear of 0.5 sample, for a restart on its way",
            [stream(0, snr_db=30.0, frames=2, sfo_ppm=350.0, seed=1002, config=StreamConfig(symbols=10))],
        ),
        Case(
            "slip11",
            "an 11 Msps stream at 1/8 prefix with a 250 ppm clock error over 30 symbols, inside the drift limit",
            [stream(0, cp=32, rate=RATE_10MHZ, snr_db=30.0, frames=1, sfo_ppm=250.0, config=StreamConfig(symbols=30))],
        ),
        Case(
            "slip_reach",
            "an 8 Msps stream at 1/32 prefix whose FCH calls a slip while symbol 1 completes inside the slip's posting time",
            [
                stream(
                    0,
                    cp=8,
                    snr_db=30.0,
                    frames=1,
                    sfo_ppm=1970.0,
                    config=StreamConfig(symbols=8, backoff=13),
                )
            ],
        ),
        Case(
            "level_sweep",
            "SUI-1 at 30 dB with stream levels from full scale down in 9 dB steps",
            [stream(tid, sui=1, snr_db=30.0, gain=2.0 ** (-1.5 * tid), cfo=0.05 * tid) for tid in range(8)],
        ),
        Case(
            "sui6",
            "SUI-6 with its standard tap powers, so the first path is the strongest",
            [
                stream(0, cp=32, sui=6, snr_db=25.0, frames=3),
                stream(1, cp=64, rate=RATE_10MHZ, sui=6, snr_db=25.0, frames=3),
            ],
        ),
        Case(
            "aligned8",
            "eight streams at 11 Msps with frames aligned to the same sample, so their jobs queue together",
            [
                stream(tid, cp=32, rate=RATE_10MHZ, snr_db=25.0, frames=2, gap_jitter=0, cycle_offset=0, seed=83000 + tid)
                for tid in range(8)
            ],
        ),
        Case(
            "random8",
            "eight streams with random prefix, rate, channel, SNR, CFO, level and fine-timing settings",
            random_streams(8, 81000),
        ),
    ]


def random_streams(count, seed):
    rng = np.random.default_rng(seed)
    streams = []
    for tid in range(count):
        config = StreamConfig(
            alpha_shift=int(rng.integers(0, 4)),
            lam=int(rng.integers(16, 64)),
            search_half=int(rng.integers(16, 33)),
            xcorr_early=int(rng.integers(16, 49)),
        )
        cp = int(rng.choice((64, 32, 16, 8)))
        next_cp = int(rng.choice((64, 32, 16, 8))) if tid % 4 == 3 else None
        streams.append(
            stream(
                tid,
                cp=cp,
                rate=RATE_10MHZ if rng.integers(0, 2) else RATE_7MHZ,
                frames=2,
                config=config,
                next_cp=next_cp,
                sui=int(rng.integers(0, 4)),
                snr_db=float(rng.uniform(15.0, 30.0)),
                cfo=float(rng.uniform(-1.5, 1.5)),
                gain=float(2.0 ** rng.uniform(-2.0, 0.0)),
                seed=seed + tid,
            )
        )
    return streams


def renumbered(item, tid):
    """The same stream on another TID, at its own arrival cycles."""
    offset = item.spec.tid if item.spec.cycle_offset is None else item.spec.cycle_offset
    return replace(item, spec=replace(item.spec, tid=tid, cycle_offset=offset))


def matrix_large_cases(part=0):
    seed = 70000 + 1000 * part
    return [
        Case(
            "random32",
            "32 streams with random prefix, rate, channel, SNR, CFO, level and fine-timing settings",
            random_streams(32, 82000),
            large=True,
        ),
        Case(
            "random32_15",
            "stream 15 of random32 alone, as stream 0",
            [renumbered(random_streams(32, 82000)[15], 0)],
        ),
        Case(
            "aligned32_far",
            "32 aligned streams at 11 Msps and 1/4 prefix at the largest search and early reach",
            [
                stream(
                    tid,
                    cp=64,
                    rate=RATE_10MHZ,
                    snr_db=25.0,
                    gap_jitter=0,
                    cycle_offset=0,
                    seed=seed + tid,
                    config=StreamConfig(search_half=32, xcorr_early=48),
                )
                for tid in range(32)
            ],
            large=True,
        ),
        Case(
            "target_nodrop",
            "32 streams at 11 Msps, 1/32 prefix, 20 frames each of FCH and one symbol (one part of the no-drop run)",
            [
                stream(tid, cp=8, rate=RATE_10MHZ, snr_db=20.0, frames=20, seed=seed + tid, config=StreamConfig(symbols=2))
                for tid in range(32)
            ],
            large=True,
        ),
    ]


# Level rise after the first peak


def level_rise_cases():
    # A data symbol's RMS is 4 dB under the preamble's, so the symbols are scaled
    # 4 dB more than the rise. The gain keeps the 20 dB frame clear of the input range.
    return [
        Case(
            "level_rise",
            "one stream whose symbols have an RMS 12 dB and then 20 dB above their preamble's",
            [stream(0, snr_db=30.0, frames=3, gain=0.25, rises_db=(16.0, 24.0, 0.0), cfo=0.1)],
        ),
    ]


def replace_cases():
    # SYMBOLS reaches far past each burst, so the second preamble is found
    # while the first frame is still read. The window then in the reader runs
    # over the new burst and calls a slip, which must not move the new frame.
    # The stream has no noise, so that windows over the gaps hold zeros, and
    # seed 2482 draws gaps of 263 and 3,013 samples, which leaves the second
    # frame room for all its windows.
    item = stream(0, frames=2, config=StreamConfig(symbols=12), gap=0, gap_jitter=3500, seed=2482)
    item.spec = replace(item.spec, data_symbols=2)
    return [
        Case("replace_slip", "a frame replaced while its last started window calls a slip", [item]),
        Case(
            "replace_order",
            "a late FRAME decided on the last sample of a window of the frame it replaces",
            [order_stream()],
        ),
        Case(
            "replace_order32",
            "the same at 3.3 Msps on stream 3 of 32, with a weaker first path found by the far scan",
            [order_echo_stream()],
        ),
    ]


# Records of a replaced frame against the new FRAME


def order_stream():
    # At 0.5 Msps a decision is late, so the new FRAME falls due two cycles after
    # it. Symbol 6 of the first frame ends on the sample that posts the second
    # frame's job, so its record reaches the output buffer after that FRAME.
    # One more sample of gap moves the window clear.
    item = stream(0, cp=8, rate=0.5e6, frames=2, config=StreamConfig(symbols=12), gaps=(476, 3000), seed=5000)
    item.spec = replace(item.spec, data_symbols=2)
    return item


def order_echo_stream():
    # The first path lies 1.5 dB under an echo 164 samples later. Symbol 4 of
    # the first frame ends on the sample that posts the second frame's job.
    # There is no noise because most windows lie over the gaps, and the phase
    # of a noise-only window is not held to the model's within its bound.
    config = StreamConfig(symbols=12, xcorr_early=48, far_reach=224)
    item = stream(
        3,
        cp=32,
        rate=3.3e6,
        frames=2,
        config=config,
        cfo=-0.201,
        seed=30021,
        lead=300,
        gaps=(522, 4500),
        static_taps=((0.0, 164 / 3.3), (-1.5, 0.0)),
    )
    item.spec = replace(item.spec, data_symbols=0)
    return item


# FRAMEs that wait behind an earlier FRAME of their stream


def queued_stream(tid, frames, seed, lead=400):
    """Preamble-only bursts at 11 Msps and 1/32, each starting 2 to 20 samples after
    the search sample of the one before, so every decision comes while the previous
    FRAME still waits for its release.
    """
    rng = np.random.default_rng(seed)
    cp = 8
    config = StreamConfig(search_half=0, symbols=0)
    # The search sample lies 60 + CP samples past the end of such a burst at BACKOFF 4
    gaps = tuple(60 + cp + int(rng.integers(2, 21)) for _ in range(frames - 1)) + (1500,)
    cfo = float(rng.uniform(-0.45, 0.45))
    return stream(
        tid, cp=cp, rate=RATE_10MHZ, frames=frames, config=config, snr_db=30.0, cfo=cfo, seed=seed, lead=lead, gaps=gaps
    )


def stalled_stream(tid, seed, close=False):
    """Two bursts of the FCH and one symbol, 1,600 to 2,600 samples apart.

    With close, every second burst starts within 150 samples of sample 2,700, so
    that a stall that ends soon after the last release leaves their windows unread
    but not yet overwritten.
    """
    rng = np.random.default_rng(seed)
    cp = (32, 16, 8)[tid % 3]
    length = 4 * (256 + cp)
    if close:
        lead = int(rng.integers(300, 701))
        spacing = 2700 + int(rng.integers(0, 151)) - lead
    else:
        spacing = int(rng.integers(1600, 2601))
        lead = int(rng.integers(300, 701))
    gaps = (spacing - length, 1500)
    cfo = float(rng.uniform(-0.45, 0.45))
    return stream(
        tid,
        cp=cp,
        rate=RATE_10MHZ,
        frames=2,
        config=StreamConfig(symbols=2),
        snr_db=30.0,
        cfo=cfo,
        seed=seed,
        lead=lead,
        gaps=gaps,
    )


def held_frame_cases():
    return [
        Case(
            "queue_single",
            "three preamble-only frames on one stream, each decided while the previous FRAME waits",
            [queued_stream(0, 3, 91000)],
            committed=True,
        ),
        Case(
            "queue_eight",
            "the same on eight streams at once",
            [queued_stream(tid, 3, 91100 + tid) for tid in range(8)],
        ),
        Case(
            "queue_narrow",
            "queue_single's stream on the SAMPLE_W = 12 build",
            [queued_stream(0, 3, 91000)],
            sample_w=12,
        ),
        Case(
            "queue_stall",
            "eight streams at 11 Msps with two frames each, for a sink stalled over every release",
            [stalled_stream(tid, 91200 + tid) for tid in range(8)],
        ),
        Case(
            "queue_stall_near",
            "the same with the second frames close together, so that their symbols are read after the stall",
            [stalled_stream(tid, 91500 + tid, close=True) for tid in range(8)],
        ),
        Case(
            "queue_drop",
            "six preamble-only frames about 600 samples apart on one stream, for a FRAME shown and five waiting",
            [queued_stream(0, 6, 91300)],
            committed=True,
        ),
        Case(
            "queue_drop_two",
            "five such frames on stream 0 behind a FRAME of stream 1 that is due first, so five wait",
            [queued_stream(0, 5, 91400), queued_stream(1, 1, 91401, lead=300)],
        ),
    ]


def all_cases(part=0):
    cases = small_cases() + large_cases(part) + matrix_cases() + matrix_large_cases(part) + level_rise_cases()
    cases += replace_cases() + held_frame_cases()
    return {case.name: case for case in cases}


def settings(case, datas, beats, drops, results):
    rows = [
        ("num_streams", -1, len(case.streams)),
        ("sample_w", -1, case.sample_w),
        ("num_beats", -1, len(beats.cycle)),
        ("last_cycle", -1, int(beats.cycle[-1]) if len(beats.cycle) else 0),
        ("slot_phase", -1, 0),
    ]
    for item, data in zip(case.streams, datas):
        spec = item.spec
        registers = item.config.registers()
        rows += [
            ("enable", spec.tid, 1),
            ("cp", spec.tid, spec.cp),
            ("rate_hz", spec.tid, int(spec.rate)),
            ("time_start", spec.tid, spec.time_start),
            ("time_step", spec.tid, spec.time_step),
            ("samples", spec.tid, len(data.codes)),
            ("overflow", spec.tid, drops[spec.tid]),
            ("frames", spec.tid, len(results[spec.tid].frames)),
            ("false", spec.tid, len(results[spec.tid].false_detections)),
            ("config", spec.tid, registers["CONFIG"]),
            ("threshold", spec.tid, registers["THRESHOLD"]),
            ("placement", spec.tid, registers["PLACEMENT"]),
        ]
        if item.next_config is not None:
            rows.append(("config_next", spec.tid, item.next_config.registers()["CONFIG"]))
    return rows


def generate(case, out_dir):
    table = preamble_table()
    table_codes = table_codes_from(section_b_freq(table))
    reference = Reference(table_codes)

    datas = [build_stream(item.spec, table) for item in case.streams]
    beats = interleave(datas, case.idle_gaps)
    accepted = ingress_accepts(beats)

    records = []
    truth = []
    drops = {}
    results = {}
    for item, data in zip(case.streams, datas):
        spec = item.spec
        mask = (beats.tid == spec.tid) & accepted
        kept = beats.index[mask]
        drops[spec.tid] = int(np.sum(beats.tid == spec.tid)) - len(kept)
        times = [data.time_of(index) for index in kept.tolist()]
        # Each window may also wait for one window of every other stream at the FFT
        model = StreamModel(
            data.codes[kept],
            item.config,
            reference,
            spec.rate,
            case.sample_w,
            next_cfg=item.next_config,
            arrival_cycles=beats.cycle[mask],
            fft_wait=WINDOW_CYCLES * (len(case.streams) - 1),
        )
        result = model.run()
        results[spec.tid] = result
        records += stream_records(spec.tid, result, times, beats.cycle[mask])
        truth += data.truth

    os.makedirs(out_dir, exist_ok=True)
    paths = casefile.case_paths(out_dir, case.name)
    casefile.write_beats(paths["beats"], beats)
    casefile.write_cfg(paths["cfg"], settings(case, datas, beats, drops, results))
    casefile.write_truth(paths["truth"], truth)
    casefile.write_records(paths["exp"], records)
    casefile.write_table(paths["table"], table_codes)
    return paths


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", action="append", help="case name (repeatable); default every small case")
    parser.add_argument("--out", default="build/cases", help="output folder")
    parser.add_argument("--large", action="store_true", help="also every large case")
    parser.add_argument("--committed", action="store_true", help="only the cases kept in the repository")
    parser.add_argument("--part", type=int, default=0, help="seed part of the large cases")
    parser.add_argument("--list", action="store_true", help="print the cases and exit")
    args = parser.parse_args(argv)

    cases = all_cases(args.part)
    if args.list:
        for case in cases.values():
            kind = "large" if case.large else "committed" if case.committed else "small"
            print(f"{case.name:14s} {kind:9s} {case.about}")
        return 0

    if args.committed:
        chosen = [case for case in cases.values() if case.committed]
    elif args.case:
        unknown = [name for name in args.case if name not in cases]
        if unknown:
            parser.error(f"unknown case {', '.join(unknown)}")
        chosen = [cases[name] for name in args.case]
    else:
        chosen = [case for case in cases.values() if args.large or not case.large]

    for case in chosen:
        paths = generate(case, args.out)
        print(f"{case.name}: {paths['beats']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
