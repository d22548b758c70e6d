import math
from collections import Counter

import cocotb

from cases import textures
from cpt_tb import CptTb, model_trace
from model import INVALIDATE_TEXELS, REG_PARAM, Request
from model.cache import Residency
from model.descriptors import FILTER_ANISOTROPIC
from model.memory import LINE_BYTES
from model.texel import WRAP_REPEAT

# round-to-nearest counts with lengthFactor, blurFactor and aliasFactor of one
PARAM_NEAREST_UNIT = 0x10040100
SIZE = 64


def lane_request(lanes, **fields):
    """Request with explicit derivatives. ``lanes`` holds (x, y, (dudx, dvdx), (dudy, dvdy)) in texels."""
    return Request.from_floats(
        [x / SIZE for x, _, _, _ in lanes], [y / SIZE for _, y, _, _ in lanes],
        dudx=[dx[0] / SIZE for _, _, dx, _ in lanes], dvdx=[dx[1] / SIZE for _, _, dx, _ in lanes],
        dudy=[dy[0] / SIZE for _, _, _, dy in lanes], dvdy=[dy[1] / SIZE for _, _, _, dy in lanes],
        **fields)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_finished_lanes_fetch_nothing(dut):
    """Lanes that finish early beside a 16-probe lane, each quad on a cold cache. A finished lane contributes
    nothing to the later probe cycles, and a texel that is not read causes no memory access, so the lines fetched
    are exactly those of the placement model, and every response matches the model."""
    tb = CptTb(dut, "finished_lanes_fetch_nothing", latency=40)
    await tb.start()
    tb.add_texture(0, SIZE, SIZE, textures.noise("finished_lanes_fetch_nothing"), levels=1)
    await tb.apb_write(REG_PARAM + 8, PARAM_NEAREST_UNIT)
    tb.add_sampler(0, filter=FILTER_ANISOTROPIC, max_probes=16, parameter_set=2, wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT)
    patterns = [(2, 16, 2, 16), (16, 3, 5, 2), (4, 2, 16, 7), (3, 16, 16, 2)]
    mismatches = []
    for counts in patterns:
        for _ in range(3):
            lanes = []
            for count in counts:
                angle = tb.rng.uniform(0, 2 * math.pi)
                major = (count + 1) / 2 * 1.004
                lanes.append((tb.rng.uniform(0, SIZE), tb.rng.uniform(0, SIZE),
                              (major * math.cos(angle), major * math.sin(angle)), (-math.sin(angle), math.cos(angle))))
            request = lane_request(lanes, smp=0)
            await tb.invalidate(INVALIDATE_TEXELS)
            residency = Residency()
            residency.access(model_trace(tb, request))
            fills_before = len(tb.axi.fills())
            tb.send(request)
            await tb.drain()
            seen = Counter(entry[2] // LINE_BYTES for entry in tb.axi.fills()[fills_before:])
            expected = Counter(copy.line for copy in residency.fill_log)
            if seen != expected:
                extra = sorted(hex(line) for line in (seen - expected))
                missing = sorted(hex(line) for line in (expected - seen))
                mismatches.append(f"counts {counts}: extra lines {extra}, missing lines {missing}")
    assert not mismatches, f"{len(mismatches)} quads fetched other lines than the placement model, first: {mismatches[0]}"
    await tb.finish()
