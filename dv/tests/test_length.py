import math
from dataclasses import dataclass
from fractions import Fraction

import cocotb
import numpy as np

from cases import textures
from cpt_tb import CptTb
from lengths import by_length
from model import REG_PARAM, Request
from model.descriptors import FILTER_ANISOTROPIC, FILTER_TRILINEAR
from model.fp import f16_from_float, f16_is_inf, f16_is_nan, f16_units, f32_bits, f32_fraction, f32_is_inf, f32_is_nan
from model.texel import WRAP_REPEAT

BLACK = textures.rgba(0, 0, 0)
WHITE = textures.rgba(255, 255, 255)
HALF_ONE = 0x3C00
PARAM_NEAREST_UNIT = 0x10040100

# bound of the specification on the length of two exact parts
LENGTH_LOW = Fraction(988, 1000)
LENGTH_HIGH = Fraction(1012134, 1000000)

# no entry lies within 0.0008 of a rounding tie, so double precision gives the table exactly
LOG2 = tuple(math.floor(256 * math.log2(1 + i / 256) + 0.5) for i in range(256))

LOD_MIN = -8192
LOD_MAX = 8191

# read-back window inside a level, away from the mirrored reading of the other parity
FRACTION_MARGIN = 16

# the case texture is index 0, and the random tests use level-coded textures from index 1
CASE_TEXTURE = 0
TEXTURE_SIZES = ((256, 256), (1000, 24), (40, 3000))

# alpha of level k is 21 k, so the blended alpha gives the level that the two-level ramp leaves open.
# Two readings of one ramp colour lie at least 2 * FRACTION_MARGIN apart, well outside the tolerance.
LEVEL_CODE_STEP = 21
LEVEL_CODE_TOLERANCE = 8

# white level 3 over black level 4 at blends 22 to 32
CASE_COLOUR_LOW = 0x3B00
CASE_COLOUR_HIGH = 0x3B50

SAMPLER_BIASES = (0, -4096, 4095, -1000, 2345)

RATIO_KINDS = ("zero", "tiny", "shift_limit", "equal", "three_eighths", "uniform")
LANE_MODES = ("x", "y", "both")


def parity_levels(level, layer, width, height):
    return np.full((height, width), BLACK if level % 2 == 0 else WHITE, dtype=np.uint32)


def level_coded(level, layer, width, height):
    grey = 0 if level % 2 == 0 else 255
    return np.full((height, width), textures.rgba(grey, grey, grey, LEVEL_CODE_STEP * level), dtype=np.uint32)


def f16_exact(bits):
    """Exact value of a finite fp16, or None for NaN and infinities."""
    if f16_is_nan(bits) or f16_is_inf(bits):
        return None
    return Fraction(f16_units(bits), 1 << 24)


def saturate(value):
    return min(max(value, LOD_MIN), LOD_MAX)


def request_lod_s8(bits):
    """req_lod in s.8, truncated toward zero and saturated."""
    exponent = (bits >> 10) & 0x1F
    if exponent == 0x1F:
        if bits & 0x3FF:
            return 0
        return LOD_MIN if bits >> 15 else LOD_MAX
    return saturate(int(f16_exact(bits) * 256))


def floor_log2(value):
    numerator, denominator = value.numerator, value.denominator
    shift = numerator.bit_length() - denominator.bit_length()
    if (numerator << max(-shift, 0)) < (denominator << max(shift, 0)):
        shift -= 1
    return shift


def log2_step(square):
    """s.8 log2 that the LOG2 step gives a length, from the exact square of the length."""
    octave = floor_log2(square) >> 1
    scaled = square * Fraction(4) ** -octave
    index = math.isqrt(math.floor(scaled * 65536)) - 256
    return 256 * octave + LOG2[index]


def lengths_of_log2(value):
    """Interval [low, high) of the lengths whose LOG2 step is ``value``, a point where no length gives it."""
    octave, fraction = value >> 8, value & 255
    indices = [index for index in range(256) if LOG2[index] == fraction]
    scale = Fraction(2) ** octave
    if not indices:
        first_above = next((index for index in range(256) if LOG2[index] > fraction), 256)
        point = scale * (1 + Fraction(first_above, 256))
        return point, point
    return scale * (1 + Fraction(indices[0], 256)), scale * (1 + Fraction(indices[-1] + 1, 256))


