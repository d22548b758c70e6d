import functools
import math

import numpy as np
import pytest

from aniso_scenes import PATTERNS, PARAMETER_SETS, PROBE_FILTERS, seeded
from model import CptModel, Request, SamplerDescriptor, TextureDescriptor
from model.cube import FACE_POSITIVE_X, ONE, fold_probe
from model.descriptors import FILTER_ANISOTROPIC, TYPE_CUBE
from model.ewa import FACE_FRAMES, cube_face_of, cube_footprint, ewa_cube_sample, ewa_sample
from model.fp import f16_value, f32_bits, f32_value

from cases import textures

TEXTURE_TABLE = 0x10
SAMPLER_TABLE = 0x20
TEXTURE_BASE = 0x1000

SIZE = 64
LEVELS = 7

BOUNDS = {"high quality": 0.02, "high efficiency": 0.03, "custom nearest": 0.03, "custom ceiling": 0.03}
# the custom sets are measured on 2D textures only, to keep the run short
PRESETS = ("high quality", "high efficiency")
PLACES = ("inside", "edge", "edge far along", "corner")

# modes and places that missed their bound, with the measured figure
MISSES = {
    ("high quality", "bilinear", "corner"): "mean absolute error 0.0182, 0.0204, 0.0207, 0.0003 (R, G, B, A), green and blue above the 0.02 bound",
}


def face_image(pattern, face):
    """Face ``face`` of a cube made from a test pattern: the pattern turned and shifted per face, so seams differ."""
    codes = np.asarray(PATTERNS[pattern](0, 0, SIZE, SIZE), dtype=np.uint32)
    codes = np.rot90(codes, k=face % 4)
    return np.roll(codes, shift=(7 * face, 11 * face), axis=(0, 1))


@functools.lru_cache(maxsize=None)
def cube_chains(pattern):
    """RGBA8 codes and float images of the six faces, each with a box-filtered chain."""
    codes = []
    images = []
    for face in range(6):
        image = face_image(pattern, face)
        chain = textures.box_chain(lambda level, layer, width, height, image=image: image, SIZE, SIZE, LEVELS)
        codes.append(chain)
        images.append([textures.rgba8_float(level) for level in chain])
    return codes, images


def cube_model(codes):
    """Model holding one RGBA8 cube map (descriptor 0) and the samplers of ``aniso_scenes``."""
    model = CptModel()
    model.tex_base = TEXTURE_TABLE
    model.smp_base = SAMPLER_TABLE
    texture = TextureDescriptor(base=TEXTURE_BASE, width=SIZE, height=SIZE, levels=LEVELS, kind=TYPE_CUBE, layers=6)
    offset = 0
    for level in range(LEVELS):
        texture.level_offsets[level] = offset
        offset += (texture.level_bytes(level) + 255) // 256
    texture.layer_stride = offset
    model.memory.write(model.texture_address(0), texture.pack())
    for face in range(6):
        for level in range(LEVELS):
            model.memory.write(texture.level_start(level, face), tiled(codes[face][level]))
    for parameter_set, value in [item for item in PARAMETER_SETS.values() if item[1] is not None]:
        assert not model.apb_write(0x20 + 4 * parameter_set, value)
    for probe_filter in (0, 1):
        for parameter_set in range(4):
            sampler = SamplerDescriptor(filter=FILTER_ANISOTROPIC, probe_filter=probe_filter, max_probes=16,
                                        parameter_set=parameter_set)
            model.memory.write(model.sampler_address(4 * probe_filter + parameter_set), sampler.pack())
    return model


def tiled(codes):
    height, width = codes.shape
    rows, columns = (height + 3) // 4, (width + 3) // 4
    padded = np.zeros((rows * 4, columns * 4), dtype="<u4")
    padded[:height, :width] = codes
    return padded.reshape(rows, 4, columns, 4).transpose(0, 2, 1, 3).tobytes()


def fp32(values):
    return tuple(f32_value(f32_bits(value)) for value in values)


