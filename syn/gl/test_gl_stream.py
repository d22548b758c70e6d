import cocotb

from cases import textures
from cpt_tb import CptTb
from model.descriptors import FILTER_ANISOTROPIC, FILTER_TRILINEAR
from model.memory import RESP_SLVERR
from quads import quad


def texel_centre(x, y, width, height):
    return (x + 0.5) / width, (y + 0.5) / height


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_gl_stream(dut):
    """Trilinear and anisotropic quads that miss, then hit, with one failed fill, on the synthesized netlist."""
    tb = CptTb(dut, "gl_stream", latency=40)
    await tb.start()
    width = height = 32
    texture = tb.add_texture(0, width, height, textures.brick(seed="gl_stream"))
    tb.add_sampler(0, filter=FILTER_TRILINEAR)
    tb.add_sampler(1, filter=FILTER_ANISOTROPIC, max_probes=4)

    # the line of tile (4, 4) fails its first beat
    error_line = texture.texel_address(0, 0, 16, 16) // 64
    tb.axi.inject(error_line * 64, beat=0, response=RESP_SLVERR)

    step = (1.3 / width, 0.0), (0.0, 1.3 / height)
    stretched = (3.5 / width, 0.4 / height), (-0.3 / width, 1.0 / height)
    centres = [texel_centre(x, y, width, height) for x, y in ((3, 5), (9, 2), (22, 27), (6, 20))]
    for smp, (dx, dy) in ((0, step), (1, stretched)):
        for centre in centres:
            tb.send(quad(*centre, dx, dy, smp=smp))
    tb.send(quad(*texel_centre(17, 17, width, height), (0.4 / width, 0.0), (0.0, 0.4 / height), smp=0), expect="error")
    await tb.drain()
    assert not tb.axi.injections, "the injected fill error was not used"

    # the same footprints again hit in the cache
    for smp, (dx, dy) in ((0, step), (1, stretched)):
        for centre in centres:
            tb.send(quad(*centre, dx, dy, smp=smp))
    await tb.drain()
    await tb.finish()
