// ============================================================================
// tb_tower_cal.sv : calibration, assembly and row-group stream testbench
// ============================================================================

module tb_tower_cal;

  import dbk_pkg::*;
  import dbk_reg_pkg::*;
  import tb_bus_pkg::*;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int          CAL_LATENCY     = 4;
  localparam int          STREAM_LATENCY  = 1;
  localparam int          RSP_TIMEOUT     = 20;
  localparam int          QUIET_CYCLES    = 8;
  localparam int          LAYERS          = 2;
  localparam int          RANDOM_XINGS    = 200;
  localparam int          CHAINED_XINGS   = 12;
  localparam int          WATCHDOG_CYCLES = 400000;
  localparam logic [31:0] CAL_FIELDS      = 32'h1FFF_FFFF;
  localparam logic [31:0] CAL_RESET       = 32'(GAIN_RESET) << CAL_GAIN_LSB;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Clock, reset, DUT
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                          align_valid;
  logic         [WORD_IDX_W-1:0] align_word;
  logic                          align_last;
  lane_word_t   [ NUM_LANES-1:0] align_data;
  lane_mask_t                    align_fail;
  xing_tag_t                     align_tag;
  logic                          cfg_commit;
  logic                          tower_valid;
  tower_array_t                  towers;
  xing_tag_t                     tower_tag;
  lane_mask_t                    tower_fail;
  logic                          rows_valid;
  logic         [   GROUP_W-1:0] rows_group;
  logic                          rows_first;
  logic                          rows_flush;
  row_group_t                    rows;
  xing_tag_t                     rows_tag;
  lane_mask_t                    rows_fail;

  tb_reg_bus_if bus_if (.clk(clk));
  reg_bus_master reg_bus = new(bus_if, RSP_TIMEOUT + QUIET_CYCLES);

  dbk_tower_cal u_cal (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .align_valid_i(align_valid),
      .align_word_i (align_word),
      .align_last_i (align_last),
      .align_data_i (align_data),
      .align_fail_i (align_fail),
      .align_tag_i  (align_tag),
      .cfg_commit_i (cfg_commit),
      .reg_req_i    (bus_if.req),
      .reg_rsp_o    (bus_if.rsp),
      .tower_valid_o(tower_valid),
      .towers_o     (towers),
      .tower_tag_o  (tower_tag),
      .tower_fail_o (tower_fail)
  );

  dbk_tower_stream u_stream (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .tower_valid_i(tower_valid),
      .towers_i     (towers),
      .tower_tag_i  (tower_tag),
      .tower_fail_i (tower_fail),
      .rows_valid_o (rows_valid),
      .rows_group_o (rows_group),
      .rows_first_o (rows_first),
      .rows_flush_o (rows_flush),
      .rows_o       (rows),
      .rows_tag_o   (rows_tag),
      .rows_fail_o  (rows_fail)
  );

  // --------------------------------------------------------------------------
  // Bookkeeping
  // --------------------------------------------------------------------------
  int unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned rsp_count = 0;

  logic [31:0] shadow_m[NUM_TOWERS][LAYERS];
  logic [31:0] active_m[NUM_TOWERS][LAYERS];

  typedef struct {
    tower_array_t towers;
    xing_tag_t    tag;
    lane_mask_t   fail;
    int unsigned  load_cycle;
  } expect_t;

  expect_t cal_queue[$];
  expect_t stream_queue[$];

  int unsigned loads_seen = 0;
  int unsigned streams_seen = 0;
  int unsigned sat_inputs = 0;
  int unsigned ped_above_raw = 0;
  int unsigned high_gain = 0;
  int unsigned noise_cut = 0;
  int unsigned one_mask = 0;
  int unsigned both_mask = 0;
  int unsigned failed_lanes = 0;
  int unsigned clamped = 0;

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
  // Reference calibration
  // --------------------------------------------------------------------------
  function automatic int calibrate(input int raw, input logic [31:0] word);
    int pedestal;
    int gain;
    int noise;
    int e;
    pedestal = int'(word[9:0]);
    gain     = int'(word[17:10]);
    noise    = int'(word[27:18]);
    if (word[28]) return 0;
    if (raw == 1023) return 1023;
    e = raw - pedestal;
    if (e < 0) e = 0;
    e = (e * gain + 32) / 64;
    if (e > 1023) e = 1023;
    if (e < noise) e = 0;
    return e;
  endfunction

  // Tally of the cases each crossing exercised
  task automatic tally(input int raw, input logic [31:0] word);
    int e;
    if (word[28]) return;
    if (raw == 1023) begin
      sat_inputs++;
      return;
    end
    if (int'(word[9:0]) > raw) ped_above_raw++;
    if (word[17:10] > 8'd64) high_gain++;
    e = raw - int'(word[9:0]);
    if (e < 0) e = 0;
    e = (e * int'(word[17:10]) + 32) / 64;
    if (e > 1023) clamped++;
    else if (e > 0 && e < int'(word[27:18])) noise_cut++;
  endtask

  // --------------------------------------------------------------------------
  // Register bus master
  // --------------------------------------------------------------------------
  `include "tb_reg_bus_access.svh"

  function automatic logic [19:0] cal_addr(input int tower, input int layer);
    return CAL_BASE + 20'(8 * tower + 4 * layer);
  endfunction

  task automatic cal_write(input int tower, input int layer, input logic [31:0] wdata,
                           input logic [3:0] strb);
    logic [31:0] rdata;
    logic        error;
    logic        answered;
    logic [31:0] mask;
    bus_access(1'b1, cal_addr(tower, layer), wdata, strb, rdata, error, answered);
    checks++;
    if (!answered) fail($sformatf("no response to write of tower %0d layer %0d", tower, layer));
    else if (error) fail($sformatf("error on write of tower %0d layer %0d", tower, layer));
    mask                   = strobe_mask(strb) & CAL_FIELDS;
    shadow_m[tower][layer] = (shadow_m[tower][layer] & ~mask) | (wdata & mask);
  endtask

  task automatic cal_read_check(input int tower, input int layer);
    logic [31:0] rdata;
    logic        error;
    logic        answered;
    bus_access(1'b0, cal_addr(tower, layer), $urandom, 4'(($urandom)), rdata, error, answered);
    checks++;
    if (!answered) fail($sformatf("no response to read of tower %0d layer %0d", tower, layer));
    else if (error) fail($sformatf("error on read of tower %0d layer %0d", tower, layer));
    else if (rdata != shadow_m[tower][layer]) begin
      fail($sformatf(
           "read tower %0d layer %0d: got %08h expected %08h",
           tower,
           layer,
           rdata,
           shadow_m[tower][layer]
           ));
    end
  endtask

  task automatic expect_error(input logic write, input logic [19:0] addr);
    logic [31:0] rdata;
    logic        error;
    logic        answered;
    bus_access(write, addr, $urandom, 4'hF, rdata, error, answered);
    checks++;
    if (!answered) fail($sformatf("no response at %05h", addr));
    else if (!error) fail($sformatf("no error at %05h", addr));
    else if (rdata != '0) fail($sformatf("error response at %05h carries data", addr));
  endtask

  task automatic expect_silence(input logic write, input logic [19:0] addr);
    logic [31:0] rdata;
    logic        error;
    logic        answered;
    bus_access(write, addr, $urandom, 4'hF, rdata, error, answered);
    checks++;
    if (answered) fail($sformatf("response outside the calibration range at %05h", addr));
  endtask

  task automatic commit();
    @(negedge clk);
    cfg_commit = 1'b1;
    @(negedge clk);
    cfg_commit = 1'b0;
    foreach (active_m[t, l]) active_m[t][l] = shadow_m[t][l];
  endtask

  // A write whose shadow load falls on the commit edge (commit_delay 0) misses
  // that commit, and one a cycle earlier (commit_delay 1) makes it. The write
  // request is driven on the first falling edge and loads the shadow word on
  // the second rising edge after it.
  task automatic write_with_commit(input int tower, input int layer, input logic [31:0] wdata,
                                   input int commit_delay);
    logic [31:0] old_shadow[NUM_TOWERS][LAYERS];
    old_shadow = shadow_m;
    fork
      cal_write(tower, layer, wdata, 4'hF);
      begin
        @(negedge clk);
        repeat (1 + commit_delay) @(negedge clk);
        cfg_commit = 1'b1;
        @(negedge clk);
        cfg_commit = 1'b0;
      end
    join
    if (commit_delay == 0) active_m = old_shadow;
    else active_m = shadow_m;
  endtask

  // Both layers of a tower at unity, then both masked with the second write
  // on the commit edge: the tower must stay valid with its hadronic energy.
  task automatic commit_edge_case(input int tower);
    logic [31:0] unity;
    logic [31:0] masked;
    unity  = 32'd64 << CAL_GAIN_LSB;
    masked = unity | (32'h1 << CAL_MASK_BIT);
    cal_write(tower, 0, unity, 4'hF);
    cal_write(tower, 1, unity, 4'hF);
    commit();
    cal_write(tower, 0, masked, 4'hF);
    write_with_commit(tower, 1, masked, 0);
    checks++;
    if (active_m[tower][1] != unity) fail("commit edge case: model did not miss the write");
    send_crossing('0, 0);
    drain();
    cal_read_check(tower, 1);
    write_with_commit(tower, 1, masked, 1);
    send_crossing('0, 0);
    drain();
  endtask

  task automatic model_reset();
    foreach (shadow_m[t, l]) begin
      shadow_m[t][l] = CAL_RESET;
      active_m[t][l] = CAL_RESET;
    end
  endtask

  // --------------------------------------------------------------------------
  // Random calibration words
  // --------------------------------------------------------------------------
  function automatic logic [31:0] random_cal_word();
    logic [31:0] word;
    int          pick;
    word = $urandom;
    pick = $urandom_range(0, 9);
    if (pick < 3) word[9:0] = 10'($urandom_range(0, 40));
    if (pick == 9) word[9:0] = 10'($urandom_range(900, 1023));
    pick = $urandom_range(0, 9);
    if (pick < 2) word[17:10] = 8'd64;
    else if (pick < 4) word[17:10] = 8'd255;
    pick = $urandom_range(0, 9);
    if (pick < 4) word[27:18] = '0;
    else if (pick < 8) word[27:18] = 10'($urandom_range(1, 64));
    word[28] = ($urandom_range(0, 7) == 0);
    return word;
  endfunction

  task automatic program_all(input bit partial);
    for (int t = 0; t < NUM_TOWERS; t++) begin
      for (int l = 0; l < LAYERS; l++) begin
        if (partial) cal_write(t, l, random_cal_word(), 4'($urandom));
        else cal_write(t, l, random_cal_word(), 4'hF);
      end
    end
    // Both layers masked on a few towers
    for (int k = 0; k < 40; k++) begin
      int t;
      t = $urandom_range(0, NUM_TOWERS - 1);
      cal_write(t, 0, random_cal_word() | (32'h1 << CAL_MASK_BIT), 4'hF);
      cal_write(t, 1, random_cal_word() | (32'h1 << CAL_MASK_BIT), 4'hF);
    end
  endtask

  // --------------------------------------------------------------------------
  // Crossing driver
  // --------------------------------------------------------------------------
  function automatic int random_raw();
    int pick;
    pick = $urandom_range(0, 19);
    if (pick < 2) return 1023;
    if (pick < 8) return $urandom_range(0, 31);
    if (pick < 10) return $urandom_range(990, 1022);
    return $urandom_range(0, 1023);
  endfunction

  // With back_to_back set, word 0 of the next crossing follows word 8 in the
  // next cycle, as the aligner delivers consecutive crossings.
  task automatic send_crossing(input lane_mask_t fail_mask, input int unsigned idle_after,
                               input bit back_to_back = 1'b0);
    lane_word_t [NUM_LANES-1:0] frame[WORDS_PER_FRAME];
    expect_t                    item;
    xing_tag_t                  tag;
    tag.bcn   = BCN_W'($urandom);
    tag.orbit = $urandom;
    tag.seq   = SEQ_W'($urandom);
    for (int eta = 0; eta < ETA; eta++) item.towers[eta] = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      if (fail_mask[l]) failed_lanes++;
      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        frame[w][l] = {$urandom, $urandom};
        for (int s = 0; s < TOWERS_PER_WORD; s++) begin
          int t;
          int raw_em;
          int raw_had;
          int eta;
          int phi;
          raw_em                             = random_raw();
          raw_had                            = random_raw();
          frame[w][l][SLOT_W*s+:RAW_W]       = RAW_W'(raw_em);
          frame[w][l][SLOT_W*s+RAW_W+:RAW_W] = RAW_W'(raw_had);
          t                                  = 27 * l + 3 * w + s;
          if (t >= NUM_TOWERS) continue;
          eta = t % ETA;
          phi = t / ETA;
          tally(raw_em, active_m[t][0]);
          tally(raw_had, active_m[t][1]);
          if (active_m[t][0][28] != active_m[t][1][28]) one_mask++;
          if (active_m[t][0][28] && active_m[t][1][28]) both_mask++;
          if (!fail_mask[l]) begin
            item.towers[eta][phi].em    = ET_W'(calibrate(raw_em, active_m[t][0]));
            item.towers[eta][phi].had   = ET_W'(calibrate(raw_had, active_m[t][1]));
            item.towers[eta][phi].valid = !(active_m[t][0][28] && active_m[t][1][28]);
          end
        end
      end
    end
    item.tag  = tag;
    item.fail = fail_mask;
    for (int w = 0; w < WORDS_PER_FRAME; w++) begin
      @(negedge clk);
      align_valid = 1'b1;
      align_word  = WORD_IDX_W'(w);
      align_last  = (w == WORDS_PER_FRAME - 1);
      align_data  = frame[w];
      // Tag and mask are only valid with the last word
      align_fail  = (w == WORDS_PER_FRAME - 1) ? fail_mask : lane_mask_t'({$urandom, $urandom});
      align_tag   = (w == WORDS_PER_FRAME - 1) ? tag : xing_tag_t'({$urandom, $urandom});
      if (w == WORDS_PER_FRAME - 1) begin
        item.load_cycle = cycle + CAL_LATENCY;
        cal_queue.push_back(item);
        stream_queue.push_back(item);
      end
    end
    if (back_to_back) return;
    @(negedge clk);
    align_valid = 1'b0;
    align_last  = 1'b0;
    align_word  = WORD_IDX_W'($urandom);
    align_data  = {NUM_LANES{$urandom, $urandom}};
    repeat (idle_after) @(negedge clk);
  endtask

  function automatic lane_mask_t random_fail_mask();
    lane_mask_t mask;
    for (int l = 0; l < NUM_LANES; l++) mask[l] = ($urandom_range(0, 7) == 0);
    return mask;
  endfunction

  // --------------------------------------------------------------------------
  // Stream register checker
  // --------------------------------------------------------------------------
  tower_array_t held;
  logic         held_known = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      held_known = 1'b0;
    end else if (tower_valid) begin
      expect_t item;
      int      bad;
      loads_seen++;
      if (cal_queue.size() == 0) begin
        fail("tower_valid_o without a crossing");
      end else begin
        item = cal_queue.pop_front();
        checks++;
        if (cycle != item.load_cycle) begin
          fail($sformatf("stream load at cycle %0d, expected %0d", cycle, item.load_cycle));
        end
        if (tower_tag != item.tag) fail("tower_tag_o differs");
        if (tower_fail != item.fail) fail("tower_fail_o differs");
        bad = 0;
        for (int eta = 0; eta < ETA; eta++) begin
          for (int phi = 0; phi < PHI; phi++) begin
            if (towers[eta][phi] != item.towers[eta][phi]) begin
              bad++;
              if (bad <= 4) begin
                fail($sformatf(
                     "tower eta %0d phi %0d: got v%0d em %0d had %0d, expected v%0d em %0d had %0d",
                     eta,
                     phi,
                     towers[eta][phi].valid,
                     towers[eta][phi].em,
                     towers[eta][phi].had,
                     item.towers[eta][phi].valid,
                     item.towers[eta][phi].em,
                     item.towers[eta][phi].had
                     ));
              end
            end
          end
        end
        if (bad > 4) fail($sformatf("%0d towers differ in this crossing", bad));
      end
      held       = towers;
      held_known = 1'b1;
    end else if (held_known && towers != held) begin
      fail("stream register changed between loads");
    end
  end

  // --------------------------------------------------------------------------
  // Row-group checker
  // --------------------------------------------------------------------------
  expect_t     stream_item;
  int          next_group = -1;
  int unsigned first_cycle;

  always @(negedge clk) begin
    if (!rst_n) begin
      next_group = -1;
    end else if (rows_valid) begin
      if (rows_first) begin
        if (next_group != -1) fail("rows_first_o before the flush group");
        if (stream_queue.size() == 0) begin
          fail("rows_first_o without a crossing");
        end else begin
          stream_item = stream_queue.pop_front();
          checks++;
          if (cycle != stream_item.load_cycle + STREAM_LATENCY) begin
            fail($sformatf(
                 "rows_first_o at cycle %0d, expected %0d",
                 cycle,
                 stream_item.load_cycle + STREAM_LATENCY
                 ));
          end
        end
        next_group  = 0;
        first_cycle = cycle;
      end
      if (next_group < 0) begin
        fail("row group outside a crossing");
      end else begin
        if (cycle != first_cycle + next_group) fail("row groups not on consecutive cycles");
        if (rows_group != GROUP_W'(next_group)) begin
          fail($sformatf("rows_group_o %0d, expected %0d", rows_group, next_group));
        end
        if (rows_first != (next_group == 0)) fail("rows_first_o on the wrong group");
        if (rows_flush != (next_group == NUM_GROUPS)) fail("rows_flush_o on the wrong group");
        if (rows_tag != stream_item.tag) fail("rows_tag_o not held");
        if (rows_fail != stream_item.fail) fail("rows_fail_o not held");
        for (int i = 0; i < ROWS_PER_GROUP; i++) begin
          tower_row_t expected_row;
          expected_row = (next_group == NUM_GROUPS) ? '0 :
              stream_item.towers[ROWS_PER_GROUP*next_group+i];
          if (rows[i] != expected_row) begin
            fail($sformatf("group %0d row %0d differs", next_group, i));
          end
        end
        if (next_group == NUM_GROUPS) begin
          next_group = -1;
          streams_seen++;
        end else begin
          next_group++;
        end
      end
    end else if (next_group >= 0) begin
      fail("row-group stream stopped early");
      next_group = -1;
    end
  end

  // --------------------------------------------------------------------------
  // Reset helpers
  // --------------------------------------------------------------------------
  task automatic idle_inputs();
    align_valid = 1'b0;
    align_last  = 1'b0;
    align_word  = '0;
    align_data  = '0;
    align_fail  = '0;
    align_tag   = '0;
    cfg_commit  = 1'b0;
    bus_if.req  = '0;
  endtask

  task automatic drain();
    repeat (CAL_LATENCY + NUM_GROUPS + 4) @(posedge clk);
    if (cal_queue.size() != 0) fail($sformatf("%0d stream loads missing", cal_queue.size()));
    if (stream_queue.size() != 0) fail($sformatf("%0d row streams missing", stream_queue.size()));
    cal_queue.delete();
    stream_queue.delete();
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    logic        [31:0] rdata;
    logic               error;
    logic               answered;
    int unsigned        first_start;
    idle_inputs();
    model_reset();
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Reset values, then the default calibration
    for (int k = 0; k < 16; k++) cal_read_check($urandom_range(0, NUM_TOWERS - 1), k % 2);
    cal_read_check(NUM_TOWERS - 1, 1);
    if (u_cal.tower_valid_o || u_stream.rows_valid_o) fail("outputs active after reset");
    for (int eta = 0; eta < ETA; eta++) begin
      for (int phi = 0; phi < PHI; phi++) begin
        if (towers[eta][phi].valid) fail("valid tower before the first crossing");
      end
    end
    send_crossing('0, 0);
    send_crossing(random_fail_mask(), 2);
    drain();

    // Range decode
    expect_error(1'b0, cal_addr(NUM_TOWERS, 0));
    expect_error(1'b1, cal_addr(NUM_TOWERS, 1));
    expect_error(1'b0, CAL_END);
    expect_error(1'b1, CAL_END - 20'h3);
    expect_silence(1'b0, CAL_BASE - 20'h4);
    expect_silence(1'b1, CAL_END + 20'h1);
    expect_silence(1'b0, TRIG_BASE);
    expect_silence(1'b1, HT_THRESHOLD_ADDR);
    cal_read_check(NUM_TOWERS - 1, 1);

    // Byte address bits are ignored
    cal_write(5, 1, 32'hFFFF_FFFF, 4'hF);
    bus_access(1'b0, cal_addr(5, 1) + 20'h3, '0, 4'h0, rdata, error, answered);
    checks++;
    if (!answered || error || rdata != CAL_FIELDS) fail("low address bits not ignored");

    // Program every word, shadow only
    program_all(1'b0);
    for (int k = 0; k < 200; k++) cal_read_check($urandom_range(0, NUM_TOWERS - 1), k % 2);
    send_crossing(random_fail_mask(), 0);
    send_crossing('0, 0);
    drain();

    // Copy to active
    commit();
    for (int x = 0; x < RANDOM_XINGS; x++) begin
      send_crossing(random_fail_mask(), $urandom_range(0, 1) ? 0 : $urandom_range(0, 20));
    end
    send_crossing('1, 0);
    send_crossing('0, 0);
    drain();

    // Partial strobes, then a second table
    program_all(1'b1);
    for (int t = 0; t < NUM_TOWERS; t++) cal_read_check(t, $urandom_range(0, 1));
    send_crossing(random_fail_mask(), 0);
    commit();
    for (int x = 0; x < RANDOM_XINGS; x++) send_crossing(random_fail_mask(), 0);
    drain();

    // Crossings on consecutive nine-cycle slots, with no idle cycle between
    // word 8 of one and word 0 of the next
    for (int x = 0; x < CHAINED_XINGS; x++) begin
      send_crossing(random_fail_mask(), 0, x < CHAINED_XINGS - 1);
    end
    drain();

    // Writes on and just before the commit edge, in the first, a middle and
    // the last bank
    commit_edge_case(0);
    commit_edge_case($urandom_range(1, NUM_TOWERS - 2));
    commit_edge_case(NUM_TOWERS - 1);

    // Reset in mid-crossing, then an access in the first cycle after it
    fork
      send_crossing(random_fail_mask(), 0);
      begin
        repeat (5) @(negedge clk);
        rst_n = 1'b0;
      end
    join
    idle_inputs();
    model_reset();
    cal_queue.delete();
    stream_queue.delete();
    repeat (3) @(negedge clk);
    rst_n            = 1'b1;
    first_start      = rsp_count;
    bus_if.req.valid = 1'b1;
    bus_if.req.write = 1'b0;
    bus_if.req.addr  = cal_addr(7, 0);
    bus_if.req.strb  = 4'hF;
    @(negedge clk);
    bus_if.req.valid = 1'b0;
    repeat (RSP_TIMEOUT) @(negedge clk);
    bus_if.req = '0;
    checks++;
    if (rsp_count != first_start + 1) fail("first access after reset not answered once");
    for (int eta = 0; eta < ETA; eta++) begin
      for (int phi = 0; phi < PHI; phi++) begin
        if (towers[eta][phi].valid) fail("valid tower after reset");
      end
    end
    cal_read_check(7, 0);
    cal_read_check(NUM_TOWERS - 1, 1);
    send_crossing(random_fail_mask(), 0);
    send_crossing('0, 0);
    drain();

    // Results
    $display("checks %0d, stream loads %0d, row streams %0d", checks, loads_seen, streams_seen);
    $display("cases: saturated %0d, pedestal above raw %0d, gain above unity %0d, clamped %0d",
             sat_inputs, ped_above_raw, high_gain, clamped);
    $display("cases: noise cut %0d, one layer masked %0d, both masked %0d, failed lanes %0d",
             noise_cut, one_mask, both_mask, failed_lanes);
    if (sat_inputs == 0 || ped_above_raw == 0 || high_gain == 0 || clamped == 0 ||
        noise_cut == 0 || one_mask == 0 || both_mask == 0 || failed_lanes == 0) begin
      fail("a required case was not exercised");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
