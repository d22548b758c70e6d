import copy as copy_module
from collections import Counter
from dataclasses import dataclass, field

from .formats import element_size
from .memory import LINE_BYTES

# ways of a tag bank set
WAYS = 4


class EvictionError(Exception):
    """The working set needs more ways than a set holds, so residency can no longer be predicted."""


@dataclass(frozen=True)
class Copy:
    group: int
    tag_bank: int
    set: int
    line: int
    element_bytes: int


@dataclass
class Footprint:
    lane: int
    probe: int
    level: int
    corner_placed: bool
    copies: dict


def natural_tag_bank(lx, ly):
    return ((ly & 1) << 1) | (lx & 1)


def set_index(lx, ly, level, layer):
    """lx[4:1] ^ {ly[2:1], ly[4:3]} ^ level ^ layer[3:0]."""
    row_bits = (((ly >> 1) & 3) << 2) | ((ly >> 3) & 3)
    return ((lx >> 1) & 15) ^ row_bits ^ (level & 15) ^ (layer & 15)


def element_row(texture, y):
    """Element row of texel row ``y`` within its line."""
    ey = y >> 2 if texture.fmt >= 7 else y
    return ey & 3 if element_size(texture.fmt) == 4 else ey & 1


def collides(texture, corners):
    """True when natural placement puts two reads of one footprint on one tag bank or one data bank.

    ``corners`` maps a corner number to a texel read. Two texels are on one
    line when their layers and line coordinates are equal, so texels of two
    cube faces are on different lines even where the faces share memory. Two
    distinct lines in one tag bank collide, and so do two distinct element
    rows of one line with the same parity, because both would need the same
    data bank.
    """
    banks = {}
    rows = {}
    for read in corners.values():
        lx, ly = texture.line_coordinates(read.x, read.y)
        line = (read.layer, lx, ly)
        bank = natural_tag_bank(lx, ly)
        if banks.setdefault(bank, line) != line:
            return True
        row = element_row(texture, read.y)
        parity = rows.setdefault((line, row & 1), row)
        if parity != row:
            return True
    return False


