import copy
from dataclasses import dataclass, field

from .descriptors import (
    DescriptorCache,
    FILTER_ANISOTROPIC,
    FILTER_POINT,
    FILTER_TRILINEAR,
    SAMPLER_BYTES,
    TEXTURE_BYTES,
    TYPE_2D_ARRAY,
    TYPE_CUBE,
    SamplerDescriptor,
    TextureDescriptor,
)
from .cube import CubeLane, cube_lane, fold_probe, fold_texel
from .cube import axis_texels as cube_axis_texels
from .formats import FORMAT_R32F, decode_texel, element_size
from .fp import (
    F16_INF,
    F16_QNAN,
    f16_is_inf,
    f16_is_nan,
    f16_round_scaled,
    f16_units,
    f32_bits,
    f16_from_float,
    fp32_sub,
)
from .feline import anisotropic_setup, single_probe
from .lod import final_lod, raw_lod, select_level
from .probe import PROBE_GAUSSIAN, axis_weights, probe_position
from .memory import LINE_BYTES, Memory
from .texel import axis_texels, layer_index
from .texel_values import border_channels, depth_result, filter_single, single_lane, visibility

REG_ID = 0x000
REG_TEX_BASE = 0x004
REG_SMP_BASE = 0x008
REG_INVALIDATE = 0x00C
REG_STATUS = 0x010
REG_ERROR = 0x014
REG_PARAM = 0x020

ID_VALUE = 0x43505401
PARAM_RESET = (0x9264A4F8, 0x95C534F8, 0x10040100, 0x10040100)

INVALIDATE_TEXTURES = 1
INVALIDATE_SAMPLERS = 2
INVALIDATE_TEXELS = 4

ERROR_TEX_READ = 1 << 0
ERROR_SMP_READ = 1 << 1
ERROR_TEX_INVALID = 1 << 2
ERROR_SMP_INVALID = 1 << 3
ERROR_FILL = 1 << 4

LANES = 4


def lane_field(values):
    """Pack four 32-bit lane values into one 128-bit port value."""
    return sum((int(v) & 0xFFFFFFFF) << (32 * i) for i, v in enumerate(values))


def lane_values(port_value):
    return tuple((port_value >> (32 * i)) & 0xFFFFFFFF for i in range(LANES))


def as_f32_lanes(values):
    if values is None:
        return (0, 0, 0, 0)
    if isinstance(values, (int, float)):
        values = [values] * LANES
    return tuple(f32_bits(float(v)) for v in values)


@dataclass
class Request:
    u: tuple = (0, 0, 0, 0)
    v: tuple = (0, 0, 0, 0)
    r: tuple = (0, 0, 0, 0)
    deriv_explicit: bool = False
    dudx: tuple = (0, 0, 0, 0)
    dvdx: tuple = (0, 0, 0, 0)
    drdx: tuple = (0, 0, 0, 0)
    dudy: tuple = (0, 0, 0, 0)
    dvdy: tuple = (0, 0, 0, 0)
    drdy: tuple = (0, 0, 0, 0)
    lod_explicit: bool = False
    lod: int = 0
    tex: int = 0
    smp: int = 0
    ref: tuple = (0, 0, 0, 0)
    tag: int = 0

    @classmethod
    def from_floats(cls, u, v, r=None, tex=0, smp=0, tag=0, lod=0.0, lod_explicit=False,
                    dudx=None, dvdx=None, dudy=None, dvdy=None, drdx=None, drdy=None, ref=None):
        """Build a request from Python floats (per lane lists or one value for all lanes)."""
        explicit = dudx is not None or dvdx is not None or dudy is not None or dvdy is not None
        return cls(
            u=as_f32_lanes(u),
            v=as_f32_lanes(v),
            r=as_f32_lanes(r),
            deriv_explicit=explicit,
            dudx=as_f32_lanes(dudx),
            dvdx=as_f32_lanes(dvdx),
            drdx=as_f32_lanes(drdx),
            dudy=as_f32_lanes(dudy),
            dvdy=as_f32_lanes(dvdy),
            drdy=as_f32_lanes(drdy),
            lod_explicit=lod_explicit,
            lod=f16_from_float(lod),
            tex=tex,
            smp=smp,
            ref=as_f32_lanes(ref),
            tag=tag,
        )


