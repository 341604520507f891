"""Writers and readers of the case text files."""

import os


def _hex16(value):
    return format(int(value) & ((1 << 64) - 1), "016x")


def write_beats(path, beats):
    with open(path, "w") as handle:
        for cycle, tid, tdata, tuser in zip(
            beats.cycle.tolist(), beats.tid.tolist(), beats.tdata.tolist(), beats.tuser.tolist()
        ):
            handle.write(f"{cycle} {tid} {tdata & 0xFFFFFFFF:08x} {_hex16(tuser)}\n")


def read_beats(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            cycle, tid, tdata, tuser = line.split()
            rows.append((int(cycle), int(tid), int(tdata, 16), int(tuser, 16)))
    return rows


def write_cfg(path, settings):
    """settings: iterable of (key, tid, value); tid -1 for a global one."""
    with open(path, "w") as handle:
        for key, tid, value in settings:
            handle.write(f"{key} {tid} {_hex16(value)}\n")


def read_cfg(path):
    settings = {}
    with open(path) as handle:
        for line in handle:
            key, tid, value = line.split()
            settings[(key, int(tid))] = int(value, 16)
    return settings


def write_table(path, codes):
    """One 32-bit word a bin for $readmemh: Q in [31:16], I in [15:0]."""
    with open(path, "w") as handle:
        for re, im in codes.tolist():
            handle.write(f"{((im & 0xFFFF) << 16) | (re & 0xFFFF):08x}\n")


def write_truth(path, truth):
    with open(path, "w") as handle:
        for item in truth:
            snr = float("inf") if item.snr_db is None else item.snr_db
            handle.write(
                f"{item.tid} {item.frame} {item.start_index} {_hex16(item.start_time)} "
                f"{item.cp} {item.spread} {item.cfo:e} {snr:e}\n"
            )


# field order of every line kind; times in hex, reals with enough digits to be exact
RECORD_FIELDS = {
    "FRAME": (
        "tid", "frame", "start_time", "start_index", "frac", "cfo", "quality",
        "release", "peak_margin", "arrival_margin", "settled", "ambiguous", "lost",
    ),
    "SYMBOL": (
        "tid", "symbol", "start_time", "start_index", "frac", "cfo", "phase", "frame", "ambiguous",
        "alternate_time", "delta",
    ),
    "SC": ("tid", "symbol", "k", "re", "im", "rel", "power"),
}


def _field_text(name, value):
    if name in ("start_time", "alternate_time"):
        return _hex16(value)
    if isinstance(value, float):
        return f"{value:.9e}"
    return str(value)


def write_records(path, records):
    """records: dicts with a 'kind' from RECORD_FIELDS, in output order."""
    with open(path, "w") as handle:
        for record in records:
            names = RECORD_FIELDS[record["kind"]]
            fields = [_field_text(name, record[name]) for name in names]
            handle.write(" ".join([record["kind"]] + fields) + "\n")


def read_records(path):
    records = []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            record = {"kind": parts[0]}
            if parts[0] == "SC":
                record["power"] = 1.0
            for name, text in zip(RECORD_FIELDS[parts[0]], parts[1:]):
                if name in ("start_time", "alternate_time"):
                    record[name] = int(text, 16)
                elif "." in text or "e" in text:
                    record[name] = float(text)
                else:
                    record[name] = int(text)
            if parts[0] == "SYMBOL":
                record.setdefault("alternate_time", record["start_time"])
                record.setdefault("delta", record["frac"])
            records.append(record)
    return records


def case_paths(out_dir, name):
    base = os.path.join(out_dir, name)
    return {ext: f"{base}.{ext}" for ext in ("beats", "cfg", "truth", "exp", "table")}
