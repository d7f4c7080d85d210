#!/usr/bin/env python3
"""Prove a module after a restructuring commit equal to the same module at the commit before it.

Both sides are taken from git, so the working tree may change while a proof
runs. The .v files of the named RTL folders at the parent commit are the
reference, and the same folders at the candidate commit are synthesized.
rtl/lib, rtl/include and any extra sources come from the candidate commit and
are shared. The comparison is the one of mutant_equiv.py: gatesyn ref,
gatesyn --same-polarity --stages, then eqcheck in mode reset. Exit 0 means
equivalent, 1 not proved, 2 a side could not be built.
"""
import argparse
import pathlib
import shutil
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import mutant_equiv  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[1]


def extract(commit, target):
    target.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", commit, "rtl"], cwd=ROOT, capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(target)], input=archive, check=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--module", required=True, help="top of the comparison")
    parser.add_argument("--dirs", required=True, nargs="+", help="RTL folders whose files changed, such as rtl/det")
    parser.add_argument("--commit", default="HEAD", help="the restructuring commit")
    parser.add_argument("--parent", help="the reference commit, by default the parent of --commit")
    parser.add_argument("--sources", nargs="*", default=[], help="other RTL files the module instantiates")
    parser.add_argument("--boxes", nargs="*", default=[], help="unchanged modules read as black boxes on both sides")
    parser.add_argument("--work", required=True)
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()

    commit = subprocess.run(["git", "rev-parse", args.commit], cwd=ROOT, capture_output=True, text=True,
                            check=True).stdout.strip()
    parent = args.parent or f"{commit}~1"
    parent = subprocess.run(["git", "rev-parse", parent], cwd=ROOT, capture_output=True, text=True,
                            check=True).stdout.strip()
    work = pathlib.Path(args.work).resolve()
    trees = work.parent / f"{work.name}-trees"
    if trees.exists():
        shutil.rmtree(trees)
    extract(parent, trees / "parent")
    extract(commit, trees / "candidate")

    candidate = trees / "candidate"
    gold = sorted(p for d in args.dirs for p in (trees / "parent" / d).glob("*.v"))
    gate = sorted(p for d in args.dirs for p in (candidate / d).glob("*.v"))
    shared = sorted((candidate / "rtl" / "lib").glob("*.v")) + [candidate / s for s in args.sources]
    print(f"{args.module}: {commit[:12]} against {parent[:12]}")
    start = time.monotonic()
    code = mutant_equiv.prove(args.module, gold, gate, shared, candidate / "rtl" / "include", work, args.timeout,
                              args.boxes)
    print(f"{args.module}: exit {code} after {time.monotonic() - start:.0f} s")
    return code


if __name__ == "__main__":
    sys.exit(main())
