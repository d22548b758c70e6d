import math
from dataclasses import dataclass, field
from fractions import Fraction

from .fp import (
    F32_QNAN,
    f32_daz,
    f32_floor_scaled,
    f32_fraction,
    f32_is_inf,
    f32_is_nan,
    f32_is_subnormal,
    f32_is_zero,
    f32_sign,
    fp32_round_fraction,
)

FACE_POSITIVE_X = 0
FACE_NEGATIVE_X = 1
FACE_POSITIVE_Y = 2
FACE_NEGATIVE_Y = 3
FACE_POSITIVE_Z = 4
FACE_NEGATIVE_Z = 5
FACE_NAMES = ("+X", "-X", "+Y", "-Y", "+Z", "-Z")

# (component, negated) of sc, tc and A per face
FACE_AXES = (
    ((2, True), (1, True), (0, False)),
    ((2, False), (1, True), (0, True)),
    ((0, False), (2, False), (1, False)),
    ((0, False), (2, True), (1, True)),
    ((0, False), (1, True), (2, False)),
    ((0, True), (1, True), (2, True)),
)

EDGE_S0 = 0
EDGE_S1 = 1
EDGE_T0 = 2
EDGE_T1 = 3
EDGE_NAMES = ("s0", "s1", "t0", "t1")

# (face, edge) -> (adjacent face, shared edge, along reversed)
CUBE_EDGES = {
    (FACE_POSITIVE_X, EDGE_S0): (FACE_POSITIVE_Z, EDGE_S1, False),
    (FACE_POSITIVE_X, EDGE_S1): (FACE_NEGATIVE_Z, EDGE_S0, False),
    (FACE_POSITIVE_X, EDGE_T0): (FACE_POSITIVE_Y, EDGE_S1, True),
    (FACE_POSITIVE_X, EDGE_T1): (FACE_NEGATIVE_Y, EDGE_S1, False),
    (FACE_NEGATIVE_X, EDGE_S0): (FACE_NEGATIVE_Z, EDGE_S1, False),
    (FACE_NEGATIVE_X, EDGE_S1): (FACE_POSITIVE_Z, EDGE_S0, False),
    (FACE_NEGATIVE_X, EDGE_T0): (FACE_POSITIVE_Y, EDGE_S0, False),
    (FACE_NEGATIVE_X, EDGE_T1): (FACE_NEGATIVE_Y, EDGE_S0, True),
    (FACE_POSITIVE_Y, EDGE_S0): (FACE_NEGATIVE_X, EDGE_T0, False),
    (FACE_POSITIVE_Y, EDGE_S1): (FACE_POSITIVE_X, EDGE_T0, True),
    (FACE_POSITIVE_Y, EDGE_T0): (FACE_NEGATIVE_Z, EDGE_T0, True),
    (FACE_POSITIVE_Y, EDGE_T1): (FACE_POSITIVE_Z, EDGE_T0, False),
    (FACE_NEGATIVE_Y, EDGE_S0): (FACE_NEGATIVE_X, EDGE_T1, True),
    (FACE_NEGATIVE_Y, EDGE_S1): (FACE_POSITIVE_X, EDGE_T1, False),
    (FACE_NEGATIVE_Y, EDGE_T0): (FACE_POSITIVE_Z, EDGE_T1, False),
    (FACE_NEGATIVE_Y, EDGE_T1): (FACE_NEGATIVE_Z, EDGE_T1, True),
    (FACE_POSITIVE_Z, EDGE_S0): (FACE_NEGATIVE_X, EDGE_S1, False),
    (FACE_POSITIVE_Z, EDGE_S1): (FACE_POSITIVE_X, EDGE_S0, False),
    (FACE_POSITIVE_Z, EDGE_T0): (FACE_POSITIVE_Y, EDGE_T1, False),
    (FACE_POSITIVE_Z, EDGE_T1): (FACE_NEGATIVE_Y, EDGE_T0, False),
    (FACE_NEGATIVE_Z, EDGE_S0): (FACE_POSITIVE_X, EDGE_S1, False),
    (FACE_NEGATIVE_Z, EDGE_S1): (FACE_NEGATIVE_X, EDGE_S0, False),
    (FACE_NEGATIVE_Z, EDGE_T0): (FACE_POSITIVE_Y, EDGE_T0, True),
    (FACE_NEGATIVE_Z, EDGE_T1): (FACE_NEGATIVE_Y, EDGE_T1, True),
}

