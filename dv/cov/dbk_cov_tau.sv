// ============================================================================
// dbk_cov_tau.sv : tau finder cover points
// ============================================================================

module dbk_cov_tau
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import dbk_cov_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic commit_i,

    // Row-group stream into the finders
    input logic                     rows_valid_i,
    input logic       [GROUP_W-1:0] rows_group_i,
    input logic                     rows_flush_i,
    input row_group_t               rows_i,

    // Output lanes and readout port
    input logic                           out_valid_i,
    input logic                           out_first_i,
    input logic [NUM_OUT_LANES-1:0][63:0] out_data_i,
    input logic                           ro_tvalid_i,
    input logic                           ro_tready_i,
    input logic [             63:0]       ro_tdata_i,
    input logic                           ro_tlast_i,

    // APB4 port, for the written tau registers
    input logic        pclk_i,
    input logic        psel_i,
    input logic        penable_i,
    input logic        pwrite_i,
    input logic [19:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [ 3:0] pstrb_i,
    input logic        pready_i,
    input logic        pslverr_i
);

  localparam int THRESHOLD_W = 11;
  localparam int FRACTION_W = 8;
  localparam int ISO_SCALE = 128;
  localparam int THRESHOLD_MAX = 2047;
  localparam int FRACTION_MAX = 255;
  localparam int TOTAL_SAT = 2046;
  localparam int TAU_SLOT = 37;
  localparam int FLAG_SLOT = 34;

  // ==========================================================================
  // Tau registers: written value, copied at every physics copy
  // ==========================================================================
  logic [THRESHOLD_W-1:0] threshold_shadow;
  logic [ FRACTION_W-1:0] fraction_shadow;
  logic [THRESHOLD_W-1:0] threshold_q;
  logic [ FRACTION_W-1:0] fraction_q;
  logic [           31:0] merged;
  logic                   written;

  assign written = psel_i && penable_i && pready_i && pwrite_i && !pslverr_i;

  always_comb begin
    merged = '0;
    if (paddr_i[19:2] == TAU_SEED_THRESHOLD_ADDR[19:2]) merged = 32'(threshold_shadow);
    if (paddr_i[19:2] == TAU_ISO_FRACTION_ADDR[19:2]) merged = 32'(fraction_shadow);
    for (int b = 0; b < 4; b++) if (pstrb_i[b]) merged[8*b+:8] = pwdata_i[8*b+:8];
  end

  // The core reset returns every register to its reset value
  always_ff @(posedge pclk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_shadow <= THRESHOLD_W'(TAU_SEED_THRESHOLD_RESET);
      fraction_shadow  <= FRACTION_W'(TAU_ISO_FRACTION_RESET);
    end else if (written) begin
      if (paddr_i[19:2] == TAU_SEED_THRESHOLD_ADDR[19:2]) threshold_shadow <= merged[10:0];
      if (paddr_i[19:2] == TAU_ISO_FRACTION_ADDR[19:2]) fraction_shadow <= merged[7:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      threshold_q <= THRESHOLD_W'(TAU_SEED_THRESHOLD_RESET);
      fraction_q  <= FRACTION_W'(TAU_ISO_FRACTION_RESET);
    end else if (commit_i) begin
      threshold_q <= threshold_shadow;
      fraction_q  <= fraction_shadow;
    end
  end

  // ==========================================================================
  // Tower array of one crossing, collected from the row groups
  // ==========================================================================
  logic [ET_W-1:0] em_q   [ETA][PHI];
  logic [ET_W-1:0] had_q  [ETA][PHI];
  logic            full_q;

  dbk_cov_towers u_towers (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rows_valid_i(rows_valid_i),
      .rows_group_i(rows_group_i),
      .rows_flush_i(rows_flush_i),
      .rows_i      (rows_i),
      .em_o        (em_q),
      .had_o       (had_q),
      .valid_o     (),
      .full_o      (full_q)
  );

  // ==========================================================================
  // Seeds, clusters and rings of the specification
  // ==========================================================================
  function automatic int total_at(input int eta, input int phi);
    if (eta < 0 || eta >= ETA || phi < 0 || phi >= PHI) return 0;
    return int'(em_q[eta][phi]) + int'(had_q[eta][phi]);
  endfunction

  function automatic logic beats(input int eta, input int phi, input int other_eta,
                                 input int other_phi);
    int value;
    int other;
    value = total_at(eta, phi);
    other = total_at(other_eta, other_phi);
    if (value != other) return value > other;
    return eta * PHI + phi < other_eta * PHI + other_phi;
  endfunction

  function automatic logic local_max(input int eta, input int phi);
    for (int row = eta - 1; row <= eta + 1; row++) begin
      for (int col = phi - 1; col <= phi + 1; col++) begin
        if ((row != eta || col != phi) && !beats(eta, phi, row, col)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic above_threshold(input int eta, input int phi);
    return total_at(eta, phi) > 0 && total_at(eta, phi) >= int'(threshold_q);
  endfunction

  function automatic int box(input int eta, input int phi, input int half);
    int sum;
    sum = 0;
    for (int row = eta - half; row <= eta + half; row++) begin
      for (int col = phi - half; col <= phi + half; col++) sum += total_at(row, col);
    end
    return sum;
  endfunction

  function automatic int cluster_of(input int eta, input int phi);
    int best;
    int square;
    best = 0;
    for (int d_eta = -1; d_eta <= 0; d_eta++) begin
      for (int d_phi = -1; d_phi <= 0; d_phi++) begin
        square = total_at(eta + d_eta, phi + d_phi) + total_at(eta + d_eta, phi + d_phi + 1) +
            total_at(eta + d_eta + 1, phi + d_phi) + total_at(eta + d_eta + 1, phi + d_phi + 1);
        if (square > best) best = square;
      end
    end
    return best;
  endfunction

  // Equal total at a neighbour later in raster order
  function automatic logic has_tie(input int eta, input int phi);
    logic tie;
    tie = total_at(eta, phi) == total_at(eta, phi + 1);
    for (int col = phi - 1; col <= phi + 1; col++) begin
      if (total_at(eta, phi) == total_at(eta + 1, col)) tie = 1'b1;
    end
    return tie;
  endfunction

  typedef struct packed {
    logic plateau;
    logic full;
    logic iso_equal;
    logic iso_above;
    logic fraction_zero;
    logic fraction_max;
    logic threshold_zero;
    logic threshold_max;
  } seed_hits_t;

  function automatic seed_hits_t seed_scan();
    seed_hits_t hits;
    int         seeds;
    int         margin;
    int         ring;
    logic       maximum;
    hits  = '0;
    seeds = 0;
    for (int eta = HALO; eta < ETA - HALO; eta++) begin
      for (int phi = HALO; phi < PHI - HALO; phi++) begin
        maximum = local_max(eta, phi);
        if (maximum && total_at(eta, phi) == TOTAL_SAT && int'(threshold_q) == THRESHOLD_MAX) begin
          hits.threshold_max = 1'b1;
        end
        if (!maximum || !above_threshold(eta, phi)) continue;
        seeds++;
        ring   = box(eta, phi, 2) - box(eta, phi, 1);
        margin = ISO_SCALE * ring - int'(fraction_q) * cluster_of(eta, phi);
        if (has_tie(eta, phi)) hits.plateau = 1'b1;
        if (margin == 0) hits.iso_equal = 1'b1;
        if (margin > 0 && margin <= ISO_SCALE) hits.iso_above = 1'b1;
        if (fraction_q == '0 && ring == 0) hits.fraction_zero = 1'b1;
        if (int'(fraction_q) == FRACTION_MAX && margin == 0) hits.fraction_max = 1'b1;
        if (threshold_q == '0 && total_at(eta, phi) == 1) hits.threshold_zero = 1'b1;
      end
    end
    hits.full = seeds > NUM_OBJECTS;
    return hits;
  endfunction

  // A halo total that beats its 3x3 beside a core tower that reaches the threshold
  function automatic logic halo_max(input side_e side);
    int eta;
    int phi;
    int core_eta;
    int core_phi;
    for (int index = 0; index < side_length(side); index++) begin
      halo_of(side, index, eta, phi, core_eta, core_phi);
      if (above_threshold(eta, phi) && local_max(eta, phi) && above_threshold(core_eta, core_phi))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  seed_hits_t seed_hit_q;
  logic [3:0] halo_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_hit_q <= '0;
      halo_hit_q <= '0;
    end else if (full_q) begin
      seed_hit_q <= seed_scan();
      for (int side = 0; side < 4; side++) halo_hit_q[side] <= halo_max(side_e'(side));
    end else begin
      seed_hit_q <= '0;
      halo_hit_q <= '0;
    end
  end

  cp_tau_plateau :
  cover property (@(posedge clk_i) disable iff (!rst_ni) seed_hit_q.plateau);
  cp_tau_halo_max_above :
  cover property (@(posedge clk_i) disable iff (!rst_ni) halo_hit_q[SIDE_ABOVE]);
  cp_tau_halo_max_below :
  cover property (@(posedge clk_i) disable iff (!rst_ni) halo_hit_q[SIDE_BELOW]);
  cp_tau_halo_max_left :
  cover property (@(posedge clk_i) disable iff (!rst_ni) halo_hit_q[SIDE_LEFT]);
  cp_tau_halo_max_right :
  cover property (@(posedge clk_i) disable iff (!rst_ni) halo_hit_q[SIDE_RIGHT]);
  cp_tau_sorter_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) seed_hit_q.full);
  cp_tau_iso_equal :
  cover property (@(posedge clk_i) disable iff (!rst_ni) seed_hit_q.iso_equal);
  cp_tau_iso_above :
  cover property (@(posedge clk_i) disable iff (!rst_ni) seed_hit_q.iso_above);
  cp_tau_iso_fraction_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) seed_hit_q.fraction_zero);
  cp_tau_iso_fraction_max :
  cover property (@(posedge clk_i) disable iff (!rst_ni) seed_hit_q.fraction_max);
  cp_tau_threshold_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni) seed_hit_q.threshold_zero);
  cp_tau_threshold_max :
  cover property (@(posedge clk_i) disable iff (!rst_ni) seed_hit_q.threshold_max);

  // ==========================================================================
  // Output frames
  // ==========================================================================
  logic [NUM_OUT_LANES-1:0][WORDS_PER_FRAME-1:0][63:0] frame_q;
  logic [3:0] word_q;
  logic frame_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
    end else if (out_valid_i) begin
      word_q <= out_first_i ? 4'd1 : word_q + 4'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid_i) begin
      for (int lane = 0; lane < NUM_OUT_LANES; lane++) begin
        frame_q[lane][out_first_i?0 : int'(word_q)] <= out_data_i[lane];
      end
    end
  end

  assign frame_done = out_valid_i && !out_first_i && int'(word_q) == WORDS_PER_FRAME - 1;

  function automatic logic [31:0] slot(input int index);
    return frame_q[index/OUT_SLOTS_PER_LANE][1+(index%OUT_SLOTS_PER_LANE)/2][32*(index%2)+:32];
  endfunction

  typedef struct packed {
    logic sat;
    logic sat_only;
    logic eg_tower;
    logic eg_tile;
    logic list_full;
  } frame_hits_t;

  function automatic frame_hits_t frame_scan();
    frame_hits_t        hits;
    obj_t               tau;
    obj_t               other;
    logic               other_sat;
    logic        [31:0] flags;
    int                 valid;
    hits      = '0;
    other_sat = 1'b0;
    valid     = 0;
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      other = obj_t'(slot(OUT_JET_SLOT + i));
      if (other.valid && other.sat) other_sat = 1'b1;
      other = obj_t'(slot(OUT_EG_SLOT + i));
      if (other.valid && other.sat) other_sat = 1'b1;
    end
    for (int i = 0; i < NUM_OBJECTS; i++) begin
      tau = obj_t'(slot(TAU_SLOT + i));
      if (!tau.valid) continue;
      valid++;
      if (tau.sat && tau.et == OBJ_ET_MAX) hits.sat = 1'b1;
      for (int j = 0; j < NUM_OBJECTS; j++) begin
        other = obj_t'(slot(OUT_EG_SLOT + j));
        if (!other.valid || other.eta[OBJ_ETA_W-1:1] != tau.eta[OBJ_ETA_W-1:1] ||
            other.phi[OBJ_PHI_W-1:1] != tau.phi[OBJ_PHI_W-1:1]) begin
          continue;
        end
        if (other.eta == tau.eta && other.phi == tau.phi) hits.eg_tower = 1'b1;
        else hits.eg_tile = 1'b1;
      end
    end
    hits.list_full = valid == NUM_OBJECTS;
    flags = slot(FLAG_SLOT);
    hits.sat_only = hits.sat && frame_q[0][0][OUT_HDR_SAT_BIT] && !other_sat && flags[3:0] == '0;
    return hits;
  endfunction

  frame_hits_t frame_hits;
  logic        frame_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) frame_done_q <= 1'b0;
    else frame_done_q <= frame_done;
  end

  always_comb frame_hits = frame_done_q ? frame_scan() : '0;

  cp_tau_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) frame_hits.sat);
  cp_tau_sat_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni) frame_hits.sat_only);
  cp_tau_eg_tower :
  cover property (@(posedge clk_i) disable iff (!rst_ni) frame_hits.eg_tower);
  cp_tau_eg_tile :
  cover property (@(posedge clk_i) disable iff (!rst_ni) frame_hits.eg_tile);
  cp_tau_list_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) frame_hits.list_full);

  // ==========================================================================
  // Readout: flag word of the triggered crossing's record
  // ==========================================================================
  int   ro_index_q;
  int   ro_flag_index_q;
  logic ro_tau_sat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ro_index_q      <= 0;
      ro_flag_index_q <= -1;
    end else if (ro_tvalid_i && ro_tready_i) begin
      ro_index_q <= ro_tlast_i ? 0 : ro_index_q + 1;
      if (ro_index_q == 0) begin
        ro_flag_index_q <= EVENT_HEADER_WORDS + REC_BASE_WORDS * int'(ro_tdata_i[49:48]) +
            REC_FLAG_WORD;
      end
    end
  end

  assign ro_tau_sat = ro_tvalid_i && ro_tready_i && ro_index_q > 0 &&
      ro_index_q == ro_flag_index_q && ro_tdata_i[REC_FLAG_TAU_SAT_BIT];

  cp_tau_record_sat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ro_tau_sat);

endmodule
