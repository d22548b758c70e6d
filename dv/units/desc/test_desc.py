import random
from collections import defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from units.include_params import P, field
from units.reset_start import start_in_reset

TEX = 0
SMP = 1
KINDS = ("texture", "sampler")
RQ_DEPTH = P["CPT_RQ_DEPTH"]
SLOTS = P["CPT_DESC_SLOTS"]
SLOT_COUNT = P["CPT_SLOTS"]
TEX_BASE = 0x12345
SMP_BASE = 0x0ABCD
BEAT_BITS = 256
QR_W = P["QR_W"]
INDEX_MASK = 0xFF


def tex_tag(index, version):
    return 0x51000000 | (version << 8) | index


def smp_tag(index, version):
    return 0x3C000000 | (version << 8) | index


def texture_image(index, version):
    """A valid 16x16 RGBA8 2D descriptor whose stride and level 14 offset carry the tag."""
    tag = tex_tag(index, version)
    image = 15 << P["CPT_TD_WM1_LSB"]
    image |= 15 << P["CPT_TD_HM1_LSB"]
    image |= 1 << P["CPT_TD_VALID_BIT"]
    image |= 1 << P["CPT_TD_LEVELS_LSB"]
    image |= tag << P["CPT_TD_STRIDE_LSB"]
    image |= (tag & 0xFFFFFF) << (P["CPT_TD_LOFF_LSB"] + 13 * P["CPT_TD_LOFF_W"])
    return image


def sampler_image(index, version):
    """A valid point sampler whose border red and alpha words carry the tag."""
    tag = smp_tag(index, version)
    image = 1 << P["CPT_SD_VALID_BIT"]
    image |= tag << P["CPT_SD_BORDER_LSB"]
    image |= tag << (P["CPT_SD_BORDER_LSB"] + 96)
    return image


