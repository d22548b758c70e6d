import random
from collections import deque
from dataclasses import dataclass

from data_model import (COLUMNS_OF_CLASS, ECLASSES, ENTRIES, FORMATS_OF_CLASS, LANES, LINES, PEND_DEPTH, SB_W,
                        SETWAYS, TBANKS, TEXELS, PendingPass, StimulusError, Texel, line_number, mask)
from units.include_params import P

SLOTS = P["CPT_SLOTS"]
# a way allocated at the edge ending cycle a sees its first beat in cycle a + 6 at the earliest,
# and the pass that allocated it is pushed in cycle a + 1
FIRST_BEAT_AFTER_PUSH = 5


@dataclass
class Line:
    eclass: int = None
    pend: bool = False
    err: bool = False
    hit: bool = False
    count: int = 0
    # first push cycle at which the line may be a victim again, last push cycle that may still hit it
    free_from: int = 0
    hit_until: int = None
    data: int = 0


@dataclass
class Fill:
    line: int
    eclass: int
    failed: bool
    earliest: int
    beat: int = 0
    data: tuple = ()
    timing: tuple = None


@dataclass
class Profile:
    """Knobs of the random traffic. Rates are per cycle, probabilities per choice."""

    push_rate: float = 0.8
    fill_rate: float = 0.7
    fill_latency: tuple = (0, 12)
    in_order: float = 0.7
    beat_gap: tuple = (1, 3)
    hit: float = 0.6
    share: float = 0.3
    reuse_freed: float = 0.5
    texel_enable: float = 0.85
    two_levels: float = 0.6
    lane_active: float = 0.85
    error_quad: float = 0.05
    failed_fill: float = 0.1
    multi_pass: float = 0.3
    max_passes: int = 16
    credit_delay: tuple = (8, 20)
    credit_stall: float = 0.0
    classes: tuple = ECLASSES
    junk: bool = True


@dataclass
class Quad:
    slot: int
    err: bool
    passes: int
    fmt: int = 0
    eclass: int = 0
    levels: int = 1
    groups: tuple = ()
    sent: int = 0


