// ============================================================================
// tb_jet.sv : jet finder and pile-up estimator unit testbench
// ============================================================================

module tb_jet #(
    parameter int CROSSINGS = 40
);

  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import jet_model_pkg::*;
  import tb_bus_pkg::*;

  // ==========================================================================
  // Test constants
  // ==========================================================================
  // verilog_format: off
  localparam int CLOCK_PERIOD     = 2;
  localparam int WATCHDOG_CYCLES  = 400000;
  localparam int REG_TIMEOUT      = 16;
  localparam int RANGE_BYTES      = 'h40;
  localparam int HALF             = JET_HALF;
  localparam int LAYER_MAX        = 1022;
  localparam int THRESHOLD_MAX_PU = (1 << TOTAL_W) - 1;
  localparam int LIMIT_RING       = 1800;
  // verilog_format: on

  // Jet batches are due by T0+20 and group 0 arrives at T0+5.
  localparam int LAST_BATCH_BUDGET = 15;

  typedef struct {
    jet_batch_cands_t cands;
    int               crossing;
    int               batch;
  } expected_batch_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  logic                           rows_valid;
  logic             [GROUP_W-1:0] rows_group;
  logic                           rows_first;
  logic                           rows_flush;
  row_group_t                     rows;
  logic                           cfg_commit;
  reg_rsp_t                       jet_rsp;
  reg_rsp_t                       pileup_rsp;
  logic                           pu_valid;
  pu_group_t                      pu_terms;
  logic                           jet_valid;
  logic                           jet_first;
  jet_batch_cands_t               jet_cands;

  tb_reg_bus_if bus_if (.clk(clk));
  reg_bus_master reg_bus = new(bus_if, REG_TIMEOUT);

  assign bus_if.rsp = jet_rsp | pileup_rsp;

  dbk_pileup u_pileup (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rows_valid_i(rows_valid),
      .rows_group_i(rows_group),
      .rows_first_i(rows_first),
      .rows_flush_i(rows_flush),
      .rows_i      (rows),
      .cfg_commit_i(cfg_commit),
      .reg_req_i   (bus_if.req),
      .reg_rsp_o   (pileup_rsp),
      .pu_valid_o  (pu_valid),
      .pu_o        (pu_terms)
  );

  dbk_jet u_jet (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rows_valid_i(rows_valid),
      .rows_group_i(rows_group),
      .rows_first_i(rows_first),
      .rows_flush_i(rows_flush),
      .rows_i      (rows),
      .pu_valid_i  (pu_valid),
      .pu_i        (pu_terms),
      .cfg_commit_i(cfg_commit),
      .reg_req_i   (bus_if.req),
      .reg_rsp_o   (jet_rsp),
      .jet_valid_o (jet_valid),
      .jet_first_o (jet_first),
      .jet_cand_o  (jet_cands)
  );

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================
  int              errors;
  int              batches_checked;
  int              pu_checked;
  int              crossings_sent;
  int              batches_dropped;
  longint          cycle;
  expected_batch_t expected_q           [          $];
  pu_group_t       expected_pu_q        [          $];
  longint          start_q              [          $];
  longint          crossing_start;
  int              batch_latency        [CORE_GROUPS];

  // Jets checked in the first and last core row and column
  int              edge_jets            [          4];

  // Register state as software sees it
  int              jet_threshold_shadow;
  int              jet_threshold_active;
  int              pu_threshold_shadow;
  int              pu_threshold_active;

  jet_model        model;

  // ==========================================================================
  // Monitors
  // ==========================================================================
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: watchdog expired after %0d cycles", cycle);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  int reset_edges = 0;

  // Outputs are checked from the second clock edge of a reset, because a
  // reset that is low from time zero has no falling edge and takes effect at
  // the first clock edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_edges > 0 && (jet_valid || pu_valid || bus_if.rsp.ready)) begin
        $display("ERROR: output active in reset");
        errors++;
      end
      reset_edges++;
    end else begin
      reset_edges = 0;
      if (rows_valid && rows_first) start_q.push_back(cycle);

      if (bus_if.req.valid && bus_if.rsp.ready) begin
        $display("ERROR: register response in the request cycle");
        errors++;
      end

      if (pu_valid) begin
        if (expected_pu_q.size() == 0) begin
          $display("ERROR: unexpected pile-up terms");
          errors++;
        end else begin
          pu_group_t want;
          want = expected_pu_q.pop_front();
          if (pu_terms !== want) begin
            $display("ERROR: pile-up terms %h, expected %h", pu_terms, want);
            errors++;
          end
          pu_checked++;
        end
      end

      if (jet_valid) begin
        if (expected_q.size() == 0) begin
          $display("ERROR: unexpected jet batch");
          errors++;
        end else begin
          expected_batch_t want;
          int latency;
          want = expected_q.pop_front();
          if (want.batch == 0) crossing_start = start_q.pop_front();
          latency = int'(cycle - crossing_start);
          if (batch_latency[want.batch] < 0) begin
            batch_latency[want.batch] = latency;
          end else if (batch_latency[want.batch] != latency) begin
            $display("ERROR: batch %0d latency %0d, earlier %0d", want.batch, latency,
                     batch_latency[want.batch]);
            errors++;
          end
          if (jet_first !== (want.batch == 0)) begin
            $display("ERROR: jet_first_o %b on batch %0d", jet_first, want.batch);
            errors++;
          end
          for (int t = 0; t < JET_BATCH; t++) begin
            if (want.cands[t].obj.valid) begin
              if (want.cands[t].obj.eta == 0) edge_jets[0]++;
              if (want.cands[t].obj.eta == OBJ_ETA_W'(CORE_ETA - 1)) edge_jets[1]++;
              if (want.cands[t].obj.phi == 0) edge_jets[2]++;
              if (want.cands[t].obj.phi == OBJ_PHI_W'(CORE_PHI - 1)) edge_jets[3]++;
            end
            if (jet_cands[t] !== want.cands[t]) begin
              $display("ERROR: crossing %0d batch %0d tile %0d: got %h, expected %h",
                       want.crossing, want.batch, t, jet_cands[t], want.cands[t]);
              errors++;
            end
          end
          batches_checked++;
        end
      end
    end
  end

  // ==========================================================================
  // Stream driver
  // ==========================================================================
  // Idle cycles carry random data, which the units must ignore
  task automatic idle_cycle();
    @(negedge clk);
    rows_valid = 1'b0;
    rows_first = 1'b0;
    rows_flush = 1'b0;
    rows_group = GROUP_W'($urandom);
    for (int r = 0; r < ROWS_PER_GROUP; r++) begin
      for (int p = 0; p < PHI; p++) begin
        rows[r][p] = tower_t'($urandom);
      end
    end
  endtask

  function automatic void expect_crossing(input tower_array_t towers);
    model.run(towers, jet_threshold_active, pu_threshold_active);
    for (int b = 0; b < CORE_GROUPS; b++) begin
      expected_batch_t entry;
      entry.cands    = model.cands[b];
      entry.crossing = crossings_sent;
      entry.batch    = b;
      expected_q.push_back(entry);
      expected_pu_q.push_back(model.pu_groups[b]);
    end
  endfunction

  // One crossing slot of nine cycles, plus extra idle cycles when asked
  task automatic send_crossing(input tower_array_t towers, input int extra_idle = 0);
    expect_crossing(towers);
    crossings_sent++;
    for (int g = 0; g <= NUM_GROUPS; g++) begin
      @(negedge clk);
      rows_valid = 1'b1;
      rows_group = GROUP_W'(g);
      rows_first = g == 0;
      rows_flush = g == NUM_GROUPS;
      for (int r = 0; r < ROWS_PER_GROUP; r++) begin
        rows[r] = (g < NUM_GROUPS) ? towers[ROWS_PER_GROUP*g+r] : '0;
      end
    end
    for (int k = NUM_GROUPS + 1; k < CROSSING_CYCLES + extra_idle; k++) begin
      idle_cycle();
    end
  endtask

  task automatic drain();
    for (int k = 0; k < 4 * CROSSING_CYCLES; k++) begin
      idle_cycle();
    end
  endtask

  // ==========================================================================
  // Register bus master
  // ==========================================================================
  task automatic reg_access(input logic [REG_ADDR_W-1:0] addr, input bit write,
                            input logic [REG_DATA_W-1:0] wdata, input logic [3:0] strb,
                            output logic [REG_DATA_W-1:0] rdata, output bit error,
                            output int count);
    reg_result_t result;
    reg_bus.access(write, addr, wdata, strb, result);
    rdata = result.rdata;
    error = result.error;
    count = result.responses;
  endtask

  function automatic int merge_bytes(input int old_value, input logic [31:0] wdata,
                                     input logic [3:0] strb, input int width);
    logic [31:0] merged;
    merged = old_value;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) merged[8*b+:8] = wdata[8*b+:8];
    end
    return int'(merged & ((32'd1 << width) - 1));
  endfunction

  task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit          error;
    int          count;
    reg_access(addr, 1'b1, wdata, strb, rdata, error, count);
    if (count != 1 || error) begin
      $display("ERROR: write %h: %0d responses, error %b", addr, count, error);
      errors++;
    end
    if (addr[19:2] == JET_SEED_THRESHOLD_ADDR[19:2]) begin
      jet_threshold_shadow = merge_bytes(jet_threshold_shadow, wdata, strb, SEED_SUM_W);
    end
    if (addr[19:2] == PU_THRESHOLD_ADDR[19:2]) begin
      pu_threshold_shadow = merge_bytes(pu_threshold_shadow, wdata, strb, TOTAL_W);
    end
  endtask

  task automatic reg_expect(input logic [REG_ADDR_W-1:0] addr, input bit write,
                            input int responses_wanted, input bit error_wanted,
                            input logic [31:0] rdata_wanted);
    logic [31:0] rdata;
    bit          error;
    int          count;
    reg_access(addr, write, 32'hFFFF_FFFF, 4'hF, rdata, error, count);
    if (write && addr[19:2] == JET_SEED_THRESHOLD_ADDR[19:2]) begin
      jet_threshold_shadow = merge_bytes(jet_threshold_shadow, '1, 4'hF, SEED_SUM_W);
    end
    if (write && addr[19:2] == PU_THRESHOLD_ADDR[19:2]) begin
      pu_threshold_shadow = merge_bytes(pu_threshold_shadow, '1, 4'hF, TOTAL_W);
    end
    if (count != responses_wanted) begin
      $display("ERROR: access %h: %0d responses, expected %0d", addr, count, responses_wanted);
      errors++;
    end else if (count == 1 && (error !== error_wanted || rdata !== rdata_wanted)) begin
      $display("ERROR: access %h: error %b data %h, expected error %b data %h", addr, error, rdata,
               error_wanted, rdata_wanted);
      errors++;
    end
  endtask

  task automatic commit();
    @(negedge clk);
    cfg_commit = 1'b1;
    @(negedge clk);
    cfg_commit = 1'b0;
    jet_threshold_active = jet_threshold_shadow;
    pu_threshold_active = pu_threshold_shadow;
  endtask

  task automatic set_thresholds(input int jet_threshold, input int pu_threshold);
    reg_write(JET_SEED_THRESHOLD_ADDR, 32'(jet_threshold));
    reg_write(PU_THRESHOLD_ADDR, 32'(pu_threshold));
    commit();
  endtask

  // Plateau crossings must give exactly one seed in the model as well
  task automatic send_single_seed_case(input string name, input tower_array_t towers);
    send_crossing(towers);
    if (model.seed_count() != 1) begin
      $display("ERROR: %s gives %0d seeds in the model", name, model.seed_count());
      errors++;
    end
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  task automatic plateau_cases();
    tower_array_t towers;
    int           eta;
    int           phi;
    int           tile_eta;
    int           tile_phi;
    set_thresholds(1, 8);
    for (int k = 0; k < 4; k++) begin
      eta      = HALO + $urandom_range(CORE_ETA - 4);
      phi      = HALO + $urandom_range(CORE_PHI - 4);
      tile_eta = HALO + JET_TILE * $urandom_range(CORE_ETA / JET_TILE - 1);
      tile_phi = HALO + JET_TILE * $urandom_range(CORE_PHI / JET_TILE - 1);
      towers   = tower_source::plateau(eta, phi, 2, 2, 100);
      send_single_seed_case("2x2 plateau", towers);
      towers = tower_source::plateau(eta, phi, 3, 3, 100);
      send_single_seed_case("3x3 plateau", towers);
      towers = tower_source::plateau(tile_eta, tile_phi, 4, 4, 60);
      send_single_seed_case("4x4 tile plateau", towers);
      towers = tower_source::plateau(eta + 1, tile_phi + 2, 1, 4, 50);
      send_single_seed_case("line across tiles", towers);
      towers = tower_source::plateau(tile_eta + 2, phi + 1, 4, 1, 50);
      send_single_seed_case("column across tiles", towers);
    end
  endtask

  // A larger tower two rows or columns into the halo puts the window maximum
  // outside the core. It is not reported and it suppresses the core plateau
  // of a smaller tower, which is a seed when it stands alone.
  task automatic halo_cases();
    tower_array_t towers;
    set_thresholds(1, 8);
    for (int side = 0; side < 4; side++) begin
      int halo_eta;
      int halo_phi;
      int core_eta;
      int core_phi;
      core_eta = HALO + 1 + $urandom_range(CORE_ETA - 3);
      core_phi = HALO + 1 + $urandom_range(CORE_PHI - 3);
      halo_eta = core_eta;
      halo_phi = core_phi;
      case (side)
        0: begin
          core_eta = HALO + 1;
          halo_eta = HALO - 2;
        end
        1: begin
          core_eta = HALO + CORE_ETA - 2;
          halo_eta = HALO + CORE_ETA + 1;
        end
        2: begin
          core_phi = HALO + 1;
          halo_phi = HALO - 2;
        end
        default: begin
          core_phi = HALO + CORE_PHI - 2;
          halo_phi = HALO + CORE_PHI + 1;
        end
      endcase
      towers = tower_source::uniform(0, 0);
      towers[halo_eta][halo_phi] = tower_source::make_tower(300, 100);
      towers[core_eta][core_phi] = tower_source::make_tower(200, 0);
      send_crossing(towers);
      if (model.seed_count() != 0) begin
        $display("ERROR: halo case %0d gives %0d seeds in the model", side, model.seed_count());
        errors++;
      end
      towers = tower_source::uniform(0, 0);
      towers[core_eta][core_phi] = tower_source::make_tower(200, 0);
      send_single_seed_case("core tower without halo neighbour", towers);
    end
  endtask

  // Seed threshold met exactly and missed by one, and pile-up towers at and
  // just below their threshold
  task automatic threshold_cases();
    tower_array_t towers;
    int           eta;
    int           phi;
    eta = HALO + 1 + $urandom_range(CORE_ETA - 2);
    phi = HALO + 1 + $urandom_range(CORE_PHI - 2);
    towers = tower_source::uniform(0, 0);
    towers[eta][phi] = tower_source::make_tower(60, 40);
    set_thresholds(100, 8);
    send_single_seed_case("seed sum equal to the threshold", towers);
    drain();
    set_thresholds(101, 8);
    send_crossing(towers);
    if (model.seed_count() != 0) begin
      $display("ERROR: seed below the threshold in the model");
      errors++;
    end
    drain();

    set_thresholds(16, 50);
    towers = tower_source::uniform(25, 25);
    for (int e = 0; e < ETA; e++) begin
      towers[e][$urandom_range(PHI-1)] = tower_source::make_tower(25, 24);
    end
    send_crossing(towers);
  endtask

  task automatic saturation_cases();
    tower_array_t towers;
    set_thresholds(16, 8);
    for (int k = 0; k < 3; k++) begin
      towers = tower_source::random(20, 300, 3, 0);
      towers[HALO+$urandom_range(CORE_ETA-1)][HALO+$urandom_range(CORE_PHI-1)] =
          tower_source::make_tower(ET_SAT, 0);
      for (int n = 0; n < 6; n++) begin
        if ($urandom_range(1)) begin
          towers[$urandom_range(ETA-1)][$urandom_range(PHI-1)].em = ET_SAT;
        end else begin
          towers[$urandom_range(ETA-1)][$urandom_range(PHI-1)].had = ET_SAT;
        end
      end
      send_crossing(towers);
    end

    // Lone saturated layers in the core, EM then hadronic
    towers = tower_source::uniform(0, 0);
    towers[HALO+1+$urandom_range(CORE_ETA-2)][HALO+1+$urandom_range(CORE_PHI-2)] =
        tower_source::make_tower(ET_SAT, 5);
    send_single_seed_case("saturated EM layer", towers);
    towers = tower_source::uniform(0, 0);
    towers[HALO+1+$urandom_range(CORE_ETA-2)][HALO+1+$urandom_range(CORE_PHI-2)] =
        tower_source::make_tower(0, ET_SAT);
    send_single_seed_case("saturated hadronic layer", towers);

    // Unsaturated towers whose window sum passes the field maximum
    towers = tower_source::plateau(0, 0, ETA, PHI, 1000);
    for (int e = 0; e < ETA; e++) begin
      for (int p = 0; p < PHI; p++) begin
        towers[e][p].had = ET_W'(1000);
      end
    end
    towers[HALO+1][HALO+1] = tower_source::make_tower(LAYER_MAX, LAYER_MAX);
    send_crossing(towers);
  endtask

  task automatic pileup_cases();
    tower_array_t towers;
    set_thresholds(16, 8);

    // Row with exactly one tower below threshold, and rows with none
    towers = tower_source::random(100, 300, 0, 0);
    for (int e = 0; e < ETA; e++) begin
      for (int p = 0; p < PHI; p++) begin
        if (towers[e][p].em + towers[e][p].had < 8) towers[e][p].em = 8;
      end
    end
    towers[HALO+2][$urandom_range(PHI-1)] = tower_source::make_tower(3, 2);
    towers[HALO+5][$urandom_range(PHI-1)] = tower_source::make_tower(0, 7);
    send_crossing(towers);

    // Largest row sum, every tower at the largest total below the threshold
    set_thresholds(16, THRESHOLD_MAX_PU);
    towers = tower_source::plateau(0, 0, ETA, PHI, ET_SAT);
    for (int e = 0; e < ETA; e++) begin
      for (int p = 0; p < PHI; p++) begin
        towers[e][p].had = ET_SAT;
      end
    end
    send_crossing(towers);

    // A small jet in a valley of dense rows falls below its subtraction term
    towers = tower_source::uniform(0, 0);
    for (int e = 0; e < ETA; e++) begin
      for (int p = 0; p < PHI; p++) begin
        if (p < PHI / 2 - 2 * HALF - 1 || p > PHI / 2 + 2 * HALF + 1) begin
          towers[e][p] = tower_source::make_tower(400, 400);
        end
      end
    end
    towers[HALO+1][PHI/2] = tower_source::make_tower(100, 0);
    send_crossing(towers);

    // Dense random rows with every tower below the threshold
    for (int k = 0; k < 4; k++) begin
      send_crossing(tower_source::random(60, 500, 40, 5));
    end
  endtask

  // Jet energy one below, at and one above the field maximum, with no
  // pile-up and no saturated layer, so that only the clamp can set sat. The
  // seed tower and its eight neighbours are the largest, which makes the seed
  // unique and its window exactly the filled block.
  task automatic energy_limit_cases();
    tower_array_t towers;
    int           eta;
    int           phi;
    eta = HALO + CORE_ETA / 2;
    phi = HALO + CORE_PHI / 2;
    set_thresholds(16, 0);
    for (int extra = -1; extra <= 1; extra++) begin
      int        target;
      int        rest;
      int        outer;
      int        base;
      int        spare;
      jet_cand_t cand;
      target = int'(OBJ_ET_MAX) + extra;
      outer  = JET_WINDOW * JET_WINDOW - 9;
      rest   = target - 2 * LAYER_MAX - 8 * LIMIT_RING;
      base   = rest / outer;
      spare  = rest % outer;
      towers = tower_source::uniform(0, 0);
      for (int de = -HALF; de <= HALF; de++) begin
        for (int dp = -HALF; dp <= HALF; dp++) begin
          int total;
          if (de == 0 && dp == 0) begin
            total = 2 * LAYER_MAX;
          end else if (de >= -1 && de <= 1 && dp >= -1 && dp <= 1) begin
            total = LIMIT_RING;
          end else begin
            total = base + ((spare > 0) ? 1 : 0);
            if (spare > 0) spare--;
          end
          towers[eta+de][phi+dp] = tower_source::make_tower(total / 2, total - total / 2);
        end
      end
      send_single_seed_case("jet energy at the field maximum", towers);
      cand = model.cands[(eta-HALO)/JET_TILE][(phi-HALO)/JET_TILE];
      if (!cand.obj.valid || int'(cand.et_sub) != target || cand.obj.sat != (extra > 0)
          || int'(cand.obj.et) != ((extra > 0) ? int'(OBJ_ET_MAX) : target)) begin
        $display("ERROR: energy limit case built wrong, model gives %h for %0d", cand, target);
        errors++;
      end
    end
  endtask

  task automatic register_cases();
    logic [REG_ADDR_W-1:0] jet_hole;
    logic [REG_ADDR_W-1:0] pu_hole;
    jet_hole = JET_SEED_THRESHOLD_ADDR + REG_ADDR_W'(4 * $urandom_range(1, RANGE_BYTES / 4 - 1));
    pu_hole  = PU_THRESHOLD_ADDR + REG_ADDR_W'(4 * $urandom_range(1, RANGE_BYTES / 4 - 1));

    // Reset values and read-back
    reg_expect(JET_SEED_THRESHOLD_ADDR, 1'b0, 1, 1'b0, 32'(jet_threshold_shadow));
    reg_expect(PU_THRESHOLD_ADDR, 1'b0, 1, 1'b0, 32'(pu_threshold_shadow));

    // Holes inside the ranges answer with an error
    reg_expect(jet_hole, 1'b0, 1, 1'b1, '0);
    reg_expect(jet_hole, 1'b1, 1, 1'b1, '0);
    reg_expect(pu_hole, 1'b0, 1, 1'b1, '0);
    reg_expect(JET_SEED_THRESHOLD_ADDR + 20'h3C, 1'b1, 1, 1'b1, '0);

    // Other ranges get no answer from these units
    reg_expect(EG_SEED_THRESHOLD_ADDR, 1'b0, 0, 1'b0, '0);
    reg_expect(HT_THRESHOLD_ADDR, 1'b1, 0, 1'b0, '0);

    // Byte strobes and ignored address bits
    reg_write(JET_SEED_THRESHOLD_ADDR, 32'h1234_5678, 4'b0001);
    reg_expect(JET_SEED_THRESHOLD_ADDR | 20'h3, 1'b0, 1, 1'b0, 32'(jet_threshold_shadow));
    reg_write(JET_SEED_THRESHOLD_ADDR, 32'hFFFF_9A00, 4'b0010);
    reg_expect(JET_SEED_THRESHOLD_ADDR, 1'b0, 1, 1'b0, 32'(jet_threshold_shadow));
    reg_write(PU_THRESHOLD_ADDR, 32'hFFFF_FFFF, 4'b1110);
    reg_expect(PU_THRESHOLD_ADDR, 1'b0, 1, 1'b0, 32'(pu_threshold_shadow));
    reg_expect(PU_THRESHOLD_ADDR, 1'b1, 1, 1'b0, '0);
    reg_expect(PU_THRESHOLD_ADDR, 1'b0, 1, 1'b0, 32'(pu_threshold_shadow));
  endtask

  // Shadow writes stay out of the data path until the commit
  task automatic shadow_cases();
    set_thresholds(16, 8);
    reg_write(JET_SEED_THRESHOLD_ADDR, 32'd2000);
    reg_write(PU_THRESHOLD_ADDR, 32'd40);
    send_crossing(tower_source::random(30, 200, 10, 2));
    drain();
    commit();
    send_crossing(tower_source::random(30, 200, 10, 2));
    drain();
  endtask

  // Core reset while a crossing is in the stream, then an access in the first
  // cycle after the reset ends
  task automatic reset_case();
    tower_array_t        towers;
    logic         [31:0] rdata;
    bit                  error;
    int                  count;
    send_crossing(tower_source::random(30, 200, 5, 0));
    towers = tower_source::random(30, 200, 5, 0);
    for (int g = 0; g < 3; g++) begin
      @(negedge clk);
      rows_valid = 1'b1;
      rows_group = GROUP_W'(g);
      rows_first = g == 0;
      rows_flush = 1'b0;
      for (int r = 0; r < ROWS_PER_GROUP; r++) rows[r] = towers[ROWS_PER_GROUP*g+r];
    end
    @(negedge clk);
    rst_n      = 1'b0;
    rows_valid = 1'b0;
    rows_first = 1'b0;
    batches_dropped += expected_q.size();
    expected_q.delete();
    expected_pu_q.delete();
    start_q.delete();
    jet_threshold_shadow = JET_SEED_THRESHOLD_RESET;
    jet_threshold_active = JET_SEED_THRESHOLD_RESET;
    pu_threshold_shadow  = PU_THRESHOLD_RESET;
    pu_threshold_active  = PU_THRESHOLD_RESET;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    bus_if.req.valid = 1'b1;
    bus_if.req.write = 1'b0;
    bus_if.req.addr = JET_SEED_THRESHOLD_ADDR;
    @(negedge clk);
    bus_if.req.valid = 1'b0;
    if (!(bus_if.rsp.ready && !bus_if.rsp.error && bus_if.rsp.rdata == 32'(JET_SEED_THRESHOLD_RESET))) begin
      $display("ERROR: first access after reset: ready %b error %b data %h", bus_if.rsp.ready,
               bus_if.rsp.error, bus_if.rsp.rdata);
      errors++;
    end
    reg_access(PU_THRESHOLD_ADDR, 1'b0, '0, '0, rdata, error, count);
    if (count != 1 || rdata != 32'(PU_THRESHOLD_RESET)) begin
      $display("ERROR: PU_THRESHOLD after reset %h", rdata);
      errors++;
    end
    for (int k = 0; k < 3; k++) send_crossing(tower_source::random(30, 200, 5, 0));
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================
  initial begin
    int crossings;
    errors          = 0;
    batches_checked = 0;
    pu_checked      = 0;
    crossings_sent  = 0;
    batches_dropped = 0;
    cycle           = 0;
    for (int b = 0; b < CORE_GROUPS; b++) batch_latency[b] = -1;
    edge_jets = '{default: 0};
    jet_threshold_shadow = JET_SEED_THRESHOLD_RESET;
    jet_threshold_active = JET_SEED_THRESHOLD_RESET;
    pu_threshold_shadow = PU_THRESHOLD_RESET;
    pu_threshold_active = PU_THRESHOLD_RESET;
    model = new();
    if (!$value$plusargs("crossings=%d", crossings)) crossings = CROSSINGS;

    rst_n      = 1'b0;
    cfg_commit = 1'b0;
    bus_if.req = '0;
    rows_valid = 1'b0;
    rows_first = 1'b0;
    rows_flush = 1'b0;
    rows_group = '0;
    rows       = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    register_cases();
    set_thresholds(16, 8);

    // Empty crossing and random crossings back to back
    send_crossing(tower_source::uniform(0, 0));
    for (int k = 0; k < crossings; k++) begin
      case (k % 5)
        0: send_crossing(tower_source::random(2, 400, 2, 1));
        1: send_crossing(tower_source::random(10, 300, 4, 2));
        2: send_crossing(tower_source::random(40, 200, 6, 2));
        3: send_crossing(tower_source::random(100, 100, 0, 0), (k % 3 == 0) ? 5 : 0);
        default: send_crossing(tower_source::coarse(30));
      endcase
    end

    set_thresholds(0, 20);
    for (int k = 0; k < crossings / 2; k++) send_crossing(tower_source::coarse(50));
    set_thresholds(400, 30);
    for (int k = 0; k < crossings / 2; k++) send_crossing(tower_source::random(30, 400, 10, 3));
    drain();

    plateau_cases();
    drain();
    halo_cases();
    drain();
    threshold_cases();
    drain();
    saturation_cases();
    drain();
    pileup_cases();
    drain();
    energy_limit_cases();
    drain();
    shadow_cases();
    reset_case();
    drain();

    // Summary
    $display("crossings %0d, batches %0d, pile-up groups %0d", crossings_sent, batches_checked,
             pu_checked);
    $display("model: seeds %0d, saturated %0d, clamped %0d, zero after subtraction %0d",
             model.seeds, model.sat_jets, model.clamped_jets, model.zero_jets);
    $display("model rows: one below threshold %0d, none below %0d, largest sum %0d",
             model.rows_one_below, model.rows_none_below, model.rows_full_sum);
    $display("edge jets: first row %0d, last row %0d, first column %0d, last column %0d",
             edge_jets[0], edge_jets[1], edge_jets[2], edge_jets[3]);
    for (int b = 0; b < CORE_GROUPS; b++) begin
      $display("batch %0d latency from rows_first_i: %0d cycles", b, batch_latency[b]);
    end
    if (batch_latency[CORE_GROUPS-1] > LAST_BATCH_BUDGET) begin
      $display("ERROR: last batch at %0d cycles, budget %0d", batch_latency[CORE_GROUPS-1],
               LAST_BATCH_BUDGET);
      errors++;
    end
    if (expected_q.size() != 0 || expected_pu_q.size() != 0) begin
      $display("ERROR: %0d batches and %0d pile-up groups never arrived", expected_q.size(),
               expected_pu_q.size());
      errors++;
    end
    errors += model.errors;
    if (model.seeds == 0 || model.sat_jets == 0 || model.clamped_jets == 0
        || model.zero_jets == 0 || model.rows_one_below == 0 || model.rows_none_below == 0
        || model.rows_full_sum == 0 || edge_jets[0] == 0 || edge_jets[1] == 0
        || edge_jets[2] == 0 || edge_jets[3] == 0) begin
      $display("ERROR: a required case was never exercised");
      errors++;
    end
    if (batches_checked + batches_dropped != CORE_GROUPS * crossings_sent) begin
      $display("ERROR: %0d batches checked and %0d dropped by reset for %0d crossings",
               batches_checked, batches_dropped, crossings_sent);
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
