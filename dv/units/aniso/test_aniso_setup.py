import hashlib
import math
import random
from collections import Counter
from dataclasses import dataclass, field as dataclass_field

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from model.cube import centre, cube_lane
from model.descriptors import (
    FILTER_ANISOTROPIC,
    FILTER_POINT,
    FILTER_TRILINEAR,
    TYPE_2D,
    TYPE_2D_ARRAY,
    TYPE_CUBE,
)
from model.feline import RULE_CEILING, feline_setup, single_probe
from model.fp import f32_bits, f32_is_subnormal, f32_value
from model.lod import final_lod, raw_lod, select_level
from model.texel import layer_index
from units.include_params import P, field
from units.reset_start import start_in_reset

LANES = 4
FP32_BITS = 32
SLOT_W = P["CPT_SLOT_W"]
# a quad that hits leaves the block 32 cycles after its request, so no unit on the way may take longer
HIT_LATENCY = 32

PRESET_HIGH_QUALITY = 0x9264A4F8
PRESET_HIGH_EFFICIENCY = 0x95C534F8
PRESET_CUSTOM = 0x10040100

SIGN = 0x80000000
SPECIALS = (
    0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00400000, 0x7F800000, 0xFF800000,
    0x7FC00000, 0xFFC00001, 0x7F7FFFFF, 0xFF7FFFFF, 0x00800000, 0x80800000,
)
F16_SPECIALS = (0x0000, 0x8000, 0x7C00, 0xFC00, 0x7E00, 0x0001, 0x7BFF, 0xFBFF, 0x3C00, 0xBC00)

REQUEST_VECTORS = ("u", "v", "r", "dudx", "dvdx", "drdx", "dudy", "dvdy", "drdy", "ref")
CUBE_FIELDS = (
    ("sc", "QC_SC_LSB"), ("tc", "QC_TC_LSB"), ("major", "QC_MA_LSB"),
    ("dsdx", "QC_DSDX_LSB"), ("dtdx", "QC_DTDX_LSB"), ("dsdy", "QC_DSDY_LSB"), ("dtdy", "QC_DTDY_LSB"),
)


