import random
import struct
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from fold_rules import (
    BORDER,
    EDGE,
    MIRROR,
    ONE,
    REPEAT,
    cube_coordinate,
    coordinate,
    fold_probe,
    fold_texel,
    face_coordinates,
    face_point,
    test_edge_table_matches_geometry,
    test_fold_matches_projection,
    texel_axis,
    wrap_index,
)
from units.include_params import P, field
from units.reset_start import start_in_reset

LANES = P["CPT_LANES"]
TEXELS = P["CPT_TEXELS"]
TBANKS = P["CPT_TBANKS"]
CORNERS = 4
LEVELS = 2
CUBE = P["CPT_TYPE_CUBE"]
ARRAY = P["CPT_TYPE_ARRAY"]
FLAT = P["CPT_TYPE_2D"]
POINT = P["CPT_FILTER_POINT"]
BLOCK_FORMATS = {P["CPT_FMT_BC1"], P["CPT_FMT_BC3"], P["CPT_FMT_BC4"], P["CPT_FMT_BC5"]}
EIGHT_BYTE = {P["CPT_FMT_RGBA16F"], P["CPT_FMT_BC1"], P["CPT_FMT_BC4"]}
SIXTEEN_BYTE = {P["CPT_FMT_BC3"], P["CPT_FMT_BC5"]}
ELEMENT_CLASS = {4: P["CPT_ELEM_4B"], 8: P["CPT_ELEM_8B"], 16: P["CPT_ELEM_16B"]}

assert (REPEAT, MIRROR, EDGE, BORDER) == (
    P["CPT_WRAP_REPEAT"],
    P["CPT_WRAP_MIRROR"],
    P["CPT_WRAP_EDGE"],
    P["CPT_WRAP_BORDER"],
)


# reference, written from Texel coordinates, Weights, Texture memory layout and Cache
# placement, with cube coordinates from the folding rules in fold_rules.py


def element_size(fmt):
    if fmt in EIGHT_BYTE:
        return 8
    if fmt in SIXTEEN_BYTE:
        return 16
    return 4


def level_size(size, level):
    return max(1, size >> level)


def byte_address(quad, level, layer, x, y):
    size = element_size(quad["fmt"])
    block = quad["fmt"] in BLOCK_FORMATS
    width = level_size(quad["width"], level)
    ex, ey = (x >> 2, y >> 2) if block else (x, y)
    elements_wide = (width + 3) // 4 if block else width
    tiles_wide = (elements_wide + 3) // 4
    offset = quad["offsets"][level - 1] if level else 0
    start = quad["base"] * 256 + offset * 256 + layer * quad["stride"] * 256
    if size == 4:
        in_tile = (ey & 3) * 16 + (ex & 3) * 4
    elif size == 8:
        in_tile = (ey & 3) * 32 + (ex & 3) * 8
    else:
        in_tile = (((ey >> 1) & 1) * 2 + ((ex >> 1) & 1)) * 64 + ((ey & 1) * 2 + (ex & 1)) * 16
    tile = ((ey >> 2) * tiles_wide + (ex >> 2)) * 16 * size
    return (start + tile + in_tile) % (1 << 40), ex, ey


def line_place(size, ex, ey):
    """(lx, ly, element row) of the Cache placement table."""
    if size == 4:
        return ex >> 2, ey >> 2, ey & 3
    if size == 8:
        return ex >> 2, ey >> 1, ey & 1
    return ex >> 1, ey >> 1, ey & 1


def column(size, ex, row):
    """32-bit column of the element in its data row, from the bank layout of the architecture."""
    if size == 4:
        return (row >> 1) * 4 + (ex & 3)
    if size == 8:
        return 2 * (ex & 3)
    return 4 * (ex & 1)


