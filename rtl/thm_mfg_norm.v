// ============================================================================
// thm_mfg_norm.v : shift, round half up and saturate
// ============================================================================
`include "thm_defs.vh"

module thm_mfg_norm #(
    parameter VW = 38,
    parameter WA = 24,
    parameter WB = 16,
    parameter OW = 24
) (
    input  wire                              clk,
    input  wire signed [             VW-1:0] s_value,
    input  wire        [`THM_MFG_SHIFTW-1:0] s_amount,
    input  wire                              s_mode,
    output reg signed  [             OW-1:0] m_value,
    output reg                               m_sat
);

  localparam XW = VW + 23;
  localparam CW = OW + 2;

  // --------------------------------------------------------------------------
  // Shift and clamp
  // --------------------------------------------------------------------------
  // The result is sat_W(shl(v, 22 - amount)) with amount in 0 to 56. t keeps
  // one bit below it and is clamped to W + 2 bits, which keeps the saturation.
  wire signed [XW-1:0] x = {s_value, 23'd0};
  wire signed [XW-1:0] t = x >>> s_amount;

  wire                 fit_a = (t[XW-1:WA+1] == {(XW - WA - 1) {t[XW-1]}});
  wire                 fit_b = (t[XW-1:WB+1] == {(XW - WB - 1) {t[XW-1]}});
  localparam [CW-1:0] MAX_A = (1 << (WA + 1)) - 1;
  localparam [CW-1:0] MAX_B = (1 << (WB + 1)) - 1;
  localparam [CW-1:0] MIN_A = ~MAX_A;
  localparam [CW-1:0] MIN_B = ~MAX_B;

  reg signed [CW-1:0] clamp_next;
  reg signed [CW-1:0] clamp_reg;
  reg                 mode_reg;

  always @(*) begin
    if (!s_mode) begin
      clamp_next = fit_a ? t[CW-1:0] : (t[XW-1] ? MIN_A : MAX_A);
    end else begin
      clamp_next = fit_b ? t[CW-1:0] : (t[XW-1] ? MIN_B : MAX_B);
    end
  end

  always @(posedge clk) begin
    clamp_reg <= clamp_next;
    mode_reg  <= s_mode;
  end

  // --------------------------------------------------------------------------
  // Round and saturate
  // --------------------------------------------------------------------------
  // (2a + b + 1) / 2 rounded down is a + b
  wire signed [CW-1:0] rounded = {clamp_reg[CW-1], clamp_reg[CW-1:1]} + {{(CW - 1) {1'b0}}, clamp_reg[0]};
  wire in_a = (rounded[CW-1:WA-1] == {(CW - WA + 1) {rounded[CW-1]}});
  wire in_b = (rounded[CW-1:WB-1] == {(CW - WB + 1) {rounded[CW-1]}});
  localparam [OW-1:0] TOP_A = (1 << (WA - 1)) - 1;
  localparam [OW-1:0] TOP_B = (1 << (WB - 1)) - 1;

  always @(posedge clk) begin
    if (!mode_reg) begin
      m_value <= in_a ? rounded[OW-1:0] : (rounded[CW-1] ? ~TOP_A : TOP_A);
      m_sat   <= !in_a;
    end else begin
      m_value <= in_b ? rounded[OW-1:0] : (rounded[CW-1] ? ~TOP_B : TOP_B);
      m_sat   <= !in_b;
    end
  end

endmodule
