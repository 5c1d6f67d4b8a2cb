// ============================================================================
// thm_fifo_probe.sv : storage taps of the flop FIFO for proofs
// ============================================================================
// Memory words cannot be named across the hierarchy in the proof flow, so
// this module is bound into every thm_fifo and the harness reads its wires.
module thm_fifo_probe #(
    parameter WIDTH = 32
) (
    input logic [WIDTH-1:0] word0,
    input logic [WIDTH-1:0] word1,
    input logic [WIDTH-1:0] word2,
    input logic [WIDTH-1:0] word3
);

  wire [WIDTH-1:0] words[0:3];

  assign words[0] = word0;
  assign words[1] = word1;
  assign words[2] = word2;
  assign words[3] = word3;

endmodule

bind thm_fifo thm_fifo_probe #(
    .WIDTH(WIDTH)
) u_probe (
    .word0(mem[0]),
    .word1(mem[1%DEPTH]),
    .word2(mem[2%DEPTH]),
    .word3(mem[3%DEPTH])
);
