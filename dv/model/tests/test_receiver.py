import numpy as np
import pytest

from fmg_model import expected, frames, receiver as rx, stream as st
from fmg_model.params import FFT_SIZE, RATE_7MHZ, RATE_10MHZ, USED, bin_of


def clean_stream(table, cp, rate=RATE_7MHZ, cfo=0.0, frames_count=2, **options):
    spec = st.StreamSpec(tid=0, cp=cp, rate=rate, frames=frames_count, data_symbols=3, cfo=cfo, gap=900, seed=21, **options)
    return spec, st.build_stream(spec, table)


def test_keep_bits_examples():
    # the specification's examples at SAMPLE_W = 12
    assert rx.keep_bits(np.array([0x0009, 0x7FF9, -9]), 12).tolist() == [0x0010, 0x7FF0, -16]
    assert rx.keep_bits(np.array([0x0007, -8, 0x7FFF]), 12).tolist() == [0, 0, 0x7FF0]
    assert rx.keep_bits(np.array([123, -32768]), 16).tolist() == [123, -32768]


@pytest.mark.parametrize("cp", [64, 32, 16, 8])
def test_full_match_at_section_ends(table, cp):
    spec, data = clean_stream(table, cp, frames_count=1)
    start = data.truth[0].start_index
    codes = data.codes
    end_a = start + FFT_SIZE + cp - 1
    end_b = end_a + FFT_SIZE + cp
    short = rx.IntSums(codes[:, 0], codes[:, 1], 64, 192 + cp)
    long = rx.IntSums(codes[:, 0], codes[:, 1], 128, 128 + cp)

    # a noise-free periodic section gives |P| = R, up to sample rounding
    assert short.metric()[end_a] == pytest.approx(1.0, abs=2e-3)
    assert long.metric()[end_a] == pytest.approx(1.0, abs=2e-3)
    assert long.metric()[end_b] == pytest.approx(1.0, abs=2e-3)

    # and the metric peaks exactly there
    m64 = short.metric()
    m128 = long.metric()
    assert start + int(np.argmax(m64[start : end_b + 1])) == end_a
    assert start + int(np.argmax(m128[start : end_a + 100])) == end_a

    # R sums the newer samples, so once the FCH (3 dB below the preamble)
    # enters the window M can pass 1 for a few samples after section B
    after_a = m128[end_a + 100 : end_b + 100]
    assert end_a + 100 + int(np.nonzero(after_a >= 1.0 - 2e-3)[0][0]) == end_b
    assert 0 <= end_a + 100 + int(np.argmax(after_a)) - end_b <= 8

    # nothing in the lead passes the default thresholds
    assert np.all(short.metric()[: start + 100] < 0x6000 / 65536)


@pytest.mark.parametrize("cfo", [0.0, 0.37, -0.8, 0.999, -1.0, 1.02, 1.6, -1.9])
def test_cfo_estimate_exact_on_clean_sums(table, cfo):
    spec, data = clean_stream(table, 32, cfo=cfo, frames_count=1, level=0.25)
    samples = data.samples
    start = data.truth[0].start_index
    end_a = start + FFT_SIZE + 32 - 1
    end_b = end_a + FFT_SIZE + 32
    p64, _ = rx.lag_sums_float(samples, 64, 192 + 32)
    p128, _ = rx.lag_sums_float(samples, 128, 128 + 32)
    estimate = rx.cfo_estimate(p64[end_a], p128[end_a], p128[end_b])
    assert estimate == pytest.approx(cfo, abs=1e-9)


