import random
from collections import Counter
from fractions import Fraction

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from cube_model import (
    CANONICAL_NAN,
    SIGN,
    SINGLE_ONE,
    aliased,
    degenerate,
    describe_numerator,
    exponent_field,
    expected_lane,
    is_inf,
    lane_numerators,
    pairs,
    select_face,
)
from units.include_params import P, field
from units.reset_start import start_in_reset

LANES = 4
FP32_BITS = 32
DEPTH = P["CPT_CQ_DEPTH"]
LATENCY = 4  # from the request registers; the face is chosen a cycle earlier, at the port
VECTOR_FIELDS = ("u", "v", "r", "dudx", "dvdx", "drdx", "dudy", "dvdy", "drdy")
RECORD_FIELDS = (
    ("face", P["QC_FACE_LSB"], P["QC_FACE_W"]),
    ("sc", P["QC_SC_LSB"], FP32_BITS),
    ("tc", P["QC_TC_LSB"], FP32_BITS),
    ("A", P["QC_MA_LSB"], FP32_BITS),
    ("ds/dx", P["QC_DSDX_LSB"], FP32_BITS),
    ("dt/dx", P["QC_DTDX_LSB"], FP32_BITS),
    ("ds/dy", P["QC_DSDY_LSB"], FP32_BITS),
    ("dt/dy", P["QC_DTDY_LSB"], FP32_BITS),
)

SPECIALS = [
    0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00400000, 0x7F800000, 0xFF800000,
    0x7FC00000, 0x7F800001, 0xFFC00001, 0x7F7FFFFF, 0xFF7FFFFF, 0x00800000, 0x80800000,
    0x3F800000, 0xBF800000,
]


# stimulus


def single(rng, low=1, high=254, negative=None):
    """A normal single with an exponent field in [low, high]; some fractions end in long zero runs."""
    if negative is None:
        negative = rng.random() < 0.5
    pick = rng.random()
    if pick < 0.1:
        fraction = 0
    elif pick < 0.3:
        fraction = rng.getrandbits(23) & ~((1 << rng.randint(1, 22)) - 1)
    elif pick < 0.4:
        fraction = 0x7FFFFF
    else:
        fraction = rng.getrandbits(23)
    return (SIGN if negative else 0) | (rng.randint(low, high) << 23) | fraction


def scaled(bits, factor):
    """fp32 product as the shader would form it, rounded to nearest even."""
    value = np.array([bits], dtype=np.uint32).view(np.float32)
    with np.errstate(all="ignore"):
        product = value * np.float32(factor)
    return int(product.view(np.uint32)[0])


def shifted(bits, steps):
    """bits times 2^steps when that stays a normal single, else bits."""
    exponent = exponent_field(bits)
    if exponent == 0 or exponent == 0xFF or not 1 <= exponent + steps <= 254:
        return bits
    return bits + (steps << 23)


def direction(rng, mode):
    if mode == "generic":
        vector = [single(rng, 118, 134) for _ in range(3)]
        for k in range(3):
            if rng.random() < 0.1:
                vector[k] = rng.choice([0, SIGN])
        return vector
    if mode == "tie":
        magnitude = single(rng, 100, 150, negative=False)
        other = single(rng, 100, 150, negative=False)
        count = rng.choice([2, 3])
        vector = [magnitude] * count + [other] * (3 - count)
        rng.shuffle(vector)
        return [bits | (SIGN if rng.random() < 0.5 else 0) for bits in vector]
    if mode == "near_tie":
        magnitude = single(rng, 100, 150, negative=False) & ~1
        vector = [magnitude, magnitude + 1, magnitude + rng.choice([0, 1])]
        rng.shuffle(vector)
        return [bits | (SIGN if rng.random() < 0.5 else 0) for bits in vector]
    if mode == "special":
        vector = [single(rng, 110, 140) for _ in range(3)]
        for k in range(3):
            if rng.random() < 0.4:
                vector[k] = rng.choice(SPECIALS)
        return vector
    if mode == "tiny":
        return [single(rng, 1, 24) for _ in range(3)]
    if mode == "huge":
        return [single(rng, 225, 254) for _ in range(3)]
    if mode == "wide":
        return [single(rng) for _ in range(3)]
    if mode == "axis":
        vector = [single(rng, 1, 100), single(rng, 1, 100), single(rng, 1, 100)]
        vector[rng.randrange(3)] = single(rng, 120, 135)
        return vector
    raise ValueError(mode)


