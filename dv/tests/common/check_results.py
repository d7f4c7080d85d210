#!/usr/bin/env python3
"""Fail unless a cocotb results file exists, holds at least one test and no failure."""
import sys
import xml.etree.ElementTree as ET


def main() -> int:
    path = sys.argv[1]
    sim_rc = int(sys.argv[2]) if len(sys.argv) > 2 else 0
    try:
        root = ET.parse(path).getroot()
    except (OSError, ET.ParseError) as err:
        print(f"FAIL: no readable results file ({err}); simulator exit code {sim_rc}")
        return 1
    cases = root.findall(".//testcase")
    failed = [c.get("name") for c in cases if c.find("failure") is not None or c.find("error") is not None]
    skipped = [c.get("name") for c in cases if c.find("skipped") is not None]
    passed = len(cases) - len(failed) - len(skipped)
    for name in failed:
        print(f"FAILED: {name}")
    for name in skipped:
        print(f"SKIPPED: {name}")
    print(f"{path}: {passed} passed, {len(failed)} failed, {len(skipped)} skipped")
    if not cases:
        print("FAIL: the run executed no test")
        return 1
    if sim_rc != 0:
        print(f"FAIL: simulator exit code {sim_rc}")
        return 1
    return 1 if failed or skipped else 0


if __name__ == "__main__":
    sys.exit(main())
