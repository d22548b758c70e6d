import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

EWA_TABLE = []


@pytest.fixture
def ewa_table():
    return EWA_TABLE


def pytest_terminal_summary(terminalreporter):
    if not EWA_TABLE:
        return
    terminalreporter.write_line("mean absolute error against the float EWA reference (full scale 1.0)")
    terminalreporter.write_line(f"{'parameter set':<32} {'probe filter':<12} {'R':>7} {'G':>7} {'B':>7} {'A':>7} {'bound':>7}  result")
    for preset, probe_filter, mean, bound in EWA_TABLE:
        verdict = "within" if mean.max() <= bound else "MISSED"
        channels = " ".join(f"{value:7.4f}" for value in mean)
        terminalreporter.write_line(f"{preset:<32} {probe_filter:<12} {channels} {bound:7.3f}  {verdict}")
