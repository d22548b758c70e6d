from fractions import Fraction

from .formats import FORMAT_BC4, FORMAT_BC5, FORMAT_R32F, FORMAT_RG16, FORMAT_RGBA8_SNORM, FORMAT_RGBA16F
from .fp import (
    F16_INF,
    F16_QNAN,
    F32_QNAN,
    f16_is_inf,
    f16_is_nan,
    f16_round_fraction,
    f16_round_scaled,
    f16_units,
    f32_daz,
    f32_fraction,
    f32_is_inf,
    f32_is_nan,
    round_significand,
)

F16_ONE = 0x3C00
F32_ONE = 0x3F800000
F32_INF = 0x7F800000

COMPARE_NEVER = 0
COMPARE_LESS = 1
COMPARE_EQUAL = 2
COMPARE_LESS_EQUAL = 3
COMPARE_GREATER = 4
COMPARE_NOT_EQUAL = 5
COMPARE_GREATER_EQUAL = 6
COMPARE_ALWAYS = 7

COMPARE_NAMES = ("never", "less", "equal", "less_equal", "greater", "not_equal", "greater_equal", "always")


# border colour

def border_half(bits):
    """One fp32 border channel as fp16: subnormal reads as zero, NaN as 0x7E00, overflow as infinity."""
    bits = f32_daz(bits)
    if f32_is_nan(bits):
        return F16_QNAN
    if f32_is_inf(bits):
        return F16_INF | (0x8000 if bits >> 31 else 0)
    value = f32_fraction(bits)
    if value == 0:
        return 0x8000 if bits >> 31 else 0
    return f16_round_fraction(value)


def clamp_unsigned(code):
    """fp16 clamped to [0, 1]: NaN, -0 and negatives give +0."""
    if f16_is_nan(code) or code & 0x8000:
        return 0
    return min(code, F16_ONE)


def clamp_signed(code):
    """fp16 clamped to [-1, 1]: NaN gives +0, -0 is kept."""
    if f16_is_nan(code):
        return 0
    if code & 0x8000:
        return 0x8000 | min(code & 0x7FFF, F16_ONE)
    return min(code, F16_ONE)


def border_channels(fmt, border):
    """Border texel channels in the form decode_texel gives for the format."""
    if fmt == FORMAT_R32F:
        return (f32_daz(border[0]), 0, 0, 0)
    channels = [border_half(channel) for channel in border]
    if fmt == FORMAT_RGBA8_SNORM:
        channels = [clamp_signed(code) for code in channels]
    elif fmt != FORMAT_RGBA16F:
        channels = [clamp_unsigned(code) for code in channels]
    if fmt in (FORMAT_RG16, FORMAT_BC5):
        channels[2:] = [0, F16_ONE]
    elif fmt == FORMAT_BC4:
        channels[1:] = [0, 0, F16_ONE]
    return tuple(channels)


# depth compare

def channel_value(fmt, code):
    """Exact value of a decoded red channel, or a string for a NaN or an infinity."""
    if fmt == FORMAT_R32F:
        if f32_is_nan(code):
            return "nan"
        if f32_is_inf(code):
            return "-inf" if code >> 31 else "+inf"
        return f32_fraction(code)
    if f16_is_nan(code):
        return "nan"
    if f16_is_inf(code):
        return "-inf" if code & 0x8000 else "+inf"
    return Fraction(f16_units(code), 1 << 24)


def reference_value(bits):
    bits = f32_daz(bits)
    if f32_is_nan(bits):
        return "nan"
    if f32_is_inf(bits):
        return "-inf" if bits >> 31 else "+inf"
    return f32_fraction(bits)


def ordered(value):
    """Key for comparing a finite Fraction or an infinity."""
    if value == "+inf":
        return (1, 0)
    if value == "-inf":
        return (-1, 0)
    return (0, value)


