import random
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from model.fp import f16_round_fraction
from model.texel_values import filter_single
from units.include_params import P, field
from units.reset_start import start_in_reset

LANES = 4
TEXELS = 8
LANE_TEXELS = LANES * TEXELS
TEXEL_BITS = 64
WEIGHT_BITS = 33
FORMAT_RGBA16F = 5
FORMAT_R32F = 6
SINGLE_NAN = 0x7FC00000
HALF_NAN = 0x7E00


# expected values: fp16 written from the Filter rules, R32F from the model


def half_fraction(bits):
    exponent, mantissa = (bits >> 10) & 0x1F, bits & 0x3FF
    value = Fraction(mantissa if exponent == 0 else (mantissa | 0x400) << (exponent - 1), 2**24)
    return -value if bits >> 15 else value


def expected_half(cycles, lane, shift):
    total = Fraction(0)
    nan = pinf = ninf = False
    for texels, weights in cycles:
        for k in range(TEXELS):
            weight = weights[lane * TEXELS + k]
            bits = (texels[lane * TEXELS + k] >> shift) & 0xFFFF
            if weight == 0:
                continue
            if (bits >> 10) & 0x1F == 0x1F:
                nan |= bits & 0x3FF != 0
                pinf |= bits & 0x3FF == 0 and not bits >> 15
                ninf |= bits & 0x3FF == 0 and bool(bits >> 15)
                continue
            total += weight * half_fraction(bits)
    if nan or (pinf and ninf):
        return HALF_NAN
    if pinf:
        return 0x7C00
    if ninf:
        return 0xFC00
    return f16_round_fraction(total / 2**32)


def expected_single(cycles, lane):
    """The model's extended-float accumulation of one R32F lane."""
    return filter_single([[(weights[lane * TEXELS + k], texels[lane * TEXELS + k] & 0xFFFFFFFF)
                           for k in range(TEXELS)] for texels, weights in cycles])


def expected_lane(fmt, cycles, lane):
    if fmt == FORMAT_R32F:
        return expected_single(cycles, lane)
    return sum(expected_half(cycles, lane, 16 * channel) << (16 * channel) for channel in range(4))


# stimulus

SPECIAL_SINGLES = [0x00000000, 0x80000000, 0x3F800000, 0x7F800000, 0xFF800000, 0x7FC00001, 0x00000005,
                   0x80700000, 0x7F7FFFFF, 0xFF7FFFFF, 0x00800000, 0x80800000, 0x00FFFFFF]


def random_single(rng, base_exponent):
    pick = rng.random()
    if pick < 0.08:
        return rng.choice(SPECIAL_SINGLES)
    exponent = min(254, max(1, base_exponent + rng.randint(-30, 3)))
    if pick < 0.12:
        exponent = rng.randint(1, 254)
    return (rng.getrandbits(1) << 31) | (exponent << 23) | rng.getrandbits(23)


def partition(rng, total, parts):
    """Random non-negative integers summing to total, many of them zero."""
    cuts = sorted(rng.randint(0, total) for _ in range(parts - 1))
    values = [b - a for a, b in zip([0] + cuts, cuts + [total])]
    for index in range(parts):
        if rng.random() < 0.2:
            values[index] = 0
    return values


def exact_partition(rng, total, parts):
    """As partition, with what the zeroed parts held moved to one other part, so the sum is exact."""
    values = partition(rng, total, parts)
    values[rng.randrange(parts)] += total - sum(values)
    return values


def random_quad(rng, slot):
    fmt = FORMAT_R32F if rng.random() < 0.75 else FORMAT_RGBA16F
    probes = rng.choice([1, 1, 2, 3, 4, 8, 16])
    base_exponent = rng.choice([1, 2, 20, 100, 127, 200, 254])
    lane_weights = [partition(rng, 2**32, probes * TEXELS) for _ in range(LANES)]
    cycles = []
    for probe in range(probes):
        texels, weights = [], []
        for t in range(LANE_TEXELS):
            lane, k = divmod(t, TEXELS)
            weights.append(lane_weights[lane][probe * TEXELS + k])
            if fmt == FORMAT_R32F:
                value = random_single(rng, base_exponent)
                if rng.random() < 0.3 and t > 0:
                    # the negation of an earlier texel, for cancellation
                    value = texels[t - 1] ^ 0x80000000
                texels.append(value)
            else:
                halves = [rng.getrandbits(16) for _ in range(4)]
                halves = [h & 0xFBFF if rng.random() < 0.9 else h for h in halves]
                texels.append(sum(h << (16 * i) for i, h in enumerate(halves)))
        cycles.append((texels, weights))
    return {"slot": slot, "fmt": fmt, "cycles": cycles}


def pack(quad, index):
    texels, weights = quad["cycles"][index]
    data = quad["slot"] << P["FI_SLOT_LSB"]
    data |= int(index == len(quad["cycles"]) - 1) << P["FI_QLAST_BIT"]
    data |= 0xF << P["FI_LMASK_LSB"]
    data |= quad["fmt"] << P["FI_FMT_LSB"]
    for t in range(LANE_TEXELS):
        data |= texels[t] << (P["FI_TEXEL_LSB"] + TEXEL_BITS * t)
        data |= weights[t] << (P["FI_WEIGHT_LSB"] + WEIGHT_BITS * t)
    return data


