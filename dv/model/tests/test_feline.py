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

from fp32_parts import (
    FLUSH,
    LENGTH_HIGH,
    LENGTH_LOW,
    NAMED_VECTOR,
    RATIO_KINDS,
    derivative_pair,
    exact_part,
    float_part,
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

def test_signed_sum():
    assert signed_sum(None, None, False) is None
    assert signed_sum((0, 3, 3200), None, True) == (0, 3, 3200)
    assert signed_sum(None, (0, 3, 3200), True) == (1, 3, 3200)
    assert signed_sum((0, 3, 3200), (0, 3, 3200), True) is None
    # carry at s >= 4096
    assert signed_sum((0, 3, 3200), (0, 3, 3200), False) == (0, 4, 3200)
    assert signed_sum((1, 62, 4095), (1, 62, 4095), False) == (1, 63, 4095)
    assert signed_sum((0, 63, 4095), (0, 63, 4095), False) == (0, 63, 4095)
    assert signed_sum((0, 63, 2048), (0, 63, 2048), False) == (0, 63, 4095)
    # 12.5 - 2 = 10.5
    assert signed_sum((0, 3, 3200), (1, 1, 2048), False) == (0, 3, 2688)
    # s = 1 is normalised by k = 11
    assert signed_sum((1, 0, 2050), (0, 0, 2049), False) == (1, -11, 2048)
    assert signed_sum((0, -115, 2049), (1, -115, 2048), False) == (0, -126, 2048)
    assert signed_sum((0, -126, 2049), (1, -126, 2048), False) is None
    # the smaller operand is aligned over 12 bits
    assert signed_sum((0, 3, 3200), (0, -8, 4095), False) == (0, 3, 3201)
    assert signed_sum((0, 3, 3200), (0, -9, 4095), False) == (0, 3, 3200)
    assert signed_sum((0, 3, 3200), (0, -8, 4095), True) == (0, 3, 3199)


def diagonal_value(part):
    if part is None:
        return Fraction(0)
    sign, exponent, mantissa = part
    value = mantissa * Fraction(2) ** (exponent - 11)
    return -value if sign else value


def test_diagonal_parts_within_stated_error(figures):
    """Setup step 2: a diagonal part differs from the exact signed sum by less than 5 * 2^-11 of the larger part."""
    worst = Fraction(0)
    flushed = 0
    for kind in RATIO_KINDS:
        rng = seeded(f"diagonal_{kind}")
        for _ in range(3000):
            size = level_size(rng)
            # parts below 2^63, so a sum never saturates
            first, second = derivative_pair(rng, kind, size, size, top=63)
            larger = max(exact_part(first, size), exact_part(second, size))
            for subtract in (False, True):
                exact = signed_exact_part(first, size) + (-1 if subtract else 1) * signed_exact_part(second, size)
                result = signed_sum(signed_part(first, size), signed_part(second, size), subtract)
                if larger == 0:
                    assert result is None
                    continue
                if result is None and FLUSH > abs(exact) > 0:
                    flushed += 1
                    continue
                error = abs(diagonal_value(result) - exact) / larger
                assert error < Fraction(5, 2048), (hex(first), hex(second), size, subtract, float(error * 2048))
                worst = max(worst, error)
    figures.append(f"diagonal parts of Setup step 2: worst error {float(worst * 2048):.3f} * 2^-11 of the larger part "
                   f"({flushed} flushed sums left out)")


def test_radii_against_true_length(figures):
    """Radii of the x, y and same-sign s vectors within the length bound of LOD step 3 and the truncation of the radius.

    The length bound holds for any two 12-bit parts, so for the s vector it also
    takes the error of its diagonal parts.
    """
    radius_low = (1 + LENGTH_LOW) * (1 - 1 / 256)
    # a same-sign diagonal part is within 5 * 2^-11 of the exact sum, which is at least the larger part
    diagonal = 5 / 2048
    bounds = {"x": (radius_low, 1 + LENGTH_HIGH), "y": (radius_low, 1 + LENGTH_HIGH),
              "s": (radius_low * (1 - diagonal), (1 + LENGTH_HIGH) * (1 + diagonal))}
    worst = {name: [1.0, 1.0] for name in bounds}

    def check(name, radius, u, v, derivatives):
        true = math.hypot(u, v)
        if true == 0:
            assert radius is None
            return
        ratio = radius[1] * 2.0 ** (radius[0] - 8) / true
        low, high = bounds[name]
        assert low <= ratio <= high, (name, [hex(d) for d in derivatives], radius, ratio - 1)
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
                # y close to a multiple of x, so that the s vector has two comparable terms in each part
                scale = rng.uniform(0.05, 1.0)
                dudy = nearest_f32(f32_value(dudx & 0x7FFFFFFF) * scale * rng.uniform(0.9, 1.0))
                dvdy = nearest_f32(f32_value(dvdx & 0x7FFFFFFF) * scale * rng.uniform(0.9, 1.0))
            # derivatives of equal sign, so that s sums parts of equal sign
            dudy = dudy & 0x7FFFFFFF | dudx & 0x80000000
            dvdy = dvdy & 0x7FFFFFFF | dvdx & 0x80000000
            cases.append(((dudx, dvdx, dudy, dvdy), (width, height)))

    for derivatives, (width, height) in cases:
        dudx, dvdx, dudy, dvdy = derivatives
        ax, bx = signed_part(dudx, width), signed_part(dvdx, height)
        ay, by = signed_part(dudy, width), signed_part(dvdy, height)
        parts = [float_part(d, size) for d, size in zip(derivatives, (width, height, width, height))]
        check("x", radius_of(ax, bx), parts[0], parts[1], derivatives)
        check("y", radius_of(ay, by), parts[2], parts[3], derivatives)
        check("s", radius_of(signed_sum(ax, ay, False), signed_sum(bx, by, False)), parts[0] + parts[2], parts[1] + parts[3], derivatives)
    for name, (low, high) in worst.items():
        figures.append(f"radius of the {name} vector of Setup step 3 against the true length: worst {100 * (low - 1):+.4f}% "
                       f"and {100 * (high - 1):+.4f}% over {len(cases)} lanes")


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
