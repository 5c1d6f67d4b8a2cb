// ============================================================================
// thm_pack_chk.sv : bound assertions of the packer
// ============================================================================
module thm_pack_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         s_tok_valid,
    input logic         s_tok_ready,
    input logic         s_llr_valid,
    input logic         s_llr_ready,
    input logic [  5:0] s_llr_cnt,
    input logic         m_wl_valid,
    input logic         m_wl_ready,
    input logic [ 39:0] m_wl_addr,
    input logic [511:0] m_wl_data,
    input logic [ 63:0] m_wl_strb,
    input logic         m_wl_last,
    input logic [  1:0] m_wl_ctx,
    input logic         m_ws_valid,
    input logic         m_ws_ready,
    input logic [ 39:0] m_ws_addr,
    input logic [511:0] m_ws_data,
    input logic [ 63:0] m_ws_strb,
    input logic         m_ret_valid,
    input logic         m_ret_ready,
    input logic [  1:0] m_ret_ctx,
    input logic         m_ret_last,
    input logic [ 15:0] m_ret_tasks,
    input logic [127:0] m_ret_sinr
);

  // --------------------------------------------------------------------------
  // Handshake stability
  // --------------------------------------------------------------------------
  a_wl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wl_valid && !m_wl_ready |=> m_wl_valid)
  else $error("m_wl_valid dropped before the transfer");

  a_wl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_wl_valid && !m_wl_ready |=> $stable({m_wl_addr, m_wl_data, m_wl_strb, m_wl_last, m_wl_ctx}))
  else $error("m_wl payload changed before the transfer");

  a_ws_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ws_valid && !m_ws_ready |=> m_ws_valid)
  else $error("m_ws_valid dropped before the transfer");

  a_ws_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ws_valid && !m_ws_ready |=> $stable({m_ws_addr, m_ws_data, m_ws_strb}))
  else $error("m_ws payload changed before the transfer");

  a_ret_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ret_valid && !m_ret_ready |=> m_ret_valid)
  else $error("m_ret_valid dropped before the transfer");

  a_ret_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ret_valid && !m_ret_ready |=> $stable({m_ret_ctx, m_ret_last, m_ret_tasks, m_ret_sinr}))
  else $error("m_ret payload changed before the transfer");

  // --------------------------------------------------------------------------
  // Beat rules
  // --------------------------------------------------------------------------
  a_wl_strb :
  assert property (@(posedge clk) disable iff (!rst_n) m_wl_valid |-> m_wl_strb != 64'd0)
  else $error("LLR beat without strobes");

  a_wl_align :
  assert property (@(posedge clk) disable iff (!rst_n) m_wl_valid |-> m_wl_addr[5:0] == 6'd0)
  else $error("LLR beat address not aligned");

  a_ws_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ws_valid |-> (m_ws_strb == {{32{1'b1}}, 32'd0}) || (m_ws_strb == {32'd0, {32{1'b1}}}))
  else $error("statistics beat strobes are not one half");

  a_llr_cnt :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_llr_valid && s_llr_ready |-> (s_llr_cnt != 6'd0) && (s_llr_cnt <= 6'd32))
  else $error("LLR beat count outside 1 to 32");

  a_ret_tasks :
  assert property (@(posedge clk) disable iff (!rst_n) m_ret_valid |-> m_ret_tasks != 16'd0)
  else $error("retire report with a task count of zero");

  // token accepted only when ready
  a_tok_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_tok_valid && s_tok_ready |-> !s_llr_ready)
  else $error("LLR beat taken while waiting for a token");

endmodule

bind thm_pack thm_pack_chk u_pack_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_tok_valid(s_tok_valid),
    .s_tok_ready(s_tok_ready),
    .s_llr_valid(s_llr_valid),
    .s_llr_ready(s_llr_ready),
    .s_llr_cnt  (s_llr_cnt),
    .m_wl_valid (m_wl_valid),
    .m_wl_ready (m_wl_ready),
    .m_wl_addr  (m_wl_addr),
    .m_wl_data  (m_wl_data),
    .m_wl_strb  (m_wl_strb),
    .m_wl_last  (m_wl_last),
    .m_wl_ctx   (m_wl_ctx),
    .m_ws_valid (m_ws_valid),
    .m_ws_ready (m_ws_ready),
    .m_ws_addr  (m_ws_addr),
    .m_ws_data  (m_ws_data),
    .m_ws_strb  (m_ws_strb),
    .m_ret_valid(m_ret_valid),
    .m_ret_ready(m_ret_ready),
    .m_ret_ctx  (m_ret_ctx),
    .m_ret_last (m_ret_last),
    .m_ret_tasks(m_ret_tasks),
    .m_ret_sinr (m_ret_sinr)
);
