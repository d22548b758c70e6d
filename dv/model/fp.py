import struct
from fractions import Fraction

import numpy as np

F32_QNAN = 0x7FC00000
F16_QNAN = 0x7E00
F16_INF = 0x7C00


# fp32 fields

def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def f32_value(bits):
    return struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0]


def f32_is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def f32_is_inf(bits):
    return (bits & 0x7FFFFFFF) == 0x7F800000


def f32_is_subnormal(bits):
    return (bits & 0x7F800000) == 0 and (bits & 0x007FFFFF) != 0


def f32_is_zero(bits):
    return (bits & 0x7FFFFFFF) == 0


def f32_sign(bits):
    return (bits >> 31) & 1


def f32_daz(bits):
    if f32_is_subnormal(bits):
        return bits & 0x80000000
    return bits


def f32_mant_exp(bits):
    """Finite fp32 as (mantissa, exponent) with |value| = mantissa * 2**exponent."""
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x007FFFFF
    if exponent == 0:
        return fraction, -149
    return fraction | 0x00800000, exponent - 150


def f32_fraction(bits):
    """Exact value of a finite fp32 (subnormals read as zero)."""
    bits = f32_daz(bits)
    mantissa, exponent = f32_mant_exp(bits)
    value = Fraction(mantissa) * Fraction(2) ** exponent
    return -value if f32_sign(bits) else value


# fp32 subtraction for the implicit derivatives

def fp32_sub(a_bits, b_bits):
    a_bits = f32_daz(a_bits)
    b_bits = f32_daz(b_bits)
    with np.errstate(all="ignore"):
        result = np.array([a_bits], dtype=np.uint32).view(np.float32) - np.array([b_bits], dtype=np.uint32).view(np.float32)
    bits = int(result.view(np.uint32)[0])
    if f32_is_nan(bits):
        return F32_QNAN
    if f32_is_subnormal(bits):
        # a subnormal difference is exact, so its sign is the sign of the exact result
        return bits & 0x80000000
    return bits


def fp32_round_fraction(value):
    """Round an exact rational to binary32, nearest even, with gradual underflow."""
    if value == 0:
        return 0
    sign = 0x80000000 if value < 0 else 0
    magnitude = abs(value)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    exponent = max(exponent, -126)
    quantum = Fraction(2) ** (exponent - 23)
    scaled = magnitude / quantum
    integer = scaled.numerator // scaled.denominator
    remainder = scaled - integer
    if remainder > Fraction(1, 2) or (remainder == Fraction(1, 2) and integer & 1):
        integer += 1
    if integer == 1 << 24:
        integer >>= 1
        exponent += 1
    if exponent > 127:
        return sign | 0x7F800000
    if integer < (1 << 23):
        return sign | integer
    return sign | ((exponent + 127) << 23) | (integer & 0x007FFFFF)


def fp32_sub_reference(a_bits, b_bits):
    """Independent exact-rational form of fp32_sub, used to check it."""
    a_bits = f32_daz(a_bits)
    b_bits = f32_daz(b_bits)
    if f32_is_nan(a_bits) or f32_is_nan(b_bits):
        return F32_QNAN
    a_inf = f32_is_inf(a_bits)
    b_inf = f32_is_inf(b_bits)
    if a_inf and b_inf:
        if f32_sign(a_bits) != f32_sign(b_bits):
            return a_bits
        return F32_QNAN
    if a_inf:
        return a_bits
    if b_inf:
        return b_bits ^ 0x80000000
    exact = f32_fraction(a_bits) - f32_fraction(b_bits)
    if exact == 0:
        if f32_sign(a_bits) and not f32_sign(b_bits):
            return 0x80000000
        return 0
    bits = fp32_round_fraction(exact)
    if f32_is_subnormal(bits):
        return bits & 0x80000000
    return bits


# fp16

def f16_fields(bits):
    return (bits >> 15) & 1, (bits >> 10) & 0x1F, bits & 0x3FF


