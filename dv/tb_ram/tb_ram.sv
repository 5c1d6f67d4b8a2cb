// ============================================================================
// tb_ram.sv : unit testbench of the RAM wrappers
// ============================================================================

// ----------------------------------------------------------------------------
// Single-port wrapper against a scoreboard
// ----------------------------------------------------------------------------
module tb_ram_sp_run #(
    parameter int DEPTH  = 8,
    parameter int WIDTH  = 8,
    parameter int ADDRW  = 3,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output bit   done
);

  logic             en = 1'b0;
  logic             we = 1'b0;
  logic [ADDRW-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] rdata;

  thm_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .ADDRW(ADDRW)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model           [DEPTH];
  int               cycle = 0;
  int               report_left = 5;

  initial begin
    passed = 0;
    failed = 0;
    done   = 1'b0;
  end

  function automatic bit chance(input int pct);
    return int'($urandom_range(0, 99)) < pct;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int b = 0; b < WIDTH; b += 32) word[b+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  // Read data is defined only in the cycle after a read. A four-state
  // simulator must see it unknown in any other cycle, so that a reader which
  // counts on a held word fails. Verilator has no unknown value to check.
  task automatic check_unknown();
`ifndef VERILATOR
    if ($isunknown(rdata)) begin
      passed++;
    end else begin
      failed++;
      if (report_left > 0) begin
        report_left--;
        $error("sp %0dx%0d: read data is known at cycle %0d, after no read", DEPTH, WIDTH, cycle);
      end
    end
`endif
  endtask

  // Inputs change on the falling edge, the wrapper takes them on the rising
  always @(negedge clk) begin
    if (en && !we && !done) begin
      if (rdata === model[addr]) begin
        passed++;
      end else begin
        failed++;
        if (report_left > 0) begin
          report_left--;
          $error("sp %0dx%0d: read data differs at cycle %0d", DEPTH, WIDTH, cycle);
        end
      end
    end else if (!done) begin
      check_unknown();
    end
    if (en && we) begin
      model[addr] = wdata;
    end

    cycle++;
    if (cycle <= DEPTH) begin
      en    = 1'b1;
      we    = 1'b1;
      addr  = ADDRW'(cycle - 1);
      wdata = random_word();
    end else if (cycle <= DEPTH + CYCLES) begin
      en    = chance(70);
      we    = chance(40);
      addr  = ADDRW'($urandom_range(0, DEPTH - 1));
      wdata = random_word();
    end else begin
      en   = 1'b0;
      done = 1'b1;
    end
  end

endmodule

// ----------------------------------------------------------------------------
// One-read one-write wrapper against a scoreboard
// ----------------------------------------------------------------------------
module tb_ram_1r1w_run #(
    parameter int DEPTH  = 8,
    parameter int WIDTH  = 8,
    parameter int ADDRW  = 3,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output bit   done
);

  logic             we = 1'b0;
  logic [ADDRW-1:0] waddr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic             re = 1'b0;
  logic [ADDRW-1:0] raddr = '0;
  logic [WIDTH-1:0] rdata;

  thm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .ADDRW(ADDRW)
  ) u_dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model           [DEPTH];
  int               cycle = 0;
  int               collisions = 0;
  int               report_left = 5;

  initial begin
    passed = 0;
    failed = 0;
    done   = 1'b0;
  end

  function automatic bit chance(input int pct);
    return int'($urandom_range(0, 99)) < pct;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int b = 0; b < WIDTH; b += 32) word[b+:32] = $urandom;
    return word[WIDTH-1:0];
  endfunction

  // Read data is defined only in the cycle after a read. A four-state
  // simulator must see it unknown in any other cycle, so that a reader which
  // counts on a held word fails. Verilator has no unknown value to check.
  task automatic check_unknown();
