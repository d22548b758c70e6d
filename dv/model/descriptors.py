from dataclasses import dataclass, field

from .formats import element_size

TEXTURE_BYTES = 64
SAMPLER_BYTES = 32

TYPE_2D = 0
TYPE_2D_ARRAY = 1
TYPE_CUBE = 2

FILTER_POINT = 0
FILTER_BILINEAR = 1
FILTER_TRILINEAR = 2
FILTER_ANISOTROPIC = 3


def bits_of(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class TextureDescriptor:
    base: int = 0
    width: int = 1
    height: int = 1
    valid: bool = True
    fmt: int = 0
    kind: int = TYPE_2D
    levels: int = 1
    layers: int = 1
    layer_stride: int = 0
    level_offsets: list = field(default_factory=lambda: [0] * 15)

    @classmethod
    def unpack(cls, raw):
        value = int.from_bytes(raw[:TEXTURE_BYTES], "little")
        offsets = [0] + [bits_of(value, 128 + 24 * (k - 1), 24) for k in range(1, 15)]
        return cls(
            base=bits_of(value, 0, 32),
            width=bits_of(value, 32, 14) + 1,
            height=bits_of(value, 48, 14) + 1,
            valid=bool(bits_of(value, 63, 1)),
            fmt=bits_of(value, 64, 5),
            kind=bits_of(value, 72, 2),
            levels=bits_of(value, 76, 4),
            layers=bits_of(value, 80, 11) + 1,
            layer_stride=bits_of(value, 96, 32),
            level_offsets=offsets,
        )

    def pack(self):
        value = self.base & 0xFFFFFFFF
        value |= ((self.width - 1) & 0x3FFF) << 32
        value |= ((self.height - 1) & 0x3FFF) << 48
        value |= int(bool(self.valid)) << 63
        value |= (self.fmt & 0x1F) << 64
        value |= (self.kind & 3) << 72
        value |= (self.levels & 0xF) << 76
        value |= ((self.layers - 1) & 0x7FF) << 80
        value |= (self.layer_stride & 0xFFFFFFFF) << 96
        for k in range(1, 15):
            value |= (self.level_offsets[k] & 0xFFFFFF) << (128 + 24 * (k - 1))
        return value.to_bytes(TEXTURE_BYTES, "little")

    def check(self):
        """True when the descriptor passes every check of the specification."""
        if not self.valid or self.fmt > 10 or self.kind == 3:
            return False
        largest = max(self.width, self.height)
        if self.levels == 0 or self.levels > largest.bit_length():
            return False
        if self.kind == TYPE_CUBE and (self.width != self.height or self.layers != 6):
            return False
        return True

    def level_size(self, level):
        return max(1, self.width >> level), max(1, self.height >> level)

    def level_start(self, level, layer):
        offset = 0 if level == 0 else self.level_offsets[level]
        return (self.base * 256 + offset * 256 + layer * self.layer_stride * 256) % (1 << 40)

    def texel_address(self, level, layer, x, y):
        esize = element_size(self.fmt)
        level_width, _ = self.level_size(level)
        if self.fmt >= 7:
            ex, ey = x >> 2, y >> 2
            element_width = (level_width + 3) // 4
        else:
            ex, ey = x, y
            element_width = level_width
        tiles_per_row = (element_width + 3) // 4
        tile = (ey >> 2) * tiles_per_row + (ex >> 2)
        if esize == 4:
            offset = (ey & 3) * 16 + (ex & 3) * 4
        elif esize == 8:
            offset = (ey & 3) * 32 + (ex & 3) * 8
        else:
            offset = (((ey >> 1) & 1) * 2 + ((ex >> 1) & 1)) * 64 + ((ey & 1) * 2 + (ex & 1)) * 16
        return (self.level_start(level, layer) + tile * 16 * esize + offset) % (1 << 40)

    def line_coordinates(self, x, y):
        """Line coordinates (lx, ly) of a texel within its level."""
        esize = element_size(self.fmt)
        ex, ey = (x >> 2, y >> 2) if self.fmt >= 7 else (x, y)
        if esize == 4:
            return ex >> 2, ey >> 2
        if esize == 8:
            return ex >> 2, ey >> 1
        return ex >> 1, ey >> 1

    def level_bytes(self, level):
        esize = element_size(self.fmt)
        level_width, level_height = self.level_size(level)
        if self.fmt >= 7:
            level_width, level_height = (level_width + 3) // 4, (level_height + 3) // 4
        return ((level_width + 3) // 4) * ((level_height + 3) // 4) * 16 * esize


@dataclass
class SamplerDescriptor:
    filter: int = FILTER_BILINEAR
    probe_filter: int = 0
    max_probes: int = 1
    parameter_set: int = 0
    wrap_u: int = 0
    wrap_v: int = 0
    compare: bool = False
    compare_function: int = 0
    valid: bool = True
    lod_bias: int = 0
    min_lod: int = 0
    max_lod: int = 0xFFF
    border: tuple = (0, 0, 0, 0)

    @classmethod
    def unpack(cls, raw):
        value = int.from_bytes(raw[:SAMPLER_BYTES], "little")
        return cls(
            filter=bits_of(value, 0, 3),
            probe_filter=bits_of(value, 3, 2),
            max_probes=bits_of(value, 8, 4) + 1,
            parameter_set=bits_of(value, 12, 2),
            wrap_u=bits_of(value, 16, 3),
            wrap_v=bits_of(value, 20, 3),
            compare=bool(bits_of(value, 24, 1)),
            compare_function=bits_of(value, 25, 3),
            valid=bool(bits_of(value, 31, 1)),
            lod_bias=signed(bits_of(value, 32, 13), 13),
            min_lod=bits_of(value, 48, 12),
            max_lod=bits_of(value, 64, 12),
            border=tuple(bits_of(value, 128 + 32 * i, 32) for i in range(4)),
        )

    def pack(self):
        value = self.filter & 7
        value |= (self.probe_filter & 3) << 3
        value |= ((self.max_probes - 1) & 0xF) << 8
        value |= (self.parameter_set & 3) << 12
        value |= (self.wrap_u & 7) << 16
        value |= (self.wrap_v & 7) << 20
        value |= int(bool(self.compare)) << 24
        value |= (self.compare_function & 7) << 25
        value |= int(bool(self.valid)) << 31
        value |= (self.lod_bias & 0x1FFF) << 32
        value |= (self.min_lod & 0xFFF) << 48
        value |= (self.max_lod & 0xFFF) << 64
        for i in range(4):
            value |= (self.border[i] & 0xFFFFFFFF) << (128 + 32 * i)
        return value.to_bytes(SAMPLER_BYTES, "little")

    def check(self):
        if not self.valid or self.filter > 3 or self.probe_filter > 1:
            return False
        return self.wrap_u <= 3 and self.wrap_v <= 3


DESCRIPTOR_ENTRIES = 64
READ_SLOTS = 16


class DescriptorCache:
    """Look-up state of one descriptor kind, in request order.

    The cache is fully associative on the 8-bit index. A look-up of a held
    index hits, any other index is read. A read that fails leaves the index
    not held. When all entries are held, the specification leaves the entry
    to replace free except for the index of the previous quad, so the model
    replaces the least recently used one and sets ``replaced``; from then on
    its reads are one allowed outcome, not the only one, until the next
    invalidate or reset. Merging onto a read in flight depends on timing and
    is left to the tests, so a quad that follows a failed read is modelled
    as reading the index again.
    """

    def __init__(self):
        self.entries = {}
        self.reads = []
        self.failed = []
        self.replaced = False

    def clear(self):
        self.entries = {}
        self.replaced = False

    def copy(self):
        twin = DescriptorCache()
        twin.entries = dict(self.entries)
        twin.reads = list(self.reads)
        twin.failed = list(self.failed)
        twin.replaced = self.replaced
        return twin

    def holds(self, index):
        return index in self.entries

    def look_up(self, index, read):
        """(descriptor, failed) of index, with ``read()`` giving (descriptor, failed) from memory on a miss."""
        if index in self.entries:
            descriptor = self.entries.pop(index)
            self.entries[index] = descriptor
            return descriptor, False
        self.reads.append(index)
        descriptor, failed = read()
        if failed:
            self.failed.append(index)
            return None, True
        if len(self.entries) >= DESCRIPTOR_ENTRIES:
            # the least recently used entry is never the previous quad's index
            del self.entries[next(iter(self.entries))]
            self.replaced = True
        self.entries[index] = descriptor
        return descriptor, False
