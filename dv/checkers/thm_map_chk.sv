// ============================================================================
// thm_map_chk.sv : bound assertions of the soft-symbol mapper
// ============================================================================
`include "thm_defs.vh"

module thm_map_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_tok_valid,
    input logic                     s_tok_ready,
    input logic [    `THM_TK_W-1:0] s_tok_data,
    input logic                     m_tok_valid,
    input logic                     m_tok_ready,
    input logic [    `THM_TK_W-1:0] m_tok_data,
    input logic                     s_pri1_valid,
    input logic                     s_pri1_ready,
    input logic [      `THM_DW-1:0] s_pri1_data,
    input logic                     s_pri1_err,
    input logic                     s_pri1_last,
    input logic                     m_var_valid,
    input logic                     m_var_ready,
    input logic [   `THM_VARSW-1:0] m_var_data,
    input logic                     s_pri2_valid,
    input logic                     s_pri2_ready,
    input logic [      `THM_DW-1:0] s_pri2_data,
    input logic                     s_pri2_last,
    input logic                     m_mu_valid,
    input logic                     m_mu_ready,
    input logic [     `THM_REW-1:0] m_mu_data,
    input logic [`THM_MAP_MULW-1:0] m_perf_mul,
    // internal taps
    input logic                     queue_push,
    input logic                     queue_push_ready,
    input logic                     queue_pop,
    input logic                     queue_valid,
    input logic                     mu_push,
    input logic                     mu_push_ready,
    input logic [              3:0] mu_count,
    input logic [              4:0] mu_inflight,
    input logic                     pri1_take,
    input logic                     pri1_end,
    input logic                     pri1_win_last,
    input logic                     pri2_take,
    input logic                     pri2_end,
    input logic                     pri2_win_last
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  localparam int MDEPTH = 8;
  localparam int NQ = 16;

  // --------------------------------------------------------------------------
  // Handshake stability
  // --------------------------------------------------------------------------
  a_s_tok_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    s_tok_valid && !s_tok_ready |=> s_tok_valid && $stable(
      s_tok_data
  ));
  a_s_pri1_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    s_pri1_valid && !s_pri1_ready |=> s_pri1_valid && $stable(
      s_pri1_data
  ) && $stable(
      s_pri1_err
  ) && $stable(
      s_pri1_last
  ));
  a_s_pri2_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    s_pri2_valid && !s_pri2_ready |=> s_pri2_valid && $stable(
      s_pri2_data
  ) && $stable(
      s_pri2_last
  ));
  a_m_tok_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_tok_valid && !m_tok_ready |=> m_tok_valid && $stable(
      m_tok_data
  ));
  a_m_var_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_var_valid && !m_var_ready |=> m_var_valid && $stable(
      m_var_data
  ));
  a_m_mu_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_mu_valid && !m_mu_ready |=> m_mu_valid && $stable(
      m_mu_data
  ));

  // --------------------------------------------------------------------------
  // Queues
  // --------------------------------------------------------------------------
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) queue_push |-> queue_push_ready);
  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (in_reset) queue_pop |-> queue_valid);
  a_mu_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) mu_push |-> mu_push_ready);
  a_mu_credit :
  assert property (@(posedge clk) disable iff (in_reset) (32'(mu_inflight) + 32'(mu_count)) <= MDEPTH);
  a_pri1_last :
  assert property (@(posedge clk) disable iff (in_reset) pri1_take && pri1_end |-> pri1_win_last);
  a_pri2_last :
  assert property (@(posedge clk) disable iff (in_reset) pri2_take && pri2_end |-> pri2_win_last);
  a_perf_range :
  assert property (@(posedge clk) disable iff (in_reset) m_perf_mul <= 5'd16);

  // --------------------------------------------------------------------------
  // One variance beat per feedback token, sent ahead of the token
  // --------------------------------------------------------------------------
  wire tok_in_fire = s_tok_valid && s_tok_ready;
  wire tok_out_fire = m_tok_valid && m_tok_ready;
  wire var_fire = m_var_valid && m_var_ready;
  wire mu_fire = m_mu_valid && m_mu_ready;
  logic [1:0] var_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      var_ahead <= 2'd0;
    end else begin
      var_ahead <= var_ahead + {1'b0, var_fire} - {1'b0, tok_out_fire && m_tok_data[`THM_TK_PASS]};
    end
  end

  a_var_before_tok :
  assert property (@(posedge clk) disable iff (in_reset)
    tok_out_fire && m_tok_data[`THM_TK_PASS] |-> (var_ahead == 2'd1));
  a_var_once :
  assert property (@(posedge clk) disable iff (in_reset) var_fire |-> (var_ahead == 2'd0));

  // First-pass tokens leave unchanged
  logic [`THM_TK_W-1:0] s_tok_data_seen;

  always_ff @(posedge clk) begin
    if (tok_in_fire) begin
      s_tok_data_seen <= s_tok_data;
    end
  end

  a_first_pass_unchanged :
  assert property (@(posedge clk) disable iff (in_reset)
    tok_out_fire && !m_tok_data[`THM_TK_PASS] |-> (m_tok_data == s_tok_data_seen));

  // --------------------------------------------------------------------------
  // NRE mu beats per feedback task
  // --------------------------------------------------------------------------
  logic [7:0] nre_q                                  [NQ];
  logic [4:0] q_head;
  logic [4:0] q_tail;
  logic [7:0] mu_seen;
  wire        q_empty = (q_head == q_tail);
  wire        q_full = ((q_tail - q_head) == 5'(NQ));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_head  <= 5'd0;
      q_tail  <= 5'd0;
      mu_seen <= 8'd0;
    end else begin
      if (tok_in_fire && s_tok_data[`THM_TK_PASS]) begin
        nre_q[q_tail[3:0]] <= s_tok_data[`THM_TK_NRE];
        q_tail <= q_tail + 5'd1;
      end
      if (mu_fire && !q_empty) begin
        if (mu_seen + 8'd1 == nre_q[q_head[3:0]]) begin
          mu_seen <= 8'd0;
          q_head  <= q_head + 5'd1;
        end else begin
          mu_seen <= mu_seen + 8'd1;
        end
      end
    end
  end

  a_mu_expected :
  assert property (@(posedge clk) disable iff (in_reset) mu_fire |-> !q_empty);
  a_nre_queue :
  assert property (@(posedge clk) disable iff (in_reset) !q_full);

endmodule

bind thm_map thm_map_chk u_thm_map_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_tok_valid     (s_tok_valid),
    .s_tok_ready     (s_tok_ready),
    .s_tok_data      (s_tok_data),
    .m_tok_valid     (m_tok_valid),
    .m_tok_ready     (m_tok_ready),
    .m_tok_data      (m_tok_data),
    .s_pri1_valid    (s_pri1_valid),
    .s_pri1_ready    (s_pri1_ready),
    .s_pri1_data     (s_pri1_data),
    .s_pri1_err      (s_pri1_err),
    .s_pri1_last     (s_pri1_last),
    .m_var_valid     (m_var_valid),
    .m_var_ready     (m_var_ready),
    .m_var_data      (m_var_data),
    .s_pri2_valid    (s_pri2_valid),
    .s_pri2_ready    (s_pri2_ready),
    .s_pri2_data     (s_pri2_data),
    .s_pri2_last     (s_pri2_last),
    .m_mu_valid      (m_mu_valid),
    .m_mu_ready      (m_mu_ready),
    .m_mu_data       (m_mu_data),
    .m_perf_mul      (m_perf_mul),
    .queue_push      (start_pre),
    .queue_push_ready(q_ready),
    .queue_pop       (sv_done),
    .queue_valid     (q_valid),
    .mu_push         (mu_push),
    .mu_push_ready   (mu_ready),
    .mu_count        (mu_count),
    .mu_inflight     (sv_inflight_reg),
    .pri1_take       (grant_pre),
    .pri1_end        (ps_task_last),
    .pri1_win_last   (up1_last),
    .pri2_take       (grant_solve),
    .pri2_end        (sv_task_last),
    .pri2_win_last   (up2_last)
);
