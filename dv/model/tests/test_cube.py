import hashlib
import math
import random
from fractions import Fraction

import numpy as np
import pytest

from model import CptModel, Memory, Request, SamplerDescriptor, TextureDescriptor
from model.cache import Residency, footprints
from model.cube import (
    CUBE_EDGES,
    EDGE_NAMES,
    EDGE_S0,
    EDGE_S1,
    EDGE_T0,
    EDGE_T1,
    FACE_NAMES,
    FOLD_RECIPROCAL,
    GQ,
    centre,
    cube_lane,
    face_component,
    face_derivative,
    fold_probe,
    fold_reciprocal,
    numerator,
    select_face,
)
from model.descriptors import (
    FILTER_ANISOTROPIC,
    FILTER_BILINEAR,
    FILTER_POINT,
    FILTER_TRILINEAR,
    TYPE_CUBE,
)
from model.formats import FORMAT_R32F, FORMAT_RGBA8_UNORM, FORMAT_RGBA16F, encode_texel
from model.fp import f32_bits, f32_fraction, f32_value
from model.probe import probe_position
from model.texel import WRAP_CLAMP_BORDER, WRAP_CLAMP_EDGE, WRAP_MIRROR, WRAP_REPEAT

NAN = 0x7FC00000
NEGATIVE_NAN = 0xFFC00000
INFINITY = 0x7F800000
NEGATIVE_INFINITY = 0xFF800000
NEGATIVE_ZERO = 0x80000000
HALF = 0x3F000000
ONE = 1 << 32

HIGH_QUALITY_SET = 0
HIGH_EFFICIENCY_SET = 1
UNIT_NEAREST_SET = 2


