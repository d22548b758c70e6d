import hashlib
import heapq
import itertools
import os
import random
from collections import deque
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import Apb4Bus, ApbHost

from axi_memory import AxiReadMemory
from model import (
    CptModel,
    Memory,
    REG_INVALIDATE,
    REG_SMP_BASE,
    REG_TEX_BASE,
    Request,
    Response,
    SamplerDescriptor,
    TextureDescriptor,
    lane_field,
)
from model.formats import element_size
from signals import SampledSignal, signal_int

PERIOD_PS = 2500
TEXTURE_TABLE = 0x80_0010_0000
SAMPLER_TABLE = 0x80_0020_0000
DATA_START = 0x01_0000_0000


def seed_of(name):
    """Readable seed names hashed to integers."""
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def results_dir():
    path = Path(os.environ.get("DV_RESULTS", "."))
    path.mkdir(parents=True, exist_ok=True)
    return path


def report_target(name, **fields):
    """Print a TARGET line and keep it for the run summary."""
    line = "TARGET " + name + " " + " ".join(f"{key}={value}" for key, value in fields.items())
    print(line, flush=True)
    with open(results_dir() / "targets.txt", "a") as handle:
        handle.write(line + "\n")
    return line


@dataclass
class Outstanding:
    request: Request
    expected: list
    accept_cycle: int
    trace: object = None
    window: bool = False
    first_valid_cycle: int = None
    note: str = ""
    new_only: object = None


@dataclass
class Completed:
    request: Request
    response: Response
    accept_cycle: int
    first_valid_cycle: int
    transfer_cycle: int
    trace: object = None
    matched: int = 0


