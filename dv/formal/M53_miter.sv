// ============================================================================
// M53_miter.sv : register file against its M53 copy
// ============================================================================
`include "thm_defs.vh"

module thm_regs_miter (
    input wire                             clk,
    input wire                             rst_n,
    input wire [`THM_AXIL_AW-1:0]          s_axil_awaddr,
    input wire                             s_axil_awvalid,
    input wire [`THM_AXIL_DW-1:0]          s_axil_wdata,
    input wire [`THM_AXIL_SW-1:0]          s_axil_wstrb,
    input wire                             s_axil_wvalid,
    input wire                             s_axil_bready,
    input wire [`THM_AXIL_AW-1:0]          s_axil_araddr,
    input wire                             s_axil_arvalid,
    input wire                             s_axil_rready,
    input wire [`THM_RINGS*`THM_RINGW-1:0] st_rhead,
    input wire [`THM_RINGW-1:0]            st_ctail,
    input wire [`THM_RINGS-1:0]            st_ring_active,
    input wire [`THM_RINGS-1:0]            st_abort_busy,
    input wire                             st_busy,
    input wire                             ev_cpl_ok,
    input wire                             ev_cpl_fail,
    input wire                             ev_task,
    input wire [`THM_MFG_BUSYW-1:0]        perf_alanes,
    input wire [`THM_SUB_BUSYW-1:0]        perf_blanes,
    input wire [`THM_MULW-1:0]             perf_mul,
    input wire [`THM_DMA_IDSW-1:0]         perf_ids
);

  wire trigger;

  // Both register files with every register but the count test flag among
  // the outputs, and the miter's assertion that all outputs agree
  thm_regs_equiv u_equiv (
      .in_clk           (clk),
      .in_rst_n         (rst_n),
      .in_s_axil_awaddr (s_axil_awaddr),
      .in_s_axil_awvalid(s_axil_awvalid),
      .in_s_axil_wdata  (s_axil_wdata),
      .in_s_axil_wstrb  (s_axil_wstrb),
      .in_s_axil_wvalid (s_axil_wvalid),
      .in_s_axil_bready (s_axil_bready),
      .in_s_axil_araddr (s_axil_araddr),
      .in_s_axil_arvalid(s_axil_arvalid),
      .in_s_axil_rready (s_axil_rready),
      .in_st_rhead      (st_rhead),
      .in_st_ctail      (st_ctail),
      .in_st_ring_active(st_ring_active),
      .in_st_abort_busy (st_abort_busy),
      .in_st_busy       (st_busy),
      .in_ev_cpl_ok     (ev_cpl_ok),
      .in_ev_cpl_fail   (ev_cpl_fail),
      .in_ev_task       (ev_task),
      .in_perf_alanes   (perf_alanes),
      .in_perf_blanes   (perf_blanes),
      .in_perf_mul      (perf_mul),
      .in_perf_ids      (perf_ids),
      .trigger          (trigger)
  );

  // Reset first
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) if (init) assume (!rst_n);

  // The completion writer's tail is a register reset with the block, so it
  // reads zero in the cycle after every reset cycle.
  reg rst_n_past = 1'b0;
  always @(posedge clk) rst_n_past <= rst_n;
  always @(*) if (!init && !rst_n_past) assume (st_ctail == 16'd0);

endmodule