def lane_texels(quad, lane):
    """Per level: (fx, fy, texels), each texel (x, y, layer, border) or None where unread."""
    point = quad["filter"] == POINT
    level = lane["level"]
    levels = []
    if quad["type"] == CUBE:
        u, v, face = fold_probe(cube_coordinate(lane["u"]), cube_coordinate(lane["v"]), lane["face"])
    for j in range(LEVELS):
        width = level_size(quad["width"], level + j)
        height = level_size(quad["height"], level + j)
        corners = []
        if quad["type"] == CUBE:
            x0, x1, fx = texel_axis(u, width, point)
            y0, y1, fy = texel_axis(v, width, point)
            for corner in range(CORNERS):
                if point and corner:
                    corners.append(None)
                    continue
                x = x1 if corner & 1 else x0
                y = y1 if corner & 2 else y0
                nx, ny, nface = fold_texel(x, y, face, width)
                corners.append((nx, ny, nface, False))
        else:
            mu = coordinate(lane["u"], quad["wrap_u"])
            mv = coordinate(lane["v"], quad["wrap_v"])
            x0, x1, fx = texel_axis(mu, width, point)
            y0, y1, fy = texel_axis(mv, height, point)
            for corner in range(CORNERS):
                if point and corner:
                    corners.append(None)
                    continue
                x = wrap_index(x1 if corner & 1 else x0, width, quad["wrap_u"])
                y = wrap_index(y1 if corner & 2 else y0, height, quad["wrap_v"])
                border = not (0 <= x < width and 0 <= y < height)
                corners.append((x, y, lane["layer"], border))
        levels.append((fx, fy, corners))
    return levels


def expected_pass(quad):
    """Texel entries, line entries and sideband of a probe cycle, by lane."""
    size = element_size(quad["fmt"])
    block = quad["fmt"] in BLOCK_FORMATS
    gauss = quad["gauss"] and quad["filter"] != POINT
    lanes = []
    for lane in quad["lanes"]:
        active = lane["active"] and not quad["err"]
        texels = [None] * TEXELS
        borders = [False] * TEXELS
        lines = {}
        levels = lane_texels(quad, lane)
        for j, (fx, fy, corners) in enumerate(levels):
            level = lane["level"] + j
            reads = []
            for corner, texel in enumerate(corners):
                k = j * CORNERS + corner
                if texel is None or not active or lane["weight"] == 0:
                    continue
                if j == 1 and lane["blend"] == 0:
                    continue
                if (corner & 1) and fx == 0 and not gauss:
                    continue
                if (corner & 2) and fy == 0 and not gauss:
                    continue
                x, y, layer, border = texel
                if border:
                    borders[k] = True
                    continue
                address, ex, ey = byte_address(quad, level, layer, x, y)
                lx, ly, row = line_place(size, ex, ey)
                natural = 2 * (ly & 1) + (lx & 1)
                line_set = ((lx >> 1) & 15) ^ (((ly >> 1) & 3) << 2) ^ ((ly >> 3) & 3) ^ level ^ (layer & 15)
                reads.append({
                    "k": k,
                    "corner": corner,
                    "line": address >> 6,
                    "key": (layer, lx, ly),
                    "natural": natural,
                    "row": row,
                    "set": line_set & 15,
                    "column": column(size, ex, row),
                    "sub": ((y & 3) << 2 | (x & 3)) if block else 0,
                })
            by_corner = False
            for a in range(len(reads)):
                for b in range(a + 1, len(reads)):
                    first, second = reads[a], reads[b]
                    if first["key"] == second["key"]:
                        if first["row"] != second["row"] and (first["row"] & 1) == (second["row"] & 1):
                            by_corner = True
                    elif first["natural"] == second["natural"]:
                        by_corner = True
            group = level & 1
            for read in reads:
                bank = read["corner"] if by_corner else read["natural"]
                tbank = group * 4 + bank
                texels[read["k"]] = {**read, "tbank": tbank, "parity": read["row"] & 1}
                lines.setdefault(tbank, set()).add((read["line"], read["set"]))
        fractions = [(fx, fy) for fx, fy, _ in levels]
        lanes.append({"active": active, "texels": texels, "borders": borders, "lines": lines, "fractions": fractions})
    return lanes


# probe cycle records


def put(word, value, lsb, width):
    return word | ((value & ((1 << width) - 1)) << lsb)