class Scoreboard:
    """In-order comparison of responses against the model.

    Each accepted request holds a list of acceptable responses, normally one.
    An invalidation window (open_window, close_window) adds the outcome with
    the new memory and cleared caches for every quad in flight or accepted
    while the window is open.
    """

    def __init__(self, tb):
        self.tb = tb
        self.model = tb.model
        self.outstanding = deque()
        self.completed = []
        self.failures = []
        self.window_old = None
        self.window_new = None
        self.max_failures_logged = 20

    def accepted(self, request, cycle):
        override = self.tb.overrides.pop(id(request), None)
        if self.window_old is not None:
            old = self.window_old.sample(request)
            trace = self.window_old.last_trace
            new = self.window_new.sample(request)
            entry = Outstanding(request, [old, new], cycle, trace, window=True)
            entry.new_only = new
            self.model.error |= self.window_old.error & self.window_new.error
        else:
            response = self.model.sample(request)
            entry = Outstanding(request, [response], cycle, self.model.last_trace)
        error = Response(lanes=((0, 0, 0, 0),) * 4, error=True, tag=request.tag)
        if override == "error":
            entry.expected = [error]
        elif override == "either" and error not in entry.expected:
            entry.expected.append(error)
        self.outstanding.append(entry)

    def open_window(self, mask, memory_change=None, register_change=None):
        """Start a window in which quads may see the old or the new state."""
        self.window_old = self.model.clone(memory=self.model.memory.snapshot())
        if memory_change is not None:
            memory_change(self.model.memory)
        self.window_new = self.model.clone()
        if register_change is not None:
            register_change(self.window_new)
        self.window_new.invalidate(mask)
        for entry in self.outstanding:
            entry.window = True
            alternative = self.window_new.sample(entry.request)
            if alternative not in entry.expected:
                entry.expected.append(alternative)

    def close_window(self, mask, complete_cycle=None):
        """End the window once the invalidate write has completed at edge ``complete_cycle``.

        Quads accepted from the edge after the completion on see only the new state.
        """
        if complete_cycle is None:
            complete_cycle = self.tb.last_apb_complete
        for entry in self.outstanding:
            if entry.window and entry.accept_cycle > complete_cycle and entry.new_only is not None:
                entry.expected = [entry.new_only]
        self.window_old = None
        self.window_new = None
        self.model.invalidate(mask)

    def observed(self, response, first_valid_cycle, cycle):
        if not self.outstanding:
            self.fail(f"cycle {cycle}: response {response.describe()} with no request outstanding")
            return
        entry = self.outstanding.popleft()
        matched = -1
        for index, expected in enumerate(entry.expected):
            if expected == response:
                matched = index
        if matched < 0:
            self.fail(self.describe_mismatch(entry, response, cycle))
        self.completed.append(Completed(entry.request, response, entry.accept_cycle, first_valid_cycle, cycle, entry.trace, matched))

    def describe_mismatch(self, entry, response, cycle):
        request = entry.request
        lines = [f"cycle {cycle}: response mismatch for tag {request.tag:#05x} accepted at cycle {entry.accept_cycle}"]
        lines.append(f"  stimulus: tex={request.tex} smp={request.smp} u={[f'{x:08x}' for x in request.u]} v={[f'{x:08x}' for x in request.v]}"
                     f" r={[f'{x:08x}' for x in request.r]} lod={request.lod:04x} lod_explicit={int(request.lod_explicit)}"
                     f" deriv_explicit={int(request.deriv_explicit)}")
        if request.deriv_explicit:
            lines.append(f"  derivatives: dudx={[f'{x:08x}' for x in request.dudx]} dvdx={[f'{x:08x}' for x in request.dvdx]}"
                         f" dudy={[f'{x:08x}' for x in request.dudy]} dvdy={[f'{x:08x}' for x in request.dvdy]}")
            if any(request.drdx) or any(request.drdy):
                lines.append(f"  derivatives: drdx={[f'{x:08x}' for x in request.drdx]} drdy={[f'{x:08x}' for x in request.drdy]}")
        for expected in entry.expected:
            lines.append(f"  expected: {expected.describe()}")
        lines.append(f"  seen:     {response.describe()}")
        if entry.trace is not None and entry.trace.lanes:
            lane = entry.trace.lanes[0]
            lines.append(f"  model lane 0: lod_raw={lane.lod_raw} lod={lane.lod} lod_c={lane.lod_clamped} level={lane.level}"
                         f" blend={lane.blend} layer={lane.layer} texels={[(t.level, t.x, t.y, t.weight) for t in lane.texels]}")
            for index, other in enumerate(entry.trace.lanes):
                cube = getattr(other, "cube", None)
                if cube is not None:
                    lines.append(f"  model lane {index} cube: {cube}")
        return "\n".join(lines)

    def fail(self, text):
        self.failures.append(text)
        if len(self.failures) <= self.max_failures_logged:
            self.tb.log.error(text)


