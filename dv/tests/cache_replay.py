import bisect
import pickle
from dataclasses import dataclass, field, replace

from axi_memory import FILL_IDS
from cpt_tb import results_dir
from model.cache import WAYS, passes, set_key
from model.memory import LINE_BYTES, RESP_SLVERR

# edges from the last R beat of a fill to the earliest read and the earliest response of a quad that waits for it
# (Performance section)
FILL_TO_READ = 4
FILL_TO_RESPONSE = 13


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
class SetState:
    """One allowed state of one tag bank set.

    ``named`` holds the copies that a later pass looks up, as (copy, kind,
    end, free): kind "v" for a good fill and "f" for a failed one, end the
    edge of the fill's last beat, free the edge from which the way may be
    given to another copy. ``unnamed`` holds the free edges of the other
    ways. Edges before the current request edge become 0. ``matched`` holds
    the fills taken by fetches into this set and not yet retired,
    ``explained`` the error quads that saw a failed fill here, and ``before``
    and ``past``, per failed-fill end u, the last pass that looked up before
    u and the first pass after it that could have.
    """

    named: frozenset = frozenset()
    unnamed: tuple = ()
    matched: frozenset = frozenset()
    explained: frozenset = frozenset()
    before: tuple = ()
    past: tuple = ()


@dataclass
class Factor:
    """Sets replayed together. Their allowed state tuples are the union of ``terms``, each a product of one state
    set per set key."""

    keys: tuple
    terms: set


@dataclass
class Component:
    """Sets that copies of one line tie together, kept as independent factors and joined only while a fill is shared."""

    keys: tuple
    lines: set = field(default_factory=set)
    factors: list = field(default_factory=list)
    retired: set = field(default_factory=set)
    failure: str = None


