import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Event, FallingEdge, First, RisingEdge, Timer
from cocotbext.axi import AxiReadBus
from cocotbext.axi.axi_channels import AxiARSink, AxiRSource

from model.memory import BEAT_BYTES, RESP_SLVERR
from signals import SampledSignal

PERIOD_PS = 2500

FILL_IDS = range(0, 96)
TEXTURE_IDS = range(96, 112)
SAMPLER_IDS = range(112, 128)


@dataclass
class Burst:
    arid: int
    address: int
    beats: int
    accept_cycle: int
    due_cycle: int
    responses: list
    data: list
    next_beat: int = 0
    first_sampled: int = None
    last_sampled: int = None
    # another ID's beat came between this burst's first and last beat
    interleaved: bool = False


@dataclass
class Injection:
    address: int
    beat: object
    response: int
    count: int = 1
    hits: list = field(default_factory=list)


class AxiReadMemory:
    """AXI4 read slave over a model Memory with a fixed latency.

    The first beat of a burst is sampled by the block ``latency`` cycles after
    the edge at which its AR transferred, or later when the R channel is busy
    or ``jitter`` adds a random delay. Bursts of different IDs are returned in
    any order among those that are due, and their beats interleave when
    ``interleave`` is set. Beat responses come from the persistent error marks
    of the Memory and from one-shot injections (``inject``).
    """

    def __init__(self, tb, memory, latency=160):
        self.tb = tb
        self.dut = tb.dut
        self.memory = memory
        self.latency = latency
        self.jitter = 0
        self.interleave = False
        self.reorder = False
        self.rng = random.Random(tb.seed ^ 0xA11)
        self.wake = Event()
        self._paused = False
        self._ar_ready_probability = 1.0
        self._ar_pause_task = None
        bus = AxiReadBus.from_prefix(self.dut, "m_axi")
        self.ar = AxiARSink(bus.ar, self.dut.clk)
        self.r = AxiRSource(bus.r, self.dut.clk)
        self.rvalid = SampledSignal(self.dut.m_axi_rvalid)
        self.pending = []
        self.current = None
        self.outstanding_ids = {}
        self.injections = []
        self.log = []
        self.injected = []
        self.violations = []
        self.beats_sent = 0
        self.first_beat_latencies = []
        self.in_flight = {}
        self.bursts = []
        self.open_bursts = []
        cocotb.start_soon(self._accept())
        cocotb.start_soon(self._respond())
        cocotb.start_soon(self._watch_reset())

    # control

    @property
    def paused(self):
        return self._paused

    @paused.setter
    def paused(self, value):
        self._paused = value
        self.wake.set()

    @property
    def ar_ready_probability(self):
        return self._ar_ready_probability

    @ar_ready_probability.setter
    def ar_ready_probability(self, value):
        self._ar_ready_probability = value
        if value < 1.0 and self._ar_pause_task is None:
            self._ar_pause_task = cocotb.start_soon(self._ar_pause())

    def inject(self, address, beat=None, response=RESP_SLVERR, count=1):
        """Make the next ``count`` bursts covering ``address`` return ``response``.

        With ``beat`` None the beat holding ``address`` carries the error,
        otherwise beat ``beat`` of the burst does.
        """
        injection = Injection(address=address, beat=beat, response=response, count=count)
        self.injections.append(injection)
        return injection

    def fills(self):
        return [entry for entry in self.log if entry[1] in FILL_IDS]

    def reset_state(self):
        self.in_flight.clear()
        self.pending.clear()
        self.current = None
        self.outstanding_ids.clear()
        self.open_bursts.clear()
        self.r.clear()
        self.ar.clear()

    # processes

    async def _ar_pause(self):
        """arready drawn at every rising edge while its probability is below one."""
        edge = RisingEdge(self.dut.clk)
        while True:
            await edge
            if self._ar_ready_probability >= 1.0:
                self.ar.pause = False
                self._ar_pause_task = None
                return
            self.ar.pause = self.rng.random() >= self._ar_ready_probability

    async def _watch_reset(self):
        while True:
            await FallingEdge(self.dut.rst_n)
            self.r.assert_reset(True)
            self.ar.assert_reset(True)
            self.reset_state()
            await RisingEdge(self.dut.rst_n)
            self.reset_state()
            self.r.assert_reset(False)
            self.ar.assert_reset(False)

    def _check_ar(self, ar, cycle):
        arid = int(ar.arid)
        address = int(ar.araddr)
        length = int(ar.arlen)
        problems = []
        if int(ar.arsize) != 5:
            problems.append(f"arsize {int(ar.arsize)}")
        if int(ar.arburst) != 1:
            problems.append(f"arburst {int(ar.arburst)}")
        if int(getattr(ar, "arlock", 0)) != 0:
            problems.append("arlock set")
        if int(getattr(ar, "arcache", 2)) != 2:
            problems.append(f"arcache {int(ar.arcache)}")
        if int(getattr(ar, "arprot", 0)) != 0:
            problems.append(f"arprot {int(ar.arprot)}")
        if arid in FILL_IDS or arid in TEXTURE_IDS:
            if length != 1 or address % 64:
                problems.append(f"id {arid} needs a 64-byte aligned two-beat burst")
        elif arid in SAMPLER_IDS:
            if length != 0 or address % 32:
                problems.append(f"id {arid} needs a 32-byte aligned single beat")
        else:
            problems.append(f"id {arid} out of range")
        if arid in self.outstanding_ids:
            problems.append(f"id {arid} reused while outstanding")
        for problem in problems:
            self.violations.append(f"cycle {cycle}: AR id={arid} addr={address:#x} len={length}: {problem}")

    async def _accept(self):
        while True:
            ar = await self.ar.recv()
            cycle = self.tb.cycle()
            self._check_ar(ar, cycle)
            arid = int(ar.arid)
            address = int(ar.araddr)
            beats = int(ar.arlen) + 1
            responses = []
            for beat in range(beats):
                beat_address = address + beat * BEAT_BYTES
                responses.append(self.memory.beat_response(beat_address))
            for injection in list(self.injections):
                if not address <= injection.address < address + beats * BEAT_BYTES:
                    continue
                beat = injection.beat if injection.beat is not None else (injection.address - address) // BEAT_BYTES
                beat = min(beat, beats - 1)
                responses[beat] = injection.response
                injection.hits.append((cycle, arid, address, beat))
                self.injected.append((cycle, arid, address, beat, injection.response))
                injection.count -= 1
                if injection.count <= 0:
                    self.injections.remove(injection)
            delay = self.rng.randrange(self.jitter + 1) if self.jitter else 0
            # the burst reads memory when its address is accepted, so a later memory change never tears a line
            data = [self.memory.read(address + beat * BEAT_BYTES, BEAT_BYTES) for beat in range(beats)]
            burst = Burst(arid, address, beats, cycle, cycle + self.latency + delay, responses, data)
            self.outstanding_ids[arid] = burst
            self.in_flight[arid] = burst
            self.pending.append(burst)
            self.bursts.append(burst)
            self.log.append((cycle, arid, address, beats))
            self.tb.progress()
            self.wake.set()

    def sample_r(self, cycle):
        """R beat bookkeeping at a rising edge, called by the testbench's edge loop."""
        if self.rvalid.value != 1:
            return
        dut = self.dut
        try:
            if not int(dut.m_axi_rready.value):
                return
            arid = int(dut.m_axi_rid.value)
            last = int(dut.m_axi_rlast.value)
        except ValueError:
            return
        burst = self.in_flight.get(arid)
        if burst is None:
            self.violations.append(f"cycle {cycle}: R beat for id {arid} with no read in flight")
            return
        if burst.first_sampled is None:
            burst.first_sampled = cycle
            self.first_beat_latencies.append(burst.first_sampled - burst.accept_cycle)
        if last:
            burst.last_sampled = cycle
            del self.in_flight[arid]

    def _choose(self, cycle):
        due = [burst for burst in self.pending if burst.due_cycle <= cycle]
        if not due:
            return None
        if self.interleave or self.reorder:
            return self.rng.choice(due)
        return due[0]

    def _next_due(self):
        return min((burst.due_cycle for burst in self.pending), default=None)

    async def _respond(self):
        edge = FallingEdge(self.dut.clk)
        while True:
            # sleep through falling edges at which no beat can be queued, then wait for the edge itself
            cycle = self.tb.cycle()
            due = self._next_due()
            if self._paused or (self.current is None and (due is None or due > cycle + 4)):
                self.wake.clear()
                if self._paused or due is None:
                    await self.wake.wait()
                else:
                    # wake at least a period before the first falling edge that may choose the burst
                    await First(Timer((due - 3 - cycle) * PERIOD_PS, unit="ps"), self.wake.wait())
            await edge
            if self._paused or self.r.count() > 0:
                continue
            # a beat queued at a falling edge is driven at the next rising edge and sampled at the one after
            cycle = self.tb.cycle() + 1
            if self.current is None or self.interleave:
                self.current = self._choose(cycle)
            burst = self.current
            if burst is None:
                continue
            beat = burst.next_beat
            transaction = self.r._transaction_obj()
            transaction.rid = burst.arid
            transaction.rdata = int.from_bytes(burst.data[beat], "little")
            transaction.rresp = burst.responses[beat]
            transaction.rlast = int(beat == burst.beats - 1)
            self.r.send_nowait(transaction)
            self.beats_sent += 1
            others = [other for other in self.open_bursts if other is not burst]
            if others:
                burst.interleaved = True
                for other in others:
                    other.interleaved = True
            if burst.next_beat == 0:
                self.open_bursts.append(burst)
            burst.next_beat += 1
            if burst.next_beat == burst.beats:
                self.open_bursts.remove(burst)
                self.pending.remove(burst)
                self.outstanding_ids.pop(burst.arid, None)
                self.current = None
