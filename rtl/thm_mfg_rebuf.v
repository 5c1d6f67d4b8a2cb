// ============================================================================
// thm_mfg_rebuf.v : array A RE buffer and matched-filter store
// ============================================================================
`include "thm_defs.vh"

module thm_mfg_rebuf #(
    parameter RE_DEPTH = 8
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // RE words from the normalizer
    input  wire                       re_start,
    input  wire                       re_push,
    input  wire [       `THM_REW-1:0] re_word,
    input  wire [ `THM_MFG_TASKW-1:0] re_task,
    input  wire                       re_last,
    input  wire                       re_store,
    output wire [`THM_MFG_REOCCW-1:0] re_occ,
    output wire [`THM_MFG_REOCCW-1:0] re_inflight,
    // Task of the store head
    output wire [ `THM_MFG_TASKW-1:0] head_task,
    input  wire [      `THM_CTXW-1:0] head_ctx,
    input  wire [        `THM_AW-1:0] head_mfa,
    input  wire                       head_irc,
    input  wire [        `THM_AW-1:0] head_rec,
    output wire [`THM_WREC_BEATW-1:0] rec_beat,
    input  wire [        `THM_DW-1:0] rec_data,
    output wire                       wr_done,
    // H^H y to the segment buffer
    output wire                       m_seg_valid,
    input  wire                       m_seg_ready,
    output wire [       `THM_REW-1:0] m_seg_data,
    // Matched-filter store
    output wire                       m_wr_valid,
    input  wire                       m_wr_ready,
    output wire [        `THM_AW-1:0] m_wr_addr,
    output wire [        `THM_DW-1:0] m_wr_data,
    output wire [        `THM_SW-1:0] m_wr_strb,
    output wire                       m_wr_last,
    output wire [      `THM_CTXW-1:0] m_wr_ctx
);

  localparam [2:0] REC_FINAL = `THM_WREC_BEATS - 1;

  // ==========================================================================
  // RE buffer
  // ==========================================================================
  reg  [         3:0] inflight_reg;

  reg  [RE_DEPTH-1:0] rf_last_reg;
  reg  [RE_DEPTH-1:0] rf_store_reg;
  reg  [         3:0] rf_wptr_reg;
  reg  [         3:0] rf_sptr_reg;
  reg  [         3:0] rf_mptr_reg;

  wire [         3:0] occ_seg = rf_wptr_reg - rf_sptr_reg;
  wire [         3:0] occ_mf = rf_wptr_reg - rf_mptr_reg;

  assign re_occ = (occ_seg > occ_mf) ? occ_seg : occ_mf;

  reg [      `THM_REW-1:0] rf_word_reg[0:RE_DEPTH-1];
  reg [`THM_MFG_TASKW-1:0] rf_task_reg[0:RE_DEPTH-1];

  always @(posedge clk) begin
    if (re_push) begin
      rf_word_reg[rf_wptr_reg[2:0]]  <= re_word;
      rf_task_reg[rf_wptr_reg[2:0]]  <= re_task;
      rf_last_reg[rf_wptr_reg[2:0]]  <= re_last;
      rf_store_reg[rf_wptr_reg[2:0]] <= re_store;
    end
  end

  // Segment buffer side
  wire seg_fire = m_seg_valid && m_seg_ready;

  assign m_seg_valid = (occ_seg != 4'd0);
  assign m_seg_data  = rf_word_reg[rf_sptr_reg[2:0]];

  // Store side, two REs a beat. The whitened Gram record of an IRC task
  // goes ahead of the task's first RE beat, so the stream keeps task order.
  reg [`THM_AW-1:0] wr_addr_reg;
  reg wr_first_reg;
  reg rec_sent_reg;
  reg [2:0] rec_beat_reg;

  wire [2:0] head = rf_mptr_reg[2:0];
  wire [2:0] head_next = head + 3'd1;
  wire head_last = rf_last_reg[head];

  // The right-hand sides of a precoder task pass the store side unwritten.
  // Their ring entry may be reused while they wait here, so the entry's own
  // bit marks them.
  wire head_pass = (occ_mf != 4'd0) && !rf_store_reg[head];
  wire st_valid;
  wire st_ready;
  wire [`THM_DW-1:0] st_data;
  wire [`THM_SW-1:0] st_strb;
  wire st_last;
  wire [1:0] st_ctx;
  wire [`THM_AW-1:0] st_addr;
  wire wr_fire = st_valid && st_ready;
  wire rec_phase = (occ_mf != 4'd0) && !head_pass && wr_first_reg && head_irc && !rec_sent_reg;
  wire re_fire = wr_fire && !rec_phase;
  wire re_valid = (occ_mf != 4'd0) && !head_pass && (head_last || (occ_mf >= 4'd2));
  wire pair_last = head_last || rf_last_reg[head_next];
  wire [`THM_AW-1:0] re_addr = wr_first_reg ? head_mfa : wr_addr_reg;
  wire [`THM_DW-1:0] re_data = head_last ? {{`THM_REW{1'b0}}, rf_word_reg[head]} :
                                            {rf_word_reg[head_next], rf_word_reg[head]};
  wire [`THM_SW-1:0] re_strb = head_last ? {{(`THM_SW / 2) {1'b0}}, {(`THM_SW / 2) {1'b1}}} : {`THM_SW{1'b1}};

  assign st_valid = rec_phase || re_valid;
  assign st_data = rec_phase ? rec_data : re_data;
  assign st_strb = rec_phase ? {`THM_SW{1'b1}} : re_strb;
  assign st_last = !rec_phase && pair_last;
  assign st_ctx = head_ctx;
  assign st_addr = !rec_phase ? re_addr : ((rec_beat_reg == 3'd0) ? head_rec : wr_addr_reg);
  assign head_task = rf_task_reg[head];
  assign wr_done = re_fire && pair_last;
  assign rec_beat = rec_beat_reg;

  always @(posedge clk) begin
    if (wr_fire) begin
      wr_addr_reg <= st_addr + `THM_AW'd64;
    end
  end

  // Register slice toward the DMA, whose ready depends on the address
  thm_skid #(
      .WIDTH(`THM_AW + `THM_DW + `THM_SW + 3)
  ) u_wr_slice (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(st_valid),
      .s_ready(st_ready),
      .s_data ({st_addr, st_data, st_strb, st_last, st_ctx}),
      .m_valid(m_wr_valid),
      .m_ready(m_wr_ready),
      .m_data ({m_wr_addr, m_wr_data, m_wr_strb, m_wr_last, m_wr_ctx})
  );

  // ==========================================================================
  // Pointers and REs in flight
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      rf_wptr_reg  <= 4'd0;
      rf_sptr_reg  <= 4'd0;
      rf_mptr_reg  <= 4'd0;
      wr_first_reg <= 1'b1;
      rec_sent_reg <= 1'b0;
      rec_beat_reg <= 3'd0;
      inflight_reg <= 4'd0;
    end else begin
      if (re_push) begin
        rf_wptr_reg <= rf_wptr_reg + 4'd1;
      end
      if (seg_fire) begin
        rf_sptr_reg <= rf_sptr_reg + 4'd1;
      end
      if (head_pass) begin
        rf_mptr_reg <= rf_mptr_reg + 4'd1;
      end
      if (re_fire) begin
        rf_mptr_reg  <= rf_mptr_reg + (head_last ? 4'd1 : 4'd2);
        wr_first_reg <= pair_last;
        if (pair_last) rec_sent_reg <= 1'b0;
      end
      if (wr_fire && rec_phase) begin
        rec_beat_reg <= (rec_beat_reg == REC_FINAL) ? 3'd0 : rec_beat_reg + 3'd1;
        if (rec_beat_reg == REC_FINAL) rec_sent_reg <= 1'b1;
      end
      case ({
        re_start, re_push
      })
        2'b10:   inflight_reg <= inflight_reg + 4'd1;
        2'b01:   inflight_reg <= inflight_reg - 4'd1;
        default: inflight_reg <= inflight_reg;
      endcase
    end
  end

  assign re_inflight = inflight_reg;

endmodule