def texture_context(quad):
    word = 0
    word = put(word, quad["base"], P["TC_BASE_LSB"], P["TC_BASE_W"])
    word = put(word, quad["width"] - 1, P["TC_WM1_LSB"], P["TC_WM1_W"])
    word = put(word, quad["height"] - 1, P["TC_HM1_LSB"], P["TC_HM1_W"])
    word = put(word, quad["fmt"], P["TC_FMT_LSB"], P["TC_FMT_W"])
    word = put(word, quad["type"], P["TC_TYPE_LSB"], P["TC_TYPE_W"])
    word = put(word, quad["levels"], P["TC_LEVELS_LSB"], P["TC_LEVELS_W"])
    word = put(word, quad["layers"] - 1, P["TC_LAYM1_LSB"], P["TC_LAYM1_W"])
    word = put(word, quad["stride"], P["TC_STRIDE_LSB"], P["TC_STRIDE_W"])
    for index, offset in enumerate(quad["offsets"]):
        word = put(word, offset, P["TC_LOFF_LSB"] + index * P["TC_LOFF_W"], P["TC_LOFF_W"])
    return word


def sampler_context(quad):
    word = 0
    word = put(word, quad["filter"], P["SC_FILTER_LSB"], P["SC_FILTER_W"])
    word = put(word, int(quad["gauss"]), P["SC_PFILT_BIT"], 1)
    word = put(word, quad["wrap_u"], P["SC_WRAPU_LSB"], P["SC_WRAP_W"])
    word = put(word, quad["wrap_v"], P["SC_WRAPV_LSB"], P["SC_WRAP_W"])
    word = put(word, quad["compare"], P["SC_CMPEN_BIT"], 1)
    word = put(word, quad["function"], P["SC_CMPF_LSB"], P["SC_CMPF_W"])
    word = put(word, quad["border_colour"], P["SC_BORDER_LSB"], P["SC_BORDER_W"])
    return word


def probe_record(quad):
    word = 0
    word = put(word, quad["slot"], P["PC_SLOT_LSB"], 8)
    word = put(word, int(quad["err"]), P["PC_ERR_BIT"], 1)
    word = put(word, int(quad["first"]), P["PC_FIRST_BIT"], 1)
    word = put(word, int(quad["last"]), P["PC_LAST_BIT"], 1)
    for index, lane in enumerate(quad["lanes"]):
        word = put(word, int(lane["active"]), P["PC_LMASK_LSB"] + index, 1)
        word = put(word, lane["u"], P["PC_U_LSB"] + 32 * index, 32)
        word = put(word, lane["v"], P["PC_V_LSB"] + 32 * index, 32)
        word = put(word, lane["layer"], P["PC_LAYER_LSB"] + P["PC_LAYER_W"] * index, P["PC_LAYER_W"])
        word = put(word, lane["face"], P["PC_FACE_LSB"] + P["PC_FACE_W"] * index, P["PC_FACE_W"])
        word = put(word, lane["level"], P["PC_LEVEL_LSB"] + P["PC_LEVEL_W"] * index, P["PC_LEVEL_W"])
        word = put(word, lane["blend"], P["PC_LFRAC_LSB"] + P["PC_LFRAC_W"] * index, P["PC_LFRAC_W"])
        word = put(word, lane["weight"], P["PC_PW_LSB"] + P["PC_PW_W"] * index, P["PC_PW_W"])
    word = put(word, quad["reference"], P["PC_REF_LSB"], 128)
    word = put(word, texture_context(quad), P["PC_TCTX_LSB"], P["TC_W"])
    word = put(word, sampler_context(quad), P["PC_SCTX_LSB"], P["SC_W"])
    return word


