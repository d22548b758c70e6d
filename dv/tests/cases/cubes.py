import math

import numpy as np

from cases import textures

FACE_NAMES = ("+X", "-X", "+Y", "-Y", "+Z", "-Z")

# direction = normal + (2s - 1) * s_axis + (2t - 1) * t_axis on each face
FACE_FRAMES = (
    ((1, 0, 0), (0, 0, -1), (0, -1, 0)),
    ((-1, 0, 0), (0, 0, 1), (0, -1, 0)),
    ((0, 1, 0), (1, 0, 0), (0, 0, 1)),
    ((0, -1, 0), (1, 0, 0), (0, 0, -1)),
    ((0, 0, 1), (1, 0, 0), (0, -1, 0)),
    ((0, 0, -1), (-1, 0, 0), (0, -1, 0)),
)

# a tint per face in the B channel, so a texel from a wrong face stands out
FACE_TINTS = (16, 56, 96, 136, 176, 216)


def face_direction(face, s, t):
    normal, s_axis, t_axis = FACE_FRAMES[face]
    return tuple(normal[i] + (2 * s - 1) * s_axis[i] + (2 * t - 1) * t_axis[i] for i in range(3))


def axis_face(axis, negative):
    return 2 * axis + (1 if negative else 0)


def cube_edges():
    """The twelve edges as (name, two faces, point on the edge for an along value w in (-1, 1))."""
    edges = []
    for first, second in ((0, 1), (0, 2), (1, 2)):
        third = 3 - first - second
        for first_negative in (False, True):
            for second_negative in (False, True):
                faces = (axis_face(first, first_negative), axis_face(second, second_negative))

                def point(w, first=first, second=second, third=third, signs=(first_negative, second_negative)):
                    direction = [0.0, 0.0, 0.0]
                    direction[first] = -1.0 if signs[0] else 1.0
                    direction[second] = -1.0 if signs[1] else 1.0
                    direction[third] = w
                    return tuple(direction)

                edges.append((f"{FACE_NAMES[faces[0]]}/{FACE_NAMES[faces[1]]}", faces, point))
    return edges


def cube_corners():
    """The eight corners as (name, three faces, direction)."""
    corners = []
    for sx in (1.0, -1.0):
        for sy in (1.0, -1.0):
            for sz in (1.0, -1.0):
                faces = (axis_face(0, sx < 0), axis_face(1, sy < 0), axis_face(2, sz < 0))
                corners.append(("/".join(FACE_NAMES[f] for f in faces), faces, (sx, sy, sz)))
    return corners


# vectors

def add(a, b):
    return tuple(x + y for x, y in zip(a, b))


def scale(a, k):
    return tuple(x * k for x in a)


def dot(a, b):
    return sum(x * y for x, y in zip(a, b))


def cross(a, b):
    return (a[1] * b[2] - a[2] * b[1], a[2] * b[0] - a[0] * b[2], a[0] * b[1] - a[1] * b[0])


def normalise(a):
    length = math.sqrt(dot(a, a))
    return scale(a, 1.0 / length)


def tangent_frame(direction, angle):
    """Two unit vectors perpendicular to ``direction`` and to each other, turned by ``angle``."""
    unit = normalise(direction)
    helper = (0.0, 0.0, 1.0) if abs(unit[2]) < 0.9 else (1.0, 0.0, 0.0)
    first = normalise(cross(unit, helper))
    second = cross(unit, first)
    c, s = math.cos(angle), math.sin(angle)
    return add(scale(first, c), scale(second, s)), add(scale(first, -s), scale(second, c))


def major_magnitude(direction):
    return max(abs(x) for x in direction)


# texture patterns, element codes per (level, layer, width, height)

def face_rgba8(seed):
    """Gradients in R and G, the face tint plus the level in B, noise in A."""
    def generate(level, layer, width, height):
        y, x = np.mgrid[0:height, 0:width]
        rng = np.random.default_rng(textures.hashed(seed, level, layer))
        red = (x * 255) // max(width - 1, 1) ^ rng.integers(0, 8, size=(height, width))
        green = (y * 255) // max(height - 1, 1) ^ rng.integers(0, 8, size=(height, width))
        blue = np.full((height, width), FACE_TINTS[layer] + 2 * level)
        alpha = rng.integers(0, 256, size=(height, width))
        return (red | green << 8 | blue << 16 | alpha << 24).astype(np.uint32)
    return generate


