// ============================================================================
// thm_top.v : Thyme-MMSE detector top level
// ============================================================================
`include "thm_defs.vh"

module thm_top (
    input wire clk,
    input wire rst_n,

    // Register port
    input  wire [  `THM_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [`THM_AXI_PROTW-1:0] s_axil_awprot,
    input  wire                      s_axil_awvalid,
    output wire                      s_axil_awready,
    input  wire [  `THM_AXIL_DW-1:0] s_axil_wdata,
    input  wire [  `THM_AXIL_SW-1:0] s_axil_wstrb,
    input  wire                      s_axil_wvalid,
    output wire                      s_axil_wready,
    output wire [`THM_AXI_RESPW-1:0] s_axil_bresp,
    output wire                      s_axil_bvalid,
    input  wire                      s_axil_bready,
    input  wire [  `THM_AXIL_AW-1:0] s_axil_araddr,
    input  wire [`THM_AXI_PROTW-1:0] s_axil_arprot,
    input  wire                      s_axil_arvalid,
    output wire                      s_axil_arready,
    output wire [  `THM_AXIL_DW-1:0] s_axil_rdata,
    output wire [`THM_AXI_RESPW-1:0] s_axil_rresp,
    output wire                      s_axil_rvalid,
    input  wire                      s_axil_rready,

    // Memory port
    output wire [       `THM_IDW-1:0] m_axi_awid,
    output wire [        `THM_AW-1:0] m_axi_awaddr,
    output wire [  `THM_AXI_LENW-1:0] m_axi_awlen,
    output wire [ `THM_AXI_SIZEW-1:0] m_axi_awsize,
    output wire [`THM_AXI_BURSTW-1:0] m_axi_awburst,
    output wire [`THM_AXI_CACHEW-1:0] m_axi_awcache,
    output wire [ `THM_AXI_PROTW-1:0] m_axi_awprot,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [        `THM_DW-1:0] m_axi_wdata,
    output wire [        `THM_SW-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [       `THM_IDW-1:0] m_axi_bid,
    input  wire [ `THM_AXI_RESPW-1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output wire [       `THM_IDW-1:0] m_axi_arid,
    output wire [        `THM_AW-1:0] m_axi_araddr,
    output wire [  `THM_AXI_LENW-1:0] m_axi_arlen,
    output wire [ `THM_AXI_SIZEW-1:0] m_axi_arsize,
    output wire [`THM_AXI_BURSTW-1:0] m_axi_arburst,
    output wire [`THM_AXI_CACHEW-1:0] m_axi_arcache,
    output wire [ `THM_AXI_PROTW-1:0] m_axi_arprot,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [       `THM_IDW-1:0] m_axi_rid,
    input  wire [        `THM_DW-1:0] m_axi_rdata,
    input  wire [ `THM_AXI_RESPW-1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    // Interrupt
    output wire irq
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam NRS = `THM_NRS;
  localparam NRD = `THM_NRD;
  localparam NWS = `THM_NWS;
  localparam AW = `THM_AW;
  localparam DW = `THM_DW;
  localparam SW = `THM_SW;
  localparam LENW = `THM_LENW;
  localparam TKW = `THM_TK_W;
  localparam SKW = `THM_SK_W;
  localparam REW = `THM_REW;

  // Parameter sets in array B
  localparam PSETS = 4;

  // Multipliers counted in MBUSY
  localparam MULTS_MFG = 96;
  localparam MULTS_SUB = 96;
  localparam MULTS_LDL = 20;
  localparam MULTS_MAP = 16;
  localparam MULTS_DMP = 8;
  localparam MULTS_PACK = 0;
  localparam MULTS = MULTS_MFG + MULTS_SUB + MULTS_LDL + MULTS_MAP + MULTS_DMP + MULTS_PACK;

  // --------------------------------------------------------------------------
  // Nets between units
  // --------------------------------------------------------------------------
  // Registers and sequencer
  wire                             cfg_enable;
  wire [   `THM_RINGS*`THM_AW-1:0] cfg_rbase;
  wire [`THM_RINGS*`THM_RINGW-1:0] cfg_rsize;
  wire [`THM_RINGS*`THM_RINGW-1:0] cfg_rtail;
  wire [           `THM_RINGS-1:0] cfg_rreset;
  wire [              `THM_AW-1:0] cfg_cbase;
  wire [           `THM_RINGW-1:0] cfg_csize;
  wire [           `THM_RINGW-1:0] cfg_chead;
  wire                             cfg_creset;
  wire [           `THM_RINGS-1:0] cfg_abort;
  wire                             cfg_cpl_hold;
  wire [`THM_RINGS*`THM_RINGW-1:0] st_rhead;
  wire [           `THM_RINGW-1:0] st_ctail;
  wire [           `THM_RINGS-1:0] st_ring_active;
  wire [           `THM_RINGS-1:0] st_abort_busy;
  wire                             st_busy;
  wire                             ev_cpl_ok;
  wire                             ev_cpl_fail;
  wire                             ev_task;

  // DMA read side
  wire [                  NRS-1:0] rcmd_valid;
  wire [                  NRS-1:0] rcmd_ready;
  wire [               NRS*AW-1:0] rcmd_addr;
  wire [             NRS*LENW-1:0] rcmd_len;
  wire [        NRS*`THM_CTXW-1:0] rcmd_ctx;
  wire [                  NRD-1:0] rdat_valid;
  wire [                  NRD-1:0] rdat_ready;
  wire [               NRD*DW-1:0] rdat_data;
  wire [                  NRD-1:0] rdat_err;
  wire [                  NRD-1:0] rdat_last;

  // DMA write side
  wire [                  NWS-1:0] wr_valid;
  wire [                  NWS-1:0] wr_ready;
  wire [               NWS*AW-1:0] wr_addr;
  wire [               NWS*DW-1:0] wr_data;
  wire [               NWS*SW-1:0] wr_strb;
  wire [                  NWS-1:0] wr_last;
  wire [        NWS*`THM_CTXW-1:0] wr_ctx;
  wire                             bnd_valid;
  wire [            `THM_CTXW-1:0] bnd_ctx;
  wire [             `THM_WBW-1:0] bnd_buf;
  wire [                   AW-1:0] bnd_lo;
  wire [                   AW-1:0] bnd_hi;
  wire [                   AW-1:0] cbnd_lo;
  wire [                   AW-1:0] cbnd_hi;
  wire [            `THM_NCTX-1:0] ctx_wbusy;
  wire                             wev_valid;
  wire [            `THM_CTXW-1:0] wev_ctx;
  wire                             rev_valid;
  wire [            `THM_CTXW-1:0] rev_ctx;
  wire                             cpl_done;
  wire                             cpl_fail;
  wire                             cpl_aw;
  wire                             cpl_abort;
  wire [        `THM_DMA_IDSW-1:0] perf_ids;

  // Token path
  wire                             seq_tok_valid;
  wire                             seq_tok_ready;
  wire [                  TKW-1:0] seq_tok_data;
  wire [  `THM_NCTX*`THM_VARW-1:0] floor_data;
  wire                             map_tok_valid;
  wire                             map_tok_ready;
  wire [                  TKW-1:0] map_tok_data;
  wire                             gram_valid;
  wire                             gram_ready;
  wire [           `THM_GRAMW-1:0] gram_data;
  wire                             gram_last;
  wire [                  TKW-1:0] gram_tok;
  wire [              `THM_TW-1:0] gram_n0;
  wire [           `THM_BEXPW-1:0] gram_bexp;
  wire                             var_valid;
  wire                             var_ready;
  wire [           `THM_VARSW-1:0] var_data;
  wire                             par_we;
  wire [           `THM_PSETW-1:0] par_set;
  wire [           `THM_PARAW-1:0] par_addr;
  wire [            `THM_PARW-1:0] par_data;
  wire                             pfree;
  wire                             ldl_tok_valid;
  wire                             ldl_tok_ready;
  wire [                  SKW-1:0] ldl_tok_raw;
  wire                             ldl_tok_cflag;
  reg  [                  SKW-1:0] ldl_tok_data;
  wire                             sub_tok_valid;
  wire                             sub_tok_ready;
  wire [                  SKW-1:0] sub_tok_data;
  wire                             dmp_tok_valid;
  wire                             dmp_tok_ready;
  wire [                  SKW-1:0] dmp_tok_data;

  // Whitening
  wire                             gram_cflag;
  wire [            `THM_RSCW-1:0] gram_rsc;
  wire                             wset_we;
  wire [         `THM_WSET_IW-1:0] wset_set;
  wire [         `THM_WSET_AW-1:0] wset_addr;
  wire [         `THM_WSET_DW-1:0] wset_data;
  wire                             wfree;
  wire                             wh_valid;
  wire                             wh_ready;
  wire [           `THM_HCOLW-1:0] wh_data;
  wire                             wh_last;
  wire                             wslot;
  wire                             wx_valid;
  wire                             wx_ready;
  wire [           `THM_HCOLW-1:0] wx_data;
  wire                             wx_last;
  wire [           `THM_XEXPW-1:0] wx_xexp;
  wire [           `THM_XSATW-1:0] wx_sat;
  wire [              `THM_TW-1:0] wx_n0;
  wire [           `THM_BEXPW-1:0] wx_bexp;
  wire                             wx_flag;

  // Data streams between units
  wire                             seg_wr_valid;
  wire                             seg_wr_ready;
  wire [                  REW-1:0] seg_wr_data;
  wire                             seg_rd_valid;
  wire                             seg_rd_ready;
  wire [                  REW-1:0] seg_rd_data;
  wire                             mu_valid;
  wire                             mu_ready;
  wire [                  REW-1:0] mu_data;
  wire                             x_valid;
  wire                             x_ready;
  wire [                  REW-1:0] x_data;
  wire                             llr_valid;
  wire                             llr_ready;
  wire [           `THM_LLRDW-1:0] llr_data;
  wire [           `THM_LLRCW-1:0] llr_cnt;
  wire                             llr_last;
  wire [            `THM_SATW-1:0] llr_sat;
  wire                             fsat_valid;
  wire                             fsat_ready;
  wire [            `THM_SATW-1:0] fsat_data;
  wire                             ret_valid;
  wire                             ret_ready;
  wire [            `THM_CTXW-1:0] ret_ctx;
  wire                             ret_last;
  wire                             ret_err;
  wire [          `THM_TASKSW-1:0] ret_tasks;
  wire [          `THM_TASKSW-1:0] ret_flagged;
  wire [          `THM_TASKSW-1:0] ret_cov;
  wire [           `THM_JSATW-1:0] ret_llr_sat;
  wire [           `THM_JSATW-1:0] ret_hhy_sat;
  wire [     `THM_NL*`THM_DBW-1:0] ret_sinr;

  // Performance
  wire [        `THM_MFG_MULW-1:0] mul_mfg;
  wire [        `THM_SUB_MULW-1:0] mul_sub;
  wire [        `THM_LDL_MULW-1:0] mul_ldl;
  wire [        `THM_MAP_MULW-1:0] mul_map;
  wire [        `THM_DMP_MULW-1:0] mul_dmp;
  wire [       `THM_PACK_MULW-1:0] mul_pack;
  wire [       `THM_MFG_BUSYW-1:0] lanes_mfg;
  wire [       `THM_SUB_BUSYW-1:0] lanes_sub;
  reg  [            `THM_MULW-1:0] perf_mul_reg;
  reg  [       `THM_MFG_BUSYW-1:0] perf_alanes_reg;
  reg  [       `THM_SUB_BUSYW-1:0] perf_blanes_reg;
  reg  [        `THM_DMA_IDSW-1:0] perf_ids_reg;

  // --------------------------------------------------------------------------
  // Registers and rings
  // --------------------------------------------------------------------------
  thm_regs #(
      .MULTS(MULTS)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq),
      .cfg_enable    (cfg_enable),
      .cfg_rbase     (cfg_rbase),
      .cfg_rsize     (cfg_rsize),
      .cfg_rtail     (cfg_rtail),
      .cfg_rreset    (cfg_rreset),
      .cfg_cbase     (cfg_cbase),
      .cfg_csize     (cfg_csize),
      .cfg_chead     (cfg_chead),
      .cfg_creset    (cfg_creset),
      .cfg_abort     (cfg_abort),
      .cfg_cpl_hold  (cfg_cpl_hold),
      .st_rhead      (st_rhead),
      .st_ctail      (st_ctail),
      .st_ring_active(st_ring_active),
      .st_abort_busy (st_abort_busy),
      .st_busy       (st_busy),
      .ev_cpl_ok     (ev_cpl_ok),
      .ev_cpl_fail   (ev_cpl_fail),
      .ev_task       (ev_task),
      .perf_alanes   (perf_alanes_reg),
      .perf_blanes   (perf_blanes_reg),
      .perf_mul      (perf_mul_reg),
      .perf_ids      (perf_ids_reg)
  );

  // --------------------------------------------------------------------------
  // Task sequencer
  // --------------------------------------------------------------------------
  thm_seq u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_enable    (cfg_enable),
      .cfg_rbase     (cfg_rbase),
      .cfg_rsize     (cfg_rsize),
      .cfg_rtail     (cfg_rtail),
      .cfg_rreset    (cfg_rreset),
      .cfg_cbase     (cfg_cbase),
      .cfg_csize     (cfg_csize),
      .cfg_chead     (cfg_chead),
      .cfg_creset    (cfg_creset),
      .cfg_abort     (cfg_abort),
      .cfg_cpl_hold  (cfg_cpl_hold),
      .st_rhead      (st_rhead),
      .st_ctail      (st_ctail),
      .st_ring_active(st_ring_active),
      .st_abort_busy (st_abort_busy),
      .st_busy       (st_busy),
      .ev_cpl_ok     (ev_cpl_ok),
      .ev_cpl_fail   (ev_cpl_fail),
      .ev_task       (ev_task),
      .m_rcmd_valid  (rcmd_valid),
      .m_rcmd_ready  (rcmd_ready),
      .m_rcmd_addr   (rcmd_addr),
      .m_rcmd_len    (rcmd_len),
      .m_rcmd_ctx    (rcmd_ctx),
      .s_desc_valid  (rdat_valid[`THM_RD_DESC]),
      .s_desc_ready  (rdat_ready[`THM_RD_DESC]),
      .s_desc_data   (rdat_data[`THM_RD_DESC*DW+:DW]),
      .s_desc_err    (rdat_err[`THM_RD_DESC]),
      .s_desc_last   (rdat_last[`THM_RD_DESC]),
      .m_bnd_valid   (bnd_valid),
      .m_bnd_ctx     (bnd_ctx),
      .m_bnd_buf     (bnd_buf),
      .m_bnd_lo      (bnd_lo),
      .m_bnd_hi      (bnd_hi),
      .m_cbnd_lo     (cbnd_lo),
      .m_cbnd_hi     (cbnd_hi),
      .m_cw_valid    (wr_valid[`THM_WS_CPL]),
      .m_cw_ready    (wr_ready[`THM_WS_CPL]),
      .m_cw_addr     (wr_addr[`THM_WS_CPL*AW+:AW]),
      .m_cw_data     (wr_data[`THM_WS_CPL*DW+:DW]),
      .m_cw_strb     (wr_strb[`THM_WS_CPL*SW+:SW]),
      .m_cw_last     (wr_last[`THM_WS_CPL]),
      .m_cw_ctx      (wr_ctx[`THM_WS_CPL*2+:2]),
      .m_cw_abort    (cpl_abort),
      .s_ctx_wbusy   (ctx_wbusy),
      .s_wev_valid   (wev_valid),
      .s_wev_ctx     (wev_ctx),
      .s_rev_valid   (rev_valid),
      .s_rev_ctx     (rev_ctx),
      .s_cpl_done    (cpl_done),
      .s_cpl_fail    (cpl_fail),
      .s_cpl_aw      (cpl_aw),
      .m_tok_valid   (seq_tok_valid),
      .m_tok_ready   (seq_tok_ready),
      .m_tok_data    (seq_tok_data),
      .s_ret_valid   (ret_valid),
      .s_ret_ready   (ret_ready),
      .s_ret_ctx     (ret_ctx),
      .s_ret_last    (ret_last),
      .s_ret_err     (ret_err),
      .s_ret_tasks   (ret_tasks),
      .s_ret_flagged (ret_flagged),
      .s_ret_cov     (ret_cov),
      .s_ret_llr_sat (ret_llr_sat),
      .s_ret_hhy_sat (ret_hhy_sat),
      .s_ret_sinr    (ret_sinr),
      .m_floor       (floor_data)
  );

  // --------------------------------------------------------------------------
  // Soft-symbol mapper
  // --------------------------------------------------------------------------
  thm_map u_map (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_tok_valid (seq_tok_valid),
      .s_tok_ready (seq_tok_ready),
      .s_tok_data  (seq_tok_data),
      .s_floor     (floor_data),
      .m_tok_valid (map_tok_valid),
      .m_tok_ready (map_tok_ready),
      .m_tok_data  (map_tok_data),
      .s_pri1_valid(rdat_valid[`THM_RD_PRI1]),
      .s_pri1_ready(rdat_ready[`THM_RD_PRI1]),
      .s_pri1_data (rdat_data[`THM_RD_PRI1*DW+:DW]),
      .s_pri1_err  (rdat_err[`THM_RD_PRI1]),
      .s_pri1_last (rdat_last[`THM_RD_PRI1]),
      .m_var_valid (var_valid),
      .m_var_ready (var_ready),
      .m_var_data  (var_data),
      .s_pri2_valid(rdat_valid[`THM_RD_PRI2_MU]),
      .s_pri2_ready(rdat_ready[`THM_RD_PRI2_MU]),
      .s_pri2_data (rdat_data[`THM_RD_PRI2_MU*DW+:DW]),
      .s_pri2_err  (rdat_err[`THM_RD_PRI2_MU]),
      .s_pri2_last (rdat_last[`THM_RD_PRI2_MU]),
      .m_mu_valid  (mu_valid),
      .m_mu_ready  (mu_ready),
      .m_mu_data   (mu_data),
      .m_perf_mul  (mul_map)
  );

  // --------------------------------------------------------------------------
  // Matched-filter and Gram array
  // --------------------------------------------------------------------------
  thm_mfg u_mfg (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_tok_valid (map_tok_valid),
      .s_tok_ready (map_tok_ready),
      .s_tok_data  (map_tok_data),
      .s_ch_valid  (rdat_valid[`THM_RD_CHAN]),
      .s_ch_ready  (rdat_ready[`THM_RD_CHAN]),
      .s_ch_data   (rdat_data[`THM_RD_CHAN*DW+:DW]),
      .s_ch_err    (rdat_err[`THM_RD_CHAN]),
      .s_ch_last   (rdat_last[`THM_RD_CHAN]),
      .s_y_valid   (rdat_valid[`THM_RD_Y]),
      .s_y_ready   (rdat_ready[`THM_RD_Y]),
      .s_y_data    (rdat_data[`THM_RD_Y*DW+:DW]),
      .s_y_err     (rdat_err[`THM_RD_Y]),
      .s_y_last    (rdat_last[`THM_RD_Y]),
      .m_gram_valid(gram_valid),
      .m_gram_ready(gram_ready),
      .m_gram_data (gram_data),
      .m_gram_last (gram_last),
      .m_gram_tok  (gram_tok),
      .m_gram_n0   (gram_n0),
      .m_gram_bexp (gram_bexp),
      .m_gram_cflag(gram_cflag),
      .m_gram_rsc  (gram_rsc),
      .m_seg_valid (seg_wr_valid),
      .m_seg_ready (seg_wr_ready),
      .m_seg_data  (seg_wr_data),
      .m_wr_valid  (wr_valid[`THM_WS_MF]),
      .m_wr_ready  (wr_ready[`THM_WS_MF]),
      .m_wr_addr   (wr_addr[`THM_WS_MF*AW+:AW]),
      .m_wr_data   (wr_data[`THM_WS_MF*DW+:DW]),
      .m_wr_strb   (wr_strb[`THM_WS_MF*SW+:SW]),
      .m_wr_last   (wr_last[`THM_WS_MF]),
      .m_wr_ctx    (wr_ctx[`THM_WS_MF*2+:2]),
      .m_fsat_valid(fsat_valid),
      .m_fsat_ready(fsat_ready),
      .m_fsat_data (fsat_data),
      .m_wh_valid  (wh_valid),
      .m_wh_ready  (wh_ready),
      .m_wh_data   (wh_data),
      .m_wh_last   (wh_last),
      .m_wslot     (wslot),
      .s_wx_valid  (wx_valid),
      .s_wx_ready  (wx_ready),
      .s_wx_data   (wx_data),
      .s_wx_last   (wx_last),
      .s_wx_xexp   (wx_xexp),
      .s_wx_sat    (wx_sat),
      .s_wx_n0     (wx_n0),
      .s_wx_bexp   (wx_bexp),
      .s_wx_flag   (wx_flag),
      .m_perf_mul  (mul_mfg),
      .m_perf_lanes(lanes_mfg)
  );

  // --------------------------------------------------------------------------
  // Segment buffer
  // --------------------------------------------------------------------------
  thm_segbuf u_segbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(seg_wr_valid),
      .s_wr_ready(seg_wr_ready),
      .s_wr_data (seg_wr_data),
      .m_rd_valid(seg_rd_valid),
      .m_rd_ready(seg_rd_ready),
      .m_rd_data (seg_rd_data)
  );

  // --------------------------------------------------------------------------
  // LDL unit
  // --------------------------------------------------------------------------
  thm_ldl #(
      .SETS(PSETS)
  ) u_ldl (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_gram_valid(gram_valid),
      .s_gram_ready(gram_ready),
      .s_gram_data (gram_data),
      .s_gram_last (gram_last),
      .s_gram_tok  (gram_tok),
      .s_gram_n0   (gram_n0),
      .s_gram_bexp (gram_bexp),
      .s_var_valid (var_valid),
      .s_var_ready (var_ready),
      .s_var_data  (var_data),
      .m_par_we    (par_we),
      .m_par_set   (par_set),
      .m_par_addr  (par_addr),
      .m_par_data  (par_data),
      .s_pfree     (pfree),
      .m_tok_valid (ldl_tok_valid),
      .m_tok_ready (ldl_tok_ready),
      .m_tok_data  (ldl_tok_raw),
      .s_gram_cflag(gram_cflag),
      .s_gram_rsc  (gram_rsc),
      .m_tok_cflag (ldl_tok_cflag),
      .s_cov_valid (rdat_valid[`THM_RD_COV]),
      .s_cov_ready (rdat_ready[`THM_RD_COV]),
      .s_cov_data  (rdat_data[`THM_RD_COV*DW+:DW]),
      .s_cov_err   (rdat_err[`THM_RD_COV]),
      .s_cov_last  (rdat_last[`THM_RD_COV]),
      .m_wset_we   (wset_we),
      .m_wset_set  (wset_set),
      .m_wset_addr (wset_addr),
      .m_wset_data (wset_data),
      .s_wfree     (wfree),
      .m_perf_mul  (mul_ldl)
  );

  // Covariance flag into the Solve token
  always @(*) begin
    ldl_tok_data                = ldl_tok_raw;
    ldl_tok_data[`THM_SK_CFLAG] = ldl_tok_cflag;
  end

  // --------------------------------------------------------------------------
  // Substitution and cancellation array
  // --------------------------------------------------------------------------
  thm_sub #(
      .SETS(PSETS)
  ) u_sub (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_tok_valid (ldl_tok_valid),
      .s_tok_ready (ldl_tok_ready),
      .s_tok_data  (ldl_tok_data),
      .s_par_we    (par_we),
      .s_par_set   (par_set),
      .s_par_addr  (par_addr),
      .s_par_data  (par_data),
      .m_pfree     (pfree),
      .s_seg_valid (seg_rd_valid),
      .s_seg_ready (seg_rd_ready),
      .s_seg_data  (seg_rd_data),
      .s_hhy_valid (rdat_valid[`THM_RD_HHY]),
      .s_hhy_ready (rdat_ready[`THM_RD_HHY]),
      .s_hhy_data  (rdat_data[`THM_RD_HHY*DW+:DW]),
      .s_hhy_err   (rdat_err[`THM_RD_HHY]),
      .s_hhy_last  (rdat_last[`THM_RD_HHY]),
      .s_mu_valid  (mu_valid),
      .s_mu_ready  (mu_ready),
      .s_mu_data   (mu_data),
      .m_tok_valid (sub_tok_valid),
      .m_tok_ready (sub_tok_ready),
      .m_tok_data  (sub_tok_data),
      .m_x_valid   (x_valid),
      .m_x_ready   (x_ready),
      .m_x_data    (x_data),
      .m_perf_mul  (mul_sub),
      .m_perf_lanes(lanes_sub),
      .s_wset_we   (wset_we),
      .s_wset_set  (wset_set),
      .s_wset_addr (wset_addr),
      .s_wset_data (wset_data),
      .m_wfree     (wfree),
      .s_wh_valid  (wh_valid),
      .s_wh_ready  (wh_ready),
      .s_wh_data   (wh_data),
      .s_wh_last   (wh_last),
      .s_wslot     (wslot),
      .m_wx_valid  (wx_valid),
      .m_wx_ready  (wx_ready),
      .m_wx_data   (wx_data),
      .m_wx_last   (wx_last),
      .m_wx_xexp   (wx_xexp),
      .m_wx_sat    (wx_sat),
      .m_wx_n0     (wx_n0),
      .m_wx_bexp   (wx_bexp),
      .m_wx_flag   (wx_flag)
  );

  // --------------------------------------------------------------------------
  // Max-log demapper
  // --------------------------------------------------------------------------
  thm_dmp u_dmp (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_tok_valid(sub_tok_valid),
      .s_tok_ready(sub_tok_ready),
      .s_tok_data (sub_tok_data),
      .s_x_valid  (x_valid),
      .s_x_ready  (x_ready),
      .s_x_data   (x_data),
      .s_pri_valid(rdat_valid[`THM_RD_PRI2_DMP]),
      .s_pri_ready(rdat_ready[`THM_RD_PRI2_DMP]),
      .s_pri_data (rdat_data[`THM_RD_PRI2_DMP*DW+:DW]),
      .s_pri_err  (rdat_err[`THM_RD_PRI2_DMP]),
      .s_pri_last (rdat_last[`THM_RD_PRI2_DMP]),
      .m_tok_valid(dmp_tok_valid),
      .m_tok_ready(dmp_tok_ready),
      .m_tok_data (dmp_tok_data),
      .m_llr_valid(llr_valid),
      .m_llr_ready(llr_ready),
      .m_llr_data (llr_data),
      .m_llr_cnt  (llr_cnt),
      .m_llr_last (llr_last),
      .m_llr_sat  (llr_sat),
      .m_perf_mul (mul_dmp)
  );

  // --------------------------------------------------------------------------
  // Statistics and output packer
  // --------------------------------------------------------------------------
  thm_pack u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_tok_valid  (dmp_tok_valid),
      .s_tok_ready  (dmp_tok_ready),
      .s_tok_data   (dmp_tok_data),
      .s_llr_valid  (llr_valid),
      .s_llr_ready  (llr_ready),
      .s_llr_data   (llr_data),
      .s_llr_cnt    (llr_cnt),
      .s_llr_last   (llr_last),
      .s_llr_sat    (llr_sat),
      .s_fsat_valid (fsat_valid),
      .s_fsat_ready (fsat_ready),
      .s_fsat_data  (fsat_data),
      .m_wl_valid   (wr_valid[`THM_WS_LLR]),
      .m_wl_ready   (wr_ready[`THM_WS_LLR]),
      .m_wl_addr    (wr_addr[`THM_WS_LLR*AW+:AW]),
      .m_wl_data    (wr_data[`THM_WS_LLR*DW+:DW]),
      .m_wl_strb    (wr_strb[`THM_WS_LLR*SW+:SW]),
      .m_wl_last    (wr_last[`THM_WS_LLR]),
      .m_wl_ctx     (wr_ctx[`THM_WS_LLR*2+:2]),
      .m_ws_valid   (wr_valid[`THM_WS_STAT]),
      .m_ws_ready   (wr_ready[`THM_WS_STAT]),
      .m_ws_addr    (wr_addr[`THM_WS_STAT*AW+:AW]),
      .m_ws_data    (wr_data[`THM_WS_STAT*DW+:DW]),
      .m_ws_strb    (wr_strb[`THM_WS_STAT*SW+:SW]),
      .m_ws_last    (wr_last[`THM_WS_STAT]),
      .m_ws_ctx     (wr_ctx[`THM_WS_STAT*2+:2]),
      .m_ret_valid  (ret_valid),
      .m_ret_ready  (ret_ready),
      .m_ret_ctx    (ret_ctx),
      .m_ret_last   (ret_last),
      .m_ret_err    (ret_err),
      .m_ret_tasks  (ret_tasks),
      .m_ret_flagged(ret_flagged),
      .m_ret_cov    (ret_cov),
      .m_ret_llr_sat(ret_llr_sat),
      .m_ret_hhy_sat(ret_hhy_sat),
      .m_ret_sinr   (ret_sinr),
      .m_perf_mul   (mul_pack)
  );

  // --------------------------------------------------------------------------
  // DMA
  // --------------------------------------------------------------------------
  thm_dma u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .s_rcmd_valid (rcmd_valid),
      .s_rcmd_ready (rcmd_ready),
      .s_rcmd_addr  (rcmd_addr),
      .s_rcmd_len   (rcmd_len),
      .s_rcmd_ctx   (rcmd_ctx),
      .m_rdat_valid (rdat_valid),
      .m_rdat_ready (rdat_ready),
      .m_rdat_data  (rdat_data),
      .m_rdat_err   (rdat_err),
      .m_rdat_last  (rdat_last),
      .s_wr_valid   (wr_valid),
      .s_wr_ready   (wr_ready),
      .s_wr_addr    (wr_addr),
      .s_wr_data    (wr_data),
      .s_wr_strb    (wr_strb),
      .s_wr_last    (wr_last),
      .s_wr_ctx     (wr_ctx),
      .s_bnd_valid  (bnd_valid),
      .s_bnd_ctx    (bnd_ctx),
      .s_bnd_buf    (bnd_buf),
      .s_bnd_lo     (bnd_lo),
      .s_bnd_hi     (bnd_hi),
      .s_cbnd_lo    (cbnd_lo),
      .s_cbnd_hi    (cbnd_hi),
      .m_ctx_wbusy  (ctx_wbusy),
      .m_wev_valid  (wev_valid),
      .m_wev_ctx    (wev_ctx),
      .m_rev_valid  (rev_valid),
      .m_rev_ctx    (rev_ctx),
      .m_cpl_done   (cpl_done),
      .m_cpl_fail   (cpl_fail),
      .m_cpl_aw     (cpl_aw),
      .s_cpl_abort  (cpl_abort),
      .m_perf_ids   (perf_ids)
  );

  // --------------------------------------------------------------------------
  // Performance sums
  // --------------------------------------------------------------------------
  // The counters add these sums one cycle after the work.
  always @(posedge clk) begin
    if (!rst_n) begin
      perf_mul_reg    <= 10'd0;
      perf_alanes_reg <= 6'd0;
      perf_blanes_reg <= 6'd0;
      perf_ids_reg    <= 6'd0;
    end else begin
      perf_mul_reg    <= {2'b00, mul_mfg} + {3'b000, mul_sub} + {5'd0, mul_ldl} +
                         {5'd0, mul_map} + {6'd0, mul_dmp} + {2'b00, mul_pack};
      perf_alanes_reg <= lanes_mfg;
      perf_blanes_reg <= lanes_sub;
      perf_ids_reg <= perf_ids;
    end
  end

  // Protection attributes are not used
  wire unused_prot = ^{s_axil_awprot, s_axil_arprot};

endmodule
