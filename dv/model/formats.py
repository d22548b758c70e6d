from decimal import Decimal, getcontext
from fractions import Fraction
from functools import lru_cache

from .fp import f16_round_fraction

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

BUILT_FORMATS = (
    FORMAT_RGBA8_UNORM,
    FORMAT_RGBA8_SNORM,
    FORMAT_RGBA8_SRGB,
    FORMAT_RGB10A2,
    FORMAT_RG16,
    FORMAT_RGBA16F,
)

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


def decode_texel(fmt, data):
    """Four fp16 channels (R, G, B, A) of one element given as bytes."""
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
    raise NotBuilt(f"format {FORMAT_NAMES.get(fmt, fmt)} is not built yet")


def encode_texel(fmt, channels):
    """Bytes of one element from integer channel codes (inverse of the bit layout)."""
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
    raise NotBuilt(f"format {FORMAT_NAMES.get(fmt, fmt)} is not built yet")
