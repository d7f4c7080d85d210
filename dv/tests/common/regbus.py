"""Register bus of a unit bench: ctl_rb_* requests, answers on the unit's <unit>_rb_ack, _rdata and _err."""
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

LIMIT = 16


def request(dut, addr, write, data):
    dut.ctl_rb_req.value = 1
    dut.ctl_rb_write.value = int(write)
    dut.ctl_rb_addr.value = addr
    dut.ctl_rb_wdata.value = data


def answer(dut, unit):
    if not int(getattr(dut, f"{unit}_rb_ack").value):
        return None
    return int(getattr(dut, f"{unit}_rb_rdata").value), int(getattr(dut, f"{unit}_rb_err").value)


def unanswered(unit, addr):
    return AssertionError(f"{unit}: no register answer at {addr:#05x} within {LIMIT} cycles")


async def access_falling(dut, unit, addr, write=False, data=0, clock=None):
    """Request from now to the next falling edge, then wait on falling edges for the answer."""
    clock = dut.clk_core if clock is None else clock
    request(dut, addr, write, data)
    await FallingEdge(clock)
    dut.ctl_rb_req.value = 0
    for _ in range(LIMIT):
        result = answer(dut, unit)
        if result is not None:
            return result
        await FallingEdge(clock)
    raise unanswered(unit, addr)


async def access_rising(dut, unit, addr, write=False, data=0):
    """Request from now to the next rising edge, then sample each cycle for the answer. Returns the data,
    the error and the cycles the answer took, and leaves the bench one edge after the answer."""
    request(dut, addr, write, data)
    await RisingEdge(dut.clk_core)
    dut.ctl_rb_req.value = 0
    for cycles in range(1, LIMIT + 1):
        await ReadOnly()
        result = answer(dut, unit)
        if result is not None:
            await RisingEdge(dut.clk_core)
            return result + (cycles,)
        await RisingEdge(dut.clk_core)
    raise unanswered(unit, addr)


async def access_next_cycle(dut, unit, addr, write=False, data=0):
    """Request for one cycle between falling edges; the answer must come in that cycle."""
    await FallingEdge(dut.clk_core)
    request(dut, addr, write, data)
    await FallingEdge(dut.clk_core)
    dut.ctl_rb_req.value = 0
    dut.ctl_rb_write.value = 0
    result = answer(dut, unit)
    assert result is not None, f"{unit}: no answer in the cycle after the request to {addr:#x}"
    return result


class FallingEdgeRegisters:
    """reg_access, reg_read and reg_write of a bench that drives on falling edges; the bench sets unit."""

    unit = None

    async def reg_access(self, addr, write=False, data=0):
        return await access_falling(self.dut, self.unit, addr, write, data)

    async def reg_write(self, addr, data):
        _, err = await self.reg_access(addr, True, data)
        assert err == 0, f"write to {addr:#x} refused"

    async def reg_read(self, addr):
        data, err = await self.reg_access(addr, False)
        assert err == 0, f"read of {addr:#x} refused"
        return data
