// ============================================================================
// M41_miter.sv : Whiten operand logic against its M41 copy
// ============================================================================

module thm_store_miter (
    input wire       clk,
    input wire       c0_valid,
    input wire [3:0] cur_nl
);

  wire trigger;

  // Inputs left open here are driven by free values that both sides share
  thm_store_equiv u_equiv (
      .in_c0_valid_reg_q(c0_valid),
      .in_cur_nl        (cur_nl),
      .trigger          (trigger)
  );

  // A task has one to eight layers, and the layer count of the Whiten
  // program is loaded at its start from the H buffer's 3-bit column count.
  always @(*) if (c0_valid) assume (cur_nl <= 4'd8);

endmodule
