import os

import cocotb

from records import LANES, TBANKS, WAYS
from tag_bench import TagBench, line_address
from traffic import Traffic


def requests_for(tb, address):
    return [entry for entry in tb.memory.requests if entry[2] == address]


async def pin_set(tb, tbank, set_index, count, first=100, lane=0):
    """Fill count ways of one set with lines held by passes that stay unread."""
    addresses = [line_address(tbank, set_index, first + number) for number in range(count)]
    for address in addresses:
        tb.send(tb.make_pass([(lane, tbank, set_index, address)], name=f"pin {address:#x}"))
    await tb.wait_written(len(tb.history) + count)
    return addresses


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_hit_miss_fill(dut):
    """A cold line misses and fills, the same line then hits in the same way."""
    tb = TagBench(dut, "hit_miss_fill")
    await tb.start()
    a = line_address(0, 3, 1)
    b = line_address(5, 9, 2)
    tb.send(tb.make_pass([(0, 0, 3, a)], name="miss a"))
    await tb.drain()
    tb.send(tb.make_pass([(0, 0, 3, a), (2, 5, 9, b)], name="hit a, miss b"))
    await tb.drain()
    tb.send(tb.make_pass([(1, 0, 3, a), (3, 5, 9, b)], name="hit both"))
    await tb.drain()
    assert len(requests_for(tb, a)) == 1 and len(requests_for(tb, b)) == 1, tb.memory.requests
    assert tb.way_of(1, 0, 0) == tb.way_of(0, 0, 0)
    assert tb.way_of(2, 1, 0) == tb.way_of(0, 0, 0)
    assert tb.way_of(2, 3, 5) == tb.way_of(1, 2, 5)
    tb.report()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_hit_under_miss(dut):
    """A second pass on a line still filling is written at once and names the same way."""
    tb = TagBench(dut, "hit_under_miss")
    await tb.start()
    tb.memory.hold = True
    a = line_address(3, 7, 1)
    tb.send(tb.make_pass([(0, 3, 7, a)], name="miss"))
    tb.send(tb.make_pass([(2, 3, 7, a)], name="hit under miss"))
    tb.send(tb.make_pass([(1, 3, 7, a), (3, 3, 7, a)], name="two lanes under miss"))
    await tb.wait_written(3, limit=20)
    assert tb.pend(3, 7, tb.way_of(0, 0, 3)), "line no longer pending while the fill is held"
    assert tb.way_of(1, 2, 3) == tb.way_of(0, 0, 3)
    assert tb.way_of(2, 1, 3) == tb.way_of(0, 0, 3) == tb.way_of(2, 3, 3)
    assert len(tb.memory.requests) == 1
    tb.memory.hold = False
    await tb.drain()
    tb.report()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_lanes_share_one_reference(dut):
    """Four lanes naming one line take one reference, so one release frees the way."""
    tb = TagBench(dut, "lanes_share_one_reference")
    await tb.start()
    tbank, set_index = 6, 2
    a = line_address(tbank, set_index, 1)
    tb.consumer.allow = 0
    tb.send(tb.make_pass([(lane, tbank, set_index, a) for lane in range(LANES)], name="four lanes"))
    await tb.wait_written(1)
    entry, _ = tb.history[0]
    assert entry.release == {(0, tbank)}, entry.release
    way_a = tb.way_of(0, 0, tbank)
    await pin_set(tb, tbank, set_index, 3)

    # one read of the shared pass frees a's way, and a new line can only take it
    tb.consumer.allow = 1
    b = line_address(tbank, set_index, 2)
    tb.send(tb.make_pass([(3, tbank, set_index, b)], name="b into a's way"))
    await tb.wait_written(5, limit=200)
    assert tb.way_of(4, 3, tbank) == way_a
    tb.consumer.allow = None
    await tb.drain()
    tb.report()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_fifth_line_waits(dut):
    """With all four ways of a set referenced, a fifth line waits until a release."""
    tb = TagBench(dut, "fifth_line_waits")
    await tb.start()
    tbank, set_index = 1, 11
    tb.consumer.allow = 0
    await pin_set(tb, tbank, set_index, 4)
    ways = {tb.way_of(number, 0, tbank) for number in range(4)}
    assert ways == set(range(WAYS)), ways
    e = line_address(tbank, set_index, 5)
    tb.send(tb.make_pass([(1, tbank, set_index, e)], name="fifth"))
    await tb.cycles(100)
    assert tb.written == 4, "fifth line placed while every way is referenced"
    freed = tb.way_of(0, 0, tbank)
    tb.consumer.allow = 1
    await tb.wait_written(5, limit=100)
    assert tb.way_of(4, 1, tbank) == freed
    tb.consumer.allow = None
    await tb.drain()
    tb.report()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_same_pass_victim(dut):
    """A miss never evicts a way that another lane of the same pass hits."""
    tb = TagBench(dut, "same_pass_victim")
    await tb.start()
    tbank, set_index = 4, 5
    a = line_address(tbank, set_index, 1)
    tb.consumer.allow = 0
    tb.send(tb.make_pass([(0, tbank, set_index, a)], name="a"))
    await tb.wait_written(1)
    way_a = tb.way_of(0, 0, tbank)
    await pin_set(tb, tbank, set_index, 3)

    # a drops to count zero while the other three ways stay pinned
    tb.consumer.allow = 1
    await tb.wait_until(lambda: tb.consumer.read == 1, 200, "read of a")
    b = line_address(tbank, set_index, 2)
    tb.send(tb.make_pass([(0, tbank, set_index, b), (1, tbank, set_index, a)], name="miss b, hit a"))
    await tb.cycles(60)
    assert tb.written == 4, "lane 0 was placed, so it took the way lane 1 hits"
    tb.consumer.allow = 1
    await tb.wait_written(5, limit=100)
    assert tb.way_of(4, 1, tbank) == way_a
    assert tb.way_of(4, 0, tbank) == tb.way_of(1, 0, tbank)
    tb.consumer.allow = None
    await tb.drain()
    tb.report()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_misses_in_one_set(dut):
    """Misses of one pass in one set get different ways, and wait for ways as they free."""
    tb = TagBench(dut, "misses_in_one_set")
    await tb.start()
    tbank, set_index = 7, 15
    lines = [(lane, tbank, set_index, line_address(tbank, set_index, 1 + lane)) for lane in range(LANES)]
    tb.send(tb.make_pass(lines, name="four misses"))
    await tb.drain()
    ways = {tb.way_of(0, lane, tbank) for lane in range(LANES)}
    assert ways == set(range(WAYS)), ways

    # two ways pinned by new lines, then three new misses share the other two ways
    tbank, set_index = 2, 8
    tb.consumer.allow = 0
    await pin_set(tb, tbank, set_index, 2)
    lines = [(lane, tbank, set_index, line_address(tbank, set_index, 10 + lane)) for lane in range(3)]
    tb.send(tb.make_pass(lines, name="three misses, two ways"))
    await tb.cycles(60)
    assert tb.written == 3, "three misses placed in two free ways"
    tb.consumer.allow = 1
    await tb.wait_written(4, limit=100)
    ways = [tb.way_of(3, lane, tbank) for lane in range(3)]
    assert len(set(ways)) == 3, ways
    tb.consumer.allow = None
    await tb.drain()
    tb.report()


