import functools
import math

import numpy as np
import pytest

from aniso_scenes import LEVELS, PATTERNS, PROBE_FILTERS, PARAMETER_SETS, SIZE, footprints, model_samples, scene_model, textures
from model.cpt_model import PARAM_RESET
from model.ewa import ewa_level, ewa_sample, footprint, wrap_index
from model.feline import float_setup
from model.texel import WRAP_CLAMP_EDGE, WRAP_MIRROR, WRAP_REPEAT


def test_ewa_constant_texture():
    levels = [np.full((16 >> level, 16 >> level, 4), 0.25) for level in range(5)]
    for angle in np.linspace(0, math.pi, 7):
        result = ewa_sample(levels, 0.3, 0.7, 4 * math.cos(angle) / 16, 4 * math.sin(angle) / 16, -0.5 * math.sin(angle) / 16, 0.5 * math.cos(angle) / 16)
        assert np.allclose(result, 0.25)


def test_ewa_averages_along_the_major_axis():
    # stripes along u average to their mean when the footprint spans many periods in u
    stripes = np.zeros((64, 64, 1))
    stripes[:, ::2, 0] = 1.0
    result = ewa_sample([stripes], 0.5, 0.5, 16 / 64, 0.0, 0.0, 1 / 64)
    assert abs(result[0] - 0.5) < 0.05


def test_footprint_radii_match_the_conic_form():
    """Radii from the singular values equal those of the A, B, C, F conic of Section 2.1."""
    for ux, vx, uy, vy in ((13.0, 0.0, 12.0, 5.0), (4.0, 1.0, -0.5, 2.0), (3.0, 0.0, 0.0, 1.0), (1.0, 2.0, 3.0, -4.0)):
        a = vx * vx + vy * vy
        b = -2.0 * (ux * vx + uy * vy)
        c = ux * ux + uy * uy
        f = a * c - b * b / 4.0
        a, b, c = a / f, b / f, c / f
        root = math.sqrt((a - c) ** 2 + b * b)
        major = math.sqrt(1.0 / ((a + c - root) / 2))
        minor = math.sqrt(1.0 / ((a + c + root) / 2))
        got_major, got_minor, _, _ = footprint(ux, vx, uy, vy)
        assert abs(got_major - major) < 1e-9 * major and abs(got_minor - minor) < 1e-9 * major


def test_ewa_mirror_is_repeat_of_the_mirrored_tile():
    """Mirror addressing of an image equals repeat addressing of the image tiled with its mirror images."""
    rng = np.random.default_rng(7)
    image = rng.random((8, 8, 1))
    tile = np.concatenate([image, image[::-1]], axis=0)
    tile = np.concatenate([tile, tile[:, ::-1]], axis=1)
    for u, v, dudx, dvdx, dudy, dvdy in ((0.02, 0.97, 3 / 8, 1 / 8, -0.5 / 8, 1 / 8), (0.5, -0.1, 0.0, 2 / 8, 1 / 8, 0.0), (1.3, 0.4, 1 / 8, 1 / 8, 1 / 8, -1 / 8)):
        mirrored = ewa_sample([image], u, v, dudx, dvdx, dudy, dvdy, wrap="mirror")
        tiled = ewa_sample([tile], u / 2, v / 2, dudx / 2, dvdx / 2, dudy / 2, dvdy / 2, wrap="repeat")
        assert np.allclose(mirrored, tiled)


def test_ewa_clamp_reads_the_edge_texels():
    """Clamp to edge replicates the first and last columns, so a footprint left of the image reads column 0 only."""
    image = np.tile(np.arange(8, dtype=np.float64)[None, :, None], (8, 1, 1))
    assert np.allclose(ewa_sample([image], -0.5, 0.5, 0.5 / 8, 0.0, 0.0, 3 / 8, wrap="clamp"), 0.0)
    assert np.allclose(ewa_sample([image], 1.5, 0.5, 0.5 / 8, 0.0, 0.0, 3 / 8, wrap="clamp"), 7.0)
    assert list(wrap_index(np.arange(-3, 11), 8, "mirror")) == [2, 1, 0, 0, 1, 2, 3, 4, 5, 6, 7, 7, 6, 5]


def test_ewa_level_choice():
    assert ewa_level(1.0, 7) == 0 and ewa_level(2.9, 7) == 0
    assert ewa_level(3.0, 7) == 1 and ewa_level(5.9, 7) == 1 and ewa_level(6.0, 7) == 2
    assert ewa_level(1000.0, 7) == 6


# mean error of the anisotropic modes against the float reference

BOUNDS = {"high quality": 0.02, "high efficiency": 0.03, "custom nearest": 0.03, "custom ceiling": 0.03}
MAX_PROBES = (16, 8, 4)
# wrap mode of the sampler, and the same addressing in the float reference
WRAPS = {"repeat": (WRAP_REPEAT, "repeat"), "mirror": (WRAP_MIRROR, "mirror"), "clamp to edge": (WRAP_CLAMP_EDGE, "clamp")}

