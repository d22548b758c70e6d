import math

import cocotb

from cases import textures
from cpt_tb import CptTb
from elements import assert_constant_colours
from lengths import by_length
from model import REG_PARAM, Request
from model.descriptors import FILTER_ANISOTROPIC, FILTER_BILINEAR, FILTER_POINT, FILTER_TRILINEAR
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
from model.texel import WRAP_CLAMP_EDGE, WRAP_MIRROR, WRAP_REPEAT
from quads import quad

PRESETS = (0, 1)
PROBE_FILTERS = (0, 1)
PARAM_NEAREST_UNIT = 0x10040100


def param_value(length_factor, blur_factor, alias_factor, ceiling):
    """PARAM register image from factors in 1/256."""
    return (int(ceiling) << 31) | (alias_factor << 20) | (blur_factor << 10) | length_factor


def aniso_request(lanes, width, height, **fields):
    """Request with explicit per-lane derivatives. ``lanes`` holds (x, y, (dudx, dvdx), (dudy, dvdy)) in texels."""
    lanes = list(lanes) + [lanes[-1]] * (4 - len(lanes))
    return Request.from_floats(
        [x / width for x, _, _, _ in lanes], [y / height for _, y, _, _ in lanes],
        dudx=[dx[0] / width for _, _, dx, _ in lanes], dvdx=[dx[1] / height for _, _, dx, _ in lanes],
        dudy=[dy[0] / width for _, _, _, dy in lanes], dvdy=[dy[1] / height for _, _, _, dy in lanes],
        **fields)


def lane_counts(entry):
    return [lane.probes for lane in entry.trace.lanes]


def stress(tb):
    tb.driver.gap_probability = 0.3
    tb.monitor.ready_probability = 0.7
    tb.axi.reorder = True
    tb.axi.jitter = 40


def add_preset_samplers(tb, first=0, max_probes=16, wrap=WRAP_REPEAT, parameter_sets=PRESETS, probe_filters=PROBE_FILTERS):
    """One anisotropic sampler per parameter set and probe filter, returned as {(set, probe filter): index}."""
    placed = {}
    index = first
    for parameter_set in parameter_sets:
        for probe_filter in probe_filters:
            tb.add_sampler(index, filter=FILTER_ANISOTROPIC, probe_filter=probe_filter, max_probes=max_probes,
                           parameter_set=parameter_set, wrap_u=wrap, wrap_v=wrap)
            placed[(parameter_set, probe_filter)] = index
            index += 1
    return placed


async def derivatives_13_0_12_5_case(dut, probe_filters, seed_suffix):
    tb = CptTb(dut, "aniso_13_0_12_5" + seed_suffix, latency=60)
    await tb.start()
    tb.monitor.ready_probability = 0.8
    tb.add_texture(0, 64, 64, textures.brick(seed="aniso_13_0_12_5"), levels=1)
    tb.add_texture(1, 64, 64, textures.brick(seed="aniso_13_0_12_5"))
    samplers = add_preset_samplers(tb, probe_filters=probe_filters)
    scaled = {}
    for (parameter_set, probe_filter), smp in samplers.items():
        for tex in (0, 1):
            for scale in (1.0, 4.0, 32.0):
                for _ in range(3):
                    lanes = []
                    for lane in range(4):
                        x, y = tb.rng.uniform(0, 64), tb.rng.uniform(0, 64)
                        first, second = (13 * scale, 0.0), (12 * scale, 5 * scale)
                        if lane & 1:
                            first, second = second, first
                        if lane & 2:
                            first, second = (-first[0], -first[1]), second
                        lanes.append((x, y, first, second))
                    request = tb.send(aniso_request(lanes, 64, 64, tex=tex, smp=smp))
                    scaled[id(request)] = (parameter_set, tex, scale)
    await tb.drain()

    checked = 0
    for done in tb.scoreboard.completed:
        parameter_set, tex, scale = scaled[id(done.request)]
        counts = lane_counts(done)
        # the high-quality preset gives three probes whether or not the LOD is past the stored levels
        if parameter_set == 0 and scale == 1.0:
            assert counts == [3] * 4, f"tex {tex}: model probe counts {counts}, three expected at LOD 2.58"
            assert all(lane.level == 0 for lane in done.trace.lanes) or tex == 1
            checked += 1
        # an LOD past the 1x1 level of the level 0 size takes a single probe, whatever the stored levels
        if scale == 32.0:
            assert counts == [1] * 4, f"tex {tex}: model probe counts {counts} past the 1x1 level"
            checked += 1
        # past the last stored level but short of the 1x1 level, the clamp keeps the count
        if tex == 0 and scale == 4.0:
            assert min(counts) > 1 and all(lane.level == 0 for lane in done.trace.lanes), \
                f"one stored level: model probe counts {counts}, the clamp must keep the count"
            checked += 1
    assert checked == 3 * 2 * len(probe_filters) + 3 * 2 * len(samplers) + 3 * len(samplers)
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_derivatives_13_0_12_5(dut):
    """The (13,0) and (12,5) footprint on 64x64 with one level and with a full chain, both presets. Bilinear probes."""
    await derivatives_13_0_12_5_case(dut, (0,), "")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_derivatives_13_0_12_5_gaussian(dut):
    """The same with the Gaussian probe filter."""
    await derivatives_13_0_12_5_case(dut, (1,), "_gaussian")


