// ============================================================================
// dbk_timing_ref.sv : reference ORBIT_LENGTH lag, crossing number and orbit candidate
// ============================================================================

module dbk_timing_ref
  import dbk_pkg::*;
#(
    parameter int CONFIRM_W = 4
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 xing_start_i,
    input  logic                 phase_locked_i,
    input  logic                 orbit_locked_i,
    input  logic                 marker_i,
    input  logic [    BCN_W-1:0] bcn_i,
    input  logic [    BCN_W-1:0] orbit_length_i,
    input  logic [CONFIRM_W-1:0] strobe_confirm_i,
    output logic [    BCN_W-1:0] bcn_next_o,
    output logic                 marker_move_o
);

  // ==========================================================================
  // ORBIT_LENGTH in use
  // ==========================================================================
  logic             start_q;
  logic [BCN_W-1:0] length_q;
  logic [BCN_W-1:0] length_before_q;
  logic [BCN_W-1:0] orbit_length;

  // ORBIT_LENGTH is taken from the cycle before a crossing start, or from two
  // cycles before when the crossing before lasted one cycle, as in the design.
  // The two length registers have no reset and load in every cycle, so they
  // hold the setting from the first cycle after a reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= xing_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    length_q        <= orbit_length_i;
    length_before_q <= length_q;
  end

  assign orbit_length = start_q ? length_before_q : length_q;

  // ==========================================================================
  // Next crossing number and orbit wrap
  // ==========================================================================
  logic [BCN_W-1:0] bcn_next;
  logic             marker_unexpected;
  logic             orbit_wrap;

  assign bcn_next = (bcn_i >= orbit_length - 1'b1) ? '0 : bcn_i + 1'b1;
  assign marker_unexpected = marker_i && orbit_locked_i && (bcn_next != '0);
  assign orbit_wrap = xing_start_i && phase_locked_i && (bcn_next == '0);

  // ==========================================================================
  // Orbit candidate
  // ==========================================================================
  logic                 cand_valid_q;
  logic [    BCN_W-1:0] cand_bcn_q;
  logic [CONFIRM_W-1:0] cand_count_q;
  logic                 cand_renewed_q;
  logic                 cand_valid_d;
  logic [    BCN_W-1:0] cand_bcn_d;
  logic [CONFIRM_W-1:0] cand_count_d;
  logic                 cand_renewed_d;
  logic                 cand_here;
  logic                 marker_move;

  // A marker moves the crossing number when it is the first one, or when it
  // follows markers at the same BCN in each of the STROBE_CONFIRM - 1 orbits
  // before it
  assign cand_here = cand_valid_q && (cand_bcn_q == bcn_next);
  assign marker_move = marker_i && (!orbit_locked_i
                                    || (marker_unexpected && (cand_here
                                        ? (int'(cand_count_q) + 1 >= int'(strobe_confirm_i))
                                        : (strobe_confirm_i <= CONFIRM_W'(1)))));

  // The candidate survives a wrap only if its marker came in the orbit that
  // the wrap ends, so one that a shortened orbit never reached is dropped there
  always_comb begin
    cand_valid_d   = cand_valid_q;
    cand_bcn_d     = cand_bcn_q;
    cand_count_d   = cand_count_q;
    cand_renewed_d = cand_renewed_q;

    if (marker_move) begin
      cand_valid_d = 1'b0;
    end else if (marker_unexpected) begin
      cand_valid_d   = 1'b1;
      cand_bcn_d     = bcn_next;
      cand_count_d   = cand_here ? cand_count_q + 1'b1 : CONFIRM_W'(1);
      cand_renewed_d = 1'b1;
    end else if (orbit_wrap) begin
      cand_valid_d   = cand_valid_q && cand_renewed_q;
      cand_renewed_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q   <= 1'b0;
      cand_bcn_q     <= '0;
      cand_count_q   <= '0;
      cand_renewed_q <= 1'b0;
    end else begin
      cand_valid_q   <= cand_valid_d;
      cand_bcn_q     <= cand_bcn_d;
      cand_count_q   <= cand_count_d;
      cand_renewed_q <= cand_renewed_d;
    end
  end

  assign bcn_next_o    = bcn_next;
  assign marker_move_o = marker_move;

endmodule
