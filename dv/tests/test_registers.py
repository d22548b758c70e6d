import cocotb

from cpt_tb import CptTb
from model import (
    ID_VALUE,
    PARAM_RESET,
    REG_ERROR,
    REG_ID,
    REG_INVALIDATE,
    REG_PARAM,
    REG_SMP_BASE,
    REG_STATUS,
    REG_TEX_BASE,
)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_register_reset_values(dut):
    tb = CptTb(dut, "register_reset_values")
    await tb.start(configure=False)
    await tb.apb_read(REG_ID, ID_VALUE)
    await tb.apb_read(REG_TEX_BASE, 0)
    await tb.apb_read(REG_SMP_BASE, 0)
    await tb.apb_read(REG_INVALIDATE, 0)
    await tb.apb_read(REG_STATUS, 0)
    await tb.apb_read(REG_ERROR, 0)
    for k in range(4):
        await tb.apb_read(REG_PARAM + 4 * k, PARAM_RESET[k])
    await tb.finish()


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_register_access_rules(dut):
    tb = CptTb(dut, "register_access_rules")
    await tb.start(configure=False)

    # read-write registers
    for address, value in ((REG_TEX_BASE, 0xDEADBE00), (REG_SMP_BASE, 0x00C0FFEE)):
        await tb.apb_write(address, value, refused=False)
        await tb.apb_read(address, value)

    # parameter sets keep bit 30 clear and refuse zero factors
    await tb.apb_write(REG_PARAM + 8, 0xC0100401, refused=False)
    await tb.apb_read(REG_PARAM + 8, 0x80100401)
    for bad in (0x80100400, 0x80000401, 0x80000C01, 0x00000000):
        await tb.apb_write(REG_PARAM + 4, bad, refused=True)
        await tb.apb_read(REG_PARAM + 4, PARAM_RESET[1])

    # partial strobes are refused on every register
    for address in (REG_TEX_BASE, REG_SMP_BASE, REG_PARAM, REG_INVALIDATE, REG_ERROR):
        before = await tb.apb_read(address)
        await tb.apb_write(address, 0x12345678, strobe=0x3, refused=True)
        await tb.apb_read(address, before)

    # read-only registers refuse writes
    for address in (REG_ID, REG_STATUS):
        await tb.apb_write(address, 0xFFFFFFFF, refused=True)
    await tb.apb_read(REG_ID, ID_VALUE)

    # unmapped addresses refuse reads and writes, reads return zero
    for address in (0x018, 0x01C, 0x030, 0x034, 0x100, 0xFFC, 0x001, 0x005, 0x006, 0x007, 0x022, 0x02F):
        await tb.apb_write(address, 0xFFFFFFFF, refused=True)
        await tb.apb_read(address, 0, refused=True)
    await tb.apb_read(REG_TEX_BASE, 0xDEADBE00)
    await tb.apb_read(REG_PARAM, PARAM_RESET[0])

    # invalidate reads as zero, ERROR write-one-to-clear of a clear register stays zero
    await tb.apb_write(REG_INVALIDATE, 0xFFFFFFFF, refused=False)
    await tb.apb_read(REG_INVALIDATE, 0)
    await tb.apb_write(REG_ERROR, 0x1F, refused=False)
    await tb.apb_read(REG_ERROR, 0)
    await tb.finish()
