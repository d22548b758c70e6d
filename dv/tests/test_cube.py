import copy
import math
from collections import Counter

import cocotb

from cases import cubes, textures
from cpt_tb import CptTb, model_trace
from elements import add_element_texture, assert_constant_colours, constant_element, element_colour
from lengths import by_length
from model import INVALIDATE_SAMPLERS, INVALIDATE_TEXELS, INVALIDATE_TEXTURES, REG_ERROR, REG_PARAM, Request, SamplerDescriptor
from model.descriptors import FILTER_ANISOTROPIC, FILTER_BILINEAR, FILTER_POINT, FILTER_TRILINEAR, TYPE_CUBE
from model.formats import (
    FORMAT_BC1,
    FORMAT_BC3,
    FORMAT_BC4,
    FORMAT_BC5,
    FORMAT_NAMES,
    FORMAT_R32F,
    FORMAT_RG16,
    FORMAT_RGB10A2,
    FORMAT_RGBA16F,
    FORMAT_RGBA8_SNORM,
    FORMAT_RGBA8_SRGB,
    FORMAT_RGBA8_UNORM,
    element_size,
    is_block_compressed,
)
from model.cache import EvictionError, Residency, burst_runs, footprints, passes
from model.cube import CUBE_EDGES, EDGE_S0, EDGE_S1, EDGE_T0, EDGE_T1, face_coordinate
from model.fp import f32_bits, f32_value
from model.probe import probe_position
from model.memory import LINE_BYTES, RESP_DECERR, RESP_SLVERR
from quads import cube_lanes, cube_quad, located_cube_quad, quad, random_cube_quad

FILTERS = (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR, FILTER_ANISOTROPIC)
FILTER_NAMES = {FILTER_POINT: "point", FILTER_BILINEAR: "bilinear", FILTER_TRILINEAR: "trilinear", FILTER_ANISOTROPIC: "anisotropic"}
PATTERNS = {
    FORMAT_RGBA8_UNORM: cubes.face_rgba8,
    FORMAT_RGBA16F: cubes.face_rgba16f,
    FORMAT_R32F: cubes.face_r32f,
    FORMAT_BC1: cubes.face_bc1,
    FORMAT_BC3: cubes.face_bc3,
}
PARAMETER_SET_UNIT = 2
ONE = 1 << 32
# distance from the shared edge of a probe a whole face or more past an edge: d = 2^32 (or 2^32 - 1 past s1 and t1)
DEEPEST_LANDING = (1_431_655_808, 1_431_655_680)
UNIT_FACTORS = 0x10040100
RANDOM_PER_PHASE = by_length(24, 48)


def add_cube(tb, index, size, fmt, seed, levels=None):
    """Cube map of ``size`` square faces with distinct face patterns and a full mip chain unless ``levels`` is given."""
    return add_element_texture(tb, index, size, size, PATTERNS[fmt](seed), fmt, levels=levels, kind=TYPE_CUBE, layers=6)


def face_of(texture, address):
    """Face of a texel read, from its address and the layer stride."""
    offset = (address - texture.base * 256) % (1 << 40)
    return offset // (texture.layer_stride * 256)


def faces_read(trace, lanes=range(4)):
    if trace.error or not trace.lanes:
        return set()
    return {face_of(trace.texture, read.address) for lane in lanes for read in trace.lanes[lane].texels}


def texel_step(size):
    """Length in direction units of one texel near the middle of a face whose major component is 1."""
    return 2.0 / size


def stress(tb):
    tb.driver.gap_probability = 0.3
    tb.monitor.ready_probability = 0.7
    tb.axi.reorder = True
    tb.axi.jitter = 40


def add_filter_samplers(tb, first=0, max_probes=16, parameter_set=0):
    """One sampler per filter mode, wrap fields set to values that a cube map must ignore."""
    samplers = {}
    for offset, filter_mode in enumerate(FILTERS):
        tb.add_sampler(first + offset, filter=filter_mode, max_probes=max_probes, parameter_set=parameter_set,
                       wrap_u=offset % 4, wrap_v=3 - offset % 4, border=(0x3F800000, 0, 0x3F800000, 0))
        samplers[filter_mode] = first + offset
    return samplers


# descriptor checks

@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_cube_descriptor_checks(dut):
    """Cube descriptors that are not square, do not hold six layers or hold more levels than the face size allows
    make error quads on every use, cached or not, between ordinary 2D quads."""
    tb = CptTb(dut, "cube_descriptor_checks", latency=60)
    await tb.start()
    tb.add_texture(0, 16, 16, textures.noise("cube_descriptor_checks"))
    bad = {1: dict(width=8, height=4, layers=6), 2: dict(width=8, height=8, layers=5), 3: dict(width=8, height=8, layers=7),
           4: dict(width=8, height=8, layers=1), 5: dict(width=8, height=8, layers=6, levels=5), 6: dict(width=4, height=8, layers=6, levels=1),
           7: dict(width=16, height=16, layers=12)}
    for tex, fields in bad.items():
        tb.add_texture(tex, fields["width"], fields["height"], textures.noise(f"cube_descriptor_checks_{tex}"), kind=TYPE_CUBE,
                       layers=fields["layers"], levels=fields.get("levels"))
    samplers = add_filter_samplers(tb)
    for _ in range(2):
        for tex in bad:
            for filter_mode in FILTERS:
                request = cube_lanes([cubes.face_direction(face, 0.3, 0.6) for face in (0, 2, 4, 5)], smp=samplers[filter_mode], tex=tex)
                assert model_trace(tb, request).error, f"texture {tex} passes the descriptor checks in the model"
                tb.send(request)
                tb.send(quad(tb.rng.uniform(0.1, 0.9), tb.rng.uniform(0.1, 0.9), (0.05, 0.0), (0.0, 0.05), smp=samplers[filter_mode]))
    await tb.drain()
    await tb.apb_read(REG_ERROR, tb.model.error)
    errors = sum(1 for done in tb.scoreboard.completed if done.response.error)
    await tb.finish()
    assert errors == 2 * len(bad) * len(FILTERS), f"{errors} error responses, expected one for every cube quad"


# quads at edges and corners

def located_quad(rng, size, centre, filter_mode, explicit, smp, tex):
    """A quad around ``centre`` (a point on an edge or corner), one to three texels per pixel, stretched up to
    twelve times for the anisotropic filter."""
    pixel = 2.0 ** rng.uniform(-1.0, 1.5)
    major = pixel * (rng.uniform(2.0, 12.0) if filter_mode == FILTER_ANISOTROPIC else 1.0)
    jitter = [rng.uniform(0.8, 1.25) for _ in range(4)] if explicit else None
    return located_cube_quad(rng, size, centre, major, pixel, explicit, jitter=jitter, smp=smp, tex=tex)


