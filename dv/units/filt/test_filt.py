import random
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from model.fp import f16_round_fraction
from model.texel_values import round_single
from units.include_params import P, field

LANES = 4
TEXELS = 8
LANE_TEXELS = LANES * TEXELS
TEXEL_BITS = 64
WEIGHT_BITS = 33
FORMAT_RGBA16F = 5
FORMAT_R32F = 6
SINGLE_NAN = 0x7FC00000
HALF_NAN = 0x7E00


# reference, written from the Filter rules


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


def expected_lane(fmt, cycles, lane):
    if fmt == FORMAT_R32F:
        channels = [(0, 32)]
    else:
        channels = [(16 * c, 16) for c in range(4)]
    result = 0
    for shift, width in channels:
        total = Fraction(0)
        nan = pinf = ninf = False
        for texels, weights in cycles:
            for k in range(TEXELS):
                weight = weights[lane * TEXELS + k]
                bits = (texels[lane * TEXELS + k] >> shift) & ((1 << width) - 1)
                if weight == 0:
                    continue
                if width == 32:
                    special = (bits >> 23) & 0xFF == 0xFF
                    mantissa = bits & 0x7FFFFF
                    negative = bits >> 31
                else:
                    special = (bits >> 10) & 0x1F == 0x1F
                    mantissa = bits & 0x3FF
                    negative = bits >> 15
                if special:
                    nan |= mantissa != 0
                    pinf |= mantissa == 0 and not negative
                    ninf |= mantissa == 0 and bool(negative)
                    continue
                total += weight * (single_fraction(bits) if width == 32 else half_fraction(bits))
        if nan or (pinf and ninf):
            value = SINGLE_NAN if width == 32 else HALF_NAN
        elif pinf:
            value = 0x7F800000 if width == 32 else 0x7C00
        elif ninf:
            value = 0xFF800000 if width == 32 else 0xFC00
        elif width == 32:
            value = round_single(total / 2**32)
        else:
            value = f16_round_fraction(total / 2**32)
        result |= value << shift
    return result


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


def random_quad(rng, slot):
    fmt = FORMAT_R32F if rng.random() < 0.75 else FORMAT_RGBA16F
    probes = rng.choice([1, 1, 2, 3, 4, 8])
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
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.fi_valid.value = 0
    dut.fi_data.value = 0
    dut.rst_n.value = 0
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
    """R32F and RGBA16F quads of one to eight probe cycles against the exact sum."""
    rng = random.Random("exact accumulation")
    await run(dut, [random_quad(rng, slot & 0xFF) for slot in range(300)], "exact accumulation drive")


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_short_negative_sums(dut):
    """Negative R32F sums with few significant bits, where the owed one reaches the mantissa."""
    rng = random.Random("short negative sums")
    await run(dut, [power_of_two_quad(rng, slot & 0xFF) for slot in range(200)], "short negative drive")
