import numpy as np
import pytest

from fmg_model import frames
from fmg_model.params import CP_BY_PREFIX, DATA, FFT_SIZE, PILOTS, USED, bin_of


def test_table_is_qpsk_on_used_subcarriers(table):
    used = table[bin_of(USED)]
    assert np.all(np.abs(used.real) == 1) and np.all(np.abs(used.imag) == 1)
    unused = np.ones(FFT_SIZE, dtype=bool)
    unused[bin_of(USED)] = False
    assert np.all(table[unused] == 0)
    assert table[0] == 0


def test_table_is_fixed(table):
    assert np.array_equal(table, frames.preamble_table())
    assert not np.array_equal(table, frames.preamble_table(seed=1))


def test_section_a_repeats_every_64(table):
    useful = frames.to_time(frames.section_a_freq(table))
    for part in range(1, 4):
        assert np.allclose(useful[:64], useful[64 * part : 64 * (part + 1)], atol=1e-12)
    assert not np.allclose(useful[:32], useful[32:64])


def test_section_b_repeats_every_128(table):
    useful = frames.to_time(frames.section_b_freq(table))
    assert np.allclose(useful[:128], useful[128:], atol=1e-12)
    assert not np.allclose(useful[:64], useful[64:128])


@pytest.mark.parametrize("cp", sorted(CP_BY_PREFIX.values()))
def test_frame_layout(table, cp):
    rng = np.random.default_rng(3)
    frame = frames.build_frame(table, cp, 3, rng)
    length = FFT_SIZE + cp
    assert len(frame.samples) == 6 * length
    assert frame.section_b_start == length
    assert frame.symbol_starts == [2 * length, 3 * length, 4 * length, 5 * length]

    # every prefix is a copy of its symbol's tail
    for start in [0, length] + frame.symbol_starts:
        symbol = frame.samples[start : start + length]
        assert np.allclose(symbol[:cp], symbol[-cp:])

    # the whole section B, prefix included, is periodic at 128
    section_b = frame.samples[length : 2 * length]
    assert np.allclose(section_b[128:], section_b[:-128], atol=1e-12)
    section_a = frame.samples[:length]
    assert np.allclose(section_a[64:], section_a[:-64], atol=1e-12)


def test_symbols_decode(table):
    rng = np.random.default_rng(4)
    frame = frames.build_frame(table, 16, 2, rng)
    for start, expected in zip(frame.symbol_starts, frame.symbol_freq):
        window = frame.samples[start + 16 : start + 16 + FFT_SIZE]
        assert np.allclose(frames.to_freq(window), expected, atol=1e-9)
    fch = frame.symbol_freq[0]
    assert np.all(np.abs(fch[bin_of(DATA)].imag) < 1e-12)
    for freq in frame.symbol_freq:
        assert np.all(np.abs(np.abs(freq[bin_of(np.array(PILOTS))]) - 1) < 1e-12)


def test_data_symbol_level(table):
    rng = np.random.default_rng(5)
    frame = frames.build_frame(table, 64, 20, rng, level=0.25)
    data = frame.samples[frame.symbol_starts[1] :]
    assert abs(np.sqrt(np.mean(np.abs(data) ** 2)) - 0.25) < 0.01
    preamble = frame.samples[: frame.preamble_length]
    # 3 dB boost
    assert abs(np.mean(np.abs(preamble) ** 2) / 0.25**2 - 2.0) < 0.05


def test_pilot_prbs():
    bits = frames.pilot_prbs(30)
    # from all ones the two taps agree until the first zero reaches tap 9
    assert list(bits[:8]) == [0] * 8
    assert set(bits.tolist()) == {0, 1}
    assert np.array_equal(bits, frames.pilot_prbs(30))
