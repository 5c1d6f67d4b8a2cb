// ============================================================================
// thm_pack_chk.sv : bound assertions of the packer
// ============================================================================
`include "thm_defs.vh"

module thm_pack_chk (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        s_tok_valid,
    input logic                        s_tok_ready,
    input logic                        s_tok_flag,
    input logic                        s_tok_cflag,
    input logic                        s_tok_err,
    input logic                        s_tok_pass,
    input logic                        s_tok_prec,
    input logic                        s_tok_znorm,
    input logic [                 3:0] s_tok_nl,
    input logic [                 7:0] s_tok_nre,
    input logic [                 5:0] s_tok_llra_ofs,
    input logic [       `THM_SATW-1:0] s_tok_wsat,
    input logic [`THM_NL*`THM_DBW-1:0] s_tok_db,
    input logic                        s_llr_valid,
    input logic                        s_llr_ready,
    input logic [      `THM_LLRCW-1:0] s_llr_cnt,
    input logic                        s_llr_last,
    input logic [       `THM_SATW-1:0] s_llr_sat,
    input logic                        fsat_take,
    input logic [       `THM_SATW-1:0] fsat_data,
    input logic                        m_wl_valid,
    input logic                        m_wl_ready,
    input logic [         `THM_AW-1:0] m_wl_addr,
    input logic [         `THM_DW-1:0] m_wl_data,
    input logic [         `THM_SW-1:0] m_wl_strb,
    input logic                        m_wl_last,
    input logic [       `THM_CTXW-1:0] m_wl_ctx,
    input logic                        m_ws_valid,
    input logic                        m_ws_ready,
    input logic [         `THM_AW-1:0] m_ws_addr,
    input logic [         `THM_DW-1:0] m_ws_data,
    input logic [         `THM_SW-1:0] m_ws_strb,
    input logic                        m_ret_valid,
    input logic                        m_ret_ready,
    input logic [       `THM_CTXW-1:0] m_ret_ctx,
    input logic                        m_ret_last,
    input logic [     `THM_TASKSW-1:0] m_ret_tasks,
    input logic [`THM_NL*`THM_DBW-1:0] m_ret_sinr
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  // --------------------------------------------------------------------------
  // Handshake stability
  // --------------------------------------------------------------------------
  a_wl_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      m_wl_valid && !m_wl_ready |=> m_wl_valid)
  else $error("m_wl_valid dropped before the transfer");

  a_wl_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      m_wl_valid && !m_wl_ready |=> $stable({m_wl_addr, m_wl_data, m_wl_strb, m_wl_last, m_wl_ctx}))
  else $error("m_wl payload changed before the transfer");

  a_ws_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      m_ws_valid && !m_ws_ready |=> m_ws_valid)
  else $error("m_ws_valid dropped before the transfer");

  a_ws_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      m_ws_valid && !m_ws_ready |=> $stable({m_ws_addr, m_ws_data, m_ws_strb}))
  else $error("m_ws payload changed before the transfer");

  a_ret_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      m_ret_valid && !m_ret_ready |=> m_ret_valid)
  else $error("m_ret_valid dropped before the transfer");

  a_ret_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      m_ret_valid && !m_ret_ready |=> $stable({m_ret_ctx, m_ret_last, m_ret_tasks, m_ret_sinr}))
  else $error("m_ret payload changed before the transfer");

  // --------------------------------------------------------------------------
  // Beat rules
  // --------------------------------------------------------------------------
  a_wl_strb :
  assert property (@(posedge clk) disable iff (in_reset) m_wl_valid |-> m_wl_strb != 64'd0)
  else $error("LLR beat without strobes");

  a_wl_align :
  assert property (@(posedge clk) disable iff (in_reset) m_wl_valid |-> m_wl_addr[5:0] == 6'd0)
  else $error("LLR beat address not aligned");

  a_ws_half :
  assert property (@(posedge clk) disable iff (in_reset)
      m_ws_valid |-> (m_ws_strb == {{32{1'b1}}, 32'd0}) || (m_ws_strb == {32'd0, {32{1'b1}}}))
  else $error("statistics beat strobes are not one half");

  a_llr_cnt :
  assert property (@(posedge clk) disable iff (in_reset)
      s_llr_valid && s_llr_ready |-> (s_llr_cnt != 6'd0) && (s_llr_cnt <= 6'd32))
  else $error("LLR beat count outside 1 to 32");

  a_ret_tasks :
  assert property (@(posedge clk) disable iff (in_reset) m_ret_valid |-> m_ret_tasks != 16'd0)
  else $error("retire report with a task count of zero");

  // token accepted only when ready
  a_tok_ready :
  assert property (@(posedge clk) disable iff (in_reset)
      s_tok_valid && s_tok_ready |-> !s_llr_ready)
  else $error("LLR beat taken while waiting for a token");

  a_tok_cflag :
  assert property (@(posedge clk) disable iff (in_reset) s_tok_valid && s_tok_cflag |-> s_tok_flag)
  else $error("covariance flag without FLAG on a Solve token");

  // --------------------------------------------------------------------------
  // Precoder tasks
  // --------------------------------------------------------------------------
  logic              task_prec;
  logic              task_pass;
  logic [       3:0] task_nl;
  logic [      15:0] task_wsat;
  logic [       4:0] task_beats;

  wire               tok_take = s_tok_valid && s_tok_ready;
  wire               llr_take = s_llr_valid && s_llr_ready;

  always_ff @(posedge clk) begin
    if (tok_take) begin
      task_prec  <= s_tok_prec;
      task_pass  <= s_tok_pass;
      task_nl    <= s_tok_nl;
      task_wsat  <= s_tok_wsat;
      task_beats <= 5'd0;
    end else if (llr_take) begin
      task_beats <= task_beats + 5'd1;
    end
  end

  a_tok_znorm :
  assert property (@(posedge clk) disable iff (in_reset)
      s_tok_valid && s_tok_znorm |-> s_tok_prec && s_tok_flag)
  else $error("ZNORM on a detector token or without FLAG");

  a_tok_prec_err :
  assert property (@(posedge clk) disable iff (in_reset)
      s_tok_valid && s_tok_prec && s_tok_err |-> s_tok_flag)
  else $error("precoder token with ERR but without FLAG");

  a_tok_prec_flagged :
  assert property (@(posedge clk) disable iff (in_reset)
      s_tok_valid && s_tok_prec && s_tok_flag |-> s_tok_wsat == 16'd0 && s_tok_db == '0)
  else $error("flagged precoder token with weight saturations or column powers");

  a_tok_prec_shape :
  assert property (@(posedge clk) disable iff (in_reset)
      s_tok_valid && s_tok_prec |-> s_tok_nre == 8'd16 && s_tok_llra_ofs == 6'd0 && !s_tok_pass)
  else $error("precoder token with %0d REs at byte %0d of a beat", s_tok_nre, s_tok_llra_ofs);

  a_llr_prec_row :
  assert property (@(posedge clk) disable iff (in_reset)
      llr_take && task_prec |-> s_llr_cnt == {task_nl, 2'b00} && s_llr_last == (task_beats == 5'd15))
  else $error("weight beat %0d of %0d bytes, last %b", task_beats, s_llr_cnt, s_llr_last);

  a_llr_prec_wsat :
  assert property (@(posedge clk) disable iff (in_reset)
      llr_take && task_prec && s_llr_last |-> s_llr_sat == task_wsat)
  else $error("last weight beat with %0d saturations, token WSAT %0d", s_llr_sat, task_wsat);

  a_fsat_zero :
  assert property (@(posedge clk) disable iff (in_reset)
      fsat_take && (task_prec || task_pass) |-> fsat_data == 16'd0)
  else $error("H^H y saturation count %0d on a feedback or precoder task", fsat_data);

endmodule

bind thm_pack thm_pack_chk u_pack_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_tok_valid   (s_tok_valid),
    .s_tok_ready   (s_tok_ready),
    .s_tok_flag    (s_tok_data[`THM_SK_FLAG]),
    .s_tok_cflag   (s_tok_data[`THM_SK_CFLAG]),
    .s_tok_err     (s_tok_data[`THM_TK_ERR]),
    .s_tok_pass    (s_tok_data[`THM_TK_PASS]),
    .s_tok_prec    (s_tok_data[`THM_TK_PREC]),
    .s_tok_znorm   (s_tok_data[`THM_SK_ZNORM]),
    .s_tok_nl      (s_tok_data[`THM_TK_NL]),
    .s_tok_nre     (s_tok_data[`THM_TK_NRE]),
    .s_tok_llra_ofs(s_tok_data[`THM_TK_LLRA_OFS]),
    .s_tok_wsat    (s_tok_data[`THM_SK_WSAT]),
    .s_tok_db      (s_tok_data[`THM_SK_DB]),
    .s_llr_valid   (s_llr_valid),
    .s_llr_ready   (s_llr_ready),
    .s_llr_cnt     (s_llr_cnt),
    .s_llr_last    (s_llr_last),
    .s_llr_sat     (s_llr_sat),
    .fsat_take     (fsat_take),
    .fsat_data     (fsat_q_data),
    .m_wl_valid    (m_wl_valid),
    .m_wl_ready    (m_wl_ready),
    .m_wl_addr     (m_wl_addr),
    .m_wl_data     (m_wl_data),
    .m_wl_strb     (m_wl_strb),
    .m_wl_last     (m_wl_last),
    .m_wl_ctx      (m_wl_ctx),
    .m_ws_valid    (m_ws_valid),
    .m_ws_ready    (m_ws_ready),
    .m_ws_addr     (m_ws_addr),
    .m_ws_data     (m_ws_data),
    .m_ws_strb     (m_ws_strb),
    .m_ret_valid   (m_ret_valid),
    .m_ret_ready   (m_ret_ready),
    .m_ret_ctx     (m_ret_ctx),
    .m_ret_last    (m_ret_last),
    .m_ret_tasks   (m_ret_tasks),
    .m_ret_sinr    (m_ret_sinr)
);

// ============================================================================
// Retire reports: one per task, with the job's sums
// ============================================================================
module thm_pack_ret_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic [  `THM_CTXW-1:0] s_ctx,
    input logic                   s_first,
    input logic                   s_last,
    input logic                   s_err,
    input logic                   s_flag,
    input logic [  `THM_SATW-1:0] s_llr_sat,
    input logic                   m_ret_valid,
    input logic                   m_ret_ready,
    input logic [  `THM_CTXW-1:0] m_ret_ctx,
    input logic                   m_ret_last,
    input logic                   m_ret_err,
    input logic [`THM_TASKSW-1:0] m_ret_tasks,
    input logic [`THM_TASKSW-1:0] m_ret_flagged,
    input logic [ `THM_JSATW-1:0] m_ret_llr_sat
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  // Sums are not reset, so a context's sums are checked from its first task on
  logic        pending;
  logic [ 1:0] ctx;
  logic        first;
  logic        last;
  logic        err;
  logic        flag;
  logic [15:0] llr_sat;
  logic [ 3:0] known;
  logic [15:0] tasks_sum  [4];
  logic [15:0] flagged_sum[4];
  logic [31:0] llr_sum    [4];

  wire take = s_valid && s_ready;
  wire report = m_ret_valid && m_ret_ready;
  wire sums_known = first || known[ctx];
  wire [15:0] tasks_exp = (first ? 16'd0 : tasks_sum[ctx]) + 16'd1;
  wire [15:0] flagged_exp = (first ? 16'd0 : flagged_sum[ctx]) + {15'd0, flag};
  wire [31:0] llr_exp = (first ? 32'd0 : llr_sum[ctx]) + {16'd0, llr_sat};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      known   <= 4'd0;
    end else begin
      if (take) begin
        pending <= 1'b1;
      end else if (report) begin
        pending <= 1'b0;
      end
      if (report && first) begin
        known[ctx] <= 1'b1;
      end
    end
    if (take) begin
      ctx     <= s_ctx;
      first   <= s_first;
      last    <= s_last;
      err     <= s_err;
      flag    <= s_flag;
      llr_sat <= s_llr_sat;
    end
    if (report) begin
      tasks_sum[ctx]   <= tasks_exp;
      flagged_sum[ctx] <= flagged_exp;
      llr_sum[ctx]     <= llr_exp;
    end
  end

  a_ret_once :
  assert property (@(posedge clk) disable iff (in_reset) m_ret_valid |-> pending)
  else $error("retire report without a task");

  a_ret_one_task :
  assert property (@(posedge clk) disable iff (in_reset) s_ready |-> !pending)
  else $error("task taken before the last one was reported");

  a_ret_fields :
  assert property (@(posedge clk) disable iff (in_reset)
      m_ret_valid |-> m_ret_ctx == ctx && m_ret_last == last && m_ret_err == err)
  else $error("retire report of context %0d for a task of context %0d", m_ret_ctx, ctx);

  a_ret_sums :
  assert property (@(posedge clk) disable iff (in_reset)
      m_ret_valid && sums_known |-> m_ret_tasks == tasks_exp && m_ret_flagged == flagged_exp &&
      m_ret_llr_sat == llr_exp)
  else $error("retire report of context %0d with %0d tasks, %0d expected", ctx, m_ret_tasks, tasks_exp);

endmodule

bind thm_pack_ret thm_pack_ret_chk u_pack_ret_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_valid      (s_valid),
    .s_ready      (s_ready),
    .s_ctx        (s_ctx),
    .s_first      (s_first),
    .s_last       (s_last),
    .s_err        (s_err),
    .s_flag       (s_flag),
    .s_llr_sat    (s_llr_sat),
    .m_ret_valid  (m_ret_valid),
    .m_ret_ready  (m_ret_ready),
    .m_ret_ctx    (m_ret_ctx),
    .m_ret_last   (m_ret_last),
    .m_ret_err    (m_ret_err),
    .m_ret_tasks  (m_ret_tasks),
    .m_ret_flagged(m_ret_flagged),
    .m_ret_llr_sat(m_ret_llr_sat)
);