ONE = 1 << 32
HALF = 0x3F000000
ONE_BITS = 0x3F800000
SIGN = 0x80000000
POSITIVE_INFINITY = 0x7F800000


def round_half_up(value):
    return math.floor(value + Fraction(1, 2))


# 2^18 / (1 + i / 256)^2
GQ = tuple(round_half_up(Fraction(1 << 34, (256 + i) ** 2)) for i in range(257))

# 2^24 / (1 + i / 512), the table R of the fold
FOLD_RECIPROCAL = tuple(round_half_up(Fraction(1 << 33, 512 + i)) for i in range(1025))


# face selection

def magnitude_key(bits):
    """Orders |fp32| like the real magnitudes, with NaN as zero and subnormals read as zero."""
    bits = f32_daz(bits)
    if f32_is_nan(bits):
        return 0
    return bits & 0x7FFFFFFF


def select_face(direction):
    """Face (layer) of a direction of three fp32 bit patterns."""
    x, y, z = (magnitude_key(c) for c in direction)
    if z >= x and z >= y:
        axis = 2
    elif y >= x:
        axis = 1
    else:
        axis = 0
    major = direction[axis]
    negative = f32_sign(major) and not f32_is_nan(major)
    return 2 * axis + int(negative)


def face_component(face, which, vector):
    """sc (which 0), tc (1) or A (2) of ``vector`` on ``face``, as fp32 bits with subnormals read as zero."""
    component, negated = FACE_AXES[face][which]
    bits = f32_daz(vector[component])
    return bits ^ SIGN if negated else bits


def is_degenerate(face, direction):
    if any(f32_is_inf(c) or f32_is_nan(c) for c in direction):
        return True
    return f32_is_zero(face_component(face, 2, direction))


# centre

def centre(coordinate, major):
    """(coordinate + A) / (2A) rounded once to fp32, for finite operands with A > 0."""
    exact = (f32_fraction(coordinate) + f32_fraction(major)) / (2 * f32_fraction(major))
    if exact == 0:
        return 0
    bits = fp32_round_fraction(exact)
    if f32_is_subnormal(bits) or f32_is_zero(bits):
        return 0
    return bits


# derivatives

NUMERATOR_NAN = float("nan")
NUMERATOR_INFINITY = float("inf")


def round_significant(value, bits=24):
    """Exact rational rounded to ``bits`` significant bits, nearest even, with no exponent range."""
    if value == 0:
        return Fraction(0)
    magnitude = abs(value)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    quantum = Fraction(2) ** (exponent - bits + 1)
    scaled = magnitude / quantum
    integer = scaled.numerator // scaled.denominator
    remainder = scaled - integer
    if remainder > Fraction(1, 2) or (remainder == Fraction(1, 2) and integer & 1):
        integer += 1
    rounded = integer * quantum
    return -rounded if value < 0 else rounded


def _product(a, b):
    """('nan', 0), ('inf', sign) or ('finite', exact value) of a * b."""
    if f32_is_inf(a) or f32_is_inf(b):
        if f32_is_zero(a) or f32_is_zero(b):
            return "nan", 0
        return "inf", f32_sign(a) ^ f32_sign(b)
    return "finite", f32_fraction(a) * f32_fraction(b)


def numerator(a, b, c, d):
    """a * b - c * d, exact and rounded once to 24 significant bits.

    The result is a Fraction, or a float infinity or NaN.
    """
    operands = [f32_daz(value) for value in (a, b, c, d)]
    if any(f32_is_nan(value) for value in operands):
        return NUMERATOR_NAN
    first_kind, first = _product(operands[0], operands[1])
    second_kind, second = _product(operands[2], operands[3])
    if first_kind == "nan" or second_kind == "nan":
        return NUMERATOR_NAN
    if first_kind == "inf" and second_kind == "inf":
        if first == second:
            return NUMERATOR_NAN
        return -NUMERATOR_INFINITY if first else NUMERATOR_INFINITY
    if first_kind == "inf":
        return -NUMERATOR_INFINITY if first else NUMERATOR_INFINITY
    if second_kind == "inf":
        return NUMERATOR_INFINITY if second else -NUMERATOR_INFINITY
    return round_significant(first - second)


