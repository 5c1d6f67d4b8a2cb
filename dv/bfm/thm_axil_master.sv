// ============================================================================
// thm_axil_master.sv : AXI4-Lite register master tasks
// ============================================================================
`timescale 1ns/1ps

module thm_axil_master #(
  parameter int MAX_DELAY = 3               // random valid and ready delay, cycles
) (
  input  logic        clk,
  input  logic        rst_n,

  output logic [11:0] m_axil_awaddr,
  output logic [2:0]  m_axil_awprot,
  output logic        m_axil_awvalid,
  input  logic        m_axil_awready,
  output logic [31:0] m_axil_wdata,
  output logic [3:0]  m_axil_wstrb,
  output logic        m_axil_wvalid,
  input  logic        m_axil_wready,
  input  logic [1:0]  m_axil_bresp,
  input  logic        m_axil_bvalid,
  output logic        m_axil_bready,
  output logic [11:0] m_axil_araddr,
  output logic [2:0]  m_axil_arprot,
  output logic        m_axil_arvalid,
  input  logic        m_axil_arready,
  input  logic [31:0] m_axil_rdata,
  input  logic [1:0]  m_axil_rresp,
  input  logic        m_axil_rvalid,
  output logic        m_axil_rready
);

  // ==========================================================================
  // State
  // ==========================================================================
  int  max_delay    = MAX_DELAY;
  int  errors       = 0;
  int  timeout      = 2000;
  bit  busy         = 0;
  int  last_wait    = 0;
  int  aw_cycles    = 0;
  int  w_cycles     = 0;
  int  taken_cycles = 0;

  initial begin
    m_axil_awaddr  = '0;
    m_axil_awprot  = '0;
    m_axil_awvalid = 1'b0;
    m_axil_wdata   = '0;
    m_axil_wstrb   = '0;
    m_axil_wvalid  = 1'b0;
    m_axil_bready  = 1'b0;
    m_axil_araddr  = '0;
    m_axil_arprot  = '0;
    m_axil_arvalid = 1'b0;
    m_axil_rready  = 1'b0;
  end

  task automatic set_delay(input int cycles);
    max_delay = cycles;
  endtask

  function automatic int pick_delay();
    return (max_delay <= 0) ? 0 : int'($urandom_range(max_delay, 0));
  endfunction

  task automatic lock();
    while (busy) @(posedge clk);
    busy = 1;
  endtask

  // ==========================================================================
  // Write
  // ==========================================================================
  // Channels are driven with nonblocking assignments after a clock edge and
  // sampled at the next edge, which avoids races with the DUT's flops.
  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
    int aw_delay, w_delay, b_delay;
    lock();
    aw_delay = pick_delay();
    w_delay  = pick_delay();
    b_delay  = pick_delay();
    write_channels(addr, data, strb, aw_delay, w_delay, b_delay);
  endtask

  // For a write that must be taken on a given cycle, the caller reserves the
  // port well ahead and presents the write, with no delays, one cycle early.
  task automatic reserve();
    lock();
  endtask

  task automatic write_reserved(input logic [11:0] addr, input logic [31:0] data);
    write_channels(addr, data, 4'hF, 0, 0, 0);
  endtask

  task automatic write_channels(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                                input int aw_delay, input int w_delay, input int b_delay);
    fork
      begin
        repeat (aw_delay) @(posedge clk);
        m_axil_awaddr  <= addr;
        m_axil_awprot  <= 3'($urandom);
        m_axil_awvalid <= 1'b1;
        wait_ready(0);
        aw_cycles = last_wait;
        m_axil_awvalid <= 1'b0;
      end
      begin
        repeat (w_delay) @(posedge clk);
        m_axil_wdata  <= data;
        m_axil_wstrb  <= strb;
        m_axil_wvalid <= 1'b1;
        wait_ready(1);
        w_cycles = last_wait;
        m_axil_wvalid <= 1'b0;
      end
    join
    taken_cycles = (aw_delay + aw_cycles > w_delay + w_cycles) ? aw_delay + aw_cycles : w_delay + w_cycles;
    repeat (b_delay) @(posedge clk);
    m_axil_bready <= 1'b1;
    wait_ready(2);
    if (m_axil_bresp != 2'b00) begin
      errors++;
      $error("axil write %h: BRESP %0d", addr, m_axil_bresp);
    end
    m_axil_bready <= 1'b0;
    busy = 0;
  endtask

  // ==========================================================================
  // Read
  // ==========================================================================
  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    int ar_delay, r_delay;
    lock();
    ar_delay = pick_delay();
    r_delay  = pick_delay();
    repeat (ar_delay) @(posedge clk);
    m_axil_araddr  <= addr;
    m_axil_arprot  <= 3'($urandom);
    m_axil_arvalid <= 1'b1;
    wait_ready(3);
    m_axil_arvalid <= 1'b0;
    repeat (r_delay) @(posedge clk);
    m_axil_rready <= 1'b1;
    wait_ready(4);
    data = m_axil_rdata;
    if (m_axil_rresp != 2'b00) begin
      errors++;
      $error("axil read %h: RRESP %0d", addr, m_axil_rresp);
    end
    m_axil_rready <= 1'b0;
    busy = 0;
  endtask

  // Both handshakes in one cycle, with no delay, for the access in the
  // first cycle after reset.
  task automatic write_now(input logic [11:0] addr, input logic [31:0] data);
    int saved;
    saved     = max_delay;
    max_delay = 0;
    write(addr, data, 4'hF);
    max_delay = saved;
  endtask

  task automatic read_now(input logic [11:0] addr, output logic [31:0] data);
    int saved;
    saved     = max_delay;
    max_delay = 0;
    read(addr, data);
    max_delay = saved;
  endtask

  // A write and a read presented together with no delay. The cycle in
  // which the write is taken, that of the later of its AW and W handshakes,
  // and the cycle of the AR handshake are returned so that the caller can
  // tell whether both were taken at the same edge.
  task automatic write_and_read(input logic [11:0] waddr, input logic [31:0] wdata, input logic [11:0] raddr,
                                output logic [31:0] rdata, output int wr_at, output int ar_at);
    int aw_at, w_at;
    int n;
    lock();
    n = 0;
    m_axil_awaddr  <= waddr;
    m_axil_awvalid <= 1'b1;
    m_axil_wdata   <= wdata;
    m_axil_wstrb   <= 4'hF;
    m_axil_wvalid  <= 1'b1;
    m_axil_araddr  <= raddr;
    m_axil_arvalid <= 1'b1;
    m_axil_bready  <= 1'b1;
    m_axil_rready  <= 1'b1;
    aw_at = -1;
    w_at  = -1;
    ar_at = -1;
    rdata = '0;
    // The valids set above take effect at the edge, so the loop tests them
    // only after it.
    do begin
      @(posedge clk);
      n++;
      if (m_axil_awvalid && m_axil_awready) begin
        aw_at = n;
        m_axil_awvalid <= 1'b0;
      end
      if (m_axil_wvalid && m_axil_wready) begin
        w_at = n;
        m_axil_wvalid <= 1'b0;
      end
      if (m_axil_arvalid && m_axil_arready) begin
        ar_at = n;
        m_axil_arvalid <= 1'b0;
      end
      if (m_axil_bready && m_axil_bvalid) m_axil_bready <= 1'b0;
      if (m_axil_rready && m_axil_rvalid) begin
        rdata = m_axil_rdata;
        m_axil_rready <= 1'b0;
      end
      if (n > timeout || !rst_n) begin
        errors++;
        $error("axil: write and read of %h and %h did not finish", waddr, raddr);
        abandon();
        break;
      end
    end while (m_axil_awvalid || m_axil_wvalid || m_axil_arvalid || m_axil_bready || m_axil_rready);
    wr_at = (aw_at < 0 || w_at < 0) ? -1 : (aw_at > w_at) ? aw_at : w_at;
    busy = 0;
  endtask

  // Two reads, the second presented as soon as the first is accepted, while
  // RREADY is held low for hold cycles. The responses must come in order.
  task automatic read_pair(input logic [11:0] addr0, input logic [11:0] addr1, input int hold,
                           output logic [31:0] data0, output logic [31:0] data1);
    int n, got;
    lock();
    m_axil_araddr  <= addr0;
    m_axil_arprot  <= 3'($urandom);
    m_axil_arvalid <= 1'b1;
    wait_ready(3);
    m_axil_araddr  <= addr1;
    n     = 0;
    got   = 0;
    data0 = '0;
    data1 = '0;
    while (m_axil_arvalid || got < 2) begin
      @(posedge clk);
      n++;
      if (m_axil_arvalid && m_axil_arready) m_axil_arvalid <= 1'b0;
      if (n == hold) m_axil_rready <= 1'b1;
      if (m_axil_rready && m_axil_rvalid) begin
        if (m_axil_rresp != 2'b00) begin
          errors++;
          $error("axil read %h: RRESP %0d", got == 0 ? addr0 : addr1, m_axil_rresp);
        end
        if (got == 0) data0 = m_axil_rdata;
        else          data1 = m_axil_rdata;
        got++;
        if (got == 2) m_axil_rready <= 1'b0;
      end
      if (n > timeout || !rst_n) begin
        errors++;
        $error("axil: reads of %h and %h did not finish", addr0, addr1);
        abandon();
        break;
      end
    end
    busy = 0;
  endtask

  // Reads both halves of a 64-bit counter, low half first.
  task automatic read64(input logic [11:0] addr, output logic [63:0] data);
    logic [31:0] lo, hi;
    read(addr, lo);
    read(addr + 12'h4, hi);
    data = {hi, lo};
  endtask

  // Waits for the handshake of one channel: 0 AW, 1 W, 2 B, 3 AR, 4 R.
  task automatic wait_ready(input int channel);
    int   n;
    logic seen;
    n = 0;
    do begin
      @(posedge clk);
      n++;
      case (channel)
        0:       seen = m_axil_awready;
        1:       seen = m_axil_wready;
        2:       seen = m_axil_bvalid;
        3:       seen = m_axil_arready;
        default: seen = m_axil_rvalid;
      endcase
      if (!rst_n) break;
      if (n > timeout) begin
        errors++;
        $error("axil: channel %0d had no handshake after %0d cycles", channel, timeout);
        break;
      end
    end while (seen !== 1'b1);
    last_wait = n;
  endtask

  // Drops every valid at once, for a reset in the middle of an access.
  task automatic abandon();
    m_axil_awvalid <= 1'b0;
    m_axil_wvalid  <= 1'b0;
    m_axil_bready  <= 1'b0;
    m_axil_arvalid <= 1'b0;
    m_axil_rready  <= 1'b0;
    busy = 0;
  endtask

endmodule