@dataclass(frozen=True)
class Response:
    lanes: tuple
    error: bool
    tag: int

    @property
    def data(self):
        value = 0
        for lane, channels in enumerate(self.lanes):
            for channel, half in enumerate(channels):
                value |= (half & 0xFFFF) << (64 * lane + 16 * channel)
        return value

    @classmethod
    def from_port(cls, data, error, tag):
        lanes = tuple(tuple((data >> (64 * lane + 16 * channel)) & 0xFFFF for channel in range(4)) for lane in range(LANES))
        return cls(lanes=lanes, error=bool(error), tag=tag)

    def describe(self):
        if self.error:
            return f"tag={self.tag:#05x} error data={self.data:#066x}"
        lanes = " ".join("(" + ",".join(f"{h:04x}" for h in channels) + ")" for channels in self.lanes)
        return f"tag={self.tag:#05x} ok {lanes}"


@dataclass
class TexelRead:
    lane: int
    k: int
    level: int
    x: int
    y: int
    address: int
    weight: int
    channels: tuple = ()
    probe: int = 0
    layer: int = 0


@dataclass
class LaneTrace:
    lod_raw: int = 0
    lod: int = 0
    lod_clamped: int = 0
    level: int = 0
    blend: int = 0
    layer: int = 0
    texels: list = field(default_factory=list)
    border: list = field(default_factory=list)
    feline: object = None
    cube: CubeLane = None

    @property
    def probes(self):
        return 1 if self.feline is None else self.feline.probes


