import cocotb

from cases import textures
from cpt_tb import CptTb
from elements import ALL_FORMATS, add_element_texture, border_for, constant_element, element_colour, random_generator
from model import Request
from model.descriptors import FILTER_BILINEAR, FILTER_POINT, FILTER_TRILINEAR
from model.formats import (
    FORMAT_BC1,
    FORMAT_BC4,
    FORMAT_BC5,
    FORMAT_NAMES,
    FORMAT_R32F,
    FORMAT_RG16,
    FORMAT_RGBA16F,
    FORMAT_RGBA8_SNORM,
    FORMAT_RGBA8_SRGB,
    FORMAT_RGBA8_UNORM,
)
from model.fp import f32_bits
from model.texel import WRAP_CLAMP_BORDER, WRAP_CLAMP_EDGE, WRAP_MIRROR, WRAP_REPEAT
from quads import point_quad, quad, random_quad

FILTERS = (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR)


def colour(*values):
    return tuple(f32_bits(v) if isinstance(v, float) else v for v in values)


# border colours: in range, beyond [0, 1] and [-1, 1], NaN, signed zero, infinities, subnormals, fp16 overflow and ties,
# and halves below the normal range with every round and sticky case
BORDERS = (
    colour(0.25, 0.5, 0.75, 1.0),
    colour(-0.5, 1.5, -0.0, 0.999),
    colour(0x7FC00000, 0xFFC00001, float("inf"), float("-inf")),
    colour(0x00000001, 0x807FFFFF, 65520.0, -65520.0),
    colour(1.0 + 2.0 ** -11, 1.0 + 3 * 2.0 ** -11, 2.0 ** -24, 2.0 ** -25),
    colour(1.25 * 2.0 ** -24, 1.5 * 2.0 ** -24, 2.5 * 2.0 ** -24, 1.5 * 2.0 ** -25),
    colour(0.75 * 2.0 ** -14, 1023.5 * 2.0 ** -24, 1023.25 * 2.0 ** -24, -1.5 * 2.0 ** -24),
    colour(-2.0, -1.0, -0.999, 6.1e-5),
    colour(0.04045, 0.5, 0.00313, 0.0),
)


def stress(tb):
    tb.driver.gap_probability = 0.2
    tb.monitor.ready_probability = 0.75
    tb.axi.reorder = True
    tb.axi.jitter = 30


