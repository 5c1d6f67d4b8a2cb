// ============================================================================
// M75_wrap.v : covariance program with the set shown under its write
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_cov_seen (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     s_cov_valid,
    output wire                                     s_cov_ready,
    input  wire [                      `THM_DW-1:0] s_cov_data,
    input  wire                                     s_cov_err,
    input  wire                                     s_cov_last,
    output wire                                     m_wset_we,
    output wire [                 `THM_WSET_IW-1:0] m_wset_set_seen,
    output wire [                 `THM_WSET_AW-1:0] m_wset_addr,
    output wire [                 `THM_WSET_DW-1:0] m_wset_data,
    input  wire                                     s_wfree,
    input  wire [               `THM_LDL_LANES-1:0] s_lent_free,
    output wire [                `THM_LDL_ALLW-1:0] m_issue,
    output wire [ `THM_LDL_ALLW*`THM_LDL_LTAGW-1:0] m_tag,
    output wire [                `THM_LDL_ALLW-1:0] m_first,
    output wire [                `THM_LDL_ALLW-1:0] m_last,
    output wire [ `THM_LDL_ALLW*`THM_LDL_MODEW-1:0] m_mode,
    output wire [                `THM_LDL_ALLW-1:0] m_re_only,
    output wire [                `THM_LDL_ALLW-1:0] m_neg,
    output wire [ `THM_LDL_ALLW*`THM_LDL_INITW-1:0] m_init_scale,
    output wire [    `THM_LDL_ALLW*`THM_LDL_WB-1:0] m_a_re,
    output wire [    `THM_LDL_ALLW*`THM_LDL_WB-1:0] m_a_im,
    output wire [    `THM_LDL_ALLW*`THM_LDL_WB-1:0] m_b_re,
    output wire [    `THM_LDL_ALLW*`THM_LDL_WB-1:0] m_b_im,
    output wire [    `THM_LDL_ALLW*`THM_LDL_IW-1:0] m_init_re,
    output wire [    `THM_LDL_ALLW*`THM_LDL_IW-1:0] m_init_im,
    output wire [`THM_LDL_ALLW*`THM_COV_SHIFTW-1:0] m_shift,
    output wire [ `THM_LDL_ALLW*`THM_LDL_CMULW-1:0] m_mults,
    input  wire [                `THM_LDL_ALLW-1:0] s_done,
    input  wire [ `THM_LDL_ALLW*`THM_LDL_LTAGW-1:0] s_tag,
    input  wire [  `THM_LDL_ALLW*`THM_LDL_ACCW-1:0] s_re,
    input  wire [  `THM_LDL_ALLW*`THM_LDL_ACCW-1:0] s_im,
    output wire                                     m_pivot,
    output wire [                  `THM_LDL_WB-1:0] m_pivot_value,
    output wire [               `THM_LDL_CTAGW-1:0] m_pivot_tag,
    input  wire                                     s_pivot_taken,
    input  wire                                     s_recip_valid,
    input  wire [               `THM_LDL_CTAGW-1:0] s_recip_tag,
    input  wire [                    `THM_RCPW-1:0] s_recip_r,
    input  wire [                   `THM_RCPEW-1:0] s_recip_e
);

  wire [`THM_WSET_IW-1:0] wset_set;

  thm_ldl_cov u_cov (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_cov_valid  (s_cov_valid),
      .s_cov_ready  (s_cov_ready),
      .s_cov_data   (s_cov_data),
      .s_cov_err    (s_cov_err),
      .s_cov_last   (s_cov_last),
      .m_wset_we    (m_wset_we),
      .m_wset_set   (wset_set),
      .m_wset_addr  (m_wset_addr),
      .m_wset_data  (m_wset_data),
      .s_wfree      (s_wfree),
      .s_lent_free  (s_lent_free),
      .m_issue      (m_issue),
      .m_tag        (m_tag),
      .m_first      (m_first),
      .m_last       (m_last),
      .m_mode       (m_mode),
      .m_re_only    (m_re_only),
      .m_neg        (m_neg),
      .m_init_scale (m_init_scale),
      .m_a_re       (m_a_re),
      .m_a_im       (m_a_im),
      .m_b_re       (m_b_re),
      .m_b_im       (m_b_im),
      .m_init_re    (m_init_re),
      .m_init_im    (m_init_im),
      .m_shift      (m_shift),
      .m_mults      (m_mults),
      .s_done       (s_done),
      .s_tag        (s_tag),
      .s_re         (s_re),
      .s_im         (s_im),
      .m_pivot      (m_pivot),
      .m_pivot_value(m_pivot_value),
      .m_pivot_tag  (m_pivot_tag),
      .s_pivot_taken(s_pivot_taken),
      .s_recip_valid(s_recip_valid),
      .s_recip_tag  (s_recip_tag),
      .s_recip_r    (s_recip_r),
      .s_recip_e    (s_recip_e)
  );

  // Array B takes the set only with the write enable.
  assign m_wset_set_seen = m_wset_we ? wset_set : {`THM_WSET_IW{1'b0}};

endmodule