class CacheReplay:
    """Every texel cache outcome of a stream that the placement and fill rules allow, against what the ports showed.

    Each pass looks up the copies that the Cache placement section names, in
    pass order. A copy is found until its way is given to another copy. A
    miss in a full set may give any way that the same pass does not look up
    and that is free by the miss's AR. A way is free once its own fill has
    ended and every pass that looked it up has read, and a pass reads no
    earlier than FILL_TO_READ edges after the last beat of every fill that
    it found, in any set. The miss itself is looked up no earlier than the
    free edge of the way it takes. A failed fill is found, and its quads see
    the error, by lookups before its last beat, and a lookup after it
    fetches the line again. Lookup times are not seen at the ports, so they
    are bounded by the quad's request and response edges and kept monotone
    over passes.
    Each fetch takes a fill of its line whose AR follows the quad's request
    and whose last beat comes at least FILL_TO_RESPONSE edges before the
    quad's response, as does a failed fill that a quad sees, and every fill
    must be taken once.

    The specification does not say that passes read in request order, so a
    pass's read is bounded by its own fills only, and the least bound over
    the outcomes of each group of sets is used, because the sets are
    replayed apart. Edges before the current request edge become 0, which
    may drop a bound that ends within FILL_TO_READ edges of it.

    Each set is replayed on its own. Sets that two fetches may share a fill
    between are replayed together, as a union of products of their state
    sets, and split again when a set's states no longer depend on the
    others. At the end the sets are joined on the error flags and on one
    monotone order of lookups against the failed-fill ends.
    """

    def __init__(self, quads, fills, ways=WAYS, branch_limit=20000, join_limit=200000):
        self.quads = list(quads)
        self.fills = sorted(fills, key=lambda fill: fill.ar)
        self.ways = ways
        self.branch_limit = branch_limit
        self.join_limit = join_limit
        self.problems = []
        self.peak_branches = 0
        self.joined_sets = 0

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
        self.component_of_set = {}
        for root, keys in members.items():
            keys.sort()
            component = Component(tuple(keys))
            component.factors = [Factor((key,), {(frozenset({SetState()}),)}) for key in keys]
            self.components[root] = component
            for key in keys:
                self.component_of_set[key] = component
        self.component_of_line = {line: self.component_of_set[key] for line, key in first_set.items()}
        for line, component in self.component_of_line.items():
            component.lines.add(line)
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

    # constraints on the lookup order

    def _looked_before(self, state, number, end):
        """The lookup of pass ``number`` came no later than ``end``."""
        past = dict(state.past)
        if past.get(end, number + 1) <= number:
            return None
        before = dict(state.before)
        before[end] = number
        return replace(state, before=tuple(sorted(before.items())))

    def _looked_after(self, state, number, end, accept):
        """The lookup of pass ``number`` came no earlier than ``end``.

        The bound is kept, for each failed-fill end u below ``end``, as the first pass at or after this one that could
        have looked that fill up before u, because only those passes can contradict it.
        """
        past = dict(state.past)
        before = dict(state.before)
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
        return replace(state, past=tuple(sorted(past.items())))

    # one lookup

    def _fetch(self, state, copy, held, number, quad, retired):
        """Every (state, fill failed) in which ``copy`` is fetched into its set.

        The miss is looked up before its fill's AR and after the victim is free, so a victim must be free by that edge,
        and the lookup comes no earlier than the victim's free edge.
        """
        results = []
        for fill_number in self.fills_of_line.get(copy.line, ()):
            fill = self.fills[fill_number]
            if fill_number in state.matched or fill_number in retired or not quad.accept <= fill.ar:
                continue
            if fill.end + FILL_TO_RESPONSE > quad.first_valid:
                continue
            victims = [None]
            if len(state.named) + len(state.unnamed) >= self.ways:
                victims = [("named", entry) for entry in state.named if entry[0] not in held and entry[3] <= fill.ar]
                victims += [("unnamed", free) for free in sorted(set(state.unnamed)) if free <= fill.ar]
            entry = (copy, "f" if fill.failed else "v", fill.end, fill.end)
            for victim in victims:
                base = state
                named, unnamed = state.named, state.unnamed
                if victim is not None:
                    kind, old = victim
                    if kind == "named":
                        named = named - {old}
                        free = old[3]
                    else:
                        position = unnamed.index(old)
                        unnamed = unnamed[:position] + unnamed[position + 1:]
                        free = old
                    if free > quad.accept:
                        base = self._looked_after(state, number, free, quad.accept)
                        if base is None:
                            continue
                results.append((replace(base, named=named | {entry}, unnamed=unnamed, matched=state.matched | {fill_number}),
                                fill.failed))
        return results

    def _lookup(self, state, copy, held, number, quad, retired):
        """Every (state, saw a failed fill) that one lookup can give."""
        entry = next((entry for entry in state.named if entry[0] == copy), None)
        if entry is None:
            return self._fetch(state, copy, held, number, quad, retired)
        _, kind, end, free = entry
        if kind == "v":
            return [(state, False)]
        results = []
        if end >= quad.accept and end + FILL_TO_RESPONSE <= quad.first_valid:
            seen = self._looked_before(state, number, end)
            if seen is not None:
                results.append((seen, True))
        if end <= quad.first_valid:
            after = self._looked_after(state, number, end, quad.accept)
            if after is not None:
                after = replace(after, named=after.named - {entry}, unnamed=tuple(sorted(after.unnamed + (free,))))
                results.extend(self._fetch(after, copy, held, number, quad, retired))
        return results

    def _settle(self, state, number, accept):
        """Copies that no later pass looks up become unnamed ways, and edges before ``accept`` become 0."""
        keep = set()
        frees = [0 if free < accept else free for free in state.unnamed]
        for copy, kind, end, free in state.named:
            end = 0 if end < accept else end
            free = 0 if free < accept else free
            if self.last_use.get(copy, -1) <= number or (kind == "f" and end == 0):
                frees.append(free)
            else:
                keep.add((copy, kind, end, free))
        return replace(state, named=frozenset(keep), unnamed=tuple(sorted(frees)))

    # factors

    def _simplify(self, terms):
        """Terms that differ in one set only become one term."""
        terms = {term for term in terms if all(term)}
        changed = True
        while changed and len(terms) > 1:
            changed = False
            for position in range(len(next(iter(terms)))):
                groups = {}
                for term in terms:
                    groups.setdefault(term[:position] + term[position + 1:], []).append(term)
                if any(len(group) > 1 for group in groups.values()):
                    terms = {rest[:position] + (frozenset().union(*(term[position] for term in group)),) + rest[position:]
                             for rest, group in groups.items()}
                    changed = True
        return terms

    def _check_size(self, factor, where):
        size = sum(len(states) for term in factor.terms for states in term)
        self.peak_branches = max(self.peak_branches, size)
        if size > self.branch_limit or len(factor.terms) > self.branch_limit:
            raise UndecidedError(f"{size} states in {len(factor.terms)} terms of sets {factor.keys} {where}")

    def _merge(self, component, factors):
        keys = tuple(key for factor in factors for key in factor.keys)
        terms = {()}
        for factor in factors:
            terms = {left + right for left in terms for right in factor.terms}
        merged = Factor(keys, terms)
        self._check_size(merged, "joined on a shared fill")
        component.factors = [factor for factor in component.factors if all(factor is not other for other in factors)] + [merged]
        self.joined_sets = max(self.joined_sets, len(keys))
        return merged

    def _split(self, component, factor):
        """Split off every set whose states are the same in every term."""
        keys, terms = list(factor.keys), set(factor.terms)
        parts = []
        position = 0
        while len(keys) > 1 and position < len(keys):
            if len({term[position] for term in terms}) == 1:
                parts.append(Factor((keys[position],), {(next(iter(terms))[position],)}))
                keys.pop(position)
                terms = {term[:position] + term[position + 1:] for term in terms}
            else:
                position += 1
        if parts:
            component.factors = [other for other in component.factors if other is not factor] + parts + [Factor(tuple(keys), terms)]

    def _retire(self, component, accept):
        """Fills of the component's lines with an AR before ``accept`` belong to earlier quads, so each must be taken once."""
        due = sorted(number for line in component.lines for number in self.fills_of_line.get(line, ())
                     if self.fills[number].ar < accept and number not in component.retired)
        for number in due:
            component.retired.add(number)
            takers = [factor for factor in component.factors
                      if any(number in state.matched for term in factor.terms for states in term for state in states)]
            fill = self.fills[number]
            if not takers:
                component.failure = (f"sets {component.keys}: the fill of line {fill.line:#x} at AR edge {fill.ar} was taken by no "
                                     f"allowed lookup before edge {accept}")
                return
            factor = takers[0] if len(takers) == 1 else self._merge(component, takers)
            kept = set()
            for term in factor.terms:
                taking = [frozenset(replace(state, matched=state.matched - {number}) for state in states if number in state.matched)
                          for states in term]
                leaving = [frozenset(state for state in states if number not in state.matched) for states in term]
                for position in range(len(term)):
                    kept.add(tuple(taking[position] if other == position else leaving[other] for other in range(len(term))))
            factor.terms = self._simplify(kept)
            if not factor.terms:
                component.failure = f"sets {component.keys}: the fill of line {fill.line:#x} at AR edge {fill.ar} cannot be taken exactly once"
                return
            self._split(component, factor)

    # the stream

    def run(self):
        for number, (index, lookups) in enumerate(self.passes):
            quad = self.quads[index]
            held = set(lookups)
            by_component = {}
            for copy in lookups:
                by_component.setdefault(id(self.component_of_set[set_key(copy)]), []).append(copy)
            work = []
            for copies in by_component.values():
                component = self.component_of_set[set_key(copies[0])]
                if component.failure is not None:
                    continue
                self._retire(component, quad.accept)
                if component.failure is not None:
                    continue
                for factor in component.factors:
                    copies_at = [[copy for copy in copies if set_key(copy) == key] for key in factor.keys]
                    if any(copies_at):
                        work.append((component, factor, copies_at))

            # the pass reads once, after every fill that it found in any set, so each factor's least such end bounds the
            # read of all its ways
            looked = [self._look(factor, copies_at, held, number, index, quad, component.retired)
                      for component, factor, copies_at in work]
            read = FILL_TO_READ + max([0] + [floor for _, floor in looked])
            for (component, factor, copies_at), (terms, _) in zip(work, looked):
                if component.failure is None:
                    self._finish(component, factor, copies_at, terms, read, number, index, quad)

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

    def _look(self, factor, copies_at, held, number, index, quad, retired):
        """This pass's lookups in the sets of one factor: per term the reachable (state, own floor) pairs of each set
        that the pass looks up, where the own floor is the latest end of the fills that the pass found in that set, and
        the least latest end over the factor's outcomes."""
        outcomes = {}

        def step(state, copies):
            results = [state]
            for copy in copies:
                grown = []
                for current in results:
                    for following, seen in self._lookup(current, copy, held, number, quad, retired):
                        if seen:
                            if not quad.error:
                                continue
                            following = replace(following, explained=following.explained | {index})
                        grown.append(following)
                results = grown
            return frozenset((current, max([0] + [entry[2] for entry in current.named if entry[0] in copies])) for current in results)

        terms = []
        least = None
        for term in factor.terms:
            looked = []
            floor = 0
            for position, states in enumerate(term):
                if copies_at[position]:
                    reached = frozenset().union(*(outcomes.setdefault((position, state), step(state, copies_at[position]))
                                                  for state in states))
                    if not reached:
                        looked = None
                        break
                    floor = max(floor, min(own for _, own in reached))
                    looked.append(reached)
                else:
                    looked.append(states)
            if looked is None:
                continue
            terms.append(looked)
            least = floor if least is None else min(least, floor)
        return terms, least or 0

    def _finish(self, component, factor, copies_at, terms, read, number, index, quad):
        """The ways that the pass holds stay taken until it reads, then the states settle."""
        settled = {}

        def finish(position, state, own):
            floor = max(read, FILL_TO_READ + own)
            copies = copies_at[position]
            named = frozenset((c, kind, end, max(free, floor)) if c in copies else (c, kind, end, free) for c, kind, end, free in state.named)
            return self._settle(replace(state, named=named), number, quad.accept)

        updated = set()
        for looked in terms:
            row = []
            for position, states in enumerate(looked):
                if copies_at[position]:
                    done = []
                    for state, own in states:
                        if (position, state) not in settled:
                            settled[(position, state)] = finish(position, state, own)
                        done.append(settled[(position, state)])
                    states = frozenset(done)
                row.append(states)
            updated.add(tuple(row))
        factor.terms = self._simplify(updated)
        self._check_size(factor, f"at quad {index}")
        if not factor.terms:
            component.failure = self._describe(factor.keys, index, quad, [copy for copies in copies_at for copy in copies])

    def _describe(self, keys, index, quad, copies):
        lines = sorted({copy.line for copy in copies})
        fills = [(hex(self.fills[number].line), self.fills[number].ar, self.fills[number].end, self.fills[number].failed)
                 for line in lines for number in self.fills_of_line.get(line, ())]
        return (f"sets {keys}: quad {index} (request edge {quad.accept}, response edge {quad.first_valid}, error {int(quad.error)}) "
                f"looks up {[(copy.tag_bank, hex(copy.line)) for copy in copies]}, and no allowed outcome fits the fills "
                f"of those lines (line, AR edge, last-beat edge, failed): {fills}")

    @staticmethod
    def _combine(left, right):
        before = dict(left[1])
        for u, number in right[1]:
            before[u] = max(before.get(u, -1), number)
        past = dict(left[2])
        for u, number in right[2]:
            past[u] = min(past.get(u, number), number)
        return left[0] | right[0], tuple(sorted(before.items())), tuple(sorted(past.items()))

    def _join(self):
        """One state tuple per factor that together explain every error quad with one monotone lookup order."""
        required = frozenset(index for index, quad in enumerate(self.quads) if quad.error)
        summaries = []
        for component in self.components.values():
            for factor in component.factors:
                distinct = set()
                for term in factor.terms:
                    combined = {(frozenset(), (), ())}
                    for states in term:
                        own = {(state.explained, state.before, state.past) for state in states}
                        combined = {self._combine(left, right) for left in combined for right in own}
                        if len(combined) > self.join_limit:
                            raise UndecidedError(f"{len(combined)} error and order outcomes of sets {factor.keys}")
                    distinct |= combined
                if distinct != {(frozenset(), (), ())}:
                    summaries.append(sorted(distinct, key=repr))
        summaries.sort(key=len)
        visited = [0]

        def search(position, explained, before, past):
            visited[0] += 1
            if visited[0] > self.join_limit:
                raise UndecidedError(f"joining {len(summaries)} sets took more than {self.join_limit} steps")
            if any(before[u] >= past[u] for u in before if u in past):
                return False
            if position == len(summaries):
                return explained == required
            for branch_explained, branch_before, branch_past in summaries[position]:
                merged_before = dict(before)
                for u, number in branch_before:
                    merged_before[u] = max(merged_before.get(u, -1), number)
                merged_past = dict(past)
                for u, number in branch_past:
                    merged_past[u] = min(merged_past.get(u, number), number)
                if search(position + 1, explained | branch_explained, merged_before, merged_past):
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
