from decimal import Decimal, getcontext
from fractions import Fraction
from functools import lru_cache

from .fp import f16_round_fraction, f32_daz

FORMAT_RGBA8_UNORM = 0
FORMAT_RGBA8_SNORM = 1
FORMAT_RGBA8_SRGB = 2
FORMAT_RGB10A2 = 3
FORMAT_RG16 = 4
FORMAT_RGBA16F = 5
FORMAT_R32F = 6
FORMAT_BC1 = 7
FORMAT_BC3 = 8
FORMAT_BC4 = 9
FORMAT_BC5 = 10

FORMAT_NAMES = {
    FORMAT_RGBA8_UNORM: "rgba8_unorm",
    FORMAT_RGBA8_SNORM: "rgba8_snorm",
    FORMAT_RGBA8_SRGB: "rgba8_srgb",
    FORMAT_RGB10A2: "rgb10a2",
    FORMAT_RG16: "rg16",
    FORMAT_RGBA16F: "rgba16f",
    FORMAT_R32F: "r32f",
    FORMAT_BC1: "bc1",
    FORMAT_BC3: "bc3",
    FORMAT_BC4: "bc4",
    FORMAT_BC5: "bc5",
}

F16_ONE = 0x3C00


class NotBuilt(Exception):
    """A feature the specification defers to a later build."""


def element_size(fmt):
    if fmt in (FORMAT_RGBA16F, FORMAT_BC1, FORMAT_BC4):
        return 8
    if fmt in (FORMAT_BC3, FORMAT_BC5):
        return 16
    return 4


def is_block_compressed(fmt):
    return fmt >= FORMAT_BC1


@lru_cache(maxsize=None)
def unorm_table(bits):
    top = (1 << bits) - 1
    return tuple(f16_round_fraction(Fraction(c, top)) for c in range(1 << bits))


@lru_cache(maxsize=None)
def snorm8_table():
    table = []
    for c in range(256):
        signed = c - 256 if c >= 128 else c
        table.append(f16_round_fraction(max(Fraction(signed, 127), Fraction(-1))))
    return tuple(table)


def srgb_exact(c):
    """sRGB curve of c / 255 to 60 significant digits."""
    getcontext().prec = 60
    x = Decimal(c) / Decimal(255)
    if x <= Decimal("0.04045"):
        return x / Decimal("12.92")
    base = (x + Decimal("0.055")) / Decimal("1.055")
    return (Decimal("2.4") * base.ln()).exp()


@lru_cache(maxsize=None)
def srgb8_table():
    table = []
    for c in range(256):
        value = srgb_exact(c)
        table.append(f16_round_fraction(Fraction(value)))
    return tuple(table)




# block palettes

def expand565(colour):
    """Endpoint channels as 8-bit codes by bit replication."""
    red = (colour >> 11) & 0x1F
    green = (colour >> 5) & 0x3F
    blue = colour & 0x1F
    return ((red << 3) | (red >> 2), (green << 2) | (green >> 4), (blue << 3) | (blue >> 2))


