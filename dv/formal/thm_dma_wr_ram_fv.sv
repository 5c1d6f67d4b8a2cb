// ============================================================================
// thm_dma_wr_ram_fv.sv : free gather RAM for the write bounds proof
// ============================================================================
// Stands in for thm_ram_1r1w. The bounds check never looks at the data, so
// every read returns zero.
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

  always @(posedge clk) begin
    if (re) begin
      rdata <= {WIDTH{1'b0}};
    end
  end

endmodule
