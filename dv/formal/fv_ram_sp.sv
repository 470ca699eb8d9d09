// ============================================================================
// fv_ram_sp.sv : single-port RAM with solver-chosen read data
// ============================================================================

// Stands in for dbk_ram_sp in the proofs. Read data is left undriven and made
// free by the proof script, so a proof holds for any RAM contents.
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
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      rdata_q <= free_data;
    end
  end

  assign rdata_o = rdata_q;

  logic unused;
  assign unused = ^{addr_i, wdata_i};

endmodule
