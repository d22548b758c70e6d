import math

import cocotb
from cocotb.triggers import RisingEdge

from cases import cubes, textures
from cpt_tb import CptTb, model_trace, report_target, tiled_bytes
from descriptor_reads import (
    assert_id_table,
    descriptor_reads,
    pending_burst,
    reads_of,
    shared_samplers,
    shared_textures,
    wait_for_reads,
)
from elements import add_element_texture
from model import (
    ERROR_TEX_INVALID,
    ERROR_TEX_READ,
    ERROR_SMP_READ,
    ID_VALUE,
    INVALIDATE_SAMPLERS,
    INVALIDATE_TEXELS,
    INVALIDATE_TEXTURES,
    PARAM_RESET,
    REG_ERROR,
    REG_ID,
    REG_INVALIDATE,
    REG_PARAM,
    REG_SMP_BASE,
    REG_STATUS,
    REG_TEX_BASE,
    Request,
    TextureDescriptor,
)
from model.cache import Residency
from model.descriptors import FILTER_ANISOTROPIC, FILTER_BILINEAR, FILTER_POINT, FILTER_TRILINEAR, TYPE_2D_ARRAY, TYPE_CUBE
from model.formats import (
    FORMAT_BC3,
    FORMAT_RG16,
    FORMAT_RGB10A2,
    FORMAT_RGBA16F,
    FORMAT_RGBA8_SNORM,
    FORMAT_RGBA8_SRGB,
    FORMAT_RGBA8_UNORM,
)
from model.fp import f32_bits
from model.memory import BEAT_BYTES, LINE_BYTES, RESP_EXOKAY
from model.texel import WRAP_CLAMP_BORDER, WRAP_CLAMP_EDGE, WRAP_MIRROR, WRAP_REPEAT
from quads import point_quad, quad, random_cube_quad, random_quad
from signals import signal_int

HIT_LATENCY_LIMIT = 32
PARAMETER_SET_UNIT = 2
FILL_IDS = range(0, 96)
DESCRIPTOR_IDS = range(96, 128)


def duplicate(request):
    return Request(**{**request.__dict__})


def probe_count(trace):
    return max([lane.probes for lane in trace.lanes] or [1])


def lane_request(lanes, width, height, **fields):
    """Request with explicit derivatives per lane, ``lanes`` as (x, y, (dudx, dvdx), (dudy, dvdy)) in texels."""
    return Request.from_floats(
        [x / width for x, _, _, _ in lanes], [y / height for _, y, _, _ in lanes],
        dudx=[dx[0] / width for _, _, dx, _ in lanes], dvdx=[dx[1] / height for _, _, dx, _ in lanes],
        dudy=[dy[0] / width for _, _, _, dy in lanes], dvdy=[dy[1] / height for _, _, _, dy in lanes],
        **fields)


# hit timing

async def warm(tb, requests):
    """Send ``requests`` once and drain, returning the residency model after them and the fill count."""
    residency = Residency()
    for request in requests:
        tb.send(duplicate(request))
    await tb.drain()
    for entry in tb.scoreboard.completed[-len(requests):]:
        residency.access(entry.trace)
    return residency, len(tb.axi.fills())


async def send_alone(tb, requests):
    entries = []
    for request in requests:
        tb.send(duplicate(request))
        await tb.drain()
        await tb.cycles(3)
        entries.append(tb.scoreboard.completed[-1])
    return entries


async def send_back_to_back(tb, requests, repeats):
    first = len(tb.scoreboard.completed)
    for _ in range(repeats):
        for request in requests:
            tb.send(duplicate(request))
    await tb.drain()
    return tb.scoreboard.completed[first:]


def stream_rate(entries):
    accept_span = entries[-1].accept_cycle - entries[0].accept_cycle
    response_span = entries[-1].transfer_cycle - entries[0].transfer_cycle
    return (len(entries) - 1) / max(accept_span, response_span, 1)


def edge_position(rng, size):
    """A texel coordinate within a texel of either edge of an axis, or inside."""
    pick = rng.random()
    if pick < 0.35:
        return rng.uniform(-0.6, 1.0)
    if pick < 0.7:
        return rng.uniform(size - 1.0, size + 0.6)
    return rng.uniform(1.0, size - 1.0)