def exact_square(du_bits, dv_bits, width, height):
    """Exact squared length of a finite fp32 derivative pair in texels, subnormals read as zero."""
    for bits in (du_bits, dv_bits):
        assert not (f32_is_nan(bits) or f32_is_inf(bits)), f"{bits:#010x} is not finite"
    return (f32_fraction(du_bits) * width) ** 2 + (f32_fraction(dv_bits) * height) ** 2


@dataclass
class LaneExpectation:
    square: Fraction
    offset: int
    levels: int
    low: int
    high: int
    kind: str = ""
    coded: bool = False

    @property
    def length(self):
        return math.sqrt(self.square)


def expect_lane(square, offset, levels, kind="", coded=False):
    """LOD window of a lane whose longest vector has the exact square ``square``.

    The window is the LOG2 step of the two ends of the bound, which is exact because the LOG2
    step never decreases with the length. Against 256 log2 of the length the step allows from
    256 log2(257/256) + 1/2 = 1.94 below to 1/2 above. The s.8 truncation of req_lod and the
    sampler bias are computed exactly, so the window needs no other allowance.
    """
    low = saturate(log2_step(LENGTH_LOW ** 2 * square)) + offset
    high = saturate(log2_step(LENGTH_HIGH ** 2 * square)) + offset
    return LaneExpectation(square, offset, levels, saturate(low), saturate(high), kind, coded)


def readable(expectation):
    """The window lies inside one level below the last, away from both ends of its blend."""
    level = expectation.low >> 8
    if expectation.low < 0 or level != expectation.high >> 8 or level > expectation.levels - 2:
        return False
    return (expectation.low & 255) >= FRACTION_MARGIN and (expectation.high & 255) <= 256 - FRACTION_MARGIN


def coded_lod(alpha):
    """Approximate LOD in s.8 from the blended level code, or None."""
    value = f16_exact(alpha)
    if value is None:
        return None
    return float(value) * 255 * 256 / LEVEL_CODE_STEP


def decode_lod(channels, expectation):
    """LOD read back from the two-level ramp and a text on failure.

    The ramp gives the blend fraction but repeats every two levels. On a level-coded texture the reading is the one
    that the alpha code names, and it must lie within LEVEL_CODE_TOLERANCE of it. On the case texture, whose alpha is
    one, it is the reading nearest the window, so there an error of about two levels reads as correct."""
    red, green, blue, alpha = channels
    if red != green or red != blue or (not expectation.coded and alpha != HALF_ONE):
        return None, "colour is not on the level ramp"
    value = f16_exact(red)
    if value is None or value * 256 != int(value * 256) or not 0 <= value <= 1:
        return None, "colour is not a whole blend step"
    step = int(value * 256)
    readings = []
    for level in range(expectation.levels):
        fraction = step if level % 2 == 0 else 256 - step
        if fraction < 256:
            readings.append(256 * level + fraction)
    if not expectation.coded:
        centre = (expectation.low + expectation.high) / 2
        return min(readings, key=lambda lod: abs(lod - centre)), ""
    code = coded_lod(alpha)
    if code is None or not readings:
        return None, "alpha is not a level code"
    reading = min(readings, key=lambda lod: abs(lod - code))
    if abs(reading - code) > LEVEL_CODE_TOLERANCE:
        return None, f"alpha names LOD {code:.1f}, no ramp reading within {LEVEL_CODE_TOLERANCE}"
    return reading, ""


