// ============================================================================
// thm_ldl_store.v : LDL factor and tail stores, operand choice
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_store #(
    parameter TAGW = 10,
    parameter WB   = 29,
    parameter IW   = 30,
    parameter ACCW = 61,
    parameter TAW  = 21,
    parameter BW   = 23,
    parameter DENW = 52,
    parameter PPW  = 41
) (
    input  wire                                             clk,
    input  wire                                             rst_n,
    input  wire                                             s_gram_fire,
    input  wire        [                    `THM_GRAMW-1:0] s_gram_data,
    input  wire        [                   `THM_LAYERW-1:0] s_in_row,
    input  wire        [                   `THM_LAYERW-1:0] s_in_col,
    input  wire                                             s_first_start,
    input  wire        [                       `THM_TW-1:0] s_gram_n0,
    input  wire                                             s_var_fire,
    input  wire        [                    `THM_VARSW-1:0] s_var_data,
    input  wire                                             s_prior_done,
    input  wire                                             s_handoff,
    input  wire        [                      `THM_NLW-1:0] s_f_nl,
    input  wire        [                       `THM_TW-1:0] s_f_n0,
    input  wire        [                       `THM_TW-1:0] s_t_n0,
    input  wire        [   `THM_LDL_LANES*`THM_LDL_OPW-1:0] s_lane_kind,
    input  wire        [    `THM_LDL_LANES*`THM_LAYERW-1:0] s_lane_row,
    input  wire        [    `THM_LDL_LANES*`THM_LAYERW-1:0] s_lane_cidx,
    input  wire        [ `THM_LDL_LANES*`THM_LDL_BEATW-1:0] s_lane_beat,
    input  wire        [                `THM_LDL_LANES-1:0] s_lane_zero,
    output wire        [             `THM_LDL_LANES*WB-1:0] m_a_re,
    output wire        [             `THM_LDL_LANES*WB-1:0] m_a_im,
    output wire        [             `THM_LDL_LANES*WB-1:0] m_b_re,
    output wire        [             `THM_LDL_LANES*WB-1:0] m_b_im,
    output wire        [             `THM_LDL_LANES*IW-1:0] m_init_re,
    output wire        [             `THM_LDL_LANES*IW-1:0] m_init_im,
    output wire        [ `THM_LDL_LANES*`THM_LDL_INITW-1:0] m_init_scale,
    output wire        [`THM_LDL_LANES*`THM_LDL_SHIFTW-1:0] m_shift,
    output wire        [ `THM_LDL_LANES*`THM_LDL_MODEW-1:0] m_mode,
    output wire        [                `THM_LDL_LANES-1:0] m_conj,
    output wire        [                `THM_LDL_LANES-1:0] m_re_only,
    output wire        [                `THM_LDL_LANES-1:0] m_neg,
    input  wire        [                `THM_LDL_LANES-1:0] s_done,
    input  wire                                             s_f_flag,
    input  wire                                             s_t_flag,
    input  wire        [                       `THM_NL-1:0] s_p_set,
    input  wire        [                 `THM_LDL_LOWS-1:0] s_t_set,
    input  wire        [                 `THM_LDL_LOWS-1:0] s_l_set,
    input  wire        [                 `THM_LDL_LOWS-1:0] s_v_set,
    input  wire        [                 `THM_LDL_LOWS-1:0] s_q_set,
    input  wire        [                 `THM_LDL_LOWS-1:0] s_tq_set,
    input  wire        [                       `THM_NL-1:0] s_s_set,
    input  wire        [                       `THM_NL-1:0] s_beta_set,
    input  wire        [                       `THM_NL-1:0] s_pp_set,
    input  wire        [                          TAGW-1:0] s_tag0,
    input  wire        [                          TAGW-1:0] s_tag1,
    input  wire signed [                          ACCW-1:0] s_re0,
    input  wire signed [                          ACCW-1:0] s_im0,
    input  wire signed [                          ACCW-1:0] s_re1,
    input  wire signed [                          ACCW-1:0] s_im1,
    input  wire                                             s_recip_valid,
    input  wire        [                  `THM_LDL_RQW-1:0] s_recip_kind,
    input  wire        [                   `THM_LAYERW-1:0] s_recip_layer,
    input  wire        [                     `THM_RCPW-1:0] s_recip_r,
    input  wire        [                    `THM_RCPEW-1:0] s_recip_e,
    input  wire        [                   `THM_LAYERW-1:0] s_pick_layer,
    output wire        [                     `THM_VARW-1:0] m_var_pick,
    output wire        [                          DENW-1:0] m_den_pick,
    output wire        [                            BW-1:0] m_beta_pick,
    input  wire        [                `THM_LDL_LOWAW-1:0] s_fw_low,
    input  wire        [                 `THM_LDL_UPAW-1:0] s_fw_up,
    output wire        [                            WB-1:0] m_fw_l_re,
    output wire        [                            WB-1:0] m_fw_l_im,
    output wire        [                           TAW-1:0] m_fw_ta_re,
    output wire        [                           TAW-1:0] m_fw_ta_im,
    input  wire        [                   `THM_LAYERW-1:0] s_tw_layer,
    output wire        [                     `THM_RCPW-1:0] m_tw_dm,
    output wire        [                            BW-1:0] m_tw_beta,
    output wire        [                     `THM_RCPW-1:0] m_tw_rb,
    output wire        [                    `THM_RCPEW-1:0] m_tw_eb,
    output wire        [                    `THM_LEXPW-1:0] m_tw_u,
    output wire        [            `THM_NL*`THM_LEXPW-1:0] m_f_u,
    output wire                                             m_u_valid,
    input  wire        [                   `THM_LAYERW-1:0] s_sinr_layer,
    output wire        [                           PPW-1:0] m_sinr_prod,
    output wire        [                    `THM_RCPEW-1:0] m_sinr_eden,
    output wire                                             m_sinr_den_zero,
    output wire        [                            BW-1:0] m_sinr_beta,
    output wire        [                    `THM_LEXPW-1:0] m_sinr_u,
    output wire        [                  `THM_LDL_UPS-1:0] m_ta_valid,
    output wire        [                       `THM_NL-1:0] m_rs_valid,
    output wire        [                       `THM_NL-1:0] m_p_valid,
    output wire        [                       `THM_NL-1:0] m_r_valid,
    output wire        [                 `THM_LDL_LOWS-1:0] m_t_valid,
    output wire        [                 `THM_LDL_LOWS-1:0] m_l_valid,
    output wire        [                 `THM_LDL_LOWS-1:0] m_v_valid,
    output wire                                             m_tdm_valid,
    output wire        [                 `THM_LDL_LOWS-1:0] m_tq_valid,
    output wire        [                       `THM_NL-1:0] m_s_valid,
    output wire        [                       `THM_NL-1:0] m_beta_valid,
    output wire        [                       `THM_NL-1:0] m_rd_valid,
    output wire        [                       `THM_NL-1:0] m_rb_valid,
    output wire        [                       `THM_NL-1:0] m_pp_valid,
    output wire                                             m_f_results,
    output wire                                             m_t_flag,
    output wire                                             m_t_flag_now,
    output wire        [                    `THM_RCPEW-1:0] m_t_emin
);

  `include "thm_ldl_ops.vh"

  // fraction bits of W, widths of p, q and S
  localparam WF = WB - 10;
  localparam PW = WF + 4;
  localparam QW = WB - 1;
  localparam OWNW = PW + 2;

  // ==========================================================================
  // Factor store
  // ==========================================================================
  wire [             `THM_LDL_LANES*WB-1:0] factor_a_re;
  wire [             `THM_LDL_LANES*WB-1:0] factor_a_im;
  wire [             `THM_LDL_LANES*WB-1:0] factor_b_re;
  wire [             `THM_LDL_LANES*WB-1:0] factor_b_im;
  wire [             `THM_LDL_LANES*IW-1:0] factor_init_re;
  wire [             `THM_LDL_LANES*IW-1:0] factor_init_im;
  wire [ `THM_LDL_LANES*`THM_LDL_INITW-1:0] factor_init_scale;
  wire [`THM_LDL_LANES*`THM_LDL_SHIFTW-1:0] factor_shift;
  wire [ `THM_LDL_LANES*`THM_LDL_MODEW-1:0] factor_mode;
  wire [                `THM_LDL_LANES-1:0] factor_conj;
  wire [                `THM_LDL_LANES-1:0] factor_re_only;
  wire [                `THM_LDL_LANES-1:0] factor_neg;

  wire [                    `THM_NL*PW-1:0] p_all;
  wire [             `THM_NL*`THM_RCPW-1:0] r_all;
  wire [            `THM_NL*`THM_RCPEW-1:0] e_all;
  wire [                    `THM_RCPEW-1:0] emin;
  wire [              `THM_LDL_LOWS*QW-1:0] q_all;
  wire [                 `THM_LDL_LOWS-1:0] q_valid;
  wire                                      f_flag;
  wire [            `THM_NL*`THM_LEXPW-1:0] u_all;
  wire [                    `THM_NL*BW-1:0] own_all;

  thm_ldl_factor_store #(
      .TAGW(TAGW),
      .WB  (WB),
      .IW  (IW),
      .ACCW(ACCW),
      .TAW (TAW),
      .PW  (PW),
      .QW  (QW),
      .OWNW(OWNW),
      .BW  (BW)
  ) u_factor (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_gram_fire  (s_gram_fire),
      .s_gram_data  (s_gram_data),
      .s_in_row     (s_in_row),
      .s_in_col     (s_in_col),
      .s_first_start(s_first_start),
      .s_gram_n0    (s_gram_n0),
      .s_var_fire   (s_var_fire),
      .s_var_data   (s_var_data),
      .s_prior_done (s_prior_done),
      .s_handoff    (s_handoff),
      .s_f_nl       (s_f_nl),
      .s_f_n0       (s_f_n0),
      .s_lane_kind  (s_lane_kind),
      .s_lane_row   (s_lane_row),
      .s_lane_cidx  (s_lane_cidx),
      .s_lane_beat  (s_lane_beat),
      .m_a_re       (factor_a_re),
      .m_a_im       (factor_a_im),
      .m_b_re       (factor_b_re),
      .m_b_im       (factor_b_im),
      .m_init_re    (factor_init_re),
      .m_init_im    (factor_init_im),
      .m_init_scale (factor_init_scale),
      .m_shift      (factor_shift),
      .m_mode       (factor_mode),
      .m_conj       (factor_conj),
      .m_re_only    (factor_re_only),
      .m_neg        (factor_neg),
      .s_done       (s_done),
      .s_f_flag     (s_f_flag),
      .s_p_set      (s_p_set),
      .s_t_set      (s_t_set),
      .s_l_set      (s_l_set),
      .s_v_set      (s_v_set),
      .s_q_set      (s_q_set),
      .s_tag0       (s_tag0),
      .s_tag1       (s_tag1),
      .s_re0        (s_re0),
      .s_im0        (s_im0),
      .s_re1        (s_re1),
      .s_im1        (s_im1),
      .s_recip_valid(s_recip_valid),
      .s_recip_kind (s_recip_kind),
      .s_recip_layer(s_recip_layer),
      .s_recip_r    (s_recip_r),
      .s_recip_e    (s_recip_e),
      .s_pick_layer (s_pick_layer),
      .m_var_pick   (m_var_pick),
      .s_fw_low     (s_fw_low),
      .s_fw_up      (s_fw_up),
      .m_fw_l_re    (m_fw_l_re),
      .m_fw_l_im    (m_fw_l_im),
      .m_fw_ta_re   (m_fw_ta_re),
      .m_fw_ta_im   (m_fw_ta_im),
      .m_p          (p_all),
      .m_r          (r_all),
      .m_e          (e_all),
      .m_emin       (emin),
      .m_u          (u_all),
      .m_u_valid    (m_u_valid),
      .m_own        (own_all),
      .m_q          (q_all),
      .m_q_valid    (q_valid),
      .m_f_flag     (f_flag),
      .m_ta_valid   (m_ta_valid),
      .m_rs_valid   (m_rs_valid),
      .m_p_valid    (m_p_valid),
      .m_r_valid    (m_r_valid),
      .m_t_valid    (m_t_valid),
      .m_l_valid    (m_l_valid),
      .m_v_valid    (m_v_valid),
      .m_f_results  (m_f_results)
  );

  // ==========================================================================
  // Tail store
  // ==========================================================================
  wire [`THM_LDL_LANES*WB-1:0] tail_a_re;
  wire [`THM_LDL_LANES*WB-1:0] tail_b_re;
  wire [`THM_LDL_LANES*IW-1:0] tail_init_re;
  wire [`THM_LDL_LANES*`THM_LDL_INITW-1:0] tail_init_scale;
  wire [`THM_LDL_LANES*`THM_LDL_SHIFTW-1:0] tail_shift;
  wire [`THM_LDL_LANES-1:0] tail_neg;

  thm_ldl_tail_store #(
      .TAGW(TAGW),
      .WB  (WB),
      .IW  (IW),
      .ACCW(ACCW),
      .BW  (BW),
      .DENW(DENW),
      .PPW (PPW),
      .PW  (PW),
      .QW  (QW)
  ) u_tail (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_handoff      (s_handoff),
      .s_f_nl         (s_f_nl),
      .s_t_n0         (s_t_n0),
      .s_p            (p_all),
      .s_r            (r_all),
      .s_e            (e_all),
      .s_emin         (emin),
      .s_u            (u_all),
      .s_own          (own_all),
      .s_q            (q_all),
      .s_q_valid      (q_valid),
      .s_f_flag_held  (f_flag),
      .s_lane_kind    (s_lane_kind),
      .s_lane_row     (s_lane_row),
      .s_lane_beat    (s_lane_beat),
      .m_a_re         (tail_a_re),
      .m_b_re         (tail_b_re),
      .m_init_re      (tail_init_re),
      .m_init_scale   (tail_init_scale),
      .m_shift        (tail_shift),
      .m_neg          (tail_neg),
      .s_done         (s_done),
      .s_f_flag       (s_f_flag),
      .s_t_flag       (s_t_flag),
      .s_q_set        (s_q_set),
      .s_tq_set       (s_tq_set),
      .s_s_set        (s_s_set),
      .s_beta_set     (s_beta_set),
      .s_pp_set       (s_pp_set),
      .s_tag0         (s_tag0),
      .s_tag1         (s_tag1),
      .s_re0          (s_re0),
      .s_re1          (s_re1),
      .s_recip_valid  (s_recip_valid),
      .s_recip_kind   (s_recip_kind),
      .s_recip_layer  (s_recip_layer),
      .s_recip_r      (s_recip_r),
      .s_recip_e      (s_recip_e),
      .s_pick_layer   (s_pick_layer),
      .m_den_pick     (m_den_pick),
      .m_beta_pick    (m_beta_pick),
      .s_tw_layer     (s_tw_layer),
      .m_tw_dm        (m_tw_dm),
      .m_tw_beta      (m_tw_beta),
      .m_tw_rb        (m_tw_rb),
      .m_tw_eb        (m_tw_eb),
      .m_tw_u         (m_tw_u),
      .s_sinr_layer   (s_sinr_layer),
      .m_sinr_prod    (m_sinr_prod),
      .m_sinr_eden    (m_sinr_eden),
      .m_sinr_den_zero(m_sinr_den_zero),
      .m_sinr_beta    (m_sinr_beta),
      .m_sinr_u       (m_sinr_u),
      .m_tdm_valid    (m_tdm_valid),
      .m_tq_valid     (m_tq_valid),
      .m_s_valid      (m_s_valid),
      .m_beta_valid   (m_beta_valid),
      .m_rd_valid     (m_rd_valid),
      .m_rb_valid     (m_rb_valid),
      .m_pp_valid     (m_pp_valid),
      .m_t_flag       (m_t_flag),
      .m_t_flag_now   (m_t_flag_now),
      .m_t_emin       (m_t_emin)
  );

  assign m_f_u = u_all;

  // ==========================================================================
  // Operand choice
  // ==========================================================================
  // Kinds from S upward belong to the tail program. A zero beat clears both
  // operands whichever store they come from.
  genvar lane;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_operand
      wire tail = (s_lane_kind[4*lane+:4] >= OP_S) && (s_lane_kind[4*lane+:4] <= OP_M);
      wire zero = s_lane_zero[lane];

      assign m_a_re[WB*lane+:WB] = zero ? {WB{1'b0}} :
          tail ? tail_a_re[WB*lane+:WB] : factor_a_re[WB*lane+:WB];
      assign m_a_im[WB*lane+:WB] = (zero || tail) ? {WB{1'b0}} : factor_a_im[WB*lane+:WB];
      assign m_b_re[WB*lane+:WB] = zero ? {WB{1'b0}} :
          tail ? tail_b_re[WB*lane+:WB] : factor_b_re[WB*lane+:WB];
      assign m_b_im[WB*lane+:WB] = (zero || tail) ? {WB{1'b0}} : factor_b_im[WB*lane+:WB];

      assign m_init_re[IW*lane+:IW] = tail ? tail_init_re[IW*lane+:IW] : factor_init_re[IW*lane+:IW];
      assign m_init_im[IW*lane+:IW] = tail ? {IW{1'b0}} : factor_init_im[IW*lane+:IW];
      assign m_init_scale[2*lane+:2] = tail ? tail_init_scale[2*lane+:2] : factor_init_scale[2*lane+:2];
      assign m_shift[6*lane+:6] = tail ? tail_shift[6*lane+:6] : factor_shift[6*lane+:6];
      assign m_mode[2*lane+:2] = tail ? MODE_REAL : factor_mode[2*lane+:2];
      assign m_conj[lane] = tail | factor_conj[lane];
      assign m_re_only[lane] = ~tail & factor_re_only[lane];
      assign m_neg[lane] = tail ? tail_neg[lane] : factor_neg[lane];
    end
  endgenerate

endmodule
