import bisect
import pickle
from dataclasses import dataclass, field

from axi_memory import FILL_IDS
from cpt_tb import results_dir
from model.cache import passes, set_key
from model.memory import LINE_BYTES, RESP_SLVERR

# ways of a tag bank set, from the architecture (the specification does not state them)
WAYS = 4


class UndecidedError(Exception):
    """The outcomes that the rules allow grew past the branch limit, so the stream cannot be checked."""


@dataclass(frozen=True)
class ObservedQuad:
    trace: object
    accept: int
    first_valid: int
    error: bool


@dataclass(frozen=True)
class ObservedFill:
    ar: int
    line: int
    end: int
    failed: bool


@dataclass(frozen=True)
class Branch:
    """One allowed state of a component (the tag bank sets that copies of one line tie together).

    ``banks`` holds per tag bank set the named copies as (copy, kind, end) and the
    ends of the unnamed ways. kind is "v" for a good fill and "f" for a failed
    one, end is the edge of the fill's last beat (0 once no later lookup can
    come before it). A way is unnamed once no later pass looks up its copy.
    ``matched`` holds the fills given to fetches of this branch and not yet
    retired. ``explained`` holds the error quads that saw a failed fill here.
    ``before`` and ``past`` record, per failed-fill end u, the last pass that
    looked up before u and the first pass known to look up after u.
    """

    banks: tuple
    matched: frozenset = frozenset()
    explained: frozenset = frozenset()
    before: tuple = ()
    past: tuple = ()


@dataclass
class Component:
    key: tuple
    lines: set = field(default_factory=set)
    branches: set = None
    retired: set = field(default_factory=set)
    failure: str = None


