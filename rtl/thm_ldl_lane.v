// ============================================================================
// thm_ldl_lane.v : complex multiply-accumulate lane of the LDL unit
// ============================================================================
// The accumulator sum leaves on m_re and m_im in the cycle it is formed,
// before its register.
module thm_ldl_lane #(
    parameter TAGW = 10
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_valid,
    input  wire                   s_first,
    input  wire                   s_last,
    input  wire                   s_conj,
    input  wire                   s_pair,
    input  wire                   s_neg,
    input  wire        [     4:0] s_shift,
    input  wire        [     1:0] s_sat,
    input  wire signed [    31:0] s_a_re,
    input  wire signed [    31:0] s_a_im,
    input  wire signed [    31:0] s_b_re,
    input  wire signed [    31:0] s_b_im,
    input  wire signed [    63:0] s_init_re,
    input  wire signed [    63:0] s_init_im,
    input  wire        [TAGW-1:0] s_tag,
    output wire                   m_valid,
    output wire        [TAGW-1:0] m_tag,
    output wire signed [    63:0] m_re,
    output wire signed [    63:0] m_im
);

  localparam SAT_NONE = 2'd0;
  localparam SAT_32 = 2'd1;

  // ------------------------------------------------------------------------
  // Operand stage
  // ------------------------------------------------------------------------
  // conj:  re = ar br + ai bi, im = ai br - ar bi
  // plain: re = ar br - ai bi, im = ar bi + ai br
  // pair:  re = ar ar + ai ai, im = br br + bi bi
  reg signed [31:0] x0_reg, x1_reg, x2_reg, x3_reg;
  reg signed [31:0] y0_reg, y1_reg, y2_reg, y3_reg;
  reg                   conj1_reg;
  reg                   pair1_reg;
  reg        [     4:0] shift1_reg;
  reg        [     1:0] sat1_reg;
  reg                   neg1_reg;
  reg                   first1_reg;
  reg                   last1_reg;
  reg signed [    63:0] init_re1_reg;
  reg signed [    63:0] init_im1_reg;
  reg        [TAGW-1:0] tag1_reg;

  always @(posedge clk) begin
    x0_reg       <= s_a_re;
    y0_reg       <= s_pair ? s_a_re : s_b_re;
    x1_reg       <= s_a_im;
    y1_reg       <= s_pair ? s_a_im : s_b_im;
    x2_reg       <= (s_conj & ~s_pair) ? s_a_im : (s_pair ? s_b_re : s_a_re);
    y2_reg       <= (s_conj | s_pair) ? s_b_re : s_b_im;
    x3_reg       <= (s_conj & ~s_pair) ? s_a_re : (s_pair ? s_b_im : s_a_im);
    y3_reg       <= (s_conj | s_pair) ? s_b_im : s_b_re;
    conj1_reg    <= s_conj;
    pair1_reg    <= s_pair;
    shift1_reg   <= s_shift;
    sat1_reg     <= s_sat;
    neg1_reg     <= s_neg;
    first1_reg   <= s_first;
    last1_reg    <= s_last;
    init_re1_reg <= s_init_re;
    init_im1_reg <= s_init_im;
    tag1_reg     <= s_tag;
  end

  // ------------------------------------------------------------------------
  // Partial products
  // ------------------------------------------------------------------------
  // Each 32 x 32 product is split at bit 16 of y and summed in the next stage.
  reg signed [47:0] hi0_reg, hi1_reg, hi2_reg, hi3_reg;
  reg signed [48:0] lo0_reg, lo1_reg, lo2_reg, lo3_reg;
  reg                   conj2_reg;
  reg                   pair2_reg;
  reg        [     4:0] shift2_reg;
  reg        [     1:0] sat2_reg;
  reg                   neg2_reg;
  reg                   first2_reg;
  reg                   last2_reg;
  reg signed [    63:0] init_re2_reg;
  reg signed [    63:0] init_im2_reg;
  reg        [TAGW-1:0] tag2_reg;

  always @(posedge clk) begin
    hi0_reg      <= x0_reg * $signed(y0_reg[31:16]);
    hi1_reg      <= x1_reg * $signed(y1_reg[31:16]);
    hi2_reg      <= x2_reg * $signed(y2_reg[31:16]);
    hi3_reg      <= x3_reg * $signed(y3_reg[31:16]);
    lo0_reg      <= x0_reg * $signed({1'b0, y0_reg[15:0]});
    lo1_reg      <= x1_reg * $signed({1'b0, y1_reg[15:0]});
    lo2_reg      <= x2_reg * $signed({1'b0, y2_reg[15:0]});
    lo3_reg      <= x3_reg * $signed({1'b0, y3_reg[15:0]});
    conj2_reg    <= conj1_reg;
    pair2_reg    <= pair1_reg;
    shift2_reg   <= shift1_reg;
    sat2_reg     <= sat1_reg;
    neg2_reg     <= neg1_reg;
    first2_reg   <= first1_reg;
    last2_reg    <= last1_reg;
    init_re2_reg <= init_re1_reg;
    init_im2_reg <= init_im1_reg;
    tag2_reg     <= tag1_reg;
  end

  // ------------------------------------------------------------------------
  // Sum and round constant
  // ------------------------------------------------------------------------
  wire signed [65:0] prod0 = ($signed(
      {{2{hi0_reg[47]}}, hi0_reg, 16'd0}
  )) + $signed(
      {{17{lo0_reg[48]}}, lo0_reg}
  );
  wire signed [65:0] prod1 = ($signed(
      {{2{hi1_reg[47]}}, hi1_reg, 16'd0}
  )) + $signed(
      {{17{lo1_reg[48]}}, lo1_reg}
  );
  wire signed [65:0] prod2 = ($signed(
      {{2{hi2_reg[47]}}, hi2_reg, 16'd0}
  )) + $signed(
      {{17{lo2_reg[48]}}, lo2_reg}
  );
  wire signed [65:0] prod3 = ($signed(
      {{2{hi3_reg[47]}}, hi3_reg, 16'd0}
  )) + $signed(
      {{17{lo3_reg[48]}}, lo3_reg}
  );
  wire signed [65:0] half = (shift2_reg == 5'd0) ? 66'sd0 : $signed(66'd1 << (shift2_reg - 5'd1));

  reg signed [65:0] sum_re_reg;
  reg signed [65:0] sum_im_reg;
  reg [4:0] shift3_reg;
  reg [1:0] sat3_reg;
  reg neg3_reg;
  reg first3_reg;
  reg last3_reg;
  reg signed [63:0] init_re3_reg;
  reg signed [63:0] init_im3_reg;
  reg [TAGW-1:0] tag3_reg;

  always @(posedge clk) begin
    sum_re_reg   <= (conj2_reg | pair2_reg) ? (prod0 + prod1 + half) : (prod0 - prod1 + half);
    sum_im_reg   <= (conj2_reg & ~pair2_reg) ? (prod2 - prod3 + half) : (prod2 + prod3 + half);
    shift3_reg   <= shift2_reg;
    sat3_reg     <= sat2_reg;
    neg3_reg     <= neg2_reg;
    first3_reg   <= first2_reg;
    last3_reg    <= last2_reg;
    init_re3_reg <= init_re2_reg;
    init_im3_reg <= init_im2_reg;
    tag3_reg     <= tag2_reg;
  end

  // ------------------------------------------------------------------------
  // Shift and saturation
  // ------------------------------------------------------------------------
  wire signed [65:0] shifted_re = sum_re_reg >>> shift3_reg;
  wire signed [65:0] shifted_im = sum_im_reg >>> shift3_reg;

  function signed [63:0] limit;
    input signed [65:0] value;
    input [1:0] mode;
    begin
      if (mode == SAT_NONE) begin
        limit = value[63:0];
      end else if (mode == SAT_32) begin
        if (value > 66'sh0_7fff_ffff) begin
          limit = 64'sh7fff_ffff;
        end else if (value < -66'sh0_8000_0000) begin
          limit = -64'sh8000_0000;
        end else begin
          limit = value[63:0];
        end
      end else begin
        if (value > 66'sh0_3fff_ffff) begin
          limit = 64'sh3fff_ffff;
        end else if (value < 66'sd0) begin
          limit = 64'sd0;
        end else begin
          limit = value[63:0];
        end
      end
    end
  endfunction

  reg signed [    63:0] term_re_reg;
  reg signed [    63:0] term_im_reg;
  reg                   first4_reg;
  reg                   last4_reg;
  reg signed [    63:0] init_re4_reg;
  reg signed [    63:0] init_im4_reg;
  reg        [TAGW-1:0] tag4_reg;

  always @(posedge clk) begin
    term_re_reg  <= neg3_reg ? -limit(shifted_re, sat3_reg) : limit(shifted_re, sat3_reg);
    term_im_reg  <= neg3_reg ? -limit(shifted_im, sat3_reg) : limit(shifted_im, sat3_reg);
    first4_reg   <= first3_reg;
    last4_reg    <= last3_reg;
    init_re4_reg <= init_re3_reg;
    init_im4_reg <= init_im3_reg;
    tag4_reg     <= tag3_reg;
  end

  // ------------------------------------------------------------------------
  // Accumulator
  // ------------------------------------------------------------------------
  reg signed [63:0] acc_re_reg;
  reg signed [63:0] acc_im_reg;

  wire signed [63:0] acc_re_next = (first4_reg ? init_re4_reg : acc_re_reg) + term_re_reg;
  wire signed [63:0] acc_im_next = (first4_reg ? init_im4_reg : acc_im_reg) + term_im_reg;

  // Valid pipe
  reg [3:0] valid_reg;

  always @(posedge clk) begin
    if (valid_reg[3]) begin
      acc_re_reg <= acc_re_next;
      acc_im_reg <= acc_im_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 4'd0;
    end else begin
      valid_reg <= {valid_reg[2:0], s_valid};
    end
  end

  assign m_valid = valid_reg[3] & last4_reg;
  assign m_tag   = tag4_reg;
  assign m_re    = acc_re_next;
  assign m_im    = acc_im_next;

endmodule
