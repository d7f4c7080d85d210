"""Verilator runner for the top-level builds with only the testbench public."""

import cocotb_tools.runner


class TestbenchPublicVerilator(cocotb_tools.runner.Verilator):
    """The runner makes every signal of the design public and writable, which forces the model
    to evaluate most of its logic on each write from cocotb. The tests touch only the testbench,
    so the build leaves the flag out and dv/tests/top/coverage_public.vlt makes the testbench
    public instead."""

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        return commands