def derivative(rng, mode, own):
    if mode == "generic":
        return [single(rng, 100, 125) for _ in range(3)]
    if mode == "wide":
        return [single(rng) for _ in range(3)]
    if mode == "special":
        vector = [single(rng, 90, 140) for _ in range(3)]
        for k in range(3):
            if rng.random() < 0.4:
                vector[k] = rng.choice(SPECIALS)
        return vector
    if mode == "parallel_exact":
        steps = rng.randint(-20, 20)
        return [shifted(bits, steps) for bits in own]
    if mode == "parallel":
        factor = rng.choice([rng.uniform(-4, 4), rng.uniform(-1e-6, 1e-6), 3.0, 0.1, -1 / 3])
        return [scaled(bits, factor) for bits in own]
    if mode == "near_parallel":
        vector = [scaled(bits, rng.uniform(0.01, 10)) for bits in own]
        k = rng.randrange(3)
        if exponent_field(vector[k]) not in (0, 0xFF):
            vector[k] += rng.choice([-1, 1])
        return vector
    if mode == "tiny":
        return [single(rng, 1, 40) for _ in range(3)]
    if mode == "huge":
        return [single(rng, 200, 254) for _ in range(3)]
    raise ValueError(mode)


def make_quad(rng, explicit, direction_modes, derivative_modes=("generic",), neighbours=False):
    quad = {"explicit": explicit, "slot": rng.getrandbits(P["CPT_SLOT_W"])}
    for name in VECTOR_FIELDS:
        quad[name] = [0] * LANES
    base = direction(rng, rng.choice(direction_modes))
    for lane in range(LANES):
        if neighbours and rng.random() < 0.8:
            # a nearby direction, as neighbouring pixels give
            factor = 1 + rng.choice([1e-7, 1e-5, 1e-3, 0.05]) * rng.uniform(-1, 1)
            vector = [scaled(bits, factor) if rng.random() < 0.7 else bits for bits in base]
        else:
            vector = direction(rng, rng.choice(direction_modes))
        quad["u"][lane], quad["v"][lane], quad["r"][lane] = vector
        for prefix in ("d{}dx", "d{}dy"):
            own = vector
            deriv = derivative(rng, rng.choice(derivative_modes), own)
            for k, axis in enumerate("uvr"):
                quad[prefix.format(axis)][lane] = deriv[k]
    return quad


def pack_vector(values):
    return sum(value << (FP32_BITS * lane) for lane, value in enumerate(values))


# driving and checking


def describe(quad, lane):
    vectors = " ".join(f"{name} {quad[name][lane]:08x}" for name in VECTOR_FIELDS)
    numerators = " ".join(describe_numerator(value) for value in lane_numerators(quad, lane))
    return f"explicit {int(quad['explicit'])} lane {lane}: {vectors}, numerators {numerators}"


