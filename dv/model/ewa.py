import math

import numpy as np

ALPHA = 2.0
MINOR_LOW = 1.5
MINOR_HIGH = 3.0


def footprint(ux, vx, uy, vy):
    """Ellipse of the affine pixel filter in texels: (major radius, minor radius, major axis unit vector).

    The columns of the Jacobian are the two derivative vectors, so its singular
    values are the radii of the ellipse d^2 = A u^2 + B uv + C v^2 = 1.
    """
    jacobian = np.array([[ux, uy], [vx, vy]], dtype=np.float64)
    axes, radii, _ = np.linalg.svd(jacobian)
    return float(radii[0]), float(radii[1]), axes[:, 0], axes[:, 1]


def ewa_level(minor, levels):
    """Mip level in which the minor radius lies between 1.5 and 3 texels."""
    if minor < MINOR_LOW:
        return 0
    level = int(math.floor(math.log2(minor / MINOR_LOW)))
    return min(max(level, 0), levels - 1)


def ewa_sample(level_images, u, v, dudx, dvdx, dudy, dvdy, alpha=ALPHA, max_radius=256):
    """Float reference of mip-mapped elliptical weighted average filtering with a Gaussian kernel.

    This is a comparison reference for anisotropic results (by error measures,
    never bit for bit), built from Sections 2.1, 3.1 and 4 of "Feline: Fast
    Elliptical Lines for Anisotropic Texture Mapping". ``level_images`` holds
    float64 arrays [h, w, channels] from level 0 down, addressed with repeat.
    The pixel filter is exp(-alpha d^2) truncated at d^2 = 1, both radii are
    clamped to at least one texel of level 0 as Section 3.1 does, and one level
    is sampled, the one in which the minor radius is between 1.5 and 3 texels
    (clamped to the last level), as the mip-mapped EWA of Section 4 does.
    """
    height, width = level_images[0].shape[:2]
    major, minor, major_axis, minor_axis = footprint(dudx * width, dvdx * height, dudy * width, dvdy * height)
    major = max(major, 1.0)
    minor = max(minor, 1.0)

    level = ewa_level(minor, len(level_images))
    image = level_images[level]
    level_height, level_width = image.shape[:2]
    scale_x = level_width / width
    scale_y = level_height / height

    # radii and axes in texels of the sampled level (levels may be non-square after clamping)
    axis_major = np.array([major_axis[0] * major * scale_x, major_axis[1] * major * scale_y])
    axis_minor = np.array([minor_axis[0] * minor * scale_x, minor_axis[1] * minor * scale_y])
    shape = np.column_stack([axis_major, axis_minor])
    inverse = np.linalg.inv(shape)
    extent_x = min(max_radius, math.ceil(math.hypot(axis_major[0], axis_minor[0])) + 1)
    extent_y = min(max_radius, math.ceil(math.hypot(axis_major[1], axis_minor[1])) + 1)

    centre_x = u * level_width - 0.5
    centre_y = v * level_height - 0.5
    xs = np.arange(math.floor(centre_x) - extent_x, math.floor(centre_x) + extent_x + 2)
    ys = np.arange(math.floor(centre_y) - extent_y, math.floor(centre_y) + extent_y + 2)
    grid_y, grid_x = np.meshgrid(ys, xs, indexing="ij")
    offsets = np.stack([grid_x - centre_x, grid_y - centre_y])
    local = np.tensordot(inverse, offsets, axes=1)
    distance_squared = local[0] ** 2 + local[1] ** 2
    weights = np.where(distance_squared < 1.0, np.exp(-alpha * distance_squared), 0.0)
    if weights.sum() == 0.0:
        weights[np.unravel_index(np.argmin(distance_squared), distance_squared.shape)] = 1.0
    texels = image[np.mod(grid_y, level_height), np.mod(grid_x, level_width)]
    return (texels * weights[..., None]).sum(axis=(0, 1)) / weights.sum()

