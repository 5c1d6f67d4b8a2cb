// ============================================================================
// thm_map_softbit.v : soft value of a bit from its prior byte
// ============================================================================
`include "thm_defs.vh"

module thm_map_softbit (
    input  wire        [    `THM_LLRW-1:0] prior,
    output wire signed [`THM_MAP_TAUW-1:0] tau
);

  // -128 reads as -127, whose entry is already the largest
  wire [`THM_MAP_MAGW-1:0] magnitude = prior[7] ? ((prior == 8'h80) ? 7'd127 : 7'd0 - prior[6:0]) : prior[6:0];
  wire [`THM_MAP_TANHW-1:0] value;

  thm_map_tanh_table u_table (
      .mag  (magnitude),
      .value(value)
  );

  assign tau = prior[7] ? -$signed({1'b0, value}) : $signed({1'b0, value});

endmodule
