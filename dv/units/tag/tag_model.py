from collections import deque
from dataclasses import dataclass, field

from records import FILLS_PER_CYCLE, LANES, LINES, SETS, TBANKS, TRACKERS, WAYS, Pending, line_index

CREDITS = 192
COUNT_LIMIT = 193


@dataclass
class Timing:
    """Cycle offsets of the port timing."""

    # a pass accepted in cycle a is first looked up in cycle a + lookup
    lookup: int = 1
    # a pass whose lines are all held in cycle d shows pd_valid in cycle d + pending
    pending: int = 1
    # passes held before ps_ready falls
    buffer: int = 2
    # a beat in cycle b writes the bank in cycle b + write, and pend clears at the end of that cycle
    write: int = 1
    # err_fill is high this many cycles after the last bank write of a failed fill
    error: int = 1
    # ps_ready rises this many cycles after the first cycle with rst_n high
    open_after_reset: int = 1


class ModelError(AssertionError):
    pass


@dataclass
class Line:
    # (line address, element class)
    tag: tuple = None
    hit: bool = False
    pend: bool = False
    err: bool = False
    count: int = 0


@dataclass
class Tracker:
    line: int
    address: int
    eclass: int
    beats: int = 0
    err: bool = False


@dataclass
class Lookup:
    """A pass from its acceptance to its pending queue write."""

    index: int
    ps: object
    accept_cycle: int
    first_cycle: int = None
    done_cycle: int = None
    owners: dict = field(default_factory=dict)
    ways: dict = field(default_factory=dict)
    matched: set = field(default_factory=set)
    missed: set = field(default_factory=set)
    waits: int = 0


@dataclass
class Beat:
    tracker: int
    data: int
    err: bool
    last: bool


def split(index):
    return index // (SETS * WAYS), index // WAYS % SETS, index % WAYS


