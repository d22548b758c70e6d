import hashlib
import random
import struct
from fractions import Fraction

import pytest

from model import CptModel, Memory, Request, SamplerDescriptor, TextureDescriptor
from model.descriptors import FILTER_ANISOTROPIC, FILTER_BILINEAR, FILTER_POINT, FILTER_TRILINEAR
from model.formats import FORMAT_R32F
from model.probe import PROBE_GAUSSIAN
from model.texel import WRAP_CLAMP_EDGE, WRAP_REPEAT
from model.texel_values import COMPARE_GREATER_EQUAL, COMPARE_LESS, filter_single

FULL = 1 << 32
QUARTER = 1 << 30
ONE = 0x3F800000
FLT_MAX = 0x7F7FFFFF
SMALLEST_NORMAL = 0x00800000
POSITIVE_INFINITY = 0x7F800000
NEGATIVE_INFINITY = 0xFF800000
QUIET_NAN = 0x7FC00000
NEGATIVE_ZERO = 0x80000000

MODES = [(FILTER_POINT, 0, 1), (FILTER_BILINEAR, 0, 1), (FILTER_BILINEAR, PROBE_GAUSSIAN, 1), (FILTER_TRILINEAR, 0, 1),
         (FILTER_TRILINEAR, PROBE_GAUSSIAN, 1)]
MODES += [(FILTER_ANISOTROPIC, probe_filter, probes) for probe_filter in (0, PROBE_GAUSSIAN) for probes in (1, 16)]


def seeded(name):
    return random.Random(int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little"))


# independent fp32 helpers, written apart from the model's own

def code(sign, biased, fraction):
    return (sign << 31) | (biased << 23) | fraction


def value_of(bits):
    """Exact value of a finite fp32 code, subnormals read as zero."""
    biased = (bits >> 23) & 0xFF
    if biased == 0:
        return Fraction(0)
    magnitude = Fraction((1 << 23) | (bits & 0x7FFFFF)) * Fraction(2) ** (biased - 150)
    return -magnitude if bits >> 31 else magnitude


def nearest_even(value):
    """fp32 code of an exact value rounded to 24 bits, nearest even, +0 below 2**-126 (no overflow in these tests)."""
    if value == 0:
        return 0
    sign = 1 if value < 0 else 0
    magnitude = abs(value)
    exponent = 0
    while magnitude >= Fraction(2) ** (exponent + 1):
        exponent += 1
    while magnitude < Fraction(2) ** exponent:
        exponent -= 1
    units = magnitude / Fraction(2) ** (exponent - 23)
    whole = units.numerator // units.denominator
    rest = units - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2):
        whole += 1
    if whole == 1 << 24:
        whole, exponent = whole >> 1, exponent + 1
    if exponent < -126:
        return 0
    assert exponent <= 127
    return code(sign, exponent + 127, whole - (1 << 23))


def exact_result(cycles):
    return nearest_even(sum((weight * value_of(bits) for cycle in cycles for weight, bits in cycle), Fraction(0)) / FULL)


def split_weights(rng, count):
    cuts = sorted(rng.randrange(1, FULL) for _ in range(count - 1))
    return [b - a for a, b in zip([0] + cuts, cuts + [FULL])]


def probe_split(rng, terms, cycles):
    """Spread terms over ``cycles`` probe cycles at random."""
    result = [[] for _ in range(cycles)]
    for term in terms:
        result[rng.randrange(cycles)].append(term)
    return result


# lanes whose terms share one exponent are exact

@pytest.mark.parametrize("biased", [1, 2, 100, 127, 200, 253, 254])
def test_equal_exponents_round_the_exact_sum(biased):
    rng = seeded(f"r32f_equal_exponents_{biased}")
    for _ in range(300):
        count = rng.choice([1, 2, 4, 8, 32, 128])
        weights = split_weights(rng, count)
        terms = [(w, code(rng.randrange(2), biased, rng.randrange(1 << 23))) for w in weights]
        cycles = probe_split(rng, terms, rng.choice([1, 2, 16]))
        assert filter_single(cycles) == exact_result(cycles)


def test_equal_exponents_cancel_to_plus_zero():
    for biased in (1, 127, 254):
        positive, negative = code(0, biased, 12345), code(1, biased, 12345)
        assert filter_single([[(QUARTER, positive), (QUARTER, negative)], [(QUARTER, negative), (QUARTER, positive)]]) == 0
        assert filter_single([[(2 * QUARTER, negative)], [(2 * QUARTER, positive)]]) == 0