def check_pass(quad, word):
    """Differences between a pass record and the reference, as text."""
    errors = []
    size = element_size(quad["fmt"])
    expect = expected_pass(quad)
    header = (field(word, P["PS_SLOT_LSB"], 8), field(word, P["PS_ERR_BIT"], 1),
              field(word, P["PS_QFIRST_BIT"], 1), field(word, P["PS_QLAST_BIT"], 1),
              field(word, P["PS_ECLASS_LSB"], P["CPT_ECLASS_W"]))
    want = (quad["slot"], int(quad["err"]), int(quad["first"]), int(quad["last"]), ELEMENT_CLASS[size])
    if header != want:
        errors.append(f"header {header} expected {want}")
    sideband = field(word, P["PS_SB_LSB"], P["SB_W"])
    passthrough = [
        ("lane mask", P["SB_LMASK_LSB"], 4, sum(int(lane["active"]) << i for i, lane in enumerate(quad["lanes"]))),
        ("blend", P["SB_LFRAC_LSB"], 32, sum(lane["blend"] << (8 * i) for i, lane in enumerate(quad["lanes"]))),
        ("probe weight", P["SB_PW_LSB"], 36, sum(lane["weight"] << (9 * i) for i, lane in enumerate(quad["lanes"]))),
        ("format", P["SB_FMT_LSB"], 5, quad["fmt"]),
        ("compare", P["SB_CMPEN_BIT"], 1, quad["compare"]),
        ("function", P["SB_CMPF_LSB"], 3, quad["function"]),
        ("reference", P["SB_REF_LSB"], 128, quad["reference"]),
        ("border colour", P["SB_BCOL_LSB"], 128, quad["border_colour"]),
        ("gaussian", P["SB_PFILT_BIT"], 1, int(quad["gauss"] and quad["filter"] != POINT)),
    ]
    for name, lsb, width, value in passthrough:
        if field(sideband, lsb, width) != value:
            errors.append(f"{name} {field(sideband, lsb, width):#x} expected {value:#x}")
    for index, lane in enumerate(expect):
        for j, (fx, fy) in enumerate(lane["fractions"]):
            seen = (field(sideband, P["SB_FX_LSB"] + 8 * (2 * index + j), 8),
                    field(sideband, P["SB_FY_LSB"] + 8 * (2 * index + j), 8))
            if lane["active"] and seen != (fx, fy):
                errors.append(f"lane {index} level {j} fractions {seen} expected {(fx, fy)}")
        for k in range(TEXELS):
            t = index * TEXELS + k
            entry = field(word, P["PS_TEX_LSB"] + t * P["TE_W"], P["TE_W"])
            border = field(sideband, P["SB_BFLAG_LSB"] + t, 1)
            if border != int(lane["borders"][k]):
                errors.append(f"lane {index} texel {k} border flag {border}")
            texel = lane["texels"][k]
            enabled = field(entry, P["TE_EN_BIT"], 1)
            if enabled != int(texel is not None):
                errors.append(f"lane {index} texel {k} read {enabled} expected {int(texel is not None)}")
                continue
            if texel is None:
                continue
            seen = (field(entry, P["TE_TB_LSB"], P["TE_TB_W"]), field(entry, P["TE_PAR_BIT"], 1),
                    field(entry, P["TE_COL_LSB"], P["TE_COL_W"]),
                    field(sideband, P["SB_SUB_LSB"] + t * P["SB_SUB_W"], P["SB_SUB_W"]))
            want = (texel["tbank"], texel["parity"], texel["column"], texel["sub"])
            if seen != want:
                errors.append(f"lane {index} texel {k} (tag bank, parity, column, sub) {seen} expected {want}")
        for tbank in range(TBANKS):
            slot = P["PS_LINE_LSB"] + (index * TBANKS + tbank) * P["LE_W"]
            entry = field(word, slot, P["LE_W"])
            valid = field(entry, P["LE_VALID_BIT"], 1)
            lines = lane["lines"].get(tbank)
            if lines is not None and len(lines) != 1:
                errors.append(f"lane {index} tag bank {tbank} holds {len(lines)} lines in the reference")
                continue
            if valid != int(lines is not None):
                errors.append(f"lane {index} tag bank {tbank} valid {valid}")
                continue
            if lines:
                seen = (field(entry, P["LE_ADDR_LSB"], P["CPT_LINE_ADDR_W"]), field(entry, P["LE_SET_LSB"], P["CPT_SET_W"]))
                want = next(iter(lines))
                if seen != want:
                    errors.append(f"lane {index} tag bank {tbank} (line, set) ({seen[0]:#x}, {seen[1]}) "
                                  f"expected ({want[0]:#x}, {want[1]})")
    return errors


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


