import numpy as np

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
    decode_texel,
    element_size,
    is_block_compressed,
)
from model.fp import f16_value, f32_bits

from cases import textures

ALL_FORMATS = (FORMAT_RGBA8_UNORM, FORMAT_RGBA8_SNORM, FORMAT_RGBA8_SRGB, FORMAT_RGB10A2, FORMAT_RG16, FORMAT_RGBA16F,
               FORMAT_R32F, FORMAT_BC1, FORMAT_BC3, FORMAT_BC4, FORMAT_BC5)
BLOCK_NAMES = {FORMAT_BC1: "bc1", FORMAT_BC3: "bc3", FORMAT_BC4: "bc4", FORMAT_BC5: "bc5"}


def add_element_texture(tb, index, width, height, generator, fmt, levels=None, kind=0, layers=1):
    """Place a texture of any format. ``generator(level, layer, w, h)`` returns element codes [rows, columns]
    (texels, or 4x4 blocks for BC formats) as integers, written one element at a time at the model's address."""
    texture = tb.add_texture(index, width, height, None, fmt=fmt, levels=levels, kind=kind, layers=layers, write=False)
    size = element_size(fmt)
    step = 4 if is_block_compressed(fmt) else 1
    for layer in range(layers):
        for level in range(texture.levels):
            level_width, level_height = texture.level_size(level)
            codes = generator(level, layer, level_width, level_height)
            rows, columns = np.shape(codes)
            for ey in range(rows):
                for ex in range(columns):
                    address = texture.texel_address(level, layer, ex * step, ey * step)
                    tb.memory.write(address, int(codes[ey][ex]).to_bytes(size, "little"))
    return texture


def random_generator(fmt, seed):
    """Random elements of a format: noise for the plain formats, every palette mode for BC, a spread of binades for R32F."""
    if fmt == FORMAT_RGBA16F:
        return textures.noise64(seed)
    if fmt == FORMAT_R32F:
        return textures.r32f_noise(seed)
    if is_block_compressed(fmt):
        return textures.block_noise(BLOCK_NAMES[fmt], seed)
    return textures.noise(seed)


def constant_element(fmt, code):
    """Generator of a texture whose every element is ``code``."""
    if is_block_compressed(fmt):
        return textures.block_constant(code)

    def generate(level, layer, width, height):
        return np.full((height, width), code, dtype=np.uint64 if element_size(fmt) == 8 else np.uint32)
    return generate


def element_colour(fmt, code, x=0, y=0):
    """Decoded channels of texel (x, y) of an element code, from the model."""
    return decode_texel(fmt, int(code).to_bytes(element_size(fmt), "little"), x, y)


def border_for(fmt, channels):
    """fp32 border colour equal to a decoded colour of the format."""
    if fmt == FORMAT_R32F:
        return (channels[0], 0, 0, 0)
    return tuple(f32_bits(f16_value(half)) for half in channels)


def assert_constant_colours(tb, colours, kind):
    """Every completed quad returns colours[tex][0] on all its lanes, without an error."""
    wrong = 0
    for done in tb.scoreboard.completed:
        colour = colours[done.request.tex][0]
        if done.response.error or any(lane != colour for lane in done.response.lanes):
            wrong += 1
            if wrong < 5:
                tb.log.error("constant %s %d returned %s, colour %s", kind, done.request.tex, done.response.describe(), colour)
    assert wrong == 0, f"{wrong} responses differ from the constant colour"
