#!/usr/bin/env python3
"""Run cocotb test modules under Verilator: top-bench runs too long for the simulator, or a unit bench
with its checkers in."""
import argparse
import os
import pathlib
import sys
import time

from coverage import results_ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--files", default="dv/tb/tb.f")
    parser.add_argument("--toplevel", default="mgn_tb")
    parser.add_argument("--modules", required=True, help="comma-separated cocotb test modules")
    parser.add_argument("--testcase", default=None, help="comma-separated test names, all when left out")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--env", action="append", default=[], help="KEY=VALUE passed to the tests")
    parser.add_argument("--skip-build", action="store_true")
    parser.add_argument("--obj-dir", default=None,
                        help="Verilator build folder, shared by runs of one build (default BUILD_DIR/obj)")
    parser.add_argument("--build-jobs", type=int, default=4, help="parallel compile jobs of the build")
    parser.add_argument("--tests", default="dv/tests/top", help="folder of the test modules")
    parser.add_argument("--threads", type=int, default=1, help="Verilator model threads")
    parser.add_argument("--no-checkers", action="store_true",
                        help="leave the bound checkers out of the build, to measure their cost")
    parser.add_argument("--no-assert", dest="assertions", action="store_false",
                        help="build without the bound checkers' assertions")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    build = pathlib.Path(args.build_dir).resolve()
    build.mkdir(parents=True, exist_ok=True)
    obj = pathlib.Path(args.obj_dir).resolve() if args.obj_dir else build / "obj"
    os.chdir(root)
    for folder in ("dv/model", "dv/tests/common", "dv/tests/top", args.tests):
        sys.path.insert(0, str(root / folder))

    import cocotb_tools.runner

    # The runner compiles the C++ with make -j of its own module-level limit, which
    # has no option, so the same job count is set there as for Verilator.
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = args.build_jobs
    from mgn_verilator import TestbenchPublicVerilator

    runner = TestbenchPublicVerilator()
    started = time.time()
    files = args.files
    if args.no_checkers:
        # the checkers and their bind statements sit in dv/checkers only
        kept = [line for line in (root / args.files).read_text().splitlines() if "dv/checkers/" not in line]
        files = str(build / "files_without_checkers.f")
        pathlib.Path(files).write_text("\n".join(kept) + "\n")
    if not args.skip_build:
        runner.build(
            build_args=["-f", files, str(root / "dv/tests/top/coverage_public.vlt"), f"-I{root / 'rtl/include'}",
                        "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique", "--x-initial", "unique",
                        "+define+MGN_TB_COCOTB_CLOCKS", "-O3", "--output-split", "20000",
                        "--output-split-cfuncs", "5000", "-j", str(args.build_jobs)]
            + (["--threads", str(args.threads)] if args.threads > 1 else [])
            + (["--assert"] if args.assertions else []),
            hdl_toplevel=args.toplevel,
            build_dir=obj,
            cwd=root,
            timescale=("1ns", "1ps"),
            log_file=build / "build.log",
        )
    built = time.time()

    test_dir = build / "run"
    test_dir.mkdir(exist_ok=True)
    results = build / "results.xml"
    results.unlink(missing_ok=True)
    extra_env = {"MGN_ROOT": str(root), "MGN_BUILD_DIR": str(test_dir), "MGN_COCOTB_CLOCKS": "1",
                 "PYTHONPATH": os.pathsep.join(sys.path)}
    for item in args.env:
        key, _, value = item.partition("=")
        extra_env[key] = value
    try:
        runner.test(
            test_module=args.modules.split(","),
            testcase=args.testcase.split(",") if args.testcase else None,
            hdl_toplevel=args.toplevel,
            hdl_toplevel_lang="verilog",
            build_dir=obj,
            test_dir=test_dir,
            results_xml=str(results),
            seed=args.seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"],
            extra_env=extra_env,
            log_file=build / "sim.log",
        )
    except RuntimeError as error:
        # an assertion stops the simulation, which the runner reports as an error
        print(f"FAIL: the simulation under Verilator ended with an error ({error})")
    finished = time.time()
    print(f"build {built - started:.0f} s, run {finished - built:.0f} s")
    return 0 if results_ok(results) else 1


if __name__ == "__main__":
    sys.exit(main())
