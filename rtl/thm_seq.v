// ============================================================================
// thm_seq.v : task sequencer
// ============================================================================
`include "thm_defs.vh"

module thm_seq (
    input  wire                             clk,
    input  wire                             rst_n,
    // Registers
    input  wire                             cfg_enable,
    input  wire [   `THM_RINGS*`THM_AW-1:0] cfg_rbase,
    input  wire [`THM_RINGS*`THM_RINGW-1:0] cfg_rsize,
    input  wire [`THM_RINGS*`THM_RINGW-1:0] cfg_rtail,
    input  wire [           `THM_RINGS-1:0] cfg_rreset,
    input  wire [              `THM_AW-1:0] cfg_cbase,
    input  wire [           `THM_RINGW-1:0] cfg_csize,
    input  wire [           `THM_RINGW-1:0] cfg_chead,
    input  wire                             cfg_creset,
    input  wire [           `THM_RINGS-1:0] cfg_abort,
    input  wire                             cfg_cpl_hold,
    output wire [`THM_RINGS*`THM_RINGW-1:0] st_rhead,
    output wire [           `THM_RINGW-1:0] st_ctail,
    output wire [           `THM_RINGS-1:0] st_ring_active,
    output wire [           `THM_RINGS-1:0] st_abort_busy,
    output wire                             st_busy,
    output wire                             ev_cpl_ok,
    output wire                             ev_cpl_fail,
    output wire                             ev_task,
    // DMA read commands
    output wire [             `THM_NRS-1:0] m_rcmd_valid,
    input  wire [             `THM_NRS-1:0] m_rcmd_ready,
    output wire [     `THM_NRS*`THM_AW-1:0] m_rcmd_addr,
    output wire [   `THM_NRS*`THM_LENW-1:0] m_rcmd_len,
    output wire [   `THM_NRS*`THM_CTXW-1:0] m_rcmd_ctx,
    // Descriptor reader
    input  wire                             s_desc_valid,
    output wire                             s_desc_ready,
    input  wire [              `THM_DW-1:0] s_desc_data,
    input  wire                             s_desc_err,
    input  wire                             s_desc_last,
    // Write bounds
    output wire                             m_bnd_valid,
    output wire [            `THM_CTXW-1:0] m_bnd_ctx,
    output wire [             `THM_WBW-1:0] m_bnd_buf,
    output wire [              `THM_AW-1:0] m_bnd_lo,
    output wire [              `THM_AW-1:0] m_bnd_hi,
    output wire [              `THM_AW-1:0] m_cbnd_lo,
    output wire [              `THM_AW-1:0] m_cbnd_hi,
    // Completion write
    output wire                             m_cw_valid,
    input  wire                             m_cw_ready,
    output wire [              `THM_AW-1:0] m_cw_addr,
    output wire [              `THM_DW-1:0] m_cw_data,
    output wire [              `THM_SW-1:0] m_cw_strb,
    output wire                             m_cw_last,
    output wire [            `THM_CTXW-1:0] m_cw_ctx,
    output wire                             m_cw_abort,
    // DMA reports
    input  wire [            `THM_NCTX-1:0] s_ctx_wbusy,
    input  wire                             s_wev_valid,
    input  wire [            `THM_CTXW-1:0] s_wev_ctx,
    input  wire                             s_rev_valid,
    input  wire [            `THM_CTXW-1:0] s_rev_ctx,
    input  wire                             s_cpl_done,
    input  wire                             s_cpl_fail,
    input  wire                             s_cpl_aw,
    // Task token
    output wire                             m_tok_valid,
    input  wire                             m_tok_ready,
    output wire [            `THM_TK_W-1:0] m_tok_data,
    // Retire reports
    input  wire                             s_ret_valid,
    output wire                             s_ret_ready,
    input  wire [            `THM_CTXW-1:0] s_ret_ctx,
    input  wire                             s_ret_last,
    input  wire                             s_ret_err,
    input  wire [          `THM_TASKSW-1:0] s_ret_tasks,
    input  wire [          `THM_TASKSW-1:0] s_ret_flagged,
    input  wire [          `THM_TASKSW-1:0] s_ret_cov,
    input  wire [           `THM_JSATW-1:0] s_ret_llr_sat,
    input  wire [           `THM_JSATW-1:0] s_ret_hhy_sat,
    input  wire [     `THM_NL*`THM_DBW-1:0] s_ret_sinr,
    output wire [  `THM_NCTX*`THM_VARW-1:0] m_floor
);

  genvar ring;
  integer                            c;

  // --------------------------------------------------------------------------
  // Context records
  // --------------------------------------------------------------------------
  reg     [            `THM_STW-1:0] rec_status_reg                         [0:`THM_NCTX-1];
  reg                                rec_pass_reg                           [0:`THM_NCTX-1];
  reg                                rec_irc_reg                            [0:`THM_NCTX-1];
  reg                                rec_prec_reg                           [0:`THM_NCTX-1];
  reg                                rec_norm_reg                           [0:`THM_NCTX-1];
  reg     [            `THM_NLW-1:0] rec_nl_reg                             [0:`THM_NCTX-1];
  reg     [            `THM_QMW-1:0] rec_qm_reg                             [0:`THM_NCTX-1];
  reg     [          `THM_JBPRW-1:0] rec_bpr_reg                            [0:`THM_NCTX-1];
  reg     [           `THM_VARW-1:0] rec_floor_reg                          [0:`THM_NCTX-1];
  reg     [          `THM_NRNGW-1:0] rec_nrng_reg                           [0:`THM_NCTX-1];
  reg     [ `THM_NRNG*`THM_PRBW-1:0] rec_first_reg                          [0:`THM_NCTX-1];
  reg     [ `THM_NRNG*`THM_PRBW-1:0] rec_last_reg                           [0:`THM_NCTX-1];
  reg     [ `THM_NOCC*`THM_SYMW-1:0] rec_symmask_reg                        [0:`THM_NCTX-1];
  reg     [`THM_NOCC*`THM_SYMAW-1:0] rec_q0_reg                             [0:`THM_NCTX-1];
  reg     [`THM_NOCC*`THM_NSYMW-1:0] rec_nsym_reg                           [0:`THM_NCTX-1];
  reg     [           `THM_OCCW-1:0] rec_omax_reg                           [0:`THM_NCTX-1];
  reg     [             `THM_AW-1:0] rec_chan_reg                           [0:`THM_NCTX-1];
  reg     [             `THM_AW-1:0] rec_mf_reg                             [0:`THM_NCTX-1];
  reg     [             `THM_AW-1:0] rec_aux_reg                            [0:`THM_NCTX-1];
  reg     [             `THM_AW-1:0] rec_llr_reg                            [0:`THM_NCTX-1];
  reg     [             `THM_AW-1:0] rec_stat_reg                           [0:`THM_NCTX-1];
  reg     [          `THM_JTAGW-1:0] rec_tag_reg                            [0:`THM_NCTX-1];
  reg     [          `THM_RINGW-1:0] rec_index_reg                          [0:`THM_NCTX-1];

  // Running job sums
  reg     [         `THM_TASKSW-1:0] sum_flagged_reg                        [0:`THM_NCTX-1];
  reg     [         `THM_TASKSW-1:0] sum_cov_reg                            [0:`THM_NCTX-1];
  reg     [          `THM_JSATW-1:0] sum_llr_sat_reg                        [0:`THM_NCTX-1];
  reg     [          `THM_JSATW-1:0] sum_hhy_sat_reg                        [0:`THM_NCTX-1];
  reg     [    `THM_NL*`THM_DBW-1:0] sum_sinr_reg                           [0:`THM_NCTX-1];

  // --------------------------------------------------------------------------
  // Context flags
  // --------------------------------------------------------------------------
  reg     [           `THM_NCTX-1:0] busy_reg;
  reg     [           `THM_NCTX-1:0] decoded_reg;
  reg     [           `THM_NCTX-1:0] taken_reg;
  reg     [           `THM_NCTX-1:0] issue_done_reg;
  reg     [           `THM_NCTX-1:0] rerr_reg;
  reg     [           `THM_NCTX-1:0] werr_reg;
  reg     [           `THM_NCTX-1:0] abort_reg;
  reg     [         `THM_TASKSW-1:0] issued_reg                             [0:`THM_NCTX-1];
  reg     [         `THM_TASKSW-1:0] retired_reg                            [0:`THM_NCTX-1];

  // A write error may be reported in the cycle that its context's busy flag
  // falls, so that cycle does not count as drained.
  wire    [           `THM_NCTX-1:0] stop = rerr_reg | werr_reg | abort_reg;
  reg     [           `THM_NCTX-1:0] drained;

  always @(*) begin
    for (c = 0; c < `THM_NCTX; c = c + 1) begin
      drained[c] = busy_reg[c] && decoded_reg[c] && issue_done_reg[c] &&
                   (issued_reg[c] == retired_reg[c]) && !s_ctx_wbusy[c] &&
                   !(s_wev_valid && s_wev_ctx == c[1:0]);
    end
  end

  // --------------------------------------------------------------------------
  // Ring heads and fetch start
  // --------------------------------------------------------------------------
  reg  [           `THM_RINGS-1:0] cpl_slot_reg;
  wire [`THM_RINGS*`THM_RINGW-1:0] ring_head;
  wire [           `THM_RINGS-1:0] abort_busy;
  wire [           `THM_RINGS-1:0] skip_pending;
  wire                             fetch_start;
  wire                             fetch_pick;
  wire [            `THM_CTXW-1:0] fetch_ctx;

  wire                             dec_busy;
  wire                             dec_ring;
  wire                             head_adv;
  wire                             cpl_done;
  wire                             cpl_ring;
  wire [           `THM_RINGS-1:0] gen_take;
  wire [           `THM_RINGS-1:0] gen_done;
  wire [           `THM_RINGS-1:0] gen_slot;
  wire                             issued;
  wire [            `THM_CTXW-1:0] issued_ctx;

  thm_seq_ring u_ring (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_enable    (cfg_enable),
      .cfg_rsize     (cfg_rsize),
      .cfg_rtail     (cfg_rtail),
      .cfg_rreset    (cfg_rreset),
      .cfg_abort     (cfg_abort),
      .st_rhead      (ring_head),
      .st_ring_active(st_ring_active),
      .busy          (busy_reg),
      .dec_busy      (dec_busy),
      .dec_ring      (dec_ring),
      .head_adv      (head_adv),
      .cpl_done      (cpl_done),
      .cpl_ring      (cpl_ring),
      .abort_busy    (abort_busy),
      .skip_pending  (skip_pending),
      .fetch_start   (fetch_start),
      .fetch_pick    (fetch_pick),
      .fetch_ctx     (fetch_ctx)
  );

  assign st_rhead = ring_head;

  // --------------------------------------------------------------------------
  // Descriptor decode
  // --------------------------------------------------------------------------
  wire                            dec_we;
  wire [           `THM_CTXW-1:0] dec_ctx;
  wire [            `THM_STW-1:0] dec_status;
  wire                            dec_pass;
  wire                            dec_irc;
  wire                            dec_prec;
  wire                            dec_norm;
  wire [            `THM_NLW-1:0] dec_nl;
  wire [            `THM_QMW-1:0] dec_qm;
  wire [          `THM_JBPRW-1:0] dec_bpr;
  wire [           `THM_VARW-1:0] dec_floor;
  wire [          `THM_NRNGW-1:0] dec_nrng;
  wire [ `THM_NRNG*`THM_PRBW-1:0] dec_first;
  wire [ `THM_NRNG*`THM_PRBW-1:0] dec_last;
  wire [ `THM_NOCC*`THM_SYMW-1:0] dec_symmask;
  wire [`THM_NOCC*`THM_SYMAW-1:0] dec_q0;
  wire [`THM_NOCC*`THM_NSYMW-1:0] dec_nsym;
  wire [           `THM_OCCW-1:0] dec_omax;
  wire [             `THM_AW-1:0] dec_chan;
  wire [             `THM_AW-1:0] dec_mf;
  wire [             `THM_AW-1:0] dec_aux;
  wire [             `THM_AW-1:0] dec_llr;
  wire [             `THM_AW-1:0] dec_stat;
  wire [          `THM_JTAGW-1:0] dec_tag;
  wire [          `THM_RINGW-1:0] dec_index;

  thm_seq_dec u_dec (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (fetch_start),
      .start_ring  (fetch_pick),
      .start_slot  (fetch_ctx[0]),
      .start_base  (cfg_rbase[`THM_AW*fetch_pick+:`THM_AW]),
      .start_index (ring_head[`THM_RINGW*fetch_pick+:`THM_RINGW]),
      .busy        (dec_busy),
      .fetch_ring  (dec_ring),
      .head_adv    (head_adv),
      .m_cmd_valid (m_rcmd_valid[`THM_RS_DESC]),
      .m_cmd_ready (m_rcmd_ready[`THM_RS_DESC]),
      .m_cmd_addr  (m_rcmd_addr[`THM_RS_DESC*`THM_AW+:`THM_AW]),
      .m_cmd_len   (m_rcmd_len[`THM_RS_DESC*`THM_LENW+:`THM_LENW]),
      .m_cmd_ctx   (m_rcmd_ctx[`THM_RS_DESC*`THM_CTXW+:`THM_CTXW]),
      .s_desc_valid(s_desc_valid),
      .s_desc_ready(s_desc_ready),
      .s_desc_data (s_desc_data),
      .s_desc_err  (s_desc_err),
      .s_desc_last (s_desc_last),
      .m_bnd_valid (m_bnd_valid),
      .m_bnd_ctx   (m_bnd_ctx),
      .m_bnd_buf   (m_bnd_buf),
      .m_bnd_lo    (m_bnd_lo),
      .m_bnd_hi    (m_bnd_hi),
      .rec_we      (dec_we),
      .rec_ctx     (dec_ctx),
      .rec_status  (dec_status),
      .rec_pass    (dec_pass),
      .rec_irc     (dec_irc),
      .rec_prec    (dec_prec),
      .rec_norm    (dec_norm),
      .rec_nl      (dec_nl),
      .rec_qm      (dec_qm),
      .rec_bpr     (dec_bpr),
      .rec_floor   (dec_floor),
      .rec_nrng    (dec_nrng),
      .rec_first   (dec_first),
      .rec_last    (dec_last),
      .rec_symmask (dec_symmask),
      .rec_q0      (dec_q0),
      .rec_nsym    (dec_nsym),
      .rec_omax    (dec_omax),
      .rec_chan    (dec_chan),
      .rec_mf      (dec_mf),
      .rec_aux     (dec_aux),
      .rec_llr     (dec_llr),
      .rec_stat    (dec_stat),
      .rec_tag     (dec_tag),
      .rec_index   (dec_index)
  );

  always @(posedge clk) begin
    if (dec_we) begin
      rec_status_reg[dec_ctx]  <= dec_status;
      rec_pass_reg[dec_ctx]    <= dec_pass;
      rec_irc_reg[dec_ctx]     <= dec_irc;
      rec_prec_reg[dec_ctx]    <= dec_prec;
      rec_norm_reg[dec_ctx]    <= dec_norm;
      rec_nl_reg[dec_ctx]      <= dec_nl;
      rec_qm_reg[dec_ctx]      <= dec_qm;
      rec_bpr_reg[dec_ctx]     <= dec_bpr;
      rec_floor_reg[dec_ctx]   <= dec_floor;
      rec_nrng_reg[dec_ctx]    <= dec_nrng;
      rec_first_reg[dec_ctx]   <= dec_first;
      rec_last_reg[dec_ctx]    <= dec_last;
      rec_symmask_reg[dec_ctx] <= dec_symmask;
      rec_q0_reg[dec_ctx]      <= dec_q0;
      rec_nsym_reg[dec_ctx]    <= dec_nsym;
      rec_omax_reg[dec_ctx]    <= dec_omax;
      rec_chan_reg[dec_ctx]    <= dec_chan;
      rec_mf_reg[dec_ctx]      <= dec_mf;
      rec_aux_reg[dec_ctx]     <= dec_aux;
      rec_llr_reg[dec_ctx]     <= dec_llr;
      rec_stat_reg[dec_ctx]    <= dec_stat;
      rec_tag_reg[dec_ctx]     <= dec_tag;
      rec_index_reg[dec_ctx]   <= dec_index;
    end
  end

  // --------------------------------------------------------------------------
  // Task generators
  // --------------------------------------------------------------------------
  wire [`THM_RINGS-1:0] gen_offer;
  wire [`THM_RINGS-1:0] iss_grant;
  wire [`THM_RINGS*`THM_CTXW-1:0] task_ctx;
  wire [`THM_RINGS-1:0] task_pass;
  wire [`THM_RINGS-1:0] task_irc;
  wire [`THM_RINGS-1:0] task_prec;
  wire [`THM_RINGS-1:0] task_norm;
  wire [`THM_RINGS*`THM_RANKW-1:0] task_rank;
  wire [`THM_RINGS-1:0] task_first;
  wire [`THM_RINGS-1:0] task_last;
  wire [`THM_RINGS*`THM_OCCW-1:0] task_occ;
  wire [`THM_RINGS*`THM_PRBW-1:0] task_prb;
  wire [`THM_RINGS*`THM_NLW-1:0] task_nl;
  wire [`THM_RINGS*`THM_NSYMW-1:0] task_nsym;
  wire [`THM_RINGS*`THM_NREW-1:0] task_nre;
  wire [`THM_RINGS*`THM_QMW-1:0] task_qm;
  wire [`THM_RINGS*`THM_BPRW-1:0] task_bpr;
  wire [`THM_RINGS*`THM_SEQW-1:0] task_seq;
  wire [`THM_RINGS*`THM_SYMW-1:0] task_symmask;
  wire [`THM_RINGS*`THM_SEQ_BYTESW-1:0] task_bytes;
  wire [`THM_RINGS*`THM_SEQ_BALW-1:0] task_change;
  wire [`THM_RINGS*`THM_AW-1:0] task_chan;
  wire [`THM_RINGS*`THM_AW-1:0] task_cova;
  wire [`THM_RINGS*`THM_AW-1:0] task_ya;
  wire [`THM_RINGS*`THM_AW-1:0] task_pria;
  wire [`THM_RINGS*`THM_AW-1:0] task_mfa;
  wire [`THM_RINGS*`THM_AW-1:0] task_llra;
  wire [`THM_RINGS*`THM_AW-1:0] task_sta;

  generate
    for (ring = 0; ring < `THM_RINGS; ring = ring + 1) begin : g_gen
      wire [`THM_CTXW-1:0] ctx = {ring[0], gen_slot[ring]};

      thm_seq_gen #(
          .RING(ring)
      ) u_gen (
          .clk         (clk),
          .rst_n       (rst_n),
          .slot        (gen_slot[ring]),
          .job_ready   (busy_reg[ctx] && decoded_reg[ctx] && !taken_reg[ctx]),
          .job_status  (rec_status_reg[ctx]),
          .job_stop    (stop[ctx]),
          .job_pass    (rec_pass_reg[ctx]),
          .job_irc     (rec_irc_reg[ctx]),
          .job_prec    (rec_prec_reg[ctx]),
          .job_norm    (rec_norm_reg[ctx]),
          .job_nl      (rec_nl_reg[ctx]),
          .job_qm      (rec_qm_reg[ctx]),
          .job_bpr     (rec_bpr_reg[ctx]),
          .job_nrng    (rec_nrng_reg[ctx]),
          .job_first   (rec_first_reg[ctx]),
          .job_last    (rec_last_reg[ctx]),
          .job_symmask (rec_symmask_reg[ctx]),
          .job_q0      (rec_q0_reg[ctx]),
          .job_nsym    (rec_nsym_reg[ctx]),
          .job_omax    (rec_omax_reg[ctx]),
          .job_chan    (rec_chan_reg[ctx]),
          .job_mf      (rec_mf_reg[ctx]),
          .job_aux     (rec_aux_reg[ctx]),
          .job_llr     (rec_llr_reg[ctx]),
          .job_stat    (rec_stat_reg[ctx]),
          .job_take    (gen_take[ring]),
          .job_done    (gen_done[ring]),
          .offer       (gen_offer[ring]),
          .grant       (iss_grant[ring]),
          .task_ctx    (task_ctx[`THM_CTXW*ring+:`THM_CTXW]),
          .task_pass   (task_pass[ring]),
          .task_irc    (task_irc[ring]),
          .task_prec   (task_prec[ring]),
          .task_norm   (task_norm[ring]),
          .task_rank   (task_rank[`THM_RANKW*ring+:`THM_RANKW]),
          .task_first  (task_first[ring]),
          .task_last   (task_last[ring]),
          .task_occ    (task_occ[`THM_OCCW*ring+:`THM_OCCW]),
          .task_prb    (task_prb[`THM_PRBW*ring+:`THM_PRBW]),
          .task_nl     (task_nl[`THM_NLW*ring+:`THM_NLW]),
          .task_nsym   (task_nsym[`THM_NSYMW*ring+:`THM_NSYMW]),
          .task_nre    (task_nre[`THM_NREW*ring+:`THM_NREW]),
          .task_qm     (task_qm[`THM_QMW*ring+:`THM_QMW]),
          .task_bpr    (task_bpr[`THM_BPRW*ring+:`THM_BPRW]),
          .task_seq    (task_seq[`THM_SEQW*ring+:`THM_SEQW]),
          .task_symmask(task_symmask[`THM_SYMW*ring+:`THM_SYMW]),
          .task_bytes  (task_bytes[`THM_SEQ_BYTESW*ring+:`THM_SEQ_BYTESW]),
          .task_change (task_change[`THM_SEQ_BALW*ring+:`THM_SEQ_BALW]),
          .task_chan   (task_chan[`THM_AW*ring+:`THM_AW]),
          .task_cova   (task_cova[`THM_AW*ring+:`THM_AW]),
          .task_ya     (task_ya[`THM_AW*ring+:`THM_AW]),
          .task_pria   (task_pria[`THM_AW*ring+:`THM_AW]),
          .task_mfa    (task_mfa[`THM_AW*ring+:`THM_AW]),
          .task_llra   (task_llra[`THM_AW*ring+:`THM_AW]),
          .task_sta    (task_sta[`THM_AW*ring+:`THM_AW])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------
  wire [ `THM_NRS-1:0] iss_valid;
  wire [  `THM_AW-1:0] iss_addr;
  wire [`THM_LENW-1:0] iss_len;
  wire [`THM_CTXW-1:0] iss_ctx;

  thm_seq_iss u_iss (
      .clk         (clk),
      .rst_n       (rst_n),
      .offer       (gen_offer),
      .grant       (iss_grant),
      .task_ctx    (task_ctx),
      .task_pass   (task_pass),
      .task_irc    (task_irc),
      .task_prec   (task_prec),
      .task_norm   (task_norm),
      .task_rank   (task_rank),
      .task_first  (task_first),
      .task_last   (task_last),
      .task_occ    (task_occ),
      .task_prb    (task_prb),
      .task_nl     (task_nl),
      .task_nsym   (task_nsym),
      .task_nre    (task_nre),
      .task_qm     (task_qm),
      .task_bpr    (task_bpr),
      .task_seq    (task_seq),
      .task_symmask(task_symmask),
      .task_bytes  (task_bytes),
      .task_change (task_change),
      .task_chan   (task_chan),
      .task_cova   (task_cova),
      .task_ya     (task_ya),
      .task_pria   (task_pria),
      .task_mfa    (task_mfa),
      .task_llra   (task_llra),
      .task_sta    (task_sta),
      .m_rcmd_valid(iss_valid),
      .m_rcmd_ready(m_rcmd_ready),
      .m_rcmd_addr (iss_addr),
      .m_rcmd_len  (iss_len),
      .m_rcmd_ctx  (iss_ctx),
      .m_tok_valid (m_tok_valid),
      .m_tok_ready (m_tok_ready),
      .m_tok_data  (m_tok_data),
      .issued      (issued),
      .issued_ctx  (issued_ctx)
  );

  generate
    for (ring = 1; ring < `THM_NRS; ring = ring + 1) begin : g_cmd
      assign m_rcmd_valid[ring]                    = iss_valid[ring];
      assign m_rcmd_addr[`THM_AW*ring+:`THM_AW]    = iss_addr;
      assign m_rcmd_len[`THM_LENW*ring+:`THM_LENW] = iss_len;
      assign m_rcmd_ctx[`THM_CTXW*ring+:`THM_CTXW] = iss_ctx;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Completion entries
  // --------------------------------------------------------------------------
  wire [`THM_RINGS-1:0] cand;
  wire [`THM_RINGS*`THM_CTXW-1:0] cand_ctx;
  wire [`THM_RINGS*`THM_JTAGW-1:0] cand_tag;
  wire [`THM_RINGS*`THM_RINGW-1:0] cand_index;
  wire [`THM_RINGS*`THM_STW-1:0] cand_status;
  wire [`THM_RINGS*`THM_TASKSW-1:0] cand_tasks;
  wire [`THM_RINGS*`THM_TASKSW-1:0] cand_flagged;
  wire [`THM_RINGS*`THM_TASKSW-1:0] cand_cov;
  wire [`THM_RINGS*`THM_JSATW-1:0] cand_llr_sat;
  wire [`THM_RINGS*`THM_JSATW-1:0] cand_hhy_sat;
  wire [`THM_RINGS*`THM_NL*`THM_DBW-1:0] cand_sinr;

  generate
    for (ring = 0; ring < `THM_RINGS; ring = ring + 1) begin : g_cand
      wire [`THM_CTXW-1:0] ctx = {ring[0], cpl_slot_reg[ring]};
      wire [`THM_STW-1:0] status = (rec_status_reg[ctx] != `THM_ST_DONE) ? rec_status_reg[ctx] :
                          rerr_reg[ctx] ? `THM_ST_READ_ERR :
                          werr_reg[ctx] ? `THM_ST_WRITE_ERR : `THM_ST_DONE;
      wire skip = skip_pending[ring];

      assign cand[ring] = skip || drained[ctx];
      assign cand_ctx[`THM_CTXW*ring+:`THM_CTXW] = ctx;
      assign cand_tag[`THM_JTAGW*ring+:`THM_JTAGW] = skip ? 32'd0 : rec_tag_reg[ctx];
      assign cand_index[`THM_RINGW*ring+:`THM_RINGW] = skip ? ring_head[`THM_RINGW*ring+:`THM_RINGW] :
                                                       rec_index_reg[ctx];
      assign cand_status[`THM_STW*ring+:`THM_STW] = skip ? `THM_ST_ABORTED : status;
      assign cand_tasks[`THM_TASKSW*ring+:`THM_TASKSW] = skip ? 16'd0 : retired_reg[ctx];
      assign cand_flagged[`THM_TASKSW*ring+:`THM_TASKSW] = skip ? 16'd0 : sum_flagged_reg[ctx];
      assign cand_cov[`THM_TASKSW*ring+:`THM_TASKSW] = skip ? {`THM_TASKSW{1'b0}} : sum_cov_reg[ctx];
      assign cand_llr_sat[`THM_JSATW*ring+:`THM_JSATW] = skip ? 32'd0 : sum_llr_sat_reg[ctx];
      assign cand_hhy_sat[`THM_JSATW*ring+:`THM_JSATW] = skip ? 32'd0 : sum_hhy_sat_reg[ctx];
      assign cand_sinr[`THM_NL*`THM_DBW*ring+:`THM_NL*`THM_DBW] = skip ? 128'd0 : sum_sinr_reg[ctx];
    end
  endgenerate

  thm_seq_cpl u_cpl (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_cbase   (cfg_cbase),
      .cfg_csize   (cfg_csize),
      .cfg_chead   (cfg_chead),
      .cfg_creset  (cfg_creset),
      .cfg_cpl_hold(cfg_cpl_hold),
      .cand        (cand),
      .cand_ctx    (cand_ctx),
      .cand_tag    (cand_tag),
      .cand_index  (cand_index),
      .cand_status (cand_status),
      .cand_tasks  (cand_tasks),
      .cand_flagged(cand_flagged),
      .cand_cov    (cand_cov),
      .cand_llr_sat(cand_llr_sat),
      .cand_hhy_sat(cand_hhy_sat),
      .cand_sinr   (cand_sinr),
      .done        (cpl_done),
      .done_ring   (cpl_ring),
      .m_cw_valid  (m_cw_valid),
      .m_cw_ready  (m_cw_ready),
      .m_cw_addr   (m_cw_addr),
      .m_cw_data   (m_cw_data),
      .m_cw_strb   (m_cw_strb),
      .m_cw_last   (m_cw_last),
      .m_cw_ctx    (m_cw_ctx),
      .m_cw_abort  (m_cw_abort),
      .m_cbnd_lo   (m_cbnd_lo),
      .m_cbnd_hi   (m_cbnd_hi),
      .s_cpl_done  (s_cpl_done),
      .s_cpl_fail  (s_cpl_fail),
      .s_cpl_aw    (s_cpl_aw),
      .ctx_abort   (abort_reg[m_cw_ctx]),
      .st_ctail    (st_ctail),
      .ev_cpl_ok   (ev_cpl_ok),
      .ev_cpl_fail (ev_cpl_fail)
  );

  // --------------------------------------------------------------------------
  // Context state
  // --------------------------------------------------------------------------
  // A completion is freed in the ring that wrote it unless that ring was
  // writing a skipped descriptor, which holds no context.
  wire [`THM_CTXW-1:0] free_ctx = {cpl_ring, cpl_slot_reg[cpl_ring]};
  wire                 free_en = cpl_done && !skip_pending[cpl_ring];

  genvar ctx_index;
  generate
    for (ctx_index = 0; ctx_index < `THM_NCTX; ctx_index = ctx_index + 1) begin : g_ctx
      localparam [`THM_CTXW-1:0] CTX = ctx_index;
      localparam RING = ctx_index / 2;

      always @(posedge clk) begin
        if (!rst_n) begin
          busy_reg[CTX]       <= 1'b0;
          decoded_reg[CTX]    <= 1'b0;
          taken_reg[CTX]      <= 1'b0;
          issue_done_reg[CTX] <= 1'b0;
          rerr_reg[CTX]       <= 1'b0;
          werr_reg[CTX]       <= 1'b0;
          abort_reg[CTX]      <= 1'b0;
          issued_reg[CTX]     <= 16'd0;
          retired_reg[CTX]    <= 16'd0;
        end else if (free_en && free_ctx == CTX) begin
          busy_reg[CTX]       <= 1'b0;
          decoded_reg[CTX]    <= 1'b0;
          taken_reg[CTX]      <= 1'b0;
          issue_done_reg[CTX] <= 1'b0;
          rerr_reg[CTX]       <= 1'b0;
          werr_reg[CTX]       <= 1'b0;
          abort_reg[CTX]      <= 1'b0;
          issued_reg[CTX]     <= 16'd0;
          retired_reg[CTX]    <= 16'd0;
        end else begin
          if (fetch_start && fetch_ctx == CTX) busy_reg[CTX] <= 1'b1;
          if (dec_we && dec_ctx == CTX) decoded_reg[CTX] <= 1'b1;
          if (gen_take[RING] && gen_slot[RING] == CTX[0]) taken_reg[CTX] <= 1'b1;
          if (gen_done[RING] && gen_slot[RING] == CTX[0]) issue_done_reg[CTX] <= 1'b1;
          if (busy_reg[CTX] && ((s_rev_valid && s_rev_ctx == CTX) ||
                                (s_ret_valid && s_ret_err && s_ret_ctx == CTX))) begin
            rerr_reg[CTX] <= 1'b1;
          end
          if (busy_reg[CTX] && s_wev_valid && s_wev_ctx == CTX) werr_reg[CTX] <= 1'b1;
          if (busy_reg[CTX] && !abort_busy[RING] && cfg_abort[RING]) begin
            abort_reg[CTX] <= 1'b1;
          end
          if (issued && issued_ctx == CTX) issued_reg[CTX] <= issued_reg[CTX] + 16'd1;
          if (s_ret_valid && s_ret_ctx == CTX) retired_reg[CTX] <= retired_reg[CTX] + 16'd1;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_slot_reg <= 2'b00;
    end else if (free_en) begin
      cpl_slot_reg[cpl_ring] <= !cpl_slot_reg[cpl_ring];
    end
  end

  always @(posedge clk) begin
    if (fetch_start) begin
      sum_flagged_reg[fetch_ctx] <= 16'd0;
      sum_cov_reg[fetch_ctx]     <= {`THM_TASKSW{1'b0}};
      sum_llr_sat_reg[fetch_ctx] <= 32'd0;
      sum_hhy_sat_reg[fetch_ctx] <= 32'd0;
      sum_sinr_reg[fetch_ctx]    <= 128'd0;
    end
    if (s_ret_valid) begin
      sum_flagged_reg[s_ret_ctx] <= s_ret_flagged;
      sum_cov_reg[s_ret_ctx]     <= s_ret_cov;
      sum_llr_sat_reg[s_ret_ctx] <= s_ret_llr_sat;
      sum_hhy_sat_reg[s_ret_ctx] <= s_ret_hhy_sat;
      sum_sinr_reg[s_ret_ctx]    <= s_ret_sinr;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  // The retired count gives the tasks completed, so the report's own count
  // is not needed. Its last flag is checked by the bound checker.
  wire unused_ok = &{1'b0, s_ret_last, s_ret_tasks, iss_valid[`THM_RS_DESC]};

  assign s_ret_ready   = 1'b1;
  assign ev_task       = s_ret_valid;
  assign st_busy       = (busy_reg != 4'd0) || dec_busy;
  assign st_abort_busy = abort_busy;
  assign m_floor       = {rec_floor_reg[3], rec_floor_reg[2], rec_floor_reg[1], rec_floor_reg[0]};

endmodule
