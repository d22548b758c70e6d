import math

import numpy as np


def ewa_sample(level_images, u, v, dudx, dvdx, dudy, dvdy, alpha=2.0, max_radius=64):
    """Float reference of elliptical weighted average filtering with a Gaussian kernel.

    This is a comparison reference for anisotropic results (by error measures,
    never bit for bit). ``level_images`` holds float64 arrays [h, w, channels]
    from level 0 down. Addressing repeats. The level is chosen so that the minor
    axis of the footprint covers about one texel, and the ellipse follows
    Heckbert's formulation with a unit reconstruction filter added.
    """
    height, width = level_images[0].shape[:2]
    ux, vx = dudx * width, dvdx * height
    uy, vy = dudy * width, dvdy * height
    major = max(math.hypot(ux, vx), math.hypot(uy, vy))
    area = abs(ux * vy - uy * vx)
    minor = area / major if major > 0 else 0.0
    level = 0
    if minor > 1.0:
        level = min(len(level_images) - 1, int(math.floor(math.log2(minor))))
    image = level_images[level]
    scale = 2.0 ** level
    level_height, level_width = image.shape[:2]
    ux, vx, uy, vy = ux / scale, vx / scale, uy / scale, vy / scale

    a = vx * vx + vy * vy + 1.0
    b = -2.0 * (ux * vx + uy * vy)
    c = ux * ux + uy * uy + 1.0
    f = a * c - b * b / 4.0
    centre_x = u * level_width - 0.5
    centre_y = v * level_height - 0.5
    # half extents of the ellipse q = 1 are sqrt(c) and sqrt(a)
    radius_x = min(max_radius, math.ceil(math.sqrt(c)) + 1)
    radius_y = min(max_radius, math.ceil(math.sqrt(a)) + 1)

    xs = np.arange(math.floor(centre_x) - radius_x, math.floor(centre_x) + radius_x + 2)
    ys = np.arange(math.floor(centre_y) - radius_y, math.floor(centre_y) + radius_y + 2)
    grid_y, grid_x = np.meshgrid(ys, xs, indexing="ij")
    du = grid_x - centre_x
    dv = grid_y - centre_y
    q = (a * du * du + b * du * dv + c * dv * dv) / f
    weights = np.where(q < 1.0, np.exp(-alpha * q), 0.0)
    if weights.sum() == 0.0:
        weights[np.unravel_index(np.argmin(q), q.shape)] = 1.0
    texels = image[np.mod(grid_y, level_height), np.mod(grid_x, level_width)]
    return (texels * weights[..., None]).sum(axis=(0, 1)) / weights.sum()
