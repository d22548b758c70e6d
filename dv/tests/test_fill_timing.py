import cocotb

from cases import textures
from cpt_tb import CptTb
from model import INVALIDATE_TEXELS
from model.descriptors import FILTER_POINT
from model.memory import RESP_SLVERR
from quads import point_quad

# edges from the last R beat of a fill to the first edge at which resp_valid is high, for a quad
# that waits for that fill with nothing older in its way (Performance section of the specification)
FILL_TO_RESPONSE = 13


def watch_last_beats(tb):
    """Record (cycle, id) of every last R beat, sampled by the testbench's own edge loop."""
    beats = []
    sample_r = tb.axi.sample_r
    dut = tb.dut

    def sample(cycle):
        if tb.axi.rvalid.value == 1:
            try:
                if int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
                    beats.append((cycle, int(dut.m_axi_rid.value)))
            except ValueError:
                pass
        sample_r(cycle)

    tb.axi.sample_r = sample
    return beats


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_pass_waits_for_fill_write(dut):
    """One point quad misses and waits at the head of the pending queue while its line's last R beat arrives.

    Rounds with good beats, with SLVERR on beat 0 and with SLVERR on beat 1. Every response is compared with
    the model, a failed fill gives the error flag and zero data, and the response is first valid exactly
    FILL_TO_RESPONSE edges after the last beat, never earlier.
    """
    tb = CptTb(dut, "fill_write_wait", latency=40)
    await tb.start()
    width = height = 32
    texture = tb.add_texture(0, width, height, textures.noise("fill_write_wait"), levels=1)
    tb.add_sampler(0, filter=FILTER_POINT)
    beats = watch_last_beats(tb)

    # descriptors are fetched once, so that every round below waits only for its texel fill
    tb.send(point_quad(0.5 / width, 0.5 / height, smp=0))
    await tb.drain()

    distances = {}
    for round_index, beat in enumerate((None, 0, 1)):
        await tb.invalidate(INVALIDATE_TEXELS)
        tile_x, tile_y = 1 + round_index, 2
        x, y = 4 * tile_x + 1, 4 * tile_y + 2
        line = texture.texel_address(0, 0, x, y) // 64
        if beat is not None:
            tb.axi.inject(line * 64, beat=beat, response=RESP_SLVERR)
        first_response = len(tb.scoreboard.completed)
        tb.send(point_quad((x + 0.5) / width, (y + 0.5) / height, smp=0), expect="error" if beat is not None else None)
        await tb.drain()
        assert not tb.axi.injections, f"round {round_index}: the injected error was not used"

        fills = [entry for entry in tb.axi.fills() if entry[2] // 64 == line]
        assert len(fills) == 1, f"round {round_index}: {len(fills)} fills of line {line:#x}, expected one"
        ar_cycle, arid = fills[0][0], fills[0][1]
        last = [cycle for cycle, rid in beats if rid == arid and cycle > ar_cycle]
        assert last, f"round {round_index}: no last beat seen for id {arid}"
        done = tb.scoreboard.completed[first_response:]
        assert len(done) == 1, f"round {round_index}: {len(done)} responses, expected one"
        distances[beat] = done[0].first_valid_cycle - last[0]

    tb.log.info("last R beat to resp_valid: %s edges", distances)
    await tb.finish()
    wrong = {beat: distance for beat, distance in distances.items() if distance != FILL_TO_RESPONSE}
    assert not wrong, f"last R beat to first resp_valid should be {FILL_TO_RESPONSE} edges, seen {wrong} (beat with SLVERR: edges)"
