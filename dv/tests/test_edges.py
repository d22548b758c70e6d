import cocotb

from cases import textures
from cpt_tb import CptTb
from model import Request
from quads import random_quad

SPECIAL_DERIVATIVES = [0.0, -0.0, 2.0 ** -140, -(2.0 ** -140), float("nan"), float("inf"), float("-inf"), 2.0 ** 70, -(2.0 ** 63),
                       1e-30, 1.0 / 32, 3.0 / 256, -0.75, 1.0, 5.0 / 32, 0.5 + 2.0 ** -20]
SPECIAL_LODS = [0.0, -0.0, 0.5, -0.5, float("nan"), float("inf"), float("-inf"), 65504.0, -65504.0, 1.0 / 256, 1.0 / 512,
                -1.0 / 512, 31.99, -31.99, 2.0 ** -24, 13.75]


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_lod_edge_values(dut):
    """Explicit derivatives and LOD fields at zero, subnormal, NaN, infinite and saturating values."""
    tb = CptTb(dut, "lod_edge_values", latency=60)
    await tb.start()
    tb.driver.gap_probability = 0.2
    tb.add_texture(0, 32, 32, textures.brick(seed="lod_edges"))
    tb.add_texture(1, 4096, 2, textures.noise("lod_edges_wide"))
    placed = []
    for index, (filter_mode, bias, low, high) in enumerate([(0, 0, 0, 0xFFF), (1, -4096, 0, 0xFFF), (2, 4095, 0, 0xFFF),
                                                             (2, 0, 0xFFF, 0xFFF), (2, 0, 300, 200), (3, 128, 0, 0x7FF)]):
        tb.add_sampler(index, filter=filter_mode, lod_bias=bias, min_lod=low, max_lod=high)
        placed.append(index)
    for _ in range(200):
        pick = lambda: [tb.rng.choice(SPECIAL_DERIVATIVES) for _ in range(4)]
        explicit_lod = tb.rng.random() < 0.3
        tb.send(Request.from_floats([tb.rng.uniform(-2, 2) for _ in range(4)], [tb.rng.uniform(-2, 2) for _ in range(4)],
                                    tex=tb.rng.randrange(2), smp=tb.rng.choice(placed), dudx=pick(), dvdx=pick(), dudy=pick(),
                                    dvdy=pick(), lod=tb.rng.choice(SPECIAL_LODS), lod_explicit=explicit_lod))
    # implicit derivatives whose differences are subnormal, infinite or NaN
    values = [2.0 ** -126, 2.0 ** -126 + 2.0 ** -149 * 3, -(2.0 ** -126), 3.0e38, -3.0e38, float("inf"), float("nan"), 0.0, 1e-38]
    for _ in range(80):
        tb.send(Request.from_floats([tb.rng.choice(values) for _ in range(4)], [tb.rng.choice(values) for _ in range(4)],
                                    tex=tb.rng.randrange(2), smp=tb.rng.choice(placed), lod=tb.rng.choice(SPECIAL_LODS)))
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_large_textures(dut):
    """A 8192x4 texture with 14 levels and a 3x5000 texture, random quads over many repeats."""
    tb = CptTb(dut, "large_textures", latency=100)
    await tb.start()
    tb.driver.gap_probability = 0.1
    tb.add_texture(0, 8192, 4, textures.noise("large_wide"))
    tb.add_texture(1, 3, 5000, textures.noise("large_tall"))
    for index in range(4):
        tb.add_sampler(index, filter=index, wrap_u=index % 3, wrap_v=(index + 1) % 3)
    for _ in range(160):
        tex = tb.rng.randrange(2)
        width, height = (8192, 4) if tex == 0 else (3, 5000)
        tb.send(random_quad(tb.rng, width, height, tex=tex, smp=tb.rng.randrange(4), span=(-40.0, 40.0),
                            scale_log2=(-4.0, 14.0), levels=14))
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_address_wrap(dut):
    """Level data that runs past 2**40 continues at address 0, and a large layer stride wraps the layer base."""
    tb = CptTb(dut, "address_wrap", latency=80)
    await tb.start()
    tb.add_texture(0, 64, 64, textures.text(), base=(1 << 40) - 8192)
    layers = [0, 1, 700, 2047]
    tb.add_texture(1, 16, 8, textures.curved_line(), kind=1, layers=2048, base=0x00_4000_0000,
                   layer_stride=0x0123_4567, written_layers=layers)
    tb.add_sampler(0, filter=2)
    tb.add_sampler(1, filter=1, wrap_u=1)
    for _ in range(100):
        tb.send(random_quad(tb.rng, 64, 64, tex=0, smp=tb.rng.randrange(2), levels=7))
    for _ in range(100):
        request = random_quad(tb.rng, 16, 8, tex=1, smp=tb.rng.randrange(2), levels=5)
        request.r = Request.from_floats([0] * 4, [0] * 4, r=[float(tb.rng.choice(layers + [5, 3000]))] * 4).r
        tb.send(request)
    await tb.finish()
    wrapped = [entry for entry in tb.axi.fills() if entry[2] < 0x10000]
    assert wrapped, "no fill read the part of the level that wraps to address 0"
