#!/usr/bin/env python3
"""Start-error, ISI-free and residual-CFO figures of the design and the model over target-run parts."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

import stats  # noqa: E402
from fmg_model import casefile, metrics  # noqa: E402

CFO_ONE = 1 << 13


def design_records(path):
    records = []
    with open(path) as handle:
        for line in handle:
            tid, start_time, cfo, _frac = line.split()
            records.append({"kind": "FRAME", "tid": int(tid), "start_time": int(start_time, 16),
                            "cfo": int(cfo) / CFO_ONE})
    return records


def pair(records, truth, settings):
    pairs = []
    for record in records:
        tid = record["tid"]
        step = settings[("time_step", tid)]
        backoff = (settings[("placement", tid)] >> 8) & 0x3F
        candidates = [item for item in truth if item["tid"] == tid]
        errors = [stats.signed_steps(record["start_time"], item["start_time"], step) for item in candidates]
        nearest = int(np.argmin(np.abs(errors)))
        pairs.append((record, candidates[nearest], errors[nearest], backoff))
    return pairs


def figures(pairs):
    errors = np.array([error for _, _, error, _ in pairs])
    window = np.array([error - backoff for _, _, error, backoff in pairs])
    cp = np.array([item["cp"] for _, item, _, _ in pairs])
    spread = np.array([item["spread"] for _, item, _, _ in pairs])
    residual = np.array([record["cfo"] - item["cfo"] for record, item, _, _ in pairs])
    return {
        "found": len(pairs),
        "rms": metrics.start_error_rms(errors, np.zeros_like(errors)),
        "mean": errors.mean(),
        "isi_free": 100 * metrics.isi_free(window, cp, spread).mean(),
        "cfo_rms": 100 * np.sqrt(np.mean(residual**2)),
        "cfo_p999": 100 * np.percentile(np.abs(residual), 99.9),
        "cfo_worst": 100 * np.abs(residual).max(),
    }


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", required=True, help="folder of the parts' case files")
    parser.add_argument("--logs", required=True, help="folder of the design's frame logs")
    parser.add_argument("parts", nargs="+", help="case names of the parts")
    args = parser.parse_args(argv)

    design_pairs = []
    model_pairs = []
    sent = 0
    symbols = 0
    ambiguous_symbols = 0
    ambiguous_lows = 0
    for name in args.parts:
        paths = casefile.case_paths(args.cases, name)
        settings = casefile.read_cfg(paths["cfg"])
        truth = stats.read_truth(paths["truth"])
        sent += len(truth)
        records = [r for r in casefile.read_records(paths["exp"]) if r["kind"] != "SC"]
        model = [r for r in records if r["kind"] == "FRAME"]
        symbols += sum(r["kind"] == "SYMBOL" for r in records)
        ambiguous_symbols += sum(r["ambiguous"] != 0 for r in records if r["kind"] == "SYMBOL")
        ambiguous_lows += sum(r["ambiguous"] for r in model)
        model_pairs += pair(model, truth, settings)
        design_pairs += pair(design_records(os.path.join(args.logs, name + ".frames")), truth, settings)

    print(f"frames sent {sent}")
    print(f"model: {symbols} SYMBOL records, {ambiguous_symbols} ambiguous, {ambiguous_lows} ambiguous low bits "
          "(checked for position and count only)")
    for label, pairs in (("design", design_pairs), ("model", model_pairs)):
        if not pairs:
            print(f"{label}: no frame found")
            return 1
        f = figures(pairs)
        print(f"{label}: found {f['found']}, start error RMS {f['rms']:.3f} mean {f['mean']:+.3f} samples, "
              f"ISI-free {f['isi_free']:.2f}%, residual CFO RMS {f['cfo_rms']:.3f}% 99.9th percentile "
              f"{f['cfo_p999']:.3f}% worst {f['cfo_worst']:.3f}%")
    return 0


if __name__ == "__main__":
    sys.exit(main())