def major_for_count(tb, count, width, height, smp, tex):
    """Major radius in texels for which the model gives ``count`` probes with a one-texel minor radius."""
    for scale in (1.0, 1.01, 0.99, 1.03, 0.97, 1.06, 0.94):
        major = (count + 1) / 2 * scale
        lanes = [(width / 2, height / 2, (major, 0.0), (0.0, 1.0))] * 4
        if model_trace(tb, lane_request(lanes, width, height, tex=tex, smp=smp)).lanes[0].probes == count:
            return major
    raise AssertionError(f"no major radius near {(count + 1) / 2} texels gives {count} probes in the model")


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_hit_timing_remaining_modes(dut):
    """Hit latency and back-to-back rate in the modes that the other timing tests leave out: RGBA8 snorm and sRGB,
    RGB10A2, RG16 and RGBA16F textures, clamp to edge and clamp to border at the edges, 2D arrays, depth compare, the
    Gaussian probe filter, and anisotropic quads with the Gaussian probe filter and with clamp to border. Each quad
    alone returns within 32 + (Nmax - 1) cycles, and a stream runs at one quad per Nmax cycles."""
    tb = CptTb(dut, "hit_timing_remaining_modes", latency=160)
    await tb.start()
    size = 16
    add_element_texture(tb, 0, size, size, textures.noise("timing_snorm"), FORMAT_RGBA8_SNORM)
    add_element_texture(tb, 1, size, size, textures.noise("timing_srgb"), FORMAT_RGBA8_SRGB)
    add_element_texture(tb, 2, size, size, textures.noise("timing_rgb10a2"), FORMAT_RGB10A2)
    add_element_texture(tb, 3, size, size, textures.noise("timing_rg16"), FORMAT_RG16)
    add_element_texture(tb, 4, size, size, textures.noise64("timing_rgba16f"), FORMAT_RGBA16F)
    add_element_texture(tb, 5, size, size, textures.noise("timing_array"), FORMAT_RGBA8_UNORM, kind=TYPE_2D_ARRAY, layers=3)
    add_element_texture(tb, 6, 32, 32, textures.noise("timing_aniso"), FORMAT_RGBA8_UNORM)
    border = (f32_bits(0.25), f32_bits(0.5), f32_bits(0.75), f32_bits(1.0))
    filters = (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR, FILTER_ANISOTROPIC)
    for index, filter_mode in enumerate(filters):
        tb.add_sampler(index, filter=filter_mode, wrap_u=WRAP_CLAMP_EDGE, wrap_v=WRAP_CLAMP_EDGE)
        tb.add_sampler(4 + index, filter=filter_mode, wrap_u=WRAP_CLAMP_BORDER, wrap_v=WRAP_CLAMP_BORDER, border=border)
    tb.add_sampler(8, filter=FILTER_BILINEAR, probe_filter=1, wrap_u=WRAP_MIRROR, wrap_v=WRAP_REPEAT)
    tb.add_sampler(9, filter=FILTER_TRILINEAR, probe_filter=1, wrap_u=WRAP_REPEAT, wrap_v=WRAP_MIRROR)
    tb.add_sampler(10, filter=FILTER_BILINEAR, compare=True, compare_function=1, wrap_u=WRAP_CLAMP_EDGE, wrap_v=WRAP_CLAMP_EDGE)
    tb.add_sampler(11, filter=FILTER_TRILINEAR, compare=True, compare_function=6, wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT)
    tb.add_sampler(12, filter=FILTER_ANISOTROPIC, probe_filter=1, max_probes=8, parameter_set=PARAMETER_SET_UNIT,
                   wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT)
    tb.add_sampler(13, filter=FILTER_ANISOTROPIC, max_probes=4, parameter_set=PARAMETER_SET_UNIT,
                   wrap_u=WRAP_CLAMP_BORDER, wrap_v=WRAP_CLAMP_BORDER, border=border)
    rng = tb.rng

    def isotropic(tex, samplers, count=12, layers=1, compare=False, edges=True):
        requests = []
        for index in range(count):
            x = edge_position(rng, size) if edges else rng.uniform(1.0, size - 1.0)
            y = edge_position(rng, size) if edges else rng.uniform(1.0, size - 1.0)
            step = rng.choice([0.5, 1.0, 1.5])
            fields = dict(tex=tex, smp=samplers[index % len(samplers)])
            if layers > 1:
                fields["r"] = [rng.uniform(-0.4, layers - 0.6) for _ in range(4)]
            if compare:
                fields["ref"] = [rng.uniform(0.0, 1.0) for _ in range(4)]
            requests.append(quad(x / size, y / size, (step / size, 0.0), (0.0, step / size), **fields))
        return requests

    def anisotropic(tex, smp, probes, count=8, edges=False):
        major = major_for_count(tb, probes, 32, 32, smp, tex)
        requests = []
        for _ in range(count):
            lanes = []
            for lane in range(4):
                angle = rng.choice([0.0, math.pi / 2, math.pi / 4, 2.0])
                x = (major * math.cos(angle), major * math.sin(angle))
                y = (-math.sin(angle), math.cos(angle))
                position = (edge_position(rng, 32), edge_position(rng, 32)) if edges else (rng.uniform(8, 24), rng.uniform(8, 24))
                lanes.append((*position, x, y))
            requests.append(lane_request(lanes, 32, 32, tex=tex, smp=smp))
        return requests

    cases = [
        ("snorm_clamp_edge", isotropic(0, [0, 1, 2, 3])),
        ("srgb_clamp_border", isotropic(1, [4, 5, 6, 7])),
        ("rgb10a2_gaussian", isotropic(2, [8, 9])),
        ("rg16_depth_compare", isotropic(3, [10, 11], compare=True)),
        ("rgba16f_clamp", isotropic(4, [1, 5, 2, 6])),
        ("array_layers", isotropic(5, [1, 2, 5, 4], layers=3)),
        ("aniso_gaussian_nmax_8", anisotropic(6, 12, 8)),
        ("aniso_border_nmax_4", anisotropic(6, 13, 4, edges=True)),
    ]
    failures = []
    for name, requests in cases:
        await tb.invalidate(INVALIDATE_TEXELS)
        residency, fills = await warm(tb, requests)
        singles = await send_alone(tb, requests)
        stream = await send_back_to_back(tb, requests, 4 if probe_count(singles[0].trace) == 1 else 2)
        for entry in singles + stream:
            if not residency.access(entry.trace).all_hit:
                failures.append(f"{name}: a measured quad misses in the residency model")
                break
        refetched = len(tb.axi.fills()) - fills
        if refetched:
            failures.append(f"{name}: {refetched} lines fetched while the warmed quads were measured")
        latencies = [entry.first_valid_cycle - entry.accept_cycle for entry in singles]
        limits = [HIT_LATENCY_LIMIT + probe_count(entry.trace) - 1 for entry in singles]
        nmax = max(probe_count(entry.trace) for entry in stream)
        rate = stream_rate(stream)
        report_target(f"remaining_modes_{name}", cycles=max(latencies), min_cycles=min(latencies), limit=max(limits),
                      quads_per_cycle=f"{rate:.4f}", rate_limit=f"{1.0 / nmax:.4f}", nmax=nmax)
        over = [(cycles, limit) for cycles, limit in zip(latencies, limits) if cycles > limit]
        if over:
            failures.append(f"{name}: {len(over)} quads over their latency limit, worst {max(over)} (cycles, limit)")
        if rate < 0.999 / nmax:
            failures.append(f"{name}: {rate:.4f} quads per cycle, limit {1.0 / nmax:.4f}")
        if name.startswith("aniso") and nmax == 1:
            failures.append(f"{name}: the model gives one probe, the case needs several")
    await tb.finish()
    assert not failures, "; ".join(failures)


# AXI read master

