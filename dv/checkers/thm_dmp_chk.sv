// ============================================================================
// thm_dmp_chk.sv : bound assertions of the demapper
// ============================================================================
`include "thm_defs.vh"

module thm_dmp_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_tok_valid,
    input logic                     s_tok_ready,
    input logic [    `THM_SK_W-1:0] s_tok_data,
    input logic                     s_x_valid,
    input logic                     s_x_ready,
    input logic [     `THM_REW-1:0] s_x_data,
    input logic                     s_pri_valid,
    input logic                     s_pri_ready,
    input logic [      `THM_DW-1:0] s_pri_data,
    input logic                     s_pri_last,
    input logic                     m_tok_valid,
    input logic                     m_tok_ready,
    input logic [    `THM_SK_W-1:0] m_tok_data,
    input logic                     m_llr_valid,
    input logic                     m_llr_ready,
    input logic [   `THM_LLRDW-1:0] m_llr_data,
    input logic [   `THM_LLRCW-1:0] m_llr_cnt,
    input logic                     m_llr_last,
    input logic [    `THM_SATW-1:0] m_llr_sat,
    input logic [`THM_DMP_MULW-1:0] m_perf_mul,
    // internal taps
    input logic                 llr_push,
    input logic                 llr_push_ready,
    input logic [          3:0] llr_count,
    input logic [          3:0] inflight,
    input logic                 tok_push,
    input logic                 tok_push_ready,
    input logic                 pri_take,
    input logic                 pri_end,
    input logic                 pri_win_last,
    input logic                 prep_issue,
    input logic                 run_issue,
    input logic                 prec_issue,
    input logic                 slot_push,
    input logic                 row_push,
    input logic                 tok_wait,
    input logic                 hold_prec
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  localparam int LDEPTH = 12;

  // --------------------------------------------------------------------------
  // Handshake stability
  // --------------------------------------------------------------------------
  a_s_tok_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    s_tok_valid && !s_tok_ready |=> s_tok_valid && $stable(
      s_tok_data
  ));
  a_s_x_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    s_x_valid && !s_x_ready |=> s_x_valid && $stable(
      s_x_data
  ));
  a_s_pri_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    s_pri_valid && !s_pri_ready |=> s_pri_valid && $stable(
      s_pri_data
  ) && $stable(
      s_pri_last
  ));
  a_m_tok_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_tok_valid && !m_tok_ready |=> m_tok_valid && $stable(
      m_tok_data
  ));
  a_m_llr_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_llr_valid && !m_llr_ready |=> m_llr_valid && $stable(
      m_llr_data
  ) && $stable(
      m_llr_cnt
  ) && $stable(
      m_llr_last
  ) && $stable(
      m_llr_sat
  ));

  // --------------------------------------------------------------------------
  // Queues
  // --------------------------------------------------------------------------
  a_llr_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) llr_push |-> llr_push_ready);
  a_llr_credit :
  assert property (@(posedge clk) disable iff (in_reset) (32'(inflight) + 32'(llr_count)) <= LDEPTH);
  a_tok_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) tok_push |-> tok_push_ready);

  // The final take of a task's priors ends on the beat marked last
  a_pri_last :
  assert property (@(posedge clk) disable iff (in_reset) pri_take && pri_end |-> pri_win_last);

  // --------------------------------------------------------------------------
  // Shared multipliers and output FIFO
  // --------------------------------------------------------------------------
  a_mul_one_issuer :
  assert property (@(posedge clk) disable iff (in_reset)
    $onehot0({prep_issue, run_issue, prec_issue}));
  a_fifo_one_source :
  assert property (@(posedge clk) disable iff (in_reset) !(slot_push && row_push));
  a_prec_tok_waits :
  assert property (@(posedge clk) disable iff (in_reset) m_tok_valid && hold_prec |-> !tok_wait);

  // --------------------------------------------------------------------------
  // Output beats
  // --------------------------------------------------------------------------
  a_llr_count :
  assert property (@(posedge clk) disable iff (in_reset)
    m_llr_valid |-> (m_llr_cnt != 6'd0) && (m_llr_cnt <= 6'd32));
  a_llr_sat_only_last :
  assert property (@(posedge clk) disable iff (in_reset)
    m_llr_valid && !m_llr_last |-> (m_llr_sat == 16'd0));
  a_perf_range :
  assert property (@(posedge clk) disable iff (in_reset) m_perf_mul <= 4'd8);

  // A token, then that task's beats
  logic tok_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tok_open <= 1'b0;
    end else if (m_tok_valid && m_tok_ready) begin
      tok_open <= 1'b1;
    end else if (m_llr_valid && m_llr_ready && m_llr_last) begin
      tok_open <= 1'b0;
    end
  end

  a_tok_before_llr :
  assert property (@(posedge clk) disable iff (in_reset) m_llr_valid && m_llr_ready |-> tok_open);
  a_one_tok_per_task :
  assert property (@(posedge clk) disable iff (in_reset) m_tok_valid && m_tok_ready |-> !tok_open);

endmodule

bind thm_dmp thm_dmp_chk u_thm_dmp_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_tok_valid   (s_tok_valid),
    .s_tok_ready   (s_tok_ready),
    .s_tok_data    (s_tok_data),
    .s_x_valid     (s_x_valid),
    .s_x_ready     (s_x_ready),
    .s_x_data      (s_x_data),
    .s_pri_valid   (s_pri_valid),
    .s_pri_ready   (s_pri_ready),
    .s_pri_data    (s_pri_data),
    .s_pri_last    (s_pri_last),
    .m_tok_valid   (m_tok_valid),
    .m_tok_ready   (m_tok_ready),
    .m_tok_data    (m_tok_data),
    .m_llr_valid   (m_llr_valid),
    .m_llr_ready   (m_llr_ready),
    .m_llr_data    (m_llr_data),
    .m_llr_cnt     (m_llr_cnt),
    .m_llr_last    (m_llr_last),
    .m_llr_sat     (m_llr_sat),
    .m_perf_mul    (m_perf_mul),
    .llr_push      (fifo_push),
    .llr_push_ready(lf_ready),
    .llr_count     (lf_count),
    .inflight      (inflight_reg),
    .tok_push      (tok_take),
    .tok_push_ready(!tok_full_reg),
    .pri_take      (run_issue && pass_reg),
    .pri_end       (task_last),
    .pri_win_last  (up_last),
    .prep_issue    (prep_issue),
    .run_issue     (run_issue),
    .prec_issue    (nm_issue),
    .slot_push     (push_v),
    .row_push      (nm_valid),
    .tok_wait      (tok_wait_reg),
    .hold_prec     (hold_prec_reg)
);
