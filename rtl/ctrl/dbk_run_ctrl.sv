// ============================================================================
// dbk_run_ctrl.sv : run states and the physics copy
// ============================================================================

module dbk_run_ctrl
  import dbk_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       start_i,
    input  logic       stop_i,
    input  logic       boundary_i,
    output run_state_e run_state_o,
    output logic       accept_enable_o,
    output logic       cfg_commit_o
);

  `include "dbk_assert.svh"

  run_state_e state_d;
  run_state_e state_q;
  logic       copied_d;
  logic       copied_q;
  logic       commit_d;
  logic       commit_q;

  always_comb begin
    state_d  = state_q;
    copied_d = copied_q;
    commit_d = 1'b0;

    unique case (state_q)
      RUN_IDLE: begin
        commit_d = boundary_i;
        if (start_i) begin
          state_d  = RUN_STARTING;
          copied_d = 1'b0;
        end
      end

      RUN_STARTING: begin
        if (boundary_i) begin
          if (copied_q) begin
            state_d = RUN_RUNNING;
          end else begin
            commit_d = 1'b1;
            copied_d = 1'b1;
          end
        end
      end

      // A STOP in the cycle of a boundary acts before it, so that boundary
      // already ends the run and its accept is refused
      RUN_RUNNING: begin
        if (stop_i) begin
          state_d = boundary_i ? RUN_IDLE : RUN_STOPPING;
        end
      end

      RUN_STOPPING: begin
        if (boundary_i) begin
          state_d = RUN_IDLE;
        end
      end

      default: state_d = RUN_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= RUN_IDLE;
      copied_q <= 1'b0;
      commit_q <= 1'b0;
    end else begin
      state_q  <= state_d;
      copied_q <= copied_d;
      commit_q <= commit_d;
    end
  end

  // The crossing of a boundary already belongs to the state entered there
  assign accept_enable_o = (state_d == RUN_RUNNING);
  assign run_state_o     = state_q;
  assign cfg_commit_o    = commit_q;

  `DBK_ASSERT(run_start_only_idle_a, start_i |-> state_q == RUN_IDLE, clk_i, rst_ni)
  `DBK_ASSERT(run_stop_only_running_a, stop_i |-> state_q == RUN_RUNNING, clk_i, rst_ni)
  `DBK_ASSERT(run_stop_at_boundary_idle_a, stop_i && boundary_i |=> state_q == RUN_IDLE, clk_i,
              rst_ni)
  `DBK_ASSERT(run_start_at_boundary_copies_a,
              start_i && boundary_i |=> cfg_commit_o && state_q == RUN_STARTING && !copied_q,
              clk_i, rst_ni)

endmodule