@pytest.mark.parametrize("cp,rate", [(64, RATE_7MHZ), (32, RATE_7MHZ), (16, RATE_10MHZ), (8, RATE_10MHZ)])
def test_clean_frames_decode(table, reference, cp, rate):
    spec, data = clean_stream(table, cp, rate=rate, cfo=0.25)
    config = rx.StreamConfig(cp_sel=rx.CP_BY_SEL.index(cp))
    result = rx.StreamModel(data.codes, config, reference, rate).run()
    assert not result.false_detections
    assert len(result.frames) == 2
    for frame, truth in zip(result.frames, data.truth):
        decision = frame.decision
        assert decision.start_index == truth.start_index
        assert abs(decision.cfo - 0.25) < 0.01
        assert decision.metric_field >= 28
        assert frame.section_b_window == truth.start_index + 2 * (FFT_SIZE + cp) - FFT_SIZE - config.backoff
        for symbol in frame.symbols:
            sent = truth.frame_data.symbol_freq[symbol.symbol][bin_of(USED)]
            error = np.abs(symbol.values - sent)
            assert np.sqrt(np.mean(error**2)) < 0.02
            assert np.max(error) < 0.02
            assert abs(symbol.delta) < 0.02
            assert not symbol.ambiguous
        assert not decision.low_ambiguous


def test_pseudo_exponent():
    assert rx.pseudo_exponent(0) == -12
    assert rx.pseudo_exponent(1 << 33) == 0
    assert rx.pseudo_exponent((1 << 35) - 1) == 0
    assert rx.pseudo_exponent(1 << 35) == 1
    assert rx.pseudo_exponent(1 << 32) == -1
    assert rx.pseudo_exponent(1 << 60) == 2
    assert rx.pseudo_exponent(1) == -12


def test_parabola_vertex():
    # samples of -(x - 0.25)^2 at -1, 0, 1
    values = [-(x - 0.25) ** 2 for x in (-1, 0, 1)]
    assert rx.parabola(*values) == pytest.approx(0.25)
    assert rx.parabola(1.0, 0.0, 1.0) == 0.0
    assert rx.parabola(-10.0, 0.0, 1.0) == 0.5


def test_derotation_phase_wraps_with_the_index():
    values = np.ones(4, dtype=complex)
    field = 1234
    near_wrap = rx.derotate(values, (1 << 32) - 2, field)
    exact = np.exp(-2j * np.pi * field * (np.arange(4) + (1 << 32) - 2) / (1 << 21))
    assert np.allclose(near_wrap, exact)


def test_job_derotation_starts_at_the_span(table, reference):
    # The pseudo-path meets the clean samples with the phase they have from
    # the span's first sample, so moving the stream leaves the metric alone.
    _, data = clean_stream(table, 64, cfo=0.1, frames_count=1, snr_db=10.0)
    lead = 1280
    moved = np.concatenate([np.zeros((lead, 2), dtype=data.codes.dtype), data.codes])
    first = rx.StreamModel(data.codes, rx.StreamConfig(), reference, RATE_7MHZ).run().frames[0].decision
    later = rx.StreamModel(moved, rx.StreamConfig(), reference, RATE_7MHZ).run().frames[0].decision
    assert later.cfo_field == first.cfo_field != 0
    assert later.peak == first.peak + lead
    assert later.peak_metric == pytest.approx(first.peak_metric, rel=1e-9)


def test_window_phase_counts_from_the_section_b_window(table, reference):
    # Symbols 20 dB above their preamble clip after the derotation, so the
    # records show the phase origin. Moving the frame in the stream must not
    # change them, which it would with the phase taken from the sample index.
    spec = st.StreamSpec(tid=0, frames=1, data_symbols=3, snr_db=30.0, cfo=0.1, gain=0.25, rises_db=(24.0,), gap=900, seed=5)
    data = st.build_stream(spec, table)
    lead = 1280
    moved = np.concatenate([np.zeros((lead, 2), dtype=data.codes.dtype), data.codes])
    first = rx.StreamModel(data.codes, rx.StreamConfig(), reference, RATE_7MHZ).run().frames[0]
    later = rx.StreamModel(moved, rx.StreamConfig(), reference, RATE_7MHZ).run().frames[0]
    assert later.decision.cfo_field == first.decision.cfo_field != 0
    assert later.section_b_window == first.section_b_window + lead
    for one, other in zip(first.symbols, later.symbols):
        assert other.window == one.window + lead
        assert np.array_equal(other.values, one.values)
        assert other.phase == one.phase


