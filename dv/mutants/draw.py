#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table.

Lines are drawn with shuf from the unit's RTL lines that carry an operator
of the fixed list below. Rows are only ever added; run.py applies each one
to a copy of the tree. These are deliberate test bugs, never product code.
"""
import argparse
import csv
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "result"]

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("gt-to-ge", r"(?<![<>=-])>(?![>=])", ">="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|done|start|idle|busy|last|full|empty|abort|en|req|ack)\b|_(valid|ready|done|start|idle|busy|last|full|empty|req|ack|en)\b"
)


def added_lines(unit: str, since: str):
    """Line numbers per file that the working tree adds to rtl/<unit> since a revision."""
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", since, "--", f"rtl/{unit}"],
                          capture_output=True, text=True, check=True).stdout
    added = {}
    current = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            current = None if line.endswith("/dev/null") else line[6:]
        elif line.startswith("@@") and current:
            span = re.search(r"\+(\d+)(?:,(\d+))?", line.split("@@")[1])
            first, count = int(span.group(1)), int(span.group(2) or 1)
            added.setdefault(current, set()).update(range(first, first + count))
    return added


def eligible_lines(unit: str, since: str = None):
    rows = []
    added = added_lines(unit, since) if since else None
    for path in sorted((ROOT / "rtl" / unit).glob("*.v")):
        text = path.read_text().splitlines()
        relative = str(path.relative_to(ROOT))
        for number, line in enumerate(text, start=1):
            if added is not None and number not in added.get(relative, ()):
                continue
            code = line.split("//")[0]
            stripped = code.strip()
            if not stripped or stripped.startswith(("input", "output", "wire", "reg", "localparam", "parameter", "`", "module", "integer")):
                continue
            for name, pattern, _ in OPERATORS:
                if re.search(pattern, code):
                    rows.append(f"{path.relative_to(ROOT)}:{number}")
                    break
    return rows


def pick_operator(code: str, salt: int):
    matches = [(name, pattern, repl) for name, pattern, repl in OPERATORS if re.search(pattern, code)]
    return matches[salt % len(matches)]


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--test", required=True, help="make target of the catching bench")
    parser.add_argument("--since", help="draw only from lines added since this revision")
    args = parser.parse_args()

    candidates = eligible_lines(args.unit, args.since)
    if not candidates:
        print(f"no eligible lines in rtl/{args.unit}")
        return 1
    source = subprocess.run(["openssl", "enc", "-aes-128-ctr", "-nosalt", "-pass", f"pass:{args.seed}", "-pbkdf2"],
                            input=b"\0" * 65536, capture_output=True, check=True).stdout
    seed_file = ROOT / "build" / "mutants" / f"seed-{args.seed}"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    drawn = subprocess.run(["shuf", "-n", str(args.count), f"--random-source={seed_file}"],
                           input="\n".join(candidates) + "\n", capture_output=True, text=True, check=True).stdout.split()

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle))
    next_id = 1 + max([int(r["id"][1:]) for r in rows] or [0])
    for position, entry in enumerate(drawn):
        file_name, number = entry.rsplit(":", 1)
        line = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
        code = line.split("//")[0]
        name, pattern, repl = pick_operator(code, args.seed + position)
        new_code = re.sub(pattern, repl, code, count=1)
        kind = "control" if CONTROL_WORDS.search(code) else "data"
        rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "kind": kind, "file": file_name, "line": number,
                     "old": code.strip(), "new": new_code.strip(), "test": args.test, "result": ""})
        next_id += 1
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)
    for row in rows[-len(drawn):]:
        print(row["id"], row["kind"], row["file"], row["line"], row["old"], "->", row["new"])
    return 0


if __name__ == "__main__":
    sys.exit(main())
