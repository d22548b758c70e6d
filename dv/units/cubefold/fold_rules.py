import math
from fractions import Fraction

ONE = 1 << 32

# wrap codes of the sampler descriptor
REPEAT, MIRROR, EDGE, BORDER = range(4)

S0, S1, T0, T1 = "s0", "s1", "t0", "t1"
PX, NX, PY, NY, PZ, NZ = range(6)

# cube edge table: (face, edge) -> (adjacent face, shared edge, along reversed)
EDGE_TABLE = {
    (PX, S0): (PZ, S1, False),
    (PX, S1): (NZ, S0, False),
    (PX, T0): (PY, S1, True),
    (PX, T1): (NY, S1, False),
    (NX, S0): (NZ, S1, False),
    (NX, S1): (PZ, S0, False),
    (NX, T0): (PY, S0, False),
    (NX, T1): (NY, S0, True),
    (PY, S0): (NX, T0, False),
    (PY, S1): (PX, T0, True),
    (PY, T0): (NZ, T0, True),
    (PY, T1): (PZ, T0, False),
    (NY, S0): (NX, T1, True),
    (NY, S1): (PX, T1, False),
    (NY, T0): (PZ, T1, False),
    (NY, T1): (NZ, T1, True),
    (PZ, S0): (NX, S1, False),
    (PZ, S1): (PX, S0, False),
    (PZ, T0): (PY, T1, False),
    (PZ, T1): (NY, T0, False),
    (NZ, S0): (PX, S1, False),
    (NZ, S1): (NX, S0, False),
    (NZ, T0): (PY, T0, True),
    (NZ, T1): (NY, T1, True),
}


# reference, written from Texel coordinates and the Folding rules of Cube maps


def fp32_value(bits):
    """None for NaN, an infinite float, or the exact value with subnormals read as zero."""
    sign = -1 if bits >> 31 else 1
    exponent = (bits >> 23) & 0xFF
    fraction = bits & 0x7FFFFF
    if exponent == 0xFF:
        return None if fraction else sign * math.inf
    if exponent == 0:
        return Fraction(0)
    return sign * Fraction((1 << 23) | fraction) * Fraction(2) ** (exponent - 150)


def clamp(value, low, high):
    return min(max(value, low), high)


