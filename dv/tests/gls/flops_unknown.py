#!/usr/bin/env python3
"""Sum up the netlist flops that the probe found unknown after reset, by unit and register."""
import argparse
import collections
import re
import sys

PROBE_LINE = re.compile(r"MGN_GLS_UNKNOWN_FLOP (\S+)")

# Synthesis names each flop after its RTL register and bit, then its kind:
# PN0 or PN1 in the kind is an asynchronous reset, active low.
FLOP_NAME = re.compile(r"^(?P<register>.*?)(?:\[(?P<bit>\d+)\])?\$_(?P<kind>[A-Z0-9]+(?:_[A-Z0-9]+)*)_$")


def flop_name(path):
    """Netlist instance name of a probe path such as mgn_tb.dut.\\u_ctl.x_q[3]$_DFF_PN0_ .u_x_probe."""
    name = path.removesuffix(".u_x_probe").strip()
    name = name.removeprefix("mgn_tb.dut.").lstrip("\\").strip()
    return name


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", help="simulator log of the netlist run")
    args = parser.parse_args()

    names = []
    with open(args.log, errors="replace") as handle:
        for line in handle:
            match = PROBE_LINE.search(line)
            if match:
                names.append(flop_name(match.group(1)))
    if not names:
        print("no probe lines in the log: either every flop is known or the probe did not run")
        return 1

    registers = collections.Counter()
    units = collections.Counter()
    reset_registers = collections.Counter()
    unparsed = []
    for name in names:
        match = FLOP_NAME.match(name)
        if not match:
            unparsed.append(name)
            continue
        register = match.group("register")
        registers[register] += 1
        units[register.split(".")[0]] += 1
        if "PN0" in match.group("kind") or "PN1" in match.group("kind"):
            reset_registers[register] += 1

    print(f"{len(names)} flops unknown 16 cycles after the core reset is released")
    print(f"{sum(reset_registers.values())} of them have an asynchronous reset")
    print()
    print("by unit:")
    for unit, count in sorted(units.items()):
        print(f"  {unit:12s} {count:8d}")
    print()
    print("registers with a reset that are still unknown:")
    for register, count in sorted(reset_registers.items()):
        print(f"  {register} ({count} bits)")
    if not reset_registers:
        print("  none")
    print()
    print("every unknown register:")
    for register, count in sorted(registers.items()):
        print(f"  {register} ({count} bits)")
    if unparsed:
        print(f"{len(unparsed)} instance names not understood, first: {unparsed[0]}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
