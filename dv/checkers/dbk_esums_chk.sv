// ============================================================================
// dbk_esums_chk.sv : jet batch run checks of the energy sums
// ============================================================================

module dbk_esums_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic rows_valid_i,
    input logic rows_first_i,
    input logic jet_valid_i,
    input logic batch_first_i
);

  `include "dbk_assert.svh"

  // verilog_format: off
  localparam int COUNT_W = 40;
  localparam int STAMPS  = 8;
  localparam int INDEX_W = $clog2(STAMPS);
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Batch runs against crossings of rows
  // --------------------------------------------------------------------------
  // dbk_jet marks the first batch of each crossing for the sorter only, and
  // the batches of a crossing come on consecutive cycles. The k-th run since
  // reset must trail the k-th crossing of rows by the delay of the run before
  // it whenever both were in flight together, or HT is paired with the row
  // sums of another crossing.
  logic               jet_valid_q;
  logic               run_start;
  logic               unpaired;
  logic               overlap;
  logic               run_off;
  logic [COUNT_W-1:0] cycle_q;
  logic [COUNT_W-1:0] crossings_q;
  logic [COUNT_W-1:0] runs_q;
  logic [COUNT_W-1:0] run_cycle_q;
  logic [COUNT_W-1:0] delay_q;
  logic [COUNT_W-1:0] stamp_q     [STAMPS];
  logic [COUNT_W-1:0] stamp;

  assign run_start = jet_valid_i && !jet_valid_q;
  assign stamp     = stamp_q[runs_q[INDEX_W-1:0]];
  assign overlap   = (runs_q != '0) && (run_cycle_q > stamp);

  assign unpaired  = (runs_q >= crossings_q) || (crossings_q - runs_q > COUNT_W'(STAMPS));
  assign run_off   = run_start && (unpaired || (overlap && (cycle_q - stamp != delay_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jet_valid_q <= 1'b0;
      cycle_q     <= '0;
      crossings_q <= '0;
      runs_q      <= '0;
      run_cycle_q <= '0;
      delay_q     <= '0;
      for (int i = 0; i < STAMPS; i++) begin
        stamp_q[i] <= '0;
      end
    end else begin
      jet_valid_q <= jet_valid_i;
      cycle_q     <= cycle_q + 1'b1;
      if (rows_valid_i && rows_first_i) begin
        stamp_q[crossings_q[INDEX_W-1:0]] <= cycle_q;
        crossings_q                       <= crossings_q + 1'b1;
      end
      if (run_start) begin
        runs_q      <= runs_q + 1'b1;
        run_cycle_q <= cycle_q;
        delay_q     <= cycle_q - stamp;
      end
    end
  end

  // The batch count must restart with each run
  `DBK_ASSERT(batch_count_restarts_a, jet_valid_i |-> batch_first_i == !jet_valid_q, clk_i, rst_ni)
  `DBK_ASSERT(run_follows_crossing_a, !run_off, clk_i, rst_ni)

endmodule

bind dbk_esums dbk_esums_chk u_esums_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rows_valid_i (rows_valid_i),
    .rows_first_i (rows_first_i),
    .jet_valid_i  (jet_valid_i),
    .batch_first_i(batch_first)
);