class Bench:
    def __init__(self, dut, seed_name):
        self.dut = dut
        self.rng = random.Random(seed_name)
        self.expected = []
        self.outstanding = 0
        self.cycle = 0
        self.checked = 0
        self.mismatches = []
        self.classes = Counter()
        # the quad offered at the request port in the previous cycle, which the request
        # registers of cpt_req hold in this one
        self.request = None

    async def start(self):
        dut = self.dut
        # reset is low before the first edge, because the checker samples every edge from time 0
        await start_in_reset(dut.rst_n)
        dut.cube_pop.value = 0
        self.drive_idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

    def drive_idle(self):
        self.drive(None)

    def drive_quad(self, quad):
        self.drive(quad)

    def drive(self, quad):
        """One cycle of the request port and, a cycle behind it, of the request registers."""
        self.drive_registers(self.request)
        self.request = quad
        dut = self.dut
        dut.req_accept.value = int(quad is not None)
        for name in ("u", "v", "r"):
            value = pack_vector(quad[name]) if quad else self.rng.getrandbits(FP32_BITS * LANES)
            getattr(dut, f"req_{name}").value = value

    def drive_registers(self, quad):
        dut = self.dut
        if quad is None:
            # request registers change freely between quads, so nothing may read them without cr_valid
            dut.cr_valid.value = 0
            dut.cr_slot.value = self.rng.getrandbits(P["CPT_SLOT_W"])
            dut.cr_deriv_explicit.value = self.rng.getrandbits(1)
            for name in VECTOR_FIELDS:
                getattr(dut, f"cr_{name}").value = self.rng.getrandbits(FP32_BITS * LANES)
            return
        dut.cr_valid.value = 1
        dut.cr_slot.value = quad["slot"]
        dut.cr_deriv_explicit.value = int(quad["explicit"])
        for name in VECTOR_FIELDS:
            getattr(dut, f"cr_{name}").value = pack_vector(quad[name])

    def check(self, data, quad):
        slot = field(data, P["QC_SLOT_LSB"], P["CPT_SLOT_W"])
        if slot != quad["slot"]:
            self.mismatches.append(f"slot expected {quad['slot']} seen {slot}")
        for lane in range(LANES):
            self.classify_pairs(quad, lane)
            expect = expected_lane(quad, lane)
            lane_data = field(data, P["QC_LANE_W"] * lane, P["QC_LANE_W"])
            seen = [field(lane_data, lsb, width) for _, lsb, width in RECORD_FIELDS]
            self.classify(expect)
            for (name, _, _), want, got in zip(RECORD_FIELDS, expect, seen):
                if want != got:
                    self.mismatches.append(f"{name} expected {want:08x} seen {got:08x}, {describe(quad, lane)}")
        self.checked += 1

    def classify_pairs(self, quad, lane):
        direction = (quad["u"][lane], quad["v"][lane], quad["r"][lane])
        self.classes[f"octant {sum(((bits >> 31) & 1) << k for k, bits in enumerate(direction))}"] += 1
        magnitudes = [bits & 0x7FFFFFFF for bits in direction if exponent_field(bits) not in (0, 0xFF)]
        equal = max(magnitudes.count(value) for value in magnitudes) if magnitudes else 0
        if equal >= 2:
            self.classes[f"tie of {equal} magnitudes"] += 1
        if degenerate(direction):
            return
        face = select_face(direction)
        for value in lane_numerators(quad, lane):
            if value[0] == "num" and value[1] != 0:
                if abs(value[1]) >= Fraction(2) ** 128:
                    self.classes["numerator above the fp32 range"] += 1
                elif abs(value[1]) < Fraction(2) ** -126:
                    self.classes["numerator below the fp32 range"] += 1
        for first, second, implicit in pairs(quad, lane):
            if not implicit:
                continue
            if degenerate(first) or degenerate(second):
                self.classes["implicit pair with a degenerate lane"] += 1
            if aliased(first, second, face):
                self.classes["aliased implicit pair"] += 1
                if any(exponent_field(bits) == 0xFF for bits in first + second):
                    self.classes["aliased pair with an infinite or nan operand"] += 1

    def classify(self, expect):
        self.classes[f"face {expect[0]}"] += 1
        if expect[3] == SINGLE_ONE and expect[1] == 0 and expect[2] == 0:
            self.classes["centre operands cleared"] += 1
        for value in expect[4:]:
            if value == CANONICAL_NAN:
                self.classes["nan"] += 1
            elif is_inf(value):
                self.classes["inf"] += 1
            elif value == 0:
                self.classes["zero"] += 1
            elif exponent_field(value) < 20:
                self.classes["small"] += 1
            elif exponent_field(value) > 235:
                self.classes["large"] += 1
            else:
                self.classes["normal"] += 1

    async def step(self, quads, issue_rate, pop_rate):
        """One cycle: sample the queue head, pop it or not, and offer the next quad or not."""
        dut = self.dut
        await RisingEdge(dut.clk)
        await ReadOnly()
        self.cycle += 1
        valid = int(dut.cube_valid.value)
        pop = bool(valid) and self.rng.random() < pop_rate
        if pop:
            assert self.expected, "queue output without a quad"
            self.check(int(dut.cube_data.value), self.expected.pop(0))
            self.outstanding -= 1
        await Timer(1, unit="ps")
        dut.cube_pop.value = int(pop)
        if quads and self.outstanding < DEPTH and self.rng.random() < issue_rate:
            quad = quads.pop(0)
            self.drive_quad(quad)
            self.expected.append(quad)
            self.outstanding += 1
        else:
            self.drive_idle()
        return valid

    async def run(self, quads, issue_rate=0.8, pop_rate=0.7, limit=None):
        quads = list(quads)
        limit = limit or 40 * (len(quads) + DEPTH) + 100
        start = self.cycle
        while (quads or self.expected) and self.cycle - start < limit:
            await self.step(quads, issue_rate, pop_rate)
        assert not quads and not self.expected, f"cycle watchdog: {len(quads)} quads not issued, {len(self.expected)} not popped"

    def report(self):
        for line in self.mismatches[:20]:
            self.dut._log.error(line)
        assert not self.mismatches, f"{len(self.mismatches)} field mismatches in {self.checked} quads"
        self.dut._log.info("%d quads checked, classes %s", self.checked, dict(sorted(self.classes.items())))


