import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from units.include_params import P
from units.reset_start import start_in_reset

SLICES = 3

# port prefix, depth and width of each queue in the bench, as the blocks instantiate them
SHAPES = (
    ("ret", P["CPT_RETQ_DEPTH"], P["RS_W"]),
    ("slice", P["CPT_PEND_DEPTH"], -(-P["PD_W"] // SLICES)),
    ("request", P["CPT_RQ_DEPTH"], P["QR_W"]),
    ("pending", P["CPT_PEND_DEPTH"], P["PD_W"]),
)

# traffic phases of the random run: push rate, pop rate, and the length in queue depths
PHASES = {
    "fill": (0.9, 0.15, 1.5),
    "drain": (0.15, 0.95, 1.5),
    "stream": (1.0, 1.0, 1.0),
    "balanced": (0.6, 0.6, 1.0),
    "pop every other cycle": (0.8, None, 1.0),
    "stalled": (0.7, 0.0, 1.2),
    "burst drain": (0.0, 1.0, 1.2),
    "trickle": (0.25, 0.3, 0.5),
}


class Queue:
    """One queue of the bench with its reference queue, written from the port behaviour."""

    def __init__(self, dut, name, depth, width, rng):
        self.name = name
        self.depth = depth
        self.width = width
        self.rng = rng
        self.push_port = getattr(dut, f"{name}_push")
        self.push_data = getattr(dut, f"{name}_push_data")
        self.pop_port = getattr(dut, f"{name}_pop")
        self.out_valid = getattr(dut, f"{name}_out_valid")
        self.out_data = getattr(dut, f"{name}_out_data")
        self.full_port = getattr(dut, f"{name}_full")
        self.count_port = getattr(dut, f"{name}_count")
        self.entries = deque()
        self.mismatches = []
        self.popped = 0
        self.pushed = 0
        self.events = Counter()
        self.pushed_past_head = False

    @property
    def full(self):
        return len(self.entries) == self.depth

    def idle(self):
        self.push_port.value = 0
        self.pop_port.value = 0
        self.push_data.value = self.rng.getrandbits(self.width)

    def drive(self, push, pop):
        """Offers one cycle of push and pop; the model takes them at the next edge."""
        assert not (push and self.full), f"{self.name}: bench pushed into a full queue"
        data = self.rng.getrandbits(self.width)
        self.push_port.value = int(push)
        self.push_data.value = data
        self.pop_port.value = int(pop)
        depth_before = len(self.entries)
        self.pushed_past_head = push and depth_before >= 2
        if pop and self.entries:
            self.entries.popleft()
            self.popped += 1
        if push:
            self.entries.append(data)
            self.pushed += 1
        if depth_before > 2 and pop and push:
            self.events["push and pop with the ram in use"] += 1
        if depth_before == self.depth:
            self.events["full"] += 1
        if depth_before == 3 and len(self.entries) == 2:
            self.events["ram drained"] += 1

    def check(self, cycle):
        seen_valid = int(self.out_valid.value)
        seen_count = int(self.count_port.value)
        seen_full = int(self.full_port.value)
        expect_count = len(self.entries)
        where = f"{self.name} cycle {cycle}"
        if seen_valid != int(expect_count > 0):
            self.mismatches.append(f"{where}: out_valid {seen_valid}, model holds {expect_count}")
        if seen_count != expect_count:
            self.mismatches.append(f"{where}: count {seen_count}, model {expect_count}")
        if seen_full != int(expect_count == self.depth):
            self.mismatches.append(f"{where}: full {seen_full} at model count {expect_count}")
        if expect_count and seen_valid:
            seen = int(self.out_data.value)
            if seen != self.entries[0]:
                self.mismatches.append(
                    f"{where}: head {seen:x}, expected the entry pushed as number {self.pushed - expect_count} "
                    f"({self.entries[0]:x})")

    def check_in_reset(self, cycle):
        if int(self.out_valid.value) or int(self.count_port.value) or int(self.full_port.value):
            self.mismatches.append(f"{self.name} cycle {cycle}: queue not empty in reset")


class Bench:
    def __init__(self, dut, seed_name):
        self.dut = dut
        self.rng = random.Random(seed_name)
        self.queues = [Queue(dut, name, depth, width, self.rng) for name, depth, width in SHAPES]
        self.cycle_count = 0

    async def start(self):
        dut = self.dut
        # reset is low before the first edge, because the checkers sample every edge from time 0
        await start_in_reset(dut.rst_n)
        for queue in self.queues:
            queue.idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        dut.rst_n.value = 1

    async def cycle(self, push=False, pop=False):
        """One clock: push and pop are booleans for every queue, or functions of the queue."""
        for queue in self.queues:
            queue.drive(push(queue) if callable(push) else push, pop(queue) if callable(pop) else pop)
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        self.cycle_count += 1
        for queue in self.queues:
            queue.check(self.cycle_count)
        await Timer(1, unit="ps")

    async def drain(self):
        limit = max(queue.depth for queue in self.queues) + 4
        for _ in range(limit):
            if not any(queue.entries for queue in self.queues):
                return
            await self.cycle(pop=True)
        left = {queue.name: len(queue.entries) for queue in self.queues if queue.entries}
        assert not left, f"cycle watchdog: entries left after {limit} cycles of pops: {left}"

    async def fill(self):
        for _ in range(max(queue.depth for queue in self.queues)):
            await self.cycle(push=lambda queue: not queue.full)
        assert all(queue.full for queue in self.queues), "queues not full after a depth of pushes"

    async def reset(self, cycles, first_push):
        """Reset in the middle of traffic, then release it with a push in the first cycle."""
        dut = self.dut
        dut.rst_n.value = 0
        for queue in self.queues:
            if queue.pushed_past_head:
                queue.events["reset after a push behind the head"] += 1
            queue.entries.clear()
        for _ in range(cycles):
            for queue in self.queues:
                queue.idle()
                queue.pop_port.value = self.rng.getrandbits(1)
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle_count += 1
            for queue in self.queues:
                queue.check_in_reset(self.cycle_count)
            await Timer(1, unit="ps")
        dut.rst_n.value = 1
        await self.cycle(push=first_push)

    def report(self):
        problems = 0
        for queue in self.queues:
            for line in queue.mismatches[:10]:
                self.dut._log.error(line)
            problems += len(queue.mismatches)
            self.dut._log.info("%s: %d pushed, %d popped, %s", queue.name, queue.pushed, queue.popped,
                               dict(sorted(queue.events.items())))
        assert not problems, f"{problems} mismatches against the reference queue in {self.cycle_count} cycles"


# the write register case: two entries in the head, the ram empty, then entries through the ram
# while the head drains one a cycle


async def head_drain_case(bench, gap, later_pushes, pop_with_first):
    await bench.cycle(push=True)
    await bench.cycle(push=True)
    await bench.cycle(push=True, pop=pop_with_first)
    for _ in range(gap):
        await bench.cycle()
    for _ in range(later_pushes):
        await bench.cycle(push=True, pop=True)
    await bench.drain()


async def head_drain_sweep(bench):
    for gap in range(3):
        for later_pushes in range(1, 5):
            for pop_with_first in (False, True):
                await head_drain_case(bench, gap, later_pushes, pop_with_first)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_push_into_ram_while_head_drains(dut):
    """An entry read from the ram row being written reaches the head, and a later push does not replace it."""
    bench = Bench(dut, "fifo head drain")
    await bench.start()
    await head_drain_sweep(bench)

    # a fill from reset leaves the ram pointers two rows short of the last row, so the second
    # sweep writes and reads across the wrap
    await bench.reset(2, first_push=False)
    await bench.fill()
    await bench.drain()
    await head_drain_sweep(bench)
    bench.report()


class Traffic:
    """Per queue, a sequence of traffic phases of random length."""

    def __init__(self, rng, queue):
        self.rng = rng
        self.queue = queue
        self.left = 0
        self.phase = None
        self.seen = Counter()
        self.tick = 0

    def next_phase(self):
        self.phase = self.rng.choice(sorted(PHASES))
        length = PHASES[self.phase][2] * self.queue.depth
        self.left = self.rng.randint(max(4, int(length / 2)), int(length * 2) + 4)
        self.seen[self.phase] += 1

    def decide(self):
        if self.left == 0:
            self.next_phase()
        self.left -= 1
        self.tick += 1
        push_rate, pop_rate, _ = PHASES[self.phase]
        push = not self.queue.full and self.rng.random() < push_rate
        if pop_rate is None:
            pop = self.tick % 2 == 0
        else:
            pop = self.rng.random() < pop_rate
        return push, pop


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def test_random_traffic(dut):
    """Random pushes and pops in phases that fill and drain the ram, with count and full checked every cycle."""
    bench = Bench(dut, "fifo random traffic")
    await bench.start()
    traffic = {queue.name: Traffic(bench.rng, queue) for queue in bench.queues}
    decisions = {}

    def push(queue):
        decisions[queue.name] = traffic[queue.name].decide()
        return decisions[queue.name][0]

    def pop(queue):
        return decisions[queue.name][1]

    for _ in range(20000):
        await bench.cycle(push=push, pop=pop)
    await bench.drain()
    bench.report()
    for queue in bench.queues:
        dut._log.info("%s phases %s", queue.name, dict(sorted(traffic[queue.name].seen.items())))
        # the run must have reached the cases it is for
        for event, least in (("full", 3), ("ram drained", 3), ("push and pop with the ram in use", 500)):
            assert queue.events[event] >= least, f"{queue.name}: {event} {queue.events[event]} times, at least {least} needed"


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def test_reset_in_traffic(dut):
    """A reset in traffic empties every queue, and a push in the first cycle after it is served."""
    bench = Bench(dut, "fifo reset in traffic")
    await bench.start()
    rng = random.Random("fifo reset points")
    for round_index in range(10):
        # leave the ram partly full, with the write register and a read in flight
        fill_to = rng.choice((3, 8, 40, 190))
        for _ in range(rng.randint(20, 260)):
            await bench.cycle(push=lambda queue: len(queue.entries) < min(fill_to, queue.depth) or
                              (not queue.full and rng.random() < 0.5),
                              pop=lambda queue: rng.random() < 0.5)
        await bench.reset(1 + round_index % 3, first_push=True)
        for _ in range(rng.randint(0, 3)):
            await bench.cycle(push=True, pop=rng.random() < 0.5)
        await bench.drain()

    # a reset when every queue is full
    await bench.fill()
    await bench.reset(2, first_push=True)
    await bench.cycle(push=True, pop=True)
    await bench.drain()
    bench.report()
    for queue in bench.queues:
        seen = queue.events["reset after a push behind the head"]
        assert seen >= 3, f"{queue.name}: reset after a push behind the head only {seen} times"
