#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

A mutant is killed only when its test runs and fails. A copy that does not
build, a line that no longer matches, or a wall-clock time-out is reported
as such and never counts as a kill.
"""
import argparse
import concurrent.futures
import csv
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
WORK = ROOT / "build" / "mutants"


def run_one(row, timeout):
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT, capture_output=True,
                           text=True, check=True).stdout.split()
    for name in files:
        if name.startswith("build/"):
            continue
        target = copy / name
        target.parent.mkdir(parents=True, exist_ok=True)
        if (ROOT / name).is_file():
            shutil.copy2(ROOT / name, target)
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return row["id"], "line-gone"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    try:
        result = subprocess.run(["make", "-C", str(copy), row["test"]], capture_output=True, text=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout"
    log = result.stdout + result.stderr
    (WORK / f"{row['id']}.log").write_text(log)
    if result.returncode == 0:
        return row["id"], "survived"
    if "simulator exit code 124" in log:
        return row["id"], "timeout"
    if "no readable results file" in log or "FAIL: the run executed no test" in log:
        return row["id"], "no-build"
    return row["id"], "killed"


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", help="only these units")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units]
    if not rows:
        print("no mutants to run")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, outcome in pool.map(lambda r: run_one(r, args.timeout), rows):
            outcomes[ident] = outcome
            print(f"{ident}: {outcome}", flush=True)
    killed = sum(1 for o in outcomes.values() if o == "killed")
    bad = [i for i, o in outcomes.items() if o != "killed"]
    print(f"{killed} passed, {len(bad)} failed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
