#!/usr/bin/env python3
"""Run the top bench under Verilator with coverage and report RTL line and branch coverage."""
import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import xml.etree.ElementTree as ET
from collections import defaultdict


def parse_info(path, prefix):
    """Line and branch hit counts per source file from an lcov info file."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    current = None
    for text in pathlib.Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            current = os.path.relpath(text[3:], prefix) if os.path.isabs(text[3:]) else text[3:]
        elif text.startswith("DA:") and current:
            line, count = text[3:].split(",")[:2]
            lines[current][int(line)] = max(lines[current].get(int(line), 0), int(count))
        elif text.startswith("BRDA:") and current:
            line, block, branch, count = text[5:].split(",")
            key = (int(line), block, branch)
            hits = 0 if count == "-" else int(count)
            branches[current][key] = max(branches[current].get(key, 0), hits)
    return lines, branches


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def summarize(info, root, include, exclude, report_path):
    lines, branches = parse_info(info, root)
    files = sorted(name for name in set(lines) | set(branches)
                   if name.startswith(include) and name not in exclude)
    rows = []
    total_lines = hit_lines = total_branches = hit_branches = 0
    for name in files:
        file_lines = lines.get(name, {})
        file_branches = branches.get(name, {})
        line_hits = sum(1 for count in file_lines.values() if count > 0)
        branch_hits = sum(1 for count in file_branches.values() if count > 0)
        total_lines += len(file_lines)
        hit_lines += line_hits
        total_branches += len(file_branches)
        hit_branches += branch_hits
        rows.append(f"{name:48s} lines {line_hits:6d}/{len(file_lines):<6d} "
                    f"{percent(line_hits, len(file_lines)):6.1f}%  branches {branch_hits:6d}/"
                    f"{len(file_branches):<6d} {percent(branch_hits, len(file_branches)):6.1f}%")
    rows.append(f"{'total':48s} lines {hit_lines:6d}/{total_lines:<6d} {percent(hit_lines, total_lines):6.1f}%  "
                f"branches {hit_branches:6d}/{total_branches:<6d} {percent(hit_branches, total_branches):6.1f}%")
    pathlib.Path(report_path).write_text("\n".join(rows) + "\n")
    print("\n".join(rows))
    return (percent(hit_lines, total_lines), percent(hit_branches, total_branches), total_lines,
            total_branches)


def results_ok(path):
    try:
        cases = ET.parse(path).getroot().findall(".//testcase")
    except (OSError, ET.ParseError) as err:
        print(f"FAIL: no readable results file {path} ({err})")
        return False
    failed = [case.get("name") for case in cases
              if case.find("failure") is not None or case.find("error") is not None]
    skipped = [case.get("name") for case in cases if case.find("skipped") is not None]
    for name in failed:
        print(f"FAILED under Verilator: {name}")
    for name in skipped:
        print(f"SKIPPED under Verilator: {name}")
    if not cases:
        print("FAIL: the run executed no test")
    return bool(cases) and not failed and not skipped


def extra_env(items):
    """KEY=VALUE arguments as a dict."""
    return dict(item.partition("=")[::2] for item in items)


def run_tests(runner, args, build, test_dir, coverage_dat, results, root):
    """Run the cocotb modules; a simulator that stops early still leaves its coverage data."""
    try:
        runner.test(
            test_module=args.modules.split(","),
            hdl_toplevel=args.toplevel,
            hdl_toplevel_lang="verilog",
            build_dir=build / "obj",
            test_dir=test_dir,
            results_xml=str(results),
            seed=args.seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}",
                      f"+verilator+coverage+file+{coverage_dat}"],
            extra_env=dict(extra_env(args.env), MGN_ROOT=str(root), MGN_BUILD_DIR=str(test_dir),
                           MGN_COCOTB_CLOCKS="1", PYTHONPATH=os.pathsep.join(sys.path)),
            log_file=test_dir / "sim.log",
        )
    except RuntimeError as error:
        print(f"FAIL: the simulation under Verilator ended with an error ({error})")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--files", default="dv/tb/tb.f")
    parser.add_argument("--toplevel", default="mgn_tb")
    parser.add_argument("--modules", required=True, help="comma-separated cocotb test modules")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--env", action="append", default=[], help="KEY=VALUE passed to the tests")
    parser.add_argument("--include", default="rtl/", help="report files under this path")
    parser.add_argument("--exclude", default="", help="comma-separated files left out of the totals")
    parser.add_argument("--min", type=float, default=0.0, help="fail below this line or branch percentage")
    parser.add_argument("--skip-build", action="store_true")
    parser.add_argument("--build-only", action="store_true", help="build the model and stop")
    parser.add_argument("--report-only", action="store_true", help="only summarize the last run's data")
    parser.add_argument("--jobs", type=int, default=1, help="test modules run side by side on one build")
    parser.add_argument("--build-jobs", type=int, default=None, help="parallel compile jobs of the build")
    parser.add_argument("--worker", action="store_true", help="run the modules into --run-dir and stop")
    parser.add_argument("--run-dir", help="folder of one worker's results and coverage data")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    build = pathlib.Path(args.build_dir).resolve()
    build.mkdir(parents=True, exist_ok=True)
    os.chdir(root)
    for folder in ("dv/model", "dv/tests/common", "dv/tests/top"):
        sys.path.insert(0, str(root / folder))

    import cocotb_tools.runner

    from mgn_verilator import TestbenchPublicVerilator

    if args.build_jobs:
        cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = args.build_jobs
    runner = TestbenchPublicVerilator()
    if not args.skip_build and not args.report_only:
        runner.build(
            build_args=["-f", args.files, str(pathlib.Path(__file__).with_name("coverage_public.vlt")),
                        "--coverage-line", "--coverage-user", "--timing", "--assert",
                        "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
                        "--x-initial", "unique", "+define+MGN_TB_COCOTB_CLOCKS",
                        # Split the C++ so that the coverage tables do not make single files
                        # and functions too large to compile in reasonable time.
                        "--output-split", "20000", "--output-split-cfuncs", "5000"]
            + (["-j", str(args.build_jobs)] if args.build_jobs else []),
            hdl_toplevel=args.toplevel,
            build_dir=build / "obj",
            cwd=root,
            timescale=("1ns", "1ps"),
            log_file=build / "build.log",
        )

    if args.build_only:
        return 0

    if args.worker:
        test_dir = pathlib.Path(args.run_dir).resolve()
        test_dir.mkdir(parents=True, exist_ok=True)
        run_tests(runner, args, build, test_dir, test_dir / "coverage.dat", test_dir / "results.xml", root)
        return 0

    # one worker per module, a few at a time, all on the one build
    modules = args.modules.split(",")
    run_dirs = [build / f"run-{module}" for module in modules]

    def run_worker(module, run_dir):
        for name in ("coverage.dat", "results.xml"):
            (run_dir / name).unlink(missing_ok=True)
        command = [sys.executable, str(pathlib.Path(__file__).resolve()), "--root", str(root),
                   "--build-dir", str(build), "--files", args.files, "--toplevel", args.toplevel,
                   "--modules", module, "--seed", str(args.seed), "--skip-build", "--worker",
                   "--run-dir", str(run_dir)] + [f"--env={item}" for item in args.env]
        with open(build / f"worker-{module}.log", "w") as log:
            subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)

    if not args.report_only:
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            list(pool.map(run_worker, modules, run_dirs))
    tests_ok = all([results_ok(run_dir / "results.xml") for run_dir in run_dirs])

    missing = [str(run_dir) for run_dir in run_dirs if not (run_dir / "coverage.dat").exists()]
    if missing:
        print(f"FAIL: no coverage data from {', '.join(missing)}")
        return 1
    info = build / "coverage.info"
    subprocess.run(["verilator_coverage", "--write-info", str(info)] +
                   [str(run_dir / "coverage.dat") for run_dir in run_dirs], check=True)
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated")] +
                   [str(run_dir / "coverage.dat") for run_dir in run_dirs], check=True, stdout=subprocess.DEVNULL)
    exclude = {name for name in args.exclude.split(",") if name}
    for name in sorted(exclude):
        print(f"excluded: {name}")
    line_pct, branch_pct, line_total, branch_total = summarize(info, root, args.include, exclude,
                                                               build / "coverage.txt")
    if line_total == 0:
        print(f"FAIL: no line of {args.include} was instrumented")
        return 1
    if branch_total == 0:
        print(f"FAIL: no branch of {args.include} was instrumented")
        return 1
    below = line_pct < args.min or branch_pct < args.min
    if below:
        print(f"FAIL: coverage below {args.min:.0f}% (lines {line_pct:.1f}%, branches {branch_pct:.1f}%)")
    return 0 if tests_ok and not below else 1


if __name__ == "__main__":
    sys.exit(main())
