from cocotb.triggers import Timer


async def start_in_reset(rst_n):
    """Drives rst_n low before the clock starts."""
    # rst_n comes up random, and Verilator clears the asynchronously reset flops only on a falling
    # edge of it, so it is raised for a moment first. Call this before the clock is started, so that
    # no rising clock edge meets the moment of rst_n high.
    rst_n.value = 1
    await Timer(1, unit="ps")
    rst_n.value = 0
