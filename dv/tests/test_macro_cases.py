import math

import cocotb
from cocotb.triggers import FallingEdge, Timer

from cases import textures
from cpt_tb import CptTb, model_trace, tiled_bytes
from model import INVALIDATE_TEXELS, Request
from model.cache import footprints
from model.descriptors import FILTER_ANISOTROPIC, FILTER_BILINEAR, FILTER_POINT, FILTER_TRILINEAR
from model.formats import FORMAT_RGBA16F, element_size
from model.memory import LINE_BYTES
from model.texel import WRAP_CLAMP_EDGE, WRAP_MIRROR, WRAP_REPEAT
from quads import random_quad

FILL_IDS = range(0, 96)

# edges from a quad's request to its texel read when it hits (32 to the response, less the 9 from the read),
# and from the last R beat of a fill to the earliest response of a quad that reads the line (Performance section)
REQUEST_TO_READ = 23
FILL_TO_RESPONSE = 13

# the first transfer after reset completes at edge 4 (Reset section)
FIRST_TRANSFER_EDGE = 4


def watch_beats(tb):
    """Record (cycle, id, last) of every R beat of a fill, sampled by the testbench's own edge loop."""
    beats = []
    sample_r = tb.axi.sample_r
    dut = tb.dut

    def sample(cycle):
        if tb.axi.rvalid.value == 1:
            try:
                if int(dut.m_axi_rready.value):
                    arid = int(dut.m_axi_rid.value)
                    if arid in FILL_IDS:
                        beats.append((cycle, arid, int(dut.m_axi_rlast.value)))
            except ValueError:
                pass
        sample_r(cycle)

    tb.axi.sample_r = sample
    return beats


def line_rows(texture):
    return 4 if element_size(texture.fmt) == 4 else 2


def line_texels(texture, lx, ly, reverse=False):
    """Four texels of line (lx, ly), one on each element row of the line and in four different columns."""
    rows = line_rows(texture)
    places = ((0, 0), (3, 1), (1, 2), (2, 3)) if rows == 4 else ((0, 0), (3, 0), (1, 1), (2, 1))
    if reverse:
        places = tuple((3 - column, rows - 1 - row) for column, row in places)
    return [(4 * lx + column, rows * ly + row) for column, row in places]


def point_request(texture, level, texels, **fields):
    width, height = texture.level_size(level)
    return Request.from_floats([(x + 0.5) / width for x, _ in texels], [(y + 0.5) / height for _, y in texels],
                               lod=float(level), lod_explicit=True, **fields)


def line_copy(tb, request):
    """The one copy that every read of the request names."""
    trace = model_trace(tb, request)
    copies = {copy for footprint in footprints(trace) for copy in footprint.copies.values()}
    assert len(copies) == 1, f"request names {len(copies)} copies, expected one (model error bits {trace.error_bits})"
    return copies.pop()


