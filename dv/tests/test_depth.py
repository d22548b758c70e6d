import cocotb
import numpy as np

from cases import textures
from cpt_tb import CptTb
from elements import add_element_texture, element_colour
from model import Request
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
    is_block_compressed,
)
from model.fp import f16_value, f32_bits, f32_value
from model.texel import WRAP_CLAMP_BORDER, WRAP_CLAMP_EDGE, WRAP_MIRROR, WRAP_REPEAT
from model.texel_values import COMPARE_NAMES
from quads import quad, random_quad

# depth values with ties, signed zeros, infinities and a NaN, picked per texel
DEPTHS = (0.0, -0.0, 0.25, 0.5, 0.5, 0.75, 1.0, 1.0, float("inf"), float("-inf"), 1e-30, -0.125)
NAN = 0x7FC00000


def depth_texture(seed, nan_share=0.05):
    def generate(level, layer, width, height):
        rng = np.random.default_rng(textures.hashed(seed, level, layer))
        picks = rng.integers(0, len(DEPTHS), size=(height, width))
        codes = np.array([f32_bits(DEPTHS[p]) for p in picks.flat], dtype=np.uint32).reshape(height, width)
        return np.where(rng.random((height, width)) < nan_share, np.uint32(NAN), codes)
    return generate


def unorm_levels(seed):
    def generate(level, layer, width, height):
        rng = np.random.default_rng(textures.hashed(seed, level, layer))
        red = rng.choice(np.array([0, 64, 128, 255], dtype=np.uint32), size=(height, width))
        return red | np.uint32(0xFF000000)
    return generate


def half_levels(seed):
    def generate(level, layer, width, height):
        rng = np.random.default_rng(textures.hashed(seed, level, layer))
        red = rng.choice(np.array([0x0000, 0x8000, 0x3800, 0x3C00, 0x7C00, 0x7E00, 0x3555], dtype=np.uint64), size=(height, width))
        return red | np.uint64(0x3C00 << 48)
    return generate


def packed_levels(seed, codes, mask):
    """Red codes from a short list, so that neighbouring texels tie, with random bits in the other channels."""
    def generate(level, layer, width, height):
        rng = np.random.default_rng(textures.hashed(seed, level, layer))
        red = rng.choice(np.array(codes, dtype=np.uint32), size=(height, width))
        other = rng.integers(0, 1 << 32, size=(height, width), dtype=np.uint64).astype(np.uint32)
        return red | (other & np.uint32(~mask & 0xFFFFFFFF))
    return generate


