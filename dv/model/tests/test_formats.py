import sys
from pathlib import Path

import numpy as np
import pytest

from model import CptModel, Memory, Request, SamplerDescriptor, TextureDescriptor
from model.formats import (
    FORMAT_BC1,
    FORMAT_BC3,
    FORMAT_BC4,
    FORMAT_BC5,
    FORMAT_R32F,
    FORMAT_RGBA8_UNORM,
    decode_texel,
    element_size,
)
from model.fp import f32_bits
from model.texel import WRAP_CLAMP_BORDER, WRAP_CLAMP_EDGE, axis_texels
from model.texel_values import (
    COMPARE_ALWAYS,
    COMPARE_EQUAL,
    COMPARE_GREATER,
    COMPARE_GREATER_EQUAL,
    COMPARE_LESS,
    COMPARE_LESS_EQUAL,
    COMPARE_NEVER,
    COMPARE_NOT_EQUAL,
    border_half,
    compare_passes,
    filter_single,
)

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tests"))
from cases import textures  # noqa: E402

ONE = 0x3C00


def half(value):
    return int(np.array([value], dtype=np.float16).view(np.uint16)[0])


def unorm(code):
    return half(code / 255)


# independent decoder: replication by multiplication, rounded means in float64

def reference_colour(block, x, y, three_colour_allowed):
    c0 = block & 0xFFFF
    c1 = (block >> 16) & 0xFFFF
    index = (block >> (32 + 2 * (4 * y + x))) & 3

    def channels(colour):
        r, g, b = colour >> 11, (colour >> 5) & 63, colour & 31
        return np.array([(r * 33) >> 2, (g * 65) >> 4, (b * 33) >> 2], dtype=np.float64)

    first, second = channels(c0), channels(c1)
    if c0 <= c1 and three_colour_allowed:
        palette = [np.append(first, 255), np.append(second, 255), np.append(np.floor((first + second) / 2 + 0.5), 255), np.zeros(4)]
    else:
        palette = [np.append(first, 255), np.append(second, 255), np.append(np.rint((2 * first + second) / 3), 255),
                   np.append(np.rint((first + 2 * second) / 3), 255)]
    return palette[index] / 255


def reference_channel(block, x, y):
    r0, r1 = block & 0xFF, (block >> 8) & 0xFF
    index = (block >> (16 + 3 * (4 * y + x))) & 7
    if r0 > r1:
        palette = [r0, r1] + [round(((7 - i) * r0 + i * r1) / 7) for i in range(1, 7)]
    else:
        palette = [r0, r1] + [round(((5 - i) * r0 + i * r1) / 5) for i in range(1, 5)] + [0, 255]
    return palette[index] / 255


def reference_block_texel(fmt, block, x, y):
    if fmt == FORMAT_BC1:
        values = reference_colour(block, x, y, True)
    elif fmt == FORMAT_BC3:
        values = np.append(reference_colour(block >> 64, x, y, False)[:3], reference_channel(block, x, y))
    elif fmt == FORMAT_BC4:
        values = np.array([reference_channel(block, x, y), 0, 0, 1])
    else:
        values = np.array([reference_channel(block, x, y), reference_channel(block >> 64, x, y), 0, 1])
    return tuple(int(h) for h in values.astype(np.float16).view(np.uint16))


@pytest.mark.parametrize("fmt,name", [(FORMAT_BC1, "bc1"), (FORMAT_BC3, "bc3"), (FORMAT_BC4, "bc4"), (FORMAT_BC5, "bc5")])
def test_block_decode_matches_float_reference(fmt, name):
    generate = textures.block_noise(name, f"model_{name}_blocks")
    blocks = [int(code) for code in generate(0, 0, 64, 64).flat]
    for block in blocks:
        data = block.to_bytes(element_size(fmt), "little")
        for y in range(4):
            for x in range(4):
                assert decode_texel(fmt, data, x, y) == reference_block_texel(fmt, block, x, y), (hex(block), x, y)


def test_bc1_four_colour_mode():
    block = textures.bc1_block(0xF800, 0x001F, [0, 1, 2, 3] * 4)
    data = block.to_bytes(8, "little")
    assert decode_texel(FORMAT_BC1, data, 0, 0) == (ONE, 0, 0, ONE)
    assert decode_texel(FORMAT_BC1, data, 1, 0) == (0, 0, ONE, ONE)
    assert decode_texel(FORMAT_BC1, data, 2, 0) == (half(2 / 3), 0, half(1 / 3), ONE)
    assert decode_texel(FORMAT_BC1, data, 3, 3) == (half(1 / 3), 0, half(2 / 3), ONE)


