from fractions import Fraction

import cocotb
import numpy as np

from cases import textures
from cpt_tb import CptTb
from elements import add_element_texture, constant_element
from model import Request
from model.descriptors import FILTER_ANISOTROPIC, FILTER_BILINEAR, FILTER_POINT, FILTER_TRILINEAR
from model.formats import FORMAT_R32F
from model.fp import f32_bits
from model.probe import PROBE_GAUSSIAN
from model.texel import WRAP_CLAMP_EDGE, WRAP_MIRROR, WRAP_REPEAT
from model.texel_values import filter_single
from quads import random_quad

FLT_MAX = 0x7F7FFFFF
SMALLEST_NORMAL = 0x00800000
POSITIVE_INFINITY = 0x7F800000
NEGATIVE_INFINITY = 0xFF800000
QUIET_NAN = 0x7FC00000
FIVE = f32_bits(5.0)

# every mode: filter, probe filter, maxProbes
MODES = [(FILTER_POINT, 0, 1), (FILTER_BILINEAR, 0, 1), (FILTER_BILINEAR, PROBE_GAUSSIAN, 1), (FILTER_TRILINEAR, 0, 1),
         (FILTER_TRILINEAR, PROBE_GAUSSIAN, 1)]
MODES += [(FILTER_ANISOTROPIC, probe_filter, probes) for probe_filter in (0, PROBE_GAUSSIAN) for probes in (1, 2, 4, 8, 16)]


def result_code(lane):
    """fp32 result of an R32F lane, with a check that bits 63:32 are zero."""
    assert lane[2] == 0 and lane[3] == 0, f"R32F lane with bits 63:32 set: {lane}"
    return lane[0] | lane[1] << 16


def add_mode_samplers(tb, wrap=WRAP_REPEAT, first=0):
    # the high-quality preset takes 16 probes for 13:1 footprints
    for index, (filter_mode, probe_filter, probes) in enumerate(MODES):
        tb.add_sampler(first + index, filter=filter_mode, probe_filter=probe_filter, max_probes=probes, wrap_u=wrap,
                       wrap_v=wrap)
    return list(range(first, first + len(MODES)))


def sixteen_probe_quad(u, v, width, height, **fields):
    """Explicit derivatives (13, 0) and (0, 1) texels per pixel, which give 16 probes with maxProbes 16."""
    return Request.from_floats([u] * 4, [v] * 4, dudx=13.0 / width, dvdx=0.0, dudy=0.0, dvdy=1.0 / height, **fields)


def extremes(seed):
    """Texels across the whole exponent range, from the smallest normal to the largest finite, both signs, with subnormals."""
    def generate(level, layer, width, height):
        rng = np.random.default_rng(textures.hashed(seed, level, layer))
        exponents = rng.integers(0, 255, size=(height, width), dtype=np.uint32)
        fractions = rng.integers(0, 1 << 23, size=(height, width), dtype=np.uint32)
        signs = rng.integers(0, 2, size=(height, width), dtype=np.uint32)
        return (signs << 31) | (exponents << 23) | fractions
    return generate


