import random
from fractions import Fraction

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

FIRST_STAGE = 1
LAST_STAGE = 9
ONE = 0x3F800000
MIN_NORMAL = Fraction(1, 2**126)


# reference, written from the Centre rule of Cube maps


def single_value(bits):
    """Exact value of an fp32 word, with a subnormal read as zero."""
    exponent = (bits >> 23) & 0xFF
    if exponent == 0:
        return Fraction(0)
    value = Fraction((bits & 0x7FFFFF) | (1 << 23)) * Fraction(2) ** (exponent - 150)
    return -value if bits >> 31 else value


def single_bits(value):
    """Exact bits of a value that fp32 holds without rounding, or None."""
    if value == 0:
        return 0
    sign = 0x80000000 if value < 0 else 0
    magnitude = abs(value)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    mantissa = magnitude / Fraction(2) ** (exponent - 23)
    if mantissa.denominator != 1 or not -126 <= exponent <= 127:
        return None
    return sign | ((exponent + 127) << 23) | (int(mantissa) & 0x7FFFFF)


def round_single(value):
    """Non-negative exact value to fp32, round to nearest even, +0 below 2^-126."""
    if value < MIN_NORMAL:
        return 0
    exponent = value.numerator.bit_length() - value.denominator.bit_length()
    if Fraction(2) ** exponent > value:
        exponent -= 1
    scaled = value / Fraction(2) ** (exponent - 23)
    whole = scaled.numerator // scaled.denominator
    rest = scaled - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole & 1):
        whole += 1
    if whole == 1 << 24:
        whole >>= 1
        exponent += 1
    return ((exponent + 127) << 23) | (whole & 0x7FFFFF)


def expected_centre(coord, major):
    major_value = single_value(major)
    return round_single((single_value(coord) + major_value) / (2 * major_value))


# stimuli, each a (coord, major) pair with |coord| <= major


def random_major(rng, exponent=None):
    if exponent is None:
        exponent = rng.randint(1, 254)
    return (exponent << 23) | rng.getrandbits(23)


def random_coord(rng, major):
    major_exp = major >> 23
    pick = rng.random()
    if pick < 0.3:
        exponent = max(0, major_exp - rng.randint(0, 2))
    elif pick < 0.6:
        exponent = max(0, major_exp - rng.randint(0, 40))
    else:
        exponent = rng.randint(0, major_exp)
    coord = (exponent << 23) | rng.getrandbits(23)
    if coord > major:
        coord = major
    return coord | (rng.getrandbits(1) << 31)


def dyadic_coords(rng, major, count):
    """Coords that are A times a short dyadic ratio, so the quotient can be a tie."""
    coords = []
    while len(coords) < count:
        shift = rng.randint(1, 40)
        ratio = Fraction(rng.choice([1, 3, 5, 7, 2**shift - 1, 2**shift + 1]), 2**shift)
        if rng.random() < 0.5:
            ratio *= Fraction(1, 2 ** rng.randint(0, 30))
        if ratio > 1:
            continue
        value = single_value(major) * ratio * rng.choice([1, -1])
        bits = single_bits(value)
        if bits is not None and (bits >> 23) & 0xFF:
            coords.append(bits)
    return coords


def midpoint_coords(rng, major, count, tries=200):
    """Coords whose quotient is exactly halfway between two fp32 values."""
    coords = []
    for _ in range(tries):
        if len(coords) == count:
            break
        exponent = rng.randint(-26, -1)
        steps = 1 << 23
        half_step = Fraction(2) ** (exponent - 24)
        quotient = Fraction(2) ** exponent + (2 * rng.randrange(steps) + 1) * half_step
        bits = single_bits((2 * quotient - 1) * single_value(major))
        if bits is not None and (bits >> 23) & 0xFF and (bits & 0x7FFFFFFF) <= major:
            coords.append(bits)
    return coords


def edge_stimuli(rng):
    stimuli = [(0, ONE), (0x80000000, ONE), (ONE, ONE), (ONE | 0x80000000, ONE)]
    for exponent in [1, 2, 23, 24, 25, 26, 27, 100, 126, 127, 128, 200, 252, 253, 254]:
        for _ in range(3):
            major = random_major(rng, exponent)
            below = major - 1 if major & 0x7FFFFF else major
            stimuli += [(major, major), (major | 0x80000000, major), (0, major), (0x80000000, major)]
            stimuli += [(below, major), (below | 0x80000000, major)]
            # a subnormal coord reads as zero
            stimuli += [(rng.randint(1, 0x7FFFFF) | (rng.getrandbits(1) << 31), major)]
            # tiny coords, one exponent step at a time below the major magnitude
            for distance in range(1, 60):
                coord_exp = exponent - distance
                if coord_exp < 1:
                    break
                for mantissa in [major & 0x7FFFFF, 0, 0x7FFFFF, rng.getrandbits(23)]:
                    coord = (coord_exp << 23) | mantissa
                    stimuli += [(coord, major), (coord | 0x80000000, major)]
    return stimuli


