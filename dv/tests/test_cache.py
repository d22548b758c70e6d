import dataclasses

import cocotb

from cache_replay import CacheReplay, observed_stream, save_stream
from cases import textures
from cpt_tb import CptTb, signal_int
from lengths import by_length
from model import INVALIDATE_SAMPLERS, INVALIDATE_TEXELS, INVALIDATE_TEXTURES, REG_STATUS
from descriptor_reads import assert_id_table, descriptor_reads
from collections import Counter

from model.cache import footprints, passes, set_key
from model.descriptors import FILTER_ANISOTROPIC, FILTER_BILINEAR, FILTER_POINT, FILTER_TRILINEAR
from model.formats import FORMAT_RGBA16F, FORMAT_RGBA8_UNORM
from model.memory import RESP_DECERR, RESP_SLVERR
from model.texel import WRAP_MIRROR, WRAP_REPEAT
from quads import point_quad, quad, random_quad


def centre(x, y, width, height):
    return (x + 0.5) / width, (y + 0.5) / height


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_cold_footprints_across_tile_corners(dut):
    """Every lane's bilinear footprint straddles a tile corner, on a cold cache, so each lane needs four lines."""
    tb = CptTb(dut, "cold_tile_corners", latency=160)
    await tb.start()
    tb.axi.reorder = True
    tb.axi.interleave = True
    width, height = 64, 32
    tb.add_texture(0, width, height, textures.noise("cold_tile_corners"))
    tb.add_sampler(0, filter=1)
    tb.add_sampler(1, filter=2, wrap_u=1, wrap_v=1)
    await tb.invalidate(INVALIDATE_TEXELS)
    for smp in (0, 1):
        for corner in range(6):
            cx, cy = 4 * (1 + 2 * corner), 4 * (1 + corner % 3)
            # lanes one tile apart, each exactly at a tile corner plus a small offset
            u, v = (cx + 0.1) / width, (cy - 0.2) / height
            tb.send(quad(u, v, (4.0 / width, 0.0), (0.0, 4.0 / height), smp=smp))
        await tb.drain()
        await tb.invalidate(INVALIDATE_TEXELS)
    lines = {entry[2] for entry in tb.axi.fills()}
    tb.log.info("%d fills for %d distinct lines", len(tb.axi.fills()), len(lines))
    await tb.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_hit_under_miss(dut):
    """Hitting quads behind a missing quad are looked up under the miss and return right after it."""
    tb = CptTb(dut, "hit_under_miss", latency=160)
    await tb.start()
    width = height = 64
    tb.add_texture(0, width, height, textures.brick(seed="hit_under_miss"), levels=1)
    tb.add_sampler(0, filter=1)
    warm = [quad(*centre(4 * i + 1, 1, width, height), (0.5 / width, 0), (0, 0.5 / height)) for i in range(8)]
    for request in warm:
        tb.send(request)
    await tb.drain()
    fills_before = len(tb.axi.fills())
    tb.send(quad(*centre(9, 41, width, height), (0.5 / width, 0), (0, 0.5 / height)))
    for index in range(24):
        tb.send(quad(*centre(4 * (index % 8) + 1, 1, width, height), (0.5 / width, 0), (0, 0.5 / height)))
    await tb.drain()
    assert len(tb.axi.fills()) == fills_before + 1, "hitting quads caused fills"
    miss, *hits = tb.scoreboard.completed[-25:]
    spread = hits[-1].transfer_cycle - miss.transfer_cycle
    tb.log.info("miss returned at %d, 24 hits within %d cycles after it", miss.transfer_cycle, spread)
    assert spread <= 24 + 4, f"hits behind the miss took {spread} cycles after it, not looked up under the miss"
    await tb.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_four_ways_of_a_set(dut):
    """Five textures map texel (0, 0) to one set and tag bank: four ways hold four lines, the fifth evicts one."""
    tb = CptTb(dut, "four_ways_of_a_set", latency=100)
    await tb.start()
    for index in range(5):
        tb.add_texture(index, 8, 8, textures.noise(f"four_ways_{index}"), levels=1)
    tb.add_sampler(0, filter=0)
    for index in range(4):
        tb.send(point_quad(0.05, 0.05, tex=index))
    await tb.drain()
    fills = len(tb.axi.fills())
    for _ in range(3):
        for index in range(4):
            tb.send(point_quad(0.1, 0.1, tex=index))
    await tb.drain()
    assert len(tb.axi.fills()) == fills, "four lines of one set did not stay resident"
    for _ in range(4):
        for index in range(5):
            tb.send(point_quad(0.05 + 0.01 * index, 0.05, tex=index))
    # all five held by quads in flight at once while memory is slow
    tb.axi.latency = 400
    for index in (4, 3, 2, 1, 0, 4, 0):
        tb.send(point_quad(0.2, 0.2, tex=index))
    await tb.finish()