def place_point(rng, place):
    """Face coordinates (s, t) of a footprint centre, up to three texels from an edge or a corner for those places."""
    near = lambda: rng.choice((rng.uniform(0.2, 3.0), SIZE - rng.uniform(0.2, 3.0))) / SIZE
    if place == "inside":
        return rng.uniform(0.25, 0.75), rng.uniform(0.25, 0.75)
    if place == "edge":
        along = rng.uniform(0.3, 0.7)
    elif place == "edge far along":
        # along-edge position above 0.5 of the half face from the face centre, where a linear fold would err most
        along = 0.5 + rng.choice((-1, 1)) * rng.uniform(0.25, 0.47)
    else:
        return near(), near()
    return (near(), along) if rng.random() < 0.5 else (along, near())


def cube_footprints(name, place, angles=4, ratios=(1, 2, 4, 8, 16), minors=(1.0, 2.5)):
    """(direction, d/dx, d/dy) of footprints whose face-space ellipse has the given radii in level 0 texels."""
    rng = seeded(name)
    points = []
    for index in range(angles):
        angle = math.pi * (index + rng.random()) / angles
        for ratio in ratios:
            for minor in minors:
                face = rng.randrange(6)
                normal, s_axis, t_axis = FACE_FRAMES[face]
                s, t = place_point(rng, place)
                major = ratio * minor
                x = (major * math.cos(angle), major * math.sin(angle))
                y = (-minor * math.sin(angle), minor * math.cos(angle))
                if rng.random() < 0.5:
                    x, y = y, x
                direction = normal + (2 * s - 1) * s_axis + (2 * t - 1) * t_axis
                # a tangent vector 2 ds s_axis + 2 dt t_axis of a direction with A = 1 has ds and dt as its derivatives
                ddx = 2 * x[0] / SIZE * s_axis + 2 * x[1] / SIZE * t_axis
                ddy = 2 * y[0] / SIZE * s_axis + 2 * y[1] / SIZE * t_axis
                points.append((fp32(direction), fp32(ddx), fp32(ddy)))
    return points


def model_cube_samples(model, smp, points):
    results = []
    for first in range(0, len(points), 4):
        group = points[first:first + 4]
        group = group + [group[-1]] * (4 - len(group))
        request = Request.from_floats([p[0][0] for p in group], [p[0][1] for p in group], r=[p[0][2] for p in group], smp=smp,
                                      dudx=[p[1][0] for p in group], dvdx=[p[1][1] for p in group], drdx=[p[1][2] for p in group],
                                      dudy=[p[2][0] for p in group], dvdy=[p[2][1] for p in group], drdy=[p[2][2] for p in group])
        response = model.sample(request)
        assert not response.error
        for lane in range(min(4, len(points) - first)):
            results.append([f16_value(half) for half in response.lanes[lane]])
    return np.array(results)


@functools.lru_cache(maxsize=None)
def cube_scene(pattern, place):
    codes, images = cube_chains(pattern)
    points = cube_footprints(f"ewa_cube_{pattern}_{place}", place)
    reference = np.array([ewa_cube_sample(images, *point) for point in points])
    return codes, points, reference


# the reference itself


def test_cube_footprint_matches_the_face_coordinates():
    """The float projection agrees with the placement of the test directions on every face."""
    rng = seeded("ewa cube frames")
    for face in range(6):
        normal, s_axis, t_axis = FACE_FRAMES[face]
        for _ in range(20):
            s, t = rng.uniform(0.01, 0.99), rng.uniform(0.01, 0.99)
            direction = 1.7 * (normal + (2 * s - 1) * s_axis + (2 * t - 1) * t_axis)
            ddx = 0.3 * s_axis - 0.1 * t_axis
            got = cube_footprint(direction, ddx, 0.2 * t_axis)
            assert got[0] == face and cube_face_of(direction) == face
            assert abs(got[1] - s) < 1e-12 and abs(got[2] - t) < 1e-12
            assert abs(got[3] - 0.3 / 1.7 / 2) < 1e-12 and abs(got[4] + 0.1 / 1.7 / 2) < 1e-12