def footprints(trace):
    """Placement of every footprint of a quad trace, in lane, probe and level order."""
    texture = trace.texture
    result = []
    if trace.error and not trace.lanes:
        return result
    esize = element_size(texture.fmt)
    for lane, info in enumerate(trace.lanes):
        by_probe_level = {}
        for read in info.texels:
            key = (getattr(read, "probe", 0), read.level)
            by_probe_level.setdefault(key, {})[read.k & 3] = read
        for (probe, level), corners in sorted(by_probe_level.items()):
            corner_placed = collides(texture, corners)
            copies = {}
            for corner, read in corners.items():
                lx, ly = texture.line_coordinates(read.x, read.y)
                bank = corner if corner_placed else natural_tag_bank(lx, ly)
                copies[corner] = Copy(level & 1, bank, set_index(lx, ly, level, read.layer), read.address // LINE_BYTES, esize)
            result.append(Footprint(lane, probe, level, corner_placed, copies))
    return result


@dataclass
class Access:
    hits: list = field(default_factory=list)
    fills: list = field(default_factory=list)
    failed: list = field(default_factory=list)

    @property
    def error(self):
        return bool(self.failed)

    def __deepcopy__(self, memo):
        return Access(list(self.hits), list(self.fills), list(self.failed))

    @property
    def all_hit(self):
        return not self.fills and not self.failed


class Residency:
    """Texel cache contents as (tag bank, set, line, element size) copies, each filled once until an invalidate.

    A test looks up a burst of quads that all reach the tag lookup before
    any fill of the burst ends, lets the block drain, and calls ``settle``.
    Until then every copy filled in the burst is in flight, so it is never a
    victim, and a failed fill keeps its way and makes every quad that reads
    the copy an error. ``settle`` turns each failed copy into a dead way,
    which no lookup matches and which a later miss may reuse, so the next
    lookup of the line refetches it.

    ``access`` predicts one outcome and raises EvictionError where the
    victim choice, which depends on reference counts that only the timing
    decides, could change what is fetched later. ``access_choices`` gives
    every outcome instead.
    """

    def __init__(self, ways=WAYS):
        self.ways = ways
        self.copies = {}
        self.failing = {}
        self.failing_copies = set()
        self.fill_log = []
        self.dead = Counter()
        # filled, and looked up, since the last settle
        self.fresh = set()
        self.touched = set()

    def __deepcopy__(self, memo):
        # copies are immutable, so only the containers are copied, which keeps branching cheap
        other = Residency.__new__(Residency)
        other.ways = self.ways
        other.copies = dict(self.copies)
        other.failing = dict(self.failing)
        other.failing_copies = set(self.failing_copies)
        other.fill_log = list(self.fill_log)
        other.dead = Counter(self.dead)
        other.fresh = set(self.fresh)
        other.touched = set(self.touched)
        return other

    def invalidate(self):
        self.copies.clear()
        self.dead.clear()
        self.fresh.clear()
        self.touched.clear()

    def fail_next_fill(self, line, count=1):
        """The next ``count`` fills of line address ``line`` return an error."""
        self.failing[line] = self.failing.get(line, 0) + count

    def fail_copy(self, copy):
        """The next fill of this copy returns an error, whichever fill of its line address comes first."""
        self.failing_copies.add(copy)

    def settle(self):
        for copy in [copy for copy, state in self.copies.items() if state == "failed"]:
            del self.copies[copy]
            self.dead[set_key(copy)] += 1
        self.fresh.clear()
        self.touched.clear()

    def state(self):
        """Everything that later lookups depend on, to tell outcomes apart."""
        return (frozenset(self.copies.items()), frozenset((+self.dead).items()), frozenset(self.fresh), frozenset(self.touched),
                frozenset(self.failing_copies), frozenset((+Counter(self.failing)).items()))

    def occupancy(self, copy):
        return sum(1 for other in self.copies if (other.group, other.tag_bank, other.set) == (copy.group, copy.tag_bank, copy.set))

    def reusable(self, copy, held):
        """Lines of the set of ``copy`` that a miss of a pass holding ``held`` may replace: every line that no pass of
        the burst filled and that this pass does not look up."""
        key = set_key(copy)
        return [other for other in self.copies if set_key(other) == key and other not in held and other not in self.fresh]

    def needs_way(self, copy):
        return self.occupancy(copy) + self.dead[set_key(copy)] >= self.ways

    def _fill(self, copy, result):
        state = "valid"
        if copy in self.failing_copies:
            self.failing_copies.discard(copy)
            state = "failed"
        elif self.failing.get(copy.line, 0) > 0:
            self.failing[copy.line] -= 1
            state = "failed"
        self.copies[copy] = state
        self.fresh.add(copy)
        self.fill_log.append(copy)
        result.fills.append(copy)
        if state == "failed":
            result.failed.append(copy)

    def access_choices(self, trace, limit=None):
        """Every (residency, access) that looking up one quad can give, counting the ways of settled failed fills.

        A failed fill leaves its way behind, matched by no lookup, until a
        later fill replaces it. A miss in a set whose ways are all taken may
        replace that way or any line that no pass of the burst filled and
        that its own pass does not look up. The sets' rotating pointers are
        not kept, so each of these choices is an outcome. A line that an earlier
        pass looked up may be held still or released, so it is a choice too,
        but the miss is then sure to find a free way only when a dead way or
        a line that no pass of the burst looked up is left. Otherwise it may
        wait for a fill of the burst to end, which breaks the premise of the
        burst, and EvictionError is raised. Each pass looks up its own lines,
        so a line that one pass of a quad hits can be replaced before a
        later pass of the quad looks it up again. More than ``limit``
        outcomes raise EvictionError too, because the quad cannot then be
        followed.
        """
        branches = [(copy_module.deepcopy(self), Access())]
        for lookups in passes(trace):
            held = set(lookups)
            for copy in lookups:
                following = []
                for residency, result in branches:
                    state = residency.copies.get(copy)
                    residency.touched.add(copy)
                    if state is not None:
                        (result.hits if state == "valid" else result.failed).append(copy)
                        following.append((residency, result))
                        continue
                    key = set_key(copy)
                    victims = [None]
                    if residency.needs_way(copy):
                        reusable = residency.reusable(copy, held)
                        if not residency.dead[key] and all(other in residency.touched for other in reusable):
                            raise EvictionError(f"a miss of line {copy.line:#x} in set {key} may wait for a fill of its own burst")
                        victims = (["dead"] if residency.dead[key] else []) + reusable
                    for victim in victims:
                        branch = copy_module.deepcopy(residency)
                        outcome = copy_module.deepcopy(result)
                        if victim == "dead":
                            branch.dead[key] -= 1
                        elif victim is not None:
                            del branch.copies[victim]
                        branch._fill(copy, outcome)
                        following.append((branch, outcome))
                if limit is not None and len(following) > limit:
                    raise EvictionError(f"more than {limit} outcomes at line {copy.line:#x}")
                branches = following
        return branches

    def access(self, trace):
        """Look up every copy that a quad reads, in pass order, and fill the misses.

        A miss in a set whose ways are all taken replaces a dead way when no
        other line of the set may be replaced, and raises EvictionError
        otherwise, because the victim is then a choice.
        """
        result = Access()
        seen = set()
        for lookups in passes(trace):
            held = set(lookups)
            for copy in lookups:
                self.touched.add(copy)
                if copy in seen:
                    continue
                seen.add(copy)
                state = self.copies.get(copy)
                if state is None:
                    key = set_key(copy)
                    if self.needs_way(copy):
                        if not self.dead[key] or self.reusable(copy, held):
                            raise EvictionError(f"set {copy.set} of tag bank {copy.tag_bank} in group {copy.group} has no way "
                                                f"that is sure to be the victim for line {copy.line:#x}")
                        self.dead[key] -= 1
                    self._fill(copy, result)
                elif state == "valid":
                    result.hits.append(copy)
                else:
                    result.failed.append(copy)
        return result


def burst_runs(start, traces, patterns=False):
    """Every residency (and error pattern of the quads) that looking up ``traces`` in order can leave, each once."""
    runs = [(start, [])]
    for trace in traces:
        distinct = {}
        for residency, pattern in runs:
            for branch, access in residency.access_choices(trace):
                pattern_now = pattern + [access.error]
                key = (branch.state(), tuple(pattern_now),
                       frozenset(Counter(entry.line for entry in branch.fill_log[len(start.fill_log):]).items()))
                distinct.setdefault(key, (branch, pattern_now))
        runs = list(distinct.values())
    return runs if patterns else [residency for residency, _ in runs]


class UndecidedError(Exception):
    """The allowed residency states of a phase grew past the branch limit, so the phase cannot be checked."""


def passes(trace):
    """Copies looked up by each pass (probe cycle) of a quad, in order, each copy once per pass."""
    by_probe = {}
    for footprint in footprints(trace):
        lookups = by_probe.setdefault(footprint.probe, [])
        for corner in sorted(footprint.copies):
            copy = footprint.copies[corner]
            if copy not in lookups:
                lookups.append(copy)
    return [by_probe[probe] for probe in sorted(by_probe)]


def set_key(copy):
    return (copy.group, copy.tag_bank, copy.set)


class ResidencyChoices:
    """Texel cache contents as every state that the specification allows, kept set by set.

    The specification fixes which copy a lookup names and that a held line is
    never evicted. Which way a miss in a full set replaces depends on when
    earlier passes release their lines, and the sets' rotating pointers are
    not kept here. A test therefore adds the quads of a phase (``add``), lets
    the block drain so that no line is held, and closes the phase with the
    line addresses that the block fetched (``close``). The phase is replayed
    from every allowed state with every victim that a held line allows (any
    copy of the set that the same pass does not look up, whatever the
    pointer), and only the outcomes whose fetches equal the observed ones are
    kept. Sets that share a fetched line address in a phase are replayed
    together, because a fetch names only the address. Between phases only the
    possible contents of each set are kept, not how the sets were correlated,
    so the check accepts every allowed outcome and may accept a few more.
    Failed fills are not modelled here.
    """

    def __init__(self, ways=WAYS, branch_limit=50000):
        self.ways = ways
        self.branch_limit = branch_limit
        self.sets = {}
        self.pending = []
        self.fetched_lines = set()
        self.refetches = 0

    def invalidate(self):
        assert not self.pending, "invalidate between phases only"
        self.sets.clear()
        self.fetched_lines.clear()

    def add(self, trace):
        self.pending.extend(passes(trace))

    def possible(self, key):
        return self.sets.get(key, {frozenset()})

    def components(self):
        """Groups of set keys that the phase's line addresses tie together."""
        parent = {}

        def find(key):
            while parent[key] != key:
                parent[key] = parent[parent[key]]
                key = parent[key]
            return key

        first_key = {}
        for lookups in self.pending:
            for copy in lookups:
                key = set_key(copy)
                parent.setdefault(key, key)
                other = first_key.setdefault(copy.line, key)
                parent[find(key)] = find(other)
        groups = {}
        for key in parent:
            groups.setdefault(find(key), []).append(key)
        return [sorted(keys) for keys in groups.values()]

    def replay(self, key, lines):
        """Every (final state, fetch counts over ``lines``) outcome of the phase for one set."""
        line_index = {line: position for position, line in enumerate(lines)}
        branches = {(state, (0,) * len(lines)) for state in self.possible(key)}
        for lookups in self.pending:
            held = {copy for copy in lookups if set_key(copy) == key}
            for copy in lookups:
                if copy not in held:
                    continue
                following = set()
                for state, counts in branches:
                    if copy in state:
                        following.add((state, counts))
                        continue
                    counts = list(counts)
                    counts[line_index[copy.line]] += 1
                    counts = tuple(counts)
                    if len(state) < self.ways:
                        following.add((state | {copy}, counts))
                        continue
                    victims = state - held
                    if not victims:
                        raise ValueError(f"one pass needs more than {self.ways} lines of set {key}")
                    for victim in victims:
                        following.add(((state - {victim}) | {copy}, counts))
                if len(following) > self.branch_limit:
                    raise UndecidedError(f"{len(following)} outcomes for set {key}")
                branches = following
        return branches

    def close(self, fetched):
        """End a phase with the Counter of line addresses that the block fetched; return the disagreements.

        Each set is replayed alone, and the outcomes of the sets of one group
        are then joined: an outcome is kept when some outcome of every other
        set of the group makes the summed fetches equal the observed ones.
        """
        problems = []
        fetched = Counter(fetched)
        named = set()
        for keys in self.components():
            lines = sorted({copy.line for lookups in self.pending for copy in lookups if set_key(copy) in keys})
            named.update(lines)
            observed = tuple(fetched.get(line, 0) for line in lines)
            outcomes = [self.replay(key, lines) for key in keys]

            def fits(total):
                return all(part <= limit for part, limit in zip(total, observed))

            def add(first, second):
                return tuple(a + b for a, b in zip(first, second))

            forward = [{(0,) * len(lines)}]
            for branches in outcomes:
                forward.append({add(total, counts) for total in forward[-1] for _, counts in branches if fits(add(total, counts))})
            backward = [{(0,) * len(lines)}]
            for branches in reversed(outcomes):
                backward.insert(0, {add(total, counts) for total in backward[0] for _, counts in branches if fits(add(total, counts))})
            if observed not in forward[-1]:
                problems.append(f"lines {[hex(line) for line in lines]} fetched {observed}, which no allowed victim choice gives")
                for key, branches in zip(keys, outcomes):
                    self.sets[key] = {state for state, _ in branches}
                continue
            for position, (key, branches) in enumerate(zip(keys, outcomes)):
                kept = set()
                for state, counts in branches:
                    for total in forward[position]:
                        rest = tuple(o - t - c for o, t, c in zip(observed, total, counts))
                        if rest in backward[position + 1]:
                            kept.add(state)
                            break
                self.sets[key] = kept
        # fetched again after an earlier phase, as another copy or after an eviction
        self.refetches += sum(count for line, count in fetched.items() if line in self.fetched_lines)
        self.fetched_lines.update(fetched)
        unexpected = sorted(line for line in fetched if line not in named)
        if unexpected:
            problems.append(f"lines {[hex(line) for line in unexpected]} fetched but looked up by no quad of the phase")
        self.pending = []
        return problems