class DescBench:
    """Drives cpt_desc as cpt_req, cpt_aniso and cpt_axi would, with a memory that answers
    descriptor reads after a latency, and checks every quad that leaves against the rules of
    the descriptor caches in the specification."""

    def __init__(self, dut, name, seed, latency=40, jitter=0, ready=1.0, interleave=True, qq_delay=2):
        self.dut = dut
        self.name = name
        self.rng = random.Random(seed)
        self.latency = latency
        self.jitter = jitter
        self.ready = ready
        self.interleave = interleave
        self.qq_delay = qq_delay
        self.edge = 0
        self.versions = [defaultdict(int), defaultdict(int)]
        self.version_edges = [defaultdict(list), defaultdict(list)]
        self.fail_next = set()
        self.stimulus = deque()
        self.push_probability = 1.0
        self.invalidates = {}
        self.errors = []
        self.reset_state()

    def reset_state(self):
        self.credits = RQ_DEPTH
        self.qq_returns = deque()
        self.reads = []
        self.active = []
        self.quads = deque()
        self.sent = 0
        self.read_log = []
        self.failed = []
        self.results = []
        self.error_pulses = [0, 0]
        self.dr_ready = 0

    async def start(self):
        dut = self.dut
        await start_in_reset(dut.rst_n)
        cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
        dut.dd_kind.value = 0
        dut.dd_slot.value = 0
        dut.rq_data.value = 0
        dut.dd_data.value = 0
        dut.reg_tex_base.value = TEX_BASE
        dut.reg_smp_base.value = SMP_BASE
        await self.reset(4)
        cocotb.start_soon(self.run())

    async def reset(self, cycles):
        dut = self.dut
        dut.rst_n.value = 0
        for signal in (dut.rq_valid, dut.qq_credit, dut.dr_ready, dut.dd_valid, dut.dd_last, dut.dd_err,
                       dut.inv_tex, dut.inv_smp):
            signal.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.reset_state()
        self.dut.rst_n.value = 1

    def send(self, tex, smp):
        self.stimulus.append((tex & INDEX_MASK, smp & INDEX_MASK))

    def invalidate_at(self, edge, kinds, changes=()):
        """Raises the invalidate pulse for the given edge, with the table rewritten just before it."""
        self.invalidates[edge] = (kinds, changes)

    # memory

    def image(self, kind, index):
        version = self.versions[kind][index]
        return version, texture_image(index, version) if kind == TEX else sampler_image(index, version)

    def issue_read(self, kind, slot, address):
        table = TEX_BASE << 8 if kind == TEX else SMP_BASE << 8
        size = 64 if kind == TEX else 32
        index = (address - table) // size
        if (address - table) % size or not 0 <= index < 256:
            self.errors.append(f"edge {self.edge}: {KINDS[kind]} read at {address:#x} is outside the table")
            index &= INDEX_MASK
        if any(read["kind"] == kind and read["slot"] == slot for read in self.active):
            self.errors.append(f"edge {self.edge}: {KINDS[kind]} slot {slot} read again while in flight")
        version, image = self.image(kind, index)
        beats = 2 if kind == TEX else 1
        failing = (kind, index) in self.fail_next
        bad_beat = self.rng.randrange(beats) if failing else None
        self.fail_next.discard((kind, index))
        read = {
            "kind": kind, "slot": slot, "index": index, "version": version, "issue": self.edge,
            "beats": [(image >> (BEAT_BITS * beat)) & ((1 << BEAT_BITS) - 1) for beat in range(beats)],
            "bad": bad_beat, "next": 0,
            "due": self.edge + self.latency + (self.rng.randrange(self.jitter + 1) if self.jitter else 0),
        }
        self.active.append(read)
        self.read_log.append((self.edge, kind, index, slot))

    def next_beat(self):
        due = [read for read in self.active if read["due"] <= self.edge]
        if not due:
            return None
        read = self.rng.choice(due) if self.interleave else due[0]
        beat = read["next"]
        read["next"] += 1
        last = read["next"] == len(read["beats"])
        if last:
            self.active.remove(read)
            if read["bad"] is not None:
                self.failed.append({"kind": read["kind"], "index": read["index"], "last": self.edge})
        return read, beat, last

    # cycle loop

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                continue
            self.edge += 1
            self.sample()
            self.drive()

    def sample(self):
        dut = self.dut
        if int(dut.qd_valid.value):
            self.check_quad(int(dut.qd_data.value))
            self.qq_returns.append(self.edge + self.qq_delay)
        if int(dut.rq_credit.value):
            self.credits += 1
        self.error_pulses[TEX] += int(dut.err_tex_read.value)
        self.error_pulses[SMP] += int(dut.err_smp_read.value)

    def drive(self):
        dut = self.dut
        # inputs set here are taken at the next rising edge
        target = self.edge + 1
        kinds, changes = self.invalidates.pop(target, ((), ()))
        for kind, index in changes:
            self.versions[kind][index] += 1
            self.version_edges[kind][index].append(target)
        dut.inv_tex.value = int(TEX in kinds)
        dut.inv_smp.value = int(SMP in kinds)

        # dr_valid is registered, so the handshake at the next edge is known now
        self.dr_ready = int(self.rng.random() < self.ready)
        dut.dr_ready.value = self.dr_ready
        if int(dut.dr_valid.value) and self.dr_ready:
            self.issue_read(int(dut.dr_kind.value), int(dut.dr_slot.value), int(dut.dr_addr.value))

        beat = self.next_beat()
        if beat:
            read, number, last = beat
            dut.dd_valid.value = 1
            dut.dd_kind.value = read["kind"]
            dut.dd_slot.value = read["slot"]
            dut.dd_data.value = read["beats"][number]
            dut.dd_last.value = int(last)
            dut.dd_err.value = int(read["bad"] == number)
        else:
            dut.dd_valid.value = 0
            dut.dd_last.value = 0
            dut.dd_err.value = 0

        returning = bool(self.qq_returns) and self.qq_returns[0] <= self.edge
        if returning:
            self.qq_returns.popleft()
        dut.qq_credit.value = int(returning)

        if self.stimulus and self.credits and self.rng.random() < self.push_probability:
            tex, smp = self.stimulus.popleft()
            slot = self.sent % SLOT_COUNT
            record = self.rng.getrandbits(QR_W)
            record &= ~((1 << 24) - 1)
            record |= slot | (tex << P["QR_TEXIDX_LSB"]) | (smp << P["QR_SMPIDX_LSB"])
            self.quads.append({"seq": self.sent, "tex": tex, "smp": smp, "record": record, "push": target})
            self.sent += 1
            self.credits -= 1
            dut.rq_valid.value = 1
            dut.rq_data.value = record
        else:
            dut.rq_valid.value = 0

    # checks

    def versions_allowed(self, kind, index, push):
        """Versions a quad pushed at edge ``push`` may use: the one in force at its push, or a
        later one, since quads in flight at an invalidate may see either."""
        edges = self.version_edges[kind][index]
        oldest = sum(1 for edge in edges if edge < push)
        return range(oldest, self.versions[kind][index] + 1)

    def check_quad(self, data):
        if not self.quads:
            self.errors.append(f"edge {self.edge}: a quad left that was never pushed")
            return
        quad = self.quads.popleft()
        record = field(data, P["QD_REQ_LSB"], QR_W)
        error = field(data, P["QD_ERR_BIT"], 1)
        tctx = field(data, P["QD_TCTX_LSB"], P["TC_W"])
        sctx = field(data, P["QD_SCTX_LSB"], P["SC_W"])
        where = f"edge {self.edge}: quad {quad['seq']} (texture {quad['tex']}, sampler {quad['smp']})"
        if record != quad["record"]:
            self.errors.append(f"{where}: request record changed or out of order")
        result = {"quad": quad, "error": error, "edge": self.edge, "tex": None, "smp": None}
        if error:
            if tctx or sctx:
                self.errors.append(f"{where}: error quad with non-zero contexts")
        else:
            stride = field(tctx, P["TC_STRIDE_LSB"], 32)
            offset = field(tctx, P["TC_LOFF_LSB"] + 13 * P["TC_LOFF_W"], 24)
            red = field(sctx, P["SC_BORDER_LSB"], 32)
            alpha = field(sctx, P["SC_BORDER_LSB"] + 96, 32)
            for kind, tag, index, check, name in ((TEX, stride, quad["tex"], offset == stride & 0xFFFFFF, "texture"),
                                                  (SMP, red, quad["smp"], alpha == red, "sampler")):
                version = (tag >> 8) & 0xFFFF
                allowed = self.versions_allowed(kind, index, quad["push"])
                expected = tex_tag if kind == TEX else smp_tag
                if not check or tag != expected(index, version) or version not in allowed:
                    self.errors.append(f"{where}: {name} descriptor tag {tag:#x}, expected index {index} "
                                       f"version in {list(allowed)}")
                result["tex" if kind == TEX else "smp"] = version
        self.results.append(result)

    def check_error_quads(self):
        """An error quad uses an index whose read failed, and was pushed early enough to be merged."""
        for result in self.results:
            if not result["error"]:
                continue
            quad = result["quad"]
            reasons = [f for f in self.failed
                       if (f["kind"] == TEX and f["index"] == quad["tex"]) or (f["kind"] == SMP and f["index"] == quad["smp"])]
            if not any(quad["push"] < f["last"] + 2 for f in reasons):
                self.errors.append(f"quad {quad['seq']} (texture {quad['tex']}, sampler {quad['smp']}, pushed at edge "
                                   f"{quad['push']}) has an error and no failed read it could be merged onto")

    def check_error_runs(self):
        """Quads merged onto a failed read directly follow the quad that issued it, so the error quads of one
        index form at most one run per failed read of that index."""
        for kind, key in ((TEX, "tex"), (SMP, "smp")):
            failures = defaultdict(int)
            for failure in self.failed:
                if failure["kind"] == kind:
                    failures[failure["index"]] += 1
            runs = defaultdict(int)
            previous = {}
            for result in self.results:
                index = result["quad"][key]
                if result["error"] and not previous.get(index, False):
                    runs[index] += 1
                previous[index] = bool(result["error"])
            for index, count in runs.items():
                other = SMP if kind == TEX else TEX
                if count > failures[index] and not any(f["kind"] == other for f in self.failed):
                    self.errors.append(f"{KINDS[kind]} {index}: {count} runs of error quads for {failures[index]} failed reads")

    def check_monotonic(self):
        for kind, key in ((TEX, "tex"), (SMP, "smp")):
            seen = {}
            for result in self.results:
                version = result[key]
                if version is None:
                    continue
                index = result["quad"][key]
                if version < seen.get(index, 0):
                    self.errors.append(f"quad {result['quad']['seq']}: {KINDS[kind]} {index} version {version} after "
                                       f"version {seen[index]}")
                seen[index] = max(seen.get(index, 0), version)

    async def drain(self, limit=20000):
        start = self.edge
        while self.stimulus or self.quads or self.active:
            await RisingEdge(self.dut.clk)
            if self.edge - start > limit:
                raise AssertionError(f"{self.name}: {len(self.quads)} quads still in flight after {limit} cycles")
        for _ in range(4):
            await RisingEdge(self.dut.clk)

    def reads_of(self, kind, since=0):
        return [entry for entry in self.read_log[since:] if entry[1] == kind]

    def finish(self):
        self.check_error_quads()
        self.check_error_runs()
        self.check_monotonic()
        if self.errors:
            for line in self.errors[:20]:
                self.dut._log.error(line)
            raise AssertionError(f"{self.name}: {len(self.errors)} errors, first: {self.errors[0]}")


