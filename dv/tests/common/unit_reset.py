"""Clock and reset of a unit bench on clk_core and core_rst_n."""
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

CLOCK_PS = 16290


async def start_unit(dut, inputs, ones=()):
    """Start the core clock and hold reset for five periods with the inputs at zero (the ones at one);
    returns three cycles after the release."""
    cocotb.start_soon(Clock(dut.clk_core, CLOCK_PS, unit="ps").start())
    dut.core_rst_n.value = 0
    for name in inputs:
        getattr(dut, name).value = 0
    for name in ones:
        getattr(dut, name).value = 1
    await Timer(5 * CLOCK_PS, unit="ps")
    await RisingEdge(dut.clk_core)
    dut.core_rst_n.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk_core)
