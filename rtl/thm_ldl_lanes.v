// ============================================================================
// thm_ldl_lanes.v : LDL lanes, lent lanes and multiplier activity
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_lanes (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire [                `THM_LDL_LANES-1:0] s_f_issue,
    input  wire [   `THM_LDL_LANES*`THM_LDL_OPW-1:0] s_f_kind,
    input  wire [    `THM_LDL_LANES*`THM_LAYERW-1:0] s_f_row,
    input  wire [    `THM_LDL_LANES*`THM_LAYERW-1:0] s_f_cidx,
    input  wire [ `THM_LDL_LANES*`THM_LDL_BEATW-1:0] s_f_beat,
    input  wire [                `THM_LDL_LANES-1:0] s_f_last,
    input  wire [`THM_LDL_LANES*`THM_LDL_MULTSW-1:0] s_f_mults,
    input  wire [    `THM_LDL_LANES*`THM_LDL_WB-1:0] s_f_a_re,
    input  wire [    `THM_LDL_LANES*`THM_LDL_WB-1:0] s_f_a_im,
    input  wire [    `THM_LDL_LANES*`THM_LDL_WB-1:0] s_f_b_re,
    input  wire [    `THM_LDL_LANES*`THM_LDL_WB-1:0] s_f_b_im,
    input  wire [    `THM_LDL_LANES*`THM_LDL_IW-1:0] s_f_init_re,
    input  wire [    `THM_LDL_LANES*`THM_LDL_IW-1:0] s_f_init_im,
    input  wire [ `THM_LDL_LANES*`THM_LDL_INITW-1:0] s_f_init_scale,
    input  wire [`THM_LDL_LANES*`THM_LDL_SHIFTW-1:0] s_f_shift,
    input  wire [ `THM_LDL_LANES*`THM_LDL_MODEW-1:0] s_f_mode,
    input  wire [                `THM_LDL_LANES-1:0] s_f_conj,
    input  wire [                `THM_LDL_LANES-1:0] s_f_re_only,
    input  wire [                `THM_LDL_LANES-1:0] s_f_neg,
    input  wire [                 `THM_LDL_ALLW-1:0] s_c_issue,
    input  wire [  `THM_LDL_ALLW*`THM_LDL_LTAGW-1:0] s_c_tag,
    input  wire [                 `THM_LDL_ALLW-1:0] s_c_first,
    input  wire [                 `THM_LDL_ALLW-1:0] s_c_last,
    input  wire [  `THM_LDL_ALLW*`THM_LDL_MODEW-1:0] s_c_mode,
    input  wire [                 `THM_LDL_ALLW-1:0] s_c_re_only,
    input  wire [                 `THM_LDL_ALLW-1:0] s_c_neg,
    input  wire [  `THM_LDL_ALLW*`THM_LDL_INITW-1:0] s_c_init_scale,
    input  wire [     `THM_LDL_ALLW*`THM_LDL_WB-1:0] s_c_a_re,
    input  wire [     `THM_LDL_ALLW*`THM_LDL_WB-1:0] s_c_a_im,
    input  wire [     `THM_LDL_ALLW*`THM_LDL_WB-1:0] s_c_b_re,
    input  wire [     `THM_LDL_ALLW*`THM_LDL_WB-1:0] s_c_b_im,
    input  wire [     `THM_LDL_ALLW*`THM_LDL_IW-1:0] s_c_init_re,
    input  wire [     `THM_LDL_ALLW*`THM_LDL_IW-1:0] s_c_init_im,
    input  wire [ `THM_LDL_ALLW*`THM_COV_SHIFTW-1:0] s_c_shift,
    input  wire [  `THM_LDL_ALLW*`THM_LDL_CMULW-1:0] s_c_mults,
    input  wire                                      s_recip_busy,
    output wire [                `THM_LDL_LANES-1:0] m_f_done,
    output wire [                `THM_LDL_LTAGW-4:0] m_f_tag0,
    output wire [                `THM_LDL_LTAGW-4:0] m_f_tag1,
    output wire [                 `THM_LDL_ACCW-1:0] m_f_re0,
    output wire [                 `THM_LDL_ACCW-1:0] m_f_im0,
    output wire [                 `THM_LDL_ACCW-1:0] m_f_re1,
    output wire [                 `THM_LDL_ACCW-1:0] m_f_im1,
    output wire [                 `THM_LDL_ALLW-1:0] m_c_done,
    output wire [  `THM_LDL_ALLW*`THM_LDL_LTAGW-1:0] m_tag,
    output wire [   `THM_LDL_ALLW*`THM_LDL_ACCW-1:0] m_re,
    output wire [   `THM_LDL_ALLW*`THM_LDL_ACCW-1:0] m_im,
    output reg  [                 `THM_LDL_MULW-1:0] m_perf_mul
);

  `include "thm_ldl_ops.vh"

  localparam LANES = `THM_LDL_ALLW;
  localparam SHARED = `THM_LDL_LANES;
  localparam TAGW = `THM_LDL_LTAGW - 3;
  localparam CTAGW = `THM_LDL_LTAGW;
  localparam WB = `THM_LDL_WB;
  localparam IW = `THM_LDL_IW;
  localparam ACCW = `THM_LDL_ACCW;
  localparam SHW = `THM_LDL_SHIFTW;
  localparam CSHW = `THM_COV_SHIFTW;

  // ==========================================================================
  // Lanes
  // ==========================================================================
  // Lanes 0 and 1 serve the factor, inverse and tail programs and lend a
  // free cycle to a covariance l entry. The other lanes belong to the
  // covariance program.
  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [CTAGW-1:0] tag;
      wire [ ACCW-1:0] re;
      wire [ ACCW-1:0] im;
      wire             done;

      wire             valid;
      wire             first;
      wire             last;
      wire [      1:0] mode;
      wire             conj;
      wire             re_only;
      wire             neg;
      wire [  SHW-1:0] shift;
      wire [   WB-1:0] a_re;
      wire [   WB-1:0] a_im;
      wire [   WB-1:0] b_re;
      wire [   WB-1:0] b_im;
      wire [   IW-1:0] init_re;
      wire [   IW-1:0] init_im;
      wire [      1:0] init_scale;
      wire [CTAGW-1:0] in_tag;

      if (lane < SHARED) begin : g_shared
        wire cov = s_c_issue[lane];

        assign valid = s_f_issue[lane] | cov;
        assign first = cov ? s_c_first[lane] : (s_f_beat[3*lane+:3] == 3'd0);
        assign last = cov ? s_c_last[lane] : s_f_last[lane];
        assign mode = cov ? s_c_mode[2*lane+:2] : s_f_mode[2*lane+:2];
        assign conj = cov | s_f_conj[lane];
        assign re_only = cov ? s_c_re_only[lane] : s_f_re_only[lane];
        assign neg = cov ? s_c_neg[lane] : s_f_neg[lane];
        assign shift = cov ? {{(SHW - CSHW){1'b0}}, s_c_shift[CSHW*lane+:CSHW]} : s_f_shift[SHW*lane+:SHW];
        assign a_re = cov ? s_c_a_re[WB*lane+:WB] : s_f_a_re[WB*lane+:WB];
        assign a_im = cov ? s_c_a_im[WB*lane+:WB] : s_f_a_im[WB*lane+:WB];
        assign b_re = cov ? s_c_b_re[WB*lane+:WB] : s_f_b_re[WB*lane+:WB];
        assign b_im = cov ? s_c_b_im[WB*lane+:WB] : s_f_b_im[WB*lane+:WB];
        assign init_re = cov ? s_c_init_re[IW*lane+:IW] : s_f_init_re[IW*lane+:IW];
        assign init_im = cov ? s_c_init_im[IW*lane+:IW] : s_f_init_im[IW*lane+:IW];
        assign init_scale = cov ? s_c_init_scale[2*lane+:2] : s_f_init_scale[2*lane+:2];
        assign in_tag = cov ? s_c_tag[CTAGW*lane+:CTAGW] :
            {3'b000, s_f_kind[4*lane+:4], s_f_row[3*lane+:3], s_f_cidx[3*lane+:3]};
      end else begin : g_own
        assign valid      = s_c_issue[lane];
        assign first      = s_c_first[lane];
        assign last       = s_c_last[lane];
        assign mode       = s_c_mode[2*lane+:2];
        assign conj       = 1'b1;
        assign re_only    = s_c_re_only[lane];
        assign neg        = s_c_neg[lane];
        assign shift      = {{(SHW - CSHW) {1'b0}}, s_c_shift[CSHW*lane+:CSHW]};
        assign a_re       = s_c_a_re[WB*lane+:WB];
        assign a_im       = s_c_a_im[WB*lane+:WB];
        assign b_re       = s_c_b_re[WB*lane+:WB];
        assign b_im       = s_c_b_im[WB*lane+:WB];
        assign init_re    = s_c_init_re[IW*lane+:IW];
        assign init_im    = s_c_init_im[IW*lane+:IW];
        assign init_scale = s_c_init_scale[2*lane+:2];
        assign in_tag     = s_c_tag[CTAGW*lane+:CTAGW];
      end

      thm_ldl_lane #(
          .TAGW(CTAGW),
          .OW  (WB),
          .IW  (IW),
          .ACCW(ACCW)
      ) u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .s_valid     (valid),
          .s_first     (first),
          .s_last      (last),
          .s_mode      (mode),
          .s_conj      (conj),
          .s_re_only   (re_only),
          .s_neg       (neg),
          .s_shift     (shift),
          .s_a_re      (a_re),
          .s_a_im      (a_im),
          .s_b_re      (b_re),
          .s_b_im      (b_im),
          .s_init_re   (init_re),
          .s_init_im   (init_im),
          .s_init_scale(init_scale),
          .s_tag       (in_tag),
          .m_valid     (done),
          .m_tag       (tag),
          .m_re        (re),
          .m_im        (im)
      );

      // Covariance kinds sit above every kind of the other programs but OP_O.
      assign m_c_done[lane]           = done & (tag[9:6] >= OP_CD) & (tag[9:6] != OP_O);
      assign m_tag[CTAGW*lane+:CTAGW] = tag;
      assign m_re[ACCW*lane+:ACCW]    = re;
      assign m_im[ACCW*lane+:ACCW]    = im;

      if (lane == 0) begin : g_out0
        assign m_f_done[0] = done & ((tag[9:6] < OP_CD) | (tag[9:6] == OP_O));
        assign m_f_tag0    = tag[TAGW-1:0];
        assign m_f_re0     = re;
        assign m_f_im0     = im;
      end else if (lane == 1) begin : g_out1
        assign m_f_done[1] = done & ((tag[9:6] < OP_CD) | (tag[9:6] == OP_O));
        assign m_f_tag1    = tag[TAGW-1:0];
        assign m_f_re1     = re;
        assign m_f_im1     = im;
      end
    end
  endgenerate

  // ==========================================================================
  // Multiplier activity
  // ==========================================================================
  // The counts of each lane are registered before they are summed, because
  // the lane choice leaves no time for the sum in its cycle. The count
  // therefore follows the work by two cycles.
  reg     [              5:0] fac_mults_reg;
  reg     [      2*LANES-1:0] cov_mults_reg;
  reg                         recip_busy_reg;
  reg     [`THM_LDL_MULW-1:0] mul_sum;
  integer                     count;

  always @(posedge clk) begin
    if (!rst_n) begin
      fac_mults_reg  <= 6'd0;
      cov_mults_reg  <= {(2 * LANES) {1'b0}};
      recip_busy_reg <= 1'b0;
    end else begin
      fac_mults_reg  <= s_f_mults;
      cov_mults_reg  <= s_c_mults;
      recip_busy_reg <= s_recip_busy;
    end
  end

  always @(*) begin
    mul_sum = {2'b00, fac_mults_reg[2:0]} + {2'b00, fac_mults_reg[5:3]} +
        (recip_busy_reg ? 5'd2 : 5'd0);
    for (count = 0; count < LANES; count = count + 1) begin
      mul_sum = mul_sum + {3'b000, cov_mults_reg[2*count+:2]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_perf_mul <= {`THM_LDL_MULW{1'b0}};
    end else begin
      m_perf_mul <= mul_sum;
    end
  end

endmodule
