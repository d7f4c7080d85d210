#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

A mutant is killed only when its test runs and fails; a failure of the
bench's cycle watchdog counts. A copy that does not build, a line that no
longer matches, a wall-clock time-out, or a make error without a failed
test is reported as such and never counts as a kill. Rows marked
equivalent are proved again with the equivalence checker
(tools/mutant_equiv.py) instead of being simulated, and waived rows are
listed with their reason.

The test column is a make command line for the copy, a target and
optionally TESTCASES=a,b to run only the tests that kill the row. In CI
every row is a make job of its own (--record), and --summary judges them.
"""
import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
SCOPES = ROOT / "dv" / "mutants" / "equiv"
CHECKER = ROOT / "tools" / "mutant_equiv.py"
WORK = ROOT / "build" / "mutants"

PASSING = ("killed", "equivalent", "waived")
MAX_WAIVERS = 2


def run_limited(command, cwd, timeout):
    """Run a command in its own process group, so a time-out ends the simulator too."""
    process = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        return process.returncode, output, False
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output, _ = process.communicate()
        return None, output, True


def mutate(row, text):
    """Apply the row to the text of its file, or return None when its line is gone.

    When lines were added or removed above it, the row follows its old text
    to the nearest line that still carries it.
    """
    lines = text.splitlines(keepends=True)
    recorded = int(row["line"]) - 1
    carriers = [index for index, line in enumerate(lines) if row["old"] in line]
    if not carriers:
        return None
    index = min(carriers, key=lambda candidate: (abs(candidate - recorded), candidate))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    return "".join(lines)


def copy_tree(copy):
    if copy.exists():
        shutil.rmtree(copy)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT, capture_output=True,
                           text=True, check=True).stdout.split()
    for name in files:
        if name.startswith("build/") or not (ROOT / name).is_file():
            continue
        target = copy / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target)


def simulate(row, timeout, make_jobs):
    copy = WORK / row["id"]
    copy_tree(copy)
    path = copy / row["file"]
    mutated = mutate(row, path.read_text())
    if mutated is None:
        return "line-gone"
    path.write_text(mutated)

    command = ["make", f"-j{make_jobs}", "-C", str(copy)] + shlex.split(row["test"])
    returncode, log, expired = run_limited(command, ROOT, timeout)
    (WORK / f"{row['id']}.log").write_text(log)
    if expired or "simulator exit code 124" in log:
        return "timeout"
    if returncode == 0:
        return "survived"
    if "no readable results file" in log or "FAIL: the run executed no test" in log:
        return "no-build"
    # Only the results check can call a row killed: a failed test, or a simulator that stopped
    # on an assertion. A make error, a crash of the bench or a skipped test is not a kill.
    if "FAILED: " in log or re.search(r"FAIL: simulator exit code (?!124\b)\d+", log):
        return "killed"
    return "error"


def prove_with_checker(row, timeout):
    """Prove the row with the team's equivalence checker through tools/mutant_equiv.py.

    The comparison spans the mutated module, or the module named in
    equiv/<id>.scope together with the unchanged modules read as boxes.
    Words of the scope that end in .v are further source files, relative to
    the root, for boxes that live in another unit's folder.
    """
    work = WORK / f"{row['id']}-equiv"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    source_path = ROOT / row["file"]
    mutated = mutate(row, source_path.read_text())
    if mutated is None:
        return "line-gone"
    gate = work / "mutated.v"
    gate.write_text(mutated)
    module = source_path.stem
    boxes = []
    extra = []
    scope = SCOPES / f"{row['id']}.scope"
    if scope.is_file():
        words = scope.read_text().split()
        module = words[0]
        boxes = [word for word in words[1:] if not word.endswith(".v")]
        extra = [ROOT / word for word in words[1:] if word.endswith(".v")]
    sources = sorted(p for p in source_path.parent.glob("*.v") if p != source_path)
    sources += sorted((ROOT / "rtl" / "lib").glob("*.v")) + extra
    command = [sys.executable, str(CHECKER), "--module", module, "--gold", str(source_path), "--gate", str(gate),
               "--include", str(ROOT / "rtl" / "include"), "--work", str(work / "run"),
               "--timeout", str(timeout)]
    if boxes:
        command += ["--boxes"] + boxes
    command += ["--sources"] + [str(p) for p in sources]
    returncode, log, expired = run_limited(command, ROOT, timeout + 120)
    (WORK / f"{row['id']}-equiv.log").write_text(log)
    if expired:
        return "proof-timeout"
    return "equivalent" if returncode == 0 else "not-proved"


def run_one(row, timeout, make_jobs):
    result = row["result"].strip()
    if result.startswith("waived"):
        reason = result.partition(":")[2].strip()
        return row["id"], "waived" if reason else "waiver-without-reason"
    if result.startswith("equivalent"):
        return row["id"], prove_with_checker(row, timeout)
    return row["id"], simulate(row, timeout, make_jobs)


def outcome_path(ident):
    return WORK / f"{ident}.outcome"


def summarize(rows, outcomes):
    """Print each row's outcome and the closing line; return the exit code."""
    waivers = [r["id"] for r in rows if r["result"].strip().startswith("waived")]

    # the table allows two waivers at most, so a third one fails every row it covers
    if len(waivers) > MAX_WAIVERS:
        for ident in waivers:
            outcomes[ident] = "too-many-waivers"
            print(f"{ident}: too-many-waivers")

    passed = sum(1 for o in outcomes.values() if o in PASSING)
    print(f"{passed} passed, {len(outcomes) - passed} failed")
    return 0 if passed == len(outcomes) else 1


def main() -> int:
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", help="only these units")
    parser.add_argument("--ids", nargs="*", help="only these rows")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--make-jobs", type=int, default=2,
                        help="parallel make jobs of one row, for targets that run several simulations")
    parser.add_argument("--table-order", action="store_true",
                        help="run the rows in table order instead of the top-level rows first")
    parser.add_argument("--list", action="store_true", help="print the row ids and stop")
    parser.add_argument("--record", action="store_true",
                        help="write each outcome to build/mutants/<id>.outcome, for --summary")
    parser.add_argument("--summary", action="store_true",
                        help="judge the outcomes recorded by earlier --record runs instead of running rows")
    args = parser.parse_args()
    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units]
    if args.ids:
        rows = [r for r in rows if r["id"] in args.ids]
    if not rows:
        print("no mutants to run")
        return 1
    # Rows against top-level targets take the longest, so they start first and
    # do not hold the end of a run.
    if not args.table_order:
        rows.sort(key=lambda r: not r["test"].startswith("test-top"))

    if args.list:
        print(" ".join(r["id"] for r in rows))
        return 0
    WORK.mkdir(parents=True, exist_ok=True)

    # A row without a recorded outcome did not run, which fails it.
    if args.summary:
        outcomes = {}
        for row in rows:
            path = outcome_path(row["id"])
            outcomes[row["id"]] = path.read_text().strip() if path.is_file() else "not-run"
            print(f"{row['id']}: {outcomes[row['id']]}")
        return summarize(rows, outcomes)

    if args.record:
        for row in rows:
            outcome_path(row["id"]).unlink(missing_ok=True)

    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, outcome in pool.map(lambda r: run_one(r, args.timeout, args.make_jobs), rows):
            outcomes[ident] = outcome
            print(f"{ident}: {outcome}", flush=True)
            if args.record:
                outcome_path(ident).write_text(outcome + "\n")
    return summarize(rows, outcomes)


if __name__ == "__main__":
    sys.exit(main())
