import cocotb

from cases import textures
from cpt_tb import CptTb, signal_int
from model import REG_STATUS, Request
from model.descriptors import FILTER_ANISOTROPIC, FILTER_BILINEAR
from quads import quad

SLOTS = 192
SETTLE_CYCLES = 120
SIZE = 16
POOL = 32


def one_probe_quad(x, y):
    return quad(x / SIZE, y / SIZE, (0.5 / SIZE, 0.0), (0.0, 0.5 / SIZE), tex=0, smp=0)


def two_probe_quad(x, y):
    # four texels along x and one along y ask for four probes, and maxProbes 2 clamps them
    return quad(x / SIZE, y / SIZE, (4.0 / SIZE, 0.0), (0.0, 1.0 / SIZE), tex=0, smp=1)


def duplicate(request):
    return Request(**{**request.__dict__})


def ramp(rng, ones, count, twos):
    """Probe counts that go from all ones to all twos, the share of twos rising by 1/count per quad over count quads."""
    counts = [1] * ones
    counts += [2 if rng.random() < (index + 1) / count else 1 for index in range(count)]
    return counts + [2] * twos


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_backpressure_every_queue_full(dut):
    """Responses held while the slot table and every queue are full, with one- and two-probe quads.

    With resp_ready low the queues fill from the return queue backwards. The queues below
    the request queue hold D quads and the pending and pass queues count passes, so
    one-probe quads fill the slot table first (D above 176) and two-probe quads fill the
    request queue first (D below 176). Responses are taken one at a time while the mix
    turns from one probe to two. Each response moves D by at most one, so before the first
    state with the request queue full and a slot free, D settled at exactly 176, with all
    192 slots and all 16 request queue entries in use.
    """
    tb = CptTb(dut, "full_queues_ramp", latency=160)
    await tb.start()
    tb.add_texture(0, SIZE, SIZE, textures.brick(seed="full_queues"))
    tb.add_sampler(0, filter=FILTER_BILINEAR)
    tb.add_sampler(1, filter=FILTER_ANISOTROPIC, max_probes=2)

    # the quads of the run come from a pool that is sent once first, so that held states never wait on a fill
    rng = tb.rng
    positions = [(rng.uniform(0, SIZE), rng.uniform(0, SIZE)) for _ in range(POOL)]
    pool = {1: [one_probe_quad(x, y) for x, y in positions], 2: [two_probe_quad(x, y) for x, y in positions]}
    for request in pool[1] + pool[2]:
        tb.send(request)
    await tb.drain()
    warmed = len(tb.scoreboard.completed)

    counts = ramp(rng, 200, 40, 100)
    tb.monitor.hold()
    for count in counts:
        tb.send(duplicate(rng.choice(pool[count])))
    await tb.cycles(4 * SETTLE_CYCLES)

    # one response at a time until the request queue fills before the slot table
    states = []
    while len(tb.scoreboard.completed) - warmed < len(counts) - SLOTS:
        in_use = tb.requests_accepted - len(tb.scoreboard.completed)
        refused = tb.driver.busy and signal_int(tb.dut.req_ready) == 0
        states.append((in_use, refused))
        if len(states) > 1 and in_use < SLOTS and states[-2][0] == SLOTS:
            break
        tb.monitor.release(1)
        await tb.cycles(SETTLE_CYCLES)
    crossing = len(states) - 1
    status = await tb.apb_read(REG_STATUS)
    tb.log.info("held states %d, slots in use at the crossing %s, STATUS %#x", len(states),
                states[-2:] if len(states) > 1 else states, status)
    assert states and states[0] == (SLOTS, True), f"the first held state is {states[:1]}, not a full slot table"
    assert states[-1][0] < SLOTS and states[-1][1], "the request queue never filled before the slot table"
    assert status & 0xFF == states[-1][0], f"STATUS reports {status & 0xFF} slots in use, the testbench counts {states[-1][0]}"
    assert all(refused for _, refused in states), "a held state had not settled: the block still took requests"
    assert states[-1][0] == SLOTS - 1, "slots in use fell by more than one at a single response"

    tb.monitor.release_hold()
    await tb.finish()
    seen = [entry.trace.probe_cycles for entry in tb.scoreboard.completed[warmed:]]
    assert seen == counts, "a quad's probe count in the model differs from the planned mix"
    tb.log.info("%d quads after warm-up, crossing after %d single responses", len(seen), crossing)
