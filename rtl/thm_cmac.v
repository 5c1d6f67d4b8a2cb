// ============================================================================
// thm_cmac.v : complex multiply lane, three multipliers and five adders
// ============================================================================
// p = a * b, or conj(a) * b when conj_a is set, exact. Three register
// stages: pre-add, multiply, post-add. The caller accumulates.
module thm_cmac #(
    parameter AW = 16,
    parameter BW = 16,
    parameter PW = AW + BW + 2
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 s_valid,
    input  wire                 s_conj,
    input  wire signed [AW-1:0] s_a_re,
    input  wire signed [AW-1:0] s_a_im,
    input  wire signed [BW-1:0] s_b_re,
    input  wire signed [BW-1:0] s_b_im,
    output wire                 m_valid,
    output reg signed  [PW-1:0] m_p_re,
    output reg signed  [PW-1:0] m_p_im
);

  // (ar + j ai)(br + j bi):
  //   k1 = br (ar + ai), k2 = ar (bi - br), k3 = ai (br + bi)
  //   re = k1 - k3, im = k1 + k2
  // conj(a) negates ai before the pre-add.
  localparam SAW = AW + 1;
  localparam SBW = BW + 1;
  localparam KW = SAW + SBW;

  // Pre-add stage
  reg  [        2:0] valid_reg;
  reg signed [SAW-1:0] asum_reg;
  reg signed [ AW-1:0] ar_reg;
  reg signed [SAW-1:0] ai_reg;
  reg signed [ BW-1:0] br_reg;
  reg signed [SBW-1:0] bdif_reg;
  reg signed [SBW-1:0] bsum_reg;

  wire signed [SAW-1:0] ai_eff = s_conj ? -{s_a_im[AW-1], s_a_im} : {s_a_im[AW-1], s_a_im};

  always @(posedge clk) begin
    asum_reg <= {s_a_re[AW-1], s_a_re} + ai_eff;
    ar_reg   <= s_a_re;
    ai_reg   <= ai_eff;
    br_reg   <= s_b_re;
    bdif_reg <= {s_b_im[BW-1], s_b_im} - {s_b_re[BW-1], s_b_re};
    bsum_reg <= {s_b_re[BW-1], s_b_re} + {s_b_im[BW-1], s_b_im};
  end

  // Multiply stage
  reg signed [KW-1:0] k1_reg;
  reg signed [KW-1:0] k2_reg;
  reg signed [KW-1:0] k3_reg;

  always @(posedge clk) begin
    k1_reg <= br_reg * asum_reg;
    k2_reg <= ar_reg * bdif_reg;
    k3_reg <= ai_reg * bsum_reg;
  end

  // Post-add stage
  always @(posedge clk) begin
    m_p_re <= k1_reg - k3_reg;
    m_p_im <= k1_reg + k2_reg;
  end

  // Valid pipe
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 3'b000;
    end else begin
      valid_reg <= {valid_reg[1:0], s_valid};
    end
  end

  assign m_valid = valid_reg[2];

endmodule