async def fill_error_case(tb, tbank, set_index, errors, name):
    a = line_address(tbank, set_index, 1)
    first = len(tb.history)
    tb.memory.errors = lambda address, serial: errors if address == a else (False, False)
    tb.memory.hold = True
    tb.consumer.allow = 0
    tb.send(tb.make_pass([(0, tbank, set_index, a)], name=f"{name} miss"))
    tb.send(tb.make_pass([(1, tbank, set_index, a)], name=f"{name} hit under miss"))
    await tb.wait_written(first + 2, limit=50)
    await pin_set(tb, tbank, set_index, 2)
    way_a = tb.way_of(first, 0, tbank)
    tb.memory.hold = False
    await tb.wait_until(lambda: not tb.pend(tbank, set_index, way_a), 200, "fill of a")
    await tb.cycles(2)
    assert tb.err(tbank, set_index, way_a), "line_err not set after a failed fill"

    # a lookup of a now misses and takes the last free way
    tb.memory.errors = lambda address, serial: (False, False)
    tb.send(tb.make_pass([(2, tbank, set_index, a)], name=f"{name} refetch"))
    await tb.wait_written(first + 5, limit=50)
    assert tb.way_of(first + 4, 2, tbank) != way_a
    await tb.wait_until(lambda: len(requests_for(tb, a)) == 2, 20, "refetch request")

    # the failed way is reused only once both passes holding it are read
    e = line_address(tbank, set_index, 2)
    tb.send(tb.make_pass([(3, tbank, set_index, e)], name=f"{name} new line"))
    await tb.cycles(40)
    assert tb.written == first + 5, "new line placed while every way is referenced"
    tb.consumer.allow = 2
    await tb.wait_written(first + 6, limit=100)
    assert tb.way_of(first + 5, 3, tbank) == way_a
    assert not tb.err(tbank, set_index, way_a), "line_err still set after the way was reallocated"
    tb.consumer.allow = None
    await tb.drain()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_fill_errors(dut):
    """A fill error on the first, the last or both beats fails the line for the passes holding it."""
    tb = TagBench(dut, "fill_errors")
    await tb.start()
    await fill_error_case(tb, 0, 1, (True, False), "first beat")
    await fill_error_case(tb, 5, 6, (False, True), "last beat")
    await fill_error_case(tb, 3, 12, (True, True), "both beats")
    assert tb.model.stats.get("failed fills") == 3
    tb.report()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_fills_in_any_order(dut):
    """Beats of many fills come back interleaved and in reverse request order."""
    tb = TagBench(dut, "fills_in_any_order")
    await tb.start()
    tb.memory.hold = True
    tb.memory.newest_first = True
    passes = []
    for number in range(12):
        lines = []
        for lane in range(LANES):
            tbank = (number + lane) % TBANKS
            lines.append((lane, tbank, number, line_address(tbank, number, 1 + lane)))
        passes.append(tb.make_pass(lines, name=f"four misses {number}"))
    tb.send(*passes)
    await tb.wait_until(lambda: len(tb.memory.requests) == 48, 200, "48 fill requests")
    for read in tb.memory.reads.values():
        read.ready = 0
    tb.memory.hold = False
    await tb.drain()

    tb.memory.newest_first = False
    tb.memory.latency = (1, 60)
    tb.memory.gap = (0, 20)
    tb.fr_rate = 0.5
    for number in range(40):
        lines = []
        for lane in range(LANES):
            tbank, set_index = tb.rng.randrange(TBANKS), tb.rng.randrange(16)
            lines.append((lane, tbank, set_index, line_address(tbank, set_index, 1000 + number * 4 + lane)))
        tb.send(tb.make_pass(lines))
    await tb.drain()
    tb.report()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_invalidate_in_flight(dut):
    """An invalidate with fills in flight and references held: a new lookup allocates a second way."""
    tb = TagBench(dut, "invalidate_in_flight")
    await tb.start()
    tbank, set_index = 2, 4
    a = line_address(tbank, set_index, 1)
    tb.memory.hold = True
    tb.consumer.allow = 0
    tb.send(tb.make_pass([(0, tbank, set_index, a)], name="miss a"))
    tb.send(tb.make_pass([(1, tbank, set_index, a)], name="hit a under miss"))
    await tb.wait_written(2, limit=50)
    await tb.invalidate()
    tb.send(tb.make_pass([(2, tbank, set_index, a)], name="a after invalidate"))
    await tb.wait_written(3, limit=50)
    first, second = tb.way_of(0, 0, tbank), tb.way_of(2, 2, tbank)
    assert first != second, "lookup after the invalidate hit the old way"
    assert tb.pend(tbank, set_index, first) and tb.pend(tbank, set_index, second)
    await tb.wait_until(lambda: len(requests_for(tb, a)) == 2, 20, "second fill request of a")
    tb.memory.hold = False
    tb.consumer.allow = None
    await tb.drain()

    # an invalidate in the cycle of an allocation spares the new line
    b = line_address(tbank, set_index, 2)

    def invalidate_at_lookup(ps, cycle):
        if ps.name == "miss b":
            tb.invalidate_at(cycle + tb.model.timing.lookup)

    tb.on_accept = invalidate_at_lookup
    tb.send(tb.make_pass([(0, tbank, set_index, b)], name="miss b"))
    await tb.wait_written(4, limit=50)
    tb.on_accept = None
    tb.send(tb.make_pass([(3, tbank, set_index, b)], name="hit b"))
    await tb.drain()
    assert tb.way_of(4, 3, tbank) == tb.way_of(3, 0, tbank)
    assert len(requests_for(tb, b)) == 1, "line allocated in the invalidate cycle lost its hit"

    # a later invalidate does clear it
    await tb.invalidate()
    tb.send(tb.make_pass([(0, tbank, set_index, b)], name="b after invalidate"))
    await tb.drain()
    assert len(requests_for(tb, b)) == 2
    tb.report()


