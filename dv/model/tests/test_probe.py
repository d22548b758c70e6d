from model.fp import f32_bits
from model.probe import probe_offsets, probe_position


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
