import pytest

from model import CptModel, Memory, Request, SamplerDescriptor, TextureDescriptor, cpt_model
from collections import Counter

from model.cache import EvictionError, Residency, ResidencyChoices, UndecidedError, footprints, passes, set_key
from model.descriptors import FILTER_BILINEAR, FILTER_TRILINEAR
from model.texel import WRAP_MIRROR, WRAP_REPEAT

RGBA8 = 0
RGBA16F = 5
BC3 = 8


def model_with(width, height, fmt=RGBA8, levels=1, wrap=WRAP_REPEAT, filter_mode=FILTER_BILINEAR):
    memory = Memory()
    model = CptModel(memory)
    model.tex_base, model.smp_base = 0x10, 0x20
    texture = TextureDescriptor(width=width, height=height, fmt=fmt, levels=levels, base=0x1000)
    offset = 0
    for level in range(levels):
        texture.level_offsets[level] = offset
        offset += (texture.level_bytes(level) + 255) // 256
    texture.level_offsets[0] = 0
    memory.write(model.texture_address(0), texture.pack())
    memory.write(model.sampler_address(0), SamplerDescriptor(filter=filter_mode, wrap_u=wrap, wrap_v=wrap).pack())
    return model


def texel_quad(x, y, width, height, step=0.25):
    """Quad whose top-left lane sits at texel position (x, y), lanes ``step`` texels apart."""
    us = [x / width, (x + step) / width, x / width, (x + step) / width]
    vs = [y / height, y / height, (y + step) / height, (y + step) / height]
    return Request.from_floats(us, vs)


def trace_at(model, x, y, width, height, step=0.25):
    model.sample(texel_quad(x, y, width, height, step))
    return model.last_trace


@pytest.mark.parametrize("fmt", [RGBA8, RGBA16F, BC3])
def test_interior_footprints_are_naturally_placed(fmt, monkeypatch):
    # placement needs only the texel addresses, so decode is stubbed for formats the model may not decode yet
    monkeypatch.setattr(cpt_model, "decode_texel", lambda fmt, data, *position: (0, 0, 0, 0))
    width = height = 64
    model = model_with(width, height, fmt)
    for y in range(1, height - 1):
        for x in range(1, width - 1):
            for footprint in footprints(trace_at(model, x + 0.7, y + 0.3, width, height)):
                assert not footprint.corner_placed, (fmt, x, y)
                banks = {copy.tag_bank for copy in footprint.copies.values()}
                lines = {copy.line for copy in footprint.copies.values()}
                assert len(banks) == len(lines)


@pytest.mark.parametrize("fmt", [RGBA8, RGBA16F])
@pytest.mark.parametrize("size", [3, 5, 9, 12, 13])
def test_repeat_seam_corner_placement(fmt, size):
    model = model_with(size, 16, fmt)
    seam = [f for f in footprints(trace_at(model, 0.2, 7.4, size, 16)) if f.lane == 0][0]
    # x0 = size - 1 and x1 = 0 collide when their lines differ and share the column parity
    left, right = (size - 1) // 4, 0
    expected = left != right and (left & 1) == (right & 1)
    assert seam.corner_placed == expected
    if seam.corner_placed:
        assert sorted(copy.tag_bank for copy in seam.copies.values()) == [0, 1, 2, 3]


def test_short_level_rows_collide_on_parity():
    # a 3-row level wraps rows 2 and 0 of one line, both even
    model = model_with(8, 3)
    seam = [f for f in footprints(trace_at(model, 2.7, 0.2, 8, 3)) if f.lane == 0][0]
    assert seam.corner_placed


def test_interior_warm_up_then_seam_misses_per_placement():
    width, height = 9, 8
    model = model_with(width, height)
    cache = Residency()
    for y in (1.6, 5.6):
        for x in (1.6, 5.6, 7.6):
            cache.access(trace_at(model, x, y, width, height))
    assert len(cache.copies) == 6
    access = cache.access(trace_at(model, 8.7, 1.6, width, height))
    assert len(access.hits) == 1 and len(access.fills) == 3
    # the seam's own copies hit afterwards
    assert cache.access(trace_at(model, 8.7, 1.6, width, height)).all_hit


def test_failed_copy_flags_readers_until_settled():
    width, height = 9, 8
    model = model_with(width, height)
    cache = Residency()
    cache.access(trace_at(model, 4.5, 1.5, width, height, step=2.0))
    seam = trace_at(model, 8.7, 1.6, width, height)
    line = footprints(seam)[0].copies[1].line
    cache.fail_next_fill(line)
    assert cache.access(seam).error
    assert cache.access(seam).error
    cache.settle()
    refetch = cache.access(seam)
    assert not refetch.error and refetch.fills


