import cocotb

from cases import textures
from cpt_tb import CptTb, report_target
from elements import add_element_texture, random_generator
from model.descriptors import FILTER_ANISOTROPIC, FILTER_BILINEAR, FILTER_POINT, FILTER_TRILINEAR
from model.formats import FORMAT_BC1, FORMAT_BC3, FORMAT_BC4, FORMAT_BC5, FORMAT_NAMES, FORMAT_R32F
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
