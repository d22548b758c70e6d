import cocotb
import numpy as np

from cases import textures
from cpt_tb import CptTb
from elements import ALL_FORMATS, add_element_texture, random_generator
from lengths import by_length
from model import INVALIDATE_SAMPLERS, INVALIDATE_TEXELS, INVALIDATE_TEXTURES, REG_ERROR, Request
from model.descriptors import FILTER_ANISOTROPIC, FILTER_BILINEAR, FILTER_POINT, FILTER_TRILINEAR
from model.formats import FORMAT_BC1, FORMAT_BC3, FORMAT_BC4, FORMAT_BC5, FORMAT_NAMES, FORMAT_R32F
from model.memory import LINE_BYTES, RESP_DECERR, RESP_SLVERR
from model.texel import WRAP_CLAMP_EDGE, WRAP_MIRROR, WRAP_REPEAT
from quads import point_quad, random_quad

# sizes per format, BC sizes not a multiple of the block on purpose
SIZES = {fmt: size for fmt, size in zip(ALL_FORMATS, ((20, 12), (16, 9), (12, 12), (9, 16), (24, 8), (10, 10), (18, 14),
                                                       (13, 9), (22, 6), (15, 17), (11, 11)))}
WRAPS = ((WRAP_REPEAT, WRAP_REPEAT), (WRAP_MIRROR, WRAP_CLAMP_EDGE), (WRAP_CLAMP_EDGE, WRAP_MIRROR), (WRAP_REPEAT, WRAP_MIRROR))


def stress(tb):
    tb.driver.gap_probability = 0.25
    tb.monitor.ready_probability = 0.7
    tb.axi.reorder = True
    tb.axi.interleave = True
    tb.axi.jitter = 40


def add_samplers(tb, first=0, filters=(FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR), **fields):
    placed = []
    for filter_mode in filters:
        for wrap_u, wrap_v in WRAPS:
            tb.add_sampler(first + len(placed), filter=filter_mode, wrap_u=wrap_u, wrap_v=wrap_v, **fields)
            placed.append(first + len(placed))
    return placed


def mark_fill_errors(tb, texture, rng, lines=2):
    """Persistent SLVERR or DECERR on one beat of a few level 0 lines, so every fill of them fails."""
    width, height = texture.level_size(0)
    marked = []
    for index in range(lines):
        x, y = rng.randrange(width), rng.randrange(height)
        line = texture.texel_address(0, 0, x, y) // LINE_BYTES
        beat = rng.randrange(2)
        tb.memory.set_error(line * LINE_BYTES + 32 * beat, RESP_SLVERR if index % 2 else RESP_DECERR)
        marked.append(line)
    return marked


def rewrite_beat(tb, texture, rng):
    """Memory change for an invalidation window: new random bytes in one 32-byte beat of level 0."""
    width, height = texture.level_size(0)
    address = texture.texel_address(0, 0, rng.randrange(width), rng.randrange(height)) // 32 * 32
    data = bytes(rng.getrandbits(8) for _ in range(32))

    def change(memory):
        memory.write(address, data)
    return change