def test_fifth_way_raises():
    model = model_with(512, 512)
    cache = Residency()
    with pytest.raises(EvictionError):
        # line coordinates that are multiples of 32 share tag bank 0 and set 0
        for index in range(8):
            cache.access(trace_at(model, 128.0 * (index % 4) + 0.5, 128.0 * (index // 4) + 0.5, 512, 512, step=0.0))


def test_mirror_seams_never_collide():
    for size in (3, 5, 9, 12, 13):
        model = model_with(size, size, wrap=WRAP_MIRROR, filter_mode=FILTER_TRILINEAR, levels=2)
        for x, y in ((0.2, 0.2), (size - 0.2, size - 0.2), (0.2, size - 0.2)):
            for footprint in footprints(trace_at(model, x, y, size, size)):
                assert not footprint.corner_placed


def one_set_trace(model, *columns):
    """Quad whose lanes sit at texel centres of line columns ``columns`` (multiples of 32 share tag bank 0 and set 0)."""
    columns = (list(columns) * 4)[:4]
    us = [(128.0 * (column % 4) + 0.5) / 512 for column in columns]
    vs = [(128.0 * (column // 4) + 0.5) / 512 for column in columns]
    model.sample(Request.from_floats(us, vs))
    return model.last_trace


def line_of(model, column):
    return passes(one_set_trace(model, column))[0][0].line


def test_choices_match_residency_while_nothing_is_evicted():
    width, height = 13, 9
    model = model_with(width, height, levels=2, filter_mode=FILTER_TRILINEAR)
    exact = Residency()
    choices = ResidencyChoices()
    positions = [(x + 0.3, y + 0.6) for y in range(-1, height) for x in range(-1, width, 3)]
    again = 0
    for start in range(0, len(positions), 5):
        logged = len(exact.fill_log)
        earlier = {copy.line for copy in exact.fill_log[:logged]}
        for x, y in positions[start:start + 5]:
            trace = trace_at(model, x, y, width, height)
            exact.access(trace)
            choices.add(trace)
        assert choices.close(Counter(copy.line for copy in exact.fill_log[logged:])) == []
        again += sum(1 for copy in exact.fill_log[logged:] if copy.line in earlier)
    assert all(len(states) == 1 for states in choices.sets.values())
    assert {copy for states in choices.sets.values() for copy in next(iter(states))} == set(exact.copies)
    # seam copies in other tag banks
    assert choices.refetches == again > 0


def test_fifth_line_may_evict_any_unheld_line():
    model = model_with(512, 512)
    lines = [line_of(model, column) for column in range(5)]
    choices = ResidencyChoices()
    for column in range(5):
        choices.add(one_set_trace(model, column))
    assert choices.close(Counter(lines)) == []
    (key,) = choices.sets
    assert len(choices.sets[key]) == 4
    # line 2 looked up again: both a hit and a refetch are allowed, and each outcome narrows the states
    hit, refetch = ResidencyChoices(), ResidencyChoices()
    for cache, fetched in ((hit, {}), (refetch, {lines[2]: 1})):
        cache.sets = {key: set(choices.sets[key])}
        cache.add(one_set_trace(model, 2))
        assert cache.close(Counter(fetched)) == []
    assert all(any(copy.line == lines[2] for copy in state) for state in hit.sets[key])
    assert len(hit.sets[key]) == 3
    assert len(refetch.sets[key]) == 4
    assert refetch.refetches == 0 and refetch.fetched_lines == {lines[2]}


def test_fetch_of_a_resident_line_is_refused():
    model = model_with(512, 512)
    choices = ResidencyChoices()
    choices.add(one_set_trace(model, 0, 1))
    assert choices.close(Counter(line_of(model, column) for column in (0, 1))) == []
    choices.add(one_set_trace(model, 0))
    assert len(choices.close(Counter({line_of(model, 0): 1}))) == 1


def test_missing_fetch_is_refused():
    model = model_with(512, 512)
    choices = ResidencyChoices()
    choices.add(one_set_trace(model, 0, 1))
    assert len(choices.close(Counter({line_of(model, 0): 1}))) == 1


def test_fetch_that_no_quad_names_is_refused():
    model = model_with(512, 512)
    choices = ResidencyChoices()
    choices.add(one_set_trace(model, 0))
    problems = choices.close(Counter({line_of(model, 0): 1, line_of(model, 7): 1}))
    assert len(problems) == 1 and "looked up by no quad" in problems[0]


def test_lines_of_the_same_pass_are_never_victims():
    model = model_with(512, 512)
    lines = {column: line_of(model, column) for column in range(8)}
    choices = ResidencyChoices()
    choices.add(one_set_trace(model, 4, 5, 6, 7))
    choices.add(one_set_trace(model, 0, 1, 2, 3))
    # lines 4 to 7 are the only victims for the second pass, so they are all gone
    choices.add(one_set_trace(model, 0, 1, 2, 4))
    fetched = Counter({lines[column]: 1 for column in range(8)})
    fetched[lines[4]] += 1
    assert choices.close(fetched) == []
    (key,) = choices.sets
    assert choices.sets[key] == {frozenset(copy for lookups in passes(one_set_trace(model, 0, 1, 2, 4)) for copy in lookups)}
    # line 3 was the only victim of the third pass, so it must be fetched again
    choices.add(one_set_trace(model, 3))
    assert len(choices.close(Counter())) == 1


def test_too_many_outcomes_are_undecided():
    model = model_with(512, 512)
    choices = ResidencyChoices(branch_limit=2)
    for column in range(6):
        choices.add(one_set_trace(model, column))
    with pytest.raises(UndecidedError):
        choices.close(Counter(line_of(model, column) for column in range(6)))


def test_failed_fill_leaves_a_way_that_a_refetch_may_keep():
    model = model_with(512, 512)
    cache = Residency()
    for column in range(3):
        cache.access(one_set_trace(model, column))
    failing = passes(one_set_trace(model, 3))[0][0]
    cache.fail_copy(failing)
    assert cache.access(one_set_trace(model, 3)).error
    cache.settle()
    (key,) = cache.dead
    assert cache.dead[key] == 1 and failing not in cache.copies
    # the refetch may replace the failed way or any of the three lines
    outcomes = cache.access_choices(one_set_trace(model, 3))
    assert len(outcomes) == 4
    assert all(access.fills == [failing] and not access.error for _, access in outcomes)
    assert sorted(residency.dead[key] for residency, _ in outcomes) == [0, 1, 1, 1]
    # a line that the same quad reads is never the victim
    outcomes = cache.access_choices(one_set_trace(model, 3, 0))
    assert all(any(copy.line == line_of(model, 0) for copy in residency.copies) for residency, _ in outcomes)
    assert len(outcomes) == 3


def one_set_key(model):
    return set_key(passes(one_set_trace(model, 0))[0][0])


def test_exact_model_counts_the_ways_of_failed_fills():
    model = model_with(512, 512)
    key = one_set_key(model)
    cache = Residency()
    cache.fail_copy(passes(one_set_trace(model, 0))[0][0])
    assert cache.access(one_set_trace(model, 0)).error
    cache.settle()
    assert cache.dead[key] == 1
    # three lines of one burst and the dead way fill the set, so the fourth line of the burst can only take the dead way
    for column in (1, 2, 3):
        assert cache.access(one_set_trace(model, column)).fills
    refetch = cache.access(one_set_trace(model, 0))
    assert refetch.fills and not refetch.error and cache.dead[key] == 0 and cache.occupancy(refetch.fills[0]) == 4
    # a fifth line would replace a line of its own burst, after waiting for its fill
    with pytest.raises(EvictionError):
        cache.access(one_set_trace(model, 4))


def test_exact_model_refuses_a_victim_choice_between_a_dead_way_and_a_line():
    model = model_with(512, 512)
    key = one_set_key(model)
    cache = Residency()
    for column in (1, 2):
        cache.access(one_set_trace(model, column))
    cache.fail_copy(passes(one_set_trace(model, 0))[0][0])
    cache.access(one_set_trace(model, 0))
    cache.settle()
    assert cache.access(one_set_trace(model, 3)).fills
    cache.settle()
    assert cache.occupancy(passes(one_set_trace(model, 3))[0][0]) + cache.dead[key] == 4
    with pytest.raises(EvictionError):
        cache.access(one_set_trace(model, 4))
    # the choices are the dead way and each of the three lines
    outcomes = cache.access_choices(one_set_trace(model, 4))
    assert sorted(residency.dead[key] for residency, _ in outcomes) == [0, 1, 1, 1]


def test_choices_never_replace_a_line_of_the_same_burst():
    model = model_with(512, 512)
    key = one_set_key(model)
    cache = Residency()
    for column in (1, 2):
        cache.access(one_set_trace(model, column))
    cache.fail_copy(passes(one_set_trace(model, 0))[0][0])
    cache.access(one_set_trace(model, 0))
    cache.settle()
    # line 3 comes in the same burst as the miss of line 4, so it is in flight and only 1, 2 and the dead way are victims
    cache.access(one_set_trace(model, 3))
    fresh = passes(one_set_trace(model, 3))[0][0]
    outcomes = cache.access_choices(one_set_trace(model, 4))
    assert len(outcomes) == 3
    assert all(fresh in residency.copies for residency, _ in outcomes)
    assert sorted(residency.dead[key] for residency, _ in outcomes) == [0, 1, 1]


def test_choices_refuse_a_miss_that_may_wait_for_its_own_burst():
    model = model_with(512, 512)
    cache = Residency()
    for column in range(4):
        cache.access(one_set_trace(model, column))
    cache.settle()
    # every line of the full set is looked up by the burst, so none is sure to be free
    assert cache.access(one_set_trace(model, 0, 1, 2, 3)).all_hit
    with pytest.raises(EvictionError):
        cache.access_choices(one_set_trace(model, 4))
    # a line that a pass holds is never replaced by that pass, but one that an earlier quad looked up may be
    cache.settle()
    cache.access(one_set_trace(model, 0))
    outcomes = cache.access_choices(one_set_trace(model, 4, 1))
    assert sorted(sorted(passes(one_set_trace(model, c))[0][0] in residency.copies for c in (0, 2, 3)) for residency, _ in outcomes) == \
        [[False, True, True]] * 3
