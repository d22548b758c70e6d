import cocotb
import numpy as np

from cpt_tb import CptTb
from elements import add_element_texture, element_colour
from model import Request
from model.descriptors import FILTER_POINT
from model.formats import FORMAT_RG16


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
