// ============================================================================
// tb_lint.vlt : Verilator lint waivers for the top-level testbench
// ============================================================================

`verilator_config

// Model arithmetic mixes int, longint and register-width fields on purpose
lint_off -rule WIDTHEXPAND -file "*dv/top/*"
lint_off -rule WIDTHTRUNC -file "*dv/top/*"

// Classes keep whole words and status fields of which only some bits are checked
lint_off -rule UNUSEDSIGNAL -file "*dv/top/*"

// The core-domain step keeps its own cycle count and reset counter with blocking updates
lint_off -rule BLKSEQ -file "*dv/top/tb_top.sv"

// DUT inputs start at a known level at time zero before the first drive
lint_off -rule PROCASSINIT -file "*dv/top/*"

// The design files carry no timescale, the testbench sets 1 ps on the command line
lint_off -rule TIMESCALEMOD

// The testbench counts reset cycles on the chip reset that the core reset synchronizer takes asynchronously
lint_off -rule SYNCASYNCNET -file "*dv/top/tb_top.sv" -match "*tb_top.rst_ni*"
