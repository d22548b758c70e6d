import cocotb

from cpt_tb import CptTb
from model.formats import (
    FORMAT_RG16,
    FORMAT_RGB10A2,
    FORMAT_RGBA16F,
    FORMAT_RGBA8_SNORM,
    FORMAT_RGBA8_SRGB,
    FORMAT_RGBA8_UNORM,
    decode_texel,
    element_size,
)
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


def constant_generator(code):
    import numpy as np

    def generate(level, layer, width, height):
        dtype = np.uint64 if code >> 32 else np.uint32
        return np.full((height, width), code, dtype=dtype)
    return generate


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_constant_colour_every_mode(dut):
    """Constant textures return their exact colour for every filter, wrap, size, format, layer and angle."""
    tb = CptTb(dut, "constant_colour_every_mode", latency=40)
    await tb.start()
    tb.driver.gap_probability = 0.2
    tb.monitor.ready_probability = 0.8
    colours = {}
    tex = 0
    for width, height in SIZES:
        for fmt, code in FORMATS:
            kind, layers = (1, 3) if (width + height + fmt) % 3 == 0 else (0, 1)
            tb.add_texture(tex, width, height, constant_generator(code), fmt=fmt, kind=kind, layers=layers)
            colours[tex] = (decode_texel(fmt, code.to_bytes(element_size(fmt), "little")), width, height, layers)
            tex += 1
    smp = 0
    for filter_mode in range(4):
        for wrap in range(4):
            tb.add_sampler(smp, filter=filter_mode, wrap_u=wrap, wrap_v=(wrap + filter_mode) % 4, lod_bias=(smp * 37) % 512 - 256)
            smp += 1
    for _ in range(320):
        index = tb.rng.randrange(tex)
        _, width, height, layers = colours[index]
        request = random_quad(tb.rng, width, height, tex=index, smp=tb.rng.randrange(smp), scale_log2=(-6.0, 9.0),
                              explicit_probability=0.3, layers=layers, levels=max(width, height).bit_length())
        tb.send(request)
    await tb.finish()
    wrong = 0
    for done in tb.scoreboard.completed:
        colour = colours[done.request.tex][0]
        if done.response.error or any(lane != colour for lane in done.response.lanes):
            wrong += 1
            if wrong < 5:
                tb.log.error("constant texture %d returned %s, colour %s", done.request.tex, done.response.describe(), colour)
    assert wrong == 0, f"{wrong} responses differ from the constant colour"