class RequestDriver:
    def __init__(self, tb):
        self.tb = tb
        self.dut = tb.dut
        self.queue = deque()
        self.gap_probability = 0.0
        self.current = None
        self.valid = False
        self.rng = random.Random(tb.seed ^ 0x5EED)
        self.valid_driven = False
        self.idle(initial=True)

    def send(self, request):
        self.queue.append(request)

    def clear(self):
        self.queue.clear()
        self.current = None
        self.valid = False
        self.dut.req_valid.value = 0
        self.valid_driven = False

    @property
    def busy(self):
        return bool(self.queue) or self.current is not None

    def idle(self, initial=False):
        dut = self.dut
        dut.req_valid.value = 0
        self.valid_driven = False
        # idle request fields carry noise so that nothing may depend on them
        noise = self.rng.getrandbits
        for name in ("req_u", "req_v", "req_r", "req_dudx", "req_dvdx", "req_drdx", "req_dudy", "req_dvdy", "req_drdy", "req_ref"):
            getattr(dut, name).value = noise(128)
        dut.req_deriv_explicit.value = noise(1)
        dut.req_lod_explicit.value = noise(1)
        dut.req_lod.value = noise(16)
        dut.req_tex.value = noise(8)
        dut.req_smp.value = noise(8)
        dut.req_tag.value = noise(12)

    def drive(self, request):
        dut = self.dut
        dut.req_u.value = lane_field(request.u)
        dut.req_v.value = lane_field(request.v)
        dut.req_r.value = lane_field(request.r)
        dut.req_deriv_explicit.value = int(request.deriv_explicit)
        dut.req_dudx.value = lane_field(request.dudx)
        dut.req_dvdx.value = lane_field(request.dvdx)
        dut.req_drdx.value = lane_field(request.drdx)
        dut.req_dudy.value = lane_field(request.dudy)
        dut.req_dvdy.value = lane_field(request.dvdy)
        dut.req_drdy.value = lane_field(request.drdy)
        dut.req_lod_explicit.value = int(request.lod_explicit)
        dut.req_lod.value = request.lod
        dut.req_tex.value = request.tex
        dut.req_smp.value = request.smp
        dut.req_ref.value = lane_field(request.ref)
        dut.req_tag.value = request.tag
        dut.req_valid.value = 1
        self.valid_driven = True

    def step(self, cycle, reset_high):
        """Work of one rising edge, called by the testbench's edge loop."""
        if self.valid and reset_high and signal_int(self.dut.req_ready) == 1:
            self.tb.scoreboard.accepted(self.current, cycle)
            self.tb.request_accepted(cycle)
            self.current = None
            self.valid = False
        if self.current is None and self.queue:
            if self.gap_probability == 0 or self.rng.random() >= self.gap_probability:
                self.current = self.queue.popleft()
        if self.current is not None:
            if not self.valid:
                self.drive(self.current)
                self.valid = True
        elif self.valid or self.valid_driven:
            self.idle()
            self.valid = False


class ResponseMonitor:
    def __init__(self, tb):
        self.tb = tb
        self.dut = tb.dut
        self.ready_probability = 1.0
        self.rng = random.Random(tb.seed ^ 0xBACC)
        self.held = None
        self.first_valid_cycle = None
        self.allowance = None
        self.ready = 0
        self.dut.resp_ready.value = 0
        self.resp_valid = SampledSignal(self.dut.resp_valid)

    def hold(self):
        """Keep resp_ready low until ``release`` or ``release_hold``."""
        self.allowance = 0

    def release(self, transfers=1):
        """Let ``transfers`` more responses through while held."""
        self.allowance = (self.allowance or 0) + transfers

    def release_hold(self):
        self.allowance = None

    def step(self, cycle, reset_high):
        """Work of one rising edge, called by the testbench's edge loop."""
        dut = self.dut
        ready = self.ready
        valid = self.resp_valid.value
        if not reset_high:
            self.held = None
            self.first_valid_cycle = None
        elif valid is None:
            self.tb.scoreboard.fail(f"cycle {cycle}: resp_valid is X")
        elif valid:
            data = signal_int(dut.resp_data)
            tag = signal_int(dut.resp_tag)
            error = signal_int(dut.resp_error)
            if data is None or tag is None or error is None:
                self.tb.scoreboard.fail(f"cycle {cycle}: response fields hold X while resp_valid is high")
                data, tag, error = data or 0, tag or 0, error or 0
            sample = (data, tag, error)
            if self.first_valid_cycle is None:
                self.first_valid_cycle = cycle
            if self.held is not None and self.held != sample:
                self.tb.scoreboard.fail(f"cycle {cycle}: response changed while stalled")
            if ready:
                self.tb.scoreboard.observed(Response.from_port(data, error, tag), self.first_valid_cycle, cycle)
                self.tb.progress()
                self.held = None
                self.first_valid_cycle = None
                if self.allowance:
                    self.allowance -= 1
            else:
                self.held = sample
        elif self.held is not None:
            self.tb.scoreboard.fail(f"cycle {cycle}: resp_valid dropped before the transfer")
            self.held = None
            self.first_valid_cycle = None

        if self.allowance is not None:
            ready = int(self.allowance > 0)
        elif self.ready_probability >= 1.0 or self.rng.random() < self.ready_probability:
            ready = 1
        else:
            ready = 0
        # resp_ready is written only when it changes, because every write costs the simulator another evaluation
        if ready != self.ready:
            dut.resp_ready.value = ready
            self.ready = ready


