import functools
import hashlib
import math
import random
from decimal import Decimal, getcontext
from fractions import Fraction

import numpy as np
import pytest

from model import CptModel, Request, SamplerDescriptor, TextureDescriptor
from model.cpt_model import filter_channel
from model.formats import FORMAT_RGBA8_SRGB, FORMAT_RGBA8_UNORM, srgb8_table, unorm_table
from model.fp import (
    f16_round_fraction,
    f16_round_scaled,
    f16_to_s8,
    f16_value,
    f32_bits,
    f32_value,
    fp32_sub,
    fp32_sub_reference,
)
from model.lod import LOG2_TABLE, length_log2, length_value, raw_lod, setup_value, vector_length

from fp32_parts import (
    LENGTH_HIGH,
    LENGTH_LOW,
    NAMED_VECTOR,
    RATIO_KINDS,
    SATURATION,
    derivative_pair,
    exact_part,
    float_part,
    larger_derivative,
    level_size,
)


def seeded(name):
    return random.Random(int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little"))


def interesting_f32(rng):
    choice = rng.randrange(8)
    if choice == 0:
        return rng.choice([0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001, 0x00000001, 0x807FFFFF])
    if choice == 1:
        return rng.randrange(0, 1 << 23) | rng.choice([0, 0x80000000])
    if choice == 2:
        exponent = rng.randrange(1, 4)
        return (exponent << 23) | rng.randrange(1 << 23) | rng.choice([0, 0x80000000])
    return rng.randrange(1 << 32)


# fp32 subtraction

def test_fp32_sub_matches_exact_reference():
    rng = seeded("fp32_sub_random")
    for _ in range(20000):
        a = interesting_f32(rng)
        b = interesting_f32(rng)
        if rng.random() < 0.3:
            b = (a + rng.randrange(-3, 4)) & 0xFFFFFFFF
        assert fp32_sub(a, b) == fp32_sub_reference(a, b), (hex(a), hex(b))


def test_fp32_sub_special_rules():
    # subnormal inputs read as zero of their sign
    assert fp32_sub(0x00000001, 0x00000000) == 0x00000000
    assert fp32_sub(0x80000001, 0x00000000) == 0x80000000
    assert fp32_sub(0x3F800000, 0x00400000) == 0x3F800000
    # subnormal results flush to zero with the sign of the exact result
    assert fp32_sub(0x00800001, 0x00800000) == 0x00000000
    assert fp32_sub(0x00800000, 0x00800001) == 0x80000000
    # every NaN result is the canonical quiet NaN
    assert fp32_sub(0x7F800000, 0x7F800000) == 0x7FC00000
    assert fp32_sub(0xFFC12345, 0x3F800000) == 0x7FC00000
    # exact zero follows binary32 sign rules
    assert fp32_sub(0x3F800000, 0x3F800000) == 0x00000000
    assert fp32_sub(0x80000000, 0x00000000) == 0x80000000
    # rounding to nearest even
    assert fp32_sub(0x4B800001, 0x3F800000) == 0x4B800000
    assert fp32_sub(0x4B800003, 0x3F800000) == 0x4B800002


# fp16 rounding

def test_f16_rounding_matches_numpy_on_doubles():
    rng = seeded("f16_round_random")
    for _ in range(20000):
        numerator = rng.randrange(-(1 << 40), 1 << 40)
        shift = rng.randrange(0, 70)
        with np.errstate(over="ignore"):
            expected = int(np.array([numerator / 2.0 ** shift], dtype=np.float64).astype(np.float16).view(np.uint16)[0])
        if numerator == 0:
            expected = 0
        assert f16_round_scaled(numerator, shift) == expected, (numerator, shift)
        assert f16_round_fraction(Fraction(numerator, 1 << shift)) == expected


def test_f16_ties_round_to_even():
    # 1 + 2**-11 lies halfway between 1.0 and the next half
    assert f16_round_fraction(1 + Fraction(1, 2048)) == 0x3C00
    assert f16_round_fraction(1 + Fraction(3, 2048)) == 0x3C02
    # subnormal halfway cases
    assert f16_round_fraction(Fraction(1, 1 << 25)) == 0x0000
    assert f16_round_fraction(Fraction(3, 1 << 25)) == 0x0002
    # overflow and the largest finite value
    assert f16_round_fraction(65519) == 0x7BFF
    assert f16_round_fraction(65520) == 0x7C00


def test_lod_field_truncates_and_saturates():
    assert f16_to_s8(0x3C00) == 256
    assert f16_to_s8(0xBC00) == -256
    assert f16_to_s8(0x0001) == 0
    assert f16_to_s8(0xB801) == -128
    assert f16_to_s8(0x7C00) == 8191
    assert f16_to_s8(0xFC00) == -8192
    assert f16_to_s8(0x7E00) == 0
    assert f16_to_s8(0x5800) == 8191


# decode tables

def test_unorm8_table_is_nearest():
    table = unorm_table(8)
    assert table[0] == 0 and table[255] == 0x3C00
    for code in range(256):
        value = Fraction(code, 255)
        got = Fraction(float(np.array([table[code]], dtype=np.uint16).view(np.float16)[0]))
        for neighbour in (table[code] - 1, table[code] + 1):
            if 0 <= neighbour < 0x7C00:
                other = Fraction(float(np.array([neighbour], dtype=np.uint16).view(np.float16)[0]))
                assert abs(got - value) <= abs(other - value)


def test_srgb_table_monotonic_and_bounded():
    table = srgb8_table()
    assert table[0] == 0 and table[255] == 0x3C00
    assert list(table) == sorted(table)


# length and log2

def test_log2_table_against_high_precision():
    getcontext().prec = 50
    for index in range(256):
        exact = Decimal(256) * (Decimal(1) + Decimal(index) / Decimal(256)).ln() / Decimal(2).ln()
        assert LOG2_TABLE[index] == int((exact + Decimal("0.5")).to_integral_value(rounding="ROUND_FLOOR"))


LENGTH_STATED = 0.012


def model_length(p_bits, q_bits, p_size, q_size):
    return length_value(vector_length(setup_value(p_bits, p_size), setup_value(q_bits, q_size)))


def length_cases():
    yield NAMED_VECTOR
    for kind in RATIO_KINDS:
        rng = seeded(f"length_fp32_{kind}")
        for _ in range(12000):
            width, height = level_size(rng), level_size(rng)
            yield derivative_pair(rng, kind, width, height) + (width, height)


@functools.lru_cache(maxsize=None)
def worst_length_error():
    """Lowest and highest relative error of the length of LOD step 3 against the true length of the fp32 parts."""
    low = high = 0.0
    count = 0
    for p_bits, q_bits, p_size, q_size in length_cases():
        p, q = float_part(p_bits, p_size), float_part(q_bits, q_size)
        if p == 0 and q == 0:
            continue
        # hypot of the exact parts is the true length to within an ulp
        error = model_length(p_bits, q_bits, p_size, q_size) / math.hypot(p, q) - 1
        low, high = min(low, error), max(high, error)
        count += 1
    return low, high, count


def record_length_figures(figures):
    low, high, count = worst_length_error()
    figures.append(f"length of LOD step 3 against the true length of fp32 parts: worst {100 * low:+.4f}% "
                   f"and {100 * high:+.4f}% over {count} vectors")
    return low, high


@pytest.mark.xfail(strict=True, reason="the coefficients of the two-part linear length overshoot by +1.2133% at "
                                       "b = 5a/32, above the 1.2% of the requirement")
def test_length_within_stated_bound(figures):
    low, high = record_length_figures(figures)
    assert -LENGTH_STATED <= low and high <= LENGTH_STATED, (low, high)


def test_length_within_formula_bound(figures):
    low, high = record_length_figures(figures)
    assert LENGTH_LOW <= low and high <= LENGTH_HIGH, (low, high)


def test_named_vector_length():
    # ax = 8451523 / 2^10 gives (3, 2063) and bx = 12813431 / 2^12 gives (1, 3128), b = 3128 >> 2 = 782 and
    # 8b >= 3 mA, so L = 109 * 2063 + 70 * 782 = 279607 and f = (279607 >> 10) & 255 = 17
    du, dv, width, height = NAMED_VECTOR
    assert setup_value(du, width) == (3, 2063) and setup_value(dv, height) == (1, 3128)
    assert vector_length(setup_value(du, width), setup_value(dv, height)) == (3, 279607)
    assert raw_lod(du, dv, 0, 0, width, height) == 3 * 256 + 24
    true = math.hypot(float_part(du, width), float_part(dv, height))
    assert abs(true - 8.6195) < 1e-4
    assert LENGTH_LOW <= model_length(*NAMED_VECTOR) / true - 1 <= LENGTH_HIGH


def test_saturated_parts():
    rng = seeded("length_saturated_parts")
    for _ in range(2000):
        size = level_size(rng)
        bits = (rng.randint(127 + 64 - (size - 1).bit_length() - 1, 254) << 23) | rng.getrandbits(23)
        bits |= rng.getrandbits(1) << 31
        part = exact_part(bits, size)
        expected = (63, 4095) if part >= SATURATION else reference_setup_value(part)
        assert setup_value(bits, size) == expected, (hex(bits), size)
    for bits in (0x7F800000, 0xFF800000):
        for size in (1, 3, 16384):
            assert setup_value(bits, size) == (63, 4095)
    # a saturated part is the larger one, here with b = 4095 >> 2 below the 3/8 ratio
    assert vector_length((63, 4095), (61, 4095)) == (63, 128 * 4095 + 20 * 1023)
    assert vector_length((63, 4095), None) == (63, 128 * 4095)


def reference_setup_value(part):
    """Step 2 of the LOD section from the exact part below 2^64."""
    exponent = part.numerator.bit_length() - part.denominator.bit_length()
    if Fraction(2) ** exponent > part:
        exponent -= 1
    mantissa = math.floor(part * Fraction(2) ** (11 - exponent))
    assert 2048 <= mantissa <= 4095 and exponent <= 63
    return exponent, mantissa


def test_setup_value_of_random_parts():
    rng = seeded("setup_value_random")
    for _ in range(20000):
        size = level_size(rng)
        bits = larger_derivative(rng, size, 64) | (rng.getrandbits(1) << 31)
        assert setup_value(bits, size) == reference_setup_value(exact_part(bits, size)), (hex(bits), size)


def test_length_of_random_vectors():
    rng = seeded("length_random")
    for _ in range(5000):
        a = f32_bits(rng.uniform(1e-3, 1e3))
        b = f32_bits(rng.uniform(0, 1e3))
        true = math.hypot(f32_value(a), f32_value(b))
        approximation = length_value(vector_length(setup_value(a, 1), setup_value(b, 1)))
        assert LENGTH_LOW <= approximation / true - 1 <= LENGTH_HIGH, (f32_value(a), f32_value(b), approximation, true)


def test_setup_value_edges():
    assert setup_value(0x00000000, 100) is None
    assert setup_value(0x00000001, 100) is None
    assert setup_value(0x7FC00000, 100) is None
    assert setup_value(0x7F800000, 1) == (63, 4095)
    assert setup_value(f32_bits(2.0 ** 63), 2) == (63, 4095)
    assert setup_value(f32_bits(2.0 ** 63), 1) == (63, 2048)
    # (2 - 2^-23) * 2^63 is the largest part below 2^64
    assert setup_value(0x5F7FFFFF, 1) == (63, 4095)
    assert setup_value(f32_bits(1.0 / 256), 256) == (0, 2048)
    assert setup_value(f32_bits(0.75), 3) == (1, 2304)
    # the smallest normal derivative
    assert setup_value(0x00800000, 1) == (-126, 2048)
    assert setup_value(0x00800000, 3) == (-125, 3072)
    assert setup_value(0x00800000, 16384) == (-112, 2048)
    # twelve bits are kept and the rest truncated
    assert setup_value(0x3F801000, 1) == (0, 2049)
    assert setup_value(0x3F800FFF, 1) == (0, 2048)
    assert setup_value(0x3F800FFF, 5) == (2, 2561)
    assert setup_value(0xBFFFFFFF, 1) == (0, 4095)


def test_log2_of_unit_and_powers():
    assert length_log2(vector_length((0, 2048), None)) == 0
    assert length_log2(vector_length((5, 2048), None)) == 5 * 256
    assert length_log2(vector_length((-3, 2048), None)) == -3 * 256
    # L = 128 * 4095 = 524160 stays below 2^19, so f = (L >> 10) & 255 = 255
    assert length_log2(vector_length((0, 4095), None)) == LOG2_TABLE[255]
    # L = 524160 + 20 * 100 reaches 2^19, so p = 19 and f = (526160 >> 11) & 255 = 0
    assert vector_length((0, 4095), (0, 100)) == (0, 526160)
    assert length_log2((0, 526160)) == 256
    # the smaller part is aligned over 12 bits, so eA - eB = 11 keeps b = 4095 >> 11 = 1
    assert vector_length((0, 2048), (-11, 4095)) == (0, 128 * 2048 + 20)
    assert vector_length((0, 2048), (-12, 4095)) == (0, 128 * 2048)
    assert length_value((0, 128 * 2048)) == 1.0


# filter exactness

def test_constant_colour_filter_is_exact():
    rng = seeded("constant_filter_random")
    for _ in range(2000):
        half = rng.randrange(0, 0x7C00) | rng.choice([0, 0x8000])
        fx, fy, fl = rng.randrange(256), rng.randrange(256), rng.randrange(256)
        terms = []
        for k in range(8):
            wx = fx if k & 1 else 256 - fx
            wy = fy if k & 2 else 256 - fy
            wl = fl if k & 4 else 256 - fl
            terms.append((wx * wy * wl * 256, half))
        expected = 0 if half == 0x8000 else half
        assert filter_channel(terms) == expected


def test_filter_nan_and_infinity():
    assert filter_channel([(1 << 32, 0x7E01)]) == 0x7E00
    assert filter_channel([(1 << 31, 0x7C00), (1 << 31, 0xFC00)]) == 0x7E00
    assert filter_channel([(1 << 31, 0x7C00), (1 << 31, 0x3C00)]) == 0x7C00
    # a zero weight texel is not read
    assert filter_channel([(0, 0x7E01), (1 << 32, 0x3C00)]) == 0x3C00


def constant_texture_model(fmt, code, width, height, levels, kind=0, layers=1):
    model = CptModel()
    model.tex_base = 0x10
    model.smp_base = 0x20
    texture = TextureDescriptor(base=0x1000, width=width, height=height, fmt=fmt, kind=kind, levels=levels, layers=layers)
    offset = 0
    for level in range(levels):
        texture.level_offsets[level] = offset
        offset += (texture.level_bytes(level) + 255) // 256
    texture.layer_stride = offset
    model.memory.write(model.texture_address(0), texture.pack())
    for layer in range(layers):
        for level in range(levels):
            start = texture.level_start(level, layer)
            model.memory.write(start, bytes(code.to_bytes(4, "little")) * (texture.level_bytes(level) // 4))
    return model, texture


def test_constant_texture_returns_exact_colour_in_every_mode():
    rng = seeded("constant_model_random")
    code = 0x80FF4010
    model, _ = constant_texture_model(FORMAT_RGBA8_UNORM, code, 20, 12, 5)
    table = unorm_table(8)
    colour = tuple(table[(code >> (8 * i)) & 0xFF] for i in range(4))
    for index, (filter_mode, wrap) in enumerate([(f, w) for f in range(4) for w in range(4)]):
        # clamp to border needs the border colour equal to the constant
        border = tuple(f32_bits(f16_value(half)) for half in colour)
        sampler = SamplerDescriptor(filter=filter_mode, wrap_u=wrap, wrap_v=(wrap + 1) % 4, border=border)
        model.memory.write(model.sampler_address(index), sampler.pack())
        for _ in range(40):
            scale = rng.choice([0.01, 0.1, 1, 10])
            u0, v0 = rng.uniform(-3, 3), rng.uniform(-3, 3)
            angle = rng.uniform(0, 2 * math.pi)
            dx = (scale * math.cos(angle) / 20, scale * math.sin(angle) / 12)
            dy = (-scale * math.sin(angle) / 20, scale * math.cos(angle) / 12)
            u = [u0, u0 + dx[0], u0 + dy[0], u0 + dx[0] + dy[0]]
            v = [v0, v0 + dx[1], v0 + dy[1], v0 + dx[1] + dy[1]]
            request = Request.from_floats(u, v, smp=index, lod=rng.uniform(-2, 2))
            response = model.sample(request)
            assert not response.error
            assert all(lane == colour for lane in response.lanes)


def test_srgb_constant_texture():
    code = 0x7F204080
    model, _ = constant_texture_model(FORMAT_RGBA8_SRGB, code, 8, 8, 4)
    model.memory.write(model.sampler_address(0), SamplerDescriptor(filter=2).pack())
    response = model.sample(Request.from_floats([0.1, 0.2, 0.1, 0.2], [0.4, 0.4, 0.5, 0.5]))
    curve = srgb8_table()
    assert response.lanes[0] == (curve[0x80], curve[0x40], curve[0x20], unorm_table(8)[0x7F])


def test_run_applies_invalidation_in_stream():
    import numpy as np

    from model import Memory, TextureDescriptor

    image = np.full(64, 0x11223344, dtype="<u4")
    model = CptModel(Memory.from_array(0x10000, image))
    model.tex_base, model.smp_base = 0x10, 0x20
    texture = TextureDescriptor(base=0x100, width=4, height=4, levels=1)
    model.memory.write(model.texture_address(0), texture.pack())
    model.memory.write(model.sampler_address(0), SamplerDescriptor(filter=0).pack())
    moved = TextureDescriptor(base=0x101, width=4, height=4, levels=1)
    model.memory.write(0x10100, bytes(4) * 16)
    requests = [Request.from_floats([0.4] * 4, [0.4] * 4) for _ in range(3)]
    events = [(1, "memory_write", (model.texture_address(0), moved.pack())), (2, "invalidate", (1,))]
    first, stale, fresh = model.run(requests, events)
    assert first == stale and first.lanes[0] != fresh.lanes[0]
    assert fresh.lanes[0] == (0, 0, 0, 0)


def test_memory_wraps_at_forty_bits():
    from model import Memory

    memory = Memory()
    memory.write((1 << 40) - 2, b"\x01\x02\x03\x04")
    assert memory.read((1 << 40) - 2, 4) == b"\x01\x02\x03\x04"
    assert memory.read(0, 2) == b"\x03\x04"
