// ============================================================================
// tb_top_regs.svh : register rules of the interface chapter
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam logic [11:0] RING_REGS [2]     = '{12'h040, 12'h060};
  localparam logic [11:0] OFFSET_BASE_LO    = 12'h000;
  localparam logic [11:0] OFFSET_BASE_HI    = 12'h004;
  localparam logic [11:0] OFFSET_SIZE       = 12'h008;
  localparam logic [11:0] OFFSET_HEAD       = 12'h00C;
  localparam logic [11:0] OFFSET_TAIL       = 12'h010;
  localparam logic [11:0] OFFSET_ABORT      = 12'h014;

  localparam logic [39:0] RULES_RING_BASE [2] = '{40'h00_0001_0000, 40'h00_0001_8000};
  localparam logic [39:0] RULES_RING_SPAN     = 40'h8000;
  localparam logic [39:0] RULES_CPL_BASE      = 40'h00_0002_0000;
  localparam int          RULES_RING_SIZE     = 32;
  localparam int          RULES_RESIZED       = 16;
  localparam int          RULES_CPL_SIZE      = 64;

  localparam int          ERR_DOORBELL      = 32'h2;
  localparam int          ERR_CONFIG        = 32'h4;
  localparam int          STATUS_RING0      = 32'h2;
  localparam int          STATUS_RING1      = 32'h4;

  localparam int          SETTLE_CYCLES     = 8000;
  localparam int          QUIET_CYCLES      = 3000;
  localparam int          RESET_CYCLES      = 4;
  localparam int          TIMER_CYCLES      = 400;
  localparam int          ENTRY_LIMIT       = 30000;

  // The interrupt may follow its cause by a few cycles of pipeline, and the
  // cause is taken at the register port.
  localparam int          TIMER_EARLY       = 4;
  localparam int          TIMER_LATE        = 12;

  // ==========================================================================
  // State
  // ==========================================================================
  logic [39:0]  post_addr    [$];
  logic [511:0] post_beat0   [$];
  logic [511:0] post_beat1   [$];

  int           desc_reads   [2] = '{0, 0};
  logic [39:0]  desc_last    [2];
  int           entry_writes = 0;
  logic [11:0]  rules_aw_q   [$];
  logic [35:0]  rules_w_q    [$];
  longint       head_write_at = -1;
  bit           watch_reset  = 0;
  int           reset_checked = 0;
  bit           irq_before   = 0;

  // ==========================================================================
  // Monitors
  // ==========================================================================
  // Descriptor reads anywhere in a ring's region and entry writes anywhere
  // in the completion region, whatever the sizes programmed
  always @(posedge clk) begin
    logic [11:0] addr;
    logic [35:0] data;
    if (!rst_n) begin
      rules_aw_q.delete();
      rules_w_q.delete();
    end else begin
      if (m_axi_arvalid && m_axi_arready)
        for (int r = 0; r < 2; r++)
          if (m_axi_araddr >= RULES_RING_BASE[r] && m_axi_araddr < RULES_RING_BASE[r] + RULES_RING_SPAN) begin
            desc_reads[r]++;
            desc_last[r] = m_axi_araddr;
          end
      if (m_axi_awvalid && m_axi_awready && m_axi_awaddr >= RULES_CPL_BASE &&
          m_axi_awaddr < RULES_CPL_BASE + 40'(64 * RULES_CPL_SIZE))
        entry_writes++;

      // C_HEAD writes, taken when address and data are both in
      if (s_axil_awvalid && s_axil_awready) rules_aw_q.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) rules_w_q.push_back({s_axil_wstrb, s_axil_wdata});
      while (rules_aw_q.size() != 0 && rules_w_q.size() != 0) begin
        addr = rules_aw_q.pop_front();
        data = rules_w_q.pop_front();
        if (addr == REG_C_HEAD) head_write_at = cycle;
      end
    end
  end

  // Outputs gated by rst_n, sampled in the middle of every cycle of reset
  always @(negedge clk) begin
    if (watch_reset && !rst_n) begin
      reset_checked++;
      if (s_axil_bvalid !== 1'b0 || s_axil_rvalid !== 1'b0)
        fail($sformatf("BVALID %b RVALID %b in reset", s_axil_bvalid, s_axil_rvalid));
      else passed++;
      if (s_axil_awready !== 1'b0 || s_axil_wready !== 1'b0 || s_axil_arready !== 1'b0 ||
          m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || m_axi_arvalid !== 1'b0 ||
          m_axi_bready !== 1'b0 || m_axi_rready !== 1'b0)
        fail($sformatf("in reset AWREADY %b WREADY %b ARREADY %b AWVALID %b WVALID %b ARVALID %b BREADY %b RREADY %b",
                       s_axil_awready, s_axil_wready, s_axil_arready, m_axi_awvalid, m_axi_wvalid, m_axi_arvalid,
                       m_axi_bready, m_axi_rready));
    end
  end

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic read_expect(input logic [11:0] addr, input logic [31:0] want, input logic [31:0] mask,
                             input string what);
    logic [31:0] v;
    u_axil.read(addr, v);
    expect_true((v & mask) == (want & mask),
                $sformatf("%s: register %h reads %h, expected %h under mask %h", what, addr, v, want, mask));
  endtask

  task automatic load_posts(input string path);
    int           fd, count;
    logic [63:0]  addr;
    logic [511:0] beat0, beat1;
    open_vector(path, fd, count);
    if (fd == 0) return;
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h %h %h", addr, beat0, beat1) != 3) begin
        fail($sformatf("%s ends after %0d descriptors", path, i));
        break;
      end
      post_addr.push_back(addr[39:0]);
      post_beat0.push_back(beat0);
      post_beat1.push_back(beat1);
    end
    $fclose(fd);
  endtask

  task automatic post_descriptor(input int number);
    if (number >= post_addr.size()) begin
      fail($sformatf("descriptor %0d is not in top_post.txt", number));
      return;
    end
    u_mem.poke_beat(post_addr[number], post_beat0[number], '1);
    u_mem.poke_beat(post_addr[number] + 40'd64, post_beat1[number], '1);
  endtask

  task automatic program_rings(input bit with_cpl_size);
    program_write(REG_C_BASE_LO, RULES_CPL_BASE[31:0]);
    program_write(REG_C_BASE_HI, 32'(RULES_CPL_BASE[39:32]));
    if (with_cpl_size) program_write(REG_C_SIZE, RULES_CPL_SIZE);
    for (int r = 0; r < 2; r++) begin
      program_write(RING_REGS[r] + OFFSET_BASE_LO, RULES_RING_BASE[r][31:0]);
      program_write(RING_REGS[r] + OFFSET_BASE_HI, 32'(RULES_RING_BASE[r][39:32]));
      program_write(RING_REGS[r] + OFFSET_SIZE, RULES_RING_SIZE);
    end
    program_write(REG_CTRL, 32'h3);
  endtask

  task automatic wait_entries_for(input int count, input string what);
    longint start;
    start = cycle;
    while (cpl_written < count && cycle - start < ENTRY_LIMIT) begin
      @(posedge clk);
      if (irq && !irq_before) irq_events++;
      irq_before = irq;
    end
    expect_true(cpl_written >= count, $sformatf("%s: %0d of %0d entries after %0d cycles", what, cpl_written,
                                                count, ENTRY_LIMIT));
  endtask

  // No descriptor read on the ring and no entry for the given cycles
  task automatic expect_quiet(input int ring, input int cycles, input string what);
    int reads, entries;
    reads   = desc_reads[ring];
    entries = entry_writes;
    repeat (cycles) @(posedge clk);
    expect_true(desc_reads[ring] == reads,
                $sformatf("%s: %0d descriptor reads on ring %0d, the last at %h", what, desc_reads[ring] - reads,
                          ring, desc_last[ring]));
    expect_true(entry_writes == entries, $sformatf("%s: %0d completion entries written", what,
                                                   entry_writes - entries));
  endtask

  task automatic wait_irq(input longint limit, output longint rose);
    rose = -1;
    while (cycle < limit) begin
      @(posedge clk);
      if (irq) begin
        rose = cycle;
        return;
      end
    end
  endtask

  // ==========================================================================
  // Doorbell while C_SIZE is below 2
  // ==========================================================================
  // A size below 2 is refused, and so is a doorbell while C_SIZE is below 2,
  // so no job can wait for an entry that a ring of fewer than two entries
  // never takes.
  task automatic rules_cpl_size_zero();
    program_rings(0);
    read_expect(REG_C_SIZE, 0, '1, "C_SIZE before the doorbell");
    u_axil.write(REG_C_HEAD, 32'h0, 4'hF);
    read_expect(REG_ERR, ERR_CONFIG, '1, "C_HEAD of 0 while C_SIZE is 0");
    u_axil.write(REG_ERR, ERR_CONFIG, 4'hF);

    u_axil.write(REG_C_SIZE, 32'd1, 4'hF);
    read_expect(REG_C_SIZE, 0, '1, "C_SIZE written with 1");
    read_expect(REG_ERR, ERR_CONFIG, '1, "C_SIZE written with 1");
    u_axil.write(REG_ERR, ERR_CONFIG, 4'hF);

    program_write(RING_REGS[0] + OFFSET_TAIL, 32'd1);
    read_expect(RING_REGS[0] + OFFSET_TAIL, 0, 32'hFFFF, "doorbell while C_SIZE is 0");
    read_expect(REG_ERR, ERR_DOORBELL, '1, "doorbell while C_SIZE is 0");
    expect_quiet(0, SETTLE_CYCLES, "doorbell while C_SIZE is 0");
    read_expect(RING_REGS[0] + OFFSET_HEAD, 0, 32'hFFFF, "R0_HEAD after a refused doorbell");
    read_expect(REG_STATUS, 0, STATUS_RING0, "ring 0 idle after a refused doorbell");
    u_axil.write(REG_ERR, ERR_DOORBELL, 4'hF);
    read_expect(REG_ERR, 0, '1, "ERR after it was cleared");
  endtask

  // ==========================================================================
  // Reset with register responses pending
  // ==========================================================================
  // The register master is driven here directly, because its tasks always
  // take their responses.
  task automatic rules_reset();
    bit aw_done, w_done, ar_done, aw_hit, w_hit, ar_hit, b_done, r_done;
    int          n;
    logic [31:0] rdata;

    u_axil.lock();
    u_axil.m_axil_awaddr  <= REG_IRQ_TIMER;
    u_axil.m_axil_wdata   <= 32'h0000_0055;
    u_axil.m_axil_wstrb   <= 4'hF;
    u_axil.m_axil_awvalid <= 1'b1;
    u_axil.m_axil_wvalid  <= 1'b1;
    u_axil.m_axil_araddr  <= REG_ID;
    u_axil.m_axil_arvalid <= 1'b1;
    aw_done = 0;
    w_done  = 0;
    ar_done = 0;
    n       = 0;
    while (!(aw_done && w_done && ar_done) && n < 100) begin
      @(negedge clk);
      aw_hit = u_axil.m_axil_awvalid && s_axil_awready;
      w_hit  = u_axil.m_axil_wvalid && s_axil_wready;
      ar_hit = u_axil.m_axil_arvalid && s_axil_arready;
      @(posedge clk);
      n++;
      if (aw_hit) u_axil.m_axil_awvalid <= 1'b0;
      if (w_hit) u_axil.m_axil_wvalid <= 1'b0;
      if (ar_hit) u_axil.m_axil_arvalid <= 1'b0;
      aw_done |= aw_hit;
      w_done  |= w_hit;
      ar_done |= ar_hit;
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    expect_true(s_axil_bvalid === 1'b1 && s_axil_rvalid === 1'b1,
                $sformatf("no write and read response pending before reset (BVALID %b RVALID %b)", s_axil_bvalid,
                          s_axil_rvalid));

    // Reset, responses still pending
    @(posedge clk);
    reset_checked = 0;
    watch_reset   = 1;
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);

    // A write and a read presented as rst_n rises
    rst_n <= 1'b1;
    u_axil.m_axil_awaddr  <= REG_IRQ_TIMER;
    u_axil.m_axil_wdata   <= 32'h0000_0123;
    u_axil.m_axil_wstrb   <= 4'hF;
    u_axil.m_axil_awvalid <= 1'b1;
    u_axil.m_axil_wvalid  <= 1'b1;
    u_axil.m_axil_araddr  <= REG_IRQ_TIMER;
    u_axil.m_axil_arvalid <= 1'b1;
    u_axil.m_axil_bready  <= 1'b1;
    u_axil.m_axil_rready  <= 1'b1;
    @(negedge clk);
    watch_reset = 0;
    expect_true(reset_checked == RESET_CYCLES, $sformatf("%0d cycles of reset checked, expected %0d", reset_checked,
                                                         RESET_CYCLES));
    expect_true(s_axil_awready === 1'b1 && s_axil_wready === 1'b1,
                $sformatf("write not accepted in the first cycle after reset (AWREADY %b WREADY %b)", s_axil_awready,
                          s_axil_wready));
    expect_true(s_axil_arready === 1'b1,
                $sformatf("read not accepted in the first cycle after reset (ARREADY %b)", s_axil_arready));

    aw_done = 0;
    w_done  = 0;
    ar_done = 0;
    b_done  = 0;
    r_done  = 0;
    rdata   = '0;
    n       = 0;
    while (!(aw_done && w_done && ar_done && b_done && r_done) && n < 100) begin
      if (n > 0) @(negedge clk);
      aw_hit = u_axil.m_axil_awvalid && s_axil_awready;
      w_hit  = u_axil.m_axil_wvalid && s_axil_wready;
      ar_hit = u_axil.m_axil_arvalid && s_axil_arready;
      if (u_axil.m_axil_rready && s_axil_rvalid) begin
        rdata  = s_axil_rdata;
        r_done = 1;
      end
      if (u_axil.m_axil_bready && s_axil_bvalid) b_done = 1;
      @(posedge clk);
      n++;
      if (aw_hit) u_axil.m_axil_awvalid <= 1'b0;
      if (w_hit) u_axil.m_axil_wvalid <= 1'b0;
      if (ar_hit) u_axil.m_axil_arvalid <= 1'b0;
      if (b_done) u_axil.m_axil_bready <= 1'b0;
      if (r_done) u_axil.m_axil_rready <= 1'b0;
      aw_done |= aw_hit;
      w_done  |= w_hit;
      ar_done |= ar_hit;
    end
    u_axil.busy = 0;
    expect_true(b_done && r_done, "no response to the write and read after reset");
    expect_true(rdata == 32'h0000_0123,
                $sformatf("IRQ_TIMER read with its write in the first cycle after reset returns %h", rdata));

    restart_expectations();
    ring_size      = '{default: 0};
    cpl_size       = 0;
    cpl_written    = 0;
    cpl_acked      = 0;
    perf_start     = -1;
    first_doorbell = -1;
    u_axil.write(REG_IRQ_TIMER, 32'h0, 4'hF);
    u_axil.write(REG_IRQ_ENABLE, 32'h3, 4'hF);
    read_expect(REG_ERR, 0, '1, "ERR after reset");
    read_expect(REG_C_SIZE, 0, '1, "C_SIZE after reset");
    read_expect(RING_REGS[0] + OFFSET_HEAD, 0, '1, "R0_HEAD after reset");
  endtask

  // ==========================================================================
  // Job ring resized while idle after use
  // ==========================================================================
  task automatic rules_resize();
    program_write(RING_REGS[0] + OFFSET_TAIL, 32'd2);
    wait_entries_for(2, "ring 0 slots 0 and 1");
    read_expect(RING_REGS[0] + OFFSET_HEAD, 32'd2, 32'hFFFF, "R0_HEAD before the resize");
    read_expect(RING_REGS[0] + OFFSET_TAIL, 32'd2, 32'hFFFF, "R0_TAIL before the resize");

    program_write(RING_REGS[0] + OFFSET_SIZE, RULES_RESIZED);
    read_expect(RING_REGS[0] + OFFSET_HEAD, 0, 32'hFFFF, "R0_HEAD after the resize");
    read_expect(RING_REGS[0] + OFFSET_TAIL, 0, 32'hFFFF, "R0_TAIL after the resize");
    read_expect(RING_REGS[0] + OFFSET_SIZE, RULES_RESIZED, 32'hFFFF, "R0_SIZE after the resize");
    read_expect(REG_ERR, 0, '1, "R0_SIZE written while ring 0 is idle");
    expect_quiet(0, QUIET_CYCLES, "after the resize of ring 0");
    read_expect(REG_STATUS, 0, STATUS_RING0 | 32'h1, "STATUS after the resize");

    post_descriptor(0);
    program_write(RING_REGS[0] + OFFSET_TAIL, 32'd1);
    wait_entries_for(3, "ring 0 slot 0 after the resize");
  endtask

  // ==========================================================================
  // Writes with clear strobes
  // ==========================================================================
  task automatic rules_strobes();
    read_expect(RING_REGS[0] + OFFSET_HEAD, 32'd1, 32'hFFFF, "R0_HEAD before the size write without strobes");
    u_axil.write(RING_REGS[0] + OFFSET_SIZE, 32'd5, 4'b0000);
    read_expect(RING_REGS[0] + OFFSET_SIZE, RULES_RESIZED, 32'hFFFF, "R0_SIZE after a write without strobes");
    read_expect(RING_REGS[0] + OFFSET_HEAD, 0, 32'hFFFF, "R0_HEAD after an R0_SIZE write without strobes");
    read_expect(RING_REGS[0] + OFFSET_TAIL, 0, 32'hFFFF, "R0_TAIL after an R0_SIZE write without strobes");
    read_expect(REG_ERR, 0, '1, "R0_SIZE write without strobes while idle");
    expect_quiet(0, QUIET_CYCLES, "after an R0_SIZE write without strobes");

    // Doorbell on byte 0 alone, other bytes of the data not zero
    post_descriptor(1);
    u_axil.write(RING_REGS[0] + OFFSET_TAIL, 32'hABCD_EF01, 4'b0001);
    read_expect(RING_REGS[0] + OFFSET_TAIL, 32'd1, 32'hFFFF, "doorbell on byte 0");
    read_expect(REG_ERR, 0, '1, "doorbell on byte 0");

    // Checks on the merged value while ring 0 is active
    u_axil.write(RING_REGS[0] + OFFSET_SIZE, 32'h20, 4'b0000);
    read_expect(REG_ERR, ERR_CONFIG, '1, "R0_SIZE write without strobes while active");
    read_expect(RING_REGS[0] + OFFSET_SIZE, RULES_RESIZED, 32'hFFFF, "R0_SIZE write without strobes while active");
    u_axil.write(REG_ERR, ERR_CONFIG, 4'hF);
    u_axil.write(RING_REGS[0] + OFFSET_BASE_LO, 32'h0, 4'b0000);
    read_expect(REG_ERR, ERR_CONFIG, '1, "R0_BASE_LO write without strobes while active");
    read_expect(RING_REGS[0] + OFFSET_BASE_LO, RULES_RING_BASE[0][31:0], '1,
                "R0_BASE_LO write without strobes while active");
    u_axil.write(REG_ERR, ERR_CONFIG, 4'hF);
    u_axil.write(REG_C_SIZE, 32'h10, 4'b0000);
    read_expect(REG_ERR, ERR_CONFIG, '1, "C_SIZE write without strobes while ring 0 is active");
    read_expect(REG_C_SIZE, RULES_CPL_SIZE, 32'hFFFF, "C_SIZE write without strobes while ring 0 is active");
    read_expect(REG_C_TAIL, 32'd3, 32'hFFFF, "C_TAIL after a refused C_SIZE write");
    u_axil.write(REG_ERR, ERR_CONFIG, 4'hF);
    u_axil.write(RING_REGS[0] + OFFSET_TAIL, 32'h0000_0100, 4'b0010);
    read_expect(RING_REGS[0] + OFFSET_TAIL, 32'd1, 32'hFFFF, "doorbell of 0x101 merged from byte 1");
    read_expect(REG_ERR, ERR_DOORBELL, '1, "doorbell of 0x101 merged from byte 1");

    // W1C and abort act on strobed bytes only
    u_axil.write(REG_ERR, 32'hFFFF_FFFF, 4'b0000);
    read_expect(REG_ERR, ERR_DOORBELL, '1, "ERR written with ones and no strobes");
    u_axil.write(REG_ERR, ERR_DOORBELL, 4'hF);
    read_expect(REG_ERR, 0, '1, "ERR cleared");
    u_axil.write(RING_REGS[0] + OFFSET_ABORT, 32'h1, 4'b0000);
    read_expect(RING_REGS[0] + OFFSET_ABORT, 0, 32'h1, "R0_ABORT written with a one and no strobes");
    read_expect(REG_STATUS, STATUS_RING0, STATUS_RING0, "ring 0 still active after the writes without strobes");
    read_expect(REG_C_TAIL, 32'd3, 32'hFFFF, "no entry during the writes without strobes");
    wait_entries_for(4, "ring 0 job rung on byte 0");

    read_expect(REG_IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS.CPL after the entry");
    u_axil.write(REG_IRQ_STATUS, 32'h1, 4'b0000);
    read_expect(REG_IRQ_STATUS, 32'h1, 32'h1, "IRQ_STATUS.CPL written with a one and no strobes");
  endtask

  // ==========================================================================
  // Coalescing timer against refused and unstrobed C_HEAD writes
  // ==========================================================================
  // A refused write must not restart the timer, and a write without strobes
  // is not refused, so it must.
  task automatic rules_timer();
    longint restart, second, rose;
    u_axil.write(REG_IRQ_ENABLE, 32'h1, 4'hF);
    u_axil.write(REG_IRQ_COUNT, 32'hFFFF, 4'hF);
    u_axil.write(REG_IRQ_TIMER, TIMER_CYCLES, 4'hF);
    read_expect(REG_C_HEAD, 0, 32'hFFFF, "C_HEAD before the timer checks");

    // Refused write halfway through the count
    u_axil.write(REG_C_HEAD, 32'd1, 4'hF);
    restart   = head_write_at;
    cpl_acked = 1;
    u_axil.write(REG_IRQ_STATUS, 32'h1, 4'hF);
    repeat (4) @(posedge clk);
    expect_true(!irq, "irq high after IRQ_STATUS.CPL was cleared");
    while (cycle < restart + TIMER_CYCLES / 2) @(posedge clk);
    u_axil.write(REG_C_HEAD, 32'h0000_FFFF, 4'hF);
    wait_irq(restart + 2 * TIMER_CYCLES, rose);
    expect_true(rose >= restart + TIMER_CYCLES - TIMER_EARLY && rose <= restart + TIMER_CYCLES + TIMER_LATE,
                $sformatf("interrupt %0d cycles after the accepted C_HEAD write, with a refused one at %0d, IRQ_TIMER %0d",
                          rose < 0 ? -1 : rose - restart, head_write_at - restart, TIMER_CYCLES));
    $display("timer: interrupt %0d cycles after the last accepted C_HEAD write, refused write ignored",
             rose < 0 ? -1 : rose - restart);
    read_expect(REG_ERR, ERR_CONFIG, '1, "C_HEAD written with 0xffff");
    read_expect(REG_C_HEAD, 32'd1, 32'hFFFF, "C_HEAD after a refused write");
    u_axil.write(REG_ERR, ERR_CONFIG, 4'hF);

    // Write without strobes halfway through the count
    u_axil.write(REG_C_HEAD, 32'd1, 4'hF);
    restart = head_write_at;
    u_axil.write(REG_IRQ_STATUS, 32'h1, 4'hF);
    repeat (4) @(posedge clk);
    expect_true(!irq, "irq high after IRQ_STATUS.CPL was cleared");
    while (cycle < restart + TIMER_CYCLES / 2) @(posedge clk);
    u_axil.write(REG_C_HEAD, 32'h0000_FFFF, 4'b0000);
    second = head_write_at;
    wait_irq(second + 2 * TIMER_CYCLES, rose);
    expect_true(rose >= second + TIMER_CYCLES - TIMER_EARLY && rose <= second + TIMER_CYCLES + TIMER_LATE,
                $sformatf("interrupt %0d cycles after a C_HEAD write without strobes, %0d after the one before, IRQ_TIMER %0d",
                          rose < 0 ? -1 : rose - second, rose < 0 ? -1 : rose - restart, TIMER_CYCLES));
    $display("timer: interrupt %0d cycles after a C_HEAD write without strobes", rose < 0 ? -1 : rose - second);
    read_expect(REG_ERR, 0, '1, "C_HEAD written without strobes");
    read_expect(REG_C_HEAD, 32'd1, 32'hFFFF, "C_HEAD after a write without strobes");

    // Refusal judged on the merged value
    u_axil.write(REG_C_HEAD, 32'h0000_0100, 4'b0010);
    read_expect(REG_ERR, ERR_CONFIG, '1, "C_HEAD of 0x101 merged from byte 1");
    read_expect(REG_C_HEAD, 32'd1, 32'hFFFF, "C_HEAD of 0x101 merged from byte 1");
    u_axil.write(REG_ERR, ERR_CONFIG, 4'hF);

    u_axil.write(REG_IRQ_TIMER, 32'h0, 4'hF);
    u_axil.write(REG_IRQ_COUNT, 32'h1, 4'hF);
    u_axil.write(REG_C_HEAD, 32'd4, 4'hF);
    cpl_acked = 4;
    u_axil.write(REG_IRQ_STATUS, 32'h1, 4'hF);
    u_axil.write(REG_IRQ_ENABLE, 32'h3, 4'hF);
  endtask

  // ==========================================================================
  // C_SIZE written without strobes while both rings are idle
  // ==========================================================================
  task automatic rules_cpl_reset();
    read_expect(REG_C_HEAD, 32'd4, 32'hFFFF, "C_HEAD before the C_SIZE write without strobes");
    read_expect(REG_C_TAIL, 32'd4, 32'hFFFF, "C_TAIL before the C_SIZE write without strobes");
    u_axil.write(REG_C_SIZE, 32'h10, 4'b0000);
    read_expect(REG_C_SIZE, RULES_CPL_SIZE, 32'hFFFF, "C_SIZE after a write without strobes");
    read_expect(REG_C_TAIL, 0, 32'hFFFF, "C_TAIL after a C_SIZE write without strobes");
    read_expect(REG_C_HEAD, 0, 32'hFFFF, "C_HEAD after a C_SIZE write without strobes");
    read_expect(REG_ERR, 0, '1, "C_SIZE write without strobes while idle");
    cpl_written = 0;
    cpl_acked   = 0;
  endtask

  // ==========================================================================
  // ENABLE cleared during an abort
  // ==========================================================================
  // The abort itself is checked by the abort monitor of every case. This
  // step checks that it finishes while ENABLE is clear, and that a
  // descriptor beyond the captured tail then waits for ENABLE.
  task automatic rules_abort_disabled();
    program_write(RING_REGS[1] + OFFSET_TAIL, 32'd4);
    repeat (1500) @(posedge clk);
    expect_true(cpl_written == 0, "ring 1 completed a job before its abort");
    program_write(RING_REGS[1] + OFFSET_ABORT, 32'h1);
    program_write(REG_CTRL, 32'h2);
    read_expect(RING_REGS[1] + OFFSET_ABORT, 32'h1, 32'h1, "abort still running after ENABLE was cleared");
    wait_entries_for(4, "abort of ring 1 with ENABLE clear");
    read_expect(RING_REGS[1] + OFFSET_ABORT, 0, 32'h1, "R1_ABORT after the last captured entry");
    read_expect(RING_REGS[1] + OFFSET_HEAD, 32'd4, 32'hFFFF, "R1_HEAD after the abort");
    read_expect(REG_STATUS, 0, STATUS_RING1, "ring 1 idle after the abort");

    program_write(RING_REGS[1] + OFFSET_TAIL, 32'd5);
    expect_quiet(1, QUIET_CYCLES, "ring 1 rung with ENABLE clear");
    read_expect(RING_REGS[1] + OFFSET_HEAD, 32'd4, 32'hFFFF, "R1_HEAD with ENABLE clear");
    program_write(REG_CTRL, 32'h3);
    wait_entries_for(5, "ring 1 slot 4 after ENABLE was set");
  endtask

  // ==========================================================================
  // Case
  // ==========================================================================
  task automatic reg_rules();
    load_posts({vec_dir, "/top_post.txt"});
    $display("reg_rules: reset with responses pending at cycle %0d", cycle);
    rules_reset();
    $display("reg_rules: doorbell while C_SIZE is below 2 at cycle %0d", cycle);
    rules_cpl_size_zero();
    $display("reg_rules: normal run after C_SIZE is set at cycle %0d", cycle);
    program_rings(1);
    program_write(RING_REGS[0] + OFFSET_TAIL, 32'd1);
    wait_entries_for(1, "ring 0 slot 0 after C_SIZE was set");
    read_expect(REG_ERR, 0, '1, "ERR after the first job");
    $display("reg_rules: ring 0 resized while idle at cycle %0d", cycle);
    rules_resize();
    $display("reg_rules: writes without strobes at cycle %0d", cycle);
    rules_strobes();
    $display("reg_rules: coalescing timer at cycle %0d", cycle);
    rules_timer();
    rules_cpl_reset();
    $display("reg_rules: ENABLE cleared during an abort at cycle %0d", cycle);
    rules_abort_disabled();
  endtask
