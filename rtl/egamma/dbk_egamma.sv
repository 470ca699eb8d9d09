// ============================================================================
// dbk_egamma.sv : electron/photon or tau finder over the row groups
// ============================================================================

module dbk_egamma
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import dbk_egamma_pkg::*;
#(
    parameter eg_layer_e LAYER = EG_LAYER_EM
) (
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

    // Tile candidates
    output logic      eg_valid_o,
    output logic      eg_first_o,
    output eg_batch_t eg_batch_o
);

  `include "dbk_assert.svh"

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  // verilog_format: off
  localparam bit EM          = (LAYER == EG_LAYER_EM);
  localparam int VALUE_W     = eg_types#(LAYER)::VALUE_W;
  localparam int NUM_FIELDS  = EM ? 3 : 2;
  localparam int REG_VALUE_W = EM ? $bits(eg_cfg_t) : $bits(tau_cfg_t);
  // verilog_format: on

  // Fields are listed from the top field down
  function automatic reg_field_t [NUM_FIELDS-1:0] register_fields();
    reg_field_t [NUM_FIELDS-1:0] fields;
    if (EM) begin
      fields[NUM_FIELDS-1] = '{
          addr: EG_SEED_THRESHOLD_ADDR,
          width: REG_WIDTH_W'(ET_W),
          sign: 1'b0,
          reset: REG_DATA_W'(EG_SEED_THRESHOLD_RESET)
      };
      fields[1] = '{
          addr: EG_HAD_FRACTION_ADDR,
          width: REG_WIDTH_W'(EG_FRAC_W),
          sign: 1'b0,
          reset: REG_DATA_W'(EG_HAD_FRACTION_RESET)
      };
      fields[0] = '{
          addr: EG_ISO_FRACTION_ADDR,
          width: REG_WIDTH_W'(EG_FRAC_W),
          sign: 1'b0,
          reset: REG_DATA_W'(EG_ISO_FRACTION_RESET)
      };
    end else begin
      fields[1] = '{
          addr: TAU_SEED_THRESHOLD_ADDR,
          width: REG_WIDTH_W'(TOTAL_W),
          sign: 1'b0,
          reset: REG_DATA_W'(TAU_SEED_THRESHOLD_RESET)
      };
      fields[0] = '{
          addr: TAU_ISO_FRACTION_ADDR,
          width: REG_WIDTH_W'(EG_FRAC_W),
          sign: 1'b0,
          reset: REG_DATA_W'(TAU_ISO_FRACTION_RESET)
      };
    end
    return fields;
  endfunction

  localparam reg_field_t [NUM_FIELDS-1:0] REG_FIELDS = register_fields();
  localparam reg_range_t [0:0] REG_RANGES = '{
      EM
      ?
      '{first: EG_PHYS_BASE, last: EG_PHYS_END}
      :
      '{first: TAU_PHYS_BASE, last: TAU_PHYS_END}
  };

  // The tau layer has no hadronic fraction, and its field stays zero.
  typedef struct packed {
    logic [VALUE_W-1:0]   seed_threshold;
    logic [EG_FRAC_W-1:0] had_fraction;
    logic [EG_FRAC_W-1:0] iso_fraction;
  } cfg_t;

  logic [REG_VALUE_W-1:0] active_values;
  cfg_t                   active_cfg;

  dbk_param_regs #(
      .NUM_FIELDS      (NUM_FIELDS),
      .NUM_RANGES      (1),
      .FIELDS          (REG_FIELDS),
      .RANGES          (REG_RANGES),
      .VALUE_W         (REG_VALUE_W),
      .REGISTER_REQUEST(1'b0)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_commit_i(cfg_commit_i),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o),
      .active_o    (active_values)
  );

  if (EM) begin : g_em_cfg
    assign active_cfg = active_values;
  end else begin : g_tau_cfg
    tau_cfg_t tau_cfg;

    assign tau_cfg                   = active_values;
    assign active_cfg.seed_threshold = tau_cfg.seed_threshold;
    assign active_cfg.had_fraction   = '0;
    assign active_cfg.iso_fraction   = tau_cfg.iso_fraction;
  end

  // ==========================================================================
  // Line buffer
  // ==========================================================================
  eg_types #(LAYER)::row_t [ROWS_PER_GROUP-1:0] current_rows;
  eg_ctl_t                                      window_ctl;
  eg_types #(LAYER)::row_t [   EG_WIN_ROWS-1:0] window;

  for (genvar r = 0; r < ROWS_PER_GROUP; r++) begin : g_row
    dbk_egamma_row #(
        .LAYER(LAYER)
    ) u_row (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .load_i(rows_valid_i),
        .row_i (rows_i[r]),
        .row_o (current_rows[r])
    );
  end

  dbk_egamma_window #(
      .LAYER(LAYER)
  ) u_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rows_valid_i(rows_valid_i),
      .rows_group_i(rows_group_i),
      .rows_flush_i(rows_flush_i),
      .current_i   (current_rows),
      .ctl_o       (window_ctl),
      .window_o    (window)
  );

  // ==========================================================================
  // Seeds and sums
  // ==========================================================================
  eg_ctl_t                                                                     seed_ctl;
  logic    [ROWS_PER_GROUP-1:0][CORE_PHI-1:0]                                  seeds;
  logic    [ROWS_PER_GROUP-1:0][CORE_PHI-1:0]                                  sats;
  logic    [ROWS_PER_GROUP-1:0][CORE_PHI-1:0][   eg_types#(LAYER)::HAD9_W-1:0] had_sums;
  logic    [ROWS_PER_GROUP-1:0][CORE_PHI-1:0][                  EG_RING_W-1:0] ring_sums;
  logic    [  EG_QUAD_ROWS-1:0][  CORE_PHI:0][eg_types#(LAYER)::CLUSTER_W-1:0] quad_sums;

  dbk_egamma_maxima #(
      .LAYER(LAYER)
  ) u_maxima (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .ctl_i      (window_ctl),
      .window_i   (window),
      .threshold_i(active_cfg.seed_threshold),
      .ctl_o      (seed_ctl),
      .seed_o     (seeds),
      .sat_o      (sats)
  );

  dbk_egamma_sums #(
      .LAYER(LAYER)
  ) u_sums (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (window_ctl.valid),
      .window_i(window),
      .had_o   (had_sums),
      .ring_o  (ring_sums),
      .quad_o  (quad_sums)
  );

  // ==========================================================================
  // Tile select
  // ==========================================================================
  eg_ctl_t                                 tile_ctl;
  eg_types #(LAYER)::tile_t [EG_BATCH-1:0] tiles;

  dbk_egamma_tile #(
      .LAYER(LAYER)
  ) u_tile (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .ctl_i (seed_ctl),
      .seed_i(seeds),
      .sat_i (sats),
      .had_i (had_sums),
      .ring_i(ring_sums),
      .quad_i(quad_sums),
      .ctl_o (tile_ctl),
      .tile_o(tiles)
  );

  // ==========================================================================
  // Cuts and candidates
  // ==========================================================================
  logic eg_last;

  dbk_egamma_cut #(
      .LAYER(LAYER)
  ) u_cut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctl_i         (tile_ctl),
      .tile_i        (tiles),
      .had_fraction_i(active_cfg.had_fraction),
      .iso_fraction_i(active_cfg.iso_fraction),
      .eg_valid_o    (eg_valid_o),
      .eg_first_o    (eg_first_o),
      .eg_last_o     (eg_last),
      .eg_batch_o    (eg_batch_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic                           started_q;
  logic [EG_LAST_BATCH_DELAY-1:0] first_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q    <= 1'b0;
      first_seen_q <= '0;
    end else begin
      if (rows_valid_i && rows_first_i) begin
        started_q <= 1'b1;
      end
      first_seen_q <= EG_LAST_BATCH_DELAY'({first_seen_q, rows_valid_i && rows_first_i});
    end
  end

  `DBK_ASSERT(last_batch_delay_a, (eg_valid_o && eg_last) == first_seen_q[EG_LAST_BATCH_DELAY-1],
              clk_i, rst_ni)
  `DBK_ASSERT(stream_starts_at_first_a, rows_valid_i |-> (rows_first_i || started_q), clk_i, rst_ni)
`endif

  `DBK_ASSERT(first_is_group_zero_a, (rows_valid_i && rows_first_i) |-> (rows_group_i == '0),
              clk_i, rst_ni)
  `DBK_ASSERT(flush_not_first_a, rows_valid_i |-> !(rows_first_i && rows_flush_i), clk_i, rst_ni)
  `DBK_ASSERT(reg_rsp_after_req_a, reg_rsp_o.ready |-> $past(reg_req_i.valid), clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(reg_rsp_known_a, reg_rsp_o, clk_i, rst_ni)

endmodule
