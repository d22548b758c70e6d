import copy
import math
import time

import cocotb

from cases import cubes, textures
from cpt_tb import CptTb, report_target
from elements import add_element_texture, random_generator
from model import INVALIDATE_SAMPLERS, INVALIDATE_TEXELS, INVALIDATE_TEXTURES, REG_PARAM, Request
from model.cache import EvictionError, Residency
from model.descriptors import FILTER_ANISOTROPIC, FILTER_BILINEAR, FILTER_POINT, FILTER_TRILINEAR, TYPE_CUBE
from model.formats import FORMAT_BC1, FORMAT_BC3, FORMAT_BC4, FORMAT_BC5, FORMAT_NAMES, FORMAT_R32F, FORMAT_RGBA16F, FORMAT_RGBA8_UNORM
from model.texel import WRAP_MIRROR, WRAP_REPEAT
from quads import located_cube_quad, quad

HIT_LATENCY_LIMIT = 32

# BC3 and BC5 join this line once their decode is built
SEAM_FORMATS = (FORMAT_RGBA8_UNORM, FORMAT_RGBA16F)
SEAM_SIZES = (3, 5, 9, 12, 13)
PARAMETER_SET_UNIT = 2


def centre(x, y, width, height):
    return (x + 0.5) / width, (y + 0.5) / height


def probe_count(trace):
    """Nmax of a quad in the model (one probe per lane until the anisotropic path is built)."""
    return max([getattr(lane, "probes", 1) for lane in trace.lanes] or [1])


def duplicate(request):
    return Request(**{**request.__dict__})


def texture_codes(fmt, seed):
    return textures.noise64(seed) if fmt == FORMAT_RGBA16F else textures.noise(seed)


def stream_rate(entries):
    accept_span = entries[-1].accept_cycle - entries[0].accept_cycle
    response_span = entries[-1].transfer_cycle - entries[0].transfer_cycle
    return (len(entries) - 1) / max(accept_span, response_span, 1)


async def warm(tb, requests):
    """Send ``requests`` once and drain, returning the residency model after them and the fill count.

    The model raises when the warm-up would evict, so a measurement never
    rests on lines that the block may have dropped.
    """
    residency = Residency()
    for request in requests:
        tb.send(request)
    await tb.drain()
    for entry in tb.scoreboard.completed[-len(requests):]:
        residency.access(entry.trace)
    return residency, len(tb.axi.fills())


def check_hits(tb, residency, fills, entries):
    for entry in entries:
        assert residency.access(entry.trace).all_hit, "a measured quad misses in the residency model"
    refetched = len(tb.axi.fills()) - fills
    assert refetched == 0, f"{refetched} lines were fetched while warmed quads were measured"


async def send_alone(tb, requests):
    entries = []
    for request in requests:
        tb.send(duplicate(request))
        await tb.drain()
        await tb.cycles(3)
        entries.append(tb.scoreboard.completed[-1])
    return entries


async def send_back_to_back(tb, requests, repeats=1):
    first = len(tb.scoreboard.completed)
    for _ in range(repeats):
        for request in requests:
            tb.send(duplicate(request))
    await tb.drain()
    return tb.scoreboard.completed[first:]


async def warm_then_measure(tb, requests, back_to_back):
    """Warm the cache with ``requests``, then send them again alone or back to back, all hitting per placement."""
    residency, fills = await warm(tb, requests)
    entries = await (send_back_to_back(tb, requests) if back_to_back else send_alone(tb, requests))
    check_hits(tb, residency, fills, entries)
    return entries


async def warm_then_time(tb, requests, repeats=4):
    """Warm the cache with ``requests``, then measure each alone and all of them ``repeats`` times back to back."""
    residency, fills = await warm(tb, requests)
    singles = await send_alone(tb, requests)
    stream = await send_back_to_back(tb, requests, repeats)
    check_hits(tb, residency, fills, singles + stream)
    return singles, stream


def hitting_quads(tb, width, height, samplers, count):
    requests = []
    for index in range(count):
        x = tb.rng.uniform(2, width - 3)
        y = tb.rng.uniform(2, height - 3)
        step = tb.rng.choice([0.5, 1.0, 1.5])
        requests.append(quad(x / width, y / height, (step / width, 0.0), (0.0, step / height), smp=samplers[index % len(samplers)]))
    return requests


