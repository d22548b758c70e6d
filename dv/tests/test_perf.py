import math

import cocotb

from cases import textures
from cpt_tb import CptTb, report_target
from model import REG_PARAM, Request
from model.descriptors import FILTER_ANISOTROPIC, FILTER_BILINEAR, FILTER_POINT, FILTER_TRILINEAR
from model.texel import WRAP_REPEAT
from quads import quad

HIT_LATENCY_LIMIT = 32


def centre(x, y, width, height):
    return (x + 0.5) / width, (y + 0.5) / height


async def warm_then_measure(tb, requests, back_to_back):
    for request in requests:
        tb.send(request)
    await tb.drain()
    first = len(tb.scoreboard.completed)
    for request in requests:
        tb.send(request.__class__(**{**request.__dict__}))
        if not back_to_back:
            await tb.drain()
            await tb.cycles(3)
    await tb.drain()
    return tb.scoreboard.completed[first:]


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
    passes = max(entry.trace.passes for entry in done)
    latencies = [entry.first_valid_cycle - entry.accept_cycle for entry in done]
    limit = HIT_LATENCY_LIMIT + passes - 1
    report_target("hit_latency", cycles=max(latencies), min_cycles=min(latencies), limit=limit, passes=passes)
    await tb.finish()
    assert max(latencies) <= limit, f"hit latency {max(latencies)} cycles, limit {limit}"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_hit_throughput(dut):
    tb = CptTb(dut, "hit_throughput", latency=160)
    await tb.start()
    samplers = set_up_hits(tb)
    done = await warm_then_measure(tb, hitting_quads(tb, 16, 16, samplers, 200), back_to_back=True)
    passes = max(entry.trace.passes for entry in done)
    accept_span = done[-1].accept_cycle - done[0].accept_cycle
    response_span = done[-1].transfer_cycle - done[0].transfer_cycle
    rate = (len(done) - 1) / max(accept_span, response_span)
    limit = 1.0 / passes
    report_target("hit_throughput", quads_per_cycle=f"{rate:.3f}", limit=f"{limit:.3f}", passes=passes)
    await tb.finish()
    assert rate >= limit, f"hitting stream ran at {rate:.3f} quads per cycle, limit {limit:.3f}"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_seam_pass_cost(dut):
    """Repeat seams of a 12-texel texture split a probe cycle; each extra pass may add one cycle of latency and interval."""
    tb = CptTb(dut, "seam_pass_cost", latency=160)
    await tb.start()
    width = height = 12
    tb.add_texture(0, width, height, textures.noise("seam_pass_cost"), levels=1)
    tb.add_sampler(0, filter=FILTER_BILINEAR, wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT)
    requests = []
    for index in range(40):
        # top-left lane on the u seam, the quad a quarter texel wide
        u = tb.rng.uniform(-0.4, 0.4) / width
        v = (tb.rng.uniform(1, height - 2) if index % 2 else tb.rng.uniform(-0.4, 0.4)) / height
        requests.append(quad(u, v, (0.25 / width, 0.0), (0.0, 0.25 / height)))
    single = await warm_then_measure(tb, requests, back_to_back=False)
    by_passes = {}
    for entry in single:
        by_passes.setdefault(entry.trace.passes, []).append(entry.first_valid_cycle - entry.accept_cycle)
    failures = []
    for passes, latencies in sorted(by_passes.items()):
        limit = HIT_LATENCY_LIMIT + passes - 1
        report_target("seam_latency", cycles=max(latencies), limit=limit, passes=passes, quads=len(latencies))
        if max(latencies) > limit:
            failures.append(f"{passes}-pass seam quads took {max(latencies)} cycles, limit {limit}")
    for passes in sorted(by_passes):
        group = [request for request, entry in zip(requests, single) if entry.trace.passes == passes]
        stream = await warm_then_measure(tb, group * 4, back_to_back=True)
        span = max(stream[-1].accept_cycle - stream[0].accept_cycle, stream[-1].transfer_cycle - stream[0].transfer_cycle)
        rate = (len(stream) - 1) / span
        report_target("seam_throughput", quads_per_cycle=f"{rate:.3f}", limit=f"{1.0 / passes:.3f}", passes=passes, quads=len(stream))
        if rate < 1.0 / passes:
            failures.append(f"{passes}-pass seam quads ran at {rate:.3f} quads per cycle")
    await tb.finish()
    assert max(by_passes) > 1, "no seam quad needed a second pass"
    assert not failures, "; ".join(failures)


async def streaming(tb, name, pixels):
    """Stream 1:1 trilinear quads at the given top-left pixels and report the steady rate."""
    width = height = 256
    tb.add_texture(0, width, height, textures.noise(name), levels=3)
    tb.add_sampler(0, filter=FILTER_TRILINEAR, wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT)
    tb.send(quad(0.999, 0.999, (1.0 / width, 0.0), (0.0, 1.0 / height), lod=0.5))
    await tb.drain()
    first = len(tb.scoreboard.completed)
    fills_before = len(tb.axi.fills())
    for px, py in pixels:
        u, v = centre(px, py, width, height)
        # lod bias 0.5 on a one-texel footprint blends levels 0 and 1 half and half
        tb.send(quad(u, v, (1.0 / width, 0.0), (0.0, 1.0 / height), lod=0.5))
    await tb.drain()
    done = tb.scoreboard.completed[first:]
    fills = len(tb.axi.fills()) - fills_before
    passes = max(entry.trace.passes for entry in done)
    start = len(done) // 4
    steady = (len(done) - 1 - start) / (done[-1].transfer_cycle - done[start].transfer_cycle)
    overall = len(done) / (done[-1].transfer_cycle - done[0].accept_cycle)
    report_target(name, quads_per_cycle=f"{steady:.3f}", overall=f"{overall:.3f}", limit="0.900", passes=passes,
                  quads=len(done), bytes_per_quad=f"{64 * fills / len(done):.1f}")
    await tb.finish()
    return steady


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_streaming_trilinear_throughput(dut):
    """1:1 trilinear RGBA8 in 8x8-pixel blocks over fresh texels (about 20 new bytes per quad) against a 160-cycle memory."""
    tb = CptTb(dut, "streaming_trilinear", latency=160)
    await tb.start()
    pixels = []
    # 8x8-pixel blocks in row order, the 16 quads of a block in 2x2 tile order
    for block in range(128):
        block_x, block_y = (block % 32) * 8, (block // 32) * 8
        for index in range(16):
            tile = index // 4
            pixels.append((block_x + (tile % 2) * 4 + (index % 2) * 2, block_y + (tile // 2) * 4 + ((index // 2) % 2) * 2))
    steady = await streaming(tb, "streaming_trilinear", pixels)
    assert steady >= 0.9, f"streaming ran at {steady:.3f} quads per cycle, target 0.9"


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_streaming_trilinear_scanline_throughput(dut):
    """The same 1:1 trilinear stream with quads in scanline order, so each row of quads stays in one row of tiles."""
    tb = CptTb(dut, "streaming_trilinear_scanline", latency=160)
    await tb.start()
    pixels = [(2 * (index % 128), 2 * (index // 128)) for index in range(2048)]
    steady = await streaming(tb, "streaming_trilinear_scanline", pixels)
    assert steady >= 0.9, f"scanline streaming ran at {steady:.3f} quads per cycle, target 0.9"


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
