#!/usr/bin/env python3
"""Prove a unit's routed netlist equal to its RTL with gatesyn ref and eqcheck."""
import argparse
import os
import pathlib
import shutil
import subprocess
import sys

REPO = pathlib.Path(__file__).resolve().parent.parent


def libraries(macros):
    kit = pathlib.Path(os.environ.get("PDK_ROOT", "/opt/pdk")) / "ihp-sg13g2" / "libs.ref"
    paths = [kit / "sg13g2_stdcell" / "lib" / "sg13g2_stdcell_slow_1p08V_125C.lib"]
    paths += [kit / "sg13g2_sram" / "lib" / f"{macro}_slow_1p08V_125C.lib" for macro in macros]
    missing = [str(path) for path in paths if not path.is_file()]
    if missing:
        sys.exit(f"libraries not found: {' '.join(missing)}")
    return paths


def run(command, cwd, log, timeout):
    with open(log, "w") as handle:
        try:
            return subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout,
                                  env=dict(os.environ, TMPDIR="/tmp")).returncode
        except subprocess.TimeoutExpired:
            handle.write("\nwall-clock limit reached\n")
            return None


def clocks(netlist_text):
    # both clocks reach mgn_fe, every other unit has the core clock alone
    names = ["clk_core"]
    if "input clk_fe" in netlist_text:
        names.append("clk_fe")
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--files", required=True, help="flat file list of the unit's RTL")
    parser.add_argument("--netlist", required=True, help="routed netlist")
    parser.add_argument("--stages", required=True, help="stages folder of the unit's synthesis")
    parser.add_argument("--work", required=True)
    parser.add_argument("--macros", default="", help="SRAM macros the RAM wrappers can select")
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--replace-budget", type=int, default=600, help="seconds for the first job, in mode replace")
    args = parser.parse_args()

    top = f"mgn_{args.unit}"
    work = pathlib.Path(args.work).resolve()
    if work.exists():
        shutil.rmtree(work)
    (work / "in").mkdir(parents=True)
    verdict_file = work / "verdict.txt"
    libs = libraries(args.macros.split())
    lib_flags = [flag for lib in libs for flag in ("--lib", str(lib))]

    # reference from the RTL, read as the layout's synthesis read it
    reference = ["gatesyn", "ref", "--top", top] + lib_flags + [
        "-o", str(work / "in" / "ref.v"), "-I", "rtl/include", "-D", "MGN_SRAM_MACROS=1", "--ignore-assertions",
        "-f", str(pathlib.Path(args.files).resolve())]
    if run(reference, REPO, work / "ref.log", args.timeout) != 0:
        verdict_file.write_text("no reference\n")
        print(f"{top}: reference not written, see {work / 'ref.log'}")
        return 1

    # eqcheck refuses inputs in its working folder and paths through links
    netlist = pathlib.Path(args.netlist).resolve()
    shutil.copy2(netlist, work / "in" / "net.v")
    shutil.copytree(pathlib.Path(args.stages).resolve(), work / "in" / "stages")
    boxes = work / "in" / "ref.v.boxes"
    candidate = "['in/net.v', 'in/ref.v.boxes']" if boxes.is_file() else "in/net.v"
    golden = "['in/ref.v', 'in/ref.v.boxes']" if boxes.is_file() else "in/ref.v"

    netlist_text = netlist.read_text()
    clock_names = clocks(netlist_text)
    reset_names = [name for name in ("core_rst_n", "fe_rst_n") if f"input {name}" in netlist_text]
    common = [
        "input_paths:",
        f"  - {golden}",
        f"  - {candidate}",
        f"verilog_design1_top: '{top}'",
        f"verilog_design2_top: '{top}'",
        f"liberty_files: [{', '.join(repr(str(lib)) for lib in libs)}]",
        "coarse_cells: true",
        f"clock: [{', '.join(repr(name) for name in clock_names)}]",
        "hints: ['in/stages']",
        f"threads: {args.threads}",
        "report_json: 'report.json'",
    ]
    # Two clocks: the crossings are left to the SDC and the synchronizers,
    # since the checker cannot judge them.
    if len(clock_names) > 1:
        common.append("control_rule: off")

    # Mode replace with every x of the reference free claims most, since it
    # needs no reset and the netlist must agree whatever an x holds. On some
    # units it finds no relation between the registers within its budget,
    # and the diagnosis points at the reset and at x in the reference (both
    # on mgn_lpa). An open answer then earns a second job from the unit
    # resets, with an x of the reference taken as a don't-care, as the
    # reference's findings allow.
    reset_map = ", ".join(f"{name}: 0" for name in reset_names)
    jobs = [
        ("replace", ["mode: replace", "golden_x: free", f"budget_wall_s: {args.replace_budget}"]),
        ("reset", ["mode: reset", f"reset: {{{reset_map}}}", "reset_cycles: 2", "golden_x: dont_care",
                   f"budget_wall_s: {args.timeout}"]),
    ]
    outcome = "no job run"
    code = None
    for mode, lines in jobs:
        job_file = f"job_{mode}.yaml"
        log = work / f"eqcheck_{mode}.log"
        (work / job_file).write_text("\n".join(common + lines) + "\n")
        code = run(["eqcheck", "--config", job_file], work, log, args.timeout + 120)
        verdicts = [line.split("Verdict:", 1)[1].strip() for line in log.read_text().splitlines() if "Verdict:" in line]
        verdict = verdicts[-1] if verdicts else "no verdict"
        if code == 0:
            outcome = "equivalent (mode replace)" if mode == "replace" else "equivalent (mode reset, x as don't-care)"
            break
        outcome = f"not proved (mode {mode}, exit {code}, {verdict})"
        # only an open answer earns the second job; a difference stands
        if code != 2:
            break
    verdict_file.write_text(outcome + "\n")
    print(f"{top}: {outcome}")
    return 0 if code == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