@cocotb.test()
async def test_alternating_indices(dut):
    """Textures 5, 69, 133 and 197 alternate after warm-up: each is read once and quads leave one per cycle."""
    bench = DescBench(dut, "alternating", seed=11, latency=60)
    await bench.start()
    for index in (5, 69, 133, 197):
        bench.send(index, index)
    await bench.drain()
    for number in range(400):
        index = (5, 69, 133, 197)[number % 4]
        bench.send(index, (1, 65)[number % 2])
    start = bench.edge
    first = len(bench.results)
    await bench.drain()
    out = [result["edge"] for result in bench.results[first:]]
    rate = (len(out) - 1) / (out[-1] - out[0])
    dut._log.info("alternating: %d texture and %d sampler reads, %.3f quads per cycle, first quad out after %d cycles",
                  len(bench.reads_of(TEX)), len(bench.reads_of(SMP)), rate, out[0] - start)
    assert len(bench.reads_of(TEX)) == 4, f"{len(bench.reads_of(TEX))} texture reads for 4 indices"
    assert len(bench.reads_of(SMP)) == 6, f"{len(bench.reads_of(SMP))} sampler reads for 6 indices"
    assert rate >= 0.99, f"{rate:.3f} quads per cycle on hits"
    bench.finish()


@cocotb.test()
async def test_new_descriptors_fetched_ahead(dut):
    """64 new texture indices in a row are read about 16 at a time, not one memory latency each."""
    latency = 100
    bench = DescBench(dut, "fetched_ahead", seed=12, latency=latency)
    await bench.start()
    bench.send(0, 0)
    await bench.drain()
    start = bench.edge
    for index in range(64):
        bench.send(index + 100, 0)
    await bench.drain()
    cycles = bench.results[-1]["edge"] - start
    dut._log.info("fetched ahead: 64 texture misses in %d cycles (%.1f memory latencies), %d reads",
                  cycles, cycles / latency, len(bench.reads_of(TEX)))
    assert len(bench.reads_of(TEX)) == 65
    issued_early = sum(1 for entry in bench.reads_of(TEX) if start <= entry[0] < start + latency)
    assert issued_early >= SLOTS, f"only {issued_early} texture reads issued within the first memory latency"
    assert cycles < 6 * latency, f"{cycles} cycles for 64 misses"
    bench.finish()


