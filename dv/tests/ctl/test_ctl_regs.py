"""Register map, access types, unit windows and interrupts of mgn_ctl."""

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from mgn_watchdog import watchdog
from ctl_env import APB_LIMIT, DESC_BASE, HELD_BASE, IRQ, REG, REG_SPEC, UNITS, CtlEnv

HOLES = [0x04C, 0x050, 0x0FC, 0x180, 0x1FC, 0x300, 0x800, 0xFFC]


@cocotb.test()
@watchdog(20_000)
async def reset_values(dut):
    env = CtlEnv(dut)
    await env.start()
    for name, (_, reset, _) in REG_SPEC.items():
        value = await env.reg(name)
        assert value == reset, f"{name} reads {value:#x}, reset value is {reset:#x}"
    for word in range(32):
        assert await env.read(DESC_BASE + 4 * word) == 0, f"DESC{word} not zero after reset"
    for word in range(64):
        assert await env.read(HELD_BASE + 4 * word) == 0, f"HELD_WORD{word} not zero after reset"
    assert int(dut.irq.value) == 0


@cocotb.test()
@watchdog(20_000)
async def access_types(dut):
    env = CtlEnv(dut)
    await env.start()
    rng = env.rng

    # read-write registers keep exactly their writable bits
    for name, (access, reset, mask) in REG_SPEC.items():
        if access != "RW":
            continue
        for _ in range(3):
            value = rng.getrandbits(32)
            await env.set_reg(name, value)
            got = await env.reg(name)
            assert got == value & mask, f"{name}: wrote {value:#x}, read {got:#x}"
        await env.set_reg(name, reset)

    # read-only registers refuse writes and keep their value
    for name, (access, reset, _) in REG_SPEC.items():
        if access == "RO":
            await env.set_reg(name, 0xFFFFFFFF, err=True)
            assert await env.reg(name) == reset, f"{name} changed by a refused write"

    # write-only and pulse registers read zero
    for name, (access, _, _) in REG_SPEC.items():
        if access in ("WO", "W1P"):
            assert await env.reg(name) == 0, f"{name} does not read zero"

    # staging registers
    words = [rng.getrandbits(32) for _ in range(32)]
    for idx, word in enumerate(words):
        await env.write(DESC_BASE + 4 * idx, word)
    for idx, word in enumerate(words):
        assert await env.read(DESC_BASE + 4 * idx) == word, f"DESC{idx} read back wrong"

    # held words are read-only
    await env.write(HELD_BASE + 8, 1, err=True)
    assert await env.read(HELD_BASE + 8) == 0

    # holes in the control window
    for offset in HOLES:
        await env.read(offset, err=True)
        await env.write(offset, 0x1234, err=True)

    # partial writes change nothing, in any window
    await env.set_reg("RING_BASE", 0x12345600)
    for strb in (0x0, 0x1, 0x7, 0xE, 0x8):
        await env.write(REG["RING_BASE"], 0xFFFFFF00, strb=strb, err=True)
        assert await env.reg("RING_BASE") == 0x12345600
        await env.write(DESC_BASE + 4 * 5, 0xFFFFFFFF, strb=strb, err=True)
        assert await env.read(DESC_BASE + 4 * 5) == words[5]
    await env.write(REG["IRQ_ENABLE"], 0x3FF, strb=0x3, err=True)
    assert await env.reg("IRQ_ENABLE") == 0

    # windows with no unit
    for window in range(12, 16):
        await env.read(window << 12, err=True)
        await env.write((window << 12) | 0x10, 1, err=True)
        await env.write((window << 12) | 0x10, 1, strb=0x1, err=True)

    # paddr[1:0] are ignored
    await env.write(REG["RING_RD"] | 0x3, 0x00AB)
    assert await env.read(REG["RING_RD"] | 0x1) == 0x00AB

    assert max(env.apb_cycles) <= APB_LIMIT


@cocotb.test()
@watchdog(20_000)
async def unit_windows(dut):
    env = CtlEnv(dut)
    await env.start()
    rng = env.rng

    for window, unit in enumerate(UNITS, start=1):
        base = window << 12
        for delay in (1, 16, None):
            env.unit_mode[unit] = delay if delay is not None else "normal"
            offset = rng.randrange(0, 0x800, 4)
            value = rng.getrandbits(32)
            env.unit_requests[unit].clear()
            await env.write(base + offset + 3, value)
            assert env.unit_requests[unit] == [(1, offset, value)], (
                f"{unit}: request {env.unit_requests[unit]}"
            )
            assert await env.read(base + offset) == value, f"{unit}: read back"
            assert env.unit_requests[unit][-1][:2] == (0, offset), f"{unit}: read request"
        env.unit_mode[unit] = "normal"

        # never written: the stand-in answers with its own pattern
        assert await env.read(base + 0x7FC) == (window - 1) << 24 | 0x7FC

        # the unit refuses an offset
        await env.read(base + 0x900, err=True)
        await env.write(base + 0x904, 5, err=True)

        # a partial write never reaches the unit
        env.unit_requests[unit].clear()
        await env.write(base + 0x10, 7, strb=0x3, err=True)
        assert env.unit_requests[unit] == []

        # a unit that never answers
        env.unit_mode[unit] = "silent"
        await env.read(base + 0x20, err=True)
        await env.write(base + 0x20, 9, err=True)
        env.unit_mode[unit] = 17
        await env.read(base + 0x24, err=True)
        await ClockCycles(dut.clk_core, 4)
        env.unit_mode[unit] = "normal"
        assert await env.read(base + 0x7F8) == (window - 1) << 24 | 0x7F8

    assert max(env.apb_cycles) <= APB_LIMIT, f"slowest access {max(env.apb_cycles)} cycles"


