import random

import cocotb

from data_bench import DataBench
from data_model import (COLUMNS_OF_CLASS, ECLASS_NAMES, ECLASSES, ELEM_4B, ELEM_8B, ELEM_16B, FORMATS_OF_CLASS,
                        PEND_DEPTH, RETURN_CREDITS, SETWAYS, TEXELS, Texel, line_number)
from tag_side import FIRST_BEAT_AFTER_PUSH, Profile
from tests.lengths import by_length

QUEUED_AT_RESET = 40


def element_offset(eclass, parity, column):
    """Byte offset in the 64-byte line of the element that a texel entry names, from the tile layout
    of the specification rather than the data bank layout."""
    if eclass == ELEM_4B:
        row = (column >> 2) * 2 + parity
        return row * 16 + (column & 3) * 4
    if eclass == ELEM_8B:
        return parity * 32 + (column >> 1) * 8
    return parity * 32 + (column >> 2) * 16


def element_of_line(line_bytes, eclass, parity, column):
    width = {ELEM_4B: 32, ELEM_8B: 64, ELEM_16B: 128}[eclass]
    return (line_bytes >> (element_offset(eclass, parity, column) * 8)) & ((1 << width) - 1)


def directed(dut, seed, **knobs):
    knobs.setdefault("failed_fill", 0.0)
    bench = DataBench(dut, seed, Profile(**knobs))
    bench.tag.generate = False
    return bench


def elements(eclass):
    return [(parity, column) for parity in (0, 1) for column in COLUMNS_OF_CLASS[eclass]]


def whole_line_texels(eclass, fine_tbank, coarse_tbank, rng):
    """Texels of four lanes that read every element of one line in each level, in a shuffled order."""
    texels = {}
    lines = {}
    for level, tbank in ((0, fine_tbank), (1, coarse_tbank)):
        order = elements(eclass)
        rng.shuffle(order)
        for slot in range(16):
            lane, corner = divmod(slot, 4)
            parity, column = order[slot % len(order)]
            texels[lane * TEXELS + level * 4 + corner] = Texel(tbank=tbank, parity=parity, column=column)
            lines[(lane, tbank)] = None
    return texels, lines


async def idle_until(bench, cycle):
    if cycle > bench.cycle:
        await bench.cycles(cycle - bench.cycle)


@cocotb.test()
async def test_fill_rows_every_class(dut):
    """Every element class, both beats and every row and column: each pair of lines is filled with
    its beats interleaved and then read whole by all four lanes in both levels."""
    bench = directed(dut, "fill rows every class")
    rng = random.Random("fill rows every class")
    tag = bench.tag
    await bench.start()
    checks = []

    def check_bytes(cycle, inputs, expected):
        if expected.tx is None or not expected.tx.name.startswith("rows"):
            return
        for index, value in expected.tx.data.items():
            texel, eclass, lines = checks[int(expected.tx.name.split()[1])]
            tbank = texel[index].tbank
            want = element_of_line(tag.lines[lines[tbank]].data, eclass, texel[index].parity, texel[index].column)
            assert value == want, f"{expected.tx.name} texel {index}: the model reads {value:x}, the line " \
                                  f"holds {want:x} at that element"

    bench.on_sample = check_bytes
    start = bench.cycle + 2
    case = 0
    for eclass in ECLASSES:
        for fine_group in (0, 1):
            for bank in range(4):
                fine_tbank = fine_group * 4 + bank
                coarse_tbank = (1 - fine_group) * 4 + (bank + 1 + case) % 4
                numbers = {tbank: line_number(tbank, case) for tbank in (fine_tbank, coarse_tbank)}
                texels, keys = whole_line_texels(eclass, fine_tbank, coarse_tbank, rng)
                chosen = {key: numbers[key[1]] for key in keys}
                fmt = rng.choice(FORMATS_OF_CLASS[eclass])
                push = start + case * 10
                beats = [(fine_tbank, 0), (coarse_tbank, 0), (fine_tbank, 1), (coarse_tbank, 1)]
                if case % 2:
                    beats = [(fine_tbank, 0), (fine_tbank, 1), (coarse_tbank, 0), (coarse_tbank, 1)]
                timing = {}
                for offset, (tbank, beat) in enumerate(beats):
                    timing.setdefault(tbank, [0, 0])[beat] = push + FIRST_BEAT_AFTER_PUSH + offset
                for tbank, number in numbers.items():
                    tag.schedule_fill(number, timing[tbank])
                first = tag.fixed_pass(case, fmt, texels, chosen, name=f"rows {2 * case}")
                checks.append((texels, eclass, numbers))
                tag.schedule(push, first, numbers.values())
                again, _ = whole_line_texels(eclass, fine_tbank, coarse_tbank, rng)
                second = tag.fixed_pass(case, fmt, again, chosen, name=f"rows {2 * case + 1}")
                checks.append((again, eclass, numbers))
                tag.schedule(push + 9, second)
                case += 1
    await idle_until(bench, start + case * 10 + 20)
    await bench.drain()
    assert bench.records == 2 * case, f"{bench.records} records for {2 * case} passes"
    for eclass in ECLASSES:
        for beat in (0, 1):
            assert tag.counts["beats"].get((eclass, beat), 0) >= 16, f"{ECLASS_NAMES[eclass]} beat {beat} not sent"
    dut._log.info(bench.summary())


