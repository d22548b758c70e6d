import cocotb

from cases import textures
from cpt_tb import CptTb
from model import Request
from model.cache import footprints
from model.descriptors import FILTER_ANISOTROPIC, FILTER_BILINEAR, FILTER_POINT, FILTER_TRILINEAR
from model.formats import (
    FORMAT_RG16,
    FORMAT_RGB10A2,
    FORMAT_RGBA16F,
    FORMAT_RGBA8_SNORM,
    FORMAT_RGBA8_SRGB,
    FORMAT_RGBA8_UNORM,
)
from model.texel import WRAP_CLAMP_BORDER, WRAP_CLAMP_EDGE, WRAP_MIRROR, WRAP_REPEAT
from quads import point_quad, quad, random_quad

FILTERS = (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR, FILTER_ANISOTROPIC)


def add_sampler_set(tb, first=0, **fields):
    """Samplers first.. covering every filter and a spread of wrap pairs."""
    index = first
    placed = []
    for filter_mode in FILTERS:
        for wrap_u, wrap_v in ((WRAP_REPEAT, WRAP_REPEAT), (WRAP_MIRROR, WRAP_CLAMP_EDGE), (WRAP_CLAMP_EDGE, WRAP_MIRROR), (WRAP_CLAMP_BORDER, WRAP_REPEAT)):
            tb.add_sampler(index, filter=filter_mode, wrap_u=wrap_u, wrap_v=wrap_v, **fields)
            placed.append(index)
            index += 1
    return placed


async def random_traffic(tb, texture_index, width, height, count, samplers, layers=1, levels=8, **options):
    for _ in range(count):
        tb.send(random_quad(tb.rng, width, height, tex=texture_index, smp=tb.rng.choice(samplers), layers=layers,
                            levels=levels, **options))
    await tb.finish()


def stress(tb):
    tb.driver.gap_probability = 0.3
    tb.monitor.ready_probability = 0.7
    tb.axi.reorder = True
    tb.axi.jitter = 40


