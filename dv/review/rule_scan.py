#!/usr/bin/env python3
"""Text checks of the design rules that need no elaboration, over every file in rtl/."""

import argparse
import collections
import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import unreset_regs  # noqa: E402

LOGIC_LINES_MAX = 600

# named widths of mgn_defs.vh and the signal-name words that carry them
NAMED_WIDTHS = {
    ("tick",): (48, "MGN_TICK_W"),
    ("pass",): (11, "MGN_PASS_W"),
    ("plane",): (7, "MGN_PLANE_W"),
    ("bin",): (7, "MGN_BIN_W"),
    ("point",): (13, "MGN_POINT_W"),
    ("exp",): (6, "MGN_EXP_W"),
    ("seg",): (8, "MGN_SEG_W"),
    ("rb", "addr"): (12, "MGN_RB_ADDR_W"),
    ("rb", "wdata"): (32, "MGN_RB_DATA_W"),
    ("rb", "rdata"): (32, "MGN_RB_DATA_W"),
    ("job", "desc"): (1024, "MGN_DESC_W"),
    ("paddr",): (16, "MGN_PADDR_W"),
}

DECLARATION = re.compile(
    r"\s*(input|output|inout)?\s*(wire|reg)?\s*(signed)?\s*\[\s*(\d+)\s*:\s*0\s*\]\s*(\w+)"
)


def named_width(name, width):
    words = name.split("_")
    for key, (named, parameter) in NAMED_WIDTHS.items():
        hit = any(tuple(words[i : i + len(key)]) == key for i in range(len(words)))
        if hit and width == named:
            return parameter
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("root", nargs="?", default="rtl")
    args = parser.parse_args()

    files = sorted(pathlib.Path(args.root).rglob("*.v"))
    headers = sorted(pathlib.Path(args.root).rglob("*.vh"))
    modules = set()
    for path in files:
        modules |= set(re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.M))

    report = collections.defaultdict(list)
    instances = 0
    widths = collections.Counter()
    for path in files + headers:
        text = unreset_regs.strip_comments(path.read_text())
        lines = text.splitlines()

        # divide and modulo, to be judged by hand: constants are fine
        for number, line in enumerate(lines, 1):
            if re.search(r"[^/*]/[^/*]|%", line) and "$error" not in line:
                report["divide or modulo"].append("%s:%d: %s" % (path, number, line.strip()))

        if path.suffix == ".vh":
            continue

        # logic lines
        logic = sum(1 for line in lines if line.strip())
        if logic > LOGIC_LINES_MAX:
            report["over %d lines of logic" % LOGIC_LINES_MAX].append("%s: %d" % (path, logic))

        for number, line in enumerate(lines, 1):
            stripped = line.strip()
            if re.search(r"\binitial\b", stripped):
                report["initial block"].append("%s:%d" % (path, number))
            single = re.sub(r"for\s*\(.*?\)", "for()", stripped)
            if single.count(";") > 1:
                report["two statements on a line"].append("%s:%d: %s" % (path, number, stripped))
            body = re.sub(r"\[.*?\]|\{.*?\}|\(.*?\)", "", stripped).split("=")[0].rstrip(",")
            if re.match(r"(input|output|inout)\b", stripped) and "," in body:
                report["two ports on a line"].append("%s:%d: %s" % (path, number, stripped))
            elif re.match(r"(reg|wire|integer)\b", stripped) and "," in body:
                report["several signals declared on a line"].append("%s:%d" % (path, number))
            match = DECLARATION.match(line)
            if match and (match.group(1) or match.group(2)):
                parameter = named_width(match.group(5), int(match.group(4)) + 1)
                if parameter:
                    kind = "port" if match.group(1) else "internal"
                    widths[kind] += 1
                    report["literal width with a name (%s)" % kind].append(
                        "%s:%d: %s could be %s" % (path, number, match.group(5), parameter)
                    )

        # instances: ports and parameters by name
        tokens = unreset_regs.tokenize(text)
        for index, (word, number) in enumerate(tokens):
            if index == 0 or tokens[index - 1][0] == "module":
                continue
            if word not in modules and not word.startswith("RM_IHPSG13"):
                continue
            cursor = index + 1
            if tokens[cursor][0] == "#":
                if tokens[cursor + 2][0] not in (".", ")"):
                    report["parameters by position"].append("%s:%d" % (path, number))
                cursor = unreset_regs.skip_group(tokens, cursor + 1)
            if cursor + 1 >= len(tokens) or tokens[cursor + 1][0] != "(":
                continue
            instances += 1
            if tokens[cursor + 2][0] not in (".", ")"):
                report["ports by position"].append("%s:%d" % (path, number))

    for rule in sorted(report):
        print("%s: %d" % (rule, len(report[rule])))
        for entry in report[rule]:
            print("  " + entry)
    print("instances: %d, literal widths: %d ports, %d internal" % (instances, widths["port"], widths["internal"]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
