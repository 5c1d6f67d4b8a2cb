// ============================================================================
// tb_reset.sv : control outputs known after reset from unknown state
// ============================================================================
`timescale 1ns/1ps
`include "thm_defs.vh"

module tb_reset;

  localparam int RESET_CYCLES = 16;
  localparam int WATCH_CYCLES = 64;
  localparam int CONTROLS     = 11;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.27 clk = ~clk;

  // Idle inputs
  logic [11:0]  s_axil_awaddr  = '0;
  logic [2:0]   s_axil_awprot  = '0;
  logic         s_axil_awvalid = 1'b0;
  logic [31:0]  s_axil_wdata   = '0;
  logic [3:0]   s_axil_wstrb   = '0;
  logic         s_axil_wvalid  = 1'b0;
  logic         s_axil_bready  = 1'b0;
  logic [11:0]  s_axil_araddr  = '0;
  logic [2:0]   s_axil_arprot  = '0;
  logic         s_axil_arvalid = 1'b0;
  logic         s_axil_rready  = 1'b0;
  logic         m_axi_awready  = 1'b0;
  logic         m_axi_wready   = 1'b0;
  logic [4:0]   m_axi_bid      = '0;
  logic [1:0]   m_axi_bresp    = '0;
  logic         m_axi_bvalid   = 1'b0;
  logic         m_axi_arready  = 1'b0;
  logic [4:0]   m_axi_rid      = '0;
  logic [511:0] m_axi_rdata    = '0;
  logic [1:0]   m_axi_rresp    = '0;
  logic         m_axi_rlast    = 1'b0;
  logic         m_axi_rvalid   = 1'b0;

  // Outputs
  logic         s_axil_awready;
  logic         s_axil_wready;
  logic [1:0]   s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_arready;
  logic [31:0]  s_axil_rdata;
  logic [1:0]   s_axil_rresp;
  logic         s_axil_rvalid;
  logic [4:0]   m_axi_awid;
  logic [39:0]  m_axi_awaddr;
  logic [7:0]   m_axi_awlen;
  logic [2:0]   m_axi_awsize;
  logic [1:0]   m_axi_awburst;
  logic [3:0]   m_axi_awcache;
  logic [2:0]   m_axi_awprot;
  logic         m_axi_awvalid;
  logic [511:0] m_axi_wdata;
  logic [63:0]  m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_bready;
  logic [4:0]   m_axi_arid;
  logic [39:0]  m_axi_araddr;
  logic [7:0]   m_axi_arlen;
  logic [2:0]   m_axi_arsize;
  logic [1:0]   m_axi_arburst;
  logic [3:0]   m_axi_arcache;
  logic [2:0]   m_axi_arprot;
  logic         m_axi_arvalid;
  logic         m_axi_rready;
  logic         irq;

  thm_top u_top (.*);

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  // Valids first, in the order of the names below
  wire [CONTROLS-1:0] controls = {
    irq,
    s_axil_bvalid,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_arvalid,
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    m_axi_bready,
    m_axi_rready
  };

  string names[CONTROLS] = '{
    "m_axi_rready",
    "m_axi_bready",
    "s_axil_arready",
    "s_axil_wready",
    "s_axil_awready",
    "m_axi_arvalid",
    "m_axi_wvalid",
    "m_axi_awvalid",
    "s_axil_rvalid",
    "s_axil_bvalid",
    "irq"
  };

  localparam logic [CONTROLS-1:0] VALIDS = 11'b111_1110_0000;

  int passed = 0;
  int failed = 0;

  task automatic check_known(input string phase, input int cycle);
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(controls[i])) begin
        failed++;
        if (failed <= 20) $display("%s cycle %0d: %s is %b", phase, cycle, names[i], controls[i]);
      end else begin
        passed++;
      end
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int unknown_at_start;

    // The start must be unknown, or the check below proves nothing
    #0.1;
    unknown_at_start = 0;
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(controls[i])) unknown_at_start++;
    end
    $display("%0d of %0d control outputs unknown before the first clock", unknown_at_start, CONTROLS);
    if (unknown_at_start == 0) begin
      failed++;
      $display("the start state is known, so the run does not test reset");
    end

    // Reset held, then every output checked in its last cycle
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    check_known("reset", RESET_CYCLES);
    for (int i = 0; i < CONTROLS; i++) begin
      if (VALIDS[i] && controls[i] !== 1'b0) begin
        failed++;
        $display("reset: %s is %b, expected 0", names[i], controls[i]);
      end
    end

    // Released with idle inputs
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < WATCH_CYCLES; cycle++) begin
      @(negedge clk);
      check_known("after reset", cycle);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_reset: %0d checks failed", failed);
    $finish;
  end

endmodule
