#!/usr/bin/env bash
# ============================================================================
# run_icarus.sh : the clock-gate race test under Icarus Verilog
# ============================================================================
# Icarus cannot read the table itself (variable selects into packed arrays of
# structs), so it runs tb_clock_gate: registers on dbk_clock_gate against
# registers with a load enable. Usage: run_icarus.sh <build folder> [cycles]
set -euo pipefail
out=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd)
cycles=${2:-20000}
cd "$(dirname "$0")/../../.."

for tool in iverilog vvp; do
  command -v "$tool" > /dev/null || { echo "TEST FAILED: missing tool $tool"; exit 1; }
done

rm -f "$out/sim.vvp" "$out/sim.log"
iverilog -g2012 -I rtl/common -s tb_clock_gate -o "$out/sim.vvp" \
  rtl/common/dbk_clock_gate.sv dv/unit/tower_cal_regs/tb_clock_gate.sv
vvp -n "$out/sim.vvp" "+cycles=${cycles}" > "$out/sim.log" 2>&1
tail -5 "$out/sim.log"

# An assertion of the gate model reports and goes on under Icarus
if grep -qiE "error|assert" "$out/sim.log"; then
  echo "TEST FAILED: errors in $out/sim.log"
  exit 1
fi
grep -q "^TEST PASSED" "$out/sim.log"