def power_of_two_quad(rng, slot):
    """R32F quads whose lane sums have few significant bits, most of them negative."""
    probes = rng.choice([1, 2])
    first = [2**32 if probes == 1 else 2 ** rng.randint(20, 31) for _ in range(LANES)]
    cycles = []
    for probe in range(probes):
        texels, weights = [], []
        for t in range(LANE_TEXELS):
            lane, k = divmod(t, TEXELS)
            if probe == 0 and k == 0:
                weights.append(first[lane])
            elif probe == 1 and k == 1:
                weights.append(2**32 - first[lane])
            else:
                weights.append(0)
            sign = 1 if rng.random() < 0.8 else 0
            mantissa = rng.choice([0, 1 << 22, rng.getrandbits(23), (1 << 23) - 1])
            texels.append((sign << 31) | (rng.randint(1, 254) << 23) | mantissa)
        cycles.append((texels, weights))
    return {"slot": slot, "fmt": FORMAT_R32F, "cycles": cycles}


async def run(dut, quads, seed_name):
    rng = random.Random(seed_name)
    dut.fi_valid.value = 0
    dut.fi_data.value = 0
    await start_in_reset(dut.rst_n)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)

    beats = [(quad, index) for quad in quads for index in range(len(quad["cycles"]))]
    sent = []
    checked = 0
    mismatches = []
    cycles = 0
    while (beats or checked < len(quads)) and cycles < 20000:
        if beats and rng.random() < 0.85:
            quad, index = beats.pop(0)
            dut.fi_valid.value = 1
            dut.fi_data.value = pack(quad, index)
            if index == len(quad["cycles"]) - 1:
                sent.append(quad)
        else:
            dut.fi_valid.value = 0
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycles += 1
        if int(dut.rs_valid.value):
            assert sent, "response without a quad"
            quad = sent.pop(0)
            data = int(dut.rs_data.value)
            assert field(data, P["RS_SLOT_LSB"], 8) == quad["slot"]
            assert field(data, P["RS_ERR_BIT"], 1) == 0
            for lane in range(LANES):
                seen = field(data, P["RS_DATA_LSB"] + 64 * lane, 64)
                expected = expected_lane(quad["fmt"], quad["cycles"], lane)
                if seen != expected:
                    mismatches.append(
                        f"quad {checked} fmt {quad['fmt']} lane {lane} probes {len(quad['cycles'])}: "
                        f"expected {expected:016x}, seen {seen:016x}"
                    )
            checked += 1
        await Timer(1, unit="ps")
    for line in mismatches[:20]:
        dut._log.error(line)
    assert not mismatches, f"{len(mismatches)} lane mismatches"
    assert checked == len(quads), f"checked {checked} of {len(quads)}"
    dut._log.info("%d quads checked, every lane matched", checked)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_exact_accumulation(dut):
    """R32F and RGBA16F quads of one to sixteen probe cycles against the reference."""
    rng = random.Random("exact accumulation")
    await run(dut, [random_quad(rng, slot & 0xFF) for slot in range(300)], "exact accumulation drive")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_short_negative_sums(dut):
    """Negative R32F sums with few significant bits, where the owed one reaches the mantissa."""
    rng = random.Random("short negative sums")
    await run(dut, [power_of_two_quad(rng, slot & 0xFF) for slot in range(200)], "short negative drive")


def single_quad(slot, lanes):
    """An R32F quad from per-lane lists of probe cycles, each a list of (weight, bits)."""
    probes = max(len(cycles) for cycles in lanes)
    quad_cycles = []
    for probe in range(probes):
        texels, weights = [0] * LANE_TEXELS, [0] * LANE_TEXELS
        for lane, cycles in enumerate(lanes):
            for k, (weight, bits) in enumerate(cycles[probe] if probe < len(cycles) else []):
                texels[lane * TEXELS + k] = bits
                weights[lane * TEXELS + k] = weight
        quad_cycles.append((texels, weights))
    return {"slot": slot, "fmt": FORMAT_R32F, "cycles": quad_cycles}


FLT_MAX = 0x7F7FFFFF
SMALLEST_NORMAL = 0x00800000
CONSTANTS = [0x7F800000, 0xFF800000, 0x7FC00000, 0xFFFFFFFF, 0x80000000, 0x00000000, 0x80000001, FLT_MAX,
             FLT_MAX | 0x80000000, SMALLEST_NORMAL, SMALLEST_NORMAL | 0x80000000, 0x3F800000, 0x40A00000, 0xC2F6E979]


