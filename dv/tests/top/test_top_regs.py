"""Register map at the APB port: reset values, access types, holes, strobes and the C header."""
import os
import pathlib
import random
import re

import cocotb

import regmap
from top_env import TopEnv

UNMAPPED_WINDOWS = [window for window in range(16) if window << 12 not in regmap.WINDOW_BASES.values()]

# write-only registers whose table refuses a write of zero with pslverr (CMD: OP 0)
ZERO_WRITE_REFUSED = {("trk", "CMD")}


def field_mask(fields):
    """Bits that a register's field text names, less those it says read zero."""
    mask = 0
    zero = 0
    if not re.search(r"\[\d+(?::\d+)?\]", fields):
        return 0xFFFFFFFF
    for match in re.finditer(r"\[(\d+)(?::(\d+))?\]([^\[]*)", fields):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) is not None else high
        bits = ((1 << (high - low + 1)) - 1) << low
        if re.match(r"\s*reads? zero", match.group(3)):
            zero |= bits
        else:
            mask |= bits
    return mask & ~zero & 0xFFFFFFFF


def w1c_mask(fields):
    """Bits a W1C write clears: the fields marked (W1C), or the whole register when none is."""
    marked = 0
    for match in re.finditer(r"\[(\d+)(?::(\d+))?\]([^\[]*)", fields):
        if "(W1C)" in match.group(3):
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) is not None else high
            marked |= ((1 << (high - low + 1)) - 1) << low
    return marked or 0xFFFFFFFF


def all_registers(env):
    """Every documented register with a reset value. A memory data port has none, and a read moves its
    address, so the walk leaves it to the memory tests and says so."""
    registers = [reg for window in env.regs.values() for reg in window.values()]
    for reg in registers:
        if reg.reset is None:
            env.tb._log.info("%s: memory data port, left to the code memory tests", reg)
    return [reg for reg in registers if reg.reset is not None]


def missing_windows(env):
    return sorted(set(regmap.WINDOW_BASES) - set(env.regs))


async def quiet_start(env):
    """Reset both domains and keep the front end in reset so no counter moves."""
    await env.reset(core=True, fe=True, cycles=10)
    env.tb.rst_fe_n.value = 0
    await env.cycles(4)


@cocotb.test()
async def reset_values(tb):
    """Every documented register reads its reset value; WO and W1P read zero."""
    env = TopEnv(tb)
    await quiet_start(env)
    failures = []
    for reg in all_registers(env):
        rdata, error, _ = await env.apb.access(reg.address, False)
        expected = 0 if reg.access in ("WO", "W1P") else reg.reset
        if error:
            failures.append(f"{reg}: pslverr on read")
        elif rdata != expected:
            failures.append(f"{reg}: read 0x{rdata:08x}, expected 0x{expected:08x}")
    for failure in failures:
        tb._log.error(failure)
    assert not failures, f"{len(failures)} registers differ from their reset values"
    assert not missing_windows(env), f"no register table for windows {missing_windows(env)}"


