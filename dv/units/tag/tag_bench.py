import hashlib
import random
from collections import deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge

from records import LANES, SETS, TBANKS, TEX_BITS, P, Pass, Pending, check_layout, line_index
from tag_model import TagModel, Timing
from units.reset_start import start_in_reset

PERIOD_NS = 2.5


def seed_of(name):
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def line_address(tbank, set_index, number):
    """A line address that names its tag bank and set in its low bits."""
    return (number << 7) | (tbank << 4) | set_index


def signal(handle):
    try:
        return int(handle.value)
    except ValueError:
        return None


class Sample:
    """Every port of one cycle, read after the inputs settle."""

    NAMES = (
        "rst_n", "ps_valid", "ps_ready", "pd_valid", "pd_data", "pd_credit", "line_pend", "line_err",
        "rel_valid", "rel_setway", "fr_valid", "fr_ready", "fr_id", "fr_line", "fb_valid", "fb_id",
        "fb_data", "fb_err", "fb_last", "fw_valid", "fw_tbank", "fw_setway", "fw_beat", "fw_eclass", "fw_data",
        "inv_texel", "err_fill",
    )

    def __init__(self, dut, cycle, ps):
        self.cycle = cycle
        self.ps = ps
        for name in self.NAMES:
            setattr(self, name, signal(getattr(dut, name)))


@dataclass
class Read:
    tracker: int
    address: int
    serial: int
    ready: int
    beat: int = 0
    err: tuple = (False, False)


class Memory:
    """Fill side: answers every request with two beats, in any order across IDs."""

    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        self.latency = (4, 24)
        self.gap = (0, 6)
        self.interleave = True
        self.rate = 1.0
        self.newest_first = False
        self.errors = lambda address, serial: (False, False)
        # IDs whose next read fails on its first beat
        self.error_ids = set()
        self.reads = {}
        self.forced = deque()
        self.requests = []
        self.data = {}
        self.serial = 0
        self.hold = False

    def clear(self):
        self.reads.clear()
        self.forced.clear()

    def request(self, tracker, address, cycle):
        if tracker in self.reads:
            raise AssertionError(f"cycle {cycle}: request on ID {tracker} with a read outstanding")
        low, high = self.latency
        read = Read(tracker, address, self.serial, cycle + self.rng.randint(low, high))
        read.err = tuple(bool(flag) for flag in self.errors(address, self.serial))
        if tracker in self.error_ids:
            self.error_ids.discard(tracker)
            read.err = (True, False)
        self.serial += 1
        self.reads[tracker] = read
        self.requests.append((cycle, tracker, address))

    def beat(self, cycle):
        """The beat to drive in this cycle, or None."""
        if self.forced:
            ready = [self.reads[self.forced.popleft()]]
        elif self.hold or self.rng.random() >= self.rate:
            return None
        else:
            ready = [read for read in self.reads.values() if read.ready <= cycle]
        if not ready:
            return None
        if not self.interleave:
            started = [read for read in ready if read.beat == 1]
            if started:
                ready = started
        if self.newest_first:
            read = max(ready, key=lambda candidate: candidate.serial)
        else:
            read = self.rng.choice(ready)
        half = read.beat
        if any(other.beat == 1 and other is not read for other in self.reads.values()):
            self.bench.model.count("beats between the beats of another fill")
        data = self.rng.getrandbits(256)
        self.data[data] = (read.serial, read.address, half)
        err = read.err[half]
        if half == 0:
            read.beat = 1
            low, high = self.gap
            read.ready = cycle + 1 + self.rng.randint(low, high)
        else:
            del self.reads[read.tracker]
        return read.tracker, data, err, half


