// ============================================================================
// thm_dma_chk.sv : bound assertions of the DMA
// ============================================================================
`include "thm_defs.vh"

module thm_dma_chk (
    input logic                          clk,
    input logic                          rst_n,
    // read commands and readers
    input logic [          `THM_NRS-1:0] s_rcmd_valid,
    input logic [          `THM_NRS-1:0] s_rcmd_ready,
    input logic [  `THM_NRS*`THM_AW-1:0] s_rcmd_addr,
    input logic [`THM_NRS*`THM_LENW-1:0] s_rcmd_len,
    input logic [`THM_NRS*`THM_CTXW-1:0] s_rcmd_ctx,
    input logic [          `THM_NRD-1:0] m_rdat_valid,
    input logic [          `THM_NRD-1:0] m_rdat_ready,
    input logic [  `THM_NRD*`THM_DW-1:0] m_rdat_data,
    input logic [          `THM_NRD-1:0] m_rdat_err,
    input logic [          `THM_NRD-1:0] m_rdat_last,
    // write sources and bounds
    input logic [          `THM_NWS-1:0] s_wr_valid,
    input logic [          `THM_NWS-1:0] s_wr_ready,
    input logic [  `THM_NWS*`THM_AW-1:0] s_wr_addr,
    input logic [  `THM_NWS*`THM_DW-1:0] s_wr_data,
    input logic [  `THM_NWS*`THM_SW-1:0] s_wr_strb,
    input logic [          `THM_NWS-1:0] s_wr_last,
    input logic [`THM_NWS*`THM_CTXW-1:0] s_wr_ctx,
    input logic                          s_bnd_valid,
    input logic [         `THM_CTXW-1:0] s_bnd_ctx,
    input logic [          `THM_WBW-1:0] s_bnd_buf,
    input logic [           `THM_AW-1:0] s_bnd_lo,
    input logic [           `THM_AW-1:0] s_bnd_hi,
    input logic [           `THM_AW-1:0] s_cbnd_lo,
    input logic [           `THM_AW-1:0] s_cbnd_hi,
    // AXI4
    input logic [       `THM_IDW-1:0] m_axi_awid,
    input logic [        `THM_AW-1:0] m_axi_awaddr,
    input logic [  `THM_AXI_LENW-1:0] m_axi_awlen,
    input logic [ `THM_AXI_SIZEW-1:0] m_axi_awsize,
    input logic [`THM_AXI_BURSTW-1:0] m_axi_awburst,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic [        `THM_DW-1:0] m_axi_wdata,
    input logic [        `THM_SW-1:0] m_axi_wstrb,
    input logic                       m_axi_wlast,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input logic [ `THM_AXI_RESPW-1:0] m_axi_bresp,
    input logic                       m_axi_bvalid,
    input logic                       m_axi_bready,
    input logic [       `THM_IDW-1:0] m_axi_arid,
    input logic [        `THM_AW-1:0] m_axi_araddr,
    input logic [  `THM_AXI_LENW-1:0] m_axi_arlen,
    input logic [ `THM_AXI_SIZEW-1:0] m_axi_arsize,
    input logic [`THM_AXI_BURSTW-1:0] m_axi_arburst,
    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic [       `THM_IDW-1:0] m_axi_rid,
    input logic [        `THM_DW-1:0] m_axi_rdata,
    input logic [ `THM_AXI_RESPW-1:0] m_axi_rresp,
    input logic                       m_axi_rlast,
    input logic                       m_axi_rvalid,
    input logic                       m_axi_rready,
    // internal taps
    input logic                 chk_overrun,
    input logic                 chk_rfifo_ovf,
    input logic                 chk_wflow,
    input logic [ `THM_WSW-1:0] chk_aw_src,
    input logic [`THM_CTXW-1:0] chk_aw_ctx
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  localparam int NID = 32;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;

  // --------------------------------------------------------------------------
  // Handshake stability
  // --------------------------------------------------------------------------
  a_ar_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid &&
      $stable(
      {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}
  ));
  a_b_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(
      m_axi_bresp
  ));

  genvar g;
  generate
    for (g = 0; g < `THM_NRS; g = g + 1) begin : g_cmd
      a_rcmd_stable :
      assert property (@(posedge clk) disable iff (in_reset)
        s_rcmd_valid[g] && !s_rcmd_ready[g] |=> s_rcmd_valid[g] &&
          $stable(
          {s_rcmd_addr[g*`THM_AW+:`THM_AW], s_rcmd_len[g*`THM_LENW+:`THM_LENW], s_rcmd_ctx[g*2+:2]}
      ));
      a_rcmd_len :
      assert property (@(posedge clk) disable iff (in_reset)
        s_rcmd_valid[g] |-> s_rcmd_len[g*`THM_LENW+:`THM_LENW] != 0);
    end
    for (g = 0; g < `THM_NRD; g = g + 1) begin : g_rdat
      a_rdat_stable :
      assert property (@(posedge clk) disable iff (in_reset)
        m_rdat_valid[g] && !m_rdat_ready[g] |=> m_rdat_valid[g] &&
          $stable(
          {m_rdat_data[g*`THM_DW+:`THM_DW], m_rdat_err[g], m_rdat_last[g]}
      ));
    end
    for (g = 0; g < `THM_NWS; g = g + 1) begin : g_wr
      a_wr_stable :
      assert property (@(posedge clk) disable iff (in_reset)
        s_wr_valid[g] && !s_wr_ready[g] |=> s_wr_valid[g] &&
          $stable(
          {s_wr_addr[g*`THM_AW+:`THM_AW], s_wr_data[g*`THM_DW+:`THM_DW],
                   s_wr_strb[g*`THM_SW+:`THM_SW], s_wr_last[g], s_wr_ctx[g*2+:2]}
      ));
      a_wr_aligned :
      assert property (@(posedge clk) disable iff (in_reset)
        s_wr_valid[g] |-> s_wr_addr[g*`THM_AW+:6] == 6'd0);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read errors per reader
  // --------------------------------------------------------------------------
  wire [`THM_NRD-1:0] rdat_err = m_rdat_valid & m_rdat_ready & m_rdat_err;

  c_rdat_err_desc     : cover property (@(posedge clk) disable iff (in_reset) rdat_err[`THM_RD_DESC]);
  c_rdat_err_chan     : cover property (@(posedge clk) disable iff (in_reset) rdat_err[`THM_RD_CHAN]);
  c_rdat_err_y        : cover property (@(posedge clk) disable iff (in_reset) rdat_err[`THM_RD_Y]);
  c_rdat_err_pri1     : cover property (@(posedge clk) disable iff (in_reset) rdat_err[`THM_RD_PRI1]);
  c_rdat_err_pri2_mu  : cover property (@(posedge clk) disable iff (in_reset) rdat_err[`THM_RD_PRI2_MU]);
  c_rdat_err_pri2_dmp : cover property (@(posedge clk) disable iff (in_reset) rdat_err[`THM_RD_PRI2_DMP]);
  c_rdat_err_hhy      : cover property (@(posedge clk) disable iff (in_reset) rdat_err[`THM_RD_HHY]);
  c_rdat_err_cov      : cover property (@(posedge clk) disable iff (in_reset) rdat_err[`THM_RD_COV]);

  // --------------------------------------------------------------------------
  // Burst shape
  // --------------------------------------------------------------------------
  a_ar_shape :
  assert property (@(posedge clk) disable iff (in_reset)
    m_axi_arvalid |-> m_axi_arlen < 8'd16 && m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 &&
      m_axi_araddr[5:0] == 6'd0 && {1'b0, m_axi_araddr[11:6]} + m_axi_arlen[6:0] < 7'd64);
  a_aw_shape :
  assert property (@(posedge clk) disable iff (in_reset)
    m_axi_awvalid |-> m_axi_awlen < 8'd16 && m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01 &&
      m_axi_awaddr[5:0] == 6'd0 && {1'b0, m_axi_awaddr[11:6]} + m_axi_awlen[6:0] < 7'd64 &&
      m_axi_awid == '0);

  // --------------------------------------------------------------------------
  // Read IDs
  // --------------------------------------------------------------------------
  logic [NID-1:0] id_busy;
  logic [    7:0] id_left [NID];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_busy <= '0;
    end else begin
      if (r_fire && m_axi_rlast) begin
        id_busy[m_axi_rid] <= 1'b0;
      end
      if (r_fire) begin
        id_left[m_axi_rid] <= id_left[m_axi_rid] - 1'b1;
      end
      if (ar_fire) begin
        id_busy[m_axi_arid] <= 1'b1;
        id_left[m_axi_arid] <= m_axi_arlen;
      end
    end
  end

  a_arid_free :
  assert property (@(posedge clk) disable iff (in_reset) ar_fire |-> !id_busy[m_axi_arid]);
  a_rid_busy :
  assert property (@(posedge clk) disable iff (in_reset) r_fire |-> id_busy[m_axi_rid]);
  a_rlast :
  assert property (@(posedge clk) disable iff (in_reset)
    r_fire |-> m_axi_rlast == (id_left[m_axi_rid] == 8'd0))
  else $error("RLAST of ID %0d with %0d beats left", m_axi_rid, id_left[m_axi_rid]);

  // --------------------------------------------------------------------------
  // Write order and WLAST
  // --------------------------------------------------------------------------
  logic [7:0] aw_len_q [$];
  logic [7:0] w_beat;
  int         aw_ahead;
  int         b_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_len_q.delete();
      w_beat   <= '0;
      aw_ahead <= 0;
      b_due    <= 0;
    end else begin
      if (aw_fire) begin
        aw_len_q.push_back(m_axi_awlen);
      end
      if (w_fire) begin
        if (m_axi_wlast) begin
          w_beat <= '0;
          void'(aw_len_q.pop_front());
        end else begin
          w_beat <= w_beat + 1'b1;
        end
      end
      aw_ahead <= aw_ahead + (aw_fire ? 1 : 0) - ((w_fire && m_axi_wlast) ? 1 : 0);
      b_due    <= b_due + ((w_fire && m_axi_wlast) ? 1 : 0) - (b_fire ? 1 : 0);
    end
  end

  logic [7:0] w_len;

  always_comb begin
    w_len = (aw_len_q.size() != 0) ? aw_len_q[0] : 8'd0;
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (in_reset) m_axi_wvalid |-> aw_ahead > 0);
  a_wlast :
  assert property (@(posedge clk) disable iff (in_reset) w_fire |-> m_axi_wlast == (w_beat == w_len));
  a_b_due :
  assert property (@(posedge clk) disable iff (in_reset) b_fire |-> b_due > 0);

  // --------------------------------------------------------------------------
  // Write bounds at AW
  // --------------------------------------------------------------------------
  logic [`THM_AW-1:0] lo_q[4][3];
  logic [`THM_AW-1:0] hi_q[4][3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < 4; c++) begin
        for (int b = 0; b < 3; b++) begin
          lo_q[c][b] <= '0;
          hi_q[c][b] <= '0;
        end
      end
    end else if (s_bnd_valid && s_bnd_buf != 2'd3) begin
      lo_q[s_bnd_ctx][s_bnd_buf] <= s_bnd_lo;
      hi_q[s_bnd_ctx][s_bnd_buf] <= s_bnd_hi;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  wire [`THM_AW-1:0] aw_lo = (chk_aw_src == 2'd3) ? s_cbnd_lo : lo_q[chk_aw_ctx][chk_aw_src];
  // verilator lint_on UNUSEDSIGNAL
  wire [`THM_AW-1:0] aw_hi = (chk_aw_src == 2'd3) ? s_cbnd_hi : hi_q[chk_aw_ctx][chk_aw_src];
  wire [`THM_AW-1:0] aw_end = m_axi_awaddr + {26'd0, m_axi_awlen, 6'd0};

  a_aw_bounds :
  assert property (@(posedge clk) disable iff (in_reset)
    aw_fire |-> m_axi_awaddr[`THM_AW-1:6] >= aw_lo[`THM_AW-1:6] && aw_end < aw_hi);

  // --------------------------------------------------------------------------
  // Queues and rings
  // --------------------------------------------------------------------------
  a_ring_overrun :
  assert property (@(posedge clk) disable iff (in_reset) !chk_overrun);
  a_reader_fifo :
  assert property (@(posedge clk) disable iff (in_reset) !chk_rfifo_ovf);
  a_write_queues :
  assert property (@(posedge clk) disable iff (in_reset) !chk_wflow);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready &&
      !m_axi_bready && s_rcmd_ready == '0 && m_rdat_valid == '0 && s_wr_ready == '0);

endmodule

bind thm_dma thm_dma_chk u_thm_dma_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_rcmd_valid (s_rcmd_valid),
    .s_rcmd_ready (s_rcmd_ready),
    .s_rcmd_addr  (s_rcmd_addr),
    .s_rcmd_len   (s_rcmd_len),
    .s_rcmd_ctx   (s_rcmd_ctx),
    .m_rdat_valid (m_rdat_valid),
    .m_rdat_ready (m_rdat_ready),
    .m_rdat_data  (m_rdat_data),
    .m_rdat_err   (m_rdat_err),
    .m_rdat_last  (m_rdat_last),
    .s_wr_valid   (s_wr_valid),
    .s_wr_ready   (s_wr_ready),
    .s_wr_addr    (s_wr_addr),
    .s_wr_data    (s_wr_data),
    .s_wr_strb    (s_wr_strb),
    .s_wr_last    (s_wr_last),
    .s_wr_ctx     (s_wr_ctx),
    .s_bnd_valid  (s_bnd_valid),
    .s_bnd_ctx    (s_bnd_ctx),
    .s_bnd_buf    (s_bnd_buf),
    .s_bnd_lo     (s_bnd_lo),
    .s_bnd_hi     (s_bnd_hi),
    .s_cbnd_lo    (s_cbnd_lo),
    .s_cbnd_hi    (s_cbnd_hi),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .chk_overrun  (chk_overrun),
    .chk_rfifo_ovf(chk_rfifo_ovf),
    .chk_wflow    (chk_wflow),
    .chk_aw_src   (chk_aw_src),
    .chk_aw_ctx   (chk_aw_ctx)
);

// ============================================================================
// Read ID table: one owner per ID, beats back to their stream and position
// ============================================================================
module thm_dma_rd_id_chk #(
    parameter int NID        = 32,
    parameter int NRS        = `THM_NRS,
    parameter int BEATW      = `THM_AW - 6,
    parameter int DESC_DEPTH = 16,
    parameter int CHAN_DEPTH = 40,
    parameter int Y_DEPTH    = 152,
    parameter int PRI1_DEPTH = 196,
    parameter int PRI2_DEPTH = 196,
    parameter int HHY_DEPTH  = 106,
    parameter int COV_DEPTH  = 36
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [       NID-1:0] busy,
    input logic                  issue,
    input logic [  `THM_IDW-1:0] free_id,
    input logic                  release_id,
    input logic [  `THM_IDW-1:0] release_slot,
    input logic [           5:0] ids,
    input logic [       NRS-1:0] grant,
    input logic [     NRS*8-1:0] req_slot,
    input logic [     NRS*4-1:0] req_len,
    input logic [       NRS-1:0] req_final,
    input logic [ NRS*BEATW-1:0] req_beat,
    input logic                  ar_valid,
    input logic [   `THM_AW-1:0] ar_addr,
    input logic [           7:0] ar_len,
    input logic                  r_fire,
    input logic [   `THM_DW-1:0] r_data,
    input logic [           1:0] r_resp,
    input logic                  beat_valid,
    input logic [  `THM_IDW-1:0] beat_id,
    input logic [       NRS-1:0] ring_we,
    input logic [           7:0] ring_slot,
    input logic [   `THM_DW+1:0] ring_word
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  wire ring_last = ring_word[`THM_DW+1];

  a_rd_issue_free :
  assert property (@(posedge clk) disable iff (in_reset) issue |-> !busy[free_id]);
  a_rd_release_busy :
  assert property (@(posedge clk) disable iff (in_reset) release_id |-> busy[release_slot]);
  a_rd_issue_held :
  assert property (@(posedge clk) disable iff (in_reset) issue |=> busy[$past(free_id)]);
  a_rd_ids_count :
  assert property (@(posedge clk) disable iff (in_reset) 32'(ids) == $countones(busy));
  a_rd_ids_limit :
  assert property (@(posedge clk) disable iff (in_reset) ids <= 6'(NID));

  // Stream, position and beats left of every ID, taken at issue
  function automatic logic [7:0] ring_end(input int stream);
    case (stream)
      0:       return 8'(DESC_DEPTH - 1);
      1:       return 8'(CHAN_DEPTH - 1);
      2:       return 8'(Y_DEPTH - 1);
      3:       return 8'(PRI1_DEPTH - 1);
      4:       return 8'(PRI2_DEPTH - 1);
      5:       return 8'(HHY_DEPTH - 1);
      default: return 8'(COV_DEPTH - 1);
    endcase
  endfunction

  int         owner[NID];
  logic [7:0] slot [NID];
  logic [3:0] left [NID];
  logic       final_burst[NID];
  int         granted;

  always_comb begin
    granted = 0;
    for (int s = 0; s < NRS; s++) begin
      if (grant[s]) granted = s;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      slot[beat_id] <= (slot[beat_id] == ring_end(owner[beat_id])) ? 8'd0 : slot[beat_id] + 8'd1;
      left[beat_id] <= left[beat_id] - 4'd1;
    end
    if (issue) begin
      owner[free_id]       <= granted;
      slot[free_id]        <= req_slot[granted*8+:8];
      left[free_id]        <= req_len[granted*4+:4];
      final_burst[free_id] <= req_final[granted];
    end
  end

  a_rd_grant_one :
  assert property (@(posedge clk) disable iff (in_reset) issue |-> $onehot(grant))
  else $error("read ID %0d issued without one granted stream", free_id);

  a_rd_beat_stream :
  assert property (@(posedge clk) disable iff (in_reset) beat_valid |-> ring_we == NRS'(1) << owner[beat_id])
  else $error("beat of read ID %0d written to streams %b, stream %0d issued it", beat_id, ring_we,
              owner[beat_id]);

  a_rd_beat_slot :
  assert property (@(posedge clk) disable iff (in_reset) beat_valid |-> ring_slot == slot[beat_id])
  else $error("beat of read ID %0d written at position %0d, %0d expected", beat_id, ring_slot,
              slot[beat_id]);

  a_rd_ar_request :
  assert property (@(posedge clk) disable iff (in_reset)
      issue |=> ar_valid && ar_len == {4'd0, $past(req_len[granted*4+:4])} &&
      ar_addr == {$past(req_beat[granted*BEATW+:BEATW]), 6'd0})
  else $error("AR does not carry the granted request");

  a_rd_ring_one :
  assert property (@(posedge clk) disable iff (in_reset) $onehot0(ring_we))
  else $error("beat written to streams %b", ring_we);

  a_rd_beat_word :
  assert property (@(posedge clk) disable iff (in_reset)
      r_fire |=> ring_word[`THM_DW] == ($past(r_resp) != 2'b00) &&
      ring_word[`THM_DW-1:0] == (($past(r_resp) != 2'b00) ? '0 : $past(r_data)))
  else $error("beat written with the wrong data or error flag");

  a_rd_beat_last :
  assert property (@(posedge clk) disable iff (in_reset)
      beat_valid |-> ring_last == (final_burst[beat_id] && left[beat_id] == 4'd0))
  else $error("last flag of read ID %0d wrong", beat_id);

endmodule

bind thm_dma_rd thm_dma_rd_id_chk #(
    .DESC_DEPTH(DESC_DEPTH),
    .CHAN_DEPTH(CHAN_DEPTH),
    .Y_DEPTH   (Y_DEPTH),
    .PRI1_DEPTH(PRI1_DEPTH),
    .PRI2_DEPTH(PRI2_DEPTH),
    .HHY_DEPTH (HHY_DEPTH),
    .COV_DEPTH (COV_DEPTH)
) u_rd_id_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .busy        (busy_reg),
    .issue       (issue),
    .free_id     (free_id),
    .release_id  (release_id),
    .release_slot(r1_id_reg),
    .ids         (ids_reg),
    .grant       (grant),
    .req_slot    (req_slot),
    .req_len     (req_len),
    .req_final   (req_final),
    .req_beat    (req_beat),
    .ar_valid    (m_axi_arvalid),
    .ar_addr     (m_axi_araddr),
    .ar_len      (m_axi_arlen),
    .r_fire      (m_axi_rvalid && m_axi_rready),
    .r_data      (m_axi_rdata),
    .r_resp      (m_axi_rresp),
    .beat_valid  (r1_valid_reg),
    .beat_id     (r1_id_reg),
    .ring_we     (ring_we),
    .ring_slot   (ring_slot),
    .ring_word   (ring_word)
);

// ============================================================================
// Write bounds: beats kept only inside their buffer, dropped ones reported
// ============================================================================
module thm_dma_wr_chk (
    input logic                          clk,
    input logic                          rst_n,
    input logic [          `THM_NWS-1:0] s_wr_valid,
    input logic [          `THM_NWS-1:0] s_wr_ready,
    input logic [  `THM_NWS*`THM_AW-1:0] s_wr_addr,
    input logic [  `THM_NWS*`THM_SW-1:0] s_wr_strb,
    input logic [`THM_NWS*`THM_CTXW-1:0] s_wr_ctx,
    input logic                          s_bnd_valid,
    input logic [         `THM_CTXW-1:0] s_bnd_ctx,
    input logic [          `THM_WBW-1:0] s_bnd_buf,
    input logic [           `THM_AW-1:0] s_bnd_lo,
    input logic [           `THM_AW-1:0] s_bnd_hi,
    input logic [           `THM_AW-1:0] s_cbnd_lo,
    input logic [           `THM_AW-1:0] s_cbnd_hi,
    input logic [          `THM_NWS-1:0] keep,
    input logic [          `THM_NWS-1:0] drop,
    input logic [         `THM_NCTX-1:0] m_ctx_wbusy,
    input logic                          m_wev_valid,
    input logic [         `THM_CTXW-1:0] m_wev_ctx,
    input logic                          aw_valid,
    input logic                          aw_ready,
    input logic [          `THM_WSW-1:0] aw_src,
    input logic                          m_cpl_aw
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  // First AW cycle of a completion burst
  logic aw_held;

  always @(posedge clk) aw_held <= rst_n && aw_valid && !aw_ready;

  a_wr_cpl_aw :
  assert property (@(posedge clk) disable iff (in_reset)
      m_cpl_aw == (aw_valid && aw_src == `THM_WS_CPL && !aw_held))
  else $error("m_cpl_aw is %0d against the first AW cycle of a completion burst", $sampled(m_cpl_aw));

  logic [`THM_AW-1:0] lo_q[4][`THM_NWB];
  logic [`THM_AW-1:0] hi_q[4][`THM_NWB];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < 4; c++) begin
        for (int b = 0; b < `THM_NWB; b++) begin
          lo_q[c][b] <= '0;
          hi_q[c][b] <= '0;
        end
      end
    end else if (s_bnd_valid && s_bnd_buf < `THM_NWB) begin
      lo_q[s_bnd_ctx][s_bnd_buf] <= s_bnd_lo;
      hi_q[s_bnd_ctx][s_bnd_buf] <= s_bnd_hi;
    end
  end

  // A beat belongs in its buffer if it starts below hi, its beat is not below
  // lo's, and every strobed byte lies in [lo, hi)
  logic [`THM_NWS-1:0] beat_ok;
  logic [         3:0] dropped_ctx;

  always_comb begin
    dropped_ctx = '0;
    for (int k = 0; k < `THM_NWS; k++) begin
      logic [`THM_AW-1:0] base;
      logic [`THM_AW-1:0] lo;
      logic [`THM_AW-1:0] hi;
      base = s_wr_addr[k*`THM_AW+:`THM_AW];
      lo   = (k == `THM_WS_CPL) ? s_cbnd_lo : lo_q[s_wr_ctx[k*2+:2]][k];
      hi   = (k == `THM_WS_CPL) ? s_cbnd_hi : hi_q[s_wr_ctx[k*2+:2]][k];
      beat_ok[k] = base < hi && base[`THM_AW-1:6] >= lo[`THM_AW-1:6];
      for (int i = 0; i < `THM_SW; i++) begin
        if (s_wr_strb[k*`THM_SW+i] && !(base + `THM_AW'(i) >= lo && base + `THM_AW'(i) < hi)) begin
          beat_ok[k] = 1'b0;
        end
      end
      if (k < `THM_NWB && drop[k]) dropped_ctx[s_wr_ctx[k*2+:2]] = 1'b1;
    end
  end

  logic [3:0] marked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked <= '0;
    end else begin
      for (int c = 0; c < 4; c++) begin
        if (dropped_ctx[c]) begin
          marked[c] <= 1'b1;
        end else if (m_wev_valid && m_wev_ctx == c) begin
          marked[c] <= 1'b0;
        end
      end
    end
  end

  a_wr_keep_inside :
  assert property (@(posedge clk) disable iff (in_reset) (keep & ~beat_ok) == '0)
  else $error("write beat kept outside its buffer, sources %b", keep & ~beat_ok);

  a_wr_drop_outside :
  assert property (@(posedge clk) disable iff (in_reset) drop == (s_wr_valid & s_wr_ready & ~beat_ok))
  else $error("write beats dropped %b, %b expected", drop, s_wr_valid & s_wr_ready & ~beat_ok);

  a_wr_drop_marked :
  assert property (@(posedge clk) disable iff (in_reset) (marked & ~m_ctx_wbusy) == '0)
  else $error("context %b idle before its dropped write was reported", marked & ~m_ctx_wbusy);

endmodule

bind thm_dma_wr thm_dma_wr_chk u_wr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_wr_valid (s_wr_valid),
    .s_wr_ready (s_wr_ready),
    .s_wr_addr  (s_wr_addr),
    .s_wr_strb  (s_wr_strb),
    .s_wr_ctx   (s_wr_ctx),
    .s_bnd_valid(s_bnd_valid),
    .s_bnd_ctx  (s_bnd_ctx),
    .s_bnd_buf  (s_bnd_buf),
    .s_bnd_lo   (s_bnd_lo),
    .s_bnd_hi   (s_bnd_hi),
    .s_cbnd_lo  (s_cbnd_lo),
    .s_cbnd_hi  (s_cbnd_hi),
    .keep       (keep),
    .drop       (drop),
    .m_ctx_wbusy(m_ctx_wbusy),
    .m_wev_valid(m_wev_valid),
    .m_wev_ctx  (m_wev_ctx),
    .aw_valid   (m_axi_awvalid),
    .aw_ready   (m_axi_awready),
    .aw_src     (m_chk_aw_src),
    .m_cpl_aw   (m_cpl_aw)
);
