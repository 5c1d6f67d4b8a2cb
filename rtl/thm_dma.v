// ============================================================================
// thm_dma.v : AXI4 manager, seven read streams and four write sources
// ============================================================================
`include "thm_defs.vh"

module thm_dma #(
    parameter DESC_DEPTH     = 16,
    parameter CHAN_DEPTH     = 40,
    parameter Y_DEPTH        = 152,
    parameter PRI1_DEPTH     = 196,
    parameter PRI2_DEPTH     = 196,
    parameter HHY_DEPTH      = 106,
    parameter COV_DEPTH      = 36,
    parameter CMD_DEPTH      = 4,
    parameter Y_CMD_DEPTH    = 12,
    parameter RFIFO_DEPTH    = 3,
    parameter MF_GATHER      = 32,
    parameter LLR_GATHER     = 32,
    parameter STAT_GATHER    = 2,
    parameter CPL_GATHER     = 2,
    parameter WR_OUTSTANDING = 16
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Read commands
    input  wire [          `THM_NRS-1:0] s_rcmd_valid,
    output wire [          `THM_NRS-1:0] s_rcmd_ready,
    input  wire [  `THM_NRS*`THM_AW-1:0] s_rcmd_addr,
    input  wire [`THM_NRS*`THM_LENW-1:0] s_rcmd_len,
    input  wire [`THM_NRS*`THM_CTXW-1:0] s_rcmd_ctx,
    // Readers
    output wire [          `THM_NRD-1:0] m_rdat_valid,
    input  wire [          `THM_NRD-1:0] m_rdat_ready,
    output wire [  `THM_NRD*`THM_DW-1:0] m_rdat_data,
    output wire [          `THM_NRD-1:0] m_rdat_err,
    output wire [          `THM_NRD-1:0] m_rdat_last,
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
    // Reports
    output wire [         `THM_NCTX-1:0] m_ctx_wbusy,
    output wire                          m_wev_valid,
    output wire [         `THM_CTXW-1:0] m_wev_ctx,
    output wire                          m_rev_valid,
    output wire [         `THM_CTXW-1:0] m_rev_ctx,
    output wire                          m_cpl_done,
    output wire                          m_cpl_fail,
    output wire                          m_cpl_aw,
    input  wire                          s_cpl_abort,
    output wire [     `THM_DMA_IDSW-1:0] m_perf_ids,
    // AXI4 write address
    output wire [          `THM_IDW-1:0] m_axi_awid,
    output wire [           `THM_AW-1:0] m_axi_awaddr,
    output wire [     `THM_AXI_LENW-1:0] m_axi_awlen,
    output wire [    `THM_AXI_SIZEW-1:0] m_axi_awsize,
    output wire [   `THM_AXI_BURSTW-1:0] m_axi_awburst,
    output wire [   `THM_AXI_CACHEW-1:0] m_axi_awcache,
    output wire [    `THM_AXI_PROTW-1:0] m_axi_awprot,
    output wire                          m_axi_awvalid,
    input  wire                          m_axi_awready,
    // AXI4 write data
    output wire [           `THM_DW-1:0] m_axi_wdata,
    output wire [           `THM_SW-1:0] m_axi_wstrb,
    output wire                          m_axi_wlast,
    output wire                          m_axi_wvalid,
    input  wire                          m_axi_wready,
    // AXI4 write response
    // Every write carries ID 0, so responses come back in order and BID is
    // not read.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [          `THM_IDW-1:0] m_axi_bid,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [    `THM_AXI_RESPW-1:0] m_axi_bresp,
    input  wire                          m_axi_bvalid,
    output wire                          m_axi_bready,
    // AXI4 read address
    output wire [          `THM_IDW-1:0] m_axi_arid,
    output wire [           `THM_AW-1:0] m_axi_araddr,
    output wire [     `THM_AXI_LENW-1:0] m_axi_arlen,
    output wire [    `THM_AXI_SIZEW-1:0] m_axi_arsize,
    output wire [   `THM_AXI_BURSTW-1:0] m_axi_arburst,
    output wire [   `THM_AXI_CACHEW-1:0] m_axi_arcache,
    output wire [    `THM_AXI_PROTW-1:0] m_axi_arprot,
    output wire                          m_axi_arvalid,
    input  wire                          m_axi_arready,
    // AXI4 read data
    input  wire [          `THM_IDW-1:0] m_axi_rid,
    input  wire [           `THM_DW-1:0] m_axi_rdata,
    input  wire [    `THM_AXI_RESPW-1:0] m_axi_rresp,
    // Only the bound checker looks at RLAST.
    // verilator lint_off UNUSEDSIGNAL
    input  wire                          m_axi_rlast,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                          m_axi_rvalid,
    output wire                          m_axi_rready
);

  // --------------------------------------------------------------------------
  // Fixed AXI fields
  // --------------------------------------------------------------------------
  assign m_axi_awid    = {`THM_IDW{1'b0}};
  assign m_axi_awsize  = 3'd6;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_arsize  = 3'd6;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;

  // --------------------------------------------------------------------------
  // Read side
  // --------------------------------------------------------------------------
  // The chk_ nets are read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  wire chk_overrun;
  wire chk_rfifo_ovf;
  // verilator lint_on UNUSEDSIGNAL

  thm_dma_rd #(
      .DESC_DEPTH (DESC_DEPTH),
      .CHAN_DEPTH (CHAN_DEPTH),
      .Y_DEPTH    (Y_DEPTH),
      .PRI1_DEPTH (PRI1_DEPTH),
      .PRI2_DEPTH (PRI2_DEPTH),
      .HHY_DEPTH  (HHY_DEPTH),
      .COV_DEPTH  (COV_DEPTH),
      .CMD_DEPTH  (CMD_DEPTH),
      .Y_CMD_DEPTH(Y_CMD_DEPTH),
      .RFIFO_DEPTH(RFIFO_DEPTH)
  ) u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rcmd_valid   (s_rcmd_valid),
      .s_rcmd_ready   (s_rcmd_ready),
      .s_rcmd_addr    (s_rcmd_addr),
      .s_rcmd_len     (s_rcmd_len),
      .s_rcmd_ctx     (s_rcmd_ctx),
      .m_rdat_valid   (m_rdat_valid),
      .m_rdat_ready   (m_rdat_ready),
      .m_rdat_data    (m_rdat_data),
      .m_rdat_err     (m_rdat_err),
      .m_rdat_last    (m_rdat_last),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_rev_valid    (m_rev_valid),
      .m_rev_ctx      (m_rev_ctx),
      .m_perf_ids     (m_perf_ids),
      .m_chk_overrun  (chk_overrun),
      .m_chk_rfifo_ovf(chk_rfifo_ovf)
  );

  // --------------------------------------------------------------------------
  // Write side
  // --------------------------------------------------------------------------
  // The chk_ nets are read by the bound checker only.
  // verilator lint_off UNUSEDSIGNAL
  wire [ `THM_WSW-1:0] chk_aw_src;
  wire [`THM_CTXW-1:0] chk_aw_ctx;
  wire                 chk_wflow;
  // verilator lint_on UNUSEDSIGNAL

  thm_dma_wr #(
      .MF_GATHER     (MF_GATHER),
      .LLR_GATHER    (LLR_GATHER),
      .STAT_GATHER   (STAT_GATHER),
      .CPL_GATHER    (CPL_GATHER),
      .WR_OUTSTANDING(WR_OUTSTANDING)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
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
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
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
      .m_ctx_wbusy  (m_ctx_wbusy),
      .m_wev_valid  (m_wev_valid),
      .m_wev_ctx    (m_wev_ctx),
      .m_cpl_done   (m_cpl_done),
      .m_cpl_fail   (m_cpl_fail),
      .m_cpl_aw     (m_cpl_aw),
      .s_cpl_abort  (s_cpl_abort),
      .m_chk_aw_src (chk_aw_src),
      .m_chk_aw_ctx (chk_aw_ctx),
      .m_chk_flow   (chk_wflow)
  );

endmodule