def seeded(name):
    return random.Random(int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little"))


def bits3(vector):
    return tuple(f32_bits(float(c)) for c in vector)


# face frames written from the face table, independent of the model: (sc axis, tc axis, A axis)

FRAMES = {
    "+X": ((0, 0, -1), (0, -1, 0), (1, 0, 0)),
    "-X": ((0, 0, 1), (0, -1, 0), (-1, 0, 0)),
    "+Y": ((1, 0, 0), (0, 0, 1), (0, 1, 0)),
    "-Y": ((1, 0, 0), (0, 0, -1), (0, -1, 0)),
    "+Z": ((1, 0, 0), (0, -1, 0), (0, 0, 1)),
    "-Z": ((-1, 0, 0), (0, -1, 0), (0, 0, -1)),
}


def point_on_face(name, s, t):
    """Point of the face plane |A| = 1 at face coordinates (s, t), which may lie past an edge."""
    e_s, e_t, normal = (np.array(v, dtype=np.float64) for v in FRAMES[name])
    return normal + (2 * s - 1) * e_s + (2 * t - 1) * e_t


def project(point):
    """(face name, s, t) of the central projection of a point onto the cube."""
    axis = int(np.argmax(np.abs(point)))
    name = ("+" if point[axis] > 0 else "-") + "XYZ"[axis]
    e_s, e_t, normal = (np.array(v, dtype=np.float64) for v in FRAMES[name])
    major = normal @ point
    return name, (e_s @ point / major + 1) / 2, (e_t @ point / major + 1) / 2


def edge_point(edge, depth, along):
    """(s, t) at ``depth`` past ``edge`` and ``along`` the edge."""
    return {
        EDGE_S0: (-depth, along),
        EDGE_S1: (1 + depth, along),
        EDGE_T0: (along, -depth),
        EDGE_T1: (along, 1 + depth),
    }[edge]


# tables

def test_face_table_matches_the_frames():
    rng = seeded("cube_face_table")
    for _ in range(200):
        vector = [rng.uniform(-4, 4) for _ in range(3)]
        bits = bits3(vector)
        exact = np.array([float(f32_fraction(b)) for b in bits])
        for face, name in enumerate(FACE_NAMES):
            for which in range(3):
                expected = np.array(FRAMES[name][which], dtype=np.float64) @ exact
                assert f32_value(face_component(face, which, bits)) == expected, (name, which, vector)


def test_edge_table_is_the_unfolding_of_the_faces():
    depth, along = 1e-4, 0.3
    assert len(CUBE_EDGES) == 24
    for face, name in enumerate(FACE_NAMES):
        for edge in (EDGE_S0, EDGE_S1, EDGE_T0, EDGE_T1):
            s, t = edge_point(edge, depth, along)
            adjacent, s_new, t_new = project(point_on_face(name, s, t))
            candidates = {
                EDGE_S0: (s_new, t_new, 0.0),
                EDGE_S1: (s_new, t_new, 1.0),
                EDGE_T0: (t_new, s_new, 0.0),
                EDGE_T1: (t_new, s_new, 1.0),
            }
            shared = [e for e, (across, _, value) in candidates.items() if abs(across - value) < 2 * depth]
            assert len(shared) == 1, (name, EDGE_NAMES[edge])
            across, along_new, value = candidates[shared[0]]
            # the unfolding keeps the depth past the edge to first order
            assert abs(abs(across - value) - depth) < 4 * depth * depth
            if abs(along_new - along) < 1e-3:
                reversed_along = False
            else:
                assert abs(along_new - (1 - along)) < 1e-3
                reversed_along = True
            expected = (FACE_NAMES.index(adjacent), shared[0], reversed_along)
            assert CUBE_EDGES[(face, edge)] == expected, (name, EDGE_NAMES[edge])


def test_edge_table_is_symmetric():
    for (face, edge), (adjacent, shared, reversed_along) in CUBE_EDGES.items():
        assert CUBE_EDGES[(adjacent, shared)] == (face, edge, reversed_along)


def test_gq_table_from_its_definition():
    assert len(GQ) == 257
    for i in range(257):
        exact = Fraction(2 ** 18) / (1 + Fraction(i, 256)) ** 2
        assert GQ[i] == math.floor(exact + Fraction(1, 2)), i
    assert GQ[0] == 1 << 18 and GQ[256] == 1 << 16


# face selection

@pytest.mark.parametrize("direction, face, degenerate", [
    ((1.0, 1.0, 1.0), "+Z", False),
    ((-1.0, 1.0, -1.0), "-Z", False),
    ((1.0, -1.0, 0.5), "-Y", False),
    ((-1.0, 1.0, 0.5), "+Y", False),
    ((-1.0, 0.5, 0.5), "-X", False),
    ((2.0, -0.0, 0.0), "+X", False),
    ((0.0, 0.0, 0.0), "+Z", True),
    ((0.0, 0.0, -0.0), "-Z", True),
    ((-0.0, -0.0, 0.0), "+Z", True),
    ((0.0, -0.0, -0.0), "-Z", True),
    ((-0.0, 0.0, 0.0), "+Z", True),
])
def test_face_selection_ties_and_zeros(direction, face, degenerate):
    bits = bits3(direction)
    lane = cube_lane([bits] * 4, [(0, 0, 0)] * 4, [(0, 0, 0)] * 4, 0, True)
    assert FACE_NAMES[lane.face] == face
    assert lane.degenerate == degenerate


@pytest.mark.parametrize("bits, face", [
    ((0, 0, NEGATIVE_NAN), "+Z"),
    ((0, 0, NAN), "+Z"),
    ((NEGATIVE_NAN, f32_bits(-0.5), f32_bits(0.25)), "-Y"),
    ((f32_bits(0.5), NAN, f32_bits(-0.25)), "+X"),
    ((NEGATIVE_INFINITY, f32_bits(1.0), f32_bits(2.0)), "-X"),
    ((f32_bits(1.0), INFINITY, NAN), "+Y"),
    ((0x00000001, 0, 0), "+Z"),
    ((0, 0, 0x80000001), "-Z"),
    ((0x80000001, 0x00400000, 0), "+Z"),
])
def test_degenerate_lanes_sample_the_face_centre(bits, face):
    explicit = (f32_bits(1.0), f32_bits(2.0), f32_bits(3.0))
    lane = cube_lane([bits] * 4, [explicit] * 4, [explicit] * 4, 0, True)
    assert FACE_NAMES[lane.face] == face
    assert lane.degenerate
    assert (lane.s, lane.t) == (HALF, HALF)
    assert lane.derivatives == (0, 0, 0, 0)


def test_face_selection_against_magnitudes():
    rng = seeded("cube_face_selection")
    for _ in range(2000):
        vector = [rng.choice([-1, 1]) * rng.choice([rng.uniform(0, 2), 1.0, 0.5, 0.0]) for _ in range(3)]
        magnitudes = [abs(c) for c in vector]
        if magnitudes[2] >= magnitudes[0] and magnitudes[2] >= magnitudes[1]:
            axis = 2
        elif magnitudes[1] >= magnitudes[0]:
            axis = 1
        else:
            axis = 0
        sign = "-" if math.copysign(1.0, vector[axis]) < 0 else "+"
        assert FACE_NAMES[select_face(bits3(vector))] == sign + "XYZ"[axis], vector


# centre

def test_centre_against_float64():
    rng = np.random.default_rng(int.from_bytes(hashlib.sha256(b"cube_centre").digest()[:8], "little"))
    vectors = rng.uniform(-1, 1, size=(3000, 3)).astype(np.float32)
    checked = 0
    for vector in vectors:
        bits = tuple(int(b) for b in vector.view(np.uint32))
        lane = cube_lane([bits] * 4, [(0, 0, 0)] * 4, [(0, 0, 0)] * 4, 0, True)
        name = FACE_NAMES[lane.face]
        e_s, e_t, normal = (np.array(v, dtype=np.float64) for v in FRAMES[name])
        wide = vector.astype(np.float64)
        major = normal @ wide
        for axis, result in ((e_s, lane.s), (e_t, lane.t)):
            coordinate = axis @ wide
            total = coordinate + major
            # the sum must be exact in float64, then one float64 division rounded to fp32 is single rounding
            assert Fraction(total) == Fraction(float(coordinate)) + Fraction(float(major))
            expected = np.float32(total / (2 * major))
            assert result == int(np.array([expected]).view(np.uint32)[0]), vector
            checked += 1
    assert checked == 6000


def test_centre_ties_round_to_even():
    one = f32_bits(1.0)
    # sc = 0.5 + k 2^-24 gives s = 0.75 + k 2^-25, a tie for odd k
    assert centre(f32_bits(0.5 + 2.0 ** -24), one) == f32_bits(0.75)
    assert centre(f32_bits(0.5 + 3 * 2.0 ** -24), one) == f32_bits(0.75 + 2.0 ** -23)
    assert centre(f32_bits(0.5 + 5 * 2.0 ** -24), one) == f32_bits(0.75 + 2.0 ** -23)
    assert centre(f32_bits(0.5 + 7 * 2.0 ** -24), one) == f32_bits(0.75 + 2.0 ** -22)
    for k in (1, 3, 5, 7, 9):
        exact = (Fraction(1, 2) + Fraction(k, 2 ** 24) + 1) / 2
        below = Fraction(3, 4) + Fraction(k - 1, 2 ** 25)
        assert exact - below == Fraction(1, 2 ** 25)
    # the edges of the face are exact, and s = 0 is +0
    assert centre(f32_bits(-1.5), f32_bits(1.5)) == 0
    assert centre(f32_bits(1.5), f32_bits(1.5)) == f32_bits(1.0)
    assert centre(f32_bits(-0.0), f32_bits(3.0)) == HALF
    # a third is no tie
    assert centre(f32_bits(-1.0), f32_bits(3.0)) == f32_bits(np.float32(1 / 3))


# derivatives

def reference_numerator(a, b, c, d):
    """a * b - c * d for moderate finite fp32 operands, exact in float64 and rounded once to 24 bits."""
    first = float(f32_fraction(a)) * float(f32_fraction(b))
    second = float(f32_fraction(c)) * float(f32_fraction(d))
    difference = first - second
    assert Fraction(difference) == f32_fraction(a) * f32_fraction(b) - f32_fraction(c) * f32_fraction(d)
    return Fraction(float(np.float32(difference)))


def is_nan(value):
    return isinstance(value, float) and math.isnan(value)


def test_numerator_against_float64():
    rng = seeded("cube_numerator")
    for _ in range(3000):
        operands = [f32_bits(rng.choice([-1, 1]) * rng.uniform(0.5, 2.0)) for _ in range(4)]
        assert numerator(*operands) == reference_numerator(*operands), [hex(o) for o in operands]


def test_numerator_special_values():
    one, two, three = f32_bits(1.0), f32_bits(2.0), f32_bits(3.0)
    assert numerator(one, two, two, one) == 0
    assert numerator(f32_bits(-1.0), two, f32_bits(-2.0), one) == 0
    assert is_nan(numerator(NAN, one, one, one))
    assert is_nan(numerator(one, one, one, NEGATIVE_NAN))
    assert is_nan(numerator(INFINITY, 0, one, one))
    assert is_nan(numerator(one, one, NEGATIVE_ZERO, NEGATIVE_INFINITY))
    assert is_nan(numerator(INFINITY, one, INFINITY, one))
    assert numerator(INFINITY, one, NEGATIVE_INFINITY, one) == math.inf
    assert numerator(INFINITY, f32_bits(-1.0), three, one) == -math.inf
    assert numerator(one, one, INFINITY, one) == -math.inf
    assert numerator(one, one, INFINITY, f32_bits(-1.0)) == math.inf
    # subnormal operands read as zero
    assert numerator(0x00000001, one, 0x80000003, one) == 0
    # ties of the exact difference go to the even significand
    quarter_ulp = f32_bits(2.0 ** -24)
    assert numerator(f32_bits(1 + 2.0 ** -23), one, quarter_ulp, one) == 1
    assert numerator(f32_bits(1 + 2.0 ** -22), one, quarter_ulp, one) == 1 + Fraction(1, 2 ** 22)
    assert numerator(f32_bits(-1 - 2.0 ** -22), one, quarter_ulp, f32_bits(-1.0)) == -1 - Fraction(1, 2 ** 22)
    # one rounding of the exact difference 1 + 2^-24 + 2^-46, which rounds up where a rounded product would tie to 1
    assert numerator(f32_bits(1 + 2.0 ** -23), f32_bits(1 + 2.0 ** -23), f32_bits(3 * 2.0 ** -24), one) \
        == 1 + Fraction(1, 2 ** 23)


def test_numerator_has_no_exponent_range():
    one = f32_bits(1.0)
    big = f32_bits(3.0e38)
    tiny = f32_bits(2.0 ** -70)
    assert numerator(big, big, one, one) == round_to_bits(f32_fraction(big) ** 2 - 1)
    assert numerator(big, f32_bits(-4.0), big, f32_bits(4.0)) == -8 * f32_fraction(big) ** 1
    assert numerator(tiny, tiny, 0, one) == Fraction(1, 2 ** 140)
    assert numerator(0, one, tiny, tiny) == -Fraction(1, 2 ** 140)
    smallest = f32_bits(2.0 ** -126)
    assert numerator(smallest, smallest, 0, one) == Fraction(1, 2 ** 252)
    largest = 0x7F7FFFFF
    assert numerator(largest, largest, f32_bits(-1.0), largest) == round_to_bits(
        f32_fraction(largest) ** 2 + f32_fraction(largest))
    # rounding keeps 24 significant bits at any exponent
    odd = f32_bits((2 ** 24 - 1) * 2.0 ** -100)
    assert numerator(odd, odd, 0, one) == round_to_bits(f32_fraction(odd) ** 2)
    assert numerator(odd, odd, 0, one) == Fraction(2 ** 24 - 2, 2 ** 176)


def round_to_bits(value):
    """Nearest even with 24 significant bits, by decimal-free integer arithmetic."""
    assert value != 0
    magnitude = abs(value)
    exponent = 0
    while magnitude >= 2 ** 24:
        magnitude /= 2
        exponent += 1
    while magnitude < 2 ** 23:
        magnitude *= 2
        exponent -= 1
    floor = magnitude.numerator // magnitude.denominator
    rest = magnitude - floor
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and floor % 2):
        floor += 1
    rounded = Fraction(floor) * Fraction(2) ** exponent
    return -rounded if value < 0 else rounded


