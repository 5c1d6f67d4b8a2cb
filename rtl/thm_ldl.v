// ============================================================================
// thm_ldl.v : LDL unit, factorization, bias and SINR terms
// ============================================================================
`include "thm_defs.vh"

module thm_ldl #(
    parameter SETS = 3
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_gram_valid,
    output wire                     s_gram_ready,
    input  wire [   `THM_GRAMW-1:0] s_gram_data,
    input  wire                     s_gram_last,
    input  wire [    `THM_TK_W-1:0] s_gram_tok,
    input  wire [      `THM_TW-1:0] s_gram_n0,
    input  wire [   `THM_BEXPW-1:0] s_gram_bexp,
    input  wire                     s_gram_cflag,
    input  wire [    `THM_RSCW-1:0] s_gram_rsc,
    input  wire                     s_var_valid,
    output wire                     s_var_ready,
    input  wire [   `THM_VARSW-1:0] s_var_data,
    output wire                     m_par_we,
    output wire [   `THM_PSETW-1:0] m_par_set,
    output wire [   `THM_PARAW-1:0] m_par_addr,
    output wire [    `THM_PARW-1:0] m_par_data,
    input  wire                     s_pfree,
    output wire                     m_tok_valid,
    input  wire                     m_tok_ready,
    output wire [    `THM_SK_W-1:0] m_tok_data,
    output wire                     m_tok_cflag,
    input  wire                     s_cov_valid,
    output wire                     s_cov_ready,
    input  wire [      `THM_DW-1:0] s_cov_data,
    input  wire                     s_cov_err,
    input  wire                     s_cov_last,
    output wire                     m_wset_we,
    output wire [ `THM_WSET_IW-1:0] m_wset_set,
    output wire [ `THM_WSET_AW-1:0] m_wset_addr,
    output wire [ `THM_WSET_DW-1:0] m_wset_data,
    input  wire                     s_wfree,
    output wire [`THM_LDL_MULW-1:0] m_perf_mul
);

  `include "thm_ldl_ops.vh"

  // tag and word widths, lanes
  localparam TAGW = 10;
  localparam CTAGW = TAGW + 3;
  localparam LANES = `THM_LDL_ALLW;
  localparam WB = `THM_LDL_WB;
  localparam IW = `THM_LDL_IW;
  localparam ACCW = `THM_LDL_ACCW;
  localparam TAW = `THM_LDL_TAW;
  localparam BW = `THM_LDL_BW;
  localparam DENW = `THM_LDL_DENW;
  localparam PPW = `THM_LDL_PPW;

  // ==========================================================================
  // Factor context
  // ==========================================================================
  wire                   f_active;
  wire [  `THM_TK_W-1:0] f_tok;
  wire [    `THM_TW-1:0] f_n0;
  wire [ `THM_BEXPW-1:0] f_bexp;
  wire [  `THM_RSCW-1:0] f_rsc;
  wire [   `THM_NLW-1:0] f_nl;
  wire                   f_pass;
  wire [`THM_LAYERW-1:0] in_row;
  wire [`THM_LAYERW-1:0] in_col;

  wire                   handoff;
  wire                   f_cflag;
  wire                   token_fire;
  wire                   gram_fire;
  wire                   var_fire;
  wire                   first_start;
  wire                   prior_done;
  wire [    `THM_NL-1:0] rs_valid;
  wire [    `THM_NL-1:0] p_valid;

  thm_ldl_input u_input (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_gram_valid (s_gram_valid),
      .s_gram_ready (s_gram_ready),
      .s_gram_last  (s_gram_last),
      .s_gram_tok   (s_gram_tok),
      .s_gram_n0    (s_gram_n0),
      .s_gram_bexp  (s_gram_bexp),
      .s_gram_cflag (s_gram_cflag),
      .s_gram_rsc   (s_gram_rsc),
      .s_var_valid  (s_var_valid),
      .s_var_ready  (s_var_ready),
      .s_handoff    (handoff),
      .s_rs_valid   (rs_valid),
      .s_p_valid    (p_valid),
      .m_gram_fire  (gram_fire),
      .m_var_fire   (var_fire),
      .m_first_start(first_start),
      .m_prior_done (prior_done),
      .m_active     (f_active),
      .m_tok        (f_tok),
      .m_n0         (f_n0),
      .m_bexp       (f_bexp),
      .m_cflag      (f_cflag),
      .m_rsc        (f_rsc),
      .m_nl         (f_nl),
      .m_pass       (f_pass),
      .m_in_row     (in_row),
      .m_in_col     (in_col)
  );

  // ==========================================================================
  // Tail context
  // ==========================================================================
  reg                t_active_reg;
  reg [ `THM_TW-1:0] t_n0_reg;
  reg [`THM_NLW-1:0] t_nl_reg;

  always @(posedge clk) begin
    if (handoff) begin
      t_n0_reg <= f_n0;
      t_nl_reg <= f_nl;
    end
    if (!rst_n || token_fire) begin
      t_active_reg <= 1'b0;
    end else if (handoff) begin
      t_active_reg <= 1'b1;
    end
  end

  // ==========================================================================
  // Programs and issue
  // ==========================================================================
  wire                                      f_done;
  wire                                      v_done;
  wire [                  `THM_LDL_UPS-1:0] ta_valid;
  wire [                       `THM_NL-1:0] r_valid;
  wire [                 `THM_LDL_LOWS-1:0] t_valid;
  wire [                 `THM_LDL_LOWS-1:0] l_valid;
  wire [                 `THM_LDL_LOWS-1:0] v_valid;
  wire                                      tdm_valid;
  wire [                 `THM_LDL_LOWS-1:0] tq_valid;
  wire                                      q_waiting;
  wire                                      u_valid;
  wire                                      late;
  wire [                       `THM_NL-1:0] s_valid;
  wire [                       `THM_NL-1:0] beta_valid;
  wire [                       `THM_NL-1:0] rd_valid;
  wire [                       `THM_NL-1:0] rb_valid;
  wire [                       `THM_NL-1:0] pp_valid;
  wire [                `THM_LDL_LANES-1:0] lent_free;

  wire [                `THM_LDL_LANES-1:0] lane_issue;
  wire [   `THM_LDL_LANES*`THM_LDL_OPW-1:0] lane_kind;
  wire [    `THM_LDL_LANES*`THM_LAYERW-1:0] lane_row;
  wire [    `THM_LDL_LANES*`THM_LAYERW-1:0] lane_cidx;
  wire [ `THM_LDL_LANES*`THM_LDL_BEATW-1:0] lane_beat;
  wire [                `THM_LDL_LANES-1:0] lane_last;
  wire [                `THM_LDL_LANES-1:0] lane_zero;
  wire [`THM_LDL_LANES*`THM_LDL_MULTSW-1:0] lane_mults;

  thm_ldl_sched u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_handoff   (handoff),
      .s_f_active  (f_active),
      .s_f_pass    (f_pass),
      .s_f_nl      (f_nl),
      .s_t_active  (t_active_reg),
      .s_t_nl      (t_nl_reg),
      .s_ta_valid  (ta_valid),
      .s_rs_valid  (rs_valid),
      .s_p_valid   (p_valid),
      .s_r_valid   (r_valid),
      .s_t_valid   (t_valid),
      .s_l_valid   (l_valid),
      .s_v_valid   (v_valid),
      .s_tdm_valid (tdm_valid),
      .s_tq_valid  (tq_valid),
      .s_s_valid   (s_valid),
      .s_beta_valid(beta_valid),
      .s_rd_valid  (rd_valid),
      .s_u_valid   (u_valid),
      .m_f_done    (f_done),
      .m_v_done    (v_done),
      .m_issue     (lane_issue),
      .m_kind      (lane_kind),
      .m_row       (lane_row),
      .m_cidx      (lane_cidx),
      .m_beat      (lane_beat),
      .m_last      (lane_last),
      .m_zero      (lane_zero),
      .m_mults     (lane_mults),
      .m_q_waiting (q_waiting),
      .m_lent_free (lent_free)
  );

  // ==========================================================================
  // Storage
  // ==========================================================================
  wire [             `THM_LDL_LANES*WB-1:0] op_a_re;
  wire [             `THM_LDL_LANES*WB-1:0] op_a_im;
  wire [             `THM_LDL_LANES*WB-1:0] op_b_re;
  wire [             `THM_LDL_LANES*WB-1:0] op_b_im;
  wire [             `THM_LDL_LANES*IW-1:0] op_init_re;
  wire [             `THM_LDL_LANES*IW-1:0] op_init_im;
  wire [ `THM_LDL_LANES*`THM_LDL_INITW-1:0] op_init_scale;
  wire [`THM_LDL_LANES*`THM_LDL_SHIFTW-1:0] op_shift;
  wire [ `THM_LDL_LANES*`THM_LDL_MODEW-1:0] op_mode;
  wire [                `THM_LDL_LANES-1:0] op_conj;
  wire [                `THM_LDL_LANES-1:0] op_re_only;
  wire [                `THM_LDL_LANES-1:0] op_neg;

  wire [                `THM_LDL_LANES-1:0] lane_done;
  wire [                          TAGW-1:0] lane0_tag;
  wire [                          TAGW-1:0] lane1_tag;
  wire [                          ACCW-1:0] lane0_re;
  wire [                          ACCW-1:0] lane0_im;
  wire [                          ACCW-1:0] lane1_re;
  wire [                          ACCW-1:0] lane1_im;
  wire [                          ACCW-1:0] wb0_re;
  wire [                          ACCW-1:0] wb0_im;
  wire [                          ACCW-1:0] wb1_re;
  wire [                          ACCW-1:0] wb1_im;

  wire                                      retire_f_flag;
  wire                                      f_flag_in = retire_f_flag | (f_active & f_cflag);
  wire                                      retire_t_flag;
  wire                                      fw_flag;
  wire [                       `THM_NL-1:0] p_new;
  wire [                 `THM_LDL_LOWS-1:0] t_new;
  wire [                 `THM_LDL_LOWS-1:0] l_new;
  wire [                 `THM_LDL_LOWS-1:0] v_new;
  wire [                 `THM_LDL_LOWS-1:0] q_new;
  wire [                 `THM_LDL_LOWS-1:0] tq_new;
  wire [                       `THM_NL-1:0] s_new;
  wire [                       `THM_NL-1:0] pp_new;

  wire                                      recip_valid;
  wire [                  `THM_LDL_RQW-1:0] recip_kind;
  wire [                   `THM_LAYERW-1:0] recip_layer;
  wire [                     `THM_RCPW-1:0] recip_r;
  wire [                    `THM_RCPEW-1:0] recip_e;
  wire                                      recip_busy;

  wire [                       `THM_NL-1:0] pivot;
  wire [                            WB-1:0] pivot_value;
  wire [                       `THM_NL-1:0] den_new;
  wire [                       `THM_NL-1:0] beta_new;
  wire [                   `THM_LAYERW-1:0] pick_layer;
  wire [                     `THM_VARW-1:0] var_pick;
  wire [                          DENW-1:0] den_pick;
  wire [                            BW-1:0] beta_pick;

  wire [                `THM_LDL_LOWAW-1:0] fw_low;
  wire [                 `THM_LDL_UPAW-1:0] fw_up;
  wire [                            WB-1:0] fw_l_re;
  wire [                            WB-1:0] fw_l_im;
  wire [                           TAW-1:0] fw_ta_re;
  wire [                           TAW-1:0] fw_ta_im;
  wire [                   `THM_LAYERW-1:0] tw_layer;
  wire [                     `THM_RCPW-1:0] tw_dm;
  wire [                            BW-1:0] tw_beta;
  wire [                     `THM_RCPW-1:0] tw_rb;
  wire [                    `THM_RCPEW-1:0] tw_eb;
  wire [                    `THM_LEXPW-1:0] tw_u;
  wire [            `THM_NL*`THM_LEXPW-1:0] f_u;

  wire [                   `THM_LAYERW-1:0] sinr_layer;
  wire [                           PPW-1:0] sinr_prod;
  wire [                    `THM_RCPEW-1:0] sinr_eden;
  wire                                      sinr_den_zero;
  wire [                            BW-1:0] sinr_beta;
  wire [                    `THM_LEXPW-1:0] sinr_u;

  wire                                      f_results;
  wire                                      t_flag;
  wire                                      t_flag_now;
  wire [                    `THM_RCPEW-1:0] t_emin;

  thm_ldl_store #(
      .TAGW(TAGW),
      .WB  (WB),
      .IW  (IW),
      .ACCW(ACCW),
      .TAW (TAW),
      .BW  (BW),
      .DENW(DENW),
      .PPW (PPW)
  ) u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_gram_fire    (gram_fire),
      .s_gram_data    (s_gram_data),
      .s_in_row       (in_row),
      .s_in_col       (in_col),
      .s_first_start  (first_start),
      .s_gram_n0      (s_gram_n0),
      .s_var_fire     (var_fire),
      .s_var_data     (s_var_data),
      .s_prior_done   (prior_done),
      .s_handoff      (handoff),
      .s_f_nl         (f_nl),
      .s_f_n0         (f_n0),
      .s_t_n0         (t_n0_reg),
      .s_lane_kind    (lane_kind),
      .s_lane_row     (lane_row),
      .s_lane_cidx    (lane_cidx),
      .s_lane_beat    (lane_beat),
      .s_lane_zero    (lane_zero),
      .m_a_re         (op_a_re),
      .m_a_im         (op_a_im),
      .m_b_re         (op_b_re),
      .m_b_im         (op_b_im),
      .m_init_re      (op_init_re),
      .m_init_im      (op_init_im),
      .m_init_scale   (op_init_scale),
      .m_shift        (op_shift),
      .m_mode         (op_mode),
      .m_conj         (op_conj),
      .m_re_only      (op_re_only),
      .m_neg          (op_neg),
      .s_done         (lane_done),
      .s_f_flag       (f_flag_in),
      .s_t_flag       (retire_t_flag),
      .s_p_set        (p_new),
      .s_t_set        (t_new),
      .s_l_set        (l_new),
      .s_v_set        (v_new),
      .s_q_set        (q_new),
      .s_tq_set       (tq_new),
      .s_s_set        (s_new),
      .s_beta_set     (beta_new),
      .s_pp_set       (pp_new),
      .s_tag0         (lane0_tag),
      .s_tag1         (lane1_tag),
      .s_re0          (wb0_re),
      .s_im0          (wb0_im),
      .s_re1          (wb1_re),
      .s_im1          (wb1_im),
      .s_recip_valid  (recip_valid),
      .s_recip_kind   (recip_kind),
      .s_recip_layer  (recip_layer),
      .s_recip_r      (recip_r),
      .s_recip_e      (recip_e),
      .s_pick_layer   (pick_layer),
      .m_var_pick     (var_pick),
      .m_den_pick     (den_pick),
      .m_beta_pick    (beta_pick),
      .s_fw_low       (fw_low),
      .s_fw_up        (fw_up),
      .m_fw_l_re      (fw_l_re),
      .m_fw_l_im      (fw_l_im),
      .m_fw_ta_re     (fw_ta_re),
      .m_fw_ta_im     (fw_ta_im),
      .s_tw_layer     (tw_layer),
      .m_tw_dm        (tw_dm),
      .m_tw_beta      (tw_beta),
      .m_tw_rb        (tw_rb),
      .m_tw_eb        (tw_eb),
      .m_tw_u         (tw_u),
      .m_f_u          (f_u),
      .m_u_valid      (u_valid),
      .s_sinr_layer   (sinr_layer),
      .m_sinr_prod    (sinr_prod),
      .m_sinr_eden    (sinr_eden),
      .m_sinr_den_zero(sinr_den_zero),
      .m_sinr_beta    (sinr_beta),
      .m_sinr_u       (sinr_u),
      .m_ta_valid     (ta_valid),
      .m_rs_valid     (rs_valid),
      .m_p_valid      (p_valid),
      .m_r_valid      (r_valid),
      .m_t_valid      (t_valid),
      .m_l_valid      (l_valid),
      .m_v_valid      (v_valid),
      .m_tdm_valid    (tdm_valid),
      .m_tq_valid     (tq_valid),
      .m_s_valid      (s_valid),
      .m_beta_valid   (beta_valid),
      .m_rd_valid     (rd_valid),
      .m_rb_valid     (rb_valid),
      .m_pp_valid     (pp_valid),
      .m_f_results    (f_results),
      .m_t_flag       (t_flag),
      .m_t_flag_now   (t_flag_now),
      .m_t_emin       (t_emin)
  );

  // ==========================================================================
  // Covariance program
  // ==========================================================================
  wire [                        LANES-1:0] cov_issue;
  wire [                  CTAGW*LANES-1:0] cov_tag;
  wire [                        LANES-1:0] cov_first;
  wire [                        LANES-1:0] cov_last;
  wire [                      2*LANES-1:0] cov_mode;
  wire [                        LANES-1:0] cov_re_only;
  wire [                        LANES-1:0] cov_neg;
  wire [                      2*LANES-1:0] cov_init_scale;
  wire [                     WB*LANES-1:0] cov_a_re;
  wire [                     WB*LANES-1:0] cov_a_im;
  wire [                     WB*LANES-1:0] cov_b_re;
  wire [                     WB*LANES-1:0] cov_b_im;
  wire [                     IW*LANES-1:0] cov_init_re;
  wire [                     IW*LANES-1:0] cov_init_im;
  wire [`THM_LDL_ALLW*`THM_COV_SHIFTW-1:0] cov_shift;
  wire [                      2*LANES-1:0] cov_mults;
  wire [                        LANES-1:0] cov_done;
  wire [                  CTAGW*LANES-1:0] all_tag;
  wire [                   ACCW*LANES-1:0] all_re;
  wire [                   ACCW*LANES-1:0] all_im;
  wire                                     cov_pivot;
  wire [                           WB-1:0] cov_pivot_value;
  wire [               `THM_LDL_CTAGW-1:0] cov_pivot_tag;
  wire                                     cov_pivot_taken;
  wire                                     cov_recip_valid;
  wire [               `THM_LDL_CTAGW-1:0] cov_recip_tag;

  thm_ldl_cov u_cov (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_cov_valid  (s_cov_valid),
      .s_cov_ready  (s_cov_ready),
      .s_cov_data   (s_cov_data),
      .s_cov_err    (s_cov_err),
      .s_cov_last   (s_cov_last),
      .m_wset_we    (m_wset_we),
      .m_wset_set   (m_wset_set),
      .m_wset_addr  (m_wset_addr),
      .m_wset_data  (m_wset_data),
      .s_wfree      (s_wfree),
      .s_lent_free  (lent_free),
      .m_issue      (cov_issue),
      .m_tag        (cov_tag),
      .m_first      (cov_first),
      .m_last       (cov_last),
      .m_mode       (cov_mode),
      .m_re_only    (cov_re_only),
      .m_neg        (cov_neg),
      .m_init_scale (cov_init_scale),
      .m_a_re       (cov_a_re),
      .m_a_im       (cov_a_im),
      .m_b_re       (cov_b_re),
      .m_b_im       (cov_b_im),
      .m_init_re    (cov_init_re),
      .m_init_im    (cov_init_im),
      .m_shift      (cov_shift),
      .m_mults      (cov_mults),
      .s_done       (cov_done),
      .s_tag        (all_tag),
      .s_re         (all_re),
      .s_im         (all_im),
      .m_pivot      (cov_pivot),
      .m_pivot_value(cov_pivot_value),
      .m_pivot_tag  (cov_pivot_tag),
      .s_pivot_taken(cov_pivot_taken),
      .s_recip_valid(cov_recip_valid),
      .s_recip_tag  (cov_recip_tag),
      .s_recip_r    (recip_r),
      .s_recip_e    (recip_e)
  );

  // ==========================================================================
  // Lanes
  // ==========================================================================
  thm_ldl_lanes u_lanes (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_f_issue     (lane_issue),
      .s_f_kind      (lane_kind),
      .s_f_row       (lane_row),
      .s_f_cidx      (lane_cidx),
      .s_f_beat      (lane_beat),
      .s_f_last      (lane_last),
      .s_f_mults     (lane_mults),
      .s_f_a_re      (op_a_re),
      .s_f_a_im      (op_a_im),
      .s_f_b_re      (op_b_re),
      .s_f_b_im      (op_b_im),
      .s_f_init_re   (op_init_re),
      .s_f_init_im   (op_init_im),
      .s_f_init_scale(op_init_scale),
      .s_f_shift     (op_shift),
      .s_f_mode      (op_mode),
      .s_f_conj      (op_conj),
      .s_f_re_only   (op_re_only),
      .s_f_neg       (op_neg),
      .s_c_issue     (cov_issue),
      .s_c_tag       (cov_tag),
      .s_c_first     (cov_first),
      .s_c_last      (cov_last),
      .s_c_mode      (cov_mode),
      .s_c_re_only   (cov_re_only),
      .s_c_neg       (cov_neg),
      .s_c_init_scale(cov_init_scale),
      .s_c_a_re      (cov_a_re),
      .s_c_a_im      (cov_a_im),
      .s_c_b_re      (cov_b_re),
      .s_c_b_im      (cov_b_im),
      .s_c_init_re   (cov_init_re),
      .s_c_init_im   (cov_init_im),
      .s_c_shift     (cov_shift),
      .s_c_mults     (cov_mults),
      .s_recip_busy  (recip_busy),
      .m_f_done      (lane_done),
      .m_f_tag0      (lane0_tag),
      .m_f_tag1      (lane1_tag),
      .m_f_re0       (lane0_re),
      .m_f_im0       (lane0_im),
      .m_f_re1       (lane1_re),
      .m_f_im1       (lane1_im),
      .m_c_done      (cov_done),
      .m_tag         (all_tag),
      .m_re          (all_re),
      .m_im          (all_im),
      .m_perf_mul    (m_perf_mul)
  );

  // ==========================================================================
  // Results
  // ==========================================================================
  thm_ldl_retire #(
      .TAGW(TAGW),
      .WB  (WB),
      .ACCW(ACCW)
  ) u_retire (
      .s_done       (lane_done),
      .s_late       (late),
      .s_l_flag     (fw_flag),
      .s_tag0       (lane0_tag),
      .s_tag1       (lane1_tag),
      .s_re0        (lane0_re),
      .s_im0        (lane0_im),
      .s_re1        (lane1_re),
      .s_im1        (lane1_im),
      .m_re0        (wb0_re),
      .m_im0        (wb0_im),
      .m_re1        (wb1_re),
      .m_im1        (wb1_im),
      .m_f_flag     (retire_f_flag),
      .m_t_flag     (retire_t_flag),
      .m_pivot      (pivot),
      .m_pivot_value(pivot_value),
      .m_beta       (beta_new),
      .m_den        (den_new),
      .m_p          (p_new),
      .m_t          (t_new),
      .m_l          (l_new),
      .m_v          (v_new),
      .m_q          (q_new),
      .m_tq         (tq_new),
      .m_s          (s_new),
      .m_pp         (pp_new)
  );

  // ==========================================================================
  // Reciprocal
  // ==========================================================================
  thm_ldl_rq u_rq (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_pivot      (pivot),
      .s_pivot_value(pivot_value),
      .s_den        (den_new),
      .s_beta       (beta_new),
      .s_var        (var_fire),
      .m_pick_layer (pick_layer),
      .s_var_pick   (var_pick),
      .s_den_pick   (den_pick),
      .s_beta_pick  (beta_pick),
      .m_busy       (recip_busy),
      .m_valid      (recip_valid),
      .m_kind       (recip_kind),
      .m_layer      (recip_layer),
      .m_r          (recip_r),
      .m_e          (recip_e),
      .s_cov_pivot  (cov_pivot),
      .s_cov_value  (cov_pivot_value),
      .s_cov_tag    (cov_pivot_tag),
      .m_cov_taken  (cov_pivot_taken),
      .m_cov_valid  (cov_recip_valid),
      .m_cov_tag    (cov_recip_tag)
  );

  // ==========================================================================
  // Hand-off
  // ==========================================================================
  wire       fw_done;

  // For four cycles after the hand-off, q results belong to the task in the
  // tail, because the entries still in the lanes land within that time.
  reg  [3:0] late_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      late_reg <= 4'd0;
    end else begin
      late_reg <= {late_reg[2:0], handoff};
    end
  end

  assign late = |late_reg;
  assign handoff = f_active & f_done & v_done & ~q_waiting & f_results & fw_done & ~t_active_reg;

  // ==========================================================================
  // Parameter sets, words and Solve token
  // ==========================================================================
  thm_ldl_out #(
      .SETS(SETS)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_handoff      (handoff),
      .s_f_active     (f_active),
      .s_pfree        (s_pfree),
      .s_f_nl         (f_nl),
      .s_f_cflag      (f_cflag),
      .s_t_active     (t_active_reg),
      .s_t_nl         (t_nl_reg),
      .m_tok_cflag    (m_tok_cflag),
      .s_l_valid      (l_valid),
      .s_ta_valid     (ta_valid),
      .s_beta_valid   (beta_valid),
      .s_rb_valid     (rb_valid),
      .s_pp_valid     (pp_valid),
      .s_t_flag       (t_flag),
      .s_t_flag_now   (t_flag_now),
      .s_t_emin       (t_emin),
      .m_fw_low       (fw_low),
      .m_fw_up        (fw_up),
      .s_fw_l_re      (fw_l_re),
      .s_fw_l_im      (fw_l_im),
      .s_fw_ta_re     (fw_ta_re),
      .s_fw_ta_im     (fw_ta_im),
      .m_tw_layer     (tw_layer),
      .s_tw_dm        (tw_dm),
      .s_tw_beta      (tw_beta),
      .s_tw_rb        (tw_rb),
      .s_tw_eb        (tw_eb),
      .s_tw_u         (tw_u),
      .s_f_u          (f_u),
      .s_u_valid      (u_valid),
      .m_factor_flag  (fw_flag),
      .m_factor_done  (fw_done),
      .s_f_tok        (f_tok),
      .s_f_bexp       (f_bexp),
      .s_f_rsc        (f_rsc),
      .m_sinr_layer   (sinr_layer),
      .s_sinr_prod    (sinr_prod),
      .s_sinr_eden    (sinr_eden),
      .s_sinr_den_zero(sinr_den_zero),
      .s_sinr_beta    (sinr_beta),
      .s_sinr_u       (sinr_u),
      .m_par_we       (m_par_we),
      .m_par_set      (m_par_set),
      .m_par_addr     (m_par_addr),
      .m_par_data     (m_par_data),
      .m_tok_valid    (m_tok_valid),
      .m_tok_ready    (m_tok_ready),
      .m_tok_data     (m_tok_data),
      .s_cov_valid    (s_cov_valid),
      .s_cov_ready    (s_cov_ready),
      .s_cov_err      (s_cov_err),
      .s_cov_last     (s_cov_last),
      .m_token_fire   (token_fire)
  );

endmodule
