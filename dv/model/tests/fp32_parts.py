import struct
from fractions import Fraction

# the bound of LOD step 3 on the length of two parts
LENGTH_LOW = -0.012
LENGTH_HIGH = 0.012134

# Setup step 3 widens the bound of s and d by this much per unit of the largest part over the true length
DIAGONAL_WIDENING = 2.0 ** -20

# and a radius may lie up to 2^-8 of itself below the length
RADIUS_SLACK = 2.0 ** -8

# derivative bits and level sizes of an 8.62-texel vector
NAMED_VECTOR = (0x3D00F5C3, 0x3C438477, 256, 256)

SATURATION = Fraction(2) ** 64
# a diagonal part becomes zero by its exponent only below this many texels
FLUSH = Fraction(2) ** -126

RATIO_KINDS = ("zero", "tiny", "uniform", "near 5/32", "near 3/8", "near 1", "equal")


def diagonal_length_bounds(largest, true):
    """Relative bounds on the length of an s or d vector of Setup step 3."""
    widening = DIAGONAL_WIDENING * largest / true
    return LENGTH_LOW - widening, LENGTH_HIGH + widening


def nearest_f32(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def exact_part(bits, size):
    """|fp32| * size as an exact fraction, with a subnormal input read as zero."""
    if bits & 0x7F800000 == 0:
        return Fraction(0)
    return abs(Fraction(struct.unpack("<f", struct.pack("<I", bits))[0])) * size


def float_part(bits, size):
    """The exact part as a float64, which holds a 24-bit significand times a size up to 2^14 exactly."""
    if bits & 0x7F800000 == 0:
        return 0.0
    return abs(struct.unpack("<f", struct.pack("<I", bits))[0]) * size


def signed_exact_part(bits, size):
    value = exact_part(bits, size)
    return -value if bits >> 31 else value


def level_size(rng):
    choice = rng.randrange(3)
    if choice == 0:
        return 1 << rng.randrange(15)
    if choice == 1:
        return rng.randint(1, 16384)
    return min(16384, int(2 ** rng.uniform(0, 14)))


def ratio_of_kind(rng, kind):
    if kind == "zero":
        return 0.0
    if kind == "tiny":
        return 2.0 ** -rng.uniform(9, 40)
    if kind == "uniform":
        return rng.random()
    if kind == "near 5/32":
        return 5 / 32 * (1 + rng.uniform(-0.03, 0.03))
    if kind == "near 3/8":
        return 3 / 8 * (1 + rng.uniform(-2.0 ** -8, 2.0 ** -8))
    if kind == "near 1":
        return 1 - rng.uniform(0, 2.0 ** -7)
    return 1.0


def larger_derivative(rng, size, top):
    """fp32 bits of a positive normal derivative whose part |d| * size lies below 2^top."""
    highest = top - 1 - (size - 1).bit_length()
    exponent = rng.randint(-126, highest)
    return ((exponent + 127) << 23) | rng.getrandbits(23)


def derivative_pair(rng, kind, first_size, second_size, top=64):
    """Derivative bits (first, second) whose parts have a ratio of the given kind, in either order, with random signs.

    The larger part lies anywhere from the smallest normal derivative times its size up to 2^top.
    """
    if rng.random() < 0.5:
        larger_size, smaller_size, swap = first_size, second_size, False
    else:
        larger_size, smaller_size, swap = second_size, first_size, True
    larger = larger_derivative(rng, larger_size, top)
    if kind == "equal" and larger_size == smaller_size:
        smaller = larger
    else:
        target = float_part(larger, larger_size) * ratio_of_kind(rng, kind) / smaller_size
        smaller = nearest_f32(target)
        if exact_part(smaller, smaller_size) >= Fraction(2) ** top:
            smaller = larger_derivative(rng, smaller_size, top)
    larger |= rng.getrandbits(1) << 31
    smaller |= rng.getrandbits(1) << 31
    return (smaller, larger) if swap else (larger, smaller)