def random_quad(rng, kind, slot):
    width = random_size(rng)
    height = width if kind == CUBE else random_size(rng)
    levels = max(width, height).bit_length()
    point = rng.random() < 0.25
    quad = {
        "slot": slot,
        "err": rng.random() < 0.03,
        "first": rng.random() < 0.5,
        "last": rng.random() < 0.5,
        "type": kind,
        "fmt": rng.randint(0, P["CPT_FMT_LAST"]),
        "width": width,
        "height": height,
        "levels": rng.randint(1, levels),
        "layers": 6 if kind == CUBE else rng.randint(1, 2048),
        "base": rng.getrandbits(32),
        "stride": rng.getrandbits(rng.choice([8, 16, 32])),
        "offsets": [rng.getrandbits(24) for _ in range(14)],
        "filter": POINT if point else rng.randint(1, 3),
        "gauss": rng.random() < 0.3,
        "wrap_u": rng.randrange(4),
        "wrap_v": rng.randrange(4),
        "compare": rng.getrandbits(1),
        "function": rng.getrandbits(3),
        "reference": rng.getrandbits(128),
        "border_colour": rng.getrandbits(128),
        "lanes": [],
    }
    for _ in range(LANES):
        level = rng.randint(0, min(13, quad["levels"] - 1))
        face = rng.randrange(6)
        quad["lanes"].append({
            "active": rng.random() < 0.9,
            "u": random_coordinate(rng, level_size(width, level)),
            "v": random_coordinate(rng, level_size(height, level)),
            "face": face,
            "layer": face if kind == CUBE else (rng.randrange(quad["layers"]) if kind == ARRAY else 0),
            "level": level,
            "blend": 0 if point or rng.random() < 0.3 else rng.randint(1, 255),
            "weight": 0 if rng.random() < 0.05 else rng.randint(1, 256),
        })
    return quad


def sweep_quads(size, point, fmt, offsets):
    """Every face, every edge and corner region, four lanes to a probe cycle."""
    lanes = []
    for face in range(6):
        for du in offsets:
            for dv in offsets:
                for u_edge, v_edge in ((0, 0), (0, 1), (1, 0), (1, 1)):
                    u = u_edge + (du if u_edge == 0 else -du) / size
                    v = v_edge + (dv if v_edge == 0 else -dv) / size
                    lanes.append({
                        "active": True,
                        "u": fp32_bits(u),
                        "v": fp32_bits(v),
                        "face": face,
                        "layer": face,
                        "level": 0,
                        "blend": 0 if point else 128,
                        "weight": 256,
                    })
    quads = []
    for start in range(0, len(lanes), LANES):
        group = lanes[start:start + LANES]
        while len(group) < LANES:
            group.append(dict(group[0], active=False))
        quads.append({
            "slot": len(quads) & 0xFF,
            "err": False,
            "first": True,
            "last": True,
            "type": CUBE,
            "fmt": fmt,
            "width": size,
            "height": size,
            "levels": size.bit_length(),
            "layers": 6,
            "base": 0x1000,
            "stride": 0x40 + size * size,
            "offsets": [0x10 * (level + 1) * size * size for level in range(14)],
            "filter": POINT if point else 2,
            "gauss": False,
            "wrap_u": REPEAT,
            "wrap_v": MIRROR,
            "compare": 0,
            "function": 0,
            "reference": 0,
            "border_colour": 0,
            "lanes": group,
        })
    return quads


def cube_quads(probes, size, point=False, fmt=None, level=0):
    """Cube probe cycles of the given (face, u bits, v bits), four lanes to a cycle, both levels read."""
    fmt = P["CPT_FMT_RGBA8_UNORM"] if fmt is None else fmt
    lanes = [{
        "active": True,
        "u": u,
        "v": v,
        "face": face,
        "layer": face,
        "level": level,
        "blend": 0 if point else 77,
        "weight": 256,
    } for face, u, v in probes]
    quads = []
    for start in range(0, len(lanes), LANES):
        group = lanes[start:start + LANES]
        while len(group) < LANES:
            group.append(dict(group[0], active=False))
        quads.append({
            "slot": len(quads) & 0xFF,
            "err": False,
            "first": True,
            "last": True,
            "type": CUBE,
            "fmt": fmt,
            "width": size,
            "height": size,
            "levels": size.bit_length(),
            "layers": 6,
            "base": 0x2000,
            "stride": (0x80 + size * size) & 0xFFFFFFFF,
            "offsets": [(0x20 * (n + 1) * size * size) & 0xFFFFFF for n in range(14)],
            "filter": POINT if point else 2,
            "gauss": False,
            "wrap_u": MIRROR,
            "wrap_v": REPEAT,
            "compare": 0,
            "function": 0,
            "reference": 0,
            "border_colour": 0,
            "lanes": group,
        })
    return quads


