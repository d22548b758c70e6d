import math
from fractions import Fraction

from .fp import (
    F32_QNAN,
    f32_daz,
    f32_fraction,
    f32_is_inf,
    f32_is_nan,
    f32_is_subnormal,
    f32_is_zero,
    f32_mant_exp,
    f32_sign,
    fp32_round_fraction,
)


def probe_offsets(count):
    """Probe indices n of a lane with ``count`` probes: -(N - 1), -(N - 3), ..., N - 1."""
    return list(range(-(count - 1), count, 2))


def probe_position(centre, step, n):
    """fp32 bits of centre + (n / 2) * step, rounded once (probe positions of the specification)."""
    if n == 0 or f32_is_zero(step) or f32_is_subnormal(step):
        if f32_is_nan(centre):
            return F32_QNAN
        return f32_daz(centre)
    if f32_is_nan(centre) or f32_is_nan(step):
        return F32_QNAN
    centre = f32_daz(centre)
    offset_sign = f32_sign(step) ^ (1 if n < 0 else 0)
    if f32_is_inf(centre):
        if f32_is_inf(step) and offset_sign != f32_sign(centre):
            return F32_QNAN
        return centre
    if f32_is_inf(step):
        return 0xFF800000 if offset_sign else 0x7F800000
    # the exact sum as a signed integer times 2^base, then one rounding to 24 bits
    centre_mantissa, centre_exponent = f32_mant_exp(centre)
    step_mantissa, step_exponent = f32_mant_exp(step)
    step_exponent -= 1
    base = min(centre_exponent, step_exponent)
    total = (-1 if f32_sign(centre) else 1) * (centre_mantissa << (centre_exponent - base))
    total += (-1 if f32_sign(step) else 1) * n * (step_mantissa << (step_exponent - base))
    if total == 0:
        return 0
    sign = 0x80000000 if total < 0 else 0
    magnitude = abs(total)
    width = magnitude.bit_length()
    exponent = width - 1 + base
    if exponent < -126:
        return sign
    excess = width - 24
    if excess > 0:
        kept = magnitude >> excess
        rest = magnitude & ((1 << excess) - 1)
        half = 1 << (excess - 1)
        if rest > half or (rest == half and kept & 1):
            kept += 1
        if kept == 1 << 24:
            kept >>= 1
            exponent += 1
    else:
        kept = magnitude << -excess
    if exponent > 127:
        return sign | 0x7F800000
    return sign | ((exponent + 127) << 23) | (kept & 0x007FFFFF)


def probe_position_exact(centre, step, n):
    """probe_position by exact rationals, to check the integer form."""
    if n == 0 or f32_is_zero(step) or f32_is_subnormal(step):
        if f32_is_nan(centre):
            return F32_QNAN
        return f32_daz(centre)
    if f32_is_nan(centre) or f32_is_nan(step):
        return F32_QNAN
    centre = f32_daz(centre)
    offset_sign = f32_sign(step) ^ (1 if n < 0 else 0)
    if f32_is_inf(centre):
        if f32_is_inf(step) and offset_sign != f32_sign(centre):
            return F32_QNAN
        return centre
    if f32_is_inf(step):
        return 0xFF800000 if offset_sign else 0x7F800000
    exact = f32_fraction(centre) + Fraction(n, 2) * f32_fraction(step)
    if exact == 0:
        return 0
    if abs(exact) < Fraction(2) ** -126:
        return 0x80000000 if exact < 0 else 0
    return fp32_round_fraction(exact)


PROBE_GAUSSIAN = 1

# weight of column 0 for a fraction f in 1/256, the two-texel Gaussian exp(-2 d^2) normalised
GAUSSIAN_TABLE = tuple(math.floor(256 / (1 + math.exp(-2 * (1 - f / 128))) + 0.5) for f in range(256))


def axis_weights(fraction, gaussian):
    """Weights (w0, w1) of the two texels of one axis for a fraction in 1/256, summing to 256."""
    if gaussian:
        return GAUSSIAN_TABLE[fraction], 256 - GAUSSIAN_TABLE[fraction]
    return 256 - fraction, fraction
