"""Cube record reference, from the Cube maps rules of the interface specification, in rational arithmetic."""

from fractions import Fraction

CANONICAL_NAN = 0x7FC00000
SINGLE_ONE = 0x3F800000
POSITIVE_INF = 0x7F800000
SIGN = 0x80000000

# face: (sc, tc, A) as (component, negated), components x = 0, y = 1, z = 2
FACE_TABLE = {
    0: ((2, True), (1, True), (0, False)),
    1: ((2, False), (1, True), (0, True)),
    2: ((0, False), (2, False), (1, False)),
    3: ((0, False), (2, True), (1, True)),
    4: ((0, False), (1, True), (2, False)),
    5: ((0, True), (1, True), (2, True)),
}

# implicit pairs (lane of P, lane of Q) per lane
X_PAIRS = {0: (1, 0), 1: (1, 0), 2: (3, 2), 3: (3, 2)}
Y_PAIRS = {0: (2, 0), 2: (2, 0), 1: (3, 1), 3: (3, 1)}


def exponent_field(bits):
    return (bits >> 23) & 0xFF


def fraction_field(bits):
    return bits & 0x7FFFFF


def is_nan(bits):
    return exponent_field(bits) == 0xFF and fraction_field(bits) != 0


def is_inf(bits):
    return exponent_field(bits) == 0xFF and fraction_field(bits) == 0


def flushed(bits):
    """Subnormals read as zero of their sign."""
    return bits & SIGN if exponent_field(bits) == 0 else bits


def exact(bits):
    """Value of a finite, flushed single as a fraction."""
    bits = flushed(bits)
    exponent = exponent_field(bits)
    if exponent == 0:
        return Fraction(0)
    value = Fraction((1 << 23) | fraction_field(bits)) * Fraction(2) ** (exponent - 150)
    return -value if bits & SIGN else value


# IEEE-style operand values: ("nan",), ("inf", negative) or ("num", fraction)


def operand(bits):
    if is_nan(bits):
        return ("nan",)
    if is_inf(bits):
        return ("inf", bool(bits & SIGN))
    return ("num", exact(bits))


def negate(value):
    if value[0] == "nan":
        return value
    if value[0] == "inf":
        return ("inf", not value[1])
    return ("num", -value[1])


def multiply(a, b):
    if a[0] == "nan" or b[0] == "nan":
        return ("nan",)
    if a[0] == "inf" or b[0] == "inf":
        other = b if a[0] == "inf" else a
        if other[0] == "num" and other[1] == 0:
            return ("nan",)
        negative_a = a[1] if a[0] == "inf" else a[1] < 0
        negative_b = b[1] if b[0] == "inf" else b[1] < 0
        return ("inf", negative_a != negative_b)
    return ("num", a[1] * b[1])


def subtract(a, b):
    if a[0] == "nan" or b[0] == "nan":
        return ("nan",)
    if a[0] == "inf" and b[0] == "inf":
        if a[1] == b[1]:
            return ("nan",)
        return a
    if a[0] == "inf":
        return a
    if b[0] == "inf":
        return ("inf", not b[1])
    return ("num", a[1] - b[1])


def binade(magnitude):
    """E with 2^E <= magnitude < 2^(E + 1), for a positive fraction."""
    estimate = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    while Fraction(2) ** estimate > magnitude:
        estimate -= 1
    while Fraction(2) ** (estimate + 1) <= magnitude:
        estimate += 1
    return estimate


def encode(negative, exponent, significand):
    """Single with a 24-bit significand in [2^23, 2^24), flushed below 2^-126, infinite from 2^128."""
    if exponent < -126:
        return 0
    if exponent >= 128:
        return (SIGN if negative else 0) | POSITIVE_INF
    return (SIGN if negative else 0) | ((exponent + 127) << 23) | (significand - (1 << 23))


def round_nearest_even(value):
    """value rounded to 24 significant bits, with no exponent range."""
    if value == 0:
        return Fraction(0)
    magnitude = abs(value)
    exponent = binade(magnitude)
    unit = Fraction(2) ** (exponent - 23)
    scaled = magnitude / unit
    significand = scaled.numerator // scaled.denominator
    remainder = scaled - significand
    if remainder > Fraction(1, 2) or (remainder == Fraction(1, 2) and significand & 1):
        significand += 1
    rounded = significand * unit
    return -rounded if value < 0 else rounded


