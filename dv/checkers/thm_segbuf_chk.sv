// ============================================================================
// thm_segbuf_chk.sv : bound assertions of the segment buffer
// ============================================================================
`include "thm_defs.vh"

module thm_segbuf_chk (
    input logic                clk,
    input logic                rst_n,
    input logic                s_wr_valid,
    input logic                s_wr_ready,
    input logic [`THM_REW-1:0] s_wr_data,
    input logic                m_rd_valid,
    input logic                m_rd_ready,
    input logic [`THM_REW-1:0] m_rd_data,
    // internal taps
    input logic [         8:0] chk_count,
    input logic                chk_write,
    input logic                chk_read,
    input logic [         8:0] chk_wptr,
    input logic [         8:0] chk_rptr,
    input logic                chk_rd_pend,
    input logic [         2:0] chk_rq_count
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  // --------------------------------------------------------------------------
  // Handshake stability
  // --------------------------------------------------------------------------
  a_wr_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    s_wr_valid && !s_wr_ready |=> s_wr_valid && $stable(
      s_wr_data
  ));
  a_rd_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable(
      m_rd_data
  ));

  // --------------------------------------------------------------------------
  // Ring and read FIFO
  // --------------------------------------------------------------------------
  a_count_range :
  assert property (@(posedge clk) disable iff (in_reset) chk_count <= 9'd288);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) chk_write |-> chk_count < 9'd288);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (in_reset) chk_read |-> chk_count != 9'd0);
  a_bank_conflict :
  assert property (@(posedge clk) disable iff (in_reset)
    chk_write && chk_read |-> chk_wptr[0] != chk_rptr[0]);
  a_pointers :
  assert property (@(posedge clk) disable iff (in_reset)
    chk_wptr < 9'd288 && chk_rptr < 9'd288 &&
      (chk_wptr == (chk_rptr + chk_count) || chk_wptr == (chk_rptr + chk_count - 9'd288)));
  a_rd_fifo_room :
  assert property (@(posedge clk) disable iff (in_reset) chk_rd_pend |-> chk_rq_count < 3'd4);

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

// ============================================================================
// Flop FIFO: count, order and the two ends
// ============================================================================
module thm_fifo_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter int CNTW  = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [ CNTW-1:0] count
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  // Reference copy of the contents
  logic [WIDTH-1:0] expect_q[DEPTH];
  int unsigned      in_count;
  int unsigned      out_count;

  wire              push = s_valid && s_ready;
  wire              pop = m_valid && m_ready;
  wire [      31:0] held = in_count - out_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count  <= 0;
      out_count <= 0;
    end else begin
      if (push) begin
        expect_q[in_count%DEPTH] <= s_data;
        in_count <= in_count + 1;
      end
      if (pop) begin
        out_count <= out_count + 1;
      end
    end
  end

  a_fifo_count :
  assert property (@(posedge clk) disable iff (in_reset) 32'(count) == held && held <= DEPTH);
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) s_ready == (held != DEPTH));
  a_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (in_reset) m_valid == (held != 0));
  // Case equality, because a word may carry unknown bits, such as the bytes
  // of a write beat whose strobes are clear
  a_fifo_order :
  assert property (@(posedge clk) disable iff (in_reset) m_valid |-> m_data === expect_q[out_count%DEPTH]);

endmodule

bind thm_fifo thm_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNTW (CNTW)
) u_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

// ============================================================================
// Segment buffer: end-to-end order
// ============================================================================
// Two write FIFO entries, 288 ring entries, one read in flight and four read
// FIFO entries fit in 512 reference slots.
module thm_segbuf_order_chk (
    input logic                clk,
    input logic                rst_n,
    input logic                s_wr_valid,
    input logic                s_wr_ready,
    input logic [`THM_REW-1:0] s_wr_data,
    input logic                m_rd_valid,
    input logic                m_rd_ready,
    input logic [`THM_REW-1:0] m_rd_data
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  logic [255:0] expect_q[512];
  logic [  8:0] in_count;
  logic [  8:0] out_count;
  logic [  2:0] starve;

  wire  [  8:0] held = in_count - out_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count  <= '0;
      out_count <= '0;
      starve    <= '0;
    end else begin
      if (s_wr_valid && s_wr_ready) begin
        expect_q[in_count] <= s_wr_data;
        in_count <= in_count + 9'd1;
      end
      if (m_rd_valid && m_rd_ready) begin
        out_count <= out_count + 9'd1;
      end
      starve <= (held != 0 && !m_rd_valid) ? starve + 3'd1 : 3'd0;
    end
  end

  a_segbuf_no_creation :
  assert property (@(posedge clk) disable iff (in_reset) m_rd_valid |-> held != 9'd0);
  a_segbuf_order :
  assert property (@(posedge clk) disable iff (in_reset) m_rd_valid |-> m_rd_data == expect_q[out_count]);
  a_segbuf_progress :
  assert property (@(posedge clk) disable iff (in_reset) starve < 3'd4);

endmodule

bind thm_segbuf thm_segbuf_order_chk u_segbuf_order_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_wr_valid(s_wr_valid),
    .s_wr_ready(s_wr_ready),
    .s_wr_data (s_wr_data),
    .m_rd_valid(m_rd_valid),
    .m_rd_ready(m_rd_ready),
    .m_rd_data (m_rd_data)
);