def seeded(name):
    return random.Random(int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little"))


def f32(value):
    return f32_bits(value)


def pack_lanes(values, width=FP32_BITS):
    packed = 0
    for lane, value in enumerate(values):
        packed |= (value & ((1 << width) - 1)) << (width * lane)
    return packed


# records


@dataclass
class Texture:
    kind: int = TYPE_2D
    width: int = 64
    height: int = 64
    levels: int = 7
    layers: int = 1
    base: int = 0
    fmt: int = 0
    stride: int = 0
    offsets: list = dataclass_field(default_factory=lambda: [0] * 14)

    def pack(self):
        value = self.base << P["TC_BASE_LSB"]
        value |= (self.width - 1) << P["TC_WM1_LSB"]
        value |= (self.height - 1) << P["TC_HM1_LSB"]
        value |= self.fmt << P["TC_FMT_LSB"]
        value |= self.kind << P["TC_TYPE_LSB"]
        value |= self.levels << P["TC_LEVELS_LSB"]
        value |= (self.layers - 1) << P["TC_LAYM1_LSB"]
        value |= self.stride << P["TC_STRIDE_LSB"]
        for k, offset in enumerate(self.offsets):
            value |= offset << (P["TC_LOFF_LSB"] + k * P["TC_LOFF_W"])
        return value


@dataclass
class Sampler:
    filter: int = FILTER_ANISOTROPIC
    probe_filter: int = 0
    max_probes: int = 16
    parameter_set: int = 0
    wrap_u: int = 0
    wrap_v: int = 0
    compare: int = 0
    compare_function: int = 0
    lod_bias: int = 0
    min_lod: int = 0
    max_lod: int = 0xFFF
    border: int = 0

    def pack(self):
        value = self.filter << P["SC_FILTER_LSB"]
        value |= self.probe_filter << P["SC_PFILT_BIT"]
        value |= (self.max_probes - 1) << P["SC_MAXP_LSB"]
        value |= self.parameter_set << P["SC_PSET_LSB"]
        value |= self.wrap_u << P["SC_WRAPU_LSB"]
        value |= self.wrap_v << P["SC_WRAPV_LSB"]
        value |= self.compare << P["SC_CMPEN_BIT"]
        value |= self.compare_function << P["SC_CMPF_LSB"]
        value |= (self.lod_bias & ((1 << P["SC_BIAS_W"]) - 1)) << P["SC_BIAS_LSB"]
        value |= self.min_lod << P["SC_MINLOD_LSB"]
        value |= self.max_lod << P["SC_MAXLOD_LSB"]
        value |= self.border << P["SC_BORDER_LSB"]
        return value


@dataclass
class Raw:
    """A descriptor copy given as bits, for error quads, whose copies may hold anything."""

    bits: int

    def pack(self):
        return self.bits


@dataclass
class Quad:
    slot: int
    texture: Texture
    sampler: Sampler
    error: bool = False
    tex_index: int = 0
    smp_index: int = 0
    lod_explicit: bool = False
    lod: int = 0
    vectors: dict = dataclass_field(default_factory=dict)
    cube: list = dataclass_field(default_factory=list)
    name: str = ""

    def pack(self):
        request = self.slot << P["QR_SLOT_LSB"]
        request |= self.tex_index << P["QR_TEXIDX_LSB"]
        request |= self.smp_index << P["QR_SMPIDX_LSB"]
        request |= int(self.lod_explicit) << P["QR_LODEXP_BIT"]
        request |= self.lod << P["QR_LOD_LSB"]
        for name in REQUEST_VECTORS:
            request |= pack_lanes(self.vectors[name]) << P[f"QR_{name.upper()}_LSB"]
        value = request << P["QD_REQ_LSB"]
        value |= int(self.error) << P["QD_ERR_BIT"]
        value |= self.texture.pack() << P["QD_TCTX_LSB"]
        value |= self.sampler.pack() << P["QD_SCTX_LSB"]
        return value

    def pack_cube(self):
        value = self.slot << P["QC_SLOT_LSB"]
        for lane, record in enumerate(self.cube):
            lane_value = record["face"] << P["QC_FACE_LSB"]
            for name, lsb in CUBE_FIELDS:
                lane_value |= record[name] << P[lsb]
            value |= lane_value << (P["QC_LANE_W"] * lane)
        return value


# expected values, from the model's LOD, Feline and cube functions


def expected_lane(quad, lane, params):
    texture, sampler = quad.texture, quad.sampler
    vectors = quad.vectors
    if texture.kind == TYPE_CUBE:
        record = quad.cube[lane]
        u = centre(record["sc"], record["major"])
        v = centre(record["tc"], record["major"])
        derivatives = (record["dsdx"], record["dtdx"], record["dsdy"], record["dtdy"])
        layer = record["face"]
    else:
        # a subnormal centre is read as zero where the probe positions are formed, so the setup passes it on as given
        u, v = vectors["u"][lane], vectors["v"][lane]
        derivatives = (vectors["dudx"][lane], vectors["dvdx"][lane], vectors["dudy"][lane], vectors["dvdy"][lane])
        layer = layer_index(vectors["r"][lane], texture.layers) if texture.kind == TYPE_2D_ARRAY else 0
    width, height = texture.width, texture.height

    lod_raw = raw_lod(*derivatives, width, height)
    feline = None
    if sampler.filter == FILTER_ANISOTROPIC:
        feline = feline_setup(*derivatives, width, height, sampler.max_probes, params[sampler.parameter_set])
        lod_raw = feline.lod_raw
    lod, lod_clamped = final_lod(lod_raw, quad.lod, quad.lod_explicit, sampler.lod_bias, sampler.min_lod,
                                 sampler.max_lod, texture.levels)
    probes, row, step_u, step_v = 1, 0, 0, 0
    if feline is not None:
        single_probe(feline, lod, width, height)
        probes, row, step_u, step_v = feline.probes, feline.row, feline.step_u, feline.step_v
    level, blend = select_level(lod_clamped, sampler.filter in (FILTER_TRILINEAR, FILTER_ANISOTROPIC))
    expect = {
        "u": u, "v": v, "step_u": step_u, "step_v": step_v, "layer": layer, "level": level, "blend": blend,
        "probes": probes, "row": row, "ref": vectors["ref"][lane],
    }
    if texture.kind == TYPE_CUBE:
        expect["face"] = layer
    return expect, feline


LANE_FIELDS = (
    ("u", "QA_U_LSB", FP32_BITS), ("v", "QA_V_LSB", FP32_BITS),
    ("step_u", "QA_STEPU_LSB", FP32_BITS), ("step_v", "QA_STEPV_LSB", FP32_BITS),
    ("layer", "QA_LAYER_LSB", P["QA_LAYER_W"]), ("face", "QA_FACE_LSB", P["QA_FACE_W"]),
    ("level", "QA_LEVEL_LSB", P["QA_LEVEL_W"]), ("blend", "QA_LFRAC_LSB", P["QA_LFRAC_W"]),
    ("probes", "QA_NPROBE_LSB", P["QA_NPROBE_W"]), ("row", "QA_WROW_LSB", P["QA_WROW_W"]),
    ("ref", "QA_REF_LSB", FP32_BITS),
)


def lane_fields(data, lane):
    return {name: field(data, P[lsb] + lane * width, width) for name, lsb, width in LANE_FIELDS}


# stimulus


def normal_single(rng, low, high, negative=None):
    if negative is None:
        negative = rng.random() < 0.5
    return (SIGN if negative else 0) | (rng.randint(low, high) << 23) | rng.getrandbits(23)


def texel_derivative(rng, size, low=-6, high=11):
    """A derivative whose texel-space magnitude is 2^low to 2^high, rounded to fp32."""
    magnitude = 2.0 ** rng.uniform(low, high) / size
    return f32(-magnitude if rng.random() < 0.5 else magnitude)


def ellipse_derivatives(rng, width, height, ratio, minor):
    """(dudx, dvdx, dudy, dvdy) of a footprint with the given radii in texels at a random angle."""
    angle = rng.uniform(0, math.pi)
    major = ratio * minor
    x = (major * math.cos(angle), major * math.sin(angle))
    y = (-minor * math.sin(angle), minor * math.cos(angle))
    if rng.random() < 0.5:
        x, y = y, x
    return (f32(x[0] / width), f32(x[1] / height), f32(y[0] / width), f32(y[1] / height))


def lane_derivatives(rng, mode, width, height):
    if mode == "texel":
        values = [texel_derivative(rng, width), texel_derivative(rng, height),
                  texel_derivative(rng, width), texel_derivative(rng, height)]
        for k in range(4):
            if rng.random() < 0.15:
                values[k] = rng.choice((0, SIGN))
        return tuple(values)
    if mode == "ellipse":
        ratio = rng.choice((1, 1.5, 2, 3, 4, 7.5, 8, 16, 17, 40, rng.uniform(1, 24)))
        minor = 2.0 ** rng.uniform(-3, 6)
        return ellipse_derivatives(rng, width, height, ratio, minor)
    if mode == "axis":
        values = [0, 0, 0, 0]
        values[rng.randrange(4)] = texel_derivative(rng, width, -2, 8)
        if rng.random() < 0.5:
            values[rng.randrange(4)] = texel_derivative(rng, height, -4, 3)
        return tuple(values)
    if mode == "special":
        values = [texel_derivative(rng, width) for _ in range(4)]
        for k in range(4):
            if rng.random() < 0.5:
                values[k] = rng.choice(SPECIALS)
        return tuple(values)
    if mode == "subnormal":
        values = [texel_derivative(rng, width) for _ in range(4)]
        for k in range(4):
            if rng.random() < 0.6:
                values[k] = (SIGN if rng.random() < 0.5 else 0) | rng.randint(1, 0x7FFFFF)
        return tuple(values)
    if mode == "zero":
        return tuple(rng.choice((0, SIGN)) for _ in range(4))
    if mode == "infinite":
        values = [texel_derivative(rng, width) for _ in range(4)]
        values[rng.randrange(4)] = rng.choice((0x7F800000, 0xFF800000))
        return tuple(values)
    if mode == "wide":
        return tuple(rng.getrandbits(32) for _ in range(4))
    if mode == "extreme":
        return tuple(normal_single(rng, *rng.choice(((1, 30), (200, 254), (100, 150)))) for _ in range(4))
    if mode == "required":
        # the (13,0) and (12,5) footprint of the requirements, in either role
        pair = ((f32(13 / width), 0), (f32(12 / width), f32(5 / height)))
        if rng.random() < 0.5:
            pair = pair[::-1]
        return pair[0] + pair[1]
    raise ValueError(mode)


DERIVATIVE_MODES = ("texel", "texel", "ellipse", "ellipse", "ellipse", "axis", "special", "subnormal", "zero",
                    "infinite", "wide", "extreme", "required")


def coordinate(rng):
    pick = rng.random()
    if pick < 0.8:
        return f32(rng.uniform(-2, 3))
    if pick < 0.9:
        return rng.choice(SPECIALS)
    return rng.getrandbits(32)


def random_texture(rng, kind=None):
    kind = rng.choice((TYPE_2D, TYPE_2D, TYPE_2D_ARRAY, TYPE_CUBE)) if kind is None else kind
    pick = rng.random()
    if pick < 0.5:
        width = 1 << rng.randint(0, 14)
        height = width if kind == TYPE_CUBE or rng.random() < 0.5 else 1 << rng.randint(0, 14)
    else:
        width = rng.randint(1, 16384)
        height = width if kind == TYPE_CUBE else rng.choice((width, rng.randint(1, 16384)))
    most = max(width, height).bit_length()
    levels = rng.choice((1, most, rng.randint(1, most)))
    layers = 6 if kind == TYPE_CUBE else rng.randint(1, 2048) if kind == TYPE_2D_ARRAY else 1
    return Texture(kind=kind, width=width, height=height, levels=levels, layers=layers,
                   base=rng.getrandbits(32), fmt=rng.randint(0, 10), stride=rng.getrandbits(32),
                   offsets=[rng.getrandbits(24) for _ in range(14)])


def random_sampler(rng, filter_mode=None):
    filter_mode = rng.choice((FILTER_ANISOTROPIC,) * 5 + (0, 1, 2)) if filter_mode is None else filter_mode
    bias = rng.choice((0, 0, rng.randint(-4096, 4095), rng.randint(-512, 512)))
    min_lod = rng.choice((0, 0, rng.randint(0, 4095)))
    max_lod = rng.choice((0xFFF, 0xFFF, rng.randint(min_lod, 4095)))
    return Sampler(filter=filter_mode, probe_filter=rng.getrandbits(1),
                   max_probes=rng.choice((16, 16, 1, 2, 7, 8, rng.randint(1, 16))), parameter_set=rng.randrange(4),
                   wrap_u=rng.randrange(4), wrap_v=rng.randrange(4), compare=rng.getrandbits(1),
                   compare_function=rng.randrange(8), lod_bias=bias, min_lod=min_lod, max_lod=max_lod,
                   border=rng.getrandbits(128))


def random_lod(rng):
    pick = rng.random()
    if pick < 0.6:
        return 0
    if pick < 0.85:
        return rng.getrandbits(16) & 0x7FFF if rng.random() < 0.5 else rng.getrandbits(16)
    return rng.choice(F16_SPECIALS)


def cube_record(rng, mode, texture, derivative_mode=None):
    """One lane of the cube queue: a face, centre operands and derivatives as cpt_cube would write them."""
    if mode == "direction":
        direction = tuple(f32(rng.uniform(-1, 1)) for _ in range(3))
        explicit = tuple(texel_derivative(rng, texture.width, -4, 9) for _ in range(3))
        lane = cube_lane((direction,) * 4, (explicit,) * 4, (explicit,) * 4, 0, True)
        derivatives = lane.derivatives
        record = {"face": lane.face, "sc": lane.sc, "tc": lane.tc, "major": lane.major}
        if lane.degenerate:
            record.update(sc=0, tc=0, major=0x3F800000)
    else:
        major = normal_single(rng, 1, 254, negative=False)
        scale = 2.0 ** ((major >> 23) - 127)
        record = {"face": rng.randrange(6), "major": major}
        for name in ("sc", "tc"):
            pick = rng.random()
            if pick < 0.15:
                record[name] = major | (SIGN if rng.random() < 0.5 else 0)
            elif pick < 0.25:
                record[name] = rng.choice((0, SIGN))
            else:
                record[name] = f32(rng.uniform(-1, 1) * scale) if scale < 2.0 ** 126 else major & ~1
                if f32_is_subnormal(record[name]):
                    record[name] = 0
        derivatives = lane_derivatives(rng, derivative_mode or rng.choice(DERIVATIVE_MODES), texture.width, texture.height)
    record.update(zip(("dsdx", "dtdx", "dsdy", "dtdy"), derivatives))
    return record


def junk_cube(rng):
    return [{"face": rng.randrange(8), **{name: rng.getrandbits(32) for name, _ in CUBE_FIELDS}} for _ in range(LANES)]


def random_quad(rng, slot, texture=None, sampler=None, mode=None):
    texture = texture or random_texture(rng)
    sampler = sampler or random_sampler(rng)
    quad = Quad(slot=slot, texture=texture, sampler=sampler, tex_index=rng.getrandbits(8),
                smp_index=rng.getrandbits(8), lod_explicit=rng.random() < 0.15, lod=random_lod(rng))
    quad.vectors = {name: [coordinate(rng) for _ in range(LANES)] for name in ("u", "v", "r", "drdx", "drdy")}
    quad.vectors["ref"] = [rng.getrandbits(32) for _ in range(LANES)]
    lanes = []
    for _ in range(LANES):
        lane_mode = mode or rng.choice(DERIVATIVE_MODES)
        lanes.append(lane_derivatives(rng, lane_mode, texture.width, texture.height))
    for k, name in enumerate(("dudx", "dvdx", "dudy", "dvdy")):
        quad.vectors[name] = [lane[k] for lane in lanes]
    if texture.kind == TYPE_CUBE:
        quad.cube = [cube_record(rng, "raw" if mode else rng.choice(("direction", "raw")), texture, mode)
                     for _ in range(LANES)]
    else:
        quad.cube = junk_cube(rng)
    quad.name = mode or "random"
    return quad


def make_error_quad(rng, quad):
    """Turn ``quad`` into an error quad. A quad that failed in the descriptor stage may carry a descriptor that fails
    its checks or the contents of a failed read, so half of them get random descriptor copies and random lanes."""
    quad.error = True
    if rng.random() < 0.5:
        quad.texture = Raw(rng.getrandbits(P["TC_W"]))
        quad.sampler = Raw(rng.getrandbits(P["SC_W"]))
        quad.vectors = {name: [rng.getrandbits(FP32_BITS) for _ in range(LANES)] for name in REQUEST_VECTORS}
        quad.lod_explicit, quad.lod = bool(rng.getrandbits(1)), rng.getrandbits(16)
        quad.cube = junk_cube(rng)
    quad.name = "error"
    return quad


def ceiling_ties(params, width, max_probes):
    """Derivatives (dudx, 0, 0, 0) whose ratio Z meets the tie of the ceiling rule or of round to nearest.

    The minor radius is one texel, so Z follows the major radius alone. Each hit is
    a case with k * blurFactor * aliasFactor = 128 Z (ceiling rule) or Z a multiple
    of 512 (nearest rule, X & 1023 = 512).
    """
    blur, alias = (params >> 10) & 0x3FF, (params >> 20) & 0x3FF
    rule = params >> 31
    hits = []
    for exponent in range(-1, 8):
        for mantissa in range(128, 256):
            dudx = f32(mantissa * 2.0 ** (exponent - 7) / width)
            lane = feline_setup(dudx, 0, 0, 0, width, width, max_probes, params)
            z = lane.ratio
            if rule == RULE_CEILING:
                tie = any(k * blur * alias == 128 * z for k in range(1, 18))
            else:
                tie = z % 512 == 0
            if tie:
                hits.append(dudx)
    return hits


def tie_quads(rng, params, count, first_slot):
    """Quads whose lanes sit on ties of the probe-count rules, in every orientation."""
    quads = []
    for parameter_set, value in enumerate(params):
        width = 1 << rng.randint(2, 12)
        hits = ceiling_ties(value, width, 16)
        if not hits:
            continue
        for _ in range(count):
            texture = Texture(kind=TYPE_2D, width=width, height=width, levels=width.bit_length())
            sampler = random_sampler(rng, FILTER_ANISOTROPIC)
            sampler.parameter_set = parameter_set
            sampler.max_probes = rng.choice((16, 16, rng.randint(1, 16)))
            sampler.lod_bias, sampler.min_lod, sampler.max_lod = 0, 0, 0xFFF
            quad = random_quad(rng, (first_slot + len(quads)) % 256, texture, sampler, "texel")
            quad.lod_explicit, quad.lod = False, 0
            for lane in range(LANES):
                value_bits = rng.choice(hits) | (SIGN if rng.random() < 0.5 else 0)
                slot = rng.randrange(4)
                lane_values = [0, 0, 0, 0]
                lane_values[slot] = value_bits
                for k, name in enumerate(("dudx", "dvdx", "dudy", "dvdy")):
                    quad.vectors[name][lane] = lane_values[k]
            quad.name = f"tie set {parameter_set}"
            quads.append(quad)
    return quads


def lod_edge_quads(rng, count, first_slot):
    """Anisotropic quads whose LOD is at, or one step below, the 1x1 level of their texture."""
    quads = []
    for index in range(count):
        size = 1 << rng.randint(1, 14)
        texture = Texture(kind=rng.choice((TYPE_2D, TYPE_CUBE)), width=size, height=size,
                          levels=rng.randint(1, size.bit_length()), layers=1)
        if texture.kind == TYPE_CUBE:
            texture.layers = 6
        sampler = random_sampler(rng, FILTER_ANISOTROPIC)
        sampler.min_lod, sampler.max_lod = 0, 0xFFF
        sampler.lod_bias = rng.choice((0, -1, 1))
        quad = random_quad(rng, (first_slot + index) % 256, texture, sampler, "ellipse")
        quad.lod_explicit = True
        edge = size.bit_length() - 1
        quad.lod = f16_of_integer(edge)
        quad.name = "lod at the 1x1 level"
        quads.append(quad)
    return quads


def f16_of_integer(value):
    if value == 0:
        return 0
    exponent = value.bit_length() - 1
    return ((exponent + 15) << 10) | ((value << (10 - exponent)) & 0x3FF)


# directed setup cases, each lane given as fp32 (du/dx, dv/dx, du/dy, dv/dy)


def exact(mantissa, exponent, size=1):
    """fp32 bits of mantissa * 2^exponent / size, which must be exact in fp32."""
    value = math.ldexp(mantissa, exponent) / size
    bits = f32(value)
    assert f32_value(bits) == value, f"{mantissa} * 2^{exponent} / {size} is not exact in fp32"
    return bits


def texel_lane(size, x, y):
    """Derivatives of a lane whose x and y vectors are given in texels, each rounded to fp32."""
    return tuple(f32(value / size) for value in (x[0], x[1], y[0], y[1]))


def wide_part_lane(size, first, second, cross):
    """A lane with x = (first, cross) and y = (second, -cross), so that s = (ax + ay, 0) and the diagonal part us
    alone sets the length of s, which is then the shortest of the four vectors when cross is near 2 |first|.

    ``first`` and ``second`` are (wide mantissa, exponent, negative) of parts in texels, the value being
    mantissa * 2^(exponent - 23)."""
    def bits(part):
        mantissa, exponent, negative = part
        return exact(mantissa, exponent - 23, size) | (SIGN if negative else 0)

    cross_bits = exact(*cross, size)
    return (bits(first), cross_bits, bits(second), cross_bits ^ SIGN)


def lane_roles(lane):
    """The lane, then x and y swapped, y negated and u and v swapped, so every diagonal meets its parts as a sum and
    as a difference and in both operand orders."""
    dudx, dvdx, dudy, dvdy = lane
    return [lane, (dudy, dvdy, dudx, dvdx), (dudx, dvdx, dudy ^ SIGN, dvdy ^ SIGN), (dvdx, dudx, dvdy, dudy)]


def part_exponent(bits, size):
    """floor(log2(|d| * size)) of a normal fp32 derivative, for checking that a stimulus sits where it is meant to."""
    exponent = ((bits >> 23) & 0xFF) - 127
    mantissa = (1 << 23) | (bits & 0x7FFFFF)
    product = mantissa * size
    return product.bit_length() - 1 + exponent - 23


ALL_ONES = (1 << 24) - 1
HIDDEN = 1 << 23


def directed_setup_cases():
    """(name, size, four lanes) of the directed setup cases."""
    size = 256
    cases = []

    # the 8.62-texel x vector alone, against a perpendicular y and against a short y
    length_case = (0x3D00F5C3, 0x3C438477)
    cases.append(("x vector 0x3D00F5C3 0x3C438477", size, [
        length_case + (0, 0), (0, 0) + length_case,
        length_case + (length_case[1] ^ SIGN, length_case[0]),
        length_case + (f32(0.75 / size), f32(-0.5 / size)),
    ]))

    # thin parallelograms whose diagonal d nearly cancels
    cases.append(("thin x (128, 1.25) y (120.06, 0)", size, lane_roles(texel_lane(size, (128, 1.25), (120.06, 0)))))
    cases.append(("thin x (128.0624, 128.0624) y (120, 120)", size,
                  lane_roles(texel_lane(size, (128.0624, 128.0624), (120, 120)))))

    # lengths at the largest error of the approximation and at a radius 1.5% below the true length
    cases.append(("x (64, 10) and x (94.06, 94.06)", size, [
        texel_lane(size, (64, 10), (0, 0)), texel_lane(size, (0, 0), (10, -64)),
        texel_lane(size, (94.06, 94.06), (-94.06, 94.06)), texel_lane(size, (94.06, -94.06), (0, 0)),
    ]))

    # alignment gaps of the lengths of x and y: 11 (b = 1) and 12 (b = 0)
    for gap in (11, 12):
        major = exact(4095, gap - 11, size)
        minor = exact(4095, -11, size)
        cases.append((f"length gap {gap}", size, [
            (major, minor, f32(3 / size), f32(5 / size)),
            (minor, major, f32(-3 / size), f32(5 / size)),
            (f32(3 / size), f32(5 / size), major, minor | SIGN),
            (major | SIGN, minor, minor, major),
        ]))

    # alignment gaps of the diagonal parts, the larger part at exponent 3
    cross = (3, 3)
    for gap in (11, 12, 23, 24):
        # a sum that carries once the smaller part reaches the wide mantissa, and a difference that borrows
        carry = wide_part_lane(size, (ALL_ONES, 3, False), (3 << 22, 3 - gap, False), cross)
        borrow = wide_part_lane(size, (HIDDEN, 3, False), (3 << 22, 3 - gap, True), cross)
        odd = wide_part_lane(size, (HIDDEN + 0x5A5A5A, 3, True), (0xC0FFEE, 3 - gap, True), cross)
        assert part_exponent(carry[0], size) - part_exponent(carry[2], size) == gap
        assert part_exponent(borrow[0], size) - part_exponent(borrow[2], size) == gap
        cases.append((f"diagonal gap {gap}", size, [carry, borrow, odd, lane_roles(borrow)[1]]))

    # diagonal parts at gaps 0 to 2 that cancel down by a few bits, so s stays within 16 of the sides
    cases.append(("diagonal cancellation", size, [
        wide_part_lane(size, (HIDDEN + 0x700007, 3, False), (HIDDEN + 0x400003, 3, True), (3, -2)),
        wide_part_lane(size, (HIDDEN + 0x0F0F0F, 4, False), (ALL_ONES, 3, True), (3, 2)),
        wide_part_lane(size, (HIDDEN, 4, False), (ALL_ONES - 1, 2, True), (3, 3)),
        wide_part_lane(size, (HIDDEN + 1, 3, True), (HIDDEN, 3, False), (1, 1)),
    ]))

    # saturated and infinite parts, and an exponent-63 sum that carries past the top
    top = exact(3, 62, size)
    top_ones = exact(ALL_ONES, 63 - 23, size)
    infinity = 0x7F800000
    largest = 0x7F7FFFFF
    cases.append(("saturated and infinite parts", 16384, [
        (infinity, f32(2.0), f32(-1.5), infinity | SIGN),
        (largest, largest, largest | SIGN, largest),
        (infinity, 0, infinity, 0),
        (largest, f32(1e-3), f32(-5e-3), largest | SIGN),
    ]))
    # a saturated operand against a smaller part, two saturated operands that cancel, and two unsaturated parts
    # whose sum carries past exponent 63
    cases.append(("saturated diagonal operands", size, [
        (exact(1, 62), 0, exact(1, 55), 0),
        (exact(1, 62), 0, exact(1, 58), 0),
        (exact(3, 54), 0, exact(3, 54), 0),
        (0, exact(1, 62), 0, exact(1, 58) | SIGN),
    ]))
    cases.append(("exponent 63 sums", size, [
        (top, top, top, top | SIGN),
        (top_ones, top, exact(3 << 22, 63 - 23 - 23, size), top | SIGN),
        (top_ones, top_ones, exact(3 << 22, 63 - 24 - 23, size), top_ones | SIGN),
        (infinity, top, exact(3 << 22, 63 - 23 - 23, size) | SIGN, top),
    ]))

    # one zero part in each of the four positions, as +0, -0, a subnormal and a NaN
    base = texel_lane(size, (10, 3.3), (-9.1, 2.7))
    for zero_name, zero in (("+0", 0), ("-0", SIGN), ("subnormal", 0x00012345), ("NaN", 0x7FC00000)):
        lanes = []
        for position in range(4):
            lane = list(base)
            lane[position] = zero
            lanes.append(tuple(lane))
        cases.append((f"zero part {zero_name} in each position", size, lanes))
        cases.append((f"zero part {zero_name} in each position, y negated", size,
                      [lane_roles(lane)[2] for lane in lanes]))

    # diagonal parts near 2^-126: at the floor, one below it and one above it, on a 256 x 256 and a 1 x 1 texture
    floor = []
    for exponent in (-103, -104, -102):
        first = exact(HIDDEN + 1, exponent - 23, size)
        second = exact(HIDDEN, exponent - 23, size) | SIGN
        floor.append((first, first, second, second ^ SIGN))
    floor.append((exact(HIDDEN + 0x10, -118 - 23, size), exact(1, -118, size), exact(HIDDEN, -118 - 23, size) | SIGN,
                  exact(1, -118, size)))
    cases.append(("diagonal parts near 2^-126", size, floor))
    cases.append(("parts at 2^-126", 1, [
        (0x00800000, 0x00800001, 0x80800000, 0x00800000),
        (0x00800001, 0x00800000, 0x80800000, 0x80800001),
        (0x00FFFFFF, 0x00800000, 0x00800000, 0x80FFFFFF),
        (0x00800000, 0, 0x80800000, 0x00800000),
    ]))
    return cases


DIRECTED_SAMPLERS = (
    (FILTER_ANISOTROPIC, 0), (FILTER_ANISOTROPIC, 1), (FILTER_ANISOTROPIC, 2), (FILTER_TRILINEAR, 0),
)


def directed_quads(rng):
    """Each directed case as 2D quads and cube quads under the anisotropic presets and trilinear filtering."""
    quads = []
    for name, size, lanes in directed_setup_cases():
        for kind in (TYPE_2D, TYPE_CUBE):
            texture = Texture(kind=kind, width=size, height=size, levels=size.bit_length(),
                              layers=6 if kind == TYPE_CUBE else 1)
            for filter_mode, parameter_set in DIRECTED_SAMPLERS:
                sampler = Sampler(filter=filter_mode, max_probes=16, parameter_set=parameter_set)
                quad = random_quad(rng, len(quads) % 256, texture, sampler, "texel")
                quad.lod_explicit, quad.lod = False, 0
                for lane, derivatives in enumerate(lanes):
                    if kind == TYPE_CUBE:
                        quad.cube[lane].update(zip(("dsdx", "dtdx", "dsdy", "dtdy"), derivatives))
                    else:
                        for k, vector in enumerate(("dudx", "dvdx", "dudy", "dvdy")):
                            quad.vectors[vector][lane] = derivatives[k]
                quad.name = name
                quads.append(quad)
    return quads


# bench


class Bench:
    def __init__(self, dut, name, params):
        self.dut = dut
        self.rng = seeded(name)
        self.params = list(params)
        self.cube_queue = []
        self.expected = []
        self.mismatches = []
        self.checked = 0
        self.cycle = 0
        self.pops = 0
        self.classes = Counter()
        self.latencies = Counter()
        self.abandoned = 0

    async def start(self):
        dut = self.dut
        await start_in_reset(dut.rst_n)
        dut.reg_param.value = pack_lanes(self.params)
        dut.qd_valid.value = 0
        dut.qd_data.value = 0
        dut.cube_valid.value = 0
        dut.cube_data.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(2):
            await RisingEdge(dut.clk)

    def drive_cube_head(self):
        if self.cube_queue:
            self.dut.cube_valid.value = 1
            self.dut.cube_data.value = self.cube_queue[0]
        else:
            self.dut.cube_valid.value = 0
            self.dut.cube_data.value = self.rng.getrandbits(P["QC_W"])

    def describe(self, quad, lane):
        texture, sampler = quad.texture, quad.sampler
        kind = ("2D", "array", "cube")[texture.kind]
        text = (f"quad {quad.name} slot {quad.slot} lane {lane}: {kind} {texture.width}x{texture.height} "
                f"levels {texture.levels}, filter {sampler.filter} maxProbes {sampler.max_probes} "
                f"set {sampler.parameter_set} = 0x{self.params[sampler.parameter_set]:08x} bias {sampler.lod_bias} "
                f"clamps {sampler.min_lod}..{sampler.max_lod} lod 0x{quad.lod:04x} explicit {int(quad.lod_explicit)}")
        if texture.kind == TYPE_CUBE:
            record = quad.cube[lane]
            text += " cube " + " ".join(f"{name} 0x{record[name]:08x}" for name, _ in CUBE_FIELDS) + f" face {record['face']}"
        else:
            text += " derivatives " + " ".join(f"0x{quad.vectors[name][lane]:08x}" for name in ("dudx", "dvdx", "dudy", "dvdy"))
        return text

    def check(self, data, quad, latency):
        self.latencies[latency] += 1
        if latency > HIT_LATENCY:
            self.mismatches.append(f"quad slot {quad.slot}: output {latency} cycles after input, more than {HIT_LATENCY}")
        slot = field(data, P["QA_SLOT_LSB"], SLOT_W)
        error = field(data, P["QA_ERR_BIT"], 1)
        if slot != quad.slot or error != int(quad.error):
            self.mismatches.append(f"quad slot {quad.slot} error {int(quad.error)}: seen slot {slot} error {error}")
        self.checked += 1
        if quad.error:
            self.classes["error quad"] += 1
            return
        for name, width, value in (("tctx", P["TC_W"], quad.texture.pack()), ("sctx", P["SC_W"], quad.sampler.pack())):
            seen = field(data, P[f"QA_{name.upper()}_LSB"], width)
            if seen != value:
                self.mismatches.append(f"quad slot {quad.slot}: {name} expected 0x{value:x} seen 0x{seen:x}")
        for lane in range(LANES):
            expect, feline = expected_lane(quad, lane, self.params)
            seen = lane_fields(data, lane)
            self.classify(quad, expect, feline)
            wrong = []
            for name, value in expect.items():
                got = seen[name]
                if name in ("u", "v") and quad.texture.kind != TYPE_CUBE and f32_is_subnormal(quad.vectors[name][lane]):
                    self.classes["subnormal 2D centre"] += 1
                if got != value:
                    wrong.append(f"{name} expected 0x{value:x} seen 0x{got:x}")
            if wrong:
                self.mismatches.append(self.describe(quad, lane) + ": " + ", ".join(wrong))

    def classify(self, quad, expect, feline):
        self.classes[("2D", "array", "cube")[quad.texture.kind]] += 1
        if feline is not None:
            self.classes[f"probes {expect['probes']}"] += 1
            if feline.widened:
                self.classes["widened or clamped"] += 1
            if feline.i_probes > 1 and expect["probes"] == 1:
                self.classes["single probe at the 1x1 level"] += 1

    async def reset_in_flight(self, cycles):
        """Holds rst_n low for some clock edges from just after an edge, dropping every quad in flight."""
        dut = self.dut
        dut.rst_n.value = 0
        dut.qd_valid.value = 0
        dut.qd_data.value = self.rng.getrandbits(P["QD_W"])
        self.abandoned += len(self.expected)
        self.expected.clear()
        self.cube_queue.clear()
        self.pending_pop = False
        # a dropped quad may have popped its cube record already
        self.pops = self.checked
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            self.cycle += 1
            await ReadOnly()
            assert not int(dut.qa_valid.value), f"qa_valid in reset at cycle {self.cycle}"
            assert not int(dut.cube_pop.value), f"cube_pop in reset at cycle {self.cycle}"
            await Timer(1, unit="ps")
            self.drive_cube_head()
        dut.rst_n.value = 1

    async def run(self, quads, issue_rate=0.8, reset_after=None, reset_cycles=2):
        """Offer the quads with random gaps and check every output record in order. With reset_after, a reset
        starts that many cycles into the run, and the next quad is offered in the first cycle after it."""
        dut = self.dut
        quads = list(quads)
        limit = 4 * len(quads) + 100
        start = self.cycle
        while (quads or self.expected) and self.cycle - start < limit:
            await RisingEdge(dut.clk)
            self.cycle += 1
            await ReadOnly()
            if int(dut.qa_valid.value):
                assert self.expected, f"qa_valid at cycle {self.cycle} with no quad in flight"
                quad, issued = self.expected.pop(0)
                self.check(int(dut.qa_data.value), quad, self.cycle - issued)
            await Timer(1, unit="ps")
            if self.pending_pop:
                self.cube_queue.pop(0)
                self.pops += 1
            after_reset = reset_after is not None and self.cycle - start == reset_after
            if after_reset:
                await self.reset_in_flight(reset_cycles)
            if quads and (after_reset or self.rng.random() < issue_rate):
                quad = quads.pop(0)
                dut.qd_valid.value = 1
                dut.qd_data.value = quad.pack()
                self.cube_queue.append(quad.pack_cube())
                self.expected.append((quad, self.cycle))
            else:
                dut.qd_valid.value = 0
                dut.qd_data.value = self.rng.getrandbits(P["QD_W"])
            self.drive_cube_head()
            await ReadOnly()
            self.pending_pop = bool(int(dut.cube_pop.value))
            if self.pending_pop:
                assert self.cube_queue, f"cube_pop at cycle {self.cycle} with an empty cube queue"
        await Timer(1, unit="ps")
        assert not quads and not self.expected, f"cycle watchdog: {len(quads)} quads not issued, {len(self.expected)} not returned"

    pending_pop = False

    def report(self):
        for line in self.mismatches[:25]:
            self.dut._log.error(line)
        self.dut._log.info("%d quads checked, %d cube records popped, latencies %s, classes %s", self.checked, self.pops,
                           dict(sorted(self.latencies.items())), dict(sorted(self.classes.items(), key=str)))
        assert self.pops == self.checked, f"{self.pops} cube records popped for {self.checked} quads"
        assert not self.mismatches, f"{len(self.mismatches)} mismatches in {self.checked} quads"


PRESETS = (PRESET_HIGH_QUALITY, PRESET_HIGH_EFFICIENCY, PRESET_CUSTOM, PRESET_CUSTOM)


def random_params(rng):
    sets = []
    for _ in range(4):
        factors = [rng.choice((256, rng.randint(1, 1023), rng.randint(200, 400))) for _ in range(3)]
        sets.append((rng.getrandbits(1) << 31) | (factors[2] << 20) | (factors[1] << 10) | factors[0])
    return sets


# tests


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_single_quads(dut):
    """Single quads through an idle unit, each leaving with every field as the model gives it."""
    bench = Bench(dut, "aniso latency", PRESETS)
    await bench.start()
    rng = seeded("aniso latency quads")
    for index in range(8):
        await bench.run([random_quad(rng, index, mode="required")], issue_rate=1.0)
        for _ in range(12):
            await RisingEdge(dut.clk)
            bench.cycle += 1
    bench.report()
    assert bench.checked == 8


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def test_random_setup_presets(dut):
    """Random 2D, array and cube quads under the reset parameter sets, back to back and with gaps."""
    bench = Bench(dut, "aniso random presets", PRESETS)
    await bench.start()
    rng = seeded("aniso random preset quads")
    quads = [random_quad(rng, index % 256) for index in range(3000)]
    for quad in quads:
        if rng.random() < 0.03:
            make_error_quad(rng, quad)
    await bench.run(quads, issue_rate=0.9)
    bench.report()
    assert bench.checked == 3000


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def test_error_quads(dut):
    """Error quads with random descriptor copies and lanes among good quads, back to back: one record each, in order,
    with its slot and the error flag, and every field of the good quads around them as the model gives it."""
    bench = Bench(dut, "aniso error quads", PRESETS)
    await bench.start()
    rng = seeded("aniso error quad stream")
    quads = [random_quad(rng, index % 256) for index in range(1500)]
    for quad in quads:
        if rng.random() < 0.3:
            make_error_quad(rng, quad)
    # runs of error quads back to back
    for start in range(100, 1500, 250):
        for quad in quads[start:start + rng.randint(2, 12)]:
            make_error_quad(rng, quad)
    await bench.run(quads, issue_rate=1.0)
    bench.report()
    assert bench.checked == len(quads)
    assert 400 < bench.classes["error quad"] < 700, f"{bench.classes['error quad']} error quads"


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def test_random_setup_parameter_sets(dut):
    """Random quads under random parameter sets of both rules, including factors far from 1.0."""
    for name in ("aniso random sets first", "aniso random sets second"):
        rng = seeded(name)
        bench = Bench(dut, name, random_params(rng))
        if name.endswith("first"):
            await bench.start()
        else:
            dut.reg_param.value = pack_lanes(bench.params)
            await RisingEdge(dut.clk)
        quads = [random_quad(rng, index % 256) for index in range(1500)]
        await bench.run(quads, issue_rate=1.0)
        bench.report()
        assert bench.checked == 1500


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def test_edge_derivatives(dut):
    """Zero, infinite, NaN, subnormal and extreme derivatives, one class per quad, in 2D, array and cube quads."""
    bench = Bench(dut, "aniso edge derivatives", PRESETS)
    await bench.start()
    rng = seeded("aniso edge derivative quads")
    quads = []
    for mode in ("zero", "infinite", "special", "subnormal", "wide", "extreme", "axis", "required"):
        for _ in range(120):
            quads.append(random_quad(rng, len(quads) % 256, mode=mode))
    await bench.run(quads, issue_rate=1.0)
    bench.report()
    assert bench.checked == len(quads)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def test_probe_count_ties(dut):
    """Ratios on the ties of the ceiling rule (k * bf * af = 128 Z) and of round to nearest."""
    # the presets have no tie (k * bf * af is never a multiple of 128 for k up to 17), so the sets are custom
    params = [(1 << 31) | (320 << 20) | (320 << 10) | 256, (1 << 31) | (256 << 20) | (256 << 10) | 256,
              (1 << 31) | (256 << 20) | (384 << 10) | 300, (1 << 31) | (288 << 20) | (320 << 10) | 200]
    bench = Bench(dut, "aniso ceiling ties", params)
    await bench.start()
    rng = seeded("aniso ceiling tie quads")
    quads = tie_quads(rng, params, 100, 0)
    assert len(quads) >= 300, f"only {len(quads)} tie quads found"
    await bench.run(quads, issue_rate=1.0)
    bench.report()
    nearest = [PRESET_CUSTOM] * 4
    bench = Bench(dut, "aniso nearest ties", nearest)
    dut.reg_param.value = pack_lanes(nearest)
    await RisingEdge(dut.clk)
    quads = tie_quads(rng, nearest[:1], 150, 0)
    assert quads, "no tie of the nearest rule found"
    await bench.run(quads, issue_rate=1.0)
    bench.report()


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def test_single_probe_level(dut):
    """Explicit LODs at, just below and just above the 1x1 level, where the count falls to one probe."""
    bench = Bench(dut, "aniso 1x1 level", PRESETS)
    await bench.start()
    rng = seeded("aniso 1x1 level quads")
    quads = lod_edge_quads(rng, 400, 0)
    await bench.run(quads, issue_rate=1.0)
    bench.report()


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def test_reset_under_traffic(dut):
    """Resets with quads in flight and the delay RAM pointer at several rows, before and after it wraps, each followed
    by a quad in the first cycle after the reset: the quads in flight are dropped, and every later quad leaves with its
    own fields and none of a dropped quad."""
    bench = Bench(dut, "aniso reset under traffic", PRESETS)
    await bench.start()
    rng = seeded("aniso reset under traffic quads")
    total = 0
    # (quads, issue rate, cycles into the run at which reset starts, reset cycles)
    for count, rate, reset_after, reset_cycles in ((60, 1.0, 5, 2), (60, 1.0, 40, 1), (80, 1.0, 33, 3), (20, 1.0, 9, 2),
                                                   (50, 1.0, 1, 1), (90, 0.7, 47, 2), (70, 1.0, 31, 1)):
        quads = [random_quad(rng, (total + index) % 256) for index in range(count)]
        for quad in quads:
            if rng.random() < 0.05:
                make_error_quad(rng, quad)
        total += count
        await bench.run(quads, issue_rate=rate, reset_after=reset_after, reset_cycles=reset_cycles)
    bench.report()
    assert bench.abandoned >= 30, f"only {bench.abandoned} quads were in flight at a reset"
    assert bench.checked + bench.abandoned == total, f"{bench.checked} checked and {bench.abandoned} dropped of {total}"


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def test_cube_faces(dut):
    """Cube quads on every face, with records from directions and raw face operands and every derivative class."""
    bench = Bench(dut, "aniso cube faces", PRESETS)
    await bench.start()
    rng = seeded("aniso cube quads")
    quads = []
    for index in range(1200):
        texture = random_texture(rng, TYPE_CUBE)
        sampler = random_sampler(rng, rng.choice((FILTER_ANISOTROPIC, FILTER_ANISOTROPIC, FILTER_POINT, 1, 2)))
        quads.append(random_quad(rng, index % 256, texture, sampler))
    await bench.run(quads, issue_rate=0.85)
    bench.report()
    assert bench.classes["cube"] == 4 * len(quads)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def test_directed_setup_cases(dut):
    """Directed setup cases: the 8.62-texel x vector, the x vectors (64, 10) and (94.06, 94.06), thin parallelograms
    whose diagonal nearly cancels, alignment gaps 11, 12, 23 and 24, saturated and infinite parts and saturated
    diagonal operands, a zero part in each position of sums and differences and parts near 2^-126, each in 2D and
    cube quads under the presets and trilinear filtering."""
    bench = Bench(dut, "aniso directed setup", PRESETS)
    await bench.start()
    rng = seeded("aniso directed setup quads")
    quads = directed_quads(rng)
    await bench.run(quads, issue_rate=1.0)
    for quad in quads:
        if quad.name.startswith("thin") and quad.texture.kind == TYPE_2D and quad.sampler.filter == FILTER_ANISOTROPIC \
                and quad.sampler.parameter_set == 0:
            lane = feline_setup(*(quad.vectors[name][0] for name in ("dudx", "dvdx", "dudy", "dvdy")),
                                quad.texture.width, quad.texture.height, 16, PRESETS[0])
            x = (f32_value(quad.vectors["dudx"][0]) * 256, f32_value(quad.vectors["dvdx"][0]) * 256)
            y = (f32_value(quad.vectors["dudy"][0]) * 256, f32_value(quad.vectors["dvdy"][0]) * 256)
            true_minor = min(math.hypot(*x), math.hypot(*y), math.hypot(x[0] + y[0], x[1] + y[1]),
                             math.hypot(x[0] - y[0], x[1] - y[1]))
            minor = math.ldexp(lane.minor[1], lane.minor[0] - 8)
            dut._log.info("%s: model minor radius %.5f texels, true minor %.5f, %+.3f%%", quad.name, minor, true_minor,
                          100 * (minor / true_minor - 1))
    bench.report()
    assert bench.checked == len(quads)
