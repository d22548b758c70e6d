import hashlib
import random
from decimal import Decimal, getcontext

from model.fp import f32_bits
from model.probe import GAUSSIAN_TABLE, axis_weights, probe_offsets, probe_position, probe_position_exact


def test_offsets():
    assert probe_offsets(1) == [0]
    assert probe_offsets(2) == [-1, 1]
    assert probe_offsets(5) == [-4, -2, 0, 2, 4]


def test_positions():
    assert probe_position(f32_bits(0.5), f32_bits(0.25), 2) == f32_bits(0.75)
    assert probe_position(f32_bits(0.5), f32_bits(0.25), -1) == f32_bits(0.375)
    # the centre itself, a subnormal centre read as zero
    assert probe_position(0x00000003, f32_bits(1.0), 0) == 0
    assert probe_position(f32_bits(0.5), 0x00000001, 3) == f32_bits(0.5)
    # cancellation gives +0, tiny results flush with their sign
    assert probe_position(f32_bits(-0.5), f32_bits(0.5), 2) == 0
    assert probe_position(f32_bits(2.0 ** -125), f32_bits(-(2.0 ** -125)), 1) == 0x00800000
    assert probe_position(f32_bits(2.0 ** -125), f32_bits(-1.5 * 2.0 ** -125), 1) == 0x00000000
    assert probe_position(f32_bits(-(2.0 ** -125)), f32_bits(1.5 * 2.0 ** -125), 1) == 0x80000000
    assert probe_position(f32_bits(-(2.0 ** -126)), f32_bits(2.0 ** -127), 1) == 0x80800000
    # overflow, infinities and NaN
    assert probe_position(f32_bits(3.0e38), f32_bits(3.0e38), 2) == 0x7F800000
    assert probe_position(0x7F800000, f32_bits(1.0), 3) == 0x7F800000
    assert probe_position(0x7F800000, 0xFF800000, 1) == 0x7FC00000
    assert probe_position(0x7FC00001, f32_bits(1.0), 1) == 0x7FC00000
    assert probe_position(f32_bits(1.0), 0x7F800000, -1) == 0xFF800000


def test_positions_match_the_exact_rational_form():
    """The integer form of probe_position against the exact-rational form, on random and boundary operands."""
    rng = random.Random(int.from_bytes(hashlib.sha256(b"probe positions").digest()[:8], "little"))
    specials = [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x00800000, 0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000,
                0xFF800000, 0x7FC00000, 0x3F800000, 0xBF800000, 0x3F000000, 0x4F800000, 0x2F800000]

    def operand():
        pick = rng.random()
        if pick < 0.1:
            return rng.choice(specials)
        if pick < 0.6:
            # face and texture coordinates and steps of ordinary size
            return f32_bits(rng.choice((1, -1)) * rng.uniform(0, 2) * 2.0 ** rng.randint(-12, 0))
        return rng.getrandbits(32)
    for _ in range(8000):
        centre, step = operand(), operand()
        n = rng.randint(-15, 15)
        if rng.random() < 0.05:
            step, n = centre ^ 0x80000000, 2
        assert probe_position(centre, step, n) == probe_position_exact(centre, step, n), (hex(centre), hex(step), n)


def test_gaussian_table_against_high_precision():
    getcontext().prec = 40
    for f in range(256):
        exact = Decimal(256) / (1 + (Decimal(-2) * (1 - Decimal(f) / 128)).exp())
        nearest = int((exact + Decimal("0.5")).to_integral_value(rounding="ROUND_FLOOR"))
        assert GAUSSIAN_TABLE[f] == nearest, f
        # no entry near a rounding tie, so the double evaluation is safe
        assert abs(exact - int(exact) - Decimal("0.5")) > Decimal("0.002"), f


def test_gaussian_table_shape():
    assert (GAUSSIAN_TABLE[0], GAUSSIAN_TABLE[128], GAUSSIAN_TABLE[255]) == (225, 128, 31)
    for f in range(1, 256):
        assert GAUSSIAN_TABLE[256 - f] == 256 - GAUSSIAN_TABLE[f]
    assert list(GAUSSIAN_TABLE) == sorted(GAUSSIAN_TABLE, reverse=True)
    assert min(GAUSSIAN_TABLE) == 31


def test_axis_weights_sum_to_one():
    for f in range(256):
        for gaussian in (False, True):
            first, second = axis_weights(f, gaussian)
            assert first + second == 256
            assert min(first, second) >= (31 if gaussian else 0)
    assert axis_weights(0, False) == (256, 0)
    assert axis_weights(64, True) == (GAUSSIAN_TABLE[64], 256 - GAUSSIAN_TABLE[64])
