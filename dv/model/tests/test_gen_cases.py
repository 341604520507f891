import os

import numpy as np
import pytest

import gen_cases
from fmg_model import casefile
from fmg_model.receiver import DECISION_LATENCY

CASES_DIR = os.path.join(os.path.dirname(__file__), "..", "..", "tests", "cases")


@pytest.fixture(scope="module")
def smoke(tmp_path_factory):
    out = tmp_path_factory.mktemp("cases")
    gen_cases.generate(gen_cases.all_cases()["smoke"], str(out))
    return casefile.case_paths(str(out), "smoke")


def test_files_agree(smoke):
    beats = casefile.read_beats(smoke["beats"])
    settings = casefile.read_cfg(smoke["cfg"])
    records = casefile.read_records(smoke["exp"])
    assert settings[("num_beats", -1)] == len(beats)
    assert settings[("last_cycle", -1)] == beats[-1][0]
    assert settings[("samples", 0)] == len(beats)
    cycles = [beat[0] for beat in beats]
    assert cycles == sorted(set(cycles))

    # every FRAME points at a real sample and is due DECISION_LATENCY after section B
    time_of = {beat[3]: position for position, beat in enumerate(beats)}
    frames = [record for record in records if record["kind"] == "FRAME"]
    assert len(frames) == 2
    for frame in frames:
        position = time_of[frame["start_time"]]
        assert position == frame["start_index"]
        last_b = frame["start_index"] + 2 * (256 + 64) - 1
        assert frame["release"] == beats[last_b][0] + DECISION_LATENCY

    symbols = [record for record in records if record["kind"] == "SYMBOL"]
    carriers = [record for record in records if record["kind"] == "SC"]
    assert len(symbols) == 8
    assert len(carriers) == 200 * len(symbols)
    assert [record["k"] for record in carriers[:200]] == list(range(-100, 0)) + list(range(1, 101))


def test_symbol_alternate_time(smoke, tmp_path):
    symbols = [record for record in casefile.read_records(smoke["exp"]) if record["kind"] == "SYMBOL"]
    assert all(record["alternate_time"] == record["start_time"] for record in symbols)

    # a SYMBOL line without the field, as in older case files, has no alternate
    path = tmp_path / "old.exp"
    path.write_text("SYMBOL 0 1 000000000000057c 1404 -2.5e-01 -8.9e-03 -1.9e-01 0 1\n")
    (record,) = casefile.read_records(str(path))
    assert record["alternate_time"] == record["start_time"] == 0x57C


def test_table_file(smoke):
    words = [int(line, 16) for line in open(smoke["table"])]
    assert len(words) == 256
    # section B: odd bins and the guard band stay empty
    assert all(words[b] == 0 for b in range(1, 256, 2))
    assert words[0] == 0 and words[128] == 0
    assert all(words[b] != 0 for b in range(2, 101, 2))


@pytest.mark.parametrize("name", [name for name, case in gen_cases.all_cases().items() if case.committed])
def test_committed_cases_are_current(tmp_path, name):
    gen_cases.generate(gen_cases.all_cases()[name], str(tmp_path))
    fresh = casefile.case_paths(str(tmp_path), name)
    kept = casefile.case_paths(CASES_DIR, name)
    for ext in ("cfg", "truth", "table"):
        assert open(fresh[ext]).read() == open(kept[ext]).read(), ext

    def frame_lines(path):
        return [
            (record["tid"], record["start_index"], record["start_time"], record["release"])
            for record in casefile.read_records(path)
            if record["kind"] == "FRAME"
        ]

    assert frame_lines(fresh["exp"]) == frame_lines(kept["exp"])
    assert len(casefile.read_beats(fresh["beats"])) == len(casefile.read_beats(kept["beats"]))


def test_burst_case_drops_in_the_lead(tmp_path):
    case = gen_cases.all_cases()["burst"]
    paths = gen_cases.generate(case, str(tmp_path))
    settings = casefile.read_cfg(paths["cfg"])
    drops = [settings[("overflow", tid)] for tid in range(4)]
    assert all(count > 0 for count in drops)
    frames = [record for record in casefile.read_records(paths["exp"]) if record["kind"] == "FRAME"]
    assert len(frames) == 4
    truth = {int(line.split()[0]): int(line.split()[3], 16) for line in open(paths["truth"])}
    for frame, count in zip(frames, drops):
        assert frame["start_time"] == truth[frame["tid"]]
        assert frame["start_index"] == 400 - count


def test_stream_levels_are_spread():
    case = gen_cases.all_cases()["levels"]
    gains = [item.spec.gain for item in case.streams]
    assert 20 * np.log10(max(gains) / min(gains)) >= 24.0


def queue_case(tmp_path, name):
    paths = gen_cases.generate(gen_cases.all_cases()[name], str(tmp_path))
    records = casefile.read_records(paths["exp"])
    beats = casefile.read_beats(paths["beats"])
    settings = casefile.read_cfg(paths["cfg"])
    truth = [line.split() for line in open(paths["truth"])]
    return records, beats, settings, truth


@pytest.mark.parametrize("name", ["queue_single", "queue_eight", "queue_drop", "queue_drop_two"])
def test_queued_frames_follow_the_search_sample(tmp_path, name):
    records, beats, settings, truth = queue_case(tmp_path, name)
    frames = [record for record in records if record["kind"] == "FRAME"]
    assert len(frames) == len(truth)
    assert all(frame["settled"] and not frame["ambiguous"] for frame in frames)
    arrival = {}
    for cycle, tid, _, _ in beats:
        arrival.setdefault(tid, []).append(cycle)
    for tid in {frame["tid"] for frame in frames}:
        assert settings[("false", tid)] == 0
        own = [frame for frame in frames if frame["tid"] == tid]
        for earlier, later in zip(own, own[1:]):
            # search sample of a preamble-only frame at 1/32 and BACKOFF 4
            search = earlier["start_index"] + 572 + 3 * 8
            assert 2 <= later["start_index"] - search <= 20
            # the later decision reaches the stream 24 samples after its e, before the
            # earlier FRAME's release when no other job waits
            decided = arrival[tid][later["start_index"] + 527 + 24]
            if name == "queue_single":
                assert decided < earlier["release"]


@pytest.mark.parametrize("name", ["queue_stall", "queue_stall_near"])
def test_stalled_frames_are_spread(tmp_path, name):
    records, beats, settings, truth = queue_case(tmp_path, name)
    frames = [record for record in records if record["kind"] == "FRAME"]
    assert len(frames) == 16
    assert all(frame["settled"] for frame in frames)
    for tid in range(8):
        first, second = [frame for frame in frames if frame["tid"] == tid]
        assert 1600 <= second["start_index"] - first["start_index"] <= 2600
        symbols = [record for record in records if record["kind"] == "SYMBOL" and record["tid"] == tid]
        assert len(symbols) == 4
    # every first frame is due before any second one, so the stall holds them together
    assert max(frame["release"] for frame in frames if frame["frame"] == 0) < min(
        frame["release"] for frame in frames if frame["frame"] == 1
    )
