// ============================================================================
// tb_segbuf.sv : unit testbench of the segment buffer
// ============================================================================
`include "thm_defs.vh"

module tb_segbuf;

  localparam int WATCHDOG = 200000;
  localparam int ENTRIES = 288;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                s_wr_valid;
  logic                s_wr_ready;
  logic [`THM_REW-1:0] s_wr_data;
  logic                m_rd_valid;
  logic                m_rd_ready;
  logic [`THM_REW-1:0] m_rd_data;

  thm_segbuf u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(s_wr_valid),
      .s_wr_ready(s_wr_ready),
      .s_wr_data (s_wr_data),
      .m_rd_valid(m_rd_valid),
      .m_rd_ready(m_rd_ready),
      .m_rd_data (m_rd_data)
  );

  // --------------------------------------------------------------------------
  // Writer, reader and scoreboard
  // --------------------------------------------------------------------------
  logic   [255:0] sent             [$];
  int             valid_pct;
  int             ready_pct;
  int             to_send;
  bit             run;
  int             passed = 0;
  int             failed = 0;
  int             report_left = 20;
  longint         cycle = 0;
  longint         wr_count;
  longint         rd_count;
  longint         conflicts = 0;

  function automatic bit chance(input int pct);
    return int'($urandom_range(0, 99)) < pct;
  endfunction

  function automatic logic [255:0] random_word();
    logic [255:0] word;
    for (int w = 0; w < 256; w += 32) word[w+:32] = $urandom;
    return word;
  endfunction

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (report_left > 0) begin
        report_left--;
        $error("%s at cycle %0d", what, cycle);
      end
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n || !run) begin
      s_wr_valid <= 1'b0;
      m_rd_ready <= 1'b0;
    end else begin
      if (s_wr_valid && s_wr_ready) begin
        sent.push_back(s_wr_data);
        wr_count++;
        to_send--;
      end
      if (!s_wr_valid || s_wr_ready) begin
        s_wr_valid <= (to_send > 0) && chance(valid_pct);
        s_wr_data  <= random_word();
      end

      if (m_rd_valid && m_rd_ready) begin
        rd_count++;
        if (sent.size() == 0) begin
          check(1'b0, "read from an empty buffer");
        end else begin
          check(m_rd_data == sent.pop_front(), "read data");
        end
      end
      m_rd_ready <= chance(ready_pct);
    end
    // Reads delayed by a write to the same bank
    if (rst_n && u_dut.do_write && !u_dut.do_read && u_dut.not_empty && u_dut.rd_claim < 3'd4) begin
      conflicts++;
    end
  end

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  task automatic restart();
    run   = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    sent.delete();
    wr_count = 0;
    rd_count = 0;
    @(negedge clk);
    rst_n = 1'b1;
    run   = 1'b1;
  endtask

  task automatic drain(input string name);
    longint start;
    start     = cycle;
    ready_pct = 100;
    while (to_send > 0 || sent.size() > 0) begin
      @(posedge clk);
      if (cycle - start > longint'(WATCHDOG)) begin
        $error("%s: watchdog with %0d entries unread", name, sent.size());
        failed++;
        return;
      end
    end
    repeat (10) @(posedge clk);
    check(!m_rd_valid, "valid after the last entry");
    $display("%s: %0d entries in %0d cycles", name, wr_count, cycle - start);
  endtask

  int seed;
  longint w0, r0;
  int held;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    run = 1'b0;

    // Random gaps on both sides, reset in the middle
    valid_pct = 60;
    ready_pct = 60;
    to_send = 100000;
    restart();
    repeat ($urandom_range(500, 2000)) @(posedge clk);
    $display("reset with %0d entries held", sent.size());
    restart();
    to_send = 5000;
    repeat (3000) @(posedge clk);
    drain("random gaps");

    // Full ring, no reads until the writer stalls
    restart();
    valid_pct = 100;
    ready_pct = 0;
    to_send   = 400;
    repeat (600) @(posedge clk);
    held = sent.size();
    check(held >= ENTRIES && held <= ENTRIES + 6, "full ring holds 288 entries");
    check(!s_wr_ready, "ready while full");
    $display("full ring took %0d entries", held);
    drain("full ring");

    // Both sides every cycle from a partly filled ring
    restart();
    valid_pct = 100;
    ready_pct = 0;
    to_send   = 1000000;
    repeat (151) @(posedge clk);
    ready_pct = 100;
    repeat (20) @(posedge clk);
    w0 = wr_count;
    r0 = rd_count;
    repeat (2000) @(posedge clk);
    $display("rate: %0d writes and %0d reads in 2000 cycles", wr_count - w0, rd_count - r0);
    check(wr_count - w0 == 2000 && rd_count - r0 == 2000, "one write and one read every cycle");
    to_send = 0;
    drain("rate");

    // Bursty reader against a steady writer
    restart();
    valid_pct = 95;
    to_send   = 20000;
    fork
      begin
        while (to_send > 0) begin
          ready_pct = chance(50) ? 100 : 5;
          repeat ($urandom_range(1, 300)) @(posedge clk);
        end
      end
    join
    drain("bursty reader");

    $display("%0d reads delayed by a write to the same bank", conflicts);
    check(conflicts > 0, "bank conflicts exercised");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_segbuf failed");
    $finish;
  end

  initial begin
    #(2 * 2000000);
    $fatal(1, "global watchdog");
  end

endmodule
