import hashlib
import math
import random
from fractions import Fraction

import pytest

from model.feline import (
    INV,
    LTW,
    ONE,
    RCP,
    TW,
    WT,
    float_setup,
    feline_setup,
    radius_of,
    signed_part,
    signed_sum,
    single_probe,
    step_component,
)
from model.fp import f32_bits, f32_value
from model.lod import length_value, vector_length

from fp32_parts import (
    FLUSH,
    LENGTH_HIGH,
    LENGTH_LOW,
    NAMED_VECTOR,
    RADIUS_SLACK,
    RATIO_KINDS,
    SATURATION,
    derivative_pair,
    diagonal_length_bounds,
    exact_part,
    float_part,
    larger_derivative,
    level_size,
    nearest_f32,
    signed_exact_part,
)

HIGH_QUALITY = 0x9264A4F8
HIGH_EFFICIENCY = 0x95C534F8
NEAREST_UNIT = 0x10040100


def param_value(length_factor, blur_factor, alias_factor, ceiling):
    return (int(ceiling) << 31) | (alias_factor << 20) | (blur_factor << 10) | length_factor


def seeded(name):
    return random.Random(int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little"))


def setup_texels(x, y, parameters, max_probes=16, size=64, lod=None):
    """Setup of a lane with derivative vectors x and y in texels of a size x size texture."""
    bits = [f32_bits(value / size) for value in (x[0], x[1], y[0], y[1])]
    lane = feline_setup(*bits, size, size, max_probes, parameters)
    return single_probe(lane, lane.lod_raw if lod is None else lod, size, size)


# constant tables

TABLE_AS_PRINTED = """
    0   1  256
    1   2    0 128
    2   2    0 128
    3   2    0 128
    4   2    0 128
    5   3  102  77
    6   3  108  74
    7   3  112  72
    8   3  116  70
    9   4    0  80  48
   10   4    0  81  47
   11   4    0  83  45
   12   4    0  84  44
   13   5   72  59  33
   14   5   72  60  32
   15   5   74  60  31
   16   5   74  60  31
   17   6    0  59  44  25
   18   6    0  60  44  24
   19   6    0  61  44  23
   20   6    0  61  44  23
   21   7   54  48  34  19
   22   7   54  48  34  19
   23   7   54  49  34  18
   24   7   56  49  33  18
   25   8    0  47  39  27  15
   26   8    0  47  39  27  15
   27   8    0  47  39  27  15
   28   8    0  48  39  26  15
   29   9   42  40  32  22  13
   30   9   44  40  32  22  12
   31   9   44  40  32  22  12
   32   9   44  41  32  21  12
   33  10    0  39  34  26  18  11
   34  10    0  39  34  26  18  11
   35  10    0  39  34  26  18  11
   36  10    0  39  34  26  18  11
   37  11   36  34  29  22  15  10
   38  11   36  35  29  22  15   9
   39  11   36  35  29  22  15   9
   40  11   36  35  29  22  15   9
   41  12    0  33  30  25  19  13   8
   42  12    0  33  30  25  19  13   8
   43  12    0  33  30  25  19  13   8
   44  12    0  33  30  25  19  13   8
   45  13   32  30  26  22  16  11   7
   46  13   32  30  26  22  16  11   7
   47  13   32  30  26  22  16  11   7
   48  13   32  30  26  22  16  11   7
   49  14    0  29  27  23  19  14  10   6
   50  14    0  29  27  23  19  14  10   6
   51  14    0  29  27  23  19  14  10   6
   52  14    0  29  27  23  19  14  10   6
   53  15   28  26  24  20  16  13   9   6
   54  15   28  26  24  20  17  12   9   6
   55  15   28  26  24  21  16  12   9   6
   56  15   28  26  24  21  16  12   9   6
   57  16    0  25  24  21  18  15  11   8   6
   58  16    0  25  24  22  18  15  11   8   5
   59  16    0  25  24  22  18  15  11   8   5
   60  16    0  25  24  22  18  15  11   8   5
"""


def test_weight_table_as_printed():
    rows = [line.split() for line in TABLE_AS_PRINTED.strip().splitlines()]
    assert len(rows) == 61
    for fields in rows:
        row, count, columns = int(fields[0]), int(fields[1]), [int(value) for value in fields[2:]]
        assert list(WT[row]) == columns, row
        assert count == (1 if row == 0 else (row + 7) >> 2)


def test_weight_rows_sum_to_one():
    for row, weights in enumerate(WT):
        count = 1 if row == 0 else (row + 7) >> 2
        total = sum(weights[(abs(n) + 1) // 2] for n in range(-(count - 1), count, 2))
        assert total == 256, (row, weights)
        # weights fall away from the centre and are never zero
        used = [weights[(abs(n) + 1) // 2] for n in range(0 if count & 1 else 1, count, 2)]
        assert used == sorted(used, reverse=True) and min(used) > 0, (row, weights)


def test_reciprocal_tables():
    for j in range(256):
        assert abs(RCP[j] * (256 + j) - (1 << 18)) <= (256 + j) // 2
    assert (RCP[0], RCP[255]) == (1024, 513)
    assert TW[1] == 65536 and TW[3] == 32768 and TW[16] == round((1 << 17) / 17)
    assert INV[1] == 0 and INV[2] == 4096 and INV[16] == 273
    assert LTW[1] == 0 and LTW[3] == -256 and LTW[7] == -512 and LTW[15] == -768
    assert all(LTW[n] < 0 for n in range(2, 17))


def test_ratio_never_below_one():
    """Z >= 1024 for every pair of radii with M > m, by brute force over the mantissas."""
    for major_mantissa in range(256, 512):
        for minor_mantissa in range(256, major_mantissa + 1):
            for gap in range(0, 8):
                if gap == 0 and major_mantissa == minor_mantissa:
                    continue
                ratio = min((1 << 17) - 1, (major_mantissa * RCP[minor_mantissa - 256] << gap) >> 8)
                assert ratio >= 1024, (major_mantissa, minor_mantissa, gap)


# probe count

def test_probes_clamp_to_max_probes():
    rng = seeded("feline_clamp")
    for parameters in (HIGH_QUALITY, HIGH_EFFICIENCY, NEAREST_UNIT, param_value(256, 384, 384, True)):
        for max_probes in range(1, 17):
            for _ in range(30):
                angle = rng.uniform(0, math.pi)
                major = 2.0 ** rng.uniform(-3, 8)
                minor = major * 2.0 ** rng.uniform(-7, 0)
                x = (major * math.cos(angle), major * math.sin(angle))
                y = (-minor * math.sin(angle), minor * math.cos(angle))
                lane = setup_texels(x, y, parameters, max_probes)
                assert 1 <= lane.i_probes <= max_probes
                assert lane.probes == lane.i_probes or lane.probes == 1
                assert len(lane.weights) == lane.probes and sum(lane.weights) == 256
                # the weight row belongs to the probe count
                assert lane.row == 0 if lane.probes == 1 else (lane.row + 7) >> 2 == lane.probes


def test_long_footprint_clamped_and_widened():
    for parameters in (HIGH_QUALITY, HIGH_EFFICIENCY, NEAREST_UNIT):
        for max_probes in (1, 2, 7, 16):
            lane = setup_texels((48.0, 0.0), (0.0, 1.0), parameters, max_probes)
            assert lane.i_probes == max_probes and lane.widened
            # widening raises the LOD to the log2 of the spacing of max_probes probes along the major axis
            unclamped = setup_texels((48.0, 0.0), (0.0, 1.0), parameters, 16)
            assert lane.lod_raw >= unclamped.lod_raw


@pytest.mark.parametrize("blur_factor,alias_factor", [(384, 384), (512, 256), (1023, 1023), (256, 512)])
def test_ceiling_rule_below_one_probe(blur_factor, alias_factor):
    """A ceiling-rule set whose blurFactor times aliasFactor is at least 2 counts zero probes for a round footprint."""
    parameters = param_value(256, blur_factor, alias_factor, True)
    for size in (0.25, 1.0, 3.0, 40.0):
        lane = setup_texels((size, 0.0), (0.0, size), parameters)
        assert lane.ratio == 1024
        assert lane.i_probes == 1 and lane.probes == 1 and lane.weights == [256]
        assert lane.step_u == 0 and lane.step_v == 0


def test_nearest_rule_every_count():
    """Ratios (N + 1) / 2 give exactly N probes under the nearest rule with unit factors."""
    for count in range(1, 17):
        lane = setup_texels(((count + 1) / 2 * 1.004, 0.0), (0.0, 1.0), NEAREST_UNIT)
        assert lane.probes == count
        assert len(lane.weights) == count and sum(lane.weights) == 256
        offsets = [n for n in range(-(count - 1), count, 2)]
        assert all(n % 2 == (count - 1) % 2 for n in offsets)


def test_high_quality_13_0_12_5():
    """Design review case: three probes with the LOD at about 2.58, kept with one stored level."""
    lane = setup_texels((13.0, 0.0), (12.0, 5.0), HIGH_QUALITY)
    assert lane.probes == 3
    assert abs(lane.lod_raw / 256 - 2.58) < 0.05
    # past the 1x1 level of a 64x64 chain the lane takes a single probe
    past = setup_texels((13.0 * 32, 0.0), (12.0 * 32, 5.0 * 32), HIGH_QUALITY)
    assert past.lod_raw >= 6 * 256 and past.probes == 1 and past.weights == [256]
    # an LOD that reaches the 1x1 level only through the bias also gives one probe
    biased = setup_texels((13.0, 0.0), (12.0, 5.0), HIGH_QUALITY, lod=6 * 256)
    assert biased.probes == 1


def test_magnification_and_degenerate_derivatives():
    for x, y in (((0.0, 0.0), (0.0, 0.0)), ((0.3, 0.0), (0.0, 0.9)), ((0.01, 0.2), (-0.5, 0.02)), ((0.7, 0.0), (0.7, 0.0))):
        for parameters in (HIGH_QUALITY, HIGH_EFFICIENCY, NEAREST_UNIT):
            lane = setup_texels(x, y, parameters)
            assert lane.major == ONE and lane.minor == ONE
            assert lane.ratio == 1024 and lane.probes == 1 and lane.lod_raw == 0
    # parallel vectors have a zero diagonal, so the minor radius is one texel
    lane = setup_texels((6.0, 2.0), (6.0, 2.0), NEAREST_UNIT)
    assert lane.minor == ONE and lane.probes > 1
    # NaN is a zero part and infinity saturates
    nan = feline_setup(0x7FC00000, 0, 0, f32_bits(1 / 64), 64, 64, 16, NEAREST_UNIT)
    assert nan.ratio == 1024
    infinite = single_probe(feline_setup(0x7F800000, 0, 0, f32_bits(1 / 64), 64, 64, 16, NEAREST_UNIT), 0, 64, 64)
    assert infinite.i_probes == 16 and infinite.step_u == 0x7F800000 and infinite.step_v == 0


# setup arithmetic

def wide_part(sign, exponent, wide):
    """A part of Setup step 1 from its sign bit, exponent and wide mantissa."""
    return (sign, exponent, wide >> 12, wide)


def test_wide_parts():
    """Setup step 1: each part carries its sign bit and w = floor(s * 2^(23 - e)), or 2^24 - 1 when it saturates."""
    rng = seeded("wide_parts")
    for _ in range(20000):
        size = level_size(rng)
        bits = larger_derivative(rng, size, 64) | (rng.getrandbits(1) << 31)
        part = exact_part(bits, size)
        exponent = part.numerator.bit_length() - part.denominator.bit_length()
        if Fraction(2) ** exponent > part:
            exponent -= 1
        wide = math.floor(part * Fraction(2) ** (23 - exponent))
        assert 1 << 23 <= wide < 1 << 24
        assert signed_part(bits, size) == (bits >> 31, exponent, wide >> 12, wide), (hex(bits), size)
    for bits in (0x7F800000, 0xFF800000, f32_bits(2.0 ** 63)):
        assert signed_part(bits, 2) == (bits >> 31, 63, 4095, (1 << 24) - 1)
    # (2 - 2^-23) * 2^63 is the largest part below 2^64
    assert signed_part(0x5F7FFFFF, 1) == (0, 63, 4095, (1 << 24) - 1)
    # 3 * (2^23 + 4095) = 0x1802FFD in units of 2^-23, so w = 0x1802FFD >> 1
    assert signed_part(0xBF800FFF, 3) == (1, 1, 3073, 0xC017FE)
    for bits in (0x00000000, 0x80000000, 0x00000001, 0x7FC00000):
        assert signed_part(bits, 5) is None


def test_signed_sum():
    twelve_and_a_half = wide_part(0, 3, 0xC80000)
    saturated = wide_part(0, 63, (1 << 24) - 1)
    assert signed_sum(None, None, False) is None
    assert signed_sum(wide_part(0, 3, 0xC80FFF), None, True) == (0, 3, 3200)
    assert signed_sum(None, wide_part(0, 3, 0xC80FFF), True) == (1, 3, 3200)
    assert signed_sum(twelve_and_a_half, twelve_and_a_half, True) is None
    assert signed_sum(wide_part(1, 2, 0x900000), wide_part(0, 2, 0x900000), False) is None
    # 12.5 - 2 = 10.5: b = 0x800000 >> 2 and s = 0xA80000 needs no shift
    assert signed_sum(twelve_and_a_half, wide_part(1, 1, 0x800000), False) == (0, 3, 2688)
    # the carry keeps the low bits of both operands: 0xFFFFFF + 0x800001 = 0x1800000, >> 13 gives 3072
    assert signed_sum(wide_part(0, 3, 0xFFFFFF), wide_part(0, 3, 0x800001), False) == (0, 4, 3072)
    # 32 - 31.9921875: s = 0x800000 - (0xFFF000 >> 1) = 2^11, so k = 12
    assert signed_sum(wide_part(0, 5, 0x800000), wide_part(0, 4, 0xFFF000), True) == (0, -7, 2048)
    # operands equal in their top 12 bits: s = 0xFFF and k = 12
    assert signed_sum(wide_part(0, 0, 0x800FFF), wide_part(1, 0, 0x800000), False) == (0, -12, 4095)
    # ordered by (e, w), so the second operand is A and gives the sign: s = 1 and k = 23
    assert signed_sum(wide_part(0, 2, 0x900001), wide_part(1, 2, 0x900002), False) == (1, -21, 2048)
    # the smaller operand is aligned over 24 bits: a gap of 23 keeps b = 1, one of 24 gives b = 0
    assert signed_sum(twelve_and_a_half, wide_part(0, -20, 0xFFFFFF), True) == (0, 3, 3199)
    assert signed_sum(twelve_and_a_half, wide_part(0, -21, 0xFFFFFF), True) == (0, 3, 3200)
    # s = 1 with k = 23 reaches exponent -126 from eA = -103, and becomes zero from eA = -104
    assert signed_sum(wide_part(0, -103, 0x800001), wide_part(1, -103, 0x800000), False) == (0, -126, 2048)
    assert signed_sum(wide_part(0, -104, 0x800001), wide_part(1, -104, 0x800000), False) is None
    # carry into exponent 63, and past it
    assert signed_sum(wide_part(1, 62, 0xFFFFFF), wide_part(1, 62, 0xFFFFFF), False) == (1, 63, 4095)
    assert signed_sum(wide_part(0, 63, 0x800000), wide_part(0, 63, 0x800000), False) == (0, 63, 4095)
    # saturated operands: s = 2^24 - 1 - 2^23 gives k = 1 and (2^24 - 2) >> 12 = 4095
    assert signed_sum(saturated, None, False) == (0, 63, 4095)
    assert signed_sum(saturated, saturated, True) is None
    assert signed_sum(saturated, wide_part(0, 63, 0x800000), True) == (0, 62, 4095)


def diagonal_value(part):
    if part is None:
        return Fraction(0)
    sign, exponent, mantissa = part
    value = mantissa * Fraction(2) ** (exponent - 11)
    return -value if sign else value


def flushed_vector_outcome(rng, first, second, size, subtract):
    """Setup step 3 for a vector whose u part is the flushed diagonal part of first and second and whose v part is
    formed from a random pair: shorter than ONE with the lane's minor radius ONE, or within the widened bound."""
    other_first, other_second = derivative_pair(rng, rng.choice(RATIO_KINDS), size, size, top=63)
    derivatives = (first, other_first, second, other_second)
    sign = -1 if subtract else 1
    true_u = signed_exact_part(first, size) + sign * signed_exact_part(second, size)
    true_v = signed_exact_part(other_first, size) + sign * signed_exact_part(other_second, size)
    true = math.hypot(float(true_u), float(true_v))
    if true < 1:
        lane = feline_setup(*derivatives, size, size, 16, NEAREST_UNIT)
        assert lane.minor == ONE, ([hex(d) for d in derivatives], size, subtract, lane.minor)
        return "short"
    u = signed_sum(signed_part(first, size), signed_part(second, size), subtract)
    v = signed_sum(signed_part(other_first, size), signed_part(other_second, size), subtract)
    assert u is None and v is not None
    length = length_value(vector_length(None, v[1:3]))
    largest = float(max(exact_part(d, size) for d in derivatives))
    low, high = diagonal_length_bounds(largest, true)
    assert low <= length / true - 1 <= high, ([hex(d) for d in derivatives], size, subtract, length / true - 1)
    return "long"


def test_diagonal_parts_within_stated_error(figures):
    """Setup step 2: a diagonal part differs from the exact signed sum S by less than 2^-11 |S| plus 2^-21 of the
    larger part, unless the sum saturates or becomes zero by its exponent. A sum becomes zero by its exponent only
    below 2^-126 texels, and its vector then meets the claim of Setup step 3."""
    worst = Fraction(0)
    saturated = 0
    flushed = {"short": 0, "long": 0}
    for kind in RATIO_KINDS:
        rng = seeded(f"diagonal_{kind}")
        # the other part of each flushed vector comes from a stream of its own, so the sweep keeps its cases
        partner_rng = seeded(f"diagonal_flushed_partner_{kind}")
        for _ in range(3000):
            size = level_size(rng)
            # parts below 2^64, so no operand saturates
            first, second = derivative_pair(rng, kind, size, size)
            larger = max(exact_part(first, size), exact_part(second, size))
            for subtract in (False, True):
                exact = signed_exact_part(first, size) + (-1 if subtract else 1) * signed_exact_part(second, size)
                result = signed_sum(signed_part(first, size), signed_part(second, size), subtract)
                if larger == 0:
                    assert result is None
                    continue
                if abs(exact) >= SATURATION:
                    # outside the stated error, checked for the rule's outcome instead
                    assert result == (int(exact < 0), 63, 4095), (hex(first), hex(second), size, subtract, result)
                    saturated += 1
                    continue
                if result is None and exact != 0:
                    assert abs(exact) < FLUSH, (hex(first), hex(second), size, subtract, float(exact))
                    flushed[flushed_vector_outcome(partner_rng, first, second, size, subtract)] += 1
                    continue
                bound = abs(exact) / 2048 + larger / 2 ** 21
                error = abs(diagonal_value(result) - exact)
                assert error < bound, (hex(first), hex(second), size, subtract, float(error / bound))
                worst = max(worst, error / bound)
    # both outcomes of Setup step 3 must be reached, or the flushed check has not run
    assert flushed["short"] and flushed["long"], flushed
    figures.append(f"diagonal parts of Setup step 2: worst error {float(worst):.4f} of the stated bound, "
                   f"{saturated} saturated sums checked for their outcome, {sum(flushed.values())} sums flushed below "
                   f"2^-126 texels, whose vectors are {flushed['short']} shorter than ONE with the minor radius ONE "
                   f"and {flushed['long']} within the widened length bound")


def test_saturated_diagonal_parts():
    """Sums outside the stated error of Setup step 2 give the outcome of its rules, and the lane one probe."""
    size = 256
    # ax = 2^70 saturates and ay = 2^63 does not
    ax, ay = signed_part(f32_bits(2.0 ** 62), size), signed_part(f32_bits(2.0 ** 55), size)
    assert ax == (0, 63, 4095, (1 << 24) - 1) and ay == (0, 63, 2048, 1 << 23)
    assert signed_sum(ax, ay, False) == (0, 63, 4095)
    assert signed_sum(ax, ay, True) == (0, 62, 4095)
    # radii (63, 511) of x and s, (63, 256) of y and (62, 511) of d, so Z = (511 * 513 * 2) >> 8 = 2047, three
    # probes before step 12, and Lm = 62 * 256 + 255 saturates the LOD
    lane = feline_setup(f32_bits(2.0 ** 62), 0, f32_bits(2.0 ** 55), 0, size, size, 16, NEAREST_UNIT)
    assert lane.major == (63, 511) and lane.minor == (62, 511)
    assert lane.ratio == 2047 and lane.i_probes == 3 and not lane.widened and lane.lod_raw == 8191
    lane = single_probe(lane, lane.lod_raw, size, size)
    assert lane.probes == 1 and lane.weights == [256] and lane.step_u == 0 and lane.step_v == 0

    # ay = 2^66 saturates too, so ud = 0 and the zero d vector raises the minor radius to ONE
    ay = signed_part(f32_bits(2.0 ** 58), size)
    assert ay == ax
    assert signed_sum(ax, ay, False) == (0, 63, 4095) and signed_sum(ax, ay, True) is None
    lane = feline_setup(f32_bits(2.0 ** 62), 0, f32_bits(2.0 ** 58), 0, size, size, 16, NEAREST_UNIT)
    assert lane.major == (63, 511) and lane.minor == ONE
    assert lane.ratio == (1 << 17) - 1 and lane.i_probes == 16 and lane.widened and lane.lod_raw == 8191
    assert single_probe(lane, lane.lod_raw, size, size).probes == 1

    # x = y = (1.5 * 2^63, 0) texels: us carries past the top exponent, a third short of the true 3 * 2^63
    part = signed_part(f32_bits(1.5 * 2.0 ** 55), size)
    assert part == (0, 63, 3072, 0xC00000)
    us, ud = signed_sum(part, part, False), signed_sum(part, part, True)
    assert us == (0, 63, 4095) and ud is None
    assert length_value(vector_length(us[1:3], None)) / (3 * 2.0 ** 63) - 1 < -0.33
    lane = feline_setup(f32_bits(1.5 * 2.0 ** 55), 0, f32_bits(1.5 * 2.0 ** 55), 0, size, size, 16, NEAREST_UNIT)
    assert lane.major == (63, 384) and lane.minor == ONE and lane.lod_raw == 8191
    assert single_probe(lane, lane.lod_raw, size, size).probes == 1


def test_radii_against_true_length(figures):
    """Radii of the x, y, s and d vectors of Setup step 3 against the true length.

    x and y meet the length bound of LOD step 3, s and d that bound widened by
    2^-20 times the largest part over the true length, and every radius may lie
    a further 2^-8 of itself below its length.
    """
    worst = {name: [1.0, 1.0] for name in ("x", "y", "s", "d")}
    flushed_short = []
    flushed_long = []

    def check(name, p, q, u, v, largest, derivatives, width, height):
        radius = radius_of(p, q)
        true = math.hypot(u, v)
        if true == 0:
            assert radius is None
            return
        if (p is None and u != 0) or (q is None and v != 0):
            # a diagonal part that became zero by its exponent, below 2^-126 texels
            assert name in ("s", "d")
            exact = [signed_exact_part(d, size) for d, size in zip(derivatives, (width, height, width, height))]
            sign = -1 if name == "d" else 1
            for part, value in ((p, exact[0] + sign * exact[2]), (q, exact[1] + sign * exact[3])):
                assert part is not None or abs(value) < FLUSH, (name, [hex(d) for d in derivatives], float(value))
            if true < 1:
                lane = feline_setup(*derivatives, width, height, 16, NEAREST_UNIT)
                assert lane.minor == ONE, (name, [hex(d) for d in derivatives], lane.minor)
                flushed_short.append(name)
                return
            flushed_long.append(name)
        low, high = (LENGTH_LOW, LENGTH_HIGH) if name in ("x", "y") else diagonal_length_bounds(largest, true)
        ratio = radius[1] * 2.0 ** (radius[0] - 8) / true
        assert (1 + low) / (1 + RADIUS_SLACK) <= ratio <= 1 + high, (name, [hex(d) for d in derivatives], radius, ratio - 1)
        worst[name] = [min(worst[name][0], ratio), max(worst[name][1], ratio)]

    cases = [(NAMED_VECTOR[:2] + NAMED_VECTOR[:2], NAMED_VECTOR[2:])]
    for kind in RATIO_KINDS:
        rng = seeded(f"radii_{kind}")
        for _ in range(2000):
            width, height = level_size(rng), level_size(rng)
            dudx, dvdx = derivative_pair(rng, kind, width, height, top=63)
            if rng.random() < 0.5:
                dudy, dvdy = derivative_pair(rng, rng.choice(RATIO_KINDS), width, height, top=63)
            else:
                # y close to a multiple of x, so that the s and d vectors have two comparable terms in each part
                scale = rng.uniform(0.05, 1.0)
                dudy = nearest_f32(f32_value(dudx & 0x7FFFFFFF) * scale * rng.uniform(0.9, 1.0))
                dvdy = nearest_f32(f32_value(dvdx & 0x7FFFFFFF) * scale * rng.uniform(0.9, 1.0))
            # derivatives of equal sign, so that s sums parts of equal sign and d subtracts them
            dudy = dudy & 0x7FFFFFFF | dudx & 0x80000000
            dvdy = dvdy & 0x7FFFFFFF | dvdx & 0x80000000
            cases.append(((dudx, dvdx, dudy, dvdy), (width, height)))

    for derivatives, (width, height) in cases:
        dudx, dvdx, dudy, dvdy = derivatives
        ax, bx = signed_part(dudx, width), signed_part(dvdx, height)
        ay, by = signed_part(dudy, width), signed_part(dvdy, height)
        parts = [float_part(d, size) for d, size in zip(derivatives, (width, height, width, height))]
        largest = max(parts)
        check("x", ax, bx, parts[0], parts[1], largest, derivatives, width, height)
        check("y", ay, by, parts[2], parts[3], largest, derivatives, width, height)
        check("s", signed_sum(ax, ay, False), signed_sum(bx, by, False), parts[0] + parts[2], parts[1] + parts[3],
              largest, derivatives, width, height)
        check("d", signed_sum(ax, ay, True), signed_sum(bx, by, True), parts[0] - parts[2], parts[1] - parts[3],
              largest, derivatives, width, height)
    for name, (low, high) in worst.items():
        short, long = flushed_short.count(name), flushed_long.count(name)
        figures.append(f"radius of the {name} vector of Setup step 3 against the true length: worst {100 * (low - 1):+.4f}% "
                       f"and {100 * (high - 1):+.4f}% over {len(cases) - short} lanes"
                       + (f" ({short + long} with a flushed diagonal part, {short} of them shorter than ONE with the "
                          f"minor radius ONE and left out of the figures, {long} within the bound)" if short + long else ""))


def diagonal_lengths(derivatives, width, height):
    """(name, length, true length, largest part) of the s and d vectors of a lane, from the exact fp32 parts."""
    sizes = (width, height, width, height)
    ax, bx, ay, by = (signed_part(d, size) for d, size in zip(derivatives, sizes))
    exact = [signed_exact_part(d, size) for d, size in zip(derivatives, sizes)]
    largest = float(max(abs(value) for value in exact))
    for name, subtract in (("s", False), ("d", True)):
        u, v = signed_sum(ax, ay, subtract), signed_sum(bx, by, subtract)
        true_u = exact[0] - exact[2] if subtract else exact[0] + exact[2]
        true_v = exact[1] - exact[3] if subtract else exact[1] + exact[3]
        length = length_value(vector_length(None if u is None else u[1:3], None if v is None else v[1:3]))
        yield name, length, math.hypot(float(true_u), float(true_v)), largest


def test_thin_parallelograms(figures):
    """Lengths of s and d within the widened bound of Setup step 3 where x and y are nearly parallel or antiparallel,
    with the short diagonal at least one texel and the largest part up to 500 times its length."""
    rng = seeded("thin_parallelograms")
    worst = {"s": [0.0, 0.0], "d": [0.0, 0.0]}
    highest_ratio = 0.0
    beyond = 0
    count = 4000
    for _ in range(count):
        width, height = level_size(rng), level_size(rng)
        ratio = 2.0 ** rng.uniform(1, math.log2(499))
        short = 2.0 ** rng.uniform(0, 30)
        angle = rng.uniform(0, 2 * math.pi)
        scale = ratio * short / max(abs(math.cos(angle)), abs(math.sin(angle)))
        x = (scale * math.cos(angle), scale * math.sin(angle))
        turn = rng.uniform(0, 2 * math.pi)
        y = (x[0] - short * math.cos(turn), x[1] - short * math.sin(turn))
        if rng.random() < 0.5:
            # antiparallel, so the short diagonal is s
            y = (-y[0], -y[1])
        derivatives = (nearest_f32(x[0] / width), nearest_f32(x[1] / height),
                       nearest_f32(y[0] / width), nearest_f32(y[1] / height))
        lengths = list(diagonal_lengths(derivatives, width, height))
        short_true = min(true for _, _, true, _ in lengths)
        assert short_true >= 1 - 2.0 ** -10
        highest_ratio = max(highest_ratio, lengths[0][3] / short_true)
        for name, length, true, largest in lengths:
            low, high = diagonal_length_bounds(largest, true)
            error = length / true - 1
            assert low <= error <= high, (name, [hex(d) for d in derivatives], width, height, error, low, high)
            if not LENGTH_LOW <= error <= LENGTH_HIGH:
                beyond += 1
            worst[name] = [min(worst[name][0], error), max(worst[name][1], error)]
    for name, (low, high) in worst.items():
        figures.append(f"length of the {name} vector of thin parallelograms against the true length: worst {100 * low:+.4f}% "
                       f"and {100 * high:+.4f}% over {count} lanes, largest part up to {highest_ratio:.1f} times the short "
                       f"diagonal, {beyond} lengths past the unwidened bound")


def test_diagonal_length_cases():
    size = 256
    # x = (128, 1.25), y = (120.06, 0): ay = 15736504 * 2^-17, so ud has s = 2^23 - (15736504 >> 1) = 520356,
    # k = 5 and m = (520356 << 5) >> 12 = 4065, which is 7.939453125 texels, and vd = 1.25 is (0, 2560)
    derivatives = [f32_bits(value / size) for value in (128.0, 1.25, 120.06, 0.0)]
    ax, bx, ay, by = (signed_part(d, size) for d in derivatives)
    assert ay == (0, 6, 15736504 >> 12, 15736504)
    ud, vd = signed_sum(ax, ay, True), signed_sum(bx, by, True)
    assert ud == (0, 2, 4065) and vd == (0, 0, 2560)
    assert diagonal_value(ud) == Fraction(7939453125, 10 ** 9)
    # b = 2560 >> 2 = 640 and 8b < 3 * 4065, so L = 128 * 4065 + 20 * 640 = 533120 and p = 19: 260 * 2^-5 = 8.125
    assert vector_length(ud[1:3], vd[1:3]) == (2, 533120)
    assert radius_of(ud, vd) == (3, 260)
    lane = feline_setup(*derivatives, size, size, 16, NEAREST_UNIT)
    assert lane.minor == (3, 260)
    for name, length, true, largest in diagonal_lengths(derivatives, size, size):
        low, high = diagonal_length_bounds(largest, true)
        assert low <= length / true - 1 <= high, (name, length / true - 1)

    # x = (128.0624, 128.0624), y = (120, 120): ax = 8392697 * 2^-16, so s = 8392697 - (15728640 >> 1) = 528377,
    # k = 4 and m = 2063 in both parts of d, and L = 179 * 2063 = 369277 with p = 18 gives the radius 360 * 2^-5
    derivatives = [f32_bits(value / size) for value in (128.0624, 128.0624, 120.0, 120.0)]
    ax, bx, ay, by = (signed_part(d, size) for d in derivatives)
    assert ax == (0, 7, 8392697 >> 12, 8392697)
    ud, vd = signed_sum(ax, ay, True), signed_sum(bx, by, True)
    assert ud == vd == (0, 3, 2063)
    assert vector_length(ud[1:3], vd[1:3]) == (3, 369277)
    assert radius_of(ud, vd) == (3, 360)
    assert feline_setup(*derivatives, size, size, 16, NEAREST_UNIT).minor == (3, 360)
    for name, length, true, largest in diagonal_lengths(derivatives, size, size):
        low, high = diagonal_length_bounds(largest, true)
        assert low <= length / true - 1 <= high, (name, length / true - 1)

    # parts (64, 10), here the d vector of x = (192, 10), y = (128, 0): b = 2560 >> 3 = 320 and 8b < 3 * 2048, so
    # L = 128 * 2048 + 20 * 320 = 268544 and the length 65.5625 is 1.2133% above sqrt(4196), the listed miss
    derivatives = [f32_bits(value / size) for value in (192.0, 10.0, 128.0, 0.0)]
    ax, bx, ay, by = (signed_part(d, size) for d in derivatives)
    ud, vd = signed_sum(ax, ay, True), signed_sum(bx, by, True)
    assert ud == (0, 6, 2048) and vd == (0, 3, 2560)
    assert vector_length(ud[1:3], vd[1:3]) == (6, 268544)
    error = 65.5625 / math.sqrt(4196) - 1
    assert 0.012 < error < LENGTH_HIGH
    assert abs(error - 0.012133) < 5e-7
    lengths = {name: (length, true) for name, length, true, _ in diagonal_lengths(derivatives, size, size)}
    assert lengths["d"] == (65.5625, math.sqrt(4196))


def test_flushed_diagonal_length():
    """Setup step 3: a vector with a diagonal part that becomes zero by its exponent is shorter than ONE and gives
    the minor radius ONE, or is at least ONE long and meets the bound."""
    # ax = 2^-124 and ay = 13 * 2^-128: b = 0xD00000 >> 1, s = 2^23 - b = 3 << 19, k = 3 and eA - k = -127
    derivatives = (0x01800000, 0, 0x01500000, 0)
    ax, ay = signed_part(derivatives[0], 1), signed_part(derivatives[2], 1)
    assert ax == (0, -124, 2048, 0x800000) and ay == (0, -125, 3328, 0xD00000)
    assert signed_sum(ax, ay, True) is None
    assert radius_of(signed_sum(ax, ay, True), None) is None
    lengths = {name: (length, true, largest) for name, length, true, largest in diagonal_lengths(derivatives, 1, 1)}
    length, true, largest = lengths["d"]
    assert length == 0.0 and true == 3 * 2.0 ** -128 and largest == 2.0 ** -124
    assert true < FLUSH
    # the zero d vector raises the minor radius to ONE, as the radii of x, y and s below ONE do too
    lane = feline_setup(*derivatives, 1, 1, 16, NEAREST_UNIT)
    assert lane.minor == ONE and lane.major == ONE and lane.ratio == 1024 and lane.i_probes == 1

    # with v parts 5 and 5 the d vector is zero and alone gives the minor radius ONE, against x and y of (2, 320)
    derivatives = (0x01800000, f32_bits(5.0), 0x01500000, f32_bits(5.0))
    bx, by = signed_part(derivatives[1], 1), signed_part(derivatives[3], 1)
    assert signed_sum(bx, by, True) is None and radius_of(ax, bx) == radius_of(ay, by) == (2, 320)
    lane = feline_setup(*derivatives, 1, 1, 16, NEAREST_UNIT)
    assert lane.minor == ONE and lane.major == (2, 320)

    # the same u parts with v parts 5 and 3: d = (3 * 2^-128, 2) loses its u part, and vd = 5 - 3 gives (1, 2048),
    # L = 128 * 2048 and the radius (1, 256), two texels, which is the smallest of x = 5, y = 3 and s = 8
    derivatives = (0x01800000, f32_bits(5.0), 0x01500000, f32_bits(3.0))
    bx, by = signed_part(derivatives[1], 1), signed_part(derivatives[3], 1)
    assert signed_sum(ax, ay, True) is None and signed_sum(bx, by, True) == (0, 1, 2048)
    assert radius_of(None, signed_sum(bx, by, True)) == (1, 256)
    lengths = {name: (length, true, largest) for name, length, true, largest in diagonal_lengths(derivatives, 1, 1)}
    length, true, largest = lengths["d"]
    assert length == 2.0 and true == math.hypot(3 * 2.0 ** -128, 2.0) and largest == 5.0
    low, high = diagonal_length_bounds(largest, true)
    assert low <= length / true - 1 <= high
    assert feline_setup(*derivatives, 1, 1, 16, NEAREST_UNIT).minor == (1, 256)


def test_step_component():
    assert step_component(f32_bits(0.5), 0, 4) == 0
    assert step_component(f32_bits(0.5), 8192, 1) == 0
    assert step_component(f32_bits(0.5), 8192, 2) == f32_bits(0.5)
    assert step_component(f32_bits(-0.75), 4096, 3) == f32_bits(-0.375)
    # only the top seven fraction bits of the major component are used
    assert step_component(f32_bits(1.0 + 2.0 ** -8), 8192, 2) == f32_bits(1.0)
    assert step_component(f32_bits(1.0 + 2.0 ** -7), 8192, 2) == f32_bits(1.0 + 2.0 ** -7)
    assert step_component(0x00000010, 8192, 2) == 0
    assert step_component(0x7FC00001, 8192, 2) == 0x7FC00000
    assert step_component(0xFF800000, 8192, 2) == 0xFF800000
    assert step_component(f32_bits(2.0 ** -126), 4096, 2) == 0
    assert step_component(f32_bits(-(2.0 ** 127)), 65535, 2) == 0xFF800000


# independent float form of Simple Feline

def test_counts_against_float_feline():
    """The fixed-point setup gives the probe count of the double-precision equations except near a rounding threshold."""
    rng = seeded("feline_float_counts")
    disagreements = 0
    trials = 0
    for parameters in (HIGH_QUALITY, HIGH_EFFICIENCY, NEAREST_UNIT, param_value(230, 280, 300, True)):
        for _ in range(400):
            angle = rng.uniform(0, 2 * math.pi)
            major = 2.0 ** rng.uniform(0, 6)
            minor = major * 2.0 ** rng.uniform(-5, 0)
            skew = rng.uniform(-0.3, 0.3)
            x = (major * math.cos(angle), major * math.sin(angle))
            y = (-minor * math.sin(angle) + skew * x[0], minor * math.cos(angle) + skew * x[1])
            values = [f32_value(f32_bits(value / 64)) for value in (x[0], x[1], y[0], y[1])]
            lane = setup_texels(x, y, parameters)
            probes, f_probes, _, _, lod, _, _, _ = float_setup(*values, 64, 64, 16, parameters)
            trials += 1
            if lane.i_probes != probes:
                disagreements += 1
                # setup precision and the length approximation move fProbes by a few percent at most
                if (parameters >> 31) & 1:
                    nearest_threshold = min(abs(f_probes - k) for k in range(1, 19))
                else:
                    nearest_threshold = min(abs(f_probes - (k + 0.5)) for k in range(0, 17))
                assert nearest_threshold < 0.05 * (f_probes + 1), (x, y, lane.i_probes, probes, f_probes)
                assert abs(lane.i_probes - probes) == 1
            else:
                assert abs(lane.lod_raw / 256 - lod) < 0.1, (x, y, lane.lod_raw / 256, lod)
    assert disagreements < 0.1 * trials


def test_step_length_against_float_feline():
    rng = seeded("feline_float_steps")
    for parameters in (HIGH_QUALITY, NEAREST_UNIT):
        for _ in range(200):
            angle = rng.uniform(0, 2 * math.pi)
            major = 2.0 ** rng.uniform(1, 5)
            x = (major * math.cos(angle), major * math.sin(angle))
            y = (-math.sin(angle), math.cos(angle))
            values = [f32_value(f32_bits(value / 64)) for value in (x[0], x[1], y[0], y[1])]
            lane = setup_texels(x, y, parameters)
            probes, _, _, _, _, _, step, _ = float_setup(*values, 64, 64, 16, parameters)
            if lane.probes != probes or probes == 1:
                continue
            fixed = math.hypot(f32_value(lane.step_u) * 64, f32_value(lane.step_v) * 64)
            assert abs(fixed - math.hypot(*step)) <= 0.04 * math.hypot(*step) + 0.02, (x, fixed, step)
            # the step follows the major axis
            assert abs(math.atan2(f32_value(lane.step_v), f32_value(lane.step_u)) - math.atan2(x[1], x[0])) % math.pi < 0.02
