// ============================================================================
// dbk_esums.sv : ET, HT, Ex and Ey energy sums
// ============================================================================

module dbk_esums
  import dbk_pkg::*;
  import dbk_esums_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       rows_valid_i,
    input  logic       [  GROUP_W-1:0] rows_group_i,
    input  logic                       rows_first_i,
    input  logic                       rows_flush_i,
    input  row_group_t                 rows_i,
    input  logic                       jet_valid_i,
    input  jet_cand_t  [JET_BATCH-1:0] jet_cand_i,
    input  logic                       cfg_commit_i,
    input  reg_req_t                   reg_req_i,
    output reg_rsp_t                   reg_rsp_o,
    output logic                       sums_valid_o,
    output sums_t                      sums_o
);

  `include "dbk_assert.svh"

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int TOWER_OPERANDS = ROWS_PER_GROUP * 2;
  localparam int GROUP_COL_W    = $clog2(TOWER_OPERANDS * ET_SAT + 1);
  localparam int COLUMN_SUM_W   = $clog2(CORE_ETA * 2 * ET_SAT + 1);
  localparam int PRODUCT_W      = TRIG_W + GROUP_COL_W;
  localparam int EXY_NEEDED_W   = TRIG_W + COLUMN_SUM_W + $clog2(CORE_PHI);
  localparam int ET_NEEDED_W    = $clog2(CORE_ETA * CORE_PHI * 2 * ET_SAT + 1);
  localparam int HT_NEEDED_W    = JET_SUM_W + $clog2(JET_BATCH * CORE_GROUPS);
  // verilog_format: on

  // Every accumulator keeps at least one bit above the output field, so that
  // the clamp test stays valid in the smallest builds.
  // verilog_format: off
  localparam int ET_ACC_W  = (ET_NEEDED_W > SUM_W) ? ET_NEEDED_W : SUM_W + 1;
  localparam int HT_ACC_W  = (HT_NEEDED_W > SUM_W) ? HT_NEEDED_W : SUM_W + 1;
  localparam int EXY_MIN_W = SUM_W + 1 + TRIG_SHIFT;
  localparam int EXY_ACC_W = (EXY_NEEDED_W > EXY_MIN_W) ? EXY_NEEDED_W : EXY_MIN_W;
  // verilog_format: on

  // verilog_format: off
  localparam int EXY_SHIFTED_W = EXY_ACC_W - TRIG_SHIFT;
  localparam int BATCH_W       = $clog2(CORE_GROUPS + 1);
  localparam int QUEUE_DEPTH   = 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int LOOP_OPERANDS = 4;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic [HT_THRESHOLD_W-1:0]             ht_threshold;
  logic [      CORE_PHI-1:0][TRIG_W-1:0] cos_coef;
  logic [      CORE_PHI-1:0][TRIG_W-1:0] sin_coef;

  dbk_esums_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_commit_i  (cfg_commit_i),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp_o),
      .ht_threshold_o(ht_threshold),
      .cos_o         (cos_coef),
      .sin_o         (sin_coef)
  );

  // ==========================================================================
  // Tower sums
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Stage 1: column sums of one core row group
  // --------------------------------------------------------------------------
  logic                                 core_group;
  logic [CORE_PHI-1:0][GROUP_COL_W-1:0] group_column;
  logic [CORE_PHI-1:0]                  column_sat;

  assign core_group = rows_valid_i && !rows_flush_i &&
                      rows_group_i >= GROUP_W'(FIRST_CORE_GROUP) &&
                      rows_group_i <= GROUP_W'(LAST_CORE_GROUP);

  for (genvar j = 0; j < CORE_PHI; j++) begin : g_column
    logic [TOWER_OPERANDS-1:0][GROUP_COL_W-1:0] operands;
    logic [   GROUP_COL_W-1:0]                  sum;
    logic [   GROUP_COL_W-1:0]                  carry;
    logic [TOWER_OPERANDS-1:0]                  sat;

    for (genvar i = 0; i < ROWS_PER_GROUP; i++) begin : g_row
      assign operands[2*i]   = GROUP_COL_W'(rows_i[i][HALO+j].em);
      assign operands[2*i+1] = GROUP_COL_W'(rows_i[i][HALO+j].had);
      assign sat[2*i]        = (rows_i[i][HALO+j].em == ET_SAT);
      assign sat[2*i+1]      = (rows_i[i][HALO+j].had == ET_SAT);
    end

    dbk_esums_csa #(
        .OPERANDS(TOWER_OPERANDS),
        .WIDTH   (GROUP_COL_W)
    ) u_csa (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .operands_i(operands),
        .sum_o     (sum),
        .carry_o   (carry)
    );

    assign group_column[j] = sum + carry;
    assign column_sat[j]   = |sat;
  end

  logic                                 s1_valid_q;
  logic                                 s1_first_q;
  logic                                 s1_last_q;
  logic                                 s1_sat_q;
  logic [CORE_PHI-1:0][GROUP_COL_W-1:0] s1_column_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_last_q  <= 1'b0;
      s1_sat_q   <= 1'b0;
    end else begin
      s1_valid_q <= core_group;
      s1_first_q <= core_group && rows_group_i == GROUP_W'(FIRST_CORE_GROUP);
      s1_last_q  <= core_group && rows_group_i == GROUP_W'(LAST_CORE_GROUP);
      s1_sat_q   <= core_group && (|column_sat);
    end
  end

  always_ff @(posedge clk_i) begin
    s1_column_q <= group_column;
  end

  // --------------------------------------------------------------------------
  // Stage 2: coefficient products and the ET group sum in carry-save form
  // --------------------------------------------------------------------------
  logic [CORE_PHI-1:0][PRODUCT_W-1:0] ex_product;
  logic [CORE_PHI-1:0][PRODUCT_W-1:0] ey_product;
  logic [CORE_PHI-1:0][ ET_ACC_W-1:0] et_operands;
  logic [ET_ACC_W-1:0]                et_sum;
  logic [ET_ACC_W-1:0]                et_carry;

  for (genvar j = 0; j < CORE_PHI; j++) begin : g_product
    logic signed [GROUP_COL_W:0] column;

    assign column         = signed'({1'b0, s1_column_q[j]});
    assign ex_product[j]  = PRODUCT_W'(signed'(cos_coef[j]) * column);
    assign ey_product[j]  = PRODUCT_W'(signed'(sin_coef[j]) * column);
    assign et_operands[j] = ET_ACC_W'(s1_column_q[j]);
  end

  // The ET tree is as wide as its accumulator, so that the sum and carry
  // words can be added there without a lost carry.
  dbk_esums_csa #(
      .OPERANDS(CORE_PHI),
      .WIDTH   (ET_ACC_W)
  ) u_et_csa (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .operands_i(et_operands),
      .sum_o     (et_sum),
      .carry_o   (et_carry)
  );

  logic                               s2_valid_q;
  logic                               s2_first_q;
  logic                               s2_last_q;
  logic                               s2_sat_q;
  logic [CORE_PHI-1:0][PRODUCT_W-1:0] s2_ex_q;
  logic [CORE_PHI-1:0][PRODUCT_W-1:0] s2_ey_q;
  logic [ET_ACC_W-1:0]                s2_et_sum_q;
  logic [ET_ACC_W-1:0]                s2_et_carry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_first_q <= 1'b0;
      s2_last_q  <= 1'b0;
      s2_sat_q   <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_first_q <= s1_first_q;
      s2_last_q  <= s1_last_q;
      s2_sat_q   <= s1_sat_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_ex_q       <= ex_product;
    s2_ey_q       <= ey_product;
    s2_et_sum_q   <= et_sum;
    s2_et_carry_q <= et_carry;
  end

  // --------------------------------------------------------------------------
  // Stage 3: accumulate over the core row groups in carry-save form
  // --------------------------------------------------------------------------
  // The accumulators hold a sum and a carry word, and only the two words
  // enter the loop through a 4:2 compressor. The carry-propagate add waits
  // for the queue write, to keep it out of the loop.
  logic [ CORE_PHI-1:0][EXY_ACC_W-1:0] ex_operands;
  logic [ CORE_PHI-1:0][EXY_ACC_W-1:0] ey_operands;
  logic [EXY_ACC_W-1:0]                ex_group_sum;
  logic [EXY_ACC_W-1:0]                ex_group_carry;
  logic [EXY_ACC_W-1:0]                ey_group_sum;
  logic [EXY_ACC_W-1:0]                ey_group_carry;

  for (genvar j = 0; j < CORE_PHI; j++) begin : g_extend
    assign ex_operands[j] = EXY_ACC_W'(signed'(s2_ex_q[j]));
    assign ey_operands[j] = EXY_ACC_W'(signed'(s2_ey_q[j]));
  end

  dbk_esums_csa #(
      .OPERANDS(CORE_PHI),
      .WIDTH   (EXY_ACC_W)
  ) u_ex_csa (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .operands_i(ex_operands),
      .sum_o     (ex_group_sum),
      .carry_o   (ex_group_carry)
  );

  dbk_esums_csa #(
      .OPERANDS(CORE_PHI),
      .WIDTH   (EXY_ACC_W)
  ) u_ey_csa (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .operands_i(ey_operands),
      .sum_o     (ey_group_sum),
      .carry_o   (ey_group_carry)
  );

  logic [LOOP_OPERANDS-1:0][EXY_ACC_W-1:0] ex_loop;
  logic [LOOP_OPERANDS-1:0][EXY_ACC_W-1:0] ey_loop;
  logic [LOOP_OPERANDS-1:0][ ET_ACC_W-1:0] et_loop;
  logic [    EXY_ACC_W-1:0]                ex_acc_sum_d;
  logic [    EXY_ACC_W-1:0]                ex_acc_carry_d;
  logic [    EXY_ACC_W-1:0]                ey_acc_sum_d;
  logic [    EXY_ACC_W-1:0]                ey_acc_carry_d;
  logic [     ET_ACC_W-1:0]                et_acc_sum_d;
  logic [     ET_ACC_W-1:0]                et_acc_carry_d;
  logic [    EXY_ACC_W-1:0]                ex_acc_sum_q;
  logic [    EXY_ACC_W-1:0]                ex_acc_carry_q;
  logic [    EXY_ACC_W-1:0]                ey_acc_sum_q;
  logic [    EXY_ACC_W-1:0]                ey_acc_carry_q;
  logic [     ET_ACC_W-1:0]                et_acc_sum_q;
  logic [     ET_ACC_W-1:0]                et_acc_carry_q;
  logic                                    tower_sat_q;
  logic                                    rows_done_q;

  assign ex_loop = {
    s2_first_q ? '0 : ex_acc_carry_q, s2_first_q ? '0 : ex_acc_sum_q, ex_group_carry, ex_group_sum
  };
  assign ey_loop = {
    s2_first_q ? '0 : ey_acc_carry_q, s2_first_q ? '0 : ey_acc_sum_q, ey_group_carry, ey_group_sum
  };
  assign et_loop = {
    s2_first_q ? '0 : et_acc_carry_q, s2_first_q ? '0 : et_acc_sum_q, s2_et_carry_q, s2_et_sum_q
  };

  dbk_esums_csa #(
      .OPERANDS(LOOP_OPERANDS),
      .WIDTH   (EXY_ACC_W)
  ) u_ex_acc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .operands_i(ex_loop),
      .sum_o     (ex_acc_sum_d),
      .carry_o   (ex_acc_carry_d)
  );

  dbk_esums_csa #(
      .OPERANDS(LOOP_OPERANDS),
      .WIDTH   (EXY_ACC_W)
  ) u_ey_acc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .operands_i(ey_loop),
      .sum_o     (ey_acc_sum_d),
      .carry_o   (ey_acc_carry_d)
  );

  dbk_esums_csa #(
      .OPERANDS(LOOP_OPERANDS),
      .WIDTH   (ET_ACC_W)
  ) u_et_acc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .operands_i(et_loop),
      .sum_o     (et_acc_sum_d),
      .carry_o   (et_acc_carry_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tower_sat_q <= 1'b0;
      rows_done_q <= 1'b0;
    end else begin
      rows_done_q <= s2_valid_q && s2_last_q;
      if (s2_valid_q) begin
        tower_sat_q <= (s2_sat_q || (tower_sat_q && !s2_first_q));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      ex_acc_sum_q   <= ex_acc_sum_d;
      ex_acc_carry_q <= ex_acc_carry_d;
      ey_acc_sum_q   <= ey_acc_sum_d;
      ey_acc_carry_q <= ey_acc_carry_d;
      et_acc_sum_q   <= et_acc_sum_d;
      et_acc_carry_q <= et_acc_carry_d;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: resolve, shift, clamp and queue until HT is known
  // --------------------------------------------------------------------------
  logic signed [    EXY_ACC_W-1:0] ex_total;
  logic signed [    EXY_ACC_W-1:0] ey_total;
  logic        [     ET_ACC_W-1:0] et_total;
  logic signed [EXY_SHIFTED_W-1:0] ex_shifted;
  logic signed [EXY_SHIFTED_W-1:0] ey_shifted;
  logic                            ex_clamp;
  logic                            ey_clamp;
  logic                            et_clamp;
  sums_t                           row_sums;

  function automatic logic [SUM_W-1:0] clamp_signed(input logic [EXY_SHIFTED_W-1:0] value,
                                                    input logic clamp);
    logic [SUM_W-1:0] result;
    if (!clamp) begin
      result = value[SUM_W-1:0];
    end else if (value[EXY_SHIFTED_W-1]) begin
      result = {1'b1, {(SUM_W - 1) {1'b0}}};
    end else begin
      result = {1'b0, {(SUM_W - 1) {1'b1}}};
    end
    return result;
  endfunction

  assign ex_total   = ex_acc_sum_q + ex_acc_carry_q;
  assign ey_total   = ey_acc_sum_q + ey_acc_carry_q;
  assign et_total   = et_acc_sum_q + et_acc_carry_q;
  assign ex_shifted = EXY_SHIFTED_W'(ex_total >>> TRIG_SHIFT);
  assign ey_shifted = EXY_SHIFTED_W'(ey_total >>> TRIG_SHIFT);
  assign ex_clamp   = (ex_shifted != EXY_SHIFTED_W'(signed'(ex_shifted[SUM_W-1:0])));
  assign ey_clamp   = (ey_shifted != EXY_SHIFTED_W'(signed'(ey_shifted[SUM_W-1:0])));
  assign et_clamp   = |et_total[ET_ACC_W-1:SUM_W];

  always_comb begin
    row_sums        = '0;
    row_sums.et     = et_clamp ? '1 : et_total[SUM_W-1:0];
    row_sums.et_sat = et_clamp || tower_sat_q;
    row_sums.ex     = clamp_signed(ex_shifted, ex_clamp);
    row_sums.ey     = clamp_signed(ey_shifted, ey_clamp);
    row_sums.ex_sat = ex_clamp || tower_sat_q;
    row_sums.ey_sat = ey_clamp || tower_sat_q;
  end

  // The jet batches of a crossing can end after the rows of the next
  // crossing are summed, so finished row sums wait here for their HT.
  // A push into a full queue and a pop from an empty one are dropped.
  logic                      queue_push;
  logic                      queue_pop;
  logic                      queue_empty;
  logic                      queue_full;
  sums_t                     queue_head;
  logic  [QUEUE_COUNT_W-1:0] queue_count;

  assign queue_push = rows_done_q;

  dbk_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(sums_t))
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push && !queue_full),
      .data_i (row_sums),
      .pop_i  (queue_pop && !queue_empty),
      .data_o (queue_head),
      .empty_o(queue_empty),
      .full_o (queue_full),
      .count_o(queue_count)
  );

  // ==========================================================================
  // HT
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Batch position
  // --------------------------------------------------------------------------
  // The jet batches carry no crossing marker, so they are counted from reset.
  logic [BATCH_W-1:0] batch_q;
  logic               batch_first;
  logic               batch_last;

  assign batch_first = (batch_q == '0);
  assign batch_last  = (batch_q == BATCH_W'(CORE_GROUPS - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      batch_q <= '0;
    end else if (jet_valid_i) begin
      batch_q <= batch_last ? '0 : batch_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: threshold
  // --------------------------------------------------------------------------
  logic                               h1_valid_q;
  logic                               h1_first_q;
  logic                               h1_last_q;
  logic                               h1_sat_q;
  logic [JET_BATCH-1:0][HT_ACC_W-1:0] h1_energy_q;
  logic [JET_BATCH-1:0]               passes;

  for (genvar i = 0; i < JET_BATCH; i++) begin : g_threshold
    assign passes[i] = jet_cand_i[i].obj.valid &&
                       HT_THRESHOLD_W'(jet_cand_i[i].et_sub) >= ht_threshold;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h1_valid_q <= 1'b0;
      h1_first_q <= 1'b0;
      h1_last_q  <= 1'b0;
      h1_sat_q   <= 1'b0;
    end else begin
      h1_valid_q <= jet_valid_i;
      h1_first_q <= jet_valid_i && batch_first;
      h1_last_q  <= jet_valid_i && batch_last;
      h1_sat_q   <= 1'b0;
      for (int i = 0; i < JET_BATCH; i++) begin
        if (jet_valid_i && passes[i] && jet_cand_i[i].obj.sat) begin
          h1_sat_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < JET_BATCH; i++) begin
      h1_energy_q[i] <= passes[i] ? HT_ACC_W'(jet_cand_i[i].et_sub) : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: accumulate
  // --------------------------------------------------------------------------
  logic [ JET_BATCH:0][HT_ACC_W-1:0] ht_operands;
  logic [HT_ACC_W-1:0]               ht_sum;
  logic [HT_ACC_W-1:0]               ht_carry;
  logic [HT_ACC_W-1:0]               ht_acc_q;
  logic                              ht_sat_q;
  logic                              ht_done_q;

  assign ht_operands[JET_BATCH-1:0] = h1_energy_q;
  assign ht_operands[JET_BATCH]     = h1_first_q ? '0 : ht_acc_q;

  dbk_esums_csa #(
      .OPERANDS(JET_BATCH + 1),
      .WIDTH   (HT_ACC_W)
  ) u_ht_csa (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .operands_i(ht_operands),
      .sum_o     (ht_sum),
      .carry_o   (ht_carry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ht_sat_q  <= 1'b0;
      ht_done_q <= 1'b0;
    end else begin
      ht_done_q <= h1_valid_q && h1_last_q;
      if (h1_valid_q) begin
        ht_sat_q <= h1_sat_q || (ht_sat_q && !h1_first_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (h1_valid_q) begin
      ht_acc_q <= ht_sum + ht_carry;
    end
  end

  // ==========================================================================
  // Output
  // ==========================================================================
  logic  ht_clamp;
  sums_t sums_d;
  sums_t sums_q;
  logic  sums_valid_q;

  assign ht_clamp  = |ht_acc_q[HT_ACC_W-1:SUM_W];
  assign queue_pop = ht_done_q;

  always_comb begin
    sums_d        = queue_empty ? '0 : queue_head;
    sums_d.ht     = ht_clamp ? '1 : ht_acc_q[SUM_W-1:0];
    sums_d.ht_sat = ht_clamp || ht_sat_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_valid_q <= 1'b0;
      sums_q       <= '0;
    end else begin
      sums_valid_q <= ht_done_q;
      if (ht_done_q) begin
        sums_q <= sums_d;
      end
    end
  end

  assign sums_valid_o = sums_valid_q;
  assign sums_o       = sums_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  if (ESUMS_ROWS_QUEUED_DELAY > ESUMS_DONE_DELAY - 1) begin : g_rows_late
    $error("row sums reach the queue after the last jet batch has been summed");
  end

  logic core_last;

  assign core_last = core_group && rows_group_i == GROUP_W'(LAST_CORE_GROUP);

  `DBK_ASSERT(queue_no_overflow_a, queue_push |-> !queue_full, clk_i, rst_ni)
  `DBK_ASSERT(queue_no_underflow_a, queue_pop |-> !queue_empty, clk_i, rst_ni)
  `DBK_ASSERT(core_groups_in_order_a, s1_valid_q && !s1_last_q |=> s1_valid_q && !s1_first_q,
              clk_i, rst_ni)
  `DBK_ASSERT(first_group_starts_a, rows_first_i |-> rows_valid_i && rows_group_i == '0, clk_i,
              rst_ni)
  `DBK_ASSERT(rows_queued_on_time_a, core_last |-> ##(ESUMS_ROW_STAGES-1) queue_push, clk_i, rst_ni)
  `DBK_ASSERT(sums_on_time_a, jet_valid_i && batch_last |-> ##ESUMS_HT_STAGES sums_valid_o, clk_i,
              rst_ni)
  `DBK_ASSERT(sums_after_last_batch_a, sums_valid_o |-> $past(jet_valid_i && batch_last,
                                                              ESUMS_HT_STAGES), clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(sums_valid_known_a, sums_valid_o, clk_i, rst_ni)

  `DBK_COVER(queue_full_c, queue_full, clk_i, rst_ni)
  `DBK_COVER(queue_two_crossings_c, queue_count >= QUEUE_COUNT_W'(2), clk_i, rst_ni)
  `DBK_COVER(ht_clamped_c, ht_done_q && ht_clamp, clk_i, rst_ni)

endmodule
