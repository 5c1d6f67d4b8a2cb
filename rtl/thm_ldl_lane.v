// ============================================================================
// thm_ldl_lane.v : three-multiply complex MAC lane of the LDL unit
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_lane #(
    parameter TAGW = 10,
    parameter OW   = 29,
    parameter IW   = 30,
    parameter ACCW = 61
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              s_valid,
    input  wire                              s_first,
    input  wire                              s_last,
    input  wire        [ `THM_LDL_MODEW-1:0] s_mode,
    input  wire                              s_conj,
    input  wire                              s_re_only,
    input  wire                              s_neg,
    input  wire        [`THM_LDL_SHIFTW-1:0] s_shift,
    input  wire signed [             OW-1:0] s_a_re,
    input  wire signed [             OW-1:0] s_a_im,
    input  wire signed [             OW-1:0] s_b_re,
    input  wire signed [             OW-1:0] s_b_im,
    input  wire signed [             IW-1:0] s_init_re,
    input  wire signed [             IW-1:0] s_init_im,
    input  wire        [ `THM_LDL_INITW-1:0] s_init_scale,
    input  wire        [           TAGW-1:0] s_tag,
    output wire                              m_valid,
    output wire        [           TAGW-1:0] m_tag,
    output wire signed [           ACCW-1:0] m_re,
    output wire signed [           ACCW-1:0] m_im
);

  `include "thm_ldl_ops.vh"

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam PW = OW + 1;
  localparam LOW = 15;
  localparam HW = PW - LOW;
  localparam SUMW = 2 * PW;
  localparam SHW = `THM_LDL_SHIFTW;

  // ==========================================================================
  // Operand stage
  // ==========================================================================
  reg signed [  OW-1:0] a_re1_reg;
  reg signed [  OW-1:0] a_im1_reg;
  reg signed [  OW-1:0] b_re1_reg;
  reg signed [  OW-1:0] b_im1_reg;
  reg        [     1:0] mode1_reg;
  reg                   conj1_reg;
  reg                   re_only1_reg;
  reg                   neg1_reg;
  reg        [ SHW-1:0] shift1_reg;
  reg signed [  IW-1:0] init_re1_reg;
  reg signed [  IW-1:0] init_im1_reg;
  reg        [     1:0] init_scale1_reg;
  reg                   first1_reg;
  reg                   last1_reg;
  reg        [TAGW-1:0] tag1_reg;

  always @(posedge clk) begin
    a_re1_reg       <= s_a_re;
    a_im1_reg       <= s_a_im;
    b_re1_reg       <= s_b_re;
    b_im1_reg       <= s_b_im;
    mode1_reg       <= s_mode;
    conj1_reg       <= s_conj;
    re_only1_reg    <= s_re_only;
    neg1_reg        <= s_neg;
    shift1_reg      <= s_shift;
    init_re1_reg    <= s_init_re;
    init_im1_reg    <= s_init_im;
    init_scale1_reg <= s_init_scale;
    first1_reg      <= s_first;
  end

  // ==========================================================================
  // Pre-add
  // ==========================================================================
  // k1 = y1 x1, k2 = y2 x2, k3 = y3 x3, re = k1 - k3, im = k1 + k2
  //   complex a b:       x1 = ar + ai, y1 = br, x2 = ar, y2 = bi - br, x3 = ai, y3 = br + bi
  //   complex a conj(b): as above with bi negated
  //   scale a by br:     x1 = ar, y1 = br, x2 = ai - ar, y2 = br, x3 = 0
  //   real ar br:        x1 = ar, y1 = br, x2 = x3 = 0
  // The real part alone (pivots and squared magnitudes) leaves x2 at zero.
  // y2 of a conjugate product overflows only when both components of b sit
  // at the negative limit, which flags the segment before the product is
  // used.
  wire signed [  PW-1:0] ar = {a_re1_reg[OW-1], a_re1_reg};
  wire signed [  PW-1:0] ai = {a_im1_reg[OW-1], a_im1_reg};
  wire signed [  PW-1:0] br = {b_re1_reg[OW-1], b_re1_reg};
  wire signed [  PW-1:0] bi = {b_im1_reg[OW-1], b_im1_reg};
  wire                   cplx = mode1_reg == MODE_CPLX;
  wire                   scale = mode1_reg == MODE_SCALE;

  reg signed  [  PW-1:0] x1_reg;
  reg signed  [  PW-1:0] y1_reg;
  reg signed  [  PW-1:0] x2_reg;
  reg signed  [  PW-1:0] y2_reg;
  reg signed  [  PW-1:0] x3_reg;
  reg signed  [  PW-1:0] y3_reg;
  reg                    neg2_reg;
  reg         [ SHW-1:0] shift2_reg;
  reg signed  [  IW-1:0] init_re2_reg;
  reg signed  [  IW-1:0] init_im2_reg;
  reg         [     1:0] init_scale2_reg;
  reg                    first2_reg;
  reg                    last2_reg;
  reg         [TAGW-1:0] tag2_reg;

  always @(posedge clk) begin
    x1_reg          <= cplx ? ar + ai : ar;
    y1_reg          <= br;
    x2_reg          <= scale ? ai - ar : ((cplx && !re_only1_reg) ? ar : {PW{1'b0}});
    y2_reg          <= !cplx ? br : (conj1_reg ? -bi - br : bi - br);
    x3_reg          <= cplx ? ai : {PW{1'b0}};
    y3_reg          <= conj1_reg ? br - bi : br + bi;
    neg2_reg        <= neg1_reg;
    shift2_reg      <= shift1_reg;
    init_re2_reg    <= init_re1_reg;
    init_im2_reg    <= init_im1_reg;
    init_scale2_reg <= init_scale1_reg;
    first2_reg      <= first1_reg;
  end

  // ==========================================================================
  // Multiply
  // ==========================================================================
  // Each 30 by 30 product is formed as four partial products of at most 16
  // by 16 bits, split at bit 15 of x and of y, to fit the cycle.
  reg signed [ 2*HW-1:0] hh1_reg;
  reg signed [   2*HW:0] hl1_reg;
  reg signed [   2*HW:0] lh1_reg;
  reg        [2*LOW-1:0] ll1_reg;
  reg signed [ 2*HW-1:0] hh2_reg;
  reg signed [   2*HW:0] hl2_reg;
  reg signed [   2*HW:0] lh2_reg;
  reg        [2*LOW-1:0] ll2_reg;
  reg signed [ 2*HW-1:0] hh3_reg;
  reg signed [   2*HW:0] hl3_reg;
  reg signed [   2*HW:0] lh3_reg;
  reg        [2*LOW-1:0] ll3_reg;
  reg                    neg3_reg;
  reg        [  SHW-1:0] shift3_reg;
  reg signed [   IW-1:0] init_re3_reg;
  reg signed [   IW-1:0] init_im3_reg;
  reg        [      1:0] init_scale3_reg;
  reg                    first3_reg;
  reg                    last3_reg;
  reg        [ TAGW-1:0] tag3_reg;

  always @(posedge clk) begin
    hh1_reg         <= $signed(x1_reg[PW-1:LOW]) * $signed(y1_reg[PW-1:LOW]);
    hl1_reg         <= $signed(x1_reg[PW-1:LOW]) * $signed({1'b0, y1_reg[LOW-1:0]});
    lh1_reg         <= $signed({1'b0, x1_reg[LOW-1:0]}) * $signed(y1_reg[PW-1:LOW]);
    ll1_reg         <= x1_reg[LOW-1:0] * y1_reg[LOW-1:0];
    hh2_reg         <= $signed(x2_reg[PW-1:LOW]) * $signed(y2_reg[PW-1:LOW]);
    hl2_reg         <= $signed(x2_reg[PW-1:LOW]) * $signed({1'b0, y2_reg[LOW-1:0]});
    lh2_reg         <= $signed({1'b0, x2_reg[LOW-1:0]}) * $signed(y2_reg[PW-1:LOW]);
    ll2_reg         <= x2_reg[LOW-1:0] * y2_reg[LOW-1:0];
    hh3_reg         <= $signed(x3_reg[PW-1:LOW]) * $signed(y3_reg[PW-1:LOW]);
    hl3_reg         <= $signed(x3_reg[PW-1:LOW]) * $signed({1'b0, y3_reg[LOW-1:0]});
    lh3_reg         <= $signed({1'b0, x3_reg[LOW-1:0]}) * $signed(y3_reg[PW-1:LOW]);
    ll3_reg         <= x3_reg[LOW-1:0] * y3_reg[LOW-1:0];
    neg3_reg        <= neg2_reg;
    shift3_reg      <= shift2_reg;
    init_re3_reg    <= init_re2_reg;
    init_im3_reg    <= init_im2_reg;
    init_scale3_reg <= init_scale2_reg;
    first3_reg      <= first2_reg;
  end

  // ==========================================================================
  // Post-add
  // ==========================================================================
  // partial products at their weights
  wire signed [SUMW-1:0] k1_hh = {hh1_reg, {(2 * LOW) {1'b0}}};
  wire signed [SUMW-1:0] k1_hl = {
    {(SUMW - 2 * HW - 1 - LOW) {hl1_reg[2*HW]}}, hl1_reg, {LOW{1'b0}}
  };
  wire signed [SUMW-1:0] k1_lh = {
    {(SUMW - 2 * HW - 1 - LOW) {lh1_reg[2*HW]}}, lh1_reg, {LOW{1'b0}}
  };
  wire signed [SUMW-1:0] k1_ll = {{(SUMW - 2 * LOW) {1'b0}}, ll1_reg};
  wire signed [SUMW-1:0] k2_hh = {hh2_reg, {(2 * LOW) {1'b0}}};
  wire signed [SUMW-1:0] k2_hl = {
    {(SUMW - 2 * HW - 1 - LOW) {hl2_reg[2*HW]}}, hl2_reg, {LOW{1'b0}}
  };
  wire signed [SUMW-1:0] k2_lh = {
    {(SUMW - 2 * HW - 1 - LOW) {lh2_reg[2*HW]}}, lh2_reg, {LOW{1'b0}}
  };
  wire signed [SUMW-1:0] k2_ll = {{(SUMW - 2 * LOW) {1'b0}}, ll2_reg};
  wire signed [SUMW-1:0] k3_hh = {hh3_reg, {(2 * LOW) {1'b0}}};
  wire signed [SUMW-1:0] k3_hl = {
    {(SUMW - 2 * HW - 1 - LOW) {hl3_reg[2*HW]}}, hl3_reg, {LOW{1'b0}}
  };
  wire signed [SUMW-1:0] k3_lh = {
    {(SUMW - 2 * HW - 1 - LOW) {lh3_reg[2*HW]}}, lh3_reg, {LOW{1'b0}}
  };
  wire signed [SUMW-1:0] k3_ll = {{(SUMW - 2 * LOW) {1'b0}}, ll3_reg};

  // rounding constant of a shifted single beat
  wire signed [SUMW-1:0] half = (shift3_reg == {SHW{1'b0}}) ? {SUMW{1'b0}} : $signed(
      {{(SUMW - 1) {1'b0}}, 1'b1} << (shift3_reg - 1'b1)
  );

  // one carry-propagate add each, after a carry-save tree
  wire signed [SUMW-1:0] sum_re = k1_hh + k1_hl + k1_lh + k1_ll - k3_hh - k3_hl - k3_lh - k3_ll + half;
  wire signed [SUMW-1:0] sum_im = k1_hh + k1_hl + k1_lh + k1_ll + k2_hh + k2_hl + k2_lh + k2_ll + half;

  reg signed [SUMW-1:0] term_re_reg;
  reg signed [SUMW-1:0] term_im_reg;
  reg neg4_reg;
  reg signed [IW-1:0] init_re4_reg;
  reg signed [IW-1:0] init_im4_reg;
  reg [1:0] init_scale4_reg;
  reg first4_reg;
  reg last4_reg;
  reg [TAGW-1:0] tag4_reg;

  always @(posedge clk) begin
    term_re_reg     <= sum_re >>> shift3_reg;
    term_im_reg     <= sum_im >>> shift3_reg;
    neg4_reg        <= neg3_reg;
    init_re4_reg    <= init_re3_reg;
    init_im4_reg    <= init_im3_reg;
    init_scale4_reg <= init_scale3_reg;
    first4_reg      <= first3_reg;
  end

  // Last flags and tags
  always @(posedge clk) begin
    if (!rst_n) begin
      last1_reg <= 1'b0;
      last2_reg <= 1'b0;
      last3_reg <= 1'b0;
      last4_reg <= 1'b0;
      tag1_reg  <= {TAGW{1'b0}};
      tag2_reg  <= {TAGW{1'b0}};
      tag3_reg  <= {TAGW{1'b0}};
      tag4_reg  <= {TAGW{1'b0}};
    end else begin
      last1_reg <= s_last;
      last2_reg <= last1_reg;
      last3_reg <= last2_reg;
      last4_reg <= last3_reg;
      tag1_reg  <= s_tag;
      tag2_reg  <= tag1_reg;
      tag3_reg  <= tag2_reg;
      tag4_reg  <= tag3_reg;
    end
  end

  // ==========================================================================
  // Accumulator
  // ==========================================================================
  // Initial values in W are scaled to the product's binary point, with the
  // rounding constant of the final shift (19 for W results, 18 for S).
  function signed [ACCW-1:0] init_value;
    input signed [IW-1:0] value;
    input [1:0] mode;
    begin
      case (mode)
        INIT_PLAIN: init_value = {{(ACCW - IW) {value[IW-1]}}, value};
        INIT_W: init_value = {{(ACCW - IW - 19) {value[IW-1]}}, value, 1'b1, 18'd0};
        default: init_value = {{(ACCW - IW - 19) {value[IW-1]}}, value, 2'b01, 17'd0};
      endcase
    end
  endfunction

  reg signed [ACCW-1:0] acc_re_reg;
  reg signed [ACCW-1:0] acc_im_reg;

  wire signed [ACCW-1:0] base_re = first4_reg ? init_value(
      init_re4_reg, init_scale4_reg
  ) : acc_re_reg;
  wire signed [ACCW-1:0] base_im = first4_reg ? init_value(
      init_im4_reg, init_scale4_reg
  ) : acc_im_reg;
  wire signed [ACCW-1:0] term_re = {{(ACCW - SUMW) {term_re_reg[SUMW-1]}}, term_re_reg};
  wire signed [ACCW-1:0] term_im = {{(ACCW - SUMW) {term_im_reg[SUMW-1]}}, term_im_reg};
  wire signed [ACCW-1:0] flip = {ACCW{neg4_reg}};
  wire signed [ACCW-1:0] carry = {{(ACCW - 1) {1'b0}}, neg4_reg};
  wire signed [ACCW-1:0] acc_re_next = base_re + (term_re ^ flip) + carry;
  wire signed [ACCW-1:0] acc_im_next = base_im + (term_im ^ flip) + carry;

  // valid pipe
  reg [3:0] valid_reg;

  // A single beat leaves the accumulator alone, so that it can run in the
  // gap of a longer operation that waits in the lane.
  always @(posedge clk) begin
    if (valid_reg[3] && !(first4_reg && last4_reg)) begin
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

  // The sum leaves before its register, so a dependent operation can issue
  // five cycles after the beat it waits for.
  assign m_valid = valid_reg[3] & last4_reg;
  assign m_tag   = tag4_reg;
  assign m_re    = acc_re_next;
  assign m_im    = acc_im_next;

endmodule
