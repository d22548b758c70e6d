import math
import struct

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
