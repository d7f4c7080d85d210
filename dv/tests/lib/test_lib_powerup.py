"""RAM wrappers from power-up: every variable unknown, reset with no clock, then plain traffic."""
import os
import random

import cocotb
from cocotb.triggers import Timer

from mgn_watchdog import start_watchdog

HALF_PERIOD_NS = 5
RESET_NS = 50
CYCLES = 90


def known(signal):
    return signal.value.is_resolvable


def number(signal):
    return int(signal.value) if signal.value.is_resolvable else None


def macro_cells(wrapper, ports, depth, width):
    """(row, cell) for every macro cell of a wrapper, an empty list in a flop build.

    The tiling follows from the first cell's pin widths. We avoid len() on the
    generate arrays, because on the PDK model build it made the simulator's
    interface log a message that Python could not decode.
    """
    try:
        first = wrapper.g_macro.g_row[0].g_col[0].u_cell
    except AttributeError:
        return []
    macro_depth = 1 << len(first.wr_addr if ports == 2 else first.addr)
    macro_width = len(first.wr_data if ports == 2 else first.din)
    rows = -(-depth // macro_depth)
    columns = -(-width // macro_width)
    return [(row, wrapper.g_macro.g_row[row].g_col[column].u_cell)
            for row in range(rows) for column in range(columns)]


class Wrapper:
    """One wrapper instance: its requests as it sees them, a word model and the checks on its pins.

    window is the span of top-level addresses that reaches this instance, since
    the bench's small instances only see the low addresses.
    """

    def __init__(self, name, handle, rdata, ports, window):
        self.name = name
        self.handle = handle
        self.rdata = rdata
        self.ports = ports
        self.window = window
        self.cells = macro_cells(handle, ports, window, len(rdata))
        address_pin = "wr_addr" if ports == 2 else "addr"
        self.macro_depth = 1 << len(getattr(self.cells[0][1], address_pin)) if self.cells else None
        self.contents = {}
        self.last_write = None
        self.last_read = False
        self.reads = [None, None]
        self.expected = None
        self.words_read = 0
        self.writes_seen = 0
        self.first_write_cycle = None

    def check_reset(self, problems):
        """During reset, before any edge: read valid low, no macro write."""
        self.check_read_valid(problems, "in reset", False)
        self.check_cells(problems, "in reset", None)

    def check_read_valid(self, problems, when, expected):
        valid = self.handle.ram_read_s1
        if not known(valid):
            problems.append(f"{when}: {self.name} read valid is {valid.value}")
        elif int(valid.value) != int(expected):
            problems.append(f"{when}: {self.name} read valid {int(valid.value)}, expected {int(expected)}")
        if self.ports == 2 and self.cells:
            bypass = self.handle.g_macro.bypass_s1
            if not known(bypass):
                problems.append(f"{when}: {self.name} bypass select is {bypass.value}")

    def check_cells(self, problems, when, write):
        """write is (address, word) that the macros must take at the coming edge, or None."""
        for row, cell in self.cells:
            wanted = write is not None and write[0] // self.macro_depth == row
            if self.ports == 2:
                strobe = cell.wr_en
                address_pin = cell.wr_addr
            else:
                strobe = cell.men
                address_pin = cell.addr
                if not known(cell.wen) or not known(cell.ren):
                    problems.append(f"{when}: {self.name} row {row} write or read select unknown")
            if not known(strobe):
                problems.append(f"{when}: {self.name} row {row} macro write enable is {strobe.value}")
                continue
            writing = int(strobe.value) == 1 and (self.ports == 2 or int(cell.wen.value) == 1)
            if writing != wanted:
                problems.append(f"{when}: {self.name} row {row} macro write {int(writing)}, expected {int(wanted)}")
            elif writing and number(address_pin) != write[0] % self.macro_depth:
                problems.append(f"{when}: {self.name} row {row} writes word {number(address_pin)}, "
                                f"expected {write[0] % self.macro_depth}")
            self.writes_seen += int(writing)

    def check_rdata(self, problems, when):
        arrived = self.reads.pop(0)
        if arrived is not None:
            self.expected = arrived
            self.words_read += int(arrived != "unknown")
        if self.expected is None or self.expected == "unknown":
            return
        observed = number(self.rdata)
        if observed != self.expected:
            shown = f"{observed:#x}" if observed is not None else str(self.rdata.value)
            problems.append(f"{when}: {self.name} rdata {shown}, expected {self.expected:#x}")

    def cycle(self, problems, cycle, write, read):
        """Checks before the edge of a cycle, then the model update at the edge.

        write is (address, word) or None, read an address or None, both in top-level addresses.
        """
        when = f"cycle {cycle}"
        write = write if write is not None and write[0] < self.window else None
        read = read if read is not None and read < self.window else None
        if write is not None and self.first_write_cycle is None:
            self.first_write_cycle = cycle
        self.check_read_valid(problems, when, self.last_read)
        self.check_rdata(problems, when)
        if self.cells:
            # the two-port macro build takes each write one edge late
            self.check_cells(problems, when, self.last_write if self.ports == 2 else write)
        self.reads.append(self.contents.get(read, "unknown") if read is not None else None)
        self.last_read = read is not None
        if write is not None:
            self.contents[write[0]] = write[1]
        self.last_write = write


class LibBench:
    """mgn_lib_tb: both wrappers, a tiled and a flop size of each, on clk_a."""

    def __init__(self, dut):
        self.dut = dut
        self.clock = dut.clk_a
        self.resets = [dut.rst_a_n, dut.rst_b_n]
        self.depth_1p = 300
        self.depth_2p = 600
        self.width_1p = 40
        self.width_2p = 20
        self.wrappers_1p = [
            Wrapper("ram_1p 300x40", dut.u_ram_1p_big, dut.r1_big_rdata, 1, 300),
            Wrapper("ram_1p 64x40", dut.u_ram_1p_small, dut.r1_small_rdata, 1, 64),
        ]
        self.wrappers_2p = [
            Wrapper("ram_2p 600x20", dut.u_ram_2p_big, dut.r2_big_rd_data, 2, 600),
            Wrapper("ram_2p 128x20", dut.u_ram_2p_small, dut.r2_small_rd_data, 2, 128),
        ]

    def hold_still(self):
        self.dut.clk_b.value = 0
        for name in ("sf_in_valid", "sf_out_ready", "af_wr_valid", "af_rd_ready", "sf_in_data", "af_wr_data"):
            getattr(self.dut, name).value = 0

    def drive_1p(self, enable, write_enable, address, word):
        self.dut.r1_en.value = enable
        self.dut.r1_we.value = write_enable
        self.dut.r1_addr.value = address
        self.dut.r1_wdata.value = word

    def drive_2p(self, write_address, word, read_enable, read_address):
        self.dut.r2_wr_en.value = 1
        self.dut.r2_wr_addr.value = write_address
        self.dut.r2_wr_data.value = word
        self.dut.r2_rd_en.value = read_enable
        self.dut.r2_rd_addr.value = read_address


class MacroBench:
    """mgn_lib_macro_tb: one wrapper of a shipped size on the PDK macro models."""

    def __init__(self, dut):
        self.dut = dut
        self.clock = dut.clk
        self.resets = [dut.rst_n]
        ports = int(os.environ["MGN_MACRO_PORTS"])
        width = int(os.environ["MGN_MACRO_WIDTH"])
        depth = int(os.environ["MGN_MACRO_DEPTH"])
        name = f"ram_{ports}p {depth}x{width}"
        self.depth_1p = self.depth_2p = depth
        self.width_1p = self.width_2p = width
        self.wrappers_1p = []
        self.wrappers_2p = []
        if ports == 1:
            self.wrappers_1p.append(Wrapper(name, dut.g_1p.u_ram, dut.rdata, 1, depth))
        else:
            self.wrappers_2p.append(Wrapper(name, dut.g_2p.u_ram, dut.rdata, 2, depth))

    def hold_still(self):
        if not self.wrappers_2p:
            self.dut.rd_en.value = 0
            self.dut.rd_addr.value = 0

    def drive_1p(self, enable, write_enable, address, word):
        if self.wrappers_1p:
            self.dut.en.value = enable
            self.dut.we.value = write_enable
            self.dut.addr.value = address
            self.dut.wdata.value = word

    def drive_2p(self, write_address, word, read_enable, read_address):
        if self.wrappers_2p:
            self.dut.en.value = 1
            self.dut.we.value = 1
            self.dut.addr.value = write_address
            self.dut.wdata.value = word
            self.dut.rd_en.value = read_enable
            self.dut.rd_addr.value = read_address


def plan_1p(rng, depth, width):
    """Three idle cycles, a burst of writes, the words read back, then rewrites each read at once."""
    addresses = [0, 1, depth // 2, depth - 1] + [a for a in (63, 255, 256) if a < depth]
    addresses += rng.sample(range(depth), min(depth, 10))
    addresses = list(dict.fromkeys(addresses))
    steps = [None] * 3
    steps += [("write", address, rng.getrandbits(width)) for address in addresses]
    steps += [("read", address, 0) for address in rng.sample(addresses, len(addresses))]
    for address in rng.sample(addresses, min(6, len(addresses))):
        steps += [("write", address, rng.getrandbits(width)), ("read", address, 0)]
    return steps


def plan_2p(cycle, rng, depth, width, history):
    """A write every cycle from reset on; reads follow the writes 0, 1, 2, 3 or 6 cycles behind."""
    write_address = (cycle * 37 + 5) % depth
    word = rng.getrandbits(width)
    read_address = None
    if cycle > 4:
        lag = (0, 1, 2, 3, 6)[cycle % 5]
        read_address = write_address if lag == 0 else history[-lag]
    history.append(write_address)
    return write_address, word, read_address


@cocotb.test()
async def ram_powerup(dut):
    """From unknown values: reset with no edge, write enable tied high, macro writes and read valid known."""
    bench = MacroBench(dut) if hasattr(dut, "rst_n") else LibBench(dut)
    wrappers = bench.wrappers_1p + bench.wrappers_2p
    rng = random.Random(41 + 1000 * cocotb.RANDOM_SEED)
    bench.clock.value = 0
    await Timer(HALF_PERIOD_NS, unit="ns")

    # The output register has no reset, so an unknown rdata shows that the run started from X.
    started_known = [w.name for w in wrappers if known(w.rdata)]
    assert not started_known, f"rdata known before any reset or edge ({started_known}), the run is not four-state"

    # reset with the clock held low
    for reset in bench.resets:
        reset.value = 0
    bench.hold_still()
    bench.drive_1p(0, 0, 0, 0)
    bench.drive_2p(0, 0, 0, 0)
    await Timer(1, unit="ns")
    problems = []
    for wrapper in wrappers:
        wrapper.check_reset(problems)
    await Timer(RESET_NS, unit="ns")
    for reset in bench.resets:
        reset.value = 1
    await Timer(HALF_PERIOD_NS, unit="ns")

    start_watchdog(bench.clock, CYCLES + 10, "ram_powerup")
    steps_1p = plan_1p(rng, bench.depth_1p, bench.width_1p)
    history = []
    for cycle in range(1, CYCLES + 1):
        step = steps_1p[cycle - 1] if cycle <= len(steps_1p) else None
        write_1p = read_1p = None
        if step is None:
            bench.drive_1p(0, 0, 0, 0)
        else:
            kind, address, word = step
            bench.drive_1p(1, int(kind == "write"), address, word)
            if kind == "write":
                write_1p = (address, word)
            else:
                read_1p = address
        write_address, word, read_address = plan_2p(cycle, rng, bench.depth_2p, bench.width_2p, history)
        bench.drive_2p(write_address, word, int(read_address is not None), read_address or 0)
        await Timer(1, unit="ns")

        for wrapper in bench.wrappers_1p:
            wrapper.cycle(problems, cycle, write_1p, read_1p)
        for wrapper in bench.wrappers_2p:
            wrapper.cycle(problems, cycle, (write_address, word), read_address)

        # The edge still comes after a failed check, so that the bound checkers see it too.
        await Timer(HALF_PERIOD_NS - 1, unit="ns")
        bench.clock.value = 1
        await Timer(HALF_PERIOD_NS, unit="ns")
        bench.clock.value = 0
        assert not problems, "\n".join(problems)
        problems = []

    for wrapper in wrappers:
        assert wrapper.words_read >= 3, f"{wrapper.name}: only {wrapper.words_read} words read back"
        if wrapper.cells:
            assert wrapper.writes_seen > 0, f"{wrapper.name}: no macro write seen"
        dut._log.info("%s: first write requested in cycle %s, %d macro cell writes, %d words read back",
                      wrapper.name, wrapper.first_write_cycle, wrapper.writes_seen, wrapper.words_read)
