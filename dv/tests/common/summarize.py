#!/usr/bin/env python3
"""Add up every results file under the given folders and print one closing line."""
import sys
import pathlib
import xml.etree.ElementTree as ET

total_pass = total_fail = total_skip = 0
paths = sorted(path for folder in sys.argv[1:] for path in pathlib.Path(folder).rglob("results.xml"))
for path in paths:
    root = ET.parse(path).getroot()
    for case in root.findall(".//testcase"):
        if case.find("failure") is not None or case.find("error") is not None:
            total_fail += 1
        elif case.find("skipped") is not None:
            total_skip += 1
        else:
            total_pass += 1
print(f"{total_pass} passed, {total_fail} failed, {total_skip} skipped")
sys.exit(1 if total_fail or total_skip or not total_pass else 0)