def test_section_b_window_is_not_turned_at_its_first_sample(table, reference):
    spec, data = clean_stream(table, 64, cfo=0.3, frames_count=1)
    model = rx.StreamModel(data.codes, rx.StreamConfig(), reference, RATE_7MHZ)
    frame = model.run().frames[0]
    start = frame.section_b_window
    field = frame.decision.cfo_field
    raw = model.samples[start : start + FFT_SIZE]
    turned = raw * np.exp(-2j * np.pi * field * np.arange(FFT_SIZE) / 2**21)
    assert np.allclose(model.window_values(start, field, 0, start), np.fft.fft(turned) / 16)


def test_slips_follow_a_clock_error(table, reference):
    spec = st.StreamSpec(tid=0, frames=1, data_symbols=19, snr_db=35.0, sfo_ppm=250.0, gap=900, seed=3)
    data = st.build_stream(spec, table)
    result = rx.StreamModel(data.codes, rx.StreamConfig(symbols=20), reference, RATE_7MHZ).run()
    frame = result.frames[0]
    steps = np.diff(frame.windows)
    assert set(steps.tolist()) == {320, 319}
    assert np.all(np.abs([symbol.delta for symbol in frame.symbols]) < 0.75)


def slip11_frame(table, reference, **options):
    spec = st.StreamSpec(tid=0, cp=32, rate=RATE_10MHZ, frames=1, data_symbols=29, snr_db=35.0, sfo_ppm=250.0, gap=900, seed=3)
    data = st.build_stream(spec, table)
    model = rx.StreamModel(data.codes, rx.StreamConfig(cp_sel=1, symbols=30), reference, RATE_10MHZ, **options)
    return model.run().frames[0]


def test_slips_reach_the_next_window_at_11_msps(table, reference):
    frame = slip11_frame(table, reference)
    steps = np.diff(frame.windows).tolist()
    calls = [k for k, symbol in enumerate(frame.symbols) if abs(symbol.delta) > 0.5]
    assert calls and set(steps) == {288, 287}

    # every window read as it completes moves the one right after it
    moved = [k + 1 for k, step in enumerate(steps) if step == 287]
    assert moved == [k + 1 for k in calls if k + 1 < len(frame.windows)]
    assert all(symbol.alternate is None for symbol in frame.symbols)


def test_slip_reach_left_open_by_a_long_fft_wait(table, reference):
    # A wait of 10,500 cycles lets the next window start before the slip is
    # posted, so that window may come with or without the slip.
    frame = slip11_frame(table, reference, fft_wait=10_500)
    calls = [k for k, symbol in enumerate(frame.symbols) if abs(symbol.delta) > 0.5]
    assert calls
    for k in calls:
        if k + 1 < len(frame.symbols):
            after = frame.symbols[k + 1]
            assert after.window == frame.windows[k] + 287
            assert after.alternate == after.window + 1
    assert sum(symbol.alternate is not None for symbol in frame.symbols) == len([k for k in calls if k + 1 < 30])


# Read starts in cycles, 11 Msps at 1/8 (11,127 cycles a symbol)
LEAVE_11 = 65_745
READY_11 = [50_318, 61_445, 72_572, 83_700]


def test_slip_reach_when_windows_are_read_as_they_complete():
    calling = rx.first_read(READY_11[2], LEAVE_11)
    assert rx.slip_reach(calling, READY_11[3:], LEAVE_11) == (1, 1, 1)


def test_slip_reach_of_windows_read_at_the_frame_release():
    # the FCH and symbol 1 complete before the FRAME leaves and are read back to back
    fch = rx.first_read(READY_11[0], LEAVE_11)
    assert rx.slip_reach(fch, READY_11[1:], LEAVE_11) == (2, 2, 2)
    symbol_one = fch.after(READY_11[1], LEAVE_11)
    assert symbol_one.low == LEAVE_11 + 256
    assert rx.slip_reach(symbol_one, READY_11[2:], LEAVE_11) == (1, 1, 1)


def test_slip_reach_at_8_msps_and_one_thirty_second():
    # symbol 1 completes 27 samples (1,434 cycles) after the release
    leave = 100_000
    fch = rx.first_read(leave - 12_591, leave)
    assert rx.slip_reach(fch, [leave + 1_434, leave + 15_459], leave) == (1, 1, 1)
    assert rx.slip_reach(fch, [leave + 1_100, leave + 15_125], leave) == (1, 1, 2)
    assert rx.slip_reach(fch, [leave + 900, leave + 14_925], leave) == (1, 2, 2)
    assert rx.slip_reach(fch, [leave + 800, leave + 14_825], leave) == (2, 2, 2)