def edge_probe(edge, depth, along):
    """(u, v) as fp32 bits of a probe past the given edge by depth, at along, both in faces."""
    if edge == "s0":
        return fp32_bits(-depth), fp32_bits(along)
    if edge == "s1":
        return fp32_bits(1.0 + depth), fp32_bits(along)
    if edge == "t0":
        return fp32_bits(along), fp32_bits(-depth)
    return fp32_bits(along), fp32_bits(1.0 + depth)


# depths past the edge in faces: one unit of U, a few texels of the largest face, half and
# whole faces, and past the clamp of step 1
FOLD_DEPTHS = [2.0 ** -32, 2.0 ** -24, 2.0 ** -14, 3 * 2.0 ** -14, 8 / 256, 0.1, 0.25, 0.5, 0.75,
               0.999, 1.0, 1.5, 5.0]
FOLD_ALONGS = [0.0, 1.0, 2.0 ** -20, 0.05, 0.3, 0.5, 0.95, 1 - 2.0 ** -20]


# bench


async def run_quads(dut, quads, stall=0.2, seed="cube fold bench"):
    rng = random.Random(seed)
    await start_in_reset(dut.rst_n)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.pc_valid.value = 0
    dut.pc_data.value = 0
    dut.ps_ready.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1

    credits = P["CPT_PQ_DEPTH"]
    pending = deque()
    waiting = deque(quads)
    failures = []
    checked = 0
    watchdog = 0
    while waiting or pending:
        await FallingEdge(dut.clk)
        watchdog += 1
        assert watchdog < 50 * len(quads) + 1000, "cycle watchdog: passes stopped leaving cpt_addr"
        if waiting and credits and rng.random() >= stall / 2:
            quad = waiting.popleft()
            dut.pc_valid.value = 1
            dut.pc_data.value = probe_record(quad)
            pending.append(quad)
            credits -= 1
        else:
            dut.pc_valid.value = 0
        dut.ps_ready.value = int(rng.random() >= stall)
        await ReadOnly()
        if int(dut.pq_credit.value):
            credits += 1
        if int(dut.ps_valid.value) and int(dut.ps_ready.value):
            quad = pending.popleft()
            errors = check_pass(quad, int(dut.ps_data.value))
            checked += 1
            if errors:
                failures.append((checked - 1, quad, errors))
    for index, quad, errors in failures[:6]:
        dut._log.error(f"probe cycle {index}: {'; '.join(errors[:8])}\n  {quad}")
    assert checked == len(quads)
    assert not failures, f"{len(failures)} of {len(quads)} passes differ from the reference"


@cocotb.test()
async def test_cube_random(dut):
    """Random cube probe cycles near and past every edge and corner of every face."""
    rng = random.Random("cube fold random")
    await run_quads(dut, [random_quad(rng, CUBE, n & 0xFF) for n in range(4000)])


@cocotb.test()
async def test_cube_every_edge_and_corner(dut):
    """Each face, each edge and corner region, bilinear and point, at several sizes and formats."""
    offsets = [-1.5, -0.5, -0.25, 0.0, 0.25, 0.5, 1.0, 1.5]
    quads = []
    for size in (1, 2, 3, 4, 5, 8, 13, 64):
        for point in (False, True):
            for fmt in (P["CPT_FMT_RGBA8_UNORM"], P["CPT_FMT_RGBA16F"], P["CPT_FMT_BC3"]):
                quads += sweep_quads(size, point, fmt, offsets)
    await run_quads(dut, quads, stall=0.0)


@cocotb.test()
async def test_cube_point_at_one(dut):
    """Point sampling at s or t = 1.0 reads index W, which is folded onto the next face."""
    quads = []
    folded = 0
    for size in (1, 2, 7, 16):
        for pair in ((1.0, 0.5), (0.5, 1.0), (1.0, 1.0), (0.0, 1.0), (1.0, 0.0)):
            quad = sweep_quads(size, True, P["CPT_FMT_RGBA8_UNORM"], [0.0])[0]
            for face, lane in enumerate(quad["lanes"]):
                lane.update(u=fp32_bits(pair[0]), v=fp32_bits(pair[1]), face=face, layer=face)
                (_, _, corners), _ = lane_texels(quad, lane)
                folded += corners[0][2] != face
            quads.append(quad)
    assert folded, "no case reaches the adjacent face"
    await run_quads(dut, quads)


