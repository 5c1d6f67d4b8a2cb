// ============================================================================
// thm_cmac.v : complex multiply lane, three multipliers and five adders
// ============================================================================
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

  // Three-multiply product
  //   k1 = br (ar + ai), k2 = ar (bi - br), k3 = ai (br + bi)
  //   re = k1 - k3, im = k1 + k2
  localparam SAW = AW + 1;
  localparam SBW = BW + 1;
  localparam KW = SAW + SBW;

  // --------------------------------------------------------------------------
  // Pre-add
  // --------------------------------------------------------------------------
  // The keep attribute stops synthesis from merging the a registers of lanes
  // that run in lock-step. One shared copy would drive every lane's
  // multipliers and miss the clock.
  reg         [    2:0] valid_reg;
  (* keep *)
  reg signed  [SAW-1:0] asum_reg;
  (* keep *)
  reg signed  [ AW-1:0] ar_reg;
  (* keep *)
  reg signed  [SAW-1:0] ai_reg;
  reg signed  [ BW-1:0] br_reg;
  reg signed  [SBW-1:0] bdif_reg;
  reg signed  [SBW-1:0] bsum_reg;

  // Conjugate a by negating ai
  wire signed [SAW-1:0] ai_eff = s_conj ? -{s_a_im[AW-1], s_a_im} : {s_a_im[AW-1], s_a_im};

  always @(posedge clk) begin
    asum_reg <= {s_a_re[AW-1], s_a_re} + ai_eff;
    ar_reg   <= s_a_re;
    ai_reg   <= ai_eff;
    br_reg   <= s_b_re;
    bdif_reg <= {s_b_im[BW-1], s_b_im} - {s_b_re[BW-1], s_b_re};
    bsum_reg <= {s_b_re[BW-1], s_b_re} + {s_b_im[BW-1], s_b_im};
  end

  // --------------------------------------------------------------------------
  // Multiply
  // --------------------------------------------------------------------------
  // Each product is split on its second operand into a signed high part and
  // an unsigned low part of LOW bits, because one full multiply misses the
  // clock at the slow corner. The post-add joins the halves.
  localparam LOW = 9;
  localparam HW1 = SAW - LOW;
  localparam HW2 = SBW - LOW;

  reg signed [BW+HW1-1:0] k1_hi_reg;
  reg signed [   BW+LOW:0] k1_lo_reg;
  reg signed [AW+HW2-1:0] k2_hi_reg;
  reg signed [   AW+LOW:0] k2_lo_reg;
  reg signed [SAW+HW2-1:0] k3_hi_reg;
  reg signed [  SAW+LOW:0] k3_lo_reg;

  wire signed [HW1-1:0] asum_hi = asum_reg[SAW-1:LOW];
  wire signed [  LOW:0] asum_lo = {1'b0, asum_reg[LOW-1:0]};
  wire signed [HW2-1:0] bdif_hi = bdif_reg[SBW-1:LOW];
  wire signed [  LOW:0] bdif_lo = {1'b0, bdif_reg[LOW-1:0]};
  wire signed [HW2-1:0] bsum_hi = bsum_reg[SBW-1:LOW];
  wire signed [  LOW:0] bsum_lo = {1'b0, bsum_reg[LOW-1:0]};

  always @(posedge clk) begin
    k1_hi_reg <= br_reg * asum_hi;
    k1_lo_reg <= br_reg * asum_lo;
    k2_hi_reg <= ar_reg * bdif_hi;
    k2_lo_reg <= ar_reg * bdif_lo;
    k3_hi_reg <= ai_reg * bsum_hi;
    k3_lo_reg <= ai_reg * bsum_lo;
  end

  // --------------------------------------------------------------------------
  // Post-add
  // --------------------------------------------------------------------------
  // verilog_format: off
  wire signed [KW-1:0] k1 = ($signed({{(KW - BW - HW1) {k1_hi_reg[BW+HW1-1]}}, k1_hi_reg}) <<< LOW) +
                            {{(KW - BW - LOW - 1) {k1_lo_reg[BW+LOW]}}, k1_lo_reg};
  wire signed [KW-1:0] k2 = ($signed({{(KW - AW - HW2) {k2_hi_reg[AW+HW2-1]}}, k2_hi_reg}) <<< LOW) +
                            {{(KW - AW - LOW - 1) {k2_lo_reg[AW+LOW]}}, k2_lo_reg};
  wire signed [KW-1:0] k3 = ($signed({{(KW - SAW - HW2) {k3_hi_reg[SAW+HW2-1]}}, k3_hi_reg}) <<< LOW) +
                            {{(KW - SAW - LOW - 1) {k3_lo_reg[SAW+LOW]}}, k3_lo_reg};
  // verilog_format: on

  always @(posedge clk) begin
    m_p_re <= k1 - k3;
    m_p_im <= k1 + k2;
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
