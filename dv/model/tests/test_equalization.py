import numpy as np
import pytest

from fmg_model import casefile, expected, receiver as rx, stream as st
from fmg_model.params import FFT_SIZE, RATE_7MHZ, USED

QUOTIENT_MAX = 8 - 2.0**-14


def constant_model(re_code, im_code, reference):
    codes = np.tile(np.array([[re_code, im_code]], dtype=np.int64), (FFT_SIZE, 1))
    return rx.StreamModel(codes, rx.StreamConfig(), reference, RATE_7MHZ)


def test_sat8_clamps_each_component_on_its_own():
    # a pilot at -12 + 0.5j keeps its imaginary part
    assert rx.sat8(np.array([-12 + 0.5j]))[0] == -QUOTIENT_MAX + 0.5j
    assert rx.sat8(np.array([9 - 20j]))[0] == QUOTIENT_MAX - QUOTIENT_MAX * 1j
    assert rx.sat8(np.array([7.5 - 7.9j]))[0] == 7.5 - 7.9j


@pytest.mark.parametrize("exponent,gain", [(2, 0), (-2, 0), (-3, 1), (-6, 4), (-12, 10)])
def test_gain_follows_the_level_exponent(exponent, gain):
    assert rx.gain_shift(exponent) == gain


def test_window_clamp_before_derotation(reference):
    # 2 + 2j is full scale after a gain of 2, so each component stops at 32767 / 4 LSB
    model = constant_model(16384, 16384, reference)
    limit = 32767 / 4 / rx.ONE
    unscaled = model.window_values(0, 0, 0, 0)
    scaled = model.window_values(0, 0, 2, 0)
    assert unscaled[0] == pytest.approx(16 * (2 + 2j))
    assert scaled[0] == pytest.approx(16 * limit * (1 + 1j))
    assert np.max(np.abs(scaled[1:])) < 1e-9


def test_window_clamp_after_derotation(reference):
    # 1.5 + 1.5j fits a gain of 1, but turned by 45 degrees its real part reaches 2.12
    model = constant_model(12288, 12288, reference)
    limit = 32767 / 2 / rx.ONE
    eighth_turn = 1 << 18
    turned = np.fft.ifft(model.window_values(0, eighth_turn, 1, 0) * 16)
    assert np.max(turned.real) == pytest.approx(limit)
    assert np.min(turned.real) == pytest.approx(-2.0)
    assert np.min(turned.imag) == pytest.approx(-2.0)
    assert turned[1] == pytest.approx(limit + 0j, abs=1e-9)
    assert turned[5] == pytest.approx(-2.0 + 0j, abs=1e-9)
    assert turned[0] == pytest.approx(1.5 + 1.5j)


def test_carrier_power_against_the_frame_mean(table, reference):
    spec = st.StreamSpec(tid=0, cp=64, frames=1, data_symbols=3, snr_db=30.0, sui=3, gap=900, seed=5)
    data = st.build_stream(spec, table)
    result = rx.StreamModel(data.codes, rx.StreamConfig(), reference, RATE_7MHZ).run()
    symbol = result.frames[0].symbols[0]
    assert np.mean(symbol.power) == pytest.approx(1.0)
    assert np.all(symbol.power >= 0)

    # weaker carriers have proportionally lower reliability
    strong = int(np.argmax(symbol.power))
    weak = int(np.argmin(symbol.power))
    assert symbol.power[weak] < symbol.power[strong]
    assert symbol.rel[weak] <= symbol.rel[strong]


def test_sc_lines_carry_the_power(tmp_path, table, reference):
    spec = st.StreamSpec(tid=0, cp=64, frames=1, data_symbols=3, snr_db=30.0, gap=900, seed=5)
    data = st.build_stream(spec, table)
    result = rx.StreamModel(data.codes, rx.StreamConfig(), reference, RATE_7MHZ).run()
    count = len(data.codes)
    records = expected.stream_records(0, result, np.arange(count), np.arange(count))
    path = tmp_path / "power.exp"
    casefile.write_records(str(path), records)

    carriers = [record for record in casefile.read_records(str(path)) if record["kind"] == "SC"]
    symbol = result.frames[0].symbols[0]
    assert len(carriers) == len(USED) * len(result.frames[0].symbols)
    assert [record["power"] for record in carriers[: len(USED)]] == pytest.approx(symbol.power.tolist(), rel=1e-8)


def test_six_field_sc_lines_read_as_full_power(tmp_path):
    path = tmp_path / "old.exp"
    path.write_text("SC 3 0 -100 1.000000000e+00 -1.000000000e+00 2.500000000e+00\n")
    (record,) = casefile.read_records(str(path))
    assert record["power"] == 1.0
    assert record["rel"] == 2.5
