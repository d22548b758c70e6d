import math
import random
from fractions import Fraction

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from model.formats import (
    FORMAT_BC1,
    FORMAT_BC3,
    FORMAT_BC4,
    FORMAT_BC5,
    FORMAT_R32F,
    FORMAT_RG16,
    FORMAT_RGB10A2,
    FORMAT_RGBA8_SNORM,
    FORMAT_RGBA8_SRGB,
    FORMAT_RGBA8_UNORM,
    FORMAT_RGBA16F,
    decode_texel,
)
from model.fp import f16_round_fraction
from tests.lengths import by_length
from units.include_params import P, field
from units.reset_start import start_in_reset

LANES = 4
TEXELS = 8
LANE_TEXELS = LANES * TEXELS
ELEMENT_BITS = 128
TEXEL_BITS = 64
WEIGHT_BITS = 33
HALF_ONE = 0x3C00
HALF_MINUS_ONE = 0xBC00
HALF_NAN = 0x7E00
SINGLE_ONE = 0x3F800000


# reference, written from the Decode, Border colour, Depth compare and Weights rules


def unorm8_half(code):
    return f16_round_fraction(Fraction(code, 255))


def expand(color):
    r5, g6, b5 = color >> 11, (color >> 5) & 0x3F, color & 0x1F
    return ((r5 << 3) | (r5 >> 2), (g6 << 2) | (g6 >> 4), (b5 << 3) | (b5 >> 2))


