"""Model results as the integer record fields of the output."""

import numpy as np

from .params import USED
from .receiver import DECISION_LATENCY, ONE, REL_MAX, round_half_up

CARRIER_MAX = 32767


def phase_field(phase):
    """Signed 16 bits with pi = 2^15, so +pi wraps to -2^15."""
    value = round_half_up(phase * 32768 / np.pi) & 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def carrier_field(values):
    re = np.clip(np.floor(values.real * ONE + 0.5), -CARRIER_MAX - 1, CARRIER_MAX).astype(int)
    im = np.clip(np.floor(values.imag * ONE + 0.5), -CARRIER_MAX - 1, CARRIER_MAX).astype(int)
    return re, im


def symbol_frac_field(delta):
    return int(np.clip(round_half_up(128 * delta), -128, 127))


def ambiguity_field(symbol):
    """0 compared, 1 ambiguous, 2 optional, 3 ambiguous and its window time not defined."""
    if symbol.optional:
        return 2
    if symbol.window_free:
        return 3
    return int(symbol.ambiguous)


def quality_field(decision):
    """far, late, low and metric as bits 7, 6, 5 and 4:0; the model never sets late."""
    return (decision.far << 7) | (decision.low << 5) | decision.metric_field


def stream_records(tid, result, times, arrival_cycles):
    """FRAME, SYMBOL and SC lines of one stream, in the stream's own order.

    times and arrival_cycles give the input time and the case cycle of
    every sample the block processes, by its sample index. Each real is an
    output field divided by its LSB, so it converts back exactly.
    """
    records = []
    for frame in result.frames:
        decision = frame.decision
        last_b = decision.section_b_body + 255
        release = int(arrival_cycles[last_b]) + DECISION_LATENCY if last_b < len(arrival_cycles) else -1
        cfo = decision.cfo_field / ONE
        records.append(
            {
                "kind": "FRAME",
                "tid": tid,
                "frame": frame.frame_count,
                "start_time": times[max(decision.start_index, 0)],
                "start_index": decision.start_index,
                "frac": decision.frac_field / 128,
                "cfo": cfo,
                "quality": quality_field(decision),
                "release": release,
                "peak_margin": decision.peak_margin,
                "arrival_margin": decision.arrival_margin,
                "settled": int(frame.settled),
                "ambiguous": int(decision.low_ambiguous),
                "lost": decision.lost,
            }
        )
        for symbol in frame.symbols:
            alternate = symbol.window if symbol.alternate is None else symbol.alternate
            records.append(
                {
                    "kind": "SYMBOL",
                    "tid": tid,
                    "symbol": symbol.symbol,
                    "start_time": times[symbol.window],
                    "start_index": symbol.window,
                    "frac": symbol_frac_field(symbol.delta) / 128,
                    "cfo": cfo,
                    "phase": phase_field(symbol.phase) * np.pi / 32768,
                    "frame": frame.frame_count,
                    "ambiguous": ambiguity_field(symbol),
                    "alternate_time": times[alternate],
                    # unrounded, for the scoreboard's turn, but kept within half an
                    # LSB of the field's range as the field itself is clipped
                    "delta": float(np.clip(symbol.delta, -128.5 / 128, 127.5 / 128)),
                }
            )
            re, im = carrier_field(symbol.values)
            rel = np.minimum(symbol.rel, REL_MAX).astype(int)
            for position, k in enumerate(USED):
                records.append(
                    {
                        "kind": "SC",
                        "tid": tid,
                        "symbol": symbol.symbol,
                        "k": int(k),
                        "re": re[position] / ONE,
                        "im": im[position] / ONE,
                        "rel": rel[position] / 16,
                        "power": float(symbol.power[position]),
                    }
                )
    return records