class LengthCheck:
    def __init__(self, tb):
        self.tb = tb
        self.expected = {}
        self.failures = []
        self.lanes = 0
        self.shortest = None
        self.longest = None
        self.code_error = 0.0

    def add(self, request, lanes):
        self.expected[id(request)] = lanes

    def run(self):
        for done in self.tb.scoreboard.completed:
            lanes = self.expected.get(id(done.request))
            if lanes is None:
                continue
            for lane, expectation in enumerate(lanes):
                self.check_lane(done, lane, expectation)
        missing = len(self.expected) - sum(1 for done in self.tb.scoreboard.completed if id(done.request) in self.expected)
        if missing:
            self.failures.append(f"{missing} requests with a length expectation got no response")
        self.tb.log.info("length check: %d lanes, %d outside the bound", self.lanes, len(self.failures))
        if any(lanes[0].coded for lanes in self.expected.values()):
            self.tb.log.info("largest distance between the level code and the LOD read back %.2f", self.code_error)
        if self.shortest is not None:
            self.tb.log.info("implied length error of the shortest lane %+.3f%% to %+.3f%%, of the longest lane %+.3f%% to %+.3f%%",
                             100 * self.shortest[0], 100 * self.shortest[1], 100 * self.longest[0], 100 * self.longest[1])

    def check_lane(self, done, lane, expectation):
        self.lanes += 1
        request, response = done.request, done.response
        where = f"tag {request.tag:#05x} lane {lane} ({expectation.kind})"
        if response.error:
            self.failures.append(f"{where}: error response")
            return
        lod, problem = decode_lod(response.lanes[lane], expectation)
        if lod is None:
            self.failures.append(f"{where}: {problem}, seen {response.lanes[lane]}")
            return
        if expectation.coded:
            self.code_error = max(self.code_error, abs(coded_lod(response.lanes[lane][3]) - lod))
        low, high = lengths_of_log2(lod - expectation.offset)
        error_low = float(low) / expectation.length - 1
        error_high = float(high) / expectation.length - 1
        errors = (error_low, error_high)
        if self.shortest is None or error_high < self.shortest[1]:
            self.shortest = errors
        if self.longest is None or error_low > self.longest[0]:
            self.longest = errors
        if expectation.low <= lod <= expectation.high:
            return
        trace = done.trace.lanes[lane]
        text = (f"{where}: true length {expectation.length:.6g} texels, expected LOD {expectation.low} to {expectation.high}"
                f" (level {expectation.low >> 8}, blend {expectation.low & 255} to {expectation.high & 255}),"
                f" read back {lod} (level {lod >> 8}, blend {lod & 255}), implied length {float(low):.6g} to {float(high):.6g}"
                f" texels, {100 * error_low:+.3f}% to {100 * error_high:+.3f}%, model LOD {trace.lod_clamped},"
                f" resp_data lane {lane} {'_'.join(f'{h:04x}' for h in reversed(response.lanes[lane]))}")
        self.failures.append(text)
        if len(self.failures) <= 20:
            self.tb.log.error(text)

    def assert_clean(self):
        assert not self.failures, f"{len(self.failures)} lanes failed the length check, first: {self.failures[0]}"


async def finish(tb, check):
    await tb.drain()
    await tb.cycles(4)
    check.run()
    tb.check()
    check.assert_clean()


async def start(dut, seed_name):
    tb = CptTb(dut, seed_name, latency=60)
    await tb.start()
    await tb.apb_write(REG_PARAM + 8, PARAM_NEAREST_UNIT)
    tb.add_texture(CASE_TEXTURE, 256, 256, parity_levels)
    for index, (width, height) in enumerate(TEXTURE_SIZES):
        tb.add_texture(CASE_TEXTURE + 1 + index, width, height, level_coded)
    for index, bias in enumerate(SAMPLER_BIASES):
        tb.add_sampler(index, filter=FILTER_TRILINEAR, wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT, lod_bias=bias, min_lod=0,
                       max_lod=0xFFF)
    anisotropic = len(SAMPLER_BIASES)
    for index, bias in enumerate(SAMPLER_BIASES):
        tb.add_sampler(anisotropic + index, filter=FILTER_ANISOTROPIC, probe_filter=0, max_probes=1, parameter_set=2,
                       wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT, lod_bias=bias, min_lod=0, max_lod=0xFFF)
    return tb


def pick_ratio(rng, kind):
    if kind == "zero":
        return 0.0
    if kind == "tiny":
        return 2.0 ** rng.uniform(-40, -14)
    if kind == "shift_limit":
        return 2.0 ** rng.uniform(-13, -10)
    if kind == "equal":
        return 1.0
    if kind == "three_eighths":
        return 0.375 * (1 + rng.uniform(-0.02, 0.02))
    return rng.random()


def random_vector(rng, log2_length, width, height):
    """fp32 (du, dv) of a vector near 2^log2_length texels, with a random ratio of its parts and random signs."""
    kind = rng.choice(RATIO_KINDS)
    ratio = pick_ratio(rng, kind)
    length = 2.0 ** log2_length
    larger = length / math.sqrt(1 + ratio * ratio)
    parts = [larger, larger * ratio]
    if rng.random() < 0.5:
        parts.reverse()
    signs = [rng.choice((1.0, -1.0)) for _ in range(2)]
    du = f32_bits(signs[0] * parts[0] / width)
    dv = f32_bits(signs[1] * parts[1] / height)
    return du, dv, kind