def set_up_hits(tb, width=16, height=16):
    tb.add_texture(0, width, height, textures.brick(seed="perf_hits"))
    filters = (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR, FILTER_ANISOTROPIC)
    for index, filter_mode in enumerate(filters):
        tb.add_sampler(index, filter=filter_mode, wrap_u=WRAP_REPEAT)
    return list(range(len(filters)))


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_hit_latency(dut):
    tb = CptTb(dut, "hit_latency", latency=160)
    await tb.start()
    samplers = set_up_hits(tb)
    done = await warm_then_measure(tb, hitting_quads(tb, 16, 16, samplers, 24), back_to_back=False)
    failures = [entry for entry in done if entry.first_valid_cycle - entry.accept_cycle > HIT_LATENCY_LIMIT + probe_count(entry.trace) - 1]
    latencies = [entry.first_valid_cycle - entry.accept_cycle for entry in done]
    limit = max(HIT_LATENCY_LIMIT + probe_count(entry.trace) - 1 for entry in done)
    report_target("hit_latency", cycles=max(latencies), min_cycles=min(latencies), limit=limit)
    await tb.finish()
    assert not failures, f"{len(failures)} hitting quads over the latency limit, worst {max(latencies)} cycles"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_hit_throughput(dut):
    tb = CptTb(dut, "hit_throughput", latency=160)
    await tb.start()
    samplers = set_up_hits(tb)
    requests = hitting_quads(tb, 16, 16, samplers, 50)
    residency, fills = await warm(tb, requests)
    stream = await send_back_to_back(tb, requests, 4)
    check_hits(tb, residency, fills, stream)
    rate = stream_rate(stream)
    report_target("hit_throughput", quads_per_cycle=f"{rate:.3f}", limit="1.000", quads=len(stream))
    await tb.finish()
    assert rate >= 1.0, f"hitting stream ran at {rate:.3f} quads per cycle, limit 1.000"


def seam_positions(tb, width, height):
    """Top-left lane positions in texels on the u seam, the v seam and the corner of both, lanes a quarter texel apart."""
    def on_seam():
        return tb.rng.uniform(-0.45, 0.2)

    def inside(size):
        # one texel pair that stays clear of the seam for every lane
        return tb.rng.uniform(0.5, max(0.5, size - 0.8))

    return {
        "u_seam": (on_seam(), inside(height)),
        "v_seam": (inside(width), on_seam()),
        "corner": (on_seam(), on_seam()),
    }


def seam_quads(tb, width, height, tex, samplers):
    requests = []
    for smp, lod in samplers:
        for kind, (x, y) in seam_positions(tb, width, height).items():
            request = quad(x / width, y / height, (0.25 / width, 0.0), (0.0, 0.25 / height), tex=tex, smp=smp,
                           lod=lod, lod_explicit=True)
            requests.append((kind, request))
    return requests


async def seam_grid(tb, samplers, levels, limit_of, name):
    """Every size pair and format of the seam grid: warm with the measured quads, then time them."""
    rows = []
    tex = 0
    for fmt in SEAM_FORMATS:
        for width in SEAM_SIZES:
            for height in SEAM_SIZES:
                tb.add_texture(tex, width, height, texture_codes(fmt, f"{name}_{width}x{height}_{fmt}"), fmt=fmt, levels=levels)
                labelled = seam_quads(tb, width, height, tex, samplers)
                await tb.invalidate(INVALIDATE_TEXELS)
                singles, stream = await warm_then_time(tb, [request for _, request in labelled])
                for (kind, _), entry in zip(labelled, singles):
                    rows.append((fmt, width, height, kind, entry.first_valid_cycle - entry.accept_cycle, limit_of(entry.trace)))
                nmax = max(probe_count(entry.trace) for entry in stream)
                rows.append((fmt, width, height, "stream", stream_rate(stream), 1.0 / nmax))
                tex += 1
    return rows


def report_grid(name, rows):
    failures = []
    for fmt in SEAM_FORMATS:
        label = FORMAT_NAMES[fmt]
        latency = [row for row in rows if row[0] == fmt and row[3] != "stream"]
        rate = [row for row in rows if row[0] == fmt and row[3] == "stream"]
        worst = max(latency, key=lambda row: row[4] - row[5])
        slowest = min(rate, key=lambda row: row[4] - row[5])
        report_target(f"{name}_latency", format=label, cycles=max(row[4] for row in latency), limit=worst[5],
                      worst=f"{worst[1]}x{worst[2]}_{worst[3]}", quads=len(latency))
        report_target(f"{name}_throughput", format=label, quads_per_cycle=f"{min(row[4] for row in rate):.3f}",
                      limit=f"{slowest[5]:.3f}", worst=f"{slowest[1]}x{slowest[2]}", streams=len(rate))
        for fmt_, width, height, kind, figure, limit in latency:
            if figure > limit:
                failures.append(f"{label} {width}x{height} {kind}: {figure} cycles, limit {limit}")
        for fmt_, width, height, kind, figure, limit in rate:
            if figure < limit - 1e-9:
                failures.append(f"{label} {width}x{height}: {figure:.3f} quads per cycle, limit {limit:.3f}")
    return failures


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_seam_hits(dut):
    """Repeat seams of odd and non-tile-multiple sizes, bilinear and trilinear, and mirror edges, one probe: every hitting quad in 32 cycles, one per cycle."""
    tb = CptTb(dut, "seam_hits", latency=160)
    await tb.start()
    tb.add_sampler(0, filter=FILTER_BILINEAR, wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT)
    tb.add_sampler(1, filter=FILTER_TRILINEAR, wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT)
    tb.add_sampler(2, filter=FILTER_BILINEAR, wrap_u=WRAP_MIRROR, wrap_v=WRAP_MIRROR)
    started = time.monotonic()
    rows = await seam_grid(tb, ((0, 0.0), (1, 0.5), (2, 0.0)), 2, lambda trace: HIT_LATENCY_LIMIT + probe_count(trace) - 1, "seam")
    failures = report_grid("seam", rows)
    tb.log.info("seam grid of %d rows in %.0f s", len(rows), time.monotonic() - started)
    await tb.finish()
    assert not failures, f"{len(failures)} seam figures over their limits, first: {failures[0]}"


