import hashlib
import math

import numpy as np


def rgba(r, g, b, a=255):
    return (int(a) << 24) | (int(b) << 16) | (int(g) << 8) | int(r)


def mix(code0, code1, weight):
    """Per-channel blend of two RGBA8 codes, weight of code1 in [0, 1] per texel."""
    weight = np.clip(weight, 0.0, 1.0)
    result = np.zeros(np.shape(weight), dtype=np.uint32)
    for shift in (0, 8, 16, 24):
        c0 = (code0 >> shift) & 0xFF
        c1 = (code1 >> shift) & 0xFF
        channel = np.rint(c0 + (c1 - c0) * weight).astype(np.uint32)
        result |= channel << shift
    return result


def hashed(seed, *values):
    digest = hashlib.sha256(repr((seed,) + values).encode()).digest()
    return int.from_bytes(digest[:4], "little")


def constant(code):
    def generate(level, layer, width, height):
        return np.full((height, width), code, dtype=np.uint32)
    return generate


def noise(seed):
    def generate(level, layer, width, height):
        rng = np.random.default_rng(hashed(seed, level, layer))
        return rng.integers(0, 1 << 32, size=(height, width), dtype=np.uint64).astype(np.uint32)
    return generate


def noise64(seed, finite_halves=True):
    """Random RGBA16F elements, finite halves only unless asked otherwise."""
    def generate(level, layer, width, height):
        rng = np.random.default_rng(hashed(seed, level, layer))
        halves = rng.integers(0, 1 << 16, size=(height, width, 4), dtype=np.uint64)
        if finite_halves:
            exponent = (halves >> 10) & 0x1F
            halves = np.where(exponent == 0x1F, halves & 0x83FF, halves)
        return (halves[..., 0] | halves[..., 1] << 16 | halves[..., 2] << 32 | halves[..., 3] << 48).astype(np.uint64)
    return generate


def checkerboard(cell=1, colour0=rgba(255, 255, 255), colour1=rgba(0, 0, 0)):
    def generate(level, layer, width, height):
        y, x = np.mgrid[0:height, 0:width]
        cells = ((x // cell) + (y // cell) + level + layer) & 1
        return np.where(cells == 1, np.uint32(colour1), np.uint32(colour0)).astype(np.uint32)
    return generate


def curved_line(thickness=1.5, colour=rgba(250, 40, 10), background=rgba(10, 20, 200, 128)):
    """A sine curve across the texture, edges blended by distance."""
    def generate(level, layer, width, height):
        y, x = np.mgrid[0:height, 0:width].astype(np.float64)
        u = (x + 0.5) / width
        v = (y + 0.5) / height
        curve = 0.5 + 0.3 * np.sin(2 * math.pi * (u * (1 + layer) + 0.1 * level))
        distance = np.abs(v - curve) * height
        return mix(background, colour, 1.0 - (distance - thickness / 2))
    return generate


def brick(brick_width=8, brick_height=4, mortar=rgba(200, 200, 190), seed="bricks"):
    """Running-bond bricks with a one-texel mortar line and per-brick colours."""
    def generate(level, layer, width, height):
        scale = 1 << level
        result = np.zeros((height, width), dtype=np.uint32)
        for y in range(height):
            for x in range(width):
                px, py = x * scale, y * scale
                row = py // brick_height
                shifted = px + (brick_width // 2 if row & 1 else 0)
                column = shifted // brick_width
                if py % brick_height == 0 or shifted % brick_width == 0:
                    result[y, x] = mortar
                else:
                    value = hashed(seed, row, column, layer)
                    result[y, x] = rgba(120 + (value & 63), 40 + ((value >> 8) & 31), 20 + ((value >> 16) & 31))
        return result
    return generate


FONT = {
    "C": ["01110", "10001", "10000", "10000", "10000", "10001", "01110"],
    "A": ["01110", "10001", "10001", "11111", "10001", "10001", "10001"],
    "P": ["11110", "10001", "10001", "11110", "10000", "10000", "10000"],
    "R": ["11110", "10001", "10001", "11110", "10100", "10010", "10001"],
    "I": ["01110", "00100", "00100", "00100", "00100", "00100", "01110"],
    "T": ["11111", "00100", "00100", "00100", "00100", "00100", "00100"],
    "M": ["10001", "11011", "10101", "10101", "10001", "10001", "10001"],
    "U": ["10001", "10001", "10001", "10001", "10001", "10001", "01110"],
    "0": ["01110", "10011", "10101", "10101", "11001", "10001", "01110"],
    "1": ["00100", "01100", "00100", "00100", "00100", "00100", "01110"],
    "2": ["01110", "10001", "00001", "00110", "01000", "10000", "11111"],
    " ": ["00000"] * 7,
}


def text(message="CAPRAIA TMU 012", ink=rgba(0, 0, 0), paper=rgba(255, 250, 230)):
    """Lines of 5x7 glyphs with one texel spacing, repeated down the texture."""
    def generate(level, layer, width, height):
        result = np.full((height, width), paper, dtype=np.uint32)
        scale = 1 << level
        for y in range(height):
            for x in range(width):
                px, py = x * scale, y * scale
                line_row = py % 9
                glyph_index = (px // 6 + (py // 9) * 3 + layer) % len(message)
                column = px % 6
                if line_row < 7 and column < 5 and FONT[message[glyph_index]][line_row][column] == "1":
                    result[y, x] = ink
        return result
    return generate


def box_chain(generator, width, height, levels, layer=0):
    """RGBA8 mip chain whose level 0 comes from ``generator`` and whose other levels are 2x2 box averages, rounded."""
    chain = [np.asarray(generator(0, layer, width, height), dtype=np.uint32)]
    for _ in range(1, levels):
        previous = chain[-1]
        level_height, level_width = previous.shape
        new_height, new_width = max(1, level_height // 2), max(1, level_width // 2)
        ys = np.minimum(np.arange(new_height)[:, None] * 2 + np.array([0, 1])[None, :], level_height - 1)
        xs = np.minimum(np.arange(new_width)[:, None] * 2 + np.array([0, 1])[None, :], level_width - 1)
        level = np.zeros((new_height, new_width), dtype=np.uint32)
        for shift in (0, 8, 16, 24):
            channel = ((previous >> shift) & 0xFF).astype(np.float64)
            block = channel[ys[:, :, None, None], xs[None, None, :, :]]
            mean = block.mean(axis=(1, 3))
            level |= np.rint(mean).astype(np.uint32) << shift
        chain.append(level)
    return chain


def box_mipmapped(generator, width, height, levels):
    """Generator that serves a box-filtered chain (layer 0 only), for comparisons with the float reference."""
    chain = box_chain(generator, width, height, levels)

    def generate(level, layer, level_width, level_height):
        return chain[level]
    return generate


def rgba8_float(codes):
    """RGBA8 unorm codes [h, w] as float channels [h, w, 4] in [0, 1]."""
    codes = np.asarray(codes, dtype=np.uint32)
    return np.stack([((codes >> shift) & 0xFF) / 255.0 for shift in (0, 8, 16, 24)], axis=-1)
