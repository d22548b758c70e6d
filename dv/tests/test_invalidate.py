import cocotb

from cases import textures
from cpt_tb import CptTb
from model import (
    INVALIDATE_SAMPLERS,
    INVALIDATE_TEXELS,
    INVALIDATE_TEXTURES,
    REG_PARAM,
    REG_TEX_BASE,
    SamplerDescriptor,
)
from cpt_tb import tiled_bytes
from quads import quad, random_quad


def centre(x, y, width, height):
    return (x + 0.5) / width, (y + 0.5) / height


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_descriptor_invalidate_in_flight(dut):
    """A descriptor and a sampler are rewritten and invalidated while quads use them."""
    tb = CptTb(dut, "descriptor_invalidate_in_flight", latency=160)
    await tb.start()
    tb.driver.gap_probability = 0.5
    old = tb.add_texture(5, 16, 16, textures.brick(seed="invalidate_old"), levels=5)
    new = tb.add_texture(6, 32, 8, textures.text(), levels=6)
    tb.add_sampler(2, filter=1)
    for mask, change in ((INVALIDATE_TEXTURES, "texture"), (INVALIDATE_SAMPLERS, "sampler"), (INVALIDATE_TEXTURES | INVALIDATE_SAMPLERS | INVALIDATE_TEXELS, "both")):
        for _ in range(150):
            tb.send(random_quad(tb.rng, 16, 16, tex=5, smp=2, levels=5))
        await tb.cycles(tb.rng.randrange(120, 300))
        assert tb.scoreboard.outstanding, "nothing in flight at the invalidate"

        def rewrite(memory, change=change):
            if change in ("texture", "both"):
                memory.write(tb.model.texture_address(5), new.pack() if memory.read(tb.model.texture_address(5), 4) == old.pack()[:4] else old.pack())
            if change in ("sampler", "both"):
                current = SamplerDescriptor.unpack(memory.read(tb.model.sampler_address(2), 32))
                current.filter = 2 if current.filter == 1 else 1
                current.wrap_u = (current.wrap_u + 1) % 3
                memory.write(tb.model.sampler_address(2), current.pack())

        in_flight = len(tb.scoreboard.outstanding)
        tb.scoreboard.open_window(mask, memory_change=rewrite)
        await tb.invalidate(mask)
        tb.scoreboard.close_window(mask)
        tb.log.info("%s invalidate with %d quads in flight", change, in_flight)
        await tb.drain()
        window = [done for done in tb.scoreboard.completed[-150:] if done.matched == 1]
        tb.log.info("%d quads saw the new state inside the window", len(window))
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_texel_invalidate_in_flight(dut):
    """Texels are rewritten and invalidated with quads and fills in flight; each quad reads one line."""
    tb = CptTb(dut, "texel_invalidate_in_flight", latency=160)
    await tb.start()
    tb.axi.reorder = True
    tb.axi.jitter = 60
    width = height = 64
    texture = tb.add_texture(0, width, height, textures.noise("texel_invalidate_old"), levels=1)
    tb.add_sampler(0, filter=1)
    tb.add_sampler(1, filter=0)
    for round_index in range(3):
        for _ in range(160):
            tile_x, tile_y = tb.rng.randrange(16), tb.rng.randrange(16)
            # footprint inside one tile, so one line per quad
            x = 4 * tile_x + tb.rng.uniform(0.5, 1.5)
            y = 4 * tile_y + tb.rng.uniform(0.5, 1.5)
            tb.send(quad(x / width, y / height, (1.0 / width, 0.0), (0.0, 1.0 / height), smp=tb.rng.randrange(2)))
        await tb.cycles(tb.rng.randrange(150, 400))
        fills_pending = len(tb.axi.pending)
        in_flight = len(tb.scoreboard.outstanding)
        generator = textures.noise(f"texel_invalidate_new_{round_index}")

        def rewrite(memory, generator=generator):
            memory.write(texture.level_start(0, 0), tiled_bytes(generator(0, 0, width, height), 4))

        tb.scoreboard.open_window(INVALIDATE_TEXELS, memory_change=rewrite)
        await tb.invalidate(INVALIDATE_TEXELS)
        tb.scoreboard.close_window(INVALIDATE_TEXELS)
        tb.log.info("round %d: texel invalidate with %d quads and %d fills in flight", round_index, in_flight, fills_pending)
        assert in_flight and fills_pending, "the invalidate did not meet quads and fills in flight"
        await tb.drain()
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_table_base_write_under_traffic(dut):
    """TEX_BASE moves to a second table under traffic and is followed by a texture descriptor invalidate."""
    tb = CptTb(dut, "table_base_write_under_traffic", latency=120)
    await tb.start()
    tb.driver.gap_probability = 0.3
    tb.add_texture(1, 16, 16, textures.checkerboard(cell=2), levels=5)
    tb.add_sampler(0, filter=2)
    second_table = 0x80_0040_0000
    first_table = tb.model.tex_base
    tb.model.tex_base = second_table >> 8
    tb.add_texture(1, 16, 16, textures.brick(seed="second_table"), levels=5)
    tb.model.tex_base = first_table
    for base in (second_table >> 8, first_table):
        for _ in range(150):
            tb.send(random_quad(tb.rng, 16, 16, tex=1, smp=0, levels=5))
        await tb.cycles(tb.rng.randrange(100, 250))

        def move(model, base=base):
            model.tex_base = base

        tb.scoreboard.open_window(INVALIDATE_TEXTURES, register_change=move)
        await tb.apb_write(REG_TEX_BASE, base)
        await tb.invalidate(INVALIDATE_TEXTURES)
        tb.scoreboard.close_window(INVALIDATE_TEXTURES)
        await tb.drain()
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_parameter_write_under_traffic(dut):
    """Parameter sets are rewritten while quads that select them are in flight; quads accepted before a write completes may use either value."""
    tb = CptTb(dut, "parameter_write_under_traffic", latency=100)
    await tb.start()
    tb.driver.gap_probability = 0.2
    tb.add_texture(0, 32, 32, textures.curved_line(), levels=6)
    for index in range(4):
        tb.add_sampler(index, filter=3, parameter_set=index, max_probes=8)
    for _ in range(200):
        tb.send(random_quad(tb.rng, 32, 32, tex=0, smp=tb.rng.randrange(4), levels=6))
    values = [0x9264A4F8, 0x10040100, 0x8FF3FCFF, 0x00100401]
    for step in range(12):
        await tb.cycles(tb.rng.randrange(5, 30))
        address, value = REG_PARAM + 4 * (step % 4), values[step % 4]
        tb.scoreboard.open_window(0, register_change=lambda model, address=address, value=value: model.apb_write(address, value))
        await tb.apb_write(address, value)
        tb.scoreboard.close_window(0)
    await tb.drain()
    for index in range(4):
        await tb.apb_read(REG_PARAM + 4 * index, tb.model.params[index])
    await tb.finish()