def coordinate(bits, wrap):
    """m of steps 1 and 2 of Texel coordinates."""
    value = fp32_value(bits)
    if value is None:
        upper = 0
    elif value in (math.inf, -math.inf):
        if wrap in (REPEAT, MIRROR):
            upper = 0
        elif wrap == EDGE:
            return ONE if value > 0 else 0
        else:
            return 2 * ONE - 1 if value > 0 else -ONE
    else:
        upper = math.floor(value * ONE)
    if wrap == REPEAT:
        return upper % ONE
    if wrap == MIRROR:
        low = upper % ONE
        return ONE - low if (upper // ONE) % 2 else low
    if wrap == EDGE:
        return clamp(upper, 0, ONE)
    return clamp(upper, -ONE, 2 * ONE - 1)


def cube_coordinate(bits):
    """Step 1 of Folding."""
    value = fp32_value(bits)
    if value is None:
        return 0
    if value in (math.inf, -math.inf):
        return 2 * ONE - 1 if value > 0 else -ONE
    return clamp(math.floor(value * ONE), -ONE, 2 * ONE - 1)


# reciprocal table of the fold, R[i] = round(2^33 / (512 + i)); no entry is a tie
FOLD_RECIPROCAL = [(2 ** 34 + 512 + i) // (2 * (512 + i)) for i in range(1025)]


def fold_reciprocal(depth):
    """r of step 4 of Folding, about 2^24 / (1 + depth / 2^31)."""
    assert 1 <= depth <= ONE
    i = depth >> 22
    j = (depth >> 10) & 4095
    if i == 1024:
        return FOLD_RECIPROCAL[1024]
    step = FOLD_RECIPROCAL[i] - FOLD_RECIPROCAL[i + 1]
    return FOLD_RECIPROCAL[i] - ((step * j) >> 12)


def fold_probe(u, v, face):
    """Steps 2 to 6 of Folding."""
    if 0 <= u <= ONE and 0 <= v <= ONE:
        return u, v, face
    depth_u = -u if u < 0 else (u - ONE if u > ONE else 0)
    depth_v = -v if v < 0 else (v - ONE if v > ONE else 0)
    if depth_u >= depth_v:
        edge, depth, along = (S0 if u < 0 else S1), depth_u, v
    else:
        edge, depth, along = (T0 if v < 0 else T1), depth_v, u
    r = fold_reciprocal(depth)
    across = (1 << 31) - 128 * r
    along = clamp((1 << 31) + (((along - (1 << 31)) * r) >> 24), 0, ONE)
    adjacent, shared, reversed_along = EDGE_TABLE[(face, edge)]
    if shared in (S1, T1):
        across = ONE - across
    if reversed_along:
        along = ONE - along
    assert 0 <= across <= ONE and 0 <= along <= ONE
    if shared in (S0, S1):
        return across, along, adjacent
    return along, across, adjacent


def texel_axis(m, size, point):
    """Steps 3 and 4 of Texel coordinates: (x0, x1, fraction)."""
    position = (m * size) >> 24
    if point:
        return position >> 8, None, 0
    shifted = position - 128
    return shifted >> 8, (shifted >> 8) + 1, shifted & 0xFF


def wrap_index(index, size, wrap):
    """Step 5 of Texel coordinates."""
    if wrap == BORDER:
        return index
    if index == -1:
        return size - 1 if wrap == REPEAT else 0
    if index == size:
        return 0 if wrap == REPEAT else size - 1
    return index


def fold_texel(x, y, face, size):
    """The texel rules of Folding."""
    assert -1 <= x <= size and -1 <= y <= size
    x_in = 0 <= x < size
    y_in = 0 <= y < size
    if x_in and y_in:
        return x, y, face
    if not x_in and not y_in:
        return clamp(x, 0, size - 1), clamp(y, 0, size - 1), face
    if not x_in:
        edge, along = (S0 if x < 0 else S1), y
    else:
        edge, along = (T0 if y < 0 else T1), x
    adjacent, shared, reversed_along = EDGE_TABLE[(face, edge)]
    if reversed_along:
        along = size - 1 - along
    across = 0 if shared in (S0, T0) else size - 1
    if shared in (S0, S1):
        return across, along, adjacent
    return along, across, adjacent


def face_point(face, s, t):
    """Direction of face coordinates (s, t), from the sc, tc and A table of Face selection."""
    sc, tc = 2 * s - 1, 2 * t - 1
    return {
        PX: (1, -tc, -sc),
        NX: (-1, -tc, sc),
        PY: (sc, 1, tc),
        NY: (sc, -1, -tc),
        PZ: (sc, -tc, 1),
        NZ: (-sc, -tc, -1),
    }[face]


def face_coordinates(direction):
    """Face and (s, t) of a direction by the major-axis rule of Face selection."""
    x, y, z = direction
    if abs(z) >= abs(x) and abs(z) >= abs(y):
        face, sc, tc, a = (PZ, x, -y, z) if z >= 0 else (NZ, -x, -y, -z)
    elif abs(y) >= abs(x):
        face, sc, tc, a = (PY, x, z, y) if y >= 0 else (NY, x, -z, -y)
    else:
        face, sc, tc, a = (PX, -z, -y, x) if x >= 0 else (NX, z, -y, -x)
    return face, (sc + a) / (2 * a), (tc + a) / (2 * a)


def test_edge_table_matches_geometry():
    """The typed edge table is the unfolding of the cube given by the face projection."""
    epsilon = 1e-6
    for (face, edge), (adjacent, shared, reversed_along) in EDGE_TABLE.items():
        alongs = []
        for along in (0.2, 0.7):
            s, t = {
                S0: (-epsilon, along),
                S1: (1 + epsilon, along),
                T0: (along, -epsilon),
                T1: (along, 1 + epsilon),
            }[edge]
            seen_face, s2, t2 = face_coordinates(face_point(face, s, t))
            assert seen_face == adjacent, (face, edge, seen_face)
            near = {S0: s2, S1: 1 - s2, T0: t2, T1: 1 - t2}
            assert near[shared] < 1e-4, (face, edge, shared, s2, t2)
            alongs.append(t2 if shared in (S0, S1) else s2)
        assert (alongs[1] < alongs[0]) == reversed_along, (face, edge, alongs)




def test_fold_matches_projection():
    """The fold lands within 2^12 of the projection of the same point of the face plane, corners too."""
    import random

    rng = random.Random("fold against projection")
    worst = 0.0
    for _ in range(20000):
        face = rng.randrange(6)
        edge = rng.choice([S0, S1, T0, T1])
        depth = rng.choice([rng.randint(1, 1 << 24), rng.randint(1, ONE)])
        if edge == S1:
            depth = min(depth, ONE - 1)
        along = rng.randint(0, ONE)
        if rng.random() < 0.3:
            # a corner: past the other edge too, by less
            other = rng.randint(1, depth - 1) if depth > 1 else 0
            along = -other if rng.random() < 0.5 else ONE + other
        if edge == S0:
            u, v = -depth, along
        elif edge == S1:
            u, v = ONE + depth, along
        elif edge == T0:
            u, v = along, -depth
        else:
            u, v = along, ONE + depth
        fu, fv, fface = fold_probe(u, v, face)
        seen_face, s, t = face_coordinates(face_point(face, u / ONE, v / ONE))
        assert seen_face == fface, (face, edge, depth, along)
        worst = max(worst, abs(fu - s * ONE), abs(fv - t * ONE))
    assert worst < 1 << 12, worst
    return worst