@cocotb.test()
async def access_types(tb):
    """RW bits hold what is written, RO refuses writes, W1C clears nothing at rest."""
    env = TopEnv(tb)
    await quiet_start(env)
    failures = []
    for reg in all_registers(env):
        before, _, _ = await env.apb.access(reg.address, False)
        if reg.access == "RW":
            mask = field_mask(reg.fields)
            for pattern in (0xFFFFFFFF, 0x00000000, 0xA5A5A5A5 & mask, reg.reset):
                _, error, _ = await env.apb.access(reg.address, True, pattern)
                rdata, _, _ = await env.apb.access(reg.address, False)
                if error:
                    failures.append(f"{reg}: pslverr on write of 0x{pattern:08x}")
                elif rdata != pattern & mask:
                    failures.append(f"{reg}: wrote 0x{pattern:08x}, read 0x{rdata:08x}, "
                                    f"documented bits 0x{mask:08x}")
        elif reg.access == "RO":
            _, error, _ = await env.apb.access(reg.address, True, ~before & 0xFFFFFFFF)
            after, _, _ = await env.apb.access(reg.address, False)
            if not error:
                failures.append(f"{reg}: write to a read-only register gave no pslverr")
            if after != before:
                failures.append(f"{reg}: read-only value changed from 0x{before:08x} to 0x{after:08x}")
        elif reg.access == "W1C":
            # the W1C fields clear, read-only fields beside them keep their value
            clear = w1c_mask(reg.fields)
            _, error, _ = await env.apb.access(reg.address, True, 0xFFFFFFFF)
            after, _, _ = await env.apb.access(reg.address, False)
            if error or after != before & ~clear:
                failures.append(f"{reg}: W1C write of ones gave pslverr {error}, read 0x{after:08x}")
        elif reg.access == "WO":
            refused = (reg.window, reg.name) in ZERO_WRITE_REFUSED
            _, error, _ = await env.apb.access(reg.address, True, 0)
            after, _, _ = await env.apb.access(reg.address, False)
            if error != refused or after != 0:
                failures.append(f"{reg}: write of zero gave pslverr {error} (expected {refused}), read 0x{after:08x}")
        elif reg.access == "W1P":
            if before != 0:
                failures.append(f"{reg}: W1P register read 0x{before:08x}")
    for failure in failures:
        tb._log.error(failure)
    assert not failures, f"{len(failures)} access-type failures"


@cocotb.test()
async def holes_and_windows(tb):
    """Unlisted offsets in every window and every unmapped window give pslverr."""
    env = TopEnv(tb)
    await quiet_start(env)
    rng = random.Random(int(os.environ.get("COCOTB_RANDOM_SEED", "1")))
    failures = []
    for window, base in regmap.WINDOW_BASES.items():
        if window not in env.regs:
            continue
        listed = {reg.offset for reg in env.regs[window].values()}
        holes = [offset for offset in range(0, 0x1000, 4) if offset not in listed]
        write_holes = holes if window == "ctl" else rng.sample(holes, min(32, len(holes)))
        for offset in holes:
            _, error, _ = await env.apb.access(base + offset, False)
            if not error:
                failures.append(f"read of hole {window}+0x{offset:03x} gave no pslverr")
        for offset in write_holes:
            _, error, _ = await env.apb.access(base + offset, True, 0xFFFFFFFF)
            if not error:
                failures.append(f"write of hole {window}+0x{offset:03x} gave no pslverr")
    for window in UNMAPPED_WINDOWS:
        for offset in (0x000, 0x004, rng.randrange(0, 0x1000, 4), 0xFFC):
            address = window << 12 | offset
            for write in (False, True):
                _, error, waits = await env.apb.access(address, write, 0x12345678)
                if not error:
                    failures.append(f"{'write' if write else 'read'} of 0x{address:04x} gave no pslverr")
    for failure in failures[:50]:
        tb._log.error(failure)
    assert not failures, f"{len(failures)} accesses to holes or unmapped windows were taken"
    assert not missing_windows(env), f"no register table for windows {missing_windows(env)}"


@cocotb.test()
async def partial_strobes_and_byte_address(tb):
    """A write without all four strobes is refused and changes nothing; paddr[1:0] is ignored."""
    env = TopEnv(tb)
    await quiet_start(env)
    failures = []
    for reg in all_registers(env):
        if reg.access != "RW":
            continue
        before, _, _ = await env.apb.access(reg.address, False)
        for strobes in (0x0, 0x1, 0x3, 0x7, 0xE, 0x8):
            _, error, _ = await env.apb.access(reg.address, True, ~before & 0xFFFFFFFF, strobes)
            after, _, _ = await env.apb.access(reg.address, False)
            if not error:
                failures.append(f"{reg}: write with strobes {strobes:04b} gave no pslverr")
            if after != before:
                failures.append(f"{reg}: write with strobes {strobes:04b} changed it to 0x{after:08x}")
    ident = env.regs["ctl"]["ID"]
    for low in (1, 2, 3):
        rdata, error, _ = await env.apb.access(ident.address | low, False)
        if error or rdata != ident.reset:
            failures.append(f"ID read at byte offset {low}: 0x{rdata:08x}, pslverr {error}")
    for failure in failures:
        tb._log.error(failure)
    assert not failures, f"{len(failures)} strobe or byte-address failures"


