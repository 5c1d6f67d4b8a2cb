// ============================================================================
// thm_seq_chk.sv : bound assertions of the task sequencer
// ============================================================================
`include "thm_defs.vh"

module thm_seq_chk (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          m_tok_valid,
    input logic                          m_tok_ready,
    input logic [         `THM_TK_W-1:0] m_tok_data,
    input logic [          `THM_NRS-1:0] m_rcmd_valid,
    input logic [          `THM_NRS-1:0] m_rcmd_ready,
    input logic [  `THM_NRS*`THM_AW-1:0] m_rcmd_addr,
    input logic [`THM_NRS*`THM_LENW-1:0] m_rcmd_len,
    input logic [`THM_NRS*`THM_CTXW-1:0] m_rcmd_ctx,
    input logic                          m_cw_valid,
    input logic                          m_cw_ready,
    input logic [           `THM_AW-1:0] m_cw_addr,
    input logic [           `THM_DW-1:0] m_cw_data,
    input logic                          s_ret_valid,
    input logic                          s_ret_ready,
    input logic [         `THM_CTXW-1:0] s_ret_ctx,
    input logic                          s_ret_last,
    input logic                          s_desc_valid,
    input logic                          s_desc_ready,
    input logic [        `THM_RINGW-1:0] cfg_csize,
    input logic [        `THM_RINGW-1:0] cfg_chead,
    input logic [        `THM_RINGW-1:0] st_ctail,
    input logic                          cfg_creset
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  // --------------------------------------------------------------------------
  // Handshake stability
  // --------------------------------------------------------------------------
  a_tok_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      m_tok_valid && !m_tok_ready |=> m_tok_valid && $stable(m_tok_data))
  else $error("task token dropped or changed before the transfer");

  a_cw_hold :
  assert property (@(posedge clk) disable iff (in_reset)
      m_cw_valid && !m_cw_ready |=> m_cw_valid && $stable({m_cw_addr, m_cw_data}))
  else $error("completion entry dropped or changed before the transfer");

  genvar stream;
  generate
    for (stream = 0; stream < 6; stream = stream + 1) begin : g_cmd
      a_cmd_hold :
      assert property (@(posedge clk) disable iff (in_reset)
          m_rcmd_valid[stream] && !m_rcmd_ready[stream] |=> m_rcmd_valid[stream] &&
          $stable({m_rcmd_addr[40*stream+:40], m_rcmd_len[16*stream+:16], m_rcmd_ctx[2*stream+:2]}))
      else $error("read command of stream %0d dropped or changed", stream);

      a_cmd_len :
      assert property (@(posedge clk) disable iff (in_reset)
          m_rcmd_valid[stream] |-> m_rcmd_len[16*stream+:16] != 16'd0)
      else $error("read command of stream %0d with zero length", stream);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Retire order
  // --------------------------------------------------------------------------
  // Every issued task is queued with its context and last flag. A retire
  // report must match the oldest queued task, so tasks retire once and in
  // issue order. Per context, SEQ counts from 0 at FIRST.
  localparam int DEPTH = 1024;

  logic [2:0] issue_queue[DEPTH];
  int         wr_index;
  int         rd_index;
  int         in_flight;
  logic [15:0] next_seq[4];
  logic        seq_ok;
  logic        ret_ok;
  logic        ret_known;

  wire tok_take = m_tok_valid && m_tok_ready;
  wire ret_take = s_ret_valid && s_ret_ready;
  wire [1:0] tok_ctx = m_tok_data[`THM_TK_CTX];

  always_comb begin
    seq_ok    = m_tok_data[`THM_TK_FIRST] ? (m_tok_data[`THM_TK_SEQ] == 16'd0) :
                (m_tok_data[`THM_TK_SEQ] == next_seq[tok_ctx]);
    ret_known = (in_flight != 0);
    ret_ok    = ret_known && (issue_queue[rd_index] == {s_ret_last, s_ret_ctx});
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_index  <= 0;
      rd_index  <= 0;
      in_flight <= 0;
      for (int c = 0; c < 4; c++) next_seq[c] <= 16'd0;
    end else begin
      if (tok_take) begin
        issue_queue[wr_index] <= {m_tok_data[`THM_TK_LAST], tok_ctx};
        wr_index              <= (wr_index + 1) % DEPTH;
        next_seq[tok_ctx]     <= m_tok_data[`THM_TK_SEQ] + 16'd1;
      end
      if (ret_take) begin
        rd_index <= (rd_index + 1) % DEPTH;
      end
      in_flight <= in_flight + int'(tok_take) - int'(ret_take);
    end
  end

  a_seq :
  assert property (@(posedge clk) disable iff (in_reset) tok_take |-> seq_ok)
  else $error("task token SEQ out of order in its context");

  // --------------------------------------------------------------------------
  // Precoder tokens
  // --------------------------------------------------------------------------
  wire tok_prec = m_tok_data[`THM_TK_PREC];
  wire prec_fields_ok = !m_tok_data[`THM_TK_PASS] && !m_tok_data[`THM_TK_IRC] &&
                        m_tok_data[`THM_TK_OCC] == 2'd0 && m_tok_data[`THM_TK_NSYM] == 4'd0 &&
                        m_tok_data[`THM_TK_NRE] == `THM_PREC_NRE && m_tok_data[`THM_TK_QM] == 16'd0 &&
                        m_tok_data[`THM_TK_BPR] == 6'd0 && m_tok_data[`THM_TK_MFA] == 40'd0 &&
                        m_tok_data[`THM_TK_RANK] == 4'd0 && m_tok_data[`THM_TK_LLRA_OFS] == 6'd0;

  a_prec_token :
  assert property (@(posedge clk) disable iff (in_reset) m_tok_valid && tok_prec |-> prec_fields_ok)
  else $error("precoder token with a detector field set");

  a_norm_prec :
  assert property (@(posedge clk) disable iff (in_reset)
      m_tok_valid && m_tok_data[`THM_TK_NORM] |-> tok_prec)
  else $error("NORM set on a detector token");

  a_ret_issued :
  assert property (@(posedge clk) disable iff (in_reset) ret_take |-> ret_known)
  else $error("retire report without an issued task");

  a_ret_order :
  assert property (@(posedge clk) disable iff (in_reset) ret_take |-> ret_ok)
  else $error("retire report out of issue order");

  a_queue :
  assert property (@(posedge clk) disable iff (in_reset) in_flight < DEPTH)
  else $error("checker queue overflow");

  // --------------------------------------------------------------------------
  // Completion ring
  // --------------------------------------------------------------------------
  wire [15:0] ctail_inc = st_ctail + 16'd1;
  wire [15:0] ctail_next = (ctail_inc == cfg_csize) ? 16'd0 : ctail_inc;

  a_cpl_room :
  assert property (@(posedge clk) disable iff (in_reset || cfg_creset)
      m_cw_valid && m_cw_ready |-> (cfg_csize != 16'd0) && (ctail_next != cfg_chead))
  else $error("completion entry written into a full ring");

  a_cpl_addr :
  assert property (@(posedge clk) disable iff (in_reset) m_cw_valid |-> m_cw_addr[5:0] == 6'd0)
  else $error("completion entry address not aligned");

  a_desc_expected :
  assert property (@(posedge clk) disable iff (in_reset) s_desc_valid |-> s_desc_ready)
  else $error("descriptor beat while no fetch waits");

endmodule

bind thm_seq thm_seq_chk u_seq_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .m_tok_valid (m_tok_valid),
    .m_tok_ready (m_tok_ready),
    .m_tok_data  (m_tok_data),
    .m_rcmd_valid(m_rcmd_valid),
    .m_rcmd_ready(m_rcmd_ready),
    .m_rcmd_addr (m_rcmd_addr),
    .m_rcmd_len  (m_rcmd_len),
    .m_rcmd_ctx  (m_rcmd_ctx),
    .m_cw_valid  (m_cw_valid),
    .m_cw_ready  (m_cw_ready),
    .m_cw_addr   (m_cw_addr),
    .m_cw_data   (m_cw_data),
    .s_ret_valid (s_ret_valid),
    .s_ret_ready (s_ret_ready),
    .s_ret_ctx   (s_ret_ctx),
    .s_ret_last  (s_ret_last),
    .s_desc_valid(s_desc_valid),
    .s_desc_ready(s_desc_ready),
    .cfg_csize   (cfg_csize),
    .cfg_chead   (cfg_chead),
    .st_ctail    (st_ctail),
    .cfg_creset  (cfg_creset)
);

// ============================================================================
// Completion writer: one write at a time, tail on OKAY only
// ============================================================================
module thm_seq_cpl_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  m_cw_valid,
    input logic                  m_cw_ready,
    input logic [   `THM_AW-1:0] m_cw_addr,
    input logic [   `THM_DW-1:0] m_cw_data,
    input logic                  s_cpl_done,
    input logic                  s_cpl_fail,
    input logic                  ev_cpl_ok,
    input logic                  ev_cpl_fail,
    input logic                  cfg_creset,
    input logic [`THM_RINGW-1:0] st_ctail,
    input logic                  s_cpl_aw,
    input logic                  ctx_abort,
    input logic                  m_cw_abort
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  logic        outstanding;
  logic        retry;
  logic [39:0] retry_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      retry       <= 1'b0;
    end else begin
      if (m_cw_valid && m_cw_ready) begin
        outstanding <= 1'b1;
        retry       <= 1'b0;
      end else if (ev_cpl_ok || ev_cpl_fail) begin
        outstanding <= 1'b0;
      end
      if (ev_cpl_fail) begin
        retry      <= 1'b1;
        retry_addr <= m_cw_addr;
      end
    end
  end

  // Abort mark at the entry's first AW, counted over its resends
  logic begun;
  logic aborted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      begun   <= 1'b0;
      aborted <= 1'b0;
    end else if (m_cw_valid && m_cw_ready && !retry) begin
      begun   <= 1'b0;
      aborted <= 1'b0;
    end else if (s_cpl_aw && !begun) begin
      begun   <= 1'b1;
      aborted <= ctx_abort;
    end
  end

  a_cpl_one_outstanding :
  assert property (@(posedge clk) disable iff (in_reset) m_cw_valid |-> !outstanding);
  a_cpl_event_matched :
  assert property (@(posedge clk) disable iff (in_reset) ev_cpl_ok || ev_cpl_fail |-> outstanding);
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      m_cw_valid && !m_cw_ready |=> m_cw_valid && $stable(m_cw_addr) && $stable(m_cw_data));
  a_cpl_tail_on_okay :
  assert property (@(posedge clk) disable iff (in_reset) !ev_cpl_ok && !cfg_creset |=> $stable(st_ctail));
  a_cpl_retry_same :
  assert property (@(posedge clk) disable iff (in_reset) retry && m_cw_valid |-> m_cw_addr == retry_addr);
  a_cpl_aw_outstanding :
  assert property (@(posedge clk) disable iff (in_reset) s_cpl_aw |-> outstanding);
  a_cpl_abort_first_aw :
  assert property (@(posedge clk) disable iff (in_reset) outstanding || retry |-> m_cw_abort == aborted);

endmodule

bind thm_seq_cpl thm_seq_cpl_chk u_seq_cpl_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .m_cw_valid (m_cw_valid),
    .m_cw_ready (m_cw_ready),
    .m_cw_addr  (m_cw_addr),
    .m_cw_data  (m_cw_data),
    .s_cpl_done (s_cpl_done),
    .s_cpl_fail (s_cpl_fail),
    .ev_cpl_ok  (ev_cpl_ok),
    .ev_cpl_fail(ev_cpl_fail),
    .cfg_creset (cfg_creset),
    .st_ctail   (st_ctail),
    .s_cpl_aw   (s_cpl_aw),
    .ctx_abort  (ctx_abort),
    .m_cw_abort (m_cw_abort)
);

// ============================================================================
// Ring order: entries by ring position, jobs by fetch, tasks all retired
// ============================================================================
module thm_seq_ring_chk (
    input logic                             clk,
    input logic                             rst_n,
    input logic [`THM_RINGS*`THM_RINGW-1:0] cfg_rsize,
    input logic [           `THM_RINGS-1:0] cfg_rreset,
    input logic                             fetch,
    input logic [            `THM_CTXW-1:0] fetch_ctx,
    input logic                             issued,
    input logic [            `THM_CTXW-1:0] issued_ctx,
    input logic                             s_ret_valid,
    input logic [            `THM_CTXW-1:0] s_ret_ctx,
    input logic                             m_cw_valid,
    input logic [              `THM_DW-1:0] m_cw_data,
    input logic [            `THM_CTXW-1:0] m_cw_ctx,
    input logic                             m_cw_abort,
    input logic [            `THM_NCTX-1:0] abort_mark,
    input logic                             ev_cpl_ok
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  logic [15:0] next_index[2];
  logic [ 1:0] jobs      [2];
  logic [ 1:0] slots     [2];
  logic        entry_ring;
  logic [15:0] issued_count [4];
  logic [15:0] retired_count[4];

  wire        ring = m_cw_data[48];
  wire [15:0] index = m_cw_data[47:32];
  wire [ 2:0] status = m_cw_data[58:56];
  wire [15:0] tasks = m_cw_data[79:64];
  wire [ 1:0] oldest = {ring, slots[ring][0]};
  wire        skipped = (jobs[ring] == 2'd0);

  // Fetched slots of a ring, oldest in bit 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < 2; r++) begin
        next_index[r] <= 16'd0;
        jobs[r]       <= 2'd0;
      end
    end else begin
      for (int r = 0; r < 2; r++) begin
        logic       done;
        logic [1:0] count;
        logic [1:0] order;
        done  = ev_cpl_ok && entry_ring == r && jobs[r] != 2'd0;
        count = jobs[r];
        order = slots[r];
        if (done) begin
          count = count - 2'd1;
          order = {1'b0, order[1]};
        end
        if (fetch && fetch_ctx[1] == r) begin
          order[count[0]] = fetch_ctx[0];
          count           = count + 2'd1;
        end
        jobs[r]  <= count;
        slots[r] <= order;
        if (cfg_rreset[r]) begin
          next_index[r] <= 16'd0;
        end else if (ev_cpl_ok && entry_ring == r) begin
          next_index[r] <= (next_index[r] + 16'd1 == cfg_rsize[16*r+:16]) ? 16'd0 : next_index[r] + 16'd1;
        end
      end
    end
    if (m_cw_valid) begin
      entry_ring <= ring;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 4; c++) begin
      if (fetch && fetch_ctx == c) begin
        issued_count[c]  <= 16'd0;
        retired_count[c] <= 16'd0;
      end else begin
        if (issued && issued_ctx == c) issued_count[c] <= issued_count[c] + 16'd1;
        if (s_ret_valid && s_ret_ctx == c) retired_count[c] <= retired_count[c] + 16'd1;
      end
    end
  end

  a_ring_order :
  assert property (@(posedge clk) disable iff (in_reset) m_cw_valid |-> index == next_index[ring])
  else $error("completion entry of ring %0d at position %0d, %0d expected", ring, index, next_index[ring]);

  a_job_order :
  assert property (@(posedge clk) disable iff (in_reset) m_cw_valid && !skipped |-> m_cw_ctx == oldest)
  else $error("completion entry of context %0d ahead of context %0d", m_cw_ctx, oldest);

  a_all_retired :
  assert property (@(posedge clk) disable iff (in_reset)
      m_cw_valid && !skipped |-> issued_count[oldest] == retired_count[oldest] &&
      tasks == retired_count[oldest])
  else $error("completion entry of context %0d with %0d of %0d tasks retired", oldest,
              retired_count[oldest], issued_count[oldest]);

  a_skip :
  assert property (@(posedge clk) disable iff (in_reset)
      m_cw_valid && skipped |-> status == `THM_ST_ABORTED && tasks == 16'd0)
  else $error("completion entry of ring %0d with no fetched job", ring);

  a_abort_marked :
  assert property (@(posedge clk) disable iff (in_reset) m_cw_valid && m_cw_abort |-> abort_mark[m_cw_ctx])
  else $error("completion entry of context %0d made ABORTED without an abort", m_cw_ctx);

endmodule

bind thm_seq thm_seq_ring_chk u_seq_ring_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg_rsize  (cfg_rsize),
    .cfg_rreset (cfg_rreset),
    .fetch      (fetch_start),
    .fetch_ctx  (fetch_ctx),
    .issued     (issued),
    .issued_ctx (issued_ctx),
    .s_ret_valid(s_ret_valid),
    .s_ret_ctx  (s_ret_ctx),
    .m_cw_valid (m_cw_valid),
    .m_cw_data  (m_cw_data),
    .m_cw_ctx   (m_cw_ctx),
    .m_cw_abort (m_cw_abort),
    .abort_mark (abort_reg),
    .ev_cpl_ok  (ev_cpl_ok)
);

// ============================================================================
// Issue: read commands of a precoder task, bound on passing over a ring
// ============================================================================
module thm_seq_iss_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  take,
    input logic [           1:0] offer,
    input logic [           1:0] grant,
    input logic                  idle,
    input logic                  prec,
    input logic [`THM_NRS-1:0]   m_rcmd_valid,
    input logic [`THM_LENW-1:0]  m_rcmd_len,
    input logic [`THM_NLW-1:0]   nl
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  // A ring that offers at a take and is not granted is passed over. A take
  // at which it does not offer ends the run.
  logic [4:0] passed[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed[0] <= 5'd0;
      passed[1] <= 5'd0;
    end else if (take) begin
      for (int r = 0; r < 2; r++) begin
        passed[r] <= (offer[r] && !grant[r]) ? passed[r] + 5'd1 : 5'd0;
      end
    end
  end

  a_passed_bound :
  assert property (@(posedge clk) disable iff (in_reset) passed[0] <= 5'd8 && passed[1] <= 5'd8)
  else $error("a ring passed over more than eight times in a row");

  a_one_grant :
  assert property (@(posedge clk) disable iff (in_reset) grant != 2'b11 && (grant & ~offer) == 2'b00)
  else $error("grant to both rings or to a ring that does not offer");

  a_prec_chan_only :
  assert property (@(posedge clk) disable iff (in_reset)
      !idle && prec |-> (m_rcmd_valid & ~(`THM_NRS'(1) << `THM_RS_CHAN)) == '0)
  else $error("precoder task with a read command other than CHAN");

  a_prec_chan_len :
  assert property (@(posedge clk) disable iff (in_reset)
      !idle && prec && m_rcmd_valid[`THM_RS_CHAN] |-> m_rcmd_len == {5'd0, {1'b0, nl} + 5'd1, 6'd0})
  else $error("precoder CHAN command not of 64 (NL + 1) bytes");

endmodule

bind thm_seq_iss thm_seq_iss_chk u_seq_iss_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .take        (take),
    .offer       (offer),
    .grant       (grant),
    .idle        (state_reg == 4'd0),
    .prec        (prec_reg),
    .m_rcmd_valid(m_rcmd_valid),
    .m_rcmd_len  (m_rcmd_len),
    .nl          (nl_reg)
);
