import cocotb

from cases import textures
from cpt_tb import CptTb
from elements import add_element_texture, assert_constant_colours, border_for, constant_element, element_colour
from model.descriptors import FILTER_ANISOTROPIC, FILTER_BILINEAR, FILTER_POINT, FILTER_TRILINEAR
from model.formats import (
    FORMAT_BC1,
    FORMAT_BC3,
    FORMAT_BC4,
    FORMAT_BC5,
    FORMAT_R32F,
    FORMAT_RG16,
    FORMAT_RGB10A2,
    FORMAT_RGBA16F,
    FORMAT_RGBA8_SNORM,
    FORMAT_RGBA8_SRGB,
    FORMAT_RGBA8_UNORM,
)
from model.fp import f32_bits
from quads import random_quad

SIZES = ((1, 1), (1, 7), (5, 3), (16, 16), (33, 17), (128, 4), (6, 40))
FORMATS = (
    (FORMAT_RGBA8_UNORM, 0x80FF4010),
    (FORMAT_RGBA8_SNORM, 0x7F81C033),
    (FORMAT_RGBA8_SRGB, 0x40A0E0FF),
    (FORMAT_RGB10A2, 0xC00FF3FF),
    (FORMAT_RG16, 0xFFFF1234),
    (FORMAT_RGBA16F, 0x3C00_B800_0001_7BFF),
)

# block constants: every selector of the block picks the same colour, some of them interpolated
COLOUR_FOUR = textures.bc1_block(textures.rgb565(31, 40, 3), textures.rgb565(2, 17, 29), [2] * 16)
COLOUR_EQUAL = textures.bc1_block(0x5A5A, 0x5A5A, [0, 1, 2, 0, 1, 2, 2, 1, 0, 0, 1, 2, 2, 2, 1, 0])
COLOUR_TRANSPARENT = textures.bc1_block(0x1234, 0xFEDC, [3] * 16)
CHANNEL_EIGHT = textures.bc4_block(200, 17, [4] * 16)
CHANNEL_SIX = textures.bc4_block(3, 250, [3] * 16)
CHANNEL_EQUAL = textures.bc4_block(77, 77, [0, 1, 2, 3, 4, 5, 0, 1, 2, 3, 4, 5, 5, 4, 3, 2])
NEW_FORMATS = (
    (FORMAT_R32F, f32_bits(-3.140625)),
    (FORMAT_R32F, 0x3EAAAAAB),
    (FORMAT_R32F, 0x80000000),
    (FORMAT_BC1, COLOUR_FOUR),
    (FORMAT_BC1, COLOUR_EQUAL),
    (FORMAT_BC1, COLOUR_TRANSPARENT),
    (FORMAT_BC3, textures.bc3_block(CHANNEL_EIGHT, textures.bc1_block(0x1234, 0xFEDC, [3] * 16))),
    (FORMAT_BC4, CHANNEL_SIX),
    (FORMAT_BC4, CHANNEL_EQUAL),
    (FORMAT_BC5, textures.bc5_block(textures.bc4_block(255, 1, [7] * 16), CHANNEL_EQUAL)),
)


def lane_colour(fmt, code):
    """Expected response lane of a constant texture: the decoded colour (-0 returns +0), or the fp32 value for R32F."""
    channels = element_colour(fmt, code)
    if fmt == FORMAT_R32F:
        value = channels[0]
        return (value & 0xFFFF, value >> 16, 0, 0)
    return tuple(0 if half == 0x8000 else half for half in channels)


async def constant_colours(tb, cases, filters, count, sizes=SIZES):
    """Textures of every case and size, one sampler per case, filter and wrap, with the border colour equal to the constant."""
    tb.driver.gap_probability = 0.2
    tb.monitor.ready_probability = 0.8
    colours = {}
    samplers = {}
    tex = 0
    smp = 0
    for case, (fmt, code) in enumerate(cases):
        expected = lane_colour(fmt, code)
        for width, height in sizes:
            kind, layers = (1, 3) if (width + height + fmt) % 3 == 0 else (0, 1)
            add_element_texture(tb, tex, width, height, constant_element(fmt, code), fmt, kind=kind, layers=layers)
            colours[tex] = (expected, width, height, layers, case)
            tex += 1
        samplers[case] = []
        for filter_mode in filters:
            for wrap in range(4):
                tb.add_sampler(smp, filter=filter_mode, probe_filter=smp % 2, wrap_u=wrap, wrap_v=(wrap + filter_mode) % 4,
                               lod_bias=(smp * 37) % 512 - 256, border=border_for(fmt, element_colour(fmt, code)),
                               max_probes=1 + (smp * 5) % 16, parameter_set=smp % 4)
                samplers[case].append(smp)
                smp += 1
    assert smp <= 256 and tex <= 256
    for _ in range(count):
        index = tb.rng.randrange(tex)
        _, width, height, layers, case = colours[index]
        request = random_quad(tb.rng, width, height, tex=index, smp=tb.rng.choice(samplers[case]), scale_log2=(-6.0, 9.0),
                              explicit_probability=0.3, layers=layers, levels=max(width, height).bit_length())
        tb.send(request)
    await tb.finish()
    assert_constant_colours(tb, colours, "texture")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_constant_colour_every_mode(dut):
    """Constant textures return their exact colour for every filter, wrap, size, format, layer and angle."""
    tb = CptTb(dut, "constant_colour_every_mode", latency=40)
    await tb.start()
    await constant_colours(tb, FORMATS, (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR), 320)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_constant_colour_block_and_r32f(dut):
    """The same for R32F and the BC formats, with blocks whose selectors all pick one colour, interpolated ones included."""
    tb = CptTb(dut, "constant_colour_block_and_r32f", latency=40)
    await tb.start()
    await constant_colours(tb, NEW_FORMATS, (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR), 320, sizes=SIZES[:5])


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_constant_colour_anisotropic(dut):
    """Anisotropic filtering of constant textures in every format returns the exact colour."""
    tb = CptTb(dut, "constant_colour_anisotropic", latency=40)
    await tb.start()
    await constant_colours(tb, FORMATS + NEW_FORMATS, (FILTER_ANISOTROPIC,), 200, sizes=((5, 3), (33, 17), (6, 40)))
