#!/usr/bin/env bash
# Fail before a CI run if a command or Python module that one of its make targets needs is missing.
set -uo pipefail

commands=(
  make git timeout c++ python3
  verilator verilator_coverage slang verible-verilog-format
  poppy cocotb-config
  gatesyn eqcheck
  sby yosys yosys-abc yosys-smtbmc bitwuzla yices-smt2
)
modules=(cocotb cocotb_tools.runner numpy scipy pytest cocotb_coverage cocotbext.apb cocotbext.axi)

missing=()
for command in "${commands[@]}"; do
  command -v "$command" >/dev/null || missing+=("$command")
done
for module in "${modules[@]}"; do
  python3 -c "import $module" 2>/dev/null || missing+=("python module $module")
done

# mutant equivalence proofs synthesize to this library
library="${PDK_ROOT:-/opt/pdk}/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib"
[ -f "$library" ] || missing+=("standard cell library $library")

if [ ${#missing[@]} -ne 0 ]; then
  printf 'missing for CI: %s\n' "${missing[@]}"
  echo "CI stops here, because a step without its tool would not run."
  exit 1
fi
echo "all CI tools found"
