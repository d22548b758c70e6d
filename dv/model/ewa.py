import math

import numpy as np

ALPHA = 2.0
MINOR_LOW = 1.5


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


def wrap_index(index, size, wrap):
    """Texel index of a level of ``size`` texels under "repeat", "mirror" (mirrored repeat) or "clamp" (to edge)."""
    if wrap == "repeat":
        return np.mod(index, size)
    if wrap == "mirror":
        folded = np.mod(index, 2 * size)
        return np.where(folded >= size, 2 * size - 1 - folded, folded)
    if wrap == "clamp":
        return np.clip(index, 0, size - 1)
    raise ValueError(f"unknown wrap mode {wrap}")


def ewa_sample(level_images, u, v, dudx, dvdx, dudy, dvdy, alpha=ALPHA, max_radius=256, wrap="repeat"):
    """Float reference of mip-mapped elliptical weighted average filtering with a Gaussian kernel.

    This is a comparison reference for anisotropic results (by error measures,
    never bit for bit), built from Sections 2.1, 3.1 and 4 of "Feline: Fast
    Elliptical Lines for Anisotropic Texture Mapping". ``level_images`` holds
    float64 arrays [h, w, channels] from level 0 down, addressed with ``wrap``.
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
    texels = image[wrap_index(grid_y, level_height, wrap), wrap_index(grid_x, level_width, wrap)]
    return (texels * weights[..., None]).sum(axis=(0, 1)) / weights.sum()



# cube maps

def face_frames():
    """(normal, s axis, t axis) of each face as unit vectors, from the sc, tc and A table of the specification."""
    from .cube import FACE_AXES

    frames = []
    for axes in FACE_AXES:
        vectors = []
        for component, negated in (axes[2], axes[0], axes[1]):
            vector = np.zeros(3)
            vector[component] = -1.0 if negated else 1.0
            vectors.append(vector)
        frames.append(tuple(vectors))
    return tuple(frames)


FACE_FRAMES = face_frames()


def cube_face_of(direction):
    """Face of a direction by its largest magnitude, z before y before x on ties."""
    x, y, z = (abs(c) for c in direction)
    axis = 2 if z >= x and z >= y else 1 if y >= x else 0
    return 2 * axis + int(direction[axis] < 0)


def cube_footprint(direction, ddx, ddy):
    """(face, s, t, ds/dx, dt/dx, ds/dy, dt/dy) of a direction and its two derivative vectors, in float.

    The face coordinates are the central projection of the direction onto the
    plane of its face, and the derivatives are those of the projection by the
    quotient rule.
    """
    face = cube_face_of(direction)
    normal, s_axis, t_axis = FACE_FRAMES[face]
    direction = np.asarray(direction, dtype=np.float64)
    major = float(direction @ normal)
    sc, tc = float(direction @ s_axis), float(direction @ t_axis)
    s = (sc / major + 1) / 2
    t = (tc / major + 1) / 2
    derivatives = []
    for vector in (ddx, ddy):
        vector = np.asarray(vector, dtype=np.float64)
        d_major = float(vector @ normal)
        derivatives.append((float(vector @ s_axis) * major - sc * d_major) / (2 * major * major))
        derivatives.append((float(vector @ t_axis) * major - tc * d_major) / (2 * major * major))
    return (face, s, t, derivatives[0], derivatives[1], derivatives[2], derivatives[3])


def face_plane_texels(face, other, size):
    """Positions of every texel centre of face ``other`` (a level ``size`` texels wide) projected onto the plane of
    ``face``, in texel units of that plane at the same level, with the area factor of the projection.

    Returns (x, y, area, in_front) arrays [size, size]. A texel is projected
    from the cube centre, so it lands where its direction meets the plane.
    Its area in the plane is its area on its own face divided by A^3, where A
    is the major component of its direction on ``face`` (1 on ``face`` itself).
    Texels with A <= 0 never reach the plane.
    """
    normal, s_axis, t_axis = FACE_FRAMES[face]
    other_normal, other_s, other_t = FACE_FRAMES[other]
    coordinates = (np.arange(size) + 0.5) / size * 2 - 1
    grid_t, grid_s = np.meshgrid(coordinates, coordinates, indexing="ij")
    directions = other_normal + grid_s[..., None] * other_s + grid_t[..., None] * other_t
    major = directions @ normal
    in_front = major > 1e-9
    safe = np.where(in_front, major, 1.0)
    s = ((directions @ s_axis) / safe + 1) / 2
    t = ((directions @ t_axis) / safe + 1) / 2
    return s * size - 0.5, t * size - 0.5, 1.0 / safe ** 3, in_front


def ewa_cube_sample(face_chains, direction, ddx, ddy, alpha=ALPHA):
    """Float reference of mip-mapped EWA filtering on a cube map, for comparison by error measures only.

    The pixel's ellipse lies in the plane of the face that its direction
    selects, from the face-space derivatives, with both radii at least one
    texel of level 0, and one level is sampled as ``ewa_sample`` does (the
    mip-mapped EWA of Section 4 of "Feline: Fast Elliptical Lines for
    Anisotropic Texture Mapping", with the Gaussian filter of its Section 2.1).
    Every texel of every face of that level is weighted at its central
    projection onto the plane, by the Gaussian of its position in the ellipse
    times its projected area, so a footprint that crosses an edge or a corner
    reads the adjacent faces as the projection places them. ``face_chains[f]``
    holds float arrays [w, w, channels] of face f from level 0 down.
    """
    face, s, t, dsdx, dtdx, dsdy, dtdy = cube_footprint(direction, ddx, ddy)
    size = face_chains[face][0].shape[0]
    major, minor, major_axis, minor_axis = footprint(dsdx * size, dtdx * size, dsdy * size, dtdy * size)
    major = max(major, 1.0)
    minor = max(minor, 1.0)
    level = ewa_level(minor, len(face_chains[face]))
    level_size = face_chains[face][level].shape[0]
    scale = level_size / size
    shape = np.column_stack([major_axis * major * scale, minor_axis * minor * scale])
    inverse = np.linalg.inv(shape)
    centre_x = s * level_size - 0.5
    centre_y = t * level_size - 0.5

    total = np.zeros(face_chains[face][level].shape[2])
    weight_sum = 0.0
    nearest = (math.inf, None)
    for other in range(6):
        x, y, area, in_front = face_plane_texels(face, other, level_size)
        offsets = np.stack([x - centre_x, y - centre_y])
        local = np.tensordot(inverse, offsets, axes=1)
        distance_squared = np.where(in_front, local[0] ** 2 + local[1] ** 2, np.inf)
        weights = np.where(distance_squared < 1.0, np.exp(-alpha * np.minimum(distance_squared, 1.0)) * area, 0.0)
        image = face_chains[other][level]
        total += (image * weights[..., None]).sum(axis=(0, 1))
        weight_sum += weights.sum()
        closest = np.unravel_index(np.argmin(distance_squared), distance_squared.shape)
        if distance_squared[closest] < nearest[0]:
            nearest = (distance_squared[closest], image[closest])
    if weight_sum == 0.0:
        return np.array(nearest[1], dtype=np.float64)
    return total / weight_sum
