// ============================================================================
// thm_segbuf_ram_fv.sv : one-word abstract RAM for the segment buffer proof
// ============================================================================
// Stands in for thm_ram_sp. Only the low 16 bits of the word at the chosen
// address are stored.
// Reads of any other address return free data with the top bit clear, and
// the chosen word always reads back with the top bit set, so the harness
// checks exactly the words that came from the chosen address. After a cycle
// without a read the output is wholly free, top bit included, so a reader
// that takes a word late can be handed a wrong word that looks chosen.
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
  (* anyseq *) wire [WIDTH-1:0] noise;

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
    end else begin
      rdata           <= noise;
      chosen_read_reg <= 1'b0;
    end
  end

endmodule