@cocotb.test()
async def test_wait_for_fill_write(dut):
    """A pass waits at the head for its line while the last beat arrives in cycle F. It must issue in
    F + 2 (tx in F + 3), never in F + 1 while the beat is in the fill write stage, whichever parity it
    reads and whichever beat was last."""
    bench = directed(dut, "wait for fill write")
    rng = random.Random("wait for fill write")
    tag = bench.tag
    await bench.start()
    start = bench.cycle + 2
    expected = {}
    case = 0
    for eclass in ECLASSES:
        for parities in ((0,), (1,), (0, 1)):
            for gap in (1, 2, 5):
                tbank = rng.randrange(8)
                number = line_number(tbank, case)
                push = start + case * 16
                last = push + FIRST_BEAT_AFTER_PUSH + gap + 1
                tag.schedule_fill(number, (last - gap, last))
                texels = {}
                for corner in range(4):
                    texels[corner] = Texel(tbank=tbank, parity=parities[corner % len(parities)],
                                           column=rng.choice(COLUMNS_OF_CLASS[eclass]))
                fmt = rng.choice(FORMATS_OF_CLASS[eclass])
                name = f"wait {case}"
                waiting = tag.fixed_pass(case, fmt, texels, {(0, tbank): number}, name=name)
                tag.schedule(push, waiting, [number])
                expected[name] = last + 3
                # a lookup in the cycle of the last beat still sees pend and its pass comes right behind
                behind = tag.fixed_pass(case + 100, fmt, {TEXELS + corner: texels[corner] for corner in range(4)},
                                        {(1, tbank): number}, name=f"behind {case}")
                tag.schedule(last + 1, behind)
                expected[f"behind {case}"] = last + 4
                case += 1
    await idle_until(bench, start + case * 16 + 10)
    await bench.drain()
    for name, cycle in expected.items():
        assert bench.tx_cycles.get(name) == cycle, f"{name}: tx in cycle {bench.tx_cycles.get(name)}, " \
                                                   f"the documents give {cycle}"
    assert bench.model.stalls["stage"] >= case, f"only {bench.model.stalls['stage']} stalls on the write stage"
    dut._log.info(bench.summary())


