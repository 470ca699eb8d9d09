// ============================================================================
// tb_spy.sv : dbk_spy unit testbench
// ============================================================================

`timescale 1ps / 1ps

module tb_spy;
  import dbk_pkg::*;
  import dbk_reg_pkg::*;

  localparam int CLK_HALF_PS = 1389;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int BUS_TIMEOUT = 100;
  localparam int IN_ENTRIES = 16;
  localparam int OUT_ENTRIES = 32;
  localparam int IN_ROWS = IN_ENTRIES * WORDS_PER_FRAME;
  localparam int OUT_ROWS = OUT_ENTRIES * WORDS_PER_FRAME;
  localparam int IN_WIDTH = NUM_LANES * WORD_W;
  localparam int OUT_WIDTH = NUM_OUT_LANES * WORD_W;
  localparam int IN_BUS_WORDS = IN_WIDTH / 32;
  localparam int OUT_BUS_WORDS = OUT_WIDTH / 32;

  // Stream phases relative to phase 0
  localparam int ALIGN_PHASE = 3;
  localparam int OUT_PHASE = 6;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(CLK_HALF_PS) clk = !clk;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic                           align_valid;
  logic       [   WORD_IDX_W-1:0] align_word;
  logic                           align_last;
  lane_word_t [    NUM_LANES-1:0] align_data;
  lane_mask_t                     align_fail;
  xing_tag_t                      align_tag;
  logic                           out_valid;
  logic                           out_first;
  lane_word_t [NUM_OUT_LANES-1:0] out_data;
  logic                           acc_valid;
  logic                           xing_start;
  logic       [      PHASE_W-1:0] phase;
  reg_req_t                       reg_req;
  reg_rsp_t                       reg_rsp;
  logic                           pb_active;
  logic       [    NUM_LANES-1:0] pb_valid;
  lane_word_t [    NUM_LANES-1:0] pb_data;
  logic                           pb_bcn_valid;
  logic       [              7:0] pb_bcn;

  dbk_spy u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .align_valid_i (align_valid),
      .align_word_i  (align_word),
      .align_last_i  (align_last),
      .align_data_i  (align_data),
      .align_fail_i  (align_fail),
      .align_tag_i   (align_tag),
      .out_valid_i   (out_valid),
      .out_first_i   (out_first),
      .out_data_i    (out_data),
      .acc_valid_i   (acc_valid),
      .xing_start_i  (xing_start),
      .phase_i       (phase),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (reg_rsp),
      .pb_active_o   (pb_active),
      .pb_valid_o    (pb_valid),
      .pb_data_o     (pb_data),
      .pb_bcn_valid_o(pb_bcn_valid),
      .pb_bcn_o      (pb_bcn)
  );

  // --------------------------------------------------------------------------
  // Error accounting
  // --------------------------------------------------------------------------
  int     errors = 0;
  int     checks = 0;
  longint cycle = 0;

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR t=%0t cycle=%0d: %s", $time, cycle, msg);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // --------------------------------------------------------------------------
  // Stream contents, a function of crossing, word and lane
  // --------------------------------------------------------------------------
  function automatic lane_word_t in_word(input int crossing, input int word, input int lane);
    logic [31:0] mix;
    mix = (32'(crossing) * 32'h9E37_79B1) ^ (32'(word) << 20) ^ (32'(lane) * 32'h85EB_CA77);
    return {16'(crossing), 8'(word), 8'(lane), mix};
  endfunction

  function automatic logic [IN_WIDTH-1:0] in_row(input int crossing, input int word);
    for (int l = 0; l < NUM_LANES; l++) in_row[l*WORD_W+:WORD_W] = in_word(crossing, word, l);
  endfunction

  function automatic bit in_failed(input int crossing);
    return (crossing % 23) == 11;
  endfunction

  function automatic int in_bcn(input int crossing);
    return (crossing * 7) % 4096;
  endfunction

  function automatic bit out_failed(input int crossing);
    return (crossing % 19) == 5;
  endfunction

  function automatic int out_bcn(input int crossing);
    return (crossing * 5 + 3) % 4096;
  endfunction

  function automatic logic [OUT_WIDTH-1:0] out_row(input int crossing, input int word);
    for (int l = 0; l < NUM_OUT_LANES; l++) begin
      out_row[l*WORD_W+:WORD_W] = in_word(crossing + 100000, word, l) ^ 64'h5A5A_0000_0000_0000;
    end
    if (word == 0) begin
      out_row[49:38] = 12'(out_bcn(crossing));
      out_row[5]     = out_failed(crossing);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus: phase, aligned words, output words
  // --------------------------------------------------------------------------
  bit align_on = 1'b1;
  bit manual_align = 1'b0;
  bit out_on = 1'b1;
  bit accept_next = 1'b0;
  longint accept_cycles[$];

  // Values for cycle n are driven at the edge that starts it
  always @(posedge clk) begin
    longint n;
    int     a;
    int     k;
    int     o;
    cycle <= cycle + 1;
    n = cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ERROR: cycle watchdog expired");
      $display("TEST FAILED");
      $finish;
    end

    phase      <= PHASE_W'(n % CROSSING_CYCLES);
    xing_start <= (n % CROSSING_CYCLES) == 0;
    acc_valid  <= 1'b0;
    if ((n % CROSSING_CYCLES) == 0 && accept_next) begin
      acc_valid <= 1'b1;
      accept_next = 1'b0;
      accept_cycles.push_back(n);
    end

    a = int'((n - ALIGN_PHASE) % CROSSING_CYCLES);
    k = int'((n - ALIGN_PHASE) / CROSSING_CYCLES);
    if (!manual_align) begin
      align_valid <= align_on && n >= ALIGN_PHASE;
      align_word <= WORD_IDX_W'(a);
      align_last <= align_on && n >= ALIGN_PHASE && a == WORDS_PER_FRAME - 1;
      align_data <= in_row(k, a);
      align_fail <= (a == WORDS_PER_FRAME - 1 && in_failed(
          k
      )) ? lane_mask_t'(1) << (n % NUM_LANES) : '0;
      align_tag <= '{bcn: BCN_W'(in_bcn(k)), default: '0};
    end

    o = int'((n - OUT_PHASE) % CROSSING_CYCLES);
    out_valid <= out_on && n >= OUT_PHASE;
    out_first <= out_on && n >= OUT_PHASE && o == 0;
    out_data  <= out_row(int'((n - OUT_PHASE) / CROSSING_CYCLES), o);
  end

  // --------------------------------------------------------------------------
  // Register bus master
  // --------------------------------------------------------------------------
  logic   [31:0] bus_rdata;
  bit            bus_err;
  longint        bus_cycle;
  bit            bus_waiting = 1'b0;

  initial reg_req = '0;

  always @(posedge clk) begin
    if (reg_rsp.ready && !bus_waiting) fail("response without a request");
  end

  task automatic bus(input bit write, input logic [19:0] addr, input logic [31:0] data,
                     input logic [3:0] strb = 4'hF);
    int wait_cycles;
    @(posedge clk);
    reg_req <= '{
        valid: 1'b1,
        write: write,
        addr: addr,
        wdata: data,
        strb: write ? strb : 4'h0
    };
    bus_waiting = 1;
    @(posedge clk);
    bus_cycle = cycle;
    reg_req.valid <= 1'b0;
    wait_cycles = 0;
    while (!reg_rsp.ready) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > BUS_TIMEOUT) begin
        fail($sformatf("no response to %05h", addr));
        $display("TEST FAILED");
        $finish;
      end
    end
    bus_rdata = reg_rsp.rdata;
    bus_err   = reg_rsp.error;
    @(posedge clk);
    bus_waiting = 0;
  endtask

  task automatic write_ok(input logic [19:0] addr, input logic [31:0] data, input bit exp_err = 0,
                          input logic [3:0] strb = 4'hF);
    bus(1'b1, addr, data, strb);
    check(bus_err == exp_err, $sformatf(
          "write %05h = %08h: error %0b, expected %0b", addr, data, bus_err, exp_err));
  endtask

  task automatic read_expect(input logic [19:0] addr, input logic [31:0] value);
    bus(1'b0, addr, '0);
    check(!bus_err && bus_rdata === value, $sformatf(
          "read %05h = %08h err %0b, expected %08h", addr, bus_rdata, bus_err, value));
  endtask

  task automatic read_refused(input logic [19:0] addr);
    bus(1'b0, addr, '0);
    check(bus_err && bus_rdata == '0, $sformatf("read %05h not refused", addr));
  endtask

  function automatic logic [19:0] in_addr(input int row, input int word);
    return IN_SPY_BASE + 20'(row) * IN_SPY_STRIDE + 20'(4 * word);
  endfunction

  function automatic logic [19:0] out_addr(input int row, input int word);
    return OUT_SPY_BASE + 20'(row) * OUT_SPY_STRIDE + 20'(4 * word);
  endfunction

  // --------------------------------------------------------------------------
  // Expected RAM contents
  // --------------------------------------------------------------------------
  logic [ IN_WIDTH-1:0] model_in [ IN_ROWS];
  bit                   known_in [ IN_ROWS];
  logic [OUT_WIDTH-1:0] model_out[OUT_ROWS];
  bit                   known_out[OUT_ROWS];

  typedef struct {
    bit on_accept;
    bit on_fail;
    bit on_bcn;
    int post;
    int bcn;
  } trig_cfg_t;

  // Expected outcome of one arming, from the stream functions
  task automatic predict(input bit output_spy, input longint arm_cycle, input trig_cfg_t cfg,
                         input longint command_cycle, output int first, output int last);
    int entries;
    int trigger;
    int phase0;
    entries = output_spy ? OUT_ENTRIES : IN_ENTRIES;
    phase0  = output_spy ? OUT_PHASE : ALIGN_PHASE;
    first   = int'((arm_cycle - phase0) / CROSSING_CYCLES) + 1;
    trigger = -1;
    for (int k = first; trigger < 0; k++) begin
      longint last_word_cycle;
      last_word_cycle = phase0 + longint'(k) * CROSSING_CYCLES + WORDS_PER_FRAME - 1;
      if (command_cycle >= 0 && command_cycle <= last_word_cycle) trigger = k;
      if (cfg.on_accept) begin
        foreach (accept_cycles[i]) begin
          if (accept_cycles[i] > arm_cycle && accept_cycles[i] <= last_word_cycle) trigger = k;
        end
      end
      if (cfg.on_fail && (output_spy ? out_failed(k) : in_failed(k))) trigger = k;
      if (cfg.on_bcn && (output_spy ? out_bcn(k) : in_bcn(k)) == cfg.bcn) trigger = k;
      if (k > first + 5000) begin
        fail("prediction found no trigger");
        trigger = k;
      end
    end
    last = trigger + cfg.post;
    for (int k = (last - entries + 1 > first) ? last - entries + 1 : first; k <= last; k++) begin
      int entry;
      entry = (k - first) % entries;
      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        if (output_spy) begin
          model_out[entry*WORDS_PER_FRAME+w] = out_row(k, w);
          known_out[entry*WORDS_PER_FRAME+w] = 1;
        end else begin
          model_in[entry*WORDS_PER_FRAME+w] = in_row(k, w);
          known_in[entry*WORDS_PER_FRAME+w] = 1;
        end
      end
    end
  endtask

  task automatic wait_stopped(input int armed_bit);
    int polls;
    polls = 0;
    do begin
      bus(1'b0, SPY_STATUS_ADDR, '0);
      polls++;
      if (polls > 20000) begin
        fail("spy never stopped");
        return;
      end
    end while (bus_rdata[armed_bit]);
  endtask

  task automatic check_in_rows(input int stride);
    for (int r = 0; r < IN_ROWS; r++) begin
      if (!known_in[r]) continue;
      for (int k = (r % stride); k < IN_BUS_WORDS; k += stride) begin
        read_expect(in_addr(r, k), model_in[r][k*32+:32]);
      end
    end
  endtask

  task automatic check_out_rows();
    for (int r = 0; r < OUT_ROWS; r++) begin
      if (!known_out[r]) continue;
      for (int k = 0; k < OUT_BUS_WORDS; k++) read_expect(out_addr(r, k), model_out[r][k*32+:32]);
    end
  endtask

  function automatic logic [31:0] cfg_word(input trig_cfg_t cfg);
    return {4'b0, 12'(cfg.bcn), 7'b0, 5'(cfg.post), 1'b0, cfg.on_bcn, cfg.on_fail, cfg.on_accept};
  endfunction

  // One arming of a spy, with its trigger
  task automatic capture(input bit output_spy, input trig_cfg_t cfg, input bit command,
                         input bit accept, input int delay, input int arm_word = -1);
    longint        arm_cycle;
    longint        command_cycle;
    int            first;
    int            last;
    int            count;
    int            entries;
    int            armed_bit;
    logic   [31:0] status;
    entries   = output_spy ? OUT_ENTRIES : IN_ENTRIES;
    armed_bit = output_spy ? 8 : 0;
    write_ok(output_spy ? OUT_SPY_CONFIG_ADDR : IN_SPY_CONFIG_ADDR, cfg_word(cfg));
    accept_cycles.delete();
    // The arm request then lands on word arm_word of the recorded stream
    if (arm_word >= 0) begin
      do @(negedge clk);
      while (int'((cycle - (output_spy ? OUT_PHASE : ALIGN_PHASE)) % CROSSING_CYCLES) !=
             (arm_word + CROSSING_CYCLES - 1) % CROSSING_CYCLES);
    end
    write_ok(SPY_CONTROL_ADDR, output_spy ? 32'h4 : 32'h1);
    arm_cycle = bus_cycle;
    bus(1'b0, SPY_STATUS_ADDR, '0);
    check(bus_rdata[armed_bit] && !bus_rdata[armed_bit+1], "spy not armed");
    repeat (delay) @(posedge clk);
    command_cycle = -1;
    if (accept) begin
      accept_next = 1;
      while (accept_next) @(posedge clk);
    end
    if (command) begin
      write_ok(SPY_CONTROL_ADDR, output_spy ? 32'h8 : 32'h2);
      command_cycle = bus_cycle;
    end
    predict(output_spy, arm_cycle, cfg, command_cycle, first, last);
    wait_stopped(armed_bit);
    count  = last - first + 1;
    status = bus_rdata;
    check(status[armed_bit+1], "spy not triggered");
    if (output_spy) begin
      check(int'(status[28:24]) == ((count >= entries) ? count % entries : 0), $sformatf(
            "out oldest entry %0d, recorded %0d", status[28:24], count));
    end else begin
      check(int'(status[19:16]) == ((count >= entries) ? count % entries : 0), $sformatf(
            "in oldest entry %0d, recorded %0d", status[19:16], count));
    end
  endtask

  // --------------------------------------------------------------------------
  // Playback monitor
  // --------------------------------------------------------------------------
  bit     pb_expected = 1'b0;
  longint pb_first_start;
  longint pb_stop_cycle = -1;
  int     pb_bcn_seen;
  int     pb_slots;
  int     pb_words;

  always @(posedge clk) begin
    longint n;
    n = cycle;  // cycle whose values are sampled at this edge
    if (pb_expected && n > pb_first_start) begin
      longint rel;
      int     slot;
      int     word;
      int     entry;
      rel   = n - pb_first_start - 1;
      slot  = int'(rel / CROSSING_CYCLES);
      word  = int'(rel % CROSSING_CYCLES);
      entry = slot % IN_ENTRIES;
      if (pb_stop_cycle < 0 || n <= pb_stop_cycle) begin
        checks++;
        if (!pb_active || pb_valid !== '1) fail("playback word not valid");
        else if (known_in[entry*WORDS_PER_FRAME+word] &&
                 pb_data !== model_in[entry*WORDS_PER_FRAME+word]) begin
          fail($sformatf("playback slot %0d word %0d differs", slot, word));
        end
        pb_words++;
        if (pb_bcn_valid) begin
          logic [7:0] expect_bcn;
          expect_bcn = {
            model_in[entry*WORDS_PER_FRAME+3][63:60], model_in[entry*WORDS_PER_FRAME+4][63:60]
          };
          pb_bcn_seen++;
          if (word < 1 || word > 7) fail($sformatf("pb_bcn_valid at word %0d of the slot", word));
          if (known_in[entry*WORDS_PER_FRAME+3] && known_in[entry*WORDS_PER_FRAME+4] &&
              pb_bcn !== expect_bcn)
            fail($sformatf("pb_bcn %02h, expected %02h", pb_bcn, expect_bcn));
        end
        if (word == WORDS_PER_FRAME - 1) begin
          if (pb_bcn_seen != 1) fail($sformatf("%0d pb_bcn pulses in slot %0d", pb_bcn_seen, slot));
          pb_bcn_seen = 0;
          pb_slots++;
        end
      end else if (n > pb_stop_cycle + 1) begin
        if (pb_active || pb_valid != '0) fail("playback active after it was disabled");
      end
    end else if (!pb_expected || n <= pb_first_start) begin
      if (rst_n && (pb_active || pb_valid != '0 || pb_bcn_valid)) begin
        if (!(pb_stop_cycle >= 0 && n <= pb_stop_cycle + 1))
          fail("playback output while not playing");
      end
    end
  end

  // --------------------------------------------------------------------------
  // Test cases
  // --------------------------------------------------------------------------
  task automatic test_registers();
    $display("-- control registers");
    read_expect(SPY_STATUS_ADDR, 32'h0);
    read_expect(PLAYBACK_ADDR, 32'h0);
    read_expect(SPY_CONTROL_ADDR, 32'h0);
    write_ok(IN_SPY_CONFIG_ADDR, 32'hFFFF_FFFF);
    read_expect(IN_SPY_CONFIG_ADDR, 32'h0FFF_00F7);
    write_ok(OUT_SPY_CONFIG_ADDR, 32'hFFFF_FFFF);
    read_expect(OUT_SPY_CONFIG_ADDR, 32'h0FFF_01F7);
    write_ok(OUT_SPY_CONFIG_ADDR, 32'h0000_0000, 0, 4'b0100);
    read_expect(OUT_SPY_CONFIG_ADDR, 32'h0F00_01F7);
    write_ok(IN_SPY_CONFIG_ADDR, 32'h0);
    write_ok(OUT_SPY_CONFIG_ADDR, 32'h0);
    write_ok(SPY_STATUS_ADDR, 32'h1, 1);
    write_ok(20'h00214, 32'h1, 1);
    read_refused(20'h002FC);
    read_refused(in_addr(IN_ROWS, 0));
    read_refused(in_addr(0, IN_BUS_WORDS));
    read_refused(in_addr(255, 127));
    read_refused(out_addr(OUT_ROWS, 0));
    read_refused(out_addr(511, 7));
  endtask

  task automatic test_window_writes();
    logic [31:0] value;
    $display("-- window writes are read-modify-writes of one word");
    for (int r = 0; r < IN_ROWS; r += 13) begin
      for (int k = 0; k < IN_BUS_WORDS; k += 7) begin
        value = $urandom();
        write_ok(in_addr(r, k), value);
        if (known_in[r]) model_in[r][k*32+:32] = value;
      end
    end
    for (int r = 1; r < OUT_ROWS; r += 29) begin
      value = $urandom();
      write_ok(out_addr(r, 3), value, 0, 4'b1010);
      if (known_out[r]) begin
        model_out[r][3*32+8+:8]  = value[15:8];
        model_out[r][3*32+24+:8] = value[31:24];
      end
    end
    check_in_rows(5);
    check_out_rows();
  endtask

  // A row the model does not know is first filled word by word
  task automatic fill_in_row(input int row);
    logic [31:0] value;
    for (int k = 0; k < IN_BUS_WORDS; k++) begin
      value = $urandom();
      write_ok(in_addr(row, k), value);
      model_in[row][k*32+:32] = value;
    end
    known_in[row] = 1;
  endtask

  task automatic fill_out_row(input int row);
    logic [31:0] value;
    for (int k = 0; k < OUT_BUS_WORDS; k++) begin
      value = $urandom();
      write_ok(out_addr(row, k), value);
      model_out[row][k*32+:32] = value;
    end
    known_out[row] = 1;
  endtask

  function automatic logic [31:0] merge_strobes(input logic [31:0] old_value,
                                                input logic [31:0] value, input logic [3:0] strb);
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) old_value[b*8+:8] = value[b*8+:8];
    end
    return old_value;
  endfunction

  // One word written, then every word of its row read back
  task automatic test_single_word_writes(input string label);
    int          in_rows       [3];
    int          in_words      [3];
    int          out_rows      [3];
    int          out_words     [3];
    logic [ 3:0] strobes       [3];
    logic [31:0] value;
    int          errors_before;
    $display("-- single word writes leave the rest of the row, %s", label);
    in_rows = '{0, 76, IN_ROWS - 1};
    in_words = '{0, 37, IN_BUS_WORDS - 1};
    out_rows = '{3, 150, OUT_ROWS - 1};
    out_words = '{7, 0, 4};
    strobes = '{4'hF, 4'b0110, 4'hF};
    errors_before = errors;

    for (int i = 0; i < 3; i++) begin
      if (!known_in[in_rows[i]]) fill_in_row(in_rows[i]);
      value = $urandom();
      write_ok(in_addr(in_rows[i], in_words[i]), value, 0, strobes[i]);
      model_in[in_rows[i]][in_words[i]*32+:32] =
          merge_strobes(model_in[in_rows[i]][in_words[i]*32+:32], value, strobes[i]);
      for (int k = 0; k < IN_BUS_WORDS; k++) begin
        read_expect(in_addr(in_rows[i], k), model_in[in_rows[i]][k*32+:32]);
      end
    end

    for (int i = 0; i < 3; i++) begin
      if (!known_out[out_rows[i]]) fill_out_row(out_rows[i]);
      value = $urandom();
      write_ok(out_addr(out_rows[i], out_words[i]), value, 0, strobes[i]);
      model_out[out_rows[i]][out_words[i]*32+:32] =
          merge_strobes(model_out[out_rows[i]][out_words[i]*32+:32], value, strobes[i]);
      for (int k = 0; k < OUT_BUS_WORDS; k++) begin
        read_expect(out_addr(out_rows[i], k), model_out[out_rows[i]][k*32+:32]);
      end
    end

    check(errors == errors_before, $sformatf(
          "single word writes, %s: %0d words differ", label, errors - errors_before));
  endtask

  task automatic test_conflicts();
    logic [IN_WIDTH-1:0] saved;
    $display("-- access conflicts");

    // Input spy armed: window and playback refused
    write_ok(IN_SPY_CONFIG_ADDR, 32'h0);
    write_ok(SPY_CONTROL_ADDR, 32'h1);
    read_refused(in_addr(0, 0));
    write_ok(in_addr(0, 0), 32'hDEAD_BEEF, 1);
    write_ok(PLAYBACK_ADDR, 32'h1, 1);
    read_expect(PLAYBACK_ADDR, 32'h0);
    write_ok(SPY_CONTROL_ADDR, 32'h2);
    wait_stopped(0);
    for (int r = 0; r < IN_ROWS; r++) known_in[r] = 0;

    // Output spy armed: its window refused, input window free
    write_ok(OUT_SPY_CONFIG_ADDR, 32'h0000_01F0);
    write_ok(SPY_CONTROL_ADDR, 32'h4);
    read_refused(out_addr(5, 1));
    write_ok(out_addr(5, 1), 32'hDEAD_BEEF, 1);
    write_ok(in_addr(7, 2), 32'h1234_5678);
    read_expect(in_addr(7, 2), 32'h1234_5678);
    write_ok(SPY_CONTROL_ADDR, 32'h8);
    wait_stopped(8);

    // Playback on: input arm and input window refused
    playback_on();
    write_ok(SPY_CONTROL_ADDR, 32'h1, 1);
    write_ok(SPY_CONTROL_ADDR, 32'h5, 1);
    bus(1'b0, SPY_STATUS_ADDR, '0);
    check(bus_rdata[3] && !bus_rdata[0] && !bus_rdata[8], "refused arm changed the spy state");
    read_refused(in_addr(7, 2));
    write_ok(in_addr(7, 2), 32'hDEAD_BEEF, 1);
    write_ok(SPY_CONTROL_ADDR, 32'h4);
    write_ok(SPY_CONTROL_ADDR, 32'h8);
    wait_stopped(8);
    playback_off();
    read_expect(in_addr(7, 2), 32'h1234_5678);
  endtask

  // The first played crossing is the first one that starts after the write
  task automatic playback_on();
    pb_bcn_seen = 0;
    write_ok(PLAYBACK_ADDR, 32'h1);
    pb_first_start = bus_cycle + 1;
    while (pb_first_start % CROSSING_CYCLES != 0) pb_first_start++;
    pb_stop_cycle = -1;
    pb_expected   = 1;
  endtask

  task automatic playback_off();
    write_ok(PLAYBACK_ADDR, 32'h0);
    pb_stop_cycle = bus_cycle;
    repeat (CROSSING_CYCLES * 2) @(posedge clk);
    pb_expected   = 0;
    pb_stop_cycle = -1;
  endtask

  task automatic test_playback();
    $display("-- playback words and crossing numbers");

    // Distinct overhead nibbles in words 2 to 5 of lane 0 of every entry
    for (int e = 0; e < IN_ENTRIES; e++) begin
      for (int w = 2; w <= 5; w++) begin
        logic [31:0] value;
        value = {4'(e * 5 + w * 3), 28'($urandom())};
        write_ok(in_addr(e * WORDS_PER_FRAME + w, 1), value);
        model_in[e*WORDS_PER_FRAME+w][63:32] = value;
      end
    end
    pb_slots = 0;
    pb_words = 0;
    playback_on();
    read_expect(PLAYBACK_ADDR, 32'h1);
    bus(1'b0, SPY_STATUS_ADDR, '0);
    check((bus_rdata & 32'h0000_0109) == 32'h8, "SPY_STATUS does not show playback alone");
    repeat (CROSSING_CYCLES * 40) @(posedge clk);
    playback_off();
    check(pb_slots >= 38, $sformatf("only %0d playback slots checked", pb_slots));
  endtask

  // Words 0 to count-1 of one crossing, as the aligner sends them
  task automatic send_crossing(input int crossing, input int count);
    for (int w = 0; w < count; w++) begin
      @(posedge clk);
      align_valid <= 1'b1;
      align_word  <= WORD_IDX_W'(w);
      align_last  <= (w == WORDS_PER_FRAME - 1);
      align_data  <= in_row(crossing, w);
      align_fail  <= '0;
      align_tag   <= '{bcn: BCN_W'(in_bcn(crossing)), default: '0};
    end
  endtask

  task automatic align_idle(input int cycles);
    @(posedge clk);
    align_valid <= 1'b0;
    align_last  <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // A crossing that starts early cuts the word sequence of the one before
  task automatic test_restarted_crossing();
    logic [31:0] data;
    $display("-- input spy with a restarted word sequence");
    @(posedge clk);
    manual_align = 1;
    align_idle(3);
    write_ok(IN_SPY_CONFIG_ADDR, 32'h0000_0020);
    fork
      write_ok(SPY_CONTROL_ADDR, 32'h3);
      begin
        repeat (4) @(posedge clk);
        send_crossing(50000, 5);
        send_crossing(50001, WORDS_PER_FRAME);
        send_crossing(50002, WORDS_PER_FRAME);
        align_idle(4);
        send_crossing(50003, WORDS_PER_FRAME);
        align_idle(4);
        send_crossing(50004, WORDS_PER_FRAME);
        align_idle(4);
      end
    join
    bus(1'b0, SPY_STATUS_ADDR, '0);
    check(!bus_rdata[0] && bus_rdata[1] && bus_rdata[19:16] == 0, $sformatf(
          "SPY_STATUS %08h after a restarted crossing", bus_rdata));
    for (int e = 0; e < 3; e++) begin
      for (int w = 0; w < WORDS_PER_FRAME; w++) begin
        model_in[e*WORDS_PER_FRAME+w] = in_row(50001 + e, w);
        known_in[e*WORDS_PER_FRAME+w] = 1;
        read_expect(in_addr(e * WORDS_PER_FRAME + w, 0), model_in[e*WORDS_PER_FRAME+w][31:0]);
        read_expect(in_addr(e * WORDS_PER_FRAME + w, IN_BUS_WORDS - 1),
                    model_in[e*WORDS_PER_FRAME+w][IN_WIDTH-1-:32]);
      end
    end
    data = in_row(50004, 0) [31:0];
    bus(1'b0, in_addr(3 * WORDS_PER_FRAME, 0), '0);
    check(bus_rdata != data, "crossing after the last post-trigger one recorded");
    manual_align = 0;
  endtask

  // Commands and accepts outside an arming belong to no arming, and a re-arm
  // during the post-trigger crossings starts a new one
  task automatic test_arming_rules();
    trig_cfg_t   cfg;
    logic [31:0] status;
    $display("-- triggers outside an arming, re-arming, commands without strobes");

    // Neither stopped spy is armed here
    write_ok(SPY_CONTROL_ADDR, 32'h5, 0, 4'b0000);
    bus(1'b0, SPY_STATUS_ADDR, '0);
    status = bus_rdata;
    check(!status[0] && !status[8], $sformatf("SPY_CONTROL without strobes armed: %08h", status));

    write_ok(IN_SPY_CONFIG_ADDR, 32'h0000_0001);
    write_ok(OUT_SPY_CONFIG_ADDR, 32'h0000_0001);
    write_ok(SPY_CONTROL_ADDR, 32'hA);
    accept_next = 1;
    while (accept_next) @(posedge clk);
    repeat (CROSSING_CYCLES * 2) @(posedge clk);
    bus(1'b0, SPY_STATUS_ADDR, '0);
    check(bus_rdata == status, $sformatf(
          "SPY_STATUS %08h after triggers of stopped spies, was %08h", bus_rdata, status));

    cfg = '{on_accept: 1, on_fail: 0, on_bcn: 1, post: 2, bcn: in_bcn(int'(cycle / 9) + 30)};
    capture(0, cfg, 0, 0, 0);
    check_in_rows(9);
    cfg = '{on_accept: 1, on_fail: 0, on_bcn: 1, post: 3, bcn: out_bcn(int'(cycle / 9) + 40)};
    capture(1, cfg, 0, 0, 0);
    check_out_rows();

    // Armed and triggered in one write, then armed again four crossings later
    cfg = '{on_accept: 0, on_fail: 0, on_bcn: 0, post: 15, bcn: 0};
    write_ok(IN_SPY_CONFIG_ADDR, cfg_word(cfg));
    write_ok(SPY_CONTROL_ADDR, 32'h3);
    repeat (CROSSING_CYCLES * 4) @(posedge clk);
    bus(1'b0, SPY_STATUS_ADDR, '0);
    check(bus_rdata[0] && bus_rdata[1], $sformatf(
          "SPY_STATUS %08h while recording after a trigger", bus_rdata));
    for (int r = 0; r < IN_ROWS; r++) known_in[r] = 0;
    cfg = '{on_accept: 0, on_fail: 0, on_bcn: 1, post: 1, bcn: in_bcn(int'(cycle / 9) + 25)};
    capture(0, cfg, 0, 0, 0, 4);
    check_in_rows(9);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    trig_cfg_t cfg;
    #1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    test_registers();

    $display("-- input spy, command trigger, full ring");
    cfg = '{on_accept: 0, on_fail: 0, on_bcn: 0, post: 15, bcn: 0};
    capture(0, cfg, 1, 0, 40);
    check_in_rows(1);

    $display("-- input spy, accept, lane failure and crossing-number triggers");
    cfg = '{on_accept: 1, on_fail: 0, on_bcn: 0, post: 3, bcn: 0};
    capture(0, cfg, 0, 1, 200);
    check_in_rows(9);
    cfg = '{on_accept: 0, on_fail: 1, on_bcn: 0, post: 7, bcn: 0};
    capture(0, cfg, 0, 0, 0);
    check_in_rows(9);
    cfg = '{on_accept: 0, on_fail: 0, on_bcn: 1, post: 0, bcn: in_bcn(int'(cycle / 9) + 40)};
    capture(0, cfg, 0, 0, 0);
    check_in_rows(9);
    cfg = '{on_accept: 1, on_fail: 1, on_bcn: 0, post: 2, bcn: 0};
    capture(0, cfg, 1, 0, 3);
    check_in_rows(9);

    $display("-- output spy, each trigger source");
    cfg = '{on_accept: 0, on_fail: 0, on_bcn: 0, post: 31, bcn: 0};
    capture(1, cfg, 1, 0, 100);
    check_out_rows();
    cfg = '{on_accept: 1, on_fail: 0, on_bcn: 0, post: 5, bcn: 0};
    capture(1, cfg, 0, 1, 50);
    cfg = '{on_accept: 0, on_fail: 1, on_bcn: 0, post: 12, bcn: 0};
    capture(1, cfg, 0, 0, 0);
    cfg = '{on_accept: 0, on_fail: 0, on_bcn: 1, post: 1, bcn: out_bcn(int'(cycle / 9) + 60)};
    capture(1, cfg, 0, 0, 0);
    check_out_rows();

    // Input ring filled once more before playback
    cfg = '{on_accept: 0, on_fail: 0, on_bcn: 0, post: 15, bcn: 0};
    capture(0, cfg, 1, 0, 0);

    test_arming_rules();
    test_single_word_writes("spy idle");
    test_window_writes();
    test_playback();
    test_single_word_writes("after playback");
    test_conflicts();
    test_restarted_crossing();

    $display("checks %0d, playback words %0d, errors %0d", checks, pb_words, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
