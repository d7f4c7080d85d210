"""The synthesized netlist from unknown values: both resets, then known control outputs and reset values."""
import time

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from test_top_regs import all_registers, quiet_start
from top_env import TopEnv

# outputs the interface gives as handshake, error and interrupt lines
CONTROL_OUTPUTS = ("pready", "pslverr", "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "irq")

# values the interface requires while rst_core_n is low
IN_RESET = {"pready": 0, "pslverr": 0, "prdata": 0, "m_axi_awvalid": 0, "m_axi_wvalid": 0, "m_axi_bready": 0}

# AXI fields the interface fixes
FIXED_FIELDS = {"m_axi_awid": 0, "m_axi_awsize": 3, "m_axi_awburst": 1, "m_axi_awlock": 0,
                "m_axi_awcache": 0b0011, "m_axi_awprot": 0, "m_axi_awqos": 0, "m_axi_wstrb": 0xFF}

# outputs that carry data only while their valid or ready is high; unknown bits are logged, not failed
DATA_OUTPUTS = ("prdata", "m_axi_awaddr", "m_axi_awlen", "m_axi_wdata", "m_axi_wlast")

IDLE_CYCLES = 200


def known(value):
    return all(bit in "01" for bit in str(value))


class PortWatch:
    """Samples the outputs of mgn_top after every rising clk_core edge from the moment it starts."""

    def __init__(self, tb, limit=20, progress=500):
        self.tb = tb
        self.limit = limit
        self.progress = progress
        self.started = time.monotonic()
        self.cycles = 0
        self.faults = []
        self.fault_count = 0
        self.unknown_data = dict.fromkeys(DATA_OUTPUTS, 0)

    def fault(self, text):
        # logged at once as well, so that a run stopped early still shows its first faults
        self.fault_count += 1
        if len(self.faults) < self.limit:
            self.faults.append(f"cycle {self.cycles}: {text}")
            self.tb._log.error("cycle %d: %s", self.cycles, text)

    async def run(self):
        tb = self.tb
        while True:
            await RisingEdge(tb.clk_core)
            await ReadOnly()
            self.cycles += 1
            if self.cycles % self.progress == 0:
                elapsed = time.monotonic() - self.started
                tb._log.info("%d cycles watched in %.0f s (%.2f cycles/s)", self.cycles, elapsed,
                             self.cycles / elapsed)
            in_reset = str(tb.rst_core_n.value) == "0"
            for name in CONTROL_OUTPUTS:
                value = getattr(tb, name).value
                if not known(value):
                    self.fault(f"{name} is {value}")
            if in_reset:
                for name, expected in IN_RESET.items():
                    value = getattr(tb, name).value
                    if not known(value) or int(value) != expected:
                        self.fault(f"{name} is {value} in reset, the interface requires {expected}")
            else:
                for name, expected in FIXED_FIELDS.items():
                    value = getattr(tb, name).value
                    if not known(value) or int(value) != expected:
                        self.fault(f"{name} is {value}, the interface fixes it at {expected}")
            for name in DATA_OUTPUTS:
                if not known(getattr(tb, name).value):
                    self.unknown_data[name] += 1

    def check(self, log):
        for name, count in self.unknown_data.items():
            if count:
                log.info("%s had unknown bits in %d of %d sampled cycles", name, count, self.cycles)
        assert not self.faults, (f"{self.fault_count} output faults in {self.cycles} cycles: "
                                 + "; ".join(self.faults))


@cocotb.test()
async def control_outputs_known_after_reset(tb):
    """From unknown flops, both resets make every control output known, and it stays known."""
    env = TopEnv(tb)
    before = {name: str(getattr(tb, name).value) for name in CONTROL_OUTPUTS}
    tb._log.info("outputs before the resets: %s", before)
    watch = PortWatch(tb)
    cocotb.start_soon(watch.run())

    # Both resets are released together, and the front end goes back into reset
    # a cycle later so that its counters hold their reset values while we read.
    started = time.monotonic()
    env.player.idle()
    env.player.stop(env.build_dir)
    await quiet_start(env)
    failures = []
    for reg in all_registers(env):
        expected = 0 if reg.access in ("WO", "W1P") else reg.reset
        try:
            rdata, error, _ = await env.apb.access(reg.address, False)
        except ValueError:
            # unknown pready or prdata: finish the access and go on with the next register
            await RisingEdge(env.clk)
            env.apb.idle()
            failures.append(f"{reg}: unknown bits in pready or prdata")
            continue
        if error:
            failures.append(f"{reg}: pslverr on read")
        elif rdata != expected:
            failures.append(f"{reg}: read 0x{rdata:08x}, expected 0x{expected:08x}")
    elapsed = time.monotonic() - started
    tb._log.info("%d registers read in %d core cycles and %.1f s of wall time (%.2f cycles/s)",
                 len(all_registers(env)), watch.cycles, elapsed, watch.cycles / elapsed)

    env.tb.rst_fe_n.value = 1
    await env.cycles(IDLE_CYCLES)
    assert str(tb.m_axi_bready.value) == "1", "bready low out of reset"

    for failure in failures:
        tb._log.error(failure)
    watch.check(tb._log)
    assert not failures, f"{len(failures)} registers differ from their reset values"