def reciprocal_square(major):
    """(q, e) with q / 2^18 close to 1 / (1 + F / 2^23)^2 and e the unbiased exponent of A."""
    exponent = ((major >> 23) & 0xFF) - 127
    fraction = major & 0x7FFFFF
    i = fraction >> 15
    j = (fraction >> 5) & 1023
    q = GQ[i] - (((GQ[i] - GQ[i + 1]) * j) >> 10)
    return q, exponent


def face_derivative(value, major):
    """D = N * q * 2^(-2e - 19) truncated to 24 significant bits, as fp32 bits, from a numerator of ``numerator``."""
    if isinstance(value, float):
        if math.isnan(value):
            return F32_QNAN
        return (SIGN if value < 0 else 0) | POSITIVE_INFINITY
    if value == 0:
        return 0
    sign = SIGN if value < 0 else 0
    q, exponent = reciprocal_square(major)
    product = abs(value.numerator) * q
    scale = -(value.denominator.bit_length() - 1) - 2 * exponent - 19
    excess = product.bit_length() - 24
    if excess > 0:
        product >>= excess
        scale += excess
    top = product.bit_length() - 1 + scale
    if top < -126:
        return 0
    if top >= 128:
        return sign | POSITIVE_INFINITY
    normalised = product << (24 - product.bit_length())
    return sign | ((top + 127) << 23) | (normalised & 0x7FFFFF)


def aliases(face, p, q):
    """True when an implicit pair lies more than a quarter turn apart on ``face`` (A(P) <= 0 or A(Q) <= 0)."""
    for vector in (p, q):
        major = face_component(face, 2, vector)
        if not f32_is_nan(major) and (f32_is_zero(major) or f32_sign(major)):
            return True
    return False


def pair_numerators(face, p, q, implicit=False):
    """(Ns, Nt) of the vector pair (P, Q) on ``face``."""
    if implicit and aliases(face, p, q):
        return NUMERATOR_INFINITY, NUMERATOR_INFINITY
    major_p = face_component(face, 2, p)
    major_q = face_component(face, 2, q)
    ns = numerator(face_component(face, 0, p), major_q, face_component(face, 0, q), major_p)
    nt = numerator(face_component(face, 1, p), major_q, face_component(face, 1, q), major_p)
    return ns, nt


@dataclass
class CubeLane:
    face: int = FACE_POSITIVE_X
    degenerate: bool = True
    sc: int = 0
    tc: int = 0
    major: int = ONE_BITS
    s: int = HALF
    t: int = HALF
    numerators: tuple = (Fraction(0),) * 4
    derivatives: tuple = (0, 0, 0, 0)
    folds: list = field(default_factory=list)


def derivative_pairs(directions, explicit_x, explicit_y, lane, explicit):
    """((P, Q) for x, (P, Q) for y) of one lane."""
    own = directions[lane]
    if explicit:
        return (explicit_x[lane], own), (explicit_y[lane], own)
    x_pair = (directions[(lane & 2) | 1], directions[lane & 2])
    y_pair = (directions[(lane & 1) | 2], directions[lane & 1])
    return x_pair, y_pair


def cube_lane(directions, explicit_x, explicit_y, lane, explicit):
    """Face, centre (s, t) and the four face-space derivatives of one lane.

    ``directions``, ``explicit_x`` and ``explicit_y`` hold one (x, y, z)
    fp32 bit triple per lane. The derivatives are ds/dx, dt/dx, ds/dy and
    dt/dy in that order. A degenerate lane keeps sc = tc = +0 and A = 1.0.
    """
    direction = directions[lane]
    face = select_face(direction)
    result = CubeLane(face=face)
    if is_degenerate(face, direction):
        return result
    result.degenerate = False
    result.sc = face_component(face, 0, direction)
    result.tc = face_component(face, 1, direction)
    result.major = face_component(face, 2, direction)
    result.s = centre(result.sc, result.major)
    result.t = centre(result.tc, result.major)
    x_pair, y_pair = derivative_pairs(directions, explicit_x, explicit_y, lane, explicit)
    ns_x, nt_x = pair_numerators(face, *x_pair, implicit=not explicit)
    ns_y, nt_y = pair_numerators(face, *y_pair, implicit=not explicit)
    result.numerators = (ns_x, nt_x, ns_y, nt_y)
    result.derivatives = tuple(face_derivative(n, result.major) for n in result.numerators)
    return result