def random_offset(rng, wanted):
    """A sampler and an fp16 req_lod whose s.8 sum is near ``wanted``, with the exact sum."""
    choices = [index for index, bias in enumerate(SAMPLER_BIASES) if abs(wanted - bias) < 8000]
    sampler = rng.choice(choices)
    rest = wanted - SAMPLER_BIASES[sampler]
    if abs(rest) < 256 and rng.random() < 0.3:
        lod_bits = f16_from_float(rng.choice((0.0, -0.0)))
    else:
        lod_bits = f16_from_float(rest / 256 + rng.uniform(-0.02, 0.02))
    return sampler, lod_bits, SAMPLER_BIASES[sampler] + request_lod_s8(lod_bits)


class Coverage:
    def __init__(self):
        self.kinds = set()
        self.octaves = set()
        self.signs = set()

    def add(self, mode, kind, square, derivatives):
        self.kinds.update((mode, kind))
        self.octaves.add(floor_log2(square) >> 1)
        self.signs.update(bits >> 31 for bits in derivatives if bits & 0x7FFFFFFF)

    def assert_reached(self, octave_low, octave_high):
        for kind in RATIO_KINDS + LANE_MODES:
            assert kind in self.kinds, f"no lane of kind {kind}"
        assert self.signs == {0, 1}, "derivatives of one sign only"
        missing = [octave for octave in range(octave_low, octave_high + 1) if octave not in self.octaves]
        assert not missing, f"no lane read back a length in octaves {missing}"


def random_lane(rng, width, height, levels, offset, centre, anisotropic):
    """Derivatives of one lane whose LOD window is readable, or None."""
    zero = f32_bits(0.0)
    mode = rng.choice(LANE_MODES)
    if anisotropic:
        first_log2 = max(1.05, centre + rng.uniform(-1.25, 1.25))
    else:
        first_log2 = centre + rng.uniform(-1.25, 1.25)
    first_log2 = min(max(first_log2, -31.9), 31.9)
    first = random_vector(rng, first_log2, width, height)
    if mode == "both":
        if anisotropic:
            second_log2 = first_log2 - rng.uniform(1.05, 24)
        else:
            second_log2 = min(max(centre + rng.uniform(-1.25, 1.25), -31.9), 31.9)
        second = random_vector(rng, second_log2, width, height)
    else:
        second = (zero, zero, "zero")
    x_vector, y_vector = (first, second) if mode != "y" and (mode == "x" or rng.random() < 0.5) else (second, first)
    squares = [exact_square(x_vector[0], x_vector[1], width, height), exact_square(y_vector[0], y_vector[1], width, height)]
    longest = max(squares)
    if longest == 0:
        return None
    if anisotropic:
        # one widened probe, so the lane takes the LOD of its major radius
        shortest = min(squares)
        if longest < 4 or longest < 4 * max(shortest, 1):
            return None
    expectation = expect_lane(longest, offset, levels, f"{mode} {first[2]}", coded=True)
    if not readable(expectation):
        return None
    return x_vector, y_vector, expectation, (mode, first[2])


