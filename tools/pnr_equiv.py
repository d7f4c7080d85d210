#!/usr/bin/env python3
"""Prove a unit's routed netlist equal to its RTL with gatesyn ref and eqcheck."""
import argparse
import os
import pathlib
import resource
import shutil
import subprocess
import sys
import time

REPO = pathlib.Path(__file__).resolve().parent.parent


def libraries(macros):
    kit = pathlib.Path(os.environ.get("PDK_ROOT", "/opt/pdk")) / "ihp-sg13g2" / "libs.ref"
    paths = [kit / "sg13g2_stdcell" / "lib" / "sg13g2_stdcell_slow_1p08V_125C.lib"]
    paths += [kit / "sg13g2_sram" / "lib" / f"{macro}_slow_1p08V_125C.lib" for macro in macros]
    missing = [str(path) for path in paths if not path.is_file()]
    if missing:
        sys.exit(f"libraries not found: {' '.join(missing)}")
    return paths


def child_cpu():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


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


def last_verdict(log):
    verdicts = [line.split("Verdict:", 1)[1].strip() for line in log.read_text().splitlines() if "Verdict:" in line]
    return verdicts[-1] if verdicts else "no verdict"


class Checker:
    """Runs eqcheck jobs in one folder and keeps a line of times for each."""

    def __init__(self, work, common, timeout):
        self.work = work
        self.common = common
        self.timeout = timeout
        self.times = work / "times.txt"
        self.times.write_text("job  exit  wall_s  cpu_s  verdict\n")

    def job(self, name, golden, candidate, lines):
        job_file = f"job_{name}.yaml"
        log = self.work / f"eqcheck_{name}.log"
        paths = ["input_paths:", f"  - {golden}", f"  - {candidate}"]
        (self.work / job_file).write_text("\n".join(paths + self.common + lines) + "\n")
        start, cpu = time.time(), child_cpu()
        code = run(["eqcheck", "--config", job_file], self.work, log, self.timeout + 120)
        wall, cpu = time.time() - start, child_cpu() - cpu
        verdict = last_verdict(log)
        with open(self.times, "a") as handle:
            handle.write(f"{name}  {code}  {wall:.0f}  {cpu:.0f}  {verdict}\n")
        print(f"  {name}: exit {code} after {wall:.0f} s ({cpu:.0f} s CPU)", flush=True)
        return code, verdict


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--files", required=True, help="flat file list of the unit's RTL")
    parser.add_argument("--netlist", required=True, help="routed netlist")
    parser.add_argument("--synthesized", help="netlist of the unit's synthesis (by default the one beside its stages)")
    parser.add_argument("--stages", required=True, help="stages folder of the unit's synthesis")
    parser.add_argument("--work", required=True)
    parser.add_argument("--macros", default="", help="SRAM macros the RAM wrappers can select")
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--first-mode", choices=("replace", "reset"), default="replace",
                        help="reset skips the job in mode replace, for a unit where it is known to stay open")
    parser.add_argument("--memory-budget", type=float, help="gigabytes each job may hold")
    parser.add_argument("--replace-budget", type=int, default=1200, help="seconds for the first job, in mode replace")
    args = parser.parse_args()

    top = f"mgn_{args.unit}"
    synthesized = pathlib.Path(args.synthesized or pathlib.Path(args.stages).parent / f"{top}.v").resolve()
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
        "--findings", str(work / "ref_findings.txt"), "-f", str(pathlib.Path(args.files).resolve())]
    if run(reference, REPO, work / "ref.log", args.timeout) != 0:
        verdict_file.write_text("no reference\n")
        print(f"{top}: reference not written, see {work / 'ref.log'}")
        return 1

    # eqcheck refuses inputs in its working folder and paths through links
    netlist = pathlib.Path(args.netlist).resolve()
    shutil.copy2(netlist, work / "in" / "net.v")
    shutil.copy2(synthesized, work / "in" / "syn.v")
    shutil.copytree(pathlib.Path(args.stages).resolve(), work / "in" / "stages")
    boxes = work / "in" / "ref.v.boxes"

    def design(path):
        return f"['{path}', 'in/ref.v.boxes']" if boxes.is_file() else path

    netlist_text = netlist.read_text()
    clock_names = clocks(netlist_text)
    reset_names = [name for name in ("core_rst_n", "fe_rst_n") if f"input {name}" in netlist_text]
    common = [
        f"verilog_design1_top: '{top}'",
        f"verilog_design2_top: '{top}'",
        f"liberty_files: [{', '.join(repr(str(lib)) for lib in libs)}]",
        f"clock: [{', '.join(repr(name) for name in clock_names)}]",
        f"threads: {args.threads}",
    ]
    if args.memory_budget:
        common.append(f"budget_rss_gb: {args.memory_budget:g}")
    # Two clocks: the crossings are left to the SDC and the synchronizers,
    # since the checker cannot judge them.
    if len(clock_names) > 1:
        common.append("control_rule: off")
    checker = Checker(work, common, args.timeout)

    # The proof goes through the synthesized netlist, whose nets the stages
    # name. The jobs straight from the RTL to the routed netlist gave no
    # answer on mgn_lpa, mgn_gpc, mgn_det and mgn_fft. Placement and routing
    # keep every register and its name, so that half is paired.
    outcome = None
    code, verdict = checker.job("layout", design("in/syn.v"), design("in/net.v"),
                                ["registers: paired", "report_json: 'report_layout.json'",
                                 f"budget_wall_s: {args.timeout}"])
    if code != 0:
        outcome = f"not proved (routed against synthesized, paired, exit {code}, {verdict})"

    # RTL against the synthesized netlist. Where the reference holds x (reads
    # past the end of a macro line, undriven bits), synthesis may pick any
    # value, so the job can only pass with x as a don't-care. Mode replace
    # needs no reset and claims most; an open answer earns a second job
    # from the unit resets.
    x_kinds = ("x", "undriven", "full_case", "parallel_case")
    findings = [line.split()[0] for line in (work / "ref_findings.txt").read_text().splitlines() if line.strip()]
    golden_x = "dont_care" if any(kind in x_kinds for kind in findings) else "free"
    reset_map = ", ".join(f"{name}: 0" for name in reset_names)
    synthesis_jobs = [
        ("replace", ["mode: replace", f"golden_x: {golden_x}", f"budget_wall_s: {args.replace_budget}"]),
        ("reset", ["mode: reset", f"reset: {{{reset_map}}}", "reset_cycles: 2", f"golden_x: {golden_x}",
                   f"budget_wall_s: {args.timeout}"]),
    ]
    if args.first_mode == "reset":
        synthesis_jobs.pop(0)
    x_note = ", x as don't-care" if golden_x == "dont_care" else ""
    while outcome is None and synthesis_jobs:
        mode, lines = synthesis_jobs.pop(0)
        code, verdict = checker.job(mode, design("in/ref.v"), design("in/syn.v"),
                                    ["coarse_cells: true", "hints: ['in/stages']",
                                     f"report_json: 'report_{mode}.json'"] + lines)
        if code == 0:
            outcome = f"equivalent (mode {mode}{x_note}, layout paired)"
        elif code != 2 or not synthesis_jobs:
            # only an open answer earns the second job; a difference stands
            outcome = f"not proved (mode {mode}{x_note}, exit {code}, {verdict})"
    verdict_file.write_text(outcome + "\n")
    print(f"{top}: {outcome}")
    return 0 if outcome.startswith("equivalent") else 1


if __name__ == "__main__":
    sys.exit(main())