def test_slip_reach_with_windows_of_other_streams_ahead():
    wait = 7 * 256
    fch = rx.first_read(READY_11[0], LEAVE_11, wait)
    assert rx.slip_reach(fch, READY_11[1:], LEAVE_11) == (1, 2, 2)


def test_slip_past_the_last_window_reaches_none():
    last = rx.first_read(READY_11[3], LEAVE_11)
    assert rx.slip_reach(last, [], LEAVE_11) == (1, 1, 1)
    fch = rx.first_read(READY_11[0], LEAVE_11)
    assert rx.slip_reach(fch, READY_11[1:2], LEAVE_11) == (2, 2, 2)


def test_register_words_match_reset_values():
    words = rx.StreamConfig().registers()
    assert words == {"CONFIG": 0x20202114, "THRESHOLD": 0x40006000, "PLACEMENT": 0xE0040402}
    assert rx.StreamConfig(search_half=40, xcorr_early=60).half == 32
    assert rx.StreamConfig(search_half=40, xcorr_early=60).early == 48


def test_pilot_sign_margins():
    pilots = {13: 1.0 + 0.0j, 38: 0.03 + 1.0j, -13: -1.0 + 0.2j}
    signs, margins = rx.pilot_signs(pilots, 0.0)
    assert signs == {13: 1.0, 38: 1.0, -13: -1.0}
    assert margins[13] == pytest.approx(1.0)
    assert margins[38] == pytest.approx(0.03 / abs(0.03 + 1.0j))

    # only the pilot near the axis may flip
    choices = rx.sign_choices(signs, margins)
    assert choices == [{13: 1.0, 38: -1.0, -13: -1.0}]

    # against a previous phase of pi/2 the roles change
    signs, margins = rx.pilot_signs(pilots, np.pi / 2)
    assert signs[38] == 1.0 and margins[38] > 0.99
    assert margins[13] < rx.SIGN_MARGIN


def test_two_close_pilots_give_three_other_sign_sets():
    signs = {13: 1.0, 38: -1.0, 63: 1.0}
    margins = {13: 0.01, 38: 0.02, 63: 0.5}
    choices = rx.sign_choices(signs, margins)
    assert len(choices) == 3
    assert all(choice[63] == 1.0 for choice in choices)
    assert signs not in choices


def pilots_with_pair_angle(angle):
    return {p: np.exp(1j * np.sign(p) * angle / 2) for p in rx.PILOTS}


def delta_angle(delta):
    return delta * 2 * np.pi * rx.PILOT_PAIR_SPAN / FFT_SIZE


@pytest.mark.parametrize(
    "delta, spread",
    [(0.0, 0), (0.45, 0), (0.49, 1), (0.51, 1), (0.6, 0), (-0.52, 1), (1.25, 2)],
)
def test_slip_spread_at_threshold_and_wrap(delta, spread):
    pilots = pilots_with_pair_angle(delta_angle(delta))
    signs = {p: 1.0 for p in rx.PILOTS}
    assert rx.slip_spread(pilots, signs, []) == spread


def test_slip_spread_under_another_sign_set():
    # Flipping the +88 pilot turns its pair by pi, which lifts delta from 0.27 to 0.52
    pilots = pilots_with_pair_angle(1.0)
    pilots[88] = np.exp(-0.4j)
    pilots[-88] = np.exp(0.4j)
    signs = {p: 1.0 for p in rx.PILOTS}
    other = dict(signs)
    other[88] = -1.0
    assert rx.slip_spread(pilots, signs, []) == 0
    assert rx.slip_spread(pilots, signs, [other]) >= 1


