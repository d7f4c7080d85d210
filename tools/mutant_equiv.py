#!/usr/bin/env python3
"""Prove one mutated module equal to its original from reset, with gatesyn and eqcheck.

The original module is written as an equivalence reference (gatesyn ref),
the mutated copy is synthesized to SG13G2 cells (gatesyn), and eqcheck
compares the two in mode reset: registers are matched freely, and both
designs start from their own asynchronous reset. RAM, FIFO and synchronizer
wrappers are black boxes in both designs, so their pins are compared like
ports. Exit 0 means equivalent; anything else means not proved.

--gold and --gate each take one or more files, so a module that was split
into several files can be compared with the single file it came from.
"""
import argparse
import os
import pathlib
import re
import shutil
import subprocess
import sys

BOXES = ["mgn_ram_1p", "mgn_ram_2p", "mgn_fifo_sync", "mgn_fifo_async", "mgn_sync2", "mgn_rst_sync"]


def library():
    pdk = os.environ.get("PDK_ROOT", "/opt/pdk")
    lib = pathlib.Path(pdk) / "ihp-sg13g2" / "libs.ref" / "sg13g2_stdcell" / "lib" / "sg13g2_stdcell_slow_1p08V_125C.lib"
    if not lib.is_file():
        sys.exit(f"standard cell library not found: {lib}")
    return lib


def ports(text, module):
    header = re.search(rf"module\s+{module}\b.*?\);", text, re.S)
    if not header:
        sys.exit(f"module {module} not found")
    names = re.findall(r"input\s+wire\s*(?:\[[^\]]*\])?\s*(\w+)", header.group(0))
    clocks = [n for n in names if n.startswith("clk") or n.endswith("clk")]
    resets = [n for n in names if n.endswith("rst_n")]
    if len(clocks) != 1 or len(resets) != 1:
        sys.exit(f"{module}: expected one clock and one reset, found {clocks} and {resets}")
    return clocks[0], resets[0]


def run(command, cwd, log, timeout):
    with open(log, "w") as handle:
        try:
            return subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT, timeout=timeout,
                                  env=dict(os.environ, TMPDIR="/tmp")).returncode
        except subprocess.TimeoutExpired:
            handle.write("\nwall-clock limit reached\n")
            return None


def copies(files, folder):
    folder.mkdir()
    names = []
    for source in files:
        target = folder / pathlib.Path(source).name
        if target.exists():
            sys.exit(f"two sources named {target.name}")
        shutil.copy2(source, target)
        names.append(str(target.relative_to(folder.parent)))
    return names


def prove(module, gold, gate, sources, include, work, timeout, extra_boxes=()):
    """Return 0 when gate (list of files) is proved equal to gold from reset."""
    work = pathlib.Path(work).resolve()
    if work.exists():
        shutil.rmtree(work)
    (work / "in").mkdir(parents=True)
    lib = library()
    texts = [pathlib.Path(s).read_text() for s in list(gold) + list(sources)]
    holder = [text for text in texts if re.search(rf"module\s+{module}\b", text)]
    if not holder:
        sys.exit(f"module {module} not found in the sources")
    clock, reset = ports(holder[0], module)
    gold_names = copies(gold, work / "gold")
    gate_names = copies(gate, work / "gate")
    others = [str(pathlib.Path(s).resolve()) for s in sources]
    boxes = ["--boxes-by-parameters"]
    for box in BOXES + list(extra_boxes):
        boxes += ["--blackbox", box]
    include = str(pathlib.Path(include).resolve())

    reference = ["gatesyn", "ref", "--top", module, "--lib", str(lib), "-o", "in/ref.v",
                 "-I", include] + boxes + gold_names + others
    if run(reference, work, work / "ref.log", timeout) != 0:
        print(f"{module}: reference not written, see {work / 'ref.log'}")
        return 2
    synthesis = ["gatesyn", "--top", module, "--lib", str(lib), "--same-polarity", "--stages", "in/st",
                 "-o", "in/net.v", "-I", include] + boxes + gate_names + others
    if run(synthesis, work, work / "synth.log", timeout) != 0:
        print(f"{module}: candidate not synthesized, see {work / 'synth.log'}")
        return 2

    job = "\n".join([
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{module}'",
        f"verilog_design2_top: '{module}'",
        f"liberty_files: ['{lib}']",
        "mode: reset",
        f"reset: {{{reset}: 0}}",
        "reset_cycles: 2",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: ['{clock}']",
        "hints: ['in/st']",
        f"budget_wall_s: {timeout}",
        "report_json: 'report.json'",
        "",
    ])
    (work / "job.yaml").write_text(job)
    code = run(["eqcheck", "--config", "job.yaml"], work, work / "eqcheck.log", timeout + 60)
    verdict = [line for line in (work / "eqcheck.log").read_text().splitlines() if "Verdict:" in line]
    print(f"{module}: {verdict[-1].split('Verdict:', 1)[1].strip() if verdict else 'no verdict'}")
    return 0 if code == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--module", required=True, help="top of the comparison, the mutated module or one above it")
    parser.add_argument("--boxes", nargs="*", default=[], help="unchanged modules read as black boxes")
    parser.add_argument("--gold", required=True, nargs="+", help="original sources of the module")
    parser.add_argument("--gate", required=True, nargs="+", help="mutated or restructured sources of the module")
    parser.add_argument("--sources", nargs="*", default=[], help="other sources the module instantiates")
    parser.add_argument("--include", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()
    return prove(args.module, args.gold, args.gate, args.sources, args.include, args.work, args.timeout, args.boxes)


if __name__ == "__main__":
    sys.exit(main())