def block_levels(seed):
    def generate(level, layer, width, height):
        rng = np.random.default_rng(textures.hashed(seed, level, layer))
        codes = np.empty(((height + 3) // 4, (width + 3) // 4), dtype=object)
        for index in np.ndindex(codes.shape):
            a0, a1 = (200, 17) if rng.random() < 0.5 else (17, 200)
            codes[index] = textures.bc4_block(a0, a1, [int(s) for s in rng.integers(0, 8, 16)])
        return codes
    return generate


def reference_candidates(fmt, generator):
    """Red values of the level 0 texels (stimulus only) with their fp32 neighbours and special references."""
    codes = generator(0, 0, 8, 8)
    values = set()
    for ey, ex in np.ndindex(np.shape(codes)):
        for y in range(4 if is_block_compressed(fmt) else 1):
            for x in range(4 if is_block_compressed(fmt) else 1):
                red = element_colour(fmt, codes[ey][ex], x, y)[0]
                values.add(red if fmt == FORMAT_R32F else f32_bits(f16_value(red)))
    candidates = set()
    for bits in values:
        if (bits & 0x7F800000) == 0x7F800000:
            candidates.add(bits)
            continue
        candidates.update({bits, bits + 1 if bits & 0x7FFFFFFF else 1, bits - 1 if bits & 0x7FFFFFFF else 0x80000001})
    candidates.update({0, 0x80000000, NAN, 0xFFC00001, 0x7F800000, 0xFF800000, 0x00000001, f32_bits(0.3)})
    return sorted(candidates)


def texel_centre(x, y, width, height):
    return (x + 0.5) / width, (y + 0.5) / height


TEXTURES = ((FORMAT_R32F, depth_texture("depth_r32f")), (FORMAT_RGBA8_UNORM, unorm_levels("depth_unorm")),
            (FORMAT_RGBA16F, half_levels("depth_half")), (FORMAT_BC4, block_levels("depth_bc4")),
            (FORMAT_RGBA8_SNORM, textures.noise("depth_snorm")), (FORMAT_RGBA8_SRGB, textures.noise("depth_srgb")),
            (FORMAT_BC1, textures.block_noise("bc1", "depth_bc1")),
            (FORMAT_RGB10A2, packed_levels("depth_rgb10a2", (0, 341, 512, 1023), 0x3FF)),
            (FORMAT_RG16, packed_levels("depth_rg16", (0, 0x4000, 0x8000, 0xFFFF), 0xFFFF)),
            (FORMAT_BC3, textures.block_noise("bc3", "depth_bc3")),
            (FORMAT_BC5, textures.block_noise("bc5", "depth_bc5")))


def place_textures(tb, width=8, height=8):
    candidates = {}
    for tex, (fmt, generator) in enumerate(TEXTURES):
        add_element_texture(tb, tex, width, height, generator, fmt, levels=4)
        candidates[tex] = reference_candidates(fmt, generator)
    return candidates


def add_compare_samplers(tb, filter_mode, wrap=WRAP_CLAMP_EDGE, first=0, border=(0, 0, 0, 0)):
    for function in range(8):
        tb.add_sampler(first + function, filter=filter_mode, wrap_u=wrap, wrap_v=wrap, compare=True, compare_function=function,
                       border=border, max_probes=8)
    return list(range(first, first + 8))


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_depth_every_function_point(dut):
    """Every compare function at texel centres, with references equal to, just below and just above each texel value."""
    tb = CptTb(dut, "depth_every_function_point", latency=40)
    await tb.start()
    tb.monitor.ready_probability = 0.8
    candidates = place_textures(tb)
    samplers = add_compare_samplers(tb, FILTER_POINT)
    for tex in range(len(TEXTURES)):
        for smp in samplers:
            for _ in range(12):
                x, y = tb.rng.randrange(8), tb.rng.randrange(8)
                refs = [f32_value(tb.rng.choice(candidates[tex])) for _ in range(4)]
                u, v = texel_centre(x, y, 8, 8)
                tb.send(Request.from_floats([u] * 4, [v] * 4, tex=tex, smp=smp, ref=refs, lod=0.0, lod_explicit=True))
    await tb.finish()
    for tex, (fmt, _) in enumerate(TEXTURES):
        seen = {done.response.lanes[0] for done in tb.scoreboard.completed if done.request.tex == tex}
        passed, failed = ((0, 0x3F80, 0, 0), (0, 0, 0, 0)) if fmt == FORMAT_R32F else ((0x3C00,) * 4, (0, 0, 0, 0x3C00))
        assert passed in seen and failed in seen, f"format {fmt}: compares did not both pass and fail"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_depth_fractional_visibility(dut):
    """Bilinear, trilinear and anisotropic compares across texel edges return the weighted share of passing texels."""
    tb = CptTb(dut, "depth_fractional_visibility", latency=60)
    await tb.start()
    tb.driver.gap_probability = 0.2
    tb.monitor.ready_probability = 0.7
    tb.axi.reorder = True
    candidates = place_textures(tb)
    samplers = []
    for index, filter_mode in enumerate((FILTER_BILINEAR, FILTER_TRILINEAR, FILTER_ANISOTROPIC)):
        samplers += add_compare_samplers(tb, filter_mode, wrap=(WRAP_REPEAT, WRAP_MIRROR, WRAP_CLAMP_EDGE)[index], first=8 * index)
    for _ in range(450):
        tex = tb.rng.randrange(len(TEXTURES))
        request = random_quad(tb.rng, 8, 8, tex=tex, smp=tb.rng.choice(samplers), levels=4, scale_log2=(-2.0, 3.0))
        request.ref = tuple(tb.rng.choice(candidates[tex]) for _ in range(4))
        tb.send(request)
    # texel edges: a quarter, half and three quarters of the way between centres
    for fraction in (0.25, 0.5, 0.75):
        for smp in samplers[:16]:
            u, v = texel_centre(3 + fraction, 4, 8, 8)
            tb.send(quad(u, v, (1.0 / 8, 0.0), (0.0, 1.0 / 8), tex=0, smp=smp, ref=0.5))
    await tb.finish()
    fractional = sum(1 for done in tb.scoreboard.completed if not done.response.error
                     for lane in done.response.lanes if lane[0] not in (0, 0x3C00, 0x7E00) and done.request.tex != 0)
    tb.log.info("%d lanes with fractional visibility", fractional)
    assert fractional > 100, "too few lanes were partly visible"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_depth_border(dut):
    """Compares with border texels: the border R channel converted per format is compared with the reference."""
    tb = CptTb(dut, "depth_border", latency=40)
    await tb.start()
    tb.monitor.ready_probability = 0.8
    candidates = place_textures(tb)
    borders = (0.5, 1.5, -0.0, float("nan"), 0.25, float("inf"))
    first = 0
    for border in borders:
        for filter_mode in (FILTER_POINT, FILTER_BILINEAR):
            add_compare_samplers(tb, filter_mode, wrap=WRAP_CLAMP_BORDER, first=first, border=(f32_bits(border), 0, 0, 0))
            first += 8
    for smp in range(first):
        for tex in range(len(TEXTURES)):
            refs = [f32_value(tb.rng.choice(candidates[tex])) for _ in range(3)] + [0.5]
            # lane 0 on the edge, half border, the others outside or in a corner
            us = [0.0, -0.5, 1.0 - 1.0 / 16, 1.25]
            vs = [0.5, 0.5, 1.0, -0.01]
            tb.send(Request.from_floats(us, vs, tex=tex, smp=smp, ref=refs, lod=0.0, lod_explicit=True))
    await tb.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_depth_compare_names(dut):
    """Each function on one texel pair, reported by name, so a failure names the function."""
    tb = CptTb(dut, "depth_compare_names", latency=40)
    await tb.start()
    values = np.array([[f32_bits(0.5), f32_bits(0.25)]], dtype=np.uint32)
    add_element_texture(tb, 0, 2, 1, lambda level, layer, width, height: values[:height, :width], FORMAT_R32F, levels=1)
    add_compare_samplers(tb, FILTER_BILINEAR)
    for function in range(8):
        # a quarter of the weight on the 0.25 texel
        tb.send(Request.from_floats([0.375] * 4, [0.5] * 4, smp=function, ref=[0.25, 0.5, 0.3, -0.0]))
    await tb.finish()
    for done in tb.scoreboard.completed:
        lanes = [lane[0] | lane[1] << 16 for lane in done.response.lanes]
        tb.log.info("%s: %s", COMPARE_NAMES[done.request.smp], " ".join(f"{f32_value(bits):g}" for bits in lanes))
