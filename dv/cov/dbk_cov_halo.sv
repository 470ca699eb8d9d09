// ============================================================================
// dbk_cov_halo.sv : halo maxima of both finders on every side
// ============================================================================

module dbk_cov_halo
  import dbk_pkg::*;
  import dbk_jet_pkg::*;
  import dbk_cov_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Row-group stream into the finders
    input logic                     rows_valid_i,
    input logic       [GROUP_W-1:0] rows_group_i,
    input logic                     rows_flush_i,
    input row_group_t               rows_i,

    // Active seed thresholds
    input logic [      ET_W-1:0] eg_threshold_i,
    input logic [SEED_SUM_W-1:0] jet_threshold_i
);

  localparam int S3_W = TOTAL_W + 4;

  // ==========================================================================
  // Tower array of one crossing, collected from the row groups
  // ==========================================================================
  logic [ET_W-1:0] em_q   [ETA][PHI];
  logic [ET_W-1:0] had_q  [ETA][PHI];
  logic            valid_q[ETA][PHI];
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
      .valid_o     (valid_q),
      .full_o      (full_q)
  );

  // ==========================================================================
  // Log of the collected array for the reference model
  // ==========================================================================
  // With +tower_log every collected array goes to towers.log, tagged with the
  // clk_i edge that first holds it, so that the model compares it with the
  // calibrated towers of its crossing.
  int log_fd;

  initial begin
    string directory;
    log_fd = 0;
    if ($test$plusargs("tower_log")) begin
      directory = ".";
      void'($value$plusargs("outdir=%s", directory));
      log_fd = $fopen({directory, "/towers.log"}, "w");
      if (log_fd == 0) $fatal(1, "cannot open %s/towers.log", directory);
    end
  end

  always @(posedge clk_i) begin
    if (log_fd != 0 && rst_ni && full_q) begin
      $fwrite(log_fd, "%0d", tb_pkg::cycle_at($time));
      for (int eta = 0; eta < ETA; eta++) begin
        for (int phi = 0; phi < PHI; phi++) begin
          $fwrite(log_fd, " %06x", {3'b000, valid_q[eta][phi], had_q[eta][phi], em_q[eta][phi]});
        end
      end
      $fwrite(log_fd, "\n");
    end
  end

  // ==========================================================================
  // Ordering of the specification: larger value, then smaller raster index
  // ==========================================================================
  function automatic logic beats(input int value, input int eta, input int phi,
                                 input int other_value, input int other_eta, input int other_phi);
    if (value != other_value) return value > other_value;
    return eta * PHI + phi < other_eta * PHI + other_phi;
  endfunction

  function automatic int em_at(input int eta, input int phi);
    if (eta < 0 || eta >= ETA || phi < 0 || phi >= PHI) return 0;
    return int'(em_q[eta][phi]);
  endfunction

  function automatic int s3_at(input int eta, input int phi);
    int sum;
    sum = 0;
    for (int row = eta - 1; row <= eta + 1; row++) begin
      for (int col = phi - 1; col <= phi + 1; col++) begin
        if (row >= 0 && row < ETA && col >= 0 && col < PHI)
          sum += int'(em_q[row][col]) + int'(had_q[row][col]);
      end
    end
    return sum;
  endfunction

  // ==========================================================================
  // e/gamma: a halo tower that would be a seed, beside a core tower that
  // reaches the threshold
  // ==========================================================================
  function automatic logic eg_halo_max(input side_e side);
    int   eta;
    int   phi;
    int   core_eta;
    int   core_phi;
    int   value;
    logic found;
    for (int index = 0; index < side_length(side); index++) begin
      halo_of(side, index, eta, phi, core_eta, core_phi);
      value = em_at(eta, phi);
      found = value > 0 && value >= int'(eg_threshold_i) && em_at(core_eta, core_phi) > 0 &&
          em_at(core_eta, core_phi) >= int'(eg_threshold_i);
      for (int row = eta - 1; row <= eta + 1; row++) begin
        for (int col = phi - 1; col <= phi + 1; col++) begin
          if ((row != eta || col != phi) && !beats(value, eta, phi, em_at(row, col), row, col))
            found = 1'b0;
        end
      end
      if (found) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Jets: a halo position whose 3x3 sum would make it a seed
  // ==========================================================================
  // Positions outside the array have a sum of 0 and lose to any seed.
  function automatic logic jet_halo_max(input side_e side);
    int   eta;
    int   phi;
    int   core_eta;
    int   core_phi;
    int   value;
    logic found;
    for (int index = 0; index < side_length(side); index++) begin
      halo_of(side, index, eta, phi, core_eta, core_phi);
      value = s3_at(eta, phi);
      found = value > 0 && value >= int'(jet_threshold_i);
      for (int row = eta - JET_HALF; row <= eta + JET_HALF && found; row++) begin
        for (int col = phi - JET_HALF; col <= phi + JET_HALF && found; col++) begin
          if ((row != eta || col != phi) && row >= 0 && row < ETA && col >= 0 && col < PHI &&
              !beats(
                  value, eta, phi, s3_at(row, col), row, col
              ))
            found = 1'b0;
        end
      end
      if (found) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic [3:0] eg_hit_q;
  logic [3:0] jet_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eg_hit_q  <= '0;
      jet_hit_q <= '0;
    end else if (full_q) begin
      for (int side = 0; side < 4; side++) begin
        eg_hit_q[side]  <= eg_halo_max(side_e'(side));
        jet_hit_q[side] <= jet_halo_max(side_e'(side));
      end
    end else begin
      eg_hit_q  <= '0;
      jet_hit_q <= '0;
    end
  end

  cp_eg_halo_max_left :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eg_hit_q[SIDE_LEFT]);
  cp_eg_halo_max_right :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eg_hit_q[SIDE_RIGHT]);
  cp_jet_halo_max_above :
  cover property (@(posedge clk_i) disable iff (!rst_ni) jet_hit_q[SIDE_ABOVE]);
  cp_jet_halo_max_below :
  cover property (@(posedge clk_i) disable iff (!rst_ni) jet_hit_q[SIDE_BELOW]);
  cp_jet_halo_max_left :
  cover property (@(posedge clk_i) disable iff (!rst_ni) jet_hit_q[SIDE_LEFT]);
  cp_jet_halo_max_right :
  cover property (@(posedge clk_i) disable iff (!rst_ni) jet_hit_q[SIDE_RIGHT]);

endmodule
