#!/usr/bin/env python3
"""Run long top-level tests under Verilator, outside CI, and fail unless every selected test passed."""
import argparse
import os
import pathlib
import sys
import time
import xml.etree.ElementTree as ET


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--files", default="dv/tests/top/long.f")
    parser.add_argument("--toplevel", default="mgn_tb")
    parser.add_argument("--modules", required=True)
    parser.add_argument("--filter", default=None, help="regular expression on test names")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    build = pathlib.Path(args.build_dir).resolve()
    build.mkdir(parents=True, exist_ok=True)
    os.chdir(root)
    for folder in ("dv/model", "dv/tests/common", "dv/tests/top"):
        sys.path.insert(0, str(root / folder))

    from cocotb_tools.runner import get_runner

    runner = get_runner("verilator")
    start = time.time()
    runner.build(
        build_args=["-f", args.files, "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                    "--x-assign", "unique", "--x-initial", "unique", "+define+MGN_TB_COCOTB_CLOCKS", "-O2",
                    "--output-split", "20000"],
        hdl_toplevel=args.toplevel,
        build_dir=build / "obj",
        cwd=root,
        timescale=("1ns", "1ps"),
        log_file=build / "build.log",
    )
    built = time.time()
    results = build / "results.xml"
    results.unlink(missing_ok=True)
    run_dir = build / "run"
    run_dir.mkdir(exist_ok=True)
    try:
        runner.test(
            test_module=args.modules.split(","),
            hdl_toplevel=args.toplevel,
            hdl_toplevel_lang="verilog",
            build_dir=build / "obj",
            test_dir=run_dir,
            results_xml=str(results),
            seed=args.seed,
            testcase=None,
            test_filter=args.filter,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"],
            extra_env={"MGN_ROOT": str(root), "MGN_BUILD_DIR": str(run_dir), "MGN_COCOTB_CLOCKS": "1",
                       "MGN_LONG": "1", "PYTHONPATH": os.pathsep.join(sys.path)},
            log_file=build / "sim.log",
        )
    except RuntimeError as error:
        print(f"FAIL: the simulation ended with an error ({error})")
    print(f"build {built - start:.0f} s, run {time.time() - built:.0f} s")
    try:
        cases = ET.parse(results).getroot().findall(".//testcase")
    except (OSError, ET.ParseError) as error:
        print(f"FAIL: no readable results file ({error})")
        return 1
    failed = [c.get("name") for c in cases if c.find("failure") is not None or c.find("error") is not None]
    skipped = [c.get("name") for c in cases if c.find("skipped") is not None]
    for case in cases:
        state = "FAILED" if case.get("name") in failed else "SKIPPED" if case.get("name") in skipped else "passed"
        print(f"{state}: {case.get('name')} ({float(case.get('time', 0)):.0f} s)")
    if not cases:
        print("FAIL: the run executed no test")
        return 1
    return 1 if failed or skipped else 0


if __name__ == "__main__":
    sys.exit(main())
