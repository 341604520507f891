import numpy as np

from fmg_model import stream as st
from fmg_model.params import RATE_7MHZ, RATE_10MHZ, TIME_MASK


def test_quantize_rounds_and_saturates():
    samples = np.array([0.5 + 0.25j, -4.5 - 0.0001j, 3.9999 + 1j / 8192 * 0.6, 1j / 8192 * 0.4])
    codes = st.quantize(samples, 16)
    assert codes.tolist() == [[4096, 2048], [-32768, -1], [32767, 1], [0, 0]]
    codes12 = st.quantize(np.array([0.5 + 10j]), 12)
    assert codes12.tolist() == [[256, 2047]]


def test_pack_tdata():
    codes = np.array([[-1, 2], [0x1234, -0x1234]])
    assert st.pack_tdata(codes).tolist() == [0x0002FFFF, 0xEDCC1234]


def test_time_counter_wraps():
    spec = st.StreamSpec(tid=3, frames=1, data_symbols=1, time_start=TIME_MASK - 9, time_step=3, seed=2)
    data = st.build_stream(spec)
    assert data.time_of(0) == TIME_MASK - 9
    assert data.time_of(3) == TIME_MASK
    assert data.time_of(4) == 2
    beats = st.interleave([data])
    times = beats.tuser.tolist()
    assert times[:5] == [TIME_MASK - 9, TIME_MASK - 6, TIME_MASK - 3, TIME_MASK, 2]
    assert data.truth[0].start_time == (TIME_MASK - 9 + 3 * spec.lead) & TIME_MASK


def test_single_stream_has_ideal_timing():
    spec = st.StreamSpec(tid=0, frames=1, data_symbols=1, cycle_offset=5)
    data = st.build_stream(spec)
    beats = st.interleave([data])
    expected = [5 + (i * 425) // 8 for i in range(len(data.codes))]
    assert beats.cycle.tolist() == expected
    assert beats.index.tolist() == list(range(len(data.codes)))


def test_interleave_one_beat_a_cycle_in_order():
    streams = [
        st.build_stream(st.StreamSpec(tid=tid, rate=RATE_10MHZ, frames=1, data_symbols=1, seed=tid, cycle_offset=0))
        for tid in range(32)
    ]
    beats = st.interleave(streams)
    assert len(np.unique(beats.cycle)) == len(beats.cycle)
    assert np.all(np.diff(beats.cycle) > 0)
    for data in streams:
        mask = beats.tid == data.spec.tid
        assert beats.index[mask].tolist() == list(range(len(data.codes)))
        assert beats.tdata[mask].tolist() == st.pack_tdata(data.codes).tolist()
        # a beat is never early and the bus keeps up at 83% load
        ideal = st.ideal_cycles(len(data.codes), RATE_10MHZ, 0)
        delay = beats.cycle[mask] - ideal
        assert delay.min() >= 0 and delay.max() < 32


def test_idle_gap_holds_beats():
    streams = [st.build_stream(st.StreamSpec(tid=tid, frames=1, data_symbols=1, seed=tid)) for tid in range(4)]
    beats = st.interleave(streams, idle_gaps=[(1000, 3000)])
    assert not np.any((beats.cycle >= 1000) & (beats.cycle < 3000))
    after = beats.cycle[beats.cycle >= 3000]
    # everything held in the gap leaves back to back
    held = 0
    for data in streams:
        ideal = st.ideal_cycles(len(data.codes), RATE_7MHZ, data.spec.tid)
        held += int(np.sum((ideal >= 1000) & (ideal < 3000)))
    assert held > 100
    assert np.array_equal(after[:held], 3000 + np.arange(held))


def test_truth_places_frames():
    spec = st.StreamSpec(tid=1, frames=3, data_symbols=2, cp=32, gap=500, gap_jitter=0, lead=100)
    data = st.build_stream(spec)
    length = 256 + 32
    frame_length = 5 * length + 500
    assert [item.start_index for item in data.truth] == [100, 100 + frame_length, 100 + 2 * frame_length]
    first = data.truth[0]
    received = data.samples[100 : 100 + 2 * length]
    sent = first.frame_data.samples[: 2 * length]
    # equal up to the carrier's starting phase
    rotation = received[0] / sent[0]
    assert np.isclose(abs(rotation), 1.0)
    assert np.allclose(received, rotation * sent, atol=1e-12)


def test_snr_and_gain():
    spec = st.StreamSpec(tid=0, frames=1, data_symbols=1, lead=20000, snr_db=10.0, gain=2.0, seed=11)
    data = st.build_stream(spec)
    noise = data.samples[:20000]
    expected = (0.25**2 / 10.0) * 4.0
    assert abs(np.mean(np.abs(noise) ** 2) / expected - 1.0) < 0.05


def make_beats(cycles, tids):
    count = len(cycles)
    return st.Beats(
        cycle=np.array(cycles),
        tid=np.array(tids),
        tdata=np.zeros(count, dtype=np.int64),
        tuser=np.zeros(count, dtype=object),
        index=np.arange(count),
    )


def test_ingress_fifo_drops_a_burst():
    # six beats of stream 5 in cycles 40 to 45 meet no slot of stream 5 (37, 69)
    beats = make_beats(list(range(40, 46)), [5] * 6)
    assert st.ingress_accepts(beats).tolist() == [True] * 4 + [False] * 2

    # the slot in cycle 69 frees one entry for a beat in cycle 70, not for one in 69
    beats = make_beats(list(range(40, 44)) + [69, 70], [5] * 6)
    assert st.ingress_accepts(beats).tolist() == [True] * 4 + [False, True]

    # a full FIFO refuses the beat of its own slot cycle, then has room
    beats = make_beats(list(range(33, 40)), [5] * 7)
    assert st.ingress_accepts(beats).tolist() == [True] * 4 + [False, True, False]
    assert st.ingress_accepts(beats, phase=1).tolist() == [True] * 4 + [False, False, True]
