// ============================================================================
// thm_dma_wr.v : DMA write side, burst issue and write reports
// ============================================================================
`include "thm_defs.vh"

module thm_dma_wr #(
    parameter MF_GATHER      = 32,
    parameter LLR_GATHER     = 32,
    parameter STAT_GATHER    = 2,
    parameter CPL_GATHER     = 2,
    parameter WR_OUTSTANDING = 16
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Write sources
    input  wire [          `THM_NWS-1:0] s_wr_valid,
    output wire [          `THM_NWS-1:0] s_wr_ready,
    input  wire [  `THM_NWS*`THM_AW-1:0] s_wr_addr,
    input  wire [  `THM_NWS*`THM_DW-1:0] s_wr_data,
    input  wire [  `THM_NWS*`THM_SW-1:0] s_wr_strb,
    input  wire [          `THM_NWS-1:0] s_wr_last,
    input  wire [`THM_NWS*`THM_CTXW-1:0] s_wr_ctx,
    // Bounds
    input  wire                          s_bnd_valid,
    input  wire [         `THM_CTXW-1:0] s_bnd_ctx,
    input  wire [          `THM_WBW-1:0] s_bnd_buf,
    input  wire [           `THM_AW-1:0] s_bnd_lo,
    input  wire [           `THM_AW-1:0] s_bnd_hi,
    input  wire [           `THM_AW-1:0] s_cbnd_lo,
    input  wire [           `THM_AW-1:0] s_cbnd_hi,
    // AW, W and B channels
    output wire [           `THM_AW-1:0] m_axi_awaddr,
    output wire [     `THM_AXI_LENW-1:0] m_axi_awlen,
    output wire                          m_axi_awvalid,
    input  wire                          m_axi_awready,
    output wire [           `THM_DW-1:0] m_axi_wdata,
    output wire [           `THM_SW-1:0] m_axi_wstrb,
    output wire                          m_axi_wlast,
    output wire                          m_axi_wvalid,
    input  wire                          m_axi_wready,
    input  wire [    `THM_AXI_RESPW-1:0] m_axi_bresp,
    input  wire                          m_axi_bvalid,
    output wire                          m_axi_bready,
    // Reports
    output wire [         `THM_NCTX-1:0] m_ctx_wbusy,
    output wire                          m_wev_valid,
    output wire [         `THM_CTXW-1:0] m_wev_ctx,
    output wire                          m_cpl_done,
    output wire                          m_cpl_fail,
    output wire                          m_cpl_aw,
    input  wire                          s_cpl_abort,
    // Checker taps
    output wire [          `THM_WSW-1:0] m_chk_aw_src,
    output wire [         `THM_CTXW-1:0] m_chk_aw_ctx,
    output wire                          m_chk_flow
);

  localparam NWS = `THM_NWS;
  localparam NCTX = `THM_NCTX;
  localparam BEATW = `THM_AW - `THM_DMA_OFSW;
  localparam WORDW = `THM_DW + `THM_SW;
  localparam BLENW = `THM_DMA_BLENW;
  localparam OQW = `THM_WSW + `THM_CTXW + BLENW;
  localparam OQ_PTRW = $clog2(WR_OUTSTANDING);
  localparam OQ_CNTW = $clog2(WR_OUTSTANDING + 1);
  localparam BUSYW = 10;
  localparam ADDW = 2;
  localparam CDROPW = 2;
  localparam PENDW = OQ_CNTW + 1;

  // --------------------------------------------------------------------------
  // Bounds
  // --------------------------------------------------------------------------
  reg [`THM_AW-1:0] lo_reg[0:NCTX-1][0:`THM_NWB-1];
  reg [`THM_AW-1:0] hi_reg[0:NCTX-1][0:`THM_NWB-1];
  integer c;
  integer b;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < NCTX; c = c + 1) begin
        for (b = 0; b < `THM_NWB; b = b + 1) begin
          lo_reg[c][b] <= {`THM_AW{1'b0}};
          hi_reg[c][b] <= {`THM_AW{1'b0}};
        end
      end
    end else if (s_bnd_valid && (s_bnd_buf != 2'd3)) begin
      lo_reg[s_bnd_ctx][s_bnd_buf] <= s_bnd_lo;
      hi_reg[s_bnd_ctx][s_bnd_buf] <= s_bnd_hi;
    end
  end

  // --------------------------------------------------------------------------
  // Sources
  // --------------------------------------------------------------------------
  wire [               NWS-1:0] keep;
  wire [               NWS-1:0] drop;
  wire [               NWS-1:0] bq_valid;
  wire [               NWS-1:0] bq_pop;
  wire [         NWS*BEATW-1:0] bq_beat;
  wire [NWS*`THM_DMA_BLENW-1:0] bq_len;
  wire [     NWS*`THM_CTXW-1:0] bq_ctx;
  wire [               NWS-1:0] rd_en;
  wire [         NWS*WORDW-1:0] rd_word;
  wire [               NWS-1:0] src_flow;

  genvar k;
  generate
    for (k = 0; k < NWS; k = k + 1) begin : g_src
      localparam DEPTH = (k == 0) ? MF_GATHER : (k == 1) ? LLR_GATHER :
                         (k == 2) ? STAT_GATHER : CPL_GATHER;
      localparam PTRW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
      wire [`THM_CTXW-1:0] ctx = s_wr_ctx[k*`THM_CTXW+:`THM_CTXW];
      wire [  `THM_AW-1:0] lo;
      wire [  `THM_AW-1:0] hi;

      if (k == `THM_WS_CPL) begin : g_cpl
        assign lo = s_cbnd_lo;
        assign hi = s_cbnd_hi;
      end else begin : g_ctx
        assign lo = lo_reg[ctx][k];
        assign hi = hi_reg[ctx][k];
      end

      thm_dma_wsrc #(
          .DEPTH   (DEPTH),
          .PTRW    (PTRW),
          .BQ_DEPTH(4)
      ) u_src (
          .clk       (clk),
          .rst_n     (rst_n),
          .s_valid   (s_wr_valid[k]),
          .s_ready   (s_wr_ready[k]),
          .s_addr    (s_wr_addr[k*`THM_AW+:`THM_AW]),
          .s_data    (s_wr_data[k*`THM_DW+:`THM_DW]),
          .s_strb    (s_wr_strb[k*`THM_SW+:`THM_SW]),
          .s_last    (s_wr_last[k]),
          .s_ctx     (ctx),
          .s_lo      (lo),
          .s_hi      (hi),
          .m_keep    (keep[k]),
          .m_drop    (drop[k]),
          .m_bq_valid(bq_valid[k]),
          .s_bq_pop  (bq_pop[k]),
          .m_bq_beat (bq_beat[k*BEATW+:BEATW]),
          .m_bq_len  (bq_len[k*BLENW+:BLENW]),
          .m_bq_ctx  (bq_ctx[k*`THM_CTXW+:`THM_CTXW]),
          .s_rd_en   (rd_en[k]),
          .m_rd_word (rd_word[k*WORDW+:WORDW]),
          .m_chk_flow(src_flow[k])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Burst arbiter, round robin over whole bursts
  // --------------------------------------------------------------------------
  reg     [     NWS-1:0] last_pick_reg;
  reg     [     NWS-1:0] after_mask;
  reg     [`THM_WSW-1:0] pick;
  reg                    pick_any;
  wire    [     NWS-1:0] bq_after = bq_valid & after_mask;
  integer                i;

  always @* begin
    after_mask = {NWS{1'b0}};
    for (i = 1; i < NWS; i = i + 1) begin
      after_mask[i] = after_mask[i-1] | last_pick_reg[i-1];
    end
  end

  always @* begin
    pick     = {`THM_WSW{1'b0}};
    pick_any = 1'b0;
    for (i = NWS - 1; i >= 0; i = i - 1) begin
      if (bq_valid[i]) begin
        pick     = i[`THM_WSW-1:0];
        pick_any = 1'b1;
      end
    end
    for (i = NWS - 1; i >= 0; i = i - 1) begin
      if (bq_after[i]) begin
        pick = i[`THM_WSW-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // AW register and W read engine
  // --------------------------------------------------------------------------
  reg aw_valid_reg;
  reg [BEATW-1:0] aw_beat_reg;
  reg [BLENW-1:0] aw_len_reg;
  reg [`THM_WSW-1:0] aw_src_reg;
  reg [`THM_CTXW-1:0] aw_ctx_reg;
  reg wact_reg;
  reg [`THM_WSW-1:0] wsrc_reg;
  reg [BLENW-1:0] wrem_reg;
  reg fly_reg;
  reg [`THM_WSW-1:0] fly_src_reg;
  reg fly_last_reg;
  reg [PENDW-1:0] aw_pend_reg;
  wire oq_room;
  wire [1:0] wq_fill;
  wire wq_valid;
  wire wq_in_ready;
  wire [WORDW:0] wq_word;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire start = rst_n && !wact_reg && (!aw_valid_reg || m_axi_awready) && oq_room && pick_any;
  wire [BLENW-1:0] pick_len = bq_len[pick*BLENW+:BLENW];
  wire [`THM_CTXW-1:0] pick_ctx = bq_ctx[pick*`THM_CTXW+:`THM_CTXW];
  wire wq_room = ({1'b0, wq_fill} + {2'b00, fly_reg} - {2'b00, w_fire}) < 3'd2;
  wire fetch = wact_reg && wq_room;

  generate
    for (k = 0; k < NWS; k = k + 1) begin : g_ctl
      assign bq_pop[k] = start && (pick == k);
      assign rd_en[k]  = fetch && (wsrc_reg == k);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg  <= 1'b0;
      wact_reg      <= 1'b0;
      fly_reg       <= 1'b0;
      last_pick_reg <= {{(NWS - 1) {1'b0}}, 1'b1};
    end else begin
      if (start) begin
        aw_valid_reg  <= 1'b1;
        wact_reg      <= 1'b1;
        last_pick_reg <= bq_pop;
      end else begin
        if (m_axi_awready) begin
          aw_valid_reg <= 1'b0;
        end
        if (fetch && (wrem_reg == {BLENW{1'b0}})) begin
          wact_reg <= 1'b0;
        end
      end
      fly_reg <= fetch;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      aw_beat_reg <= bq_beat[pick*BEATW+:BEATW];
      aw_len_reg  <= pick_len;
      aw_src_reg  <= pick;
      aw_ctx_reg  <= pick_ctx;
      wsrc_reg    <= pick;
      wrem_reg    <= pick_len;
    end else if (fetch) begin
      wrem_reg <= wrem_reg - 1'b1;
    end
    if (fetch) begin
      fly_src_reg  <= wsrc_reg;
      fly_last_reg <= (wrem_reg == {BLENW{1'b0}});
    end
  end

  assign m_axi_awvalid = aw_valid_reg && rst_n;
  assign m_axi_awaddr  = {aw_beat_reg, {`THM_DMA_OFSW{1'b0}}};
  assign m_axi_awlen   = {{(`THM_AXI_LENW - BLENW) {1'b0}}, aw_len_reg};
  assign m_chk_aw_src  = aw_src_reg;
  assign m_chk_aw_ctx  = aw_ctx_reg;

  // --------------------------------------------------------------------------
  // W queue
  // --------------------------------------------------------------------------
  // An abort can reach a completion entry up to the cycle of its first AW,
  // after the beat was gathered, so STATUS is forced on the way to the queue.
  reg  [WORDW-1:0] wq_in_word;
  wire [WORDW-1:0] fly_word = rd_word[fly_src_reg*WORDW+:WORDW];

  always @* begin
    wq_in_word = fly_word;
    if (s_cpl_abort && (fly_src_reg == `THM_WS_CPL)) begin
      wq_in_word[`THM_CPL_ST] = `THM_ST_ABORTED;
    end
  end

  thm_fifo #(
      .WIDTH(WORDW + 1),
      .DEPTH(2),
      .PTRW (1),
      .CNTW (2)
  ) u_wq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fly_reg),
      .s_ready(wq_in_ready),
      .s_data ({fly_last_reg, wq_in_word}),
      .m_valid(wq_valid),
      .m_ready(w_fire),
      .m_data (wq_word),
      .count  (wq_fill)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_pend_reg <= {PENDW{1'b0}};
    end else begin
      case ({
        aw_fire, w_fire && m_axi_wlast
      })
        2'b10:   aw_pend_reg <= aw_pend_reg + 1'b1;
        2'b01:   aw_pend_reg <= aw_pend_reg - 1'b1;
        default: aw_pend_reg <= aw_pend_reg;
      endcase
    end
  end

  // A beat is shown only once the AW of its burst has been accepted.
  assign m_axi_wvalid = wq_valid && (aw_pend_reg != {PENDW{1'b0}}) && rst_n;
  assign m_axi_wdata  = wq_word[`THM_DW-1:0];
  assign m_axi_wstrb  = wq_word[WORDW-1:`THM_DW];
  assign m_axi_wlast  = wq_word[WORDW];

  // --------------------------------------------------------------------------
  // Response queue
  // --------------------------------------------------------------------------
  reg                  bready_reg;
  wire                 oq_valid;
  wire                 oq_in_ready;
  wire [      OQW-1:0] oq_word;
  wire                 b_fire = m_axi_bvalid && m_axi_bready;
  wire [ `THM_WSW-1:0] b_src = oq_word[`THM_WSW-1:0];
  wire [`THM_CTXW-1:0] b_ctx = oq_word[`THM_WSW+:`THM_CTXW];
  wire [    BLENW-1:0] b_len = oq_word[OQW-1-:BLENW];
  wire                 b_ok = (m_axi_bresp == {`THM_AXI_RESPW{1'b0}});

  // verilator lint_off PINCONNECTEMPTY
  thm_fifo #(
      .WIDTH(OQW),
      .DEPTH(WR_OUTSTANDING),
      .PTRW (OQ_PTRW),
      .CNTW (OQ_CNTW)
  ) u_oq (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(start),
      .s_ready(oq_in_ready),
      .s_data ({pick_len, pick_ctx, pick}),
      .m_valid(oq_valid),
      .m_ready(b_fire),
      .m_data (oq_word),
      .count  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign oq_room      = oq_in_ready;
  assign m_axi_bready = bready_reg && rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg <= 1'b0;
    end else begin
      bready_reg <= 1'b1;
    end
  end

  assign m_chk_flow = (|src_flow) || (fly_reg && !wq_in_ready) || (b_fire && !oq_valid);

  // --------------------------------------------------------------------------
  // Completion reports
  // --------------------------------------------------------------------------
  // A dropped completion beat gets no response, so it is reported as a failed
  // write, after any response of the same cycle.
  reg               done_reg;
  reg               fail_reg;
  reg  [CDROPW-1:0] cdrop_reg;
  wire              b_cpl = b_fire && (b_src == `THM_WS_CPL);
  wire              cdrop_out = !b_cpl && (cdrop_reg != {CDROPW{1'b0}});
  wire              cdrop_in = drop[`THM_WS_CPL];

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg  <= 1'b0;
      fail_reg  <= 1'b0;
      cdrop_reg <= {CDROPW{1'b0}};
    end else begin
      done_reg <= b_cpl && b_ok;
      fail_reg <= (b_cpl && !b_ok) || cdrop_out;
      case ({
        cdrop_in, cdrop_out
      })
        2'b10:   cdrop_reg <= cdrop_reg + 1'b1;
        2'b01:   cdrop_reg <= cdrop_reg - 1'b1;
        default: cdrop_reg <= cdrop_reg;
      endcase
    end
  end

  assign m_cpl_done = done_reg && rst_n;
  assign m_cpl_fail = fail_reg && rst_n;

  // First AW cycle of a completion burst
  reg cpl_aw_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cpl_aw_reg <= 1'b0;
    end else begin
      cpl_aw_reg <= start && (pick == `THM_WS_CPL);
    end
  end

  assign m_cpl_aw = cpl_aw_reg && rst_n;

  // --------------------------------------------------------------------------
  // Context write errors
  // --------------------------------------------------------------------------
  reg [     NCTX-1:0] wev_pend_reg;
  reg [     NCTX-1:0] wev_new;
  reg [     NCTX-1:0] wev_pick;
  reg                 wev_valid_reg;
  reg [`THM_CTXW-1:0] wev_ctx_reg;
  reg [`THM_CTXW-1:0] wev_pick_ctx;

  always @* begin
    wev_new = {NCTX{1'b0}};
    for (i = 0; i < `THM_NWB; i = i + 1) begin
      if (drop[i]) begin
        wev_new[s_wr_ctx[i*`THM_CTXW+:`THM_CTXW]] = 1'b1;
      end
    end
    if (b_fire && (b_src != `THM_WS_CPL) && !b_ok) begin
      wev_new[b_ctx] = 1'b1;
    end
  end

  always @* begin
    wev_pick     = {NCTX{1'b0}};
    wev_pick_ctx = {`THM_CTXW{1'b0}};
    for (i = NCTX - 1; i >= 0; i = i - 1) begin
      if (wev_pend_reg[i]) begin
        wev_pick     = {NCTX{1'b0}};
        wev_pick[i]  = 1'b1;
        wev_pick_ctx = i[`THM_CTXW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wev_pend_reg  <= {NCTX{1'b0}};
      wev_valid_reg <= 1'b0;
    end else begin
      wev_pend_reg  <= (wev_pend_reg & ~wev_pick) | wev_new;
      wev_valid_reg <= |wev_pend_reg;
    end
  end

  always @(posedge clk) begin
    wev_ctx_reg <= wev_pick_ctx;
  end

  assign m_wev_valid = wev_valid_reg && rst_n;
  assign m_wev_ctx   = wev_ctx_reg;

  // --------------------------------------------------------------------------
  // Busy contexts
  // --------------------------------------------------------------------------
  // Beats of MF, LLR and STAT from acceptance to the burst's response.
  reg [BUSYW-1:0] busy_reg [0:NCTX-1];
  reg [ ADDW-1:0] add_beats[0:NCTX-1];

  always @* begin
    for (c = 0; c < NCTX; c = c + 1) begin
      add_beats[c] = {ADDW{1'b0}};
      for (b = 0; b < `THM_NWB; b = b + 1) begin
        if (keep[b] && (s_wr_ctx[b*`THM_CTXW+:`THM_CTXW] == c[`THM_CTXW-1:0])) begin
          add_beats[c] = add_beats[c] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < NCTX; c = c + 1) begin
        busy_reg[c] <= {BUSYW{1'b0}};
      end
    end else begin
      for (c = 0; c < NCTX; c = c + 1) begin
        if (b_fire && (b_src != `THM_WS_CPL) && (b_ctx == c[`THM_CTXW-1:0])) begin
          busy_reg[c] <= busy_reg[c] + {{(BUSYW - ADDW) {1'b0}}, add_beats[c]} -
                         {{(BUSYW - BLENW) {1'b0}}, b_len} - 1'b1;
        end else begin
          busy_reg[c] <= busy_reg[c] + {{(BUSYW - ADDW) {1'b0}}, add_beats[c]};
        end
      end
    end
  end

  genvar x;
  generate
    for (x = 0; x < NCTX; x = x + 1) begin : g_busy
      assign m_ctx_wbusy[x] = (busy_reg[x] != {BUSYW{1'b0}}) || wev_pend_reg[x] ||
                              (wev_valid_reg && (wev_ctx_reg == x));
    end
  endgenerate

endmodule
