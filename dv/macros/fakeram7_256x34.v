// ============================================================================
// fakeram7_256x34.v : model of the 256x34 single-port macro
// ============================================================================
module fakeram7_256x34 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [33:0] wd_in,
    output reg  [33:0] rd_out
);

  reg [33:0] mem[0:255];

  // Read data is made unknown after a write or an idle cycle, to catch a
  // reader that expects the macro to hold it.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {34{1'bx}};
    end
  end

endmodule