@cocotb.test()
async def test_merged_reads(dut):
    """Quads that use an index while its read is in flight issue no read of their own."""
    bench = DescBench(dut, "merged", seed=13, latency=80)
    await bench.start()
    for number in range(120):
        bench.send((3, 7, 3, 3, 9, 7)[number % 6], (0, 1, 0)[number % 3])
    await bench.drain()
    assert len(bench.reads_of(TEX)) == 3 and len(bench.reads_of(SMP)) == 2, \
        f"{len(bench.reads_of(TEX))} texture and {len(bench.reads_of(SMP))} sampler reads for 3 and 2 indices"
    bench.finish()


@cocotb.test()
async def test_random_traffic(dut):
    """Random indices over more than 64 of each kind, random AR stalls, latency jitter and interleaved beats."""
    bench = DescBench(dut, "random", seed=14, latency=30, jitter=40, ready=0.6)
    await bench.start()
    bench.push_probability = 0.8
    for _ in range(3000):
        tex = bench.rng.choice([bench.rng.randrange(8), bench.rng.randrange(90), bench.rng.randrange(256)])
        smp = bench.rng.choice([bench.rng.randrange(4), bench.rng.randrange(70)])
        bench.send(tex, smp)
    await bench.drain(limit=200000)
    distinct = [len({entry[2] for entry in bench.read_log if entry[1] == kind}) for kind in (TEX, SMP)]
    dut._log.info("random: %d quads, %d texture and %d sampler reads (%d and %d distinct indices)",
                  len(bench.results), len(bench.reads_of(TEX)), len(bench.reads_of(SMP)), *distinct)
    assert len(bench.results) == 3000
    assert not any(result["error"] for result in bench.results)
    bench.finish()


