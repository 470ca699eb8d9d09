// ============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// Package constants are shared by all units and each unit uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/common/dbk_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/common/dbk_reg_pkg.sv"

// The last stage of the core and APB reset synchronizers is the asynchronous
// reset of its domain, while the chain itself shifts synchronously
lint_off -rule SYNCASYNCNET -file "*rtl/common/dbk_reset_sync.sv" -match "*u_core_reset.chain_q*"
lint_off -rule SYNCASYNCNET -file "*rtl/common/dbk_reset_sync.sv" -match "*u_apb_reset_sync.chain_q*"

// The RAM wrappers' simulation-only check enable and read-data noise start from
// fixed values because the RAM has no reset
lint_off -rule PROCASSINIT -file "*rtl/common/dbk_ram_*.sv"

// The clock gate's simulation-only checks start disarmed because the gate has no reset
lint_off -rule PROCASSINIT -file "*rtl/common/dbk_clock_gate.sv"