def test_cancelling_sums_with_equal_exponents():
    # opposite texels one unit apart leave a few units of the window, far below the texels
    rng = seeded("r32f_cancelling")
    for _ in range(300):
        biased = rng.randrange(1, 255)
        fraction = rng.randrange(1, (1 << 23) - 1)
        weights = split_weights(rng, 2)
        terms = [(weights[0], code(0, biased, fraction)), (weights[1], code(1, biased, fraction + rng.choice([-1, 0, 1])))]
        assert filter_single([terms]) == exact_result([terms])


# mixed exponents: the properties of the window

def window_bound(cycles):
    """Largest exponent among the weighted finite texels, or None when there are none."""
    exponents = [(bits >> 23) & 0xFF for cycle in cycles for weight, bits in cycle if weight and (bits >> 23) & 0xFF not in (0, 255)]
    return max(exponents) if exponents else None


def test_mixed_exponents_stay_within_the_window_error():
    # the window drops less than 144 units of 2**(e - 182) below the exact sum and adds half a unit at most
    rng = seeded("r32f_mixed_exponents")
    for _ in range(3000):
        count = rng.choice([2, 4, 8, 16, 64, 128])
        spread = rng.choice([1, 8, 30, 60, 253])
        top = rng.randrange(spread + 1, 255)
        terms = [(w, code(rng.randrange(2), rng.randrange(top - spread, top + 1), rng.randrange(1 << 23))) for w in split_weights(rng, count)]
        cycles = probe_split(rng, terms, rng.choice([1, 4, 16]))
        exact = sum((weight * value_of(bits) for weight, bits in terms), Fraction(0)) / FULL
        unit = Fraction(2) ** (window_bound(cycles) - 182)
        result = filter_single(cycles)
        low, high = nearest_even(exact - 144 * unit), nearest_even(exact + unit)
        # rounding is monotonic, so the result lies between the roundings of the two ends
        assert value_of(low) <= value_of(result) <= value_of(high), (cycles, hex(result))


def test_order_within_a_probe_cycle_does_not_matter():
    rng = seeded("r32f_cycle_order")
    for _ in range(500):
        terms = [(w, code(rng.randrange(2), rng.randrange(1, 255), rng.randrange(1 << 23))) for w in split_weights(rng, 8)]
        shuffled = list(terms)
        rng.shuffle(shuffled)
        assert filter_single([terms]) == filter_single([shuffled])


def test_scaling_by_a_power_of_two_scales_the_result():
    # the window depends only on exponent differences
    rng = seeded("r32f_scaling")
    for _ in range(500):
        terms = [(w, code(rng.randrange(2), rng.randrange(60, 120), rng.randrange(1 << 23))) for w in split_weights(rng, 8)]
        cycles = probe_split(rng, terms, 4)
        shift = rng.randrange(1, 100)
        scaled = [[(w, bits + (shift << 23)) for w, bits in cycle] for cycle in cycles]
        result, scaled_result = filter_single(cycles), filter_single(scaled)
        if result & 0x7F800000:
            assert scaled_result == result + (shift << 23)


def test_sticky_bit_breaks_a_tie():
    # two texels near 1.0 sum to exactly 1 + 2**-24 in the window (2**55 + 2**31 units of 2**-55), a tie that rounds
    # to 1.0; a third texel of 2**-60 with weight 1 falls below the window and sets the sticky bit, so the lane rounds
    # up, as the exact sum does
    b_weight = (1 << 30) + (1 << 22)
    terms = [(FULL - 1 - b_weight, ONE), (b_weight, ONE + 2), (1, code(0, 67, 0))]
    assert filter_single([terms]) == ONE + 1 == exact_result([terms])
    # without the small texel the tie goes to even
    assert filter_single([[(FULL - (1 << 30), ONE), (1 << 30, ONE + 2)]]) == ONE


def test_truncated_terms_differ_from_the_exact_sum():
    # two texels near 1.0 put the window 3 units below the tie at 2**55 + 2**31; eight texels of 0.9 units each are
    # truncated to zero and leave the sticky half unit, so the lane rounds down where the exact sum (7.2 units above
    # the window) rounds up
    b_weight = (1 << 31) + (1 << 26) - 3
    a_weight = FULL - 8 - b_weight
    tiny = code(0, 103, 15099494 - (1 << 23))
    terms = [(a_weight, ONE), (b_weight, ONE + 1)] + [(1, tiny)] * 8
    assert a_weight * (1 << 23) + b_weight * ((1 << 23) + 1) == (1 << 55) + (1 << 31) - 3
    assert filter_single([terms]) == ONE
    assert exact_result([terms]) == ONE + 1


