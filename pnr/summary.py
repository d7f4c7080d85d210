#!/usr/bin/env python3
"""One row per laid-out unit, read from the flow's reports."""
import argparse
import pathlib
import re
import sys

CORNERS = ("slow", "fast")
SECTIONS = [f"{check} {corner}" for corner in CORNERS for check in ("setup", "hold")] + ["cells", "area", "routing"]
HEADER = ["Unit", "Cells", "Area (um²)", "Util.", "Setup slow", "Hold slow", "Setup fast", "Hold fast",
          "DRC", "Unrouted", "Equivalence"]


class ReportError(Exception):
    pass


def read_sections(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    sections = {}
    current = None
    for line in path.read_text().splitlines():
        if not line.strip():
            continue
        if line.startswith("== "):
            current = line[3:].strip()
            if current in sections:
                raise ReportError(f"{path}: section '{current}' appears twice")
            sections[current] = []
        elif current is None:
            raise ReportError(f"{path}: line outside a section: {line!r}")
        else:
            sections[current].append(line.strip())
    for name in SECTIONS:
        if not sections.get(name):
            raise ReportError(f"{path}: section '{name}' missing or empty")
    return sections


def parse_line(path, section, line, pattern):
    match = re.fullmatch(pattern, line)
    if not match:
        raise ReportError(f"{path}: unparsed line in '{section}': {line!r}")
    return match


def only(path, section, lines, pattern):
    if len(lines) != 1:
        raise ReportError(f"{path}: '{section}' should hold one line, holds {len(lines)}")
    return parse_line(path, section, lines[0], pattern)


def worst_slack(path, section, lines):
    # a slack-only table: header, rule, then one row per path group
    if len(lines) < 3:
        raise ReportError(f"{path}: '{section}' lists no path group")
    parse_line(path, section, lines[0], r"Group\s+Slack")
    parse_line(path, section, lines[1], r"-+")
    slacks = [float(parse_line(path, section, line, r"\S.*?\s+(-?[0-9]+\.[0-9]+)").group(1)) for line in lines[2:]]
    if not slacks:
        raise ReportError(f"{path}: '{section}' lists no path group")
    return min(slacks)


def drc_count(log, report):
    # The router's last count in its log is the figure. Its report holds at
    # most a sample of the violations, so it is only checked against it.
    if not log.is_file():
        raise ReportError(f"missing log {log}")
    counts = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = ([0-9]+)\.", log.read_text())
    if not counts:
        raise ReportError(f"{log}: no violation count")
    count = int(counts[-1])
    if not report.is_file():
        raise ReportError(f"missing report {report}")
    listed = sum(1 for line in report.read_text().splitlines() if line.startswith("violation type:"))
    if (count == 0) != (listed == 0):
        raise ReportError(f"{report}: lists {listed} violations against {count} in {log}")
    return count


def unit_row(build, unit):
    reports = build / unit / "reports" / "ihp-sg13g2" / unit / "base"
    signoff = reports / "6_signoff.rpt"
    sections = read_sections(signoff)
    row = {"unit": unit}
    for corner in CORNERS:
        for check in ("setup", "hold"):
            name = f"{check} {corner}"
            row[name] = worst_slack(signoff, name, sections[name])
    cells = {}
    for line in sections["cells"]:
        match = parse_line(signoff, "cells", line, r"(logic cells|macros) ([0-9]+)")
        if match.group(1) in cells:
            raise ReportError(f"{signoff}: 'cells' gives {match.group(1)} twice")
        cells[match.group(1)] = int(match.group(2))
    if set(cells) != {"logic cells", "macros"}:
        raise ReportError(f"{signoff}: 'cells' lacks a count")
    row["cells"] = cells["logic cells"]
    row["macros"] = cells["macros"]
    match = only(signoff, "area", sections["area"], r"Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.")
    row["area"] = float(match.group(1))
    row["util"] = float(match.group(2))
    match = only(signoff, "routing", sections["routing"], r"unrouted nets ([0-9]+)")
    row["unrouted"] = int(match.group(1))

    logs = build / unit / "logs" / "ihp-sg13g2" / unit / "base"
    row["drc"] = drc_count(logs / "5_2_route.log", reports / "5_route_drc.rpt")

    verdict_file = build / unit / "equiv" / "verdict.txt"
    if not verdict_file.is_file():
        raise ReportError(f"missing report {verdict_file}")
    verdict = verdict_file.read_text().strip()
    if not verdict:
        raise ReportError(f"{verdict_file}: empty")
    row["equivalence"] = verdict
    return row


def passes(row):
    slacks = [row[f"{check} {corner}"] for corner in CORNERS for check in ("setup", "hold")]
    return (all(slack >= 0 for slack in slacks) and row["drc"] == 0 and row["unrouted"] == 0
            and row["equivalence"].startswith("equivalent"))


def format_row(row):
    cells = f"{row['cells']:,}" + (f" + {row['macros']} SRAM" if row["macros"] else "")
    slacks = [f"{row[f'{check} {corner}']:+.2f}" for corner in CORNERS for check in ("setup", "hold")]
    return [row["unit"], cells, f"{row['area']:,.0f}", f"{row['util']:.0f} %"] + slacks + [
        str(row["drc"]), str(row["unrouted"]), row["equivalence"]]


def print_rst(rows):
    print(".. list-table::")
    print("   :header-rows: 1")
    print()
    for values in [HEADER] + [format_row(row) for row in rows]:
        print(f"   * - {values[0]}")
        for value in values[1:]:
            print(f"     - {value}")


def print_plain(rows):
    table = [HEADER] + [format_row(row) for row in rows]
    widths = [max(len(values[i]) for values in table) for i in range(len(HEADER))]
    for values in table:
        print("  ".join(value.ljust(width) for value, width in zip(values, widths)).rstrip())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", help="layout build folder, one subfolder per unit")
    parser.add_argument("units", nargs="+")
    parser.add_argument("--rst", action="store_true", help="print a list-table for the documents")
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    rows = []
    errors = []
    for unit in args.units:
        try:
            rows.append(unit_row(build, unit))
        except ReportError as error:
            errors.append(f"{unit}: {error}")
    if rows:
        (print_rst if args.rst else print_plain)(rows)
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    if errors:
        return 2
    missed = [row["unit"] for row in rows if not passes(row)]
    if missed:
        print(f"missed: {' '.join(missed)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
