import math

import numpy as np

from model.ewa import ewa_sample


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