def edge_and_corner_quads(tb, size, samplers, tex, repeats=2, tries=8):
    """(location, filter, explicit, reached, request) for quads on all twelve edges and eight corners in every filter
    mode, with implicit and explicit derivatives. Candidates whose texels in the model cover every face of the
    location are kept first, so ``reached`` is False only when none of ``tries`` candidates covered them."""
    locations = [(name, faces, point) for name, faces, point in cubes.cube_edges()]
    locations += [(name, faces, lambda w, direction=direction: direction) for name, faces, direction in cubes.cube_corners()]
    rng = tb.rng
    cases = []
    for name, faces, point in locations:
        for filter_mode in FILTERS:
            for explicit in (False, True):
                reaching, others = [], []
                for _ in range(tries):
                    request = located_quad(rng, size, point(rng.uniform(-0.85, 0.85)), filter_mode, explicit, samplers[filter_mode], tex)
                    (reaching if set(faces) <= faces_read(model_trace(tb, request)) else others).append(request)
                    if len(reaching) == repeats:
                        break
                for request in (reaching + others)[:repeats]:
                    cases.append((name, filter_mode, explicit, bool(reaching), request))
    return cases


async def edges_and_corners(dut, name, fmt, size):
    tb = CptTb(dut, name, latency=60)
    await tb.start()
    tb.driver.gap_probability = 0.1
    tb.monitor.ready_probability = 0.9
    add_cube(tb, 0, size, fmt, name)
    samplers = add_filter_samplers(tb)
    cases = edge_and_corner_quads(tb, size, samplers, 0)
    for _, _, _, _, request in cases:
        tb.send(request)
    await tb.finish()
    missed = sorted({(location, FILTER_NAMES[filter_mode], "explicit" if explicit else "implicit")
                     for location, filter_mode, explicit, reached, _ in cases if not reached})
    locations = {location for location, _, _, _, _ in cases}
    tb.log.info("%d quads at %d edges and corners, %s", len(cases), len(locations), FORMAT_NAMES[fmt])
    assert len(locations) == 20, f"{len(locations)} locations, expected 12 edges and 8 corners"
    assert not missed, f"{len(missed)} location, filter and derivative cases never read every face of the location in the model, first {missed[0]}"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cube_edges_corners_rgba8(dut):
    """Quads across all twelve edges and eight corners, every filter, implicit and explicit derivatives, 16-texel RGBA8 faces."""
    await edges_and_corners(dut, "cube_edges_corners_rgba8", FORMAT_RGBA8_UNORM, 16)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cube_edges_corners_rgba16f(dut):
    """The same on 12-texel RGBA16F faces, whose size is not a multiple of the tile."""
    await edges_and_corners(dut, "cube_edges_corners_rgba16f", FORMAT_RGBA16F, 12)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cube_edges_corners_bc3(dut):
    """The same on 32-texel BC3 faces (16-byte elements)."""
    await edges_and_corners(dut, "cube_edges_corners_bc3", FORMAT_BC3, 32)


# anisotropic probe folded across an edge

def outer_probe_offset(tb, request, lane=0):
    """Offset in face units (s, t) of the outermost probe of a lane from its centre, from the model's Feline setup."""
    trace = model_trace(tb, request)
    feline = trace.lanes[lane].feline
    if feline is None or feline.probes < 2:
        return 0.0, 0.0, trace
    half = (feline.probes - 1) / 2
    return half * f32_value(feline.step_u), half * f32_value(feline.step_v), trace


def past_edge_request(face, edge, along, major, smp, tex):
    """Lane 0 at 0.9 across the face towards ``edge`` (s0, s1, t0 or t1), the x derivative ``major`` face units
    across it, the y derivative one texel of a 64-texel face along it. The other lanes sit at the face centre."""
    across = 0.1 if edge in ("s0", "t0") else 0.9
    s, t = (across, along) if edge in ("s0", "s1") else (along, across)
    normal, s_axis, t_axis = cubes.FACE_FRAMES[face]
    direction = cubes.face_direction(face, s, t)
    across_axis, along_axis = (s_axis, t_axis) if edge in ("s0", "s1") else (t_axis, s_axis)
    sign = -1.0 if edge in ("s0", "t0") else 1.0
    dx = cubes.scale(across_axis, 2.0 * major * sign)
    dy = cubes.scale(along_axis, 2.0 / 64)
    centre = cubes.face_direction(face, 0.5, 0.5)
    return cube_lanes([direction, centre, centre, centre], dx=dx, dy=dy, smp=smp, tex=tex), (s, t)


def probe_past_edge(tb, face, edge, along, smp, tex, target_texels=88.0, size=64):
    """Scale the major derivative until the model puts the outermost probe ``target_texels`` past the edge."""
    major = 1.5
    for _ in range(8):
        request, (s, t) = past_edge_request(face, edge, along, major, smp, tex)
        offset_s, offset_t, trace = outer_probe_offset(tb, request)
        reach = abs(offset_s) if edge in ("s0", "s1") else abs(offset_t)
        start = s if edge in ("s0", "s1") else t
        to_edge = start if edge in ("s0", "t0") else 1.0 - start
        past = (reach - to_edge) * size
        if abs(past - target_texels) < 0.75:
            return request, past, trace
        if reach <= 0:
            major *= 2
            continue
        major *= (target_texels / size + to_edge) / reach
    raise AssertionError(f"face {cubes.FACE_NAMES[face]} edge {edge}: no derivative puts a probe {target_texels} texels past the edge")


def outer_probe(trace, offset, edge):
    """Probe index of lane 0 that lies past ``edge``, its fold (face, U, V) and the faces of its texels."""
    lane = trace.lanes[0]
    towards = offset > 0 if edge in ("s1", "t1") else offset < 0
    probe = lane.probes - 1 if towards else 0
    faces = {face_of(trace.texture, read.address) for read in lane.texels if read.probe == probe}
    return probe, lane.cube.folds[probe], faces


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cube_probe_88_texels_past_edge(dut):
    """An anisotropic probe 88 texels past the edge of a 64-texel face folds once onto the adjacent face, where it
    lands two thirds of a half face from the shared edge."""
    tb = CptTb(dut, "cube_probe_88_texels_past_edge", latency=60)
    await tb.start()
    add_cube(tb, 0, 64, FORMAT_RGBA8_UNORM, "cube_probe_past_edge")
    await tb.apb_write(REG_PARAM + 4 * PARAMETER_SET_UNIT, UNIT_FACTORS)
    tb.add_sampler(0, filter=FILTER_ANISOTROPIC, max_probes=16, parameter_set=PARAMETER_SET_UNIT)
    tb.add_sampler(1, filter=FILTER_ANISOTROPIC, max_probes=16, parameter_set=0, probe_filter=1)
    missed = []
    for face in range(6):
        for edge in ("s0", "s1", "t0", "t1"):
            for along, smp in ((0.3, 0), (0.85, 1)):
                request, past, trace = probe_past_edge(tb, face, edge, along, smp, 0)
                offset_s, offset_t, _ = outer_probe_offset(tb, request)
                probe, fold, faces = outer_probe(trace, offset_s if edge in ("s0", "s1") else offset_t, edge)
                adjacent = cubes.ADJACENT[(face, edge)]
                landing = {min(c, ONE - c) for c in fold[1:]}
                if fold[0] != adjacent or not landing & set(DEEPEST_LANDING) or adjacent not in faces:
                    missed.append(f"{cubes.FACE_NAMES[face]} {edge} along {along}: probe {probe} folds to {fold}, reads faces {sorted(faces)}")
                tb.log.info("face %s edge %s along %.2f: probe %d of %d %.1f texels past the edge, folded to %s, reads faces %s",
                            cubes.FACE_NAMES[face], edge, along, probe, trace.lanes[0].probes, past, fold, sorted(faces))
                tb.send(request)
    await tb.finish()
    assert not missed, f"{len(missed)} outer probes do not land at the deepest point of the adjacent face in the model, first: {missed[0]}"


