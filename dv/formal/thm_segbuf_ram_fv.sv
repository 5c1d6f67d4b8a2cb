// ============================================================================
// thm_segbuf_ram_fv.sv : one-word abstract RAM for the segment buffer proof
// ============================================================================
// Stands in for thm_ram_sp. Only the low 16 bits of the word at the chosen
// address are stored.
// Reads of any other address return free data with the top bit clear, and
// the chosen word always reads back with the top bit set, so the harness
// checks exactly the words that came from the chosen address.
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

  (* anyconst *) wire [ADDRW-1:0] chosen;
  (* anyseq *) wire [WIDTH-2:0] junk;

  reg [     15:0] word_reg;
  reg             chosen_read_reg;

  always @(*) begin
    assume (chosen < DEPTH);
  end

  always @(posedge clk) begin
    if (en && we && addr == chosen) begin
      word_reg <= wdata[15:0];
    end
    if (en && !we) begin
      rdata           <= (addr == chosen) ? {1'b1, junk[WIDTH-2:16], word_reg} : {1'b0, junk};
      chosen_read_reg <= (addr == chosen);
    end
  end

endmodule