def cancelling(seed):
    """2x2 blocks of one magnitude with alternating signs, large blocks beside small ones, so that weighted sums cancel
    in part or in full."""
    def generate(level, layer, width, height):
        rng = np.random.default_rng(textures.hashed(seed, level, layer))
        magnitudes = np.array([2.0 ** 100, 1.0, 3.0, 2.0 ** -100, 1.5 * 2.0 ** 60, 2.0 ** 24 + 2, 1e38], dtype=np.float32)
        blocks = rng.choice(magnitudes, size=((height + 1) // 2, (width + 1) // 2))
        values = np.repeat(np.repeat(blocks, 2, axis=0), 2, axis=1)[:height, :width]
        y, x = np.mgrid[0:height, 0:width]
        signs = np.where(((x + y) & 1) == 1, np.float32(-1.0), np.float32(1.0))
        values = values * signs
        # now and then a texel that is one unit in the last place away from its opposite
        nudged = rng.random((height, width)) < 0.2
        codes = values.astype(np.float32).view(np.uint32)
        return np.where(nudged, codes + np.uint32(1), codes).astype(np.uint32)
    return generate


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_r32f_every_filter_mode(dut):
    """Random R32F textures in point, bilinear, trilinear and anisotropic filtering with 1 to 16 probes and both probe
    filters: texels of spread exponents, of the whole exponent range with subnormals, and with special codes."""
    tb = CptTb(dut, "r32f_every_filter_mode", latency=60)
    await tb.start()
    tb.driver.gap_probability = 0.2
    tb.monitor.ready_probability = 0.8
    sizes = ((16, 16), (12, 10), (32, 8))
    generators = (textures.r32f_noise("r32f_every_mode_spread"), extremes("r32f_every_mode_extremes"),
                  textures.r32f_noise("r32f_every_mode_specials", specials=0.1))
    for tex, ((width, height), generator) in enumerate(zip(sizes, generators)):
        add_element_texture(tb, tex, width, height, generator, FORMAT_R32F)
    samplers = add_mode_samplers(tb) + add_mode_samplers(tb, wrap=WRAP_MIRROR, first=len(MODES))
    for _ in range(400):
        tex = tb.rng.randrange(len(sizes))
        width, height = sizes[tex]
        tb.send(random_quad(tb.rng, width, height, tex=tex, smp=tb.rng.choice(samplers), levels=max(width, height).bit_length()))
    for smp in samplers[:len(MODES)]:
        for tex, (width, height) in enumerate(sizes):
            tb.send(sixteen_probe_quad(0.4, 0.6, width, height, tex=tex, smp=smp))
    await tb.finish()
    probes = {done.trace.probe_cycles for done in tb.scoreboard.completed if done.trace is not None and done.trace.lanes}
    assert {1, 2, 4, 8, 16} <= probes, f"probe counts reached: {sorted(probes)}"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_r32f_cancelling_sums(dut):
    """Opposite texels of equal and of nearby magnitude, large beside small, so that sums cancel to zero or to a few units."""
    tb = CptTb(dut, "r32f_cancelling_sums", latency=60)
    await tb.start()
    width = height = 16
    add_element_texture(tb, 0, width, height, cancelling("r32f_cancelling"), FORMAT_R32F)
    samplers = add_mode_samplers(tb, wrap=WRAP_CLAMP_EDGE)
    for _ in range(250):
        tb.send(random_quad(tb.rng, width, height, smp=tb.rng.choice(samplers), levels=5, scale_log2=(-3.0, 2.0)))
    # at the centre of a 2x2 block the bilinear and Gaussian weights are equal
    for block_y in range(height // 2):
        for block_x in range(width // 2):
            u, v = (2 * block_x + 1) / width, (2 * block_y + 1) / height
            for smp in samplers[1:5]:
                tb.send(Request.from_floats([u] * 4, [v] * 4, smp=smp, lod=0.0, lod_explicit=True))
    await tb.finish()
    codes = [result_code(lane) for done in tb.scoreboard.completed for lane in done.response.lanes]
    assert codes.count(0) > 100, "too few sums cancelled to zero"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_r32f_zero_weight_extreme_d3(dut):
    """A buffer cleared to FLT_MAX (and to -FLT_MAX, +inf and NaN) beside a texel of 5.0, sampled at that texel's
    centre and trilinearly at whole LODs: texels of zero weight take no part, so every lane returns exactly 5.0."""
    tb = CptTb(dut, "r32f_zero_weight_extreme_d3", latency=40)
    await tb.start()
    width = height = 16
    levels = 5
    # one 5.0 texel in every level
    spots = {level: (max(0, 5 >> level), max(0, 9 >> level)) for level in range(levels)}
    clears = (FLT_MAX, FLT_MAX | 0x80000000, POSITIVE_INFINITY, QUIET_NAN)
    for tex, clear in enumerate(clears):
        def generate(level, layer, level_width, level_height, clear=clear):
            codes = np.full((level_height, level_width), clear, dtype=np.uint32)
            x, y = spots[level]
            codes[y, x] = FIVE
            return codes
        add_element_texture(tb, tex, width, height, generate, FORMAT_R32F, levels=levels)
    # bilinear probe filter only, because every Gaussian axis weight is at least 31
    centre_modes = [(FILTER_POINT, 1), (FILTER_BILINEAR, 1), (FILTER_TRILINEAR, 1), (FILTER_ANISOTROPIC, 1), (FILTER_ANISOTROPIC, 16)]
    for smp, (filter_mode, probes) in enumerate(centre_modes):
        tb.add_sampler(smp, filter=filter_mode, max_probes=probes, wrap_u=WRAP_CLAMP_EDGE, wrap_v=WRAP_CLAMP_EDGE)
    sent = []
    for tex in range(len(clears)):
        for level in range(levels):
            level_width, level_height = max(1, width >> level), max(1, height >> level)
            x, y = spots[level]
            u, v = (x + 0.5) / level_width, (y + 0.5) / level_height
            for smp in range(len(centre_modes)):
                # zero derivatives, so an anisotropic lane takes one probe whatever its maxProbes
                request = Request.from_floats([u] * 4, [v] * 4, tex=tex, smp=smp, lod=float(level), lod_explicit=True)
                sent.append(tb.send(request))
    await tb.finish()
    wrong = []
    for done in tb.scoreboard.completed:
        codes = [result_code(lane) for lane in done.response.lanes]
        if done.response.error or codes != [FIVE] * 4:
            wrong.append(f"tex {done.request.tex} smp {done.request.smp} lod {done.request.lod:#06x}: {[hex(c) for c in codes]}")
    assert len(tb.scoreboard.completed) == len(sent)
    assert not wrong, f"{len(wrong)} lanes did not return 5.0, first: {wrong[0]}"


SPECIAL_CONSTANTS = (
    ("+inf", POSITIVE_INFINITY, POSITIVE_INFINITY),
    ("-inf", NEGATIVE_INFINITY, NEGATIVE_INFINITY),
    ("quiet NaN", QUIET_NAN, QUIET_NAN),
    ("NaN with a payload", 0xFFC12345, QUIET_NAN),
    ("signalling NaN", 0x7F800001, QUIET_NAN),
    ("-0.0", 0x80000000, 0x80000000),
    ("negative subnormal", 0x807FFFFF, 0x80000000),
    ("+0.0", 0x00000000, 0x00000000),
    ("largest finite", FLT_MAX, FLT_MAX),
    ("negative largest finite", FLT_MAX | 0x80000000, FLT_MAX | 0x80000000),
    ("smallest normal", SMALLEST_NORMAL, SMALLEST_NORMAL),
    ("negative smallest normal", SMALLEST_NORMAL | 0x80000000, SMALLEST_NORMAL | 0x80000000),
    ("subnormal", 0x00000001, 0x00000000),
)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_r32f_constant_specials_d4(dut):
    """Constant R32F textures of +inf, -inf, NaN, -0.0, the largest finite and the smallest normal value, in every
    filter mode and both probe filters, at 1 and at 16 probes."""
    tb = CptTb(dut, "r32f_constant_specials_d4", latency=40)
    await tb.start()
    tb.driver.gap_probability = 0.1
    sizes = ((16, 16), (13, 7))
    textures_of = {}
    tex = 0
    for name, code, expected in SPECIAL_CONSTANTS:
        for width, height in sizes:
            add_element_texture(tb, tex, width, height, constant_element(FORMAT_R32F, code), FORMAT_R32F)
            textures_of[tex] = (name, expected, width, height)
            tex += 1
    samplers = add_mode_samplers(tb)
    for index in textures_of:
        _, _, width, height = textures_of[index]
        for smp in samplers:
            tb.send(Request.from_floats([0.3] * 4, [0.55] * 4, tex=index, smp=smp))
            tb.send(sixteen_probe_quad(0.45, 0.35, width, height, tex=index, smp=smp))
            tb.send(random_quad(tb.rng, width, height, tex=index, smp=smp, levels=max(width, height).bit_length()))
    await tb.finish()
    wrong = []
    sixteen = 0
    for done in tb.scoreboard.completed:
        name, expected, _, _ = textures_of[done.request.tex]
        sixteen += done.trace.probe_cycles == 16
        codes = [result_code(lane) for lane in done.response.lanes]
        if done.response.error or codes != [expected] * 4:
            wrong.append(f"{name} smp {done.request.smp}: {[hex(c) for c in codes]}, expected {expected:#010x}")
    assert sixteen >= len(textures_of) * 2, f"only {sixteen} quads took 16 probes"
    assert not wrong, f"{len(wrong)} constant quads did not return the constant, first: {wrong[0]}"


def exact_rounding(terms):
    """fp32 code of the exact weighted sum rounded once to 24 bits (stimulus selection only, never an expected value)."""
    total = Fraction(0)
    for weight, bits in terms:
        biased = (bits >> 23) & 0xFF
        if biased:
            value = Fraction((1 << 23) | (bits & 0x7FFFFF)) * Fraction(2) ** (biased - 150)
            total += weight * (-value if bits >> 31 else value)
    assert Fraction(float(total)) == total, "the sum does not fit a double"
    return f32_bits(float(np.float32(float(total))))


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_r32f_sticky_after_cancellation(dut):
    """Two opposite texels cancel, a third 2**-30 of their size survives in the low bits of the window and a fourth,
    far smaller, is truncated into the sticky bit: equal bilinear weights at the centre of a 2x2 texture, in every mode
    that reads those weights. The cases are picked so that the window's result differs from the exact sum rounded once."""
    tb = CptTb(dut, "r32f_sticky_after_cancellation", latency=40)
    await tb.start()
    cases = []
    for big in (127, 200, 254, 70):
        for survivor in ((1 << 23) + 1, (1 << 23) + 2, (1 << 23) + 3, (1 << 24) - 1):
            for tiny_sign in (0, 1):
                a = (0 << 31) | (big << 23)
                b = (1 << 31) | (big << 23)
                c = ((big - 30) << 23) | (survivor - (1 << 23))
                d = (tiny_sign << 31) | ((big - 61) << 23)
                cases.append(((a, b), (c, d)))
    modes = [(FILTER_BILINEAR, 0), (FILTER_BILINEAR, PROBE_GAUSSIAN), (FILTER_TRILINEAR, 0), (FILTER_ANISOTROPIC, 0),
             (FILTER_ANISOTROPIC, PROBE_GAUSSIAN)]
    for smp, (filter_mode, probe_filter) in enumerate(modes):
        tb.add_sampler(smp, filter=filter_mode, probe_filter=probe_filter, max_probes=16, wrap_u=WRAP_CLAMP_EDGE,
                       wrap_v=WRAP_CLAMP_EDGE)
    differing = 0
    for tex, rows in enumerate(cases):
        codes = np.array(rows, dtype=np.uint32)
        add_element_texture(tb, tex, 2, 2, lambda level, layer, width, height, codes=codes: codes, FORMAT_R32F, levels=1)
        quarter = Fraction(1, 4)
        differing += exact_rounding([(quarter, bits) for row in rows for bits in row]) != result_of(tb, rows)
        for smp in range(len(modes)):
            # the centre of the texture, zero derivatives, so one probe with four equal weights
            tb.send(Request.from_floats([0.5] * 4, [0.5] * 4, tex=tex, smp=smp, lod=0.0, lod_explicit=True))
    await tb.finish()
    tb.log.info("%d of %d textures give a window result other than the exact sum rounded once", differing, len(cases))
    assert differing >= len(cases) // 2, "too few cases tell the window from an exact sum"


def result_of(tb, rows):
    """The model's result for the four equal weights of one texture."""
    return filter_single([[(1 << 30, bits) for row in rows for bits in row]])


SPECIAL_TEXELS = (
    ("+inf", (POSITIVE_INFINITY,)),
    ("-inf", (NEGATIVE_INFINITY,)),
    ("quiet NaN", (QUIET_NAN,)),
    ("NaN with a payload", (0xFFC12345,)),
    ("signalling NaN", (0x7F800001,)),
    ("+inf beside -inf", (POSITIVE_INFINITY, NEGATIVE_INFINITY)),
)


def special_spot(level):
    return 5 >> level, 9 >> level


def with_specials(seed, codes):
    """Finite texels of spread exponents, with the special codes placed from the spot of each level to the right."""
    background = textures.r32f_noise(seed, low=-1e30, high=1e30)

    def generate(level, layer, width, height):
        values = background(level, layer, width, height)
        x, y = special_spot(level)
        for offset, code in enumerate(codes):
            if x + offset < width:
                values[y, x + offset] = code
        return values
    return generate


def is_special(code):
    return (code >> 23) & 0xFF == 0xFF


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_r32f_infinite_and_nan_texels(dut):
    """Infinite and NaN texels amid large finite ones, in every filter mode: each quad has a lane on the special
    texel, a lane on the centre of its neighbour (where point and bilinear give the special a zero weight), a lane
    halfway between them and a lane away from them, at whole LODs with zero derivatives, then 16-probe footprints
    through the special texel and random quads."""
    tb = CptTb(dut, "r32f_infinite_and_nan_texels", latency=40)
    await tb.start()
    tb.driver.gap_probability = 0.1
    width = height = 16
    levels = 5
    for tex, (name, codes) in enumerate(SPECIAL_TEXELS):
        add_element_texture(tb, tex, width, height, with_specials(f"r32f_specials_{tex}", codes), FORMAT_R32F,
                            levels=levels)
    samplers = add_mode_samplers(tb, wrap=WRAP_CLAMP_EDGE) + add_mode_samplers(tb, wrap=WRAP_MIRROR, first=len(MODES))

    beside = set()
    for tex in range(len(SPECIAL_TEXELS)):
        for level in (0, 1, 3):
            level_width, level_height = max(1, width >> level), max(1, height >> level)
            x, y = special_spot(level)
            nx, ny = (x - 1, y) if x > 0 else (x, y - 1)
            us = [(x + 0.5) / level_width, (nx + 0.5) / level_width, (x + nx + 1) / (2 * level_width), 0.9]
            vs = [(y + 0.5) / level_height, (ny + 0.5) / level_height, (y + ny + 1) / (2 * level_height), 0.1]
            for smp in samplers[:len(MODES)]:
                request = Request.from_floats(us, vs, tex=tex, smp=smp, lod=float(level), lod_explicit=True,
                                              dudx=0.0, dvdx=0.0, dudy=0.0, dvdy=0.0)
                beside.add(id(tb.send(request)))
        x, y = special_spot(0)
        for smp in samplers[:len(MODES)]:
            tb.send(sixteen_probe_quad((x + 0.5) / width, (y + 0.5) / height, width, height, tex=tex, smp=smp))
    for _ in range(150):
        tb.send(random_quad(tb.rng, width, height, tex=tb.rng.randrange(len(SPECIAL_TEXELS)),
                            smp=tb.rng.choice(samplers), levels=levels))
    await tb.finish()

    positive = negative = nan = finite_beside = 0
    for done in tb.scoreboard.completed:
        codes = [result_code(lane) for lane in done.response.lanes]
        positive += codes.count(POSITIVE_INFINITY)
        negative += codes.count(NEGATIVE_INFINITY)
        nan += sum(is_special(code) and code & 0x7FFFFF != 0 for code in codes)
        if id(done.request) in beside and not is_special(codes[1]):
            finite_beside += 1
    tb.log.info("lanes: %d +inf, %d -inf, %d NaN; %d finite lanes beside a special texel", positive, negative, nan,
                finite_beside)
    assert min(positive, negative, nan) >= 20, "too few lanes returned each special value"
    assert finite_beside >= 40, "too few lanes beside a special texel gave it a zero weight"