def random_request(rng, anisotropic, coverage):
    tex = rng.randrange(len(TEXTURE_SIZES))
    width, height = TEXTURE_SIZES[tex]
    levels = max(width, height).bit_length()
    low, high = (2.0, 31.0) if anisotropic else (-31.0, 31.0)
    for _ in range(1000):
        # the ends of the range get their own share, so that the outer octaves are always reached
        pick = rng.random()
        if pick < 0.1:
            centre = low + 0.5
        elif pick < 0.2:
            centre = high - 0.5
        else:
            centre = rng.uniform(low, high)
        target_level = rng.uniform(1.35, levels - 2.35)
        sampler, lod_bits, offset = random_offset(rng, round(256 * (target_level - centre)))
        lanes = []
        for _ in range(4):
            for _ in range(60):
                lane = random_lane(rng, width, height, levels, offset, centre, anisotropic)
                if lane is not None:
                    lanes.append(lane)
                    break
            else:
                break
        if len(lanes) == 4:
            break
    else:
        raise AssertionError("no readable quad in 1000 draws")
    for x_vector, y_vector, expectation, (mode, kind) in lanes:
        coverage.add(mode, kind, expectation.square, x_vector[:2] + y_vector[:2])
    request = Request(
        u=tuple(f32_bits(rng.random()) for _ in range(4)),
        v=tuple(f32_bits(rng.random()) for _ in range(4)),
        deriv_explicit=True,
        dudx=tuple(lane[0][0] for lane in lanes),
        dvdx=tuple(lane[0][1] for lane in lanes),
        dudy=tuple(lane[1][0] for lane in lanes),
        dvdy=tuple(lane[1][1] for lane in lanes),
        lod=lod_bits,
        tex=CASE_TEXTURE + 1 + tex,
        smp=sampler + (len(SAMPLER_BIASES) if anisotropic else 0),
    )
    return request, [lane[2] for lane in lanes]


async def random_lengths(dut, seed_name, anisotropic, count, octave_low, octave_high):
    tb = await start(dut, seed_name)
    tb.driver.gap_probability = 0.2
    tb.monitor.ready_probability = 0.8
    check = LengthCheck(tb)
    coverage = Coverage()
    for _ in range(count):
        request, lanes = random_request(tb.rng, anisotropic, coverage)
        tb.send(request)
        check.add(request, lanes)
    coverage.assert_reached(octave_low, octave_high)
    await finish(tb, check)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_length_near_three_eighths(dut):
    """Derivative (8.0600, 3.05496) texels on a 256 x 256 texture, true length 8.6196 texels."""
    tb = await start(dut, "length_near_three_eighths")
    half = f32_bits(0.5)
    zero = f32_bits(0.0)
    du, dv = 0x3D00F5C3, 0x3C438477
    request = Request(u=(half,) * 4, v=(half,) * 4, deriv_explicit=True, dudx=(du,) * 4, dvdx=(dv,) * 4,
                      dudy=(zero,) * 4, dvdy=(zero,) * 4, lod=0, lod_explicit=False, tex=CASE_TEXTURE, smp=0)
    expectation = expect_lane(exact_square(du, dv, 256, 256), 0, 9, "case")
    # level 3, blend 22 to 32, worked out apart from log2_step from the bound ends 8.5162 and 8.7242 texels
    assert (expectation.low, expectation.high) == (790, 800), f"window {expectation.low} to {expectation.high}"
    colours = (f16_from_float((256 - (expectation.high & 255)) / 256), f16_from_float((256 - (expectation.low & 255)) / 256))
    assert colours == (CASE_COLOUR_LOW, CASE_COLOUR_HIGH), f"colours {colours[0]:#06x} to {colours[1]:#06x}"
    check = LengthCheck(tb)
    tb.send(request)
    check.add(request, [expectation] * 4)
    await tb.drain()
    await tb.cycles(4)
    wrong = []
    for done in tb.scoreboard.completed:
        tb.log.info("resp_data lane 0 %s", "_".join(f"{h:04x}" for h in reversed(done.response.lanes[0])))
        for lane, (red, green, blue, alpha) in enumerate(done.response.lanes):
            if not (CASE_COLOUR_LOW <= red <= CASE_COLOUR_HIGH and red == green == blue and alpha == HALF_ONE):
                wrong.append(f"lane {lane} rgba {red:04x} {green:04x} {blue:04x} {alpha:04x}")
    check.run()
    tb.check()
    check.assert_clean()
    assert len(tb.scoreboard.completed) == 1, f"{len(tb.scoreboard.completed)} responses"
    assert not wrong, (f"grey outside {CASE_COLOUR_LOW:#06x} to {CASE_COLOUR_HIGH:#06x} with alpha one: "
                       f"{', '.join(wrong)}")


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_length_random(dut):
    """Trilinear lanes with one or two random derivative vectors from 2^-31 to 2^31 texels."""
    await random_lengths(dut, "length_random", False, by_length(600, 6000), -31, 31)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_length_anisotropic_random(dut):
    """Anisotropic lanes with one widened probe, whose LOD is the log2 of the major radius."""
    await random_lengths(dut, "length_anisotropic_random", True, by_length(300, 3000), 1, 31)