@dataclass
class QuadTrace:
    error: bool = False
    error_bits: int = 0
    texture: TextureDescriptor = None
    sampler: SamplerDescriptor = None
    lanes: list = field(default_factory=list)
    probe_cycles: int = 1
    notes: list = field(default_factory=list)

    @property
    def lines(self):
        """Line addresses read with non-zero weight."""
        return sorted({t.address // LINE_BYTES for lane in self.lanes for t in lane.texels})


def implicit_derivatives(c):
    dx = (fp32_sub(c[1], c[0]),) * 2 + (fp32_sub(c[3], c[2]),) * 2
    dy = (fp32_sub(c[2], c[0]), fp32_sub(c[3], c[1])) * 2
    return dx, dy


def cube_quad(request):
    """Face, centre and face-space derivatives of the four lanes of a cube quad."""
    directions = tuple(zip(request.u, request.v, request.r))
    explicit_x = tuple(zip(request.dudx, request.dvdx, request.drdx))
    explicit_y = tuple(zip(request.dudy, request.dvdy, request.drdy))
    return [cube_lane(directions, explicit_x, explicit_y, lane, request.deriv_explicit) for lane in range(LANES)]


def lane_probes(u, v, feline):
    """(u, v, probe weight) of each probe of a lane, in probe-cycle order."""
    if feline is None or feline.probes == 1:
        return [(u, v, 256)]
    probes = []
    for index, n in enumerate(range(-(feline.probes - 1), feline.probes, 2)):
        probes.append((probe_position(u, feline.step_u, n), probe_position(v, feline.step_v, n), feline.weights[index]))
    return probes


def probe_reads(texture, sampler, info, lane, probe, u, v, probe_weight, point):
    """Texel reads of one probe with non-zero weight, in texel order k."""
    if texture.kind == TYPE_CUBE:
        return cube_probe_reads(texture, sampler, info, lane, probe, u, v, probe_weight, point)
    reads = []
    gaussian = sampler.probe_filter == PROBE_GAUSSIAN and not point
    for j in range(2 if info.blend else 1):
        level = info.level + j
        width, height = texture.level_size(level)
        x0, x1, fx = axis_texels(u, width, sampler.wrap_u, point)
        y0, y1, fy = axis_texels(v, height, sampler.wrap_v, point)
        weights_x = axis_weights(fx, gaussian)
        weights_y = axis_weights(fy, gaussian)
        level_weight = info.blend if j else 256 - info.blend
        for k in range(4):
            weight = weights_x[k & 1] * weights_y[(k >> 1) & 1] * level_weight * probe_weight
            if weight == 0:
                continue
            x = x1 if k & 1 else x0
            y = y1 if k & 2 else y0
            if x is None or y is None:
                border = border_read(lane, k + 4 * j, level, x, y, weight, texture, sampler)
                border.probe = probe
                info.border.append(border)
                continue
            address = texture.texel_address(level, info.layer, x, y)
            reads.append(TexelRead(lane, k + 4 * j, level, x, y, address, weight, probe=probe, layer=info.layer))
    return reads


def cube_probe_reads(texture, sampler, info, lane, probe, s, t, probe_weight, point):
    """Texel reads of one probe of a cube lane, each from its own face after folding."""
    reads = []
    gaussian = sampler.probe_filter == PROBE_GAUSSIAN and not point
    face, u, v = fold_probe(info.layer, s, t)
    info.cube.folds.append((face, u, v))
    for j in range(2 if info.blend else 1):
        level = info.level + j
        size, _ = texture.level_size(level)
        x0, x1, fx = cube_axis_texels(u, size, point)
        y0, y1, fy = cube_axis_texels(v, size, point)
        weights_x = axis_weights(fx, gaussian)
        weights_y = axis_weights(fy, gaussian)
        level_weight = info.blend if j else 256 - info.blend
        for k in range(4):
            weight = weights_x[k & 1] * weights_y[(k >> 1) & 1] * level_weight * probe_weight
            if weight == 0:
                continue
            texel_face, x, y = fold_texel(face, x1 if k & 1 else x0, y1 if k & 2 else y0, size)
            address = texture.texel_address(level, texel_face, x, y)
            reads.append(TexelRead(lane, k + 4 * j, level, x, y, address, weight, probe=probe, layer=texel_face))
    return reads


class CptModel:
    """Transaction-level reference of Capraia-TMU.

    The model processes requests in acceptance order. Its descriptor caches
    follow the specification (64 entries each, fully associative on the
    index, cleared by invalidation and reset, see ``DescriptorCache``)
    because a held descriptor decides whether a descriptor read, and so a
    read error, happens. Texel reads see
    the memory image. Every probe cycle is one cache pass, so timing needs no
    cache state. Which quads see a fill error on one copy of a line depends on
    placement and residency, which ``cache.Residency`` predicts for tests that
    need it. Other tests that inject a fill error on a line that the block may
    still hold must invalidate texels first.
    """

    def __init__(self, memory=None):
        self.memory = memory if memory is not None else Memory()
        self.reset()

    # state

    def reset(self):
        self.tex_base = 0
        self.smp_base = 0
        self.params = list(PARAM_RESET)
        self.error = 0
        self.texture_cache = DescriptorCache()
        self.sampler_cache = DescriptorCache()

    def clone(self, memory=None):
        twin = copy.copy(self)
        twin.memory = memory if memory is not None else self.memory
        twin.params = list(self.params)
        twin.texture_cache = self.texture_cache.copy()
        twin.sampler_cache = self.sampler_cache.copy()
        return twin

    def invalidate(self, mask):
        if mask & INVALIDATE_TEXTURES:
            self.texture_cache.clear()
        if mask & INVALIDATE_SAMPLERS:
            self.sampler_cache.clear()

    # registers

    def apb_write(self, address, data, strobe=0xF):
        """Apply an APB write and return True when it is refused (PSLVERR)."""
        data &= 0xFFFFFFFF
        if strobe != 0xF:
            return True
        if address == REG_TEX_BASE:
            self.tex_base = data
        elif address == REG_SMP_BASE:
            self.smp_base = data
        elif address == REG_INVALIDATE:
            self.invalidate(data & 7)
        elif address == REG_ERROR:
            self.error &= ~data
        elif REG_PARAM <= address < REG_PARAM + 16 and address % 4 == 0:
            if (data & 0x3FF) == 0 or ((data >> 10) & 0x3FF) == 0 or ((data >> 20) & 0x3FF) == 0:
                return True
            self.params[(address - REG_PARAM) // 4] = data & 0xBFFFFFFF
        else:
            return True
        return False

    def apb_read(self, address):
        """Return (data, refused). STATUS reads as an idle block."""
        if address == REG_ID:
            return ID_VALUE, False
        if address == REG_TEX_BASE:
            return self.tex_base, False
        if address == REG_SMP_BASE:
            return self.smp_base, False
        if address == REG_INVALIDATE:
            return 0, False
        if address == REG_STATUS:
            return 0, False
        if address == REG_ERROR:
            return self.error, False
        if REG_PARAM <= address < REG_PARAM + 16 and address % 4 == 0:
            return self.params[(address - REG_PARAM) // 4], False
        return 0, True

    # descriptors

    def texture_address(self, index):
        return (self.tex_base * 256 + index * TEXTURE_BYTES) % (1 << 40)

    def sampler_address(self, index):
        return (self.smp_base * 256 + index * SAMPLER_BYTES) % (1 << 40)

    def _descriptor(self, cache, index, address, length, parse):
        def read():
            if self.memory.range_has_error(address, length):
                return None, True
            return parse(self.memory.read(address, length)), False

        return cache.look_up(index, read)

    def texture(self, index):
        return self._descriptor(self.texture_cache, index, self.texture_address(index), TEXTURE_BYTES, TextureDescriptor.unpack)

    def sampler(self, index):
        return self._descriptor(self.sampler_cache, index, self.sampler_address(index), SAMPLER_BYTES, SamplerDescriptor.unpack)

    # sampling

    def trace(self, request):
        """Evaluate one request and return its QuadTrace (updates descriptor caches and ERROR)."""
        result = QuadTrace()
        texture, texture_read_error = self.texture(request.tex)
        sampler, sampler_read_error = self.sampler(request.smp)
        result.texture, result.sampler = texture, sampler
        if texture_read_error:
            result.error_bits |= ERROR_TEX_READ
        elif not texture.check():
            result.error_bits |= ERROR_TEX_INVALID
        if sampler_read_error:
            result.error_bits |= ERROR_SMP_READ
        elif not sampler.check():
            result.error_bits |= ERROR_SMP_INVALID
        if result.error_bits:
            result.error = True
            self.error |= result.error_bits
            return result

        cube = texture.kind == TYPE_CUBE
        trilinear = sampler.filter in (FILTER_TRILINEAR, FILTER_ANISOTROPIC)
        point = sampler.filter == FILTER_POINT

        centres_u, centres_v = request.u, request.v
        if cube:
            cube_lanes = cube_quad(request)
            centres_u = tuple(lane.s for lane in cube_lanes)
            centres_v = tuple(lane.t for lane in cube_lanes)
            dudx, dvdx, dudy, dvdy = (tuple(lane.derivatives[i] for lane in cube_lanes) for i in range(4))
        elif request.deriv_explicit:
            dudx, dvdx, dudy, dvdy = request.dudx, request.dvdx, request.dudy, request.dvdy
        else:
            dudx, dudy = implicit_derivatives(request.u)
            dvdx, dvdy = implicit_derivatives(request.v)

        reads = []
        for lane in range(LANES):
            info = LaneTrace()
            info.lod_raw = raw_lod(dudx[lane], dvdx[lane], dudy[lane], dvdy[lane], texture.width, texture.height)
            if sampler.filter == FILTER_ANISOTROPIC:
                info.feline = anisotropic_setup(dudx[lane], dvdx[lane], dudy[lane], dvdy[lane], texture, sampler,
                                                self.params[sampler.parameter_set])
                info.lod_raw = info.feline.lod_raw
            info.lod, info.lod_clamped = final_lod(info.lod_raw, request.lod, request.lod_explicit, sampler.lod_bias,
                                                   sampler.min_lod, sampler.max_lod, texture.levels)
            if info.feline is not None:
                single_probe(info.feline, info.lod, texture.width, texture.height)
            info.level, info.blend = select_level(info.lod_clamped, trilinear)
            if cube:
                info.cube = cube_lanes[lane]
                info.layer = info.cube.face
            elif texture.kind == TYPE_2D_ARRAY:
                info.layer = layer_index(request.r[lane], texture.layers)
            else:
                info.layer = 0
            for probe, (u, v, probe_weight) in enumerate(lane_probes(centres_u[lane], centres_v[lane], info.feline)):
                for read in probe_reads(texture, sampler, info, lane, probe, u, v, probe_weight, point):
                    info.texels.append(read)
                    reads.append(read)
            result.lanes.append(info)
        result.probe_cycles = max(lane.probes for lane in result.lanes)

        if any(self.memory.range_has_error((read.address // LINE_BYTES) * LINE_BYTES, LINE_BYTES) for read in reads):
            result.error = True
            result.error_bits |= ERROR_FILL
            self.error |= ERROR_FILL
            return result

        size = element_size(texture.fmt)
        for read in reads:
            read.channels = decode_texel(texture.fmt, self.memory.read(read.address, size), read.x, read.y)
        return result

    def run(self, requests, events=()):
        """Responses to ``requests`` in request order.

        ``events`` are (position, action, arguments) tuples applied just
        before request ``position``: ("apb_write", (address, data)),
        ("invalidate", (mask,)) or ("memory_write", (address, data)). In the
        block an invalidate or register write takes effect for quads accepted
        after its APB write completes. Quads accepted earlier and still in
        flight may see the old or the new state, so a checker of a live run
        accepts both outcomes for them (see the testbench scoreboard window).
        """
        pending = sorted(events, key=lambda event: event[0])
        responses = []
        for position, request in enumerate(requests):
            while pending and pending[0][0] <= position:
                _, action, arguments = pending.pop(0)
                if action == "apb_write":
                    self.apb_write(*arguments)
                elif action == "invalidate":
                    self.invalidate(*arguments)
                elif action == "memory_write":
                    self.memory.write(*arguments)
                else:
                    raise ValueError(f"unknown event {action}")
            responses.append(self.sample(request))
        return responses

    def sample(self, request):
        result = self.trace(request)
        self.last_trace = result
        return self.response(request, result)

    @staticmethod
    def response(request, result):
        if result.error:
            return Response(lanes=((0, 0, 0, 0),) * LANES, error=True, tag=request.tag)
        lanes = []
        for lane, info in enumerate(result.lanes):
            lanes.append(lane_channels(result.texture, result.sampler, request.ref[lane], info.texels + info.border))
        return Response(lanes=tuple(lanes), error=False, tag=request.tag)


def border_read(lane, k, level, x, y, weight, texture, sampler):
    """A footprint texel outside the level under clamp to border, which reads no memory."""
    return TexelRead(lane, k, level, x, y, None, weight, channels=border_channels(texture.fmt, sampler.border))


def lane_channels(texture, sampler, reference, texels):
    """Filtered result of one lane from its texel reads (memory and border)."""
    if sampler.compare:
        terms = [(t.weight, t.channels[0]) for t in texels]
        return depth_result(texture.fmt, visibility(sampler.compare_function, texture.fmt, reference, terms))
    if texture.fmt == FORMAT_R32F:
        return single_lane(filter_single([(t.weight, t.channels[0]) for t in texels]))
    return tuple(filter_channel([(t.weight, t.channels[channel]) for t in texels]) for channel in range(4))


def filter_channel(terms):
    """Exact weighted sum of fp16 texels (weights sum to 2**32) rounded once to fp16."""
    total = 0
    positive_infinity = negative_infinity = False
    for weight, half in terms:
        if weight == 0:
            continue
        if f16_is_nan(half):
            return F16_QNAN
        if f16_is_inf(half):
            if half & 0x8000:
                negative_infinity = True
            else:
                positive_infinity = True
            continue
        total += weight * f16_units(half)
    if positive_infinity and negative_infinity:
        return F16_QNAN
    if positive_infinity:
        return F16_INF
    if negative_infinity:
        return F16_INF | 0x8000
    # units are 2**-24 and weights 2**-32
    return f16_round_scaled(total, 56)