class Consumer:
    """Stands in for cpt_data: reads the head pass once none of its lines is pending."""

    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        self.queue = deque()
        self.rate = 1.0
        self.allow = None
        self.at = None
        self.credit_rate = 1.0
        self.credit_allow = None
        self.backlog = 0
        self.bank = {}
        self.read = 0

    def clear(self):
        self.queue.clear()
        self.backlog = 0
        self.bank.clear()

    def pop(self, line_pend, line_err, cycle):
        """Release bits and {set, way} fields of the pass read in this cycle."""
        if not self.queue or self.rng.random() >= self.rate:
            return 0, 0
        if self.allow is not None and self.allow <= 0:
            return 0, 0
        if self.at is not None and cycle != self.at:
            if cycle > self.at:
                raise AssertionError(f"cycle {cycle}: the read planned for cycle {self.at} could not happen")
            return 0, 0
        entry, ps = self.queue[0]
        for (lane, tbank), (set_index, way) in entry.lines.items():
            if line_pend is None or line_pend >> line_index(tbank, set_index, way) & 1:
                return 0, 0
        self.queue.popleft()
        if self.allow is not None:
            self.allow -= 1
        self.at = None
        self.read += 1
        self.check_data(entry, ps, line_err, cycle)
        self.backlog += 1
        valid = setway = 0
        for lane, tbank in entry.release:
            set_index, way = entry.lines[(lane, tbank)]
            slot = lane * TBANKS + tbank
            valid |= 1 << slot
            setway |= ((set_index << 2) | way) << (slot * 6)
        return valid, setway

    def check_data(self, entry, ps, line_err, cycle):
        for key, (set_index, way) in entry.lines.items():
            lane, tbank = key
            if key not in ps.lines:
                continue
            index = line_index(tbank, set_index, way)
            if line_err is None or line_err >> index & 1:
                continue
            address = ps.lines[key][0]
            setway = (set_index << 2) | way
            serials = set()
            for half in (0, 1):
                data, eclass = self.bank.get((tbank, setway, half), (None, None))
                source = self.bench.memory.data.get(data)
                if eclass != ps.eclass:
                    raise AssertionError(
                        f"cycle {cycle}: pass {ps.name or ''} of class {ps.eclass} lane {lane} tag bank {tbank} "
                        f"reads half {half} of set {set_index} way {way}, written with class {eclass}")
                if source is None or source[1] != address or source[2] != half:
                    raise AssertionError(
                        f"cycle {cycle}: pass {ps.name or ''} lane {lane} tag bank {tbank} reads half {half} "
                        f"of set {set_index} way {way}, which holds {describe(source)}, not line {address:#x}")
                serials.add(source[0])
            if len(serials) != 1:
                raise AssertionError(f"cycle {cycle}: set {set_index} way {way} holds halves of two fills")
            self.bench.model.count("lines read")

    def credit(self):
        if not self.backlog or self.rng.random() >= self.credit_rate:
            return 0
        if self.credit_allow is not None:
            if self.credit_allow <= 0:
                return 0
            self.credit_allow -= 1
        self.backlog -= 1
        return 1


def describe(source):
    if source is None:
        return "no fill data"
    return f"half {source[2]} of line {source[1]:#x}"


