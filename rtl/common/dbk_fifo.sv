// ============================================================================
// dbk_fifo.sv : flip-flop FIFO with first-word fall-through
// ============================================================================

module dbk_fifo #(
    parameter  int DEPTH   = 4,
    parameter  int WIDTH   = 8,
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [  WIDTH-1:0] data_i,
    input  logic               pop_i,
    output logic [  WIDTH-1:0] data_o,
    output logic               empty_o,
    output logic               full_o,
    output logic [COUNT_W-1:0] count_o
);

  `include "dbk_assert.svh"

  localparam int LAST = DEPTH - 1;

  // --------------------------------------------------------------------------
  // Pointers and fill level
  // --------------------------------------------------------------------------
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(LAST)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop_i) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + COUNT_W'(push_i) - COUNT_W'(pop_i);
    end
  end

  assign empty_o = (count_q == '0);
  assign full_o  = (count_q == COUNT_W'(DEPTH));
  assign count_o = count_q;

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_ptr_q] <= data_i;
    end
  end

  assign data_o = mem_q[rd_ptr_q];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `DBK_ASSERT(no_push_when_full_a, push_i |-> !full_o || pop_i, clk_i, rst_ni)
  `DBK_ASSERT(no_pop_when_empty_a, pop_i |-> !empty_o, clk_i, rst_ni)
  `DBK_ASSERT(count_in_range_a, count_q <= COUNT_W'(DEPTH), clk_i, rst_ni)

  int unsigned ptr_distance;

  assign ptr_distance = (wr_ptr_q >= rd_ptr_q) ? 32'(wr_ptr_q) - 32'(rd_ptr_q)
                                               : 32'(wr_ptr_q) + DEPTH - 32'(rd_ptr_q);

  `DBK_ASSERT(pointers_match_count_a,
              32'(count_q) == ptr_distance || (count_q == COUNT_W'(DEPTH) && ptr_distance == 0),
              clk_i, rst_ni)
  `DBK_ASSERT_KNOWN(data_out_known_a, empty_o || !$isunknown(data_o), clk_i, rst_ni)

endmodule