@cocotb.test()
@watchdog(20_000)
async def interrupts(dut):
    env = CtlEnv(dut)
    await env.start()
    events = {
        "fe_evt_gap_a": IRQ["GAP_A"],
        "fe_evt_gap_b": IRQ["GAP_B"],
        "fe_evt_ovf": IRQ["OVF"],
        "fe_evt_hist": IRQ["HIST"],
        "snap_evt": IRQ["SNAP"],
    }

    # each event sets its own bit; irq follows status AND enable
    for name, bit in events.items():
        await env.pulse(name)
        await ClockCycles(dut.clk_core, 2)
        assert await env.reg("IRQ_STATUS") == 1 << bit, name
        assert int(dut.irq.value) == 0
        await env.set_reg("IRQ_ENABLE", 1 << bit)
        await ClockCycles(dut.clk_core, 2)
        assert int(dut.irq.value) == 1, f"irq low with {name} enabled"
        await env.set_reg("IRQ_ENABLE", 0x3FF & ~(1 << bit))
        await ClockCycles(dut.clk_core, 2)
        assert int(dut.irq.value) == 0
        await env.set_reg("IRQ_STATUS", 0x3FF & ~(1 << bit))
        assert await env.reg("IRQ_STATUS") == 1 << bit, "W1C cleared a bit written with zero"
        await env.set_reg("IRQ_STATUS", 1 << bit)
        assert await env.reg("IRQ_STATUS") == 0
        await env.set_reg("IRQ_ENABLE", 0)

    # a clearing write and a new event in one cycle: the event wins
    await env.set_reg("IRQ_ENABLE", 1 << IRQ["GAP_B"])
    await env.pulse("fe_evt_gap_b")
    cocotb.start_soon(env.set_reg("IRQ_STATUS", 1 << IRQ["GAP_B"]))
    for _ in range(200):
        await RisingEdge(dut.clk_core)
        await ReadOnly()
        if int(dut.ctl_loc_req.value):
            break
    assert int(dut.ctl_loc_req.value), "the IRQ_STATUS write never reached the registers"
    await Timer(1, unit="ps")
    dut.fe_evt_gap_b.value = 1
    await RisingEdge(dut.clk_core)
    dut.fe_evt_gap_b.value = 0
    await env.apb.wait()
    await ClockCycles(dut.clk_core, 2)
    assert await env.reg("IRQ_STATUS") == 1 << IRQ["GAP_B"], "W1C lost an event of its own cycle"
    assert int(dut.irq.value) == 1
    await env.set_reg("IRQ_STATUS", 0x3FF)
    await ClockCycles(dut.clk_core, 2)
    assert int(dut.irq.value) == 0


@cocotb.test()
@watchdog(20_000)
async def access_timing(dut):
    """Wait states as doc/ctl.rst gives them."""
    env = CtlEnv(dut)
    await env.start()

    async def waits(access):
        await ClockCycles(dut.clk_core, 2)
        env.wait_states.clear()
        await access
        await ClockCycles(dut.clk_core, 2)
        assert len(env.wait_states) == 1
        return env.wait_states[0]

    assert await waits(env.reg("ID")) == 2
    assert await waits(env.set_reg("IRQ_ENABLE", 1)) == 2
    assert await waits(env.read(0x300, err=True)) == 2
    assert await waits(env.write(0xC000, 1, err=True)) == 1
    assert await waits(env.write(0x1000, 1, strb=0x1, err=True)) == 1
    assert await waits(env.set_reg("PUSH", 1)) == 6
    for delay in (1, 5, 16):
        env.unit_mode["fft"] = delay
        assert await waits(env.read(0x5000)) == delay + 2, f"unit answering after {delay}"
    env.unit_mode["fft"] = "silent"
    assert await waits(env.read(0x5004, err=True)) == 18
    env.unit_mode["fft"] = "normal"
    for word in range(32):
        await env.write(0x100 + 4 * word, 0)
    await env.write(0x100, 8 << 12)
    await env.write(0x104, 0x00010101)
    await env.write(0x10C, 0x00010001)
    await env.write(0x140, (10 << 4) | (10 << 9))
    assert await waits(env.set_reg("PUSH", 1)) == 38
    assert (await env.reg("PUSH_RESULT")) == 0x100