async def wait_for_read(tb, read_id, count_before, limit=2000):
    for _ in range(limit):
        if sum(1 for entry in tb.axi.log if entry[1] == read_id) > count_before:
            return
        await tb.cycles(1)
    raise AssertionError(f"no read with id {read_id} was issued")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_descriptor_read_in_flight_not_kept(dut):
    """A descriptor read in flight at an invalidate serves its waiting quad but is not kept for later quads."""
    from axi_memory import SAMPLER_ID, TEXTURE_ID

    tb = CptTb(dut, "descriptor_read_in_flight", latency=300)
    await tb.start()
    old = tb.add_texture(7, 16, 16, textures.checkerboard(cell=2, colour0=textures.rgba(255, 0, 0), colour1=textures.rgba(0, 255, 0)), levels=1)
    new = tb.add_texture(8, 16, 16, textures.checkerboard(cell=2, colour0=textures.rgba(0, 0, 255), colour1=textures.rgba(255, 255, 0)), levels=1)
    tb.add_sampler(3, filter=1)
    tb.add_sampler(4, filter=0, wrap_u=1)
    cases = (("texture", TEXTURE_ID, INVALIDATE_TEXTURES), ("sampler", SAMPLER_ID, INVALIDATE_SAMPLERS))
    for name, read_id, mask in cases:
        await tb.invalidate(mask)
        before = sum(1 for entry in tb.axi.log if entry[1] == read_id)
        tb.send(quad(0.3, 0.3, (0.02, 0.0), (0.0, 0.02), tex=7, smp=3))
        await wait_for_read(tb, read_id, before)

        def rewrite(memory, name=name):
            if name == "texture":
                current = memory.read(tb.model.texture_address(7), 64)
                memory.write(tb.model.texture_address(7), new.pack() if current == old.pack() else old.pack())
            else:
                memory.write(tb.model.sampler_address(3), memory.read(tb.model.sampler_address(4), 32))

        tb.scoreboard.open_window(mask, memory_change=rewrite)
        await tb.invalidate(mask)
        tb.scoreboard.close_window(mask)
        assert tb.axi.pending, "the descriptor read completed before the invalidate"
        for _ in range(3):
            tb.send(quad(0.3, 0.3, (0.02, 0.0), (0.0, 0.02), tex=7, smp=3))
        await tb.drain()
        after = sum(1 for entry in tb.axi.log if entry[1] == read_id) - before
        tb.log.info("%s: %d descriptor reads", name, after)
        assert after == 2, f"{name}: {after} descriptor reads, expected the one in flight and one after the invalidate"
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_texel_fill_in_flight_not_kept(dut):
    """A fill in flight at a texel invalidate serves the quads holding its line; a quad after the invalidate refetches."""
    tb = CptTb(dut, "texel_fill_in_flight", latency=300)
    await tb.start()
    width = height = 16
    texture = tb.add_texture(0, width, height, textures.noise("fill_in_flight_old"), levels=1)
    tb.add_sampler(0, filter=1)
    tb.send(quad(0.9, 0.9, (0.5 / width, 0.0), (0.0, 0.5 / height)))
    await tb.drain()
    for round_index in range(3):
        fills_before = len(tb.axi.fills())
        tile_x = round_index
        request = quad((4 * tile_x + 1.2) / width, 1.3 / height, (0.5 / width, 0.0), (0.0, 0.5 / height))
        tb.send(request)
        for _ in range(2000):
            if len(tb.axi.fills()) > fills_before:
                break
            await tb.cycles(1)
        generator = textures.noise(f"fill_in_flight_new_{round_index}")

        def rewrite(memory, generator=generator):
            memory.write(texture.level_start(0, 0), tiled_bytes(generator(0, 0, width, height), 4))

        tb.scoreboard.open_window(INVALIDATE_TEXELS, memory_change=rewrite)
        await tb.invalidate(INVALIDATE_TEXELS)
        tb.scoreboard.close_window(INVALIDATE_TEXELS)
        assert tb.axi.pending, "the fill completed before the invalidate"
        for _ in range(3):
            tb.send(quad((4 * tile_x + 1.2) / width, 1.3 / height, (0.5 / width, 0.0), (0.0, 0.5 / height)))
        await tb.drain()
        line = texture.texel_address(0, 0, 4 * tile_x + 1, 1) // 64
        fills = [entry for entry in tb.axi.fills()[fills_before:] if entry[2] // 64 == line]
        assert len(fills) == 2, f"line {line:#x} was filled {len(fills)} times, expected the fill in flight and one refetch"
    await tb.finish()
