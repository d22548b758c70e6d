import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge

from data_model import (ENTRIES, PEND_DEPTH, DataModel, Inputs, Outputs, StimulusError, TexelRecord,
                        line_number)
from tag_side import TagSide
from units.include_params import P
from units.include_params import field as bits
from units.reset_start import start_in_reset

PERIOD_NS = 2.5
SETWAY_W = P["CPT_SETWAY_W"]
# a pass that waits longer than this at the head of the model's queue stops the test
STALL_LIMIT = 3000


class DataBench:
    """Runs cpt_data against the model, one cycle per falling edge: inputs are driven, the outputs of
    the cycle are sampled after the design settles, and every output is compared with the model."""

    def __init__(self, dut, seed, profile=None):
        self.dut = dut
        self.tag = TagSide(seed, profile)
        self.model = DataModel()
        self.cycle = 0
        self.reset_cycles = 0
        self.after_reset = None
        self.failure = None
        self.tick = Event()
        self.driven = {}
        self.stalled = 0
        self.peak = 0
        self.texels_checked = 0
        self.errors_seen = 0
        self.records = 0
        self.releases = 0
        self.first_cycles = []
        self.push_cycles = {}
        self.tx_cycles = {}
        self.on_sample = None

    async def start(self, reset_cycles=4):
        dut = self.dut
        await start_in_reset(dut.rst_n)
        self.driven["rst_n"] = 0
        self.drive_idle()
        Clock(dut.clk, PERIOD_NS, unit="ns").start(start_high=False)
        self.reset_cycles = reset_cycles
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.run())
        await self.cycles(reset_cycles + 1)

    def drive(self, name, value):
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def drive_idle(self):
        for name in ("pd_valid", "pd_data", "line_pend", "line_err", "fw_valid", "fw_tbank", "fw_setway",
                     "fw_beat", "fw_eclass", "fw_data", "ret_credit"):
            self.drive(name, 0)

    async def cycles(self, count):
        for _ in range(count):
            await self.tick.wait()
            if self.failure is not None:
                raise self.failure

    async def reset(self, length, after=None):
        """Asserts rst_n in the middle of the next cycle for length cycles. after(cycle) is called with
        the first cycle after the reset, before its inputs are chosen."""
        self.reset_cycles = length
        self.after_reset = after
        await self.cycles(length + 1)

    async def drain(self, limit=20000):
        """Lets the current quad finish, then waits until every pass and fill has left."""
        self.tag.generate = False
        for _ in range(limit):
            if not self.tag.busy() and self.model.occupancy == 0 and self.model.next_outputs.tx is None:
                await self.cycles(4)
                return
            await self.cycles(1)
        raise AssertionError(f"watchdog: {self.model.occupancy} passes and {len(self.tag.fills)} fills left "
                             f"after {limit} cycles of drain")

    async def run(self):
        try:
            while True:
                await FallingEdge(self.dut.clk)
                self.cycle += 1
                inputs = self.drive_cycle()
                await ReadOnly()
                self.check(inputs)
                self.tick.set()
                self.tick = Event()
        except (AssertionError, StimulusError) as error:
            self.failure = error
            self.tick.set()

    def drive_cycle(self):
        cycle = self.cycle
        tag = self.tag
        if self.reset_cycles > 0:
            if self.driven.get("rst_n") != 0:
                tag.reset()
            self.reset_cycles -= 1
            self.drive("rst_n", 0)
            self.drive_idle()
            return Inputs(rst_n=False)

        if self.driven.get("rst_n") == 0:
            self.first_cycles.append(cycle)
            if self.after_reset is not None:
                self.after_reset(cycle)
                self.after_reset = None
        self.drive("rst_n", 1)
        tag.apply_completions(cycle)
        pending = tag.next_pass(cycle)
        fill = tag.next_beat(cycle)
        credit = tag.next_credit(cycle)

        self.drive("pd_valid", int(pending is not None))
        if pending is not None:
            self.drive("pd_data", pending.pack())
            self.push_cycles[pending.name] = cycle
        self.drive("line_pend", tag.line_pend)
        self.drive("line_err", tag.line_err)
        self.drive("fw_valid", int(fill is not None))
        if fill is not None:
            tbank, setway, beat, eclass, data = fill
            self.drive("fw_tbank", tbank)
            self.drive("fw_setway", setway)
            self.drive("fw_beat", beat)
            self.drive("fw_eclass", eclass)
            self.drive("fw_data", data)
        self.drive("ret_credit", int(credit))
        return Inputs(rst_n=True, pd=pending, line_pend=tag.line_pend, line_err=tag.line_err, fill=fill,
                      ret_credit=credit)

    def sample(self):
        dut = self.dut
        seen = Outputs()
        if int(dut.tx_valid.value):
            seen.tx = TexelRecord.unpack(dut.tx_data.value.to_unsigned())
        rel_valid = dut.rel_valid.value.to_unsigned()
        if rel_valid:
            rel_setway = dut.rel_setway.value.to_unsigned()
            seen.release = {entry: bits(rel_setway, entry * SETWAY_W, SETWAY_W)
                            for entry in range(ENTRIES) if (rel_valid >> entry) & 1}
        seen.pd_credit = bool(int(dut.pd_credit.value))
        return seen

    def check(self, inputs):
        cycle = self.cycle
        issued = self.model.issued
        expected = self.model.step(cycle, inputs)
        seen = self.sample()
        self.peak = max(self.peak, self.model.occupancy)
        where = f"cycle {cycle}{'' if inputs.rst_n else ' (reset)'}"

        if (expected.tx is None) != (seen.tx is None):
            name = f" ({expected.tx.name})" if expected.tx is not None else ""
            raise AssertionError(f"{where}: tx_valid expected {int(expected.tx is not None)}{name} seen "
                                 f"{int(seen.tx is not None)}, {self.model.occupancy} passes queued")
        if expected.tx is not None:
            differences = expected.tx.differences(seen.tx)
            if differences:
                raise AssertionError(f"{where}: tx record of {expected.tx.name}: " + "; ".join(differences[:6]))
            self.records += 1
            self.tx_cycles[expected.tx.name] = cycle
            self.texels_checked += len(expected.tx.data)
            self.errors_seen += int(expected.tx.err)
        if expected.release != seen.release:
            raise AssertionError(f"{where}: releases expected {self.format_release(expected.release)} seen "
                                 f"{self.format_release(seen.release)}")
        self.releases += len(expected.release)
        if expected.pd_credit != seen.pd_credit:
            raise AssertionError(f"{where}: pd_credit expected {int(expected.pd_credit)} seen "
                                 f"{int(seen.pd_credit)}")

        if self.model.issued == issued and self.model.occupancy:
            self.stalled += 1
            if self.stalled > STALL_LIMIT:
                head = self.model.queue[0][0]
                raise AssertionError(f"watchdog: {where}: the head pass ({head.name}) has waited {STALL_LIMIT} "
                                     f"cycles on {self.model.waiting_on(head, inputs)}, lines "
                                     f"{[line_number(*key) for key in head.line_keys()]}")
        else:
            self.stalled = 0
        if inputs.rst_n:
            self.tag.observe(cycle, expected)
        if self.on_sample is not None:
            self.on_sample(cycle, inputs, expected)

    @staticmethod
    def format_release(release):
        if not release:
            return "none"
        return ", ".join(f"entry {entry} {{set, way}} {setway}" for entry, setway in sorted(release.items()))

    def summary(self):
        tag = self.tag
        return (f"{self.cycle} cycles, {self.records} tx records, {self.texels_checked} texels, "
                f"{self.releases} releases, {self.errors_seen} error records, peak queue {self.peak} of "
                f"{PEND_DEPTH}, head stalls {self.model.stalls}, {tag.counts['failed']} failed fills, "
                f"{tag.counts['shared']} shared lookups, {tag.counts['reused']} ways reused")