def add_border_samplers(tb, first=0, wraps=((WRAP_CLAMP_BORDER, WRAP_CLAMP_BORDER), (WRAP_CLAMP_BORDER, WRAP_REPEAT),
                                             (WRAP_MIRROR, WRAP_CLAMP_BORDER), (WRAP_CLAMP_BORDER, WRAP_CLAMP_EDGE))):
    """Samplers for every filter, border colour and wrap pair, cycling through the pairs."""
    placed = []
    for filter_mode in FILTERS:
        for index, border in enumerate(BORDERS):
            wrap_u, wrap_v = wraps[(index + filter_mode) % len(wraps)]
            tb.add_sampler(first + len(placed), filter=filter_mode, wrap_u=wrap_u, wrap_v=wrap_v, border=border)
            placed.append(first + len(placed))
    return placed


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_border_footprints_every_format(dut):
    """Footprints across the edges of every format, part border and part texture, with every border colour."""
    tb = CptTb(dut, "border_footprints_every_format", latency=60)
    await tb.start()
    stress(tb)
    sizes = {}
    for tex, fmt in enumerate(ALL_FORMATS):
        width, height = (10 + tex, 14 - tex // 2)
        add_element_texture(tb, tex, width, height, random_generator(fmt, f"border_{FORMAT_NAMES[fmt]}"), fmt)
        sizes[tex] = (width, height)
    samplers = add_border_samplers(tb)
    for _ in range(400):
        tex = tb.rng.randrange(len(ALL_FORMATS))
        width, height = sizes[tex]
        # a corner or an edge of the texture, give or take two texels
        u = tb.rng.choice([0.0, 1.0, tb.rng.uniform(0, 1)]) + tb.rng.uniform(-2, 2) / width
        v = tb.rng.choice([0.0, 1.0, tb.rng.uniform(0, 1)]) + tb.rng.uniform(-2, 2) / height
        step = 2.0 ** tb.rng.uniform(-2, 3)
        tb.send(quad(u, v, (step / width, 0.0), (0.0, step / height), tex=tex, smp=tb.rng.choice(samplers),
                     lod=tb.rng.uniform(-1, 1)))
    await tb.finish()
    border_lanes = sum(1 for done in tb.scoreboard.completed for lane in done.trace.lanes if lane.border)
    mixed_lanes = sum(1 for done in tb.scoreboard.completed for lane in done.trace.lanes if lane.border and lane.texels)
    tb.log.info("%d lanes with border texels, %d of them also with memory texels", border_lanes, mixed_lanes)
    assert mixed_lanes > 200, "too few footprints were part border and part texture"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_border_far_outside(dut):
    """Coordinates far outside, infinite, NaN and exactly on -1, 0, 1 and 2 under clamp to border."""
    tb = CptTb(dut, "border_far_outside", latency=40)
    await tb.start()
    stress(tb)
    formats = (FORMAT_RGBA8_UNORM, FORMAT_RGBA8_SNORM, FORMAT_R32F, FORMAT_BC1, FORMAT_BC5)
    for tex, fmt in enumerate(formats):
        add_element_texture(tb, tex, 8, 8, random_generator(fmt, f"border_far_{FORMAT_NAMES[fmt]}"), fmt)
    samplers = add_border_samplers(tb, wraps=((WRAP_CLAMP_BORDER, WRAP_CLAMP_BORDER), (WRAP_CLAMP_BORDER, WRAP_REPEAT)))
    values = [-1e30, 1e30, -3.0e38, float("inf"), float("-inf"), float("nan"), -1.0, -1.0 + 2.0 ** -24, -1.0 - 2.0 ** -23, 0.0, -0.0,
              1.0, 1.0 - 2.0 ** -24, 2.0, 2.0 - 2.0 ** -23, -2.0 ** -130, 2.0 ** 40, -(2.0 ** 40), 0.5]
    for smp in samplers:
        for _ in range(6):
            us = [tb.rng.choice(values) for _ in range(4)]
            vs = [tb.rng.choice(values) for _ in range(4)]
            tb.send(Request.from_floats(us, vs, tex=tb.rng.randrange(len(formats)), smp=smp, lod=0.0, lod_explicit=True))
    await tb.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_border_point_at_edges(dut):
    """Point filtering on both sides of every edge: the last texel inside, then the border."""
    tb = CptTb(dut, "border_point_at_edges", latency=40)
    await tb.start()
    formats = (FORMAT_RGBA8_SRGB, FORMAT_RGBA16F, FORMAT_R32F, FORMAT_BC4)
    width, height = 12, 6
    for tex, fmt in enumerate(formats):
        add_element_texture(tb, tex, width, height, random_generator(fmt, f"border_point_{FORMAT_NAMES[fmt]}"), fmt, levels=2)
    for index, border in enumerate(BORDERS):
        tb.add_sampler(index, filter=FILTER_POINT, wrap_u=WRAP_CLAMP_BORDER, wrap_v=WRAP_CLAMP_BORDER, border=border)
    ulp = 2.0 ** -24
    edges_u = [0.0, -ulp, ulp, 1.0, 1.0 - ulp, 1.0 + 2 * ulp, 0.5 / width, 1.0 - 0.5 / width]
    edges_v = [0.0, -ulp, ulp, 1.0, 1.0 - ulp, 1.0 + 2 * ulp, 0.5 / height, 1.0 - 0.5 / height]
    for tex in range(len(formats)):
        for smp in range(len(BORDERS)):
            for u in edges_u:
                tb.send(Request.from_floats([u] * 4, edges_v[:4], tex=tex, smp=smp, lod=0.0, lod_explicit=True))
                tb.send(Request.from_floats([u] * 4, edges_v[4:], tex=tex, smp=smp, lod=1.0, lod_explicit=True))
    await tb.finish()
    border_only = sum(1 for done in tb.scoreboard.completed for lane in done.trace.lanes if lane.border and not lane.texels)
    inside_only = sum(1 for done in tb.scoreboard.completed for lane in done.trace.lanes if lane.texels and not lane.border)
    assert border_only and inside_only, "point samples did not reach both sides of the edges"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_border_colour_conversion(dut):
    """Every border colour in every format, sampled entirely outside, so the response is the converted colour."""
    tb = CptTb(dut, "border_colour_conversion", latency=40)
    await tb.start()
    for tex, fmt in enumerate(ALL_FORMATS):
        add_element_texture(tb, tex, 4, 4, random_generator(fmt, f"border_colour_{FORMAT_NAMES[fmt]}"), fmt, levels=1)
    for index, border in enumerate(BORDERS):
        tb.add_sampler(index, filter=FILTER_BILINEAR, wrap_u=WRAP_CLAMP_BORDER, wrap_v=WRAP_CLAMP_BORDER, border=border)
    for tex in range(len(ALL_FORMATS)):
        for smp in range(len(BORDERS)):
            tb.send(point_quad(-0.75, 1.75, tex=tex, smp=smp))
            tb.send(point_quad(0.5, 1.5, tex=tex, smp=smp))
    await tb.finish()
    reads = sum(len(lane.texels) for done in tb.scoreboard.completed for lane in done.trace.lanes)
    assert reads == 0, "a footprint meant to be all border read memory"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_border_random(dut):
    """Random traffic over every format with clamp to border on one or both axes, in 2D and array textures."""
    tb = CptTb(dut, "border_random", latency=80)
    await tb.start()
    stress(tb)
    tb.axi.interleave = True
    shapes = {}
    for tex, fmt in enumerate(ALL_FORMATS):
        kind, layers = (1, 2) if tex % 2 else (0, 1)
        width, height = 7 + 3 * tex % 11, 5 + 5 * tex % 13
        add_element_texture(tb, tex, width, height, random_generator(fmt, f"border_random_{FORMAT_NAMES[fmt]}"), fmt, kind=kind,
                            layers=layers)
        shapes[tex] = (width, height, layers)
    samplers = add_border_samplers(tb)
    for _ in range(300):
        tex = tb.rng.randrange(len(ALL_FORMATS))
        width, height, layers = shapes[tex]
        tb.send(random_quad(tb.rng, width, height, tex=tex, smp=tb.rng.choice(samplers), layers=layers,
                            levels=max(width, height).bit_length()))
    await tb.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_border_constant_texture(dut):
    """A constant texture whose border colour equals its colour returns that colour across the edges."""
    tb = CptTb(dut, "border_constant_texture", latency=40)
    await tb.start()
    stress(tb)
    cases = ((FORMAT_RGBA8_UNORM, 0x80FF4010), (FORMAT_RGBA8_SNORM, 0x7F81C033), (FORMAT_RG16, 0xFFFF1234),
             (FORMAT_R32F, f32_bits(-3.25)), (FORMAT_BC4, textures.bc4_block(200, 17, [3] * 16)))
    expected = {}
    for tex, (fmt, code) in enumerate(cases):
        add_element_texture(tb, tex, 6, 5, constant_element(fmt, code), fmt)
        decoded = element_colour(fmt, code)
        expected[tex] = (decoded[0] & 0xFFFF, decoded[0] >> 16, 0, 0) if fmt == FORMAT_R32F else decoded
        for filter_mode in FILTERS:
            tb.add_sampler(3 * tex + filter_mode, filter=filter_mode, wrap_u=WRAP_CLAMP_BORDER, wrap_v=WRAP_CLAMP_BORDER,
                           border=border_for(fmt, decoded))
    for _ in range(120):
        tex = tb.rng.randrange(len(cases))
        tb.send(random_quad(tb.rng, 6, 5, tex=tex, smp=3 * tex + tb.rng.randrange(3), levels=3))
    await tb.finish()
    wrong = [done for done in tb.scoreboard.completed if any(lane != expected[done.request.tex] for lane in done.response.lanes)]
    assert not wrong, f"{len(wrong)} responses differ from the constant colour, first {wrong[0].response.describe()}"