def test_derivative_truncation():
    rng = seeded("cube_derivative_truncation")
    for _ in range(2000):
        n = round_to_bits(Fraction(rng.choice([-1, 1]) * rng.uniform(1, 2)) * Fraction(2) ** rng.randint(-150, 150))
        major = f32_bits(rng.uniform(1, 2) * 2.0 ** rng.randint(-10, 10))
        exponent = ((major >> 23) & 0xFF) - 127
        fraction = major & 0x7FFFFF
        i, j = fraction >> 15, (fraction >> 5) & 1023
        low = math.floor(Fraction(2 ** 34, (256 + i) ** 2) + Fraction(1, 2))
        high = math.floor(Fraction(2 ** 34, (257 + i) ** 2) + Fraction(1, 2))
        q = low - (((low - high) * j) >> 10)
        exact = n * q * Fraction(2) ** (-2 * exponent - 19)
        magnitude = abs(exact)
        top = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
        if Fraction(2) ** top > magnitude:
            top -= 1
        if top < -126:
            expected = 0
        elif top >= 128:
            expected = INFINITY | (NEGATIVE_ZERO if n < 0 else 0)
        else:
            quantum = Fraction(2) ** (top - 23)
            truncated = math.floor(magnitude / quantum) * quantum
            expected = f32_bits(float(-truncated if exact < 0 else truncated))
            # within 2^-15 of the true quotient N / (2 A^2)
            true = n / (2 * f32_fraction(major) ** 2)
            assert abs(f32_fraction(expected) / true - 1) < Fraction(1, 2 ** 15)
        assert face_derivative(n, major) == expected


def test_derivative_special_values():
    one = f32_bits(1.0)
    assert face_derivative(math.nan, one) == NAN
    assert face_derivative(-math.inf, one) == NEGATIVE_INFINITY
    assert face_derivative(math.inf, f32_bits(3.0)) == INFINITY
    assert face_derivative(Fraction(0), one) == 0
    assert face_derivative(Fraction(2), one) == one
    assert face_derivative(Fraction(-2), f32_bits(2.0)) == f32_bits(-0.25)
    assert face_derivative(Fraction(1), f32_bits(2.0 ** -70)) == INFINITY
    assert face_derivative(Fraction(-1), f32_bits(2.0 ** 70)) == 0
    assert face_derivative(Fraction(1, 2 ** 100), f32_bits(2.0 ** 13)) == 0
    assert face_derivative(Fraction(1, 2 ** 100), f32_bits(2.0 ** 10)) == f32_bits(2.0 ** -121)
    assert face_derivative(Fraction(1, 2 ** 100), f32_bits(2.0 ** -12)) == f32_bits(2.0 ** -77)
    # numerators outside the fp32 range still give an fp32 derivative
    assert face_derivative(Fraction(1, 2 ** 140), f32_bits(2.0 ** -20)) == f32_bits(2.0 ** -101)
    assert face_derivative(Fraction(2 ** 140), f32_bits(2.0 ** 20)) == f32_bits(2.0 ** 99)


def test_wide_numerators_keep_the_derivative():
    """Directions of 2^70 and 2^-64 on +X with explicit derivatives of the same size along -z give -0.5.

    The numerators are -2^140 and -2^-128, outside the fp32 range.
    """
    for scale in (2.0 ** 70, 2.0 ** -64):
        lane = cube_lane([bits3((scale, 0.0, 0.0))] * 4, [bits3((0.0, 0.0, scale))] * 4, [bits3((0.0, scale, 0.0))] * 4, 0, True)
        assert FACE_NAMES[lane.face] == "+X"
        assert lane.numerators == (-Fraction(scale) ** 2, 0, 0, -Fraction(scale) ** 2)
        assert lane.derivatives == (f32_bits(-0.5), 0, 0, f32_bits(-0.5))


def test_opposite_lanes_alias_instead_of_a_small_footprint():
    """Lanes (1, 0, 0.01) on +X and (-1, 0, 0.01) on -X on a 1024 face.

    The plain quotient rule gives ds/dx = -0.01, about 10 texels, although the
    whole cube lies between the two pixels. Each x pair has A(P) = -1 on the
    lane's face, so the numerators are +infinity and the lane takes the
    coarsest level.
    """
    size = 1024
    model, _ = cube_model(size, samplers=[SamplerDescriptor(filter=FILTER_TRILINEAR)])
    directions = [(1.0, 0.0, 0.01), (-1.0, 0.0, 0.01), (1.0, 0.001, 0.01), (-1.0, 0.001, 0.01)]
    plain = (-0.01 * 1.0 - (-0.01) * -1.0) / 2 * size
    assert 10 < abs(plain) < 11
    model.sample(Request.from_floats(*[[d[i] for d in directions] for i in range(3)]))
    for index, lane in enumerate(model.last_trace.lanes):
        assert FACE_NAMES[lane.cube.face] == ("+X", "-X")[index & 1]
        assert lane.cube.numerators[:2] == (math.inf, math.inf)
        assert lane.cube.derivatives[:2] == (INFINITY, INFINITY)
        assert (lane.lod_raw, lane.level, lane.blend) == (8191, 10, 0)


