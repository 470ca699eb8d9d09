// ============================================================================
// ram_cut.sv : RAM wrappers cut into shared ports for proofs
// ============================================================================

// The proof flow blackboxes mutant_ram_port and turns its pins into miter
// ports, so both copies read the same data and must issue the same accesses.
// Address and data are masked where the RAM ignores them.
module mutant_ram_port #(
    parameter int WIDTH  = 64,
    parameter int ADDR_W = 6
) (
    input  logic              read_i,
    input  logic [ADDR_W-1:0] read_addr_i,
    input  logic              write_i,
    input  logic [ADDR_W-1:0] write_addr_i,
    input  logic [WIDTH-1:0]  wdata_i,
    output logic [WIDTH-1:0]  rdata_o
);
endmodule

module dbk_ram_sp #(
    parameter int DEPTH  = 512,
    parameter int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [WIDTH-1:0]  wdata_i,
    output logic [WIDTH-1:0]  rdata_o
);

  logic read;
  logic write;

  assign read  = en_i && !we_i;
  assign write = en_i && we_i;

  mutant_ram_port #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_port (
      .read_i      (read),
      .read_addr_i (read ? addr_i : '0),
      .write_i     (write),
      .write_addr_i(write ? addr_i : '0),
      .wdata_i     (write ? wdata_i : '0),
      .rdata_o     (rdata_o)
  );

endmodule

module dbk_ram_1r1w #(
    parameter int DEPTH  = 64,
    parameter int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [WIDTH-1:0]  wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [WIDTH-1:0]  rdata_o
);

  mutant_ram_port #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_port (
      .read_i      (re_i),
      .read_addr_i (re_i ? raddr_i : '0),
      .write_i     (we_i),
      .write_addr_i(we_i ? waddr_i : '0),
      .wdata_i     (we_i ? wdata_i : '0),
      .rdata_o     (rdata_o)
  );

endmodule
