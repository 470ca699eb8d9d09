// ============================================================================
// dbk_ctrl_regs.sv : control, status and BCN_OFFSET registers
// ============================================================================

module dbk_ctrl_regs
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
#(
    parameter int CONFIRM_W = 4,
    parameter int OFFSET_W  = 4,
    parameter int ERROR_W   = 16
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,

    // Status sources
    input run_state_e               run_state_i,
    input logic                     phase_locked_i,
    input logic                     orbit_locked_i,
    input logic                     busy_i,
    input logic       [  BCN_W-1:0] bcn_i,
    input logic       [ORBIT_W-1:0] orbit_count_i,
    input logic       [EVENT_W-1:0] event_count_i,
    input logic       [ERROR_W-1:0] strobe_errors_i,
    input logic       [ERROR_W-1:0] orbit_errors_i,
    input logic                     cfg_commit_i,

    // Settings and commands
    output logic [    BCN_W-1:0] orbit_length_o,
    output logic [CONFIRM_W-1:0] strobe_confirm_o,
    output logic [ OFFSET_W-1:0] bcn_offset_o,
    output logic                 start_o,
    output logic                 stop_o,
    output logic                 cnt_clear_o
);

  `include "dbk_assert.svh"

  // --------------------------------------------------------------------------
  // Decode and write merge
  // --------------------------------------------------------------------------
  logic                  hit;
  logic [REG_DATA_W-1:0] strb_mask;
  logic [REG_DATA_W-1:0] old_value;
  logic [REG_DATA_W-1:0] new_value;
  logic                  known;
  logic                  read_only;
  logic                  refused;
  logic [REG_DATA_W-1:0] rdata;
  logic                  start_req;
  logic                  stop_req;
  logic                  clear_req;

  logic [     BCN_W-1:0] orbit_length_q;
  logic [ CONFIRM_W-1:0] strobe_confirm_q;
  logic [  OFFSET_W-1:0] offset_shadow_q;
  logic [  OFFSET_W-1:0] offset_active_q;
  logic                  start_q;
  logic                  stop_q;
  logic                  clear_q;

  assign hit = reg_req_i.valid
      && ((reg_req_i.addr <= CTRL_END)
       || (reg_req_i.addr >= CTRL_PHYS_BASE && reg_req_i.addr <= CTRL_PHYS_END));

  assign strb_mask = expand_strobe(reg_req_i.strb);

  // Stored value of the addressed register
  always_comb begin
    unique case (reg_req_i.addr)
      ORBIT_LENGTH_ADDR:   old_value = REG_DATA_W'(orbit_length_q);
      STROBE_CONFIRM_ADDR: old_value = REG_DATA_W'(strobe_confirm_q);
      BCN_OFFSET_ADDR:     old_value = REG_DATA_W'(offset_shadow_q);
      default:             old_value = '0;
    endcase
  end

  assign new_value = (old_value & ~strb_mask) | (reg_req_i.wdata & strb_mask);
  assign start_req = new_value[CONTROL_START_BIT];
  assign stop_req  = new_value[CONTROL_STOP_BIT];
  assign clear_req = new_value[CONTROL_CLEAR_BIT];

  always_comb begin
    known     = 1'b1;
    read_only = 1'b1;
    refused   = 1'b0;
    rdata     = '0;

    unique case (reg_req_i.addr)
      ID_ADDR: rdata = ID_VALUE;

      CONTROL_ADDR: begin
        read_only = 1'b0;
        refused   = (start_req && (run_state_i != RUN_IDLE))
            || (stop_req && (run_state_i != RUN_RUNNING));
      end

      STATUS_ADDR: begin
        rdata = REG_DATA_W'({busy_i, orbit_locked_i, phase_locked_i, run_state_i});
      end

      ORBIT_LENGTH_ADDR: begin
        read_only = 1'b0;
        rdata     = old_value;
        refused   = (run_state_i != RUN_IDLE) || (new_value[BCN_W-1:0] < BCN_W'(ORBIT_LENGTH_MIN));
      end

      STROBE_CONFIRM_ADDR: begin
        read_only = 1'b0;
        rdata     = old_value;
        refused   = (run_state_i != RUN_IDLE) || (new_value[CONFIRM_W-1:0] == '0);
      end

      BCN_ADDR:           rdata = REG_DATA_W'(bcn_i);
      ORBIT_COUNT_ADDR:   rdata = REG_DATA_W'(orbit_count_i);
      EVENT_COUNT_ADDR:   rdata = REG_DATA_W'(event_count_i);
      STROBE_ERRORS_ADDR: rdata = REG_DATA_W'(strobe_errors_i);
      ORBIT_ERRORS_ADDR:  rdata = REG_DATA_W'(orbit_errors_i);

      BCN_OFFSET_ADDR: begin
        read_only = 1'b0;
        rdata     = old_value;
        refused   = (new_value[BCN_W-1:OFFSET_W] != '0);
      end

      default: known = 1'b0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic     write_ok;
  reg_rsp_t rsp_q;

  assign write_ok = hit && reg_req_i.write && known && !read_only && !refused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ready <= hit;
      rsp_q.error <= hit && (!known || (reg_req_i.write && (read_only || refused)));
      rsp_q.rdata <= (hit && known && !reg_req_i.write) ? rdata : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orbit_length_q   <= BCN_W'(ORBIT_LENGTH_RESET);
      strobe_confirm_q <= CONFIRM_W'(STROBE_CONFIRM_RESET);
      offset_shadow_q  <= '0;
      offset_active_q  <= '0;
      start_q          <= 1'b0;
      stop_q           <= 1'b0;
      clear_q          <= 1'b0;
    end else begin
      start_q <= 1'b0;
      stop_q  <= 1'b0;
      clear_q <= 1'b0;

      if (write_ok) begin
        unique case (reg_req_i.addr)
          CONTROL_ADDR: begin
            start_q <= start_req;
            stop_q  <= stop_req;
            clear_q <= clear_req;
          end
          ORBIT_LENGTH_ADDR:   orbit_length_q <= new_value[BCN_W-1:0];
          STROBE_CONFIRM_ADDR: strobe_confirm_q <= new_value[CONFIRM_W-1:0];
          BCN_OFFSET_ADDR:     offset_shadow_q <= new_value[OFFSET_W-1:0];
          default:             ;
        endcase
      end

      // A write in the commit cycle is not part of that copy
      if (cfg_commit_i) begin
        offset_active_q <= offset_shadow_q;
      end
    end
  end

  assign reg_rsp_o        = rsp_q;
  assign orbit_length_o   = orbit_length_q;
  assign strobe_confirm_o = strobe_confirm_q;
  assign bcn_offset_o     = offset_active_q;
  assign start_o          = start_q;
  assign stop_o           = stop_q;
  assign cnt_clear_o      = clear_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `DBK_ASSERT(regs_length_in_range_a, orbit_length_q >= BCN_W'(ORBIT_LENGTH_MIN), clk_i, rst_ni)
  `DBK_ASSERT(regs_confirm_nonzero_a, strobe_confirm_q != '0, clk_i, rst_ni)
  `DBK_ASSERT(regs_settings_frozen_in_run_a, run_state_i != RUN_IDLE |=> $stable(orbit_length_q)
                                             && $stable(strobe_confirm_q) && $stable
                                             (offset_shadow_q), clk_i, rst_ni)

endmodule