class ArMonitor:
    """AXI4 address channel rules at every rising edge: an address offered while ARREADY is low stays offered with
    the same payload until it is taken."""

    NAMES = ("m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize", "m_axi_arburst", "m_axi_arlock", "m_axi_arcache",
             "m_axi_arprot")

    def __init__(self, tb):
        self.tb = tb
        self.held = None
        self.stalled = 0
        self.violations = []
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while self.running:
            await RisingEdge(dut.clk)
            if signal_int(dut.rst_n) != 1:
                self.held = None
                continue
            valid = signal_int(dut.m_axi_arvalid)
            ready = signal_int(dut.m_axi_arready)
            payload = tuple(signal_int(getattr(dut, name)) for name in self.NAMES)
            if self.held is not None:
                if valid != 1:
                    self.violations.append(f"cycle {self.tb.cycle()}: ARVALID dropped before ARREADY (id {self.held[0]})")
                elif payload != self.held:
                    self.violations.append(f"cycle {self.tb.cycle()}: AR payload changed while waiting, {self.held} to {payload}")
            if valid == 1 and ready == 0:
                self.held = payload
                self.stalled += 1
            else:
                self.held = None

    def stop(self):
        self.running = False


def ar_kind(arid):
    return "fill" if arid in FILL_IDS else "descriptor"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_ar_offer_held_until_taken(dut):
    """Random traffic with descriptor misses and fills under an ARREADY that is mostly low: every address offered on
    AR stays offered with the same ID, address and burst fields until ARREADY takes it."""
    tb = CptTb(dut, "ar_offer_held_until_taken", latency=120)
    await tb.start()
    monitor = ArMonitor(tb)
    size = 64
    tb.add_texture(0, size, size, textures.noise("ar_offer_held"), levels=1)
    shared_textures(tb, list(range(10, 34)))
    shared_samplers(tb, [0] + list(range(40, 64)))
    tb.axi.ar_ready_probability = 0.25
    tb.axi.interleave = True
    tb.driver.gap_probability = 0.2
    for _ in range(160):
        if tb.rng.random() < 0.5:
            tb.send(random_quad(tb.rng, size, size, tex=0, smp=0, levels=1))
        else:
            tb.send(random_quad(tb.rng, 16, 16, tex=tb.rng.randrange(10, 34), smp=tb.rng.randrange(40, 64), levels=5))
    await tb.finish()
    monitor.stop()
    kinds = [ar_kind(arid) for _, arid, _, _ in tb.axi.log]
    tb.log.info("%d cycles with an address offered and ARREADY low, %d fills and %d descriptor reads", monitor.stalled,
                kinds.count("fill"), kinds.count("descriptor"))
    assert not monitor.violations, f"{len(monitor.violations)} AR channel violations, first: {monitor.violations[0]}"
    assert monitor.stalled > 200 and kinds.count("descriptor") >= 40, "too little AR traffic met a low ARREADY"


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_descriptor_read_ahead_of_waiting_fills(dut):
    """Descriptor reads take priority over fills on AR. ARREADY is held low while four quads wait for sixteen fills,
    then a quad with a texture descriptor that is not held arrives. Once ARREADY rises, the address already offered
    is taken first and the descriptor read next, ahead of every fill that waited with it."""
    tb = CptTb(dut, "descriptor_read_ahead_of_waiting_fills", latency=120)
    await tb.start()
    monitor = ArMonitor(tb)
    size = 64
    tb.add_texture(0, size, size, textures.noise("descriptor_read_ahead"), levels=1)
    shared_textures(tb, [10, 11, 12])
    tb.add_sampler(0, filter=FILTER_BILINEAR)
    tb.send(point_quad(0.5 / size, 0.5 / size, tex=0, smp=0))
    await tb.drain()
    await tb.invalidate(INVALIDATE_TEXELS)
    tb.axi.ar.pause = True
    # each lane in its own tile, sixteen lines in all
    for index in range(4):
        x, y = 2.5 + 16 * (index % 2), 2.5 + 16 * (index // 2)
        tb.send(quad(x / size, y / size, (8.0 / size, 0.0), (0.0, 8.0 / size), tex=0, smp=0))
    await tb.cycles(80)
    offered = (signal_int(dut.m_axi_arvalid), signal_int(dut.m_axi_arid), signal_int(dut.m_axi_araddr))
    tb.send(quad(3.5 / 16, 4.5 / 16, (1 / 16, 0.0), (0.0, 1 / 16), tex=12, smp=0))
    await tb.cycles(80)
    since = len(tb.axi.log)
    tb.axi.ar.pause = False
    await tb.drain()
    monitor.stop()
    order = tb.axi.log[since:]
    kinds = [ar_kind(arid) for _, arid, _, _ in order]
    tb.log.info("AR order after ARREADY rose: %s", " ".join(kinds[:12]))
    await tb.finish()

    assert not monitor.violations, f"{len(monitor.violations)} AR channel violations, first: {monitor.violations[0]}"
    assert offered[0] == 1 and offered[1] in FILL_IDS, f"no fill offered on AR while ARREADY was held low: {offered}"
    assert order and (order[0][1], order[0][2]) == (offered[1], offered[2]), "the first address taken is not the one held on AR"
    assert "descriptor" in kinds, "the texture descriptor read was never issued"
    position = kinds.index("descriptor")
    assert kinds[position:].count("fill") >= 2, f"too few fills waited behind the descriptor read ({kinds})"
    assert position <= 1, (f"the descriptor read was issued after {position} fills that waited with it, expected only the "
                           f"fill already offered on AR ahead of it")


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_exokay_is_okay(dut):
    """EXOKAY on every beat of texel fills and of texture and sampler descriptor reads is treated as OKAY."""
    tb = CptTb(dut, "exokay_is_okay", latency=60)
    await tb.start()
    tb.axi.reorder = True
    width = height = 32
    texture = tb.add_texture(0, width, height, textures.brick(seed="exokay"), levels=6)
    tb.add_sampler(0, filter=FILTER_TRILINEAR)
    tb.add_sampler(1, filter=FILTER_ANISOTROPIC, max_probes=4)
    for beat in range(2):
        tb.memory.set_error(tb.model.texture_address(0) + BEAT_BYTES * beat, RESP_EXOKAY)
    for index in range(2):
        tb.memory.set_error(tb.model.sampler_address(index), RESP_EXOKAY)
    for level in range(texture.levels):
        start = texture.level_start(level, 0)
        for offset in range(0, max(texture.level_bytes(level), LINE_BYTES), BEAT_BYTES):
            tb.memory.set_error(start + offset, RESP_EXOKAY)
    for _ in range(60):
        tb.send(random_quad(tb.rng, width, height, tex=0, smp=tb.rng.randrange(2), levels=6))
    await tb.finish()
    errors = sum(1 for done in tb.scoreboard.completed if done.response.error)
    fills = [burst for burst in tb.axi.bursts if burst.arid in FILL_IDS and RESP_EXOKAY in burst.responses]
    descriptors = [burst for burst in tb.axi.bursts if burst.arid in DESCRIPTOR_IDS and RESP_EXOKAY in burst.responses]
    tb.log.info("%d fills and %d descriptor reads returned EXOKAY, %d error responses", len(fills), len(descriptors), errors)
    assert errors == 0, f"{errors} quads reported an error on EXOKAY data"
    assert len(fills) > 10 and len(descriptors) == 3, f"EXOKAY reached {len(fills)} fills and {len(descriptors)} descriptor reads"
    await tb.apb_read(REG_ERROR, 0)


# registers

async def apb_write_prot(tb, address, data, prot, strobe=0xF):
    """An APB write with a given PPROT, which the block ignores."""
    refused = tb.model.apb_write(address, data, strobe)
    await tb.apb.write(address, data, strb=strobe, prot=prot, error_expected=refused)
    tb.last_apb_complete = tb.cycle()
    await tb.cycles(2)
    return refused


async def warm_quads(tb, requests):
    for request in requests:
        tb.send(duplicate(request))
    await tb.drain()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_refused_and_ignored_register_writes(dut):
    """Refused writes have no effect: an INVALIDATE with partial strobes, an ERROR write-one-to-clear with partial
    strobes and a PARAM write with a zero factor. INVALIDATE bits above bit 2 are ignored, and PPROT is ignored."""
    tb = CptTb(dut, "refused_and_ignored_register_writes", latency=100)
    await tb.start()
    size = 32
    tb.add_texture(0, size, size, textures.text(), levels=6)
    tb.add_sampler(0, filter=FILTER_TRILINEAR)
    tb.add_sampler(1, filter=FILTER_ANISOTROPIC, max_probes=8, parameter_set=PARAMETER_SET_UNIT)
    bad = TextureDescriptor(base=0, width=8, height=8, valid=False)
    tb.memory.write(tb.model.texture_address(1), bad.pack())
    requests = [random_quad(tb.rng, size, size, tex=0, smp=index % 2, levels=6, span=(0.1, 0.9)) for index in range(24)]
    await warm_quads(tb, requests)

    async def reads_when_sent_again(label):
        since = len(tb.axi.log)
        await warm_quads(tb, requests)
        new = tb.axi.log[since:]
        tb.log.info("%s: %d AXI reads when the warm quads are sent again", label, len(new))
        return len(new)

    assert await reads_when_sent_again("warm") == 0, "the warm quads read memory again with nothing invalidated"
    await tb.apb_write(REG_INVALIDATE, INVALIDATE_TEXTURES | INVALIDATE_SAMPLERS | INVALIDATE_TEXELS, strobe=0x3, refused=True)
    assert await reads_when_sent_again("refused invalidate") == 0, "an INVALIDATE refused for its strobes invalidated"
    await tb.apb_write(REG_INVALIDATE, 0xFFFFFFF8, refused=False)
    assert await reads_when_sent_again("invalidate bits 31:3") == 0, "INVALIDATE bits above bit 2 invalidated"

    # a refused PARAM write leaves the set as it was for the quads that use it
    refused = await apb_write_prot(tb, REG_PARAM + 4 * PARAMETER_SET_UNIT, (1 << 31) | (0x100 << 20) | 0x200, 2)
    assert refused, "the model accepts a PARAM write with a zero blurFactor"
    await tb.apb_read(REG_PARAM + 4 * PARAMETER_SET_UNIT, PARAM_RESET[PARAMETER_SET_UNIT])
    assert await reads_when_sent_again("refused parameter write") == 0

    # ERROR keeps its bits through refused and unrelated write-one-to-clear writes
    tb.send(quad(0.3, 0.3, (0.05, 0.0), (0.0, 0.05), tex=1, smp=0))
    await tb.drain()
    await tb.apb_read(REG_ERROR, ERROR_TEX_INVALID)
    await tb.apb_write(REG_ERROR, 0x1F, strobe=0x1, refused=True)
    await tb.apb_read(REG_ERROR, ERROR_TEX_INVALID)
    await tb.apb_write(REG_ERROR, 0x1F & ~ERROR_TEX_INVALID, refused=False)
    await tb.apb_read(REG_ERROR, ERROR_TEX_INVALID)
    await tb.apb_write(REG_ERROR, ERROR_TEX_INVALID, refused=False)
    await tb.apb_read(REG_ERROR, 0)

    # every PPROT value, on reads, writes, a refused write and an invalidate that takes effect
    for prot in range(8):
        value = (prot + 1) << 20 | (prot + 3) << 10 | (prot + 5)
        assert not await apb_write_prot(tb, REG_PARAM + 12, value, prot)
        data = await tb.apb.read(REG_PARAM + 12, prot=prot)
        await tb.cycles(2)
        assert int.from_bytes(data, "little") == value, f"PARAM3 with PPROT {prot}: {int.from_bytes(data, 'little'):#x}"
        assert await apb_write_prot(tb, REG_ID, 0, prot), "the model accepts a write of ID"
    await tb.apb_read(REG_ID, ID_VALUE)
    await apb_write_prot(tb, REG_INVALIDATE, INVALIDATE_TEXELS | INVALIDATE_TEXTURES, 5)
    since = len(tb.axi.log)
    await warm_quads(tb, requests[:4])
    kinds = {"fill" if arid in FILL_IDS else "descriptor" for _, arid, _, _ in tb.axi.log[since:]}
    assert kinds == {"fill", "descriptor"}, f"an INVALIDATE written with PPROT 5 left {kinds or 'no reads'} after it"
    await tb.finish()


class ApbAccesses:
    """Completed APB accesses as (cycle, write, address, read data), sampled at every rising edge."""

    def __init__(self, tb):
        self.tb = tb
        self.log = []
        self.running = True
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while self.running:
            await RisingEdge(dut.clk)
            if signal_int(dut.s_apb_psel) == 1 and signal_int(dut.s_apb_penable) == 1 and signal_int(dut.s_apb_pready) == 1:
                self.log.append((self.tb.cycle(), signal_int(dut.s_apb_pwrite), signal_int(dut.s_apb_paddr),
                                 signal_int(dut.s_apb_prdata)))

    def stop(self):
        self.running = False


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_error_event_beside_clear(dut):
    """A write-one-to-clear of ERROR bit 2 lands at a different edge of each of 48 runs of quads with an invalid texture
    descriptor, every quad raising that bit, and a read follows the write directly. The read returns the value after
    the write's edge, so where an error event met the write the bit stays set. A quad accepted after the write sets
    the bit again, and a write after the run clears it."""
    tb = CptTb(dut, "error_event_beside_clear", latency=60)
    await tb.start()
    bad = TextureDescriptor(base=0, width=8, height=8, valid=False)
    tb.memory.write(tb.model.texture_address(1), bad.pack())
    tb.add_sampler(0, filter=FILTER_BILINEAR)
    tb.send(point_quad(0.5, 0.5, tex=1, smp=0))
    await tb.drain()
    assert tb.model.error & ERROR_TEX_INVALID, "the model raises no check error for the invalid texture descriptor"
    await tb.apb_write(REG_ERROR, ERROR_TEX_INVALID)
    await tb.apb_read(REG_ERROR, 0)
    accesses = ApbAccesses(tb)
    run = 40
    inside = []
    outcomes = []
    for offset in range(0, 96, 2):
        first = len(tb.scoreboard.completed)
        start = len(accesses.log)
        for _ in range(run):
            tb.send(point_quad(0.5, 0.5, tex=1, smp=0))
        await tb.cycles(offset)
        tb.apb.write_nowait(REG_ERROR, ERROR_TEX_INVALID)
        tb.apb.read_nowait(REG_ERROR)
        await tb.apb.wait()
        await tb.drain()
        await tb.cycles(4)
        entries = tb.scoreboard.completed[first:]
        assert len(entries) == run and all(entry.response.error for entry in entries), "a quad of the run did not fail"
        pair = accesses.log[start:start + 2]
        assert [(write, address) for _, write, address, _ in pair] == [(1, REG_ERROR), (0, REG_ERROR)], f"APB accesses {pair}"
        (cleared, _, _, _), (read, _, _, value) = pair
        assert read == cleared + 2, f"the read ended at edge {read}, not directly after the write at edge {cleared}"
        final = await tb.apb_read(REG_ERROR)
        accepts = [entry.accept_cycle for entry in entries]
        outcomes.append(f"{cleared - accepts[0]}:{(value >> 2) & 1}")
        if accepts[0] + 16 <= cleared < accepts[-1]:
            inside.append(bool(value & ERROR_TEX_INVALID))
        if cleared < accepts[-1]:
            assert final & ERROR_TEX_INVALID, f"offset {offset}: quads accepted after the clear at edge {cleared} left bit 2 clear"
        await tb.apb_write(REG_ERROR, ERROR_TEX_INVALID)
        await tb.apb_read(REG_ERROR, 0)
    accesses.stop()
    await tb.finish()
    tb.log.info("bit 2 read directly after each clear, by the clear's edge from the run's first acceptance: %s",
                " ".join(outcomes))
    tb.log.info("%d clears inside a run, bit 2 read back set after %d of them", len(inside), sum(inside))
    assert len(inside) >= 8, f"only {len(inside)} clears landed inside a run of error quads"
    assert any(inside), "every read directly after a clear inside a run shows bit 2 clear, so the clear won over the events"


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_base_write_keeps_cached_descriptors(dut):
    """A table base write alone keeps the cached descriptors: held indices are used as they were and read no memory,
    new indices are read at the new base, and an invalidate of one kind then reads that kind at the new base."""
    tb = CptTb(dut, "base_write_keeps_cached_descriptors", latency=120)
    await tb.start()
    second_textures, second_samplers = 0x80_0060_0000, 0x80_0070_0000
    first_texture, first_sampler = tb.model.tex_base, tb.model.smp_base
    tb.add_texture(3, 16, 16, textures.brick(seed="first_table"), levels=5)
    tb.add_texture(4, 16, 16, textures.text(), levels=5)
    tb.add_sampler(3, filter=FILTER_BILINEAR)
    tb.add_sampler(4, filter=FILTER_POINT, wrap_u=WRAP_MIRROR)
    tb.model.tex_base, tb.model.smp_base = second_textures >> 8, second_samplers >> 8
    tb.add_texture(3, 16, 16, textures.checkerboard(cell=2), levels=5)
    tb.add_texture(4, 16, 16, textures.noise("second_table"), levels=5)
    tb.add_sampler(3, filter=FILTER_TRILINEAR, wrap_u=WRAP_CLAMP_EDGE)
    tb.add_sampler(4, filter=FILTER_BILINEAR, wrap_v=WRAP_MIRROR)
    tb.model.tex_base, tb.model.smp_base = first_texture, first_sampler

    def traffic(pairs, count=24):
        for index in range(count):
            tex, smp = pairs[index % len(pairs)]
            tb.send(random_quad(tb.rng, 16, 16, tex=tex, smp=smp, levels=5))

    traffic([(3, 3)])
    await tb.drain()
    await tb.apb_write(REG_TEX_BASE, second_textures >> 8)
    await tb.apb_write(REG_SMP_BASE, second_samplers >> 8)
    since = len(tb.axi.log)
    traffic([(3, 3), (4, 4), (3, 4), (4, 3)])
    await tb.drain()
    reads = sorted((read.kind, read.index, read.address) for read in descriptor_reads(tb, since))
    expected = sorted([("texture", 4, tb.model.texture_address(4)), ("sampler", 4, tb.model.sampler_address(4))])
    assert reads == expected, f"descriptor reads after the base writes {reads}, expected only index 4 at the new base"

    since = len(tb.axi.log)
    await tb.invalidate(INVALIDATE_TEXTURES)
    traffic([(3, 3), (4, 4)])
    await tb.drain()
    reads = sorted((read.kind, read.index, read.address) for read in descriptor_reads(tb, since))
    expected = sorted([("texture", 3, tb.model.texture_address(3)), ("texture", 4, tb.model.texture_address(4))])
    assert reads == expected, f"descriptor reads after the texture invalidate {reads}, expected textures 3 and 4 at the new base"
    assert_id_table(tb)
    await tb.finish()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_memory_write_seen_after_invalidate(dut):
    """Texels, the texture descriptor and the sampler descriptor are rewritten in memory while every line and
    descriptor that a set of quads uses is held. Sent again, the quads read no memory and return the results of the
    old bytes, and after an invalidate of all three kinds they read and return the new ones."""
    tb = CptTb(dut, "memory_write_seen_after_invalidate", latency=80)
    await tb.start()
    size = 16
    texture = tb.add_texture(0, size, size, textures.noise("memory_write_old"), levels=5)
    tb.add_sampler(0, filter=FILTER_TRILINEAR)
    requests = [random_quad(tb.rng, size, size, tex=0, smp=0, levels=5, span=(0.1, 0.9)) for _ in range(24)]
    residency, _ = await warm(tb, requests)

    # the model keeps the old image, the AXI memory takes the new bytes
    tb.model.memory = tb.memory.snapshot()
    for level in range(texture.levels):
        level_width, level_height = texture.level_size(level)
        codes = textures.noise("memory_write_new_texels")(level, 0, level_width, level_height)
        tb.memory.write(texture.level_start(level, 0), tiled_bytes(codes, 4))
    tb.add_texture(0, size, size, textures.noise("memory_write_new_texture"), levels=3)
    tb.add_sampler(0, filter=FILTER_BILINEAR, wrap_u=WRAP_MIRROR)

    since = len(tb.axi.log)
    held = await send_back_to_back(tb, requests, 1)
    reads = len(tb.axi.log) - since
    misses = sum(1 for entry in held if not residency.access(entry.trace).all_hit)
    assert misses == 0, f"{misses} quads miss in the residency model, the case needs every line held"
    assert reads == 0, f"{reads} AXI reads with every line and descriptor held and nothing invalidated"

    tb.model.memory = tb.memory
    await tb.invalidate(INVALIDATE_TEXTURES | INVALIDATE_SAMPLERS | INVALIDATE_TEXELS)
    since = len(tb.axi.log)
    fresh = await send_back_to_back(tb, requests, 1)
    fetched = {(read.kind, read.index) for read in descriptor_reads(tb, since)}
    fills = sum(1 for _, arid, _, _ in tb.axi.log[since:] if arid in FILL_IDS)
    differ = sum(1 for old, new in zip(held, fresh) if old.response.lanes != new.response.lanes)
    tb.log.info("%d of %d quads differ between the held and the new bytes, %d fills after the invalidate", differ,
                len(requests), fills)
    assert fetched == {("texture", 0), ("sampler", 0)}, f"descriptor reads after the invalidate: {sorted(fetched)}"
    assert fills > 0, "no line was fetched after the texel invalidate"
    assert differ >= len(requests) // 2, f"only {differ} quads tell the old bytes from the new ones"
    await tb.finish()


# reset

@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_reset_clears_registers_and_caches(dut):
    """A reset returns every register to its reset value and clears the descriptor caches and the texel cache: with
    texels and descriptors rewritten in memory and never invalidated, the quads after the reset see the new bytes."""
    tb = CptTb(dut, "reset_clears_registers_and_caches", latency=100)
    await tb.start()
    size = 32
    texture = tb.add_texture(0, size, size, textures.noise("reset_clears_old"), levels=6)
    tb.add_sampler(0, filter=FILTER_TRILINEAR)
    tb.add_sampler(1, filter=FILTER_ANISOTROPIC, max_probes=4, parameter_set=1)
    tb.memory.write(tb.model.texture_address(1), TextureDescriptor(base=0, width=4, height=4, valid=False).pack())
    requests = [random_quad(tb.rng, size, size, tex=0, smp=index % 2, levels=6) for index in range(40)]
    await warm_quads(tb, requests)
    tb.send(quad(0.5, 0.5, (0.1, 0.0), (0.0, 0.1), tex=1, smp=0))
    await tb.drain()
    values = {REG_PARAM: 0x8804C8F0, REG_PARAM + 4: 0x15013201, REG_PARAM + 8: 0x9003F8FF, REG_PARAM + 12: 0x0FF00401}
    for address, value in values.items():
        await tb.apb_write(address, value, refused=False)
        await tb.apb_read(address, value)
    await tb.apb_read(REG_ERROR, ERROR_TEX_INVALID)
    await tb.apb_read(REG_TEX_BASE, tb.model.tex_base)

    # new bytes behind every descriptor and texel, with nothing invalidated
    for level in range(texture.levels):
        level_width, level_height = texture.level_size(level)
        codes = textures.noise("reset_clears_new")(level, 0, level_width, level_height)
        tb.memory.write(texture.level_start(level, 0), tiled_bytes(codes, 4))
    tb.add_sampler(0, filter=FILTER_BILINEAR, wrap_u=WRAP_MIRROR)
    tb.add_sampler(1, filter=FILTER_ANISOTROPIC, max_probes=4, parameter_set=0, probe_filter=1)

    await tb.reset(configure=False)
    await tb.cycles(4)
    await tb.apb_read(REG_ID, ID_VALUE)
    await tb.apb_read(REG_TEX_BASE, 0)
    await tb.apb_read(REG_SMP_BASE, 0)
    await tb.apb_read(REG_STATUS, 0)
    await tb.apb_read(REG_ERROR, 0)
    for k in range(4):
        await tb.apb_read(REG_PARAM + 4 * k, PARAM_RESET[k])

    await tb.configure()
    since = len(tb.axi.log)
    first = len(tb.scoreboard.completed)
    await warm_quads(tb, requests)
    needed = {line for entry in tb.scoreboard.completed[first:] for line in entry.trace.lines}
    fetched = {address // LINE_BYTES for _, arid, address, _ in tb.axi.log[since:] if arid in FILL_IDS}
    read = {(read.kind, read.index) for read in descriptor_reads(tb, since)}
    assert needed <= fetched, f"{len(needed - fetched)} lines read after the reset were not fetched again"
    assert read == {("texture", 0), ("sampler", 0), ("sampler", 1)}, f"descriptor reads after the reset: {sorted(read)}"
    await tb.finish()


# descriptor reads

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_quads_after_failed_read_not_merged(dut):
    """A descriptor read fails while its quad waits behind an older quad's slow read. Quads on the same index accepted
    after the last beat of the failed read are not merged onto it: they get no error, and one new read of the index is
    made for them."""
    tb = CptTb(dut, "quads_after_failed_read_not_merged", latency=160)
    await tb.start()
    shared_textures(tb, [0, 50, 51])
    shared_samplers(tb, [0, 50, 51])
    for place in range(4):
        tb.send(quad((3.3 + place) / 16, 0.4, (0.9 / 16, 0.0), (0.0, 0.7 / 16), tex=0, smp=0))
    await tb.drain()
    for kind, mask, bit in (("texture", INVALIDATE_TEXTURES, ERROR_TEX_READ), ("sampler", INVALIDATE_SAMPLERS, ERROR_SMP_READ)):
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
        await wait_for_reads(tb, lambda: pending_burst(tb, slow) is not None)
        pending_burst(tb, slow).due_cycle += 600
        await wait_for_reads(tb, lambda: reads_of(tb, kind, 51, since) and pending_burst(tb, failing) is None
                             and failing not in [burst.address for burst in tb.axi.in_flight.values()], limit=1000)
        last_beat = tb.cycle()
        assert pending_burst(tb, slow) is not None, f"{kind}: the older read returned before the failed one"
        for place in range(3):
            tb.send(request(51, place + 2))
        await tb.drain()
        done = tb.scoreboard.completed[first:]
        flags = [entry.response.error for entry in done]
        accepted = [entry.accept_cycle for entry in done[2:]]
        reads = reads_of(tb, kind, 51, since)
        tb.log.info("%s: errors %s, later quads accepted at %s after the last beat at %d, %d reads of index 51", kind, flags,
                    accepted, last_beat, len(reads))
        assert min(accepted) > last_beat, f"{kind}: a later quad was accepted before the failed read's last beat"
        assert flags == [False, True, False, False, False], f"{kind}: error flags {flags}, expected only the issuing quad's"
        assert len(reads) == 2 and reads[1].cycle > last_beat, f"{kind}: {len(reads)} reads of index 51, expected the failed one and one after it"
        assert_id_table(tb, since)
        await tb.apb_read(REG_ERROR, bit)
        await tb.apb_write(REG_ERROR, 0x1F)
    await tb.finish()


# level of detail

@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_single_probe_at_1x1_level(dut):
    """Anisotropic lanes whose LOD lies one step below, exactly at and one step above the 1x1 level, reached by an
    explicit LOD, by a bias and through the sampler's bias, on textures with one, two and all levels and with LOD
    clamps: the count falls to one exactly at the 1x1 level of the unclamped LOD, and the clamp keeps it."""
    tb = CptTb(dut, "single_probe_at_1x1_level", latency=60)
    await tb.start()
    tb.monitor.ready_probability = 0.8
    shapes = {0: (64, 64, 2), 1: (64, 64, 7), 2: (64, 16, 1), 3: (16, 64, 3)}
    for tex, (width, height, levels) in shapes.items():
        tb.add_texture(tex, width, height, textures.noise(f"single_probe_{tex}"), levels=levels)
    samplers = {
        0: dict(),
        1: dict(probe_filter=1),
        2: dict(min_lod=0xFFF),
        3: dict(max_lod=0),
        4: dict(lod_bias=256),
        5: dict(lod_bias=-300, wrap_u=WRAP_MIRROR),
    }
    for smp, fields in samplers.items():
        tb.add_sampler(smp, filter=FILTER_ANISOTROPIC, max_probes=16, parameter_set=PARAMETER_SET_UNIT, **fields)
    rng = tb.rng
    sent = []
    sensitive = 0
    for tex, (width, height, levels) in shapes.items():
        boundary = 256 * (max(width, height).bit_length() - 1)
        for smp, fields in samplers.items():
            bias = fields.get("lod_bias", 0)
            for explicit in (True, False):
                # one footprint for the four lanes, so that they share one LOD, sent one step below, at and above the level
                angle = rng.uniform(0, 2 * math.pi)
                major = (7.2 * math.cos(angle), 7.2 * math.sin(angle))
                lanes = [(rng.uniform(0, width), rng.uniform(0, height), major, (-math.sin(angle), math.cos(angle)))
                         for _ in range(4)]
                expected = {}
                for delta in (-1, 0, 1):
                    request = lane_request(lanes, width, height, tex=tex, smp=smp)
                    if explicit:
                        target = boundary + delta - bias
                    else:
                        target = boundary + delta - bias - model_trace(tb, request).lanes[0].lod_raw
                    request.lod_explicit = explicit
                    request.lod = Request.from_floats(0, 0, lod=target / 256).lod
                    twin = tb.model.clone()
                    expected[delta] = twin.sample(request)
                    for lane in twin.last_trace.lanes:
                        assert lane.lod == boundary + delta, f"tex {tex} smp {smp}: model LOD {lane.lod}, case needs {boundary + delta}"
                        assert (lane.probes == 1) == (delta >= 0), f"tex {tex} smp {smp} delta {delta}: model gives {lane.probes} probes"
                    sent.append((tex, smp, delta, explicit))
                    tb.send(request)
                # the case tells the count apart only where one probe and several give different results
                sensitive += expected[-1].lanes != expected[0].lanes
    await tb.finish()
    tb.log.info("%d quads, %d of %d triples whose results differ between one step below and at the 1x1 level", len(sent),
                sensitive, len(sent) // 3)
    assert sensitive >= len(sent) // 6, f"only {sensitive} triples tell one probe from several in the model"


# largest textures

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_largest_textures(dut):
    """16384 x 16384, 16384 x 1 and 1 x 16384 RGBA8 textures with 15 levels, sampled at every level, at the repeat
    seams and at the far edges. Texels are written only around the sampled places, so the other bytes read as zero."""
    tb = CptTb(dut, "largest_textures", latency=100)
    await tb.start()
    tb.driver.gap_probability = 0.1
    tb.axi.reorder = True
    shapes = {0: (16384, 16384), 1: (16384, 1), 2: (1, 16384)}
    rng = tb.rng
    places = [(0.5 / 16384, 0.5 / 16384), (1.0 - 0.3 / 16384, 1.0 - 0.7 / 16384), (0.0, 0.5), (0.25, 1.0)] + \
             [(rng.random(), rng.random()) for _ in range(4)]
    radius = 12
    placed = {}
    for tex, (width, height) in shapes.items():
        texture = tb.add_texture(tex, width, height, None, levels=15, write=False)
        placed[tex] = texture
        for u, v in places:
            for level in range(15):
                level_width, level_height = texture.level_size(level)
                cx, cy = int(u * level_width), int(v * level_height)
                columns = sorted({(cx + dx) % level_width for dx in range(-radius, radius + 1)})
                rows = sorted({(cy + dy) % level_height for dy in range(-radius, radius + 1)})
                for y in rows:
                    for x in columns:
                        tb.memory.write(texture.texel_address(level, 0, x, y), rng.getrandbits(32).to_bytes(4, "little"))
    filters = ((FILTER_POINT, WRAP_REPEAT), (FILTER_BILINEAR, WRAP_REPEAT), (FILTER_TRILINEAR, WRAP_MIRROR),
               (FILTER_TRILINEAR, WRAP_CLAMP_EDGE), (FILTER_ANISOTROPIC, WRAP_REPEAT), (FILTER_BILINEAR, WRAP_CLAMP_BORDER))
    for smp, (filter_mode, wrap) in enumerate(filters):
        tb.add_sampler(smp, filter=filter_mode, wrap_u=wrap, wrap_v=wrap, max_probes=8, parameter_set=PARAMETER_SET_UNIT,
                       border=(f32_bits(0.5),) * 4)
    levels_seen = set()
    for tex, (width, height) in shapes.items():
        for u, v in places:
            for smp in range(len(filters)):
                level = rng.choice([-1, 0, 3, 7, 11, 13, 14, 15])
                texels = 2.0 ** (level + rng.uniform(0.0, 0.9))
                stretch = 4.0 if filters[smp][0] == FILTER_ANISOTROPIC else 1.0
                dx = (texels * stretch / width, 0.0)
                dy = (0.0, texels / height)
                fields = dict(tex=tex, smp=smp)
                if rng.random() < 0.3:
                    fields.update(lod=rng.choice([13.0, 13.5, 14.0, 14.75]), lod_explicit=True)
                request = quad(u, v, dx, dy, **fields)
                trace = model_trace(tb, request)
                levels_seen.update(lane.level for lane in trace.lanes)
                tb.send(request)
    await tb.finish()
    errors = sum(1 for done in tb.scoreboard.completed if done.response.error)
    tb.log.info("%d quads, levels read %s", len(tb.scoreboard.completed), sorted(levels_seen))
    assert errors == 0, f"{errors} quads on valid 16384-texel textures returned an error"
    assert {0, 7, 13, 14} <= levels_seen, f"the quads reached levels {sorted(levels_seen)} only"


# texel reads

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_fills_only_read_lines(dut):
    """Random traffic on a cold cache over 2D textures, 2D arrays, a cube map and a BC3 texture, with clamp to border,
    trilinear and anisotropic filtering: the block fetches exactly the lines that hold texels read with a non-zero
    weight in the addressed levels, layers and faces, and never a line that only a border texel or a zero weight
    would name."""
    tb = CptTb(dut, "fills_only_read_lines", latency=100)
    await tb.start()
    tb.driver.gap_probability = 0.2
    tb.monitor.ready_probability = 0.8
    tb.axi.interleave = True
    tb.axi.jitter = 30
    shapes = {
        0: (40, 24, FORMAT_RGBA8_UNORM, 0, 1, textures.noise("fills_2d")),
        1: (20, 12, FORMAT_RGBA16F, TYPE_2D_ARRAY, 4, textures.noise64("fills_array")),
        2: (16, 16, FORMAT_RGBA8_UNORM, TYPE_CUBE, 6, cubes.face_rgba8("fills_cube")),
        3: (24, 20, FORMAT_BC3, 0, 1, textures.block_noise("bc3", "fills_bc3")),
    }
    for tex, (width, height, fmt, kind, layers, generator) in shapes.items():
        add_element_texture(tb, tex, width, height, generator, fmt, kind=kind, layers=layers)
    wraps = ((WRAP_CLAMP_BORDER, WRAP_CLAMP_BORDER), (WRAP_CLAMP_BORDER, WRAP_REPEAT), (WRAP_MIRROR, WRAP_CLAMP_EDGE),
             (WRAP_REPEAT, WRAP_CLAMP_BORDER))
    samplers = []
    for filter_mode in (FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR, FILTER_ANISOTROPIC):
        for probe_filter in (0, 1):
            wrap_u, wrap_v = wraps[len(samplers) % len(wraps)]
            tb.add_sampler(len(samplers), filter=filter_mode, probe_filter=probe_filter, wrap_u=wrap_u, wrap_v=wrap_v,
                           max_probes=8, parameter_set=len(samplers) % 4, border=(f32_bits(0.25),) * 4)
            samplers.append(len(samplers))
    for _ in range(160):
        tex = tb.rng.randrange(len(shapes))
        width, height, fmt, kind, layers, _ = shapes[tex]
        smp = tb.rng.choice(samplers)
        if kind == TYPE_CUBE:
            tb.send(random_cube_quad(tb.rng, width, tex, smp, width.bit_length()))
        else:
            tb.send(random_quad(tb.rng, width, height, tex=tex, smp=smp, layers=layers, levels=max(width, height).bit_length(),
                                span=(-1.2, 2.2)))
    await tb.finish()
    needed = set()
    border_lanes = 0
    for done in tb.scoreboard.completed:
        assert not done.response.error, "a quad of this test returned an error"
        needed.update(done.trace.lines)
        border_lanes += sum(1 for lane in done.trace.lanes if lane.border)
    fetched = {address // LINE_BYTES for _, arid, address, _ in tb.axi.log if arid in FILL_IDS}
    extra = sorted(hex(line) for line in fetched - needed)
    missing = sorted(hex(line) for line in needed - fetched)
    tb.log.info("%d quads, %d lines read, %d fetched, %d lanes with border texels", len(tb.scoreboard.completed), len(needed),
                len(fetched), border_lanes)
    assert not extra, f"{len(extra)} lines fetched that no quad reads with a non-zero weight, first {extra[:4]}"
    assert not missing, f"{len(missing)} lines read by quads were never fetched, first {missing[:4]}"
    assert border_lanes > 20, f"only {border_lanes} lanes had border texels"