async def stalled_phase(tb, requests, cycles=1500):
    """Send requests with memory stalled, report STATUS and fills in flight, then let memory run and drain."""
    tb.axi.paused = True
    for request in requests:
        tb.send(request)
    ready_low = 0
    for _ in range(cycles):
        await tb.cycles(1)
        if signal_int(tb.dut.req_ready) == 0:
            ready_low += 1
    status = await tb.apb_read(REG_STATUS)
    accepted = len(tb.scoreboard.outstanding)
    fills = len(tb.axi.pending)
    tb.axi.paused = False
    await tb.drain()
    return status & 0xFF, (status >> 8) & 1, accepted, fills, ready_low


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_slot_table_and_pending_queue_full(dut):
    """Memory stalls under many quads: the slot table fills, the pending queue fills with two-pass quads, fill trackers run out."""
    tb = CptTb(dut, "slots_and_pending_full", latency=160)
    await tb.start()
    tb.watchdog_cycles = 20000
    width = height = 256
    tb.add_texture(0, width, height, textures.noise("slots_full"), levels=1)
    tb.add_texture(1, 12, 12, textures.noise("pending_full"), levels=1)
    tb.add_sampler(0, filter=1)
    # warm both descriptors, away from the lines used below
    tb.send(point_quad(0.5, 0.5))
    tb.send(point_quad(0.9, 0.9, tex=1))
    await tb.drain()

    # 40 lines shared by 300 quads: slots run out before anything else
    requests = [quad(*centre(4 * (index % 40) + 1, 1, width, height), (0.5 / width, 0.0), (0.0, 0.5 / height)) for index in range(300)]
    slots, busy, accepted, fills, ready_low = await stalled_phase(tb, requests)
    tb.log.info("shared lines: STATUS %d slots, busy %d, %d quads accepted, %d fills pending, req_ready low %d cycles",
                slots, busy, accepted, fills, ready_low)
    assert busy == 1 and ready_low > 0
    assert slots == accepted == 192, f"slot table stalled at {accepted} quads (STATUS {slots}), expected 192"

    # corner-placed quads on the repeat seam of a 12-texel texture, more of them than pending queue entries
    requests = [quad(tb.rng.uniform(-0.3, 0.3) / 12, tb.rng.uniform(1.5, 2.5) / 12, (0.2 / 12, 0.0), (0.0, 0.2 / 12), tex=1)
                for _ in range(300)]
    slots, busy, accepted, fills, ready_low = await stalled_phase(tb, requests)
    tb.log.info("seam quads: STATUS %d slots, %d quads accepted, %d fills pending, req_ready low %d cycles", slots, accepted, fills, ready_low)
    assert ready_low > 0 and accepted > 96, f"only {accepted} seam quads were accepted with memory stalled"

    # distinct lines over all tag banks: fill trackers run out
    requests = [quad(*centre(4 * (index % 16) + 1, 4 * (index // 16) + 129, width, height), (0.5 / width, 0.0), (0.0, 0.5 / height))
                for index in range(300)]
    slots, busy, accepted, fills, ready_low = await stalled_phase(tb, requests)
    tb.log.info("distinct lines: STATUS %d slots, %d quads accepted, %d fills pending, req_ready low %d cycles", slots, accepted, fills, ready_low)
    assert fills <= 96 and ready_low > 0
    await tb.finish()
    await tb.apb_read(REG_STATUS, 0)


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_descriptor_miss_back_to_back(dut):
    """Back-to-back requests behind descriptor misses: one read per entry, every response in order."""
    tb = CptTb(dut, "descriptor_miss_back_to_back", latency=120)
    await tb.start()
    for index in range(8):
        tb.add_texture(index, 16, 8, textures.curved_line(), levels=3)
        tb.add_texture(index + 64, 8, 16, textures.checkerboard(cell=2), levels=3)
    for index in range(4):
        tb.add_sampler(index, filter=index % 3, wrap_u=index % 3)
        tb.add_sampler(index + 64, filter=2, wrap_v=1)
    for round_index in range(2):
        await tb.invalidate(INVALIDATE_TEXTURES | INVALIDATE_SAMPLERS)
        since = len(tb.axi.log)
        sequence = []
        for index in range(40):
            tex = [0, 0, 0, 1, 2, 2, 3, 64, 64, 0, 5, 6, 7, 69][index % 14]
            smp = [0, 0, 1, 64, 1, 2, 3][index % 7]
            sequence.append((tex, smp))
            tb.send(random_quad(tb.rng, 16, 16, tex=tex, smp=smp, levels=3))
        await tb.drain()
        # fewer than 64 indices of a kind since the invalidate, so each is read once, at its first use
        assert_id_table(tb, since)
        for kind, position in (("texture", 0), ("sampler", 1)):
            used = [pair[position] for pair in sequence]
            expected = list(dict.fromkeys(used))
            reads = [read.index for read in descriptor_reads(tb, since) if read.kind == kind]
            tb.log.info("round %d: %d %s descriptor reads of %d indices", round_index, len(reads), kind, len(expected))
            assert sorted(reads) == sorted(expected), f"{kind} descriptor reads {reads}, expected one of each of {expected}"
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_output_backpressure(dut):
    """resp_ready is held low for long stretches so the return path and then the slot table fill."""
    tb = CptTb(dut, "output_backpressure", latency=60)
    await tb.start()
    width = height = 32
    tb.add_texture(0, width, height, textures.text(), levels=6)
    tb.add_sampler(0, filter=2)
    tb.add_sampler(1, filter=1, wrap_u=1, wrap_v=1)
    for _ in range(400):
        tb.send(random_quad(tb.rng, width, height, smp=tb.rng.randrange(2), levels=6))
    ready_low = 0
    for phase in range(8):
        tb.monitor.ready_probability = 0.0 if phase % 2 == 0 else 0.3
        for _ in range(400):
            await tb.cycles(1)
            if signal_int(dut.req_ready) == 0:
                ready_low += 1
    tb.monitor.ready_probability = 0.5
    await tb.finish()
    tb.log.info("req_ready low for %d cycles under output backpressure", ready_low)
    assert ready_low > 0, "req_ready never dropped while responses were held"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_axi_backpressure_and_interleave(dut):
    """arready mostly low, bursts of different IDs interleaved beat by beat and returned out of order."""
    tb = CptTb(dut, "axi_backpressure_and_interleave", latency=40)
    await tb.start()
    tb.axi.ar_ready_probability = 0.15
    tb.axi.interleave = True
    tb.axi.jitter = 200
    width, height = 64, 48
    tb.add_texture(0, width, height, textures.brick(seed="axi_backpressure"))
    tb.add_sampler(0, filter=2)
    tb.add_sampler(1, filter=1, wrap_u=1, wrap_v=1)
    await tb.invalidate(INVALIDATE_TEXELS)
    for _ in range(200):
        tb.send(random_quad(tb.rng, width, height, smp=tb.rng.randrange(2), levels=7))
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_aliased_element_sizes(dut):
    """An RGBA8 and an RGBA16F descriptor on one buffer, quads interleaved so that each size looks up lines the other is filling."""
    tb = CptTb(dut, "aliased_element_sizes", latency=160)
    await tb.start()
    tb.axi.reorder = True
    wide = tb.add_texture(0, 16, 16, textures.noise64("aliased_element_sizes"), fmt=FORMAT_RGBA16F, levels=1)
    narrow = tb.add_texture(1, 32, 16, None, fmt=FORMAT_RGBA8_UNORM, levels=1, write=False, base=wide.base * 256)
    tb.add_sampler(0, filter=FILTER_BILINEAR)
    tb.add_sampler(1, filter=FILTER_POINT)
    sizes = {0: (16, 16), 1: (32, 16)}
    shared = 0
    for round_index in range(4):
        await tb.invalidate(INVALIDATE_TEXELS)
        lines = {0: {}, 1: {}}
        for index in range(48):
            tex = index % 2
            width, height = sizes[tex]
            # the first quads of a round sit on line (0, 0) of both layouts
            if index < 8:
                x, y = tb.rng.uniform(0.6, 2.4), tb.rng.uniform(0.6, 1.4)
            else:
                x, y = tb.rng.uniform(0.6, width - 1.6), tb.rng.uniform(0.6, height - 1.6)
            request = tb.send(quad(x / width, y / height, (0.5 / width, 0.0), (0.0, 0.5 / height), tex=tex, smp=round_index % 2))
            twin = tb.model.clone()
            twin.sample(request)
            for footprint in footprints(twin.last_trace):
                for copy in footprint.copies.values():
                    lines[tex][(copy.tag_bank, copy.set, copy.line)] = copy.element_bytes
        await tb.drain()
        shared += len(set(lines[0]) & set(lines[1]))
    tb.log.info("%d lines named with the same tag bank, set and address by both element sizes", shared)
    await tb.finish()
    assert shared > 0, "the two descriptors never met on one tag bank, set and line"


ODD_SIZES = (3, 5, 6, 7, 9, 10, 12, 13)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_random_odd_sizes(dut):
    """Random quads over odd and non-tile-multiple sizes with repeat and mirror wrapping, point to trilinear, under backpressure."""
    tb = CptTb(dut, "random_odd_sizes", latency=120)
    await tb.start()
    tb.driver.gap_probability = 0.2
    tb.monitor.ready_probability = 0.6
    tb.axi.interleave = True
    tb.axi.jitter = 60
    shapes = []
    for index in range(12):
        width, height = tb.rng.choice(ODD_SIZES), tb.rng.choice(ODD_SIZES)
        fmt = FORMAT_RGBA16F if index % 3 == 2 else FORMAT_RGBA8_UNORM
        codes = textures.noise64(f"random_odd_{index}") if fmt == FORMAT_RGBA16F else textures.noise(f"random_odd_{index}")
        tb.add_texture(index, width, height, codes, fmt=fmt)
        shapes.append((index, width, height))
    samplers = []
    for filter_mode in (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR):
        for wrap_u, wrap_v in ((WRAP_REPEAT, WRAP_REPEAT), (WRAP_MIRROR, WRAP_MIRROR), (WRAP_REPEAT, WRAP_MIRROR), (WRAP_MIRROR, WRAP_REPEAT)):
            tb.add_sampler(len(samplers), filter=filter_mode, wrap_u=wrap_u, wrap_v=wrap_v)
            samplers.append(len(samplers))
    corner_placed = 0
    for round_index in range(4):
        for _ in range(150):
            tex, width, height = tb.rng.choice(shapes)
            smp = tb.rng.choice(samplers)
            levels = max(width, height).bit_length()
            if tb.rng.random() < 0.5:
                request = random_quad(tb.rng, width, height, tex=tex, smp=smp, scale_log2=(-3.0, 2.0), levels=levels)
            else:
                # lane 0 within half a texel of a seam on one or both axes
                seam = tb.rng.choice(["u", "v", "both"])
                u = tb.rng.choice([0.0, 1.0, -1.0]) + tb.rng.uniform(-0.6, 0.6) / width if seam != "v" else tb.rng.random()
                v = tb.rng.choice([0.0, 1.0, -1.0]) + tb.rng.uniform(-0.6, 0.6) / height if seam != "u" else tb.rng.random()
                step = tb.rng.choice([0.25, 0.5, 1.0, 1.6])
                request = quad(u, v, (step / width, 0.0), (0.0, step / height), tex=tex, smp=smp,
                               lod=tb.rng.uniform(-0.5, 2.0), lod_explicit=tb.rng.random() < 0.5)
            tb.send(request)
            twin = tb.model.clone()
            twin.sample(request)
            corner_placed += any(footprint.corner_placed for footprint in footprints(twin.last_trace))
        await tb.cycles(tb.rng.randrange(50, 400))
        if round_index == 1:
            await tb.invalidate(INVALIDATE_TEXELS)
    await tb.finish()
    tb.log.info("%d responses, %d quads with a corner-placed footprint", len(tb.scoreboard.completed), corner_placed)
    assert corner_placed > 50, f"only {corner_placed} quads reached a corner-placed footprint"


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def test_long_random_stream_with_evictions(dut):
    """A long random stream over textures that overfill their sets, sent without draining or invalidating, with failed
    fills on lines met for the first time. Data is compared with the model, and the fills and the error flags with every
    outcome that the placement rules, four ways per set (from the architecture) and the fill rules allow."""
    tb = CptTb(dut, "long_random_stream_with_evictions", latency=120)
    await tb.start()
    tb.driver.gap_probability = 0.1
    tb.monitor.ready_probability = 0.8
    tb.axi.interleave = True
    tb.axi.jitter = 40
    shapes = [(64, 64, FORMAT_RGBA8_UNORM), (48, 40, FORMAT_RGBA16F), (13, 9, FORMAT_RGBA8_UNORM), (32, 64, FORMAT_RGBA8_UNORM)]
    for index, (width, height, fmt) in enumerate(shapes):
        codes = textures.noise64 if fmt == FORMAT_RGBA16F else textures.noise
        tb.add_texture(index, width, height, codes(f"long_random_stream_{index}"), fmt=fmt)
    samplers = []
    for filter_mode, wrap_u, wrap_v in ((FILTER_BILINEAR, WRAP_REPEAT, WRAP_REPEAT), (FILTER_TRILINEAR, WRAP_MIRROR, WRAP_REPEAT),
                                        (FILTER_POINT, WRAP_REPEAT, WRAP_MIRROR), (FILTER_ANISOTROPIC, WRAP_REPEAT, WRAP_REPEAT)):
        tb.add_sampler(len(samplers), filter=filter_mode, wrap_u=wrap_u, wrap_v=wrap_v, max_probes=4)
        samplers.append(len(samplers))
    await tb.invalidate(INVALIDATE_TEXELS)
    completed_from = len(tb.scoreboard.completed)
    bursts_from = len(tb.axi.bursts)

    requests = []
    first_use = {}
    looked_up = {}
    corner_placed = 0
    for _ in range(by_length(500, 1000)):
        tex = tb.rng.randrange(len(shapes))
        width, height, _ = shapes[tex]
        request = random_quad(tb.rng, width, height, tex=tex, smp=tb.rng.choice(samplers), span=(-0.2, 1.2),
                              scale_log2=(-2.0, 2.5), levels=max(width, height).bit_length())
        twin = tb.model.clone()
        twin.sample(request)
        for line in twin.last_trace.lines:
            first_use.setdefault(line, len(requests))
        corner_placed += any(footprint.corner_placed for footprint in footprints(twin.last_trace))
        for lookups in passes(twin.last_trace):
            for copy in lookups:
                looked_up.setdefault(set_key(copy), set()).add(copy)
        requests.append(request)
    # the first fill of a line is fetched at its first use, so every injection is used
    injections = []
    for line in tb.rng.sample(sorted(first_use), 16):
        injections.append(tb.axi.inject(line * 64, beat=tb.rng.randrange(2), response=tb.rng.choice([RESP_SLVERR, RESP_DECERR])))
    # a quad may return the error flag; which ones must, and which may, is decided by the replay below
    for request in requests:
        tb.send(request, expect="either")
    await tb.finish()
    assert not tb.axi.injections, "an injected fill error was never used"

    quads, fills = observed_stream(tb, completed_from, bursts_from)
    save_stream("long_random_stream_with_evictions", quads, fills)
    replay = CacheReplay(quads, fills)
    problems = replay.run()
    fetched = Counter(fill.line for fill in fills)
    refetches = sum(count - 1 for count in fetched.values())
    overfilled = sum(1 for copies in looked_up.values() if len(copies) > 4)
    errors = sum(1 for quad_seen in quads if quad_seen.error)
    tb.log.info("%d quads, %d fills, %d lines fetched again, %d sets named more than four copies, %d failed fills, %d error "
                "quads, %d quads with a corner-placed footprint, at most %d outcomes of one set and %d sets replayed together", len(quads),
                len(fills), refetches, overfilled, sum(1 for fill in fills if fill.failed), errors, corner_placed, replay.peak_branches,
                replay.joined_sets)
    for problem in problems[:10]:
        tb.log.error(problem)
    assert not problems, f"{len(problems)} disagreements with the allowed outcomes, first: {problems[0]}"
    assert overfilled > 20 and refetches > 50, "the stream did not evict enough to test the victim rules"
    assert errors > 0 and corner_placed > 0, "no quad saw a failed fill or no footprint was corner-placed"

    # the replay must reject a missing first fill and an error quad turned into a good one
    assert CacheReplay(quads, fills[1:]).run(), "the replay accepts the stream without its first fill"
    flipped = next(index for index, quad_seen in enumerate(quads) if quad_seen.error)
    changed = list(quads)
    changed[flipped] = dataclasses.replace(quads[flipped], error=False)
    assert CacheReplay(changed, fills).run(), "the replay accepts an error quad turned into a good one"