def constant_result(bits):
    """What the specification returns for a constant texture of these bits."""
    if (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF:
        return SINGLE_NAN
    if (bits >> 23) & 0xFF == 0:
        return bits & 0x80000000
    return bits


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_constant_textures(dut):
    """Constant R32F lanes (infinities, NaN, signed zeros, extremes) at 1 and 16 probe cycles."""
    rng = random.Random("constant textures")
    quads = []
    for slot, bits in enumerate(CONSTANTS * 4):
        lanes = []
        for lane in range(LANES):
            probes = 1 if lane < 2 else 16
            weights = exact_partition(rng, 2**32, probes * TEXELS)
            lanes.append([[(weights[p * TEXELS + k], bits) for k in range(TEXELS)] for p in range(probes)])
        quads.append(single_quad(slot, lanes))
    for quad in quads:
        for lane in range(LANES):
            bits = quad["cycles"][0][0][lane * TEXELS]
            assert expected_lane(FORMAT_R32F, quad["cycles"], lane) == constant_result(bits)
    await run(dut, quads, "constant drive")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_zero_weight_extremes(dut):
    """Texels of extreme value with zero weight beside weighted ones take no part."""
    rng = random.Random("zero weight extremes")
    extremes = [FLT_MAX, FLT_MAX | 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x80000000, 0x7F000000]
    quads = []
    for slot in range(120):
        lanes = []
        for lane in range(LANES):
            value = rng.choice([0x40A00000, 0xC0A00000, SMALLEST_NORMAL, 0x3F800000,
                                (rng.getrandbits(1) << 31) | (rng.randint(1, 254) << 23) | rng.getrandbits(23)])
            shape = rng.choice(["centre", "level", "second probe"])
            if shape == "centre":
                # a texel centre, weights 1, 0, 0, 0 in both levels
                cycle = [(2**32 if k == 0 else 0, value if k == 0 else rng.choice(extremes)) for k in range(TEXELS)]
                lanes.append([cycle])
            elif shape == "level":
                # a whole LOD, the second level with zero weight
                weights = [rng.randint(1, 2**30) for _ in range(3)]
                weights.append(2**32 - sum(weights))
                cycle = [(weights[k], value) if k < 4 else (0, rng.choice(extremes)) for k in range(TEXELS)]
                lanes.append([cycle])
            else:
                # a later probe cycle of zero weight beside one of weight one
                first = [(2**32 if k == 0 else 0, value if k == 0 else rng.choice(extremes)) for k in range(TEXELS)]
                second = [(0, rng.choice(extremes)) for _ in range(TEXELS)]
                lanes.append([first, second] if rng.random() < 0.5 else [second, first])
        quads.append(single_quad(slot, lanes))
    for quad in quads:
        for lane in range(LANES):
            expected = expected_lane(FORMAT_R32F, quad["cycles"], lane)
            live = [quad["cycles"][p][0][lane * TEXELS + k] for p in range(len(quad["cycles"])) for k in range(TEXELS)
                    if quad["cycles"][p][1][lane * TEXELS + k]]
            assert len(set(live)) == 1 and expected == live[0], "reference: zero-weight texels took part"
    await run(dut, quads, "zero weight drive")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_growing_exponent(dut):
    """Later probe cycles of larger exponent, so that earlier sums are shifted and set the sticky bit."""
    rng = random.Random("growing exponent")
    quads = []
    for slot in range(200):
        lanes = []
        for lane in range(LANES):
            probes = rng.choice([2, 3, 8, 16])
            weights = partition(rng, 2**32, probes * TEXELS)
            base = rng.randint(1, 200)
            step = rng.choice([0, 1, 2, 5, 20, 40, 70])
            cycles = []
            for probe in range(probes):
                cycle = []
                for k in range(TEXELS):
                    exponent = min(254, max(1, base + probe * step + rng.randint(-2, 0)))
                    sign = rng.getrandbits(1) if rng.random() < 0.5 else int(probe % 2 == 0)
                    cycle.append((weights[probe * TEXELS + k], (sign << 31) | (exponent << 23) | rng.getrandbits(23)))
                cycles.append(cycle)
            if rng.random() < 0.3:
                cycles.reverse()
            lanes.append(cycles)
        quads.append(single_quad(slot & 0xFF, lanes))
    await run(dut, quads, "growing exponent drive")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_cancellation_residue(dut):
    """Exact cancellation with a small remainder far below the window, of either sign."""
    rng = random.Random("cancellation residue")
    quads = []
    for slot in range(200):
        lanes = []
        for lane in range(LANES):
            big = (rng.randint(100, 254) << 23) | rng.getrandbits(23)
            small = (rng.getrandbits(1) << 31) | (rng.randint(1, 120) << 23) | rng.getrandbits(23)
            half = rng.randint(1, 2**30)
            rest = 2**32 - 2 * half
            cycle = [(half, big), (half, big | 0x80000000), (rest, small)] + [(0, 0)] * (TEXELS - 3)
            if rng.random() < 0.5:
                lanes.append([cycle])
            else:
                lanes.append([cycle[2:], cycle[:2]])
        quads.append(single_quad(slot & 0xFF, lanes))
    await run(dut, quads, "cancellation drive")
