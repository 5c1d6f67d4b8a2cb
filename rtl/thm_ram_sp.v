// ============================================================================
// thm_ram_sp.v : single-port RAM wrapper
// ============================================================================
// One access a cycle. Read data appears one cycle after an enabled read and
// holds until the next enabled read. Contents are not reset.
module thm_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 256,
    parameter ADDRW = 8
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [ADDRW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output reg  [WIDTH-1:0] rdata
);

  // Storage
  // A build for layout replaces this array with the PDK macro tiling when
  // DEPTH x WIDTH exceeds 4,096 bits (see syn/).
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