def test_aliasing_implicit_pairs_take_the_coarsest_level():
    """Lanes a quarter turn apart: lane 1 looks down -X, which on the +Z face of lane 0 has A = 0."""
    directions = [bits3(v) for v in ((0.1, 0.2, 1.0), (-1.0, 0.0, 0.0), (0.1, 0.3, 1.0), (0.2, 0.3, 1.0))]
    lane = cube_lane(directions, None, None, 0, False)
    assert FACE_NAMES[lane.face] == "+Z"
    assert lane.numerators[:2] == (math.inf, math.inf)
    assert lane.derivatives[:2] == (INFINITY, INFINITY)
    assert all(isinstance(n, Fraction) for n in lane.numerators[2:])
    # a negative major on the lane's face, and a degenerate neighbour with A = -0
    for other in ((0.3, 0.1, -1.0), (0.0, 0.0, -0.0)):
        directions[1] = bits3(other)
        assert cube_lane(directions, None, None, 0, False).derivatives[:2] == (INFINITY, INFINITY)
    # the aliasing rule comes before the special values
    directions[1] = (NAN, f32_bits(0.1), f32_bits(-1.0))
    assert cube_lane(directions, None, None, 0, False).numerators[:2] == (math.inf, math.inf)
    directions[1] = (f32_bits(0.1), f32_bits(0.1), NEGATIVE_INFINITY)
    assert cube_lane(directions, None, None, 0, False).numerators[:2] == (math.inf, math.inf)
    directions[1] = (f32_bits(0.1), f32_bits(0.1), 0x80000001)
    assert cube_lane(directions, None, None, 0, False).numerators[:2] == (math.inf, math.inf)
    # a NaN neighbour is no aliasing pair, and its NaN numerators give NaN derivatives
    directions[1] = (f32_bits(0.1), NAN, f32_bits(1.0))
    result = cube_lane(directions, None, None, 0, False)
    assert is_nan(result.numerators[1]) and result.derivatives[1] == NAN
    assert result.numerators[0] == 0
    directions[1] = (INFINITY, 0, f32_bits(1.0))
    assert cube_lane(directions, None, None, 0, False).derivatives[0] == INFINITY
    # explicit derivatives with a negative A(P) are ordinary pairs
    explicit = [bits3((0.0, 0.0, -1.0))] * 4
    result = cube_lane([bits3((0.1, 0.2, 1.0))] * 4, explicit, explicit, 0, True)
    assert result.derivatives[0] == f32_bits(float(np.float32(0.1)) / 2)


def test_explicit_derivative_follows_the_centre():
    rng = seeded("cube_explicit_gradient")
    step = 2.0 ** -12
    checked = 0
    for _ in range(300):
        direction = np.float32([rng.uniform(-1, 1) for _ in range(3)])
        derivative = np.float32([rng.uniform(-1, 1) for _ in range(3)])
        if np.max(np.abs(direction)) < 0.5:
            continue
        lane = cube_lane([bits3(direction)] * 4, [bits3(derivative)] * 4, [bits3(-derivative)] * 4, 0, True)
        name = FACE_NAMES[lane.face]
        centre_point = direction.astype(np.float64)
        offset = step * derivative.astype(np.float64)
        ahead, behind = project(centre_point + offset), project(centre_point - offset)
        if ahead[0] != name or behind[0] != name:
            continue
        for value, index in ((lane.derivatives[0], 1), (lane.derivatives[1], 2)):
            expected = (ahead[index] - behind[index]) / (2 * step)
            assert abs(f32_value(value) - expected) < 1e-4 * (1 + abs(expected)), (direction, derivative)
        assert lane.derivatives[2] == lane.derivatives[0] ^ 0x80000000 or lane.derivatives[0] == 0
        assert lane.derivatives[3] == lane.derivatives[1] ^ 0x80000000 or lane.derivatives[1] == 0
        checked += 1
    assert checked > 100


def test_implicit_derivative_is_the_centre_difference_at_equal_major():
    rng = seeded("cube_implicit_difference")
    for _ in range(300):
        lanes = [(rng.uniform(-0.9, 0.9), rng.uniform(-0.9, 0.9), 1.0) for _ in range(4)]
        directions = [bits3(v) for v in lanes]
        results = [cube_lane(directions, None, None, lane, False) for lane in range(4)]
        assert all(FACE_NAMES[r.face] == "+Z" for r in results)
        # with A = 1 for every lane the quotient rule is exactly s1 - s0, rounded once to fp32
        for lane, result in enumerate(results):
            right, left = results[(lane & 2) | 1], results[lane & 2]
            below, above = results[(lane & 1) | 2], results[lane & 1]
            expected_s = (f32_fraction(directions[(lane & 2) | 1][0]) - f32_fraction(directions[lane & 2][0])) / 2
            got = f32_fraction(result.derivatives[0])
            assert abs(got - expected_s) <= abs(expected_s) * Fraction(1, 2 ** 15) + Fraction(1, 2 ** 40)
            assert abs(f32_value(result.derivatives[0]) - (f32_value(right.s) - f32_value(left.s))) < 1e-6
            assert abs(f32_value(result.derivatives[3]) - (f32_value(below.t) - f32_value(above.t))) < 1e-6


# model set-up

