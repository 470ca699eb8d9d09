// ============================================================================
// fv_ram_sp.sv : single-port RAM with solver-chosen read data
// ============================================================================

// Stands in for dbk_ram_sp in the proofs. Read data is left undriven and made
// free by the proof script in every cycle, so a proof holds for any RAM
// contents and does not count on data held between reads.
module dbk_ram_sp #(
    parameter  int DEPTH  = 512,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] free_data;

  assign rdata_o = free_data;

  logic unused;
  assign unused = ^{clk_i, en_i, we_i, addr_i, wdata_i};

endmodule