def f16_is_nan(bits):
    return (bits & 0x7C00) == 0x7C00 and (bits & 0x3FF) != 0


def f16_is_inf(bits):
    return (bits & 0x7FFF) == 0x7C00


def f16_units(bits):
    """Finite fp16 as a signed integer number of 2**-24 units."""
    sign, exponent, fraction = f16_fields(bits)
    if exponent == 0:
        units = fraction
    else:
        units = (fraction | 0x400) << (exponent - 1)
    return -units if sign else units


def f16_value(bits):
    return float(np.array([bits], dtype=np.uint16).view(np.float16)[0])


def f16_from_float(value):
    return int(np.array([value], dtype=np.float16).view(np.uint16)[0])


def f16_round_scaled(numerator, shift):
    """Round numerator * 2**-shift (integers, shift >= 0) to fp16, nearest even.

    Subnormal results are kept. Values past the largest finite number become
    infinity. A zero numerator gives +0, a negative value that rounds to zero
    gives -0.
    """
    if numerator == 0:
        return 0
    sign = 0x8000 if numerator < 0 else 0
    magnitude = -numerator if numerator < 0 else numerator
    # exponent of the leading bit of the value
    exponent = magnitude.bit_length() - 1 - shift
    exponent = max(exponent, -14)
    # quantum is 2**(exponent - 10), in units of 2**-shift
    quantum_shift = exponent - 10 + shift
    if quantum_shift <= 0:
        integer = magnitude << (-quantum_shift)
    else:
        integer = magnitude >> quantum_shift
        remainder = magnitude - (integer << quantum_shift)
        half = 1 << (quantum_shift - 1)
        if remainder > half or (remainder == half and integer & 1):
            integer += 1
    if integer == 1 << 11:
        integer >>= 1
        exponent += 1
    if exponent > 15:
        return sign | F16_INF
    if integer < (1 << 10):
        return sign | integer
    return sign | ((exponent + 15) << 10) | (integer & 0x3FF)


def f16_round_fraction(value):
    """Round an exact rational to fp16, nearest even, subnormals kept."""
    value = Fraction(value)
    if value == 0:
        return 0
    sign = 0x8000 if value < 0 else 0
    magnitude = abs(value)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    exponent = max(exponent, -14)
    scaled = magnitude / Fraction(2) ** (exponent - 10)
    integer = scaled.numerator // scaled.denominator
    remainder = scaled - integer
    if remainder > Fraction(1, 2) or (remainder == Fraction(1, 2) and integer & 1):
        integer += 1
    if integer == 1 << 11:
        integer >>= 1
        exponent += 1
    if exponent > 15:
        return sign | F16_INF
    if integer < (1 << 10):
        return sign | integer
    return sign | ((exponent + 15) << 10) | (integer & 0x3FF)


def f16_to_s8(bits):
    """fp16 to s.8, truncated toward zero and saturated to [-8192, 8191]."""
    if f16_is_nan(bits):
        return 0
    sign, exponent, fraction = f16_fields(bits)
    if exponent == 0x1F:
        return -8192 if sign else 8191
    units = abs(f16_units(bits))
    # units are 2**-24, s.8 needs 2**-8
    magnitude = units >> 16
    value = -magnitude if sign else magnitude
    return saturate(value, -8192, 8191)


def saturate(value, low, high):
    return low if value < low else high if value > high else value


def f32_floor_scaled(bits, shift):
    """floor(value * 2**shift) of a finite fp32 as an exact integer (subnormal reads as 0)."""
    bits = f32_daz(bits)
    mantissa, exponent = f32_mant_exp(bits)
    if mantissa == 0:
        return 0
    total = exponent + shift
    if f32_sign(bits):
        if total >= 0:
            return -(mantissa << total)
        return -((mantissa + (1 << -total) - 1) >> -total)
    if total >= 0:
        return mantissa << total
    return mantissa >> -total