@cocotb.test()
async def test_neighbour_in_write_stage(dut):
    """A pass whose own fill completed in F issues in F + 2 while another line of the same data banks
    has its last beat in the fill write stage: only the line itself waits."""
    bench = directed(dut, "neighbour in write stage")
    rng = random.Random("neighbour in write stage")
    tag = bench.tag
    await bench.start()
    start = bench.cycle + 2
    expected = {}
    case = 0
    for eclass in ECLASSES:
        for same_set in (True, False):
            tbank = rng.randrange(8)
            own_setway = rng.randrange(SETWAYS)
            other_setway = (own_setway ^ 1) if same_set else (own_setway + 4 * rng.randrange(1, 16)) % SETWAYS
            own, other = line_number(tbank, own_setway), line_number(tbank, other_setway)
            push = start + case * 16
            last = push + FIRST_BEAT_AFTER_PUSH + 3
            tag.schedule_fill(own, (last - 2, last))
            tag.schedule_fill(other, (last - 1, last + 1))
            fmt = rng.choice(FORMATS_OF_CLASS[eclass])
            texels = {corner: Texel(tbank=tbank, parity=corner & 1, column=rng.choice(COLUMNS_OF_CLASS[eclass]))
                      for corner in range(4)}
            first = tag.fixed_pass(case, fmt, texels, {(0, tbank): own}, name=f"own {case}")
            second = tag.fixed_pass(case + 50, fmt, texels, {(0, tbank): other}, name=f"other {case}")
            tag.schedule(push, first, [own])
            tag.schedule(push + 1, second, [other])
            expected[f"own {case}"] = last + 3
            expected[f"other {case}"] = last + 4
            case += 1
    await idle_until(bench, start + case * 16 + 10)
    await bench.drain()
    for name, cycle in expected.items():
        assert bench.tx_cycles.get(name) == cycle, f"{name}: tx in cycle {bench.tx_cycles.get(name)}, " \
                                                   f"the documents give {cycle}"
    dut._log.info(bench.summary())


