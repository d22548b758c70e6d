import cocotb

from cases import cubes, textures
from cpt_tb import CptTb
from elements import add_element_texture
from model import (
    INVALIDATE_SAMPLERS,
    INVALIDATE_TEXELS,
    INVALIDATE_TEXTURES,
    REG_PARAM,
    REG_TEX_BASE,
    SamplerDescriptor,
)
from cpt_tb import tiled_bytes
from model.descriptors import TYPE_CUBE
from model.formats import FORMAT_BC1, FORMAT_BC3, FORMAT_RGBA8_UNORM
from model.memory import LINE_BYTES
from quads import quad, random_cube_quad, random_quad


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


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_descriptor_read_in_flight_not_kept(dut):
    """A descriptor read in flight at an invalidate serves its waiting quad but is not kept for later quads."""
    from descriptor_reads import descriptor_reads

    tb = CptTb(dut, "descriptor_read_in_flight", latency=300)
    await tb.start()
    old = tb.add_texture(7, 16, 16, textures.checkerboard(cell=2, colour0=textures.rgba(255, 0, 0), colour1=textures.rgba(0, 255, 0)), levels=1)
    new = tb.add_texture(8, 16, 16, textures.checkerboard(cell=2, colour0=textures.rgba(0, 0, 255), colour1=textures.rgba(255, 255, 0)), levels=1)
    tb.add_sampler(3, filter=1)
    tb.add_sampler(4, filter=0, wrap_u=1)
    cases = (("texture", INVALIDATE_TEXTURES), ("sampler", INVALIDATE_SAMPLERS))
    for name, mask in cases:
        await tb.invalidate(mask)
        since = len(tb.axi.log)
        tb.send(quad(0.3, 0.3, (0.02, 0.0), (0.0, 0.02), tex=7, smp=3))
        for _ in range(400):
            if any(read.kind == name for read in descriptor_reads(tb, since)):
                break
            await tb.cycles(1)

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
        after = sum(1 for read in descriptor_reads(tb, since) if read.kind == name)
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


