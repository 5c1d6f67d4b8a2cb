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

  localparam logic [11:0] REG_CYCLES_HI     = 12'h104;

  localparam int          ERR_DOORBELL      = 32'h2;
  localparam int          ERR_CONFIG        = 32'h4;
  localparam int          STATUS_RING0      = 32'h2;
  localparam int          STATUS_RING1      = 32'h4;

  localparam int          SETTLE_CYCLES     = 8000;
  localparam int          QUIET_CYCLES      = 3000;
  localparam int          RESET_CYCLES      = 4;
  localparam int          TIMER_CYCLES      = 400;
  localparam int          ENTRY_LIMIT       = 30000;
  localparam int          NO_RISE_CYCLES    = 64;

  // ==========================================================================
  // State
  // ==========================================================================
  logic [39:0]  post_addr    [$];
  logic [511:0] post_beat0   [$];
  logic [511:0] post_beat1   [$];

  int           desc_reads   [2] = '{0, 0};
  logic [39:0]  desc_last    [2];
  int           entry_writes = 0;
  bit           watch_reset  = 0;
  int           reset_checked = 0;
  bit           irq_before   = 0;

  // Port events between edges, for the timing of the interface chapter
  bit           rules_on     = 0;
  longint       rules_wr_at  [logic [11:0]];
  logic [11:0]  rules_aw_addr;
  bit           rules_aw_held = 0;
  bit           rules_w_held  = 0;
  longint       rules_rd_at  = -1;
  longint       rules_entry_at [$];
  bit           rules_irq    [longint];

  // Timing, field reads and threshold steps from top_rules.txt
  int           rules_timing [string];
  logic [11:0]  field_addr   [$];
  logic [31:0]  field_data   [$];
  logic [3:0]   field_strb   [$];
  logic [31:0]  field_want   [$];
  logic [15:0]  count_value  [$];
  bit           count_rise   [$];

  // ==========================================================================
  // Monitors
  // ==========================================================================
  // Descriptor reads anywhere in a ring's region and entry writes anywhere
  // in the completion region, whatever the sizes programmed
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_arvalid && m_axi_arready)
        for (int r = 0; r < 2; r++)
          if (m_axi_araddr >= RULES_RING_BASE[r] && m_axi_araddr < RULES_RING_BASE[r] + RULES_RING_SPAN) begin
            desc_reads[r]++;
            desc_last[r] = m_axi_araddr;
          end
      if (m_axi_awvalid && m_axi_awready && m_axi_awaddr >= RULES_CPL_BASE &&
          m_axi_awaddr < RULES_CPL_BASE + 40'(64 * RULES_CPL_SIZE))
        entry_writes++;
    end
  end

  // Handshakes and irq in the middle of each cycle, so a cycle number is the
  // cycle of the handshake itself. A write is taken with the later of its AW
  // and W handshakes, and its address waits for its data until then.
  always @(negedge clk) begin
    if (!rst_n) begin
      rules_aw_held = 0;
      rules_w_held  = 0;
    end else if (rules_on) begin
      if (s_axil_awvalid && s_axil_awready) begin
        rules_aw_addr = {s_axil_awaddr[11:2], 2'b00};
        rules_aw_held = 1;
      end
      if (s_axil_wvalid && s_axil_wready) rules_w_held = 1;
      if (rules_aw_held && rules_w_held) begin
        rules_wr_at[rules_aw_addr] = cycle;
        rules_aw_held = 0;
        rules_w_held  = 0;
      end
      if (s_axil_arvalid && s_axil_arready) rules_rd_at = cycle;
      if (m_axi_bvalid && m_axi_bready && b_cpl_q.size() != 0 && b_cpl_q[0] && m_axi_bresp == 2'b00)
        rules_entry_at.push_back(cycle);
      rules_irq[cycle] = irq;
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

  // ==========================================================================
  // Timing helpers
  // ==========================================================================
  task automatic load_rules(input string path);
    int          fd, count, value;
    string       kind, name;
    logic [31:0] addr, data, strb, want;
    string       needed [$];
    open_vector(path, fd, count);
    if (fd == 0) return;
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, " %s", kind) != 1) begin
        fail($sformatf("%s ends after %0d lines", path, i));
        break;
      end
      if (kind == "t" && $fscanf(fd, " %s %d", name, value) == 2) rules_timing[name] = value;
      else if (kind == "r" && $fscanf(fd, " %h %h %h %h", addr, data, strb, want) == 4) begin
        field_addr.push_back(addr[11:0]);
        field_data.push_back(data);
        field_strb.push_back(strb[3:0]);
        field_want.push_back(want);
      end else if (kind == "c" && $fscanf(fd, " %h %d", data, value) == 2) begin
        count_value.push_back(data[15:0]);
        count_rise.push_back(value != 0);
      end else begin
        fail($sformatf("%s: line %0d of kind %s cannot be read", path, i + 1, kind));
        break;
      end
    end
    $fclose(fd);
    needed = '{"read_value", "entry_test", "entry_start", "head_start", "count_write", "timer_write", "expiry",
               "status_clear", "perf_clear", "write_response", "read_response"};
    foreach (needed[i])
      if (!rules_timing.exists(needed[i])) begin
        fail($sformatf("%s gives no timing %s", path, needed[i]));
        rules_timing[needed[i]] = 0;
      end
    expect_true(field_addr.size() != 0 && count_value.size() != 0,
                $sformatf("%s holds %0d field rows and %0d threshold steps", path, field_addr.size(),
                          count_value.size()));
  endtask

  task automatic rules_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                             output longint at);
    u_axil.write(addr, data, strb);
    at = rules_wr_at.exists(addr) ? rules_wr_at[addr] : -1;
  endtask

  task automatic rules_read(input logic [11:0] addr, output logic [31:0] data, output longint at);
    u_axil.read(addr, data);
    at = rules_rd_at;
  endtask

  // Returns once the middle of the given cycle has been sampled
  task automatic wait_cycle(input longint at);
    while (cycle <= at) @(posedge clk);
  endtask

  // First cycle from `from` to `last` in which irq changes to the level
  function automatic longint first_edge(input bit level, input longint from, input longint last);
    for (longint c = from; c <= last; c++)
      if (rules_irq.exists(c) && rules_irq.exists(c - 1) && rules_irq[c] == level && rules_irq[c - 1] != level)
        return c;
    return -1;
  endfunction

  function automatic longint first_rise(input longint from, input longint last);
    return first_edge(1'b1, from, last);
  endfunction

  // irq at the other level from a cycle on and changing to the level in
  // exactly the given one
  task automatic expect_edge(input bit level, input longint since, input longint at, input string what);
    longint seen;
    bit     good;
    seen = -1;
    wait_cycle(at);
    good = rules_irq.exists(at) && rules_irq[at] == level;
    for (longint c = since; c < at; c++) if (!rules_irq.exists(c) || rules_irq[c] == level) good = 0;
    if (!good) begin
      wait_cycle(at + NO_RISE_CYCLES);
      seen = first_edge(level, since, at + NO_RISE_CYCLES);
    end
    expect_true(good, $sformatf("%s: irq must be %s from cycle %0d and %s in cycle %0d, it %s %s", what,
                                level ? "low" : "high", since, level ? "rise" : "fall", at, level ? "rose" : "fell",
                                seen < 0 ? "not at all" : $sformatf("in cycle %0d", seen)));
  endtask

  task automatic expect_rise(input longint since, input longint at, input string what);
    expect_edge(1'b1, since, at, what);
  endtask

  task automatic expect_fall(input longint since, input longint at, input string what);
    expect_edge(1'b0, since, at, what);
  endtask

  task automatic expect_low(input longint from, input longint last, input string what);
    longint high;
    wait_cycle(last);
    high = -1;
    for (longint c = last; c >= from; c--) if (!rules_irq.exists(c) || rules_irq[c]) high = c;
    expect_true(high < 0, $sformatf("%s: irq must stay low in cycles %0d to %0d, it is high in cycle %0d", what,
                                    from, last, high));
  endtask

  // Clears IRQ_STATUS.CPL, after which irq must be low
  task automatic clear_cpl(input string what);
    longint at;
    rules_write(REG_IRQ_STATUS, 32'h1, 4'hF, at);
    expect_low(at + rules_timing["status_clear"], at + rules_timing["status_clear"], what);
  endtask

  // First cycle in which the timer, started at a count of zero in cycle
  // start, reaches a value written in cycle written
  function automatic longint expiry_at(input longint start, input int value, input longint written);
    longint compared;
    compared = written + rules_timing["timer_write"];
    return (start + value > compared) ? start + value : compared;
  endfunction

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
  // Fields, counters and ID
  // ==========================================================================
  // Both rings are idle and no job has run since the reset, so every
  // register can take ones. The writes leave bases and sizes that the rings
  // are then programmed over.
  task automatic rules_fields();
    logic [31:0] earlier, later;
    longint      first, second, cleared, at;

    // PERF_CLEAR without and with the strobe of byte 0
    read_expect(REG_CTRL, 32'h3, '1, "CTRL before the counter checks");
    rules_read(REG_CYCLES_LO, earlier, first);
    rules_write(REG_CTRL, 32'hFFFF_FFFF, 4'b1110, at);
    rules_read(REG_CYCLES_LO, later, second);
    expect_true(longint'(later - earlier) == second - first,
                $sformatf("CYCLES advanced by %0d between reads %0d cycles apart, across a PERF_CLEAR write without its strobe",
                          later - earlier, second - first));
    read_expect(REG_CTRL, 32'h3, '1, "CTRL after ones written without the strobe of byte 0");
    rules_write(REG_CTRL, 32'h0000_0007, 4'b0001, cleared);
    rules_read(REG_CYCLES_LO, later, second);
    expect_true(longint'(later) == second + rules_timing["read_value"] - cleared - rules_timing["perf_clear"],
                $sformatf("CYCLES reads %0d %0d cycles after the PERF_CLEAR write, expected %0d", later,
                          second - cleared, second + rules_timing["read_value"] - cleared - rules_timing["perf_clear"]));
    read_expect(REG_CYCLES_HI, 0, '1, "CYCLES_HI after PERF_CLEAR");
    read_expect(REG_TASKS, 0, '1, "TASKS after PERF_CLEAR");
    read_expect(REG_CTRL, 32'h3, '1, "CTRL after PERF_CLEAR");
    $display("fields: CYCLES %0d in a read %0d cycles after PERF_CLEAR", later, second - cleared);

    // Ones in every register of the map
    foreach (field_addr[i]) begin
      rules_write(field_addr[i], field_data[i], field_strb[i], at);
      if (field_addr[i] == REG_CTRL) perf_start = at + rules_timing["perf_clear"];
      read_expect(field_addr[i], field_want[i], '1, $sformatf("register %h written with %h", field_addr[i],
                                                               field_data[i]));
    end
    read_expect(REG_ERR, 0, '1, "ERR after ones in every register");
    read_expect(REG_ID, ID_VALUE, '1, "ID after ones in every register");
    u_axil.write(REG_IRQ_TIMER, 32'h0, 4'hF);
    u_axil.write(REG_IRQ_COUNT, 32'h1, 4'hF);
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
    longint restart, second, refused, at, rose;
    u_axil.write(REG_IRQ_ENABLE, 32'h1, 4'hF);
    u_axil.write(REG_IRQ_COUNT, 32'hFFFF, 4'hF);
    u_axil.write(REG_IRQ_TIMER, TIMER_CYCLES, 4'hF);
    read_expect(REG_C_HEAD, 0, 32'hFFFF, "C_HEAD before the timer checks");

    // Refused write halfway through the count
    rules_write(REG_C_HEAD, 32'd1, 4'hF, restart);
    cpl_acked = 1;
    clear_cpl("IRQ_STATUS.CPL cleared before the refused C_HEAD write");
    wait_cycle(restart + TIMER_CYCLES / 2);
    rules_write(REG_C_HEAD, 32'h0000_FFFF, 4'hF, refused);
    rose = restart + rules_timing["head_start"] + TIMER_CYCLES + rules_timing["expiry"];
    expect_rise(refused, rose, $sformatf("timer of %0d started by C_HEAD at %0d, refused C_HEAD write at %0d",
                                         TIMER_CYCLES, restart, refused));
    $display("timer: interrupt %0d cycles after the last accepted C_HEAD write, refused write ignored",
             first_rise(refused, rose + NO_RISE_CYCLES) - restart);
    read_expect(REG_ERR, ERR_CONFIG, '1, "C_HEAD written with 0xffff");
    read_expect(REG_C_HEAD, 32'd1, 32'hFFFF, "C_HEAD after a refused write");
    u_axil.write(REG_ERR, ERR_CONFIG, 4'hF);

    // Write without strobes halfway through the count
    rules_write(REG_C_HEAD, 32'd1, 4'hF, restart);
    clear_cpl("IRQ_STATUS.CPL cleared before the C_HEAD write without strobes");
    wait_cycle(restart + TIMER_CYCLES / 2);
    rules_write(REG_C_HEAD, 32'h0000_FFFF, 4'b0000, second);
    rose = second + rules_timing["head_start"] + TIMER_CYCLES + rules_timing["expiry"];
    expect_rise(second, rose, $sformatf("timer of %0d restarted by a C_HEAD write without strobes at %0d",
                                         TIMER_CYCLES, second));
    $display("timer: interrupt %0d cycles after a C_HEAD write without strobes",
             first_rise(second, rose + NO_RISE_CYCLES) - second);
    read_expect(REG_ERR, 0, '1, "C_HEAD written without strobes");
    read_expect(REG_C_HEAD, 32'd1, 32'hFFFF, "C_HEAD after a write without strobes");

    // Refusal judged on the merged value
    u_axil.write(REG_C_HEAD, 32'h0000_0100, 4'b0010);
    read_expect(REG_ERR, ERR_CONFIG, '1, "C_HEAD of 0x101 merged from byte 1");
    read_expect(REG_C_HEAD, 32'd1, 32'hFFFF, "C_HEAD of 0x101 merged from byte 1");
    u_axil.write(REG_ERR, ERR_CONFIG, 4'hF);

    rules_coalescing();
    rules_split();

    u_axil.write(REG_IRQ_TIMER, 32'h0, 4'hF);
    u_axil.write(REG_IRQ_COUNT, 32'h1, 4'hF);
    u_axil.write(REG_C_HEAD, 32'd4, 4'hF);
    cpl_acked = 4;
    u_axil.write(REG_IRQ_STATUS, 32'h1, 4'hF);
    u_axil.write(REG_IRQ_ENABLE, 32'h3, 4'hF);
  endtask

  // ==========================================================================
  // IRQ_COUNT and IRQ_TIMER written while completions wait
  // ==========================================================================
  // Three entries wait. Each threshold step sets IRQ_STATUS.CPL or not as
  // top_rules.txt says, and each timeout written while the timer runs takes
  // effect from the next cycle.
  task automatic rules_coalescing();
    longint at, start, written, rose;
    read_expect(REG_C_TAIL, 32'd4, 32'hFFFF, "C_TAIL before the threshold steps");
    read_expect(REG_C_HEAD, 32'd1, 32'hFFFF, "C_HEAD before the threshold steps");
    u_axil.write(REG_IRQ_TIMER, 32'h0, 4'hF);
    clear_cpl("IRQ_STATUS.CPL cleared before the threshold steps");

    // Threshold written over the waiting count
    foreach (count_value[i]) begin
      rules_write(REG_IRQ_COUNT, 32'(count_value[i]), 4'hF, at);
      if (count_rise[i]) begin
        expect_rise(at, at + rules_timing["count_write"], $sformatf("IRQ_COUNT of %0d written over 3 waiting entries",
                                                                   count_value[i]));
        clear_cpl($sformatf("IRQ_STATUS.CPL cleared after IRQ_COUNT of %0d", count_value[i]));
      end else begin
        expect_low(at, at + NO_RISE_CYCLES, $sformatf("IRQ_COUNT of %0d written over 3 waiting entries",
                                                      count_value[i]));
      end
    end

    // Lowered below the running count, then no second expiry
    rules_write(REG_C_HEAD, 32'd1, 4'hF, at);
    start = at + rules_timing["head_start"];
    wait_cycle(start + 100);
    rules_write(REG_IRQ_TIMER, 32'd50, 4'hF, written);
    rose = expiry_at(start, 50, written) + rules_timing["expiry"];
    expect_rise(at, rose, $sformatf("IRQ_TIMER of 50 written at count %0d", written - start));
    clear_cpl("IRQ_STATUS.CPL cleared after the timer expired");
    rules_write(REG_IRQ_TIMER, 32'd20, 4'hF, written);
    expect_low(written, written + NO_RISE_CYCLES, "IRQ_TIMER of 20 written after the timer expired");

    // Raised above the running count
    u_axil.write(REG_IRQ_TIMER, 32'd300, 4'hF);
    rules_write(REG_C_HEAD, 32'd1, 4'hF, at);
    start = at + rules_timing["head_start"];
    wait_cycle(start + 100);
    rules_write(REG_IRQ_TIMER, 32'd150, 4'hF, written);
    rose = expiry_at(start, 150, written) + rules_timing["expiry"];
    expect_rise(at, rose, $sformatf("IRQ_TIMER of 150 written at count %0d, after 300", written - start));
    clear_cpl("IRQ_STATUS.CPL cleared after the timer expired at 150");

    // Zero stops the timer, and a value below the count then expires it
    u_axil.write(REG_IRQ_TIMER, 32'd300, 4'hF);
    rules_write(REG_C_HEAD, 32'd1, 4'hF, at);
    start = at + rules_timing["head_start"];
    wait_cycle(start + 100);
    u_axil.write(REG_IRQ_TIMER, 32'd0, 4'hF);
    expect_low(at, start + 400, "IRQ_TIMER of 0 written at a count of about 100");
    rules_write(REG_IRQ_TIMER, 32'd100, 4'hF, written);
    rose = expiry_at(start, 100, written) + rules_timing["expiry"];
    expect_rise(at, rose, $sformatf("IRQ_TIMER of 100 written at count %0d, after 0", written - start));
    $display("coalescing: %0d threshold steps and four timeout writes checked", count_value.size());
    clear_cpl("IRQ_STATUS.CPL cleared after the timeout writes");
  endtask

  // ==========================================================================
  // Address and data of a write apart
  // ==========================================================================
  // A round drives the port itself and presents nothing in its first cycle.
  // The first write then presents its address and data on steps of their
  // own. A second write, to IRQ_TIMER, waits behind it on each channel from
  // the step after that channel's first handshake, so it must be accepted
  // only in the cycle after the first response. A read of IRQ_TIMER can be
  // presented on a step of its own. BREADY and RREADY stay high.
  localparam int SPLIT_LIMIT = 64;
  localparam int SPLIT_LAGS  = 4;

  localparam int AXIL_AWREADY = 0;
  localparam int AXIL_WREADY  = 1;
  localparam int AXIL_ARREADY = 2;
  localparam int AXIL_BVALID  = 3;
  localparam int AXIL_RVALID  = 4;

  function automatic string level(input bit value);
    return value ? "high" : "low";
  endfunction

  task automatic split_round(input string what, input logic [11:0] addr, input logic [31:0] data, input int aw_step,
                             input int w_step, input logic [31:0] queued, input int ar_step, output longint first,
                             output longint taken, output longint ar_at, output logic [31:0] rdata);
    int     aw_at [2], w_at [2], aw_n, w_n, read_at, responses, replies, steps, last, miss;
    int     want_aw [2], want_w [2], want_b [2], want_r;
    bit     seen [5][SPLIT_LIMIT];
    bit     want [5][SPLIT_LIMIT];
    string  names [5];
    string  cause [5];
    longint start;

    // Cycles of the chapter, in steps from the first
    want_aw[0] = aw_step;
    want_w[0]  = w_step;
    want_b[0]  = ((aw_step > w_step) ? aw_step : w_step) + rules_timing["write_response"];
    want_aw[1] = want_b[0] + 1;
    want_w[1]  = want_b[0] + 1;
    want_b[1]  = want_b[0] + 1 + rules_timing["write_response"];
    want_r     = ar_step + rules_timing["read_response"];
    last       = ((ar_step >= 0 && want_r > want_b[1]) ? want_r : want_b[1]) + 2;
    for (int s = 0; s < SPLIT_LIMIT; s++) begin
      want[AXIL_AWREADY][s] = !((s > want_aw[0] && s <= want_b[0]) || (s > want_aw[1] && s <= want_b[1]));
      want[AXIL_WREADY][s]  = !((s > want_w[0] && s <= want_b[0]) || (s > want_w[1] && s <= want_b[1]));
      want[AXIL_ARREADY][s] = !(ar_step >= 0 && s > ar_step && s <= want_r);
      want[AXIL_BVALID][s]  = s == want_b[0] || s == want_b[1];
      want[AXIL_RVALID][s]  = ar_step >= 0 && s == want_r;
    end

    // Drive after each edge and sample in the middle of the cycle
    aw_at     = '{-1, -1};
    w_at      = '{-1, -1};
    aw_n      = 0;
    w_n       = 0;
    read_at   = -1;
    responses = 0;
    replies   = 0;
    rdata     = '0;
    start     = -1;
    u_axil.lock();
    @(posedge clk);
    for (steps = 0; steps < SPLIT_LIMIT; ) begin
      u_axil.m_axil_awaddr  <= (aw_n == 0) ? addr : REG_IRQ_TIMER;
      u_axil.m_axil_awvalid <= (aw_n == 0 && steps >= aw_step) || aw_n == 1;
      u_axil.m_axil_wdata   <= (w_n == 0) ? data : queued;
      u_axil.m_axil_wstrb   <= 4'hF;
      u_axil.m_axil_wvalid  <= (w_n == 0 && steps >= w_step) || w_n == 1;
      u_axil.m_axil_araddr  <= REG_IRQ_TIMER;
      u_axil.m_axil_arvalid <= ar_step >= 0 && read_at < 0 && steps >= ar_step;
      u_axil.m_axil_bready  <= 1'b1;
      u_axil.m_axil_rready  <= 1'b1;

      @(negedge clk);
      if (steps == 0) start = cycle;
      seen[AXIL_AWREADY][steps] = s_axil_awready;
      seen[AXIL_WREADY][steps]  = s_axil_wready;
      seen[AXIL_ARREADY][steps] = s_axil_arready;
      seen[AXIL_BVALID][steps]  = s_axil_bvalid;
      seen[AXIL_RVALID][steps]  = s_axil_rvalid;
      if (u_axil.m_axil_awvalid && s_axil_awready && aw_n < 2) aw_at[aw_n++] = steps;
      if (u_axil.m_axil_wvalid && s_axil_wready && w_n < 2) w_at[w_n++] = steps;
      if (u_axil.m_axil_arvalid && s_axil_arready && read_at < 0) read_at = steps;
      if (s_axil_bvalid) responses++;
      if (s_axil_rvalid) begin
        if (replies == 0) rdata = s_axil_rdata;
        replies++;
      end
      @(posedge clk);
      steps++;
      if (steps >= last && aw_n == 2 && w_n == 2 && responses >= 2 && (ar_step < 0 || replies > 0)) break;
    end
    u_axil.abandon();
    expect_true(aw_n == 2 && w_n == 2 && responses >= 2 && (ar_step < 0 || replies > 0),
                $sformatf("%s: %0d addresses, %0d data, %0d write and %0d read responses after %0d cycles", what,
                          aw_n, w_n, responses, replies, steps));

    // Handshakes
    expect_true(aw_at[0] == want_aw[0], $sformatf("%s: address accepted in cycle %0d, expected %0d", what,
                                                  start + aw_at[0], start + want_aw[0]));
    expect_true(w_at[0] == want_w[0], $sformatf("%s: data accepted in cycle %0d, expected %0d", what,
                                                start + w_at[0], start + want_w[0]));
    expect_true(aw_at[1] == want_aw[1], $sformatf("%s: next address, waiting, accepted in cycle %0d, expected %0d",
                                                  what, start + aw_at[1], start + want_aw[1]));
    expect_true(w_at[1] == want_w[1], $sformatf("%s: next data, waiting, accepted in cycle %0d, expected %0d",
                                                what, start + w_at[1], start + want_w[1]));
    if (ar_step >= 0)
      expect_true(read_at == ar_step, $sformatf("%s: read accepted in cycle %0d, expected %0d", what,
                                                start + read_at, start + ar_step));

    // Readys and responses in every cycle of the round
    names = '{"AWREADY", "WREADY", "ARREADY", "BVALID", "RVALID"};
    cause = '{$sformatf("addresses accepted in cycles %0d and %0d", start + want_aw[0], start + want_aw[1]),
              $sformatf("data accepted in cycles %0d and %0d", start + want_w[0], start + want_w[1]),
              ar_step >= 0 ? $sformatf("read accepted in cycle %0d", start + ar_step) : "no read",
              $sformatf("writes taken in cycles %0d and %0d", start + want_b[0] - rules_timing["write_response"],
                        start + want_b[1] - rules_timing["write_response"]),
              ar_step >= 0 ? $sformatf("read accepted in cycle %0d", start + ar_step) : "no read"};
    foreach (names[c]) begin
      miss = -1;
      for (int s = steps - 1; s >= 0; s--) if (seen[c][s] != want[c][s]) miss = s;
      if (miss < 0) passed++;
      else fail($sformatf("%s: %s %s in cycle %0d, expected %s (%s)", what, names[c], level(seen[c][miss]),
                          start + miss, level(want[c][miss]), cause[c]));
    end

    first = start + ((aw_at[0] < w_at[0]) ? aw_at[0] : w_at[0]);
    taken = start + ((aw_at[0] > w_at[0]) ? aw_at[0] : w_at[0]);
    ar_at = start + read_at;
  endtask

  // Address first and data first, 1 to SPLIT_LAGS cycles apart, then both
  // together. Each pattern writes IRQ_COUNT over three waiting entries,
  // clears IRQ_STATUS.CPL, and writes IRQ_TIMER twice, with a read accepted
  // in the cycle of the first handshake and then in the cycle in which the
  // write is taken. The timer has expired since its last start and is not
  // started again here, so no IRQ_TIMER value can expire it.
  task automatic rules_split();
    string       what;
    int          lag, aw_step, w_step, rounds;
    longint      first, taken, ar_at;
    logic [31:0] timer, value, queued, rdata;

    read_expect(REG_C_TAIL, 32'd4, 32'hFFFF, "C_TAIL before the split writes");
    read_expect(REG_C_HEAD, 32'd1, 32'hFFFF, "C_HEAD before the split writes");
    u_axil.write(REG_IRQ_COUNT, 32'hFFFF, 4'hF);
    u_axil.write(REG_IRQ_TIMER, 32'h0, 4'hF);
    timer  = 32'h0;
    value  = 32'h00F0_0000;
    rounds = 0;

    for (int p = 0; p <= 2 * SPLIT_LAGS; p++) begin
      lag     = (p < 2 * SPLIT_LAGS) ? p / 2 + 1 : 0;
      aw_step = (p % 2 == 1) ? 1 + lag : 1;
      w_step  = (p % 2 == 0) ? 1 + lag : 1;
      what    = (lag == 0)   ? "address and data together" :
                (p % 2 == 0) ? $sformatf("address first, data %0d %s later", lag, lag == 1 ? "cycle" : "cycles") :
                               $sformatf("data first, address %0d %s later", lag, lag == 1 ? "cycle" : "cycles");

      // Threshold test of the later handshake
      queued = value++;
      split_round({"IRQ_COUNT of 2, ", what}, REG_IRQ_COUNT, 32'd2, aw_step, w_step, queued, -1, first, taken, ar_at,
                  rdata);
      timer = queued;
      rounds++;
      expect_rise(first, taken + rules_timing["count_write"],
                  $sformatf("IRQ_COUNT of 2 over 3 waiting entries, %s, taken in cycle %0d", what, taken));

      // IRQ_STATUS.CPL cleared by the later handshake
      queued = value++;
      split_round({"IRQ_STATUS of 1, ", what}, REG_IRQ_STATUS, 32'h1, aw_step, w_step, queued, -1, first, taken, ar_at,
                  rdata);
      timer = queued;
      rounds++;
      expect_fall(first, taken + rules_timing["status_clear"],
                  $sformatf("IRQ_STATUS.CPL cleared, %s, taken in cycle %0d", what, taken));

      // Read in the cycle of the first handshake
      if (lag > 0) begin
        queued = value + 1;
        split_round({"IRQ_TIMER, ", what, ", read with the first handshake"}, REG_IRQ_TIMER, value, aw_step, w_step,
                    queued, 1, first, taken, ar_at, rdata);
        expect_true(rdata == timer,
                    $sformatf("IRQ_TIMER, %s: read accepted in cycle %0d returns %h, expected %h from before the write taken in cycle %0d",
                              what, ar_at, rdata, timer, taken));
        timer = queued;
        value += 2;
        rounds++;
      end

      // Read in the cycle in which the write is taken
      queued = value + 1;
      split_round({"IRQ_TIMER, ", what, ", read as the write is taken"}, REG_IRQ_TIMER, value, aw_step, w_step, queued,
                  1 + lag, first, taken, ar_at, rdata);
      expect_true(rdata == value,
                  $sformatf("IRQ_TIMER, %s: read accepted in cycle %0d returns %h, expected %h as written in cycle %0d",
                            what, ar_at, rdata, value, taken));
      timer = queued;
      value += 2;
      rounds++;
    end
    u_axil.write(REG_IRQ_TIMER, 32'h0, 4'hF);
    $display("split writes: %0d rounds of two writes, address first and data first 1 to %0d cycles apart and together",
             rounds, SPLIT_LAGS);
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
  // descriptor beyond the captured tail then waits for ENABLE. The first
  // entry of the abort starts the coalescing timer, and the fifth entry
  // reaches the threshold.
  task automatic rules_abort_disabled();
    int     entries;
    longint at, rose;
    u_axil.write(REG_IRQ_ENABLE, 32'h1, 4'hF);
    u_axil.write(REG_IRQ_COUNT, 32'hFFFF, 4'hF);
    rules_write(REG_IRQ_TIMER, TIMER_CYCLES, 4'hF, at);
    clear_cpl("IRQ_STATUS.CPL cleared before the abort");
    entries = rules_entry_at.size();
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
    if (rules_entry_at.size() >= entries + 4) begin
      rose = rules_entry_at[entries] + rules_timing["entry_start"] + TIMER_CYCLES + rules_timing["expiry"];
      expect_rise(at, rose, $sformatf("timer of %0d started by the entry at %0d", TIMER_CYCLES,
                                      rules_entry_at[entries]));
      $display("timer: interrupt %0d cycles after the write response that started it",
               first_rise(at, rose + NO_RISE_CYCLES) - rules_entry_at[entries]);
    end else begin
      fail($sformatf("%0d entry write responses seen in the abort, expected 4", rules_entry_at.size() - entries));
    end
    clear_cpl("IRQ_STATUS.CPL cleared after the timer expired");
    u_axil.write(REG_IRQ_TIMER, 32'h0, 4'hF);
    rules_write(REG_IRQ_COUNT, 32'd5, 4'hF, at);

    program_write(RING_REGS[1] + OFFSET_TAIL, 32'd5);
    expect_quiet(1, QUIET_CYCLES, "ring 1 rung with ENABLE clear");
    read_expect(RING_REGS[1] + OFFSET_HEAD, 32'd4, 32'hFFFF, "R1_HEAD with ENABLE clear");
    program_write(REG_CTRL, 32'h3);
    wait_entries_for(5, "ring 1 slot 4 after ENABLE was set");
    if (rules_entry_at.size() == entries + 5) begin
      rose = rules_entry_at[entries + 4] + rules_timing["entry_test"];
      expect_rise(at, rose, $sformatf("IRQ_COUNT of 5 reached by the entry at %0d", rules_entry_at[entries + 4]));
    end else begin
      fail($sformatf("%0d entry write responses seen in the abort and after, expected 5",
                     rules_entry_at.size() - entries));
    end
    u_axil.write(REG_IRQ_COUNT, 32'h1, 4'hF);
    u_axil.write(REG_IRQ_ENABLE, 32'h3, 4'hF);
  endtask

  // ==========================================================================
  // Case
  // ==========================================================================
  task automatic reg_rules();
    rules_on = 1;
    load_posts({vec_dir, "/top_post.txt"});
    load_rules({vec_dir, "/top_rules.txt"});
    $display("reg_rules: reset with responses pending at cycle %0d", cycle);
    rules_reset();
    $display("reg_rules: doorbell while C_SIZE is below 2 at cycle %0d", cycle);
    rules_cpl_size_zero();
    $display("reg_rules: fields, counters and ID at cycle %0d", cycle);
    rules_fields();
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