# tests


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_latency(dut):
    """A quad offered to an empty queue is at its output four cycles after the request registers,
    five after the request port."""
    bench = Bench(dut, "cube latency")
    await bench.start()
    for index in range(6):
        quad = make_quad(bench.rng, index % 2 == 0, ("generic",))
        bench.drive_quad(quad)
        seen = []
        for _ in range(LATENCY + 1):
            await RisingEdge(dut.clk)
            await ReadOnly()
            seen.append(int(dut.cube_valid.value))
            data = int(dut.cube_data.value)
            await Timer(1, unit="ps")
            bench.drive_idle()
        assert seen == [0] * LATENCY + [1], f"queue output valid by cycle {seen}"
        bench.check(data, quad)
        dut.cube_pop.value = 1
        await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        dut.cube_pop.value = 0
        await ReadOnly()
        assert not int(dut.cube_valid.value), "queue not empty after the pop"
        await Timer(1, unit="ps")
    bench.report()
    assert bench.checked == 6


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_explicit(dut):
    """Explicit derivatives over all octants, ties and every derivative class."""
    bench = Bench(dut, "cube explicit")
    await bench.start()
    rng = random.Random("cube explicit quads")
    modes = ("generic", "generic", "tie", "near_tie", "axis", "wide")
    derivs = ("generic", "wide", "parallel_exact", "parallel", "near_parallel")
    quads = [make_quad(rng, True, modes, derivs) for _ in range(400)]
    await bench.run(quads)
    bench.report()
    for face in range(6):
        assert bench.classes[f"face {face}"] > 0, f"face {face} never selected"
    for octant in range(8):
        assert bench.classes[f"octant {octant}"] > 0, f"octant {octant} never seen"
    assert bench.classes["tie of 2 magnitudes"] > 0 and bench.classes["tie of 3 magnitudes"] > 0
    assert bench.classes["zero"] > 0 and bench.classes["normal"] > 0


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_implicit(dut):
    """Implicit pairs of neighbouring directions and of lanes on different faces."""
    bench = Bench(dut, "cube implicit")
    await bench.start()
    rng = random.Random("cube implicit quads")
    modes = ("generic", "tie", "near_tie", "axis")
    quads = [make_quad(rng, False, modes, neighbours=True) for _ in range(300)]
    quads += [make_quad(rng, False, modes) for _ in range(150)]
    await bench.run(quads)
    bench.report()
    for face in range(6):
        assert bench.classes[f"face {face}"] > 0, f"face {face} never selected"
    assert bench.classes["aliased implicit pair"] > 0


