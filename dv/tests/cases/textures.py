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


def rgba8_float(codes):
    """RGBA8 unorm codes [h, w] as float channels [h, w, 4] in [0, 1]."""
    codes = np.asarray(codes, dtype=np.uint32)
    return np.stack([((codes >> shift) & 0xFF) / 255.0 for shift in (0, 8, 16, 24)], axis=-1)


# block encoders, endpoints and indices chosen directly

def bc1_block(c0, c1, indices):
    """BC1 colour block: RGB565 endpoints and 16 two-bit indices, texel (x, y) at 4y + x."""
    packed = sum((index & 3) << (2 * i) for i, index in enumerate(indices))
    return (c0 & 0xFFFF) | (c1 & 0xFFFF) << 16 | packed << 32


def bc4_block(r0, r1, indices):
    """BC4 channel block: 8-bit endpoints and 16 three-bit indices."""
    packed = sum((index & 7) << (3 * i) for i, index in enumerate(indices))
    return (r0 & 0xFF) | (r1 & 0xFF) << 8 | packed << 16


def bc3_block(alpha, colour):
    """BC3 block from a BC4-coded alpha block and a BC1 colour block (always four-colour)."""
    return alpha | colour << 64


def bc5_block(red, green):
    return red | green << 64


def rgb565(r, g, b):
    return (r & 0x1F) << 11 | (g & 0x3F) << 5 | (b & 0x1F)


def random_colour_block(rng, mode):
    """BC1 block in four-colour mode (c0 > c1), three-colour mode (c0 < c1) or with equal endpoints."""
    c0, c1 = int(rng.integers(0, 1 << 16)), int(rng.integers(0, 1 << 16))
    if mode == "equal":
        c1 = c0
    elif (mode == "four") != (c0 > c1):
        c0, c1 = c1, c0
    if c0 == c1 and mode == "four":
        c0, c1 = (c0 | 1), (c0 & ~1)
    return bc1_block(c0, c1, [int(i) for i in rng.integers(0, 4, 16)])


def random_channel_block(rng, mode):
    """BC4 block in eight-value mode (r0 > r1), six-value mode (r0 <= r1) or with extreme endpoints."""
    r0, r1 = int(rng.integers(0, 256)), int(rng.integers(0, 256))
    if mode == "extreme":
        r0, r1 = rng.choice([(0, 255), (255, 0), (0, 0), (255, 255), (1, 0), (0, 1)])
    elif (mode == "eight") != (r0 > r1):
        r0, r1 = r1, r0
    if r0 == r1 and mode == "eight":
        if r0 < 255:
            r0 += 1
        else:
            r1 -= 1
    return bc4_block(int(r0), int(r1), [int(i) for i in rng.integers(0, 8, 16)])


COLOUR_MODES = ("four", "three", "four", "three", "equal")
CHANNEL_MODES = ("eight", "six", "eight", "six", "extreme")


def block_noise(fmt_name, seed):
    """Random blocks of one BC format with every palette mode, as element codes [ceil(h/4), ceil(w/4)] (Python ints)."""
    def generate(level, layer, width, height):
        rng = np.random.default_rng(hashed(seed, level, layer))
        rows, columns = (height + 3) // 4, (width + 3) // 4
        codes = np.zeros((rows, columns), dtype=object)
        for y in range(rows):
            for x in range(columns):
                colour_mode = COLOUR_MODES[int(rng.integers(0, len(COLOUR_MODES)))]
                channel_modes = [CHANNEL_MODES[int(rng.integers(0, len(CHANNEL_MODES)))] for _ in range(2)]
                if fmt_name == "bc1":
                    codes[y, x] = random_colour_block(rng, colour_mode)
                elif fmt_name == "bc3":
                    codes[y, x] = bc3_block(random_channel_block(rng, channel_modes[0]), random_colour_block(rng, colour_mode))
                elif fmt_name == "bc4":
                    codes[y, x] = random_channel_block(rng, channel_modes[0])
                else:
                    codes[y, x] = bc5_block(random_channel_block(rng, channel_modes[0]), random_channel_block(rng, channel_modes[1]))
        return codes
    return generate


def block_constant(code):
    """Every block the same, as element codes (Python ints)."""
    def generate(level, layer, width, height):
        codes = np.empty(((height + 3) // 4, (width + 3) // 4), dtype=object)
        codes.fill(code)
        return codes
    return generate


R32F_SPECIALS = (0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC12345, 0x00000001, 0x807FFFFF,
                 0x00800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000, 0x33800000)


def r32f_noise(seed, low=-4.0, high=4.0, specials=0.0):
    """Random fp32 texels, uniform in [low, high) with a share of special codes (NaN, infinities, subnormals, extremes)."""
    def generate(level, layer, width, height):
        rng = np.random.default_rng(hashed(seed, level, layer))
        values = rng.uniform(low, high, size=(height, width)).astype(np.float32).view(np.uint32)
        # a spread of exponents so that the sum is rounded in every binade
        scale = rng.integers(-20, 21, size=(height, width))
        values = (np.ldexp(values.view(np.float32).astype(np.float64), scale)).astype(np.float32).view(np.uint32)
        if specials:
            chosen = rng.random((height, width)) < specials
            picks = rng.choice(np.array(R32F_SPECIALS, dtype=np.uint32), size=(height, width))
            values = np.where(chosen, picks, values)
        return values.astype(np.uint32)
    return generate
