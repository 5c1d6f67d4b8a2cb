// ============================================================================
// thm_map_softbit.v : soft value of a bit from its prior byte
// ============================================================================
module thm_map_softbit (
    input  wire        [ 7:0] prior,
    output wire signed [15:0] tau
);

  // -128 reads as -127, whose entry is already the largest
  wire [ 6:0] magnitude = prior[7] ? ((prior == 8'h80) ? 7'd127 : 7'd0 - prior[6:0]) : prior[6:0];
  wire [14:0] value;

  thm_map_tanh_table u_table (
      .mag  (magnitude),
      .value(value)
  );

  assign tau = prior[7] ? -$signed({1'b0, value}) : $signed({1'b0, value});

endmodule