def misses_pass(tb, number, banks, first=1, name=None):
    """One miss per lane in each tag bank of banks, every line new."""
    lines = []
    for lane in range(LANES):
        for tbank in banks:
            set_index = (number * LANES + lane) % 16
            lines.append((lane, tbank, set_index, line_address(tbank, set_index, first + number * 64 + lane * 8 + tbank)))
    return tb.make_pass(lines, name=name or f"misses {number}")


def tracker_of(tb, address, tbank):
    """Tracker of the request for address whose line sits in tbank, from the model's tracker table."""
    found = [number for number, tracker in tb.model.trackers.items()
             if tracker.address == address and tracker.line // 64 == tbank]
    assert len(found) == 1, (address, tbank, found)
    return found[0]


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_tracker_exhaustion(dut):
    """With all 96 trackers busy the next misses wait, a freed tracker serves any tag bank, and the pool recovers."""
    tb = TagBench(dut, "tracker_exhaustion")
    await tb.start()
    tb.memory.hold = True
    passes = []
    for number in range(25):
        lines = []
        for lane in range(LANES):
            tbank = lane + 4 * (number % 2)
            set_index = number % 16
            lines.append((lane, tbank, set_index, line_address(tbank, set_index, 1 + number * 4 + lane)))
        passes.append(tb.make_pass(lines, name=f"misses {number}"))
    tb.send(*passes)
    await tb.wait_until(lambda: len(tb.memory.requests) == 96, 400, "96 fill requests")
    await tb.cycles(50)
    assert len(tb.memory.requests) == 96, "more than 96 fills requested"
    assert tb.written == 24, f"{tb.written} passes written with every tracker busy"
    assert tb.model.live_fills() == 96
    assert sorted(entry[1] for entry in tb.memory.requests) == list(range(96))
    assert tb.model.stats.get("cycles with 4 allocations", 0) == 24, tb.model.stats

    # trackers that served tag banks 6, 5, 7 and 1 complete one by one, and each is taken
    # by the waiting pass for tag banks 0, 1, 2 and 3 in turn
    waiting = passes[24]
    freed = [62, 5, 95, 33]
    for rank, tracker in enumerate(freed):
        assert tb.model.trackers[tracker].line // 64 == [6, 5, 7, 1][rank]
        tb.memory.forced.extend([tracker, tracker])
        await tb.wait_until(lambda: len(tb.memory.requests) == 97 + rank, 50, f"fill request {97 + rank}")
        address = waiting.lines[(rank, rank)][0]
        assert tb.memory.requests[-1][1:] == (tracker, address), tb.memory.requests[-1]
        await tb.cycles(5)
        assert tb.written == 24 + (rank == 3), f"{tb.written} passes written"
    for read in tb.memory.reads.values():
        read.ready = 0
    tb.memory.hold = False
    await tb.drain()

    # recovery: the whole pool is free again and 96 new misses take every tracker
    tb.memory.hold = True
    first = len(tb.memory.requests)
    tb.send(*[misses_pass(tb, number, [0, 1, 4, 5], first=5000, name=f"refill {number}") for number in range(6)])
    await tb.wait_until(lambda: len(tb.memory.requests) == first + 96, 400, "96 more fill requests")
    assert sorted(entry[1] for entry in tb.memory.requests[first:]) == list(range(96))
    tb.memory.hold = False
    await tb.drain()
    tb.report()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_four_allocations_per_cycle(dut):
    """Misses in eight tag banks allocate four per cycle, in tag bank order, to the lowest free trackers."""
    tb = TagBench(dut, "four_allocations_per_cycle")
    await tb.start()
    tb.memory.hold = True
    lines = [(tbank % LANES, tbank, tbank, line_address(tbank, tbank, 1)) for tbank in range(TBANKS)]
    tb.send(tb.make_pass(lines, name="eight misses"))
    await tb.wait_written(1, limit=20)
    assert tb.history and tb.model.stats.get("cycles with 4 allocations") == 2, tb.model.stats
    for tbank in range(TBANKS):
        assert tracker_of(tb, line_address(tbank, tbank, 1), tbank) == tbank

    # four corners of one footprint name one line: four copies, four trackers in one cycle
    a = line_address(0, 9, 77)
    tb.send(tb.make_pass([(2, tbank, 9, a) for tbank in range(4)], name="one line in four tag banks"))
    await tb.wait_written(2, limit=20)
    assert tb.model.stats.get("cycles with 4 allocations") == 3, tb.model.stats
    assert [tracker_of(tb, a, tbank) for tbank in range(4)] == [8, 9, 10, 11]

    # four misses in one tag bank take one cycle each
    lines = [(lane, 3, 12, line_address(3, 12, 100 + lane)) for lane in range(LANES)]
    tb.send(tb.make_pass(lines, name="four misses in one tag bank"))
    await tb.wait_written(3, limit=20)
    assert tb.model.stats.get("cycles with 1 allocations") == 4, tb.model.stats
    assert tb.history[2][1].name == "four misses in one tag bank"
    assert {tb.way_of(2, lane, 3) for lane in range(LANES)} == set(range(WAYS))
    await tb.wait_until(lambda: len(tb.memory.requests) == 16, 40, "16 fill requests")
    tb.memory.hold = False
    await tb.drain()
    tb.report()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_two_column_stream(dut):
    """Misses in tag banks 0, 1, 4 and 5 only keep all 96 trackers busy, well above 48 fills in flight."""
    tb = TagBench(dut, "two_column_stream")
    await tb.start()
    tb.memory.hold = True
    tb.send(*[misses_pass(tb, number, [0, 1, 4, 5]) for number in range(7)])
    await tb.wait_until(lambda: len(tb.memory.requests) == 96, 400, "96 fill requests")
    peak = tb.model.live_fills()
    assert peak == 96, f"{peak} fills in flight"
    assert {tracker.line // 64 for tracker in tb.model.trackers.values()} == {0, 1, 4, 5}
    assert tb.written == 6
    tb.memory.hold = False
    tb.memory.latency = (40, 80)
    await tb.drain()
    tb.log.info("two_column_stream: %d fills in flight with every line in tag banks 0, 1, 4 and 5", peak)
    tb.report()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_line_in_two_tag_banks(dut):
    """One line held in tag banks 0 and 1: two fills, two hits, both invalidated, and a failed fill on one copy only."""
    tb = TagBench(dut, "line_in_two_tag_banks")
    await tb.start()
    a = line_address(0, 3, 1)
    tb.send(tb.make_pass([(0, 0, 3, a)], name="natural"))
    tb.send(tb.make_pass([(1, 1, 3, a)], name="corner placed"))
    await tb.drain()
    assert len(requests_for(tb, a)) == 2, tb.memory.requests
    tb.send(tb.make_pass([(2, 0, 3, a), (3, 1, 3, a)], name="both copies"))
    await tb.drain()
    assert len(requests_for(tb, a)) == 2, "a copy missed although both are held"
    assert tb.way_of(2, 2, 0) == tb.way_of(0, 0, 0) and tb.way_of(2, 3, 1) == tb.way_of(1, 1, 1)

    # an invalidate clears both copies
    await tb.invalidate()
    tb.memory.hold = True
    tb.send(tb.make_pass([(0, 0, 3, a), (1, 1, 3, a)], name="both after invalidate"))
    await tb.wait_until(lambda: len(requests_for(tb, a)) == 4, 40, "two fills of a")

    # the fill of the tag bank 0 copy fails on its first beat, the other copy stays good
    failing = tracker_of(tb, a, 0)
    tb.memory.reads[failing].err = (True, False)
    tb.memory.hold = False
    await tb.drain()
    way0, way1 = tb.way_of(3, 0, 0), tb.way_of(3, 1, 1)
    assert tb.err(0, 3, way0) and not tb.err(1, 3, way1), "the error did not stay with its own copy"
    assert tb.model.stats.get("failed fills") == 1
    tb.send(tb.make_pass([(2, 0, 3, a), (2, 1, 3, a)], name="after the failed copy"))
    await tb.drain()
    assert len(requests_for(tb, a)) == 5, "only the failed copy is fetched again"
    assert tb.way_of(4, 2, 1) == way1 and tb.way_of(4, 2, 0) != way0
    tb.report()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_class_match(dut):
    """One address under two element classes is two lines, each filled and hit with its own class."""
    tb = TagBench(dut, "class_match")
    await tb.start()
    tbank, set_index = 2, 5
    a = line_address(tbank, set_index, 1)
    tb.send(tb.make_pass([(0, tbank, set_index, a)], eclass=0, name="4-byte class"))
    tb.send(tb.make_pass([(1, tbank, set_index, a)], eclass=1, name="8-byte class"))
    await tb.drain()
    assert len(requests_for(tb, a)) == 2, "the second class hit the first class's line"
    way4, way8 = tb.way_of(0, 0, tbank), tb.way_of(1, 1, tbank)
    assert way4 != way8
    tb.send(tb.make_pass([(2, tbank, set_index, a)], eclass=1, name="8-byte again"))
    tb.send(tb.make_pass([(3, tbank, set_index, a)], eclass=0, name="4-byte again"))
    tb.send(tb.make_pass([(0, tbank, set_index, a)], eclass=2, name="16-byte class"))
    await tb.drain()
    assert tb.way_of(2, 2, tbank) == way8 and tb.way_of(3, 3, tbank) == way4
    assert tb.way_of(4, 0, tbank) not in (way4, way8)
    assert len(requests_for(tb, a)) == 3
    tb.report()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_credit_exhaustion(dut):
    """Without credits the pass waits and ps_ready falls, until a credit returns."""
    tb = TagBench(dut, "credit_exhaustion")
    await tb.start()
    tbank, set_index = 5, 0
    a = line_address(tbank, set_index, 1)
    tb.send(tb.make_pass([(0, tbank, set_index, a)], name="warm a"))
    await tb.drain()
    tb.consumer.allow = 0
    for number in range(200):
        tb.send(tb.make_pass([(number % LANES, tbank, set_index, a)], name=f"hit {number}"))
    await tb.wait_written(1 + 192, limit=1000)
    await tb.cycles(30)
    assert tb.written == 1 + 192, f"{tb.written - 1} passes written with 192 credits"
    assert not tb.dut.ps_ready.value, "ps_ready high with the lookup stage waiting for a credit"

    # 192 queued passes and the one at the lookup stage hold a, the count limit
    assert tb.line_state(tbank, set_index, tb.way_of(0, 0, tbank)).count == 193, "setup missed the limit"
    tb.consumer.allow = 1
    await tb.wait_written(1 + 193, limit=50)
    await tb.cycles(20)
    assert tb.written == 1 + 193, "more than one pass written for one credit"
    tb.consumer.allow = None
    await tb.drain()

    # the count is back at zero, so four new lines take all four ways
    lines = [(lane, tbank, set_index, line_address(tbank, set_index, 10 + lane)) for lane in range(LANES)]
    tb.send(tb.make_pass(lines, name="four misses"))
    await tb.drain()
    assert {tb.way_of(201, lane, tbank) for lane in range(LANES)} == set(range(WAYS))
    tb.report()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_release_with_lookup(dut):
    """A release and a lookup of one line in one cycle leave its count unchanged (protocol counterexample 5)."""
    tb = TagBench(dut, "release_with_lookup")
    await tb.start()
    tbank, set_index = 3, 3
    a = line_address(tbank, set_index, 1)
    tb.consumer.allow = 0
    tb.send(tb.make_pass([(0, tbank, set_index, a)], name="a"))
    await tb.wait_written(1)
    await tb.wait_until(lambda: not tb.pend(tbank, set_index, tb.way_of(0, 0, tbank)), 200, "fill of a")
    await pin_set(tb, tbank, set_index, 3)

    def read_at_lookup(ps, cycle):
        if ps.name == "a again":
            tb.consumer.allow = 1
            tb.consumer.at = cycle + tb.model.timing.lookup

    tb.on_accept = read_at_lookup
    tb.send(tb.make_pass([(2, tbank, set_index, a)], name="a again"))
    await tb.wait_written(5, limit=50)
    tb.on_accept = None
    assert tb.consumer.read == 1, "the release did not meet the lookup"
    tb.consumer.allow = 0

    # a is still held by the last pass, so a new line waits and then takes a pinned way
    e = line_address(tbank, set_index, 9)
    tb.send(tb.make_pass([(1, tbank, set_index, e)], name="e"))
    await tb.cycles(40)
    assert tb.written == 5, "new line placed in a way still referenced"
    tb.consumer.allow = 1
    await tb.wait_written(6, limit=100)
    assert tb.way_of(5, 1, tbank) == tb.way_of(1, 0, tbank)
    tb.consumer.allow = None
    await tb.drain()

    # every way is free again, so four misses are placed in one cycle
    lines = [(lane, tbank, set_index, line_address(tbank, set_index, 20 + lane)) for lane in range(LANES)]
    tb.send(tb.make_pass(lines, name="four misses"))
    await tb.drain()
    tb.report()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_error_passes(dut):
    """Error passes keep their order and pass through without lookups, even with line entries set."""
    tb = TagBench(dut, "error_passes")
    await tb.start()
    tb.memory.hold = True
    a = line_address(1, 1, 1)
    b = line_address(2, 1, 2)
    tb.send(tb.make_pass([], err=True, name="error first"))
    tb.send(tb.make_pass([(0, 1, 1, a)], name="miss"))
    tb.send(tb.make_pass([(1, 2, 1, b), (2, 1, 1, a)], err=True, name="error with lines"))
    tb.send(tb.make_pass([(3, 2, 1, b)], name="miss b"))
    await tb.wait_written(4, limit=50)
    assert tb.history[2][0].err and not tb.history[2][0].lines and not tb.history[2][0].release
    await tb.cycles(10)
    assert [entry[2] for entry in tb.memory.requests] == [a, b], tb.memory.requests
    tb.memory.hold = False
    await tb.drain()
    tb.report()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_aliased_sets(dut):
    """Lanes naming one address in two sets of a tag bank do not share a lookup."""
    tb = TagBench(dut, "aliased_sets")
    await tb.start()
    a = line_address(6, 3, 1)
    tb.send(tb.make_pass([(0, 6, 3, a), (1, 6, 5, a), (2, 6, 3, a)], name="a in sets 3 and 5"))
    await tb.drain()
    entry, _ = tb.history[0]
    assert entry.release == {(0, 6), (1, 6)}, entry.release
    assert entry.lines[(0, 6)] == entry.lines[(2, 6)] == (3, 0) and entry.lines[(1, 6)] == (5, 0)
    assert len(requests_for(tb, a)) == 2
    tb.send(tb.make_pass([(3, 6, 5, a)], name="a in set 5 again"))
    await tb.drain()
    assert len(requests_for(tb, a)) == 2
    tb.report()


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    """A reset in mid-traffic clears every line, tracker and credit, and a pass follows at once."""
    tb = TagBench(dut, "reset_mid_traffic")
    await tb.start()
    traffic = Traffic(tb)
    traffic.configure()
    tb.send(*traffic.passes(120))
    await tb.cycles(150)
    assert tb.model.trackers, "no fill in flight at the reset"
    await tb.reset(3, then=traffic.passes(120))
    await tb.drain()
    await tb.reset(1, then=traffic.passes(60))
    await tb.drain()
    tb.report()


async def stress(dut, name, passes, cover, **options):
    # TAG_SEED adds a suffix to the seed name, for runs outside the regression
    tb = TagBench(dut, name + os.environ.get("TAG_SEED", ""))
    await tb.start()
    traffic = Traffic(tb, **options)
    traffic.configure()
    await traffic.run(passes)
    await tb.drain()
    tb.report()
    missed = [f"{event} ({tb.model.stats.get(event, 0)} < {least})"
              for event, least in cover.items() if tb.model.stats.get(event, 0) < least]
    assert not missed, "random traffic did not reach: " + ", ".join(missed)


COMMON = {
    "hits under miss": 50,
    "misses of a line held in another tag bank": 5,
    "misses of a line held with another class": 5,
    "misses without a victim": 20,
    "releases meeting a lookup": 5,
    "beats between the beats of another fill": 50,
}


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_stress_crowded_sets(dut):
    """Random passes on a few crowded sets, slow memory, random credits."""
    cover = dict(COMMON, **{"victims skipping a matched way": 3, "invalidates with fills in flight": 3})
    await stress(dut, "stress_crowded_sets", 1000, cover, hot_sets=3, lines_per_set=7, invalidate=0.004)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_stress_errors_and_invalidates(dut):
    """Random passes with fill errors, invalidates and error passes."""
    cover = dict(COMMON, **{"errors on beat 0": 10, "errors on beat 1": 10, "invalidates with fills in flight": 10})
    await stress(dut, "stress_errors_and_invalidates", 1000, cover, error_rate=0.05, invalidate=0.01,
                 error_pass=0.03)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_stress_wide_and_resets(dut):
    """Random passes over many sets, with credit and memory stalls and resets in between."""
    cover = dict(COMMON, **{"credit waits": 10, "misses without a tracker": 10, "cycles with 4 allocations": 10})
    await stress(dut, "stress_wide_and_resets", 1500, cover, hot_sets=24, lines_per_set=6, resets=2, stalls=0.003)


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_counterexample_victim_matched_by_pass(dut):
    """Way 0 holds a with count zero and is next for the pointer, one pass hits a and misses b."""
    tb = TagBench(dut, "counterexample_victim_matched_by_pass")
    await tb.start()
    tbank, set_index = 2, 6
    lines = [line_address(tbank, set_index, 1 + number) for number in range(4)]
    for address in lines:
        tb.send(tb.make_pass([(0, tbank, set_index, address)]))
    await tb.drain()
    assert [tb.way_of(number, 0, tbank) for number in range(4)] == [0, 1, 2, 3]
    a, b = lines[0], line_address(tbank, set_index, 9)

    tb.consumer.allow = 0
    tb.send(tb.make_pass([(0, tbank, set_index, a), (1, tbank, set_index, b)], name="hit a, miss b"))
    await tb.wait_written(5, limit=20)
    assert tb.way_of(4, 0, tbank) == 0 and tb.way_of(4, 1, tbank) == 1
    await tb.wait_until(lambda: len(tb.memory.requests) == 5, 20, "fill request for b")
    assert tb.memory.requests[-1][2] == b

    # ways 0 and 1 hold count 1: two new lines take ways 2 and 3, a third waits for the release
    more = [line_address(tbank, set_index, 20 + number) for number in range(3)]
    for address in more:
        tb.send(tb.make_pass([(2, tbank, set_index, address)]))
    await tb.cycles(60)
    assert tb.written == 7
    assert tb.way_of(5, 2, tbank) == 2 and tb.way_of(6, 2, tbank) == 3
    tb.consumer.allow = 1
    await tb.wait_written(8, limit=100)
    assert tb.way_of(7, 2, tbank) == 0
    tb.consumer.allow = None
    await tb.drain()
    tb.report()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_counterexample_pend_clears_at_bank_write(dut):
    """Beats in cycles c - 1 and c: the half 1 write is in c + 1 and pend is seen clear from c + 2."""
    tb = TagBench(dut, "counterexample_pend_clears_at_bank_write")
    await tb.start()
    tb.memory.hold = True
    tbank, set_index = 0, 0
    a = line_address(tbank, set_index, 1)
    tb.send(tb.make_pass([(0, tbank, set_index, a)]))
    await tb.wait_until(lambda: tb.memory.requests, 20, "fill request")
    tracker = tb.memory.requests[0][1]
    trace = {}
    last = []

    def record(sample):
        trace[sample.cycle] = (sample.fw_valid, sample.fw_beat, sample.line_pend & 1)
        if sample.fb_valid and sample.fb_last:
            last.append(sample.cycle)

    tb.on_sample = record
    tb.memory.forced.extend([tracker, tracker])
    await tb.cycles(6)
    tb.on_sample = None
    c = last[0]
    assert trace[c - 1][2] == 1 and trace[c][2] == 1
    assert trace[c + 1] == (1, 1, 1), trace[c + 1]
    assert trace[c + 2][2] == 0, trace[c + 2]
    tb.memory.hold = False
    await tb.drain()
    tb.report()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_counterexample_hit_while_pending(dut):
    """Two passes naming a back to back with the fill outstanding share one way with count 2."""
    tb = TagBench(dut, "counterexample_hit_while_pending")
    await tb.start()
    tbank, set_index = 7, 9
    a = line_address(tbank, set_index, 1)
    tb.memory.hold = True
    tb.consumer.allow = 0
    tb.send(tb.make_pass([(0, tbank, set_index, a)]), tb.make_pass([(1, tbank, set_index, a)]))
    await tb.wait_written(2, limit=10)
    assert tb.accept_cycles[1] == tb.accept_cycles[0] + 1, tb.accept_cycles
    assert tb.way_of(0, 0, tbank) == tb.way_of(1, 1, tbank)
    await pin_set(tb, tbank, set_index, 3)
    tb.memory.hold = False
    await tb.wait_until(lambda: not tb.pend(tbank, set_index, tb.way_of(0, 0, tbank)), 200, "fill of a")
    assert len(requests_for(tb, a)) == 1

    # one release leaves count 1, the second frees the way
    tb.consumer.allow = 1
    e = line_address(tbank, set_index, 50)
    tb.send(tb.make_pass([(3, tbank, set_index, e)]))
    await tb.cycles(40)
    assert tb.written == 5, "new line placed while a is still held once"
    tb.consumer.allow = 1
    await tb.wait_written(6, limit=50)
    assert tb.way_of(5, 3, tbank) == tb.way_of(0, 0, tbank)
    tb.consumer.allow = None
    await tb.drain()
    tb.report()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_counterexample_invalidate_with_request(dut):
    """A request accepted in the invalidate cycle does not keep its line hittable."""
    tb = TagBench(dut, "counterexample_invalidate_with_request")
    await tb.start()
    tbank, set_index = 3, 14
    a = line_address(tbank, set_index, 1)
    tb.fr_rate = 0.0
    tb.send(tb.make_pass([(0, tbank, set_index, a)], name="miss a"))
    await tb.wait_written(1, limit=20)
    await tb.wait_until(lambda: int(tb.dut.fr_valid.value), 20, "fill request waiting")
    await tb.cycles(3)
    edge = tb.cycle + 2
    tb.fr_schedule[edge] = 1
    tb.invalidate_at(edge)
    await tb.cycles(3)
    assert len(requests_for(tb, a)) == 1 and tb.memory.requests[0][0] == edge
    tb.send(tb.make_pass([(1, tbank, set_index, a)], name="a after the invalidate"))
    tb.fr_rate = 1.0
    await tb.wait_written(2, limit=20)
    assert tb.way_of(1, 1, tbank) != tb.way_of(0, 0, tbank)
    await tb.wait_until(lambda: len(requests_for(tb, a)) == 2, 20, "second fill request of a")
    await tb.drain()

    # a miss allocated in the invalidate cycle keeps hit
    c = line_address(tbank, set_index, 2)

    def invalidate_at_lookup(ps, cycle):
        if ps.name == "miss c":
            tb.invalidate_at(cycle + tb.model.timing.lookup)

    tb.on_accept = invalidate_at_lookup
    tb.send(tb.make_pass([(2, tbank, set_index, c)], name="miss c"))
    await tb.wait_written(3, limit=20)
    tb.on_accept = None
    tb.send(tb.make_pass([(3, tbank, set_index, c)], name="hit c"))
    await tb.drain()
    assert tb.way_of(3, 3, tbank) == tb.way_of(2, 2, tbank)
    assert len(requests_for(tb, c)) == 1
    tb.report()


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_counterexample_tracker_busy_until_last_beat(dut):
    """A miss between the two beats of a fill gets another tracker."""
    tb = TagBench(dut, "counterexample_tracker_busy_until_last_beat")
    await tb.start()
    tb.memory.hold = True
    a = line_address(1, 4, 1)
    b = line_address(5, 4, 2)
    tb.send(tb.make_pass([(0, 1, 4, a)], name="a"))
    await tb.wait_until(lambda: tb.memory.requests, 20, "fill request for a")
    tracker = tb.memory.requests[0][1]
    assert tracker == 0, tb.memory.requests
    tb.memory.forced.append(tracker)
    await tb.cycles(3)
    tb.send(tb.make_pass([(0, 5, 4, b)], name="b"))
    await tb.wait_until(lambda: len(tb.memory.requests) == 2, 20, "fill request for b")
    assert tb.memory.requests[1][1:] == (1, b), tb.memory.requests
    tb.memory.forced.append(tracker)
    await tb.cycles(4)
    assert not tb.pend(1, 4, tb.way_of(0, 0, 1)), "last beat of a did not clear its pend"
    tb.memory.hold = False
    await tb.drain()
    tb.report()
