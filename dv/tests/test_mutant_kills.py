import cocotb
import numpy as np

from cpt_tb import CptTb
from elements import add_element_texture, element_colour
from model import Request
from model.descriptors import FILTER_POINT
from model.formats import FORMAT_RG16, FORMAT_RGBA16F
from model.fp import f16_value, f32_bits, f32_value


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_rg16_small_codes(dut):
    """RG16 texels with every code from 0 to 63 in R and G, point sampled at their centres, so that the unorm decode
    meets the fp16 subnormal range, whose results the model gives."""
    tb = CptTb(dut, "rg16_small_codes", latency=40)
    await tb.start()
    width = height = 8

    def small_codes(level, layer, level_width, level_height):
        codes = np.zeros((level_height, level_width), dtype=np.uint32)
        for y in range(level_height):
            for x in range(level_width):
                red = x + level_width * y
                green = 63 - red
                codes[y][x] = red | (green << 16)
        return codes

    add_element_texture(tb, 0, width, height, small_codes, FORMAT_RG16, levels=1)
    tb.add_sampler(0, filter=FILTER_POINT)

    # the stimulus must reach fp16 subnormal results (codes with a zero exponent field)
    subnormal = [code for code in range(64) if 0 < element_colour(FORMAT_RG16, code)[0] < 0x0400]
    assert 2 in subnormal and 3 in subnormal, "codes 2 and 3 do not decode to fp16 subnormals in the model"

    for y in range(height):
        for x in range(0, width, 4):
            us = [(x + lane + 0.5) / width for lane in range(4)]
            tb.send(Request.from_floats(us, [(y + 0.5) / height] * 4, tex=0, smp=0, lod=0.0, lod_explicit=True))
    await tb.finish()
    assert len(tb.scoreboard.completed) == width * height // 4


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_depth_references_near_half_subnormals(dut):
    """Depth compare of RGBA16F texels from the top of the fp16 subnormal range to the smallest normal, point
    sampled, against fp32 references equal to each texel and one fp32 step either side, in every function. A
    reference in [2**-15, 2**-14) has the fp32 exponent 112, the last one converted to an fp16 subnormal."""
    tb = CptTb(dut, "depth_references_near_half_subnormals", latency=40)
    await tb.start()
    width = height = 8
    halves = [0x01FF, 0x0200, 0x0201, 0x02AB, 0x0300, 0x0355, 0x03FE, 0x03FF, 0x0400, 0x0401]

    def near_subnormal(level, layer, level_width, level_height):
        codes = np.zeros((level_height, level_width), dtype=np.uint64)
        for y in range(level_height):
            for x in range(level_width):
                codes[y][x] = np.uint64(halves[(x + 3 * y) % len(halves)]) | np.uint64(0x3C00 << 48)
        return codes

    add_element_texture(tb, 0, width, height, near_subnormal, FORMAT_RGBA16F, levels=1)
    for function in range(8):
        tb.add_sampler(function, filter=FILTER_POINT, compare=True, compare_function=function)

    sent_exponents = set()
    for function in range(8):
        for y in range(height):
            for x in range(0, width, 4):
                refs = []
                for lane in range(4):
                    bits = f32_bits(f16_value(halves[(x + lane + 3 * y) % len(halves)]))
                    bits += tb.rng.choice((-1, 0, 0, 1))
                    sent_exponents.add((bits >> 23) & 0xFF)
                    refs.append(f32_value(bits))
                us = [(x + lane + 0.5) / width for lane in range(4)]
                tb.send(Request.from_floats(us, [(y + 0.5) / height] * 4, tex=0, smp=function, ref=refs, lod=0.0,
                                            lod_explicit=True))
    await tb.finish()
    assert 112 in sent_exponents and 113 in sent_exponents, "the references do not reach both sides of 2**-14"
    results = {lane for done in tb.scoreboard.completed for lane in done.response.lanes}
    assert (0x3C00,) * 4 in results and (0, 0, 0, 0x3C00) in results, "compares did not both pass and fail"
    assert len(tb.scoreboard.completed) == 8 * width * height // 4
