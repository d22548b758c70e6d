import math

import cocotb
import numpy as np

from cases import textures
from cpt_tb import CptTb
from elements import add_element_texture
from model import REG_ERROR, REG_PARAM, Request
from model.descriptors import FILTER_ANISOTROPIC, FILTER_BILINEAR, FILTER_POINT, FILTER_TRILINEAR, TYPE_2D_ARRAY, TYPE_CUBE
from model.formats import FORMAT_R32F, FORMAT_RGBA16F, FORMAT_RGBA8_UNORM
from model.feline import feline_setup
from model.fp import f32_bits
from model.texel import WRAP_CLAMP_BORDER, WRAP_CLAMP_EDGE, WRAP_MIRROR, WRAP_REPEAT
from quads import random_cube_quad, random_quad

FILTERS = (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR, FILTER_ANISOTROPIC)

UNIT_LENGTH = 256


def param_value(length_factor, blur_factor, alias_factor, ceiling):
    """PARAM register image from factors in 1/256."""
    return (int(ceiling) << 31) | (alias_factor << 20) | (blur_factor << 10) | length_factor


def stress(tb):
    tb.driver.gap_probability = 0.25
    tb.monitor.ready_probability = 0.75
    tb.axi.reorder = True
    tb.axi.jitter = 40


