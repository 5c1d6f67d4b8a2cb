// ============================================================================
// thm_ldl_sched.v : LDL factor, inverse and tail programs and their issue
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_sched (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      s_handoff,
    input  wire                                      s_f_active,
    input  wire                                      s_f_pass,
    input  wire [                      `THM_NLW-1:0] s_f_nl,
    input  wire                                      s_t_active,
    input  wire [                      `THM_NLW-1:0] s_t_nl,
    input  wire [                  `THM_LDL_UPS-1:0] s_ta_valid,
    input  wire [                       `THM_NL-1:0] s_rs_valid,
    input  wire [                       `THM_NL-1:0] s_p_valid,
    input  wire [                       `THM_NL-1:0] s_r_valid,
    input  wire [                 `THM_LDL_LOWS-1:0] s_t_valid,
    input  wire [                 `THM_LDL_LOWS-1:0] s_l_valid,
    input  wire [                 `THM_LDL_LOWS-1:0] s_v_valid,
    input  wire                                      s_tdm_valid,
    input  wire [                 `THM_LDL_LOWS-1:0] s_tq_valid,
    input  wire [                       `THM_NL-1:0] s_s_valid,
    input  wire [                       `THM_NL-1:0] s_beta_valid,
    input  wire [                       `THM_NL-1:0] s_rd_valid,
    input  wire                                      s_u_valid,
    output wire                                      m_f_done,
    output wire                                      m_v_done,
    output wire [                `THM_LDL_LANES-1:0] m_issue,
    output wire [   `THM_LDL_LANES*`THM_LDL_OPW-1:0] m_kind,
    output wire [    `THM_LDL_LANES*`THM_LAYERW-1:0] m_row,
    output wire [    `THM_LDL_LANES*`THM_LAYERW-1:0] m_cidx,
    output wire [ `THM_LDL_LANES*`THM_LDL_BEATW-1:0] m_beat,
    output wire [                `THM_LDL_LANES-1:0] m_last,
    output wire [                `THM_LDL_LANES-1:0] m_zero,
    output wire [`THM_LDL_LANES*`THM_LDL_MULTSW-1:0] m_mults,
    output wire                                      m_q_waiting,
    output wire [                `THM_LDL_LANES-1:0] m_lent_free
);

  `include "thm_ldl_ops.vh"

  // ==========================================================================
  // Programs
  // ==========================================================================
  wire                    f_start;
  wire [`THM_LDL_OPW-1:0] f_kind;
  wire [ `THM_LAYERW-1:0] f_row;
  wire [ `THM_LAYERW-1:0] f_cidx;
  wire                    f_pending;
  wire                    f_urgent;
  wire                    f_wait;

  wire                    f_take;

  wire [`THM_LDL_OPW-1:0] v_kind;
  wire [ `THM_LAYERW-1:0] v_row;
  wire [ `THM_LAYERW-1:0] v_cidx;
  wire                    v_pending;

  wire                    v_take;

  wire [`THM_LDL_OPW-1:0] t_kind;
  wire [ `THM_LAYERW-1:0] t_row;
  wire                    t_pending;
  wire                    t_take;

  thm_ldl_fprog u_fprog (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_restart(s_handoff),
      .s_active (s_f_active),
      .s_pass   (s_f_pass),
      .s_nl     (s_f_nl),
      .s_take   (f_take),
      .m_kind   (f_kind),
      .m_row    (f_row),
      .m_cidx   (f_cidx),
      .m_pending(f_pending),
      .m_urgent (f_urgent),
      .m_wait   (f_wait),
      .m_start  (f_start),
      .m_done   (m_f_done)
  );

  thm_ldl_iprog u_iprog (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_restart(s_handoff),
      .s_active (s_f_active),
      .s_start  (f_start),
      .s_nl     (s_f_nl),
      .s_take   (v_take),
      .m_kind   (v_kind),
      .m_row    (v_row),
      .m_cidx   (v_cidx),
      .m_pending(v_pending),
      .m_done   (m_v_done)
  );

  thm_ldl_tprog u_tprog (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_restart(s_handoff),
      .s_active (s_t_active),
      .s_nl     (s_t_nl),
      .s_take   (t_take),
      .m_kind   (t_kind),
      .m_row    (t_row),
      .m_pending(t_pending)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================
  // The tail reads q from the factor store, so the q operations of the next
  // task wait until every S of the tail has its result.
  wire [`THM_NL-1:0] t_layer_mask = layer_bits(s_t_nl);
  wire               tail_q_done = (s_s_valid & t_layer_mask) == t_layer_mask;
  wire               q_open = s_u_valid & (~s_t_active | tail_q_done);

  thm_ldl_issue u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_f_nl      (s_f_nl),
      .s_t_nl      (s_t_nl),
      .s_f_kind    (f_kind),
      .s_f_row     (f_row),
      .s_f_cidx    (f_cidx),
      .s_f_pending (f_pending),
      .s_f_urgent  (f_urgent),
      .s_f_wait    (f_wait),
      .s_v_kind    (v_kind),
      .s_v_row     (v_row),
      .s_v_cidx    (v_cidx),
      .s_v_pending (v_pending),
      .s_t_kind    (t_kind),
      .s_t_row     (t_row),
      .s_t_pending (t_pending),
      .s_ta_valid  (s_ta_valid),
      .s_rs_valid  (s_rs_valid),
      .s_p_valid   (s_p_valid),
      .s_r_valid   (s_r_valid),
      .s_t_valid   (s_t_valid),
      .s_l_valid   (s_l_valid),
      .s_v_valid   (s_v_valid),
      .s_tdm_valid (s_tdm_valid),
      .s_tq_valid  (s_tq_valid),
      .s_s_valid   (s_s_valid),
      .s_beta_valid(s_beta_valid),
      .s_rd_valid  (s_rd_valid),
      .s_q_open    (q_open),
      .m_f_take    (f_take),
      .m_v_take    (v_take),
      .m_t_take    (t_take),
      .m_issue     (m_issue),
      .m_kind      (m_kind),
      .m_row       (m_row),
      .m_cidx      (m_cidx),
      .m_beat      (m_beat),
      .m_last      (m_last),
      .m_zero      (m_zero),
      .m_mults     (m_mults),
      .m_q_waiting (m_q_waiting),
      .m_lent_free (m_lent_free)
  );

endmodule