async def max_probes_clamp_case(dut, probe_filters, seed_suffix):
    tb = CptTb(dut, "aniso_max_probes_clamp" + seed_suffix, latency=60)
    await tb.start()
    stress(tb)
    tb.add_texture(0, 128, 64, textures.curved_line(thickness=2.0))
    await tb.apb_write(REG_PARAM + 8, PARAM_NEAREST_UNIT)
    samplers = {}
    index = 0
    for max_probes in (1, 2, 7, 16):
        for parameter_set in (0, 1, 2):
            for probe_filter in probe_filters:
                tb.add_sampler(index, filter=FILTER_ANISOTROPIC, probe_filter=probe_filter, max_probes=max_probes,
                               parameter_set=parameter_set, wrap_u=WRAP_REPEAT, wrap_v=WRAP_MIRROR)
                samplers[index] = max_probes
                index += 1
    for smp in samplers:
        for _ in range(4):
            lanes = []
            for lane in range(4):
                angle = tb.rng.uniform(0, math.pi)
                major = tb.rng.uniform(24.0, 60.0)
                minor = tb.rng.uniform(0.5, 1.5)
                x = (major * math.cos(angle), major * math.sin(angle))
                y = (-minor * math.sin(angle), minor * math.cos(angle))
                lanes.append((tb.rng.uniform(0, 128), tb.rng.uniform(0, 64), x, y))
            tb.send(aniso_request(lanes, 128, 64, smp=smp))
    await tb.drain()
    for done in tb.scoreboard.completed:
        max_probes = samplers[done.request.smp]
        assert lane_counts(done) == [max_probes] * 4, f"maxProbes {max_probes}: model probe counts {lane_counts(done)}"
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_max_probes_clamp(dut):
    """Long footprints clamped to maxProbes 1, 2, 7 and 16 in both presets and the nearest rule, widened to match. Bilinear probes."""
    await max_probes_clamp_case(dut, (0,), "")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_max_probes_clamp_gaussian(dut):
    """The same with the Gaussian probe filter."""
    await max_probes_clamp_case(dut, (1,), "_gaussian")