def colour_palette(block, three_colour_allowed):
    """Four RGBA entries of a colour block as 8-bit codes."""
    c0 = block & 0xFFFF
    c1 = (block >> 16) & 0xFFFF
    e0, e1 = expand565(c0), expand565(c1)
    first = e0 + (255,)
    second = e1 + (255,)
    if c0 > c1 or not three_colour_allowed:
        third = tuple((2 * a + b + 1) // 3 for a, b in zip(e0, e1)) + (255,)
        fourth = tuple((a + 2 * b + 1) // 3 for a, b in zip(e0, e1)) + (255,)
    else:
        third = tuple((a + b + 1) // 2 for a, b in zip(e0, e1)) + (255,)
        fourth = (0, 0, 0, 0)
    return (first, second, third, fourth)


def colour_code(block, index, three_colour_allowed):
    selector = (block >> (32 + 2 * index)) & 3
    return colour_palette(block, three_colour_allowed)[selector]


def channel_palette(block):
    """Eight entries of a channel block as 8-bit codes."""
    a0 = block & 0xFF
    a1 = (block >> 8) & 0xFF
    entries = [a0, a1]
    if a0 > a1:
        entries += [((8 - s) * a0 + (s - 1) * a1 + 3) // 7 for s in range(2, 8)]
    else:
        entries += [((6 - s) * a0 + (s - 1) * a1 + 2) // 5 for s in range(2, 6)]
        entries += [0, 255]
    return entries


def channel_code(block, index):
    selector = (block >> (16 + 3 * index)) & 7
    return channel_palette(block)[selector]


def block_codes(fmt, block, x, y):
    """8-bit RGBA codes of texel (x, y) of a block given as an integer, or None where the decode fixes the channel."""
    index = 4 * (y & 3) + (x & 3)
    low = block & ((1 << 64) - 1)
    high = block >> 64
    if fmt == FORMAT_BC1:
        return colour_code(low, index, True)
    if fmt == FORMAT_BC3:
        red, green, blue, _ = colour_code(high, index, False)
        return (red, green, blue, channel_code(low, index))
    if fmt == FORMAT_BC4:
        return (channel_code(low, index), None, None, None)
    if fmt == FORMAT_BC5:
        return (channel_code(low, index), channel_code(high, index), None, None)
    raise ValueError(f"format {fmt} is not a block format")


def block_texel(fmt, data, x, y):
    codes = block_codes(fmt, int.from_bytes(data[:element_size(fmt)], "little"), x, y)
    table = unorm_table(8)
    channels = [table[code] if code is not None else 0 for code in codes]
    if fmt in (FORMAT_BC4, FORMAT_BC5):
        channels[3] = F16_ONE
    return tuple(channels)


# texel decode

def decode_texel(fmt, data, x=0, y=0):
    """Channels of one texel from the bytes of its element.

    Every format but R32F gives four fp16 codes (R, G, B, A). R32F gives its
    fp32 code in the first entry, with subnormals read as zero, and zeros in
    the others. (x, y) selects the texel of a block and is ignored otherwise.
    """
    word = int.from_bytes(data[:4], "little")
    if fmt == FORMAT_RGBA8_UNORM:
        table = unorm_table(8)
        return tuple(table[(word >> (8 * i)) & 0xFF] for i in range(4))
    if fmt == FORMAT_RGBA8_SNORM:
        table = snorm8_table()
        return tuple(table[(word >> (8 * i)) & 0xFF] for i in range(4))
    if fmt == FORMAT_RGBA8_SRGB:
        curve = srgb8_table()
        alpha = unorm_table(8)[(word >> 24) & 0xFF]
        return (curve[word & 0xFF], curve[(word >> 8) & 0xFF], curve[(word >> 16) & 0xFF], alpha)
    if fmt == FORMAT_RGB10A2:
        ten = unorm_table(10)
        two = unorm_table(2)
        return (ten[word & 0x3FF], ten[(word >> 10) & 0x3FF], ten[(word >> 20) & 0x3FF], two[(word >> 30) & 3])
    if fmt == FORMAT_RG16:
        red = f16_round_fraction(Fraction(word & 0xFFFF, 65535))
        green = f16_round_fraction(Fraction((word >> 16) & 0xFFFF, 65535))
        return (red, green, 0, F16_ONE)
    if fmt == FORMAT_RGBA16F:
        wide = int.from_bytes(data[:8], "little")
        return tuple((wide >> (16 * i)) & 0xFFFF for i in range(4))
    if fmt == FORMAT_R32F:
        return (f32_daz(word), 0, 0, 0)
    if is_block_compressed(fmt) and fmt <= FORMAT_BC5:
        return block_texel(fmt, data, x, y)
    raise NotBuilt(f"format {FORMAT_NAMES.get(fmt, fmt)} has no decoder")


def encode_texel(fmt, channels):
    """Bytes of one element from integer channel codes (inverse of the bit layout).

    R32F takes one fp32 code. Block formats take the block bytes themselves.
    """
    if fmt in (FORMAT_RGBA8_UNORM, FORMAT_RGBA8_SNORM, FORMAT_RGBA8_SRGB):
        word = sum((channels[i] & 0xFF) << (8 * i) for i in range(4))
        return word.to_bytes(4, "little")
    if fmt == FORMAT_RGB10A2:
        word = (channels[0] & 0x3FF) | (channels[1] & 0x3FF) << 10 | (channels[2] & 0x3FF) << 20 | (channels[3] & 3) << 30
        return word.to_bytes(4, "little")
    if fmt == FORMAT_RG16:
        word = (channels[0] & 0xFFFF) | (channels[1] & 0xFFFF) << 16
        return word.to_bytes(4, "little")
    if fmt == FORMAT_RGBA16F:
        wide = sum((channels[i] & 0xFFFF) << (16 * i) for i in range(4))
        return wide.to_bytes(8, "little")
    if fmt == FORMAT_R32F:
        return (channels[0] & 0xFFFFFFFF).to_bytes(4, "little")
    if is_block_compressed(fmt) and fmt <= FORMAT_BC5:
        block = bytes(channels)
        assert len(block) == element_size(fmt)
        return block
    raise NotBuilt(f"format {FORMAT_NAMES.get(fmt, fmt)} has no encoder")
