// ============================================================================
// tb_egamma.sv : electron/photon and tau finder unit test
// ============================================================================

module tb_egamma
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import tb_bus_pkg::*;
#(
    parameter dbk_egamma_pkg::eg_layer_e LAYER = dbk_egamma_pkg::EG_LAYER_EM
);

  // Stated latency from the rows_first_i cycle to the batch of core group 0
  localparam int LATENCY = 8;
  localparam int WATCHDOG = 200000;
  localparam int ET_LIMIT = 1023;
  localparam int GAP_CYCLES = 2;

  // Finder layer
  localparam bit TAU = (LAYER == dbk_egamma_pkg::EG_LAYER_TOTAL);
  localparam int VALUE_LIMIT = TAU ? 2 * ET_LIMIT : ET_LIMIT;
  localparam int THRESHOLD_MAX = TAU ? 2047 : 1023;
  localparam logic [REG_ADDR_W-1:0] SEED_THRESHOLD_ADDR =
      TAU ? TAU_SEED_THRESHOLD_ADDR : EG_SEED_THRESHOLD_ADDR;
  localparam logic [REG_ADDR_W-1:0] ISO_FRACTION_ADDR =
      TAU ? TAU_ISO_FRACTION_ADDR : EG_ISO_FRACTION_ADDR;
  localparam int SEED_THRESHOLD_RESET = TAU ? TAU_SEED_THRESHOLD_RESET : EG_SEED_THRESHOLD_RESET;
  localparam int ISO_FRACTION_RESET = TAU ? TAU_ISO_FRACTION_RESET : EG_ISO_FRACTION_RESET;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk;
  logic rst_n;
  int   cycle;

  // The first edge comes after reset has been asserted
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic                     rows_valid;
  logic       [GROUP_W-1:0] rows_group;
  logic                     rows_first;
  logic                     rows_flush;
  row_group_t               rows;
  logic                     cfg_commit;
  logic                     eg_valid;
  logic                     eg_first;
  eg_batch_t                eg_batch;

  // Eight cycles for the response and one to see that it has ended
  localparam int REG_WINDOW = 9;

  tb_reg_bus_if bus_if (.clk(clk));
  reg_bus_master reg_bus = new(bus_if, REG_WINDOW);

  dbk_egamma #(
      .LAYER(LAYER)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rows_valid_i(rows_valid),
      .rows_group_i(rows_group),
      .rows_first_i(rows_first),
      .rows_flush_i(rows_flush),
      .rows_i      (rows),
      .cfg_commit_i(cfg_commit),
      .reg_req_i   (bus_if.req),
      .reg_rsp_o   (bus_if.rsp),
      .eg_valid_o  (eg_valid),
      .eg_first_o  (eg_first),
      .eg_batch_o  (eg_batch)
  );

  // ==========================================================================
  // Tower arrays and configuration model
  // ==========================================================================
  int em[ETA][PHI];
  int had[ETA][PHI];

  int active_threshold;
  int active_had_fraction;
  int active_iso_fraction;
  int shadow_threshold;
  int shadow_had_fraction;
  int shadow_iso_fraction;

  int errors;
  int batches_checked;
  int objects_checked;
  int crossings_sent;

  // Objects checked in the first and last core row and column
  int edge_objects[4];

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void clear_array();
    for (int r = 0; r < ETA; r++) begin
      for (int c = 0; c < PHI; c++) begin
        em[r][c]  = 0;
        had[r][c] = 0;
      end
    end
  endfunction

  // A tau value is split at random between the two layers
  function automatic void set_value(input int r, input int c, input int value);
    if (TAU) begin
      em[r][c] = $urandom_range((value > ET_LIMIT) ? value - ET_LIMIT : 0,
                                (value < ET_LIMIT) ? value : ET_LIMIT);
      had[r][c] = value - em[r][c];
    end else begin
      em[r][c] = value;
    end
  endfunction

  // ==========================================================================
  // Reference finder, written from the specification
  // ==========================================================================
  function automatic int em_at(input int r, input int c);
    if (r < 0 || r >= ETA || c < 0 || c >= PHI) return 0;
    return em[r][c];
  endfunction

  function automatic int had_at(input int r, input int c);
    if (r < 0 || r >= ETA || c < 0 || c >= PHI) return 0;
    return had[r][c];
  endfunction

  // Seed layer: the EM value, or the tower total for taus
  function automatic int value_at(input int r, input int c);
    return TAU ? em_at(r, c) + had_at(r, c) : em_at(r, c);
  endfunction

  function automatic bit saturated_at(input int r, input int c);
    return (em_at(r, c) == ET_LIMIT) || (TAU && had_at(r, c) == ET_LIMIT);
  endfunction

  // Outside positions keep the raster index they would have
  function automatic bit beats(input int r1, input int c1, input int r2, input int c2);
    int v1;
    int v2;
    v1 = value_at(r1, c1);
    v2 = value_at(r2, c2);
    if (v1 != v2) return v1 > v2;
    return (r1 * PHI + c1) < (r2 * PHI + c2);
  endfunction

  typedef obj_t expected_t[CORE_GROUPS][EG_BATCH];

  int reference_objects;

  function automatic void reference(output expected_t expected, output int seeds_found);
    int seeds_in_tile[NUM_EG_TILES];
    seeds_found = 0;
    for (int t = 0; t < NUM_EG_TILES; t++) seeds_in_tile[t] = 0;
    for (int b = 0; b < CORE_GROUPS; b++) begin
      for (int i = 0; i < EG_BATCH; i++) expected[b][i] = '0;
    end

    for (int r = HALO; r < HALO + CORE_ETA; r++) begin
      for (int c = HALO; c < HALO + CORE_PHI; c++) begin
        bit   seed;
        int   cluster;
        int   had_sum;
        int   sum5;
        int   sum3;
        int   ring;
        bit   sat;
        int   tile;
        obj_t obj;

        seed = (value_at(r, c) >= active_threshold) && (value_at(r, c) > 0);
        for (int dr = -1; dr <= 1; dr++) begin
          for (int dc = -1; dc <= 1; dc++) begin
            if ((dr != 0 || dc != 0) && !beats(r, c, r + dr, c + dc)) seed = 0;
          end
        end
        if (!seed) continue;

        seeds_found++;
        tile = ((r - HALO) / EG_TILE) * EG_TILES_PER_ROW + (c - HALO) / EG_TILE;
        seeds_in_tile[tile]++;
        if (seeds_in_tile[tile] > 1) fail($sformatf("reference: two seeds in tile %0d", tile));

        cluster = 0;
        for (int r0 = r - 1; r0 <= r; r0++) begin
          for (int c0 = c - 1; c0 <= c; c0++) begin
            int quad;
            quad = value_at(r0, c0) + value_at(r0, c0 + 1) + value_at(r0 + 1, c0) +
                value_at(r0 + 1, c0 + 1);
            if (quad > cluster) cluster = quad;
          end
        end

        had_sum = 0;
        sum3    = 0;
        sum5    = 0;
        sat     = 0;
        for (int dr = -2; dr <= 2; dr++) begin
          for (int dc = -2; dc <= 2; dc++) begin
            int total;
            total = em_at(r + dr, c + dc) + had_at(r + dr, c + dc);
            sum5 += total;
            if (dr >= -1 && dr <= 1 && dc >= -1 && dc <= 1) begin
              sum3 += total;
              had_sum += had_at(r + dr, c + dc);
              if (saturated_at(r + dr, c + dc)) sat = 1;
            end
          end
        end
        ring = sum5 - sum3;

        // Taus have no hadronic veto
        if (!TAU && 128 * had_sum > active_had_fraction * cluster) continue;

        obj                                    = '0;
        obj.valid                              = 1'b1;
        obj.iso                                = (128 * ring <= active_iso_fraction * cluster);
        obj.sat                                = sat;
        obj.eta                                = OBJ_ETA_W'(r - HALO);
        obj.phi                                = OBJ_PHI_W'(c - HALO);
        obj.et                                 = sat ? 16'hFFFF : OBJ_ET_W'(cluster);
        expected[tile/EG_BATCH][tile%EG_BATCH] = obj;
      end
    end
  endfunction

  // ==========================================================================
  // Expectations and monitor
  // ==========================================================================
  typedef struct {
    int   cycle;
    bit   first;
    obj_t batch[EG_BATCH];
  } pending_t;

  pending_t pending         [$];
  bit       checking = 1'b0;

  always @(posedge clk) begin
    if (!checking) begin
      pending.delete();
    end else if (!rst_n) begin
      pending.delete();
      if (eg_valid === 1'b1) fail("eg_valid_o during reset");
    end else if (eg_valid !== 1'b0) begin
      if (pending.size() == 0) begin
        fail("unexpected eg_valid_o");
      end else begin
        pending_t entry;
        entry = pending.pop_front();
        if (entry.cycle != cycle) begin
          fail($sformatf("batch at cycle %0d expected at %0d", cycle, entry.cycle));
        end
        if (eg_first !== entry.first)
          fail($sformatf("eg_first_o %b expected %b", eg_first, entry.first));
        for (int i = 0; i < EG_BATCH; i++) begin
          if (eg_batch[i] !== entry.batch[i]) begin
            fail($sformatf("element %0d got %h expected %h", i, eg_batch[i], entry.batch[i]));
          end
          if (entry.batch[i].valid) begin
            objects_checked++;
            if (entry.batch[i].eta == 0) edge_objects[0]++;
            if (entry.batch[i].eta == OBJ_ETA_W'(CORE_ETA - 1)) edge_objects[1]++;
            if (entry.batch[i].phi == 0) edge_objects[2]++;
            if (entry.batch[i].phi == OBJ_PHI_W'(CORE_PHI - 1)) edge_objects[3]++;
          end
        end
        batches_checked++;
      end
    end else if (pending.size() > 0 && pending[0].cycle < cycle) begin
      fail($sformatf("batch due at cycle %0d missing", pending[0].cycle));
      void'(pending.pop_front());
    end
  end

  // ==========================================================================
  // Row-group stream
  // ==========================================================================
  task automatic idle_stream();
    rows_valid = 1'b0;
    rows_first = 1'b0;
    rows_flush = 1'b0;
    rows_group = '0;
    rows       = '0;
  endtask

  // Sends the current arrays as one crossing slot and queues its batches.
  task automatic send_crossing();
    expected_t expected;
    int seeds;
    int first_cycle;

    reference(expected, seeds);
    reference_objects += seeds;

    for (int t = 0; t < CROSSING_CYCLES; t++) begin
      row_group_t group_rows;
      group_rows = '0;
      if (t < NUM_GROUPS) begin
        for (int k = 0; k < ROWS_PER_GROUP; k++) begin
          for (int c = 0; c < PHI; c++) begin
            int r;
            r = ROWS_PER_GROUP * t + k;
            group_rows[k][c].em    = ET_W'(em[r][c]);
            group_rows[k][c].had   = ET_W'(had[r][c]);
            group_rows[k][c].valid = (em[r][c] != 0 || had[r][c] != 0) ? 1'b1 : 1'($urandom);
          end
        end
      end
      if (t == 0) begin
        first_cycle = cycle;
        for (int b = 0; b < CORE_GROUPS; b++) begin
          pending_t entry;
          entry.cycle = first_cycle + LATENCY + b;
          entry.first = (b == 0);
          for (int i = 0; i < EG_BATCH; i++) entry.batch[i] = expected[b][i];
          pending.push_back(entry);
        end
      end
      rows_valid = (t <= NUM_GROUPS);
      rows_first = (t == 0);
      rows_flush = (t == NUM_GROUPS);
      rows_group = GROUP_W'((t <= NUM_GROUPS) ? t : 0);
      rows       = group_rows;
      @(negedge clk);
    end

    crossings_sent++;
    idle_stream();
  endtask

  task automatic drain();
    int limit;
    limit = 0;
    while (pending.size() > 0 && limit < 100) begin
      @(negedge clk);
      limit++;
    end
    repeat (GAP_CYCLES) @(negedge clk);
  endtask

  // ==========================================================================
  // Register bus
  // ==========================================================================
  task automatic reg_access(input bit write, input logic [REG_ADDR_W-1:0] addr,
                            input logic [REG_DATA_W-1:0] wdata, input logic [3:0] strb,
                            output logic [REG_DATA_W-1:0] rdata, output bit error);
    reg_result_t result;
    reg_bus.access(write, addr, wdata, strb, result);
    if (!result.answered) fail($sformatf("no response to %h", addr));
    else if (result.responses != 1 || result.stray) begin
      fail($sformatf("response to %h not a single pulse", addr));
    end
    rdata = result.rdata;
    error = result.error;
  endtask

  task automatic reg_write(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] data,
                           input logic [3:0] strb, input bit expect_error);
    logic [REG_DATA_W-1:0] rdata;
    bit error;
    reg_access(1'b1, addr, data, strb, rdata, error);
    if (error != expect_error)
      fail($sformatf("write %h error %b expected %b", addr, error, expect_error));
  endtask

  task automatic reg_check(input logic [REG_ADDR_W-1:0] addr, input logic [REG_DATA_W-1:0] value,
                           input bit expect_error);
    logic [REG_DATA_W-1:0] rdata;
    bit error;
    reg_access(1'b0, addr, '0, '0, rdata, error);
    if (error != expect_error)
      fail($sformatf("read %h error %b expected %b", addr, error, expect_error));
    if (!error && rdata !== value)
      fail($sformatf("read %h got %h expected %h", addr, rdata, value));
  endtask

  // The tau block has no hadronic fraction, so its value is kept only in the model
  task automatic configure(input int threshold, input int had_fraction, input int iso_fraction);
    reg_write(SEED_THRESHOLD_ADDR, threshold, 4'hF, 1'b0);
    if (!TAU) reg_write(EG_HAD_FRACTION_ADDR, had_fraction, 4'hF, 1'b0);
    reg_write(ISO_FRACTION_ADDR, iso_fraction, 4'hF, 1'b0);
    shadow_threshold    = threshold;
    shadow_had_fraction = had_fraction;
    shadow_iso_fraction = iso_fraction;
  endtask

  task automatic commit();
    cfg_commit = 1'b1;
    @(negedge clk);
    cfg_commit = 1'b0;
    active_threshold    = shadow_threshold;
    active_had_fraction = shadow_had_fraction;
    active_iso_fraction = shadow_iso_fraction;
  endtask

  // The copy must take the shadow as it was before the write of the same cycle
  task automatic write_during_commit(input logic [REG_ADDR_W-1:0] addr, input int value);
    int waited;
    bus_if.req.valid = 1'b1;
    bus_if.req.write = 1'b1;
    bus_if.req.addr  = addr;
    bus_if.req.wdata = value;
    bus_if.req.strb  = 4'hF;
    cfg_commit    = 1'b1;
    @(negedge clk);
    bus_if.req.valid = 1'b0;
    cfg_commit    = 1'b0;
    active_threshold    = shadow_threshold;
    active_had_fraction = shadow_had_fraction;
    active_iso_fraction = shadow_iso_fraction;
    waited = 0;
    while (bus_if.rsp.ready !== 1'b1 && waited < 8) begin
      @(negedge clk);
      waited++;
    end
    if (bus_if.rsp.ready !== 1'b1 || bus_if.rsp.error !== 1'b0) fail("write during commit");
    @(negedge clk);
    if (addr == SEED_THRESHOLD_ADDR) shadow_threshold = value;
    else if (addr == EG_HAD_FRACTION_ADDR) shadow_had_fraction = value;
    else shadow_iso_fraction = value;
  endtask

  function automatic void reset_config();
    active_threshold    = SEED_THRESHOLD_RESET;
    active_had_fraction = EG_HAD_FRACTION_RESET;
    active_iso_fraction = ISO_FRACTION_RESET;
    shadow_threshold    = SEED_THRESHOLD_RESET;
    shadow_had_fraction = EG_HAD_FRACTION_RESET;
    shadow_iso_fraction = ISO_FRACTION_RESET;
  endfunction

  // ==========================================================================
  // Array generators
  // ==========================================================================
  function automatic void random_array(input int occupancy, input int em_max, input int had_max);
    clear_array();
    for (int r = 0; r < ETA; r++) begin
      for (int c = 0; c < PHI; c++) begin
        if ($urandom_range(99) < occupancy) begin
          em[r][c]  = $urandom_range(1, em_max);
          had[r][c] = $urandom_range(0, had_max);
        end
      end
    end
  endfunction

  function automatic int core_row();
    return $urandom_range(HALO + 1, HALO + CORE_ETA - 2);
  endfunction

  function automatic int core_column();
    return $urandom_range(HALO + 1, HALO + CORE_PHI - 2);
  endfunction

  // Rectangle of equal EM towers inside the core
  function automatic void plateau(input int height, input int width, input int value);
    int r0;
    int c0;
    clear_array();
    r0 = $urandom_range(HALO, HALO + CORE_ETA - height);
    c0 = $urandom_range(HALO, HALO + CORE_PHI - width);
    for (int r = r0; r < r0 + height; r++) begin
      for (int c = c0; c < c0 + width; c++) set_value(r, c, value);
    end
  endfunction

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  task automatic expect_objects(input int count, input string what);
    expected_t expected;
    int seeds;
    int kept;
    reference(expected, seeds);
    kept = 0;
    for (int b = 0; b < CORE_GROUPS; b++) begin
      for (int i = 0; i < EG_BATCH; i++) kept += int'(expected[b][i].valid);
    end
    if (kept != count)
      fail($sformatf("%s: reference gives %0d objects, case needs %0d", what, kept, count));
  endtask

  task automatic run_random(input int count);
    int occupancy[4] = '{3, 15, 50, 100};
    int em_max[4] = '{1023, 40, 6, 1023};
    for (int n = 0; n < count; n++) begin
      random_array(occupancy[n%4], em_max[(n/4)%4], (n % 3 == 0) ? 1023 : 20);
      if (n % 7 == 0) begin
        for (int k = 0; k < 6; k++) em[$urandom_range(ETA-1)][$urandom_range(PHI-1)] = ET_LIMIT;
        if (TAU) begin
          for (int k = 0; k < 3; k++) had[$urandom_range(ETA-1)][$urandom_range(PHI-1)] = ET_LIMIT;
        end
      end
      send_crossing();
    end
  endtask

  task automatic run_plateaus();
    int shapes[5][2] = '{'{2, 2}, '{3, 3}, '{1, 5}, '{5, 1}, '{2, 7}};
    for (int n = 0; n < 40; n++) begin
      // Shapes are clipped to the core so that the plateau never reaches the halo
      plateau((shapes[n%5][0] < CORE_ETA) ? shapes[n%5][0] : CORE_ETA,
              (shapes[n%5][1] < CORE_PHI) ? shapes[n%5][1] : CORE_PHI, $urandom_range(
              active_threshold + 1, 400));
      expect_objects(1, "plateau");
      send_crossing();
    end
  endtask

  task automatic run_halo();
    int c;
    int r;
    for (int n = 0; n < 8; n++) begin
      clear_array();
      c = core_column();
      r = core_row();
      case (n % 4)
        0: begin
          // Halo row above the core beats the first core row
          set_value(HALO - 1, c, 200);
          set_value(HALO, c, (n < 4) ? 100 : 200);
          expect_objects(0, "halo above");
        end
        1: begin
          // Halo row below the core, equal values go to the core tower
          set_value(HALO + CORE_ETA, c, (n < 4) ? 300 : 150);
          set_value(HALO + CORE_ETA - 1, c, 150);
          expect_objects((n < 4) ? 0 : 1, "halo below");
        end
        2: begin
          set_value(r, HALO - 1, 90);
          set_value(r, HALO, (n < 4) ? 50 : 90);
          expect_objects(0, "halo left");
        end
        default: begin
          set_value(r, HALO + CORE_PHI, (n < 4) ? 91 : 90);
          set_value(r, HALO + CORE_PHI - 1, 90);
          expect_objects((n < 4) ? 0 : 1, "halo right");
        end
      endcase
      send_crossing();
    end
  endtask

  task automatic run_saturated();
    for (int n = 0; n < 12; n++) begin
      random_array(20, 300, 10);
      for (int k = 0; k < 4; k++) begin
        int r;
        int c;
        r = $urandom_range(HALO - 1, HALO + CORE_ETA);
        c = $urandom_range(HALO - 1, HALO + CORE_PHI);
        em[r][c] = ET_LIMIT;
        if (n % 2 == 1) em[r][c+1] = ET_LIMIT;
      end
      send_crossing();
    end
  endtask

  // Seed of 340 with eight towers of 100 around it, so the cluster is 640 and
  // the ring limit is 5 * TAU_ISO_FRACTION. The ring is spread over its 16
  // towers, each below its 3x3 neighbour, so that no ring tower is a seed.
  task automatic run_tau_boundaries();
    for (int n = 0; n < 24; n++) begin
      expected_t expected;
      int        seeds;
      int        r;
      int        c;
      int        offset;
      int        ring;
      int        index;
      clear_array();
      r = core_row();
      c = core_column();
      offset = n % 3 - 1;
      if (active_iso_fraction == 0 && offset < 0) offset = 0;
      ring = 5 * active_iso_fraction + offset;
      for (int dr = -1; dr <= 1; dr++) begin
        for (int dc = -1; dc <= 1; dc++)
        set_value(r + dr, c + dc, (dr == 0 && dc == 0) ? 340 : 100);
      end
      index = 0;
      for (int dr = -2; dr <= 2; dr++) begin
        for (int dc = -2; dc <= 2; dc++) begin
          if (dr < -1 || dr > 1 || dc < -1 || dc > 1) begin
            set_value(r + dr, c + dc, ring / 16 + ((index < ring % 16) ? 1 : 0));
            index++;
          end
        end
      end
      reference(expected, seeds);
      expect_objects(1, "iso boundary");
      for (int b = 0; b < CORE_GROUPS; b++) begin
        for (int i = 0; i < EG_BATCH; i++) begin
          if (expected[b][i].valid && (expected[b][i].iso != (offset <= 0) ||
                                       expected[b][i].et != 16'd640)) begin
            fail($sformatf("iso boundary: reference object %h for ring %0d", expected[b][i], ring));
          end
        end
      end
      send_crossing();
    end
  endtask

  // Seed of 256 alone, so the cluster is 256 and each fraction step is 2 GeV
  task automatic run_boundaries();
    if (TAU) begin
      run_tau_boundaries();
      return;
    end
    for (int n = 0; n < 24; n++) begin
      int r;
      int c;
      int offset;
      clear_array();
      r = core_row();
      c = core_column();
      offset = n % 3 - 1;
      em[r][c] = 256;
      if (n < 12) begin
        if (active_had_fraction == 0 && offset < 0) offset = 0;
        had[r+(n%3)-1][c+1] = 2 * active_had_fraction + offset;
        expect_objects((offset > 0) ? 0 : 1, "had boundary");
      end else begin
        if (active_iso_fraction == 0 && offset < 0) offset = 0;
        had[r+2][c-1+(n%3)] = 2 * active_iso_fraction + offset;
        expect_objects(1, "iso boundary");
      end
      send_crossing();
    end
  endtask

  // Saturated hadronic layers in the 3x3 window and in the ring leave sat
  // clear, because only EM values count for a cluster. The largest hadronic
  // fraction keeps the seed.
  task automatic run_hadronic_saturation();
    for (int n = 0; n < 4; n++) begin
      expected_t expected;
      int        seeds;
      int        r;
      int        c;
      clear_array();
      r = core_row();
      c = core_column();
      em[r][c] = 1000;
      em[r][c+1] = 900;
      if (n % 2 == 0) had[r+1][c-1] = ET_LIMIT;
      if (n >= 2) had[r-2][c+2] = ET_LIMIT;
      reference(expected, seeds);
      expect_objects(1, "hadronic saturation");
      for (int b = 0; b < CORE_GROUPS; b++) begin
        for (int i = 0; i < EG_BATCH; i++) begin
          if (expected[b][i].valid && (expected[b][i].sat || expected[b][i].et != 16'd1900)) begin
            fail($sformatf("hadronic saturation: reference object %h", expected[b][i]));
          end
        end
      end
      send_crossing();
    end
  endtask

  // A saturated hadronic layer sets sat of a tau whose 3x3 holds it, and a
  // tower with hadronic energy alone can be the seed.
  task automatic run_tau_saturation();
    for (int n = 0; n < 6; n++) begin
      expected_t expected;
      int        seeds;
      int        r;
      int        c;
      int        found;
      clear_array();
      r = core_row();
      c = core_column();
      em[r][c] = 1000;
      had[r][c] = 600;
      case (n % 3)
        0: had[r+1][c-1] = ET_LIMIT;
        1: had[r-2][c+2] = ET_LIMIT;
        default: begin
          em[r][c]  = 0;
          had[r][c] = ET_LIMIT;
        end
      endcase
      reference(expected, seeds);
      // The saturated ring tower is a tau of its own when it lies in the core
      expect_objects((n % 3 == 1 && r - 2 >= HALO && c + 2 < HALO + CORE_PHI) ? 2 : 1,
                     "tau saturation");
      found = 0;
      for (int b = 0; b < CORE_GROUPS; b++) begin
        for (int i = 0; i < EG_BATCH; i++) begin
          if (expected[b][i].valid && expected[b][i].eta == OBJ_ETA_W'(r - HALO) &&
              expected[b][i].phi == OBJ_PHI_W'(c - HALO)) begin
            found++;
            if (expected[b][i].sat != (n % 3 != 1) ||
                expected[b][i].et != ((n % 3 == 1) ? 16'd1600 : 16'hFFFF)) begin
              fail($sformatf("tau saturation: reference object %h", expected[b][i]));
            end
          end
        end
      end
      if (found != 1) fail("tau saturation: no reference object at the seed");
      send_crossing();
    end
  endtask

  // Thresholds of 0, of the largest seed value and of the register maximum
  task automatic run_threshold_limits();
    int thresholds[4] = '{0, VALUE_LIMIT - 1, VALUE_LIMIT, THRESHOLD_MAX};
    for (int k = 0; k < 4; k++) begin
      drain();
      configure(thresholds[k], active_had_fraction, active_iso_fraction);
      commit();
      for (int n = 0; n < 4; n++) begin
        int value;
        value = (k == 0) ? n % 2 : VALUE_LIMIT - n % 2;
        clear_array();
        set_value(core_row(), core_column(), value);
        expect_objects((value >= thresholds[k] && value > 0) ? 1 : 0, "threshold limit");
        send_crossing();
      end
    end
    drain();
  endtask

  task automatic run_threshold();
    for (int n = 0; n < 6; n++) begin
      clear_array();
      set_value(core_row(), core_column(),
                (active_threshold + (n % 3) > 0) ?
                ((active_threshold + (n % 3) - 1 < VALUE_LIMIT) ?
                 active_threshold + (n % 3) - 1 : VALUE_LIMIT) : 0);
      send_crossing();
    end
  endtask

  task automatic run_registers();
    reg_check(SEED_THRESHOLD_ADDR, SEED_THRESHOLD_RESET, 1'b0);
    if (!TAU) reg_check(EG_HAD_FRACTION_ADDR, EG_HAD_FRACTION_RESET, 1'b0);
    reg_check(ISO_FRACTION_ADDR, ISO_FRACTION_RESET, 1'b0);
    reg_check(SEED_THRESHOLD_ADDR + 20'h00C, 0, 1'b1);
    reg_write(SEED_THRESHOLD_ADDR + 20'h03C, 32'h1, 4'hF, 1'b1);

    // The tau block has no register where the hadronic fraction sits
    if (TAU) begin
      reg_check(TAU_SEED_THRESHOLD_ADDR + 20'h008, 0, 1'b1);
      reg_write(TAU_SEED_THRESHOLD_ADDR + 20'h008, 32'h1, 4'hF, 1'b1);
    end

    // Byte strobes and unused bits
    reg_write(SEED_THRESHOLD_ADDR, 32'hFFFF_FF55, 4'h1, 1'b0);
    reg_check(SEED_THRESHOLD_ADDR, 32'h55, 1'b0);
    reg_write(SEED_THRESHOLD_ADDR, 32'hFFFF_FF00, 4'h2, 1'b0);
    reg_check(SEED_THRESHOLD_ADDR, TAU ? 32'h755 : 32'h355, 1'b0);
    if (!TAU) begin
      reg_write(EG_HAD_FRACTION_ADDR, 32'hABCD_EF12, 4'hE, 1'b0);
      reg_check(EG_HAD_FRACTION_ADDR, EG_HAD_FRACTION_RESET, 1'b0);
    end else begin
      reg_write(ISO_FRACTION_ADDR, 32'hABCD_EF12, 4'hE, 1'b0);
      reg_check(ISO_FRACTION_ADDR, ISO_FRACTION_RESET, 1'b0);
    end
    reg_write(ISO_FRACTION_ADDR + 20'h1, 32'h0000_00C3, 4'hF, 1'b0);
    reg_check(ISO_FRACTION_ADDR, 32'hC3, 1'b0);
    shadow_threshold    = TAU ? 32'h755 : 32'h355;
    shadow_iso_fraction = 32'hC3;
  endtask

  initial begin
    int unsigned seed;
    errors            = 0;
    batches_checked   = 0;
    objects_checked   = 0;
    crossings_sent    = 0;
    reference_objects = 0;
    edge_objects      = '{default: 0};
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_config();
    clear_array();

    rst_n      = 1'b1;
    cfg_commit = 1'b0;
    bus_if.req = '0;
    idle_stream();
    #1 rst_n = 1'b0;
    checking = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Register access, then shadow writes that must not act before a commit
    run_registers();
    run_random(4);
    run_threshold();
    drain();
    commit();
    run_random(4);
    drain();

    // Reset configuration for the directed cases
    configure(SEED_THRESHOLD_RESET, EG_HAD_FRACTION_RESET, ISO_FRACTION_RESET);
    commit();
    run_plateaus();
    run_halo();
    run_saturated();
    run_boundaries();
    run_threshold();
    drain();
    configure(SEED_THRESHOLD_RESET, 255, ISO_FRACTION_RESET);
    commit();
    if (TAU) run_tau_saturation();
    else run_hadronic_saturation();
    run_threshold_limits();

    // Write in the commit cycle
    configure(10, 32, 32);
    commit();
    reg_write(SEED_THRESHOLD_ADDR, 20, 4'hF, 1'b0);
    shadow_threshold = 20;
    write_during_commit(SEED_THRESHOLD_ADDR, 30);
    run_threshold();
    drain();
    commit();
    run_threshold();
    drain();

    // Other fractions and thresholds
    for (int k = 0; k < 6; k++) begin
      configure($urandom_range(0, 60), $urandom_range(1, 255), $urandom_range(0, 255));
      if (k == 5) configure(0, 0, 0);
      commit();
      run_boundaries();
      run_random(16);
      run_threshold();
      drain();
    end

    // Reset in the middle of a crossing, then a fresh stream
    configure(3, 200, 100);
    commit();
    fork
      begin
        run_random(3);
      end
      begin
        repeat (13) @(negedge clk);
        rst_n = 1'b0;
      end
    join
    idle_stream();
    reset_config();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    reg_check(SEED_THRESHOLD_ADDR, SEED_THRESHOLD_RESET, 1'b0);
    run_random(8);
    run_plateaus();
    drain();

    $display("crossings %0d, batches %0d, objects %0d, reference seeds %0d", crossings_sent,
             batches_checked, objects_checked, reference_objects);
    $display("edge objects: first row %0d, last row %0d, first column %0d, last column %0d",
             edge_objects[0], edge_objects[1], edge_objects[2], edge_objects[3]);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    if (batches_checked == 0 || objects_checked < crossings_sent / 4
        || edge_objects[0] == 0 || edge_objects[1] == 0 || edge_objects[2] == 0
        || edge_objects[3] == 0) begin
      $display("TEST FAILED: too little checked");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $fatal(1);
  end

endmodule