def compare_passes(function, reference, texel):
    """True when ``reference <function> texel`` holds. Every ordered compare with a NaN fails and not-equal passes."""
    if function == COMPARE_NEVER:
        return False
    if function == COMPARE_ALWAYS:
        return True
    if reference == "nan" or texel == "nan":
        return function == COMPARE_NOT_EQUAL
    a, b = ordered(reference), ordered(texel)
    if function == COMPARE_LESS:
        return a < b
    if function == COMPARE_EQUAL:
        return a == b
    if function == COMPARE_LESS_EQUAL:
        return a <= b
    if function == COMPARE_GREATER:
        return a > b
    if function == COMPARE_NOT_EQUAL:
        return a != b
    if function == COMPARE_GREATER_EQUAL:
        return a >= b
    raise ValueError(f"compare function {function}")


def visibility(function, fmt, reference_bits, terms):
    """Exact weighted share (of 2**32) of texels that pass the compare, from (weight, red code) terms."""
    reference = reference_value(reference_bits)
    return sum(weight for weight, code in terms if weight and compare_passes(function, reference, channel_value(fmt, code)))


def depth_result(fmt, passed):
    """fp16 lane channels of a compare result from the passing weight (of 2**32).

    Passing texels count as 1.0 and failing ones as +0 in R, G and B, and
    every texel has A = 1.0, so alpha filters to exactly 1.0. R32F compares
    go through the R32F accumulation instead.
    """
    value = f16_round_scaled(passed, 32)
    return (value, value, value, F16_ONE)


# fp32 filter of R32F

WINDOW_BITS = 64
WINDOW_EXPONENT = 182
F32_NEGATIVE_ZERO = 0x80000000


def filter_single(cycles):
    """R32F lane accumulated in the extended float of the specification and rounded once.

    ``cycles`` lists the lane's probe cycles in order, each a list of
    (weight, fp32 code) texels, weights in units of 2**-32.
    """
    window = exponent = 0
    sticky = False
    nan = positive_infinity = negative_infinity = False
    taking_part = negative_zeros = 0
    for cycle in cycles:
        terms = []
        for weight, bits in cycle:
            if weight == 0:
                continue
            taking_part += 1
            bits = f32_daz(bits)
            if f32_is_nan(bits):
                nan = True
            elif f32_is_inf(bits):
                if bits >> 31:
                    negative_infinity = True
                else:
                    positive_infinity = True
            else:
                biased = (bits >> 23) & 0xFF
                significand = 0 if biased == 0 else (1 << 23) | (bits & 0x7FFFFF)
                negative_zeros += bits == F32_NEGATIVE_ZERO
                terms.append((bits >> 31, biased, weight * significand))

        # realign to the largest exponent so far
        aligned = max([exponent] + [biased for _, biased, _ in terms])
        shift = aligned - exponent
        if window % (1 << shift):
            sticky = True
        window >>= shift

        # add the cycle's terms exactly, each truncated toward minus infinity
        for sign, biased, product in terms:
            drop = aligned - biased
            if product % (1 << drop):
                sticky = True
            window += (-product if sign else product) >> drop
        exponent = aligned
        assert -(1 << (WINDOW_BITS - 1)) <= window < 1 << (WINDOW_BITS - 1), "R32F window overflow"

    if nan or (positive_infinity and negative_infinity):
        return F32_QNAN
    if positive_infinity:
        return F32_INF
    if negative_infinity:
        return F32_INF | 0x80000000
    if taking_part and negative_zeros == taking_part:
        return F32_NEGATIVE_ZERO
    # the sticky bit counts as half a unit below the window
    return round_single(Fraction(2 * window + sticky, 2) * Fraction(2) ** (exponent - WINDOW_EXPONENT))


def round_single(value):
    """Round to 24 significant bits, nearest even, with no lower exponent bound; below 2**-126 gives +0."""
    if value == 0:
        return 0
    sign = 0x80000000 if value < 0 else 0
    exponent, integer = round_significand(abs(value), 23)
    if exponent < -126:
        return 0
    if exponent > 127:
        return sign | F32_INF
    return sign | ((exponent + 127) << 23) | (integer & 0x007FFFFF)


def single_lane(bits):
    """Lane channels of an R32F result: the fp32 code in bits 31:0, bits 63:32 zero."""
    return (bits & 0xFFFF, bits >> 16, 0, 0)