def aliasing_quad(rng):
    """Implicit quad around one direction, with lanes at, past or short of a quarter turn on its face."""
    base = direction(rng, "generic")
    axis = max(range(3), key=lambda k: base[k] & 0x7FFFFFFF)
    quad = {"explicit": False, "slot": rng.getrandbits(P["CPT_SLOT_W"])}
    for name in VECTOR_FIELDS:
        quad[name] = [single(rng, 100, 125) for _ in range(LANES)]
    for lane in range(LANES):
        vector = list(base)
        pick = rng.randrange(10)
        if pick == 1:
            vector[axis] = rng.choice([0, SIGN, 0x00000001, 0x80000001])
        elif pick == 2:
            vector[axis] ^= SIGN
        elif pick == 3:
            vector[axis] = single(rng, 100, 115) | (~base[axis] & SIGN)
        elif pick == 4:
            vector = [rng.choice([0, SIGN]) for _ in range(3)]
        elif pick == 5:
            vector[rng.randrange(3)] = rng.choice([0x7F800000, 0xFF800000, 0x7FC00000, 0xFF800001])
        elif pick == 6:
            vector = direction(rng, "generic")
        elif pick == 7:
            vector[axis] ^= SIGN
            vector[(axis + rng.choice([1, 2])) % 3] = rng.choice([0x7FC00000, 0x7F800000, 0xFF800000])
        elif pick == 8:
            vector[axis] = rng.choice([0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000])
        quad["u"][lane], quad["v"][lane], quad["r"][lane] = vector
    return quad


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_implicit_aliasing(dut):
    """Implicit pairs a quarter turn apart or more, at exactly zero, and with degenerate neighbours."""
    bench = Bench(dut, "cube implicit aliasing")
    await bench.start()
    rng = random.Random("cube aliasing quads")
    quads = [aliasing_quad(rng) for _ in range(400)]
    await bench.run(quads)
    bench.report()
    for name in ("aliased implicit pair", "aliased pair with an infinite or nan operand",
                 "implicit pair with a degenerate lane", "nan", "inf", "normal"):
        assert bench.classes[name] > 0, f"no {name}"


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_special_values(dut):
    """Signed zeros, subnormals, infinities and NaNs in directions and derivatives."""
    bench = Bench(dut, "cube special values")
    await bench.start()
    rng = random.Random("cube special quads")
    quads = [make_quad(rng, True, ("special", "generic"), ("special", "generic")) for _ in range(250)]
    quads += [make_quad(rng, False, ("special", "generic")) for _ in range(150)]
    await bench.run(quads)
    bench.report()
    for name in ("centre operands cleared", "nan", "inf", "zero"):
        assert bench.classes[name] > 0, f"no {name} result"


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_exponent_range(dut):
    """Tiny and huge directions and derivatives, so N and D overflow and underflow."""
    bench = Bench(dut, "cube exponent range")
    await bench.start()
    rng = random.Random("cube exponent quads")
    quads = [make_quad(rng, True, ("tiny", "huge", "wide"), ("tiny", "huge", "wide", "generic")) for _ in range(300)]
    quads += [make_quad(rng, False, ("tiny", "huge", "wide")) for _ in range(100)]
    quads += [make_quad(rng, False, ("tiny", "huge"), neighbours=True) for _ in range(100)]
    await bench.run(quads)
    bench.report()
    for name in ("inf", "zero", "small", "large", "numerator above the fp32 range", "numerator below the fp32 range"):
        assert bench.classes[name] > 0, f"no {name} result"


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_full_queue(dut):
    """Back-to-back quads fill all 16 records, then drain, then stream with pops every cycle."""
    bench = Bench(dut, "cube full queue")
    await bench.start()
    rng = random.Random("cube full queue quads")
    quads = [make_quad(rng, rng.random() < 0.5, ("generic", "tie", "wide"), ("generic", "wide")) for _ in range(DEPTH)]
    pending = list(quads)
    for _ in range(DEPTH + LATENCY + 3):
        await bench.step(pending, issue_rate=1.0, pop_rate=0.0)
    await ReadOnly()
    assert int(dut.queue_count.value) == DEPTH, f"queue holds {int(dut.queue_count.value)} records"
    assert int(dut.queue_full.value) == 1, "queue not full"
    await Timer(1, unit="ps")
    await bench.run([], pop_rate=1.0)
    quads = [make_quad(rng, rng.random() < 0.5, ("generic", "tie"), ("generic",)) for _ in range(100)]
    await bench.run(quads, issue_rate=1.0, pop_rate=1.0)
    quads = [make_quad(rng, rng.random() < 0.5, ("generic", "axis"), ("generic",)) for _ in range(150)]
    await bench.run(quads, issue_rate=1.0, pop_rate=0.3)
    bench.report()
    assert bench.checked == DEPTH + 250


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_reset_in_traffic(dut):
    """A reset in mid-traffic empties the queue, and a quad in the first cycle after it is served."""
    bench = Bench(dut, "cube reset")
    await bench.start()
    rng = random.Random("cube reset quads")
    for round_index in range(3):
        pending = [make_quad(rng, rng.random() < 0.5, ("generic", "wide"), ("generic", "wide")) for _ in range(40)]
        for _ in range(30 + 7 * round_index):
            await bench.step(pending, issue_rate=0.9, pop_rate=0.4)
        dut.rst_n.value = 0
        dut.req_accept.value = 0
        dut.cr_valid.value = 0
        dut.cube_pop.value = 0
        bench.request = None
        bench.expected.clear()
        bench.outstanding = 0
        for _ in range(2):
            await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.cube_valid.value), "queue output valid in reset"
        await Timer(1, unit="ps")
        dut.rst_n.value = 1
        first = make_quad(rng, True, ("generic",), ("generic",))
        bench.drive_quad(first)
        bench.expected.append(first)
        bench.outstanding = 1
        await bench.run(pending, issue_rate=0.9, pop_rate=0.6)
    bench.report()