class TagSide:
    """Drives cpt_data as cpt_tag and cpt_ret would: line state with pend from allocation to the edge
    that loads the last beat into the fill write stage, fills only to pending lines, passes that take
    references on lines that a lookup may match, pending-queue credits and return credits."""

    def __init__(self, seed, profile=None):
        self.rng = random.Random(seed)
        self.profile = profile or Profile()
        self.directed = deque()
        self.directed_fills = {}
        self.hold_credits = False
        self.generate = True
        self.counts = {"beats": {}, "failed": 0, "shared": 0, "reused": 0, "texels": {}}
        self.reset()

    def reset(self):
        self.lines = [Line() for _ in range(LINES)]
        self.fills = []
        self.credits = PEND_DEPTH
        self.credit_returns = []
        self.quad = None
        self.slot = 0
        self.pushed = 0
        self.freed = [deque(maxlen=8) for _ in range(TBANKS)]
        self.line_pend = 0
        self.line_err = 0
        self.pending_completions = []
        self.directed.clear()
        self.directed_fills.clear()

    # line state

    def allocate(self, number, eclass, cycle):
        line = self.lines[number]
        if line.pend or line.count or line.free_from > cycle:
            raise StimulusError(f"cycle {cycle}: line {number} allocated while in use")
        line.eclass = eclass
        line.pend = True
        line.err = False
        line.hit = True
        line.hit_until = None
        line.count = 0
        self.line_pend |= 1 << number
        self.line_err &= ~(1 << number)
        failed = self.rng.random() < self.profile.failed_fill
        timing = None
        if self.directed_fills.get(number):
            timing, failed = self.directed_fills[number].popleft()
        low, high = self.profile.fill_latency
        fill = Fill(line=number, eclass=eclass, failed=failed,
                    earliest=cycle + FIRST_BEAT_AFTER_PUSH + self.rng.randint(low, high),
                    data=(self.rng.getrandbits(256), self.rng.getrandbits(256)), timing=timing)
        self.fills.append(fill)
        return fill

    def hittable(self, number, eclass, cycle):
        line = self.lines[number]
        if line.eclass != eclass or not line.hit:
            return False
        return line.hit_until is None or cycle <= line.hit_until

    def victims(self, tbank, cycle):
        base = tbank * SETWAYS
        return [base + setway for setway in range(SETWAYS)
                if not self.lines[base + setway].pend and self.lines[base + setway].count == 0
                and self.lines[base + setway].free_from <= cycle]

    def release(self, tbank, setway, cycle):
        number = line_number(tbank, setway)
        line = self.lines[number]
        if line.count == 0:
            raise StimulusError(f"cycle {cycle}: release of line {number} with count zero")
        line.count -= 1
        if line.count == 0:
            # the count drops at the edge ending this cycle, the next lookup may pick it, and its pass
            # is pushed one cycle later
            line.free_from = cycle + 2
            self.freed[tbank].append(number)

    # fills

    def next_beat(self, cycle):
        """The beat on fw_* in this cycle, as (tbank, setway, beat, eclass, data), or None."""
        if any(fill.timing is not None and fill.timing[fill.beat] < cycle for fill in self.fills):
            raise StimulusError(f"cycle {cycle}: a scheduled beat was not sent in its cycle")
        forced = [fill for fill in self.fills if fill.timing is not None and fill.timing[fill.beat] == cycle]
        if len(forced) > 1:
            raise StimulusError(f"cycle {cycle}: two beats scheduled in one cycle")
        if forced:
            fill = forced[0]
        else:
            ready = [fill for fill in self.fills if fill.earliest <= cycle and fill.timing is None]
            if not ready or self.rng.random() >= self.profile.fill_rate:
                return None
            fill = ready[0] if self.rng.random() < self.profile.in_order else self.rng.choice(ready)
        beat = fill.beat
        tbank, setway = divmod(fill.line, SETWAYS)
        key = (fill.eclass, beat)
        self.counts["beats"][key] = self.counts["beats"].get(key, 0) + 1
        if beat == 0:
            fill.beat = 1
            low, high = self.profile.beat_gap
            fill.earliest = cycle + self.rng.randint(low, high)
        else:
            self.fills.remove(fill)
            self.complete(fill, cycle)
        return tbank, setway, beat, fill.eclass, fill.data[beat]

    def complete(self, fill, cycle):
        """The last beat is on fw_* in this cycle: pend clears and err sets from the next cycle, and
        a lookup from the next cycle on no longer matches a failed line."""
        self.pending_completions.append((cycle + 1, fill))

    def apply_completions(self, cycle):
        keep = []
        for when, fill in self.pending_completions:
            if when > cycle:
                keep.append((when, fill))
                continue
            line = self.lines[fill.line]
            line.pend = False
            line.data = fill.data[0] | fill.data[1] << 256
            self.line_pend &= ~(1 << fill.line)
            if fill.failed:
                line.err = True
                line.hit_until = cycle
                self.line_err |= 1 << fill.line
                self.counts["failed"] += 1
        self.pending_completions = keep

    # passes

    def start_quad(self):
        profile = self.profile
        slot = self.slot
        self.slot = (self.slot + 1) % SLOTS
        if self.rng.random() < profile.error_quad:
            return Quad(slot=slot, err=True, passes=1)
        eclass = self.rng.choice(profile.classes)
        passes = 1
        if self.rng.random() < profile.multi_pass:
            passes = self.rng.randint(2, profile.max_passes)
        return Quad(slot=slot, err=False, passes=passes, fmt=self.rng.choice(FORMATS_OF_CLASS[eclass]),
                    eclass=eclass, levels=2 if self.rng.random() < profile.two_levels else 1,
                    groups=tuple(self.rng.randrange(2) for _ in range(LANES)))

    def sideband(self, fmt):
        value = self.rng.getrandbits(SB_W) if self.profile.junk else 0
        value &= ~(mask(5) << P["SB_FMT_LSB"])
        return value | (fmt << P["SB_FMT_LSB"])

    def junk(self):
        if not self.profile.junk:
            return 0, 0
        return (self.rng.getrandbits(ENTRIES * P["PL_W"]), self.rng.getrandbits(LANES * TEXELS * P["TE_W"]))

    def make_pass(self, quad, cycle):
        """A pass of the quad for a push in this cycle, or None when no victim is free."""
        junk_lines, junk_texels = self.junk()
        pending = PendingPass(slot=quad.slot, err=quad.err, qfirst=quad.sent == 0,
                              qlast=quad.sent == quad.passes - 1, junk_lines=junk_lines,
                              junk_texels=junk_texels)
        if quad.err:
            pending.sideband = self.sideband(self.rng.choice(sorted(FORMATS_OF_CLASS[ECLASSES[0]])))
            return pending, []
        pending.sideband = self.sideband(quad.fmt)
        profile = self.profile
        texels = {}
        for lane in range(LANES):
            if self.rng.random() >= profile.lane_active:
                continue
            for level in range(quad.levels):
                group = quad.groups[lane] ^ level
                for corner in range(4):
                    if self.rng.random() >= profile.texel_enable:
                        continue
                    texels[lane * TEXELS + level * 4 + corner] = Texel(
                        tbank=group * 4 + self.rng.randrange(4), parity=self.rng.randrange(2),
                        column=self.rng.choice(COLUMNS_OF_CLASS[quad.eclass]))
        return self.choose_lines(pending, texels, quad.eclass, cycle)

    def choose_lines(self, pending, texels, eclass, cycle):
        profile = self.profile
        wanted = sorted({(index // TEXELS, texel.tbank) for index, texel in texels.items()})
        chosen = {}
        allocations = []
        for lane, tbank in wanted:
            lower = [chosen[(other, tbank)] for other in range(lane) if (other, tbank) in chosen]
            if lower and self.rng.random() < profile.share:
                chosen[(lane, tbank)] = self.rng.choice(lower)
                self.counts["shared"] += 1
                continue
            base = tbank * SETWAYS
            hits = [base + setway for setway in range(SETWAYS)
                    if self.hittable(base + setway, eclass, cycle) and base + setway not in allocations]
            if hits and self.rng.random() < profile.hit:
                chosen[(lane, tbank)] = self.rng.choice(hits)
                continue
            victims = [number for number in self.victims(tbank, cycle) if number not in chosen.values()]
            if not victims:
                if not hits:
                    return None
                chosen[(lane, tbank)] = self.rng.choice(hits)
                continue
            recent = [number for number in self.freed[tbank] if number in victims]
            if recent and self.rng.random() < profile.reuse_freed:
                number = recent[-1]
                self.counts["reused"] += 1
            else:
                number = self.rng.choice(victims)
            allocations.append(number)
            chosen[(lane, tbank)] = number
        self.fill_in(pending, texels, chosen)
        return pending, allocations

    def fill_in(self, pending, texels, chosen):
        """Sets the texel and line entries of the pass. The lowest lane that names a line owns its
        reference, and the other lanes carry its {set, way} with the release bit clear."""
        pending.texels = texels
        owners = {}
        for (lane, tbank), number in sorted(chosen.items()):
            entry = lane * TBANKS + tbank
            pending.lines[entry] = number % SETWAYS
            if number not in owners:
                owners[number] = entry
                pending.release.add(entry)
        for index, texel in texels.items():
            key = (pending.eclass, texel.parity, texel.column)
            self.counts["texels"][key] = self.counts["texels"].get(key, 0) + 1

    def fixed_pass(self, slot, fmt, texels, lines, qfirst=True, qlast=True, name=""):
        """A pass built by a directed test. texels maps lane * 8 + k to Texel and lines maps
        (lane, tbank) to a line number."""
        junk_lines, junk_texels = self.junk()
        pending = PendingPass(slot=slot, qfirst=qfirst, qlast=qlast, junk_lines=junk_lines,
                              junk_texels=junk_texels, sideband=self.sideband(fmt), name=name)
        self.fill_in(pending, texels, lines)
        return pending

    def error_pass(self, slot, name=""):
        junk_lines, junk_texels = self.junk()
        return PendingPass(slot=slot, err=True, junk_lines=junk_lines, junk_texels=junk_texels,
                           sideband=self.sideband(FORMATS_OF_CLASS[ECLASSES[0]][0]), name=name)

    def schedule(self, cycle, pending, allocations=()):
        """Pushes the pass in the given cycle or, with no credit, as soon as one is held, allocating
        the listed lines at its push."""
        self.directed.append((cycle, pending, list(allocations)))

    def schedule_fill(self, number, beat_cycles, failed=False):
        """Sends the beats of the next fill of the line in the given cycles."""
        self.directed_fills.setdefault(number, deque()).append((tuple(beat_cycles), failed))

    def next_pass(self, cycle):
        """The pass pushed in this cycle, or None."""
        if self.credits == 0:
            return None
        if self.directed:
            when, pending, allocations = self.directed[0]
            if when > cycle:
                return None
            self.directed.popleft()
            return self.take(pending, allocations, cycle)
        if self.quad is None and not self.generate:
            return None
        if self.rng.random() >= self.profile.push_rate:
            return None
        if self.quad is None:
            self.quad = self.start_quad()
        made = self.make_pass(self.quad, cycle)
        if made is None:
            return None
        pending, allocations = made
        self.quad.sent += 1
        pending.name = f"quad {self.quad.slot} pass {self.quad.sent - 1}"
        if self.quad.sent == self.quad.passes:
            self.quad = None
        return self.take(pending, allocations, cycle)

    def take(self, pending, allocations, cycle):
        for number in allocations:
            self.allocate(number, pending.eclass, cycle)
        for entry in pending.release:
            number = line_number(entry % TBANKS, pending.lines[entry])
            self.lines[number].count += 1
        self.credits -= 1
        self.pushed += 1
        return pending

    # return credits

    def observe(self, cycle, outputs):
        for entry, setway in outputs.release.items():
            self.release(entry % TBANKS, setway, cycle)
        if outputs.pd_credit:
            self.credits += 1
            if self.credits > PEND_DEPTH:
                raise StimulusError(f"cycle {cycle}: pending-queue credits above {PEND_DEPTH}")
        if outputs.tx is not None and outputs.tx.qlast:
            low, high = self.profile.credit_delay
            self.credit_returns.append(cycle + self.rng.randint(low, high))
            self.credit_returns.sort()

    def next_credit(self, cycle):
        if self.hold_credits or not self.credit_returns or self.credit_returns[0] > cycle:
            return False
        if self.rng.random() < self.profile.credit_stall:
            return False
        self.credit_returns.pop(0)
        return True

    def busy(self):
        return bool(self.fills or self.quad is not None or self.directed)
