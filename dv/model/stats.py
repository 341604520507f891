#!/usr/bin/env python3
"""Start-error, ISI-free and residual-CFO figures of the model on a case."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from fmg_model import casefile, metrics  # noqa: E402
from fmg_model.receiver import StreamConfig  # noqa: E402

TIME_MODULUS = 1 << 64


def read_truth(path):
    frames = []
    with open(path) as handle:
        for line in handle:
            tid, frame, start_index, start_time, cp, spread, cfo, snr = line.split()
            frames.append(
                {
                    "tid": int(tid),
                    "start_time": int(start_time, 16),
                    "cp": int(cp),
                    "spread": int(spread),
                    "cfo": float(cfo),
                }
            )
    return frames


def signed_steps(later, earlier, step):
    difference = (later - earlier) % TIME_MODULUS
    if difference >= TIME_MODULUS // 2:
        difference -= TIME_MODULUS
    return difference // step


def match(case_dir, name):
    """Pair every FRAME of the model with the true frame nearest in time."""
    paths = casefile.case_paths(case_dir, name)
    settings = casefile.read_cfg(paths["cfg"])
    truth = read_truth(paths["truth"])
    records = casefile.read_records(paths["exp"])
    pairs = []
    for record in records:
        if record["kind"] != "FRAME":
            continue
        tid = record["tid"]
        step = settings[("time_step", tid)]
        candidates = [item for item in truth if item["tid"] == tid]
        errors = [signed_steps(record["start_time"], item["start_time"], step) for item in candidates]
        nearest = int(np.argmin(np.abs(errors)))
        config = StreamConfig()
        config.backoff = (settings[("placement", tid)] >> 8) & 0x3F
        pairs.append((record, candidates[nearest], errors[nearest], config.backoff))
    return truth, records, pairs


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True)
    parser.add_argument("--dir", default="build/cases")
    args = parser.parse_args(argv)

    truth, records, pairs = match(args.dir, args.case)
    settings = casefile.read_cfg(casefile.case_paths(args.dir, args.case)["cfg"])
    false = sum(value for (key, _), value in settings.items() if key == "false")
    if not pairs:
        print(f"{args.case}: {len(truth)} frames sent, none found, {false} false detections")
        return 1 if truth else 0

    errors = np.array([error for _, _, error, _ in pairs])
    window = np.array([error - backoff for _, _, error, backoff in pairs])
    cp = np.array([item["cp"] for _, item, _, _ in pairs])
    spread = np.array([item["spread"] for _, item, _, _ in pairs])
    residual = np.array([record["cfo"] - item["cfo"] for record, item, _, _ in pairs])
    isi_free = metrics.isi_free(window, cp, spread)

    print(f"{args.case}: {len(truth)} frames sent, {len(pairs)} found, {false} false detections")
    print(f"  start error RMS {metrics.start_error_rms(errors, np.zeros_like(errors)):.3f}, mean {errors.mean():+.3f} samples")
    print(f"  ISI-free windows {100 * isi_free.mean():.2f}%")
    print(f"  residual CFO RMS {100 * np.sqrt(np.mean(residual**2)):.3f}%, worst {100 * np.abs(residual).max():.3f}% of a spacing")
    return 0


if __name__ == "__main__":
    sys.exit(main())
