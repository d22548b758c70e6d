import math
import random
import struct
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from units.include_params import P

LEVELS = 2
CORNERS = 4
TEXELS = LEVELS * CORNERS
COORD_W = 14
SIZE_W = 15
FACE_W = 3
FRAC_W = 8
LATENCY = 3
ONE = 1 << 32

REPEAT = P["CPT_WRAP_REPEAT"]
MIRROR = P["CPT_WRAP_MIRROR"]
EDGE = P["CPT_WRAP_EDGE"]
BORDER = P["CPT_WRAP_BORDER"]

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


def fold_probe(u, v, face):
    """Steps 2 to 4 of Folding."""
    u_in = 0 <= u <= ONE
    v_in = 0 <= v <= ONE
    if u_in and v_in:
        return u, v, face
    if not u_in and not v_in:
        return clamp(u, 0, ONE), clamp(v, 0, ONE), face
    if not u_in:
        edge, depth, along = (S0, -u, v) if u < 0 else (S1, u - ONE, v)
    else:
        edge, depth, along = (T0, -v, u) if v < 0 else (T1, v - ONE, u)
    adjacent, shared, reversed_along = EDGE_TABLE[(face, edge)]
    across = depth if shared in (S0, T0) else ONE - depth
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


def expected(case):
    """Per level: fractions and, per corner, (x, y, face, border) with None where free."""
    point = case["point"]
    levels = []
    if case["cube"]:
        u, v, face = fold_probe(cube_coordinate(case["u"]), cube_coordinate(case["v"]), case["face"])
        for size in case["widths"]:
            x0, x1, fx = texel_axis(u, size, point)
            y0, y1, fy = texel_axis(v, size, point)
            corners = []
            for corner in range(CORNERS):
                if point and corner:
                    corners.append(None)
                    continue
                x = x1 if corner & 1 else x0
                y = y1 if corner & 2 else y0
                corners.append(fold_texel(x, y, face, size) + (False,))
            levels.append((fx, fy, corners))
        return levels
    mu = coordinate(case["u"], case["wrap_u"])
    mv = coordinate(case["v"], case["wrap_v"])
    for width, height in zip(case["widths"], case["heights"]):
        x0, x1, fx = texel_axis(mu, width, point)
        y0, y1, fy = texel_axis(mv, height, point)
        corners = []
        for corner in range(CORNERS):
            if point and corner:
                corners.append(None)
                continue
            x = wrap_index(x1 if corner & 1 else x0, width, case["wrap_u"])
            y = wrap_index(y1 if corner & 2 else y0, height, case["wrap_v"])
            border = not (0 <= x < width and 0 <= y < height)
            corners.append((None, None, None, True) if border else (x, y, None, False))
        levels.append((fx, fy, corners))
    return levels


# stimulus


def fp32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


SPECIAL_BITS = [
    0x00000000,  # +0
    0x80000000,  # -0
    0x00000001,  # smallest subnormal
    0x80000001,
    0x807FFFFF,
    0x3F800000,  # 1.0
    0x3F800001,  # just above 1
    0x3F7FFFFF,  # just below 1
    0xBF800000,  # -1
    0x40000000,  # 2
    0xC0000000,  # -2
    0x3F000000,  # 0.5
    0x7F800000,  # +inf
    0xFF800000,  # -inf
    0x7FC00000,  # NaN
    0xFFC00001,
    0x33800000,  # 2^-24
    0xB3800000,
    0x2F800000,  # 2^-32
    0xAF800000,
    0x4B800000,  # 2^24
    0xCB800000,
]


def random_coordinate(rng, size):
    choice = rng.random()
    if choice < 0.08:
        return rng.choice(SPECIAL_BITS)
    if choice < 0.45:
        # near an edge, within a few texels, often on a texel boundary or centre
        edge = rng.choice([0.0, 1.0])
        steps = rng.randint(-6, 6) + rng.choice([0.0, 0.5, rng.random()])
        return fp32_bits(edge + steps / (2 * size))
    if choice < 0.55:
        return fp32_bits(rng.uniform(-2.5, 3.5))
    if choice < 0.65:
        return rng.getrandbits(32)
    return fp32_bits(rng.uniform(-0.25, 1.25))


def random_size(rng):
    choice = rng.random()
    if choice < 0.15:
        return 1 << rng.randint(0, 14)
    if choice < 0.25:
        return rng.randint(1, 4)
    if choice < 0.35:
        return rng.randint(1, 16384)
    return rng.randint(1, 40)


def random_case(rng, cube):
    width = random_size(rng)
    height = width if cube else random_size(rng)
    coarse = (max(1, width >> 1), max(1, height >> 1))
    if rng.random() < 0.1:
        coarse = (width, height)
    return {
        "cube": cube,
        "face": rng.randrange(6),
        "point": rng.random() < 0.25,
        "wrap_u": rng.randrange(4),
        "wrap_v": rng.randrange(4),
        "u": random_coordinate(rng, width),
        "v": random_coordinate(rng, height),
        "widths": (width, coarse[0]),
        "heights": (height, coarse[1] if not cube else coarse[0]),
    }


# bench


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, width, count):
    return [(word >> (index * width)) & ((1 << width) - 1) for index in range(count)]