async def magnification_both_axes_case(dut, probe_filters, seed_suffix):
    tb = CptTb(dut, "aniso_magnification" + seed_suffix, latency=60)
    await tb.start()
    stress(tb)
    tb.add_texture(0, 16, 8, textures.text())
    samplers = add_preset_samplers(tb, parameter_sets=(0, 1, 2, 3), probe_filters=probe_filters)
    for smp in samplers.values():
        for _ in range(8):
            lanes = []
            for lane in range(4):
                angle = tb.rng.uniform(0, 2 * math.pi)
                major = 2.0 ** tb.rng.uniform(-8, -0.2)
                minor = major * 2.0 ** tb.rng.uniform(-6, 0)
                x = (major * math.cos(angle), major * math.sin(angle))
                y = (-minor * math.sin(angle), minor * math.cos(angle))
                lanes.append((tb.rng.uniform(-4, 20), tb.rng.uniform(-4, 12), x, y))
            tb.send(aniso_request(lanes, 16, 8, smp=smp))
        # implicit derivatives from a magnified quad
        tb.send(quad(tb.rng.random(), tb.rng.random(), (0.3 / 16, 0.05 / 8), (-0.02 / 16, 0.6 / 8), smp=smp))
    await tb.drain()
    for done in tb.scoreboard.completed:
        assert lane_counts(done) == [1] * 4, f"model probe counts {lane_counts(done)} under magnification"
        assert all(lane.level == 0 for lane in done.trace.lanes)
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_magnification_both_axes(dut):
    """Footprints below one texel on both axes take one probe at level 0. Bilinear probes."""
    await magnification_both_axes_case(dut, (0,), "")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_magnification_both_axes_gaussian(dut):
    """The same with the Gaussian probe filter."""
    await magnification_both_axes_case(dut, (1,), "_gaussian")


async def parameter_set_below_one_probe_case(dut, probe_filters, seed_suffix):
    tb = CptTb(dut, "aniso_below_one_probe" + seed_suffix, latency=60)
    await tb.start()
    tb.add_texture(0, 32, 32, textures.brick(seed="below_one_probe"))
    await tb.apb_write(REG_PARAM + 8, param_value(256, 384, 384, True))
    await tb.apb_write(REG_PARAM + 12, param_value(256, 512, 256, True))
    samplers = add_preset_samplers(tb, parameter_sets=(2, 3), probe_filters=probe_filters)
    isotropic = set()
    for smp in samplers.values():
        for shape in range(12):
            lanes = []
            for lane in range(4):
                size = 2.0 ** tb.rng.uniform(-1, 4)
                angle = tb.rng.uniform(0, math.pi)
                stretch = 1.0 if shape < 8 else tb.rng.uniform(1.0, 4.0)
                x = (size * stretch * math.cos(angle), size * stretch * math.sin(angle))
                y = (-size * math.sin(angle), size * math.cos(angle))
                lanes.append((tb.rng.uniform(0, 32), tb.rng.uniform(0, 32), x, y))
            request = tb.send(aniso_request(lanes, 32, 32, smp=smp))
            if shape < 8:
                isotropic.add(id(request))
    await tb.drain()
    seen = 0
    for done in tb.scoreboard.completed:
        if id(done.request) in isotropic:
            assert lane_counts(done) == [1] * 4, f"isotropic footprint: model probe counts {lane_counts(done)}"
            seen += 1
    assert seen == 8 * len(samplers)
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_parameter_set_below_one_probe(dut):
    """Ceiling-rule sets whose blurFactor times aliasFactor is 2 or more still give one probe, and every quad answers. Bilinear probes."""
    await parameter_set_below_one_probe_case(dut, (0,), "")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_parameter_set_below_one_probe_gaussian(dut):
    """The same with the Gaussian probe filter."""
    await parameter_set_below_one_probe_case(dut, (1,), "_gaussian")


async def odd_and_even_counts_case(dut, probe_filters, seed_suffix):
    tb = CptTb(dut, "aniso_odd_even_counts" + seed_suffix, latency=60)
    await tb.start()
    tb.monitor.ready_probability = 0.8
    tb.add_texture(0, 64, 64, textures.noise("odd_even_counts"))
    await tb.apb_write(REG_PARAM + 8, PARAM_NEAREST_UNIT)
    samplers = add_preset_samplers(tb, parameter_sets=(2,), probe_filters=probe_filters)
    for smp in samplers.values():
        for count in range(1, 17):
            lanes = []
            for lane in range(4):
                major = (count + 1) / 2 * (1.0 + 0.02 * (lane - 1.5))
                angle = tb.rng.uniform(0, 2 * math.pi)
                x = (major * math.cos(angle), major * math.sin(angle))
                y = (-math.sin(angle), math.cos(angle))
                lanes.append((tb.rng.uniform(0, 64), tb.rng.uniform(0, 64), x, y))
            tb.send(aniso_request(lanes, 64, 64, smp=smp))
    await tb.drain()
    counts = set()
    for done in tb.scoreboard.completed:
        counts.update(lane_counts(done))
    assert counts == set(range(1, 17)), f"model probe counts reached {sorted(counts)}"
    await tb.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_odd_and_even_counts(dut):
    """Every probe count from 1 to 16 under the nearest rule, lanes of one quad with different counts. Bilinear probes."""
    await odd_and_even_counts_case(dut, (0,), "")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_odd_and_even_counts_gaussian(dut):
    """The same with the Gaussian probe filter."""
    await odd_and_even_counts_case(dut, (1,), "_gaussian")