# modes that missed their bound, with the measured figure
MISSES = {
    ("high quality", "bilinear", 16, "repeat"):
        "mean absolute error 0.0177, 0.0189, 0.0201, 0.0011 (R, G, B, A), blue above the 0.02 bound",
    ("high quality", "bilinear", 16, "clamp to edge"):
        "mean absolute error 0.0199, 0.0219, 0.0233, 0.0011 (R, G, B, A), green and blue above the 0.02 bound",
    ("high quality", "gaussian", 16, "clamp to edge"):
        "mean absolute error 0.0197, 0.0213, 0.0229, 0.0013 (R, G, B, A), green and blue above the 0.02 bound",
    ("high quality", "bilinear", 8, "repeat"):
        "mean absolute error 0.0199, 0.0214, 0.0226, 0.0011 (R, G, B, A), green and blue above the 0.02 bound",
    ("high quality", "gaussian", 8, "repeat"):
        "mean absolute error 0.0197, 0.0208, 0.0222, 0.0012 (R, G, B, A), green and blue above the 0.02 bound",
    ("high quality", "bilinear", 8, "mirror"):
        "mean absolute error 0.0198, 0.0214, 0.0226, 0.0012 (R, G, B, A), green and blue above the 0.02 bound",
    ("high quality", "gaussian", 8, "mirror"):
        "mean absolute error 0.0198, 0.0209, 0.0223, 0.0013 (R, G, B, A), green and blue above the 0.02 bound",
    ("high quality", "bilinear", 8, "clamp to edge"):
        "mean absolute error 0.0226, 0.0249, 0.0263, 0.0012 (R, G, B, A), red, green and blue above the 0.02 bound",
    ("high quality", "gaussian", 8, "clamp to edge"):
        "mean absolute error 0.0226, 0.0246, 0.0261, 0.0014 (R, G, B, A), red, green and blue above the 0.02 bound",
    ("high quality", "bilinear", 4, "repeat"):
        "mean absolute error 0.0237, 0.0249, 0.0264, 0.0015 (R, G, B, A), red, green and blue above the 0.02 bound",
    ("high quality", "gaussian", 4, "repeat"):
        "mean absolute error 0.0237, 0.0244, 0.0261, 0.0016 (R, G, B, A), red, green and blue above the 0.02 bound",
    ("high quality", "bilinear", 4, "mirror"):
        "mean absolute error 0.0235, 0.0248, 0.0264, 0.0015 (R, G, B, A), red, green and blue above the 0.02 bound",
    ("high quality", "gaussian", 4, "mirror"):
        "mean absolute error 0.0236, 0.0244, 0.0262, 0.0016 (R, G, B, A), red, green and blue above the 0.02 bound",
    ("high quality", "bilinear", 4, "clamp to edge"):
        "mean absolute error 0.0266, 0.0289, 0.0306, 0.0015 (R, G, B, A), red, green and blue above the 0.02 bound",
    ("high quality", "gaussian", 4, "clamp to edge"):
        "mean absolute error 0.0267, 0.0286, 0.0304, 0.0016 (R, G, B, A), red, green and blue above the 0.02 bound",
    ("high efficiency", "gaussian", 4, "clamp to edge"):
        "mean absolute error 0.0264, 0.0284, 0.0301, 0.0015 (R, G, B, A), blue above the 0.03 bound",
    ("custom ceiling", "bilinear", 4, "clamp to edge"):
        "mean absolute error 0.0270, 0.0293, 0.0310, 0.0016 (R, G, B, A), blue above the 0.03 bound",
    ("custom ceiling", "gaussian", 4, "clamp to edge"):
        "mean absolute error 0.0273, 0.0291, 0.0310, 0.0017 (R, G, B, A), blue above the 0.03 bound",
}


@functools.lru_cache(maxsize=None)
def scene(pattern, wrap="repeat"):
    chain = textures.box_chain(PATTERNS[pattern], SIZE, SIZE, LEVELS)
    levels = [textures.rgba8_float(codes) for codes in chain]
    points = footprints(f"ewa_points_{pattern}")
    reference = np.array([ewa_sample(levels, *point, wrap=WRAPS[wrap][1]) for point in points])
    return chain, points, reference


def mode_cases():
    for max_probes in MAX_PROBES:
        for wrap in WRAPS:
            for preset in BOUNDS:
                for probe_filter in PROBE_FILTERS:
                    key = (preset, probe_filter, max_probes, wrap)
                    marks = [pytest.mark.xfail(strict=True, reason=MISSES[key])] if key in MISSES else []
                    name = f"{preset.replace(' ', '_')}-{probe_filter}-{max_probes}-{wrap.replace(' ', '_')}"
                    yield pytest.param(*key, marks=marks, id=name)