`ifndef VERILATOR
    if ($isunknown(rdata)) begin
      passed++;
    end else begin
      failed++;
      if (report_left > 0) begin
        report_left--;
        $error("1r1w %0dx%0d: read data is known at cycle %0d, after no read", DEPTH, WIDTH, cycle);
      end
    end
`endif
  endtask

  // A read of the address written at the same edge expects the old word
  always @(negedge clk) begin
    if (re && !done) begin
      if (we && raddr == waddr) begin
        collisions++;
      end
      if (rdata === model[raddr]) begin
        passed++;
      end else begin
        failed++;
        if (report_left > 0) begin
          report_left--;
          $error("1r1w %0dx%0d: read data differs at cycle %0d", DEPTH, WIDTH, cycle);
        end
      end
    end else if (!done) begin
      check_unknown();
    end
    if (we) begin
      model[waddr] = wdata;
    end

    cycle++;
    if (cycle <= DEPTH) begin
      we    = 1'b1;
      waddr = ADDRW'(cycle - 1);
      wdata = random_word();
      re    = 1'b0;
    end else if (cycle <= DEPTH + CYCLES) begin
      we    = chance(50);
      waddr = ADDRW'($urandom_range(0, DEPTH - 1));
      wdata = random_word();
      re    = chance(60);
      raddr = chance(25) ? waddr : ADDRW'($urandom_range(0, DEPTH - 1));
    end else begin
      we   = 1'b0;
      re   = 1'b0;
      done = 1'b1;
      if (collisions == 0) begin
        failed++;
        $error("1r1w %0dx%0d: no read met a write of its address", DEPTH, WIDTH);
      end
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Every configuration of the design
// ----------------------------------------------------------------------------
module tb_ram;

  localparam int RUNS = 15;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  int passed[RUNS];
  int failed[RUNS];
  bit [RUNS-1:0] done;

  // Segment buffer banks
  tb_ram_sp_run #(
      .DEPTH(144),
      .WIDTH(256),
      .ADDRW(8)
  ) u_segbuf (
      .clk   (clk),
      .passed(passed[0]),
      .failed(failed[0]),
      .done  (done[0])
  );

  // Read stream rings, one bank each (descriptors, channel, y, priors, H^H y)
  tb_ram_sp_run #(
      .DEPTH(8),
      .WIDTH(514),
      .ADDRW(3)
  ) u_ring_desc (
      .clk   (clk),
      .passed(passed[1]),
      .failed(failed[1]),
      .done  (done[1])
  );

  tb_ram_sp_run #(
      .DEPTH(20),
      .WIDTH(514),
      .ADDRW(5)
  ) u_ring_chan (
      .clk   (clk),
      .passed(passed[2]),
      .failed(failed[2]),
      .done  (done[2])
  );

  tb_ram_sp_run #(
      .DEPTH(76),
      .WIDTH(514),
      .ADDRW(7)
  ) u_ring_y (
      .clk   (clk),
      .passed(passed[3]),
      .failed(failed[3]),
      .done  (done[3])
  );

  tb_ram_sp_run #(
      .DEPTH(98),
      .WIDTH(514),
      .ADDRW(7)
  ) u_ring_prior (
      .clk   (clk),
      .passed(passed[4]),
      .failed(failed[4]),
      .done  (done[4])
  );

  tb_ram_sp_run #(
      .DEPTH(53),
      .WIDTH(514),
      .ADDRW(6)
  ) u_ring_hhy (
      .clk   (clk),
      .passed(passed[5]),
      .failed(failed[5]),
      .done  (done[5])
  );

  // Write gather buffers (matched filter and LLRs, statistics and completions)
  tb_ram_1r1w_run #(
      .DEPTH(32),
      .WIDTH(576),
      .ADDRW(5)
  ) u_gather (
      .clk   (clk),
      .passed(passed[6]),
      .failed(failed[6]),
      .done  (done[6])
  );

  tb_ram_1r1w_run #(
      .DEPTH(2),
      .WIDTH(576),
      .ADDRW(1)
  ) u_gather_small (
      .clk   (clk),
      .passed(passed[7]),
      .failed(failed[7]),
      .done  (done[7])
  );

  // Macro types that no array of the design picks today: 2048x39, 128x64 and
  // 256x34 alone, 64x25 and 64x28 as tails beside a 64x256 column, the 128x64
  // register file alone and the 32x46 one beside two 64x64 columns
  tb_ram_sp_run #(
      .DEPTH(2048),
      .WIDTH(39),
      .ADDRW(11)
  ) u_pick_2048x39 (
      .clk   (clk),
      .passed(passed[8]),
      .failed(failed[8]),
      .done  (done[8])
  );

  tb_ram_sp_run #(
      .DEPTH(128),
      .WIDTH(64),
      .ADDRW(7)
  ) u_pick_128x64 (
      .clk   (clk),
      .passed(passed[9]),
      .failed(failed[9]),
      .done  (done[9])
  );

  tb_ram_sp_run #(
      .DEPTH(256),
      .WIDTH(34),
      .ADDRW(8)
  ) u_pick_256x34 (
      .clk   (clk),
      .passed(passed[10]),
      .failed(failed[10]),
      .done  (done[10])
  );

  tb_ram_sp_run #(
      .DEPTH(64),
      .WIDTH(281),
      .ADDRW(6)
  ) u_pick_64x25 (
      .clk   (clk),
      .passed(passed[11]),
      .failed(failed[11]),
      .done  (done[11])
  );

  tb_ram_sp_run #(
      .DEPTH(64),
      .WIDTH(284),
      .ADDRW(6)
  ) u_pick_64x28 (
      .clk   (clk),
      .passed(passed[12]),
      .failed(failed[12]),
      .done  (done[12])
  );

  tb_ram_1r1w_run #(
      .DEPTH(128),
      .WIDTH(64),
      .ADDRW(7)
  ) u_pick_rf_128x64 (
      .clk   (clk),
      .passed(passed[13]),
      .failed(failed[13]),
      .done  (done[13])
  );

  tb_ram_1r1w_run #(
      .DEPTH(32),
      .WIDTH(174),
      .ADDRW(5)
  ) u_pick_rf_32x46 (
      .clk   (clk),
      .passed(passed[14]),
      .failed(failed[14]),
      .done  (done[14])
  );

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------
  initial begin
    int passed_sum;
    int failed_sum;

`ifdef THM_RAM_MACROS
    $display("tb_ram: arrays over 4096 bits on macros");
`else
    $display("tb_ram: arrays in flops");
`endif
    wait (&done);
    @(negedge clk);
    passed_sum = 0;
    failed_sum = 0;
    for (int run = 0; run < RUNS; run++) begin
      passed_sum += passed[run];
      failed_sum += failed[run];
    end
    $display("%0d passed, %0d failed", passed_sum, failed_sum);
    $finish;
  end

endmodule