def test_cube_reference_inside_a_face_is_the_plane_reference():
    """Away from the edges the cube reference equals the 2D reference on that face."""
    _, images = cube_chains("bricks")
    for direction, ddx, ddy in cube_footprints("ewa cube inside check", "inside", angles=2, ratios=(1, 4), minors=(1.0,)):
        face, s, t, dsdx, dtdx, dsdy, dtdy = cube_footprint(direction, ddx, ddy)
        cube = ewa_cube_sample(images, direction, ddx, ddy)
        plane = ewa_sample(images[face], s, t, dsdx, dtdx, dsdy, dtdy)
        assert np.allclose(cube, plane, atol=1e-9), f"face {face} at ({s:.3f}, {t:.3f})"


def test_cube_reference_constant():
    """A constant cube returns its colour on edges and corners, where three faces meet."""
    images = [[np.full((SIZE >> level, SIZE >> level, 4), 0.375) for level in range(LEVELS)] for _ in range(6)]
    for place in ("edge", "corner"):
        for point in cube_footprints(f"ewa cube constant {place}", place, angles=2):
            assert np.allclose(ewa_cube_sample(images, *point), 0.375)


def test_d2_projection_figures():
    """The reference places a point 8 texels past edge s1 of +X (256 texels, 0.9 of the half face along the edge)
    at depth 7.53 and along-edge 0.847 on -Z, the figures of design review case D2."""
    size = 256
    s, t = 1 + 8 / size, 0.5 + 0.9 / 2
    normal, s_axis, t_axis = FACE_FRAMES[FACE_POSITIVE_X]
    direction = normal + (2 * s - 1) * s_axis + (2 * t - 1) * t_axis
    face, s_new, t_new, *_ = cube_footprint(direction, s_axis, t_axis)
    assert face == 5
    assert abs(s_new * size - 7.53) < 0.01 and abs((2 * t_new - 1) - 0.847) < 0.001


def test_d2_projective_fold_against_projection():
    """The fold of the design review's D2 point (8 texels past edge s1 of +X on a 256-texel face, 0.9 of the half face
    along the edge) lands on -Z within 1/64 texel of its projection on both axes, where the linear fold was 6.8 texels
    off along the edge."""
    size = 256
    s, t = 1 + 8 / size, 0.5 + 0.9 / 2
    face, u, v = fold_probe(FACE_POSITIVE_X, f32_bits(s), f32_bits(t))
    normal, s_axis, t_axis = FACE_FRAMES[FACE_POSITIVE_X]
    direction = normal + (2 * s - 1) * s_axis + (2 * t - 1) * t_axis
    projected_face, s_new, t_new, *_ = cube_footprint(direction, s_axis, t_axis)
    assert face == projected_face
    across = abs(u / ONE - s_new) * size
    along = abs(v / ONE - t_new) * size
    assert across < 1 / 64 and along < 1 / 64, f"fold {across:.4f} texels across and {along:.4f} along the edge from the projection"


# mean error of the anisotropic cube modes against the float reference


def mode_cases():
    for preset in PRESETS:
        for probe_filter in PROBE_FILTERS:
            for place in PLACES:
                marks = []
                if (preset, probe_filter, place) in MISSES:
                    marks.append(pytest.mark.xfail(strict=True, reason=MISSES[(preset, probe_filter, place)]))
                yield pytest.param(preset, probe_filter, place, marks=marks,
                                   id=f"{preset.replace(' ', '_')}-{probe_filter}-{place.replace(' ', '_')}")


@pytest.mark.parametrize("preset,probe_filter,place", list(mode_cases()))
def test_cube_mean_error_against_ewa(preset, probe_filter, place, ewa_table):
    parameter_set = PARAMETER_SETS[preset][0]
    smp = 4 * PROBE_FILTERS[probe_filter] + parameter_set
    errors = []
    for pattern in PATTERNS:
        codes, points, reference = cube_scene(pattern, place)
        results = model_cube_samples(cube_model(codes), smp, points)
        errors.append(np.abs(results - reference))
    mean = np.concatenate(errors).mean(axis=0)
    bound = BOUNDS[preset]
    ewa_table.append(dict(preset=preset, probe_filter=probe_filter, max_probes=16, wrap="none (cube)", region=f"cube {place}", mean=mean, bound=bound))
    assert mean.max() <= bound, f"{preset} {probe_filter} cube {place}: mean absolute error {np.round(mean, 4)} above {bound}"