def parse_header(path):
    """Plain numeric defines and one-argument array macros of the C header."""
    defines = {}
    arrays = {}
    for line in pathlib.Path(path).read_text().splitlines():
        match = re.match(r"\s*#define\s+(MGN_\w+)\s+\(?\s*(0[xX][0-9A-Fa-f]+|\d+)[uUlL]*\s*\)?\s*(/\*.*)?$", line)
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
            continue
        match = re.match(r"\s*#define\s+(MGN_\w+)\((\w)\)\s+\(\s*(0[xX][0-9A-Fa-f]+)[uU]?\s*\+\s*(\d+)[uU]?\s*\*"
                         r"\s*(\(uint32_t\))?\s*\(?\2\)?\s*\)", line)
        if match:
            arrays[match.group(1)] = (int(match.group(3), 16), int(match.group(4)))
    return defines, arrays


def header_address(defines, arrays, reg):
    """Address of a register as the header gives it, or None."""
    window = reg.window.upper()
    base = defines.get(f"MGN_WIN_{window}")
    if base is None:
        return None
    offset = defines.get(f"MGN_{window}_{reg.name}")
    if offset is None:
        array = re.fullmatch(r"([A-Z0-9_]*?)_?(\d+)", reg.name)
        if array:
            for stem in (array.group(1), array.group(1).rstrip("_")):
                if f"MGN_{window}_{stem}" in arrays:
                    first, stride = arrays[f"MGN_{window}_{stem}"]
                    offset = first + stride * int(array.group(2))
                    break
    return None if offset is None else base + offset


@cocotb.test()
async def c_header_matches(tb):
    """sw/include/mgn_regs.h names every documented register at its documented address, any reset
    value it gives is the documented one, and the design answers there with that value."""
    env = TopEnv(tb)
    root = pathlib.Path(os.environ.get("MGN_ROOT", "."))
    header = root / "sw" / "include" / "mgn_regs.h"
    assert header.exists(), f"{header} does not exist"
    defines, arrays = parse_header(header)
    await quiet_start(env)
    failures = []
    resets_checked = 0
    for reg in all_registers(env):
        address = header_address(defines, arrays, reg)
        if address is None:
            failures.append(f"{reg}: not in the header")
            continue
        if address != reg.address:
            failures.append(f"{reg}: header address 0x{address:04x}")
            continue
        stem = f"MGN_{reg.window.upper()}_{reg.name}"
        reset = defines.get(f"{stem}_VALUE", defines.get(f"{stem}_RESET"))
        expected = reset if reset is not None else reg.reset
        if reset is not None and reset != reg.reset:
            failures.append(f"{reg}: header value 0x{reset:08x}")
        if reg.access in ("WO", "W1P"):
            continue
        rdata, error, _ = await env.apb.access(address, False)
        resets_checked += int(reset is not None)
        if error or rdata != expected:
            failures.append(f"{reg}: design reads 0x{rdata:08x} (pslverr {error}) at the header's address")
    tb._log.info("header gives reset values for %d registers", resets_checked)
    missing = {}
    for failure in failures:
        if failure.endswith("not in the header"):
            window = failure.split(".")[0]
            missing[window] = missing.get(window, 0) + 1
        else:
            tb._log.error(failure)
    for window, count in missing.items():
        tb._log.error("%d registers of window %s are not in the header", count, window)
    assert not failures, f"{len(failures)} header mismatches"
