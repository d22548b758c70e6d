import hashlib
import math
import random
import sys
from pathlib import Path

import numpy as np

from model import CptModel, Request, SamplerDescriptor, TextureDescriptor
from model.descriptors import FILTER_ANISOTROPIC
from model.fp import f16_value, f32_bits, f32_value
from model.texel import WRAP_REPEAT

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tests"))
from cases import textures  # noqa: E402

TEXTURE_TABLE = 0x10
SAMPLER_TABLE = 0x20
TEXTURE_BASE = 0x1000

SIZE = 64
LEVELS = 7

PATTERNS = {
    "checkerboard": textures.checkerboard(cell=2),
    "curved lines": textures.curved_line(thickness=2.0),
    "bricks": textures.brick(seed="ewa_bricks"),
    "text": textures.text(),
}

# parameter sets: the two presets at reset and two custom sets written over PARAM2 and PARAM3
PARAMETER_SETS = {
    "high quality": (0, None),
    "high efficiency": (1, None),
    "custom nearest": (2, 0x10040100),
    "custom ceiling": (3, (1 << 31) | (320 << 20) | (320 << 10) | 256),
}
PROBE_FILTERS = {"bilinear": 0, "gaussian": 1}


def seeded(name):
    return random.Random(int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little"))


def tiled(codes):
    height, width = codes.shape
    rows, columns = (height + 3) // 4, (width + 3) // 4
    padded = np.zeros((rows * 4, columns * 4), dtype="<u4")
    padded[:height, :width] = codes
    return padded.reshape(rows, 4, columns, 4).transpose(0, 2, 1, 3).tobytes()


def scene_model(chain, max_probes=16, wrap=WRAP_REPEAT, extra_params=()):
    """Model holding one RGBA8 texture (descriptor 0) and a sampler per parameter set and probe filter.

    Sampler 4 * probe_filter + parameter_set is anisotropic with repeat wrapping.
    """
    model = CptModel()
    model.tex_base = TEXTURE_TABLE
    model.smp_base = SAMPLER_TABLE
    height, width = chain[0].shape
    texture = TextureDescriptor(base=TEXTURE_BASE, width=width, height=height, levels=len(chain))
    offset = 0
    for level in range(len(chain)):
        texture.level_offsets[level] = offset
        offset += (texture.level_bytes(level) + 255) // 256
    texture.layer_stride = offset
    model.memory.write(model.texture_address(0), texture.pack())
    for level, codes in enumerate(chain):
        model.memory.write(texture.level_start(level, 0), tiled(codes))
    for parameter_set, value in [item for item in PARAMETER_SETS.values() if item[1] is not None] + list(extra_params):
        assert not model.apb_write(0x20 + 4 * parameter_set, value)
    for probe_filter in (0, 1):
        for parameter_set in range(4):
            sampler = SamplerDescriptor(filter=FILTER_ANISOTROPIC, probe_filter=probe_filter, max_probes=max_probes,
                                        parameter_set=parameter_set, wrap_u=wrap, wrap_v=wrap)
            model.memory.write(model.sampler_address(4 * probe_filter + parameter_set), sampler.pack())
    return model


def footprints(name, angles=12, ratios=(1, 2, 4, 8, 16), minors=(1.0, 2.5)):
    """Sample points (u, v, dudx, dvdx, dudy, dvdy) in normalised units, fp32-exact."""
    rng = seeded(name)
    points = []
    for index in range(angles):
        angle = math.pi * (index + rng.random()) / angles
        for ratio in ratios:
            for minor in minors:
                major = ratio * minor
                x = (major * math.cos(angle), major * math.sin(angle))
                y = (-minor * math.sin(angle), minor * math.cos(angle))
                if rng.random() < 0.5:
                    x, y = y, x
                values = (rng.random(), rng.random(), x[0] / SIZE, x[1] / SIZE, y[0] / SIZE, y[1] / SIZE)
                points.append(tuple(f32_value(f32_bits(value)) for value in values))
    # the skewed (13,0) and (12,5) footprint at a few places
    for _ in range(8):
        values = (rng.random(), rng.random(), 13 / SIZE, 0.0, 12 / SIZE, 5 / SIZE)
        points.append(tuple(f32_value(f32_bits(value)) for value in values))
    return points


def model_samples(model, smp, points):
    """Model results as float RGBA [n, 4], four points per request."""
    results = []
    for first in range(0, len(points), 4):
        group = points[first:first + 4]
        group = group + [group[-1]] * (4 - len(group))
        columns = list(zip(*group))
        request = Request.from_floats(list(columns[0]), list(columns[1]), smp=smp, dudx=list(columns[2]),
                                      dvdx=list(columns[3]), dudy=list(columns[4]), dvdy=list(columns[5]))
        response = model.sample(request)
        assert not response.error
        for lane in range(min(4, len(points) - first)):
            results.append([f16_value(half) for half in response.lanes[lane]])
    return np.array(results)
