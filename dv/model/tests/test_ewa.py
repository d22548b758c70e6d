import functools
import math

import numpy as np
import pytest

from aniso_scenes import LEVELS, PATTERNS, PROBE_FILTERS, PARAMETER_SETS, SIZE, footprints, model_samples, scene_model, textures
from model.ewa import ewa_level, ewa_sample, footprint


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


def test_ewa_level_choice():
    assert ewa_level(1.0, 7) == 0 and ewa_level(2.9, 7) == 0
    assert ewa_level(3.0, 7) == 1 and ewa_level(5.9, 7) == 1 and ewa_level(6.0, 7) == 2
    assert ewa_level(1000.0, 7) == 6

# mean error of the anisotropic modes against the float reference

BOUNDS = {"high quality": 0.02, "high efficiency": 0.03, "custom nearest": 0.03, "custom ceiling": 0.03}

# modes that missed their bound, with the measured figure
MISSES = {
    ("high quality", "bilinear"): "mean absolute error 0.0177, 0.0189, 0.0201, 0.0011 (R, G, B, A), blue above the 0.02 bound",
}


@functools.lru_cache(maxsize=None)
def scene(pattern):
    chain = textures.box_chain(PATTERNS[pattern], SIZE, SIZE, LEVELS)
    levels = [textures.rgba8_float(codes) for codes in chain]
    points = footprints(f"ewa_points_{pattern}")
    reference = np.array([ewa_sample(levels, *point) for point in points])
    return chain, points, reference


def mode_cases():
    for preset in BOUNDS:
        for probe_filter in PROBE_FILTERS:
            marks = []
            if (preset, probe_filter) in MISSES:
                marks.append(pytest.mark.xfail(strict=True, reason=MISSES[(preset, probe_filter)]))
            yield pytest.param(preset, probe_filter, marks=marks, id=f"{preset.replace(' ', '_')}-{probe_filter}")


@pytest.mark.parametrize("preset,probe_filter", list(mode_cases()))
def test_mean_error_against_ewa(preset, probe_filter, ewa_table):
    parameter_set = PARAMETER_SETS[preset][0]
    smp = 4 * PROBE_FILTERS[probe_filter] + parameter_set
    errors = []
    for pattern in PATTERNS:
        chain, points, reference = scene(pattern)
        results = model_samples(scene_model(chain), smp, points)
        errors.append(np.abs(results - reference))
    mean = np.concatenate(errors).mean(axis=0)
    bound = BOUNDS[preset]
    ewa_table.append((preset, probe_filter, mean, bound))
    assert mean.max() <= bound, f"{preset} {probe_filter}: mean absolute error {np.round(mean, 4)} above {bound}"
