import cocotb

from cases import textures
from cpt_tb import CptTb
from lengths import by_length
from model import INVALIDATE_SAMPLERS, INVALIDATE_TEXELS, INVALIDATE_TEXTURES, REG_ERROR, SamplerDescriptor
from model.formats import FORMAT_RGB10A2, FORMAT_RGBA16F, FORMAT_RGBA8_SNORM, FORMAT_RGBA8_SRGB, FORMAT_RGBA8_UNORM
from model.memory import RESP_DECERR, RESP_SLVERR
from quads import random_quad


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_random_mix(dut):
    """Mixed textures, formats, samplers and wraps under gaps, backpressure, reordered fills, invalidations and read errors."""
    tb = CptTb(dut, "random_mix_a", latency=160)
    await tb.start()
    tb.driver.gap_probability = 0.15
    tb.monitor.ready_probability = 0.8
    tb.axi.interleave = True
    tb.axi.jitter = 80
    tb.axi.ar_ready_probability = 0.7
    shapes = [
        (0, 16, 16, FORMAT_RGBA8_UNORM, textures.checkerboard(cell=2), 0, 1),
        (1, 40, 24, FORMAT_RGBA8_SRGB, textures.curved_line(), 0, 1),
        (2, 64, 32, FORMAT_RGBA8_UNORM, textures.brick(seed="mix"), 0, 1),
        (3, 24, 24, FORMAT_RGBA8_SNORM, textures.noise("mix_snorm"), 1, 4),
        (4, 12, 20, FORMAT_RGB10A2, textures.noise("mix_rgb10a2"), 0, 1),
        (5, 10, 6, FORMAT_RGBA16F, textures.noise64("mix_half"), 1, 3),
        (70, 48, 40, FORMAT_RGBA8_UNORM, textures.text(), 0, 1),
    ]
    for index, width, height, fmt, generator, kind, layers in shapes:
        tb.add_texture(index, width, height, generator, fmt=fmt, kind=kind, layers=layers)
    samplers = []
    for index in range(12):
        tb.add_sampler(index, filter=index % 4, wrap_u=index % 4, wrap_v=(index // 4) % 4,
                       lod_bias=(index * 53) % 700 - 350, min_lod=(index % 3) * 64, max_lod=0xFFF - (index % 2) * 3000)
        samplers.append(index)
    # read errors on descriptors that are never cached
    tb.add_texture(90, 16, 16, textures.checkerboard(cell=1))
    tb.memory.set_error(tb.model.texture_address(90) + 32, RESP_DECERR)
    tb.add_sampler(40, filter=1)
    tb.memory.set_error(tb.model.sampler_address(40), RESP_SLVERR)

    for step in range(6):
        for _ in range(by_length(60, 120)):
            index, width, height, _, _, _, layers = tb.rng.choice(shapes)
            tex = index
            smp = tb.rng.choice(samplers)
            if tb.rng.random() < 0.02:
                tex = 90
            if tb.rng.random() < 0.02:
                smp = 40
            tb.send(random_quad(tb.rng, width, height, tex=tex, smp=smp, layers=layers, levels=7))
        await tb.cycles(tb.rng.randrange(100, 300))
        target = tb.rng.choice(samplers)

        def rewrite(memory, target=target):
            sampler = SamplerDescriptor.unpack(memory.read(tb.model.sampler_address(target), 32))
            sampler.filter = (sampler.filter + 1) % 4
            sampler.wrap_v = (sampler.wrap_v + 1) % 4
            memory.write(tb.model.sampler_address(target), sampler.pack())

        mask = tb.rng.choice([INVALIDATE_SAMPLERS, INVALIDATE_SAMPLERS | INVALIDATE_TEXELS, INVALIDATE_SAMPLERS | INVALIDATE_TEXTURES])
        tb.scoreboard.open_window(mask, memory_change=rewrite)
        await tb.invalidate(mask)
        tb.scoreboard.close_window(mask)
    await tb.finish()
    errors = sum(1 for done in tb.scoreboard.completed if done.response.error)
    tb.log.info("%d responses, %d errors", len(tb.scoreboard.completed), errors)
    await tb.apb_read(REG_ERROR, tb.model.error)
