import cocotb

from cases import textures
from cpt_tb import CptTb
from descriptor_reads import (
    READ_SLOTS,
    InFlight,
    assert_id_table,
    descriptor_reads,
    error_prefix,
    pending_burst,
    reads_of,
    shared_samplers,
    shared_textures,
    wait_for_reads,
)
from model import ERROR_SMP_READ, ERROR_TEX_READ, INVALIDATE_SAMPLERS, INVALIDATE_TEXTURES, REG_ERROR, Request
from model.descriptors import FILTER_POINT
from quads import point_quad, quad

BOTH = INVALIDATE_TEXTURES | INVALIDATE_SAMPLERS


def hit_quad(tex, smp, place=0):
    """A bilinear quad inside a 16x16 texture, at one of a few fixed places so that warmed texels hit."""
    x = 3.5 + 2 * (place % 4)
    y = 4.5 + 3 * (place // 4 % 3)
    return quad(x / 16, y / 16, (1 / 16, 0.0), (0.0, 1 / 16), tex=tex, smp=smp)


async def warm_texels(tb, tex, smp, places=12):
    for place in range(places):
        tb.send(hit_quad(tex, smp, place))
    await tb.drain()


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def test_head_and_look_ahead_on_one_quad(dut):
    """One quad with a new texture and a new sampler reaches an empty block: one read of each kind, on the ID table."""
    tb = CptTb(dut, "head_and_look_ahead_on_one_quad", latency=160)
    await tb.start()
    shared_textures(tb, [3, 4])
    shared_samplers(tb, [3, 4])
    await warm_texels(tb, 3, 3)
    for tex, smp in ((4, 4), (3, 4), (4, 3)):
        await tb.invalidate(BOTH)
        since = len(tb.axi.log)
        tb.send(hit_quad(tex, smp))
        await tb.drain()
        reads = descriptor_reads(tb, since)
        kinds = sorted((read.kind, read.index) for read in reads)
        assert kinds == [("sampler", smp), ("texture", tex)], f"reads {kinds} for one quad with texture {tex} and sampler {smp}"
        assert_id_table(tb, since)
    await tb.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_aliasing_indices_merged(dut):
    """Indices 5, 69, 133 and 197, which share the low six bits, interleaved while their reads are in flight: one read each."""
    tb = CptTb(dut, "aliasing_indices_merged", latency=200)
    await tb.start()
    indices = (5, 69, 133, 197)
    shared_textures(tb, list(indices))
    shared_samplers(tb, list(indices))
    await warm_texels(tb, 5, 5)
    await tb.invalidate(BOTH)
    since = len(tb.axi.log)
    order = [5, 69, 5, 133, 69, 197, 5, 197, 133, 69, 69, 5]
    for position, index in enumerate(order):
        tb.send(hit_quad(index, indices[(position + 1) % 4], position))
    await tb.drain()
    for kind in ("texture", "sampler"):
        for index in indices:
            count = len(reads_of(tb, kind, index, since))
            assert count == 1, f"{kind} {index} read {count} times, expected once at its first use"
    assert_id_table(tb, since)
    await tb.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_all_read_slots_busy(dut):
    """24 quads with new textures and samplers: 16 reads of each kind in flight and no more, 16 quads held, every index read once."""
    tb = CptTb(dut, "all_read_slots_busy", latency=300)
    await tb.start()
    textures_used = list(range(60, 84))
    samplers_used = list(range(100, 124))
    shared_textures(tb, textures_used)
    shared_samplers(tb, samplers_used)
    await warm_texels(tb, 60, 100)
    await tb.invalidate(BOTH)
    since = len(tb.axi.log)
    accepted_before = tb.requests_accepted
    monitor = InFlight(tb)
    for position, (tex, smp) in enumerate(zip(textures_used, samplers_used)):
        tb.send(hit_quad(tex, smp, position))
    await wait_for_reads(tb, lambda: len(descriptor_reads(tb, since)) >= 2 * READ_SLOTS)
    first_due = min(burst.due_cycle for burst in tb.axi.pending)
    while tb.cycle() < first_due - 2:
        await tb.cycles(1)
    held = tb.requests_accepted - accepted_before
    await tb.drain()
    monitor.stop()
    tb.log.info("at most %d texture and %d sampler reads in flight, %d quads accepted before the first read returned",
                monitor.most_texture, monitor.most_sampler, held)
    assert monitor.most_texture == READ_SLOTS and monitor.most_sampler == READ_SLOTS, (
        f"{monitor.most_texture} texture and {monitor.most_sampler} sampler reads in flight at most, expected {READ_SLOTS} each")
    assert held == 16, f"{held} quads accepted while the oldest waited for its reads, the request queue holds 16"
    for kind, used in (("texture", textures_used), ("sampler", samplers_used)):
        for index in used:
            count = len(reads_of(tb, kind, index, since))
            assert count == 1, f"{kind} {index} read {count} times"
    assert_id_table(tb, since)
    await tb.finish()


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_all_ids_outstanding(dut):
    """96 texel fills and 32 descriptor reads outstanding at once on the AR channel."""
    tb = CptTb(dut, "all_ids_outstanding", latency=160)
    await tb.start()
    size = 256
    tb.add_texture(0, size, size, textures.noise("all_ids_outstanding"), levels=1)
    tb.add_sampler(0, filter=FILTER_POINT)
    shared_textures(tb, list(range(1, 17)))
    shared_samplers(tb, list(range(1, 17)))
    tb.send(point_quad(0.5 / size, 0.5 / size, tex=0, smp=0))
    await tb.drain()
    since = len(tb.axi.log)

    # slow memory, so that every read issued below is still in flight when the descriptor reads go out
    tb.axi.latency = 3000
    tb.watchdog_cycles = 8000
    monitor = InFlight(tb)
    for number in range(30):
        lanes_u = [((4 * ((4 * number + lane) % 64)) + 1.5) / size for lane in range(4)]
        lanes_v = [((4 * ((4 * number + lane) // 64 + 8)) + 1.5) / size for lane in range(4)]
        tb.send(Request.from_floats(lanes_u, lanes_v, tex=0, smp=0))
    await wait_for_reads(tb, lambda: monitor.samples and monitor.samples[-1][1] == 96, limit=1500)
    for index in range(1, 17):
        tb.send(hit_quad(index, index, index))
    await tb.cycles(400)
    monitor.stop()
    tb.log.info("at most %d reads in flight, %d fills, %d texture and %d sampler reads at the fullest sample",
                monitor.most, *monitor._kinds(monitor.most_ids))
    full = list(monitor.full_cycles)

    # bring the slow reads forward so the run drains
    for burst in tb.axi.pending:
        burst.due_cycle = min(burst.due_cycle, tb.cycle() + 160)
    tb.axi.latency = 160
    await tb.drain()
    assert full, (f"never 96 fills and 32 descriptor reads in flight together, at most {monitor.most} reads "
                  f"({monitor._kinds(monitor.most_ids)})")
    assert_id_table(tb, since)
    await tb.finish()


async def failed_read_round(tb, kind, index, good, merged_count=6):
    """A read of ``index`` fails once with quads merged onto it, and a later quad reads it again."""
    texture = kind == "texture"
    address = tb.model.texture_address(index) if texture else tb.model.sampler_address(index)
    mask, bit = (INVALIDATE_TEXTURES, ERROR_TEX_READ) if texture else (INVALIDATE_SAMPLERS, ERROR_SMP_READ)
    await tb.invalidate(mask)
    await tb.apb_write(REG_ERROR, 0x1F)
    since = len(tb.axi.log)
    tb.axi.inject(address, count=1)
    first = len(tb.scoreboard.completed)

    def request(place):
        return hit_quad(index, good, place) if texture else hit_quad(good, index, place)

    def other(place):
        return hit_quad(good, good, place)

    tb.send(request(0), expect="error")
    for place in range(merged_count):
        tb.send(request(place + 1), expect="either")
        if place % 2:
            tb.send(other(place))
    await tb.drain()
    done = tb.scoreboard.completed[first:]
    users = [entry for entry in done if (entry.request.tex if texture else entry.request.smp) == index]
    flags = [entry.response.error for entry in users]
    assert flags[0], f"{kind} {index}: the quad that issued the failed read got no error"
    assert error_prefix(flags[1:]), f"{kind} {index}: errors of the quads after the failed read are not a prefix: {flags[1:]}"
    others = [entry for entry in done if entry not in users]
    assert not any(entry.response.error for entry in others), f"{kind} {index}: a quad on another index got an error"
    merged = sum(flags[1:])

    # a later quad reads the index again and is served
    tb.send(request(9))
    await tb.drain()
    assert not tb.scoreboard.completed[-1].response.error, f"{kind} {index}: the quad after the failed read got an error"
    reads = len(reads_of(tb, kind, index, since))
    tb.log.info("%s %d: %d of %d later quads merged onto the failed read, %d reads", kind, index, merged, merged_count, reads)
    assert reads == 2, f"{kind} {index}: {reads} reads, expected the failed one and one good read"
    value = await tb.apb_read(REG_ERROR)
    assert value & 0x1F == bit, f"{kind} {index}: ERROR reads {value:#x}, expected {bit:#x}"
    await tb.apb_write(REG_ERROR, 0x1F)
    assert_id_table(tb, since)
    return merged


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_failed_read_with_merged_quads(dut):
    """A descriptor read fails with later quads merged onto it; the merged ones err as a prefix and a later quad reads again."""
    tb = CptTb(dut, "failed_read_with_merged_quads", latency=160)
    await tb.start()
    shared_textures(tb, [0, 30, 31])
    shared_samplers(tb, [0, 30, 31])
    await warm_texels(tb, 0, 0)
    for kind in ("texture", "sampler"):
        for index in (30, 31):
            await failed_read_round(tb, kind, index, 0)
    await tb.finish()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_reset_with_descriptor_reads_in_flight(dut):
    """Reset while 32 descriptor reads are in flight; after it every index is read again at its first use."""
    tb = CptTb(dut, "reset_with_descriptor_reads_in_flight", latency=300)
    await tb.start()
    textures_used = list(range(40, 60))
    samplers_used = list(range(80, 100))
    shared_textures(tb, textures_used)
    shared_samplers(tb, samplers_used)
    await warm_texels(tb, 40, 80)
    await tb.invalidate(BOTH)
    since = len(tb.axi.log)
    for position, (tex, smp) in enumerate(zip(textures_used, samplers_used)):
        tb.send(hit_quad(tex, smp, position))
    await wait_for_reads(tb, lambda: len(descriptor_reads(tb, since)) >= 2 * READ_SLOTS)
    assert all(pending_burst(tb, read.address) for read in descriptor_reads(tb, since)), "a descriptor read returned before the reset"
    await tb.reset()
    since = len(tb.axi.log)
    for position, (tex, smp) in enumerate(zip(textures_used, samplers_used)):
        tb.send(hit_quad(tex, smp, position))
    await tb.drain()
    for kind, used in (("texture", textures_used), ("sampler", samplers_used)):
        for index in used:
            count = len(reads_of(tb, kind, index, since))
            assert count == 1, f"{kind} {index} read {count} times after the reset, expected once"
    assert_id_table(tb, since)
    await tb.finish()