class TagModel:
    """Cycle model of the cpt_tag cache protocol, predicting every output port."""

    def __init__(self, timing=None):
        self.timing = timing or Timing()
        self.cycle = 0
        self.stats = {}
        self.reset_state()

    def reset_state(self):
        self.lines = [Line() for _ in range(LINES)]
        self.pend_mask = 0
        self.err_mask = 0
        self.pointer = [0] * (TBANKS * SETS)
        self.trackers = {}
        self.waiting = set()
        self.fr_valid = False
        self.fr_id = None
        self.granted = None
        self.inputs = deque()
        self.written = deque()
        self.credit = CREDITS
        self.beats = {}
        self.err_expected = set()
        self.accepted = 0
        self.in_reset = True
        self.open_cycle = None

    def count(self, name, amount=1):
        self.stats[name] = self.stats.get(name, 0) + amount

    def fail(self, message):
        raise ModelError(f"cycle {self.cycle}: {message}")

    def live_fills(self):
        return len(self.trackers)

    def set_state(self, index, pend, err):
        line = self.lines[index]
        line.pend = pend
        line.err = err
        bit = 1 << index
        self.pend_mask = self.pend_mask | bit if pend else self.pend_mask & ~bit
        self.err_mask = self.err_mask | bit if err else self.err_mask & ~bit

    def head(self, cycle):
        if self.inputs and cycle >= self.inputs[0].accept_cycle + self.timing.lookup:
            return self.inputs[0]
        return None

    # one clock cycle: sample holds this cycle's ports, after the next cycle's

    def step(self, sample, after):
        self.cycle = sample.cycle
        if not sample.rst_n:
            self.check_quiet(sample)
            self.reset_state()
            return
        if self.in_reset:
            self.in_reset = False
            self.open_cycle = sample.cycle + self.timing.open_after_reset
        self.check_outputs(sample)
        self.check_pending_write(sample)
        self.check_fill_request(sample)
        write = self.check_bank_write(sample)
        if not after.rst_n:
            return
        head, increments, allocations = self.lookup(sample, after)
        self.apply_edge(sample, head, increments, allocations, write)

    def check_quiet(self, sample):
        for name in ("ps_ready", "pd_valid", "fr_valid", "fw_valid", "err_fill", "line_pend", "line_err"):
            if getattr(sample, name) != 0:
                self.fail(f"{name} is {getattr(sample, name)} during reset")

    def check_outputs(self, sample):
        if sample.line_pend != self.pend_mask:
            self.fail(f"line_pend differs at {bit_list(sample.line_pend, self.pend_mask)}")
        if sample.line_err != self.err_mask:
            self.fail(f"line_err differs at {bit_list(sample.line_err, self.err_mask)}")
        ready = int(self.open_cycle is not None and sample.cycle >= self.open_cycle
                    and len(self.inputs) < self.timing.buffer)
        if sample.ps_ready != ready:
            self.fail(f"ps_ready is {sample.ps_ready}, expected {ready} ({len(self.inputs)} passes held)")
        expected = int(sample.cycle in self.err_expected)
        self.err_expected.discard(sample.cycle)
        if sample.err_fill != expected:
            self.fail(f"err_fill is {sample.err_fill}, expected {expected}")

    # pending queue write

    def check_pending_write(self, sample):
        due = bool(self.written) and self.written[0].done_cycle + self.timing.pending == sample.cycle
        if sample.pd_valid is None:
            self.fail("pd_valid is unknown")
        if bool(sample.pd_valid) != due:
            if due:
                self.fail(f"pass {self.written[0].index} finished its lookup in cycle "
                          f"{self.written[0].done_cycle} but pd_valid is low")
            self.fail("pd_valid without a finished pass")
        if not due:
            return
        lookup = self.written.popleft()
        if sample.pd_data is None:
            self.fail("pd_data is unknown")
        self.compare_pending(lookup, Pending.unpack(sample.pd_data))

    def compare_pending(self, lookup, entry):
        ps = lookup.ps
        name = f"pass {lookup.index} ({ps.name})" if ps.name else f"pass {lookup.index}"
        for field_name in ("slot", "err", "qfirst", "qlast", "tex", "sideband"):
            if getattr(entry, field_name) != getattr(ps, field_name):
                self.fail(f"{name}: {field_name} not copied unchanged")
        for lane in range(LANES):
            for tbank in range(TBANKS):
                if entry.sets[(lane, tbank)] != ps.set_of((lane, tbank)):
                    self.fail(f"{name}: set of entry lane {lane} tag bank {tbank} is {entry.sets[(lane, tbank)]}, "
                              f"expected {ps.set_of((lane, tbank))} from the pass")
        if ps.err:
            if entry.lines or entry.release:
                self.fail(f"{name}: error pass carries lines {sorted(entry.lines)} releases {sorted(entry.release)}")
            return
        if set(entry.lines) != set(ps.lines):
            self.fail(f"{name}: line entries {sorted(entry.lines)}, expected {sorted(ps.lines)}")
        owners = set(lookup.owners.values())
        if entry.release != owners:
            self.fail(f"{name}: release bits {sorted(entry.release)}, expected {sorted(owners)}")
        for key in sorted(ps.lines):
            owner = lookup.owners[key]
            set_index = ps.lines[key][1]
            expected = (set_index, lookup.ways[owner] % WAYS)
            if entry.lines[key] != expected:
                how = "hit" if owner not in lookup.missed else "missed"
                self.fail(f"{name}: lane {key[0]} tag bank {key[1]} names set {entry.lines[key][0]} way "
                          f"{entry.lines[key][1]}, expected set {expected[0]} way {expected[1]} "
                          f"(owner lane {owner[0]} {how})")

    # fill requests

    def check_fill_request(self, sample):
        if sample.fr_valid is None:
            self.fail("fr_valid is unknown")
        if bool(sample.fr_valid) != self.fr_valid:
            self.fail(f"fr_valid is {sample.fr_valid}, expected {int(self.fr_valid)}"
                      + (f" with tracker {self.fr_id}" if self.fr_valid else ""))
        if not self.fr_valid:
            return
        tracker = self.trackers[self.fr_id]
        if sample.fr_id != self.fr_id or sample.fr_line != tracker.address:
            got_line = "X" if sample.fr_line is None else f"{sample.fr_line:#x}"
            self.fail(f"fill request ID {sample.fr_id} line {got_line}, expected ID {self.fr_id} "
                      f"line {tracker.address:#x}")
        if sample.fr_ready:
            self.count("fill requests")

    # bank writes

    def check_bank_write(self, sample):
        beat = self.beats.pop(sample.cycle, None)
        if sample.fw_valid is None:
            self.fail("fw_valid is unknown")
        if bool(sample.fw_valid) != (beat is not None):
            self.fail(f"fw_valid is {sample.fw_valid}, expected {int(beat is not None)}")
        if beat is None:
            return None
        tracker = self.trackers[beat.tracker]
        tbank, set_index, way = split(tracker.line)
        got = (sample.fw_tbank, sample.fw_setway, sample.fw_beat, sample.fw_eclass)
        expected = (tbank, (set_index << 2) | way, int(beat.last), tracker.eclass)
        if got != expected:
            self.fail(f"bank write of tracker {beat.tracker}: tag bank, set and way, beat, class {got}, "
                      f"expected {expected}")
        if sample.fw_data != beat.data:
            self.fail(f"bank write data of tracker {beat.tracker} differs from its beat")
        if beat.last and (tracker.err or beat.err):
            self.err_expected.add(sample.cycle + self.timing.error)
        return beat

    # lookup stage

    def victim(self, tbank, set_index, head, honour_match=True):
        start = self.pointer[tbank * SETS + set_index]
        for step in range(WAYS):
            way = (start + step) % WAYS
            index = line_index(tbank, set_index, way)
            line = self.lines[index]
            if line.count == 0 and not line.pend and not (honour_match and index in head.matched):
                return index
        return None

    def free_trackers(self):
        return [tracker for tracker in range(TRACKERS) if tracker not in self.trackers][:FILLS_PER_CYCLE]

    def lookup(self, sample, after):
        increments = {}
        allocations = []
        head = self.head(sample.cycle)
        if head is not None and head.first_cycle is None:
            head.first_cycle = sample.cycle
            if not head.ps.err:
                head.owners = head.ps.owners()
                eclass = head.ps.eclass
                for key in sorted(set(head.owners.values())):
                    address, set_index = head.ps.lines[key]
                    found = [
                        line_index(key[1], set_index, way)
                        for way in range(WAYS)
                        if self.lines[line_index(key[1], set_index, way)].hit
                        and self.lines[line_index(key[1], set_index, way)].tag == (address, eclass)
                    ]
                    if len(found) > 1:
                        self.fail(f"model holds line {address:#x} in {len(found)} hitting ways")
                    if found:
                        if self.lines[found[0]].pend:
                            self.count("hits under miss")
                        head.ways[key] = found[0]
                        head.matched.add(found[0])
                        increments[found[0]] = increments.get(found[0], 0) + 1
                    else:
                        head.missed.add(key)
                        self.note_copies(key, address, eclass)
                self.count("lookups", len(set(head.owners.values())))
                self.count("hits", len(head.ways))

        # each tag bank offers its lowest-lane miss with a victim, and the first four
        # offers in tag bank order take the four lowest free trackers in turn
        if head is not None and not head.ps.err:
            offers = []
            for tbank in range(TBANKS):
                for lane in range(LANES):
                    key = (lane, tbank)
                    if key not in head.missed or key in head.ways:
                        continue
                    address, set_index = head.ps.lines[key]
                    index = self.victim(tbank, set_index, head)
                    if index is None:
                        self.count("misses without a victim")
                        continue
                    offers.append((key, index, address))
                    break
            free = self.free_trackers()
            for rank, (key, index, address) in enumerate(offers):
                if rank >= FILLS_PER_CYCLE:
                    self.count("offers beyond four in a cycle")
                    break
                if rank >= len(free):
                    self.count("misses without a tracker")
                    break
                allocations.append((key, index, free[rank], address))
                head.ways[key] = index
                if self.victim(key[1], head.ps.lines[key][1], head, honour_match=False) in head.matched:
                    self.count("victims skipping a matched way")
            if allocations:
                self.count(f"cycles with {len(allocations)} allocations")

        # the allocations show as pend rising in the next cycle
        if after.line_pend is None:
            self.fail("line_pend is unknown")
        predicted = 0
        for _, index, _, _ in allocations:
            predicted |= 1 << index
        risen = after.line_pend & ~self.pend_mask
        for index in range(LINES) if risen != predicted else ():
            line = self.lines[index]
            if risen >> index & 1 and (line.count or line.pend):
                self.fail(f"line {split(index)} reallocated with count {line.count}, pend {int(line.pend)}")
        if risen != predicted:
            self.fail(f"allocations differ, line_pend rises at {bit_list(risen, predicted)}"
                      + (f" (pass {head.index})" if head else ""))

        if head is not None:
            resolved = head.ps.err or len(head.ways) == len(set(head.owners.values()))
            if resolved and self.credit > 0:
                head.done_cycle = sample.cycle
                self.inputs.popleft()
                self.written.append(head)
                self.credit -= 1
            else:
                head.waits += 1
                self.count("wait cycles")
                if resolved:
                    self.count("credit waits")
        return head, increments, allocations

    # clock edge

    def apply_edge(self, sample, head, increments, allocations, write):
        cycle = sample.cycle

        # releases and lookups of one cycle both apply
        released = set()
        for slot in range(LANES * TBANKS):
            if sample.rel_valid >> slot & 1:
                setway = sample.rel_setway >> (slot * 6) & 63
                index = line_index(slot % TBANKS, setway >> 2, setway & 3)
                if index in released:
                    self.fail(f"testbench released line {index} twice in one cycle")
                released.add(index)
                if increments.get(index, 0) > 0:
                    self.count("releases meeting a lookup")
                increments[index] = increments.get(index, 0) - 1
                self.count("releases")
        for index, delta in increments.items():
            line = self.lines[index]
            line.count += delta
            if line.count < 0:
                self.fail(f"release of line {split(index)} whose count is zero")
            if line.count > COUNT_LIMIT:
                self.fail(f"reference count of line {split(index)} passes {COUNT_LIMIT}")

        if sample.pd_credit:
            self.credit += 1
            if self.credit > CREDITS:
                self.fail("more credits returned than passes written")

        # bank write: the last beat completes the fill
        if write is not None:
            tracker = self.trackers[write.tracker]
            tracker.beats += 1
            tracker.err |= write.err
            if write.err:
                self.count(f"errors on beat {int(write.last)}")
            if write.last:
                line = self.lines[tracker.line]
                self.set_state(tracker.line, False, line.err or tracker.err)
                if tracker.err:
                    line.hit = False
                    self.count("failed fills")
                del self.trackers[write.tracker]
                self.count("fills completed")

        # texel invalidate spares the lines allocated at this edge
        if sample.inv_texel:
            for line in self.lines:
                line.hit = False
            self.count("invalidates")
            if allocations:
                self.count("invalidates sparing an allocation")
            if self.trackers:
                self.count("invalidates with fills in flight")

        # fill request register, loaded when empty or accepted
        if not self.fr_valid or sample.fr_ready:
            self.fr_valid = False
            if self.waiting:
                above = [tracker for tracker in self.waiting if self.granted is not None and tracker > self.granted]
                pick = min(above) if above else min(self.waiting)
                self.waiting.discard(pick)
                self.fr_valid = True
                self.fr_id = pick
                self.granted = pick

        for key, index, tracker, address in allocations:
            tbank, set_index, way = split(index)
            line = self.lines[index]
            line.tag = (address, head.ps.eclass)
            line.hit = True
            line.count = 1
            self.set_state(index, True, False)
            self.pointer[tbank * SETS + set_index] = (way + 1) % WAYS
            self.trackers[tracker] = Tracker(index, address, head.ps.eclass)
            self.waiting.add(tracker)
            self.count("allocations")

        # beats are written one cycle later
        if sample.fb_valid:
            if sample.fb_id not in self.trackers:
                self.fail(f"testbench sent a beat for tracker {sample.fb_id}, which is not busy")
            beat = Beat(sample.fb_id, sample.fb_data, bool(sample.fb_err), bool(sample.fb_last))
            self.beats[cycle + self.timing.write] = beat

        if sample.ps_valid and sample.ps_ready:
            self.inputs.append(Lookup(index=self.accepted, ps=sample.ps, accept_cycle=cycle))
            self.accepted += 1

    def note_copies(self, key, address, eclass):
        """Coverage of a miss whose line is held elsewhere: in another tag bank, or with another class."""
        lane, tbank = key
        for index, line in enumerate(self.lines):
            if not line.hit or line.tag is None or line.tag[0] != address:
                continue
            if line.tag[1] != eclass:
                self.count("misses of a line held with another class")
            elif split(index)[0] != tbank:
                self.count("misses of a line held in another tag bank")

    def quiesced(self):
        problems = []
        if self.inputs:
            problems.append(f"{len(self.inputs)} passes not written")
        if self.written:
            problems.append("a pending queue write outstanding")
        if self.trackers:
            problems.append(f"{len(self.trackers)} fills outstanding")
        counts = [split(index) for index, line in enumerate(self.lines) if line.count]
        if counts:
            problems.append(f"lines still referenced: {counts[:4]}")
        if self.credit != CREDITS:
            problems.append(f"{CREDITS - self.credit} credits not returned")
        return problems


def bit_list(got, expected, limit=6):
    diff = got ^ expected if got is not None else (1 << LINES) - 1
    places = []
    for index in range(LINES):
        if diff >> index & 1:
            tbank, set_index, way = split(index)
            value = "X" if got is None else got >> index & 1
            places.append(f"tb{tbank}/s{set_index}/w{way}={value}")
            if len(places) == limit:
                places.append("...")
                break
    return ", ".join(places)
