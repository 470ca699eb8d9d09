// ============================================================================
// dbk_pileup.sv : row pile-up densities and jet subtraction terms
// ============================================================================

module dbk_pileup
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import dbk_recip_pkg::*;
  import dbk_pileup_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Row-group stream
    input logic                     rows_valid_i,
    input logic       [GROUP_W-1:0] rows_group_i,
    input logic                     rows_first_i,
    input logic                     rows_flush_i,
    input row_group_t               rows_i,

    // Register bus
    input  logic     cfg_commit_i,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    // Subtraction terms of the rows of one core group
    output logic                                     pu_valid_o,
    output logic [ROWS_PER_GROUP-1:0][PU_TERM_W-1:0] pu_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Geometry and pipeline
  // ==========================================================================
  // verilog_format: off
  localparam int CHUNK         = 8;
  localparam int NUM_CHUNKS    = (PHI + CHUNK - 1) / CHUNK;
  localparam int CHUNK_SUM_W   = TOTAL_W + $clog2(CHUNK);
  localparam int CHUNK_COUNT_W = $clog2(CHUNK + 1);
  localparam int COUNT_W       = $clog2(PHI + 1);
  localparam int RHO_SHIFT     = 8;
  localparam int PRODUCT_W     = PU_SUM_W + RECIP_W;
  localparam int FRAME_ROWS    = 3 * ROWS_PER_GROUP;
  localparam int WINDOW_LO     = ROWS_PER_GROUP - JET_HALF;
  localparam int WINDOW_SUM_W  = RHO_W + $clog2(JET_WINDOW);
  localparam int PU_SHIFT      = 8;
  localparam int SCALED_W      = PU_SHIFT + PU_TERM_W + 2;
  localparam int PU_ROUND      = 1 << (PU_SHIFT - 1);
  // verilog_format: on

  // ==========================================================================
  // PU_THRESHOLD register
  // ==========================================================================
  localparam int THRESHOLD_W = TOTAL_W;
  localparam reg_field_t [0:0] REG_FIELDS = '{
      '{
          addr: PU_THRESHOLD_ADDR,
          width: REG_WIDTH_W'(THRESHOLD_W),
          sign: 1'b0,
          reset: REG_DATA_W'(PU_THRESHOLD_RESET)
      }
  };
  localparam reg_range_t [0:0] REG_RANGES = '{
      '{first: PU_THRESHOLD_ADDR, last: PU_PHYS_END}
  };

  logic [THRESHOLD_W-1:0] threshold_active;

  dbk_param_regs #(
      .NUM_FIELDS      (1),
      .NUM_RANGES      (1),
      .FIELDS          (REG_FIELDS),
      .RANGES          (REG_RANGES),
      .VALUE_W         (THRESHOLD_W),
      .REGISTER_REQUEST(1'b0)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_commit_i(cfg_commit_i),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o),
      .active_o    (threshold_active)
  );

  // ==========================================================================
  // Towers below threshold
  // ==========================================================================
  logic [ROWS_PER_GROUP-1:0][PHI-1:0][TOTAL_W-1:0] kept_q;
  logic [ROWS_PER_GROUP-1:0][PHI-1:0] below_q;

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      for (int c = 0; c < PHI; c++) begin
        logic [TOTAL_W-1:0] total;
        logic               below;
        total = TOTAL_W'(rows_i[r][c].em) + TOTAL_W'(rows_i[r][c].had);
        below = rows_i[r][c].valid && (total < threshold_active);
        below_q[r][c] <= below;
        kept_q[r][c]  <= below ? total : '0;
      end
    end
  end

  // ==========================================================================
  // Row sums and counts
  // ==========================================================================
  logic [ROWS_PER_GROUP-1:0][NUM_CHUNKS-1:0][  CHUNK_SUM_W-1:0] chunk_sum_q;
  logic [ROWS_PER_GROUP-1:0][NUM_CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_count_q;
  logic [ROWS_PER_GROUP-1:0][  PU_SUM_W-1:0]                    row_sum_q;
  logic [ROWS_PER_GROUP-1:0][   COUNT_W-1:0]                    row_count_q;

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      for (int k = 0; k < NUM_CHUNKS; k++) begin
        logic [  CHUNK_SUM_W-1:0] sum;
        logic [CHUNK_COUNT_W-1:0] count;
        sum   = '0;
        count = '0;
        for (int c = CHUNK * k; c < CHUNK * (k + 1) && c < PHI; c++) begin
          sum   = sum + CHUNK_SUM_W'(kept_q[r][c]);
          count = count + CHUNK_COUNT_W'(below_q[r][c]);
        end
        chunk_sum_q[r][k]   <= sum;
        chunk_count_q[r][k] <= count;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      logic [PU_SUM_W-1:0] sum;
      logic [ COUNT_W-1:0] count;
      sum   = '0;
      count = '0;
      for (int k = 0; k < NUM_CHUNKS; k++) begin
        sum   = sum + PU_SUM_W'(chunk_sum_q[r][k]);
        count = count + COUNT_W'(chunk_count_q[r][k]);
      end
      row_sum_q[r]   <= sum;
      row_count_q[r] <= count;
    end
  end

  // ==========================================================================
  // Densities
  // ==========================================================================
  if (PHI >= RECIP_ENTRIES) begin : g_recip_range
    $error("reciprocal table ends below PHI");
  end

  logic [    ROWS_PER_GROUP-1:0][  RECIP_W-1:0] recip_q;
  logic [    ROWS_PER_GROUP-1:0][ PU_SUM_W-1:0] row_sum_d1_q;
  logic [    ROWS_PER_GROUP-1:0][PRODUCT_W-1:0] product;
  logic [FRAME_ROWS-1:WINDOW_LO][    RHO_W-1:0] rho_q;

  always_ff @(posedge clk_i) begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      recip_q[r]      <= recip(RECIP_INDEX_W'(row_count_q[r]));
      row_sum_d1_q[r] <= row_sum_q[r];
    end
  end

  always_comb begin
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      product[r] = PRODUCT_W'(row_sum_d1_q[r]) * PRODUCT_W'(recip_q[r]);
    end
  end

  // The frame holds the densities of three groups, oldest first, and shifts
  // every cycle because the groups of a crossing arrive back to back.
  always_ff @(posedge clk_i) begin
    for (int f = WINDOW_LO; f < FRAME_ROWS - ROWS_PER_GROUP; f++) begin
      rho_q[f] <= rho_q[f+ROWS_PER_GROUP];
    end
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      rho_q[FRAME_ROWS-ROWS_PER_GROUP+r] <= product[r][RHO_SHIFT+:RHO_W];
    end
  end

  // ==========================================================================
  // Subtraction terms
  // ==========================================================================
  logic [ROWS_PER_GROUP-1:0][WINDOW_SUM_W-1:0] window_sum_q;
  logic [ROWS_PER_GROUP-1:0][    SCALED_W-1:0] scaled;
  logic [ROWS_PER_GROUP-1:0][   PU_TERM_W-1:0] pu_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      logic [WINDOW_SUM_W-1:0] sum;
      sum = '0;
      for (int f = ROWS_PER_GROUP + i - JET_HALF; f <= ROWS_PER_GROUP + i + JET_HALF; f++) begin
        sum = sum + WINDOW_SUM_W'(rho_q[f]);
      end
      window_sum_q[i] <= sum;
    end
  end

  always_comb begin
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      scaled[i] = SCALED_W'(JET_WINDOW) * SCALED_W'(window_sum_q[i]) + SCALED_W'(PU_ROUND);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < ROWS_PER_GROUP; i++) begin
      pu_q[i] <= scaled[i][PU_SHIFT+:PU_TERM_W];
    end
  end

  assign pu_o = pu_q;

  // ==========================================================================
  // Output control
  // ==========================================================================
  // Terms of core group k leave PU_LATENCY cycles after the group arrives,
  // which is the cycle in which dbk_jet selects them for its tiles.
  logic                  group_in_core;
  logic [PU_LATENCY-1:0] valid_q;

  assign group_in_core = rows_valid_i && (rows_group_i >= GROUP_W'(FIRST_CORE_GROUP))
                      && (rows_group_i <= GROUP_W'(LAST_CORE_GROUP));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[PU_LATENCY-2:0], group_in_core};
    end
  end

  assign pu_valid_o = valid_q[PU_LATENCY-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `DBK_ASSERT(first_is_group_zero_a, rows_valid_i && rows_first_i |-> rows_group_i == '0, clk_i,
              rst_ni)
  `DBK_ASSERT(flush_is_zero_a, rows_valid_i && rows_flush_i |-> rows_i == '0, clk_i, rst_ni)
  `DBK_ASSERT(reg_rsp_after_req_a, reg_rsp_o.ready |-> $past(reg_req_i.valid), clk_i, rst_ni)
  `DBK_ASSERT(terms_on_time_a,
              rows_valid_i && rows_first_i |-> ##(FIRST_CORE_GROUP+PU_LATENCY) pu_valid_o, clk_i,
              rst_ni)
  `DBK_ASSERT_KNOWN(pu_valid_known_a, pu_valid_o, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Totals are at most 2046, so neither the density product nor the scaled
  // window sum carries past the bits that are kept.
  logic rho_overflow;

  always_comb begin
    rho_overflow = 1'b0;
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      rho_overflow |= (product[r] >> (RHO_SHIFT + RHO_W)) != '0;
      rho_overflow |= (scaled[r] >> (PU_SHIFT + PU_TERM_W)) != '0;
    end
  end

  `DBK_ASSERT(no_density_overflow_a, !rho_overflow, clk_i, rst_ni)
`endif

endmodule
