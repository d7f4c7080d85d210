#!/usr/bin/env python3
"""Add up every results file under the given folders and print one closing line."""
import sys
import pathlib
import xml.etree.ElementTree as ET

total_pass = total_fail = total_skip = 0
problems = []
if len(sys.argv) < 2:
    problems.append("no results folder given")
paths = []
for folder in sys.argv[1:]:
    found = sorted(pathlib.Path(folder).rglob("results.xml"))
    if not found:
        problems.append(f"no results file under {folder}")
    paths += found
for path in paths:
    try:
        cases = ET.parse(path).getroot().findall(".//testcase")
    except (OSError, ET.ParseError) as err:
        problems.append(f"{path} is unreadable ({err})")
        continue
    if not cases:
        problems.append(f"{path} holds no test")
    for case in cases:
        if case.find("failure") is not None or case.find("error") is not None:
            total_fail += 1
        elif case.find("skipped") is not None:
            total_skip += 1
        else:
            total_pass += 1
for problem in problems:
    print(f"FAIL: {problem}")
print(f"{total_pass} passed, {total_fail} failed, {total_skip} skipped")
sys.exit(1 if problems or total_fail or total_skip or not total_pass else 0)