def color_block(block, index, four_only):
    c0, c1 = block & 0xFFFF, (block >> 16) & 0xFFFF
    select = (block >> (32 + 2 * index)) & 3
    e0, e1 = expand(c0), expand(c1)
    four = four_only or c0 > c1
    if select == 0:
        return e0 + (255,)
    if select == 1:
        return e1 + (255,)
    if four:
        if select == 2:
            return tuple((2 * a + b + 1) // 3 for a, b in zip(e0, e1)) + (255,)
        return tuple((a + 2 * b + 1) // 3 for a, b in zip(e0, e1)) + (255,)
    if select == 2:
        return tuple((a + b + 1) // 2 for a, b in zip(e0, e1)) + (255,)
    return (0, 0, 0, 0)


def channel_block(block, index):
    a0, a1 = block & 0xFF, (block >> 8) & 0xFF
    select = (block >> (16 + 3 * index)) & 7
    if select == 0:
        return a0
    if select == 1:
        return a1
    if a0 > a1:
        return ((8 - select) * a0 + (select - 1) * a1 + 3) // 7
    if select <= 5:
        return ((6 - select) * a0 + (select - 1) * a1 + 2) // 5
    return 0 if select == 6 else 255


def daz32(bits):
    return bits & 0x80000000 if (bits >> 23) & 0xFF == 0 else bits


def pack_halves(channels):
    return sum(value << (16 * i) for i, value in enumerate(channels))


def decode(fmt, element, index):
    low, high = element & ((1 << 64) - 1), element >> 64
    if fmt == FORMAT_R32F:
        return daz32(element & 0xFFFFFFFF)
    if fmt == FORMAT_BC1:
        codes = color_block(low, index, False)
        return pack_halves([unorm8_half(c) for c in codes])
    if fmt == FORMAT_BC3:
        codes = color_block(high, index, True)[:3] + (channel_block(low, index),)
        return pack_halves([unorm8_half(c) for c in codes])
    if fmt == FORMAT_BC4:
        return pack_halves([unorm8_half(channel_block(low, index)), 0, 0, HALF_ONE])
    if fmt == FORMAT_BC5:
        red = unorm8_half(channel_block(low, index))
        green = unorm8_half(channel_block(high, index))
        return pack_halves([red, green, 0, HALF_ONE])
    return pack_halves(decode_texel(fmt, element.to_bytes(16, "little")))


def single_fraction(bits):
    exponent, mantissa = (bits >> 23) & 0xFF, bits & 0x7FFFFF
    if exponent == 0:
        return Fraction(0)
    value = Fraction((mantissa | (1 << 23)) * 2 ** max(exponent - 150, 0), 2 ** max(150 - exponent, 0))
    return -value if bits >> 31 else value


def half_fraction(bits):
    exponent, mantissa = (bits >> 10) & 0x1F, bits & 0x3FF
    value = Fraction(mantissa if exponent == 0 else (mantissa | 0x400) << (exponent - 1), 2**24)
    return -value if bits >> 15 else value


def single_to_half(bits):
    exponent, mantissa = (bits >> 23) & 0xFF, bits & 0x7FFFFF
    sign = (bits >> 16) & 0x8000
    if exponent == 0xFF:
        return HALF_NAN if mantissa else sign | 0x7C00
    if exponent == 0:
        return sign
    half = f16_round_fraction(abs(single_fraction(bits)))
    return sign | half


def border(fmt, color):
    if fmt == FORMAT_R32F:
        return daz32(color[0])
    halves = [single_to_half(c) for c in color]
    out = []
    for half in halves:
        nan = (half & 0x7FFF) > 0x7C00
        negative = bool(half >> 15)
        above = (half & 0x7FFF) > HALF_ONE
        if fmt == FORMAT_RGBA16F:
            out.append(half)
        elif fmt == FORMAT_RGBA8_SNORM:
            out.append(0 if nan else (HALF_MINUS_ONE if negative else HALF_ONE) if above else half)
        else:
            out.append(0 if nan or negative else HALF_ONE if above else half)
    if fmt in (FORMAT_RG16, FORMAT_BC5):
        out[2], out[3] = 0, HALF_ONE
    if fmt == FORMAT_BC4:
        out[1], out[2], out[3] = 0, 0, HALF_ONE
    return pack_halves(out)


def passes(function, reference, value, single):
    ref_nan = (reference >> 23) & 0xFF == 0xFF and reference & 0x7FFFFF
    if single:
        value_nan = (value >> 23) & 0xFF == 0xFF and value & 0x7FFFFF
    else:
        value_nan = (value & 0x7FFF) > 0x7C00
    if function == 0:
        return False
    if function == 7:
        return True
    if ref_nan or value_nan:
        return function == 5

    def ordered(bits, wide):
        exponent_all = (bits >> 23) & 0xFF == 0xFF if wide else (bits & 0x7C00) == 0x7C00
        if exponent_all:
            negative = bits >> (31 if wide else 15)
            return (-1 if negative else 1, 0)
        return (0, single_fraction(bits) if wide else half_fraction(bits))

    r, d = ordered(reference, True), ordered(value, single)
    return {1: r < d, 2: r == d, 3: r <= d, 4: r > d, 5: r != d, 6: r >= d}[function]


def gauss(fraction):
    return math.floor(256 / (1 + math.exp(-2 * (1 - fraction / 128))) + 0.5)


def expected_output(stim):
    texels, weights = [], []
    for t in range(LANE_TEXELS):
        lane, k = divmod(t, TEXELS)
        level = k >> 2
        used = (stim["tvalid"][t] or stim["bflag"][t]) and stim["lmask"][lane]
        fx, fy = stim["fx"][lane * 2 + level], stim["fy"][lane * 2 + level]
        if stim["gaussian"]:
            near_x, near_y = gauss(fx), gauss(fy)
        else:
            near_x, near_y = 256 - fx, 256 - fy
        wx = near_x if k & 1 == 0 else 256 - near_x
        wy = near_y if k & 2 == 0 else 256 - near_y
        lfrac = stim["lfrac"][lane]
        wl = lfrac if level else 256 - lfrac
        weight = wx * wy * wl * stim["pw"][lane] if used else 0
        value = 0
        if used:
            if stim["bflag"][t]:
                value = border(stim["fmt"], stim["bcol"])
            else:
                value = decode(stim["fmt"], stim["element"][t], stim["sub"][t])
            if stim["cmpen"]:
                single = stim["fmt"] == FORMAT_R32F
                compared = value & 0xFFFFFFFF if single else value & 0xFFFF
                ok = passes(stim["cmpf"], daz32(stim["ref"][lane]), compared, single)
                if single:
                    value = SINGLE_ONE if ok else 0
                else:
                    one = HALF_ONE if ok else 0
                    value = pack_halves([one, one, one, HALF_ONE])
        texels.append(value)
        weights.append(weight)
    return texels, weights


# stimulus

SPECIAL_SINGLES = [
    0x00000000, 0x80000000, 0x3F800000, 0xBF800000, 0x7F800000, 0xFF800000, 0x7FC00000,
    0x7F800001, 0x00000001, 0x80400000, 0x3F000000, 0x40000000, 0xC0000000, 0x477FE000,
    0x47800000, 0x387FC000, 0x33800000, 0x3F7FFFFF, 0x3F800001, 0x3B808081, 0x3E808081,
]


def random_single(rng):
    pick = rng.random()
    if pick < 0.3:
        return rng.choice(SPECIAL_SINGLES)
    if pick < 0.6:
        # an exact fp16 value, widened
        half = rng.getrandbits(16)
        if (half & 0x7C00) == 0x7C00:
            half &= 0xFBFF
        value = half_fraction(half)
        if value == 0:
            return 0x80000000 if half >> 15 else 0
        sign = 0x80000000 if value < 0 else 0
        value = abs(value)
        exponent = value.numerator.bit_length() - value.denominator.bit_length()
        if Fraction(2) ** exponent > value:
            exponent -= 1
        mantissa = int(value / Fraction(2) ** exponent * 2**23) - 2**23
        return sign | ((exponent + 127) << 23) | mantissa
    if pick < 0.8:
        return (rng.getrandbits(1) << 31) | (rng.randint(100, 130) << 23) | rng.getrandbits(23)
    return rng.getrandbits(32)


def random_element(rng, fmt):
    element = rng.getrandbits(ELEMENT_BITS)
    if fmt in (FORMAT_BC1, FORMAT_BC3) and rng.random() < 0.5:
        # swap the endpoints to reach the other colour mode
        shift = 64 if fmt == FORMAT_BC3 else 0
        c0, c1 = (element >> shift) & 0xFFFF, (element >> (shift + 16)) & 0xFFFF
        if rng.random() < 0.2:
            c1 = c0
        element &= ~(0xFFFFFFFF << shift)
        element |= (c1 | (c0 << 16)) << shift
    if fmt in (FORMAT_BC4, FORMAT_BC5) and rng.random() < 0.2:
        element = (element & ~0xFF00) | ((element & 0xFF) << 8)
    if fmt == FORMAT_R32F:
        element = (element & ~0xFFFFFFFF) | random_single(rng)
    return element


def random_stimulus(rng, fmt=None):
    fmt = rng.randint(0, 10) if fmt is None else fmt
    gaussian = rng.random() < 0.5
    interesting_fraction = [0, 1, 127, 128, 129, 255]
    stim = {
        "fmt": fmt,
        "slot": rng.getrandbits(8),
        "err": 0,
        "qlast": rng.getrandbits(1),
        "lmask": [rng.random() < 0.9 for _ in range(LANES)],
        "fx": [rng.choice(interesting_fraction) if rng.random() < 0.3 else rng.getrandbits(8) for _ in range(8)],
        "fy": [rng.choice(interesting_fraction) if rng.random() < 0.3 else rng.getrandbits(8) for _ in range(8)],
        "lfrac": [rng.choice([0, rng.getrandbits(8)]) for _ in range(LANES)],
        "pw": [rng.choice([256, rng.randint(0, 256)]) for _ in range(LANES)],
        "gaussian": gaussian,
        "sub": [rng.getrandbits(4) for _ in range(LANE_TEXELS)],
        "tvalid": [rng.random() < 0.85 for _ in range(LANE_TEXELS)],
        "bflag": [rng.random() < 0.2 for _ in range(LANE_TEXELS)],
        "element": [random_element(rng, fmt) for _ in range(LANE_TEXELS)],
        "cmpen": rng.random() < 0.4,
        "cmpf": rng.getrandbits(3),
        "ref": [random_single(rng) for _ in range(LANES)],
        "bcol": [random_single(rng) for _ in range(4)],
    }
    # every texel with a weight is read or bordered, others may be either
    for t in range(LANE_TEXELS):
        lane, k = divmod(t, TEXELS)
        level = k >> 2
        weighted = (
            stim["lmask"][lane]
            and stim["pw"][lane] != 0
            and (k & 1 == 0 or stim["fx"][lane * 2 + level] != 0 or gaussian)
            and (k & 2 == 0 or stim["fy"][lane * 2 + level] != 0 or gaussian)
            and (level == 0 or stim["lfrac"][lane] != 0)
        )
        if weighted and not stim["bflag"][t]:
            stim["tvalid"][t] = True
    if stim["cmpen"] and rng.random() < 0.5:
        # references taken from the texels themselves reach the equal cases
        for lane in range(LANES):
            t = lane * TEXELS + rng.randrange(TEXELS)
            value = decode(fmt, stim["element"][t], stim["sub"][t])
            if fmt == FORMAT_R32F:
                stim["ref"][lane] = value & 0xFFFFFFFF
            else:
                half = np.array([value & 0xFFFF], dtype=np.uint16).view(np.float16)
                stim["ref"][lane] = int(half.astype(np.float32).view(np.uint32)[0])
    return stim


def read_stimulus(rng, fmt, elements, subs=None):
    """Every texel read and weighted, with no border texel and no depth compare."""
    stim = random_stimulus(rng, fmt)
    stim["lmask"] = [True] * LANES
    stim["element"] = list(elements)
    stim["sub"] = list(subs) if subs is not None else stim["sub"]
    stim["tvalid"] = [True] * LANE_TEXELS
    stim["bflag"] = [False] * LANE_TEXELS
    stim["cmpen"] = False
    return stim


def channel_codes(rng, code, bits, fields):
    """The code in the first field, and the code moved by a quarter of its range in each further one."""
    element = rng.getrandbits(ELEMENT_BITS)
    for index, (lsb, width) in enumerate(fields):
        value = (code + index * (1 << bits) // 4) % (1 << width) if width == bits else code % (1 << width)
        element &= ~(((1 << width) - 1) << lsb)
        element |= value << lsb
    return element


def pack(stim):
    sideband = 0
    for lane in range(LANES):
        sideband |= int(stim["lmask"][lane]) << (P["SB_LMASK_LSB"] + lane)
        sideband |= stim["lfrac"][lane] << (P["SB_LFRAC_LSB"] + 8 * lane)
        sideband |= stim["pw"][lane] << (P["SB_PW_LSB"] + 9 * lane)
        sideband |= stim["ref"][lane] << (P["SB_REF_LSB"] + 32 * lane)
    for index in range(8):
        sideband |= stim["fx"][index] << (P["SB_FX_LSB"] + 8 * index)
        sideband |= stim["fy"][index] << (P["SB_FY_LSB"] + 8 * index)
    data = 0
    for t in range(LANE_TEXELS):
        sideband |= stim["sub"][t] << (P["SB_SUB_LSB"] + P["SB_SUB_W"] * t)
        sideband |= int(stim["bflag"][t]) << (P["SB_BFLAG_LSB"] + t)
        data |= int(stim["tvalid"][t]) << (P["TX_TVALID_LSB"] + t)
        data |= stim["element"][t] << (P["TX_DATA_LSB"] + ELEMENT_BITS * t)
    sideband |= stim["fmt"] << P["SB_FMT_LSB"]
    sideband |= int(stim["cmpen"]) << P["SB_CMPEN_BIT"]
    sideband |= stim["cmpf"] << P["SB_CMPF_LSB"]
    for channel in range(4):
        sideband |= stim["bcol"][channel] << (P["SB_BCOL_LSB"] + 32 * channel)
    sideband |= int(stim["gaussian"]) << P["SB_PFILT_BIT"]
    data |= stim["slot"] << P["TX_SLOT_LSB"]
    data |= stim["err"] << P["TX_ERR_BIT"]
    data |= stim["qlast"] << P["TX_QLAST_BIT"]
    data |= sideband << P["TX_SB_LSB"]
    return data


async def run(dut, stimuli, seed_name):
    rng = random.Random(seed_name)
    dut.tx_valid.value = 0
    dut.tx_data.value = 0
    await start_in_reset(dut.rst_n)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)

    pending = []
    checked = 0
    mismatches = []
    queue = list(stimuli)
    cycles = 0
    while (queue or pending) and cycles < 20 * len(stimuli) + 20:
        if queue and rng.random() < 0.8:
            stim = queue.pop(0)
            dut.tx_valid.value = 1
            dut.tx_data.value = pack(stim)
            pending.append(stim)
        else:
            dut.tx_valid.value = 0
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycles += 1
        if int(dut.fi_valid.value):
            assert pending, "output without input"
            stim = pending.pop(0)
            data = int(dut.fi_data.value)
            texels, weights = expected_output(stim)
            assert field(data, P["FI_SLOT_LSB"], 8) == stim["slot"]
            assert field(data, P["FI_FMT_LSB"], 5) == stim["fmt"]
            for t in range(LANE_TEXELS):
                seen_texel = field(data, P["FI_TEXEL_LSB"] + TEXEL_BITS * t, TEXEL_BITS)
                seen_weight = field(data, P["FI_WEIGHT_LSB"] + WEIGHT_BITS * t, WEIGHT_BITS)
                if seen_texel != texels[t] or seen_weight != weights[t]:
                    mismatches.append(
                        f"fmt {stim['fmt']} texel {t} bflag {stim['bflag'][t]} cmpen {stim['cmpen']} "
                        f"cmpf {stim['cmpf']} ref {stim['ref'][t // TEXELS]:08x} "
                        f"element {stim['element'][t]:032x} sub {stim['sub'][t]} "
                        f"bcol {[hex(c) for c in stim['bcol']]} gaussian {stim['gaussian']}: "
                        f"expected {texels[t]:016x} weight {weights[t]}, seen {seen_texel:016x} weight {seen_weight}"
                    )
            checked += 1
        # leave the read-only phase before driving again
        await Timer(1, unit="ps")
    for line in mismatches[:20]:
        dut._log.error(line)
    assert not mismatches, f"{len(mismatches)} texel mismatches"
    assert checked == len(stimuli), f"checked {checked} of {len(stimuli)}"
    dut._log.info("%d probe cycles checked, every texel and weight matched", checked)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_block_formats(dut):
    """BC1, BC3, BC4 and BC5 texels, every selector, both colour and channel modes."""
    rng = random.Random("block formats")
    stimuli = [random_stimulus(rng, rng.choice([FORMAT_BC1, FORMAT_BC3, FORMAT_BC4, FORMAT_BC5])) for _ in range(300)]
    await run(dut, stimuli, "block formats drive")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_all_formats(dut):
    """Every format with border texels, depth compare and both probe filters."""
    rng = random.Random("all formats")
    stimuli = [random_stimulus(rng) for _ in range(400)]
    await run(dut, stimuli, "all formats drive")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_gaussian_table(dut):
    """Every fraction through the Gaussian table on both axes and levels."""
    rng = random.Random("gaussian table")
    stimuli = []
    for start in range(0, 256, 8):
        stim = random_stimulus(rng)
        stim["gaussian"] = True
        stim["fx"] = [(start + i) & 255 for i in range(8)]
        stim["fy"] = [(start + 7 - i) & 255 for i in range(8)]
        stim["tvalid"] = [True] * LANE_TEXELS
        stimuli.append(stim)
    await run(dut, stimuli, "gaussian table drive")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_normalized_codes(dut):
    """Every code of every normalized channel width in every channel: 8-bit unorm, snorm and sRGB alpha, 10:10:10:2 and 16-bit."""
    rng = random.Random("normalized codes")
    bytes_fields = [(0, 8), (8, 8), (16, 8), (24, 8)]
    layouts = [
        (FORMAT_RGBA8_UNORM, 8, bytes_fields),
        (FORMAT_RGBA8_SNORM, 8, bytes_fields),
        (FORMAT_RGBA8_SRGB, 8, bytes_fields),
        (FORMAT_RGB10A2, 10, [(0, 10), (10, 10), (20, 10), (30, 2)]),
        (FORMAT_RG16, 16, [(0, 16), (16, 16)]),
    ]
    stimuli = []
    for fmt, bits, fields in layouts:
        for start in range(0, 1 << bits, LANE_TEXELS):
            elements = [channel_codes(rng, start + t, bits, fields) for t in range(LANE_TEXELS)]
            stimuli.append(read_stimulus(rng, fmt, elements))
    await run(dut, stimuli, "normalized codes drive")


def channel_pair_kept(end0, end1):
    """Pairs with an end near a limit or two ends near each other, and every fifth other pair."""
    return min(end0, end1) < 2 or max(end0, end1) > 253 or abs(end0 - end1) < 2 or (7 * end0 + end1) % 5 == 0


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_block_channel_pairs(dut):
    """Endpoint pairs with every selector of the channel interpolation, in both BC5 channels. Every pair runs under
    CPT_TEST_LENGTH=long, and the pairs that channel_pair_kept names run otherwise."""
    rng = random.Random("block channel pairs")
    every_pair = by_length(False, True)
    cases = [(end0, end1, select) for end0 in range(256) for end1 in range(256) for select in range(8)
             if every_pair or channel_pair_kept(end0, end1)]

    def channel(case, index):
        end0, end1, select = case
        selectors = rng.getrandbits(48) & ~(7 << (3 * index)) | (select << (3 * index))
        return end0 | (end1 << 8) | (selectors << 16)

    stimuli = []
    per_stimulus = 2 * LANE_TEXELS
    cases += cases[:-len(cases) % per_stimulus]
    for start in range(0, len(cases), per_stimulus):
        subs = [rng.getrandbits(4) for _ in range(LANE_TEXELS)]
        elements = []
        for t in range(LANE_TEXELS):
            low = channel(cases[start + 2 * t], subs[t])
            high = channel(cases[start + 2 * t + 1], subs[t])
            elements.append(low | (high << 64))
        stimuli.append(read_stimulus(rng, FORMAT_BC5, elements, subs))
    await run(dut, stimuli, "block channel pairs drive")
