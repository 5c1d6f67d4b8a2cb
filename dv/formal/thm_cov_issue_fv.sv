// ============================================================================
// thm_cov_issue_fv.sv : progress of the covariance issue
// ============================================================================
// Every input is free, so the lanes that the factor program lends may stay
// taken in every cycle, as at its worst rate. An l entry stays offered until
// it issues, as the contexts keep it.
`include "thm_defs.vh"

module thm_cov_issue_fv (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         s_old,
    input logic [                                  1:0] s_group_valid,
    input logic [                  2*`THM_COV_IDXW-1:0] s_group_col,
    input logic [                  2*`THM_COV_IDXW-1:0] s_group_row,
    input logic [                                  1:0] s_group_ready,
    input logic [2*`THM_LDL_ENGS*(`THM_COV_IDXW+1)-1:0] s_beat_avail,
    input logic [                                  1:0] s_l_valid,
    input logic [                  2*`THM_COV_IDXW-1:0] s_l_row,
    input logic [                  2*`THM_COV_IDXW-1:0] s_l_col,
    input logic [                   `THM_LDL_LANES-1:0] s_lent_free
);

  localparam ENGS = `THM_LDL_ENGS;
  localparam L_BOUND = 5;

  logic [                   1:0] group_take;
  logic [            2*ENGS-1:0] eng_act;
  logic [            2*ENGS-1:0] eng_issue;
  logic [ENGS*`THM_COV_IDXW-1:0] eng_col;
  logic [ENGS*`THM_COV_IDXW-1:0] eng_beat;
  logic [                   1:0] l_take;
  logic [     `THM_LDL_ALLW-1:0] issue;

  logic              started = 1'b0;
  logic [       1:0] offered_reg;
  logic [       5:0] wait_count  [0:1];
  logic [2*ENGS-1:0] held_reg;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  thm_ldl_cov_issue dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_old        (s_old),
      .s_group_valid(s_group_valid),
      .s_group_col  (s_group_col),
      .s_group_row  (s_group_row),
      .s_group_ready(s_group_ready),
      .s_beat_avail (s_beat_avail),
      .s_l_valid    (s_l_valid),
      .s_l_row      (s_l_row),
      .s_l_col      (s_l_col),
      .s_lent_free  (s_lent_free),
      .m_group_take (group_take),
      .m_read       (),
      .m_read_row   (),
      .m_read_beat  (),
      .m_eng_act    (eng_act),
      .m_eng_issue  (eng_issue),
      .m_eng_col    (eng_col),
      .m_eng_row    (),
      .m_eng_beat   (eng_beat),
      .m_l_take     (l_take),
      .m_issue      (issue),
      .m_src        (),
      .m_tag        (),
      .m_first      (),
      .m_last       (),
      .m_mode       (),
      .m_re_only    (),
      .m_neg        (),
      .m_init_scale (),
      .m_zero       (),
      .m_mults      ()
  );

  // --------------------------------------------------------------------------
  // Readiness of the beats in the lanes
  // --------------------------------------------------------------------------
  // A beat of the group on engine e is ready when its l is in, or when the
  // group has no products.
  logic [2*ENGS-1:0] beat_ready;

  always @(*) begin
    for (int c = 0; c < 2; c++) begin
      for (int e = 0; e < ENGS; e++) begin
        beat_ready[ENGS*c+e] = eng_act[ENGS*c+e] &&
            (eng_col[4*e+:4] == 4'd0 ||
             s_beat_avail[5*(ENGS*c+e)+:5] > {1'b0, eng_beat[4*e+:4]});
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      started     <= 1'b1;
      offered_reg <= 2'b00;
      held_reg    <= '0;
      for (int c = 0; c < 2; c++) wait_count[c] <= 6'd0;
    end else begin
      offered_reg <= s_l_valid & ~l_take;
      held_reg    <= beat_ready & ~eng_issue;
      for (int c = 0; c < 2; c++) begin
        if (s_l_valid[c] && !l_take[c] && wait_count[c] != 6'h3f) wait_count[c] <= wait_count[c] + 6'd1;
        else if (!s_l_valid[c] || l_take[c]) wait_count[c] <= 6'd0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  always @(*) begin
    if (started && rst_n) begin
      for (int c = 0; c < 2; c++) begin
        if (offered_reg[c]) assume (s_l_valid[c]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // An l that is offered issues within L_BOUND cycles, and a ready beat is
  // never held in two cycles running.
  always @(*) begin
    if (started && rst_n) begin
      a_l_bound_0 : assert (wait_count[0] < L_BOUND);
      a_l_bound_1 : assert (wait_count[1] < L_BOUND);
      a_beat_bound_0 : assert (!(held_reg[0] && beat_ready[0] && !eng_issue[0]));
      a_beat_bound_1 : assert (!(held_reg[1] && beat_ready[1] && !eng_issue[1]));
      a_beat_bound_2 : assert (!(held_reg[2] && beat_ready[2] && !eng_issue[2]));
      a_beat_bound_3 : assert (!(held_reg[3] && beat_ready[3] && !eng_issue[3]));
    end
  end

endmodule
