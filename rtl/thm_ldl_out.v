// ============================================================================
// thm_ldl_out.v : LDL parameter sets and words, Solve token, COV errors
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_out #(
    parameter SETS = 3
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          s_handoff,
    input  wire                          s_f_active,
    input  wire                          s_pfree,
    input  wire [          `THM_NLW-1:0] s_f_nl,
    input  wire                          s_f_cflag,
    input  wire                          s_t_active,
    input  wire [          `THM_NLW-1:0] s_t_nl,
    output wire                          m_tok_cflag,
    input  wire [     `THM_LDL_LOWS-1:0] s_l_valid,
    input  wire [      `THM_LDL_UPS-1:0] s_ta_valid,
    input  wire [           `THM_NL-1:0] s_beta_valid,
    input  wire [           `THM_NL-1:0] s_rb_valid,
    input  wire [           `THM_NL-1:0] s_pp_valid,
    input  wire                          s_t_flag,
    input  wire                          s_t_flag_now,
    input  wire [        `THM_RCPEW-1:0] s_t_emin,
    output wire [    `THM_LDL_LOWAW-1:0] m_fw_low,
    output wire [     `THM_LDL_UPAW-1:0] m_fw_up,
    input  wire [       `THM_LDL_WB-1:0] s_fw_l_re,
    input  wire [       `THM_LDL_WB-1:0] s_fw_l_im,
    input  wire [      `THM_LDL_TAW-1:0] s_fw_ta_re,
    input  wire [      `THM_LDL_TAW-1:0] s_fw_ta_im,
    output wire [       `THM_LAYERW-1:0] m_tw_layer,
    input  wire [         `THM_RCPW-1:0] s_tw_dm,
    input  wire [       `THM_LDL_BW-1:0] s_tw_beta,
    input  wire [         `THM_RCPW-1:0] s_tw_rb,
    input  wire [        `THM_RCPEW-1:0] s_tw_eb,
    input  wire [        `THM_LEXPW-1:0] s_tw_u,
    input  wire [`THM_NL*`THM_LEXPW-1:0] s_f_u,
    input  wire                          s_u_valid,
    output wire                          m_factor_flag,
    output wire                          m_factor_done,
    input  wire [         `THM_TK_W-1:0] s_f_tok,
    input  wire [        `THM_BEXPW-1:0] s_f_bexp,
    input  wire [         `THM_RSCW-1:0] s_f_rsc,
    output wire [       `THM_LAYERW-1:0] m_sinr_layer,
    input  wire [      `THM_LDL_PPW-1:0] s_sinr_prod,
    input  wire [        `THM_RCPEW-1:0] s_sinr_eden,
    input  wire                          s_sinr_den_zero,
    input  wire [       `THM_LDL_BW-1:0] s_sinr_beta,
    input  wire [        `THM_LEXPW-1:0] s_sinr_u,
    output wire                          m_par_we,
    output wire [        `THM_PSETW-1:0] m_par_set,
    output wire [        `THM_PARAW-1:0] m_par_addr,
    output wire [         `THM_PARW-1:0] m_par_data,
    output wire                          m_tok_valid,
    input  wire                          m_tok_ready,
    output wire [         `THM_SK_W-1:0] m_tok_data,
    input  wire                          s_cov_valid,
    input  wire                          s_cov_ready,
    input  wire                          s_cov_err,
    input  wire                          s_cov_last,
    output wire                          m_token_fire
);

  localparam BW = `THM_LDL_BW;
  localparam PPW = `THM_LDL_PPW;

  // ==========================================================================
  // Covariance flag
  // ==========================================================================
  // The covariance flag of an IRC task arrives with T~_w and flags the
  // segment whatever its own pivots.
  reg t_cflag_reg;
  reg t_prec_reg;

  always @(posedge clk) begin
    if (s_handoff) begin
      t_cflag_reg <= s_f_cflag;
      t_prec_reg  <= s_f_tok[`THM_TK_PREC];
    end
  end

  assign m_tok_cflag = t_cflag_reg;

  // ==========================================================================
  // Parameter sets
  // ==========================================================================
  wire                  acquire;
  wire [`THM_PSETW-1:0] f_set;
  wire [`THM_PSETW-1:0] t_set;
  wire                  tw_done;
  wire                  tw_go;

  thm_ldl_pset #(
      .SETS(SETS)
  ) u_pset (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_active    (s_f_active),
      .s_handoff   (s_handoff),
      .s_pfree     (s_pfree),
      .m_acquire   (acquire),
      .m_factor_set(f_set),
      .m_tail_set  (t_set)
  );

  thm_ldl_writer u_writer (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_handoff    (s_handoff),
      .s_acquire    (acquire),
      .s_token_fire (m_token_fire),
      .s_f_nl       (s_f_nl),
      .s_t_nl       (s_t_nl),
      .s_f_set      (f_set),
      .s_t_set      (t_set),
      .s_l_valid    (s_l_valid),
      .s_ta_valid   (s_ta_valid),
      .s_beta_valid (s_beta_valid),
      .s_rb_valid   (s_rb_valid),
      .s_t_flag     (s_t_flag_now),
      .s_t_prec     (t_prec_reg),
      .s_t_emin     (s_t_emin),
      .m_fw_low     (m_fw_low),
      .m_fw_up      (m_fw_up),
      .s_fw_l_re    (s_fw_l_re),
      .s_fw_l_im    (s_fw_l_im),
      .s_fw_ta_re   (s_fw_ta_re),
      .s_fw_ta_im   (s_fw_ta_im),
      .m_tw_layer   (m_tw_layer),
      .s_tw_dm      (s_tw_dm),
      .s_tw_beta    (s_tw_beta),
      .s_tw_rb      (s_tw_rb),
      .s_tw_eb      (s_tw_eb),
      .s_tw_u       (s_tw_u),
      .s_f_u        (s_f_u),
      .s_u_valid    (s_u_valid),
      .m_factor_flag(m_factor_flag),
      .m_factor_done(m_factor_done),
      .m_tail_done  (tw_done),
      .m_tail_go    (tw_go),
      .m_par_we     (m_par_we),
      .m_par_set    (m_par_set),
      .m_par_addr   (m_par_addr),
      .m_par_data   (m_par_data)
  );

  // ==========================================================================
  // SINR and Solve token
  // ==========================================================================
  wire [`THM_SK_W-1:0] tok_data;

  thm_ldl_token #(
      .BW (BW),
      .PPW(PPW)
  ) u_token (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_handoff      (s_handoff),
      .s_f_tok        (s_f_tok),
      .s_f_bexp       (s_f_bexp),
      .s_f_rsc        (s_f_rsc),
      .s_t_active     (s_t_active),
      .s_t_nl         (s_t_nl),
      .s_t_set        (t_set),
      .s_t_flag       (s_t_flag),
      .s_t_emin       (s_t_emin),
      .s_tail_done    (tw_done),
      .s_tail_go      (tw_go),
      .s_pp_valid     (s_pp_valid),
      .m_sinr_layer   (m_sinr_layer),
      .s_sinr_prod    (s_sinr_prod),
      .s_sinr_eden    (s_sinr_eden),
      .s_sinr_den_zero(s_sinr_den_zero),
      .s_sinr_beta    (s_sinr_beta),
      .s_sinr_u       (s_sinr_u),
      .m_tok_valid    (m_tok_valid),
      .m_tok_ready    (m_tok_ready),
      .m_tok_data     (tok_data),
      .m_fire         (m_token_fire)
  );

  // ==========================================================================
  // COV read errors
  // ==========================================================================
  thm_ldl_errq u_errq (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_cov_valid(s_cov_valid),
      .s_cov_ready(s_cov_ready),
      .s_cov_err  (s_cov_err),
      .s_cov_last (s_cov_last),
      .s_tok_data (tok_data),
      .m_tok_valid(m_tok_valid),
      .m_tok_ready(m_tok_ready),
      .m_tok_data (m_tok_data)
  );

endmodule
