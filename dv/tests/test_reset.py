import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from cases import textures
from cpt_tb import CptTb, signal_int
from model import REG_ERROR, REG_PARAM, REG_STATUS
from quads import quad, random_quad

PORTS = ("req_ready", "m_axi_rready", "s_apb_pready", "resp_valid", "m_axi_arvalid")


@cocotb.test(timeout_time=2, timeout_unit="ms")
async def test_reset_release_every_port(dut):
    """Requests and an APB write are offered from before rst_n rises, resp_ready is high throughout."""
    tb = CptTb(dut, "reset_release_every_port", latency=30)
    await tb.start(configure=False)

    # tables at address 0 after reset: texture 1 at bytes 64..127, sampler 0 at bytes 0..31
    tb.add_texture(1, 8, 8, textures.noise("reset_release"))
    tb.add_sampler(0, filter=1)

    dut.rst_n.value = 0
    tb.driver.clear()
    tb.scoreboard.outstanding.clear()
    tb.model.reset()
    await tb.cycles(3)
    for index in range(6):
        tb.send(quad(0.1 * index, 0.2, (0.01, 0.0), (0.0, 0.01), tex=1, smp=0))
    dut.resp_ready.value = 1
    apb_write = cocotb.start_soon(tb.apb_write(REG_PARAM + 12, 0x10040203))
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    assert signal_int(dut.s_apb_psel) == 1, "the APB access is not being offered during reset"

    samples = []
    accepted_before = len(tb.scoreboard.outstanding)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for edge in range(1, 9):
        await RisingEdge(dut.clk)
        samples.append({name: signal_int(getattr(dut, name)) for name in PORTS})
        samples[-1]["cycle"] = tb.cycle()
    edge1 = samples[0]["cycle"]
    for edge, sample in enumerate(samples, start=1):
        tb.log.info("edge %d: %s", edge, sample)
    for edge in (1, 2, 3):
        for name in PORTS:
            assert samples[edge - 1][name] == 0, f"{name} is {samples[edge - 1][name]} at edge {edge} after rst_n rose"
    for name in ("req_ready", "m_axi_rready", "s_apb_pready"):
        assert samples[3][name] == 1, f"{name} is not high at edge 4"
    assert accepted_before == 0
    first_accept = min(entry.accept_cycle for entry in tb.scoreboard.outstanding)
    assert first_accept - edge1 + 1 == 4, f"first request transferred at edge {first_accept - edge1 + 1}, expected edge 4"
    # the access is held in its access phase from before edge 1, so it completes at the first edge with pready high
    await apb_write
    await tb.apb_read(REG_PARAM + 12, 0x10040203)
    await tb.finish()


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def test_reset_mid_traffic(dut):
    """rst_n asserted asynchronously with quads, fills and descriptor reads in flight."""
    tb = CptTb(dut, "reset_mid_traffic", latency=120)
    for round_index in range(3):
        await tb.start()
        tb.driver.gap_probability = 0.2
        tb.monitor.ready_probability = 0.6
        tb.axi.reorder = True
        tb.axi.jitter = 30
        tb.add_texture(2, 32, 32, textures.brick(seed=f"reset_round_{round_index}"))
        tb.add_sampler(3, filter=2)
        tb.add_sampler(4, filter=1, wrap_u=1, wrap_v=2)
        for _ in range(80):
            tb.send(random_quad(tb.rng, 32, 32, tex=2, smp=tb.rng.choice([3, 4]), levels=6))
        await tb.cycles(150 + 40 * round_index)
        assert tb.scoreboard.outstanding, "no quads in flight at the reset point"
        abandoned = len(tb.scoreboard.outstanding)
        await Timer(700 + 300 * round_index, unit="ps")
        dut.rst_n.value = 0
        tb.log.info("round %d: reset with %d quads outstanding and %d reads pending", round_index, abandoned, len(tb.axi.pending))
        # the ports close at once, before the next clock edge
        await Timer(200, unit="ps")
        closed = {name: signal_int(getattr(dut, name)) for name in PORTS}
        await tb.cycles(2)
        closed_later = {name: signal_int(getattr(dut, name)) for name in PORTS}
        assert not any(closed_later.values()), f"ports open two cycles into reset: {closed_later}"
        assert not any(closed.values()), f"ports still open 200 ps after rst_n fell: {closed}"
    await tb.start()
    await tb.apb_read(REG_STATUS, 0)
    await tb.apb_read(REG_ERROR, 0)
    tb.add_texture(2, 32, 32, textures.brick(seed="reset_final"))
    tb.add_sampler(3, filter=2)
    for _ in range(60):
        tb.send(random_quad(tb.rng, 32, 32, tex=2, smp=3, levels=6))
    await tb.finish()