class CptTb:
    def __init__(self, dut, seed_name, latency=160):
        self.dut = dut
        # DV_SEED adds a suffix to every seed name for extra random runs outside the regression
        self.seed_name = seed_name + os.environ.get("DV_SEED", "")
        self.seed = seed_of(self.seed_name)
        self.rng = random.Random(self.seed)
        self.log = dut._log
        self.memory = Memory()
        self.model = CptModel(self.memory)
        self.next_data = DATA_START
        self.last_progress = 0
        self.watchdog_cycles = 4000
        self.requests_accepted = 0
        self.apb_log = []
        self.next_tag = self.rng.randrange(4096)
        self.overrides = {}
        self.last_apb_complete = 0

        # rst_n starts high and falls before the first clock edge, so the asynchronous resets see an edge
        dut.rst_n.value = 1
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        dut.s_apb_paddr.value = 0
        dut.s_apb_pwdata.value = 0
        dut.s_apb_pstrb.value = 0
        dut.s_apb_pprot.value = 0
        Clock(dut.clk, PERIOD_PS, unit="ps").start(start_high=False)
        self.axi = AxiReadMemory(self, self.memory, latency)
        self.apb = ApbHost(Apb4Bus.from_prefix(dut, "s_apb"), dut.clk)
        self.apb.log.setLevel("WARNING")
        self.scoreboard = Scoreboard(self)
        self.driver = RequestDriver(self)
        self.monitor = ResponseMonitor(self)
        self.release_cycle = None
        self.edges = 0
        self.edge_waiters = []
        self.drain_waiters = []
        self.waiter_numbers = itertools.count()
        self.reset_sampled = SampledSignal(dut.rst_n)
        self.ports_high = [(name, SampledSignal(getattr(dut, name))) for name in ("m_axi_rready", "s_apb_pready")]
        cocotb.start_soon(self._edge_loop())

    # time

    def cycle(self):
        """Cycle number of the current rising edge (clk rises at (n + 0.5) periods) or of the next one from a falling edge."""
        return int(get_sim_time("ps")) // PERIOD_PS

    def progress(self):
        self.last_progress = self.cycle()

    def request_accepted(self, cycle):
        self.requests_accepted += 1
        self.last_progress = cycle

    async def cycles(self, count):
        """Wait for ``count`` rising edges, woken by the edge loop after its work at the last one.

        Edges are counted by the loop rather than from the time, because the clock of every test
        after the first in a module starts at the time that test starts.
        """
        if count <= 0:
            return
        event = Event()
        heapq.heappush(self.edge_waiters, (self.edges + count, next(self.waiter_numbers), event))
        await event.wait()

    async def _edge_loop(self):
        """Per-cycle work of the AXI beat monitor, the request driver, the response monitor, the
        watchdog and the port checks, in that order, in one task.

        One task instead of one per component saves a task switch per component and cycle. The
        steps keep the order in which their separate tasks ran, ahead of the test's own task.
        """
        edge = RisingEdge(self.dut.clk)
        axi, driver, monitor = self.axi, self.driver, self.monitor
        while True:
            await edge
            cycle = int(get_sim_time("ps")) // PERIOD_PS
            reset_high = self.reset_sampled.value == 1
            axi.sample_r(cycle)
            driver.step(cycle, reset_high)
            monitor.step(cycle, reset_high)
            self._watchdog(cycle)
            self._port_invariants(cycle, reset_high)
            self.edges += 1
            self._wake_waiters(cycle)

    def _wake_waiters(self, cycle):
        waiters = self.edge_waiters
        while waiters and waiters[0][0] <= self.edges:
            heapq.heappop(waiters)[2].set()
        if self.drain_waiters:
            busy = self.driver.busy or self.scoreboard.outstanding
            for waiter in list(self.drain_waiters):
                if not busy or cycle > waiter[0]:
                    self.drain_waiters.remove(waiter)
                    waiter[1].set()

    def _port_invariants(self, cycle, reset_high):
        """m_axi_rready and s_apb_pready stay high from edge 4 after rst_n rises until the next reset."""
        if not reset_high:
            self.release_cycle = None
            return
        if self.release_cycle is None:
            self.release_cycle = cycle
        if cycle - self.release_cycle >= 3:
            for name, sampled in self.ports_high:
                if sampled.value != 1:
                    self.scoreboard.fail(f"cycle {cycle}: {name} is not high out of reset")

    def _watchdog(self, cycle):
        busy = self.driver.busy or self.scoreboard.outstanding
        if not busy:
            self.last_progress = cycle
        elif cycle - self.last_progress > self.watchdog_cycles:
            message = (f"watchdog: no progress for {self.watchdog_cycles} cycles at cycle {cycle}, "
                       f"{len(self.scoreboard.outstanding)} responses outstanding, {len(self.driver.queue)} requests queued, "
                       f"{len(self.axi.log)} AXI reads issued, {self.axi.beats_sent} beats returned, {len(self.axi.pending)} reads pending")
            self.scoreboard.fail(message)
            self.last_progress = cycle
            raise AssertionError(message)

    # reset

    async def reset(self, cycles=5, configure=True):
        """Assert rst_n for ``cycles`` edges, abandon everything in flight, then release."""
        dut = self.dut
        if get_sim_time("ps") == 0:
            # Verilator models the asynchronous clear as an edge. The synchroniser comes up random, and if
            # its output starts low no unit flop or checker sees a falling reset, so it is set high first.
            dut.u_rst_sync.sync_q.value = (1 << len(dut.u_rst_sync.sync_q)) - 1
            await Timer(100, unit="ps")
        else:
            await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.driver.clear()
        self.driver.idle()
        self.scoreboard.outstanding.clear()
        self.model.reset()
        self.apb.clear()
        await self.cycles(cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.last_progress = self.cycle()
        if configure:
            await self.cycles(4)
            await self.configure()

    async def start(self, configure=True):
        await self.reset(configure=configure)

    async def configure(self):
        await self.apb_write(REG_TEX_BASE, TEXTURE_TABLE >> 8)
        await self.apb_write(REG_SMP_BASE, SAMPLER_TABLE >> 8)

    # registers

    async def apb_write(self, address, data, strobe=0xF, refused=None):
        expected = self.model.apb_write(address, data, strobe)
        if refused is not None:
            assert refused == expected, f"model disagrees with the test on refusal of {address:#x}"
        await self.apb.write(address, data, strb=strobe, error_expected=expected)
        # the host returns at the falling edge before the completing edge; wait until the access has ended
        self.last_apb_complete = self.cycle()
        await self.cycles(2)
        self.apb_log.append(("write", address, data, self.cycle()))

    async def apb_read(self, address, expected=None, refused=False):
        data = await self.apb.read(address, error_expected=refused)
        await self.cycles(2)
        value = int.from_bytes(data, "little")
        if expected is not None:
            assert value == expected, f"APB read {address:#05x}: expected {expected:#010x}, seen {value:#010x}"
        return value

    async def invalidate(self, mask):
        await self.apb_write(REG_INVALIDATE, mask)

    # memory setup

    def alloc(self, size, align=256):
        address = (self.next_data + align - 1) // align * align
        self.next_data = address + size
        return address

    def add_sampler(self, index, sampler=None, **fields):
        sampler = sampler or SamplerDescriptor(**fields)
        self.memory.write(self.model.sampler_address(index), sampler.pack())
        return sampler

    def add_texture(self, index, width, height, generator, fmt=0, levels=None, kind=0, layers=1, write=True, base=None,
                    layer_stride=None, written_layers=None):
        """Place a texture and its descriptor. ``generator(level, layer, w, h)`` returns element codes [h, w].

        ``base`` places level 0 at a given address (wrapping at 2**40), ``layer_stride`` (256-byte units)
        overrides the packed stride and ``written_layers`` limits which layers get texels.
        """
        if levels is None:
            levels = max(width, height).bit_length()
        texture = TextureDescriptor(width=width, height=height, fmt=fmt, kind=kind, levels=levels, layers=layers)
        offset = 0
        for level in range(levels):
            texture.level_offsets[level] = offset
            offset += (texture.level_bytes(level) + 255) // 256
        texture.level_offsets[0] = 0
        texture.layer_stride = offset if layer_stride is None else layer_stride
        start = self.alloc(offset * 256 * layers) if base is None else base
        texture.base = start >> 8
        if write:
            for layer in (range(layers) if written_layers is None else written_layers):
                for level in range(levels):
                    level_width, level_height = texture.level_size(level)
                    codes = generator(level, layer, level_width, level_height)
                    self.memory.write(texture.level_start(level, layer), tiled_bytes(codes, element_size(fmt)))
        self.memory.write(self.model.texture_address(index), texture.pack())
        return texture

    # traffic

    def send(self, request, tag=None, expect=None):
        """Queue a request. ``expect`` "error" forces an error response, "either" also accepts one."""
        if expect is not None:
            self.overrides[id(request)] = expect
        if tag is None:
            tag = self.next_tag
            self.next_tag = (self.next_tag + 1) % 4096
        request.tag = tag
        self.driver.send(request)
        return request

    async def drain(self, limit=200000):
        """Wait until every request has been sent and answered, woken by the edge loop."""
        start = self.cycle()
        while self.driver.busy or self.scoreboard.outstanding:
            event = Event()
            self.drain_waiters.append((start + limit, event))
            await event.wait()
            if self.cycle() - start > limit:
                raise AssertionError(f"drain did not finish in {limit} cycles")

    async def finish(self):
        await self.drain()
        await self.cycles(4)
        latencies = self.axi.first_beat_latencies
        self.log.info("%d requests, %d AXI reads, first-beat latency %s", self.requests_accepted, len(self.axi.log),
                      f"{min(latencies)} to {max(latencies)} cycles" if latencies else "not measured")
        self.check()

    def check(self):
        problems = list(self.scoreboard.failures) + list(self.axi.violations)
        if problems:
            with open(results_dir() / "failures.txt", "a") as handle:
                handle.write(f"== {self.seed_name}\n" + "\n".join(problems) + "\n")
        assert not self.axi.violations, f"{len(self.axi.violations)} AXI violations, first: {self.axi.violations[0]}"
        assert not self.scoreboard.failures, f"{len(self.scoreboard.failures)} scoreboard failures, first: {self.scoreboard.failures[0]}"


def model_trace(tb, request):
    """Model trace of a request without touching the scoreboard's model state."""
    twin = tb.model.clone()
    twin.sample(request)
    return twin.last_trace


def tiled_bytes(codes, esize):
    """Element codes [h, w] laid out in 4x4 tiles, row by row."""
    codes = np.asarray(codes)
    height, width = codes.shape
    tile_rows, tile_columns = (height + 3) // 4, (width + 3) // 4
    dtype = np.dtype("<u4") if esize == 4 else np.dtype("<u8")
    padded = np.zeros((tile_rows * 4, tile_columns * 4), dtype=dtype)
    padded[:height, :width] = codes
    tiles = padded.reshape(tile_rows, 4, tile_columns, 4).transpose(0, 2, 1, 3)
    return tiles.tobytes()
