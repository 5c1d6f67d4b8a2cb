// ============================================================================
// thm_dmp_ram_fv.sv : one-word abstract RAM for the row readout proof
// ============================================================================
// Stands in for thm_ram_1r1w. Only the low 16 bits of the word at the chosen
// address are stored. A read of the chosen word returns it with the top bit
// set, a read of any other address free data with the top bit clear, and a
// cycle without a read wholly free data.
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

  (* anyconst *) wire [ADDRW-1:0] chosen;
  (* anyseq *) wire [WIDTH-2:0] junk;
  (* anyseq *) wire [WIDTH-1:0] noise;

  reg [15:0] word_reg;

  always @(*) begin
    assume (chosen < DEPTH);
  end

  always @(posedge clk) begin
    if (we && waddr == chosen) begin
      word_reg <= wdata[15:0];
    end
    if (re) begin
      rdata <= (raddr == chosen) ? {1'b1, junk[WIDTH-2:16], word_reg} : {1'b0, junk};
    end else begin
      rdata <= noise;
    end
  end

endmodule