def anisotropic_quad(rng, width, height, **fields):
    """Quad with explicit per-lane derivatives, major axes of 1/4 to 128 texels and up to 32:1 anisotropy."""
    centres, dx, dy = [], [], []
    for _ in range(4):
        angle = rng.uniform(0, 2 * math.pi)
        major = 2.0 ** rng.uniform(-2, 7)
        minor = major * 2.0 ** rng.uniform(-5, 0)
        centres.append((rng.uniform(-0.5, 1.5), rng.uniform(-0.5, 1.5)))
        dx.append((major * math.cos(angle) / width, major * math.sin(angle) / height))
        dy.append((-minor * math.sin(angle) / width, minor * math.cos(angle) / height))
    if rng.random() < 0.5:
        dx, dy = dy, dx
    return Request.from_floats([c[0] for c in centres], [c[1] for c in centres],
                               dudx=[d[0] for d in dx], dvdx=[d[1] for d in dx],
                               dudy=[d[0] for d in dy], dvdy=[d[1] for d in dy], **fields)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_parameter_factors_off_presets(dut):
    """Anisotropic quads under parameter sets away from the presets: lengthFactor from 1.5 to its largest code,
    blurFactor and aliasFactor below and above one, both probe-count rules and both probe filters."""
    tb = CptTb(dut, "parameter_factors_off_presets", latency=80)
    await tb.start()
    stress(tb)
    sets = (param_value(384, 200, 300, True), param_value(1023, 1023, 1023, True),
            param_value(640, 256, 256, False), param_value(512, 128, 160, True))
    for index, value in enumerate(sets):
        await tb.apb_write(REG_PARAM + 4 * index, value)
        await tb.apb_read(REG_PARAM + 4 * index, value)
    tb.add_texture(0, 64, 64, textures.brick(seed="parameter_factors"))
    tb.add_texture(1, 48, 40, textures.text())
    shapes = ((0, 64, 64), (1, 48, 40))
    wraps = (WRAP_REPEAT, WRAP_MIRROR, WRAP_CLAMP_EDGE, WRAP_CLAMP_BORDER)
    border = (f32_bits(0.25), f32_bits(0.5), f32_bits(0.75), f32_bits(1.0))
    samplers = []
    for smp in range(32):
        parameter_set = smp % 4
        tb.add_sampler(smp, filter=FILTER_ANISOTROPIC, probe_filter=(smp // 4) % 2, parameter_set=parameter_set,
                       max_probes=(4, 8, 16, 11)[(smp // 8) % 4], wrap_u=wraps[(smp // 2) % 4], wrap_v=wraps[(smp // 5) % 4],
                       border=border)
        samplers.append(smp)
    for _ in range(320):
        tex, width, height = tb.rng.choice(shapes)
        request = anisotropic_quad(tb.rng, width, height, tex=tex, smp=tb.rng.choice(samplers),
                                   lod=tb.rng.choice([0.0, 0.0, 0.5, -1.0]))
        tb.send(request)
    await tb.drain()

    # stimulus coverage from the model: several probes, and a major radius that lengthFactor moves, in every set
    multi = [0] * 4
    lengthened = [0] * 4
    counts = set()
    for done in tb.scoreboard.completed:
        if done.response.error or not done.trace.lanes:
            continue
        texture, sampler = done.trace.texture, done.trace.sampler
        parameters = tb.model.params[sampler.parameter_set]
        counts.add(max(lane.probes for lane in done.trace.lanes))
        for index, lane in enumerate(done.trace.lanes):
            if lane.feline is None:
                continue
            if lane.probes > 1:
                multi[sampler.parameter_set] += 1
            request = done.request
            unit = feline_setup(request.dudx[index], request.dvdx[index], request.dudy[index], request.dvdy[index],
                                texture.width, texture.height, sampler.max_probes, (parameters & ~0x3FF) | UNIT_LENGTH)
            if unit.major != lane.feline.major:
                lengthened[sampler.parameter_set] += 1
    tb.log.info("lanes with several probes per set %s, with a major radius moved by lengthFactor %s, Nmax %s",
                multi, lengthened, sorted(counts))
    await tb.finish()
    assert all(count >= 20 for count in multi), f"too few multi-probe lanes per parameter set: {multi}"
    assert all(count >= 20 for count in lengthened), f"too few lanes whose major radius lengthFactor moves: {lengthened}"
    assert len(counts) >= 8, f"random traffic reached only Nmax {sorted(counts)}"


def depth_faces(seed, fmt):
    """Depths in [0, 1] with repeated values, so that references tie with texels, per face or layer and level."""
    values = np.array([0.0, 0.125, 0.25, 0.375, 0.5, 0.625, 0.75, 0.875, 1.0])

    def generate(level, layer, width, height):
        rng = np.random.default_rng(textures.hashed(seed, level, layer))
        depth = values[rng.integers(0, len(values), size=(height, width))]
        if fmt == FORMAT_R32F:
            return depth.astype(np.float32).view(np.uint32)
        if fmt == FORMAT_RGBA16F:
            red = depth.astype(np.float16).view(np.uint16).astype(np.uint64)
            return red | np.uint64(0x3C00 << 48)
        return (np.round(depth * 255).astype(np.uint32)) | np.uint32(0xFF000000)
    return generate


def random_reference(rng):
    pick = rng.random()
    if pick < 0.05:
        return float("nan")
    if pick < 0.1:
        return rng.choice([0.0, -0.0, 1.0, float("inf"), float("-inf")])
    if pick < 0.4:
        return rng.choice([0.125, 0.25, 0.375, 0.5, 0.625, 0.75, 0.875])
    return rng.uniform(-0.1, 1.1)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_depth_compare_cube_and_array(dut):
    """Depth compare on cube maps across faces, edges and corners and on 2D arrays, every compare function, point to
    anisotropic filtering, bilinear and Gaussian probes."""
    tb = CptTb(dut, "depth_compare_cube_and_array", latency=80)
    await tb.start()
    stress(tb)
    tb.axi.interleave = True
    cubes = ((0, 16, FORMAT_R32F), (1, 8, FORMAT_RGBA16F), (2, 16, FORMAT_RGBA8_UNORM))
    for index, size, fmt in cubes:
        add_element_texture(tb, index, size, size, depth_faces(f"depth_cube_{index}", fmt), fmt, kind=TYPE_CUBE, layers=6)
    arrays = ((3, 16, 12, 4, FORMAT_R32F), (4, 12, 16, 3, FORMAT_RGBA16F))
    for index, width, height, layers, fmt in arrays:
        add_element_texture(tb, index, width, height, depth_faces(f"depth_array_{index}", fmt), fmt, kind=TYPE_2D_ARRAY,
                            layers=layers)
    samplers = []
    for function in range(8):
        for offset, filter_mode in enumerate(FILTERS):
            smp = 4 * function + offset
            tb.add_sampler(smp, filter=filter_mode, probe_filter=(function + offset) % 2, max_probes=8, compare=True,
                           compare_function=function, wrap_u=(WRAP_CLAMP_EDGE, WRAP_REPEAT, WRAP_MIRROR, WRAP_CLAMP_BORDER)[offset],
                           wrap_v=(WRAP_MIRROR, WRAP_CLAMP_BORDER, WRAP_CLAMP_EDGE, WRAP_REPEAT)[offset],
                           border=(f32_bits(0.5), 0, 0, 0))
            samplers.append(smp)
    for _ in range(400):
        smp = tb.rng.choice(samplers)
        if tb.rng.random() < 0.6:
            tex, size, _ = tb.rng.choice(cubes)
            request = random_cube_quad(tb.rng, size, tex, smp, size.bit_length())
        else:
            tex, width, height, layers, _ = tb.rng.choice(arrays)
            request = random_quad(tb.rng, width, height, tex=tex, smp=smp, layers=layers, levels=5)
        request.ref = tuple(f32_bits(random_reference(tb.rng)) for _ in range(4))
        tb.send(request)
    await tb.drain()
    await tb.apb_read(REG_ERROR, tb.model.error)

    # stimulus coverage from the model: passing, failing and partly visible lanes, and cube lanes over several faces
    passed = {"cube": 0, "array": 0}
    failed = {"cube": 0, "array": 0}
    partial = {"cube": 0, "array": 0}
    seams = 0
    for done in tb.scoreboard.completed:
        if done.response.error:
            continue
        kind = "cube" if done.request.tex < 3 else "array"
        single = done.request.tex in (0, 3)
        for lane, result in zip(done.trace.lanes, done.response.lanes):
            red = result[0] | result[1] << 16 if single else result[0]
            if red == (0x3F800000 if single else 0x3C00):
                passed[kind] += 1
            elif red == 0:
                failed[kind] += 1
            else:
                partial[kind] += 1
            if kind == "cube" and len({texel.layer for texel in lane.texels}) > 1:
                seams += 1
    tb.log.info("lanes passed %s, failed %s, partly visible %s, cube lanes over two or three faces %d", passed, failed, partial, seams)
    await tb.finish()
    for kind in ("cube", "array"):
        assert passed[kind] >= 50 and failed[kind] >= 50, f"{kind}: too few lanes pass or fail ({passed[kind]}, {failed[kind]})"
        assert partial[kind] >= 50, f"{kind}: only {partial[kind]} lanes partly visible"
    assert seams >= 50, f"only {seams} cube lanes read more than one face"