def sixteen_probe_sampler(tb, index):
    tb.add_sampler(index, filter=FILTER_ANISOTROPIC, max_probes=16, parameter_set=PARAMETER_SET_UNIT,
                   wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT)


def vertical_footprint(x, y, width, height, tex, smp, texels=16.0):
    """A quad at texel (x, y) whose footprint is one texel wide and ``texels`` tall."""
    u, v = x / width, y / height
    return Request.from_floats([u] * 4, [v] * 4, dudx=1.0 / width, dvdx=0.0, dudy=0.0, dvdy=texels / height, tex=tex, smp=smp)


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_seam_sixteen_probes(dut):
    """16-probe vertical footprints on the u seam, including the 12-wide repeat case that must return in 47 cycles."""
    tb = CptTb(dut, "seam_sixteen_probes", latency=160)
    await tb.start()
    sixteen_probe_sampler(tb, 0)
    failures = []
    latencies = {}
    rates = {}
    tex = 0
    for fmt in SEAM_FORMATS:
        for width in SEAM_SIZES:
            height = 64
            tb.add_texture(tex, width, height, texture_codes(fmt, f"sixteen_probes_{width}_{fmt}"), fmt=fmt, levels=1)
            requests = [vertical_footprint(tb.rng.uniform(-0.45, 0.2), tb.rng.uniform(0, height), width, height, tex, 0) for _ in range(3)]
            await tb.invalidate(INVALIDATE_TEXELS)
            singles, stream = await warm_then_time(tb, requests, repeats=2)
            for entry in singles:
                nmax = probe_count(entry.trace)
                if nmax != 16:
                    failures.append(f"{FORMAT_NAMES[fmt]} width {width}: the model gives {nmax} probes, the case needs 16")
                cycles = entry.first_valid_cycle - entry.accept_cycle
                latencies.setdefault(fmt, []).append((cycles, width))
                if cycles > HIT_LATENCY_LIMIT + nmax - 1:
                    failures.append(f"{FORMAT_NAMES[fmt]} width {width}: {cycles} cycles, limit {HIT_LATENCY_LIMIT + nmax - 1}")
            rate = stream_rate(stream)
            nmax = max(probe_count(entry.trace) for entry in stream)
            rates.setdefault(fmt, []).append((rate, width))
            if rate < 1.0 / nmax - 1e-9:
                failures.append(f"{FORMAT_NAMES[fmt]} width {width}: {rate:.4f} quads per cycle, limit {1.0 / nmax:.4f}")
            tex += 1
    for fmt in SEAM_FORMATS:
        named = max(cycles for cycles, width in latencies[fmt] if width == 12)
        report_target("seam_sixteen_probes_latency", format=FORMAT_NAMES[fmt], cycles=max(c for c, _ in latencies[fmt]),
                      width12_cycles=named, limit=HIT_LATENCY_LIMIT + 15)
        report_target("seam_sixteen_probes_throughput", format=FORMAT_NAMES[fmt], quads_per_cycle=f"{min(r for r, _ in rates[fmt]):.4f}",
                      limit=f"{1 / 16:.4f}")
    await tb.finish()
    assert not failures, f"{len(failures)} sixteen-probe seam figures missed, first: {failures[0]}"


async def streaming(tb, name, pixels, width, height, levels=3, limit="0.900"):
    """Stream 1:1 trilinear RGBA8 quads at the given top-left pixels against the 160-cycle memory."""
    started = time.monotonic()
    tb.add_texture(0, width, height, textures.noise(name), levels=levels)
    tb.add_sampler(0, filter=FILTER_TRILINEAR, wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT)
    # warm the descriptors on a far corner, then start cold on the texels
    tb.send(quad(0.999, 0.999, (1.0 / width, 0.0), (0.0, 1.0 / height), lod=0.5))
    await tb.drain()
    await tb.invalidate(INVALIDATE_TEXELS)
    first = len(tb.scoreboard.completed)
    fills_before = len(tb.axi.fills())
    for px, py in pixels:
        u, v = centre(px, py, width, height)
        # lod bias 0.5 on a one-texel footprint blends levels 0 and 1 half and half
        tb.send(quad(u, v, (1.0 / width, 0.0), (0.0, 1.0 / height), lod=0.5))
    await tb.drain()
    done = tb.scoreboard.completed[first:]
    fills = len(tb.axi.fills()) - fills_before
    start = len(done) // 4
    steady = (len(done) - 1 - start) / (done[-1].transfer_cycle - done[start].transfer_cycle)
    overall = len(done) / (done[-1].transfer_cycle - done[0].accept_cycle)
    cold = done[0].first_valid_cycle - done[0].accept_cycle
    report_target(name, quads_per_cycle=f"{steady:.3f}", overall=f"{overall:.3f}", first_response_cycles=cold, limit=limit,
                  quads=len(done), bytes_per_quad=f"{64 * fills / len(done):.1f}", wall_seconds=f"{time.monotonic() - started:.0f}")
    await tb.finish()
    return steady


