// ============================================================================
// thm_mfg_rhs.v : array A right-hand sides of a precoder task
// ============================================================================
`include "thm_defs.vh"

module thm_mfg_rhs (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 s_valid,
    input  wire [        `THM_MFG_QUARTERW-1:0] s_lane,
    input  wire [`THM_NL*`THM_NR*`THM_CW/4-1:0] s_row,
    input  wire [                `THM_RSCW-1:0] s_rsc,
    input  wire [              `THM_LAYERW-1:0] s_last,
    input  wire [           `THM_MFG_TASKW-1:0] s_task,
    input  wire                                 s_end,
    output reg                                  m_valid,
    output reg  [                 `THM_REW-1:0] m_word,
    output reg  [           `THM_MFG_TASKW-1:0] m_task,
    output reg                                  m_end
);

  localparam IQW = `THM_IQW;
  localparam VW = IQW + 1;
  localparam SHW = 5;
  localparam XW = IQW + 4;

  // rsc + 4, the left shift before the rounding by 4 bits
  localparam [SHW-1:0] RSC_BIAS = 5'd4;

  genvar k;

  // ==========================================================================
  // Scale
  // ==========================================================================
  // shl(v, rsc) for rsc in -4 to 13: v is shifted left by rsc + 4 and
  // rounded half up by 4 bits, which is exact for rsc >= 0. The bits above
  // the 16 of the result are dropped, and so is the saturation, because
  // abs(S_mk)^2 <= T_kk < 2^(t + 1) keeps every result within 2^14 in
  // magnitude (arithmetic chapter, section 11.3). The checker asserts that.
  function [IQW-1:0] scale;
    input signed [VW-1:0] value;
    input [SHW-1:0] amount;
    // Bits 2 to 0 lie below the rounding bit
    /* verilator lint_off UNUSEDSIGNAL */
    reg [XW-1:0] wide;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      wide  = {{(XW - VW) {value[VW-1]}}, value} << amount;
      scale = wide[XW-1:4] + {{(IQW - 1) {1'b0}}, wide[3]};
    end
  endfunction

  wire [SHW-1:0] amount = s_rsc + RSC_BIAS;
  wire [`THM_NL-1:0] layers = {`THM_NL{1'b1}} >> (~s_last);

  // ==========================================================================
  // RE word: conj(S) of antenna m for every layer
  // ==========================================================================
  wire [`THM_REW-1:0] word;

  generate
    for (k = 0; k < `THM_NL; k = k + 1) begin : g_layer
      wire [`THM_CW-1:0] entry = s_row[`THM_NR*`THM_CW/4*k+`THM_CW*s_lane+:`THM_CW];
      wire signed [VW-1:0] part_re = {entry[IQW-1], entry[IQW-1:0]};
      wire signed [VW-1:0] part_im = -{entry[`THM_CW-1], entry[`THM_CW-1:IQW]};

      wire [IQW-1:0] scaled_re = scale(part_re, amount);
      wire [IQW-1:0] scaled_im = scale(part_im, amount);

      assign word[`THM_CW*k+:`THM_CW] = layers[k] ? {scaled_im, scaled_re} : {`THM_CW{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= s_valid;
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      m_word <= word;
      m_task <= s_task;
      m_end  <= s_end;
    end
  end

endmodule
