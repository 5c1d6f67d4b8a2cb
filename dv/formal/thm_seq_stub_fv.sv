// ============================================================================
// thm_seq_stub_fv.sv : free decoder, generators and issue for the sequencer
// ============================================================================
// Stand in for thm_seq_dec, thm_seq_gen and thm_seq_iss in the ring order
// proof. Each keeps the handshakes of the unit it replaces and leaves its
// timing and its outcome free.
`include "thm_defs.vh"

module thm_seq_dec (
    input  wire                            clk,
    input  wire                            rst_n,
    // fetch request
    input  wire                            start,
    input  wire                            start_ring,
    input  wire                            start_slot,
    input  wire [             `THM_AW-1:0] start_base,
    input  wire [          `THM_RINGW-1:0] start_index,
    output wire                            busy,
    output wire                            fetch_ring,
    output wire                            head_adv,
    // DESC command
    output wire                            m_cmd_valid,
    input  wire                            m_cmd_ready,
    output wire [             `THM_AW-1:0] m_cmd_addr,
    output wire [           `THM_LENW-1:0] m_cmd_len,
    output wire [           `THM_CTXW-1:0] m_cmd_ctx,
    // descriptor beats
    input  wire                            s_desc_valid,
    output wire                            s_desc_ready,
    input  wire [             `THM_DW-1:0] s_desc_data,
    input  wire                            s_desc_err,
    input  wire                            s_desc_last,
    // bounds
    output wire                            m_bnd_valid,
    output wire [           `THM_CTXW-1:0] m_bnd_ctx,
    output wire [            `THM_WBW-1:0] m_bnd_buf,
    output wire [             `THM_AW-1:0] m_bnd_lo,
    output wire [             `THM_AW-1:0] m_bnd_hi,
    // decoded record
    output wire                            rec_we,
    output wire [           `THM_CTXW-1:0] rec_ctx,
    output wire [            `THM_STW-1:0] rec_status,
    output wire                            rec_pass,
    output wire                            rec_irc,
    output wire                            rec_prec,
    output wire                            rec_norm,
    output wire [            `THM_NLW-1:0] rec_nl,
    output wire [            `THM_QMW-1:0] rec_qm,
    output wire [          `THM_JBPRW-1:0] rec_bpr,
    output wire [           `THM_VARW-1:0] rec_floor,
    output wire [          `THM_NRNGW-1:0] rec_nrng,
    output wire [ `THM_NRNG*`THM_PRBW-1:0] rec_first,
    output wire [ `THM_NRNG*`THM_PRBW-1:0] rec_last,
    output wire [ `THM_NOCC*`THM_SYMW-1:0] rec_symmask,
    output wire [`THM_NOCC*`THM_SYMAW-1:0] rec_q0,
    output wire [`THM_NOCC*`THM_NSYMW-1:0] rec_nsym,
    output wire [           `THM_OCCW-1:0] rec_omax,
    output wire [             `THM_AW-1:0] rec_chan,
    output wire [             `THM_AW-1:0] rec_mf,
    output wire [             `THM_AW-1:0] rec_aux,
    output wire [             `THM_AW-1:0] rec_llr,
    output wire [             `THM_AW-1:0] rec_stat,
    output wire [          `THM_JTAGW-1:0] rec_tag,
    output wire [          `THM_RINGW-1:0] rec_index
);

  (* anyseq *) wire       go;
  (* anyseq *) wire [2:0] status;
  (* anyseq *) wire [31:0] tag;

  reg [ 1:0] phase_reg;
  reg        ring_reg;
  reg        slot_reg;
  reg [15:0] index_reg;
  reg [ 2:0] status_reg;
  reg [31:0] tag_reg;
  reg        adv_reg;
  reg        we_reg;

  // A descriptor ends in success, a descriptor error or a fetch error
  always @(*) begin
    assume (status == `THM_ST_DONE || status == `THM_ST_DESC_ERR || status == `THM_ST_FETCH_ERR);
  end

  // Phases: idle, fetching, checking
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 2'd0;
      adv_reg   <= 1'b0;
      we_reg    <= 1'b0;
    end else begin
      adv_reg <= (phase_reg == 2'd1) && go;
      we_reg  <= (phase_reg == 2'd2) && go;
      case (phase_reg)
        2'd0:    if (start) phase_reg <= 2'd1;
        2'd1:    if (go) phase_reg <= 2'd2;
        default: if (go) phase_reg <= 2'd0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (phase_reg == 2'd0 && start) begin
      ring_reg  <= start_ring;
      slot_reg  <= start_slot;
      index_reg <= start_index;
    end
    if (phase_reg == 2'd2 && go) begin
      status_reg <= status;
      tag_reg    <= tag;
    end
  end

  assign busy         = (phase_reg != 2'd0);
  assign fetch_ring   = ring_reg;
  assign head_adv     = adv_reg;
  assign m_cmd_valid  = 1'b0;
  assign m_cmd_addr   = {`THM_AW{1'b0}};
  assign m_cmd_len    = {`THM_LENW{1'b0}};
  assign m_cmd_ctx    = 2'd0;
  assign s_desc_ready = 1'b0;
  assign m_bnd_valid  = 1'b0;
  assign m_bnd_ctx    = 2'd0;
  assign m_bnd_buf    = 2'd0;
  assign m_bnd_lo     = {`THM_AW{1'b0}};
  assign m_bnd_hi     = {`THM_AW{1'b0}};
  assign rec_we       = we_reg;
  assign rec_ctx      = {ring_reg, slot_reg};
  assign rec_status   = status_reg;
  assign rec_pass     = 1'b0;
  assign rec_irc      = 1'b0;
  assign rec_prec     = 1'b0;
  assign rec_norm     = 1'b0;
  assign rec_nl       = 4'd1;
  assign rec_qm       = 16'd0;
  assign rec_bpr      = 7'd2;
  assign rec_floor    = 16'd0;
  assign rec_nrng     = 3'd1;
  assign rec_first    = 72'd0;
  assign rec_last     = 72'd0;
  assign rec_symmask  = 56'd0;
  assign rec_q0       = 16'd0;
  assign rec_nsym     = 16'd0;
  assign rec_omax     = 2'd0;
  assign rec_chan     = {`THM_AW{1'b0}};
  assign rec_mf       = {`THM_AW{1'b0}};
  assign rec_aux      = {`THM_AW{1'b0}};
  assign rec_llr      = {`THM_AW{1'b0}};
  assign rec_stat     = {`THM_AW{1'b0}};
  assign rec_tag      = tag_reg;
  assign rec_index    = index_reg;

endmodule

module thm_seq_gen #(
    parameter RING = 0
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // job of the current slot
    output wire                            slot,
    input  wire                            job_ready,
    input  wire [            `THM_STW-1:0] job_status,
    input  wire                            job_stop,
    input  wire                            job_pass,
    input  wire                            job_irc,
    input  wire                            job_prec,
    input  wire                            job_norm,
    input  wire [            `THM_NLW-1:0] job_nl,
    input  wire [            `THM_QMW-1:0] job_qm,
    input  wire [          `THM_JBPRW-1:0] job_bpr,
    input  wire [          `THM_NRNGW-1:0] job_nrng,
    input  wire [ `THM_NRNG*`THM_PRBW-1:0] job_first,
    input  wire [ `THM_NRNG*`THM_PRBW-1:0] job_last,
    input  wire [ `THM_NOCC*`THM_SYMW-1:0] job_symmask,
    input  wire [`THM_NOCC*`THM_SYMAW-1:0] job_q0,
    input  wire [`THM_NOCC*`THM_NSYMW-1:0] job_nsym,
    input  wire [           `THM_OCCW-1:0] job_omax,
    input  wire [             `THM_AW-1:0] job_chan,
    input  wire [             `THM_AW-1:0] job_mf,
    input  wire [             `THM_AW-1:0] job_aux,
    input  wire [             `THM_AW-1:0] job_llr,
    input  wire [             `THM_AW-1:0] job_stat,
    output wire                            job_take,
    output wire                            job_done,
    // task offer
    output wire                            offer,
    input  wire                            grant,
    output wire [           `THM_CTXW-1:0] task_ctx,
    output wire                            task_pass,
    output wire                            task_irc,
    output wire                            task_prec,
    output wire                            task_norm,
    output wire [          `THM_RANKW-1:0] task_rank,
    output wire                            task_first,
    output wire                            task_last,
    output wire [           `THM_OCCW-1:0] task_occ,
    output wire [           `THM_PRBW-1:0] task_prb,
    output wire [            `THM_NLW-1:0] task_nl,
    output wire [          `THM_NSYMW-1:0] task_nsym,
    output wire [           `THM_NREW-1:0] task_nre,
    output wire [            `THM_QMW-1:0] task_qm,
    output wire [           `THM_BPRW-1:0] task_bpr,
    output wire [           `THM_SEQW-1:0] task_seq,
    output wire [           `THM_SYMW-1:0] task_symmask,
    output wire [     `THM_SEQ_BYTESW-1:0] task_bytes,
    output wire [       `THM_SEQ_BALW-1:0] task_change,
    output wire [             `THM_AW-1:0] task_chan,
    output wire [             `THM_AW-1:0] task_cova,
    output wire [             `THM_AW-1:0] task_ya,
    output wire [             `THM_AW-1:0] task_pria,
    output wire [             `THM_AW-1:0] task_mfa,
    output wire [             `THM_AW-1:0] task_llra,
    output wire [             `THM_AW-1:0] task_sta
);

  (* anyseq *) wire want;
  (* anyseq *) wire fin;

  localparam G_IDLE = 2'd0;
  localparam G_RUN = 2'd1;
  localparam G_END = 2'd2;

  reg [1:0] state_reg;
  reg       slot_reg;

  // A job with a bad record or stopped ends without tasks
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= G_IDLE;
      slot_reg  <= 1'b0;
    end else begin
      case (state_reg)
        G_IDLE: begin
          if (job_ready) begin
            state_reg <= (job_status == `THM_ST_DONE && !job_stop) ? G_RUN : G_END;
          end
        end
        G_RUN:   if (job_stop || fin) state_reg <= G_END;
        default: begin
          state_reg <= G_IDLE;
          slot_reg  <= !slot_reg;
        end
      endcase
    end
  end

  assign slot         = slot_reg;
  assign job_take     = (state_reg == G_IDLE) && job_ready;
  assign job_done     = (state_reg == G_END);
  assign offer        = (state_reg == G_RUN) && want && !job_stop;
  assign task_ctx     = {RING[0], slot_reg};
  assign task_pass    = 1'b0;
  assign task_irc     = 1'b0;
  assign task_prec    = 1'b0;
  assign task_norm    = 1'b0;
  assign task_rank    = 4'd0;
  assign task_first   = 1'b0;
  assign task_last    = 1'b0;
  assign task_occ     = 2'd0;
  assign task_prb     = 9'd0;
  assign task_nl      = 4'd1;
  assign task_nsym    = 4'd1;
  assign task_nre     = 8'd12;
  assign task_qm      = 16'd0;
  assign task_bpr     = 6'd2;
  assign task_seq     = 16'd0;
  assign task_symmask = 14'd0;
  assign task_bytes   = 14'd0;
  assign task_change  = 16'd0;
  assign task_chan    = {`THM_AW{1'b0}};
  assign task_cova    = {`THM_AW{1'b0}};
  assign task_ya      = {`THM_AW{1'b0}};
  assign task_pria    = {`THM_AW{1'b0}};
  assign task_mfa     = {`THM_AW{1'b0}};
  assign task_llra    = {`THM_AW{1'b0}};
  assign task_sta     = {`THM_AW{1'b0}};

endmodule

module thm_seq_iss (
    input  wire                                  clk,
    input  wire                                  rst_n,
    // offers of the two generators, ring r in slice r
    input  wire [                `THM_RINGS-1:0] offer,
    output wire [                `THM_RINGS-1:0] grant,
    input  wire [      `THM_RINGS*`THM_CTXW-1:0] task_ctx,
    input  wire [                `THM_RINGS-1:0] task_pass,
    input  wire [                `THM_RINGS-1:0] task_irc,
    input  wire [                `THM_RINGS-1:0] task_prec,
    input  wire [                `THM_RINGS-1:0] task_norm,
    input  wire [     `THM_RINGS*`THM_RANKW-1:0] task_rank,
    input  wire [                `THM_RINGS-1:0] task_first,
    input  wire [                `THM_RINGS-1:0] task_last,
    input  wire [      `THM_RINGS*`THM_OCCW-1:0] task_occ,
    input  wire [      `THM_RINGS*`THM_PRBW-1:0] task_prb,
    input  wire [       `THM_RINGS*`THM_NLW-1:0] task_nl,
    input  wire [     `THM_RINGS*`THM_NSYMW-1:0] task_nsym,
    input  wire [      `THM_RINGS*`THM_NREW-1:0] task_nre,
    input  wire [       `THM_RINGS*`THM_QMW-1:0] task_qm,
    input  wire [      `THM_RINGS*`THM_BPRW-1:0] task_bpr,
    input  wire [      `THM_RINGS*`THM_SEQW-1:0] task_seq,
    input  wire [      `THM_RINGS*`THM_SYMW-1:0] task_symmask,
    input  wire [`THM_RINGS*`THM_SEQ_BYTESW-1:0] task_bytes,
    input  wire [  `THM_RINGS*`THM_SEQ_BALW-1:0] task_change,
    input  wire [        `THM_RINGS*`THM_AW-1:0] task_chan,
    input  wire [        `THM_RINGS*`THM_AW-1:0] task_cova,
    input  wire [        `THM_RINGS*`THM_AW-1:0] task_ya,
    input  wire [        `THM_RINGS*`THM_AW-1:0] task_pria,
    input  wire [        `THM_RINGS*`THM_AW-1:0] task_mfa,
    input  wire [        `THM_RINGS*`THM_AW-1:0] task_llra,
    input  wire [        `THM_RINGS*`THM_AW-1:0] task_sta,
    // read commands of streams 1 to 6
    output wire [                  `THM_NRS-1:0] m_rcmd_valid,
    input  wire [                  `THM_NRS-1:0] m_rcmd_ready,
    output wire [                   `THM_AW-1:0] m_rcmd_addr,
    output wire [                 `THM_LENW-1:0] m_rcmd_len,
    output wire [                 `THM_CTXW-1:0] m_rcmd_ctx,
    // task token
    output wire                                  m_tok_valid,
    input  wire                                  m_tok_ready,
    output wire [                 `THM_TK_W-1:0] m_tok_data,
    output wire                                  issued,
    output wire [                 `THM_CTXW-1:0] issued_ctx
);

  (* anyseq *) wire prefer;

  wire pick = (offer == 2'b10) || (offer == 2'b11 && prefer);
  wire take = (offer != 2'b00);

  assign grant        = take ? (pick ? 2'b10 : 2'b01) : 2'b00;
  assign issued       = take;
  assign issued_ctx   = task_ctx[2*pick+:2];
  assign m_rcmd_valid = {`THM_NRS{1'b0}};
  assign m_rcmd_addr  = {`THM_AW{1'b0}};
  assign m_rcmd_len   = {`THM_LENW{1'b0}};
  assign m_rcmd_ctx   = 2'd0;
  assign m_tok_valid  = 1'b0;
  assign m_tok_data   = {`THM_TK_W{1'b0}};

endmodule
