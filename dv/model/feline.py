import math
from dataclasses import dataclass, field
from fractions import Fraction

from .fp import (
    F32_QNAN,
    f32_is_inf,
    f32_is_nan,
    f32_is_subnormal,
    f32_is_zero,
    f32_sign,
    fp32_round_fraction,
    saturate,
)
from .lod import LOD_MAX, LOD_MIN, LOG2_TABLE, vector_length, wide_setup_value

RULE_NEAREST = 0
RULE_CEILING = 1

ONE = (0, 256)
SETUP_LIMIT = (63, 4095)
Z_MAX = (1 << 17) - 1


def round_half_up(value):
    return math.floor(value + Fraction(1, 2))


RCP = tuple(round_half_up(Fraction(1 << 18, 256 + j)) for j in range(256))
TW = (0,) + tuple(round_half_up(Fraction(1 << 17, n + 1)) for n in range(1, 17))
INV = (0, 0) + tuple(round_half_up(Fraction(1 << 12, n - 1)) for n in range(2, 17))
LTW = (0,) + tuple(math.floor(256 * math.log2(2 / (n + 1)) + 0.5) for n in range(1, 17))


def weight_row(row):
    """Probe weights of row ``row`` by column, from the Gaussian of Section 3.1 of "Feline: Fast Elliptical Lines
    for Anisotropic Texture Mapping" with alpha = 2."""
    if row == 0:
        return [256]
    count = (row + 7) >> 2
    nominal = (row + 4) / 4
    odd = count & 1
    columns = range(0 if odd else 1, (count + 1) // 2 + (0 if odd else 1))
    gains = {}
    for column in columns:
        n = 2 * column if odd else 2 * column - 1
        distance = n * (nominal - 1) / ((nominal + 1) * (count - 1))
        gains[column] = math.exp(-2 * distance * distance)
    total = sum(gains[c] * (1 if odd and c == 0 else 2) for c in columns)
    targets = {c: (128 if odd and c == 0 else 256) * gains[c] / total for c in columns}
    units = {c: math.floor(targets[c]) for c in columns}
    remaining = 128 - sum(units.values())
    for column in sorted(columns, key=lambda c: (-(targets[c] - units[c]), c))[:remaining]:
        units[column] += 1
    weights = [0] * ((count + 1) // 2 + (0 if odd else 1))
    for column in columns:
        weights[column] = 2 * units[column] if odd and column == 0 else units[column]
    return weights


WT = tuple(tuple(weight_row(row)) for row in range(61))


@dataclass
class FelineLane:
    probes: int = 1
    i_probes: int = 1
    lod_raw: int = 0
    step_u: int = 0
    step_v: int = 0
    row: int = 0
    weights: list = field(default_factory=lambda: [256])
    major: tuple = ONE
    minor: tuple = ONE
    ratio: int = 1024
    widened: bool = False
    step_factor: int = 0
    major_components: tuple = (0, 0)


def parameter_fields(value):
    """(lengthFactor, blurFactor, aliasFactor, rule) of a PARAM register, factors as floats."""
    return ((value & 0x3FF) / 256, ((value >> 10) & 0x3FF) / 256, ((value >> 20) & 0x3FF) / 256, (value >> 31) & 1)


def float_setup(dudx, dvdx, dudy, dvdy, width, height, max_probes, parameters):
    """Simple Feline in double precision, from the equations of Sections 3.1 to 3.3 of "Feline: Fast Elliptical
    Lines for Anisotropic Texture Mapping".

    Inputs are floats in normalised units. This is an independent cross-check of
    the bit-exact setup: it returns (iProbes, fProbes, major, minor after
    widening, lod in levels, single-probe flag, step in texels, relative probe
    weights). Under the ceiling rule the second value is f * 2 * major / minor,
    whose ceiling minus one is iProbes before the clamps.
    """
    length_factor, blur_factor, alias_factor, rule = parameter_fields(parameters)
    x = (dudx * width, dvdx * height)
    y = (dudy * width, dvdy * height)
    x_length = math.hypot(*x)
    y_length = math.hypot(*y)
    major_vector = x if x_length >= y_length else y
    major = max(x_length, y_length)
    minor = min(x_length, y_length, math.hypot(x[0] + y[0], x[1] + y[1]), math.hypot(x[0] - y[0], x[1] - y[1]))

    major_direction = (major_vector[0] / major, major_vector[1] / major) if major > 0 else (1.0, 0.0)
    minor = max(minor, 1.0)
    major = max(major, 1.0)
    major = max(major * length_factor, minor)

    if rule == RULE_NEAREST:
        f_probes = 2 * major / minor - 1
        probes = min(int(math.floor(f_probes + 0.5)), max_probes)
        probes = max(probes, 1)
        if probes < f_probes:
            minor = 2 * major / (probes + 1)
    else:
        f_probes = 2 * major / minor / (blur_factor * alias_factor)
        wanted = math.ceil(f_probes) - 1
        probes = min(max(wanted, 1), max_probes)
        if wanted <= max_probes:
            minor = min(2 * major / (probes + 1), minor * blur_factor)
        else:
            minor = 2 * major / ((probes + 1) * alias_factor)

    lod = math.log2(minor)
    single = lod > math.log2(max(width, height))
    if single:
        probes = 1
    line = 2 * (major - minor)
    step = (0.0, 0.0) if probes == 1 else (major_direction[0] * line / (probes - 1), major_direction[1] * line / (probes - 1))
    weights = []
    for n in range(-(probes - 1), probes, 2):
        distance_squared = (n * n / 4) * (step[0] ** 2 + step[1] ** 2) / (major * major)
        weights.append(math.exp(-2.0 * distance_squared))
    total = sum(weights)
    return probes, f_probes, major, minor, lod, single, step, [w / total for w in weights]


def signed_part(bits, size):
    """(sign, e, m, w) of |fp32| * size with the sign of the derivative and the wide mantissa, or None."""
    value = wide_setup_value(bits, size)
    if value is None:
        return None
    e, w = value
    return (f32_sign(bits), e, w >> 12, w)


def signed_sum(first, second, subtract):
    """Diagonal part (sign, e, m) of two parts, summed from their wide mantissas."""
    if second is not None and subtract:
        second = (second[0] ^ 1,) + second[1:]
    if first is None:
        return None if second is None else second[:3]
    if second is None:
        return first[:3]
    if (first[1], first[3]) >= (second[1], second[3]):
        a, b = first, second
    else:
        a, b = second, first
    sign, e_a, _, w_a = a
    shift = e_a - b[1]
    b_value = b[3] >> shift if shift < 24 else 0
    total = w_a + b_value if sign == b[0] else w_a - b_value
    if total == 0:
        return None
    if total >= 1 << 24:
        if e_a + 1 > 63:
            return (sign,) + SETUP_LIMIT
        return (sign, e_a + 1, total >> 13)
    k = 23 - (total.bit_length() - 1)
    if e_a - k < -126:
        return None
    return (sign, e_a - k, (total << k) >> 12)


def radius_of(p, q):
    """Radius (E, R) of a vector of two parts or diagonal parts, or None for a zero vector."""
    length = vector_length(None if p is None else p[1:3], None if q is None else q[1:3])
    if length is None:
        return None
    e_a, value = length
    shift = 19 if value >= (1 << 19) else 18
    return (e_a - 18 + shift, value >> (shift - 8))


def radius_log2(radius):
    return 256 * radius[0] + LOG2_TABLE[radius[1] - 256]


def factor_log2(factor):
    """(t_f, M_f, log_f) of a factor in 1/256."""
    t = factor.bit_length() - 1
    mantissa = factor << (8 - t) if t <= 8 else factor >> (t - 8)
    return t, mantissa, 256 * (t - 8) + LOG2_TABLE[mantissa - 256]


def step_component(c, step_factor, probes):
    """fp32 bits of one stepping-vector component from the major component c."""
    if probes == 1 or step_factor == 0 or f32_is_zero(c) or f32_is_subnormal(c):
        return 0
    if f32_is_nan(c):
        return F32_QNAN
    if f32_is_inf(c):
        return c & 0x80000000 | 0x7F800000
    exponent = (c >> 23) & 0xFF
    mantissa8 = 128 + ((c & 0x7FFFFF) >> 16)
    magnitude = Fraction(mantissa8 * step_factor) * Fraction(2) ** (exponent - 147)
    if magnitude < Fraction(2) ** -126:
        return 0
    if magnitude >= Fraction(2) ** 128:
        return c & 0x80000000 | 0x7F800000
    return fp32_round_fraction(-magnitude if f32_sign(c) else magnitude)


def feline_setup(dudx, dvdx, dudy, dvdy, width, height, max_probes, parameters):
    """Steps 1 to 10 and 13 to 17 of the anisotropic filtering rules for one lane.

    Returns a FelineLane whose ``probes`` is iProbes before the single-probe rule
    of step 12, which needs the final LOD.
    """
    length_factor = parameters & 0x3FF
    blur_factor = (parameters >> 10) & 0x3FF
    alias_factor = (parameters >> 20) & 0x3FF
    rule = (parameters >> 31) & 1

    # parts and diagonals
    ax, bx = signed_part(dudx, width), signed_part(dvdx, height)
    ay, by = signed_part(dudy, width), signed_part(dvdy, height)
    us, vs = signed_sum(ax, ay, False), signed_sum(bx, by, False)
    ud, vd = signed_sum(ax, ay, True), signed_sum(bx, by, True)

    # radii
    x_radius, y_radius = radius_of(ax, bx), radius_of(ay, by)
    s_radius, d_radius = radius_of(us, vs), radius_of(ud, vd)
    x_major = y_radius is None or (x_radius is not None and x_radius >= y_radius)
    major_u, major_v = (dudx, dvdx) if x_major else (dudy, dvdy)
    major0 = x_radius if x_major else y_radius
    major0 = ONE if major0 is None or major0 < ONE else major0
    radii = (x_radius, y_radius, s_radius, d_radius)
    if any(radius is None for radius in radii):
        minor = ONE
    else:
        minor = max(min(radii), ONE)

    # lengthFactor
    scaled = major0[1] * length_factor
    t = scaled.bit_length() - 1
    major_scaled = (major0[0] + t - 16, scaled >> (t - 8))
    major = major_scaled if major_scaled > minor else minor

    # ratio with 10 fraction bits
    exponent_gap = major[0] - minor[0]
    if major == minor:
        ratio = 1024
    elif exponent_gap >= 8:
        ratio = Z_MAX
    else:
        ratio = min(Z_MAX, (major[1] * RCP[minor[1] - 256] << exponent_gap) >> 8)

    # probe count
    if rule == RULE_NEAREST:
        extended = 2 * ratio - 512
        nearest = extended >> 10
        i_probes = min(nearest, max_probes)
        widened = nearest > max_probes or (extended & 1023) > 512
    else:
        count = sum(1 for k in range(1, 18) if k * blur_factor * alias_factor < 128 * ratio)
        i_probes = min(max(count, 1), max_probes)
        widened = count > max_probes

    # level of detail of the widened minor radius
    major_log, minor_log = radius_log2(major), radius_log2(minor)
    alias_t, alias_mantissa, alias_log = factor_log2(alias_factor)
    if rule == RULE_NEAREST:
        lod = major_log + LTW[i_probes] if widened else minor_log
    elif widened:
        lod = major_log + LTW[i_probes] - alias_log
    else:
        lod = min(major_log + LTW[i_probes], minor_log + factor_log2(blur_factor)[2])

    # stepping vector
    reciprocal = RCP[major[1] - 256]
    ratio_plain = (minor[1] * reciprocal) >> (2 + exponent_gap)
    ratio_blurred = (minor[1] * blur_factor * reciprocal) >> (10 + exponent_gap)
    if rule == RULE_NEAREST:
        minor_ratio = TW[i_probes] if widened else ratio_plain
    elif widened:
        minor_ratio = (TW[max_probes] * RCP[alias_mantissa - 256]) >> (2 + alias_t)
    else:
        minor_ratio = min(TW[i_probes], ratio_blurred)
    step_factor = (length_factor * INV[i_probes] * max(0, 65536 - minor_ratio)) >> 22

    # weight row
    quarter = (ratio >> 7) - 4
    row = min(max(quarter, 4 * i_probes - 3), 4 * i_probes) - 4

    return FelineLane(probes=i_probes, i_probes=i_probes, lod_raw=saturate(lod, LOD_MIN, LOD_MAX), row=row,
                      major=major, minor=minor, ratio=ratio, widened=widened, step_factor=step_factor,
                      major_components=(major_u, major_v))


def single_probe(lane, lod, width, height):
    """Step 12: one probe once the LOD reaches the 1x1 level, then the step and weights of the final count."""
    if lod >= 256 * (max(width, height).bit_length() - 1):
        lane.probes = 1
        lane.row = 0
    lane.step_u = step_component(lane.major_components[0], lane.step_factor, lane.probes)
    lane.step_v = step_component(lane.major_components[1], lane.step_factor, lane.probes)
    row = WT[lane.row]
    lane.weights = [row[(abs(n) + 1) // 2] for n in range(-(lane.probes - 1), lane.probes, 2)]
    return lane


def anisotropic_setup(dudx, dvdx, dudy, dvdy, texture, sampler, parameters):
    """Feline setup of one lane before the single-probe rule (fp32 derivative bits in)."""
    return feline_setup(dudx, dvdx, dudy, dvdy, texture.width, texture.height, sampler.max_probes, parameters)