def test_ambiguity_in_faded_frames(table, reference):
    # SUI-3 at 10 dB fades a pilot below the noise now and then
    spec = st.StreamSpec(tid=0, frames=12, data_symbols=3, sui=3, snr_db=10.0, gap=900, seed=1004)
    data = st.build_stream(spec, table)
    result = rx.StreamModel(data.codes, rx.StreamConfig(), reference, RATE_7MHZ).run()
    assert len(result.frames) >= 10
    pilot_positions = np.searchsorted(USED, rx.PILOTS)
    flagged = 0
    for frame in result.frames:
        weak = bool(np.any(frame.symbols[0].rel[pilot_positions] < rx.PILOT_REL_MIN))
        for position, symbol in enumerate(frame.symbols):
            if weak:
                assert symbol.ambiguous
                assert symbol.window_free == (position > 0)
            if symbol.window_free:
                assert symbol.ambiguous
            flagged += symbol.ambiguous
        decision = frame.decision
        low_distance = abs(decision.peak_metric * rx.THR_ONE - 2 * rx.StreamConfig().thr128)
        assert decision.low_ambiguous == (low_distance <= rx.LOW_MARGIN * 2 * rx.StreamConfig().thr128)
    symbols = sum(len(frame.symbols) for frame in result.frames)
    assert 0 < flagged < symbols / 2


def echo_stream(table, rate, config):
    spec = st.StreamSpec(
        tid=0, cp=32, rate=rate, frames=1, data_symbols=3, snr_db=25.0, gap=900, seed=11,
        static_taps=((0.0, 14.0, 20.0), (0.0, 1.0, -8.0)),
    )
    data = st.build_stream(spec, table)
    return data, rx.StreamModel(data.codes, config, reference_of(table), rate).run()


def reference_of(table):
    return rx.Reference(rx.table_codes_from(frames.section_b_freq(table)))


@pytest.mark.parametrize("rate", [RATE_7MHZ, RATE_10MHZ])
def test_far_scan_places_the_frame_on_the_first_path(table, rate):
    data, result = echo_stream(table, rate, rx.StreamConfig(cp_sel=1))
    decision = result.frames[0].decision
    truth = data.truth[0]
    assert decision.far == 1
    assert abs(decision.start_index - truth.start_index) <= 1
    assert -rx.FAR_REACH_MAX <= decision.far_lag < -rx.StreamConfig().early

    # the windows stay on the strong echo, at the near peak
    frame = result.frames[0]
    assert decision.section_b_body - decision.start_index == 256 + 2 * 32
    assert abs(decision.near_body - (truth.start_index + 256 + 2 * 32) - round(14e-6 * rate)) <= 1
    assert frame.section_b_window == decision.near_body - rx.StreamConfig().backoff


def test_far_scan_misses_a_first_path_more_than_3_db_down(table):
    spec = st.StreamSpec(
        tid=0, cp=32, rate=RATE_7MHZ, frames=1, data_symbols=3, snr_db=25.0, gap=900, seed=11,
        static_taps=((0.0, 14.0), (0.0, 4.0)),
    )
    data = st.build_stream(spec, table)
    decision = rx.StreamModel(data.codes, rx.StreamConfig(cp_sel=1), reference_of(table), RATE_7MHZ).run().frames[0].decision
    assert decision.far == 0
    assert decision.start_index - data.truth[0].start_index == 112


@pytest.mark.parametrize("reach", [0, 32])
def test_far_scan_off_keeps_the_near_placement(table, reach):
    data, result = echo_stream(table, RATE_7MHZ, rx.StreamConfig(cp_sel=1, far_reach=reach))
    decision = result.frames[0].decision
    assert decision.far == 0
    assert decision.section_b_body == decision.near_body
    assert decision.start_index - data.truth[0].start_index > rx.XCORR_EARLY_MAX