def test_negative_terms_truncate_toward_minus_infinity():
    # the window sits 3 units above the tie; eight texels of -0.9 units each take one unit off apiece, so the lane
    # ends 5 units below the tie plus the sticky half unit and rounds down, as the exact sum does
    b_weight = (1 << 31) + (1 << 26) + 3
    a_weight = FULL - 8 - b_weight
    tiny = code(1, 103, 15099494 - (1 << 23))
    terms = [(a_weight, ONE), (b_weight, ONE + 1)] + [(1, tiny)] * 8
    assert a_weight * (1 << 23) + b_weight * ((1 << 23) + 1) == (1 << 55) + (1 << 31) + 3
    assert filter_single([terms]) == ONE == exact_result([terms])


def test_probe_cycle_order_changes_the_truncation():
    # two texels of half a unit each, summed in earlier probe cycles, reach the window exactly and complete a tie that
    # rounds to even (up); added after the large texels, each is truncated and the lane rounds down
    b_weight = (1 << 31) + 5592405
    a_weight = FULL - 2 - b_weight
    large = [(a_weight, ONE), (b_weight, ONE + 3)]
    assert a_weight * (1 << 23) + b_weight * ((1 << 23) + 3) == (1 << 55) + 3 * (1 << 31) - 1
    half_unit = code(0, 103, 0)
    early = filter_single([[(1, half_unit)], [(1, half_unit)], large])
    late = filter_single([large, [(1, half_unit)], [(1, half_unit)]])
    assert early == ONE + 2 == exact_result([large, [(1, half_unit)] * 2])
    assert late == ONE + 1


