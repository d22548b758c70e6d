import sys
from pathlib import Path
from types import SimpleNamespace

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tests"))

import cache_replay  # noqa: E402
from cache_replay import CacheReplay, ObservedFill, ObservedQuad  # noqa: E402
from model.cache import Copy  # noqa: E402


@pytest.fixture(autouse=True)
def given_passes(monkeypatch):
    # the streams below name their lookups directly instead of through model traces
    monkeypatch.setattr(cache_replay, "passes", lambda trace: trace.lookups)


def observed(accept, first_valid, *lookups, error=False):
    return ObservedQuad(SimpleNamespace(error=False, lanes=[0], lookups=[list(pass_lookups) for pass_lookups in lookups]),
                        accept, first_valid, error)


def fill(ar, line, end, failed=False):
    return ObservedFill(ar, line, end, failed)


def copy(tag_bank, line):
    return Copy(0, tag_bank, 0, line, 4)


def test_a_way_is_held_until_its_holder_reads_after_its_fills_in_other_sets():
    first, other, later = copy(0, 1), copy(1, 2), copy(0, 3)
    quads = [observed(0, 300, [first, other]), observed(1, 320, [later])]
    # the first quad reads once the fill of line 2 has ended, so line 3 may replace line 1 only after edge 204
    assert not CacheReplay(quads, [fill(20, 1, 30), fill(21, 2, 200), fill(210, 3, 260)], ways=1).run()
    assert CacheReplay(quads, [fill(20, 1, 30), fill(21, 2, 200), fill(100, 3, 150)], ways=1).run()


def test_a_miss_after_the_free_edge_of_its_victim_does_not_see_an_earlier_failed_fill():
    held, failing, later = copy(0, 1), copy(1, 2), copy(0, 3)
    fills = [fill(20, 1, 100), fill(21, 2, 50, failed=True), fill(110, 3, 160)]
    # the second quad replaces line 1 no earlier than edge 104, after the failed fill of line 2 ended, so it refetches line 2
    quads = [observed(0, 200, [held, failing], error=True), observed(1, 210, [later, failing], error=True)]
    assert CacheReplay(quads, fills, ways=1).run()
    quads = [observed(0, 200, [held, failing], error=True), observed(1, 210, [later, failing])]
    assert not CacheReplay(quads, fills + [fill(120, 2, 170)], ways=1).run()