async def warm_lines(bench, rng, count, eclass=ELEM_4B):
    """Fills count lines through one pass each and waits until they are resident with count zero."""
    tag = bench.tag
    numbers = []
    start = bench.cycle + 2
    fmt = FORMATS_OF_CLASS[eclass][0]
    for index in range(count):
        tbank = index % 8
        number = line_number(tbank, (index // 8) % SETWAYS)
        texel = {0: Texel(tbank=tbank, parity=0, column=0)}
        tag.schedule(start + index, tag.fixed_pass(index % 192, fmt, texel, {(0, tbank): number},
                                                   name=f"warm {number}"), [number])
        numbers.append(number)
    await idle_until(bench, start + count)
    await bench.drain()
    for _ in range(100):
        if bench.model.credits == RETURN_CREDITS:
            break
        await bench.cycles(1)
    return numbers


def hit_pass(tag, rng, slot, numbers, eclass, name, qfirst=True, qlast=True):
    """A pass whose lanes read random elements of resident lines, one line per used tag bank."""
    texels = {}
    chosen = {}
    by_tbank = {}
    for number in numbers:
        by_tbank.setdefault(number // SETWAYS, []).append(number)
    for lane in range(4):
        group = rng.randrange(2)
        for level in range(2):
            banks = [tbank for tbank in by_tbank if tbank >> 2 == group ^ level]
            for corner in range(4):
                if not banks or rng.random() < 0.2:
                    continue
                tbank = rng.choice(banks)
                key = (lane, tbank)
                if key not in chosen:
                    chosen[key] = rng.choice(by_tbank[tbank])
                texels[lane * TEXELS + level * 4 + corner] = Texel(
                    tbank=tbank, parity=rng.randrange(2), column=rng.choice(COLUMNS_OF_CLASS[eclass]))
    return tag.fixed_pass(slot, FORMATS_OF_CLASS[eclass][0], texels, chosen, qfirst=qfirst, qlast=qlast,
                          name=name)


@cocotb.test()
async def test_hits_back_to_back(dut):
    """Passes whose lines are all resident leave one per clock, two cycles after their push."""
    bench = directed(dut, "hits back to back", credit_delay=(8, 12))
    rng = random.Random("hits back to back")
    tag = bench.tag
    await bench.start()
    numbers = await warm_lines(bench, rng, 48)
    start = bench.cycle + 2
    for index in range(400):
        tag.schedule(start + index, hit_pass(tag, rng, index % 192, numbers, ELEM_4B, f"hit {index}"))
    await idle_until(bench, start + 400)
    await bench.drain()
    for index in range(400):
        name = f"hit {index}"
        assert bench.tx_cycles[name] == bench.push_cycles[name] + 2, \
            f"{name} pushed in cycle {bench.push_cycles[name]} left in {bench.tx_cycles[name]}"
    dut._log.info(bench.summary())


@cocotb.test()
async def test_fine_group_from_enabled_texels(dut):
    """Lanes whose fine level reads nothing while the coarse level reads, or the reverse, with the
    fine level in either group and random values in every disabled texel entry."""
    bench = directed(dut, "fine group from enabled texels")
    rng = random.Random("fine group from enabled texels")
    tag = bench.tag
    await bench.start()
    numbers = await warm_lines(bench, rng, 48)
    by_tbank = {}
    for number in numbers:
        by_tbank.setdefault(number // SETWAYS, []).append(number)
    patterns = [(0, 0xF), (0, 0x1), (0x8, 0), (0xF, 0), (0x1, 0x8), (0xF, 0xF), (0x6, 0x9), (0, 0)]
    start = bench.cycle + 2
    for index in range(200):
        texels = {}
        chosen = {}
        for lane in range(4):
            group = rng.randrange(2)
            for level, corners in enumerate(rng.choice(patterns)):
                for corner in range(4):
                    if not (corners >> corner) & 1:
                        continue
                    tbank = (group ^ level) * 4 + rng.randrange(4)
                    chosen.setdefault((lane, tbank), rng.choice(by_tbank[tbank]))
                    texels[lane * TEXELS + level * 4 + corner] = Texel(tbank=tbank, parity=rng.randrange(2),
                                                                       column=rng.randrange(8))
        tag.schedule(start + index, tag.fixed_pass(index % 192, FORMATS_OF_CLASS[ELEM_4B][0], texels, chosen,
                                                   name=f"group {index}"))
    await idle_until(bench, start + 200)
    await bench.drain()
    assert bench.records >= 248
    dut._log.info(bench.summary())


@cocotb.test()
async def test_return_credits(dut):
    """Sixteen quads take the return credits at their first passes, the passes after a quad's first
    need none, and the next quad waits for a returned credit."""
    bench = directed(dut, "return credits")
    rng = random.Random("return credits")
    tag = bench.tag
    await bench.start()
    numbers = await warm_lines(bench, rng, 16)
    assert bench.model.credits == RETURN_CREDITS
    tag.hold_credits = True
    start = bench.cycle + 2
    schedule = [("single", 1)] * 15 + [("long", 5), ("single", 1), ("long", 3)]
    cycle = start
    names = []
    for quad, (kind, passes) in enumerate(schedule):
        for index in range(passes):
            name = f"credit quad {quad} pass {index}"
            tag.schedule(cycle, hit_pass(tag, rng, quad, numbers, ELEM_4B, name, qfirst=index == 0,
                                         qlast=index == passes - 1))
            names.append(name)
            cycle += 1
    await idle_until(bench, cycle + 30)
    assert "credit quad 15 pass 4" in bench.tx_cycles, "the passes after the first of quad 15 need no credit"
    assert "credit quad 16 pass 0" not in bench.tx_cycles, "quad 16 left without a return credit"
    returned = []
    bench.on_sample = lambda cycle, inputs, expected: returned.append(cycle) if inputs.ret_credit else None
    tag.hold_credits = False
    await bench.drain()
    assert returned, "no return credit was sent"
    assert bench.tx_cycles["credit quad 16 pass 0"] == returned[0] + 2, \
        f"quad 16 left in cycle {bench.tx_cycles['credit quad 16 pass 0']}, its credit came in {returned[0]}"
    assert bench.model.stalls["credit"] > 0
    dut._log.info(bench.summary())


@cocotb.test()
async def test_failed_fills(dut):
    """Passes that hold a line whose fill failed are flagged, with the bytes of both beats, and a later
    fill of the same way clears the flag, as does a copy of the line in another tag bank."""
    bench = directed(dut, "failed fills")
    rng = random.Random("failed fills")
    tag = bench.tag
    await bench.start()
    start = bench.cycle + 2
    expected_err = {}
    case = 0
    for eclass in ECLASSES:
        fmt = rng.choice(FORMATS_OF_CLASS[eclass])
        tbank = rng.randrange(8)
        copy_tbank = (tbank & 4) | ((tbank + 1) & 3)
        failed = line_number(tbank, rng.randrange(SETWAYS))
        copy = line_number(copy_tbank, rng.randrange(SETWAYS))
        push = start + case * 40
        last = push + FIRST_BEAT_AFTER_PUSH + 2
        tag.schedule_fill(failed, (last - 1, last), failed=True)
        tag.schedule_fill(copy, (last + 1, last + 2))
        texels = {corner: Texel(tbank=tbank, parity=corner >> 1, column=rng.choice(COLUMNS_OF_CLASS[eclass]))
                  for corner in range(4)}
        copy_texels = {TEXELS + corner: Texel(tbank=copy_tbank, parity=corner >> 1,
                                              column=rng.choice(COLUMNS_OF_CLASS[eclass])) for corner in range(4)}
        holder = tag.fixed_pass(case, fmt, texels, {(0, tbank): failed}, name=f"holder {case}")
        tag.schedule(push, holder, [failed])
        expected_err[f"holder {case}"] = True
        other = tag.fixed_pass(case, fmt, copy_texels, {(1, copy_tbank): copy}, name=f"copy {case}")
        tag.schedule(push + 1, other, [copy])
        expected_err[f"copy {case}"] = False
        # a lookup in the cycle of the last beat still matches the line
        late = dict(texels)
        late.update(copy_texels)
        both = tag.fixed_pass(case, fmt, late, {(0, tbank): failed, (1, copy_tbank): copy}, name=f"both {case}")
        tag.schedule(last + 1, both)
        expected_err[f"both {case}"] = True
        # after the holders are released the way is filled again without error
        again_push = last + 14
        tag.schedule_fill(failed, (again_push + FIRST_BEAT_AFTER_PUSH, again_push + FIRST_BEAT_AFTER_PUSH + 1))
        refill = tag.fixed_pass(case, fmt, texels, {(0, tbank): failed}, name=f"refill {case}")
        tag.schedule(again_push, refill, [failed])
        expected_err[f"refill {case}"] = False
        case += 1
    await idle_until(bench, start + case * 40 + 10)
    await bench.drain()
    for name, err in expected_err.items():
        assert name in bench.tx_cycles, f"{name} never left"
    assert bench.errors_seen == sum(expected_err.values()), \
        f"{bench.errors_seen} error records, {sum(expected_err.values())} expected"
    dut._log.info(bench.summary())


@cocotb.test()
async def test_error_passes(dut):
    """Error passes name no line, take a return credit and leave in order behind passes that wait."""
    bench = DataBench(dut, "error passes", Profile(error_quad=0.3, hit=0.9, push_rate=0.6))
    await bench.start()
    await bench.cycles(2000)
    await bench.drain()
    assert bench.model.error_passes >= 100, f"only {bench.model.error_passes} error passes"
    dut._log.info(bench.summary())


@cocotb.test()
async def test_random_traffic(dut):
    """Mixed random traffic: every class, shared lookups, multi-pass quads, failed fills, error quads
    and ways reused as soon as their last reference is released."""
    bench = DataBench(dut, "random traffic", Profile())
    await bench.start()
    await bench.cycles(by_length(4000, 8000))
    await bench.drain()
    assert bench.tag.counts["failed"] > 0 and bench.tag.counts["reused"] > 0
    dut._log.info(bench.summary())


@cocotb.test()
async def test_random_mostly_hits(dut):
    """Random traffic with mostly resident lines and short fills, so passes often meet their line in
    the fill write stage, and the return credits run short."""
    profile = Profile(hit=0.95, push_rate=0.9, fill_rate=0.9, fill_latency=(0, 3), beat_gap=(1, 1),
                      credit_delay=(10, 40), multi_pass=0.4)
    bench = DataBench(dut, "mostly hits", profile)
    await bench.start()
    await bench.cycles(by_length(3000, 6000))
    await bench.drain()
    assert bench.model.stalls["stage"] > 0 and bench.model.stalls["credit"] > 0, bench.model.stalls
    dut._log.info(bench.summary())


@cocotb.test()
async def test_full_pending_queue(dut):
    """Long random run in which slow fills hold the head while the tag side pushes whenever it holds
    a credit, so the pending queue stays full."""
    profile = Profile(push_rate=1.0, fill_rate=0.25, fill_latency=(20, 120), hit=0.8, credit_delay=(4, 30))
    bench = DataBench(dut, "full pending queue", profile)
    full = []
    bench.on_sample = lambda cycle, inputs, expected: full.append(cycle) \
        if bench.model.occupancy == PEND_DEPTH else None
    await bench.start()
    await bench.cycles(8000)
    await bench.drain(limit=40000)
    assert len(full) > 1000, f"the queue was full in only {len(full)} cycles"
    dut._log.info(bench.summary())


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Resets in the middle of random traffic, each followed by a pass and a fill beat in the first
    cycle after it: outputs stay low during the reset, nothing from before it leaves afterwards,
    and the passes after it are served."""
    bench = DataBench(dut, "reset in traffic", Profile(push_rate=0.9, fill_latency=(0, 30)))
    rng = random.Random("reset in traffic")
    tag = bench.tag
    await bench.start()
    firsts = []

    def first_cycle_access(cycle):
        tbank = rng.randrange(8)
        number = line_number(tbank, rng.randrange(SETWAYS))
        eclass = rng.choice(ECLASSES)
        tag.schedule_fill(number, (cycle, cycle + 1))
        texels = {corner: Texel(tbank=tbank, parity=corner & 1, column=rng.choice(COLUMNS_OF_CLASS[eclass]))
                  for corner in range(4)}
        name = f"first after reset {len(firsts)}"
        tag.schedule(cycle, tag.fixed_pass(0, FORMATS_OF_CLASS[eclass][0], texels, {(0, tbank): number},
                                           name=name), [number])
        tag.schedule(cycle + 1, tag.error_pass(1, name=f"error after reset {len(firsts)}"))
        firsts.append((name, cycle))

    staged = 0
    for index, length in enumerate((1, 3, 2, 1, 2, 1)):
        await bench.cycles(rng.randrange(300, 700))
        if index % 2 == 0:
            # reset while the fill write stage holds a beat
            while not bench.model.staged:
                await bench.cycles(1)
            staged += 1
        await bench.reset(length, after=first_cycle_access)
        await bench.cycles(10)
    await bench.cycles(500)
    await bench.drain()
    assert len(firsts) == 6 and staged == 3
    for name, cycle in firsts:
        assert bench.push_cycles[name] == cycle, f"{name} was not pushed in the first cycle"
        assert bench.tx_cycles[name] == cycle + 4, f"{name} pushed in {cycle} left in {bench.tx_cycles.get(name)}"
    dut._log.info(bench.summary())


@cocotb.test()
async def test_banks_kept_across_reset(dut):
    """Lines of every class are filled, a reset falls while the last beat of one fill is in the fill
    write stage and one cycle after the last beat of another, and passes after the reset read the
    lines without a new fill. The data banks are RAMs, which a reset does not clear, so every line
    filled before the reset returns its bytes. The line whose beat was in the stage is filled again
    before it is read, and none of the 42 passes queued at the reset leaves. cpt_tag clears its line
    state at a reset, so in the block no pass reads these lines before a new fill, and the test only
    shows that a reset neither clears nor writes the banks."""
    bench = directed(dut, "banks kept across reset")
    rng = random.Random("banks kept across reset")
    tag = bench.tag
    await bench.start()
    kept = {}
    start = bench.cycle + 2
    for class_index, eclass in enumerate(ECLASSES):
        fmt = FORMATS_OF_CLASS[eclass][0]
        for tbank in range(8):
            number = line_number(tbank, 3 + 17 * class_index + tbank)
            texel = {0: Texel(tbank=tbank, parity=0, column=0)}
            tag.schedule(start + len(kept), tag.fixed_pass(len(kept), fmt, texel, {(0, tbank): number},
                                                           name=f"warm {number}"), [number])
            kept[number] = eclass
    await idle_until(bench, start + len(kept))
    await bench.drain()

    # the last beat of kept_last is written one edge before the reset falls, that of staged_last is
    # still in the fill write stage
    kept_last = line_number(2, 60)
    staged_last = line_number(5, 61)
    push = bench.cycle + 2
    for offset, number in enumerate((kept_last, staged_last)):
        tbank = number // SETWAYS
        texel = {corner: Texel(tbank=tbank, parity=corner & 1, column=corner) for corner in range(4)}
        tag.schedule(push + offset, tag.fixed_pass(offset, FORMATS_OF_CLASS[ELEM_4B][0], texel,
                                                   {(0, tbank): number}, name=f"before reset {offset}"),
                     [number])
    # hits queue behind the waiting passes, so the pending queue is deep when the reset falls
    resident = [number for number, eclass in kept.items() if eclass == ELEM_4B]
    for index in range(QUEUED_AT_RESET):
        tag.schedule(push + 2 + index, hit_pass(tag, rng, 2 + index, resident, ELEM_4B, f"queued {index}"))
    first_beat = push + QUEUED_AT_RESET + FIRST_BEAT_AFTER_PUSH
    tag.schedule_fill(kept_last, (first_beat, first_beat + 2))
    tag.schedule_fill(staged_last, (first_beat + 1, first_beat + 3))
    contents = {tag.lines[number].data for number in kept}
    assert len(contents) == len(kept), "two lines were filled with the same bytes"
    await idle_until(bench, first_beat + 3)
    assert bench.model.staged == {divmod(staged_last, SETWAYS)}, bench.model.staged
    cut = [fill.data for _, fill in tag.pending_completions if fill.line == staged_last]
    assert len(cut) == 1
    kept[kept_last] = ELEM_4B
    saved = {number: tag.lines[number].data for number in kept}
    assert bench.model.occupancy == QUEUED_AT_RESET + 2, f"{bench.model.occupancy} passes queued at the reset"

    reads = {}
    names = []

    def after_reset(cycle):
        # the lines are resident again as far as the tag side goes, with no pass holding them
        for number, eclass in kept.items():
            line = tag.lines[number]
            line.eclass = eclass
            line.hit = True
            line.data = saved[number]
        pairs = [(fine, fine ^ 4) for fine in range(8)]
        slot = 0
        for eclass in ECLASSES:
            by_tbank = {number // SETWAYS: number for number, kind in kept.items()
                        if kind == eclass and number != kept_last}
            for fine_tbank, coarse_tbank in pairs:
                texels, keys = whole_line_texels(eclass, fine_tbank, coarse_tbank, rng)
                chosen = {key: by_tbank[key[1]] for key in keys}
                name = f"kept {slot}"
                tag.schedule(cycle + slot, tag.fixed_pass(slot, FORMATS_OF_CLASS[eclass][-1], texels, chosen,
                                                          name=name))
                reads[name] = (texels, eclass, chosen)
                names.append(name)
                slot += 1
        order = elements(ELEM_4B)
        rng.shuffle(order)
        tbank = kept_last // SETWAYS
        texels = {}
        for index, (parity, column) in enumerate(order):
            lane, corner = divmod(index, 4)
            texels[lane * TEXELS + corner] = Texel(tbank=tbank, parity=parity, column=column)
        chosen = {(lane, tbank): kept_last for lane in range(4)}
        tag.schedule(cycle + slot, tag.fixed_pass(slot, FORMATS_OF_CLASS[ELEM_4B][0], texels, chosen,
                                                  name="kept last beat"))
        reads["kept last beat"] = (texels, ELEM_4B, chosen)
        names.append("kept last beat")
        # the line whose beat was cut by the reset is filled again first
        tbank = staged_last // SETWAYS
        texels = {TEXELS * lane + corner: Texel(tbank=tbank, parity=order[4 * lane + corner][0],
                                                column=order[4 * lane + corner][1])
                  for lane in range(4) for corner in range(4)}
        chosen = {(lane, tbank): staged_last for lane in range(4)}
        tag.schedule(cycle + slot + 1, tag.fixed_pass(slot + 1, FORMATS_OF_CLASS[ELEM_4B][0], texels, chosen,
                                                      name="refilled"), [staged_last])
        reads["refilled"] = (texels, ELEM_4B, chosen)
        names.append("refilled")

    def check_bytes(cycle, inputs, expected):
        if expected.tx is None:
            return
        assert expected.tx.name in reads, f"{expected.tx.name} left after the reset"
        texels, eclass, chosen = reads[expected.tx.name]
        for index, value in expected.tx.data.items():
            texel = texels[index]
            number = chosen[(index // TEXELS, texel.tbank)]
            want = element_of_line(tag.lines[number].data, eclass, texel.parity, texel.column)
            assert value == want, f"{expected.tx.name} texel {index}: the model reads {value:x}, line {number} " \
                                  f"holds {want:x} at that element"

    bench.on_sample = check_bytes
    await bench.reset(2, after=after_reset)
    await bench.cycles(60)
    await bench.drain()
    for name in names:
        assert name in bench.tx_cycles, f"{name} never left"
    assert tag.lines[staged_last].data != cut[0][0] | cut[0][1] << 256, "the refill sent the bytes of the cut fill"
    dut._log.info(bench.summary())
