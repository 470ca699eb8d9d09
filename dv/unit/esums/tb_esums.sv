// ============================================================================
// tb_esums.sv : energy sums testbench
// ============================================================================

module tb_esums;

  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import tb_bus_pkg::*;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int SUMS_LATENCY    = 3;
  localparam int JET_DELAY_MIN   = 3;
  localparam int JET_DELAY_MAX   = 33;
  localparam int RSP_TIMEOUT     = 20;
  localparam int QUIET_CYCLES    = 6;
  localparam int XINGS_PER_PHASE = 150;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int HT_THRESHOLD_W  = 18;
  localparam int TRIG_MAX        = 2047;
  localparam int TRIG_MIN        = -2048;
  localparam int SUM_MAX         = 65535;
  localparam int SIGNED_MAX      = 32767;
  localparam int SIGNED_MIN      = -32768;
  localparam int TOWER_MAX       = 1023;
  localparam int ET_CEILING      = CORE_ETA * CORE_PHI * 2 * TOWER_MAX;
  localparam int CLAMP_LAYER     = 1000;
  localparam int CLAMP_TOTAL_MAX = 64000;
  localparam int OTHER_TRIG_MAX  = 500;
  localparam int LIMIT_LAYER     = 1022;
  localparam int LIMIT_THRESHOLD = 1000;
  // verilog_format: on

  typedef enum int {
    TOWERS_FULL,
    TOWERS_MEDIUM,
    TOWERS_SMALL,
    TOWERS_HIGH,
    TOWERS_SPARSE
  } tower_mode_e;

  // --------------------------------------------------------------------------
  // Clock, reset, DUT
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                       rows_valid;
  logic       [  GROUP_W-1:0] rows_group;
  logic                       rows_first;
  logic                       rows_flush;
  row_group_t                 rows;
  logic                       jet_valid;
  jet_cand_t  [JET_BATCH-1:0] jet_cand;
  logic                       cfg_commit;
  logic                       sums_valid;
  sums_t                      sums;

  tb_reg_bus_if bus_if (.clk(clk));
  reg_bus_master reg_bus = new(bus_if, RSP_TIMEOUT + QUIET_CYCLES);

  dbk_esums u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rows_valid_i(rows_valid),
      .rows_group_i(rows_group),
      .rows_first_i(rows_first),
      .rows_flush_i(rows_flush),
      .rows_i      (rows),
      .jet_valid_i (jet_valid),
      .jet_cand_i  (jet_cand),
      .cfg_commit_i(cfg_commit),
      .reg_req_i   (bus_if.req),
      .reg_rsp_o   (bus_if.rsp),
      .sums_valid_o(sums_valid),
      .sums_o      (sums)
  );

  // --------------------------------------------------------------------------
  // Bookkeeping
  // --------------------------------------------------------------------------
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned rsp_count = 0;

  int          cos_shadow    [CORE_PHI];
  int          sin_shadow    [CORE_PHI];
  int          cos_active    [CORE_PHI];
  int          sin_active    [CORE_PHI];
  int          ht_shadow;
  int          ht_active;

  typedef struct {
    sums_t       sums;
    int unsigned due_cycle;
  } expect_t;

  expect_t     expect_queue        [$];
  int unsigned sums_seen = 0;

  int unsigned et_clamps = 0;
  int unsigned ex_high = 0;
  int unsigned ex_low = 0;
  int unsigned ey_high = 0;
  int unsigned ey_low = 0;
  int unsigned clean_ex_high = 0;
  int unsigned clean_ex_low = 0;
  int unsigned clean_ey_high = 0;
  int unsigned clean_ey_low = 0;
  int unsigned ht_clamps = 0;
  int unsigned exact_xy = 0;
  int unsigned below_threshold = 0;
  int unsigned sat_towers = 0;
  int unsigned sat_jets = 0;
  int unsigned clean_xings = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  // --------------------------------------------------------------------------
  // Reference sums
  // --------------------------------------------------------------------------
  function automatic int clamp_unsigned(input longint value, output logic clamped);
    clamped = (value > SUM_MAX);
    return clamped ? SUM_MAX : int'(value);
  endfunction

  function automatic int clamp_signed(input longint value, output logic clamped);
    clamped = (value > SIGNED_MAX) || (value < SIGNED_MIN);
    if (value > SIGNED_MAX) return SIGNED_MAX;
    if (value < SIGNED_MIN) return SIGNED_MIN;
    return int'(value);
  endfunction

  function automatic longint floor_shift(input longint value);
    // Arithmetic shift by 11 as a floor division, written without >>>
    if (value >= 0) return value / 2048;
    return -((-value + 2047) / 2048);
  endfunction

  function automatic sums_t reference(input int em[ETA][PHI], input int had[ETA][PHI],
                                      input jet_cand_t jets[NUM_JET_TILES]);
    longint et;
    longint ex;
    longint ey;
    longint ht;
    longint column;
    logic   tower_sat;
    logic   jet_sat;
    logic   clamped;
    sums_t  result;
    et        = 0;
    ex        = 0;
    ey        = 0;
    ht        = 0;
    tower_sat = 1'b0;
    jet_sat   = 1'b0;
    for (int j = 0; j < CORE_PHI; j++) begin
      column = 0;
      for (int r = HALO; r < HALO + CORE_ETA; r++) begin
        column += em[r][HALO+j] + had[r][HALO+j];
        if (em[r][HALO+j] == TOWER_MAX || had[r][HALO+j] == TOWER_MAX) begin
          tower_sat = 1'b1;
        end
      end
      et += column;
      ex += longint'(cos_active[j]) * column;
      ey += longint'(sin_active[j]) * column;
    end
    foreach (jets[i]) begin
      if (jets[i].obj.valid && jets[i].et_sub >= ht_active) begin
        ht += jets[i].et_sub;
        if (jets[i].obj.sat) jet_sat = 1'b1;
      end else if (jets[i].obj.valid) begin
        below_threshold++;
      end
    end
    ex            = floor_shift(ex);
    ey            = floor_shift(ey);
    result.et     = SUM_W'(clamp_unsigned(et, clamped));
    result.et_sat = clamped || tower_sat;
    if (clamped) et_clamps++;
    result.ex     = SUM_W'(clamp_signed(ex, clamped));
    result.ex_sat = clamped || tower_sat;
    if (ex > SIGNED_MAX) ex_high++;
    if (ex < SIGNED_MIN) ex_low++;
    if (ex > SIGNED_MAX && !tower_sat) clean_ex_high++;
    if (ex < SIGNED_MIN && !tower_sat) clean_ex_low++;
    if (!clamped && ex != 0) exact_xy++;
    result.ey     = SUM_W'(clamp_signed(ey, clamped));
    result.ey_sat = clamped || tower_sat;
    if (ey > SIGNED_MAX) ey_high++;
    if (ey < SIGNED_MIN) ey_low++;
    if (ey > SIGNED_MAX && !tower_sat) clean_ey_high++;
    if (ey < SIGNED_MIN && !tower_sat) clean_ey_low++;
    result.ht     = SUM_W'(clamp_unsigned(ht, clamped));
    result.ht_sat = clamped || jet_sat;
    if (clamped) ht_clamps++;
    if (tower_sat) sat_towers++;
    if (jet_sat) sat_jets++;
    if (!result.et_sat && !result.ex_sat && !result.ey_sat && !result.ht_sat) clean_xings++;
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Register bus master
  // --------------------------------------------------------------------------
  `include "tb_reg_bus_access.svh"

  function automatic int sign_extend_12(input logic [31:0] value);
    return int'(signed'(value[11:0]));
  endfunction

  task automatic write_check(input logic [19:0] addr, input logic [31:0] wdata,
                             input logic [3:0] strb);
    logic [31:0] rdata;
    logic        error;
    logic        answered;
    bus_access(1'b1, addr, wdata, strb, rdata, error, answered);
    checks++;
    if (!answered || error) fail($sformatf("write at %05h not accepted", addr));
  endtask

  task automatic trig_write(input int column, input bit is_sin, input int value,
                            input logic [3:0] strb);
    logic [31:0] mask;
    logic [31:0] old;
    logic [31:0] merged;
    logic [31:0] wdata;
    wdata = 32'(value) ^ ($urandom & 32'hFFFF_F000);
    write_check(TRIG_BASE + 20'(8 * column + (is_sin ? 4 : 0)), wdata, strb);
    mask   = strobe_mask(strb) & 32'h0000_0FFF;
    old    = 32'(is_sin ? sin_shadow[column] : cos_shadow[column]);
    merged = (old & ~mask) | (wdata & mask);
    if (is_sin) sin_shadow[column] = sign_extend_12(merged);
    else cos_shadow[column] = sign_extend_12(merged);
  endtask

  task automatic ht_write(input int value, input logic [3:0] strb);
    logic [31:0] mask;
    logic [31:0] wdata;
    wdata = 32'(value) ^ ($urandom & 32'hFFFC_0000);
    write_check(HT_THRESHOLD_ADDR, wdata, strb);
    mask      = strobe_mask(strb) & 32'h0003_FFFF;
    ht_shadow = int'((32'(ht_shadow) & ~mask) | (wdata & mask));
  endtask

  task automatic read_check(input logic [19:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    logic        error;
    logic        answered;
    bus_access(1'b0, addr, $urandom, 4'($urandom), rdata, error, answered);
    checks++;
    if (!answered || error) fail($sformatf("read at %05h not accepted", addr));
    else if (rdata != expected) begin
      fail($sformatf("read at %05h: got %08h expected %08h", addr, rdata, expected));
    end
  endtask

  task automatic read_all();
    read_check(HT_THRESHOLD_ADDR, 32'(ht_shadow));
    for (int j = 0; j < CORE_PHI; j++) begin
      read_check(TRIG_BASE + 20'(8 * j), 32'(cos_shadow[j]));
      read_check(TRIG_BASE + 20'(8 * j + 4), 32'(sin_shadow[j]));
    end
  endtask

  task automatic expect_error(input logic write, input logic [19:0] addr);
    logic [31:0] rdata;
    logic        error;
    logic        answered;
    bus_access(write, addr, $urandom, 4'hF, rdata, error, answered);
    checks++;
    if (!answered || !error || rdata != '0) fail($sformatf("no clean error at %05h", addr));
  endtask

  task automatic expect_silence(input logic write, input logic [19:0] addr);
    logic [31:0] rdata;
    logic        error;
    logic        answered;
    bus_access(write, addr, $urandom, 4'hF, rdata, error, answered);
    checks++;
    if (answered) fail($sformatf("response outside the esums ranges at %05h", addr));
  endtask

  task automatic commit();
    @(negedge clk);
    cfg_commit = 1'b1;
    @(negedge clk);
    cfg_commit = 1'b0;
    cos_active = cos_shadow;
    sin_active = sin_shadow;
    ht_active  = ht_shadow;
  endtask

  task automatic model_reset();
    foreach (cos_shadow[j]) begin
      cos_shadow[j] = 0;
      sin_shadow[j] = 0;
      cos_active[j] = 0;
      sin_active[j] = 0;
    end
    ht_shadow = HT_THRESHOLD_RESET;
    ht_active = HT_THRESHOLD_RESET;
  endtask

  task automatic program_trig(input int mode);
    for (int j = 0; j < CORE_PHI; j++) begin
      for (int s = 0; s < 2; s++) begin
        int value;
        case (mode)
          0: value = $urandom_range(0, 4095) - 2048;
          1: value = TRIG_MAX;
          2: value = TRIG_MIN;
          default: value = (j % 2 == s) ? TRIG_MAX : TRIG_MIN;
        endcase
        trig_write(j, s == 1, value, 4'hF);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Crossing driver
  // --------------------------------------------------------------------------
  function automatic int random_layer(input tower_mode_e mode);
    case (mode)
      TOWERS_FULL:   return ($urandom_range(0, 99) == 0) ? TOWER_MAX : $urandom_range(0, TOWER_MAX);
      TOWERS_MEDIUM: return $urandom_range(0, 255);
      TOWERS_SMALL:  return $urandom_range(0, 15);
      TOWERS_HIGH:   return $urandom_range(768, TOWER_MAX);
      default:       return ($urandom_range(0, 15) == 0) ? $urandom_range(0, TOWER_MAX) : 0;
    endcase
  endfunction

  function automatic jet_cand_t random_jet(input bit allow_large);
    jet_cand_t jet;
    int        pick;
    jet  = jet_cand_t'({$urandom, $urandom, $urandom});
    pick = $urandom_range(0, 9);
    if (pick < 5) jet.et_sub = JET_SUM_W'($urandom_range(0, 2 * ht_active + 4));
    else if (pick < 8 || !allow_large) jet.et_sub = JET_SUM_W'($urandom_range(0, 4000));
    else jet.et_sub = JET_SUM_W'($urandom);
    jet.obj.valid = ($urandom_range(0, 3) != 0);
    jet.obj.sat   = ($urandom_range(0, 15) == 0);
    return jet;
  endfunction

  int unsigned jet_delay = 12;

  typedef struct {
    int          em[ETA][PHI];
    int          had[ETA][PHI];
    int unsigned start;
  } rows_item_t;

  typedef struct {
    jet_cand_t   jets[NUM_JET_TILES];
    int unsigned start;
  } jets_item_t;

  rows_item_t row_queue       [$];
  jets_item_t jet_queue       [$];
  rows_item_t row_current;
  jets_item_t jet_current;
  int         row_next = -1;
  int         batch_next = -1;

  // Row groups on consecutive cycles from each item's start cycle
  always @(negedge clk) begin
    rows_valid = 1'b0;
    rows_first = 1'b0;
    rows_flush = 1'b0;
    rows_group = GROUP_W'($urandom);
    if (row_next < 0 && row_queue.size() > 0 && row_queue[0].start == cycle) begin
      row_current = row_queue.pop_front();
      row_next    = 0;
    end
    if (row_next >= 0) begin
      rows_valid = 1'b1;
      rows_group = GROUP_W'(row_next);
      rows_first = (row_next == 0);
      rows_flush = (row_next == NUM_GROUPS);
      for (int i = 0; i < ROWS_PER_GROUP; i++) begin
        for (int p = 0; p < PHI; p++) begin
          if (row_next == NUM_GROUPS) begin
            rows[i][p] = '0;
          end else begin
            rows[i][p].em    = ET_W'(row_current.em[ROWS_PER_GROUP*row_next+i][p]);
            rows[i][p].had   = ET_W'(row_current.had[ROWS_PER_GROUP*row_next+i][p]);
            rows[i][p].valid = 1'b1;
          end
        end
      end
      row_next = (row_next == NUM_GROUPS) ? -1 : row_next + 1;
    end
  end

  // Jet batches on consecutive cycles from each item's start cycle
  always @(negedge clk) begin
    jet_valid = 1'b0;
    if (batch_next < 0 && jet_queue.size() > 0 && jet_queue[0].start == cycle) begin
      jet_current = jet_queue.pop_front();
      batch_next  = 0;
    end
    if (batch_next >= 0) begin
      jet_valid = 1'b1;
      for (int i = 0; i < JET_BATCH; i++) jet_cand[i] = jet_current.jets[batch_next*JET_BATCH+i];
      batch_next = (batch_next == CORE_GROUPS - 1) ? -1 : batch_next + 1;
    end else begin
      for (int i = 0; i < JET_BATCH; i++) jet_cand[i] = random_jet(1'b1);
    end
  end

  // One crossing every nine cycles, rows first and jets jet_delay cycles later
  // Jets, start cycles and expected sums of one crossing of towers
  task automatic enqueue_sums(input rows_item_t rows, input int unsigned start,
                              input bit large_jets);
    rows_item_t rows_item;
    jets_item_t jets_item;
    expect_t    item;
    rows_item = rows;
    for (int k = 0; k < NUM_JET_TILES; k++) jets_item.jets[k] = random_jet(large_jets);
    rows_item.start = start;
    jets_item.start = rows_item.start + jet_delay;
    item.sums       = reference(rows_item.em, rows_item.had, jets_item.jets);
    item.due_cycle  = jets_item.start + CORE_GROUPS - 1 + SUMS_LATENCY;
    expect_queue.push_back(item);
    row_queue.push_back(rows_item);
    jet_queue.push_back(jets_item);
  endtask

  task automatic enqueue_crossings(input int count, input tower_mode_e mode, input bit sat_inject,
                                   input bit large_jets);
    int unsigned start;
    start = cycle + 4;
    for (int x = 0; x < count; x++) begin
      rows_item_t rows_item;
      for (int r = 0; r < ETA; r++) begin
        for (int p = 0; p < PHI; p++) begin
          rows_item.em[r][p]  = random_layer(mode);
          rows_item.had[r][p] = random_layer(mode);
        end
      end
      if (sat_inject && $urandom_range(0, 1) == 0) begin
        int r;
        int p;
        r = $urandom_range(0, ETA - 1);
        p = $urandom_range(0, PHI - 1);
        if ($urandom_range(0, 1) == 0) rows_item.em[r][p] = TOWER_MAX;
        else rows_item.had[r][p] = TOWER_MAX;
      end
      enqueue_sums(rows_item, start + CROSSING_CYCLES * x, large_jets);
    end
  endtask

  task automatic wait_for_sums();
    while (row_queue.size() > 0 || jet_queue.size() > 0 || row_next >= 0 || batch_next >= 0) begin
      @(posedge clk);
    end
    repeat (SUMS_LATENCY + 4) @(posedge clk);
    if (expect_queue.size() != 0) begin
      fail($sformatf("%0d sums missing", expect_queue.size()));
      expect_queue.delete();
    end
  endtask

  task automatic run_crossings(input int count, input tower_mode_e mode, input bit sat_inject,
                               input bit large_jets);
    enqueue_crossings(count, mode, sat_inject, large_jets);
    wait_for_sums();
  endtask

  task automatic run_towers(input int em[ETA][PHI], input int had[ETA][PHI]);
    rows_item_t rows_item;
    rows_item.em  = em;
    rows_item.had = had;
    enqueue_sums(rows_item, cycle + 4, 1'b0);
    wait_for_sums();
  endtask

  // --------------------------------------------------------------------------
  // Ex and Ey clamps without saturated towers
  // --------------------------------------------------------------------------
  // Smallest column total whose product with the coefficient leaves the
  // 16-bit range after the shift
  function automatic int first_clamping_total(input int coefficient);
    for (int total = 1; total <= CLAMP_TOTAL_MAX; total++) begin
      longint value;
      value = floor_shift(longint'(coefficient) * total);
      if (value > SIGNED_MAX || value < SIGNED_MIN) return total;
    end
    return 0;
  endfunction

  // Core towers are zero outside the chosen phi columns, where the clamped
  // component has its extreme coefficient and the other one a small one
  task automatic clamp_case(input bit is_sin, input bit negative, input int total);
    int column_order[CORE_PHI];
    int columns;
    int left;
    int em          [ETA][PHI];
    int had         [ETA][PHI];

    foreach (column_order[j]) column_order[j] = j;
    for (int j = CORE_PHI - 1; j > 0; j--) begin
      int pick;
      int kept;
      pick               = $urandom_range(0, j);
      kept               = column_order[j];
      column_order[j]    = column_order[pick];
      column_order[pick] = kept;
    end
    columns = (total + CORE_ETA * 2 * CLAMP_LAYER - 1) / (CORE_ETA * 2 * CLAMP_LAYER);
    columns = columns + $urandom_range(0, CORE_PHI - columns);

    for (int j = 0; j < CORE_PHI; j++) begin
      trig_write(j, is_sin, $urandom_range(0, 4095) - 2048, 4'hF);
      trig_write(j, !is_sin, $urandom_range(0, 4095) - 2048, 4'hF);
    end
    for (int k = 0; k < columns; k++) begin
      trig_write(column_order[k], is_sin, negative ? TRIG_MIN : TRIG_MAX, 4'hF);
      trig_write(column_order[k], !is_sin,
                 $urandom_range(0, 2 * OTHER_TRIG_MAX) - OTHER_TRIG_MAX, 4'hF);
    end
    commit();

    // Halo towers must not count
    for (int r = 0; r < ETA; r++) begin
      for (int p = 0; p < PHI; p++) begin
        em[r][p]  = random_layer(TOWERS_SMALL);
        had[r][p] = random_layer(TOWERS_SMALL);
      end
    end
    for (int r = HALO; r < HALO + CORE_ETA; r++) begin
      for (int p = HALO; p < HALO + CORE_PHI; p++) begin
        em[r][p]  = 0;
        had[r][p] = 0;
      end
    end

    // Spread the total evenly over the chosen columns
    left = total;
    for (int k = 0; k < columns; k++) begin
      int share;
      share = left / (columns - k);
      left  = left - share;
      for (int r = HALO; r < HALO + CORE_ETA && share > 0; r++) begin
        int p;
        p         = HALO + column_order[k];
        em[r][p]  = (share > CLAMP_LAYER) ? CLAMP_LAYER : share;
        share     = share - em[r][p];
        had[r][p] = (share > CLAMP_LAYER) ? CLAMP_LAYER : share;
        share     = share - had[r][p];
      end
    end
    run_towers(em, had);
  endtask

  // Last total in range, first total out of range and one well beyond
  task automatic clamp_direction(input bit is_sin, input bit negative);
    int first;
    first = first_clamping_total(negative ? TRIG_MIN : TRIG_MAX);
    clamp_case(is_sin, negative, first - 1);
    clamp_case(is_sin, negative, first);
    clamp_case(is_sin, negative, $urandom_range(first, CLAMP_TOTAL_MAX));
  endtask

  // --------------------------------------------------------------------------
  // Limits of ET and HT, and the flags of single towers and jets
  // --------------------------------------------------------------------------
  // Crossing of the given towers and jet candidates
  task automatic run_directed(input int em[ETA][PHI], input int had[ETA][PHI],
                              input jet_cand_t jets[NUM_JET_TILES], output sums_t expected);
    rows_item_t rows_item;
    jets_item_t jets_item;
    expect_t    item;
    rows_item.em    = em;
    rows_item.had   = had;
    rows_item.start = cycle + 4;
    jets_item.jets  = jets;
    jets_item.start = rows_item.start + jet_delay;
    item.sums       = reference(rows_item.em, rows_item.had, jets_item.jets);
    item.due_cycle  = jets_item.start + CORE_GROUPS - 1 + SUMS_LATENCY;
    expected        = item.sums;
    expect_queue.push_back(item);
    row_queue.push_back(rows_item);
    jet_queue.push_back(jets_item);
    wait_for_sums();
  endtask

  // Core towers carry exactly the given total in unsaturated layers, and the
  // halo carries small towers that must not count
  function automatic void fill_core(input int total, output int em[ETA][PHI],
                                    output int had[ETA][PHI]);
    int left;
    left = total;
    for (int r = 0; r < ETA; r++) begin
      for (int p = 0; p < PHI; p++) begin
        if (r >= HALO && r < HALO + CORE_ETA && p >= HALO && p < HALO + CORE_PHI) begin
          em[r][p]  = (left > LIMIT_LAYER) ? LIMIT_LAYER : left;
          left      = left - em[r][p];
          had[r][p] = (left > LIMIT_LAYER) ? LIMIT_LAYER : left;
          left      = left - had[r][p];
        end else begin
          em[r][p]  = random_layer(TOWERS_SMALL);
          had[r][p] = random_layer(TOWERS_SMALL);
        end
      end
    end
  endfunction

  function automatic void no_jets(output jet_cand_t jets[NUM_JET_TILES]);
    foreach (jets[k]) jets[k] = '0;
  endfunction

  function automatic jet_cand_t make_jet(input int energy, input bit sat);
    jet_cand_t jet;
    jet           = '0;
    jet.et_sub    = JET_SUM_W'(energy);
    jet.obj.valid = 1'b1;
    jet.obj.sat   = sat;
    jet.obj.et    = sat ? OBJ_ET_MAX : OBJ_ET_W'(energy);
    return jet;
  endfunction

  // The reference must reach the value and flag that the case was built for
  task automatic check_case(input string name, input int value, input bit flag, input int want,
                            input bit want_flag);
    checks++;
    if (value != want || flag != want_flag) begin
      fail($sformatf(
           "case %s built wrong: reference %0d/%0d, case needs %0d/%0d",
           name,
           value,
           flag,
           want,
           want_flag
           ));
    end
  endtask

  task automatic limit_cases();
    int        em       [          ETA] [PHI];
    int        had      [          ETA] [PHI];
    jet_cand_t jets     [NUM_JET_TILES];
    sums_t     expected;

    ht_write(LIMIT_THRESHOLD, 4'hF);
    commit();

    // ET one below, at and one above the field maximum
    if (CORE_ETA * CORE_PHI * 2 * LIMIT_LAYER > SUM_MAX) begin
      for (int extra = -1; extra <= 1; extra++) begin
        fill_core(SUM_MAX + extra, em, had);
        no_jets(jets);
        run_directed(em, had, jets, expected);
        check_case("ET limit", expected.et, expected.et_sat,
                   (extra > 0) ? SUM_MAX : SUM_MAX + extra, extra > 0);
      end
    end else begin
      $display("note: ET limit cases skipped, the core holds at most %0d without a saturated layer",
               CORE_ETA * CORE_PHI * 2 * LIMIT_LAYER);
    end

    // HT at and above the field maximum, from one jet and from the first
    // and last tiles
    fill_core(0, em, had);
    for (int extra = 0; extra <= 1; extra++) begin
      no_jets(jets);
      jets[0] = make_jet(SUM_MAX + extra, 1'b0);
      run_directed(em, had, jets, expected);
      check_case("HT limit, one jet", expected.ht, expected.ht_sat, SUM_MAX, extra > 0);
      no_jets(jets);
      jets[0]               = make_jet(SUM_MAX / 2 + 1, 1'b0);
      jets[NUM_JET_TILES-1] = make_jet(SUM_MAX / 2 + extra, 1'b0);
      run_directed(em, had, jets, expected);
      check_case("HT limit, two jets", expected.ht, expected.ht_sat, SUM_MAX, extra > 0);
    end

    // A jet at HT_THRESHOLD counts, and a saturated one just below it neither
    // counts nor sets the flag
    no_jets(jets);
    jets[0]               = make_jet(LIMIT_THRESHOLD, 1'b0);
    jets[NUM_JET_TILES-1] = make_jet(LIMIT_THRESHOLD - 1, 1'b1);
    run_directed(em, had, jets, expected);
    check_case("HT threshold", expected.ht, expected.ht_sat, LIMIT_THRESHOLD, 1'b0);
    jets[NUM_JET_TILES-1] = make_jet(LIMIT_THRESHOLD, 1'b1);
    run_directed(em, had, jets, expected);
    check_case("HT threshold, saturated jet", expected.ht, expected.ht_sat, 2 * LIMIT_THRESHOLD,
               1'b1);

    // A saturated core tower in a column with zero coefficients sets the ET,
    // Ex and Ey flags, and a saturated halo tower sets none
    for (int j = 0; j < CORE_PHI; j++) begin
      trig_write(j, 1'b0, 0, 4'hF);
      trig_write(j, 1'b1, 0, 4'hF);
    end
    commit();
    fill_core(100, em, had);
    em[HALO+CORE_ETA-1][HALO+CORE_PHI-1] = TOWER_MAX;
    no_jets(jets);
    run_directed(em, had, jets, expected);
    check_case("saturated core tower, Ex", expected.ex, expected.ex_sat, 0, 1'b1);
    check_case("saturated core tower, Ey", expected.ey, expected.ey_sat, 0, 1'b1);
    fill_core(100, em, had);
    em[HALO-1][HALO]  = TOWER_MAX;
    had[HALO][HALO-1] = TOWER_MAX;
    run_directed(em, had, jets, expected);
    check_case("saturated halo towers", expected.et,
               expected.et_sat | expected.ex_sat | expected.ey_sat, 100, 1'b0);
  endtask

  // --------------------------------------------------------------------------
  // Sums checker
  // --------------------------------------------------------------------------
  function automatic string show(input sums_t value);
    int ex;
    int ey;
    ex = int'(signed'(value.ex));
    ey = int'(signed'(value.ey));
    return $sformatf(
        "et %0d/%0d ht %0d/%0d ex %0d/%0d ey %0d/%0d",
        value.et,
        value.et_sat,
        value.ht,
        value.ht_sat,
        ex,
        value.ex_sat,
        ey,
        value.ey_sat
    );
  endfunction

  always @(negedge clk) begin
    if (rst_n && sums_valid) begin
      expect_t item;
      sums_seen++;
      if (expect_queue.size() == 0) begin
        fail("sums_valid_o without a crossing");
      end else begin
        item = expect_queue.pop_front();
        checks++;
        if (cycle != item.due_cycle) begin
          fail($sformatf("sums at cycle %0d, expected %0d", cycle, item.due_cycle));
        end
        if (sums != item.sums) begin
          fail({"sums ", show(sums), ", expected ", show(item.sums)});
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  task automatic idle_inputs();
    cfg_commit = 1'b0;
    bus_if.req = '0;
  endtask

  initial begin
    int unsigned first_start;
    idle_inputs();
    model_reset();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Reset values and decode
    read_all();
    for (int k = 0; k < 16; k++)
    expect_error($urandom_range(0, 1), HT_THRESHOLD_ADDR + 20'(4 + 4 * k % 60));
    expect_error(1'b1, HT_THRESHOLD_ADDR + 20'h3C);
    for (int j = CORE_PHI; j < 32; j++) expect_error(1'b0, TRIG_BASE + 20'(8 * j));
    expect_silence(1'b0, HT_THRESHOLD_ADDR - 20'h4);
    expect_silence(1'b1, HT_THRESHOLD_ADDR + 20'h40);
    expect_silence(1'b0, TRIG_BASE - 20'h4);
    expect_silence(1'b1, TRIG_END + 20'h1);
    expect_silence(1'b0, CAL_BASE);

    // Default registers: zero coefficients
    run_crossings(10, TOWERS_SMALL, 1'b0, 1'b0);

    // Random coefficients, shadow first, then active
    program_trig(0);
    ht_write($urandom_range(0, 3000), 4'hF);
    read_all();
    run_crossings(5, TOWERS_MEDIUM, 1'b0, 1'b0);
    commit();
    run_crossings(XINGS_PER_PHASE, TOWERS_SMALL, 1'b0, 1'b0);
    run_crossings(XINGS_PER_PHASE, TOWERS_MEDIUM, 1'b1, 1'b1);
    run_crossings(XINGS_PER_PHASE, TOWERS_FULL, 1'b1, 1'b1);
    run_crossings(XINGS_PER_PHASE, TOWERS_SPARSE, 1'b1, 1'b0);

    // Extreme coefficients
    for (int mode = 1; mode < 4; mode++) begin
      program_trig(mode);
      commit();
      run_crossings(XINGS_PER_PHASE / 3, TOWERS_MEDIUM, 1'b0, 1'b1);
      run_crossings(XINGS_PER_PHASE / 3, TOWERS_SMALL, 1'b1, 1'b0);
      run_crossings(XINGS_PER_PHASE / 3, TOWERS_HIGH, 1'b0, 1'b0);
    end

    // Partial strobes and a late jet pipeline
    for (int j = 0; j < CORE_PHI; j++) begin
      trig_write(j, 1'b0, $urandom_range(0, 4095) - 2048, 4'($urandom));
      trig_write(j, 1'b1, $urandom_range(0, 4095) - 2048, 4'($urandom));
    end
    ht_write($urandom_range(0, 1 << HT_THRESHOLD_W), 4'($urandom));
    ht_write($urandom_range(0, 5000), 4'b0101);
    read_all();
    commit();
    jet_delay = 24;
    run_crossings(XINGS_PER_PHASE, TOWERS_MEDIUM, 1'b1, 1'b1);
    ht_write(0, 4'hF);
    commit();
    run_crossings(XINGS_PER_PHASE / 3, TOWERS_SPARSE, 1'b0, 1'b1);

    // Earliest and latest jet timing the row-sum queue allows
    jet_delay = JET_DELAY_MIN;
    run_crossings(XINGS_PER_PHASE / 3, TOWERS_MEDIUM, 1'b1, 1'b1);
    jet_delay = JET_DELAY_MAX;
    run_crossings(XINGS_PER_PHASE / 3, TOWERS_MEDIUM, 1'b1, 1'b1);
    jet_delay = 12;

    // Ex and Ey clamps in both directions
    for (int direction = 0; direction < 4; direction++) begin
      clamp_direction(direction[1], direction[0]);
    end

    // Limits of ET and HT, single saturated towers and jets
    limit_cases();

    // Reset in mid-traffic, then an access in the first cycle after it
    enqueue_crossings(6, TOWERS_FULL, 1'b1, 1'b1);
    repeat (30) @(negedge clk);
    rst_n = 1'b0;
    row_queue.delete();
    jet_queue.delete();
    row_next   = -1;
    batch_next = -1;
    idle_inputs();
    model_reset();
    expect_queue.delete();
    repeat (3) @(negedge clk);
    rst_n            = 1'b1;
    first_start      = rsp_count;
    bus_if.req.valid = 1'b1;
    bus_if.req.write = 1'b0;
    bus_if.req.addr  = HT_THRESHOLD_ADDR;
    bus_if.req.strb  = 4'hF;
    @(negedge clk);
    bus_if.req.valid = 1'b0;
    repeat (RSP_TIMEOUT) @(negedge clk);
    checks++;
    if (rsp_count != first_start + 1 || bus_if.rsp.ready)
      fail("first access after reset not answered once");
    bus_if.req = '0;
    read_all();
    program_trig(0);
    commit();
    run_crossings(20, TOWERS_MEDIUM, 1'b1, 1'b1);

    // Results
    $display("checks %0d, sums %0d", checks, sums_seen);
    $display("cases: ET clamp %0d, Ex high %0d low %0d, Ey high %0d low %0d, HT clamp %0d",
             et_clamps, ex_high, ex_low, ey_high, ey_low, ht_clamps);
    $display(
        "cases: exact Ex/Ey %0d, below threshold %0d, saturated towers %0d, sat jets %0d, clean %0d",
        exact_xy, below_threshold, sat_towers, sat_jets, clean_xings);
    $display("cases: unsaturated clamps Ex high %0d low %0d, Ey high %0d low %0d", clean_ex_high,
             clean_ex_low, clean_ey_high, clean_ey_low);
    // The smallest builds cannot reach the ET limit
    if ((ET_CEILING > SUM_MAX && et_clamps == 0) || ex_high == 0 || ex_low == 0 || ey_high == 0 || ey_low == 0 ||
        ht_clamps == 0 || exact_xy == 0 || below_threshold == 0 || sat_towers == 0 ||
        sat_jets == 0 || clean_xings == 0 || clean_ex_high == 0 || clean_ex_low == 0 ||
        clean_ey_high == 0 || clean_ey_low == 0) begin
      fail("a required case was not exercised");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
