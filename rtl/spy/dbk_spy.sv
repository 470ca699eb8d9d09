// ============================================================================
// dbk_spy.sv : input and output spies, input playback
// ============================================================================

module dbk_spy
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Aligned input words
    input logic                        align_valid_i,
    input logic       [WORD_IDX_W-1:0] align_word_i,
    input logic                        align_last_i,
    input lane_word_t [ NUM_LANES-1:0] align_data_i,
    input lane_mask_t                  align_fail_i,
    input xing_tag_t                   align_tag_i,

    // Output lanes
    input logic                           out_valid_i,
    input logic                           out_first_i,
    input lane_word_t [NUM_OUT_LANES-1:0] out_data_i,

    // Crossing schedule
    input logic               acc_valid_i,
    input logic               xing_start_i,
    input logic [PHASE_W-1:0] phase_i,

    // Register bus
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    // Playback
    output logic                        pb_active_o,
    output logic       [ NUM_LANES-1:0] pb_valid_o,
    output lane_word_t [ NUM_LANES-1:0] pb_data_o,
    output logic                        pb_bcn_valid_o,
    output logic       [LINK_BCN_W-1:0] pb_bcn_o
);

  `include "dbk_assert.svh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int IN_ENTRIES = 16;
  localparam int OUT_ENTRIES = 32;
  localparam int IN_ROWS = IN_ENTRIES * WORDS_PER_FRAME;
  localparam int OUT_ROWS = OUT_ENTRIES * WORDS_PER_FRAME;
  localparam int IN_ROW_W = $clog2(IN_ROWS);
  localparam int OUT_ROW_W = $clog2(OUT_ROWS);
  localparam int BUS_ROW_W = (IN_ROW_W > OUT_ROW_W) ? IN_ROW_W : OUT_ROW_W;
  localparam int IN_ENTRY_W = $clog2(IN_ENTRIES);
  localparam int OUT_ENTRY_W = $clog2(OUT_ENTRIES);
  localparam int IN_POST_W = 4;
  localparam int OUT_POST_W = 5;
  localparam int IN_WIDTH = NUM_LANES * WORD_W;
  localparam int OUT_WIDTH = NUM_OUT_LANES * WORD_W;
  localparam int BUS_WORDS_IN = IN_WIDTH / REG_DATA_W;
  localparam int BUS_WORDS_OUT = OUT_WIDTH / REG_DATA_W;
  localparam int WORD_GROUP_WORDS = 8;
  localparam int WORD_GROUP_W = WORD_GROUP_WORDS * REG_DATA_W;
  localparam int IN_GROUPS = (BUS_WORDS_IN + WORD_GROUP_WORDS - 1) / WORD_GROUP_WORDS;
  localparam int WORD_SEL_W = 7;

  // Address fields of the spy windows
  localparam int IN_ROW_LSB = 9;
  localparam int OUT_ROW_LSB = 5;
  localparam int BUS_WORD_LSB = 2;

  // Register fields
  // verilog_format: off
  localparam int PLAYBACK_ENABLE_BIT      = 0;
  localparam int CFG_TRIGGER_W            = 3;
  localparam int CFG_POST_LSB             = 4;
  localparam int CFG_BCN_LSB              = 16;
  localparam int STATUS_IN_ARMED_BIT      = 0;
  localparam int STATUS_IN_TRIGGERED_BIT  = 1;
  localparam int STATUS_PLAYBACK_BIT      = 3;
  localparam int STATUS_OUT_ARMED_BIT     = 8;
  localparam int STATUS_OUT_TRIGGERED_BIT = 9;
  localparam int STATUS_IN_OLDEST_LSB     = 16;
  localparam int STATUS_OUT_OLDEST_LSB    = 24;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Control registers
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [BCN_W-1:0] bcn;
    logic             on_bcn;
    logic             on_fail;
    logic             on_accept;
  } trig_cfg_t;

  trig_cfg_t                   in_cfg_q;
  trig_cfg_t                   out_cfg_q;
  logic      [  IN_POST_W-1:0] in_post_q;
  logic      [ OUT_POST_W-1:0] out_post_q;
  logic                        pb_enable_q;
  logic                        in_arm;
  logic                        in_trigger;
  logic                        out_arm;
  logic                        out_trigger;
  logic                        in_armed;
  logic                        in_triggered;
  logic      [ IN_ENTRY_W-1:0] in_oldest;
  logic                        out_armed;
  logic                        out_triggered;
  logic      [OUT_ENTRY_W-1:0] out_oldest;

  // --------------------------------------------------------------------------
  // Request decode
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    BUS_IDLE,
    BUS_READ,
    BUS_GROUP,
    BUS_WORD,
    BUS_WRITE,
    BUS_RESPOND
  } bus_state_e;

  bus_state_e                  bus_state_q;
  logic                        req_ctrl;
  logic                        req_in;
  logic                        req_out;
  logic       [  IN_ROW_W-1:0] in_row;
  logic       [ OUT_ROW_W-1:0] out_row;
  logic       [WORD_SEL_W-1:0] bus_word;
  logic                        in_ok;
  logic                        out_ok;
  logic       [REG_DATA_W-1:0] strb_mask;
  logic       [REG_DATA_W-1:0] ctrl_old;
  logic       [REG_DATA_W-1:0] ctrl_new;
  logic       [REG_DATA_W-1:0] ctrl_rdata;
  logic                        ctrl_known;
  logic                        ctrl_read_only;
  logic                        ctrl_refused;

  assign req_ctrl = reg_req_i.valid && (reg_req_i.addr >= SPY_BASE) && (reg_req_i.addr <= SPY_END);
  assign req_in   = reg_req_i.valid && (reg_req_i.addr >= IN_SPY_BASE)
      && (reg_req_i.addr <= IN_SPY_END);
  assign req_out  = reg_req_i.valid && (reg_req_i.addr >= OUT_SPY_BASE)
      && (reg_req_i.addr <= OUT_SPY_END);

  assign in_row = IN_ROW_W'(reg_req_i.addr[REG_ADDR_W-1:IN_ROW_LSB]);
  assign out_row = OUT_ROW_W'(reg_req_i.addr[REG_ADDR_W-1:OUT_ROW_LSB]);
  assign bus_word = req_in ? reg_req_i.addr[IN_ROW_LSB-1:BUS_WORD_LSB]
                           : WORD_SEL_W'(reg_req_i.addr[OUT_ROW_LSB-1:BUS_WORD_LSB]);

  // Window accesses are refused while the spy records or plays
  assign in_ok  = (int'(in_row) < IN_ROWS) && (int'(bus_word) < BUS_WORDS_IN) && !in_armed
      && !pb_enable_q;
  assign out_ok = (int'(out_row) < OUT_ROWS) && !out_armed;

  assign strb_mask = expand_strobe(reg_req_i.strb);

  assign ctrl_new = (ctrl_old & ~strb_mask) | (reg_req_i.wdata & strb_mask);

  // Stored value of the addressed register
  always_comb begin
    ctrl_old = '0;
    unique case (reg_req_i.addr)
      PLAYBACK_ADDR: ctrl_old[PLAYBACK_ENABLE_BIT] = pb_enable_q;
      IN_SPY_CONFIG_ADDR: begin
        ctrl_old[CFG_BCN_LSB+:BCN_W]      = in_cfg_q.bcn;
        ctrl_old[CFG_POST_LSB+:IN_POST_W] = in_post_q;
        ctrl_old[CFG_TRIGGER_W-1:0]       = in_cfg_q[CFG_TRIGGER_W-1:0];
      end
      OUT_SPY_CONFIG_ADDR: begin
        ctrl_old[CFG_BCN_LSB+:BCN_W]       = out_cfg_q.bcn;
        ctrl_old[CFG_POST_LSB+:OUT_POST_W] = out_post_q;
        ctrl_old[CFG_TRIGGER_W-1:0]        = out_cfg_q[CFG_TRIGGER_W-1:0];
      end
      default:       ;
    endcase
  end

  always_comb begin
    ctrl_known     = 1'b1;
    ctrl_read_only = 1'b0;
    ctrl_refused   = 1'b0;
    ctrl_rdata     = '0;

    unique case (reg_req_i.addr)
      SPY_CONTROL_ADDR:    ctrl_refused = ctrl_new[SPY_IN_ARM_BIT] && pb_enable_q;
      PLAYBACK_ADDR: begin
        ctrl_rdata   = ctrl_old;
        ctrl_refused = ctrl_new[PLAYBACK_ENABLE_BIT] && in_armed;
      end
      IN_SPY_CONFIG_ADDR:  ctrl_rdata = ctrl_old;
      OUT_SPY_CONFIG_ADDR: ctrl_rdata = ctrl_old;
      SPY_STATUS_ADDR: begin
        ctrl_read_only                                 = 1'b1;
        ctrl_rdata[STATUS_IN_ARMED_BIT]                = in_armed;
        ctrl_rdata[STATUS_IN_TRIGGERED_BIT]            = in_triggered;
        ctrl_rdata[STATUS_PLAYBACK_BIT]                = pb_enable_q;
        ctrl_rdata[STATUS_OUT_ARMED_BIT]               = out_armed;
        ctrl_rdata[STATUS_OUT_TRIGGERED_BIT]           = out_triggered;
        ctrl_rdata[STATUS_IN_OLDEST_LSB+:IN_ENTRY_W]   = in_oldest;
        ctrl_rdata[STATUS_OUT_OLDEST_LSB+:OUT_ENTRY_W] = out_oldest;
      end
      default:             ctrl_known = 1'b0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Register writes and commands
  // --------------------------------------------------------------------------
  logic ctrl_write_ok;

  assign ctrl_write_ok = req_ctrl && reg_req_i.write && ctrl_known && !ctrl_read_only
      && !ctrl_refused;
  assign in_arm = ctrl_write_ok && (reg_req_i.addr == SPY_CONTROL_ADDR) && ctrl_new[SPY_IN_ARM_BIT];
  assign in_trigger    = ctrl_write_ok && (reg_req_i.addr == SPY_CONTROL_ADDR)
      && ctrl_new[SPY_IN_TRIGGER_BIT];
  assign out_arm       = ctrl_write_ok && (reg_req_i.addr == SPY_CONTROL_ADDR)
      && ctrl_new[SPY_OUT_ARM_BIT];
  assign out_trigger   = ctrl_write_ok && (reg_req_i.addr == SPY_CONTROL_ADDR)
      && ctrl_new[SPY_OUT_TRIGGER_BIT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_cfg_q    <= '0;
      out_cfg_q   <= '0;
      in_post_q   <= '0;
      out_post_q  <= '0;
      pb_enable_q <= 1'b0;
    end else if (ctrl_write_ok) begin
      unique case (reg_req_i.addr)
        PLAYBACK_ADDR: pb_enable_q <= ctrl_new[PLAYBACK_ENABLE_BIT];
        IN_SPY_CONFIG_ADDR: begin
          in_cfg_q  <= {ctrl_new[CFG_BCN_LSB+:BCN_W], ctrl_new[CFG_TRIGGER_W-1:0]};
          in_post_q <= ctrl_new[CFG_POST_LSB+:IN_POST_W];
        end
        OUT_SPY_CONFIG_ADDR: begin
          out_cfg_q  <= {ctrl_new[CFG_BCN_LSB+:BCN_W], ctrl_new[CFG_TRIGGER_W-1:0]};
          out_post_q <= ctrl_new[CFG_POST_LSB+:OUT_POST_W];
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Input spy ring
  // --------------------------------------------------------------------------
  logic                     in_write;
  logic      [IN_ROW_W-1:0] in_capture_row;
  logic                     in_hit;

  // Only the crossing number of the tag is used
  xing_tag_t                unused_tag;
  assign unused_tag = align_tag_i;

  assign in_hit = align_last_i && ((in_cfg_q.on_fail && (align_fail_i != '0))
      || (in_cfg_q.on_bcn && (align_tag_i.bcn == in_cfg_q.bcn)));

  dbk_spy_ring #(
      .ENTRIES(IN_ENTRIES),
      .POST_W (IN_POST_W)
  ) u_in_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .arm_i         (in_arm),
      .trigger_i     (in_trigger),
      .accept_i      (acc_valid_i && in_cfg_q.on_accept),
      .post_i        (in_post_q),
      .word_valid_i  (align_valid_i),
      .word_i        (align_word_i),
      .word_last_i   (align_last_i),
      .crossing_hit_i(in_hit),
      .write_o       (in_write),
      .row_o         (in_capture_row),
      .armed_o       (in_armed),
      .triggered_o   (in_triggered),
      .oldest_o      (in_oldest)
  );

  // --------------------------------------------------------------------------
  // Output spy ring
  // --------------------------------------------------------------------------
  logic [WORD_IDX_W-1:0] out_word_q;
  logic [WORD_IDX_W-1:0] out_word;
  logic                  out_last;
  logic                  out_fail_q;
  logic [     BCN_W-1:0] out_bcn_q;
  logic                  out_write;
  logic [ OUT_ROW_W-1:0] out_capture_row;
  logic                  out_hit;

  assign out_word = out_first_i ? '0 : out_word_q;
  assign out_last = out_valid_i && (out_word == WORD_IDX_W'(WORDS_PER_FRAME - 1));

  // Header fields are taken from word 0 of lane 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_word_q <= '0;
      out_fail_q <= 1'b0;
      out_bcn_q  <= '0;
    end else if (out_valid_i) begin
      out_word_q <= out_last ? '0 : out_word + 1'b1;
      if (out_first_i) begin
        out_fail_q <= out_data_i[0][OUT_HDR_FAIL_BIT];
        out_bcn_q  <= out_data_i[0][OUT_HDR_BCN_LSB+:BCN_W];
      end
    end
  end

  assign out_hit = out_last && ((out_cfg_q.on_fail && out_fail_q)
      || (out_cfg_q.on_bcn && (out_bcn_q == out_cfg_q.bcn)));

  dbk_spy_ring #(
      .ENTRIES(OUT_ENTRIES),
      .POST_W (OUT_POST_W)
  ) u_out_ring (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .arm_i         (out_arm),
      .trigger_i     (out_trigger),
      .accept_i      (acc_valid_i && out_cfg_q.on_accept),
      .post_i        (out_post_q),
      .word_valid_i  (out_valid_i),
      .word_i        (out_word),
      .word_last_i   (out_last),
      .crossing_hit_i(out_hit),
      .write_o       (out_write),
      .row_o         (out_capture_row),
      .armed_o       (out_armed),
      .triggered_o   (out_triggered),
      .oldest_o      (out_oldest)
  );

  // --------------------------------------------------------------------------
  // Playback
  // --------------------------------------------------------------------------
  localparam logic [IN_ROW_W-1:0] LAST_BASE = IN_ROW_W'(IN_ROWS - WORDS_PER_FRAME);

  logic                        pb_play;
  logic                        pb_running_q;
  logic       [  IN_ROW_W-1:0] pb_base_q;
  logic       [  IN_ROW_W-1:0] pb_next_base_q;
  logic       [  IN_ROW_W-1:0] pb_row;
  logic                        pb_active_q;
  logic       [WORD_IDX_W-1:0] pb_word_q;
  logic       [  NIBBLE_W-1:0] pb_bcn_high_q;
  logic                        pb_bcn_valid_q;
  logic       [LINK_BCN_W-1:0] pb_bcn_q;
  lane_word_t [ NUM_LANES-1:0] in_rdata;

  // Entry 0 is played from the first crossing that starts after enabling
  assign pb_play = pb_enable_q && (pb_running_q || xing_start_i);
  assign pb_row  = (xing_start_i ? pb_next_base_q : pb_base_q) + IN_ROW_W'(phase_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pb_running_q   <= 1'b0;
      pb_base_q      <= '0;
      pb_next_base_q <= '0;
      pb_active_q    <= 1'b0;
      pb_word_q      <= '0;
      pb_bcn_high_q  <= '0;
      pb_bcn_valid_q <= 1'b0;
      pb_bcn_q       <= '0;
    end else begin
      pb_running_q   <= pb_play;
      pb_active_q    <= pb_play;
      pb_word_q      <= WORD_IDX_W'(phase_i);
      pb_bcn_valid_q <= 1'b0;

      if (!pb_play) begin
        pb_next_base_q <= '0;
      end else if (xing_start_i) begin
        pb_base_q <= pb_next_base_q;
        pb_next_base_q <= (pb_next_base_q == LAST_BASE) ? '0
                        : pb_next_base_q + IN_ROW_W'(WORDS_PER_FRAME);
      end

      // Crossing number of the lane-0 frame, nibbles of words 3 and 4
      if (pb_active_q && (pb_word_q == WORD_IDX_W'(TAG_WORD_HI))) begin
        pb_bcn_high_q <= in_rdata[0][NIBBLE_LSB+:NIBBLE_W];
      end
      if (pb_active_q && (pb_word_q == WORD_IDX_W'(TAG_WORD_LO))) begin
        pb_bcn_q       <= {pb_bcn_high_q, in_rdata[0][NIBBLE_LSB+:NIBBLE_W]};
        pb_bcn_valid_q <= 1'b1;
      end
    end
  end

  assign pb_active_o    = pb_active_q;
  assign pb_valid_o     = {NUM_LANES{pb_active_q}};
  assign pb_data_o      = in_rdata;
  assign pb_bcn_valid_o = pb_bcn_valid_q;
  assign pb_bcn_o       = pb_bcn_q;

  // --------------------------------------------------------------------------
  // Bus access sequence
  // --------------------------------------------------------------------------
  logic                                  bus_in_q;
  logic                                  bus_write_q;
  logic     [             BUS_ROW_W-1:0] bus_row_q;
  logic     [            WORD_SEL_W-1:0] bus_word_q;
  logic     [            REG_DATA_W-1:0] bus_wdata_q;
  logic     [            REG_DATA_W-1:0] bus_mask_q;
  logic     [          WORD_GROUP_W-1:0] group_q;
  logic     [            REG_DATA_W-1:0] old_word_q;
  logic     [            REG_DATA_W-1:0] merged_word;
  reg_rsp_t                              rsp_q;
  logic                                  bus_ram_read;
  logic                                  bus_ram_write;
  logic     [IN_GROUPS*WORD_GROUP_W-1:0] in_row_padded;
  logic     [          WORD_GROUP_W-1:0] out_row_padded;
  logic     [              IN_WIDTH-1:0] in_merged_row;
  logic     [             OUT_WIDTH-1:0] out_merged_row;
  logic     [             OUT_WIDTH-1:0] out_rdata;

  // The row is read again in every cycle up to the write, because RAM read
  // data is valid only in the cycle after a read.
  assign bus_ram_read = (bus_state_q == BUS_READ) || (bus_state_q == BUS_GROUP)
      || (bus_state_q == BUS_WORD);
  assign bus_ram_write = (bus_state_q == BUS_WRITE);
  assign merged_word = (old_word_q & ~bus_mask_q) | (bus_wdata_q & bus_mask_q);
  assign in_row_padded = (IN_GROUPS * WORD_GROUP_W)'(in_rdata);
  assign out_row_padded = WORD_GROUP_W'(out_rdata);

  always_comb begin
    in_merged_row  = in_rdata;
    out_merged_row = out_rdata;
    for (int w = 0; w < BUS_WORDS_IN; w++) begin
      if (bus_word_q == WORD_SEL_W'(w)) begin
        in_merged_row[w*REG_DATA_W+:REG_DATA_W] = merged_word;
      end
    end
    for (int w = 0; w < BUS_WORDS_OUT; w++) begin
      if (bus_word_q == WORD_SEL_W'(w)) begin
        out_merged_row[w*REG_DATA_W+:REG_DATA_W] = merged_word;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_state_q <= BUS_IDLE;
      bus_in_q    <= 1'b0;
      bus_write_q <= 1'b0;
      bus_row_q   <= '0;
      bus_word_q  <= '0;
      bus_wdata_q <= '0;
      bus_mask_q  <= '0;
      rsp_q       <= '0;
    end else begin
      rsp_q <= '0;

      unique case (bus_state_q)
        BUS_IDLE: begin
          if (req_ctrl) begin
            rsp_q.ready <= 1'b1;
            rsp_q.error <= !ctrl_known || (reg_req_i.write && (ctrl_read_only || ctrl_refused));
            rsp_q.rdata <= (ctrl_known && !reg_req_i.write) ? ctrl_rdata : '0;
          end else if ((req_in && !in_ok) || (req_out && !out_ok)) begin
            rsp_q.ready <= 1'b1;
            rsp_q.error <= 1'b1;
          end else if (req_in || req_out) begin
            bus_in_q    <= req_in;
            bus_write_q <= reg_req_i.write;
            bus_row_q   <= req_in ? BUS_ROW_W'(in_row) : BUS_ROW_W'(out_row);
            bus_word_q  <= bus_word;
            bus_wdata_q <= reg_req_i.wdata;
            bus_mask_q  <= strb_mask;
            bus_state_q <= BUS_READ;
          end
        end

        BUS_READ: bus_state_q <= BUS_GROUP;

        BUS_GROUP: bus_state_q <= BUS_WORD;

        BUS_WORD: bus_state_q <= bus_write_q ? BUS_WRITE : BUS_RESPOND;

        BUS_WRITE: bus_state_q <= BUS_RESPOND;

        BUS_RESPOND: begin
          rsp_q.ready <= 1'b1;
          rsp_q.rdata <= bus_write_q ? '0 : old_word_q;
          bus_state_q <= BUS_IDLE;
        end

        default: bus_state_q <= BUS_IDLE;
      endcase
    end
  end

  // Word select in two steps, group of eight words then word
  always_ff @(posedge clk_i) begin
    if (bus_state_q == BUS_GROUP) begin
      group_q <= bus_in_q ? in_row_padded[bus_word_q[WORD_SEL_W-1:3]*WORD_GROUP_W+:WORD_GROUP_W]
                          : out_row_padded;
    end
    if (bus_state_q == BUS_WORD) begin
      old_word_q <= group_q[bus_word_q[2:0]*REG_DATA_W+:REG_DATA_W];
    end
  end

  // --------------------------------------------------------------------------
  // Spy RAMs
  // --------------------------------------------------------------------------
  logic                 in_ram_en;
  logic                 in_ram_we;
  logic [ IN_ROW_W-1:0] in_ram_addr;
  logic [ IN_WIDTH-1:0] in_ram_wdata;
  logic                 out_ram_en;
  logic                 out_ram_we;
  logic [OUT_ROW_W-1:0] out_ram_addr;
  logic [OUT_WIDTH-1:0] out_ram_wdata;

  // Capture, playback and bus access never meet on one port
  always_comb begin
    in_ram_en    = 1'b0;
    in_ram_we    = 1'b0;
    in_ram_addr  = '0;
    in_ram_wdata = align_data_i;
    if (in_write) begin
      in_ram_en   = 1'b1;
      in_ram_we   = 1'b1;
      in_ram_addr = in_capture_row;
    end else if (pb_play) begin
      in_ram_en   = 1'b1;
      in_ram_addr = pb_row;
    end else if (bus_in_q && (bus_ram_read || bus_ram_write)) begin
      in_ram_en    = 1'b1;
      in_ram_we    = bus_ram_write;
      in_ram_addr  = IN_ROW_W'(bus_row_q);
      in_ram_wdata = in_merged_row;
    end
  end

  always_comb begin
    out_ram_en    = 1'b0;
    out_ram_we    = 1'b0;
    out_ram_addr  = '0;
    out_ram_wdata = out_data_i;
    if (out_write) begin
      out_ram_en   = 1'b1;
      out_ram_we   = 1'b1;
      out_ram_addr = out_capture_row;
    end else if (!bus_in_q && (bus_ram_read || bus_ram_write)) begin
      out_ram_en    = 1'b1;
      out_ram_we    = bus_ram_write;
      out_ram_addr  = OUT_ROW_W'(bus_row_q);
      out_ram_wdata = out_merged_row;
    end
  end

  dbk_ram_sp #(
      .DEPTH(IN_ROWS),
      .WIDTH(IN_WIDTH)
  ) u_in_ram (
      .clk_i  (clk_i),
      .en_i   (in_ram_en),
      .we_i   (in_ram_we),
      .addr_i (in_ram_addr),
      .wdata_i(in_ram_wdata),
      .rdata_o(in_rdata)
  );

  dbk_ram_sp #(
      .DEPTH(OUT_ROWS),
      .WIDTH(OUT_WIDTH)
  ) u_out_ram (
      .clk_i  (clk_i),
      .en_i   (out_ram_en),
      .we_i   (out_ram_we),
      .addr_i (out_ram_addr),
      .wdata_i(out_ram_wdata),
      .rdata_o(out_rdata)
  );

  assign reg_rsp_o = rsp_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `DBK_ASSERT(spy_in_port_exclusive_a, $onehot0({in_write, pb_play,
                                                 bus_in_q && (bus_ram_read || bus_ram_write)}),
              clk_i, rst_ni)
  `DBK_ASSERT(spy_out_port_exclusive_a,
              $onehot0({out_write, !bus_in_q && (bus_ram_read || bus_ram_write)}), clk_i, rst_ni)
  `DBK_ASSERT(spy_in_ram_idle_a,
              in_ram_en |-> in_write || pb_play || (bus_in_q && (bus_ram_read || bus_ram_write)),
              clk_i, rst_ni)
  `DBK_ASSERT(spy_out_ram_idle_a,
              out_ram_en |-> out_write || (!bus_in_q && (bus_ram_read || bus_ram_write)), clk_i,
              rst_ni)
  `DBK_ASSERT(spy_capture_not_in_playback_a, !(in_armed && pb_enable_q), clk_i, rst_ni)
  `DBK_ASSERT(spy_request_when_idle_a,
              reg_req_i.valid && (req_ctrl || req_in || req_out) |-> bus_state_q == BUS_IDLE,
              clk_i, rst_ni)
  `DBK_ASSERT(spy_bcn_before_slot_end_a,
              pb_bcn_valid_q |-> pb_word_q == WORD_IDX_W'(TAG_WORD_LO + 1), clk_i, rst_ni)

  `DBK_COVER(spy_in_wrapped_stop_c, !in_armed && in_triggered && (in_oldest != '0), clk_i, rst_ni)
  `DBK_COVER(spy_playback_loop_c,
             pb_play && xing_start_i && (pb_next_base_q == '0) && pb_running_q, clk_i, rst_ni)

endmodule
