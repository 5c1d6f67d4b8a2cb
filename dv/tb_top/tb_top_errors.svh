// ============================================================================
// tb_top_errors.svh : random mixes with errors, aborts, wrapping rings and resets
// ============================================================================

  // ==========================================================================
  // State
  // ==========================================================================
  // Cycles between a cause at a port and its effect on irq or on the
  // descriptor reads, both ways.
  localparam int EFFECT_SLACK = 4;

  typedef struct packed {
    logic [39:0]  addr;
    logic [1:0]   fail;
    logic [511:0] beat0;
    logic [511:0] beat1;
  } desc_entry_t;

  int           err_mix      = 0;
  bit           err_aborts   = 0;
  desc_entry_t  desc_entries [$];
  int           err_kind     [$];
  int           err_first    [$];
  int           err_seen     [4] = '{0, 0, 0, 0};
  int           reset_mark   = -1;
  int           dropped      = 0;
  int           resets_done  = 0;
  int           aborted_n    = 0;
  int           aborted_err  [3] = '{0, 0, 0};

  // Interrupt and ring follower
  bit           irq_watch    = 0;
  bit           irq_prev     = 0;
  int           count_reg    = 1;
  bit           count_written = 0;
  int           timer_reg    = 0;
  bit           timer_dirty  = 0;
  longint       timer_start  = -1;
  int           head_pos     = 0;
  longint       acked_total  = 0;
  longint       prev_unacked = 0;
  longint       cause_at     = -1;
  longint       irq_high_at  = -1;
  longint       irq_need     [$];
  int           needs_met    = 0;
  int           irq_rises    = 0;
  int           full_cycles  = 0;
  int           full_spells  = 0;
  bit           was_full     = 0;

  // CTRL.ENABLE follower
  bit           enabled      = 1;
  longint       disabled_at  = -1;
  int           disabled_n   = 0;
  int           cpl_disabled = 0;
  int           late_fetches = 0;
  int           late_total   = 0;
  longint       desc_ar_at   = -1;

  // Completion write failures
  bit           cpl_armed    = 0;
  logic [39:0]  cpl_armed_at;
  bit           cpl_held     = 0;
  bit           retry_due    = 0;
  logic [39:0]  held_addr;
  logic [511:0] held_entry;
  longint       err_clear_at = -1;
  int           cpl_hits     = 0;

  logic [11:0]  err_aw_q     [$];
  logic [35:0]  err_w_q      [$];

  function automatic bit write_fault_job(input int job);
    return job == fault_job || (job < err_kind.size() && err_kind[job] == 2);
  endfunction

  // ==========================================================================
  // Setup and files
  // ==========================================================================
  // The bus timing of rnd_err_N and rnd_err_abort_N, and of their IRC
  // forms rnd_irc_err_N and rnd_irc_err_abort_N and the precoder form
  // rnd_prec_err_N, depends on the name and the testbench seed. Failed read beats carry random data, which the
  // block must replace with zero.
  task automatic errors_setup();
    int rd_lat, rd_jit, wr_lat, stall_len, axil_delay;
    int pct [5];
    if ($sscanf(test_case, "rnd_err_abort_%d", err_mix) == 1 || $sscanf(test_case, "rnd_irc_err_abort_%d", err_mix) == 1) begin
      err_aborts = 1;
    end else if ($sscanf(test_case, "rnd_err_%d", err_mix) != 1 && $sscanf(test_case, "rnd_irc_err_%d", err_mix) != 1 &&
                 $sscanf(test_case, "rnd_prec_err_%d", err_mix) != 1) begin
      err_mix = 0;
      return;
    end
    void'($urandom((32'(err_mix) + (err_aborts ? 32'd100 : 32'd0)) * 32'h85EB_CA6B + 32'(seed)));
    rd_lat     = int'($urandom_range(600, 40));
    rd_jit     = int'($urandom_range(128, 0));
    wr_lat     = int'($urandom_range(64, 2));
    stall_len  = int'($urandom_range(16, 2));
    axil_delay = int'($urandom_range(6, 0));
    foreach (pct[c]) pct[c] = int'($urandom_range(25, 0));
    u_mem.set_seed((64'(err_mix) + (err_aborts ? 64'd100 : 64'd0)) << 12 | 64'(seed));
    u_mem.set_read_latency(rd_lat, rd_jit);
    u_mem.set_write_latency(wr_lat);
    u_mem.set_stalls(0, stall_len);
    foreach (pct[c]) u_mem.set_channel_stall(c, pct[c]);
    u_mem.set_error_data(1);
    u_axil.set_delay(axil_delay);
    latency   = rd_lat;
    stall_pct = pct[0];
    load_descriptors({vec_dir, "/top_desc.txt"});
    load_outcomes({vec_dir, "/top_err.txt"});
    $display("error mix %0d: read latency %0d + 0..%0d, write latency %0d, stalls of up to %0d cycles",
             err_mix, rd_lat, rd_jit, wr_lat, stall_len);
    $display("error mix %0d: stall %% AR %0d R %0d AW %0d W %0d B %0d, register port delay 0..%0d",
             err_mix, pct[0], pct[1], pct[2], pct[3], pct[4], axil_delay);
  endtask

  task automatic load_descriptors(input string path);
    int           fd, count;
    logic [63:0]  addr;
    logic [31:0]  failing;
    logic [511:0] beat0, beat1;
    desc_entry_t  e;
    open_vector(path, fd, count);
    if (fd == 0) return;
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h %h %h %h", addr, failing, beat0, beat1) != 4) begin
        fail($sformatf("%s ends after %0d descriptors", path, i));
        break;
      end
      e.addr  = addr[39:0];
      e.fail  = failing[1:0];
      e.beat0 = beat0;
      e.beat1 = beat1;
      desc_entries.push_back(e);
    end
    $fclose(fd);
  endtask

  task automatic load_outcomes(input string path);
    int          fd, count;
    logic [31:0] kind, first;
    open_vector(path, fd, count);
    if (fd == 0) return;
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h %h", kind, first) != 2) begin
        fail($sformatf("%s ends after %0d jobs", path, i));
        break;
      end
      err_kind.push_back(int'(kind));
      err_first.push_back(int'(first));
    end
    $fclose(fd);
    expect_true(err_kind.size() == jobs.size() || jobs.size() == 0,
                $sformatf("%s lists %0d jobs, top_exp.txt %0d", path, err_kind.size(), jobs.size()));
  endtask

  // ==========================================================================
  // Register program operations
  // ==========================================================================
  // Software writes each descriptor into its slot just before the
  // doorbell. A slot whose descriptor read is to fail gets its fault then,
  // and loses it when the next descriptor is written there.
  task automatic write_descriptor(input int number);
    desc_entry_t e;
    if (number >= desc_entries.size()) begin
      fail($sformatf("descriptor %0d is not in top_desc.txt", number));
      return;
    end
    e = desc_entries[number];
    u_mem.poke_beat(e.addr, e.beat0, '1);
    u_mem.poke_beat(e.addr + 40'd64, e.beat1, '1);
    u_mem.remove_read_error(e.addr, e.addr + 40'd128);
    if (e.fail != 0) u_mem.add_read_error(e.addr + 40'(64 * (int'(e.fail) - 1)), e.addr + 40'(64 * int'(e.fail)));
  endtask

  // The ring is full for software while TAIL + 1 equals HEAD.
  task automatic wait_room(input logic [11:0] head_addr, input int tail);
    logic [31:0] v;
    int          ring;
    ring = int'(head_addr[5]);
    forever begin
      u_axil.read(head_addr, v);
      if (ring_size[ring] == 0 || (tail + 1) % ring_size[ring] != int'(v[15:0])) break;
      serve_once();
    end
  endtask

  task automatic wait_entries(input int count);
    while (cpl_written < count) serve_once();
  endtask

  // Software frees a random number of entries after a random delay, so
  // that the completion ring fills now and then.
  task automatic free_entries();
    logic [31:0] v;
    int          unacked, k;
    repeat ($urandom % (($urandom % 4 == 0) ? 4000 : 800)) @(posedge clk);
    u_axil.read(REG_C_TAIL, v);
    if (cpl_size == 0) return;
    unacked = (int'(v[15:0]) + cpl_size - cpl_acked % cpl_size) % cpl_size;
    if (unacked == 0) return;
    k = 1 + int'($urandom % unacked);
    cpl_acked += k;
    u_axil.write(REG_C_HEAD, 32'(cpl_acked % cpl_size), 4'hF);
  endtask

  task automatic serve_once();
    logic [31:0] v;
    if (cpl_written > cpl_acked && $urandom % 3 == 0) free_entries();
    if (!cpl_armed && !cpl_held && cpl_size != 0 && $urandom % 10 == 0) arm_cpl_fault();
    for (int n = 0; n < 256 && !irq; n++) @(posedge clk);
    if (irq) begin
      irq_events++;
      u_axil.read(REG_IRQ_STATUS, v);
      expect_true(v[1:0] != 2'b00, $sformatf("irq high with IRQ_STATUS %h", v));
      if (v[1]) recover_cpl_fault();
      if (v[0]) begin
        u_axil.write(REG_IRQ_STATUS, 32'h1, 4'hF);
        if ($urandom % 2) free_entries();
      end
    end
  endtask

  // The next completion slot answers its write with SLVERR until software
  // has seen the failure. An entry already on its way there is not
  // failed, and the fault then waits for the ring to come round.
  task automatic arm_cpl_fault();
    cpl_armed_at = cpl_base + 40'(64 * (cpl_written % cpl_size));
    u_mem.add_write_error(cpl_armed_at, cpl_armed_at + 40'd64);
    cpl_armed = 1;
  endtask

  task automatic disarm_cpl_fault();
    if (cpl_armed) u_mem.remove_write_error(cpl_armed_at, cpl_armed_at + 40'd64);
    cpl_armed = 0;
  endtask

  task automatic note_cpl_failure(input logic [39:0] addr, input logic [511:0] entry);
    if (err_mix == 0) return;
    expect_true(cpl_armed && addr == cpl_armed_at,
                $sformatf("completion write at %h failed without a fault armed there", addr));
    expect_true(!cpl_held, $sformatf("second completion write at %h failed before ERR.CPL_WRITE was cleared", addr));
    cpl_held   = 1;
    retry_due  = 1;
    held_addr  = addr;
    held_entry = entry;
    cpl_hits++;
  endtask

  // The failed entry is written again, unchanged, at the same slot.
  task automatic check_cpl_retry(input logic [39:0] addr, input logic [511:0] entry);
    if (err_mix == 0 || !retry_due) return;
    expect_true(addr == held_addr && entry === held_entry,
                $sformatf("entry written at %h after the failed write at %h, expected the same entry again", addr,
                          held_addr));
    retry_due = 0;
  endtask

  // Software sees ERR.CPL_WRITE, checks the hold, lifts the fault and
  // clears the bit.
  task automatic recover_cpl_fault();
    logic [31:0] v, tail_before, tail_after;
    u_axil.read(REG_ERR, v);
    expect_true(v == 32'h1 && cpl_held, $sformatf("ERR reads %h, %0d completion writes failed", v, cpl_hits));
    if (!cpl_held) return;
    u_axil.read(REG_STATUS, v);
    expect_true(v[3], $sformatf("STATUS reads %h after a failed completion write, CPL_HOLD clear", v));
    u_axil.read(REG_C_TAIL, tail_before);
    repeat (100 + $urandom % 400) @(posedge clk);
    u_axil.read(REG_C_TAIL, tail_after);
    expect_true(tail_before == tail_after && 40'(tail_after[15:0]) == (held_addr - cpl_base) >> 6,
                $sformatf("C_TAIL reads %0d then %0d while the entry at %h is held", tail_before, tail_after, held_addr));
    disarm_cpl_fault();
    err_clear_at = -1;
    u_axil.write(REG_ERR, 32'h1, 4'hF);
    u_axil.read(REG_STATUS, v);
    expect_true(!v[3], $sformatf("STATUS reads %h after ERR.CPL_WRITE was cleared", v));
  endtask

  // Reset in the middle of the run. Jobs listed before the mark that have
  // not completed are dropped, because the program rings them again. A
  // doorbell is written in the first cycle after reset, and is refused
  // because the ring size is zero again. The interrupt rules are followed
  // again from the program's C_SIZE write.
  task automatic errors_reset(input int cycles);
    logic [31:0] v;
    logic [11:0] addr [$];
    logic [31:0] want [$];
    irq_watch = 0;
    disarm_cpl_fault();
    cpl_held  = 0;
    retry_due = 0;
    u_axil.abandon();
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    for (int r = 0; r < 2; r++)
      while (ring_next[r] < ring_jobs[r].size() && ring_jobs[r][ring_next[r]] < reset_mark) begin
        dropped++;
        ring_next[r]++;
      end
    tasks_done = 0;
    desc_read[0].delete();
    desc_read[1].delete();
    clear_abort_state();
    perf_start = -1;
    resets_done++;
    $display("reset for %0d cycles at cycle %0d, %0d jobs dropped so far", cycles, cycle, dropped);

    @(posedge clk);
    u_axil.write_now(REG_R1_TAIL, 32'h1);
    expect_true(u_axil.taken_cycles == 1,
                $sformatf("doorbell after reset taken after %0d cycles (AW %0d, W %0d), expected 1",
                          u_axil.taken_cycles, u_axil.aw_cycles, u_axil.w_cycles));
    addr = '{REG_ERR, REG_IRQ_STATUS, REG_CTRL, REG_STATUS, REG_IRQ_COUNT, REG_IRQ_TIMER, REG_R0_HEAD, 12'h06C,
             REG_R1_TAIL, REG_C_TAIL, REG_C_HEAD, REG_TASKS};
    want = '{32'h2, 32'h2, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0};
    foreach (addr[i]) begin
      u_axil.read(addr[i], v);
      expect_true(v == want[i], $sformatf("register %h reads %h after reset and a refused doorbell, expected %h",
                                          addr[i], v, want[i]));
    end
    u_axil.write(REG_ERR, 32'h2, 4'hF);
    u_axil.read(REG_ERR, v);
    expect_true(v == 32'h0, $sformatf("ERR reads %h after clearing", v));
    u_axil.write(REG_IRQ_ENABLE, 32'h3, 4'hF);
  endtask

  // ==========================================================================
  // Outcome of one completion entry
  // ==========================================================================
  // The failing task always completes, so the count covers it. A job with
  // no fault must run in full. ABORTED wins over READ_ERR and WRITE_ERR, and
  // the abort checks have already limited it to captured jobs, so an
  // aborted job is checked here only for the fault it met.
  task automatic check_error_outcome(input int job, input int status, input int n);
    string what;
    if (err_mix == 0) return;
    if (job >= err_kind.size()) begin
      fail($sformatf("job %0d has no line in top_err.txt", job));
      return;
    end
    what = $sformatf("ring %0d descriptor %0d", jobs[job].ring, jobs[job].index);
    err_seen[err_kind[job]]++;
    if (status == `THM_ST_ABORTED && abortable.exists(job)) begin
      aborted_n++;
      if (err_kind[job] == 3)
        expect_true(n == 0, $sformatf("%s: ABORTED with %0d tasks after a failed descriptor read", what, n));
      if ((err_kind[job] == 1 || err_kind[job] == 2) && n > err_first[job]) begin
        aborted_err[err_kind[job]]++;
        u_cov.abort_met_error(err_kind[job]);
        $display("%s: ABORTED with %0d of %0d tasks after a %s error in task %0d", what, n, jobs[job].ntasks,
                 err_kind[job] == 1 ? "read" : "write", err_first[job]);
      end
      return;
    end
    case (err_kind[job])
      0: expect_true(status == int'(jobs[job].cpl[58:56]) && n == jobs[job].ntasks,
                     $sformatf("%s: status %0d with %0d of %0d tasks, no fault on its reads or writes", what, status,
                               n, jobs[job].ntasks));
      1: expect_true(status == `THM_ST_READ_ERR && n > err_first[job],
                     $sformatf("%s: status %0d with %0d tasks, expected READ_ERR with at least %0d", what, status, n,
                               err_first[job] + 1));
      2: expect_true(status == `THM_ST_WRITE_ERR && n > err_first[job],
                     $sformatf("%s: status %0d with %0d tasks, expected WRITE_ERR with at least %0d", what, status, n,
                               err_first[job] + 1));
      3: expect_true(status == `THM_ST_FETCH_ERR && n == 0,
                     $sformatf("%s: status %0d with %0d tasks, expected FETCH_ERR", what, status, n));
      default: fail($sformatf("%s: outcome %0d unknown", what, err_kind[job]));
    endcase
  endtask

  // ==========================================================================
  // Register writes, descriptor reads and completions at the ports
  // ==========================================================================
  always @(posedge clk) begin
    logic [11:0] addr;
    logic [35:0] data;
    int          value;
    if (!rst_n) begin
      err_aw_q.delete();
      err_w_q.delete();
      count_reg   = 1;
      timer_reg   = 0;
      timer_dirty = 0;
      timer_start = -1;
      head_pos    = 0;
      acked_total = 0;
      enabled     = 0;
      desc_ar_at  = -1;
    end else if (err_mix > 0) begin
      if (s_axil_awvalid && s_axil_awready) err_aw_q.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) err_w_q.push_back({s_axil_wstrb, s_axil_wdata});
      while (err_aw_q.size() != 0 && err_w_q.size() != 0) begin
        addr  = err_aw_q.pop_front();
        data  = err_w_q.pop_front();
        value = int'(data[31:0]);
        case (addr)
          REG_IRQ_COUNT: begin
            count_reg     = value & 32'hFFFF;
            count_written = 1;
          end
          REG_IRQ_TIMER: begin
            timer_reg   = value & 32'hFF_FFFF;
            timer_dirty = 1;
          end
          REG_C_SIZE: begin
            head_pos    = 0;
            acked_total = 0;
            timer_start = -1;
            irq_watch   = 1;
          end
          REG_C_HEAD: if (cpl_size != 0 && value < cpl_size) begin
            acked_total += longint'((value - head_pos + cpl_size) % cpl_size);
            head_pos     = value;
            timer_start  = cycle;
            timer_dirty  = 0;
          end
          REG_ERR: if (data[0] && cpl_held) begin
            cpl_held     = 0;
            err_clear_at = cycle;
          end
          REG_CTRL: begin
            if (enabled && !data[0]) begin
              disabled_at  = cycle;
              late_fetches = 0;
              disabled_n++;
            end
            enabled = data[0];
          end
          default: ;
        endcase
      end

      // No descriptor fetch starts while CTRL.ENABLE is clear. A fetch
      // started just before may still wait in the read queue, so one late
      // descriptor read is accepted in each spell.
      if (m_axi_arvalid && desc_ar_at < 0) desc_ar_at = cycle;
      if (m_axi_arvalid && m_axi_arready) begin
        for (int r = 0; r < 2; r++)
          if (ring_size[r] != 0 && m_axi_araddr >= ring_base[r] && m_axi_araddr < ring_base[r] + 40'(128 * ring_size[r]) &&
              !enabled && desc_ar_at > disabled_at + EFFECT_SLACK) begin
            late_fetches++;
            late_total++;
            expect_true(late_fetches == 1,
                        $sformatf("ring %0d descriptor read at %h presented at cycle %0d, the %0d since CTRL.ENABLE was cleared at cycle %0d",
                                  r, m_axi_araddr, desc_ar_at, late_fetches, disabled_at));
          end
        desc_ar_at = -1;
      end
      if (m_axi_awvalid && m_axi_awready && in_cpl_ring(m_axi_awaddr))
        expect_true(!cpl_held, $sformatf("completion entry at %h presented while ERR.CPL_WRITE is set",
                                         m_axi_awaddr));
      if (!enabled && m_axi_bvalid && m_axi_bready && b_cpl_q.size() != 0 && b_cpl_q[0]) cpl_disabled++;
    end
  end

  // ==========================================================================
  // Interrupt rules
  // ==========================================================================
  // Sampled between edges, after the completion monitor has counted the
  // entries of the edge. irq may rise only within EFFECT_SLACK cycles of a
  // cause: an entry or an IRQ_COUNT write that leaves the unacknowledged
  // count at or above the threshold, or the timer at its limit. It must be
  // high within EFFECT_SLACK cycles of the count crossing the threshold, of
  // such an IRQ_COUNT write, and of a timer expiry that no IRQ_TIMER write
  // has moved. The exact timing is the register-rules case's.
  always @(negedge clk) begin
    longint unacked, elapsed;
    int     threshold;
    if (!rst_n || !irq_watch || err_mix == 0 || cpl_size == 0) begin
      irq_prev      = irq;
      prev_unacked  = 0;
      count_written = 0;
      irq_need.delete();
    end else begin
      unacked   = longint'(cpl_written) - acked_total;
      threshold = (count_reg == 0) ? 1 : count_reg;
      if (irq) irq_high_at = cycle;

      expect_true(unacked <= cpl_size - 1 && unacked >= 0,
                  $sformatf("%0d completions unacknowledged in a ring of %0d entries", unacked, cpl_size));
      if (unacked == cpl_size - 1) begin
        full_cycles++;
        if (!was_full) full_spells++;
      end
      was_full = (unacked == cpl_size - 1);

      if (unacked > prev_unacked) begin
        if (unacked >= threshold) cause_at = cycle;
        if (prev_unacked < threshold && unacked >= threshold) irq_need.push_back(cycle);
        if (prev_unacked == 0) begin
          timer_start = cycle;
          timer_dirty = 0;
        end
      end
      if (unacked == 0) timer_start = -1;
      if (count_written && unacked >= threshold) begin
        cause_at = cycle;
        irq_need.push_back(cycle);
      end
      count_written = 0;

      if (timer_start >= 0 && timer_reg != 0) begin
        elapsed = cycle - timer_start;
        if (timer_dirty || (elapsed >= timer_reg - EFFECT_SLACK && elapsed <= timer_reg + EFFECT_SLACK))
          cause_at = cycle;
        if (!timer_dirty && elapsed == timer_reg) irq_need.push_back(cycle);
      end
      prev_unacked = unacked;

      if (irq && !irq_prev && (cpl_held || (err_clear_at >= 0 && cycle - err_clear_at <= EFFECT_SLACK))) begin
        irq_rises++;
      end else if (irq && !irq_prev) begin
        irq_rises++;
        expect_true(cause_at >= 0 && cycle - cause_at <= EFFECT_SLACK,
                    $sformatf("irq rose at cycle %0d with %0d unacknowledged, IRQ_COUNT %0d, IRQ_TIMER %0d, last cause at %0d",
                              cycle, unacked, count_reg, timer_reg, cause_at));
      end
      while (irq_need.size() != 0 && cycle >= irq_need[0] + EFFECT_SLACK) begin
        expect_true(irq_high_at >= irq_need[0] - EFFECT_SLACK,
                    $sformatf("irq low from cycle %0d to %0d after the completion count or timer reached its limit (%0d unacknowledged, IRQ_COUNT %0d, IRQ_TIMER %0d)",
                              irq_need[0] - EFFECT_SLACK, cycle, unacked, count_reg, timer_reg));
        needs_met++;
        void'(irq_need.pop_front());
      end
      irq_prev = irq;
    end
  end

  // ==========================================================================
  // End of run
  // ==========================================================================
  task automatic errors_final();
    if (err_mix == 0) return;
    irq_watch = 0;
    disarm_cpl_fault();
    expect_true(!cpl_held, "a failed completion write is still held at the end");
    expect_true(resets_done == 1, $sformatf("%0d resets in the run, expected 1", resets_done));
    expect_true(full_spells > 0, "the completion ring never filled");
    $display("error mix %0d: outcomes none %0d, READ_ERR %0d, WRITE_ERR %0d, FETCH_ERR %0d, %0d jobs dropped at reset",
             err_mix, err_seen[0], err_seen[1], err_seen[2], err_seen[3], dropped);
    $display("error mix %0d: completion ring full %0d times for %0d cycles, %0d interrupt deadlines, %0d rises",
             err_mix, full_spells, full_cycles, needs_met, irq_rises);
    $display("error mix %0d: CTRL.ENABLE cleared %0d times, %0d entries written and %0d descriptors read while clear",
             err_mix, disabled_n, cpl_disabled, late_total);
    $display("error mix %0d: %0d completion writes failed and written again", err_mix, cpl_hits);
    if (err_aborts)
      $display("error mix %0d: %0d jobs ABORTED, %0d of them after a read error and %0d after a write error",
               err_mix, aborted_n, aborted_err[1], aborted_err[2]);
  endtask
