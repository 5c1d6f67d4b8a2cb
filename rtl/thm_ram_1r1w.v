// ============================================================================
// thm_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================
// A read of the address written in the same cycle returns the old word.
// Read data appears one cycle after an enabled read and holds until the next.
module thm_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter ADDRW = 6
) (
    input  wire             clk,
    input  wire             we,
    input  wire [ADDRW-1:0] waddr,
    input  wire [WIDTH-1:0] wdata,
    input  wire             re,
    input  wire [ADDRW-1:0] raddr,
    output reg  [WIDTH-1:0] rdata
);

  // Storage
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  always @(posedge clk) begin
    if (re) begin
      rdata <= mem[raddr];
    end
  end

endmodule
