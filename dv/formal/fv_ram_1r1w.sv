// ============================================================================
// fv_ram_1r1w.sv : 1R1W RAM with solver-chosen read data
// ============================================================================

// Stands in for dbk_ram_1r1w in the proofs, with free read data
module dbk_ram_1r1w #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] free_data;
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= free_data;
    end
  end

  assign rdata_o = rdata_q;

  logic unused;
  assign unused = ^{we_i, waddr_i, wdata_i, raddr_i};

endmodule