def tie_stimuli(rng, count):
    stimuli = []
    while len(stimuli) < count:
        major = random_major(rng, rng.randint(45, 254))
        stimuli += [(coord, major) for coord in dyadic_coords(rng, major, 4)]
        # a major with few mantissa bits leaves room for midpoint quotients
        major &= ~((1 << rng.randint(12, 23)) - 1)
        stimuli += [(coord, major) for coord in midpoint_coords(rng, major, 4)]
    return stimuli


def random_stimuli(rng, count):
    stimuli = []
    for _ in range(count):
        major = random_major(rng)
        stimuli.append((random_coord(rng, major), major))
    return stimuli


async def run(dut, stimuli, seed_name, load_rate):
    """Stage loads follow a valid moving down the nine stages of cpt_aniso."""
    rng = random.Random(seed_name)
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    stages = [None] * (LAST_STAGE + 1)
    queue = list(stimuli)
    checked = 0
    mismatches = []
    cycles = 0
    while queue or any(stages):
        # the quad in stage 1 presents its operands, a free stage 1 presents noise
        if stages[FIRST_STAGE] is not None:
            coord, major = stages[FIRST_STAGE]
        else:
            coord, major = rng.getrandbits(32), rng.getrandbits(32)
        dut.coord.value = coord
        dut.major.value = major
        dut.stage_load.value = sum(1 << (stage - 2) for stage in range(2, LAST_STAGE + 1) if stages[stage - 1] is not None)
        await RisingEdge(dut.clk)
        await ReadOnly()
        cycles += 1
        stages = [None] + [queue.pop(0) if queue and rng.random() < load_rate else None] + stages[1:LAST_STAGE]
        if stages[LAST_STAGE] is not None:
            coord, major = stages[LAST_STAGE]
            expected = expected_centre(coord, major)
            seen = int(dut.centre.value)
            if seen != expected:
                mismatches.append(f"coord {coord:08x} major {major:08x}: expected {expected:08x}, seen {seen:08x}")
            checked += 1
        await Timer(1, unit="ps")
    for line in mismatches[:20]:
        dut._log.error(line)
    assert not mismatches, f"{len(mismatches)} of {checked} results differ"
    assert checked == len(stimuli), f"checked {checked} of {len(stimuli)}"
    dut._log.info("%d results in %d cycles, every one exact", checked, cycles)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_edges(dut):
    """|sc| = A, sc = -A, signed zeros, subnormal sc and tiny sc at every exponent distance.

    A quotient that is not zero is at least about 2^-26, so sc = -A, whose exact zero gives +0,
    is the only input that reaches the flush below 2^-126.
    """
    rng = random.Random("centre edges")
    await run(dut, edge_stimuli(rng), "centre edges drive", 1.0)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ties(dut):
    """sc a short dyadic multiple of A, so the quotient lands on or next to a rounding midpoint."""
    rng = random.Random("centre ties")
    stimuli = tie_stimuli(rng, 3000)
    ties = 0
    for coord, major in stimuli:
        exact = (single_value(coord) + single_value(major)) / (2 * single_value(major))
        if exact == 0:
            continue
        exponent = exact.numerator.bit_length() - exact.denominator.bit_length()
        if Fraction(2) ** exponent > exact:
            exponent -= 1
        if (exact / Fraction(2) ** (exponent - 24)).denominator == 1 and \
                (exact / Fraction(2) ** (exponent - 23)).denominator != 1:
            ties += 1
    dut._log.info("%d of %d quotients are exact midpoints", ties, len(stimuli))
    assert ties > len(stimuli) // 4, "too few midpoints among the tie stimuli"
    await run(dut, stimuli, "centre ties drive", 1.0)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_random_back_to_back(dut):
    """Random operands over every exponent, one per cycle."""
    rng = random.Random("centre random")
    await run(dut, random_stimuli(rng, 20000), "centre random drive", 1.0)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_random_gaps(dut):
    """Random operands with gaps, so every stage holds while its neighbours load."""
    rng = random.Random("centre gaps")
    await run(dut, random_stimuli(rng, 5000) + tie_stimuli(rng, 500), "centre gaps drive", 0.4)
