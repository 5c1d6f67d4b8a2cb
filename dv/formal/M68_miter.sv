// ============================================================================
// M68_miter.sv : LDL tail store against its M68 copy
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_tail_store_miter (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     s_handoff,
    input  wire [                     `THM_NLW-1:0] s_f_nl,
    input  wire [                      `THM_TW-1:0] s_t_n0,
    input  wire [                   `THM_NL*23-1:0] s_p,
    input  wire [            `THM_NL*`THM_RCPW-1:0] s_r,
    input  wire [           `THM_NL*`THM_RCPEW-1:0] s_e,
    input  wire [                   `THM_RCPEW-1:0] s_emin,
    input  wire [           `THM_NL*`THM_LEXPW-1:0] s_u,
    input  wire [                   `THM_NL*23-1:0] s_own,
    input  wire [             `THM_LDL_LOWS*28-1:0] s_q,
    input  wire [                `THM_LDL_LOWS-1:0] s_q_valid,
    input  wire                                     s_f_flag_held,
    input  wire [  `THM_LDL_LANES*`THM_LDL_OPW-1:0] s_lane_kind,
    input  wire [   `THM_LDL_LANES*`THM_LAYERW-1:0] s_lane_row,
    input  wire [`THM_LDL_LANES*`THM_LDL_BEATW-1:0] s_lane_beat,
    input  wire [               `THM_LDL_LANES-1:0] s_lane_issue,
    input  wire [               `THM_LDL_LANES-1:0] s_lane_zero,
    input  wire [               `THM_LDL_LANES-1:0] s_done,
    input  wire                                     s_f_flag,
    input  wire                                     s_t_flag,
    input  wire [                `THM_LDL_LOWS-1:0] s_q_set,
    input  wire [                `THM_LDL_LOWS-1:0] s_tq_set,
    input  wire [                      `THM_NL-1:0] s_s_set,
    input  wire [                      `THM_NL-1:0] s_beta_set,
    input  wire [                      `THM_NL-1:0] s_pp_set,
    input  wire [                              9:0] s_tag0,
    input  wire [                              9:0] s_tag1,
    input  wire [                             60:0] s_re0,
    input  wire [                             60:0] s_re1,
    input  wire                                     s_recip_valid,
    input  wire [                 `THM_LDL_RQW-1:0] s_recip_kind,
    input  wire [                  `THM_LAYERW-1:0] s_recip_layer,
    input  wire [                    `THM_RCPW-1:0] s_recip_r,
    input  wire [                   `THM_RCPEW-1:0] s_recip_e,
    input  wire [                  `THM_LAYERW-1:0] s_pick_layer,
    input  wire [                  `THM_LAYERW-1:0] s_tw_layer,
    input  wire [                  `THM_LAYERW-1:0] s_sinr_layer
);

  `include "thm_ldl_ops.vh"

  localparam NLMAX = 8;
  localparam LANES = `THM_LDL_LANES;
  localparam WB = 29;
  localparam IW = 30;

  // ==========================================================================
  // Product and mutated copy
  // ==========================================================================
  wire [LANES*WB-1:0] a_re       [0:1];
  wire [LANES*WB-1:0] b_re       [0:1];
  wire [LANES*IW-1:0] init_re    [0:1];
  wire [ LANES*2-1:0] init_scale [0:1];
  wire [ LANES*6-1:0] shift      [0:1];
  wire [   LANES-1:0] neg        [0:1];
  wire [        51:0] den_pick   [0:1];
  wire [        22:0] beta_pick  [0:1];
  wire [        17:0] tw_dm      [0:1];
  wire [        22:0] tw_beta    [0:1];
  wire [        17:0] tw_rb      [0:1];
  wire [         5:0] tw_eb      [0:1];
  wire [         3:0] tw_u       [0:1];
  wire [        40:0] sinr_prod  [0:1];
  wire [         5:0] sinr_eden  [0:1];
  wire                sinr_zero  [0:1];
  wire [        22:0] sinr_beta  [0:1];
  wire [         3:0] sinr_u     [0:1];
  wire                tdm_valid  [0:1];
  wire [        31:0] tq_valid   [0:1];
  wire [   NLMAX-1:0] s_valid    [0:1];
  wire [   NLMAX-1:0] beta_valid [0:1];
  wire [   NLMAX-1:0] rd_valid   [0:1];
  wire [   NLMAX-1:0] rb_valid   [0:1];
  wire [   NLMAX-1:0] pp_valid   [0:1];
  wire                t_flag     [0:1];
  wire                t_flag_now [0:1];
  wire [         5:0] t_emin     [0:1];

  thm_ldl_tail_store u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_handoff      (s_handoff),
      .s_f_nl         (s_f_nl),
      .s_t_n0         (s_t_n0),
      .s_p            (s_p),
      .s_r            (s_r),
      .s_e            (s_e),
      .s_emin         (s_emin),
      .s_u            (s_u),
      .s_own          (s_own),
      .s_q            (s_q),
      .s_q_valid      (s_q_valid),
      .s_f_flag_held  (s_f_flag_held),
      .s_lane_kind    (s_lane_kind),
      .s_lane_row     (s_lane_row),
      .s_lane_beat    (s_lane_beat),
      .m_a_re         (a_re[0]),
      .m_b_re         (b_re[0]),
      .m_init_re      (init_re[0]),
      .m_init_scale   (init_scale[0]),
      .m_shift        (shift[0]),
      .m_neg          (neg[0]),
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
      .m_den_pick     (den_pick[0]),
      .m_beta_pick    (beta_pick[0]),
      .s_tw_layer     (s_tw_layer),
      .m_tw_dm        (tw_dm[0]),
      .m_tw_beta      (tw_beta[0]),
      .m_tw_rb        (tw_rb[0]),
      .m_tw_eb        (tw_eb[0]),
      .m_tw_u         (tw_u[0]),
      .s_sinr_layer   (s_sinr_layer),
      .m_sinr_prod    (sinr_prod[0]),
      .m_sinr_eden    (sinr_eden[0]),
      .m_sinr_den_zero(sinr_zero[0]),
      .m_sinr_beta    (sinr_beta[0]),
      .m_sinr_u       (sinr_u[0]),
      .m_tdm_valid    (tdm_valid[0]),
      .m_tq_valid     (tq_valid[0]),
      .m_s_valid      (s_valid[0]),
      .m_beta_valid   (beta_valid[0]),
      .m_rd_valid     (rd_valid[0]),
      .m_rb_valid     (rb_valid[0]),
      .m_pp_valid     (pp_valid[0]),
      .m_t_flag       (t_flag[0]),
      .m_t_flag_now   (t_flag_now[0]),
      .m_t_emin       (t_emin[0])
  );

  thm_ldl_tail_store u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_handoff      (s_handoff),
      .s_f_nl         (s_f_nl),
      .s_t_n0         (s_t_n0),
      .s_p            (s_p),
      .s_r            (s_r),
      .s_e            (s_e),
      .s_emin         (s_emin),
      .s_u            (s_u),
      .s_own          (s_own),
      .s_q            (s_q),
      .s_q_valid      (s_q_valid),
      .s_f_flag_held  (s_f_flag_held),
      .s_lane_kind    (s_lane_kind),
      .s_lane_row     (s_lane_row),
      .s_lane_beat    (s_lane_beat),
      .m_a_re         (a_re[1]),
      .m_b_re         (b_re[1]),
      .m_init_re      (init_re[1]),
      .m_init_scale   (init_scale[1]),
      .m_shift        (shift[1]),
      .m_neg          (neg[1]),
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
      .m_den_pick     (den_pick[1]),
      .m_beta_pick    (beta_pick[1]),
      .s_tw_layer     (s_tw_layer),
      .m_tw_dm        (tw_dm[1]),
      .m_tw_beta      (tw_beta[1]),
      .m_tw_rb        (tw_rb[1]),
      .m_tw_eb        (tw_eb[1]),
      .m_tw_u         (tw_u[1]),
      .s_sinr_layer   (s_sinr_layer),
      .m_sinr_prod    (sinr_prod[1]),
      .m_sinr_eden    (sinr_eden[1]),
      .m_sinr_den_zero(sinr_zero[1]),
      .m_sinr_beta    (sinr_beta[1]),
      .m_sinr_u       (sinr_u[1]),
      .m_tdm_valid    (tdm_valid[1]),
      .m_tq_valid     (tq_valid[1]),
      .m_s_valid      (s_valid[1]),
      .m_beta_valid   (beta_valid[1]),
      .m_rd_valid     (rd_valid[1]),
      .m_rb_valid     (rb_valid[1]),
      .m_pp_valid     (pp_valid[1]),
      .m_t_flag       (t_flag[1]),
      .m_t_flag_now   (t_flag_now[1]),
      .m_t_emin       (t_emin[1])
  );

  // ==========================================================================
  // Tail layer count
  // ==========================================================================
  // thm_ldl loads its t_nl_reg from the same NL in the hand-off cycle.
  reg [`THM_NLW-1:0] nl_reg;

  always @(posedge clk) begin
    if (s_handoff) begin
      nl_reg <= s_f_nl;
    end
  end

  reg init = 1'b1;

  always @(posedge clk) begin
    init <= 1'b0;
  end

  // ==========================================================================
  // Stored state
  // ==========================================================================
  // Every register but dm is the same logic on both sides, and dm differs
  // only at layer NL. Asserting this keeps the induction to states that both
  // sides can share.
  genvar layer;

  generate
    for (layer = 0; layer < NLMAX; layer = layer + 1) begin : g_layer
      wire same = u_gold.tp_val[layer] == u_gate.tp_val[layer] &&
          u_gold.tu_val[layer] == u_gate.tu_val[layer] &&
          u_gold.o_val[layer] == u_gate.o_val[layer] &&
          u_gold.s_val[layer] == u_gate.s_val[layer] &&
          u_gold.beta_val[layer] == u_gate.beta_val[layer] &&
          u_gold.den_val[layer] == u_gate.den_val[layer] &&
          u_gold.rb_val[layer] == u_gate.rb_val[layer] &&
          u_gold.eb_val[layer] == u_gate.eb_val[layer] &&
          u_gold.rd_val[layer] == u_gate.rd_val[layer] &&
          u_gold.ed_val[layer] == u_gate.ed_val[layer] &&
          u_gold.pp_val[layer] == u_gate.pp_val[layer];
      wire same_dm = u_gold.tdm_val[layer] == u_gate.tdm_val[layer];

      always @(*) begin
        if (init) begin
          assume (same && same_dm);
        end else begin
          assert (same);
          assert (layer >= nl_reg || same_dm);
        end
      end
    end
  endgenerate

  wire same_regs = u_gold.t_emin_reg == u_gate.t_emin_reg &&
      u_gold.tdm_valid_reg == u_gate.tdm_valid_reg &&
      u_gold.tq_valid_reg == u_gate.tq_valid_reg &&
      u_gold.s_valid_reg == u_gate.s_valid_reg &&
      u_gold.beta_valid_reg == u_gate.beta_valid_reg &&
      u_gold.rb_valid_reg == u_gate.rb_valid_reg &&
      u_gold.rd_valid_reg == u_gate.rd_valid_reg &&
      u_gold.pp_valid_reg == u_gate.pp_valid_reg &&
      u_gold.t_flag_reg == u_gate.t_flag_reg;

  always @(*) begin
    if (init) begin
      assume (same_regs);
    end else begin
      assert (same_regs);
    end
  end

  // ==========================================================================
  // Reads of the unit
  // ==========================================================================
  // The tail program issues S, beta, den and P of the layers below NL, and
  // an S beat with a product takes dm of a layer above its own and below NL.
  // A lane reads the operands only in the cycle of an issued beat, and the
  // store clears a and b of a zero beat.
  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [3:0] kind = s_lane_kind[4*lane+:4];
      wire [3:0] row = {1'b0, s_lane_row[3*lane+:3]};
      wire [3:0] term = row + {1'b0, s_lane_beat[3*lane+:3]} + 4'd1;
      wire       tail = s_lane_issue[lane] && kind >= OP_S && kind <= OP_M;

      always @(*) begin
        if (tail) begin
          assume (row < nl_reg);
        end
        if (tail && kind == OP_S && !s_lane_zero[lane]) begin
          assume (term < nl_reg);
        end
        if (!init) begin
          assert (a_re[0][WB*lane+:WB] == a_re[1][WB*lane+:WB]);
          assert (init_scale[0][2*lane+:2] == init_scale[1][2*lane+:2]);
          assert (shift[0][6*lane+:6] == shift[1][6*lane+:6]);
          assert (neg[0][lane] == neg[1][lane]);
          if (tail) begin
            assert (init_re[0][IW*lane+:IW] == init_re[1][IW*lane+:IW]);
          end
          if (tail && !s_lane_zero[lane]) begin
            assert (b_re[0][WB*lane+:WB] == b_re[1][WB*lane+:WB]);
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Other outputs
  // ==========================================================================
  // The tail writer takes dm only for the layers below NL.
  always @(*) begin
    if (!init) begin
      if ({1'b0, s_tw_layer} < nl_reg) begin
        assert (tw_dm[0] == tw_dm[1]);
      end
      assert (den_pick[0] == den_pick[1] && beta_pick[0] == beta_pick[1]);
      assert (tw_beta[0] == tw_beta[1] && tw_rb[0] == tw_rb[1] && tw_eb[0] == tw_eb[1] && tw_u[0] == tw_u[1]);
      assert (sinr_prod[0] == sinr_prod[1] && sinr_eden[0] == sinr_eden[1] && sinr_zero[0] == sinr_zero[1]);
      assert (sinr_beta[0] == sinr_beta[1] && sinr_u[0] == sinr_u[1]);
      assert (tdm_valid[0] == tdm_valid[1] && tq_valid[0] == tq_valid[1] && s_valid[0] == s_valid[1]);
      assert (beta_valid[0] == beta_valid[1] && rd_valid[0] == rd_valid[1] && rb_valid[0] == rb_valid[1]);
      assert (pp_valid[0] == pp_valid[1] && t_flag[0] == t_flag[1] && t_flag_now[0] == t_flag_now[1]);
      assert (t_emin[0] == t_emin[1]);
    end
  end

endmodule

// The second instance takes the mutated copy.
config thm_ldl_tail_store_cfg;
  design work.thm_ldl_tail_store_miter;
  instance thm_ldl_tail_store_miter.u_gate use gate.thm_ldl_tail_store;
endconfig
