// ============================================================================
// dbk_ram_sp_staged.sv : single-port RAM behind a falling-edge request stage
// ============================================================================

module dbk_ram_sp_staged #(
    parameter  int DEPTH  = 512,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  `include "dbk_assert.svh"

  // The request is taken on the falling edge, half a cycle before the macros
  // sample it. The macro clock pins are reached later than any register, so a
  // request straight from rising-edge logic would change inside their hold
  // window. Reads and writes keep the timing of dbk_ram_sp, provided that the
  // request comes from rising-edge logic and is stable by the falling edge.
  logic              en_q;
  logic              we_q;
  logic [ADDR_W-1:0] addr_q;
  logic [ WIDTH-1:0] wdata_q;

  always_ff @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q <= 1'b0;
    end else begin
      en_q <= en_i;
    end
  end

  always_ff @(negedge clk_i) begin
    we_q    <= we_i;
    addr_q  <= addr_i;
    wdata_q <= wdata_i;
  end

  dbk_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (en_q),
      .we_i   (we_q),
      .addr_i (addr_q),
      .wdata_i(wdata_q),
      .rdata_o(rdata_o)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // At the rising edge the stage holds the request of the closing cycle
  `DBK_ASSERT_KNOWN(enable_known_a, en_i, clk_i, rst_ni)
  `DBK_ASSERT(staged_enable_a, en_q == en_i, clk_i, rst_ni)
  `DBK_ASSERT(staged_request_a, en_i |-> (we_q == we_i) && (addr_q == addr_i), clk_i, rst_ni)
  `DBK_ASSERT(staged_write_a, en_i && we_i |-> wdata_q == wdata_i, clk_i, rst_ni)

endmodule