@pytest.mark.parametrize("preset,probe_filter,max_probes,wrap", list(mode_cases()))
def test_mean_error_against_ewa(preset, probe_filter, max_probes, wrap, ewa_table):
    parameter_set = PARAMETER_SETS[preset][0]
    smp = 4 * PROBE_FILTERS[probe_filter] + parameter_set
    errors = []
    for pattern in PATTERNS:
        chain, points, reference = scene(pattern, wrap)
        results = model_samples(scene_model(chain, max_probes=max_probes, wrap=WRAPS[wrap][0]), smp, points)
        errors.append(np.abs(results - reference))
    mean = np.concatenate(errors).mean(axis=0)
    bound = BOUNDS[preset]
    ewa_table.append(dict(preset=preset, probe_filter=probe_filter, max_probes=max_probes, wrap=wrap, region="2D", mean=mean, bound=bound))
    assert mean.max() <= bound, (f"{preset} {probe_filter} maxProbes {max_probes} {wrap}: "
                                 f"mean absolute error {np.round(mean, 4)} above {bound}")


# Feline in double precision against the same reference

DOUBLE_PRESETS = ("high quality",)
DOUBLE_MISSES = {
    ("high quality", "bilinear"): "mean absolute error 0.0178, 0.0190, 0.0202, 0.0011 (R, G, B, A), blue above the 0.02 bound",
}


def float_bilinear(image, u, v, wrap, gaussian):
    """2x2 filter of one level at (u, v) in float, with bilinear or two-texel Gaussian axis weights."""
    height, width = image.shape[:2]
    x, y = u * width - 0.5, v * height - 0.5
    x0, y0 = math.floor(x), math.floor(y)
    weights = []
    for fraction in (x - x0, y - y0):
        first = 1 / (1 + math.exp(-2 * (1 - 2 * fraction))) if gaussian else 1 - fraction
        weights.append((first, 1 - first))
    xs = wrap_index(np.array([x0, x0 + 1]), width, wrap)
    ys = wrap_index(np.array([y0, y0 + 1]), height, wrap)
    return sum(image[ys[j], xs[i]] * weights[0][i] * weights[1][j] for i in (0, 1) for j in (0, 1))


def float_feline_sample(levels, point, parameters, max_probes, wrap, gaussian):
    """One lane of Feline from ``float_setup``: exact probe positions and weights, trilinear between the two levels
    around the log2 of the widened minor radius."""
    u, v, dudx, dvdx, dudy, dvdy = point
    probes, _, _, _, lod, single, step, weights = float_setup(dudx, dvdx, dudy, dvdy, SIZE, SIZE, max_probes, parameters)
    if single:
        probes, step, weights = 1, (0.0, 0.0), [1.0]
    lod = min(max(lod, 0.0), len(levels) - 1)
    level = int(math.floor(lod))
    blend = lod - level
    total = np.zeros(levels[0].shape[2])
    for weight, n in zip(weights, range(-(probes - 1), probes, 2)):
        position = (u + n / 2 * step[0] / SIZE, v + n / 2 * step[1] / SIZE)
        value = (1 - blend) * float_bilinear(levels[level], *position, wrap, gaussian)
        if blend > 0:
            value = value + blend * float_bilinear(levels[level + 1], *position, wrap, gaussian)
        total = total + weight * value
    return total


def double_cases():
    for preset in DOUBLE_PRESETS:
        for probe_filter in PROBE_FILTERS:
            marks = [pytest.mark.xfail(strict=True, reason=DOUBLE_MISSES[(preset, probe_filter)])] if (preset, probe_filter) in DOUBLE_MISSES else []
            yield pytest.param(preset, probe_filter, marks=marks, id=f"{preset.replace(' ', '_')}-{probe_filter}")


@pytest.mark.parametrize("preset,probe_filter", list(double_cases()))
def test_double_precision_feline_against_ewa(preset, probe_filter, ewa_table):
    """Feline in double precision at maxProbes 16 with repeat wrapping, beside the fixed-point model of the same
    case, to tell the error of the algorithm from that of the arithmetic."""
    parameters = PARAM_RESET[PARAMETER_SETS[preset][0]]
    errors = []
    for pattern in PATTERNS:
        chain, points, reference = scene(pattern)
        levels = [textures.rgba8_float(codes) for codes in chain]
        results = np.array([float_feline_sample(levels, point, parameters, 16, "repeat", probe_filter == "gaussian") for point in points])
        errors.append(np.abs(results - reference))
    mean = np.concatenate(errors).mean(axis=0)
    bound = BOUNDS[preset]
    ewa_table.append(dict(preset=preset, probe_filter=probe_filter, max_probes=16, wrap="repeat", region="2D, double", mean=mean, bound=bound))
    assert mean.max() <= bound, f"{preset} {probe_filter} in double precision: mean absolute error {np.round(mean, 4)} above {bound}"