def cube_model(size, fmt=FORMAT_RGBA8_UNORM, levels=None, layer_stride=None, fill=None, samplers=()):
    """Model with a cube at texture index 0 and the given samplers at indices 0 upward.

    ``fill`` is the element bytes written to every element of every face and level.
    """
    memory = Memory()
    model = CptModel(memory)
    model.tex_base, model.smp_base = 0x10, 0x20
    levels = size.bit_length() if levels is None else levels
    texture = TextureDescriptor(width=size, height=size, fmt=fmt, kind=TYPE_CUBE, levels=levels, layers=6, base=0x1000)
    offset = 0
    for level in range(levels):
        texture.level_offsets[level] = offset
        offset += (texture.level_bytes(level) + 255) // 256
    texture.level_offsets[0] = 0
    texture.layer_stride = offset if layer_stride is None else layer_stride
    memory.write(model.texture_address(0), texture.pack())
    if fill is not None:
        for face in range(6):
            for level in range(levels):
                memory.write(texture.level_start(level, face), fill * (texture.level_bytes(level) // len(fill)))
    for index, sampler in enumerate(samplers):
        memory.write(model.sampler_address(index), sampler.pack())
    return model, texture


def face_direction(name, s, t):
    return bits3(point_on_face(name, s, t))


def lane_reads(trace, lane=0):
    return {read.k: (read.layer, read.x, read.y) for read in trace.lanes[lane].texels}


def test_cube_descriptor_checks():
    model, texture = cube_model(8, samplers=[SamplerDescriptor()])
    for width, height, layers in ((8, 4, 6), (8, 8, 5), (8, 8, 12)):
        bad = TextureDescriptor(width=width, height=height, kind=TYPE_CUBE, levels=1, layers=layers, base=0x1000)
        model.memory.write(model.texture_address(1), bad.pack())
        model.invalidate(1)
        assert model.sample(Request.from_floats(1.0, 0.0, 0.0, tex=1)).error
    assert not model.sample(Request.from_floats(1.0, 0.0, 0.0, tex=0)).error


def test_parallel_derivative_gives_no_footprint():
    """A derivative along the direction has zero face-space derivative.

    Direction (0.6, 0.55, 1.0) lies on +Z with sc = 0.6, tc = -0.55 and A = 1.
    The x derivative is five times the direction, each component rounded to
    fp32 (3.0, 2.75, 5.0). With every product and difference at 8-bit setup
    precision the quotient rule leaves (6, -8) texels on a 1024 face, a
    10-texel footprint. The fp32 numerators are at the rounding level.
    """
    size = 1024
    direction = np.array([0.6, 0.55, 1.0], dtype=np.float32)
    derivative = np.float32(5) * direction
    assert [float(c) for c in derivative] == [3.0, 2.75, 5.0]

    def setup_precision(value):
        exponent = math.floor(math.log2(abs(value)))
        return math.copysign(math.floor(abs(value) * 2.0 ** (7 - exponent)) * 2.0 ** (exponent - 7), value)

    sc, tc, major = float(direction[0]), -float(direction[1]), float(direction[2])
    dsc, dtc, dmajor = float(derivative[0]), -float(derivative[1]), float(derivative[2])
    coarse_s = (setup_precision(dsc) * setup_precision(major) - setup_precision(sc) * setup_precision(dmajor)) / 2 * size
    coarse_t = (setup_precision(dtc) * setup_precision(major) - setup_precision(tc) * setup_precision(dmajor)) / 2 * size
    assert (coarse_s, coarse_t) == (6.0, -8.0)

    samplers = [SamplerDescriptor(filter=FILTER_TRILINEAR),
                SamplerDescriptor(filter=FILTER_ANISOTROPIC, max_probes=16, parameter_set=UNIT_NEAREST_SET),
                SamplerDescriptor(filter=FILTER_ANISOTROPIC, max_probes=16, parameter_set=HIGH_QUALITY_SET)]
    model, _ = cube_model(size, samplers=samplers)
    for smp in range(len(samplers)):
        request = Request.from_floats(*[[float(c)] * 4 for c in direction], smp=smp,
                                      dudx=float(derivative[0]), dvdx=float(derivative[1]), drdx=float(derivative[2]),
                                      dudy=0.0, dvdy=0.0, drdy=0.0)
        model.sample(request)
        lane = model.last_trace.lanes[0]
        assert FACE_NAMES[lane.cube.face] == "+Z"
        numerators = [abs(n) for n in lane.cube.numerators[:2]]
        assert 0 < max(numerators) <= Fraction(1, 2 ** 22), numerators
        texels = [abs(f32_value(d)) * size for d in lane.cube.derivatives]
        assert max(texels) < 2.0 ** -10, texels
        assert lane.probes == 1
        assert (lane.level, lane.blend) == (0, 0)
        assert lane.lod_raw <= 0


def test_probe_far_past_the_edge_folds_once_short_of_the_centre_line():
    """An anisotropic lane on +X next to its s0 edge with a probe 88 texels past that edge on a 64 face."""
    size = 64
    sampler = SamplerDescriptor(filter=FILTER_ANISOTROPIC, max_probes=16, parameter_set=UNIT_NEAREST_SET)
    model, texture = cube_model(size, samplers=[sampler])
    request = Request.from_floats(1.0, 0.0, 0.99, dudx=0.0, dvdx=0.0, drdx=-3.15, dudy=0.0, dvdy=-2.0 / size, drdy=0.0)
    model.sample(request)
    lane = model.last_trace.lanes[0]
    assert FACE_NAMES[lane.cube.face] == "+X" and lane.probes == 16 and lane.cube.t == HALF

    positions = [probe_position(lane.cube.s, lane.feline.step_u, n) for n in range(-15, 16, 2)]
    farthest = min(f32_value(p) for p in positions)
    assert 87 <= -farthest * size <= 90, farthest * size
    beyond = [index for index, p in enumerate(positions) if f32_value(p) <= -1.0]
    past = [index for index, p in enumerate(positions) if -1.0 < f32_value(p) < 0]
    assert beyond and past

    for index, (face, u, v) in enumerate(lane.cube.folds):
        if index in beyond:
            # U is clamped to -2^32, so d = 2^32, r = R[1024] = 5,592,405 and a = 2^31 - 128 r
            assert (FACE_NAMES[face], u, v) == ("+Z", ONE - 1_431_655_808, ONE // 2)
        elif index in past:
            # across s0 of +X onto +Z (shared edge s1), within 2^12 of the projection and short of the centre line
            depth = -math.floor(f32_value(positions[index]) * 2 ** 32)
            exact = Fraction(2 ** 31 * depth, 2 ** 31 + depth)
            assert FACE_NAMES[face] == "+Z" and v == ONE // 2
            assert abs(ONE - u - exact) < 2 ** 12 and ONE - u <= 1_431_655_808
        elif 0 <= f32_value(positions[index]) <= 1.0:
            assert face == lane.cube.face
        assert 0 <= u <= ONE and 0 <= v <= ONE

    for read in lane.texels:
        width, _ = texture.level_size(read.level)
        assert 0 <= read.x < width and 0 <= read.y < width
        start = texture.level_start(read.level, read.layer)
        assert start <= read.address < start + texture.level_bytes(read.level)
        if read.probe in beyond:
            # a footprint two thirds of a half face into +Z reads +Z alone, around column 2/3 of its width
            landing = (ONE - 1_431_655_808) * width / ONE - 0.5
            assert FACE_NAMES[read.layer] == "+Z" and read.x in (math.floor(landing), math.floor(landing) + 1), (read.x, read.level)


# worked cases of the fold, by hand from the Folding rules: R[i] = round(2^33 / (512 + i)), i = d >> 22,
# j = (d >> 10) & 4095, r = R[i] - (((R[i] - R[i + 1]) * j) >> 12), a = 2^31 - 128 r,
# l = 2^31 + floor((w - 2^31) r / 2^24) clamped to [0, 2^32]

# the edge table of the specification: face, edge, adjacent face, shared edge, along reversed
SPECIFIED_EDGES = (
    ("+X", "s0", "+Z", "s1", False), ("+X", "s1", "-Z", "s0", False), ("+X", "t0", "+Y", "s1", True), ("+X", "t1", "-Y", "s1", False),
    ("-X", "s0", "-Z", "s1", False), ("-X", "s1", "+Z", "s0", False), ("-X", "t0", "+Y", "s0", False), ("-X", "t1", "-Y", "s0", True),
    ("+Y", "s0", "-X", "t0", False), ("+Y", "s1", "+X", "t0", True), ("+Y", "t0", "-Z", "t0", True), ("+Y", "t1", "+Z", "t0", False),
    ("-Y", "s0", "-X", "t1", True), ("-Y", "s1", "+X", "t1", False), ("-Y", "t0", "+Z", "t1", False), ("-Y", "t1", "-Z", "t1", True),
    ("+Z", "s0", "-X", "s1", False), ("+Z", "s1", "+X", "s0", False), ("+Z", "t0", "+Y", "t1", False), ("+Z", "t1", "-Y", "t0", False),
    ("-Z", "s0", "+X", "s1", False), ("-Z", "s1", "-X", "s0", False), ("-Z", "t0", "+Y", "t0", True), ("-Z", "t1", "-Y", "t1", True),
)

# (s, t) half a face past each edge at 0.75 along it: d = 2^31, w = 3 * 2^30
HALF_FACE_PAST = {"s0": (-0.5, 0.75), "s1": (1.5, 0.75), "t0": (0.75, -0.5), "t1": (0.75, 1.5)}


def test_fold_half_a_face_past_every_edge():
    """d = 2^31 gives i = 512, j = 0 and r = R[512] = 2^23, so a = 2^30 and l = 2^31 + 2^29 (2^31 - 2^29 reversed)."""
    for face, edge, adjacent, shared, reversed_along in SPECIFIED_EDGES:
        s, t = HALF_FACE_PAST[edge]
        across = 2 ** 30 if shared in ("s0", "t0") else 3 * 2 ** 30
        along = 2 ** 31 - 2 ** 29 if reversed_along else 2 ** 31 + 2 ** 29
        expected = (adjacent, across, along) if shared in ("s0", "s1") else (adjacent, along, across)
        folded_face, u, v = fold_probe(FACE_NAMES.index(face), f32_bits(s), f32_bits(t))
        assert (FACE_NAMES[folded_face], u, v) == expected, (face, edge)


def test_fold_at_depth_zero_and_one():
    """On the edge a probe stays on its face. At d = 1 (and up to d = 1023, where j = 0) r = R[0] = 2^24, so a = 0 and
    l = w: the probe lands on the shared edge of the adjacent face at the same along coordinate. Past s1 and t1 the
    smallest depth in fp32 is 2^9, one unit in the last place of 1.0."""
    for face, edge, adjacent, shared, reversed_along in SPECIFIED_EDGES:
        index = FACE_NAMES.index(face)
        on_edge = {"s0": (0.0, 0.375), "s1": (1.0, 0.375), "t0": (0.375, 0.0), "t1": (0.375, 1.0)}[edge]
        assert fold_probe(index, *map(f32_bits, on_edge)) == (index, math.floor(on_edge[0] * ONE), math.floor(on_edge[1] * ONE))
        for past in (2.0 ** -32, 2.0 ** -23):
            if edge in ("s1", "t1") and past < 2.0 ** -23:
                continue
            s, t = {"s0": (-past, 0.375), "s1": (1 + past, 0.375), "t0": (0.375, -past), "t1": (0.375, 1 + past)}[edge]
            across = 0 if shared in ("s0", "t0") else ONE
            along = ONE - 3 * 2 ** 29 if reversed_along else 3 * 2 ** 29
            expected = (adjacent, across, along) if shared in ("s0", "s1") else (adjacent, along, across)
            folded_face, u, v = fold_probe(index, f32_bits(s), f32_bits(t))
            assert (FACE_NAMES[folded_face], u, v) == expected, (face, edge, past)


def test_fold_interpolated_depths():
    """Depths between table entries and at the ends of the table, on +X past s0 (onto +Z, shared edge s1, so U = 2^32 - a)
    and past s1 (onto -Z, shared edge s0, so U = a), at t = 0.5 (l = 2^31) and t = 0.25 (w - 2^31 = -2^30)."""
    # d = 6,291,456 = 2^22 + 2^21: i = 1, j = 2048, R[1] = 16,744,512, R[2] = 16,711,935,
    # r = 16,744,512 - ((32,577 * 2048) >> 12) = 16,728,224 and a = 2^31 - 2,141,212,672 = 6,270,976
    assert fold_probe(0, f32_bits(-1.5 * 2.0 ** -10), HALF) == (4, ONE - 6_270_976, ONE // 2)
    # l = 2^31 + floor(-2^30 * 16,728,224 / 2^24) = 2^31 - 1,070,606,336 = 1,076,877,312
    assert fold_probe(0, f32_bits(-1.5 * 2.0 ** -10), f32_bits(0.25)) == (4, ONE - 6_270_976, 1_076_877_312)
    # d = 2^30: i = 256, j = 0, r = R[256] = 11,184,811, a = 715,827,840 and l = 2^31 - 715,827,904
    assert fold_probe(0, f32_bits(-0.25), f32_bits(0.25)) == (4, ONE - 715_827_840, 1_431_655_744)
    # d = 2^27 (the depth of design review case D2 on a 256-texel face): i = 32, r = R[32] = 15,790,321, a = 126,322,560
    assert fold_probe(0, f32_bits(1 + 2.0 ** -5), HALF) == (5, 126_322_560, ONE // 2)
    # s = 2.0 gives U = 2^33, clamped to 2^33 - 1, so d = 2^32 - 1: i = 1023, j = 4095,
    # r = 5,596,049 - ((3,644 * 4095) >> 12) = 5,592,406 and a = 1,431,655,680
    assert fold_probe(0, f32_bits(2.0), HALF) == (5, 1_431_655_680, ONE // 2)
    assert fold_probe(0, INFINITY, HALF) == (5, 1_431_655_680, ONE // 2)
    # s = -1.0 gives d = 2^32 and i = 1024: r = R[1024] = 5,592,405 and a = 1,431,655,808, the deepest landing.
    # l = 2^31 + floor(-2^30 * 5,592,405 / 2^24) = 2^31 - 357,913,920
    assert fold_probe(0, f32_bits(-1.0), f32_bits(0.25)) == (4, ONE - 1_431_655_808, 1_789_569_728)
    assert fold_probe(0, f32_bits(-3.0), f32_bits(0.25)) == (4, ONE - 1_431_655_808, 1_789_569_728)
    assert fold_probe(0, NEGATIVE_INFINITY, f32_bits(0.25)) == (4, ONE - 1_431_655_808, 1_789_569_728)
    # a NaN coordinate reads as 0 and keeps the probe on its face
    assert fold_probe(0, NAN, HALF) == (0, 0, ONE // 2)
    assert fold_probe(2, f32_bits(1.0), 0) == (2, ONE, 0)


def test_fold_at_corners():
    """A probe past two edges folds across the edge of the greater depth, the u axis on a tie, with the along
    coordinate w taken unclamped from step 1."""
    # +X, s = -0.5 and t = -0.25: d_U = 2^31 > d_V = 2^30, across s0 onto +Z (shared s1): a = 2^30 and
    # l = 2^31 + floor((-2^30 - 2^31) * 2^23 / 2^24) = 2^29. The projection of (1, 1.5, 2) on +Z is (0.75, 0.125).
    assert fold_probe(0, f32_bits(-0.5), f32_bits(-0.25)) == (4, 3 * 2 ** 30, 2 ** 29)
    # +X, s = -0.25 and t = 1.5: d_V is the greater, across t1 onto -Y (shared s1): U = 2^32 - 2^30 and V = l = 2^29.
    # The projection of (1, -2, 1.5) on -Y is (0.75, 0.125).
    assert fold_probe(0, f32_bits(-0.25), f32_bits(1.5)) == (3, 3 * 2 ** 30, 2 ** 29)
    # +X, s = -0.5 and t = 1.5: a tie, across s0 onto +Z: a = 2^30 and l = 2^31 + floor(2^32 * 2^23 / 2^24) = 2^32
    assert fold_probe(0, f32_bits(-0.5), f32_bits(1.5)) == (4, 3 * 2 ** 30, ONE)
    # +Y, s = 1.25 and t = -0.5: d_V is the greater, across t0 onto -Z (shared t0, reversed): V = a = 2^30 and
    # l = 2^31 + floor(3 * 2^30 * 2^23 / 2^24) = 7 * 2^29, so U = 2^32 - l = 2^29.
    # The projection of (1.5, 1, -2) on -Z is (0.125, 0.25).
    assert fold_probe(2, f32_bits(1.25), f32_bits(-0.5)) == (5, 2 ** 29, 2 ** 30)
    # the clamp of l: a tie at d = 6,291,456 (r = 16,728,224 from the interpolated case) gives
    # l = 2^31 + floor((2^31 + 6,291,456) * 16,728,224 / 2^24) = 2^32 + 2,108, clamped to 2^32
    assert fold_probe(0, f32_bits(-1.5 * 2.0 ** -10), f32_bits(1 + 1.5 * 2.0 ** -10)) == (4, ONE - 6_270_976, ONE)
    # and on -Z past s1 and t0 at the same tie: across s1 onto -X (shared s0): U = a, l clamped to 0
    assert fold_probe(5, f32_bits(1 + 1.5 * 2.0 ** -10), f32_bits(-1.5 * 2.0 ** -10)) == (1, 6_270_976, 0)


def test_fold_reciprocal_table():
    """The statements of the Folding rules on R and r: the end entries, no rounding tie, the spread of neighbours,
    r never increasing with d and staying in [5,592,405, 2^24]."""
    table = [Fraction(2 ** 33, 512 + i) for i in range(1025)]
    assert FOLD_RECIPROCAL[0] == 2 ** 24 and FOLD_RECIPROCAL[1024] == 5_592_405
    for exact, entry in zip(table, FOLD_RECIPROCAL):
        assert abs(entry - exact) < Fraction(1, 2) or exact.denominator == 1
    steps = [FOLD_RECIPROCAL[i] - FOLD_RECIPROCAL[i + 1] for i in range(1024)]
    assert min(steps) == 3_644 and max(steps) == 32_704
    previous = 2 ** 24
    for i in range(1024):
        for j in (0, 1, 2048, 4094, 4095):
            r = fold_reciprocal((i << 22) | (j << 10) | 1023)
            assert r <= previous and 5_592_405 <= r <= 2 ** 24
            previous = r
    assert fold_reciprocal(2 ** 32) == 5_592_405


def test_fold_within_the_stated_distance_of_the_projection():
    """The folded coordinates differ from the projection by less than 2^12 (a and, inside the face, l), and land at
    most 1,431,655,808 (two thirds of a half face) from the shared edge."""
    rng = seeded("cube fold against the projection")
    depths = [1, 1023, 1024, 2 ** 22 - 1, 2 ** 22, 2 ** 31, 2 ** 32 - 1, 2 ** 32] + [rng.randrange(1, 2 ** 32 + 1) for _ in range(3000)]
    depths += [rng.randrange(1, 2 ** 24) for _ in range(1000)]
    worst_across = worst_along = 0
    for depth in depths:
        a = 2 ** 31 - 128 * fold_reciprocal(depth)
        across = Fraction(2 ** 31 * depth, 2 ** 31 + depth)
        worst_across = max(worst_across, abs(a - across))
        assert 0 <= a <= 1_431_655_808
        for w in (0, ONE, rng.randrange(0, ONE + 1)):
            l = 2 ** 31 + (((w - 2 ** 31) * fold_reciprocal(depth)) >> 24)
            along = 2 ** 31 + Fraction((w - 2 ** 31) * 2 ** 31, 2 ** 31 + depth)
            worst_along = max(worst_along, abs(l - along))
    assert worst_across < 2 ** 12 and worst_along < 2 ** 12, (float(worst_across), float(worst_along))


def expected_footprint(name, s, t, size):
    """Texels k = 0 to 3 of a bilinear footprint at (s, t) on a face, by geometry and the corner clamp."""
    x0 = math.floor(s * size - 0.5)
    y0 = math.floor(t * size - 0.5)
    result = {}
    for k in range(4):
        x = x0 + (k & 1)
        y = y0 + (k >> 1)
        x_outside = not 0 <= x < size
        y_outside = not 0 <= y < size
        if x_outside and y_outside:
            result[k] = (name, min(max(x, 0), size - 1), min(max(y, 0), size - 1))
        elif x_outside or y_outside:
            # the centre of the texel past the edge, projected onto the cube
            other, s_new, t_new = project(point_on_face(name, (x + 0.5) / size, (y + 0.5) / size))
            result[k] = (other, math.floor(s_new * size), math.floor(t_new * size))
        else:
            result[k] = (name, x, y)
    return result


@pytest.mark.parametrize("filter_mode, probe_filter, lod", [
    (FILTER_BILINEAR, 0, 0.0),
    (FILTER_TRILINEAR, 0, 1.5),
    (FILTER_TRILINEAR, 1, 0.25),
])
def test_footprints_at_every_edge_and_corner(filter_mode, probe_filter, lod):
    size = 8
    sampler = SamplerDescriptor(filter=filter_mode, probe_filter=probe_filter)
    model, texture = cube_model(size, samplers=[sampler])
    low, high, middle = 0.2 / size, 1 - 0.2 / size, 3.7 / size
    edges, corners = set(), set()
    for name in FACE_NAMES:
        positions = [(low, middle), (high, middle), (middle, low), (middle, high),
                     (low, low), (high, low), (low, high), (high, high)]
        for index, (s, t) in enumerate(positions):
            request = Request.from_floats(*[[f32_value(c)] * 4 for c in face_direction(name, s, t)], lod=lod, lod_explicit=True)
            model.sample(request)
            trace = model.last_trace
            assert not trace.error
            lane = trace.lanes[0]
            assert (lane.level, lane.blend) == (int(lod), round((lod % 1) * 256))
            got = {k: (FACE_NAMES[face], x, y) for k, (face, x, y) in lane_reads(trace).items()}
            expected = {}
            for j in range(2 if lane.blend else 1):
                level_size, _ = texture.level_size(lane.level + j)
                for k, texel in expected_footprint(name, s, t, level_size).items():
                    expected[k + 4 * j] = texel
            assert got == expected, (name, s, t)
            assert sum(read.weight for read in lane.texels) == 1 << 32
            faces = frozenset(face for k, (face, _, _) in got.items() if k < 4)
            if index < 4:
                assert len(faces) == 2, (name, s, t)
                edges.add(faces)
            else:
                assert len(faces) == 3, (name, s, t)
                corners.add(faces)
    assert len(edges) == 12
    assert len(corners) == 8


def test_probe_fold_matches_the_projection():
    for face, name in enumerate(FACE_NAMES):
        for edge in (EDGE_S0, EDGE_S1, EDGE_T0, EDGE_T1):
            for depth in (2.0 ** -10, 2.0 ** -7):
                for along in (0.125, 0.625):
                    s, t = edge_point(edge, depth, along)
                    folded_face, u, v = fold_probe(face, f32_bits(s), f32_bits(t))
                    other, s_new, t_new = project(point_on_face(name, s, t))
                    assert FACE_NAMES[folded_face] == other
                    # the projection keeps the depth to second order and shrinks the along coordinate by 1 / (1 + 2 depth)
                    across, along_error = u / ONE - s_new, v / ONE - t_new
                    if CUBE_EDGES[(face, edge)][1] in (EDGE_T0, EDGE_T1):
                        across, along_error = along_error, across
                    assert abs(across) <= 3 * depth * depth
                    assert abs(along_error) <= depth


def test_point_sample_on_the_far_edge_reads_the_adjacent_face():
    # (1, 0, 1) ties x with z, so +Z is selected with s = 1.0 exactly, and x0 = W is taken from +X across s1
    size = 8
    model, _ = cube_model(size, levels=1, samplers=[SamplerDescriptor(filter=FILTER_POINT)])
    model.sample(Request.from_floats(1.0, 0.0, 1.0))
    lane = model.last_trace.lanes[0]
    assert (FACE_NAMES[lane.cube.face], lane.cube.s, lane.cube.t) == ("+Z", f32_bits(1.0), HALF)
    assert lane.cube.folds == [(4, ONE, ONE // 2)]
    assert lane_reads(model.last_trace) == {0: (0, 0, size // 2)}


# placement

def edge_quad(name, s, t):
    return Request.from_floats(*[[f32_value(c)] * 4 for c in face_direction(name, s, t)])


@pytest.mark.parametrize("layer_stride", [None, 0])
def test_faces_are_different_lines(layer_stride):
    """+X at its t0 edge reads +Y, where texel (7, 0) of +X and (7, 0) of +Y share line coordinates."""
    size = 8
    model, texture = cube_model(size, levels=1, layer_stride=layer_stride, samplers=[SamplerDescriptor(filter=FILTER_BILINEAR)])
    model.sample(edge_quad("+X", 1 - 1.3 / size, 0.2 / size))
    trace = model.last_trace
    reads = lane_reads(trace)
    assert {FACE_NAMES[face] for face, _, _ in reads.values()} == {"+X", "+Y"}
    lines = {(face, x >> 2, y >> 2) for face, x, y in reads.values()}
    assert len(lines) == 2
    if layer_stride == 0:
        assert len({read.address // 64 for read in trace.lanes[0].texels}) == 1
    lane_footprints = [f for f in footprints(trace) if f.lane == 0]
    assert len(lane_footprints) == 1 and lane_footprints[0].corner_placed
    for k, copy in lane_footprints[0].copies.items():
        face, x, y = reads[k]
        lx, ly = x >> 2, y >> 2
        assert copy.tag_bank == k
        assert copy.set == ((lx >> 1) & 15) ^ (((ly >> 1) & 3) << 2) ^ ((ly >> 3) & 3) ^ face
    residency = Residency()
    first = residency.access(trace)
    assert len(first.fills) == 4 and not first.hits
    assert residency.access(trace).all_hit


def test_interior_cube_footprint_is_naturally_placed():
    size = 16
    model, _ = cube_model(size, levels=1, samplers=[SamplerDescriptor(filter=FILTER_BILINEAR)])
    model.sample(edge_quad("-Y", 5.6 / size, 9.3 / size))
    trace = model.last_trace
    assert {read.layer for read in trace.lanes[0].texels} == {3}
    assert not any(f.corner_placed for f in footprints(trace))


# whole lanes

def test_wrap_modes_are_ignored():
    size = 8
    samplers = [SamplerDescriptor(filter=FILTER_BILINEAR, wrap_u=wrap, wrap_v=wrap)
                for wrap in (WRAP_REPEAT, WRAP_MIRROR, WRAP_CLAMP_EDGE, WRAP_CLAMP_BORDER)]
    model, _ = cube_model(size, levels=1, samplers=samplers)
    for name in FACE_NAMES:
        for s, t in ((0.01, 0.5), (0.99, 0.99), (0.5, 0.02)):
            results = []
            for smp in range(len(samplers)):
                request = edge_quad(name, s, t)
                request.smp = smp
                model.sample(request)
                lane = model.last_trace.lanes[0]
                assert not lane.border
                results.append(sorted((r.k, r.layer, r.x, r.y, r.weight) for r in lane.texels))
            assert all(result == results[0] for result in results)


def constant_directions(rng):
    """Lane directions: interior, near edges and corners, and degenerate."""
    name = rng.choice(FACE_NAMES)
    kind = rng.random()
    if kind < 0.1:
        return [rng.choice([(0, 0, 0), (NAN, 0, 0), (INFINITY, 0, f32_bits(1.0))])] * 4
    base = [rng.uniform(0, 1) for _ in range(2)]
    if kind < 0.6:
        base = [rng.choice([rng.uniform(-0.01, 0.02), rng.uniform(0.98, 1.01), c]) for c in base]
    spread = 10 ** rng.uniform(-4, -0.5)
    lanes = []
    for lane in range(4):
        s = base[0] + spread * (lane & 1) * rng.uniform(0.5, 1.5)
        t = base[1] + spread * (lane >> 1) * rng.uniform(0.5, 1.5)
        scale = rng.uniform(0.5, 3)
        lanes.append(bits3(scale * point_on_face(name, s, t)))
    return lanes


def unorm_half(code):
    return int(np.array([code / 255], dtype=np.float16).view(np.uint16)[0])


@pytest.mark.parametrize("fmt", [FORMAT_RGBA8_UNORM, FORMAT_RGBA16F, FORMAT_R32F])
def test_constant_colour_in_every_filter_mode(fmt):
    size = 16
    if fmt == FORMAT_RGBA8_UNORM:
        codes = (0x35, 0xC4, 0x00, 0xFF)
        fill = encode_texel(fmt, codes)
        expected = tuple(unorm_half(c) for c in codes)
    elif fmt == FORMAT_RGBA16F:
        halves = tuple(int(np.array([v], dtype=np.float16).view(np.uint16)[0]) for v in (0.3, -2.5, 1000.0, 1.0))
        fill = encode_texel(fmt, halves)
        expected = halves
    else:
        value = f32_bits(-0.123456789)
        fill = encode_texel(fmt, (value,))
        expected = (value & 0xFFFF, value >> 16, 0, 0)
    samplers = []
    for filter_mode in (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR, FILTER_ANISOTROPIC):
        for probe_filter in (0, 1):
            for parameter_set in ((HIGH_QUALITY_SET, HIGH_EFFICIENCY_SET, UNIT_NEAREST_SET) if filter_mode == FILTER_ANISOTROPIC else (0,)):
                samplers.append(SamplerDescriptor(filter=filter_mode, probe_filter=probe_filter, max_probes=16,
                                                  parameter_set=parameter_set))
    model, _ = cube_model(size, fmt=fmt, fill=fill, samplers=samplers)
    rng = seeded(f"cube_constant_{fmt}")
    probes = 0
    folded = 0
    for index in range(12 * len(samplers)):
        directions = constant_directions(rng)
        smp = index % len(samplers)
        request = Request(u=tuple(d[0] for d in directions), v=tuple(d[1] for d in directions),
                          r=tuple(d[2] for d in directions), smp=smp, tag=index & 0xFFF)
        if rng.random() < 0.5:
            request.deriv_explicit = True
            for name in ("dudx", "dvdx", "drdx", "dudy", "dvdy", "drdy"):
                setattr(request, name, tuple(f32_bits(rng.choice([-1, 1]) * 10 ** rng.uniform(-4, 0.5)) for _ in range(4)))
        response = model.sample(request)
        assert not response.error
        assert all(lane == expected for lane in response.lanes), (index, response.describe())
        probes += max(lane.probes for lane in model.last_trace.lanes)
        folded += sum(1 for lane in model.last_trace.lanes for read in lane.texels if read.layer != lane.layer)
    assert probes > 2 * 12 * len(samplers)
    assert folded > 0
