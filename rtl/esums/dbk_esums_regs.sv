// ============================================================================
// dbk_esums_regs.sv : HT threshold and trigonometric table registers
// ============================================================================

module dbk_esums_regs
  import dbk_pkg::*;
  import dbk_reg_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      cfg_commit_i,
    input  reg_req_t                                  reg_req_i,
    output reg_rsp_t                                  reg_rsp_o,
    output logic     [HT_THRESHOLD_W-1:0]             ht_threshold_o,
    output logic     [      CORE_PHI-1:0][TRIG_W-1:0] cos_o,
    output logic     [      CORE_PHI-1:0][TRIG_W-1:0] sin_o
);

  `include "dbk_assert.svh"

  // --------------------------------------------------------------------------
  // Field list
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int NUM_FIELDS  = 1 + 2 * CORE_PHI;
  localparam int TRIG_STRIDE = 8;
  localparam int SIN_OFFSET  = 4;
  // verilog_format: on

  typedef struct packed {
    logic [HT_THRESHOLD_W-1:0]       ht_threshold;
    logic [CORE_PHI-1:0][TRIG_W-1:0] cos;
    logic [CORE_PHI-1:0][TRIG_W-1:0] sin;
  } esums_cfg_t;

  // SIN[j] is field j and COS[j] field CORE_PHI + j, below HT_THRESHOLD, to
  // follow the member order of esums_cfg_t.
  function automatic reg_field_t [NUM_FIELDS-1:0] esums_fields();
    reg_field_t [NUM_FIELDS-1:0] fields;
    for (int j = 0; j < CORE_PHI; j++) begin
      fields[j] = '{
          addr: TRIG_BASE + addr_t'(TRIG_STRIDE * j + SIN_OFFSET),
          width: REG_WIDTH_W'(TRIG_W),
          sign: 1'b1,
          reset: '0
      };
      fields[CORE_PHI+j] = '{
          addr: TRIG_BASE + addr_t'(TRIG_STRIDE * j),
          width: REG_WIDTH_W'(TRIG_W),
          sign: 1'b1,
          reset: '0
      };
    end
    fields[2*CORE_PHI] = '{
        addr: HT_THRESHOLD_ADDR,
        width: REG_WIDTH_W'(HT_THRESHOLD_W),
        sign: 1'b0,
        reset: REG_DATA_W'(HT_THRESHOLD_RESET)
    };
    return fields;
  endfunction

  localparam reg_field_t [NUM_FIELDS-1:0] FIELDS = esums_fields();
  localparam reg_range_t [1:0] RANGES = '{
      '{first: ESUMS_PHYS_BASE, last: ESUMS_PHYS_END},
      '{first: TRIG_BASE, last: TRIG_END}
  };

  // --------------------------------------------------------------------------
  // Register block
  // --------------------------------------------------------------------------
  esums_cfg_t active;

  dbk_param_regs #(
      .NUM_FIELDS(NUM_FIELDS),
      .NUM_RANGES(2),
      .FIELDS    (FIELDS),
      .RANGES    (RANGES),
      .VALUE_W   ($bits(esums_cfg_t))
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_commit_i(cfg_commit_i),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o),
      .active_o    (active)
  );

  assign ht_threshold_o = active.ht_threshold;
  assign cos_o          = active.cos;
  assign sin_o          = active.sin;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `DBK_ASSERT(response_in_range_a,
              reg_rsp_o.ready |-> $past(reg_req_i.addr, 2)
              inside {[ESUMS_PHYS_BASE : ESUMS_PHYS_END], [TRIG_BASE : TRIG_END]}, clk_i, rst_ni)

endmodule