CONSTANT_FORMATS = (
    (FORMAT_RGBA8_UNORM, 0x80FF4010),
    (FORMAT_RGBA8_SNORM, 0x7F81C033),
    (FORMAT_RGBA8_SRGB, 0x40A0E0FF),
    (FORMAT_RGB10A2, 0xC00FF3FF),
    (FORMAT_RG16, 0xFFFF1234),
    (FORMAT_RGBA16F, 0x3C00_B800_0001_7BFF),
)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_constant_colour_every_preset(dut):
    """Constant textures return their exact colour in every filter mode, parameter set and probe filter."""
    tb = CptTb(dut, "aniso_constant_colour", latency=40)
    await tb.start()
    stress(tb)
    await tb.apb_write(REG_PARAM + 8, PARAM_NEAREST_UNIT)
    await tb.apb_write(REG_PARAM + 12, param_value(200, 300, 420, True))
    colours = {}
    sizes = ((64, 64), (33, 17), (5, 40), (1, 1))
    tex = 0
    for width, height in sizes:
        for fmt, code in CONSTANT_FORMATS:
            tb.add_texture(tex, width, height, textures.constant(code) if element_size(fmt) == 4 else constant64(code),
                           fmt=fmt)
            colours[tex] = (decode_texel(fmt, code.to_bytes(element_size(fmt), "little")), width, height)
            tex += 1
    smp = 0
    for filter_mode in (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR, FILTER_ANISOTROPIC):
        for parameter_set in range(4):
            for probe_filter in PROBE_FILTERS:
                tb.add_sampler(smp, filter=filter_mode, probe_filter=probe_filter, parameter_set=parameter_set,
                               max_probes=1 + (smp * 5) % 16, wrap_u=smp % 3, wrap_v=(smp + 1) % 3)
                smp += 1
    for _ in range(256):
        index = tb.rng.randrange(tex)
        _, width, height = colours[index]
        lanes = []
        for lane in range(4):
            angle = tb.rng.uniform(0, 2 * math.pi)
            major = 2.0 ** tb.rng.uniform(-3, 7)
            minor = major * 2.0 ** tb.rng.uniform(-5, 0)
            x = (major * math.cos(angle), major * math.sin(angle))
            y = (-minor * math.sin(angle), minor * math.cos(angle))
            lanes.append((tb.rng.uniform(-width, 2 * width), tb.rng.uniform(-height, 2 * height), x, y))
        tb.send(aniso_request(lanes, width, height, tex=index, smp=tb.rng.randrange(smp), lod=tb.rng.choice([0.0, 0.0, -1.5, 2.25])))
    await tb.finish()
    assert_constant_colours(tb, colours, "texture")
    multi = sum(max(lane_counts(done)) > 1 for done in tb.scoreboard.completed)
    assert multi > 40, f"only {multi} quads took more than one probe"


def constant64(code):
    import numpy as np

    def generate(level, layer, width, height):
        return np.full((height, width), code, dtype=np.uint64)
    return generate