def test_first_cycle_starts_from_zero():
    # the window starts at e = 0, so a first cycle of only zeros changes nothing
    assert filter_single([[(FULL // 2, 0)], [(FULL // 2, ONE)]]) == 0x3F000000


# subnormals, zeros and special values

def test_subnormals_flush_to_zero_terms():
    assert filter_single([[(FULL, 0x00000001)]]) == 0
    assert filter_single([[(FULL, 0x807FFFFF)]]) == NEGATIVE_ZERO
    assert filter_single([[(QUARTER, 0x807FFFFF), (3 * QUARTER, 0x80000000)]]) == NEGATIVE_ZERO
    assert filter_single([[(QUARTER, 0x807FFFFF), (3 * QUARTER, 0x00000001)]]) == 0
    assert filter_single([[(QUARTER, 0x807FFFFF)], [(3 * QUARTER, ONE)]]) == 0x3F400000


def test_results_below_the_smallest_normal_return_plus_zero():
    assert filter_single([[(FULL // 2, SMALLEST_NORMAL), (FULL // 2, 0)]]) == 0
    assert filter_single([[(FULL // 2, SMALLEST_NORMAL | NEGATIVE_ZERO), (FULL // 2, 0)]]) == 0
    assert filter_single([[(FULL // 2, SMALLEST_NORMAL | NEGATIVE_ZERO), (FULL // 2, NEGATIVE_ZERO)]]) == 0
    assert filter_single([[(FULL - 1, SMALLEST_NORMAL), (1, 0)]]) == SMALLEST_NORMAL


def test_negative_zero_needs_every_texel_negative_zero():
    assert filter_single([[(QUARTER, NEGATIVE_ZERO)] * 4]) == NEGATIVE_ZERO
    assert filter_single([[(QUARTER, NEGATIVE_ZERO)] * 3 + [(QUARTER, 0)]]) == 0
    assert filter_single([[(QUARTER, NEGATIVE_ZERO)] * 3 + [(0, 0)]]) == NEGATIVE_ZERO
    # a cancelling sum is +0, not -0
    assert filter_single([[(2 * QUARTER, code(1, 127, 0)), (2 * QUARTER, code(0, 127, 0))]]) == 0


def test_nan_and_infinities():
    assert filter_single([[(QUARTER, QUIET_NAN), (3 * QUARTER, ONE)]]) == QUIET_NAN
    assert filter_single([[(QUARTER, 0xFFC12345), (3 * QUARTER, POSITIVE_INFINITY)]]) == QUIET_NAN
    assert filter_single([[(QUARTER, 0x7F800001)], [(3 * QUARTER, NEGATIVE_ZERO)]]) == QUIET_NAN
    assert filter_single([[(QUARTER, POSITIVE_INFINITY)], [(3 * QUARTER, NEGATIVE_INFINITY)]]) == QUIET_NAN
    assert filter_single([[(QUARTER, POSITIVE_INFINITY), (3 * QUARTER, FLT_MAX | NEGATIVE_ZERO)]]) == POSITIVE_INFINITY
    assert filter_single([[(QUARTER, NEGATIVE_INFINITY), (3 * QUARTER, NEGATIVE_ZERO)]]) == NEGATIVE_INFINITY
    # zero weights hide every special value
    assert filter_single([[(0, QUIET_NAN), (0, POSITIVE_INFINITY), (FULL, ONE)], [(0, NEGATIVE_INFINITY)]]) == ONE


def test_zero_weight_extremes_take_no_part():
    # FLT_MAX of zero weight beside a weighted 5.0, as in the design review
    five = 0x40A00000
    for extreme in (FLT_MAX, FLT_MAX | NEGATIVE_ZERO, POSITIVE_INFINITY, NEGATIVE_INFINITY, QUIET_NAN, NEGATIVE_ZERO):
        assert filter_single([[(FULL, five), (0, extreme), (0, extreme), (0, extreme)]]) == five
        assert filter_single([[(0, extreme)], [(FULL, five)], [(0, extreme)]]) == five
    rng = seeded("r32f_zero_weights")
    for _ in range(300):
        terms = [(w, code(rng.randrange(2), rng.randrange(1, 120), rng.randrange(1 << 23))) for w in split_weights(rng, 4)]
        padded = [terms + [(0, rng.choice([FLT_MAX, POSITIVE_INFINITY, QUIET_NAN, code(0, 254, 5)]))]]
        assert filter_single([terms]) == filter_single(padded)


# whole lanes through the model

def r32f_model(width, height, levels, codes_of, sampler):
    memory = Memory()
    texture = TextureDescriptor(width=width, height=height, fmt=FORMAT_R32F, levels=levels, base=0x10000 >> 8)
    offset = 0
    for level in range(levels):
        texture.level_offsets[level] = offset
        offset += (texture.level_bytes(level) + 255) // 256
    texture.level_offsets[0] = 0
    for level in range(levels):
        level_width, level_height = texture.level_size(level)
        for y in range(level_height):
            for x in range(level_width):
                memory.write(texture.texel_address(level, 0, x, y), codes_of(level, x, y).to_bytes(4, "little"))
    model = CptModel(memory)
    model.tex_base, model.smp_base = 0x1000, 0x2000
    memory.write(model.texture_address(0), texture.pack())
    memory.write(model.sampler_address(0), sampler.pack())
    return model


def lane_codes(response):
    assert not response.error
    for lane in response.lanes:
        assert lane[2] == 0 and lane[3] == 0
    return [lane[0] | lane[1] << 16 for lane in response.lanes]


def mode_sampler(filter_mode, probe_filter, probes, **fields):
    return SamplerDescriptor(filter=filter_mode, probe_filter=probe_filter, max_probes=probes, **fields)


CONSTANTS = [(POSITIVE_INFINITY, POSITIVE_INFINITY), (NEGATIVE_INFINITY, NEGATIVE_INFINITY), (QUIET_NAN, QUIET_NAN),
             (0xFFC12345, QUIET_NAN), (NEGATIVE_ZERO, NEGATIVE_ZERO), (0x807FFFFF, NEGATIVE_ZERO), (0, 0),
             (FLT_MAX, FLT_MAX), (FLT_MAX | NEGATIVE_ZERO, FLT_MAX | NEGATIVE_ZERO), (SMALLEST_NORMAL, SMALLEST_NORMAL),
             (SMALLEST_NORMAL | NEGATIVE_ZERO, SMALLEST_NORMAL | NEGATIVE_ZERO), (0x3EAAAAAB, 0x3EAAAAAB)]


@pytest.mark.parametrize("mode", MODES, ids=lambda mode: f"filter{mode[0]}_probe{mode[1]}_max{mode[2]}")
@pytest.mark.parametrize("constant,expected", CONSTANTS, ids=lambda value: f"{value:#010x}")
def test_constant_textures_in_every_mode(mode, constant, expected):
    # constant special values, as in the design review
    width, height = 16, 16
    model = r32f_model(width, height, 5, lambda level, x, y: constant, mode_sampler(*mode, wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT))
    requests = [Request.from_floats([0.3] * 4, [0.55] * 4, lod=0.4),
                Request.from_floats([0.4] * 4, [0.6] * 4, dudx=13.0 / width, dvdx=0.0, dudy=0.0, dvdy=1.0 / height),
                Request.from_floats([0.1, 0.2, 0.1, 0.2], [0.7, 0.7, 0.9, 0.9], lod=1.5)]
    probes = set()
    for request in requests:
        assert lane_codes(model.sample(request)) == [expected] * 4
        probes.add(model.last_trace.probe_cycles)
    if mode[0] == FILTER_ANISOTROPIC and mode[2] == 16:
        assert 16 in probes


@pytest.mark.parametrize("clear", [FLT_MAX, FLT_MAX | NEGATIVE_ZERO, POSITIVE_INFINITY, QUIET_NAN])
def test_zero_weight_extremes_at_texel_centres_and_whole_lods(clear):
    # the zero-weight case of the design review through the whole lane
    five = 0x40A00000
    spots = {0: (5, 9), 1: (2, 4), 2: (1, 2), 3: (0, 1), 4: (0, 0)}

    def codes_of(level, x, y):
        return five if (x, y) == spots[level] else clear

    for filter_mode in (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR, FILTER_ANISOTROPIC):
        model = r32f_model(16, 16, 5, codes_of, mode_sampler(filter_mode, 0, 16, wrap_u=WRAP_CLAMP_EDGE, wrap_v=WRAP_CLAMP_EDGE))
        for level, (x, y) in spots.items():
            size = 16 >> level
            request = Request.from_floats([(x + 0.5) / size] * 4, [(y + 0.5) / size] * 4, lod=float(level), lod_explicit=True)
            assert lane_codes(model.sample(request)) == [five] * 4, (filter_mode, level)


def test_probe_cycles_run_from_the_most_negative_offset():
    # a 16-probe lane along u over a texture whose values grow by binades: each probe cycle is one entry of the
    # lane's cycle list, in the order of its offset
    from model.cpt_model import probe_cycles
    width, height = 64, 4
    sampler = mode_sampler(FILTER_ANISOTROPIC, 0, 16, wrap_u=WRAP_CLAMP_EDGE, wrap_v=WRAP_CLAMP_EDGE)
    model = r32f_model(width, height, 1, lambda level, x, y: code(0, 100 + x, 0), sampler)
    model.sample(Request.from_floats([0.5] * 4, [0.5] * 4, dudx=13.0 / width, dvdx=0.0, dudy=0.0, dvdy=1.0 / height))
    lane = model.last_trace.lanes[0]
    assert lane.probes == 16
    cycles = probe_cycles(model.last_trace.texture, sampler, 0, lane.texels)
    first_texel = [min((bits >> 23) & 0xFF for _, bits in cycle) for cycle in cycles]
    assert first_texel == sorted(first_texel) and first_texel[0] < first_texel[-1]


def test_depth_compare_returns_the_rounded_visibility():
    # the compare turns texels into 1.0 and +0, so the window is exact
    rng = seeded("r32f_depth_visibility")
    values = [0.25, 0.5, 0.75, float("inf"), -0.0]

    def codes_of(level, x, y):
        return struct.unpack("<I", struct.pack("<f", values[(x * 7 + y * 3 + level) % len(values)]))[0]

    def passes(function, bits):
        texel = struct.unpack("<f", struct.pack("<I", bits))[0]
        return 0.5 < texel if function == COMPARE_LESS else 0.5 >= texel

    for function in (COMPARE_LESS, COMPARE_GREATER_EQUAL):
        sampler = mode_sampler(FILTER_ANISOTROPIC, 0, 16, wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT, compare=True,
                               compare_function=function)
        model = r32f_model(16, 16, 5, codes_of, sampler)
        fractional = 0
        for _ in range(40):
            u, v = rng.random(), rng.random()
            request = Request.from_floats([u] * 4, [v] * 4, dudx=rng.uniform(0.5, 13.0) / 16, dvdx=0.0, dudy=0.0,
                                          dvdy=1.0 / 16, ref=0.5)
            result = lane_codes(model.sample(request))[0]
            passed = sum(t.weight for t in model.last_trace.lanes[0].texels if passes(function, t.channels[0]))
            assert result == nearest_even(Fraction(passed, FULL))
            fractional += 0 < passed < FULL
        assert fractional > 10
