// ============================================================================
// dbk_apb_access_track.sv : core reset history and wait states of an access
// ============================================================================

// Shared by the bridge proofs and the bind of dbk_ctrl. Each of them states
// its property on these outputs in the form its tool reads.
module dbk_apb_access_track #(
    parameter int WAIT_W = 4
) (
    input  logic              pclk_i,
    input  logic              prst_ni,
    input  logic              core_rst_async_ni,
    input  logic              psel_i,
    input  logic              penable_i,
    input  logic              pready_i,
    output logic              core_reset_hit_o,
    output logic              core_release_hit_o,
    output logic [WAIT_W-1:0] wait_o
);

  logic              core_reset_hit_q;
  logic              core_release_hit_q;
  logic [WAIT_W-1:0] wait_q;

  // Core reset pin seen low since the setup cycle
  always_ff @(posedge pclk_i or negedge core_rst_async_ni) begin
    if (!core_rst_async_ni) begin
      core_reset_hit_q <= 1'b1;
    end else if (!psel_i) begin
      core_reset_hit_q <= 1'b0;
    end
  end

  // Core reset pin seen high since the setup cycle
  always_ff @(posedge pclk_i or posedge core_rst_async_ni) begin
    if (core_rst_async_ni) begin
      core_release_hit_q <= 1'b1;
    end else if (!psel_i) begin
      core_release_hit_q <= 1'b0;
    end
  end

  // Wait states so far, saturating
  always_ff @(posedge pclk_i or negedge prst_ni) begin
    if (!prst_ni) begin
      wait_q <= '0;
    end else if (!(psel_i && penable_i) || pready_i) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  assign core_reset_hit_o   = core_reset_hit_q;
  assign core_release_hit_o = core_release_hit_q;
  assign wait_o             = wait_q;

endmodule
