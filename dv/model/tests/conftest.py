import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(Path(__file__).resolve().parent))

EWA_TABLE = []
FIGURES = []


@pytest.fixture
def ewa_table():
    return EWA_TABLE


@pytest.fixture
def figures():
    return FIGURES


def pytest_terminal_summary(terminalreporter):
    for line in dict.fromkeys(FIGURES):
        terminalreporter.write_line(line)
    if not EWA_TABLE:
        return
    terminalreporter.write_line("mean absolute error against the float EWA reference (full scale 1.0)")
    terminalreporter.write_line(f"{'parameter set':<16} {'probe filter':<12} {'maxProbes':>9}  {'wrap':<13} {'region':<19} "
                                f"{'R':>7} {'G':>7} {'B':>7} {'A':>7} {'bound':>7}  result")
    for row in EWA_TABLE:
        verdict = "within" if row["mean"].max() <= row["bound"] else "MISSED"
        channels = " ".join(f"{value:7.4f}" for value in row["mean"])
        terminalreporter.write_line(f"{row['preset']:<16} {row['probe_filter']:<12} {row['max_probes']:>9}  {row['wrap']:<13} "
                                    f"{row['region']:<19} {channels} {row['bound']:7.3f}  {verdict}")
