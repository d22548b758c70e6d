from dataclasses import dataclass

import cocotb
from cocotb.triggers import RisingEdge

from cases import textures
from model.descriptors import FILTER_BILINEAR, SAMPLER_BYTES, TEXTURE_BYTES

FILL_IDS = range(0, 96)
TEXTURE_READ_IDS = range(96, 112)
SAMPLER_READ_IDS = range(112, 128)
READ_SLOTS = 16


@dataclass
class DescriptorRead:
    cycle: int
    arid: int
    kind: str
    index: int
    beats: int
    address: int


def descriptor_reads(tb, since=0):
    """Descriptor reads in the AR log from entry ``since`` on, told apart by address, so that a read on a wrong ID still counts."""
    reads = []
    texture_table = tb.model.tex_base * 256
    sampler_table = tb.model.smp_base * 256
    for cycle, arid, address, beats in tb.axi.log[since:]:
        if texture_table <= address < texture_table + 256 * TEXTURE_BYTES:
            reads.append(DescriptorRead(cycle, arid, "texture", (address - texture_table) // TEXTURE_BYTES, beats, address))
        elif sampler_table <= address < sampler_table + 256 * SAMPLER_BYTES:
            reads.append(DescriptorRead(cycle, arid, "sampler", (address - sampler_table) // SAMPLER_BYTES, beats, address))
    return reads


def reads_of(tb, kind, index, since=0):
    return [read for read in descriptor_reads(tb, since) if read.kind == kind and read.index == index]


def id_table_violations(tb, since=0):
    """Descriptor reads whose ID, length or alignment differ from the ID table of the specification."""
    problems = []
    for read in descriptor_reads(tb, since):
        ids, beats, size = ((TEXTURE_READ_IDS, 2, TEXTURE_BYTES) if read.kind == "texture" else (SAMPLER_READ_IDS, 1, SAMPLER_BYTES))
        if read.arid not in ids or read.beats != beats or read.address % size:
            problems.append(f"cycle {read.cycle}: {read.kind} descriptor {read.index} read on ID {read.arid} with "
                            f"{read.beats} beats, expected an ID in {ids.start} to {ids.stop - 1} and {beats} beats")
    return problems


def assert_id_table(tb, since=0):
    problems = id_table_violations(tb, since)
    for line in problems[:5]:
        tb.log.error(line)
    assert not problems, f"{len(problems)} descriptor reads off the ID table, first: {problems[0]}"


class InFlight:
    """Samples the reads in flight on the AXI port every cycle (from AR transfer to the last R beat)."""

    def __init__(self, tb):
        self.tb = tb
        self.most = 0
        self.most_ids = set()
        self.most_texture = 0
        self.most_sampler = 0
        self.full_cycles = []
        self.samples = []
        self.running = True
        cocotb.start_soon(self._run())

    def _kinds(self, ids):
        fills = sum(1 for arid in ids if arid in FILL_IDS)
        texture = sum(1 for arid in ids if arid in TEXTURE_READ_IDS)
        sampler = sum(1 for arid in ids if arid in SAMPLER_READ_IDS)
        return fills, texture, sampler

    async def _run(self):
        while self.running:
            await RisingEdge(self.tb.dut.clk)
            ids = set(self.tb.axi.in_flight)
            fills, texture, sampler = self._kinds(ids)
            self.samples.append((self.tb.cycle(), fills, texture, sampler))
            self.most_texture = max(self.most_texture, texture)
            self.most_sampler = max(self.most_sampler, sampler)
            if len(ids) > self.most:
                self.most = len(ids)
                self.most_ids = ids
            if fills == 96 and texture == READ_SLOTS and sampler == READ_SLOTS:
                self.full_cycles.append(self.tb.cycle())

    def stop(self):
        self.running = False


def shared_textures(tb, indices, width=16, height=16, levels=5, seed="descriptor_shared"):
    """Texture descriptors at ``indices`` that all name one texel image, so texels warmed through one hit for all."""
    first = tb.add_texture(indices[0], width, height, textures.brick(seed=seed), levels=levels)
    for index in indices[1:]:
        tb.add_texture(index, width, height, None, levels=levels, base=first.base * 256, write=False)
    return first


def shared_samplers(tb, indices, **fields):
    fields.setdefault("filter", FILTER_BILINEAR)
    for index in indices:
        tb.add_sampler(index, **fields)


async def wait_for_reads(tb, predicate, limit=2000):
    """Wait until ``predicate()`` holds, checking every cycle."""
    for _ in range(limit):
        if predicate():
            return
        await RisingEdge(tb.dut.clk)
    raise AssertionError(f"condition not met within {limit} cycles")


def pending_burst(tb, address):
    for burst in tb.axi.pending:
        if burst.address == address:
            return burst
    return None


def error_prefix(flags):
    """True when the True values of ``flags`` come first."""
    return flags == sorted(flags, reverse=True)