async def random_formats(tb, kind, layers, quads_per_format):
    stress(tb)
    placed = {}
    for tex, fmt in enumerate(ALL_FORMATS):
        width, height = SIZES[fmt]
        name = f"{tb.seed_name}_{FORMAT_NAMES[fmt]}"
        placed[tex] = (add_element_texture(tb, tex, width, height, random_generator(fmt, name), fmt, kind=kind, layers=layers),
                       width, height)
    samplers = add_samplers(tb)
    error_lines = 0
    for tex in (ALL_FORMATS.index(FORMAT_R32F), ALL_FORMATS.index(FORMAT_BC1), ALL_FORMATS.index(FORMAT_BC5)):
        error_lines += len(mark_fill_errors(tb, placed[tex][0], tb.rng))
    # invalidation target: 32x32 BC1, a whole number of tiles, so its lines never need corner placement
    target_index = len(ALL_FORMATS)
    target = add_element_texture(tb, target_index, 32, 32, random_generator(FORMAT_BC1, f"{tb.seed_name}_target"), FORMAT_BC1,
                                 kind=kind, layers=layers)
    placed[target_index] = (target, 32, 32)
    rounds = 4
    for step in range(rounds):
        for _ in range(quads_per_format * len(placed) // rounds):
            tex = tb.rng.randrange(len(placed))
            texture, width, height = placed[tex]
            tb.send(random_quad(tb.rng, width, height, tex=tex, smp=tb.rng.choice(samplers), layers=layers,
                                levels=texture.levels, scale_log2=(-3.0, 5.0)))
        await tb.cycles(tb.rng.randrange(100, 400))
        mask = tb.rng.choice([INVALIDATE_TEXELS, INVALIDATE_TEXELS | INVALIDATE_TEXTURES, INVALIDATE_TEXELS | INVALIDATE_SAMPLERS])
        tb.scoreboard.open_window(mask, memory_change=rewrite_beat(tb, target, tb.rng))
        await tb.invalidate(mask)
        tb.scoreboard.close_window(mask)
    await tb.finish()
    errors = sum(1 for done in tb.scoreboard.completed if done.response.error)
    tb.log.info("%d responses, %d with a fill error from %d marked lines", len(tb.scoreboard.completed), errors, error_lines)
    assert errors > 0, "no quad read a line marked with a fill error"
    assert errors < len(tb.scoreboard.completed) // 4, "most quads failed, the traffic hardly reached the decoders"
    await tb.apb_read(REG_ERROR, tb.model.error)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_formats_2d(dut):
    """Every format in a 2D texture, point, bilinear and trilinear, under gaps, backpressure, reordered fills, fill errors and invalidation."""
    tb = CptTb(dut, "random_formats_2d", latency=80)
    await tb.start()
    await random_formats(tb, kind=0, layers=1, quads_per_format=by_length(18, 36))


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def test_random_formats_array(dut):
    """Every format in a three-layer 2D array under the same traffic."""
    tb = CptTb(dut, "random_formats_array", latency=80)
    await tb.start()
    await random_formats(tb, kind=1, layers=3, quads_per_format=by_length(15, 30))


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_block_modes_every_texel(dut):
    """Point samples at every texel of blocks chosen to use each palette mode and selector."""
    tb = CptTb(dut, "block_modes_every_texel", latency=40)
    await tb.start()
    tb.monitor.ready_probability = 0.8
    selectors2 = [i % 4 for i in range(16)]
    selectors3 = [i % 8 for i in range(16)]
    reversed3 = [7 - i % 8 for i in range(16)]
    colour_blocks = [
        textures.bc1_block(textures.rgb565(31, 40, 3), textures.rgb565(2, 17, 29), selectors2),
        textures.bc1_block(textures.rgb565(2, 17, 29), textures.rgb565(31, 40, 3), selectors2),
        textures.bc1_block(0x1234, 0x1234, selectors2[::-1]),
        textures.bc1_block(0xFFFF, 0x0000, selectors2),
        textures.bc1_block(0x0000, 0xFFFF, selectors2[::-1]),
    ]
    channel_blocks = [
        textures.bc4_block(200, 17, selectors3),
        textures.bc4_block(17, 200, reversed3),
        textures.bc4_block(255, 0, reversed3),
        textures.bc4_block(0, 255, selectors3),
        textures.bc4_block(90, 90, selectors3),
        textures.bc4_block(1, 0, reversed3),
    ]
    blocks = {
        FORMAT_BC1: colour_blocks,
        FORMAT_BC3: [textures.bc3_block(a, c) for a, c in zip(channel_blocks, colour_blocks + colour_blocks[:1])],
        FORMAT_BC4: channel_blocks,
        FORMAT_BC5: [textures.bc5_block(a, b) for a, b in zip(channel_blocks, channel_blocks[::-1])],
    }
    tb.add_sampler(0, filter=FILTER_POINT)
    for tex, (fmt, codes) in enumerate(blocks.items()):
        width = 4 * len(codes)

        def generate(level, layer, level_width, level_height, codes=codes):
            return np.array([codes], dtype=object)[:, : (level_width + 3) // 4]

        add_element_texture(tb, tex, width, 4, generate, fmt, levels=1)
        # one column per quad, lane l at row l
        for x in range(width):
            vs = [(y + 0.5) / 4 for y in range(4)]
            tb.send(Request.from_floats([(x + 0.5) / width] * 4, vs, tex=tex, smp=0, lod=-8.0, lod_explicit=True))
    await tb.finish()
    distinct = {lane for done in tb.scoreboard.completed for lane in done.response.lanes}
    tb.log.info("%d distinct texel colours seen", len(distinct))
    assert (0, 0, 0, 0) in distinct, "no transparent BC1 texel was returned"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_r32f_special_values(dut):
    """R32F with NaN, infinities, subnormals, signed zeros and extreme finite texels in every filter mode."""
    tb = CptTb(dut, "r32f_special_values", latency=40)
    await tb.start()
    stress(tb)
    add_element_texture(tb, 0, 12, 10, textures.r32f_noise("r32f_special_values", specials=0.25), FORMAT_R32F)
    add_element_texture(tb, 1, 8, 8, textures.r32f_noise("r32f_tiny", low=-1e-37, high=1e-37), FORMAT_R32F)
    add_element_texture(tb, 2, 8, 8, textures.r32f_noise("r32f_huge", low=-3e38, high=3e38), FORMAT_R32F)
    samplers = add_samplers(tb, filters=(FILTER_POINT, FILTER_BILINEAR, FILTER_TRILINEAR, FILTER_ANISOTROPIC))
    for _ in range(150):
        tex = tb.rng.randrange(3)
        width, height = ((12, 10), (8, 8), (8, 8))[tex]
        tb.send(random_quad(tb.rng, width, height, tex=tex, smp=tb.rng.choice(samplers), levels=4))
    for x in range(12):
        tb.send(point_quad((x + 0.5) / 12, 0.55, tex=0, smp=0))
    await tb.finish()
    codes = [done.response.lanes[0][0] | done.response.lanes[0][1] << 16 for done in tb.scoreboard.completed]
    assert 0x7FC00000 in codes, "no R32F NaN result was returned"


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_r32f_rounding_near_smallest_normal(dut):
    """Bilinear halves of texel pairs whose mean lies just below 2**-126: rounded to 24 bits first, then flushed to +0."""
    tb = CptTb(dut, "r32f_rounding_near_smallest_normal", latency=40)
    await tb.start()
    pairs = ((0x017FFFFF, 0x00000000), (0x817FFFFF, 0x80000000), (0x017FFFFF, 0x00800000), (0x00800001, 0x00000000),
             (0x00800000, 0x00800001), (0x01000001, 0x80800000), (0x7F7FFFFF, 0x7F7FFFFF), (0x00FFFFFF, 0x00000001))
    tb.add_sampler(0, filter=FILTER_BILINEAR, wrap_u=WRAP_CLAMP_EDGE, wrap_v=WRAP_CLAMP_EDGE)
    for tex, pair in enumerate(pairs):
        codes = np.array([pair], dtype=np.uint32)
        add_element_texture(tb, tex, 2, 1, lambda level, layer, width, height, codes=codes: codes, FORMAT_R32F, levels=1)
        # u = 0.5 lies on the boundary between the two texel centres, so each gets half the weight
        tb.send(point_quad(0.5, 0.5, tex=tex, smp=0))
    await tb.finish()