class CacheReplay:
    """Every texel cache outcome of a stream that the placement and fill rules allow, against what the ports showed.

    Each pass looks up the copies that the Cache placement section names, in
    pass order. A copy is found until its way is given to another copy. A
    miss in a full set may give any way that the same pass does not look up
    and whose fill has ended, because which passes still hold a line depends
    on timing. A failed fill is found, and its quads see the error, by
    lookups before its last beat, and a lookup after it fetches the line
    again. Lookup times are not seen at the ports, so they are bounded by the
    quad's request and response edges and kept monotone over passes. Each
    fetch takes a fill of its line whose AR lies between those edges, and
    every fill must be taken once.

    The rules allow more than the block can do in two places, so the check
    may accept an outcome that no timing gives: a way is taken as free of
    holders once no copy of the same pass uses it, and the end of a victim's
    fill bounds only the response edge of the quad that replaced it, not the
    order of lookups against failed-fill ends.

    Tag bank sets are replayed per component (the sets that copies of one
    line tie together, replayed jointly), and the components are then joined
    on the error flags and on the order of lookups against failed-fill ends.
    """

    def __init__(self, quads, fills, ways=WAYS, branch_limit=20000, join_limit=200000):
        self.quads = list(quads)
        self.fills = sorted(fills, key=lambda fill: fill.ar)
        self.ways = ways
        self.branch_limit = branch_limit
        self.join_limit = join_limit
        self.problems = []
        self.peak_branches = 0

        # passes in order, with the last pass that looks up each copy
        self.passes = []
        for index, quad in enumerate(self.quads):
            if quad.trace is None or (quad.trace.error and not quad.trace.lanes):
                continue
            for lookups in passes(quad.trace):
                self.passes.append((index, lookups))
        self.last_use = {}
        parent = {}

        def find(key):
            while parent[key] != key:
                parent[key] = parent[parent[key]]
                key = parent[key]
            return key

        first_set = {}
        for number, (_, lookups) in enumerate(self.passes):
            for copy in lookups:
                self.last_use[copy] = number
                key = set_key(copy)
                parent.setdefault(key, key)
                other = first_set.setdefault(copy.line, key)
                parent[find(key)] = find(other)
        members = {}
        for key in parent:
            members.setdefault(find(key), []).append(key)
        self.components = {}
        self.place = {}
        for root, keys in members.items():
            keys.sort()
            component = Component(tuple(keys))
            self.components[root] = component
            for position, key in enumerate(keys):
                self.place[key] = (root, position)
        self.component_of_line = {line: self.place[key][0] for line, key in first_set.items()}
        for line, root in self.component_of_line.items():
            self.components[root].lines.add(line)
        self.fills_of_line = {}
        for number, fill in enumerate(self.fills):
            self.fills_of_line.setdefault(fill.line, []).append(number)
        self.failure_ends = sorted({fill.end for fill in self.fills if fill.failed})
        # passes that can look up a failed fill before its end; a bound past an end matters only against them
        readers = {}
        for number, (index, lookups) in enumerate(self.passes):
            for line in {copy.line for copy in lookups}:
                readers.setdefault(line, []).append((self.quads[index].accept, number))
        self.before_candidates = {}
        for fill in self.fills:
            if fill.failed:
                self.before_candidates[fill.end] = [number for accept, number in readers.get(fill.line, ()) if accept <= fill.end]
        for component in self.components.values():
            component.branches = {Branch(tuple((frozenset(), ()) for _ in component.key))}

    # constraints

    @staticmethod
    def _get(pairs, u):
        for key, value in pairs:
            if key == u:
                return value
        return None

    def _looked_before(self, branch, number, end):
        """The lookup of pass ``number`` came no later than ``end``."""
        past = self._get(branch.past, end)
        if past is not None and past <= number:
            return None
        before = tuple(sorted((key, value) for key, value in branch.before if key != end)) + ((end, number),)
        return Branch(branch.banks, branch.matched, branch.explained, tuple(sorted(before)), branch.past)

    def _looked_after(self, branch, number, end, accept):
        """The lookup of pass ``number`` came no earlier than ``end``.

        The bound is kept, for each failed-fill end u below ``end``, as the first pass at or after this one that could
        have looked that fill up before u, because only those passes can contradict it.
        """
        past = dict(branch.past)
        before = dict(branch.before)
        for u in self.failure_ends:
            if u >= end:
                break
            if u < accept or u in past:
                continue
            candidates = self.before_candidates.get(u, ())
            position = bisect.bisect_left(candidates, number)
            if position == len(candidates):
                continue
            if before.get(u, -1) >= candidates[position]:
                return None
            past[u] = candidates[position]
        return Branch(branch.banks, branch.matched, branch.explained, branch.before, tuple(sorted(past.items())))

    # one pass

    def _retire(self, component, accept):
        """Fills of the component's lines with an AR before ``accept`` belong to earlier quads, so each must be taken."""
        due = set()
        for line in component.lines:
            for number in self.fills_of_line.get(line, ()):
                if self.fills[number].ar < accept and number not in component.retired:
                    due.add(number)
        if not due:
            return
        component.retired |= due
        kept = set()
        for branch in component.branches:
            if due <= branch.matched:
                kept.add(Branch(branch.banks, branch.matched - due, branch.explained, branch.before, branch.past))
        if not kept and component.failure is None:
            lines = sorted({self.fills[number].line for number in due})
            component.failure = (f"set {component.key}: fills of lines {[hex(line) for line in lines]} at AR edges "
                                 f"{sorted(self.fills[number].ar for number in due)} were taken by no allowed lookup before edge {accept}")
        component.branches = kept

    def _fetch(self, branch, bank, copy, held, number, quad):
        """Every branch in which ``copy`` is fetched into its set (position ``bank`` of the component) by pass ``number``.

        The miss is looked up before its fill's AR, so a victim must be free by that edge.
        """
        named, unnamed = branch.banks[bank]
        retired = self.components[self.place[set_key(copy)][0]].retired
        results = []
        for fill_number in self.fills_of_line.get(copy.line, ()):
            fill = self.fills[fill_number]
            if fill_number in branch.matched or fill_number in retired or not quad.accept <= fill.ar <= quad.first_valid:
                continue
            victims = [None]
            if len(named) + len(unnamed) >= self.ways:
                victims = [("named", entry) for entry in named if entry[0] not in held and entry[3] <= fill.ar]
                victims += [("unnamed", free) for free in sorted(set(unnamed)) if free <= fill.ar]
            entry = (copy, "f" if fill.failed else "v", fill.end, fill.end)
            for victim in victims:
                new_named, new_unnamed = named, unnamed
                if victim is not None:
                    kind, old = victim
                    if kind == "named":
                        new_named = named - {old}
                    else:
                        position = unnamed.index(old)
                        new_unnamed = unnamed[:position] + unnamed[position + 1:]
                banks = list(branch.banks)
                banks[bank] = (new_named | {entry}, new_unnamed)
                results.append((Branch(tuple(banks), branch.matched | {fill_number}, branch.explained, branch.before, branch.past),
                                fill.failed))
        return results

    def _lookup(self, branch, copy, held, number, quad):
        """Every (branch, saw a failed fill) that one lookup can give."""
        bank = self.place[set_key(copy)][1]
        named, _ = branch.banks[bank]
        entry = next((entry for entry in named if entry[0] == copy), None)
        if entry is None:
            return self._fetch(branch, bank, copy, held, number, quad)
        _, kind, end, free = entry
        if kind == "v":
            return [(branch, False)]
        results = []
        if end >= quad.accept:
            seen = self._looked_before(branch, number, end)
            if seen is not None:
                results.append((seen, True))
        if end <= quad.first_valid:
            after = self._looked_after(branch, number, end, quad.accept)
            if after is not None:
                banks = list(after.banks)
                banks[bank] = (named - {entry}, tuple(sorted(banks[bank][1] + (free,))))
                after = Branch(tuple(banks), after.matched, after.explained, after.before, after.past)
                results.extend(self._fetch(after, bank, copy, held, number, quad))
        return results

    def _hold(self, branch, copies):
        """A pass reads the data of the fills it found, so its ways stay taken at least until the last of them ends.
        Only the fills of this component are known here, which gives a lower bound."""
        ends = []
        for copy in copies:
            bank = self.place[set_key(copy)][1]
            ends.extend(entry[2] for entry in branch.banks[bank][0] if entry[0] == copy)
        floor = max([0] + ends)
        banks = list(branch.banks)
        for copy in copies:
            bank = self.place[set_key(copy)][1]
            named, unnamed = banks[bank]
            banks[bank] = (frozenset((c, kind, end, max(free, floor)) if c == copy else (c, kind, end, free)
                                     for c, kind, end, free in named), unnamed)
        return Branch(tuple(banks), branch.matched, branch.explained, branch.before, branch.past)

    def _settle(self, branch, number, accept):
        """Copies that no later pass looks up become unnamed ways, and edges before ``accept`` become 0."""
        banks = []
        for named, unnamed in branch.banks:
            keep = set()
            frees = [0 if free < accept else free for free in unnamed]
            for copy, kind, end, free in named:
                end = 0 if end < accept else end
                free = 0 if free < accept else free
                if self.last_use.get(copy, -1) <= number or (kind == "f" and end == 0):
                    frees.append(free)
                else:
                    keep.add((copy, kind, end, free))
            banks.append((frozenset(keep), tuple(sorted(frees))))
        return Branch(tuple(banks), branch.matched, branch.explained, branch.before, branch.past)

    def run(self):
        for number, (index, lookups) in enumerate(self.passes):
            quad = self.quads[index]
            held = set(lookups)
            by_component = {}
            for copy in lookups:
                by_component.setdefault(self.place[set_key(copy)][0], []).append(copy)
            for key, copies in by_component.items():
                component = self.components[key]
                if component.failure is not None:
                    continue
                self._retire(component, quad.accept)
                if component.failure is not None:
                    continue
                following = set()
                for branch in component.branches:
                    steps = [(branch, False)]
                    for copy in copies:
                        steps = [(result, saw or seen) for current, saw in steps
                                 for result, seen in self._lookup(current, copy, held, number, quad)]
                    for result, saw in steps:
                        if saw and not quad.error:
                            continue
                        if saw:
                            result = Branch(result.banks, result.matched, result.explained | {index}, result.before, result.past)
                        following.add(self._settle(self._hold(result, copies), number, quad.accept))
                if len(following) > self.branch_limit:
                    raise UndecidedError(f"{len(following)} outcomes of set {key} at quad {index}")
                self.peak_branches = max(self.peak_branches, len(following))
                if not following:
                    component.failure = self._describe(key, index, quad, copies)
                component.branches = following

        # every fill must have been taken
        for component in self.components.values():
            if component.failure is None:
                self._retire(component, float("inf"))
            if component.failure is not None:
                self.problems.append(component.failure)
        looked_up = set(self.component_of_line)
        stray = sorted({fill.line for fill in self.fills if fill.line not in looked_up})
        if stray:
            self.problems.append(f"lines {[hex(line) for line in stray]} were fetched but looked up by no quad")
        if not self.problems:
            self._join()
        return self.problems

    def _describe(self, key, index, quad, copies):
        lines = sorted({copy.line for copy in copies})
        fills = [(hex(self.fills[number].line), self.fills[number].ar, self.fills[number].end, self.fills[number].failed)
                 for line in lines for number in self.fills_of_line.get(line, ())]
        return (f"set {key}: quad {index} (request edge {quad.accept}, response edge {quad.first_valid}, error {int(quad.error)}) "
                f"looks up {[(copy.tag_bank, hex(copy.line)) for copy in copies]}, and no allowed outcome fits the fills "
                f"of those lines (line, AR edge, last-beat edge, failed): {fills}")

    def _join(self):
        """One branch per component that together explain every error quad with one monotone lookup order."""
        required = frozenset(index for index, quad in enumerate(self.quads) if quad.error)
        summaries = []
        for component in self.components.values():
            distinct = {(branch.explained, branch.before, branch.past) for branch in component.branches}
            if distinct != {(frozenset(), (), ())}:
                summaries.append(sorted(distinct, key=repr))
        summaries.sort(key=len)
        visited = [0]

        def consistent(before, past):
            return all(before[u] < past[u] for u in before if u in past)

        def search(position, explained, before, past):
            visited[0] += 1
            if visited[0] > self.join_limit:
                raise UndecidedError(f"joining {len(summaries)} sets took more than {self.join_limit} steps")
            if position == len(summaries):
                return explained == required
            for branch_explained, branch_before, branch_past in summaries[position]:
                merged_before = dict(before)
                for u, number in branch_before:
                    merged_before[u] = max(merged_before.get(u, -1), number)
                merged_past = dict(past)
                for u, number in branch_past:
                    merged_past[u] = min(merged_past.get(u, number), number)
                if consistent(merged_before, merged_past) and search(position + 1, explained | branch_explained,
                                                                     merged_before, merged_past):
                    return True
            return False

        unexplained = required - frozenset().union(*(explained for summary in summaries for explained, _, _ in summary))
        if unexplained:
            self.problems.append(f"quads {sorted(unexplained)} returned an error but read no copy of a failed fill in any allowed outcome")
        elif not search(0, frozenset(), {}, {}):
            self.problems.append("no single order of lookups gives every set's outcome together with the error flags seen")


def observed_stream(tb, completed_from=0, bursts_from=0):
    """The quads answered and the line fills read since the given positions of the testbench's logs."""
    quads = [ObservedQuad(done.trace, done.accept_cycle, done.first_valid_cycle, bool(done.response.error))
             for done in tb.scoreboard.completed[completed_from:]]
    fills = []
    for burst in tb.axi.bursts[bursts_from:]:
        if burst.arid not in FILL_IDS:
            continue
        assert burst.last_sampled is not None, f"fill of {burst.address:#x} on id {burst.arid} never ended"
        failed = any(response >= RESP_SLVERR for response in burst.responses)
        fills.append(ObservedFill(burst.accept_cycle, burst.address // LINE_BYTES, burst.last_sampled, failed))
    return quads, fills


def save_stream(name, quads, fills):
    """Keep the observations beside the results, so that a failing replay can be rerun without the simulator."""
    with open(results_dir() / f"{name}.stream.pickle", "wb") as handle:
        pickle.dump((quads, fills), handle)