def truncate(value):
    if value == 0:
        return 0
    magnitude = abs(value)
    exponent = binade(magnitude)
    scaled = magnitude / Fraction(2) ** (exponent - 23)
    return encode(value < 0, exponent, scaled.numerator // scaled.denominator)


def select_face(direction):
    """Face 0 to 5 of a direction given as three single bit patterns."""

    def magnitude(bits):
        if is_nan(bits) or exponent_field(bits) == 0:
            return (0, Fraction(0))
        if is_inf(bits):
            return (1, Fraction(0))
        return (0, abs(exact(bits)))

    mx, my, mz = (magnitude(bits) for bits in direction)
    if mz >= mx and mz >= my:
        axis = 2
    elif my >= mx:
        axis = 1
    else:
        axis = 0
    major = direction[axis]
    negative = bool(major & SIGN) and not is_nan(major)
    return 2 * axis + int(negative)


def component(vector_values, face, which):
    index, negated = FACE_TABLE[face][which]
    value = vector_values[index]
    return negate(value) if negated else value


def numerator(first, second, face, which):
    """Ns (which = 0) or Nt (which = 1) of the pair (P, Q), with no exponent range."""
    p_values = [operand(bits) for bits in first]
    q_values = [operand(bits) for bits in second]
    product_one = multiply(component(p_values, face, which), component(q_values, face, 2))
    product_two = multiply(component(q_values, face, which), component(p_values, face, 2))
    result = subtract(product_one, product_two)
    if result[0] == "num":
        return ("num", round_nearest_even(result[1]))
    return result


def aliased(first, second, face):
    """An implicit pair more than a quarter turn apart on the face: A(P) <= 0 or A(Q) <= 0, NaN not."""
    for vector in (first, second):
        value = component([operand(bits) for bits in vector], face, 2)
        if value[0] == "num" and value[1] <= 0:
            return True
        if value[0] == "inf" and value[1]:
            return True
    return False


def gq_entry(index):
    return round(Fraction(1 << 18) / (1 + Fraction(index, 256)) ** 2)


GQ = [gq_entry(index) for index in range(257)]


def scaled_derivative(value, major_bits):
    """D = N * q * 2^(-2e - 19), truncated to 24 significant bits and limited to the fp32 range."""
    if value[0] == "nan":
        return CANONICAL_NAN
    if value[0] == "inf":
        return (SIGN if value[1] else 0) | POSITIVE_INF
    if value[1] == 0:
        return 0
    e = exponent_field(major_bits) - 127
    fraction = fraction_field(major_bits)
    i, j = fraction >> 15, (fraction >> 5) & 1023
    q = GQ[i] - (((GQ[i] - GQ[i + 1]) * j) >> 10)
    return truncate(value[1] * q * Fraction(2) ** (-2 * e - 19))


def centre_operand(direction, face, which):
    """sc, tc or A of the own direction as the single that the record carries."""
    index, negated = FACE_TABLE[face][which]
    bits = flushed(direction[index])
    return bits ^ SIGN if negated else bits


def degenerate(direction):
    face = select_face(direction)
    major = centre_operand(direction, face, 2)
    return exponent_field(major) == 0 or any(exponent_field(bits) == 0xFF for bits in direction)


def pairs(quad, lane):
    """(P, Q, implicit) for the x and the y derivative of a lane."""
    directions = [(quad["u"][k], quad["v"][k], quad["r"][k]) for k in range(4)]
    if quad["explicit"]:
        own = directions[lane]
        return [
            ((quad["dudx"][lane], quad["dvdx"][lane], quad["drdx"][lane]), own, False),
            ((quad["dudy"][lane], quad["dvdy"][lane], quad["drdy"][lane]), own, False),
        ]
    return [(directions[table[lane][0]], directions[table[lane][1]], True) for table in (X_PAIRS, Y_PAIRS)]


def lane_numerators(quad, lane):
    """Ns and Nt of the x pair, then of the y pair."""
    direction = (quad["u"][lane], quad["v"][lane], quad["r"][lane])
    face = select_face(direction)
    values = []
    for first, second, implicit in pairs(quad, lane):
        # the aliasing rule comes before every other rule
        if implicit and aliased(first, second, face):
            values += [("inf", False), ("inf", False)]
        else:
            values += [numerator(first, second, face, which) for which in (0, 1)]
    return values


def expected_lane(quad, lane):
    """(face, sc, tc, A, ds/dx, dt/dx, ds/dy, dt/dy) of one lane."""
    direction = (quad["u"][lane], quad["v"][lane], quad["r"][lane])
    face = select_face(direction)
    if degenerate(direction):
        return (face, 0, 0, SINGLE_ONE, 0, 0, 0, 0)
    major = centre_operand(direction, face, 2)
    assert not major & SIGN
    derivatives = [scaled_derivative(value, major) for value in lane_numerators(quad, lane)]
    sc = centre_operand(direction, face, 0)
    tc = centre_operand(direction, face, 1)
    return (face, sc, tc, major, *derivatives)


def describe_numerator(value):
    if value[0] == "nan":
        return "nan"
    if value[0] == "inf":
        return "-inf" if value[1] else "+inf"
    if value[1] == 0:
        return "0"
    exponent = binade(abs(value[1]))
    significand = abs(value[1]) / Fraction(2) ** (exponent - 23)
    return f"{'-' if value[1] < 0 else '+'}{int(significand):06x}p{exponent - 23}"