def face_rgba16f(seed):
    """R = face + x / width, G = level + y / height, B noise in [-2, 2), A from the face."""
    def generate(level, layer, width, height):
        y, x = np.mgrid[0:height, 0:width]
        rng = np.random.default_rng(textures.hashed(seed, level, layer))
        red = (layer + x / width).astype(np.float16).view(np.uint16).astype(np.uint64)
        green = (level + y / height).astype(np.float16).view(np.uint16).astype(np.uint64)
        blue = rng.uniform(-2.0, 2.0, size=(height, width)).astype(np.float16).view(np.uint16).astype(np.uint64)
        alpha = np.full((height, width), 1.0 - layer / 8.0).astype(np.float16).view(np.uint16).astype(np.uint64)
        return red | green << 16 | blue << 32 | alpha << 48
    return generate


def face_r32f(seed):
    """face * 65536 + level * 4096 + y * 64 + x (for faces up to 64 wide) plus an eighth fraction, random sign."""
    def generate(level, layer, width, height):
        y, x = np.mgrid[0:height, 0:width]
        rng = np.random.default_rng(textures.hashed(seed, level, layer))
        value = layer * 65536.0 + level * 4096.0 + (y % 64) * 64.0 + (x % 64) + rng.integers(0, 8, size=(height, width)) / 8.0
        sign = np.where(rng.random((height, width)) < 0.3, -1.0, 1.0)
        return (value * sign).astype(np.float32).view(np.uint32)
    return generate


def face_bc1(seed):
    """Endpoint 0 carries the face in red and the block position in green and blue, both palette modes."""
    def generate(level, layer, width, height):
        rng = np.random.default_rng(textures.hashed(seed, level, layer))
        rows, columns = (height + 3) // 4, (width + 3) // 4
        codes = np.zeros((rows, columns), dtype=object)
        for by in range(rows):
            for bx in range(columns):
                c0 = textures.rgb565(5 * layer + 2, (bx * 9 + level * 5) & 63, (by * 7) & 31)
                c1 = int(rng.integers(0, 1 << 16))
                if c0 == c1:
                    c1 ^= 1
                if rng.random() < 0.3:
                    c0, c1 = min(c0, c1), max(c0, c1)
                else:
                    c0, c1 = max(c0, c1), min(c0, c1)
                codes[by, bx] = textures.bc1_block(c0, c1, [int(i) for i in rng.integers(0, 4, 16)])
        return codes
    return generate


def face_bc3(seed):
    """Alpha endpoint 0 carries the face and level, the colour block as for BC1."""
    colour = face_bc1(seed + "_colour")

    def generate(level, layer, width, height):
        rng = np.random.default_rng(textures.hashed(seed, level, layer))
        colours = colour(level, layer, width, height)
        rows, columns = colours.shape
        codes = np.zeros((rows, columns), dtype=object)
        for by in range(rows):
            for bx in range(columns):
                a0 = 40 * layer + 3 * level + 1
                a1 = int(rng.integers(0, 256))
                alpha = textures.bc4_block(a0, a1, [int(i) for i in rng.integers(0, 8, 16)])
                codes[by, bx] = textures.bc3_block(alpha, colours[by, bx])
        return codes
    return generate



# adjacent face across each edge of each face, from the cube edge table
ADJACENT = {
    (0, "s0"): 4, (0, "s1"): 5, (0, "t0"): 2, (0, "t1"): 3,
    (1, "s0"): 5, (1, "s1"): 4, (1, "t0"): 2, (1, "t1"): 3,
    (2, "s0"): 1, (2, "s1"): 0, (2, "t0"): 5, (2, "t1"): 4,
    (3, "s0"): 1, (3, "s1"): 0, (3, "t0"): 4, (3, "t1"): 5,
    (4, "s0"): 1, (4, "s1"): 0, (4, "t0"): 2, (4, "t1"): 3,
    (5, "s0"): 0, (5, "s1"): 1, (5, "t0"): 2, (5, "t1"): 3,
}


def select_face(direction):
    """Face of a finite direction by the largest magnitude, z before y before x on ties."""
    x, y, z = (abs(c) for c in direction)
    if z >= x and z >= y:
        axis = 2
    elif y >= x:
        axis = 1
    else:
        axis = 0
    return axis_face(axis, math.copysign(1.0, direction[axis]) < 0)


def major_of(face, vector):
    """A(P) of a vector on a face, the component along the face normal."""
    return dot(FACE_FRAMES[face][0], vector)
