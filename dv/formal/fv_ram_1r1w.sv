// ============================================================================
// fv_ram_1r1w.sv : 1R1W RAM with solver-chosen read data
// ============================================================================

// Stands in for dbk_ram_1r1w in the proofs, with read data free in every
// cycle, so that no proof counts on data held between reads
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

  assign rdata_o = free_data;

  logic unused;
  assign unused = ^{clk_i, we_i, waddr_i, wdata_i, re_i, raddr_i};

endmodule
