// ============================================================================
// fakeram7_256x256.v : behavioral model of the fakeram7_256x256 macro
// ============================================================================

module fakeram7_256x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [7:0]       addr_in,
    input  [255:0]     wd_in,
    output reg [255:0] rd_out
);

  reg [255:0] mem [0:255];

  // Output unknown unless enabled, old word on a write
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {256{1'bx}};
    end
  end

endmodule