async def wait_for(tb, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await tb.cycles(1)
    raise AssertionError(f"{what} did not happen within {limit} cycles")


def fills_since(tb, since):
    return [entry for entry in tb.axi.log[since:] if entry[1] in FILL_IDS]


# back-to-back fill beats in one tag bank

@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_same_tag_bank_fill_beats_interleaved(dut):
    """Fills of two lines in one tag bank return with their beats interleaved on consecutive edges (A0, B0, A1, B1),
    for every tag bank of both groups, with the two lines in one set and in different sets, in RGBA8 (each beat
    writes both element-row parities) and RGBA16F (beat 0 the even, beat 1 the odd data bank). The quads that
    missed and then quads that read both lines in one pass are compared with the model, and each line is fetched
    exactly once."""
    tb = CptTb(dut, "same_tag_bank_fill_beats", latency=80)
    await tb.start()
    size = 128
    layouts = {
        0: tb.add_texture(0, size, size, textures.noise("same_tag_bank_rgba8"), levels=2),
        1: tb.add_texture(1, size, size, textures.noise64("same_tag_bank_rgba16f"), fmt=FORMAT_RGBA16F, levels=2),
    }
    tb.add_sampler(0, filter=FILTER_POINT)
    tb.add_sampler(1, filter=FILTER_BILINEAR)
    beats = watch_beats(tb)

    # beats in pair order, and within a pair beat by beat, member by member
    rank = {}

    def choose(cycle):
        due = [burst for burst in tb.axi.pending if burst.due_cycle <= cycle]
        if not due:
            return None

        def key(burst):
            pair, member = rank.get(burst.address // LINE_BYTES, (len(rank), 0))
            return pair, burst.next_beat, member

        return min(due, key=key)

    tb.axi._choose = choose
    tb.axi.interleave = True

    # descriptors held before the first round
    for tex in layouts:
        tb.send(point_request(layouts[tex], 0, [(0, 0)] * 4, tex=tex, smp=0))
    await tb.drain()

    pairs_checked = 0
    for tex, texture in layouts.items():
        for level in (0, 1):
            await tb.invalidate(INVALIDATE_TEXELS)
            rank.clear()
            pairs = []
            for bank in range(4):
                first = (2 + (bank & 1), 2 * bank + (bank >> 1))
                same_set = bank % 2 == 0
                second = (first[0] + 8, first[1] + 2) if same_set else (first[0] + 2, first[1])
                members = []
                for lx, ly in (first, second):
                    request = point_request(texture, level, line_texels(texture, lx, ly), tex=tex, smp=0)
                    members.append((request, (lx, ly), line_copy(tb, request)))
                (_, _, copy_a), (_, _, copy_b) = members
                assert copy_a.group == copy_b.group == level & 1 and copy_a.tag_bank == copy_b.tag_bank == bank
                assert copy_a.line != copy_b.line and (copy_a.set == copy_b.set) == same_set, \
                    f"lines {members[0][1]} and {members[1][1]} do not meet the case's set rule"
                pairs.append(members)
                for member, (_, _, copy) in enumerate(members):
                    rank[copy.line] = (bank, member)

            # every fill held back until all are due, so that the order above decides the beats
            tb.axi.paused = True
            since = len(tb.axi.log)
            beats_from = len(beats)
            for members in pairs:
                for request, _, _ in members:
                    tb.send(request)
            await wait_for(tb, lambda: len(fills_since(tb, since)) == 8, 2000, "eight fills")
            due = max(burst.due_cycle for burst in tb.axi.pending)
            await tb.cycles(max(0, due - tb.cycle()) + 1)
            tb.axi.paused = False
            await tb.drain()

            ids = {address // LINE_BYTES: (cycle, arid) for cycle, arid, address, _ in fills_since(tb, since)}
            for members in pairs:
                cycles = []
                for _, place, copy in members:
                    ar_cycle, arid = ids[copy.line]
                    cycles.append([cycle for cycle, rid, _ in beats[beats_from:] if rid == arid and cycle > ar_cycle])
                (a0, a1), (b0, b1) = cycles
                assert (b0, a1, b1) == (a0 + 1, a0 + 2, a0 + 3), \
                    f"beats of lines {members[0][1]} and {members[1][1]} at {cycles}, expected A0 B0 A1 B1 on consecutive edges"
                pairs_checked += 1

            # both lines of a pair read in one pass, by point lanes and by bilinear footprints inside each line
            width, height = texture.level_size(level)
            rows = line_rows(texture)
            for members in pairs:
                (_, (ax, ay), _), (_, (bx, by), _) = members
                texels = line_texels(texture, ax, ay, reverse=True)[:2] + line_texels(texture, bx, by, reverse=True)[2:]
                tb.send(point_request(texture, level, texels, tex=tex, smp=0))
                places = [(ax, ay, 0.0), (ax, ay, 0.25), (bx, by, -0.25), (bx, by, 0.0)]
                tb.send(Request.from_floats([(4 * lx + 2.0 + shift) / width for lx, _, shift in places],
                                            [(rows * ly + rows / 2 + shift) / height for _, ly, shift in places],
                                            lod=float(level), lod_explicit=True, tex=tex, smp=1))
            await tb.drain()
            fetched = [entry[2] // LINE_BYTES for entry in fills_since(tb, since)]
            expected = sorted(copy.line for members in pairs for _, _, copy in members)
            assert sorted(fetched) == expected, f"lines fetched {sorted(fetched)}, expected each of {expected} once"
    await tb.finish()
    assert pairs_checked == 16


# reset while fills return

def write_texels(tb, texture, seed):
    for level in range(texture.levels):
        width, height = texture.level_size(level)
        tb.memory.write(texture.level_start(level, 0), tiled_bytes(textures.noise(seed)(level, 0, width, height), 4))


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_reset_while_fills_return(dut):
    """rst_n is asserted between the two beats of a fill, or 0 to 5 edges after its last beat, while other fills are
    still returning. The texels are rewritten during the reset, and the same quads are presented again from the first
    cycle after it (from inside the reset in some rounds, from edge 1 in others). The first request transfers at edge
    4, every line that the quads read is fetched again, and every response equals the model on the new texels, so
    nothing read after the reset comes from before it."""
    tb = CptTb(dut, "reset_while_fills_return", latency=60)
    await tb.start(configure=False)
    # table bases stay at their reset value of zero: texture 1 at bytes 64 to 127, samplers 0 and 1 below it
    size = 64
    texture = tb.add_texture(1, size, size, textures.noise("reset_fills_before"), levels=7)
    tb.add_sampler(0, filter=FILTER_BILINEAR)
    tb.add_sampler(1, filter=FILTER_TRILINEAR, wrap_u=WRAP_MIRROR)
    beats = watch_beats(tb)

    points = [("first", 0), ("last", 0), ("last", 1), ("last", 2), ("last", 3), ("last", 4), ("last", 5)]
    for round_index, (beat_kind, delay) in enumerate(points):
        requests = [random_quad(tb.rng, size, size, tex=1, smp=index % 2, span=(0.0, 1.0), scale_log2=(-1.0, 2.5),
                                explicit_probability=0.0, lod_mode="none", levels=7) for index in range(16)]
        since = len(tb.axi.log)
        beats_from = len(beats)
        for request in requests:
            tb.send(Request(**request.__dict__))

        # the third fill of the round is the one whose beat times the reset
        wanted_last = int(beat_kind == "last")

        def trigger():
            seen = [(cycle, arid) for cycle, arid, last in beats[beats_from:] if last == wanted_last]
            return seen[2] if len(seen) > 2 else None

        await wait_for(tb, lambda: trigger() is not None, 3000, "the third fill's beat")
        beat_cycle, beat_id = trigger()
        await tb.cycles(delay - (tb.cycle() - beat_cycle))
        assert tb.cycle() == beat_cycle + delay
        await Timer(1250 if round_index % 2 == 0 else 400, unit="ps")
        if beat_kind == "first":
            assert not [cycle for cycle, arid, _ in beats[beats_from:] if arid == beat_id and cycle > beat_cycle], \
                "the fill's last beat came before the reset"
        in_flight = len(tb.axi.pending)
        held = len(tb.scoreboard.outstanding)
        assert in_flight > 0 and held > 0, f"round {round_index}: {in_flight} fills and {held} quads in flight at the reset"
        dut.rst_n.value = 0
        tb.log.info("round %d: reset %d edges after a %s beat, %d fills and %d quads in flight", round_index, delay,
                    beat_kind, in_flight, held)
        tb.driver.clear()
        tb.driver.idle()
        tb.scoreboard.outstanding.clear()
        tb.model.reset()
        tb.apb.clear()

        # new bytes behind every texel, never invalidated
        write_texels(tb, texture, f"reset_fills_after_{round_index}")
        await tb.cycles(3)
        offered_in_reset = round_index % 2 == 0
        if offered_in_reset:
            for request in requests:
                tb.send(Request(**request.__dict__))
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        since = len(tb.axi.log)
        first = len(tb.scoreboard.completed)
        if not offered_in_reset:
            for request in requests:
                tb.send(Request(**request.__dict__))
        # cycle numbers come from the edge loop, because a later test's clock starts at that test's own start time
        await tb.cycles(1)
        edge1 = tb.cycle()
        tb.last_progress = edge1
        await tb.drain()

        done = tb.scoreboard.completed[first:]
        assert len(done) == len(requests)
        accept_edge = done[0].accept_cycle - edge1 + 1
        assert accept_edge == FIRST_TRANSFER_EDGE, \
            f"round {round_index}: first request after the reset transferred at edge {accept_edge}, expected {FIRST_TRANSFER_EDGE}"
        needed = {line for entry in done for line in entry.trace.lines}
        fetched = {entry[2] // LINE_BYTES for entry in fills_since(tb, since)}
        assert needed <= fetched, f"round {round_index}: {len(needed - fetched)} lines read after the reset were not fetched again"
    await tb.finish()


# anisotropic quads in long runs

def aniso_quad(rng, shapes, samplers):
    tex, width, height = rng.choice(shapes)
    x0, y0 = rng.uniform(0, width), rng.uniform(0, height)
    lanes = []
    for lane in range(4):
        angle = rng.uniform(0, 2 * math.pi)
        major = 2.0 ** rng.uniform(-1, 5)
        minor = major * 2.0 ** rng.uniform(-4, 0)
        dx = (major * math.cos(angle), major * math.sin(angle))
        dy = (-minor * math.sin(angle), minor * math.cos(angle))
        lanes.append((x0 + (lane & 1) + rng.uniform(-0.3, 0.3), y0 + (lane >> 1) + rng.uniform(-0.3, 0.3), dx, dy))
    return Request.from_floats(
        [x / width for x, _, _, _ in lanes], [y / height for _, y, _, _ in lanes],
        dudx=[dx[0] / width for _, _, dx, _ in lanes], dvdx=[dx[1] / height for _, _, dx, _ in lanes],
        dudy=[dy[0] / width for _, _, _, dy in lanes], dvdy=[dy[1] / height for _, _, _, dy in lanes],
        lod=rng.choice([0.0, 0.0, 0.5, -1.0]), tex=tex, smp=rng.choice(samplers))


def longest_run(cycles):
    best = run = 1
    for previous, current in zip(cycles, cycles[1:]):
        run = run + 1 if current == previous + 1 else 1
        best = max(best, run)
    return best


async def send_run(tb, requests):
    for request in requests:
        tb.send(request)
    await wait_for(tb, lambda: not tb.driver.busy, 20000, "the run's last transfer")


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_aniso_runs_with_gaps(dut):
    """Anisotropic quads, every texel held, in three segments: 100 single-probe quads taken on consecutive edges, 160
    quads of mixed probe counts in runs of 1 to 24 with gaps of 1 to 16 cycles, and 100 quads of mixed counts offered
    back to back. Each segment holds more than 64 quads, so the write pointer of the 32-row delay RAM of cpt_aniso
    wraps at least twice in each, and the gaps fall below and above its eight-cycle read delay. Each segment is sent
    once to warm the cache and then measured. Every response is compared with the model, and no line is fetched
    during a measured segment."""
    tb = CptTb(dut, "aniso_runs_with_gaps", latency=60)
    await tb.start()
    # one 32x32 texture, whose lines take at most three ways of any set, so that the warm-up holds them all
    shapes = [(0, 32, 32)]
    tb.add_texture(0, 32, 32, textures.brick(seed="aniso_runs"))
    single = []
    mixed = []
    for smp in range(16):
        max_probes = 1 if smp < 4 else 1 + (smp * 5) % 16
        wrap = (WRAP_REPEAT, WRAP_MIRROR, WRAP_CLAMP_EDGE)[smp % 3]
        tb.add_sampler(smp, filter=FILTER_ANISOTROPIC, probe_filter=(smp // 2) % 2, parameter_set=smp % 4,
                       max_probes=max_probes, wrap_u=wrap, wrap_v=wrap, lod_bias=(smp * 37) % 200 - 100)
        (single if smp < 4 else mixed).append(smp)
    tb.add_sampler(16, filter=FILTER_TRILINEAR)
    mixed.append(16)

    segments = {
        "single": [aniso_quad(tb.rng, shapes, single) for _ in range(100)],
        "gaps": [aniso_quad(tb.rng, shapes, mixed + single) for _ in range(160)],
        "mixed": [aniso_quad(tb.rng, shapes, mixed) for _ in range(100)],
    }
    runs = 0
    fetched_again = 0
    for name, requests in segments.items():
        for request in requests:
            tb.send(Request(**request.__dict__))
        await tb.drain()
        fills_warm = len(tb.axi.fills())
        first = len(tb.scoreboard.completed)
        if name == "gaps":
            position = 0
            while position < len(requests):
                length = tb.rng.randint(1, 24)
                await send_run(tb, [Request(**request.__dict__) for request in requests[position:position + length]])
                position += length
                runs += 1
                await tb.cycles(tb.rng.randint(1, 16))
        else:
            await send_run(tb, [Request(**request.__dict__) for request in requests])
        await tb.drain()
        done = tb.scoreboard.completed[first:]
        accepts = [entry.accept_cycle for entry in done]
        counts = sorted({entry.trace.probe_cycles for entry in done})
        fetched_again += len(tb.axi.fills()) - fills_warm
        tb.log.info("%s: %d quads, longest run on consecutive edges %d, Nmax %s", name, len(done), longest_run(accepts), counts)
        if name == "single":
            assert counts == [1], f"single-probe segment reached Nmax {counts}"
            assert longest_run(accepts) == len(requests), \
                f"single-probe quads were not taken back to back (longest run {longest_run(accepts)})"
        else:
            assert len(counts) >= 4, f"{name} segment reached only Nmax {counts}"
    assert runs > 10, f"only {runs} runs in the segment with gaps"
    assert fetched_again == 0, f"{fetched_again} lines were fetched again after the warm-up of their segment"
    await tb.finish()


# hit under miss as the fill lands

@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_hit_under_miss_as_fill_lands(dut):
    """A point quad misses one line, and a second quad that reads the same line is timed so that, were it a hit, it
    would read the texels 0 to 6 edges after the last R beat of that fill: from before the line is written (edge 3)
    to after it may first be read (edge 4). The second quad reads only that line, or in another sweep reads it beside
    a resident line through bilinear footprints across their boundary. RGBA8 and RGBA16F. Every response equals the
    model, the line is fetched once, and no quad that reads the line responds earlier than 13 edges after its last
    beat."""
    tb = CptTb(dut, "hit_under_miss_as_fill_lands", latency=60)
    await tb.start()
    size = 64
    layouts = {
        0: tb.add_texture(0, size, size, textures.noise("fill_lands_rgba8"), levels=1),
        1: tb.add_texture(1, size, size, textures.noise64("fill_lands_rgba16f"), fmt=FORMAT_RGBA16F, levels=1),
    }
    tb.add_sampler(0, filter=FILTER_POINT)
    tb.add_sampler(1, filter=FILTER_BILINEAR)
    beats = watch_beats(tb)

    # the line left of every line used below is resident, descriptors are held
    offsets = range(0, 7)
    plan = []
    for tex, texture in layouts.items():
        for kind in ("point", "across"):
            for offset in offsets:
                index = len(plan) % 14
                line = (2 * (index % 7) + 1, 2 + 2 * (index // 7) + (4 if kind == "across" else 0))
                plan.append((tex, texture, kind, offset, line))
    for index, (tex, texture, _, _, (lx, ly)) in enumerate(plan):
        since = len(tb.axi.log)
        beats_from = len(beats)
        tb.send(point_request(texture, 0, line_texels(texture, lx - 1, ly), tex=tex, smp=0))
        if index == 0:
            # edges from the fill's address to its last beat with the R channel idle
            await tb.drain()
            ar_cycle, arid = [(entry[0], entry[1]) for entry in fills_since(tb, since)][-1]
            fill_time = [cycle for cycle, rid, is_last in beats[beats_from:] if rid == arid and is_last][0] - ar_cycle
    tb.send(point_request(layouts[0], 0, [(61, 61)] * 4, tex=0, smp=1))
    await tb.drain()

    seen = {}
    for tex, texture, kind, offset, (lx, ly) in plan:
        width, height = texture.level_size(0)
        rows = line_rows(texture)
        miss = point_request(texture, 0, line_texels(texture, lx, ly), tex=tex, smp=0)
        line = line_copy(tb, miss).line
        if kind == "point":
            second = point_request(texture, 0, line_texels(texture, lx, ly, reverse=True), tex=tex, smp=0)
        else:
            second = Request.from_floats([(4 * lx + shift) / width for shift in (-0.25, 0.0, 0.1, 0.3)],
                                         [(rows * ly + rows / 2 + shift) / height for shift in (-0.4, 0.2, -0.1, 0.4)],
                                         lod=0.0, lod_explicit=True, tex=tex, smp=1)
            resident = line_copy(tb, point_request(texture, 0, line_texels(texture, lx - 1, ly), tex=tex, smp=0)).line
            assert set(model_trace(tb, second).lines) == {line, resident}, "the bilinear quad does not read both lines"
        since = len(tb.axi.log)
        beats_from = len(beats)
        first = len(tb.scoreboard.completed)
        tb.send(miss)
        await wait_for(tb, lambda: len(fills_since(tb, since)) == 1, 500, "the fill's address")
        ar_cycle, arid, address, _ = fills_since(tb, since)[0]
        assert address // LINE_BYTES == line
        target = ar_cycle + fill_time + offset - REQUEST_TO_READ
        assert target - 2 > tb.cycle(), "memory latency too short to place the second quad"
        await tb.cycles(target - 2 - tb.cycle())
        tb.send(second)
        await tb.drain()

        last = [cycle for cycle, rid, is_last in beats[beats_from:] if rid == arid and is_last]
        assert len(last) == 1 and len(fills_since(tb, since)) == 1, "the line was not fetched exactly once"
        first_done, second_done = tb.scoreboard.completed[first:first + 2]
        assert second_done.accept_cycle == target, f"second quad transferred at {second_done.accept_cycle}, planned {target}"
        actual = second_done.accept_cycle + REQUEST_TO_READ - last[0]
        seen.setdefault((tex, kind), []).append(actual)
        for done in (first_done, second_done):
            assert done.first_valid_cycle - last[0] >= FILL_TO_RESPONSE, \
                f"a quad on the line responded {done.first_valid_cycle - last[0]} edges after the last beat"
        tb.log.info("texture %d, %s, offset %d: responses %d and %d edges after the last beat", tex, kind, actual,
                    first_done.first_valid_cycle - last[0], second_done.first_valid_cycle - last[0])
    await tb.finish()
    for key, values in seen.items():
        assert sorted(values) == list(offsets), f"{key}: offsets reached {sorted(values)}"
