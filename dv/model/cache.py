from dataclasses import dataclass, field

from .formats import element_size
from .memory import LINE_BYTES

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

    @property
    def all_hit(self):
        return not self.fills and not self.failed


class Residency:
    """Texel cache contents as (tag bank, set, line, element size) copies, each filled once until an invalidate.

    Valid only while no set of a tag bank needs more than its four ways,
    because the victim choice depends on reference counts that only the
    timing decides. A lookup that would need a fifth way raises
    EvictionError instead of predicting. A failed fill keeps its way and
    makes every quad that reads the copy an error until ``settle`` is called,
    which a test does once the failed fill has completed, after which the
    next lookup refetches.
    """

    def __init__(self, ways=WAYS):
        self.ways = ways
        self.copies = {}
        self.failing = {}
        self.fill_log = []

    def invalidate(self):
        self.copies.clear()

    def fail_next_fill(self, line, count=1):
        """The next ``count`` fills of line address ``line`` return an error."""
        self.failing[line] = self.failing.get(line, 0) + count

    def settle(self):
        for copy in [copy for copy, state in self.copies.items() if state == "failed"]:
            del self.copies[copy]

    def occupancy(self, copy):
        return sum(1 for other in self.copies if (other.group, other.tag_bank, other.set) == (copy.group, copy.tag_bank, copy.set))

    def access(self, trace):
        """Look up every copy that a quad reads, in lane order, and fill the misses."""
        result = Access()
        seen = set()
        for footprint in footprints(trace):
            for corner in sorted(footprint.copies):
                copy = footprint.copies[corner]
                if copy in seen:
                    continue
                seen.add(copy)
                state = self.copies.get(copy)
                if state is None:
                    if self.occupancy(copy) >= self.ways:
                        raise EvictionError(f"set {copy.set} of tag bank {copy.tag_bank} in group {copy.group} needs a fifth way for line {copy.line:#x}")
                    state = "valid"
                    if self.failing.get(copy.line, 0) > 0:
                        self.failing[copy.line] -= 1
                        state = "failed"
                    self.copies[copy] = state
                    self.fill_log.append(copy)
                    result.fills.append(copy)
                elif state == "valid":
                    result.hits.append(copy)
                if state == "failed":
                    result.failed.append(copy)
        return result
