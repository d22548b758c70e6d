import copy
import dataclasses

import cocotb

from cache_replay import CacheReplay, observed_stream, save_stream
from descriptor_reads import reads_of
from cases import textures
from cpt_tb import CptTb
from lengths import by_length
from model import (
    ERROR_FILL,
    ERROR_SMP_INVALID,
    ERROR_SMP_READ,
    ERROR_TEX_INVALID,
    ERROR_TEX_READ,
    INVALIDATE_TEXELS,
    REG_ERROR,
    TextureDescriptor,
)
from model.descriptors import FILTER_ANISOTROPIC, FILTER_TRILINEAR
from model.cache import footprints
from model.formats import FORMAT_RGBA16F, FORMAT_RGBA8_UNORM
from model.memory import LINE_BYTES, RESP_DECERR, RESP_SLVERR
from model.texel import WRAP_MIRROR, WRAP_REPEAT
from quads import point_quad, quad, random_quad

RESPONSES = (("slverr", RESP_SLVERR), ("decerr", RESP_DECERR))


def texel_centre(x, y, width, height):
    return (x + 0.5) / width, (y + 0.5) / height


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_descriptor_checks(dut):
    tb = CptTb(dut, "descriptor_checks", latency=40)
    await tb.start()
    good = tb.add_texture(0, 8, 8, textures.noise("descriptor_checks"))
    tb.add_sampler(0, filter=1)

    def texture_variant(index, **changes):
        fields = dict(base=good.base, width=good.width, height=good.height, fmt=good.fmt, kind=good.kind, levels=good.levels,
                      layers=good.layers, layer_stride=good.layer_stride, level_offsets=list(good.level_offsets))
        fields.update(changes)
        tb.memory.write(tb.model.texture_address(index), TextureDescriptor(**fields).pack())

    bad_textures = {
        1: dict(valid=False),
        2: dict(fmt=11),
        3: dict(fmt=31),
        4: dict(kind=3),
        5: dict(levels=0),
        6: dict(levels=5),
        7: dict(kind=2, width=8, height=4, layers=6, levels=3),
        8: dict(kind=2, layers=5),
        9: dict(levels=15, width=8192, height=1),
    }
    good_textures = {
        10: dict(levels=4),
        11: dict(width=1, height=1, levels=1),
        12: dict(width=16, height=2, levels=5),
        13: dict(kind=1, layers=1),
        14: dict(levels=15, width=16384, height=2),
    }
    for index, changes in {**bad_textures, **good_textures}.items():
        texture_variant(index, **changes)
    bad_samplers = {
        1: dict(valid=False),
        2: dict(filter=4),
        3: dict(filter=7),
        4: dict(probe_filter=2),
        5: dict(probe_filter=3),
        6: dict(wrap_u=4),
        7: dict(wrap_v=7),
    }
    for index, changes in bad_samplers.items():
        tb.add_sampler(index, **{**dict(filter=1), **changes})
    tb.add_sampler(8, filter=2, wrap_u=3, wrap_v=3, probe_filter=1, max_probes=16)

    # every bad texture twice (the second use hits in the cache), with good quads between
    for index in bad_textures:
        for _ in range(2):
            tb.send(quad(0.3, 0.4, (0.05, 0.0), (0.0, 0.05), tex=index, smp=0))
            tb.send(quad(0.6, 0.1, (0.1, 0.0), (0.0, 0.1), tex=0, smp=0))
    await tb.drain()
    await tb.apb_read(REG_ERROR, ERROR_TEX_INVALID)
    await tb.apb_write(REG_ERROR, ERROR_TEX_INVALID)
    await tb.apb_read(REG_ERROR, 0)

    for index in bad_samplers:
        for _ in range(2):
            tb.send(quad(0.3, 0.4, (0.05, 0.0), (0.0, 0.05), tex=0, smp=index))
            tb.send(quad(0.6, 0.1, (0.1, 0.0), (0.0, 0.1), tex=0, smp=8))
    await tb.drain()
    await tb.apb_read(REG_ERROR, ERROR_SMP_INVALID)
    await tb.apb_write(REG_ERROR, 0xFFFFFFFF)

    for index in good_textures:
        tb.send(quad(0.3, 0.4, (0.05, 0.0), (0.0, 0.05), tex=index, smp=8))
    tb.send(quad(0.3, 0.4, (0.05, 0.0), (0.0, 0.05), tex=1, smp=1))
    await tb.drain()
    await tb.apb_read(REG_ERROR, ERROR_TEX_INVALID | ERROR_SMP_INVALID)
    errors = sum(1 for done in tb.scoreboard.completed if done.response.error)
    assert errors == 2 * (len(bad_textures) + len(bad_samplers)) + 1
    await tb.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_descriptor_read_errors(dut):
    """SLVERR and DECERR on either beat of a texture descriptor read and on a sampler read."""
    tb = CptTb(dut, "descriptor_read_errors", latency=80)
    await tb.start()
    tb.add_texture(0, 16, 16, textures.checkerboard(cell=2))
    tb.add_sampler(0, filter=1)
    tb.send(quad(0.5, 0.5, (0.1, 0.0), (0.0, 0.1), tex=0, smp=0))
    await tb.drain()
    cases = []
    index = 20
    for name, response in RESPONSES:
        for beat in (0, 1):
            cases.append(("texture", name, response, beat, index))
            index += 1
        cases.append(("sampler", name, response, 0, index))
        index += 1
    for kind, name, response, beat, index in cases:
        if kind == "texture":
            tb.add_texture(index, 16, 16, textures.checkerboard(cell=2))
            address = tb.model.texture_address(index) + 32 * beat
            request = lambda: quad(0.2, 0.7, (0.03, 0.0), (0.0, 0.03), tex=index, smp=0)
            bit = ERROR_TEX_READ
        else:
            tb.add_sampler(index, filter=2, wrap_u=1)
            address = tb.model.sampler_address(index)
            request = lambda: quad(0.2, 0.7, (0.03, 0.0), (0.0, 0.03), tex=0, smp=index)
            bit = ERROR_SMP_READ
        since = len(tb.axi.log)
        tb.memory.set_error(address, response)
        # the failing read is not cached. the second use is merged onto it or reads again and
        # fails again, and the first use after the error is cleared reads once more
        tb.send(request())
        tb.send(quad(0.5, 0.5, (0.1, 0.0), (0.0, 0.1), tex=0, smp=0))
        tb.send(request())
        await tb.drain()
        failing = len(reads_of(tb, kind, index, since))
        tb.memory.clear_error(address)
        since = len(tb.axi.log)
        tb.send(request())
        tb.send(request())
        await tb.drain()
        kept = len(reads_of(tb, kind, index, since))
        tb.log.info("%s %s beat %d: %d failing descriptor reads, %d after the error", kind, name, beat, failing, kept)
        assert failing in (1, 2), f"{kind} descriptor read error on beat {beat} ({name}): {failing} failing reads, expected 1 or 2"
        assert kept == 1, f"{kind} descriptor read error on beat {beat} ({name}): {kept} reads after the error, expected 1"
        await tb.apb_read(REG_ERROR, bit)
        await tb.apb_write(REG_ERROR, bit)
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_fill_errors(dut):
    """SLVERR and DECERR on either beat of a texel fill while other quads hold the line."""
    tb = CptTb(dut, "fill_errors", latency=160)
    await tb.start()
    width = height = 32
    texture = tb.add_texture(0, width, height, textures.noise("fill_errors"), levels=1)
    tb.add_sampler(0, filter=1)
    tb.add_sampler(1, filter=0)
    round_index = 0
    for name, response in RESPONSES:
        for beat in (0, 1):
            await tb.invalidate(INVALIDATE_TEXELS)
            # error line: tile (2 + round, 1); other line: tile (0, 3)
            tile_x = 2 + round_index
            error_line = texture.texel_address(0, 0, 4 * tile_x, 4) // 64
            other_x, other_y = 0, 12
            tb.axi.inject(error_line * 64, beat=beat, response=response)
            inside = [texel_centre(4 * tile_x + dx, 4 + dy, width, height) for dx, dy in ((0.3, 0.4), (1.0, 1.2), (2.2, 0.1), (0.5, 2.5))]
            step = (0.4 / width, 0.0), (0.0, 0.4 / height)
            first = quad(*inside[0], *step, smp=0)
            holders = [quad(*centre, *step, smp=0) for centre in inside[1:]]
            other = quad(*texel_centre(other_x, other_y, width, height), *step, smp=0)
            # lane 0 in the error line, the other lanes elsewhere
            split = quad(*inside[3], (3.0 / width, 0.0), (0.0, 8.0 / height), smp=0)
            # bilinear at a texel centre just left of the error line, its neighbour inside it has weight zero
            zero_weight = point_quad(*texel_centre(4 * tile_x - 1, 5, width, height), smp=0)
            tb.send(first, expect="error")
            tb.send(other)
            for holder in holders:
                tb.send(holder, expect="error")
            tb.send(zero_weight)
            tb.send(split, expect="error")
            await tb.drain()
            assert not tb.axi.injections, "the injected fill error was not used"
            fills = [entry for entry in tb.axi.fills() if entry[2] // 64 == error_line]
            await tb.apb_read(REG_ERROR, ERROR_FILL)
            await tb.apb_write(REG_ERROR, ERROR_FILL)
            await tb.apb_read(REG_ERROR, 0)
            # a later quad refetches the line
            tb.send(quad(*inside[1], *step, smp=1))
            await tb.drain()
            refills = [entry for entry in tb.axi.fills() if entry[2] // 64 == error_line]
            assert len(refills) == len(fills) + 1, f"line {error_line:#x} was not refetched after its fill failed"
            await tb.apb_read(REG_ERROR, 0)
            round_index += 1
    await tb.finish()


def rejects(quads, fills):
    """True when the replay finds no allowed outcome for the given observations."""
    return bool(CacheReplay(quads, fills).run())


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_random_fill_errors(dut):
    """Random trilinear and anisotropic quads over four 2D textures, two with corner-placed seams, with SLVERR and DECERR
    on either beat of lines met for the first time, some twice so that the refetch after the failed fill fails again, and
    R beats of different IDs interleaved. Data is compared with the model, and the error flags and the fills with every
    outcome that the placement and fill rules allow (cache_replay)."""
    tb = CptTb(dut, "random_fill_errors", latency=160)
    await tb.start()
    tb.axi.interleave = True
    tb.axi.jitter = 24
    tb.driver.gap_probability = 0.1
    tb.monitor.ready_probability = 0.8
    # 48x40 and 13x9 have levels an odd number of lines across, so seam footprints are corner-placed
    shapes = [(64, 64, FORMAT_RGBA8_UNORM), (48, 40, FORMAT_RGBA16F), (13, 9, FORMAT_RGBA8_UNORM), (32, 16, FORMAT_RGBA8_UNORM)]
    for index, (width, height, fmt) in enumerate(shapes):
        codes = textures.noise64 if fmt == FORMAT_RGBA16F else textures.noise
        tb.add_texture(index, width, height, codes(f"random_fill_errors_{index}"), fmt=fmt)
    tb.add_sampler(0, filter=FILTER_TRILINEAR, wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT)
    tb.add_sampler(1, filter=FILTER_TRILINEAR, wrap_u=WRAP_MIRROR, wrap_v=WRAP_REPEAT)
    tb.add_sampler(2, filter=FILTER_ANISOTROPIC, wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT, max_probes=4)
    tb.add_sampler(3, filter=FILTER_ANISOTROPIC, wrap_u=WRAP_REPEAT, wrap_v=WRAP_MIRROR, max_probes=8, probe_filter=1)
    completed_from = len(tb.scoreboard.completed)
    bursts_from = len(tb.axi.bursts)
    seen_lines = set()
    corner_placed = 0
    injections = []
    again = []
    for segment in range(by_length(5, 8)):
        requests = [copy.deepcopy(request) for request in again]
        again = []
        for _ in range(36):
            tex = tb.rng.randrange(len(shapes))
            width, height, _ = shapes[tex]
            requests.append(random_quad(tb.rng, width, height, tex=tex, smp=tb.rng.randrange(4), span=(-0.2, 1.2),
                                        scale_log2=(-1.0, 2.5), levels=max(width, height).bit_length()))
        first_reader = {}
        for request in requests:
            twin = tb.model.clone()
            twin.sample(request)
            corner_placed += any(footprint.corner_placed for footprint in footprints(twin.last_trace))
            for line in twin.last_trace.lines:
                if line not in seen_lines:
                    first_reader.setdefault(line, request)
        seen_lines.update(first_reader)
        # lines met for the first time are fetched by their first reader, so every injection is used
        for line in tb.rng.sample(sorted(first_reader), min(4, len(first_reader))):
            count = 2 if tb.rng.random() < 0.4 else 1
            injection = tb.axi.inject(line * LINE_BYTES, beat=tb.rng.randrange(2), response=tb.rng.choice([RESP_SLVERR, RESP_DECERR]),
                                      count=count)
            injections.append(injection)
            if count == 2:
                # the first reader again, after the failed fill has ended, looks the failed copy up and refetches it
                again.append(first_reader[line])
        for request in requests:
            tb.send(request, expect="either")
        await tb.drain()
    for request in again:
        tb.send(copy.deepcopy(request), expect="either")
    await tb.drain()
    error_bits = await tb.apb_read(REG_ERROR)
    assert error_bits & ERROR_FILL, "ERROR does not show the texel fill errors"
    await tb.finish()

    unused = [injection for injection in injections if injection.count > 0]
    assert not tb.axi.injections and not unused, f"{len(unused)} injections were not used up"
    bursts = {(burst.accept_cycle, burst.arid): burst for burst in tb.axi.bursts}
    failed = [(bursts[(cycle, arid)], beat) for injection in injections for cycle, arid, _, beat in injection.hits]
    interleaved = {beat: sum(1 for burst, at in failed if at == beat and burst.interleaved) for beat in (0, 1)}
    repeated = sum(1 for injection in injections if len(injection.hits) == 2)

    quads, fills = observed_stream(tb, completed_from, bursts_from)
    save_stream("random_fill_errors", quads, fills)
    replay = CacheReplay(quads, fills)
    problems = replay.run()
    errors = sum(1 for quad_seen in quads if quad_seen.error)
    tb.log.info("%d quads, %d with an error, %d fills, %d failed (%d lines failed twice), failed bursts interleaved with other "
                "ids on beat 0: %d, beat 1: %d, %d quads with a corner-placed footprint, at most %d outcomes of one set and %d sets "
                "replayed together", len(quads), errors, len(fills), sum(1 for fill in fills if fill.failed), repeated, interleaved[0],
                interleaved[1], corner_placed, replay.peak_branches, replay.joined_sets)
    for problem in problems[:10]:
        tb.log.error(problem)
    assert not problems, f"{len(problems)} disagreements with the allowed outcomes, first: {problems[0]}"
    assert errors > 0 and repeated >= 3, "too few quads saw a failed fill or too few lines failed twice"
    assert corner_placed > 0, "no footprint was corner-placed"
    assert interleaved[0] > 0 and interleaved[1] > 0, f"failed bursts interleaved with other ids: {interleaved}"

    # the replay must reject a flipped error flag and a missing fill
    flipped = next(index for index, quad_seen in enumerate(quads) if quad_seen.error)
    changed = list(quads)
    changed[flipped] = dataclasses.replace(quads[flipped], error=False)
    assert rejects(changed, fills), "the replay accepts an error quad turned into a good one"
    failed_lines = {fill.line for fill in fills if fill.failed}
    good = next(index for index, quad_seen in enumerate(quads)
                if quad_seen.trace.lines and not failed_lines & set(quad_seen.trace.lines))
    changed = list(quads)
    changed[good] = dataclasses.replace(quads[good], error=True)
    assert rejects(changed, fills), "the replay accepts a good quad turned into an error quad"
    assert rejects(quads, fills[1:]), "the replay accepts the stream without its first fill"