def test_bc1_three_colour_mode_transparent_texels():
    block = textures.bc1_block(0x001F, 0xF800, [2, 3] * 8)
    data = block.to_bytes(8, "little")
    # the mean of two rounds half up: (255 + 0 + 1) / 2 gives 128
    assert decode_texel(FORMAT_BC1, data, 0, 0) == (unorm(128), 0, unorm(128), ONE)
    assert decode_texel(FORMAT_BC1, data, 1, 0) == (0, 0, 0, 0)
    # equal endpoints select the three-colour mode too
    equal = textures.bc1_block(0x07E0, 0x07E0, [3] * 16).to_bytes(8, "little")
    assert decode_texel(FORMAT_BC1, equal, 2, 1) == (0, 0, 0, 0)


def test_bc3_colour_block_always_four_colour():
    alpha = textures.bc4_block(255, 0, [2] * 16)
    colour = textures.bc1_block(0x001F, 0xF800, [3] * 16)
    data = textures.bc3_block(alpha, colour).to_bytes(16, "little")
    # 170 = (2 * 255 + 0 + 1) / 3 and 219 = (6 * 255 + 3) / 7, both floored
    assert decode_texel(FORMAT_BC3, data, 1, 2) == (unorm(170), 0, unorm(85), unorm(219))


