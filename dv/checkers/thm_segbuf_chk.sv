// ============================================================================
// thm_segbuf_chk.sv : bound assertions of the segment buffer
// ============================================================================
module thm_segbuf_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         s_wr_valid,
    input logic         s_wr_ready,
    input logic [255:0] s_wr_data,
    input logic         m_rd_valid,
    input logic         m_rd_ready,
    input logic [255:0] m_rd_data,
    // internal taps
    input logic [  8:0] chk_count,
    input logic         chk_write,
    input logic         chk_read,
    input logic [  8:0] chk_wptr,
    input logic [  8:0] chk_rptr,
    input logic         chk_rd_pend,
    input logic [  2:0] chk_rq_count
);

  // --------------------------------------------------------------------------
  // Handshake stability
  // --------------------------------------------------------------------------
  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_wr_valid && !s_wr_ready |=> s_wr_valid && $stable(
      s_wr_data
  ));
  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      m_rd_data
  ));

  // --------------------------------------------------------------------------
  // Ring and read FIFO
  // --------------------------------------------------------------------------
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) chk_count <= 9'd288);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) chk_write |-> chk_count < 9'd288);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) chk_read |-> chk_count != 9'd0);
  a_bank_conflict :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_write && chk_read |-> chk_wptr[0] != chk_rptr[0]);
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    chk_wptr < 9'd288 && chk_rptr < 9'd288 &&
      (chk_wptr == (chk_rptr + chk_count) || chk_wptr == (chk_rptr + chk_count - 9'd288)));
  a_rd_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) chk_rd_pend |-> chk_rq_count < 3'd4);

endmodule

bind thm_segbuf thm_segbuf_chk u_segbuf_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_wr_valid  (s_wr_valid),
    .s_wr_ready  (s_wr_ready),
    .s_wr_data   (s_wr_data),
    .m_rd_valid  (m_rd_valid),
    .m_rd_ready  (m_rd_ready),
    .m_rd_data   (m_rd_data),
    .chk_count   (count_reg),
    .chk_write   (do_write),
    .chk_read    (do_read),
    .chk_wptr    (wptr_reg),
    .chk_rptr    (rptr_reg),
    .chk_rd_pend (rd_pend_reg),
    .chk_rq_count(rq_count)
);