@cocotb.test()
async def test_flat_random(dut):
    """2D textures and arrays in every wrap mode, through the same coordinate path."""
    rng = random.Random("cube fold flat random")
    quads = [random_quad(rng, rng.choice([FLAT, ARRAY]), n & 0xFF) for n in range(4000)]
    await run_quads(dut, quads)


@cocotb.test()
async def test_edge_table_geometry(dut):
    """Checks the bench's own edge table against the face projection before it is used."""
    test_edge_table_matches_geometry()


@cocotb.test()
async def test_fold_projection_rule(dut):
    """Checks the bench's own fold against the face projection before it is used."""
    worst = test_fold_matches_projection()
    dut._log.info(f"fold against the projection: worst difference {worst:.0f} of 2^32 per face")


@cocotb.test()
async def test_cube_fold_every_edge(dut):
    """Every edge of every face, from one unit of U past it to past the clamp, along the whole edge."""
    probes = []
    for face in range(6):
        for edge in ("s0", "s1", "t0", "t1"):
            for depth in FOLD_DEPTHS:
                for along in FOLD_ALONGS:
                    u, v = edge_probe(edge, depth, along)
                    probes.append((face, u, v))
    quads = []
    for size in (16384, 12345, 256):
        quads += cube_quads(probes, size)
    quads += cube_quads(probes, 16384, point=True)
    await run_quads(dut, quads, stall=0.1)


@cocotb.test()
async def test_cube_fold_on_edge(dut):
    """A probe exactly on an edge or a corner (U or V at 0 or 2^32) stays on its face."""
    probes = []
    for face in range(6):
        for u in (0.0, 1.0, 0.5, -0.0):
            for v in (0.0, 1.0, 0.25):
                probes.append((face, fp32_bits(u), fp32_bits(v)))
                fu, fv, fface = fold_probe(cube_coordinate(fp32_bits(u)), cube_coordinate(fp32_bits(v)), face)
                assert fface == face
    await run_quads(dut, cube_quads(probes, 16384) + cube_quads(probes, 5, point=True))


@cocotb.test()
async def test_cube_fold_corners(dut):
    """Probes past both edges of every corner of every face, deeper on u, deeper on v and equal."""
    pairs = [(0.1, 0.05), (0.05, 0.1), (0.1, 0.1), (2.0 ** -14, 2.0 ** -24), (0.75, 0.7499),
             (1.0, 1.0), (5.0, 0.5), (0.5, 5.0), (2.0 ** -32, 2.0 ** -32), (0.3, 0.2999999)]
    probes = []
    for face in range(6):
        for low_u in (True, False):
            for low_v in (True, False):
                for depth_u, depth_v in pairs:
                    u = -depth_u if low_u else 1.0 + depth_u
                    v = -depth_v if low_v else 1.0 + depth_v
                    probes.append((face, fp32_bits(u), fp32_bits(v)))
    quads = cube_quads(probes, 16384) + cube_quads(probes, 333) + cube_quads(probes, 16384, point=True)
    await run_quads(dut, quads, stall=0.1)


@cocotb.test()
async def test_cube_fold_review_case(dut):
    """Face +X of a 256-texel level, 8 texels past edge s0 at 0.9 of a half face from the centre."""
    u, v = fp32_bits(-8 / 256), fp32_bits((0.9 + 1) / 2)
    fu, fv, fface = fold_probe(cube_coordinate(u), cube_coordinate(v), 0)
    depth_texels = 256 - fu * 256 / ONE
    along = 2 * fv / ONE - 1
    dut._log.info(f"folded onto face {fface}: depth {depth_texels:.3f} texels, along {along:.4f}")
    assert fface == 4
    assert abs(depth_texels - 7.53) < 0.01 and abs(abs(along) - 0.847) < 0.001
    seen_face, s_exact, t_exact = face_coordinates(face_point(0, -8 / 256, 0.95))
    assert seen_face == 4
    assert abs(fu / ONE - s_exact) * 256 < 1 / 256 and abs(fv / ONE - t_exact) * 256 < 1 / 256
    quads = cube_quads([(0, u, v)] * 4, 256) + cube_quads([(0, u, v)] * 4, 256, point=True)
    await run_quads(dut, quads)