def rewrite_elements(memory, texture, fmt, generator, layers):
    """New level 0 element codes for the given layers of a texture, one element at a time."""
    step = 4 if fmt in (FORMAT_BC1, FORMAT_BC3) else 1
    size = {FORMAT_BC1: 8, FORMAT_BC3: 16}.get(fmt, 4)
    width, height = texture.level_size(0)
    for layer in layers:
        codes = generator(0, layer, width, height)
        for ey in range(len(codes)):
            for ex in range(len(codes[0])):
                memory.write(texture.texel_address(0, layer, ex * step, ey * step), int(codes[ey][ex]).to_bytes(size, "little"))


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_invalidate_cube_and_block_quads_in_flight(dut):
    """Texel and descriptor invalidates while cube quads (RGBA8 and BC1 faces) and BC3 and BC1 2D quads are queued;
    every response is checked, and the quads sent again afterwards refetch their lines and descriptors."""
    tb = CptTb(dut, "invalidate_cube_and_block_in_flight", latency=160)
    await tb.start()
    tb.axi.reorder = True
    tb.axi.jitter = 60
    tb.driver.gap_probability = 0.2
    shapes = {
        0: (FORMAT_RGBA8_UNORM, 16, TYPE_CUBE, cubes.face_rgba8),
        1: (FORMAT_BC1, 16, TYPE_CUBE, cubes.face_bc1),
        2: (FORMAT_BC3, 32, 0, lambda seed: textures.block_noise("bc3", seed)),
        3: (FORMAT_BC1, 24, 0, lambda seed: textures.block_noise("bc1", seed)),
    }
    placed = {}
    for tex, (fmt, size, kind, pattern) in shapes.items():
        layers = 6 if kind == TYPE_CUBE else 1
        placed[tex] = add_element_texture(tb, tex, size, size, pattern(f"invalidate_in_flight_{tex}"), fmt, kind=kind, layers=layers)
    # a spare cube descriptor swapped in for texture 0
    add_element_texture(tb, 9, 16, 16, cubes.face_rgba8("invalidate_in_flight_spare"), FORMAT_RGBA8_UNORM, kind=TYPE_CUBE, layers=6)
    descriptors = {tex: tb.memory.read(tb.model.texture_address(tex), 64) for tex in (0, 9)}
    for index, (filter_mode, max_probes) in enumerate(((1, 1), (2, 1), (3, 8), (0, 1))):
        tb.add_sampler(index, filter=filter_mode, max_probes=max_probes)

    def traffic_quad(tex, smp):
        fmt, size, kind, _ = shapes[tex]
        if kind == TYPE_CUBE:
            return random_cube_quad(tb.rng, size, tex, smp, size.bit_length())
        return random_quad(tb.rng, size, size, tex=tex, smp=smp, levels=size.bit_length())

    def traffic(count):
        return [traffic_quad(tb.rng.randrange(4), tb.rng.randrange(4)) for _ in range(count)]

    rounds = (("texels", INVALIDATE_TEXELS), ("textures", INVALIDATE_TEXTURES), ("all", INVALIDATE_TEXELS | INVALIDATE_TEXTURES | INVALIDATE_SAMPLERS))
    for round_index, (name, mask) in enumerate(rounds):
        # warm descriptors and a cold texel cache, so that the round's quads queue behind fills
        for tex in shapes:
            for smp in range(4):
                tb.send(traffic_quad(tex, smp))
        await tb.drain()
        await tb.invalidate(INVALIDATE_TEXELS)
        requests = traffic(140)
        for request in requests:
            tb.send(request)
        for _ in range(600):
            cube_in_flight = sum(1 for entry in tb.scoreboard.outstanding if entry.request.tex in (0, 1))
            block_in_flight = sum(1 for entry in tb.scoreboard.outstanding if entry.request.tex in (1, 2, 3))
            if cube_in_flight >= 8 and block_in_flight >= 8 and tb.axi.pending:
                break
            await tb.cycles(1)
        in_flight = len(tb.scoreboard.outstanding)
        fills_pending = len(tb.axi.pending)

        def change(memory, name=name, round_index=round_index):
            if name in ("texels", "all"):
                for tex, (fmt, size, kind, pattern) in shapes.items():
                    layers = [round_index % 6, (round_index + 3) % 6] if kind == TYPE_CUBE else [0]
                    rewrite_elements(memory, placed[tex], fmt, pattern(f"invalidate_in_flight_{tex}_new_{round_index}"), layers)
            if name in ("textures", "all"):
                current = memory.read(tb.model.texture_address(0), 64)
                memory.write(tb.model.texture_address(0), descriptors[9] if current == descriptors[0] else descriptors[0])

        tb.scoreboard.open_window(mask, memory_change=change)
        await tb.invalidate(mask)
        tb.scoreboard.close_window(mask)
        fills_at_invalidate = len(tb.axi.fills())
        reads_at_invalidate = len(tb.axi.log)
        tb.log.info("%s invalidate with %d quads (%d cube, %d BC) and %d fills in flight", name, in_flight, cube_in_flight,
                    block_in_flight, fills_pending)
        assert cube_in_flight and block_in_flight and fills_pending, "the invalidate did not meet cube quads, BC quads and fills in flight"
        await tb.drain()

        # the same quads again: every line they read and every descriptor they use is fetched after the invalidate
        again = requests[:30]
        for request in again:
            tb.send(type(request)(**request.__dict__))
        await tb.drain()
        traces = [done.trace for done in tb.scoreboard.completed[-len(again):]]
        needed = {line for trace in traces if trace is not None and not trace.error for line in trace.lines}
        fetched = {entry[2] // LINE_BYTES for entry in tb.axi.fills()[fills_at_invalidate:]}
        missing = needed - fetched
        assert not missing, f"{name}: {len(missing)} lines read after the invalidate were never fetched again, first {min(missing):#x}"
        if mask & INVALIDATE_TEXTURES:
            from descriptor_reads import descriptor_reads

            addresses = {read.address for read in descriptor_reads(tb, reads_at_invalidate) if read.kind == "texture"}
            used = {tb.model.texture_address(request.tex) for request in again}
            assert used <= addresses, f"{name}: texture descriptors {sorted(used - addresses)} were not read again"
    await tb.finish()


async def invalidate_miss_round(tb, kind, index, old, new):
    """Quads on ``index`` miss and merge onto its read, the descriptor is rewritten and invalidated before the read returns."""
    from descriptor_reads import assert_id_table, pending_burst, reads_of, wait_for_reads

    texture = kind == "texture"
    mask = INVALIDATE_TEXTURES if texture else INVALIDATE_SAMPLERS
    address = tb.model.texture_address(index) if texture else tb.model.sampler_address(index)
    await tb.invalidate(mask)
    since = len(tb.axi.log)
    first = len(tb.scoreboard.completed)

    def request(place):
        u = (3.3 + place) / 16
        return quad(u, 0.4, (0.9 / 16, 0.0), (0.0, 0.7 / 16), tex=index if texture else 7, smp=index if not texture else 3)

    for place in range(4):
        tb.send(request(place))
    await wait_for_reads(tb, lambda: reads_of(tb, kind, index, since))
    await tb.cycles(20)

    def rewrite(memory):
        current = memory.read(address, len(old))
        memory.write(address, new if current == old else old)

    tb.scoreboard.open_window(mask, memory_change=rewrite)
    await tb.invalidate(mask)
    tb.scoreboard.close_window(mask)
    assert pending_burst(tb, address), f"{kind} {index}: the read returned before the invalidate"
    for place in range(4):
        tb.send(request(place))
    await tb.drain()
    done = tb.scoreboard.completed[first:]
    before = [entry.matched for entry in done[:4]]
    assert before == sorted(before), f"{kind} {index}: a quad used the old descriptor after one that used the new one ({before})"
    reads = reads_of(tb, kind, index, since)
    tb.log.info("%s %d: quads accepted before the invalidate used %s, %d reads", kind, index,
                ["old" if match == 0 else "new" for match in before], len(reads))
    assert len(reads) == 2, f"{kind} {index}: {len(reads)} reads, expected the one in flight and one after the invalidate"
    assert reads[1].cycle > tb.last_apb_complete, f"{kind} {index}: the second read came before the invalidate completed"
    assert_id_table(tb, since)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_invalidate_between_miss_and_return(dut):
    """Quads merged onto a descriptor read in flight, the descriptor rewritten and invalidated before the read returns."""
    tb = CptTb(dut, "invalidate_between_miss_and_return", latency=400)
    await tb.start()
    red = textures.checkerboard(cell=2, colour0=textures.rgba(255, 0, 0), colour1=textures.rgba(0, 255, 0))
    blue = textures.checkerboard(cell=2, colour0=textures.rgba(0, 0, 255), colour1=textures.rgba(255, 255, 0))
    old = tb.add_texture(7, 16, 16, red, levels=1)
    new = tb.add_texture(8, 16, 16, blue, levels=1)
    tb.add_sampler(3, filter=1)
    point = tb.add_sampler(4, filter=0, wrap_u=1)
    bilinear = SamplerDescriptor.unpack(tb.memory.read(tb.model.sampler_address(3), 32))
    await invalidate_miss_round(tb, "texture", 7, old.pack(), new.pack())
    await invalidate_miss_round(tb, "sampler", 3, bilinear.pack(), point.pack())
    await tb.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_invalidate_between_failed_read_and_head(dut):
    """A descriptor read fails while its quad waits behind an older quad's slower read, and an invalidate comes before it reaches the head."""
    from descriptor_reads import assert_id_table, error_prefix, pending_burst, reads_of, shared_samplers, shared_textures, wait_for_reads

    tb = CptTb(dut, "invalidate_between_failed_read_and_head", latency=160)
    await tb.start()
    shared_textures(tb, [0, 50, 51])
    shared_samplers(tb, [0, 50, 51])
    for place in range(4):
        tb.send(quad((3.3 + place) / 16, 0.4, (0.9 / 16, 0.0), (0.0, 0.7 / 16), tex=0, smp=0))
    await tb.drain()
    for kind, mask in (("texture", INVALIDATE_TEXTURES), ("sampler", INVALIDATE_SAMPLERS)):
        texture = kind == "texture"

        def request(index, place):
            fields = dict(tex=index, smp=0) if texture else dict(tex=0, smp=index)
            return quad((3.3 + place) / 16, 0.4, (0.9 / 16, 0.0), (0.0, 0.7 / 16), **fields)

        slow = tb.model.texture_address(50) if texture else tb.model.sampler_address(50)
        failing = tb.model.texture_address(51) if texture else tb.model.sampler_address(51)
        await tb.invalidate(mask)
        since = len(tb.axi.log)
        first = len(tb.scoreboard.completed)
        tb.axi.inject(failing, count=1)
        tb.send(request(50, 0))
        tb.send(request(51, 1), expect="error")
        for place in range(3):
            tb.send(request(51, place + 2), expect="either")

        # the older quad's read is held back, so the failed read returns while its quad is not at the head
        await wait_for_reads(tb, lambda: pending_burst(tb, slow) is not None)
        pending_burst(tb, slow).due_cycle += 400
        await wait_for_reads(tb, lambda: reads_of(tb, kind, 51, since) and pending_burst(tb, failing) is None
                             and failing not in [burst.address for burst in tb.axi.in_flight.values()], limit=1000)
        assert pending_burst(tb, slow) is not None, f"{kind}: the older read returned before the failed one"
        tb.scoreboard.open_window(mask)
        await tb.invalidate(mask)
        tb.scoreboard.close_window(mask)
        complete = tb.last_apb_complete
        assert pending_burst(tb, slow) is not None, f"{kind}: the older read returned before the invalidate"
        for place in range(2):
            tb.send(request(51, place + 5))
        await tb.drain()
        done = tb.scoreboard.completed[first:]
        flags = [entry.response.error for entry in done[1:5]]
        assert not done[0].response.error and flags[0], f"{kind}: errors {[entry.response.error for entry in done]}"
        assert error_prefix(flags[1:]), f"{kind}: errors of the quads after the failed read are not a prefix: {flags[1:]}"
        assert not any(entry.response.error for entry in done[5:]), f"{kind}: a quad accepted after the invalidate got an error"
        later = [read for read in reads_of(tb, kind, 51, since) if read.cycle > complete]
        tb.log.info("%s: %d quads merged onto the failed read, %d reads of the index after the invalidate", kind, sum(flags[1:]), len(later))
        assert len(later) == 1, f"{kind}: {len(later)} reads of index 51 after the invalidate, expected one"
        assert_id_table(tb, since)
        await tb.apb_write(0x014, 0x1F)
    await tb.finish()