# probes deep past edges and near corners

def linear_fold(face, u, v):
    """(face, U, V) by the linear fold that the projective fold replaced: the depth past the edge kept up to half a
    face, the along coordinate kept, and a probe past two edges clamped on its own face."""
    if 0 <= u <= ONE and 0 <= v <= ONE:
        return face, u, v
    if not 0 <= u <= ONE and not 0 <= v <= ONE:
        return face, min(max(u, 0), ONE), min(max(v, 0), ONE)
    if not 0 <= u <= ONE:
        edge, depth, along = (EDGE_S0, -u, v) if u < 0 else (EDGE_S1, u - ONE, v)
    else:
        edge, depth, along = (EDGE_T0, -v, u) if v < 0 else (EDGE_T1, v - ONE, u)
    depth = min(depth, ONE // 2)
    adjacent, shared, reversed_along = CUBE_EDGES[(face, edge)]
    across = depth if shared in (EDGE_S0, EDGE_T0) else ONE - depth
    if reversed_along:
        along = ONE - along
    return (adjacent, across, along) if shared in (EDGE_S0, EDGE_S1) else (adjacent, along, across)


def probe_folds(trace, lane):
    """(U, V, projective fold, linear fold, level size) of every probe of a lane in the model."""
    info = trace.lanes[lane]
    feline = info.feline
    offsets = range(-(info.probes - 1), info.probes, 2)
    size = trace.texture.level_size(info.level)[0]
    result = []
    for index, n in enumerate(offsets):
        if info.probes > 1:
            s, t = probe_position(info.cube.s, feline.step_u, n), probe_position(info.cube.t, feline.step_v, n)
        else:
            s, t = info.cube.s, info.cube.t
        u, v = face_coordinate(s), face_coordinate(t)
        result.append((u, v, info.cube.folds[index], linear_fold(info.layer, u, v), size))
    return result


def fold_distance(first, second, size):
    """Distance in texels of a level of ``size`` between two folds (face, U, V), or None on different faces."""
    if first[0] != second[0]:
        return None
    return max(abs(first[1] - second[1]), abs(first[2] - second[2])) * size / ONE


DEEP_SIZE = 32
DEEP_SAMPLERS = (("point", FILTER_POINT, 1), ("bilinear", FILTER_BILINEAR, 1), ("trilinear", FILTER_TRILINEAR, 1),
                 ("anisotropic Nmax 1", FILTER_ANISOTROPIC, 1), ("anisotropic Nmax 8", FILTER_ANISOTROPIC, 8),
                 ("anisotropic Nmax 16", FILTER_ANISOTROPIC, 16))


def toward(face, edge):
    """Unit tangent of ``face`` pointing across ``edge``, and the tangent along it."""
    _, s_axis, t_axis = cubes.FACE_FRAMES[face]
    across, along = (s_axis, t_axis) if edge in ("s0", "s1") else (t_axis, s_axis)
    return cubes.scale(across, -1.0 if edge in ("s0", "t0") else 1.0), along


def edge_lane(rng, face, edge, along_offset):
    """Direction and explicit derivatives of a lane 0.3 to 3 texels inside ``edge`` at ``along_offset`` half faces from
    the face centre along it, its major axis 5 to 14 texels long and within 25 degrees of the edge normal."""
    inside = rng.uniform(0.3, 3.0) / DEEP_SIZE
    across_position = inside if edge in ("s0", "t0") else 1.0 - inside
    along_position = 0.5 + along_offset / 2
    s, t = (across_position, along_position) if edge in ("s0", "s1") else (along_position, across_position)
    out, along = toward(face, edge)
    tilt = math.radians(rng.uniform(-25.0, 25.0))
    major = cubes.add(cubes.scale(out, math.cos(tilt)), cubes.scale(along, math.sin(tilt)))
    minor = cubes.add(cubes.scale(out, -math.sin(tilt)), cubes.scale(along, math.cos(tilt)))
    texel = 2.0 / DEEP_SIZE
    dx = cubes.scale(major, rng.uniform(5.0, 14.0) * texel)
    dy = cubes.scale(minor, rng.uniform(0.8, 1.5) * texel)
    return cubes.face_direction(face, s, t), dx, dy


def corner_lane(rng, face, s_edge, t_edge):
    """A lane 0.3 to 3 texels from both edges of a corner of ``face``, its major axis between the two edge normals."""
    s_inside, t_inside = (rng.uniform(0.3, 3.0) / DEEP_SIZE for _ in range(2))
    s = s_inside if s_edge == "s0" else 1.0 - s_inside
    t = t_inside if t_edge == "t0" else 1.0 - t_inside
    out_s, _ = toward(face, s_edge)
    out_t, _ = toward(face, t_edge)
    angle = math.radians(rng.uniform(0.0, 90.0))
    major = cubes.add(cubes.scale(out_s, math.cos(angle)), cubes.scale(out_t, math.sin(angle)))
    minor = cubes.add(cubes.scale(out_s, -math.sin(angle)), cubes.scale(out_t, math.cos(angle)))
    texel = 2.0 / DEEP_SIZE
    dx = cubes.scale(major, rng.uniform(5.0, 14.0) * texel)
    dy = cubes.scale(minor, rng.uniform(0.8, 1.5) * texel)
    return cubes.face_direction(face, s, t), dx, dy


def lanes_request(lanes, smp, swap):
    directions = [lane[0] for lane in lanes]
    dx, dy = [lane[1] for lane in lanes], [lane[2] for lane in lanes]
    if swap:
        dx, dy = dy, dx
    return cube_lanes(directions, dx=dx, dy=dy, smp=smp)


def deep_places():
    """(name, face, edge, second edge or None) for both sides of the twelve edges and the three faces of the eight corners."""
    places = []
    for name, faces, _ in cubes.cube_edges():
        for face, other in (faces, faces[::-1]):
            edge = next(e for e in ("s0", "s1", "t0", "t1") if cubes.ADJACENT[(face, e)] == other)
            places.append((f"edge {name} from {cubes.FACE_NAMES[face]}", face, edge, None))
    for name, faces, _ in cubes.cube_corners():
        for face in faces:
            s_edge = next(e for e in ("s0", "s1") if cubes.ADJACENT[(face, e)] in faces)
            t_edge = next(e for e in ("t0", "t1") if cubes.ADJACENT[(face, e)] in faces)
            places.append((f"corner {name} on {cubes.FACE_NAMES[face]}", face, s_edge, t_edge))
    return places


def deep_candidate(rng, face, first, second, index):
    """One request of four lanes at an edge (``second`` None) or a corner of ``face``."""
    if second is None:
        offsets = [rng.uniform(0.55, 0.95) * sign for sign in (1, -1, rng.choice((1, -1)), rng.choice((1, -1)))]
        lanes = [edge_lane(rng, face, first, offset) for offset in offsets]
    else:
        lanes = [corner_lane(rng, face, first, second) for _ in range(4)]
    return lanes_request(lanes, index, swap=rng.random() < 0.5)


def deep_purpose(trace, place, face, first, second, sampler_name, filter_mode, max_probes):
    """(problems, probes where the two folds differ, probes past two edges) of one request in the model."""
    problems = []
    differing = both_outside = far_along = 0
    for lane in range(4):
        if trace.lanes[lane].layer != face:
            problems.append(f"{place}: lane {lane} selects face {trace.lanes[lane].layer}")
        for u, v, projective, linear, size in probe_folds(trace, lane):
            distance = fold_distance(projective, linear, size)
            differing += distance is None or distance >= 1.0
            both_outside += not 0 <= u <= ONE and not 0 <= v <= ONE
            w = v if first in ("s0", "s1") else u
            outside = not 0 <= u <= ONE or not 0 <= v <= ONE
            far_along += outside and abs(w - ONE // 2) > ONE // 4
    if filter_mode == FILTER_ANISOTROPIC and max_probes > 1:
        if not differing:
            problems.append(f"{place}, {sampler_name}: no probe where the two folds differ by a texel")
        if second is None and not far_along:
            problems.append(f"{place}, {sampler_name}: no probe past the edge above 0.5 of the half face along it")
        if second is not None and not both_outside:
            problems.append(f"{place}, {sampler_name}: no probe past both edges")
    return problems, differing, both_outside


def deep_requests(tb, tries=8):
    """Requests at every place for every sampler of DEEP_SAMPLERS, with the cases that miss their purpose in the model
    and the count of probes where the two folds differ, and past two edges, per sampler. Each case takes the first of
    ``tries`` random candidates that meets its purpose, and is unmet only when none does."""
    rng = tb.rng
    requests, unmet, counts = [], [], Counter()
    for place, face, first, second in deep_places():
        for index, (sampler_name, filter_mode, max_probes) in enumerate(DEEP_SAMPLERS):
            for _ in range(tries):
                request = deep_candidate(rng, face, first, second, index)
                problems, differing, both_outside = deep_purpose(model_trace(tb, request), place, face, first, second,
                                                                 sampler_name, filter_mode, max_probes)
                if not problems:
                    break
            unmet += problems
            counts[("differing", sampler_name)] += differing
            counts[("both outside", sampler_name)] += both_outside
            requests.append(request)
    return requests, unmet, counts


def add_deep_cube(tb):
    add_cube(tb, 0, DEEP_SIZE, FORMAT_RGBA8_UNORM, "cube_probes_deep")
    for index, (_, filter_mode, max_probes) in enumerate(DEEP_SAMPLERS):
        tb.add_sampler(index, filter=filter_mode, max_probes=max_probes, probe_filter=index % 2, parameter_set=0)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_cube_probes_deep_past_edges_and_corners(dut):
    """Lanes next to both sides of all twelve edges, 0.55 to 0.95 of the half face along them from the face centre,
    and next to all eight corners on each of their three faces, with anisotropic footprints across the edges. Every
    filter mode, anisotropic with Nmax 1, 8 and 16, on 32-texel faces. With Nmax 8 and 16 the outer probes land
    where the projective fold and the linear fold differ by a texel or more, and near corners past both edges."""
    tb = CptTb(dut, "cube_probes_deep_past_edges_and_corners", latency=60)
    await tb.start()
    tb.driver.gap_probability = 0.1
    tb.monitor.ready_probability = 0.8
    add_deep_cube(tb)
    requests, unmet, counts = deep_requests(tb)
    for request in requests:
        tb.send(request)
    await tb.finish()
    for sampler_name, _, _ in DEEP_SAMPLERS:
        tb.log.info("%s: %d probes where the projective and linear folds differ by a texel or more, %d past two edges",
                    sampler_name, counts[("differing", sampler_name)], counts[("both outside", sampler_name)])
    assert len(requests) == 48 * len(DEEP_SAMPLERS), f"{len(requests)} quads, expected 24 edge sides and 24 corner faces per sampler"
    assert not unmet, f"{len(unmet)} cases miss their purpose in the model, first: {unmet[0]}"


# derivatives parallel to the direction

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cube_parallel_derivatives(dut):
    """Derivative vectors parallel to the direction give a zero footprint: the quotient-rule numerators cancel
    to the rounding level of fp32 and must not be reduced to setup precision first."""
    tb = CptTb(dut, "cube_parallel_derivatives", latency=60)
    await tb.start()
    add_cube(tb, 0, 64, FORMAT_RGBA8_UNORM, "cube_parallel_derivatives")
    await tb.apb_write(REG_PARAM + 4 * PARAMETER_SET_UNIT, UNIT_FACTORS)
    samplers = add_filter_samplers(tb, max_probes=16, parameter_set=PARAMETER_SET_UNIT)
    rng = tb.rng
    requests = []
    for _ in range(40):
        direction = tuple(rng.uniform(-1.0, 1.0) * 2.0 ** rng.uniform(-2, 2) for _ in range(3))
        direction = tuple(f32_value(f32_bits(x)) for x in direction)
        for filter_mode in (FILTER_TRILINEAR, FILTER_ANISOTROPIC):
            smp = samplers[filter_mode]
            factors = [rng.choice([1.0, -1.0, 3.7, 0.3141, 100.0, -1000.0]) for _ in range(2)]
            dx = cubes.scale(direction, factors[0])
            dy = cubes.scale(direction, factors[1])
            requests.append(cube_lanes([direction] * 4, dx=dx, dy=dy, smp=smp))
            # implicit: the four lanes on one ray
            lengths = [1.0, rng.uniform(1.001, 3.0), rng.uniform(0.3, 0.999), rng.uniform(1.5, 8.0)]
            requests.append(cube_lanes([cubes.scale(direction, k) for k in lengths], smp=smp))
    wide = []
    for request in requests:
        trace = model_trace(tb, request)
        for lane in trace.lanes:
            # zero footprint: a trilinear LOD below a quarter texel, or one anisotropic probe of radius one texel
            if (lane.lod_raw > -512 and trace.sampler.filter == FILTER_TRILINEAR) or lane.lod_raw > 0 or lane.probes > 1:
                wide.append((request, lane.lod_raw, lane.probes))
        tb.send(request)
    await tb.finish()
    assert not wide, f"{len(wide)} lanes with parallel derivatives have a footprint in the model, first lod_raw and probes {wide[0][1:]}"


# degenerate directions and face selection ties

HALF = 0x3F000000


def degenerate(direction):
    """A direction with an infinite or NaN component, or whose components all read as zero, samples its face centre."""
    if any(math.isinf(x) or math.isnan(x) for x in direction):
        return True
    return all(abs(x) < 2.0 ** -126 for x in direction)


DEGENERATE_VALUES = (0.0, -0.0, float("nan"), float("inf"), float("-inf"), 2.0 ** -130, -(2.0 ** -130), 1.0, -1.0, 0.5, -0.75)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cube_degenerate_directions(dut):
    """Zero, subnormal, NaN and infinite direction components, alone and mixed with finite lanes."""
    tb = CptTb(dut, "cube_degenerate_directions", latency=60)
    await tb.start()
    add_cube(tb, 0, 8, FORMAT_RGBA8_UNORM, "cube_degenerate")
    samplers = add_filter_samplers(tb)
    rng = tb.rng
    specials = [(0.0, 0.0, 0.0), (-0.0, -0.0, -0.0), (0.0, -0.0, 0.0), (float("nan"),) * 3, (float("nan"), 0.0, -0.0),
                (float("inf"), 0.0, 0.0), (0.0, float("-inf"), 0.0), (1.0, float("inf"), 1.0), (float("inf"), float("inf"), float("-inf")),
                (1.0, float("nan"), 0.5), (float("nan"), 1.0, 0.25), (2.0 ** -130, -(2.0 ** -130), 2.0 ** -131), (-(2.0 ** -135), 0.0, 0.0),
                (2.0 ** -130, 0.5, 0.25), (3.0e38, 3.0e38, 1.0), (1e-30, -1e-30, 1e-30)]
    disagree = []
    for direction in specials:
        trace = model_trace(tb, cube_lanes([direction] * 4, smp=samplers[FILTER_BILINEAR]))
        centre = (trace.lanes[0].cube.s, trace.lanes[0].cube.t)
        if degenerate(direction) != (centre == (HALF, HALF)):
            disagree.append((direction, centre))
        for filter_mode in FILTERS:
            ordinary = [cubes.face_direction(rng.randrange(6), rng.uniform(0.1, 0.9), rng.uniform(0.1, 0.9)) for _ in range(3)]
            tb.send(cube_lanes([direction] * 4, smp=samplers[filter_mode]))
            tb.send(cube_lanes([direction] + ordinary, smp=samplers[filter_mode]))
            tb.send(cube_lanes(ordinary[:2] + [direction] + ordinary[2:], smp=samplers[filter_mode]))
            tb.send(cube_lanes([ordinary[0]] * 4, dx=direction, dy=(0.01, 0.0, 0.02), smp=samplers[filter_mode]))
            tb.send(cube_lanes([direction] * 4, dx=(0.1, 0.0, 0.0), dy=direction, smp=samplers[filter_mode]))
    # infinite face derivatives along one axis, and a bias of -32 that keeps 16 probes, put the outer probes at
    # infinite face coordinates
    for face in range(6):
        _, s_axis, t_axis = cubes.FACE_FRAMES[face]
        direction = cubes.scale(cubes.face_direction(face, rng.uniform(0.2, 0.8), rng.uniform(0.2, 0.8)), 0.01)
        for dx, dy in ((cubes.scale(s_axis, 3.0e38), cubes.scale(t_axis, 0.001)), (cubes.scale(t_axis, -3.0e38), cubes.scale(s_axis, 0.001)),
                       (tuple(float("inf") * c for c in s_axis), cubes.scale(t_axis, 0.001))):
            for bias in (0.0, -32.0):
                tb.send(cube_lanes([direction] * 4, dx=dx, dy=dy, smp=samplers[FILTER_ANISOTROPIC], lod=bias))
    # a NaN major component with its sign bit set still selects the positive face
    for r_bits in (0xFFC00000, 0xFF800001, 0x7F800001):
        for filter_mode in FILTERS:
            request = cube_lanes([(0.0, 0.0, 0.0), (-0.0, 0.0, 0.0), (0.0, -0.0, 0.0), (0.0, 0.0, 0.0)], smp=samplers[filter_mode])
            request.r = (r_bits, r_bits, 0x80000000 | r_bits, r_bits)
            tb.send(request)
    for _ in range(120):
        lanes = [tuple(rng.choice(DEGENERATE_VALUES) for _ in range(3)) for _ in range(4)]
        explicit = rng.random() < 0.4
        pick = lambda: tuple(rng.choice(DEGENERATE_VALUES) * 0.1 for _ in range(3))
        if explicit:
            tb.send(cube_lanes(lanes, dx=[pick() for _ in range(4)], dy=[pick() for _ in range(4)], smp=rng.choice(list(samplers.values()))))
        else:
            tb.send(cube_lanes(lanes, smp=rng.choice(list(samplers.values()))))
    await tb.finish()
    assert not disagree, f"the model and the degenerate-lane rule disagree on {disagree}"


def aliasing_pairs(directions, lane):
    """Indices (0 for x, 1 for y) of the implicit pairs of a lane with A(P) <= 0 or A(Q) <= 0 on the lane's own face."""
    face = cubes.select_face(directions[lane])
    pairs = (((lane & 2) | 1, lane & 2), ((lane & 1) | 2, lane & 1))
    return [index for index, pair in enumerate(pairs) if any(cubes.major_of(face, directions[other]) <= 0 for other in pair)]


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cube_aliasing_implicit_pairs(dut):
    """Implicit quads whose neighbouring lanes lie more than a quarter turn apart on a lane's face: the lane's
    derivatives are +infinity and it takes the coarsest level."""
    tb = CptTb(dut, "cube_aliasing_implicit_pairs", latency=60)
    await tb.start()
    add_cube(tb, 0, 16, FORMAT_RGBA8_UNORM, "cube_aliasing")
    samplers = add_filter_samplers(tb)
    rng = tb.rng
    wrong = []
    aliasing = 0
    for _ in range(48):
        directions = []
        for lane in range(4):
            face = rng.randrange(6)
            directions.append(cubes.scale(cubes.face_direction(face, rng.uniform(0.05, 0.95), rng.uniform(0.05, 0.95)), 2.0 ** rng.uniform(-2, 2)))
        directions = [tuple(f32_value(f32_bits(c)) for c in direction) for direction in directions]
        expected = {lane: aliasing_pairs(directions, lane) for lane in range(4)}
        aliasing += sum(1 for pairs in expected.values() if pairs)
        for filter_mode in FILTERS:
            request = cube_lanes(directions, smp=samplers[filter_mode])
            trace = model_trace(tb, request)
            for lane, pairs in expected.items():
                derivatives = trace.lanes[lane].cube.derivatives
                if any(derivatives[i] != 0x7F800000 for i in range(4) if i // 2 in pairs):
                    wrong.append((lane, [f"{d:08x}" for d in derivatives]))
            tb.send(request)
    await tb.finish()
    tb.log.info("%d aliasing lanes", aliasing)
    assert aliasing > 20, f"only {aliasing} lanes with an aliasing pair"
    assert not wrong, f"{len(wrong)} aliasing lanes without +infinity derivatives in the model, first {wrong[0]}"


def scaled_request(request, shift):
    """The request with every direction and derivative component multiplied by 2^shift, or None when one of them
    would leave the normal fp32 range, so that the scaling is exact."""
    fields = {}
    for name in ("u", "v", "r", "dudx", "dvdx", "drdx", "dudy", "dvdy", "drdy"):
        values = []
        for bits in getattr(request, name):
            value = f32_value(bits)
            scaled = math.ldexp(value, shift)
            if value != 0 and not 2.0 ** -126 <= abs(scaled) < 2.0 ** 127:
                return None
            values.append(f32_bits(scaled))
        fields[name] = tuple(values)
    return Request(**{**request.__dict__, **fields})


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cube_scaled_directions(dut):
    """Directions and explicit derivatives scaled by powers of two from 2^-100 to 2^100 give the response of the
    unscaled quad: the numerators are rounded to 24 bits with no exponent range, and the centre and derivatives are
    quotients of them."""
    tb = CptTb(dut, "cube_scaled_directions", latency=60)
    await tb.start()
    add_cube(tb, 0, 16, FORMAT_RGBA8_UNORM, "cube_scaled")
    samplers = add_filter_samplers(tb)
    rng = tb.rng
    differ = []
    sent = 0
    for shift in (-100, -64, -40, 40, 64, 100):
        for filter_mode in FILTERS:
            for explicit in (False, True):
                for _ in range(3):
                    centre = random_direction_on_cube(rng)
                    base = located_cube_quad(rng, 16, centre, 2.0 ** rng.uniform(-1, 3), 2.0 ** rng.uniform(-1, 1), explicit,
                                             smp=samplers[filter_mode])
                    scaled = scaled_request(base, shift)
                    if scaled is None:
                        continue
                    expected = model_response(tb, base)
                    if model_response(tb, scaled) != expected:
                        differ.append((shift, FILTER_NAMES[filter_mode], explicit))
                    tb.send(base)
                    tb.send(scaled)
                    sent += 1
    await tb.finish()
    assert sent > 100, f"only {sent} quads could be scaled exactly"
    assert not differ, f"{len(differ)} scaled quads differ from the unscaled ones in the model, first {differ[0]}"


def random_direction_on_cube(rng):
    return cubes.face_direction(rng.randrange(6), rng.uniform(0.0, 1.0), rng.uniform(0.0, 1.0))


def model_response(tb, request):
    return tb.model.clone().sample(request)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cube_face_selection_ties(dut):
    """Directions with equal magnitudes on two or three axes, signed zeros on the major axis, and lanes of one quad
    on different faces."""
    tb = CptTb(dut, "cube_face_selection_ties", latency=60)
    await tb.start()
    add_cube(tb, 0, 8, FORMAT_RGBA8_UNORM, "cube_ties")
    samplers = add_filter_samplers(tb)
    rng = tb.rng
    ties = []
    for a in (1.0, -1.0):
        for b in (1.0, -1.0):
            for c in (0.5, -0.5, 1.0, -1.0, 0.0, -0.0):
                ties += [(a, b, c), (a, c, b), (c, a, b)]
    ties += [(0.75, -0.75, 0.75), (2.0 ** -126, 2.0 ** -126, 0.0), (-0.0, 1.0, -1.0), (3.0e38, -3.0e38, 3.0e38)]
    layers_seen = set()
    for tie in ties:
        for filter_mode in (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR, FILTER_ANISOTROPIC):
            # a quarter texel around the tie, lanes on up to three faces
            step = texel_step(8) / 4
            request = cube_quad(tie, (step, 0.0, -step), (0.0, -step, step), smp=samplers[filter_mode])
            trace = model_trace(tb, request)
            layers_seen |= {lane.layer for lane in trace.lanes}
            tb.send(request)
            tb.send(cube_lanes([tie] * 4, smp=samplers[filter_mode]))
            tb.send(cube_lanes([tie] * 4, dx=(step, step, 0.0), dy=(0.0, step, -step), smp=samplers[filter_mode]))
    await tb.finish()
    assert layers_seen == set(range(6)), f"the tie quads reach faces {sorted(layers_seen)} in the model, expected all six"


# placement and fill errors per copy

# outcomes of the victim choice that one burst may keep
OUTCOME_LIMIT = 64


def needs_victim(residency, trace):
    """True when a miss of the quad finds its set full, counting the ways that failed fills left."""
    return any(copy not in residency.copies and residency.needs_way(copy) for lookups in passes(trace) for copy in lookups)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_cube_fill_error_per_copy(dut):
    """Bursts of edge and corner quads on cold RGBA8, RGBA16F and BC1 cubes, each burst with a failed fill of one copy
    that it fetches once: the lines fetched and the error flag of every quad against the placement model. A miss in a
    set that the ways of failed fills and the lines of earlier bursts fill may take any of them, so every outcome of
    the victim choice is kept until the observations rule it out."""
    tb = CptTb(dut, "cube_fill_error_per_copy", latency=160)
    await tb.start()
    tb.axi.reorder = True
    shapes = ((FORMAT_RGBA8_UNORM, 16), (FORMAT_RGBA16F, 10), (FORMAT_BC1, 12))
    for tex, (fmt, size) in enumerate(shapes):
        add_cube(tb, tex, size, fmt, f"cube_fill_error_per_copy_{tex}")
    tb.add_sampler(0, filter=FILTER_BILINEAR)
    tb.add_sampler(1, filter=FILTER_TRILINEAR)
    tb.add_sampler(2, filter=FILTER_ANISOTROPIC, max_probes=4)
    edges = [point for _, _, point in cubes.cube_edges()]
    corners = [direction for _, _, direction in cubes.cube_corners()]
    candidates = [Residency()]
    injected = 0
    error_quads = 0
    corner_placed = 0
    victim_quads = 0
    left_out = Counter()
    for burst in range(16):
        if burst % 4 == 0:
            await tb.invalidate(INVALIDATE_TEXELS)
            candidates = [Residency()]
            tex = (burst // 4) % len(shapes)
        fmt, size = shapes[tex]
        requests, traces = [], []
        runs = list(candidates)
        for _ in range(24):
            if len(requests) == 6:
                break
            centre = tb.rng.choice(edges)(tb.rng.uniform(-0.8, 0.8)) if tb.rng.random() < 0.6 else tb.rng.choice(corners)
            smp = tb.rng.randrange(3)
            request = located_cube_quad(tb.rng, size, centre, 2.0 if smp == 2 else 0.7, 0.7, explicit=tb.rng.random() < 0.5, smp=smp, tex=tex,
                                        lod=0.5 if smp == 1 else 0.0)
            trace = model_trace(tb, request)
            # a quad whose miss may wait for a fill of its own burst would look failed copies up after their fills end,
            # and one with too many victim choices cannot be followed
            try:
                following = {branch.state(): branch for run in runs for branch, _ in run.access_choices(trace, OUTCOME_LIMIT)}
            except EvictionError as error:
                left_out["outcomes" if "outcomes" in str(error) else "wait"] += 1
                continue
            if len(following) > OUTCOME_LIMIT:
                left_out["outcomes"] += 1
                continue
            victim_quads += any(needs_victim(run, trace) for run in runs)
            runs = list(following.values())
            requests.append(request)
            traces.append(trace)

        # fail a line that this burst fetches exactly once in every outcome, so that the block and the model fail one fill
        plans = [(candidate, run) for candidate in candidates for run in burst_runs(candidate, traces)]
        fetched_by = [Counter(entry.line for entry in run.fill_log[len(candidate.fill_log):]) for candidate, run in plans]
        once = sorted(line for line in fetched_by[0] if all(fetched[line] == 1 for fetched in fetched_by))
        if once:
            line = tb.rng.choice(once)
            tb.axi.inject(line * LINE_BYTES, beat=tb.rng.randrange(2), response=tb.rng.choice([RESP_SLVERR, RESP_DECERR]))
            for candidate in candidates:
                candidate.fail_next_fill(line)
            injected += 1
        outcomes, patterns, fills = [], [], []
        for start in candidates:
            for outcome, pattern in burst_runs(start, traces, patterns=True):
                outcomes.append(outcome)
                patterns.append(pattern)
                fills.append(Counter(entry.line for entry in outcome.fill_log[len(start.fill_log):]))

        fills_before = len(tb.axi.fills())
        completed_before = len(tb.scoreboard.completed)
        for index, (request, trace) in enumerate(zip(requests, traces)):
            predicted = {pattern[index] for pattern in patterns}
            corner_placed += any(footprint.corner_placed for footprint in footprints(trace))
            tb.send(request, expect=None if predicted == {False} else "error" if predicted == {True} else "either")
        await tb.drain()
        seen = Counter(entry[2] // LINE_BYTES for entry in tb.axi.fills()[fills_before:])
        observed = [done.response.error for done in tb.scoreboard.completed[completed_before:]]
        error_quads += sum(observed)
        kept = [outcome for outcome, pattern, counter in zip(outcomes, patterns, fills) if pattern == observed and counter == seen]
        assert kept, (f"burst {burst}: fetched {dict(seen)} with errors {observed}, placement model allows "
                      f"{[(dict(counter), pattern) for counter, pattern in zip(fills, patterns)]}")
        distinct = {}
        for outcome in kept:
            outcome.settle()
            distinct.setdefault((frozenset(outcome.copies.items()), frozenset((+outcome.dead).items())), outcome)
        candidates = list(distinct.values())
        tb.log.info("burst %d: %d quads, fetched %d lines, errors %s, %d of %d outcomes kept", burst, len(requests), sum(seen.values()),
                    "".join("E" if error else "." for error in observed), len(kept), len(outcomes))
    await tb.finish()
    tb.log.info("%d failed fills, %d quads saw one, %d corner-placed quads, %d quads with a miss in a full set, quads left out "
                "because a miss could wait for a fill of its own burst: %d, because of more than %d outcomes: %d", injected, error_quads,
                corner_placed, victim_quads, left_out["wait"], OUTCOME_LIMIT, left_out["outcomes"])
    assert not tb.axi.injections, "an injected fill error was never used"
    assert injected >= 10, f"only {injected} bursts had a line fetched once to fail"
    assert error_quads > 0 and corner_placed > 0, "no quad saw a failed copy or no quad was corner-placed"
    assert victim_quads > 0, "no miss found its set full, so the ways of failed fills were never needed"


# reset

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cube_reset_mid_traffic(dut):
    """rst_n asserted while cube quads wait behind a descriptor miss, so that cube records are queued, and later with
    fills in flight; cube traffic after the last reset is checked against the model."""
    tb = CptTb(dut, "cube_reset_mid_traffic", latency=120)
    for round_index, wait in enumerate((12, 40, 180)):
        await tb.start()
        tb.driver.gap_probability = 0.1
        tb.monitor.ready_probability = 0.6
        tb.axi.reorder = True
        add_cube(tb, 0, 16, FORMAT_RGBA8_UNORM, f"cube_reset_round_{round_index}")
        samplers = random_cube_samplers(tb)
        for _ in range(60):
            tb.send(random_cube_quad(tb.rng, 16, 0, tb.rng.choice(samplers), 5))
        await tb.cycles(wait)
        abandoned = len(tb.scoreboard.outstanding)
        assert abandoned, "no cube quads in flight at the reset point"
        tb.log.info("round %d: reset %d cycles into traffic with %d quads outstanding and %d reads pending", round_index, wait,
                    abandoned, len(tb.axi.pending))
        await tb.reset(configure=False)
    await tb.start()
    add_cube(tb, 0, 16, FORMAT_RGBA8_UNORM, "cube_reset_final")
    samplers = random_cube_samplers(tb)
    for _ in range(80):
        tb.send(random_cube_quad(tb.rng, 16, 0, tb.rng.choice(samplers), 5))
    await tb.finish()


# constant colours

CONSTANT_CASES = (
    (FORMAT_RGBA8_UNORM, 0x80FF4010),
    (FORMAT_RGBA8_SNORM, 0x7F81C033),
    (FORMAT_RGBA8_SRGB, 0x40A0E0FF),
    (FORMAT_RGB10A2, 0xC00FF3FF),
    (FORMAT_RG16, 0xFFFF1234),
    (FORMAT_RGBA16F, 0x3C00_B800_0001_7BFF),
    (FORMAT_R32F, f32_bits(-3.140625)),
    (FORMAT_R32F, 0x3EAAAAAB),
    (FORMAT_BC1, textures.bc1_block(textures.rgb565(31, 40, 3), textures.rgb565(2, 17, 29), [2] * 16)),
    (FORMAT_BC1, textures.bc1_block(0x1234, 0xFEDC, [3] * 16)),
    (FORMAT_BC3, textures.bc3_block(textures.bc4_block(200, 17, [4] * 16), textures.bc1_block(0x1234, 0xFEDC, [3] * 16))),
    (FORMAT_BC4, textures.bc4_block(3, 250, [3] * 16)),
    (FORMAT_BC5, textures.bc5_block(textures.bc4_block(255, 1, [7] * 16), textures.bc4_block(77, 77, [5] * 16))),
)
CONSTANT_SIZES = (1, 3, 8, 13)


def lane_colour(fmt, code):
    """Expected lane of a constant texture: the decoded colour, or the fp32 value for R32F (-0 returns +0)."""
    channels = element_colour(fmt, code)
    if fmt == FORMAT_R32F:
        value = 0 if channels[0] == 0x80000000 else channels[0]
        return (value & 0xFFFF, value >> 16, 0, 0)
    return tuple(0 if half == 0x8000 else half for half in channels)


async def constant_cubes(tb, filters, count):
    tb.driver.gap_probability = 0.2
    tb.monitor.ready_probability = 0.8
    colours = {}
    samplers = []
    tex = 0
    for fmt, code in CONSTANT_CASES:
        for size in CONSTANT_SIZES:
            add_element_texture(tb, tex, size, size, constant_element(fmt, code), fmt, kind=TYPE_CUBE, layers=6)
            colours[tex] = (lane_colour(fmt, code), size)
            tex += 1
    for index, filter_mode in enumerate(filters * 4):
        tb.add_sampler(index, filter=filter_mode, probe_filter=index % 2, wrap_u=index % 4, wrap_v=(index + 1) % 4,
                       lod_bias=(index * 37) % 512 - 256, max_probes=1 + (index * 5) % 16, parameter_set=index % 4)
        samplers.append(index)
    for _ in range(count):
        index = tb.rng.randrange(tex)
        size = colours[index][1]
        tb.send(random_cube_quad(tb.rng, size, index, tb.rng.choice(samplers), size.bit_length()))
    await tb.finish()
    assert_constant_colours(tb, colours, "cube")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cube_constant_colour(dut):
    """Constant cube maps in every format return their exact colour in point, bilinear and trilinear filtering."""
    tb = CptTb(dut, "cube_constant_colour", latency=40)
    await tb.start()
    await constant_cubes(tb, (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR), 200)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_cube_constant_colour_anisotropic(dut):
    """The same with anisotropic filtering, every parameter set and probe filter."""
    tb = CptTb(dut, "cube_constant_colour_anisotropic", latency=40)
    await tb.start()
    await constant_cubes(tb, (FILTER_ANISOTROPIC,), 120)


# random traffic per format

def random_cube_samplers(tb, first=0):
    """Samplers over every filter and probe filter, several maxProbes, parameter sets and LOD controls."""
    indices = []
    for offset in range(16):
        filter_mode = FILTERS[offset % 4]
        tb.add_sampler(first + offset, filter=filter_mode, probe_filter=(offset // 4) % 2, max_probes=(1, 4, 8, 16)[(offset // 2) % 4],
                       parameter_set=offset % 4, wrap_u=offset % 4, wrap_v=(offset // 4) % 4, lod_bias=(offset * 53) % 600 - 300,
                       min_lod=(offset % 3) * 64, max_lod=0xFFF - (offset % 2) * 3500, border=(0x3F800000,) * 4)
        indices.append(first + offset)
    return indices


def error_beats(tb, requests, rng, count=3):
    """Beats of lines that ``count`` of the requests read in the model, marked to fail every fill of their line."""
    marked = []
    for request in rng.sample(requests, count):
        trace = model_trace(tb, request)
        if trace.error or not trace.lines:
            continue
        beat = rng.choice(trace.lines) * LINE_BYTES + 32 * rng.randrange(2)
        tb.memory.set_error(beat, rng.choice([RESP_SLVERR, RESP_DECERR]))
        marked.append(beat)
    return marked


async def random_cube_traffic(dut, name, fmt, size, phases=3, per_phase=RANDOM_PER_PHASE):
    """Random cube quads against the model with request gaps, response backpressure, reordered fills, a fill error
    phase and an invalidate under traffic in every phase."""
    tb = CptTb(dut, name, latency=100)
    await tb.start()
    stress(tb)
    levels = size.bit_length()
    texture = add_cube(tb, 0, size, fmt, name)
    add_cube(tb, 1, size, fmt, name + "_other")
    samplers = random_cube_samplers(tb)
    rng = tb.rng
    errors = 0
    for phase in range(phases):
        await tb.drain()
        # the cache holds nothing from before the marks, so every reader of a marked line sees the error
        await tb.invalidate(INVALIDATE_TEXELS)
        requests = [random_cube_quad(rng, size, rng.choice([0, 0, 0, 1]), rng.choice(samplers), levels) for _ in range(per_phase)]
        marked = error_beats(tb, requests, rng) if phase % 2 == 1 else []
        for request in requests:
            tb.send(request)
        await tb.cycles(rng.randrange(60, 200))
        kind = phase % 3
        if kind == 0:
            mask = INVALIDATE_TEXELS

            def change(memory, phase=phase):
                write_face(memory, texture, fmt, PATTERNS[fmt](f"{name}_rewrite_{phase}"), phase % 6)
        elif kind == 1:
            mask = INVALIDATE_TEXTURES

            def change(memory):
                first, second = memory.read(tb.model.texture_address(0), 64), memory.read(tb.model.texture_address(1), 64)
                memory.write(tb.model.texture_address(0), second)
                memory.write(tb.model.texture_address(1), first)
        else:
            mask = INVALIDATE_SAMPLERS
            target = rng.choice(samplers)

            def change(memory, target=target):
                sampler = SamplerDescriptor.unpack(memory.read(tb.model.sampler_address(target), 32))
                sampler.filter = (sampler.filter + 1) % 4
                memory.write(tb.model.sampler_address(target), sampler.pack())
        in_flight = len(tb.scoreboard.outstanding)
        tb.scoreboard.open_window(mask, memory_change=change)
        await tb.invalidate(mask)
        tb.scoreboard.close_window(mask)
        tb.log.info("phase %d: invalidate %d with %d quads in flight, %d lines marked to fail", phase, mask, in_flight, len(marked))
        await tb.drain()
        errors += sum(1 for done in tb.scoreboard.completed[-per_phase:] if done.response.error)
        for beat in marked:
            tb.memory.clear_error(beat)
    await tb.finish()
    tb.log.info("%d responses, %d with the error flag", len(tb.scoreboard.completed), errors)
    await tb.apb_read(REG_ERROR, tb.model.error)
    assert errors > 0, "no quad read a line marked to fail"


def write_face(memory, texture, fmt, generator, face):
    """Rewrite level 0 of one face with new element codes, one element at a time."""
    size = element_size(fmt)
    step = 4 if is_block_compressed(fmt) else 1
    width, height = texture.level_size(0)
    codes = generator(0, face, width, height)
    rows, columns = len(codes), len(codes[0])
    for ey in range(rows):
        for ex in range(columns):
            memory.write(texture.texel_address(0, face, ex * step, ey * step), int(codes[ey][ex]).to_bytes(size, "little"))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_cube_random_rgba8(dut):
    await random_cube_traffic(dut, "cube_random_rgba8_a", FORMAT_RGBA8_UNORM, 16)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_cube_random_rgba16f(dut):
    await random_cube_traffic(dut, "cube_random_rgba16f_a", FORMAT_RGBA16F, 12)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_cube_random_r32f(dut):
    await random_cube_traffic(dut, "cube_random_r32f_a", FORMAT_R32F, 16)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_cube_random_bc1(dut):
    await random_cube_traffic(dut, "cube_random_bc1_a", FORMAT_BC1, 32)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_cube_random_bc3(dut):
    await random_cube_traffic(dut, "cube_random_bc3_a", FORMAT_BC3, 20)
