// ============================================================================
// thm_dma_wr_fv.sv : proof harness of the DMA write bounds
// ============================================================================
`include "thm_defs.vh"

module thm_dma_wr_fv (
    input logic                          clk,
    input logic                          rst_n,
    input logic [          `THM_NWS-1:0] s_wr_valid,
    input logic [       `THM_NWS*16-1:0] s_wr_offset,
    input logic [  `THM_NWS*`THM_SW-1:0] s_wr_strb,
    input logic [          `THM_NWS-1:0] s_wr_last,
    input logic [`THM_NWS*`THM_CTXW-1:0] s_wr_ctx,
    input logic                          s_bnd_valid,
    input logic [         `THM_CTXW-1:0] s_bnd_ctx,
    input logic [          `THM_WBW-1:0] s_bnd_buf,
    input logic [                  15:0] s_bnd_lo_offset,
    input logic [                  15:0] s_bnd_hi_offset,
    input logic                          m_axi_awready,
    input logic                          m_axi_wready,
    input logic [    `THM_AXI_RESPW-1:0] m_axi_bresp,
    input logic                          m_axi_bvalid
);

  localparam NWS = `THM_NWS;
  localparam NWB = `THM_NWB;
  localparam AW = `THM_AW;

  // Every address lies in the lowest 64 KB, which keeps the solver's words
  // short. The completion ring's bounds follow its registers, which are set
  // before the block is enabled, so they are held for the whole proof.
  wire [AW-17:0] window = {(AW - 16) {1'b0}};
  (* anyconst *) wire [15:0] cbnd_lo_offset;
  (* anyconst *) wire [15:0] cbnd_hi_offset;

  wire [NWS*AW-1:0] s_wr_addr;
  wire [    AW-1:0] s_bnd_lo = {window, s_bnd_lo_offset};
  wire [    AW-1:0] s_bnd_hi = {window, s_bnd_hi_offset};
  wire [    AW-1:0] s_cbnd_lo = {window, cbnd_lo_offset};
  wire [    AW-1:0] s_cbnd_hi = {window, cbnd_hi_offset};

  genvar w;
  generate
    for (w = 0; w < NWS; w = w + 1) begin : g_addr
      assign s_wr_addr[w*AW+:AW] = {window, s_wr_offset[w*16+:16]};
    end
  endgenerate

  logic [    NWS-1:0] s_wr_ready;
  logic [     AW-1:0] m_axi_awaddr;
  logic [        7:0] m_axi_awlen;
  logic               m_axi_awvalid;
  logic               m_axi_wlast;
  logic               m_axi_wvalid;
  logic               m_axi_bready;
  logic [        3:0] m_ctx_wbusy;
  logic               m_wev_valid;
  logic [        1:0] m_wev_ctx;
  logic [        1:0] m_chk_aw_src;
  logic [        1:0] m_chk_aw_ctx;
  logic               m_chk_flow;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  thm_dma_wr #(
      .MF_GATHER     (4),
      .LLR_GATHER    (4),
      .STAT_GATHER   (2),
      .CPL_GATHER    (2),
      .WR_OUTSTANDING(4)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_wr_valid   (s_wr_valid),
      .s_wr_ready   (s_wr_ready),
      .s_wr_addr    (s_wr_addr),
      .s_wr_data    ({(NWS * `THM_DW) {1'b0}}),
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
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_ctx_wbusy  (m_ctx_wbusy),
      .m_wev_valid  (m_wev_valid),
      .m_wev_ctx    (m_wev_ctx),
      .m_cpl_done   (),
      .m_cpl_fail   (),
      .m_chk_aw_src (m_chk_aw_src),
      .m_chk_aw_ctx (m_chk_aw_ctx),
      .m_chk_flow   (m_chk_flow)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  logic started = 1'b0;
  logic [4:0] b_due_reg;

  wire  w_done = m_axi_wvalid && m_axi_wready && m_axi_wlast;
  wire  b_fire = m_axi_bvalid && m_axi_bready;

  always @(posedge clk) begin
    if (!rst_n) begin
      started   <= 1'b1;
      b_due_reg <= 5'd0;
    end else begin
      b_due_reg <= b_due_reg + {4'd0, w_done} - {4'd0, b_fire};
    end
  end

  // Sources send 64-byte beats. A response follows only a finished burst.
  // The sequencer sets a buffer's bounds while its context is idle, after
  // the context's last write has been answered and before any new beat.
  integer k;
  always @(*) begin
    if (started && rst_n) begin
      for (k = 0; k < NWS; k = k + 1) begin
        assume (s_wr_addr[k*AW+:6] == 6'd0);
        if (k < NWB) begin
          assume (!(s_bnd_valid && s_wr_valid[k] && s_wr_ctx[k*2+:2] == s_bnd_ctx));
        end
      end
      assume (!m_axi_bvalid || b_due_reg != 5'd0);
      assume (!s_bnd_valid || !m_ctx_wbusy[s_bnd_ctx]);
    end
  end

  // --------------------------------------------------------------------------
  // Bounds as registered
  // --------------------------------------------------------------------------
  logic [AW-1:0] lo_reg[0:3][0:NWB-1];
  logic [AW-1:0] hi_reg[0:3][0:NWB-1];
  integer c;
  integer b;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < 4; c = c + 1) begin
        for (b = 0; b < NWB; b = b + 1) begin
          lo_reg[c][b] <= {AW{1'b0}};
          hi_reg[c][b] <= {AW{1'b0}};
        end
      end
    end else if (s_bnd_valid && s_bnd_buf < NWB) begin
      lo_reg[s_bnd_ctx][s_bnd_buf] <= s_bnd_lo;
      hi_reg[s_bnd_ctx][s_bnd_buf] <= s_bnd_hi;
    end
  end

`ifdef THM_FV_BEATS
  // --------------------------------------------------------------------------
  // Beats against their bounds
  // --------------------------------------------------------------------------
  // A beat belongs in its buffer if it starts below hi, its beat is not
  // below lo's, and every strobed byte lies in [lo, hi). Beats are aligned,
  // so byte i of a beat is at {beat, i}.
  logic [NWS-1:0] beat_ok;
  logic [    3:0] drop_ctx;
  integer         i;

  always @(*) begin
    drop_ctx = 4'd0;
    for (k = 0; k < NWS; k = k + 1) begin
      logic [AW-7:0] beat;
      logic [AW-1:0] lo;
      logic [AW-1:0] hi;
      logic          above_lo;
      logic          at_lo;
      logic          below_hi;
      logic          at_hi;
      beat     = s_wr_addr[k*AW+6+:AW-6];
      lo       = (k == `THM_WS_CPL) ? s_cbnd_lo : lo_reg[s_wr_ctx[k*2+:2]][k];
      hi       = (k == `THM_WS_CPL) ? s_cbnd_hi : hi_reg[s_wr_ctx[k*2+:2]][k];
      above_lo = beat > lo[AW-1:6];
      at_lo    = beat == lo[AW-1:6];
      below_hi = beat < hi[AW-1:6];
      at_hi    = beat == hi[AW-1:6];
      beat_ok[k] = (above_lo || at_lo) && (below_hi || (at_hi && hi[5:0] != 6'd0));
      for (i = 0; i < `THM_SW; i = i + 1) begin
        if (s_wr_strb[k*`THM_SW+i] && !((above_lo || (at_lo && i >= lo[5:0])) &&
                                         (below_hi || (at_hi && i < hi[5:0])))) begin
          beat_ok[k] = 1'b0;
        end
      end
      if (k < NWB && s_wr_valid[k] && s_wr_ready[k] && !beat_ok[k]) begin
        drop_ctx[s_wr_ctx[k*2+:2]] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Marks of dropped beats
  // --------------------------------------------------------------------------
  // A context with a dropped beat stays busy until its write error is
  // reported, so its job cannot complete unmarked.
  logic [3:0] mark_reg;
  integer m;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_reg <= 4'd0;
    end else begin
      for (m = 0; m < 4; m = m + 1) begin
        if (drop_ctx[m]) begin
          mark_reg[m] <= 1'b1;
        end else if (m_wev_valid && m_wev_ctx == m) begin
          mark_reg[m] <= 1'b0;
        end
      end
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  wire [AW-1:0] aw_lo = (m_chk_aw_src == `THM_WS_CPL) ? s_cbnd_lo : lo_reg[m_chk_aw_ctx][m_chk_aw_src];
  wire [AW-1:0] aw_hi = (m_chk_aw_src == `THM_WS_CPL) ? s_cbnd_hi : hi_reg[m_chk_aw_ctx][m_chk_aw_src];
  wire [AW-1:0] aw_last = m_axi_awaddr + {{(AW - 14) {1'b0}}, m_axi_awlen, 6'd0};

`ifdef THM_FV_BEATS
  // The bounds and the error marks are the only state these checks need
  genvar bc;
  genvar bb;
  generate
    for (bc = 0; bc < 4; bc = bc + 1) begin : g_bnd_ctx
      for (bb = 0; bb < NWB; bb = bb + 1) begin : g_bnd_buf
        always @(*) begin
          if (started && rst_n) begin
            i_lo : assert (dut.lo_reg[bc][bb] == lo_reg[bc][bb]);
            i_hi : assert (dut.hi_reg[bc][bb] == hi_reg[bc][bb]);
          end
        end
      end
    end
  endgenerate

  always @(*) begin
    if (started && rst_n) begin
      a_keep_ok : assert ((dut.keep & ~beat_ok) == 0);
      a_drop_bad : assert (dut.drop == (s_wr_valid & s_wr_ready & ~beat_ok));
      a_mark_busy : assert ((mark_reg & ~m_ctx_wbusy) == 0);
      i_mark : assert ((mark_reg & ~(dut.wev_pend_reg | (m_wev_valid ? 4'd1 << m_wev_ctx : 4'd0))) == 0);
    end
  end
`else
  always @(*) begin
    if (started && rst_n) begin
      a_aw_lo : assert (!m_axi_awvalid || m_axi_awaddr[AW-1:6] >= aw_lo[AW-1:6]);
      a_aw_hi : assert (!m_axi_awvalid || aw_last < aw_hi);
      a_aw_4k : assert (!m_axi_awvalid || {1'b0, m_axi_awaddr[11:6]} + m_axi_awlen[6:0] < 7'd64);
      a_flow : assert (!m_chk_flow);
    end
  end
`endif

endmodule