def drive_s1(dut, case):
    dut.u_s1.value = case["u"]
    dut.v_s1.value = case["v"]
    dut.wrap_u_s1.value = case["wrap_u"]
    dut.wrap_v_s1.value = case["wrap_v"]
    dut.cube_s1.value = int(case["cube"])
    dut.face_s1.value = case["face"]
    dut.point_s1.value = int(case["point"])


def drive_s2(dut, case):
    dut.width_s2.value = pack(case["widths"], SIZE_W)
    dut.height_s2.value = pack(case["heights"], SIZE_W)


def compare(dut, case):
    xs = unpack(int(dut.x_s4.value), COORD_W, TEXELS)
    ys = unpack(int(dut.y_s4.value), COORD_W, TEXELS)
    faces = unpack(int(dut.face_s4.value), FACE_W, TEXELS)
    borders = unpack(int(dut.border_s4.value), 1, TEXELS)
    fxs = unpack(int(dut.fx_s4.value), FRAC_W, LEVELS)
    fys = unpack(int(dut.fy_s4.value), FRAC_W, LEVELS)
    errors = []
    for level, (fx, fy, corners) in enumerate(expected(case)):
        if (fxs[level], fys[level]) != (fx, fy):
            errors.append(f"level {level} fractions {(fxs[level], fys[level])} expected {(fx, fy)}")
        for corner, want in enumerate(corners):
            if want is None:
                continue
            k = level * CORNERS + corner
            x, y, face, border = want
            seen = (xs[k], ys[k], faces[k], bool(borders[k]))
            if border != seen[3]:
                errors.append(f"texel {k} border {seen[3]} expected {border}")
            elif not border and (x, y) != seen[:2]:
                errors.append(f"texel {k} at {seen[:2]} expected {(x, y)}")
            elif face is not None and face != seen[2]:
                errors.append(f"texel {k} on face {seen[2]} expected {face}")
    return errors


async def run_cases(dut, cases):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    idle = dict(cases[0])
    stream = list(cases) + [idle] * LATENCY
    failures = []
    await FallingEdge(dut.clk)
    for cycle, case in enumerate(stream):
        drive_s1(dut, case)
        if cycle >= 1:
            drive_s2(dut, stream[cycle - 1])
        await RisingEdge(dut.clk)
        await ReadOnly()
        index = cycle - (LATENCY - 1)
        if 0 <= index < len(cases):
            errors = compare(dut, cases[index])
            if errors:
                failures.append((index, cases[index], errors))
        await FallingEdge(dut.clk)
    for index, case, errors in failures[:10]:
        dut._log.error(f"case {index} {case}: {'; '.join(errors)}")
    assert not failures, f"{len(failures)} of {len(cases)} cases differ from the folding rules"


@cocotb.test()
async def test_cube_random(dut):
    """Random cube probes near and past every edge and corner of every face."""
    rng = random.Random("cube fold random")
    await run_cases(dut, [random_case(rng, True) for _ in range(20000)])


@cocotb.test()
async def test_cube_every_edge_and_corner(dut):
    """Each face, each edge and corner region, bilinear and point, at several sizes."""
    cases = []
    offsets = [-1.5, -0.5, -0.25, 0.0, 0.25, 0.5, 1.0, 1.5]
    for face in range(6):
        for size in (1, 2, 3, 4, 5, 8, 13, 64):
            for du in offsets:
                for dv in offsets:
                    for u_edge, v_edge in ((0, 0), (0, 1), (1, 0), (1, 1)):
                        for point in (False, True):
                            u = u_edge + (du if u_edge == 0 else -du) / size
                            v = v_edge + (dv if v_edge == 0 else -dv) / size
                            cases.append({
                                "cube": True,
                                "face": face,
                                "point": point,
                                "wrap_u": REPEAT,
                                "wrap_v": MIRROR,
                                "u": fp32_bits(u),
                                "v": fp32_bits(v),
                                "widths": (size, max(1, size >> 1)),
                                "heights": (size, max(1, size >> 1)),
                            })
    await run_cases(dut, cases)


@cocotb.test()
async def test_cube_point_at_one(dut):
    """Point sampling at s or t = 1.0 reads index W, which is folded onto the next face."""
    cases = []
    for face in range(6):
        for size in (1, 2, 7, 16):
            for u, v in ((1.0, 0.5), (0.5, 1.0), (1.0, 1.0), (0.0, 1.0), (1.0, 0.0)):
                cases.append({
                    "cube": True,
                    "face": face,
                    "point": True,
                    "wrap_u": EDGE,
                    "wrap_v": EDGE,
                    "u": fp32_bits(u),
                    "v": fp32_bits(v),
                    "widths": (size, size),
                    "heights": (size, size),
                })
    folded = 0
    for case in cases:
        (_, _, corners), _ = expected(case)
        folded += corners[0][2] != case["face"]
    assert folded, "no case reaches the adjacent face"
    await run_cases(dut, cases)


@cocotb.test()
async def test_flat_random(dut):
    """2D textures in every wrap mode still follow Texel coordinates through the same axes."""
    rng = random.Random("cube fold flat random")
    await run_cases(dut, [random_case(rng, False) for _ in range(20000)])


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


@cocotb.test()
async def test_edge_table_geometry(dut):
    """Checks the bench's own edge table against the face projection before it is used."""
    test_edge_table_matches_geometry()
