#!/usr/bin/env python3
"""List the RAM wrapper sizes of the shipped build that map to SRAM macros.

Verilator elaborates rtl/mgn_top.f with MGN_SRAM_MACROS and the SG13G2 macro
models, and we read every mgn_ram_1p and mgn_ram_2p parameter set whose
USE_MACRO is set. Each output line is "<ports> <width> <depth> <addr_w>
<macros>", with ports 1 or 2 and the macro names that the wrapper tiles.
"""
import argparse
import json
import os
import pathlib
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[3]
WRAPPERS = {"mgn_ram_1p": 1, "mgn_ram_2p": 2}
PARAMS = ("WIDTH", "DEPTH", "ADDR_W", "USE_MACRO")


def macro_dir():
    pdk = os.environ.get("PDK_ROOT", "/opt/pdk")
    path = pathlib.Path(pdk) / "ihp-sg13g2" / "libs.ref" / "sg13g2_sram" / "verilog"
    if not path.is_dir():
        sys.exit(f"SRAM macro models not found in {path}")
    return path


def macro_args(path):
    args = ["-y", str(path)]
    for core in sorted(path.glob("*core_behavioral*.v")):
        args += ["-v", str(core)]
    return args


def const_value(node):
    for item in node.get("valuep") or []:
        if item.get("type") == "CONST":
            radix_digits = item["name"].split("'", 1)[1].lstrip("s")
            radix = {"h": 16, "d": 10, "b": 2, "o": 8}[radix_digits[0]]
            return int(radix_digits[1:].replace("_", ""), radix)
    return None


def walk(node, visit):
    if isinstance(node, dict):
        if visit(node):
            return
        for value in node.values():
            walk(value, visit)
    elif isinstance(node, list):
        for value in node:
            walk(value, visit)


def module_info(module):
    params = {}

    def visit(node):
        if node.get("type") == "VAR" and node.get("name") in PARAMS and node.get("varType") in ("GPARAM", "LPARAM"):
            params.setdefault(node["name"], const_value(node))
        return False

    walk(module.get("stmtsp"), visit)
    return params


def macro_modules(tree):
    names = set()

    def visit(node):
        if node.get("type") == "MODULE" and str(node.get("origName", "")).startswith("RM_IHPSG13_"):
            names.add(node["origName"])
            return True
        return False

    walk(tree, visit)
    return sorted(names)


def wrapper_sizes(tree):
    sizes = set()

    def visit(node):
        if node.get("type") == "MODULE" and node.get("origName") in WRAPPERS:
            params = module_info(node)
            if None in (params.get(name) for name in PARAMS):
                sys.exit(f"cannot read the parameters of {node.get('name')}: {params}")
            if params["USE_MACRO"]:
                sizes.add((WRAPPERS[node["origName"]], params["WIDTH"], params["DEPTH"], params["ADDR_W"]))
            return True
        return False

    walk(tree, visit)
    return sorted(sizes)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filelist", default="rtl/mgn_top.f")
    parser.add_argument("--top", default="mgn_top")
    args = parser.parse_args()
    path = macro_dir()
    with tempfile.TemporaryDirectory() as work:
        command = ["verilator", "--json-only", "-DMGN_SRAM_MACROS", "-Irtl/include", "-Wno-fatal",
                   "--Mdir", work, "-f", args.filelist, "--top-module", args.top] + macro_args(path)
        run = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        if run.returncode != 0:
            sys.stderr.write(run.stdout + run.stderr)
            sys.exit("elaboration with the macro models failed")
        tree = json.loads((pathlib.Path(work) / f"V{args.top}.tree.json").read_text())
    sizes = wrapper_sizes(tree)
    macros = macro_modules(tree)
    if not sizes or not macros:
        sys.exit("no wrapper maps to a macro, which cannot be right for the shipped build")
    for ports, width, depth, addr_w in sizes:
        print(f"{ports} {width} {depth} {addr_w}")
    print("macros: " + " ".join(macros), file=sys.stderr)


if __name__ == "__main__":
    main()