async def pattern_test(dut, name, width, height, generator, count=160):
    tb = CptTb(dut, name, latency=60)
    await tb.start()
    stress(tb)
    tb.add_texture(3, width, height, generator)
    samplers = add_sampler_set(tb, first=8)
    await random_traffic(tb, 3, width, height, count, samplers, levels=max(width, height).bit_length())


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_checkerboard_random(dut):
    await pattern_test(dut, "checkerboard_random_a", 16, 16, textures.checkerboard(cell=1))


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_curved_line_random(dut):
    await pattern_test(dut, "curved_line_random_a", 32, 24, textures.curved_line())


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_brick_random(dut):
    await pattern_test(dut, "bricks_random_a", 64, 32, textures.brick())


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_text_random(dut):
    await pattern_test(dut, "text_random_a", 48, 40, textures.text())


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_noise_odd_size_random(dut):
    await pattern_test(dut, "noise_odd_size_random_a", 20, 13, textures.noise("noise_odd_size"))


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_magnification_below_one_texel(dut):
    tb = CptTb(dut, "magnification_below_one_texel", latency=60)
    await tb.start()
    stress(tb)
    tb.add_texture(0, 16, 8, textures.curved_line(thickness=2.0))
    samplers = add_sampler_set(tb, first=0)
    await random_traffic(tb, 0, 16, 8, 120, samplers, scale_log2=(-7.0, -0.5), explicit_probability=0.3, lod_mode="none")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_mirror_checkerboard_corner(dut):
    tb = CptTb(dut, "mirror_checkerboard_corner", latency=60)
    await tb.start()
    tb.add_texture(0, 2, 2, textures.checkerboard(cell=1, colour0=textures.rgba(255, 0, 0), colour1=textures.rgba(0, 0, 255)), levels=2)
    for index, filter_mode in enumerate(FILTERS):
        tb.add_sampler(index, filter=filter_mode, wrap_u=WRAP_MIRROR, wrap_v=WRAP_MIRROR)
    small = 1.0 / 64
    corners = [(x, y) for x in (-1.0, 0.0, 1.0, 2.0) for y in (-1.0, 0.0, 1.0, 2.0)]
    for smp in range(4):
        for cx, cy in corners:
            for offset in ((0.0, 0.0), (small, small), (-small, small), (small, -small), (-small, -small)):
                tb.send(quad(cx + offset[0], cy + offset[1], (small, 0.0), (0.0, small), smp=smp))
                tb.send(point_quad(cx + offset[0], cy + offset[1], smp=smp))
    await tb.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_wrap_seams_non_tile_multiple(dut):
    tb = CptTb(dut, "wrap_seams_non_tile_multiple", latency=60)
    await tb.start()
    tb.add_texture(0, 10, 10, textures.noise("seam_ten"), levels=4)
    tb.add_texture(1, 12, 6, textures.noise("seam_twelve"), levels=4)
    tb.add_texture(2, 12, 12, textures.noise("seam_twelve_square"), levels=4)
    index = 0
    for filter_mode in (FILTER_BILINEAR, FILTER_TRILINEAR):
        for wrap in (WRAP_REPEAT, WRAP_MIRROR):
            tb.add_sampler(index, filter=filter_mode, wrap_u=wrap, wrap_v=wrap)
            index += 1
    for tex, (width, height) in enumerate(((10, 10), (12, 6), (12, 12))):
        for smp in range(index):
            for _ in range(24):
                seam_u = tb.rng.choice([0.0, 1.0, -1.0, 2.0]) + tb.rng.uniform(-0.6, 0.6) / width
                seam_v = tb.rng.choice([0.0, 1.0, tb.rng.uniform(0, 1)]) + tb.rng.uniform(-0.6, 0.6) / height
                step = tb.rng.choice([0.25, 1.0, 1.6])
                tb.send(quad(seam_u, seam_v, (step / width, 0.0), (0.0, step / height), tex=tex, smp=smp))
    await tb.finish()
    corner_placed = sum(1 for done in tb.scoreboard.completed if any(f.corner_placed for f in footprints(done.trace)))
    tb.log.info("%d of %d seam quads corner-placed in the model", corner_placed, len(tb.scoreboard.completed))
    assert corner_placed > 0, "no seam quad was corner-placed, the case does not reach its target"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_lod_controls(dut):
    tb = CptTb(dut, "lod_controls", latency=60)
    await tb.start()
    stress(tb)
    tb.add_texture(0, 64, 64, textures.brick(seed="lod_controls"))
    index = 0
    placed = []
    for filter_mode in (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR):
        for bias, low, high in ((0, 0, 0xFFF), (-384, 0, 0xFFF), (200, 0, 0xFFF), (0, 300, 0xFFF), (0, 0, 400), (-8192 // 2, 256, 300), (4095, 0, 0xFFF)):
            tb.add_sampler(index, filter=filter_mode, lod_bias=bias, min_lod=low, max_lod=high)
            placed.append(index)
            index += 1
    await random_traffic(tb, 0, 64, 64, 200, placed, scale_log2=(-4.0, 8.0), explicit_probability=0.4, levels=7)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_array_layers(dut):
    tb = CptTb(dut, "array_layers", latency=60)
    await tb.start()
    stress(tb)
    tb.add_texture(0, 16, 8, textures.curved_line(), kind=1, layers=5)
    samplers = add_sampler_set(tb, first=0)
    for _ in range(120):
        request = random_quad(tb.rng, 16, 8, tex=0, smp=tb.rng.choice(samplers), layers=5)
        tb.send(request)
    special = [float("nan"), float("inf"), float("-inf"), -0.5, -0.49, 0.49999997, 0.5, 3.5, 4.49, 4.5, 100.0, -1e30, 1e-40]
    for value in special:
        tb.send(Request.from_floats([0.3] * 4, [0.6] * 4, r=[value, 1.0, value, 2.6], tex=0, smp=1))
    await tb.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_special_coordinates(dut):
    tb = CptTb(dut, "special_coordinates", latency=60)
    await tb.start()
    tb.add_texture(0, 12, 10, textures.noise("special_coordinates"))
    samplers = add_sampler_set(tb, first=0)
    values = [0.0, -0.0, 1.0, -1.0, 0.5, 2.0 ** -130, -(2.0 ** -130), 2.0 ** -33, -(2.0 ** -33), 1.0 - 2.0 ** -24, 1e9, -1e9, 3.0e38,
              float("inf"), float("-inf"), float("nan"), 7.999999, -7.5]
    for smp in samplers:
        for _ in range(12):
            us = [tb.rng.choice(values) for _ in range(4)]
            vs = [tb.rng.choice(values) for _ in range(4)]
            tb.send(Request.from_floats(us, vs, tex=0, smp=smp))
    await tb.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_formats(dut):
    tb = CptTb(dut, "formats_random", latency=60)
    await tb.start()
    stress(tb)
    formats = [(FORMAT_RGBA8_UNORM, textures.noise("fmt_unorm")), (FORMAT_RGBA8_SNORM, textures.noise("fmt_snorm")),
               (FORMAT_RGBA8_SRGB, textures.noise("fmt_srgb")), (FORMAT_RGB10A2, textures.noise("fmt_rgb10a2")),
               (FORMAT_RG16, textures.noise("fmt_rg16")), (FORMAT_RGBA16F, textures.noise64("fmt_rgba16f")),
               (FORMAT_RGBA16F, textures.noise64("fmt_rgba16f_special", finite_halves=False))]
    for tex, (fmt, generator) in enumerate(formats):
        tb.add_texture(tex, 12, 8, generator, fmt=fmt)
    samplers = add_sampler_set(tb, first=0)
    for _ in range(200):
        tex = tb.rng.randrange(len(formats))
        tb.send(random_quad(tb.rng, 12, 8, tex=tex, smp=tb.rng.choice(samplers), levels=4))
    await tb.finish()
