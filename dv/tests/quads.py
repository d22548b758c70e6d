import math
import struct

from cases import cubes
from model import Request


def f32(value):
    """Round a Python float to binary32."""
    return struct.unpack("<f", struct.pack("<f", value))[0]


def quad(u, v, dx=(0.0, 0.0), dy=(0.0, 0.0), r=0.0, **fields):
    """Request for a quad whose top-left lane is at (u, v) and which steps dx per pixel right and dy per pixel down."""
    us = [u, u + dx[0], u + dy[0], u + dx[0] + dy[0]]
    vs = [v, v + dx[1], v + dy[1], v + dx[1] + dy[1]]
    return Request.from_floats(us, vs, r=r, **fields)


def point_quad(u, v, **fields):
    """All four lanes at one coordinate, so implicit derivatives are zero."""
    return Request.from_floats([u] * 4, [v] * 4, **fields)


def random_quad(rng, width, height, tex=0, smp=0, span=(-1.5, 2.5), scale_log2=(-3.0, 4.0), explicit_probability=0.2,
                lod_mode=None, layers=1, levels=8):
    u0 = rng.uniform(*span)
    v0 = rng.uniform(*span)
    texels = 2.0 ** rng.uniform(*scale_log2)
    angle = rng.uniform(0, 2 * math.pi)
    stretch = 2.0 ** rng.uniform(0, 1.5)
    dx = (texels * math.cos(angle) / width, texels * math.sin(angle) / height)
    dy = (-texels * stretch * math.sin(angle) / width, texels * stretch * math.cos(angle) / height)
    r = [rng.uniform(-0.8, layers - 0.2) for _ in range(4)] if layers > 1 else 0.0
    lod_mode = lod_mode or rng.choice(["none", "none", "bias", "explicit"])
    fields = dict(tex=tex, smp=smp, r=r)
    if lod_mode == "bias":
        fields["lod"] = rng.uniform(-3, 3)
    elif lod_mode == "explicit":
        fields["lod"] = rng.uniform(-1, levels + 1)
        fields["lod_explicit"] = True
    if rng.random() < explicit_probability:
        jitter = [rng.uniform(0.7, 1.4) for _ in range(4)]
        us = [u0, u0 + dx[0], u0 + dy[0], u0 + dx[0] + dy[0]]
        vs = [v0, v0 + dx[1], v0 + dy[1], v0 + dx[1] + dy[1]]
        return Request.from_floats(
            us, vs,
            dudx=[dx[0] * j for j in jitter], dvdx=[dx[1] * j for j in jitter],
            dudy=[dy[0] / j for j in jitter], dvdy=[dy[1] / j for j in jitter],
            **fields)
    return quad(u0, v0, dx, dy, **fields)


def cube_quad(centre, dx, dy, explicit=False, jitter=None, **fields):
    """Cube request whose lanes sit at ``centre`` -/+ half a pixel step ``dx`` (right) and ``dy`` (down), as 3D vectors.

    With ``explicit`` every lane carries dx and dy as its derivative vectors, each scaled by its entry of ``jitter``.
    """
    lanes = []
    for lane in range(4):
        across = (lane & 1) - 0.5
        down = (lane >> 1) - 0.5
        lanes.append(tuple(centre[i] + across * dx[i] + down * dy[i] for i in range(3)))
    if not explicit:
        return Request.from_floats([p[0] for p in lanes], [p[1] for p in lanes], r=[p[2] for p in lanes], **fields)
    jitter = jitter or (1.0, 1.0, 1.0, 1.0)
    return Request.from_floats(
        [p[0] for p in lanes], [p[1] for p in lanes], r=[p[2] for p in lanes],
        dudx=[dx[0] * j for j in jitter], dvdx=[dx[1] * j for j in jitter], drdx=[dx[2] * j for j in jitter],
        dudy=[dy[0] / j for j in jitter], dvdy=[dy[1] / j for j in jitter], drdy=[dy[2] / j for j in jitter], **fields)


def cube_lanes(directions, dx=None, dy=None, **fields):
    """Cube request with one direction per lane and, when given, one explicit derivative vector pair for every lane."""
    if dx is None:
        return Request.from_floats([p[0] for p in directions], [p[1] for p in directions], r=[p[2] for p in directions], **fields)
    dx = dx if isinstance(dx[0], (tuple, list)) else [dx] * 4
    dy = dy if isinstance(dy[0], (tuple, list)) else [dy] * 4
    return Request.from_floats(
        [p[0] for p in directions], [p[1] for p in directions], r=[p[2] for p in directions],
        dudx=[d[0] for d in dx], dvdx=[d[1] for d in dx], drdx=[d[2] for d in dx],
        dudy=[d[0] for d in dy], dvdy=[d[1] for d in dy], drdy=[d[2] for d in dy], **fields)


def located_cube_quad(rng, size, centre, major_texels, minor_texels, explicit, jitter=None, **fields):
    """Cube quad around ``centre`` shifted by up to half a texel of a ``size``-texel face, pixel steps of
    ``major_texels`` and ``minor_texels`` along a random pair of perpendicular tangents."""
    texel = 2.0 / size * cubes.major_magnitude(centre)
    first, second = cubes.tangent_frame(centre, rng.uniform(0, 2 * math.pi))
    shifted = cubes.add(centre, cubes.add(cubes.scale(first, rng.uniform(-0.5, 0.5) * texel),
                                          cubes.scale(second, rng.uniform(-0.5, 0.5) * texel)))
    return cube_quad(shifted, cubes.scale(first, major_texels * texel), cubes.scale(second, minor_texels * texel),
                     explicit=explicit, jitter=jitter, **fields)


def random_direction(rng):
    """Uniform on the sphere, near an edge or near a corner, at a random length."""
    pick = rng.random()
    if pick < 0.4:
        direction = tuple(rng.gauss(0.0, 1.0) for _ in range(3))
    elif pick < 0.7:
        _, _, point = rng.choice(cubes.cube_edges())
        direction = cubes.add(point(rng.uniform(-1.0, 1.0)), tuple(rng.uniform(-0.05, 0.05) for _ in range(3)))
    else:
        _, _, corner = rng.choice(cubes.cube_corners())
        direction = cubes.add(corner, tuple(rng.uniform(-0.05, 0.05) for _ in range(3)))
    return cubes.scale(direction, 2.0 ** rng.uniform(-3, 3))


def random_cube_quad(rng, size, tex, smp, levels):
    """Quad at a random direction with a footprint of 1/8 to 32 texels per pixel and up to 8:1 anisotropy."""
    centre = random_direction(rng)
    texel = 2.0 / size * cubes.major_magnitude(centre)
    first, second = cubes.tangent_frame(centre, rng.uniform(0, 2 * math.pi))
    pixel = texel * 2.0 ** rng.uniform(-3.0, 5.0)
    stretch = 2.0 ** rng.uniform(0.0, 3.0)
    fields = dict(tex=tex, smp=smp)
    lod_mode = rng.choice(["none", "none", "bias", "explicit"])
    if lod_mode == "bias":
        fields["lod"] = rng.uniform(-3, 3)
    elif lod_mode == "explicit":
        fields["lod"] = rng.uniform(-1, levels + 1)
        fields["lod_explicit"] = True
    explicit = rng.random() < 0.4
    jitter = [rng.uniform(0.7, 1.4) for _ in range(4)] if explicit else None
    return cube_quad(centre, cubes.scale(first, pixel * stretch), cubes.scale(second, pixel), explicit=explicit, jitter=jitter, **fields)
