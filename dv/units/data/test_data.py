import cocotb

from data_bench import DataBench
from tag_side import Profile


@cocotb.test()
async def test_random_traffic(dut):
    bench = DataBench(dut, "cpt_data random traffic", Profile())
    await bench.start()
    await bench.cycles(3000)
    await bench.drain()
    dut._log.info(bench.summary())