def test_bc4_six_value_mode():
    block = textures.bc4_block(0, 255, [0, 1, 2, 3, 4, 5, 6, 7] * 2)
    data = block.to_bytes(8, "little")
    expected = [0, ONE, half(0.2), half(0.4), half(0.6), half(0.8), 0, ONE]
    for x in range(8):
        assert decode_texel(FORMAT_BC4, data, x % 4, x // 4) == (expected[x], 0, 0, ONE)


def test_bc4_eight_value_mode_and_index_order():
    indices = [(3 * i) % 8 for i in range(16)]
    block = textures.bc4_block(255, 0, indices)
    data = block.to_bytes(8, "little")
    palette = [255, 0, 219, 182, 146, 109, 73, 36]
    for i, index in enumerate(indices):
        assert decode_texel(FORMAT_BC4, data, i % 4, i // 4)[0] == unorm(palette[index])


def test_bc5_two_channels():
    red = textures.bc4_block(255, 0, [1] * 16)
    green = textures.bc4_block(0, 255, [7] * 16)
    data = textures.bc5_block(red, green).to_bytes(16, "little")
    assert decode_texel(FORMAT_BC5, data, 3, 3) == (0, ONE, 0, ONE)


def test_r32f_decode_flushes_subnormals():
    assert decode_texel(FORMAT_R32F, (0x00000001).to_bytes(4, "little"))[0] == 0
    assert decode_texel(FORMAT_R32F, (0x807FFFFF).to_bytes(4, "little"))[0] == 0x80000000
    assert decode_texel(FORMAT_R32F, (0x3F800000).to_bytes(4, "little"))[0] == 0x3F800000


# fp32 filter

def test_filter_single_rounds_once():
    quarter = 1 << 30
    one = f32_bits(1.0)
    tiny = f32_bits(2.0 ** -24)
    # 0.5 + 2**-25 is a tie below the next fp32 and rounds to even
    assert filter_single([[(2 * quarter, one), (2 * quarter, tiny)]]) == f32_bits(0.5)
    assert filter_single([[(quarter, one), (3 * quarter, f32_bits(3.0))]]) == f32_bits(2.5)
    # a result below the smallest normal is flushed
    assert filter_single([[(quarter, f32_bits(2.0 ** -126)), (3 * quarter, 0)]]) == 0
    assert filter_single([[(quarter, f32_bits(-(2.0 ** -126))), (3 * quarter, 0)]]) == 0
    # rounding to 24 bits happens before the flush: 2**-126 - 2**-150 stays below 2**-126
    assert filter_single([[(1 << 31, f32_bits(2.0 ** -125 - 2.0 ** -149)), (1 << 31, 0)]]) == 0
    assert filter_single([[((1 << 31) - 1, f32_bits(2.0 ** -125)), ((1 << 31) + 1, 0)]]) == f32_bits(2.0 ** -126)
    # NaN and both infinities give the quiet NaN, one infinity wins
    assert filter_single([[(quarter, 0x7F800000), (3 * quarter, one)]]) == 0x7F800000
    assert filter_single([[(quarter, 0x7F800000), (3 * quarter, 0xFF800000)]]) == 0x7FC00000
    assert filter_single([[(quarter, 0x7FC00001), (3 * quarter, one)]]) == 0x7FC00000
    # a zero weight hides a NaN
    assert filter_single([[(0, 0x7FC00001), (4 * quarter, one)]]) == one
    assert filter_single([[(2 * quarter, 0x7F7FFFFF), (2 * quarter, 0x7F7FFFFF)]]) == 0x7F7FFFFF


# border colour

def test_border_half_conversion():
    assert border_half(f32_bits(1.0)) == ONE
    assert border_half(f32_bits(-2.0)) == 0xC000
    assert border_half(0x00000001) == 0
    assert border_half(0x7FC00000) == 0x7E00
    assert border_half(0xFFC00123) == 0x7E00
    assert border_half(f32_bits(1e6)) == 0x7C00
    assert border_half(f32_bits(-1e6)) == 0xFC00
    assert border_half(f32_bits(65519.0)) == 0x7BFF
    assert border_half(f32_bits(65520.0)) == 0x7C00
    assert border_half(f32_bits(2.0 ** -24)) == 0x0001
    assert border_half(f32_bits(2.0 ** -26)) == 0
    assert border_half(f32_bits(1.0 + 2.0 ** -11)) == ONE
    assert border_half(f32_bits(1.0 + 3 * 2.0 ** -11)) == 0x3C02


def test_border_coordinates():
    # bilinear at u = 0 of an 8-texel level: texels -1 (border) and 0, half each
    assert axis_texels(f32_bits(0.0), 8, WRAP_CLAMP_BORDER, False) == (None, 0, 128)
    assert axis_texels(f32_bits(1.0), 8, WRAP_CLAMP_BORDER, False) == (7, None, 128)
    assert axis_texels(f32_bits(-3.0), 8, WRAP_CLAMP_BORDER, False) == (None, None, 128)
    assert axis_texels(f32_bits(1e30), 8, WRAP_CLAMP_BORDER, True) == (None, None, 0)
    assert axis_texels(0x7F800000, 8, WRAP_CLAMP_BORDER, False)[:2] == (None, None)
    assert axis_texels(0xFF800000, 8, WRAP_CLAMP_BORDER, True)[:2] == (None, None)
    assert axis_texels(f32_bits(0.999), 8, WRAP_CLAMP_BORDER, True) == (7, 7, 0)
    assert axis_texels(f32_bits(1.0), 8, WRAP_CLAMP_BORDER, True) == (None, None, 0)
    assert axis_texels(f32_bits(1.0), 8, WRAP_CLAMP_EDGE, True) == (7, 7, 0)


# depth compare

def test_compare_functions():
    cases = {
        COMPARE_NEVER: (False, False, False),
        COMPARE_LESS: (True, False, False),
        COMPARE_EQUAL: (False, True, False),
        COMPARE_LESS_EQUAL: (True, True, False),
        COMPARE_GREATER: (False, False, True),
        COMPARE_NOT_EQUAL: (True, False, True),
        COMPARE_GREATER_EQUAL: (False, True, True),
        COMPARE_ALWAYS: (True, True, True),
    }
    from fractions import Fraction
    for function, (below, equal, above) in cases.items():
        assert compare_passes(function, Fraction(1, 4), Fraction(1, 2)) == below
        assert compare_passes(function, Fraction(1, 2), Fraction(1, 2)) == equal
        assert compare_passes(function, Fraction(3, 4), Fraction(1, 2)) == above
        # signed zeros are equal
        assert compare_passes(function, Fraction(0), Fraction(0)) == equal
        assert compare_passes(function, "-inf", Fraction(0)) == below
        assert compare_passes(function, "+inf", "+inf") == equal
    for function in range(8):
        expected = function in (COMPARE_NOT_EQUAL, COMPARE_ALWAYS)
        assert compare_passes(function, "nan", Fraction(0)) == expected
        assert compare_passes(function, Fraction(0), "nan") == expected


# whole-model cases

def small_model(fmt, codes, width, height, sampler):
    memory = Memory()
    texture = TextureDescriptor(width=width, height=height, fmt=fmt, levels=1, base=0x10000 >> 8)
    for (x, y), code in codes.items():
        memory.write(texture.texel_address(0, 0, x, y), code.to_bytes(element_size(fmt), "little"))
    model = CptModel(memory)
    model.tex_base = 0x1000
    model.smp_base = 0x2000
    memory.write(model.texture_address(0), texture.pack())
    memory.write(model.sampler_address(0), sampler.pack())
    return model


def centre_request(x, y, width, height, ref=0.0):
    return Request.from_floats([(x + 0.5) / width] * 4, [(y + 0.5) / height] * 4, ref=ref)


def lane_f32(response, lane=0):
    channels = response.lanes[lane]
    assert channels[2] == 0 and channels[3] == 0
    return channels[0] | channels[1] << 16


def test_model_bc1_point_texels():
    block = textures.bc1_block(0x001F, 0xF800, [0, 1, 2, 3] * 4)
    model = small_model(FORMAT_BC1, {(0, 0): block}, 4, 4, SamplerDescriptor(filter=0))
    for x in range(4):
        response = model.sample(centre_request(x, 1, 4, 4))
        expected = decode_texel(FORMAT_BC1, block.to_bytes(8, "little"), x, 1)
        assert response.lanes == (expected,) * 4 and not response.error


def test_model_r32f_bilinear():
    codes = {(x, 0): f32_bits(float(x)) for x in range(4)}
    model = small_model(FORMAT_R32F, codes, 4, 1, SamplerDescriptor(filter=1, wrap_u=WRAP_CLAMP_EDGE, wrap_v=WRAP_CLAMP_EDGE))
    response = model.sample(Request.from_floats([0.5] * 4, [0.5] * 4))
    assert lane_f32(response) == f32_bits(1.5)


def test_model_border_half_and_half():
    border = tuple(f32_bits(v) for v in (0.25, 0.5, 0.75, 1.0))
    sampler = SamplerDescriptor(filter=1, wrap_u=WRAP_CLAMP_BORDER, wrap_v=WRAP_CLAMP_EDGE, border=border)
    model = small_model(FORMAT_RGBA8_UNORM, {(0, 0): 0xFF000000, (0, 1): 0xFF000000}, 4, 2, sampler)
    response = model.sample(Request.from_floats([0.0] * 4, [0.5] * 4))
    assert response.lanes[0] == (half(0.125), half(0.25), half(0.375), ONE)
    assert len(model.last_trace.lanes[0].texels) == 2 and len(model.last_trace.lanes[0].border) == 2


def test_model_depth_compare_fraction():
    codes = {(0, 0): f32_bits(0.25), (1, 0): f32_bits(0.75)}
    sampler = SamplerDescriptor(filter=1, wrap_u=WRAP_CLAMP_EDGE, wrap_v=WRAP_CLAMP_EDGE, compare=True, compare_function=COMPARE_LESS)
    model = small_model(FORMAT_R32F, codes, 2, 1, sampler)
    # u = 0.375 puts a quarter of the weight on texel 1
    response = model.sample(Request.from_floats([0.375] * 4, [0.5] * 4, ref=0.5))
    assert lane_f32(response) == f32_bits(0.25)


def test_border_channels_per_format():
    from model.formats import FORMAT_RG16, FORMAT_RGBA16F, FORMAT_RGBA8_SNORM, FORMAT_RGBA8_SRGB
    from model.texel_values import border_channels

    border = (f32_bits(-0.5), f32_bits(1.5), 0x80000000, 0x7FC00000)
    assert border_channels(FORMAT_RGBA8_UNORM, border) == (0, ONE, 0, 0)
    assert border_channels(FORMAT_RGBA8_SRGB, border) == (0, ONE, 0, 0)
    assert border_channels(FORMAT_RGBA8_SNORM, border) == (0xB800, ONE, 0x8000, 0)
    assert border_channels(FORMAT_RGBA16F, border) == (0xB800, 0x3E00, 0x8000, 0x7E00)
    assert border_channels(FORMAT_RG16, border) == (0, ONE, 0, ONE)
    assert border_channels(FORMAT_BC4, border) == (0, 0, 0, ONE)
    assert border_channels(FORMAT_BC5, border) == (0, ONE, 0, ONE)
    assert border_channels(FORMAT_BC1, (f32_bits(0.5), 0, 0, f32_bits(0.25))) == (0x3800, 0, 0, 0x3400)
    assert border_channels(FORMAT_RGBA8_SNORM, (0xFF800000, f32_bits(-1.5), 0x7F800000, 0x00000001)) == (0xBC00, 0xBC00, ONE, 0)
    assert border_channels(FORMAT_R32F, (0x807FFFFF, 0x7FC00000, 0, 0)) == (0x80000000, 0, 0, 0)
    assert border_channels(FORMAT_R32F, (0x7FC00001, 0, 0, 0)) == (0x7FC00001, 0, 0, 0)
