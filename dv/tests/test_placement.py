import copy
from collections import Counter

import cocotb

from cases import textures
from cpt_tb import CptTb, model_trace
from model import ERROR_FILL, INVALIDATE_TEXELS, REG_ERROR
from model.cache import Residency, burst_runs, footprints
from model.descriptors import FILTER_BILINEAR, FILTER_TRILINEAR
from model.formats import FORMAT_RGBA16F, FORMAT_RGBA8_UNORM
from model.memory import LINE_BYTES, RESP_DECERR, RESP_SLVERR
from model.texel import WRAP_MIRROR, WRAP_REPEAT
from quads import quad

SEAM_SIZES = (3, 5, 9, 12, 13)


def at_texel(x, y, width, height, step=0.25, **fields):
    """Quad whose top-left lane sits at texel position (x, y), lanes ``step`` texels apart."""
    return quad(x / width, y / height, (step / width, 0.0), (0.0, step / height), **fields)


def line_of(tb, texture, x, y):
    return texture.texel_address(0, 0, x, y) // LINE_BYTES


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_fill_error_on_one_copy(dut):
    """An interior warm-up leaves every line of a 9x8 texture in its natural tag bank. The seam's refetch of
    line (2, 0) into tag bank 2 fails, so only quads that read that copy see the error. Then the natural copy
    of line (0, 0) fails while its seam copies are held."""
    tb = CptTb(dut, "fill_error_on_one_copy", latency=160)
    await tb.start()
    width, height = 9, 8
    texture = tb.add_texture(0, width, height, textures.noise("fill_error_on_one_copy"), levels=1)
    tb.add_sampler(0, filter=FILTER_BILINEAR, wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT)
    await tb.invalidate(INVALIDATE_TEXELS)
    residency = Residency()

    # interior warm-up, every line once in its natural tag bank
    fills_before = len(tb.axi.fills())
    for y in (1.6, 5.6):
        for x in (1.6, 5.6, 7.6):
            request = tb.send(at_texel(x, y, width, height))
            residency.access(model_trace(tb, request))
    await tb.drain()
    assert len(residency.copies) == 6
    warm_fills = [entry[2] // LINE_BYTES for entry in tb.axi.fills()[fills_before:]]
    assert Counter(warm_fills) == Counter(entry.line for entry in residency.fill_log), f"warm-up fetched {warm_fills}"

    # the next fill of line (2, 0) fails; its natural copy in tag bank 0 is already resident
    failing = line_of(tb, texture, 8, 0)
    tb.axi.inject(failing * LINE_BYTES, beat=1)
    residency.fail_next_fill(failing)
    cases = [
        ("u seam in line row 0", (8.7, 1.6), True),
        ("v seam inside", (4.6, 7.7), False),
        ("u seam in line row 1", (8.7, 5.6), False),
        ("u seam in line row 0 again", (8.6, 2.6), True),
        ("corner of both seams", (8.7, 7.7), True),
        ("u seam across line rows", (8.7, 3.6), False),
        ("interior beside the seam", (7.6, 1.6), False),
    ]
    # the seven quads look up long before the failed fill returns, so every quad holding the copy shares its error
    logged = len(residency.fill_log)
    fills_before = len(tb.axi.fills())
    for name, (x, y), expected_error in cases:
        request = at_texel(x, y, width, height)
        predicted = residency.access(model_trace(tb, request)).error
        assert predicted == expected_error, f"{name}: the placement model predicts error={predicted}"
        tb.send(request, expect="error" if predicted else None)
    await tb.drain()
    seen = [entry[2] // LINE_BYTES for entry in tb.axi.fills()[fills_before:]]
    expected = [entry.line for entry in residency.fill_log[logged:]]
    assert Counter(seen) == Counter(expected), f"seam quads fetched lines {seen}, placement model {expected}"
    error_bits = await tb.apb_read(REG_ERROR)
    assert error_bits & ERROR_FILL, "ERROR does not show the texel fill error"
    await tb.apb_write(REG_ERROR, ERROR_FILL)

    # the failed copy is refetched once and every quad returns data
    residency.settle()
    logged = len(residency.fill_log)
    fills_before = len(tb.axi.fills())
    for name, (x, y), _ in cases:
        request = at_texel(x, y, width, height)
        assert not residency.access(model_trace(tb, request)).error
        tb.send(request)
    await tb.drain()
    seen = [entry[2] // LINE_BYTES for entry in tb.axi.fills()[fills_before:]]
    expected = [entry.line for entry in residency.fill_log[logged:]]
    assert expected == [failing]
    assert Counter(seen) == Counter(expected), f"after the failed fill the block fetched {seen}, expected {expected}"

    # the other way round: seam copies of line (0, 0) first, then its natural copy fails
    await tb.invalidate(INVALIDATE_TEXELS)
    residency = Residency()
    seam = at_texel(8.7, 1.6, width, height)
    residency.access(model_trace(tb, seam))
    tb.send(seam)
    await tb.drain()
    failing = line_of(tb, texture, 0, 0)
    tb.axi.inject(failing * LINE_BYTES, beat=0, response=RESP_DECERR)
    residency.fail_next_fill(failing)
    for name, (x, y), expected_error in (("interior on line (0, 0)", (1.6, 1.6), True), ("u seam in line row 0", (8.6, 2.6), False),
                                         ("interior on line (0, 0) again", (2.6, 0.6), True)):
        request = at_texel(x, y, width, height)
        predicted = residency.access(model_trace(tb, request)).error
        assert predicted == expected_error, f"{name}: the placement model predicts error={predicted}"
        tb.send(request, expect="error" if predicted else None)
    await tb.drain()
    await tb.finish()


def full_footprints(trace):
    """True when every bilinear footprint of the quad reads four texels, so placement does not depend on zero weights."""
    return all(len(f.copies) == 4 for f in footprints(trace))


@cocotb.test(timeout_time=50, timeout_unit="ms")
async def test_fills_per_placement(dut):
    """Interior warm-up then seam quads on every size pair, format, filter and wrap: the block fetches exactly the
    copies that the placement model names, each once, with quads back to back."""
    tb = CptTb(dut, "fills_per_placement", latency=100)
    await tb.start()
    tb.axi.reorder = True
    samplers = []
    for filter_mode, lod in ((FILTER_BILINEAR, 0.0), (FILTER_TRILINEAR, 0.5)):
        for wrap_u, wrap_v in ((WRAP_REPEAT, WRAP_REPEAT), (WRAP_MIRROR, WRAP_REPEAT), (WRAP_REPEAT, WRAP_MIRROR)):
            tb.add_sampler(len(samplers), filter=filter_mode, wrap_u=wrap_u, wrap_v=wrap_v)
            samplers.append((len(samplers), lod))
    corner_placed = 0
    partial = 0
    mismatches = []
    tex = 0
    for fmt in (FORMAT_RGBA8_UNORM, FORMAT_RGBA16F):
        for width in SEAM_SIZES:
            for height in SEAM_SIZES:
                codes = textures.noise64 if fmt == FORMAT_RGBA16F else textures.noise
                tb.add_texture(tex, width, height, codes(f"fills_per_placement_{width}x{height}_{fmt}"), fmt=fmt, levels=2)
                await tb.invalidate(INVALIDATE_TEXELS)
                residency = Residency()
                fills_before = len(tb.axi.fills())
                requests = []
                while len(requests) < 10:
                    smp, lod = tb.rng.choice(samplers)
                    # interior first, then the seams
                    near_seam = len(requests) >= 4
                    x = tb.rng.uniform(-0.45, 0.2) if near_seam and tb.rng.random() < 0.7 else tb.rng.uniform(0.5, max(0.5, width - 0.8))
                    y = tb.rng.uniform(-0.45, 0.2) if near_seam and tb.rng.random() < 0.7 else tb.rng.uniform(0.5, max(0.5, height - 0.8))
                    request = at_texel(x, y, width, height, tex=tex, smp=smp, lod=lod, lod_explicit=True)
                    trace = model_trace(tb, request)
                    if not full_footprints(trace):
                        continue
                    corner_placed += sum(1 for f in footprints(trace) if f.corner_placed)
                    residency.access(trace)
                    requests.append(request)
                # texel centres on the seam column or row, so the texels across the seam have zero weight and are not read
                for x, y in ((width - 0.5 + 0.5 / 256, tb.rng.uniform(0.5, height)), (tb.rng.uniform(0.5, width), height - 0.5 + 0.5 / 256)):
                    request = at_texel(x, y, width, height, step=1.0, tex=tex, smp=0, lod=0.0, lod_explicit=True)
                    trace = model_trace(tb, request)
                    partial += sum(1 for f in footprints(trace) if len(f.copies) < 4)
                    residency.access(trace)
                    requests.append(request)
                for request in requests:
                    tb.send(request)
                await tb.drain()
                seen = Counter(entry[2] // LINE_BYTES for entry in tb.axi.fills()[fills_before:])
                expected = Counter(entry.line for entry in residency.fill_log)
                if seen != expected:
                    mismatches.append(f"format {fmt} {width}x{height}: fetched {dict(seen)}, placement model {dict(expected)}")
                tex += 1
    tb.log.info("%d corner-placed footprints, %d footprints with texels of zero weight, %d size pairs with other fetches than the model",
                corner_placed, partial, len(mismatches))
    for text in mismatches[:10]:
        tb.log.error(text)
    await tb.finish()
    assert corner_placed > 0, "no footprint was corner-placed"
    assert partial > 0, "no footprint had texels of zero weight"
    assert not mismatches, f"{len(mismatches)} size pairs fetched other lines than the placement model, first: {mismatches[0]}"


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def test_random_fill_errors_per_copy(dut):
    """Bursts of seam and interior quads on odd sizes, each burst with a failed fill on either beat of one line, with
    bursts of other IDs interleaved: data and error flag per quad, and the lines fetched, against the placement model.
    The failed line is one that the burst fetches once, one that it fetches as two copies (either copy may take the
    error, because the specification does not order the fills), or one whose fill failed in an earlier burst. Every
    outcome that these choices and the victim choice allow is kept until the observations rule it out."""
    tb = CptTb(dut, "random_fill_errors_per_copy", latency=160)
    await tb.start()
    tb.axi.interleave = True
    tb.axi.jitter = 30
    shapes = [(9, 8, FORMAT_RGBA8_UNORM), (12, 5, FORMAT_RGBA8_UNORM), (13, 9, FORMAT_RGBA16F), (5, 12, FORMAT_RGBA16F)]
    texture_list = []
    for index, (width, height, fmt) in enumerate(shapes):
        codes = textures.noise64 if fmt == FORMAT_RGBA16F else textures.noise
        texture_list.append(tb.add_texture(index, width, height, codes(f"random_fill_errors_{index}"), fmt=fmt, levels=2))
    samplers = [(0, 0.0), (1, 0.5), (2, 0.0)]
    tb.add_sampler(0, filter=FILTER_BILINEAR, wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT)
    tb.add_sampler(1, filter=FILTER_TRILINEAR, wrap_u=WRAP_REPEAT, wrap_v=WRAP_REPEAT)
    tb.add_sampler(2, filter=FILTER_BILINEAR, wrap_u=WRAP_MIRROR, wrap_v=WRAP_REPEAT)
    # descriptors are fetched first, so that every quad of a burst looks up its lines before a failed fill returns
    for tex in range(len(shapes)):
        for smp, _ in samplers:
            tb.send(at_texel(0.5, 0.5, *shapes[tex][:2], tex=tex, smp=smp))
    await tb.drain()
    # every residency that the observations so far allow, because two copies of a failed line can meet one set of quads
    candidates = [Residency()]
    kinds = Counter()
    error_quads = 0
    failed_before = set()
    for burst in range(40):
        # one texture per phase of five bursts keeps the working set inside the ways
        if burst % 5 == 0:
            await tb.invalidate(INVALIDATE_TEXELS)
            for candidate in candidates:
                candidate.invalidate()
            tex = (burst // 5) % len(shapes)
        width, height, _ = shapes[tex]
        requests = []
        for _ in range(8):
            smp, lod = tb.rng.choice(samplers)
            x = tb.rng.uniform(-0.45, 0.2) if tb.rng.random() < 0.5 else tb.rng.uniform(0.5, max(0.5, width - 0.8))
            y = tb.rng.uniform(-0.45, 0.2) if tb.rng.random() < 0.5 else tb.rng.uniform(0.5, max(0.5, height - 0.8))
            requests.append(at_texel(x, y, width, height, step=tb.rng.choice([0.25, 1.0]), tex=tex, smp=smp, lod=lod, lod_explicit=True))
        traces = [model_trace(tb, request) for request in requests]

        # the copies of each line that this burst fetches, the same in every outcome of every candidate residency
        plans = [(candidate, run) for candidate in candidates for run in burst_runs(candidate, traces)]
        fetched_by = [Counter(entry.line for entry in run.fill_log[len(candidate.fill_log):]) for candidate, run in plans]
        steady = sorted(line for line in fetched_by[0] if all(fetched[line] == fetched_by[0][line] for fetched in fetched_by))
        again = [line for line in steady if line in failed_before]
        once = [line for line in steady if fetched_by[0][line] == 1]
        twice = [line for line in steady if fetched_by[0][line] == 2]
        pick = tb.rng.random()
        line = None
        if again and pick < 0.3:
            line, kind = tb.rng.choice(again), "fetched again after a failed fill"
        elif twice and pick < 0.65:
            line, kind = tb.rng.choice(twice), "fetched as two copies"
        elif once and pick < 0.95:
            line, kind = tb.rng.choice(once), "fetched once"

        # one start per candidate and per copy that may take the error, then every outcome of each
        starts = [copy.deepcopy(candidate) for candidate in candidates]
        if line is not None:
            beat = tb.rng.randrange(2)
            tb.axi.inject(line * LINE_BYTES, beat=beat, response=tb.rng.choice([RESP_SLVERR, RESP_DECERR]))
            failed_before.add(line)
            kinds[(kind, beat)] += 1
            starts = []
            for candidate in candidates:
                copies = {entry for _, run in plans for entry in run.fill_log[len(candidate.fill_log):] if entry.line == line}
                for failing in sorted(copies, key=repr):
                    start = copy.deepcopy(candidate)
                    start.fail_copy(failing)
                    starts.append(start)
        outcomes, patterns, fills = [], [], []
        for start in starts:
            for run in burst_runs(start, traces, patterns=True):
                outcomes.append(run[0])
                patterns.append(run[1])
                fills.append(Counter(entry.line for entry in run[0].fill_log[len(start.fill_log):]))

        fills_before = len(tb.axi.fills())
        completed_before = len(tb.scoreboard.completed)
        for index, request in enumerate(requests):
            predicted = {pattern[index] for pattern in patterns}
            tb.send(request, expect=None if predicted == {False} else "error" if predicted == {True} else "either")
        await tb.drain()
        seen = Counter(entry[2] // LINE_BYTES for entry in tb.axi.fills()[fills_before:])
        observed = [done.response.error for done in tb.scoreboard.completed[completed_before:]]
        candidates = [outcome for outcome, pattern, counter in zip(outcomes, patterns, fills) if pattern == observed and counter == seen]
        assert candidates, (f"burst {burst}: fetched {dict(seen)} with errors {observed}, placement model allows "
                            f"{[(dict(counter), pattern) for counter, pattern in zip(fills, patterns)]}")
        tb.log.info("burst %d: %s, fetched %s, errors %s, %d of %d outcomes kept", burst,
                    f"failed line {line:#x} ({kind}, beat {beat})" if line is not None else "no failed fill",
                    {f"{key:#x}": count for key, count in seen.items()}, "".join("E" if error else "." for error in observed),
                    len(candidates), len(outcomes))
        error_quads += sum(observed)
        distinct = {}
        for candidate in candidates:
            candidate.settle()
            distinct.setdefault((frozenset(candidate.copies.items()), frozenset((+candidate.dead).items())), candidate)
        candidates = list(distinct.values())
    assert not tb.axi.injections, "an injected fill error was never used"
    tb.log.info("failed fills by kind and beat: %s, %d quads saw one", dict(kinds), error_quads)
    await tb.finish()
    for kind in ("fetched once", "fetched as two copies", "fetched again after a failed fill"):
        assert sum(count for (name, _), count in kinds.items() if name == kind) >= 3, f"too few failed fills of lines {kind}"
    assert {beat for _, beat in kinds} == {0, 1}, "errors were not injected on both beats"
