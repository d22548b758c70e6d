import math
from dataclasses import dataclass, field

from .fp import f32_bits, f32_value

RULE_NEAREST = 0
RULE_CEILING = 1


@dataclass
class FelineLane:
    probes: int = 1
    lod_raw: int = 0
    step_u: int = 0
    step_v: int = 0
    weights: list = field(default_factory=lambda: [256])
    major: float = 0.0
    minor: float = 0.0
    f_probes: float = 1.0
    single: bool = False


def parameter_fields(value):
    """(lengthFactor, blurFactor, aliasFactor, rule) of a PARAM register, factors as floats."""
    return ((value & 0x3FF) / 256, ((value >> 10) & 0x3FF) / 256, ((value >> 20) & 0x3FF) / 256, (value >> 31) & 1)


def float_setup(dudx, dvdx, dudy, dvdy, width, height, max_probes, parameters):
    """Simple Feline in double precision, straight from the equations of the Feline paper (Sections 3.1 to 3.3).

    Inputs are floats in normalised units. This is an independent cross-check of
    the bit-exact setup: it returns (iProbes, fProbes, major, minor after
    widening, lod in levels, single-probe flag, step in texels, relative probe
    weights).
    """
    length_factor, blur_factor, alias_factor, rule = parameter_fields(parameters)
    x = (dudx * width, dvdx * height)
    y = (dudy * width, dvdy * height)
    x_length = math.hypot(*x)
    y_length = math.hypot(*y)
    major_vector = x if x_length >= y_length else y
    major = max(x_length, y_length)
    minor = min(x_length, y_length, math.hypot(x[0] + y[0], x[1] + y[1]), math.hypot(x[0] - y[0], x[1] - y[1]))

    major_direction = (major_vector[0] / major, major_vector[1] / major) if major > 0 else (1.0, 0.0)
    minor = max(minor, 1.0)
    major = max(major, 1.0)
    major = max(major * length_factor, minor)

    if rule == RULE_NEAREST:
        f_probes = 2 * major / minor - 1
        probes = min(int(math.floor(f_probes + 0.5)), max_probes)
        probes = max(probes, 1)
        if probes < f_probes:
            minor = 2 * major / (probes + 1)
    else:
        f_probes = 2 * major / minor / (blur_factor * alias_factor)
        wanted = math.ceil(f_probes) - 1
        probes = min(max(wanted, 1), max_probes)
        if wanted <= max_probes:
            minor = min(2 * major / (probes + 1), minor * blur_factor)
        else:
            minor = 2 * major / ((probes + 1) * alias_factor)

    lod = math.log2(minor)
    single = lod > math.log2(max(width, height))
    if single:
        probes = 1
    line = 2 * (major - minor)
    step = (0.0, 0.0) if probes == 1 else (major_direction[0] * line / (probes - 1), major_direction[1] * line / (probes - 1))
    weights = []
    for n in range(-(probes - 1), probes, 2):
        distance_squared = (n * n / 4) * (step[0] ** 2 + step[1] ** 2) / (major * major)
        weights.append(math.exp(-2.0 * distance_squared))
    total = sum(weights)
    return probes, f_probes, major, minor, lod, single, step, [w / total for w in weights]


def anisotropic_setup(dudx, dvdx, dudy, dvdy, texture, sampler, parameters):
    """Feline setup of one lane (fp32 derivative bits in, FelineLane out)."""
    width, height = texture.width, texture.height
    probes, f_probes, major, minor, lod, single, step, weights = float_setup(
        f32_value(dudx), f32_value(dvdx), f32_value(dudy), f32_value(dvdy), width, height, sampler.max_probes, parameters)
    fixed = [int(round(w * 256)) for w in weights]
    fixed[len(fixed) // 2] += 256 - sum(fixed)
    return FelineLane(probes=probes, lod_raw=max(-8192, min(8191, int(math.floor(lod * 256)))),
                      step_u=f32_bits(step[0] / width), step_v=f32_bits(step[1] / height), weights=fixed,
                      major=major, minor=minor, f_probes=f_probes, single=single)