async def random_aniso_traffic_case(dut, probe_filters, seed_suffix, count=300):
    tb = CptTb(dut, "aniso_random_traffic" + seed_suffix, latency=100)
    await tb.start()
    stress(tb)
    tb.axi.interleave = True
    await tb.apb_write(REG_PARAM + 8, PARAM_NEAREST_UNIT)
    await tb.apb_write(REG_PARAM + 12, param_value(230, 280, 300, True))
    shapes = [
        (0, 64, 64, textures.checkerboard(cell=2)),
        (1, 48, 32, textures.curved_line()),
        (2, 64, 32, textures.brick(seed="aniso_random")),
        (3, 48, 40, textures.text()),
        (4, 20, 13, textures.noise("aniso_random_odd")),
    ]
    for index, width, height, generator in shapes:
        tb.add_texture(index, width, height, generator)
    samplers = []
    for smp in range(24):
        tb.add_sampler(smp, filter=FILTER_ANISOTROPIC, probe_filter=probe_filters[smp % len(probe_filters)], parameter_set=(smp // 2) % 4,
                       max_probes=1 + (smp * 7) % 16, wrap_u=(smp // 8) % 3, wrap_v=(smp // 3) % 3,
                       lod_bias=(smp * 41) % 300 - 150)
        samplers.append(smp)
    tb.add_sampler(30, filter=FILTER_TRILINEAR, probe_filter=probe_filters[-1])
    tb.add_sampler(31, filter=FILTER_BILINEAR, probe_filter=probe_filters[-1], wrap_u=WRAP_CLAMP_EDGE)
    samplers += [30, 31]
    for _ in range(count):
        index, width, height, _ = tb.rng.choice(shapes)
        if tb.rng.random() < 0.25:
            scale = 2.0 ** tb.rng.uniform(-2, 5)
            stretch = 2.0 ** tb.rng.uniform(0, 4)
            angle = tb.rng.uniform(0, 2 * math.pi)
            dx = (scale * stretch * math.cos(angle) / width, scale * stretch * math.sin(angle) / height)
            dy = (-scale * math.sin(angle) / width, scale * math.cos(angle) / height)
            tb.send(quad(tb.rng.uniform(-1, 2), tb.rng.uniform(-1, 2), dx, dy, tex=index, smp=tb.rng.choice(samplers)))
            continue
        lanes = []
        for lane in range(4):
            angle = tb.rng.uniform(0, 2 * math.pi)
            major = 2.0 ** tb.rng.uniform(-2, 7)
            minor = major * 2.0 ** tb.rng.uniform(-5, 0)
            skew = tb.rng.uniform(-0.5, 0.5)
            x = (major * math.cos(angle), major * math.sin(angle))
            y = (-minor * math.sin(angle) + skew * x[0], minor * math.cos(angle) + skew * x[1])
            lanes.append((tb.rng.uniform(-width, 2 * width), tb.rng.uniform(-height, 2 * height), x, y))
        tb.send(aniso_request(lanes, width, height, tex=index, smp=tb.rng.choice(samplers),
                              lod=tb.rng.choice([0.0, 0.0, 0.75, -1.25])))
    await tb.drain()
    counts = {}
    for done in tb.scoreboard.completed:
        counts[max(lane_counts(done))] = counts.get(max(lane_counts(done)), 0) + 1
    tb.log.info("quads by model Nmax: %s", dict(sorted(counts.items())))
    assert len(counts) >= 8, f"random traffic reached only Nmax {sorted(counts)}"
    await tb.finish()


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_random_aniso_traffic(dut):
    """Random anisotropic quads over pattern textures, every parameter set and probe filter, with backpressure. Bilinear probes."""
    await random_aniso_traffic_case(dut, (0,), "")


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_random_aniso_traffic_gaussian(dut):
    """The same with the Gaussian probe filter."""
    await random_aniso_traffic_case(dut, (1,), "_gaussian", count=by_length(150, 300))


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_gaussian_probe_filter_isotropic(dut):
    """The Gaussian probe filter in point, bilinear and trilinear filtering, against the bilinear probe on the same quads."""
    tb = CptTb(dut, "gaussian_probe_isotropic", latency=60)
    await tb.start()
    stress(tb)
    tb.add_texture(0, 32, 24, textures.curved_line())
    tb.add_texture(1, 16, 16, textures.checkerboard(cell=1))
    index = 0
    for filter_mode in (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR):
        for probe_filter in PROBE_FILTERS:
            for wrap in (WRAP_REPEAT, WRAP_MIRROR, WRAP_CLAMP_EDGE):
                tb.add_sampler(index, filter=filter_mode, probe_filter=probe_filter, wrap_u=wrap, wrap_v=wrap)
                index += 1
    for _ in range(160):
        tex = tb.rng.randrange(2)
        width, height = ((32, 24), (16, 16))[tex]
        scale = 2.0 ** tb.rng.uniform(-3, 3)
        tb.send(quad(tb.rng.uniform(-1, 2), tb.rng.uniform(-1, 2), (scale / width, 0.0), (0.0, scale / height), tex=tex,
                     smp=tb.rng.randrange(index), lod=tb.rng.choice([0.0, 0.5, -0.25])))
    await tb.drain()
    gaussian = [done for done in tb.scoreboard.completed if done.trace.sampler.probe_filter == 1 and done.trace.sampler.filter != FILTER_POINT]
    assert len(gaussian) > 40
    # every texel of a level in use is read with the Gaussian probe
    for done in gaussian:
        for lane in done.trace.lanes:
            assert len(lane.texels) == (8 if lane.blend else 4)
    await tb.finish()


async def special_derivatives_case(dut, probe_filters, seed_suffix):
    tb = CptTb(dut, "aniso_special_derivatives" + seed_suffix, latency=60)
    await tb.start()
    tb.add_texture(0, 16, 16, textures.noise("aniso_special_derivatives"))
    await tb.apb_write(REG_PARAM + 8, PARAM_NEAREST_UNIT)
    samplers = add_preset_samplers(tb, parameter_sets=(0, 1, 2), probe_filters=probe_filters)
    values = [0.0, -0.0, 2.0 ** -130, -(2.0 ** -140), float("nan"), float("inf"), float("-inf"), 3.0e38, -1e20, 1e-30,
              0.5, -0.25, 2.0, 1.0 / 16]
    for smp in samplers.values():
        for _ in range(10):
            derivatives = {name: [tb.rng.choice(values) for _ in range(4)] for name in ("dudx", "dvdx", "dudy", "dvdy")}
            tb.send(Request.from_floats([tb.rng.uniform(0, 1) for _ in range(4)], [tb.rng.uniform(0, 1) for _ in range(4)],
                                        smp=smp, lod=tb.rng.choice([0.0, -2.0, 3.0]), **derivatives))
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_special_derivatives(dut):
    """Zero, subnormal, NaN, infinite and huge explicit derivatives in anisotropic lanes. Bilinear probes."""
    await special_derivatives_case(dut, (0,), "")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_special_derivatives_gaussian(dut):
    """The same with the Gaussian probe filter."""
    await special_derivatives_case(dut, (1,), "_gaussian")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_lane_counts_differ(dut):
    """Lanes of one quad with different probe counts, the largest count in each lane in turn, at positions that need rounding."""
    tb = CptTb(dut, "aniso_lane_counts_differ", latency=60)
    await tb.start()
    tb.monitor.ready_probability = 0.8
    tb.add_texture(0, 64, 64, textures.noise("lane_counts_differ"))
    await tb.apb_write(REG_PARAM + 8, PARAM_NEAREST_UNIT)
    samplers = add_preset_samplers(tb, parameter_sets=(2,), probe_filters=(0,))
    patterns = [(16, 1, 1, 1), (1, 16, 1, 1), (1, 1, 16, 1), (1, 1, 1, 16), (9, 5, 2, 1), (2, 11, 7, 3), (4, 3, 13, 6),
                (3, 3, 3, 8), (7, 1, 7, 1)]
    expected = {}
    for smp in samplers.values():
        for counts in patterns:
            for _ in range(3):
                lanes = []
                for count in counts:
                    angle = tb.rng.uniform(0, 2 * math.pi)
                    major = (count + 1) / 2 * 1.004
                    x = (major * math.cos(angle), major * math.sin(angle))
                    y = (-math.sin(angle), math.cos(angle))
                    lanes.append((tb.rng.uniform(0, 64), tb.rng.uniform(0, 64), x, y))
                request = tb.send(aniso_request(lanes, 64, 64, smp=smp))
                expected[id(request)] = list(counts)
    await tb.drain()
    for done in tb.scoreboard.completed:
        assert lane_counts(done) == expected[id(done.request)], f"model probe counts {lane_counts(done)}"
    await tb.finish()
