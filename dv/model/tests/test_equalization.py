import numpy as np
import pytest

from fmg_model import casefile, expected, frames, receiver as rx, stream as st
from fmg_model.params import RATE_7MHZ, USED


@pytest.fixture(scope="module")
def table():
    return frames.preamble_table()


@pytest.fixture(scope="module")
def reference(table):
    return rx.Reference(rx.table_codes_from(frames.section_b_freq(table)))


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