@cocotb.test()
async def test_first_use_count(dut):
    """At most 64 distinct indices of a kind: each is read exactly once, however they repeat."""
    bench = DescBench(dut, "first_use", seed=15, latency=50, jitter=20, ready=0.7)
    await bench.start()
    pool_tex = bench.rng.sample(range(256), 64)
    pool_smp = bench.rng.sample(range(256), 64)
    for _ in range(2000):
        bench.send(bench.rng.choice(pool_tex), bench.rng.choice(pool_smp))
    await bench.drain(limit=200000)
    used = [len({result["quad"][key] for result in bench.results}) for key in ("tex", "smp")]
    assert len(bench.reads_of(TEX)) == used[0], f"{len(bench.reads_of(TEX))} texture reads for {used[0]} indices"
    assert len(bench.reads_of(SMP)) == used[1], f"{len(bench.reads_of(SMP))} sampler reads for {used[1]} indices"
    bench.finish()


@cocotb.test()
async def test_failed_reads(dut):
    """Texture reads fail on one beat: the owner and merged quads get errors, later quads read again."""
    bench = DescBench(dut, "failed", seed=16, latency=60, jitter=10)
    await bench.start()
    bench.send(0, 0)
    await bench.drain()
    for round_index in range(12):
        failing = [bench.rng.randrange(1, 256) for _ in range(3)]
        for index in failing:
            bench.fail_next.add((TEX, index))
        bench.push_probability = bench.rng.choice([1.0, 0.3, 0.05])
        for _ in range(60):
            bench.send(bench.rng.choice(failing + [0, bench.rng.randrange(256)]), 0)
        await bench.drain()
    failed = len(bench.failed)
    errors = sum(result["error"] for result in bench.results)
    dut._log.info("failed reads: %d failed, %d error quads, %d error pulses", failed, errors, bench.error_pulses[TEX])
    assert bench.error_pulses[TEX] == failed, f"{bench.error_pulses[TEX]} texture read error pulses for {failed} failed reads"
    assert errors >= failed
    bench.finish()


@cocotb.test()
async def test_invalidate_in_flight(dut):
    """Descriptors are rewritten and invalidated while quads and reads are in flight."""
    bench = DescBench(dut, "invalidate", seed=17, latency=40, jitter=30, ready=0.8)
    await bench.start()
    bench.push_probability = 0.7
    for _ in range(2500):
        bench.send(bench.rng.randrange(20), bench.rng.randrange(12))
    edge = 50
    while edge < 4000:
        kinds = bench.rng.choice([(TEX,), (SMP,), (TEX, SMP)])
        changes = [(kind, bench.rng.randrange(20 if kind == TEX else 12)) for kind in kinds for _ in range(3)]
        bench.invalidate_at(edge, kinds, changes)
        edge += bench.rng.randrange(5, 200)
    await bench.drain(limit=200000)
    bench.finish()


@cocotb.test()
async def test_reset_with_reads_in_flight(dut):
    """A reset with descriptor reads in flight: the next quads read their descriptors again."""
    bench = DescBench(dut, "reset", seed=18, latency=70)
    await bench.start()
    for index in range(40):
        bench.send(index, index)
    for _ in range(90):
        await RisingEdge(dut.clk)
    assert bench.active, "no read in flight at the reset"
    await bench.reset(3)
    bench.stimulus.clear()
    for index in range(40):
        bench.send(index, index)
    await bench.drain()
    assert len(bench.reads_of(TEX)) == 40 and len(bench.reads_of(SMP)) == 40
    assert len(bench.results) == 40
    bench.finish()