class TagBench:
    def __init__(self, dut, name, timing=None):
        check_layout()
        self.dut = dut
        self.name = name
        self.rng = random.Random(seed_of(name))
        self.log = dut._log
        self.model = TagModel(timing or Timing())
        self.memory = Memory(self)
        self.consumer = Consumer(self)
        self.cycle = 0
        self.to_send = deque()
        self.current = None
        self.ps_rate = 1.0
        self.fr_rate = 1.0
        # share of unused line entries that carry random address and set bits
        self.idle_rate = 0.5
        self.accepted = []
        self.written = 0
        self.inv_cycles = set()
        self.reset_cycles = 0
        self.previous = None
        self.history = []
        self.accept_cycles = []
        self.on_accept = None
        self.on_sample = None
        self.fr_schedule = {}
        self.tick = Event()

    # setup

    async def start(self, reset_cycles=4):
        await start_in_reset(self.dut.rst_n)
        self.drive_idle()
        Clock(self.dut.clk, PERIOD_NS, unit="ns").start(start_high=False)
        self.reset_cycles = reset_cycles
        await RisingEdge(self.dut.clk)
        self.task = cocotb.start_soon(self.run())
        await self.cycles(reset_cycles + 2)

    def drive_idle(self):
        dut = self.dut
        dut.ps_valid.value = 0
        dut.ps_data.value = 0
        dut.pd_credit.value = 0
        dut.rel_valid.value = 0
        dut.rel_setway.value = 0
        dut.fr_ready.value = 0
        dut.fb_valid.value = 0
        dut.fb_id.value = 0
        dut.fb_data.value = 0
        dut.fb_err.value = 0
        dut.fb_last.value = 0
        dut.inv_texel.value = 0

    async def cycles(self, count):
        """Wait for count cycles to be driven and checked. Tests change only testbench state."""
        for _ in range(count):
            await self.tick.wait()

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            sample = Sample(self.dut, self.cycle, self.current)
            self.observe(sample)
            if self.on_sample is not None:
                self.on_sample(sample)
            if self.previous is not None:
                self.model.step(self.previous, sample)
            self.previous = sample
            self.tick.set()
            self.tick = Event()

    # inputs of one cycle

    def drive(self):
        dut = self.dut
        in_reset = self.reset_cycles > 0
        dut.rst_n.value = 0 if in_reset else 1
        if in_reset:
            self.reset_cycles -= 1
            self.drive_idle()
            return

        first = self.previous is not None and not self.previous.rst_n
        if self.current is None and self.to_send and (first or self.rng.random() < self.ps_rate):
            self.current = self.to_send.popleft()
        dut.ps_valid.value = int(self.current is not None)
        dut.ps_data.value = self.current.pack() if self.current is not None else 0

        if self.cycle in self.fr_schedule:
            dut.fr_ready.value = self.fr_schedule.pop(self.cycle)
        else:
            dut.fr_ready.value = int(self.rng.random() < self.fr_rate)

        beat = self.memory.beat(self.cycle)
        if beat is None:
            dut.fb_valid.value = 0
        else:
            tracker, data, err, half = beat
            dut.fb_valid.value = 1
            dut.fb_id.value = tracker
            dut.fb_data.value = data
            dut.fb_err.value = int(err)
            dut.fb_last.value = half

        valid, setway = self.consumer.pop(signal(dut.line_pend), signal(dut.line_err), self.cycle)
        dut.rel_valid.value = valid
        dut.rel_setway.value = setway
        dut.pd_credit.value = self.consumer.credit()
        dut.inv_texel.value = int(self.cycle in self.inv_cycles)

    def observe(self, sample):
        if not sample.rst_n:
            self.memory.clear()
            self.consumer.clear()
            self.current = None
            self.accepted.clear()
            self.accept_cycles.clear()
            self.history.clear()
            self.written = 0
            return
        if sample.ps_valid and sample.ps_ready:
            self.accepted.append(self.current)
            self.accept_cycles.append(sample.cycle)
            if self.on_accept is not None:
                self.on_accept(self.current, sample.cycle)
            self.current = None
        if sample.pd_valid and sample.pd_data is not None:
            ps = self.accepted[self.written] if self.written < len(self.accepted) else None
            if ps is not None:
                entry = Pending.unpack(sample.pd_data)
                self.consumer.queue.append((entry, ps))
                self.history.append((entry, ps))
            self.written += 1
        if sample.fr_valid and sample.fr_ready and sample.fr_id is not None:
            self.memory.request(sample.fr_id, sample.fr_line, sample.cycle)
        if sample.fw_valid and sample.fw_setway is not None:
            self.consumer.bank[(sample.fw_tbank, sample.fw_setway, sample.fw_beat)] = (sample.fw_data, sample.fw_eclass)

    # test controls

    def send(self, *passes):
        for ps in passes:
            self.to_send.append(ps)

    def make_pass(self, lines, err=False, name="", **fields):
        """lines: (lane, tbank, set, address) tuples."""
        ps = Pass(
            slot=fields.get("slot", self.rng.randrange(192)),
            err=err,
            qfirst=fields.get("qfirst", self.rng.random() < 0.5),
            qlast=fields.get("qlast", self.rng.random() < 0.5),
            eclass=fields.get("eclass", 0),
            tex=self.rng.getrandbits(TEX_BITS),
            sideband=self.rng.getrandbits(P["SB_W"]),
            name=name,
        )
        for lane, tbank, set_index, address in lines:
            ps.lines[(lane, tbank)] = (address, set_index)
        for lane in range(LANES):
            for tbank in range(TBANKS):
                if (lane, tbank) not in ps.lines and self.rng.random() < self.idle_rate:
                    ps.idle[(lane, tbank)] = (self.rng.getrandbits(34), self.rng.randrange(SETS))
        return ps

    def invalidate_at(self, cycle):
        self.inv_cycles.add(cycle)

    async def invalidate(self):
        self.inv_cycles.add(self.cycle + 1)
        await self.cycles(1)

    async def reset(self, cycles=3, then=()):
        """Hold rst_n low for cycles, then offer the passes in then from the first cycle after."""
        self.reset_cycles = cycles
        self.to_send.clear()
        self.to_send.extend(then)
        await self.cycles(cycles)

    async def wait_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.cycles(1)
        raise AssertionError(f"cycle {self.cycle}: {what} not reached within {limit} cycles")

    def sent_all(self):
        return not self.to_send and self.current is None

    async def wait_written(self, count, limit=2000):
        await self.wait_until(lambda: self.written >= count, limit, f"{count} pending queue writes")

    async def drain(self, limit=20000):
        def idle():
            return (
                self.sent_all()
                and self.written == len(self.accepted)
                and not self.consumer.queue
                and not self.consumer.backlog
                and not self.memory.reads
                and not self.model.trackers
            )

        await self.wait_until(idle, limit, "drain")
        await self.cycles(4)
        problems = self.model.quiesced()
        assert not problems, f"cycle {self.cycle}: not quiet after drain: {'; '.join(problems)}"

    def line_state(self, tbank, set_index, way):
        return self.model.lines[line_index(tbank, set_index, way)]

    def pend(self, tbank, set_index, way):
        return signal(self.dut.line_pend) >> line_index(tbank, set_index, way) & 1

    def err(self, tbank, set_index, way):
        return signal(self.dut.line_err) >> line_index(tbank, set_index, way) & 1

    def way_of(self, number, lane, tbank):
        """Way named by the pending entry of the number-th accepted pass since reset."""
        entry, ps = self.history[number]
        return entry.lines[(lane, tbank)][1]

    def report(self):
        stats = ", ".join(f"{key} {value}" for key, value in sorted(self.model.stats.items()))
        self.log.info("%s: %d cycles, %s", self.name, self.cycle, stats)