def test_preamble_while_tracking_replaces_the_tracked_frame(table, reference):
    # the stream reads eight symbols of frames that carry four, so the
    # next preamble arrives while the first frame is still tracked
    spec = st.StreamSpec(tid=0, frames=3, data_symbols=3, snr_db=30.0, gap=0, gap_jitter=0, seed=5)
    data = st.build_stream(spec, table)
    model = rx.StreamModel(data.codes, rx.StreamConfig(symbols=8), reference, RATE_7MHZ)
    result = model.run()
    assert not result.false_detections
    starts = [frame.decision.start_index for frame in result.frames]
    assert starts[:2] == [truth.start_index for truth in data.truth[:2]]

    first, second = result.frames[:2]
    assert second.tracked_start
    arrival = second.decision.post_index + 8
    shown = max(second.leave, model.arrival(second.decision.post_index))
    kept = [symbol for symbol in first.symbols if not symbol.optional]
    assert 0 < len(kept) < 8
    for symbol in first.symbols:
        unstarted = max(symbol.window + FFT_SIZE, first.release) > arrival
        behind = symbol.read.high + rx.RECORD_ARRIVAL_MAX >= shown - 1
        assert symbol.optional == (unstarted or behind)
    assert not any(symbol.optional for symbol in second.symbols)

    # the dropped windows stay in the expected records, marked optional
    times = list(range(len(data.codes)))
    records = expected.stream_records(0, result, times, np.arange(len(data.codes)))
    first_symbols = [record for record in records if record["kind"] == "SYMBOL" and record["frame"] == 0]
    assert len(first_symbols) == 8
    assert sum(record["ambiguous"] == 2 for record in first_symbols) == 8 - len(kept)


@pytest.mark.parametrize("gap,optional", [(476, True), (486, False)])
def test_started_window_behind_a_late_frame_is_optional(table, reference, gap, optional):
    # At 0.5 Msps the second decision is late. With a gap of 476 samples symbol 6
    # of the first frame ends on the sample that posts the second job, and ten
    # samples later its record reaches the output buffer well before the FRAME.
    spec = st.StreamSpec(tid=0, cp=8, rate=0.5e6, frames=2, data_symbols=2, gaps=(gap, 3000), seed=5000)
    data = st.build_stream(spec, table)
    model = rx.StreamModel(data.codes, rx.StreamConfig(cp_sel=3, symbols=12), reference, 0.5e6)
    first, second = model.run().frames
    decision = second.decision
    assert model.arrival(decision.post_index) > second.leave

    symbol = first.symbols[6]
    assert symbol.window + FFT_SIZE - 1 == decision.post_index - (gap - 476)
    assert max(symbol.window + FFT_SIZE, first.release) <= decision.post_index + 8
    assert symbol.optional == optional
    assert not any(item.optional for item in first.symbols[:6])
    assert all(item.optional for item in first.symbols[7:])


def test_search_resumes_on_cleared_sums_after_the_last_window(table, reference):
    spec, data = clean_stream(table, 64, frames_count=2)
    result = rx.StreamModel(data.codes, rx.StreamConfig(), reference, RATE_7MHZ).run()
    first, second = result.frames
    assert not second.tracked_start
    assert len(first.symbols) == 4
    assert second.decision.first_peak - (256 + 2 * 64) - (256 + 64) > first.reentry


def test_track_signs_follows_the_previous_alternatives():
    pilots = {p: np.exp(0.1j) for p in rx.PILOTS}
    pilots[38] = np.exp(1.2j)

    # clear decisions and no earlier doubt
    signs, alternates = rx.track_signs(pilots, 0.0, [])
    assert all(sign == 1.0 for sign in signs.values())
    assert alternates == []

    # an earlier symbol that may have ended 0.5 rad further on flips pilot 38
    signs, alternates = rx.track_signs(pilots, 0.0, [-0.5])
    assert len(alternates) == 1
    assert alternates[0] != pytest.approx(rx.common_phase(pilots, signs))

    # an alternative that changes no decision leaves the record defined
    signs, alternates = rx.track_signs(pilots, 0.0, [0.2])
    assert alternates == []


@pytest.mark.parametrize("e64,e128,expected", [(0.30, 0.26, 0.265), (1.1, -0.88, 1.1175), (-1.5, 0.46, -1.535)])
def test_cfo_weights_the_lag_64_estimate_by_an_eighth(e64, e128, expected):
    p64a = np.exp(1j * np.pi / 2 * e64)
    p128 = np.exp(1j * np.pi * e128)
    assert rx.cfo_estimate(p64a, p128, p128) == pytest.approx(expected)