# folding

def face_coordinate(bits):
    """floor(c * 2^32) clamped to [-2^32, 2^33 - 1], NaN as 0."""
    if f32_is_nan(bits):
        return 0
    if f32_is_inf(bits):
        return -ONE if f32_sign(bits) else 2 * ONE - 1
    return min(max(f32_floor_scaled(bits, 32), -ONE), 2 * ONE - 1)


def fold_reciprocal(depth):
    """r close to 2^24 / (1 + depth / 2^31), interpolated in the table R, for 1 <= depth <= 2^32."""
    i = depth >> 22
    j = (depth >> 10) & 4095
    if i == 1024:
        return FOLD_RECIPROCAL[1024]
    return FOLD_RECIPROCAL[i] - (((FOLD_RECIPROCAL[i] - FOLD_RECIPROCAL[i + 1]) * j) >> 12)


def fold_probe(face, s_bits, t_bits):
    """(face, U, V) of a probe at face coordinates (s, t), projected onto the face it lies on, with 0 <= U, V <= 2^32."""
    u = face_coordinate(s_bits)
    v = face_coordinate(t_bits)
    if 0 <= u <= ONE and 0 <= v <= ONE:
        return face, u, v

    # across the edge of the greater depth, the u axis on a tie
    depth_u = -u if u < 0 else u - ONE if u > ONE else 0
    depth_v = -v if v < 0 else v - ONE if v > ONE else 0
    if depth_u >= depth_v:
        edge, depth, along = (EDGE_S0 if u < 0 else EDGE_S1), depth_u, v
    else:
        edge, depth, along = (EDGE_T0 if v < 0 else EDGE_T1), depth_v, u

    reciprocal = fold_reciprocal(depth)
    across = (ONE >> 1) - 128 * reciprocal
    along = (ONE >> 1) + (((along - (ONE >> 1)) * reciprocal) >> 24)
    along = min(max(along, 0), ONE)

    adjacent, shared, reversed_along = CUBE_EDGES[(face, edge)]
    if shared in (EDGE_S1, EDGE_T1):
        across = ONE - across
    if reversed_along:
        along = ONE - along
    if shared in (EDGE_S0, EDGE_S1):
        return adjacent, across, along
    return adjacent, along, across


def fold_texel(face, x, y, size):
    """(face, x, y) of footprint texel (x, y) of a probe on ``face`` in a level of ``size`` texels."""
    x_outside = not 0 <= x < size
    y_outside = not 0 <= y < size
    if not x_outside and not y_outside:
        return face, x, y
    if x_outside and y_outside:
        return face, min(max(x, 0), size - 1), min(max(y, 0), size - 1)
    if x_outside:
        edge, along = (EDGE_S0 if x < 0 else EDGE_S1), y
    else:
        edge, along = (EDGE_T0 if y < 0 else EDGE_T1), x
    adjacent, shared, reversed_along = CUBE_EDGES[(face, edge)]
    if reversed_along:
        along = size - 1 - along
    across = 0 if shared in (EDGE_S0, EDGE_T0) else size - 1
    if shared in (EDGE_S0, EDGE_S1):
        return adjacent, across, along
    return adjacent, along, across


def axis_texels(m, size, point):
    """(i0, i1, fraction) of a folded coordinate m (32 fraction bits) in a level of ``size`` texels."""
    position = (m * size) >> 24
    if point:
        index = position >> 8
        return index, index, 0
    shifted = position - 128
    return shifted >> 8, (shifted >> 8) + 1, shifted & 255
