// ============================================================================
// thm_dma_wsrc.v : DMA write source, bounds check and burst gather
// ============================================================================
`include "thm_defs.vh"

module thm_dma_wsrc #(
    parameter DEPTH    = 32,
    parameter PTRW     = 5,
    parameter BQ_DEPTH = 4
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // Source beats
    input  wire                             s_valid,
    output wire                             s_ready,
    // Beats are 64-byte aligned, so the low six address bits are ignored.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [              `THM_AW-1:0] s_addr,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [              `THM_DW-1:0] s_data,
    input  wire [              `THM_SW-1:0] s_strb,
    input  wire                             s_last,
    input  wire [            `THM_CTXW-1:0] s_ctx,
    // Bounds of the beat's buffer
    input  wire [              `THM_AW-1:0] s_lo,
    input  wire [              `THM_AW-1:0] s_hi,
    // Beat kept in the gather buffer or dropped
    output wire                             m_keep,
    output wire                             m_drop,
    // Closed bursts
    output wire                             m_bq_valid,
    input  wire                             s_bq_pop,
    output wire [`THM_AW-`THM_DMA_OFSW-1:0] m_bq_beat,
    output wire [       `THM_DMA_BLENW-1:0] m_bq_len,
    output wire [            `THM_CTXW-1:0] m_bq_ctx,
    // Gather buffer read
    input  wire                             s_rd_en,
    output wire [      `THM_DW+`THM_SW-1:0] m_rd_word,
    // Checker tap
    output wire                             m_chk_flow
);

  localparam OFSW = `THM_DMA_OFSW;
  localparam BLENW = `THM_DMA_BLENW;
  localparam BEATSW = `THM_DMA_BEATSW;
  localparam BEATW = `THM_AW - OFSW;
  localparam WORDW = `THM_DW + `THM_SW;
  localparam BQW = BEATW + BLENW + `THM_CTXW;
  localparam BQ_PTRW = (BQ_DEPTH > 1) ? $clog2(BQ_DEPTH) : 1;
  localparam BQ_CNTW = $clog2(BQ_DEPTH + 1);
  localparam CNTW = PTRW + 1;
  localparam integer CLOSE = (DEPTH < 16) ? DEPTH : 16;
  localparam integer LAST = DEPTH - 1;
  localparam [PTRW-1:0] LAST_SLOT = LAST[PTRW-1:0];
  localparam [CNTW-1:0] FULL = DEPTH;

  // --------------------------------------------------------------------------
  // Bounds check
  // --------------------------------------------------------------------------
  // Strobed bytes must lie in [lo, hi), and the beat must start below hi.
  wire [BEATW-1:0] beat = s_addr[`THM_AW-1:OFSW];
  wire [BEATW-1:0] lo_beat = s_lo[`THM_AW-1:OFSW];
  wire [BEATW-1:0] hi_beat = s_hi[`THM_AW-1:OFSW];
  wire [`THM_SW-1:0] below_lo = ~({`THM_SW{1'b1}} << s_lo[OFSW-1:0]);
  wire [`THM_SW-1:0] from_hi = {`THM_SW{1'b1}} << s_hi[OFSW-1:0];
  wire lo_ok = (beat > lo_beat) || ((beat == lo_beat) && ((s_strb & below_lo) == 0));
  wire hi_ok = (beat < hi_beat) ||
               ((beat == hi_beat) && (s_hi[OFSW-1:0] != {OFSW{1'b0}}) &&
                ((s_strb & from_hi) == 0));
  wire in_bounds = lo_ok && hi_ok;

  // --------------------------------------------------------------------------
  // Open burst
  // --------------------------------------------------------------------------
  reg open_reg;
  reg [BEATW-1:0] open_beat_reg;
  reg [BEATW-1:0] open_next_reg;
  reg [BEATSW-1:0] open_cnt_reg;
  reg [`THM_CTXW-1:0] open_ctx_reg;
  reg [CNTW-1:0] fill_reg;
  reg [PTRW-1:0] wptr_reg;
  reg [PTRW-1:0] rptr_reg;
  wire bq_room;
  wire bq_in_ready;
  wire [BQ_CNTW-1:0] bq_fill;

  wire follows = (beat == open_next_reg) && (s_ctx == open_ctx_reg);
  wire hold = open_reg && !follows;
  wire ready = rst_n && (fill_reg != FULL) && bq_room && !hold;
  wire take = s_valid && ready;
  wire keep = take && in_bounds;
  wire drop = take && !in_bounds;
  wire flush = rst_n && s_valid && hold && bq_room;
  wire [BEATSW-1:0] cnt_new = open_reg ? open_cnt_reg + 1'b1 : {{(BEATSW - 1) {1'b0}}, 1'b1};
  wire close = s_last || (cnt_new == CLOSE[4:0]) || (s_addr[11:6] == 6'h3f);
  wire push_keep = keep && close;
  wire push_open = flush || (drop && open_reg);
  wire bq_push = push_keep || push_open;
  wire [BEATW-1:0] push_beat = (push_keep && !open_reg) ? beat : open_beat_reg;
  wire [BLENW-1:0] push_len = push_keep ? cnt_new[BLENW-1:0] - 1'b1 :
                                          open_cnt_reg[BLENW-1:0] - 1'b1;
  wire [`THM_CTXW-1:0] push_ctx = (push_keep && !open_reg) ? s_ctx : open_ctx_reg;

  assign s_ready = ready;
  assign m_keep  = keep;
  assign m_drop  = drop;
  assign bq_room = (bq_fill != BQ_DEPTH[BQ_CNTW-1:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (push_open || push_keep) begin
      open_reg <= 1'b0;
    end else if (keep) begin
      open_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (keep) begin
      open_cnt_reg  <= cnt_new;
      open_next_reg <= beat + 1'b1;
      if (!open_reg) begin
        open_beat_reg <= beat;
        open_ctx_reg  <= s_ctx;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Burst queue
  // --------------------------------------------------------------------------
  wire [BQW-1:0] bq_word;

  thm_fifo #(
      .WIDTH(BQW),
      .DEPTH(BQ_DEPTH),
      .PTRW (BQ_PTRW),
      .CNTW (BQ_CNTW)
  ) u_bq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(bq_push),
      .s_ready(bq_in_ready),
      .s_data ({push_ctx, push_len, push_beat}),
      .m_valid(m_bq_valid),
      .m_ready(s_bq_pop),
      .m_data (bq_word),
      .count  (bq_fill)
  );

  assign m_bq_beat = bq_word[BEATW-1:0];
  assign m_bq_len  = bq_word[BEATW+:BLENW];
  assign m_bq_ctx  = bq_word[BQW-1-:`THM_CTXW];

  // --------------------------------------------------------------------------
  // Gather buffer
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= {CNTW{1'b0}};
      wptr_reg <= {PTRW{1'b0}};
      rptr_reg <= {PTRW{1'b0}};
    end else begin
      case ({
        keep, s_rd_en
      })
        2'b10:   fill_reg <= fill_reg + 1'b1;
        2'b01:   fill_reg <= fill_reg - 1'b1;
        default: fill_reg <= fill_reg;
      endcase
      if (keep) begin
        wptr_reg <= (wptr_reg == LAST_SLOT) ? {PTRW{1'b0}} : wptr_reg + 1'b1;
      end
      if (s_rd_en) begin
        rptr_reg <= (rptr_reg == LAST_SLOT) ? {PTRW{1'b0}} : rptr_reg + 1'b1;
      end
    end
  end

  // Every taken beat is written, and only a kept one advances the write
  // pointer, which keeps the bounds compare off the RAM enable.
  thm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORDW),
      .ADDRW(PTRW)
  ) u_gather (
      .clk  (clk),
      .we   (take),
      .waddr(wptr_reg),
      .wdata({s_strb, s_data}),
      .re   (s_rd_en),
      .raddr(rptr_reg),
      .rdata(m_rd_word)
  );

  assign m_chk_flow = (bq_push && !bq_in_ready) || (s_rd_en && (fill_reg == {CNTW{1'b0}})) ||
                      (keep && (fill_reg == FULL));

endmodule
