// ============================================================================
// fv_init.v : initial-step flag for the multiclock proofs
// ============================================================================

// Yosys reads this file with its own Verilog frontend, which has $initstate.
// Every input of the harness is left open and made free by the proof script.
module fv_bridge_top;
  wire init = $initstate;

  fv_bridge u_harness (.init_i(init));
endmodule