def tiled_walk(width, quad_rows, tile=8):
    """Quads in 8x8-quad tiles, tiles in row order, quads in row order within a tile."""
    pixels = []
    tiles_across = width // (2 * tile)
    for tile_row in range(quad_rows // tile):
        for tile_column in range(tiles_across):
            for index in range(tile * tile):
                qx = tile_column * tile + index % tile
                qy = tile_row * tile + index // tile
                pixels.append((2 * qx, 2 * qy))
    return pixels


def scanline_walk(width, quad_rows):
    return [(2 * (index % (width // 2)), 2 * (index // (width // 2))) for index in range(quad_rows * width // 2)]


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_streaming_trilinear_throughput(dut):
    """1:1 trilinear RGBA8 in 8x8-quad tiles against a 160-cycle memory."""
    tb = CptTb(dut, "streaming_trilinear", latency=160)
    await tb.start()
    steady = await streaming(tb, "streaming_trilinear", tiled_walk(256, 16), 256, 256)
    assert steady >= 0.9, f"tiled streaming ran at {steady:.3f} quads per cycle, target 0.9"


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_streaming_trilinear_scanline_throughput(dut):
    """The same stream in scanline order over a 512-texel-wide level 0."""
    tb = CptTb(dut, "streaming_trilinear_scanline", latency=160)
    await tb.start()
    steady = await streaming(tb, "streaming_trilinear_scanline", scanline_walk(512, 8), 512, 64)
    assert steady >= 0.9, f"scanline streaming ran at {steady:.3f} quads per cycle, target 0.9"


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_streaming_trilinear_scanline_wide(dut):
    """Scanline order over a 2048-texel-wide level 0, reported without a target.

    A level's group holds 256 lines, fewer than the 512 level-0 lines of one
    line row, so lines are fetched again for the second quad row of each line
    row and the AXI port sets the rate. Responses are still checked bit for bit.
    """
    tb = CptTb(dut, "streaming_trilinear_scanline_wide", latency=160)
    await tb.start()
    await streaming(tb, "streaming_trilinear_scanline_wide", scanline_walk(2048, 4), 2048, 16, limit="none")


# anisotropic quads

ANISO_SIZE = 32
ANISO_MIXES = {"nmax_1": (1, 1, 1, 1), "nmax_2": (2, 2, 2, 2), "nmax_8": (8, 8, 8, 8), "nmax_16": (16, 16, 16, 16),
               "mixed_1_4_9_16": (1, 4, 9, 16), "mixed_2_3_5_8": (2, 3, 5, 8), "review_16_0_0_1": (16, 16, 16, 16)}


def aniso_lane_request(tb, lanes, **fields):
    """Request with explicit derivatives per lane, ``lanes`` as (x, y, major, angle) in texels of the 64x64 texture."""
    size = ANISO_SIZE
    return Request.from_floats(
        [x / size for x, _, _, _ in lanes], [y / size for _, y, _, _ in lanes],
        dudx=[major * math.cos(angle) / size for _, _, major, angle in lanes],
        dvdx=[major * math.sin(angle) / size for _, _, major, angle in lanes],
        dudy=[-math.sin(angle) / size for _, _, _, angle in lanes],
        dvdy=[math.cos(angle) / size for _, _, _, angle in lanes], **fields)


def major_for_count(tb, count, angle):
    """Major radius in texels for which the model gives ``count`` probes under the nearest rule with factors 1.0."""
    for scale in (1.0, 1.01, 0.99, 1.03, 0.97, 1.06, 0.94):
        major = (count + 1) / 2 * scale
        probe = tb.model.clone()
        probe.sample(aniso_lane_request(tb, [(16.0, 16.0, major, angle)] * 4))
        if probe.last_trace.lanes[0].probes == count:
            return major
    raise AssertionError(f"no footprint near {(count + 1) / 2} texels gives {count} probes in the model")


def aniso_quads(tb, name, counts, number):
    requests = []
    for _ in range(number):
        lanes = []
        for count in counts:
            if name == "review_16_0_0_1":
                # derivatives (16,0) and (0,1), clamped to 16 probes
                lanes.append((tb.rng.uniform(12, 20), tb.rng.uniform(12, 20), 16.0, 0.0))
                continue
            angle = tb.rng.choice([0.0, math.pi / 2, math.pi / 4, 2.0])
            lanes.append((tb.rng.uniform(12, 20), tb.rng.uniform(12, 20), major_for_count(tb, count, angle), angle))
        requests.append(aniso_lane_request(tb, lanes))
    return requests


async def set_up_aniso(tb):
    tb.add_texture(0, ANISO_SIZE, ANISO_SIZE, textures.brick(seed="perf_aniso"))
    await tb.apb_write(REG_PARAM + 8, 0x10040100)
    tb.add_sampler(0, filter=FILTER_ANISOTROPIC, probe_filter=0, max_probes=16, parameter_set=2, wrap_u=WRAP_REPEAT,
                   wrap_v=WRAP_REPEAT)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_aniso_hit_latency(dut):
    """Hitting anisotropic quads alone on a 32x32 texture, whose repeat seams need no extra pass: latency against 32 + (Nmax - 1) cycles."""
    tb = CptTb(dut, "aniso_hit_latency", latency=160)
    await tb.start()
    await set_up_aniso(tb)
    failures = []
    for name, counts in ANISO_MIXES.items():
        done = await warm_then_measure(tb, aniso_quads(tb, name, counts, 8), back_to_back=False)
        nmax = max(lane.probes for entry in done for lane in entry.trace.lanes)
        latencies = [entry.first_valid_cycle - entry.accept_cycle for entry in done]
        limit = HIT_LATENCY_LIMIT + nmax - 1
        report_target(f"aniso_latency_{name}", cycles=max(latencies), min_cycles=min(latencies), limit=limit, nmax=nmax)
        if nmax != max(counts):
            failures.append(f"{name}: model Nmax {nmax}, the case needs {max(counts)}")
        if max(latencies) > limit:
            failures.append(f"{name}: {max(latencies)} cycles, limit {limit}")
    await tb.finish()
    assert not failures, "; ".join(failures)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_aniso_hit_throughput(dut):
    """Back-to-back hitting anisotropic quads on the same texture: one quad per Nmax cycles."""
    tb = CptTb(dut, "aniso_hit_throughput", latency=160)
    await tb.start()
    await set_up_aniso(tb)
    failures = []
    for name, counts in ANISO_MIXES.items():
        done = await warm_then_measure(tb, aniso_quads(tb, name, counts, 48 if max(counts) < 8 else 16), back_to_back=True)
        nmax = max(lane.probes for entry in done for lane in entry.trace.lanes)
        span = max(done[-1].accept_cycle - done[0].accept_cycle, done[-1].transfer_cycle - done[0].transfer_cycle)
        rate = (len(done) - 1) / span
        limit = 1.0 / nmax
        report_target(f"aniso_throughput_{name}", quads_per_cycle=f"{rate:.4f}", limit=f"{limit:.4f}", nmax=nmax)
        if nmax != max(counts):
            failures.append(f"{name}: model Nmax {nmax}, the case needs {max(counts)}")
        if rate < limit * 0.999:
            failures.append(f"{name}: {rate:.4f} quads per cycle, limit {limit:.4f}")
    await tb.finish()
    assert not failures, "; ".join(failures)


# block formats and R32F

PERF_FORMATS = (FORMAT_BC1, FORMAT_BC3, FORMAT_BC4, FORMAT_BC5, FORMAT_R32F)


def set_up_format_hits(tb, width=16, height=16):
    for tex, fmt in enumerate(PERF_FORMATS):
        add_element_texture(tb, tex, width, height, random_generator(fmt, f"perf_{FORMAT_NAMES[fmt]}"), fmt)
    return set_up_samplers(tb)


def set_up_samplers(tb):
    # maxProbes 1 keeps every lane, anisotropic ones included, at one probe, so Nmax is 1
    filters = (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR, FILTER_ANISOTROPIC)
    for index, filter_mode in enumerate(filters):
        tb.add_sampler(index, filter=filter_mode, wrap_u=WRAP_REPEAT, max_probes=1)
    return list(range(len(filters)))


def format_quads(tb, tex, samplers, count, width=16, height=16):
    requests = hitting_quads(tb, width, height, samplers, count)
    for request in requests:
        request.tex = tex
    return requests


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_format_hit_latency(dut):
    """Hit latency of BC1, BC3, BC4, BC5 and R32F quads in every filter mode."""
    tb = CptTb(dut, "format_hit_latency", latency=160)
    await tb.start()
    samplers = set_up_format_hits(tb)
    failures = []
    for tex, fmt in enumerate(PERF_FORMATS):
        done = await warm_then_measure(tb, format_quads(tb, tex, samplers, 16), back_to_back=False)
        latencies = [entry.first_valid_cycle - entry.accept_cycle for entry in done]
        limit = HIT_LATENCY_LIMIT
        report_target(f"hit_latency_{FORMAT_NAMES[fmt]}", cycles=max(latencies), min_cycles=min(latencies), limit=limit, probes=1)
        if max(latencies) > limit:
            failures.append(f"{FORMAT_NAMES[fmt]} hit latency {max(latencies)} cycles, limit {limit}")
    await tb.finish()
    assert not failures, "; ".join(failures)


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_format_hit_throughput(dut):
    """Back-to-back hitting BC1, BC3, BC4, BC5 and R32F quads, one quad per cycle."""
    tb = CptTb(dut, "format_hit_throughput", latency=160)
    await tb.start()
    samplers = set_up_format_hits(tb)
    failures = []
    for tex, fmt in enumerate(PERF_FORMATS):
        done = await warm_then_measure(tb, format_quads(tb, tex, samplers, 120), back_to_back=True)
        accept_span = done[-1].accept_cycle - done[0].accept_cycle
        response_span = done[-1].transfer_cycle - done[0].transfer_cycle
        rate = (len(done) - 1) / max(accept_span, response_span)
        limit = 1.0
        report_target(f"hit_throughput_{FORMAT_NAMES[fmt]}", quads_per_cycle=f"{rate:.3f}", limit=f"{limit:.3f}", probes=1)
        if rate < limit:
            failures.append(f"{FORMAT_NAMES[fmt]} ran at {rate:.3f} quads per cycle, limit {limit:.3f}")
    await tb.finish()
    assert not failures, "; ".join(failures)


# cube edges and corners

CUBE_SIZE = 16
CUBE_MODES = {"bilinear": (0, 1), "trilinear": (1, 1), "aniso_nmax_1": (2, 1), "aniso_nmax_8": (3, 8), "aniso_nmax_16": (4, 16)}


async def set_up_cube(tb):
    add_element_texture(tb, 0, CUBE_SIZE, CUBE_SIZE, cubes.face_rgba8("perf_cube"), FORMAT_RGBA8_UNORM, kind=TYPE_CUBE, layers=6)
    await tb.apb_write(REG_PARAM + 4 * PARAMETER_SET_UNIT, 0x10040100)
    tb.add_sampler(0, filter=FILTER_BILINEAR)
    tb.add_sampler(1, filter=FILTER_TRILINEAR)
    for index, max_probes in ((2, 1), (3, 8), (4, 16)):
        tb.add_sampler(index, filter=FILTER_ANISOTROPIC, max_probes=max_probes, parameter_set=PARAMETER_SET_UNIT)


def cube_location_quads(tb, place, mode, count, tex=0, size=CUBE_SIZE):
    """``count`` quads on cube edges or corners whose Nmax in the model is that of ``mode`` and that read two or three
    faces, explicit and implicit derivatives."""
    smp, nmax = CUBE_MODES[mode]
    points = ([point(tb.rng.uniform(-0.8, 0.8)) for _, _, point in cubes.cube_edges()] if place == "edge"
              else [direction for _, _, direction in cubes.cube_corners()])
    requests = []
    residency = Residency()
    for attempt in range(40 * count):
        if len(requests) == count:
            break
        centre = points[attempt % len(points)]
        major = 12.0 if nmax > 1 else tb.rng.uniform(0.6, 1.5)
        request = located_cube_quad(tb.rng, size, centre, major, 1.0, explicit=attempt % 2 == 0, smp=smp, tex=tex, lod=0.5 if smp == 1 else 0.0)
        model = tb.model.clone()
        model.sample(request)
        trace = model.last_trace
        faces = {(read.address - trace.texture.base * 256) // (trace.texture.layer_stride * 256) for lane in trace.lanes for read in lane.texels}
        if probe_count(trace) != nmax or len(faces) < (2 if place == "edge" else 3):
            continue
        # keep the warm set inside the ways of every set, so that the measurement never rests on an evicted line
        trial = copy.deepcopy(residency)
        try:
            trial.access(trace)
        except EvictionError:
            continue
        residency = trial
        requests.append(request)
    assert len(requests) == count, f"{place} {mode}: only {len(requests)} quads with Nmax {nmax} fit the cache in the model"
    return requests


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_cube_hit_latency(dut):
    """Hitting cube quads alone on edges and corners, bilinear, trilinear and anisotropic with Nmax 1, 8 and 16."""
    tb = CptTb(dut, "cube_hit_latency", latency=160)
    await tb.start()
    await set_up_cube(tb)
    failures = []
    for place in ("edge", "corner"):
        for mode in CUBE_MODES:
            await tb.invalidate(INVALIDATE_TEXELS)
            done = await warm_then_measure(tb, cube_location_quads(tb, place, mode, 6), back_to_back=False)
            nmax = max(probe_count(entry.trace) for entry in done)
            latencies = [entry.first_valid_cycle - entry.accept_cycle for entry in done]
            limit = HIT_LATENCY_LIMIT + nmax - 1
            report_target(f"cube_latency_{place}_{mode}", cycles=max(latencies), min_cycles=min(latencies), limit=limit, nmax=nmax)
            if max(latencies) > limit:
                failures.append(f"{place} {mode}: {max(latencies)} cycles, limit {limit}")
    await tb.finish()
    assert not failures, "; ".join(failures)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_cube_hit_throughput(dut):
    """Back-to-back hitting cube quads on edges and corners: one quad per Nmax cycles."""
    tb = CptTb(dut, "cube_hit_throughput", latency=160)
    await tb.start()
    await set_up_cube(tb)
    failures = []
    for place in ("edge", "corner"):
        for mode in CUBE_MODES:
            await tb.invalidate(INVALIDATE_TEXELS)
            requests = cube_location_quads(tb, place, mode, 8)
            residency, fills = await warm(tb, requests)
            stream = await send_back_to_back(tb, requests, 48 // len(requests) if CUBE_MODES[mode][1] == 1 else 2)
            check_hits(tb, residency, fills, stream)
            nmax = max(probe_count(entry.trace) for entry in stream)
            rate = stream_rate(stream)
            limit = 1.0 / nmax
            report_target(f"cube_throughput_{place}_{mode}", quads_per_cycle=f"{rate:.4f}", limit=f"{limit:.4f}", nmax=nmax,
                          quads=len(stream))
            if rate < limit * 0.999:
                failures.append(f"{place} {mode}: {rate:.4f} quads per cycle, limit {limit:.4f}")
    await tb.finish()
    assert not failures, "; ".join(failures)


CUBE_FORMATS = {FORMAT_RGBA16F: (cubes.face_rgba16f, 12), FORMAT_R32F: (cubes.face_r32f, 16), FORMAT_BC1: (cubes.face_bc1, 16),
                FORMAT_BC3: (cubes.face_bc3, 12)}


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_cube_format_hits(dut):
    """Bilinear and trilinear cube quads on edges and corners in RGBA16F, R32F, BC1 and BC3: each alone within
    32 cycles, and back to back one per cycle."""
    tb = CptTb(dut, "cube_format_hits", latency=160)
    await tb.start()
    await set_up_cube(tb)
    failures = []
    for tex, (fmt, (pattern, size)) in enumerate(CUBE_FORMATS.items(), start=1):
        add_element_texture(tb, tex, size, size, pattern(f"perf_cube_{FORMAT_NAMES[fmt]}"), fmt, kind=TYPE_CUBE, layers=6)
        latencies, rates = [], []
        for place in ("edge", "corner"):
            for mode in ("bilinear", "trilinear"):
                await tb.invalidate(INVALIDATE_TEXELS)
                singles, stream = await warm_then_time(tb, cube_location_quads(tb, place, mode, 6, tex=tex, size=size), repeats=4)
                latencies += [entry.first_valid_cycle - entry.accept_cycle for entry in singles]
                rates.append(stream_rate(stream))
        report_target("cube_format_latency", format=FORMAT_NAMES[fmt], cycles=max(latencies), min_cycles=min(latencies),
                      limit=HIT_LATENCY_LIMIT, quads=len(latencies))
        report_target("cube_format_throughput", format=FORMAT_NAMES[fmt], quads_per_cycle=f"{min(rates):.3f}", limit="1.000",
                      streams=len(rates))
        if max(latencies) > HIT_LATENCY_LIMIT:
            failures.append(f"{FORMAT_NAMES[fmt]}: {max(latencies)} cycles, limit {HIT_LATENCY_LIMIT}")
        if min(rates) < 1.0:
            failures.append(f"{FORMAT_NAMES[fmt]}: {min(rates):.3f} quads per cycle, limit 1.000")
    await tb.finish()
    assert not failures, "; ".join(failures)


# descriptor look-ahead

DESCRIPTOR_ROUND_ALLOWANCE = 16


def descriptor_hit_quads(tb, pairs):
    """One hitting bilinear quad per (texture, sampler) pair, at a few fixed places of a shared 16x16 image."""
    requests = []
    for position, (tex, smp) in enumerate(pairs):
        x = 3.5 + 2 * (position % 4)
        y = 4.5 + 3 * (position // 4 % 3)
        requests.append(quad(x / 16, y / 16, (1 / 16, 0.0), (0.0, 1 / 16), tex=tex, smp=smp))
    return requests


def descriptor_read_count(tb, since):
    from descriptor_reads import descriptor_reads

    return len(descriptor_reads(tb, since))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_descriptor_miss_run(dut):
    """Runs of 16 and 32 quads, each with a texture and a sampler not held, after an invalidate, with every texel held."""
    from descriptor_reads import READ_SLOTS, assert_id_table, shared_samplers, shared_textures

    latency = 160
    tb = CptTb(dut, "descriptor_miss_run", latency=latency)
    await tb.start()
    shared_textures(tb, list(range(100, 132)))
    shared_samplers(tb, list(range(140, 172)))
    results = {}
    for count in (16, 32):
        pairs = [(100 + k, 140 + k) for k in range(count)]
        requests = descriptor_hit_quads(tb, pairs)
        residency, fills = await warm(tb, requests)
        await tb.invalidate(INVALIDATE_TEXTURES | INVALIDATE_SAMPLERS)
        since = len(tb.axi.log)
        entries = await send_back_to_back(tb, requests)
        check_hits(tb, residency, fills, entries)
        span = entries[-1].first_valid_cycle - entries[0].accept_cycle
        rounds = math.ceil(count / READ_SLOTS)
        limit = rounds * (latency + DESCRIPTOR_ROUND_ALLOWANCE) + HIT_LATENCY_LIMIT + count - 1
        reads = descriptor_read_count(tb, since)
        report_target(f"descriptor_miss_run_{count}", cycles=span, limit=limit, memory_latencies=rounds,
                      one_latency_figure=latency + HIT_LATENCY_LIMIT + count - 1, reads=reads)
        assert reads == 2 * count, f"{reads} descriptor reads for {count} quads with new textures and samplers"
        assert_id_table(tb, since)
        results[count] = (span, limit)
    await tb.finish()
    for count, (span, limit) in results.items():
        assert span <= limit, f"{count} quads with new descriptors took {span} cycles, limit {limit} ({math.ceil(count / 16)} memory latencies)"


async def descriptor_hit_measure(tb, name, requests, alone):
    """Latency of ``alone`` quads sent one at a time and rate of ``requests`` back to back, with no descriptor read."""
    since = len(tb.axi.log)
    fills = len(tb.axi.fills())
    singles = await send_alone(tb, alone)
    stream = await send_back_to_back(tb, requests)
    reads = descriptor_read_count(tb, since)
    refetched = len(tb.axi.fills()) - fills
    latency = max(entry.first_valid_cycle - entry.accept_cycle for entry in singles)
    rate = stream_rate(stream)
    report_target(name, cycles=latency, limit=HIT_LATENCY_LIMIT, quads_per_cycle=f"{rate:.3f}", rate_limit="1.000",
                  descriptor_reads=reads, quads=len(stream))
    return latency, rate, reads, refetched


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_d1_alternating_indices(dut):
    """Textures and samplers 5, 69, 133 and 197 alternated after warm-up, at the hit latency and rate."""
    from descriptor_reads import assert_id_table, shared_samplers, shared_textures

    tb = CptTb(dut, "d1_alternating_indices", latency=160)
    await tb.start()
    indices = (5, 69, 133, 197)
    shared_textures(tb, list(indices))
    shared_samplers(tb, list(indices))
    pairs = [(indices[k % 4], indices[(k + 1) % 4]) for k in range(200)]
    requests = descriptor_hit_quads(tb, pairs)
    since = len(tb.axi.log)
    await warm(tb, requests[:12])
    warm_reads = descriptor_read_count(tb, since)
    latency, rate, reads, refetched = await descriptor_hit_measure(tb, "d1_alternating_indices", requests, requests[:16])
    await tb.finish()
    assert warm_reads == 8, f"{warm_reads} descriptor reads in the warm-up, expected one per index and kind"
    assert_id_table(tb, since)
    assert reads == 0 and refetched == 0, f"{reads} descriptor reads and {refetched} line fills after warm-up"
    assert latency <= HIT_LATENCY_LIMIT, f"alternating indices: {latency} cycles, limit {HIT_LATENCY_LIMIT}"
    assert rate >= 1.0, f"alternating indices: {rate:.3f} quads per cycle, limit 1.000"


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_d1_sixty_four_then_another(dut):
    """64 distinct textures and samplers are read once each and then hit; a 65th is read once and does not evict the previous quad's index."""
    from descriptor_reads import assert_id_table, reads_of, shared_samplers, shared_textures

    tb = CptTb(dut, "d1_sixty_four_then_another", latency=160)
    await tb.start()
    # four indices share each value of the low six bits, so no direct-mapped cache could hold them all
    texture_indices = [(7 + 4 * k) % 256 for k in range(64)] + [200]
    sampler_indices = [(3 + 4 * k) % 256 for k in range(64)] + [250]
    last_texture, last_sampler = texture_indices[63], sampler_indices[63]
    shared_textures(tb, texture_indices)
    shared_samplers(tb, sampler_indices)
    await warm(tb, descriptor_hit_quads(tb, [(texture_indices[0], sampler_indices[0])] * 12))
    await tb.invalidate(INVALIDATE_TEXTURES | INVALIDATE_SAMPLERS)
    start = since = len(tb.axi.log)
    pairs = list(zip(texture_indices[:64], sampler_indices[:64]))
    await warm(tb, descriptor_hit_quads(tb, pairs))
    first_reads = descriptor_read_count(tb, since)
    requests = descriptor_hit_quads(tb, pairs * 3)
    latency, rate, reads, refetched = await descriptor_hit_measure(tb, "d1_sixty_four_indices", requests, requests[:16])
    results = [("64 indices", first_reads == 128, latency, rate, reads, refetched)]

    # the 65th of each kind, after a quad on the last of the 64, then alternating with it
    since = len(tb.axi.log)
    await warm(tb, descriptor_hit_quads(tb, [(last_texture, last_sampler), (200, 250)]))
    another_reads = (len(reads_of(tb, "texture", 200, since)), len(reads_of(tb, "sampler", 250, since)))
    extra = descriptor_read_count(tb, since)
    requests = descriptor_hit_quads(tb, [(last_texture, last_sampler), (200, 250)] * 40)
    latency, rate, reads, refetched = await descriptor_hit_measure(tb, "d1_sixty_fifth_index", requests, requests[:8])
    results.append(("65th index", another_reads == (1, 1) and extra == 2, latency, rate, reads, refetched))
    await tb.finish()
    assert_id_table(tb, start)
    for name, reads_right, latency, rate, reads, refetched in results:
        assert reads_right, f"{name}: descriptor reads during warm-up are not one per new index ({first_reads}, {another_reads})"
        assert reads == 0 and refetched == 0, f"{name}: {reads} descriptor reads and {refetched} fills while measured"
        assert latency <= HIT_LATENCY_LIMIT and rate >= 1.0, f"{name}: {latency} cycles, {rate:.3f} quads per cycle"
