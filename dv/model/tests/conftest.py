import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))

import pytest  # noqa: E402

from fmg_model import frames, receiver as rx  # noqa: E402


@pytest.fixture(scope="module")
def table():
    return frames.preamble_table()


@pytest.fixture(scope="module")
def reference(table):
    return rx.Reference(rx.table_codes_from(frames.section_b_freq(table)))
