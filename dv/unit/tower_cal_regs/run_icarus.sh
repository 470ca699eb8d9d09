#!/usr/bin/env bash
# ============================================================================
# run_icarus.sh : the clock-gate race test under Icarus Verilog
# ============================================================================
# Icarus cannot read the table itself (variable selects into packed arrays of
# structs), so it runs tb_clock_gate: registers on dbk_clock_gate against
# registers with a load enable. Usage: run_icarus.sh [cycles]
set -euo pipefail
cd "$(dirname "$0")/../../.."

cycles=${1:-20000}
out=build/unit/tower_cal_regs/icarus
mkdir -p "$out"
iverilog -g2012 -I rtl/common -s tb_clock_gate -o "$out/sim.vvp" \
  rtl/common/dbk_clock_gate.sv dv/unit/tower_cal_regs/tb_clock_gate.sv
vvp -n "$out/sim.vvp" "+cycles=${cycles}" | tee "$out/sim.log" | tail -5
grep -q "^TEST PASSED" "$out/sim.log"
