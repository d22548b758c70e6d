import math

from .fp import (
    f16_to_s8,
    f32_is_inf,
    f32_is_nan,
    f32_is_subnormal,
    f32_is_zero,
    f32_mant_exp,
    saturate,
)

LOD_MIN = -8192
LOD_MAX = 8191

LOG2_TABLE = tuple(math.floor(256 * math.log2(1 + i / 256) + 0.5) for i in range(256))

SETUP_SATURATED = (63, 4095)
WIDE_SATURATED = (63, (1 << 24) - 1)


def wide_setup_value(bits, size):
    """(e, w) of |fp32| * size with the 24-bit wide mantissa w, or None for zero."""
    if f32_is_zero(bits) or f32_is_subnormal(bits) or f32_is_nan(bits):
        return None
    if f32_is_inf(bits):
        return WIDE_SATURATED
    mantissa, exponent = f32_mant_exp(bits)
    product = mantissa * size
    width = product.bit_length()
    e = width - 1 + exponent
    if e >= 64:
        return WIDE_SATURATED
    if width >= 24:
        w = product >> (width - 24)
    else:
        w = product << (24 - width)
    return (e, w)


def setup_value(bits, size):
    """Setup-precision (e, m) of |fp32| * size, or None for zero."""
    wide = wide_setup_value(bits, size)
    if wide is None:
        return None
    return (wide[0], wide[1] >> 12)


def vector_length(p, q):
    """Two-part linear length of a setup vector as (eA, L), or None for zero."""
    if p is None and q is None:
        return None
    if q is None or (p is not None and p >= q):
        major, minor = p, q
    else:
        major, minor = q, p
    e_major, m_major = major
    if minor is None or e_major - minor[0] >= 12:
        b = 0
    else:
        b = minor[1] >> (e_major - minor[0])
    if 8 * b < 3 * m_major:
        length = 128 * m_major + 20 * b
    else:
        length = 109 * m_major + 70 * b
    return (e_major, length)


def length_value(length):
    """Real value of a length from vector_length."""
    if length is None:
        return 0.0
    e_major, mantissa = length
    return math.ldexp(mantissa, e_major - 18)


def length_log2(length):
    """s.8 log2 of a non-zero length from vector_length."""
    e_major, mantissa = length
    p = 19 if mantissa >= (1 << 19) else 18
    f = (mantissa >> (p - 8)) & 255
    return (e_major - 18 + p) * 256 + LOG2_TABLE[f]


def raw_lod(dudx, dvdx, dudy, dvdy, width, height):
    x_length = vector_length(setup_value(dudx, width), setup_value(dvdx, height))
    y_length = vector_length(setup_value(dudy, width), setup_value(dvdy, height))
    logs = [length_log2(v) for v in (x_length, y_length) if v is not None]
    if not logs:
        return LOD_MIN
    return saturate(max(logs), LOD_MIN, LOD_MAX)


def final_lod(lod_raw, req_lod_bits, lod_explicit, bias, min_lod, max_lod, levels):
    request_lod = f16_to_s8(req_lod_bits)
    if lod_explicit:
        lod = request_lod + bias
    else:
        lod = lod_raw + request_lod + bias
    lod = saturate(lod, LOD_MIN, LOD_MAX)
    high = min(max_lod, (levels - 1) * 256)
    clamped = min(max(lod, min_lod), high)
    return lod, clamped


def select_level(lod_clamped, trilinear):
    if trilinear:
        return lod_clamped >> 8, lod_clamped & 255
    return (lod_clamped + 128) >> 8, 0
