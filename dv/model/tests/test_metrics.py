import numpy as np

import gen_cases
import stats
from fmg_model import metrics


def test_rms_and_mean_known_values():
    ideal = [100, 200, 300, 400]
    estimated = [101, 198, 300, 403]
    # errors 1, -2, 0, 3
    assert metrics.start_error_mean(estimated, ideal) == 0.5
    assert np.isclose(metrics.start_error_rms(estimated, ideal), np.sqrt(14 / 4))
    assert metrics.start_error_rms(ideal, ideal) == 0.0


def test_isi_free_window():
    errors = np.array([-30, -24, -10, 0, 1])
    # prefix 32 and an 8-sample channel leave errors -24 to 0
    assert metrics.isi_free(errors, 32, 8).tolist() == [False, True, True, True, False]
    assert metrics.isi_free_fraction(errors, 32, 8) == 0.6
    # a channel longer than the prefix leaves no ISI-free position
    assert not np.any(metrics.isi_free(np.arange(-40, 5), 16, 20))


def test_stats_on_a_case(tmp_path, capsys):
    gen_cases.generate(gen_cases.all_cases()["first_sample"], str(tmp_path))
    assert stats.main(["--case", "first_sample", "--dir", str(tmp_path)]) == 0
    report = capsys.readouterr().out
    assert "4 frames sent, 4 found, 0 false detections" in report
    assert "start error RMS 0.000" in report
    assert "ISI-free windows 100.00%" in report