@pytest.mark.parametrize("cp", [64, 8])
def test_burst_end_while_tracking_gives_no_frame(table, reference, cp):
    # twelve windows over a six-symbol burst, so the burst's end passes while the frame tracks
    config = rx.StreamConfig(cp_sel=rx.CP_BY_SEL.index(cp), symbols=12)
    for seed in (100, 101, 102):
        spec = st.StreamSpec(tid=0, cp=cp, frames=1, data_symbols=5, snr_db=30.0, gap=6000, seed=seed)
        data = st.build_stream(spec, table)
        result = rx.StreamModel(data.codes, config, reference, RATE_7MHZ).run()
        assert len(result.frames) == 1
        assert len(result.frames[0].symbols) == 12


# Starts before sample 0


def cut_stream(table, cut, **options):
    spec = st.StreamSpec(tid=0, cp=32, rate=RATE_7MHZ, frames=1, data_symbols=3, snr_db=30.0, gap=900, seed=21, lead=0, **options)
    data = st.build_stream(spec, table)
    return data, data.codes[cut:]


def test_near_start_before_sample_0_keeps_its_place(table, reference):
    data, codes = cut_stream(table, 5)
    result = rx.StreamModel(codes, rx.StreamConfig(cp_sel=1), reference, RATE_7MHZ).run()
    decision = result.frames[0].decision
    assert decision.far == 0
    assert decision.lost == 1
    assert decision.start_index == -5
    assert decision.section_b_body == decision.near_body

    times = list(range(1000, 1000 + len(codes)))
    frame = expected.stream_records(0, result, times, np.arange(len(codes)))[0]
    assert frame["start_time"] == 1000
    assert frame["lost"] == 1


def test_near_start_on_sample_0_is_not_lost(table, reference):
    data, codes = cut_stream(table, 0)
    decision = rx.StreamModel(codes, rx.StreamConfig(cp_sel=1), reference, RATE_7MHZ).run().frames[0].decision
    assert decision.start_index == 0
    assert decision.lost == 0


def test_far_start_before_sample_0_takes_the_near_placement(table, reference):
    # The first path starts 10 samples before the stream's first sample and the echo 14 us after it
    data, codes = cut_stream(table, 10, static_taps=((0.0, 14.0), (0.0, 1.0)))
    config = rx.StreamConfig(cp_sel=1, xcorr_early=48)
    result = rx.StreamModel(codes, config, reference, RATE_7MHZ).run()
    decision = result.frames[0].decision
    assert decision.far == 1
    assert decision.lost == 1
    assert decision.section_b_body == decision.near_body
    assert decision.start_index == decision.near_body - 256 - 2 * 32
    assert abs(decision.start_index - (round(14e-6 * RATE_7MHZ) - 10)) <= 1

    # the same path from sample 0 on is placed far and keeps its time
    data, codes = cut_stream(table, 0, static_taps=((0.0, 14.0), (0.0, 1.0)))
    decision = rx.StreamModel(codes, config, reference, RATE_7MHZ).run().frames[0].decision
    assert decision.far == 1
    assert decision.lost == 0
    assert decision.start_index == 0


# Search sample after a tracked frame


def test_search_sample_follows_the_last_window(table, reference):
    spec, data = clean_stream(table, 32, frames_count=1)
    result = rx.StreamModel(data.codes, rx.StreamConfig(cp_sel=1, symbols=3), reference, RATE_7MHZ).run()
    frame = result.frames[0]
    assert frame.search_sample == frame.windows[-1] + 320 + 32
    assert frame.release + 16 < frame.search_sample
    assert frame.reentry == frame.search_sample


@pytest.mark.parametrize("symbols", [0, 1])
def test_search_waits_for_a_late_frame_release(table, reference, symbols):
    spec, data = clean_stream(table, 32, rate=RATE_10MHZ, frames_count=1)
    result = rx.StreamModel(data.codes, rx.StreamConfig(cp_sel=1, symbols=symbols), reference, RATE_10MHZ).run()
    frame = result.frames[0]
    last = frame.windows[-1] if symbols else frame.section_b_window
    assert frame.search_sample == last + 320 + 32
    assert frame.search_sample < frame.release
    assert frame.release < frame.reentry <= frame.release + 16
