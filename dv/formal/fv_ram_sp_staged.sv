// ============================================================================
// fv_ram_sp_staged.sv : staged RAM wrapper without its falling-edge stage
// ============================================================================

// Stands in for dbk_ram_sp_staged in the proofs, whose solver steps are rising
// edges only. The stage leaves the request timing of dbk_ram_sp unchanged,
// so the request goes straight to the RAM stand-in.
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

  logic unused;
  assign unused = rst_ni;

  dbk_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (en_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );

endmodule
