// ============================================================================
// tb_top_random.svh : random bus settings and abort outcome checks
// ============================================================================

  // ==========================================================================
  // Random bus settings
  // ==========================================================================
  // A captured job whose entry's AW is first presented by the cycle after
  // the abort write keeps its own status, and one presented later reports
  // ABORTED.
  localparam int ABORT_KEEP = 1;

  // An abort is done three cycles after the write response of its last
  // entry when that entry's descriptor was never read, and four cycles
  // after it otherwise.
  localparam int ABORT_END_SKIPPED = 3;
  localparam int ABORT_END_READ    = 4;

  int           mix_seed = 0;

  // A case named rnd_mix_N, rnd_irc_mix_N or rnd_prec_mix_N draws its
  // memory and register port timing from N and the testbench seed.
  task automatic random_setup();
    int rd_lat, rd_jit, wr_lat, stall_len, axil_delay;
    int pct [5];
    if ($sscanf(test_case, "rnd_mix_%d", mix_seed) != 1 && $sscanf(test_case, "rnd_irc_mix_%d", mix_seed) != 1 &&
        $sscanf(test_case, "rnd_prec_mix_%d", mix_seed) != 1) return;
    void'($urandom(32'(mix_seed) * 32'h9E37_79B9 + 32'(seed)));
    rd_lat     = int'($urandom_range(800, 40));
    rd_jit     = int'($urandom_range(128, 0));
    wr_lat     = int'($urandom_range(64, 2));
    stall_len  = int'($urandom_range(16, 2));
    axil_delay = int'($urandom_range(6, 0));
    foreach (pct[c]) pct[c] = int'($urandom_range(25, 0));
    u_mem.set_seed(64'(mix_seed) << 8 | 64'(seed));
    u_mem.set_read_latency(rd_lat, rd_jit);
    u_mem.set_write_latency(wr_lat);
    u_mem.set_stalls(0, stall_len);
    foreach (pct[c]) u_mem.set_channel_stall(c, pct[c]);
    u_axil.set_delay(axil_delay);
    latency   = rd_lat;
    stall_pct = pct[0];
    $display("random mix %0d: read latency %0d + 0..%0d, write latency %0d, stalls of up to %0d cycles",
             mix_seed, rd_lat, rd_jit, wr_lat, stall_len);
    $display("random mix %0d: stall %% AR %0d R %0d AW %0d W %0d B %0d, register port delay 0..%0d",
             mix_seed, pct[0], pct[1], pct[2], pct[3], pct[4], axil_delay);
  endtask

  // ==========================================================================
  // Register writes seen at the port
  // ==========================================================================
  // Doorbells and aborts take effect when both the address and the data of
  // the write have been accepted.
  logic [11:0]  axil_aw_q   [$];
  logic [35:0]  axil_w_q    [$];
  int           tail_seen   [2] = '{0, 0};
  int           rung_total  [2] = '{0, 0};

  // Abort state per ring
  longint       abort_at    [2] = '{-1, -1};
  int           abort_tail  [2];
  int           abort_head  [2];
  int           abort_last  [2] = '{-1, -1};
  longint       abort_done  [2] = '{-1, -1};
  longint       prior_at    [2] = '{-1, -1};
  longint       prior_done  [2] = '{-1, -1};
  longint       entry_at    [2] = '{-1, -1};
  bit           abortable   [int];
  int           aborts_seen = 0;

  // Descriptor read that the abort write may have begun
  bit           abort_read_ok   [2] = '{0, 0};
  int           abort_read_next [2];
  bit           fetch_aborted   [int];
  int           fetch_checked   = 0;
  int           late_reads      = 0;
  longint       late_delay      = -1;
  bit           read_after_done [2] = '{0, 0};

  // Reads of Rn_ABORT
  bit           abort_seen0   [2] = '{0, 0};
  bit           start_polled  [2] = '{0, 0};
  bit           end_polled    [2] = '{0, 0};
  int           abort_reads   = 0;
  int           abort_judged  = 0;
  int           abort_edges   = 0;
  logic [11:0]  axil_rd_q     [$];
  longint       axil_rd_at_q  [$];

  // Descriptor reads in flight per ring, by read ID
  int           desc_id_ring  [int];
  int           desc_id_beats [int];
  int           desc_beats    [2] = '{0, 0};
  int           desc_open     [2];
  longint       desc_data_at  [2] = '{-1, -1};

  // Completion entry AW, first cycle presented, per ring slot address
  longint       cpl_aw_at   [logic [39:0]];
  longint       aw_start    = -1;
  longint       ar_start    = -1;

  // Port cycle numbers. Sampled between edges, so that at an edge it holds
  // the cycle of the handshakes being taken there, whatever the order in
  // which the edge's processes run.
  longint       port_cycle  = 0;

  always @(negedge clk) port_cycle = cycle;

  // Jobs are counted by doorbell, because HEAD moves when a descriptor is
  // read, so a small ring can hold more jobs that have not completed than
  // the distance from the first of them to the tail.
  function automatic bit ring_busy(input int ring);
    return ring_next[ring] < rung_total[ring] && ring_next[ring] < ring_jobs[ring].size();
  endfunction

  function automatic int desc_ring(input logic [39:0] addr);
    for (int r = 0; r < 2; r++)
      if (ring_size[r] != 0 && addr >= ring_base[r] && addr < ring_base[r] + 40'(128 * ring_size[r])) return r;
    return -1;
  endfunction

  function automatic int desc_index(input int ring, input logic [39:0] addr);
    return int'((addr - ring_base[ring]) >> 7);
  endfunction

  // The captured job of a descriptor, -1 when none
  function automatic int captured_job(input int ring, input int index);
    for (int k = ring_next[ring]; k < rung_total[ring] && k < ring_jobs[ring].size(); k++)
      if (int'(jobs[ring_jobs[ring][k]].index) == index) return ring_jobs[ring][k];
    return -1;
  endfunction

  task automatic mark_fetch(input int ring, input int index);
    int job;
    job = captured_job(ring, index);
    if (job < 0)
      fail($sformatf("ring %0d descriptor %0d read across the abort at cycle %0d is not captured", ring, index,
                     abort_at[ring]));
    else
      fetch_aborted[job] = 1;
  endtask

  // Every job rung and not yet completed may be aborted. The last of them
  // closes the abort. A descriptor read in flight at the write, or the one
  // read that the write may have begun, completes with no task.
  task automatic note_abort(input int ring);
    int job;
    if (abort_at[ring] >= 0 && (abort_done[ring] < 0 || port_cycle < abort_done[ring])) return;
    prior_at[ring]   = abort_at[ring];
    prior_done[ring] = abort_done[ring];
    if (!ring_busy(ring)) begin
      if (entry_at[ring] == port_cycle) begin
        abort_at[ring]      = port_cycle;
        abort_tail[ring]    = tail_seen[ring];
        abort_head[ring]    = tail_seen[ring];
        abort_last[ring]    = -1;
        abort_done[ring]    = port_cycle + ABORT_END_READ;
        abort_read_ok[ring] = 0;
        start_polled[ring]  = 0;
        end_polled[ring]    = 0;
        abort_seen0[ring]   = 0;
        read_after_done[ring] = 0;
        $display("abort of ring %0d at cycle %0d, with the write response of its last entry, completes no entry",
                 ring, port_cycle);
      end else begin
        $display("abort of ring %0d at cycle %0d with the ring idle, no effect", ring, port_cycle);
      end
      return;
    end
    abort_at[ring]     = port_cycle;
    abort_tail[ring]   = tail_seen[ring];
    abort_head[ring]   = int'(jobs[ring_jobs[ring][ring_next[ring]]].index);
    abort_done[ring]   = -1;
    abort_last[ring]   = -1;
    abort_seen0[ring]  = 0;
    start_polled[ring] = 0;
    end_polled[ring]   = 0;
    read_after_done[ring] = 0;
    aborts_seen++;
    for (int k = ring_next[ring]; k < rung_total[ring] && k < ring_jobs[ring].size(); k++) begin
      job = ring_jobs[ring][k];
      abortable[job]   = 1;
      abort_last[ring] = job;
    end

    // One descriptor is read at a time, so a read in flight at the write
    // is the only one that the write lets complete. Otherwise the write may
    // have begun the read of the descriptor at HEAD, the first captured one
    // not yet read.
    abort_read_ok[ring] = 0;
    if (desc_beats[ring] > 0) begin
      mark_fetch(ring, desc_open[ring]);
    end else if (m_axi_arvalid && desc_ring(m_axi_araddr) == ring) begin
      mark_fetch(ring, desc_index(ring, m_axi_araddr));
    end else begin
      for (int k = ring_next[ring]; k < rung_total[ring] && k < ring_jobs[ring].size(); k++)
        if (!desc_read[ring].exists(int'(jobs[ring_jobs[ring][k]].index))) begin
          abort_read_ok[ring]   = 1;
          abort_read_next[ring] = int'(jobs[ring_jobs[ring][k]].index);
          break;
        end
    end
    $display("abort of ring %0d at cycle %0d: descriptors from %0d up to the captured tail %0d may complete ABORTED",
             ring, port_cycle, abort_head[ring], abort_tail[ring]);
  endtask

  function automatic bit in_captured(input int ring, input int index);
    int size;
    size = (ring_size[ring] > 0) ? ring_size[ring] : 65536;
    return (index - abort_head[ring] + size) % size < (abort_tail[ring] - abort_head[ring] + size) % size;
  endfunction

  always @(posedge clk) begin
    logic [11:0] addr;
    logic [35:0] data;
    int          ring;
    if (!rst_n) begin
      axil_aw_q.delete();
      axil_w_q.delete();
      axil_rd_q.delete();
      axil_rd_at_q.delete();
      desc_id_ring.delete();
      desc_id_beats.delete();
      desc_beats = '{0, 0};
      aw_start   = -1;
      ar_start   = -1;
      abort_at   = '{-1, -1};
      abort_done = '{-1, -1};
      prior_at   = '{-1, -1};
      prior_done = '{-1, -1};
    end else begin
      // Descriptor read data first, so that a read whose last beat comes in
      // the cycle of an abort write counts as received by then
      if (m_axi_rvalid && m_axi_rready && desc_id_beats.exists(int'(m_axi_rid))) begin
        ring = desc_id_ring[int'(m_axi_rid)];
        desc_beats[ring]--;
        if (--desc_id_beats[int'(m_axi_rid)] == 0) begin
          desc_id_beats.delete(int'(m_axi_rid));
          desc_id_ring.delete(int'(m_axi_rid));
        end
        if (desc_beats[ring] == 0) desc_data_at[ring] = port_cycle;
      end

      if (s_axil_awvalid && s_axil_awready) axil_aw_q.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) axil_w_q.push_back({s_axil_wstrb, s_axil_wdata});
      while (axil_aw_q.size() != 0 && axil_w_q.size() != 0) begin
        addr = axil_aw_q.pop_front();
        data = axil_w_q.pop_front();
        ring = int'(addr[5]);
        if ((addr == 12'h050 || addr == 12'h070) && data[33:32] == 2'b11 &&
            (ring_size[ring] == 0 || int'(data[15:0]) < ring_size[ring])) begin
          rung_total[ring] += ring_size[ring] == 0 ? int'(data[15:0]) - tail_seen[ring] :
                              (int'(data[15:0]) - tail_seen[ring] + ring_size[ring]) % ring_size[ring];
          tail_seen[ring] = int'(data[15:0]);
        end
        if ((addr == 12'h048 || addr == 12'h068) && abort_at[ring] < 0) begin
          tail_seen[ring]  = 0;
          rung_total[ring] = ring_next[ring];
        end
        if ((addr == 12'h054 || addr == 12'h074) && data[32] && data[0]) note_abort(ring);
      end

      // Register reads are served one after the other, so the data of a read
      // follows its address in order.
      if (s_axil_rvalid && s_axil_rready && axil_rd_q.size() != 0) begin
        addr = axil_rd_q.pop_front();
        if (addr == 12'h054 || addr == 12'h074) check_abort_read(int'(addr[5]), axil_rd_at_q.pop_front(), s_axil_rdata[0]);
        else void'(axil_rd_at_q.pop_front());
      end
      if (s_axil_arvalid && s_axil_arready) begin
        axil_rd_q.push_back({s_axil_araddr[11:2], 2'b00});
        axil_rd_at_q.push_back(port_cycle);
      end

      // First cycle each completion AW and each descriptor AR is presented.
      // An entry written again after a failed write keeps its first cycle,
      // because the interface chapter lets an entry already being written
      // keep its own status when its ring is aborted.
      if (m_axi_awvalid && aw_start < 0) aw_start = port_cycle;
      if (m_axi_awvalid && m_axi_awready) begin
        if (in_cpl_ring(m_axi_awaddr) && !cpl_aw_at.exists(m_axi_awaddr)) cpl_aw_at[m_axi_awaddr] = aw_start;
        aw_start = -1;
      end
      if (m_axi_arvalid && ar_start < 0) ar_start = port_cycle;
      if (m_axi_arvalid && m_axi_arready) begin
        ring = desc_ring(m_axi_araddr);
        if (ring >= 0) begin
          desc_id_ring[int'(m_axi_arid)]  = ring;
          desc_id_beats[int'(m_axi_arid)] = int'(m_axi_arlen) + 1;
          desc_beats[ring] += int'(m_axi_arlen) + 1;
          desc_open[ring]   = desc_index(ring, m_axi_araddr);
          check_descriptor_read(ring, desc_open[ring], ar_start);
        end
        ar_start = -1;
      end
    end
  end

  // During an abort only the read that the write may have begun reaches the
  // port, at any delay, because its AR waits for a free read ID. A read
  // whose predecessor's last beat came in the cycle of the write is
  // accepted as begun by the write, because the chapter gives no cycle from
  // a descriptor's read data to the start of the next read. A read begun in
  // the cycle in which the abort is done can be presented in that cycle.
  task automatic check_descriptor_read(input int ring, input int index, input longint presented);
    longint delay;
    if (abort_at[ring] < 0 || presented <= abort_at[ring]) return;
    if (abort_done[ring] >= 0 && presented >= abort_done[ring]) begin
      if (!read_after_done[ring])
        $display("ring %0d descriptor %0d read at cycle %0d, %0d cycles after the abort was done", ring, index, presented,
                 presented - abort_done[ring]);
      read_after_done[ring] = 1;
      return;
    end
    delay = presented - abort_at[ring];
    if (abort_read_ok[ring] && index == abort_read_next[ring]) begin
      abort_read_ok[ring] = 0;
      mark_fetch(ring, index);
      late_reads++;
      if (delay > late_delay) late_delay = delay;
      passed++;
      $display("ring %0d descriptor %0d read at cycle %0d, %0d cycles after the abort write, the read before it received at cycle %0d",
               ring, index, presented, delay, desc_data_at[ring]);
    end else if (in_captured(ring, index)) begin
      fail($sformatf("ring %0d descriptor %0d read at cycle %0d, %0d cycles after the abort at cycle %0d captured it%s",
                     ring, index, presented, delay, abort_at[ring],
                     abort_read_ok[ring] ? $sformatf(", the read it may begin is descriptor %0d", abort_read_next[ring]) :
                                           ", which lets no read begin"));
    end else begin
      fail($sformatf("ring %0d descriptor %0d beyond the captured tail read at cycle %0d, before the abort finished",
                     ring, index, presented));
    end
  endtask

  // ==========================================================================
  // Abort register
  // ==========================================================================
  // Rn_ABORT follows the abort write a cycle later, and a read returns the
  // value of the cycle after it was accepted, so a read accepted in the
  // cycle of the write may return either value. Every read of Rn_ABORT in
  // every case is judged. Returns -1 where either value is right.
  function automatic int abort_value(input longint at, input longint done, input longint asked);
    if (at < 0 || asked < at) return 0;
    if (asked == at) return -1;
    if (done >= 0 && asked + 1 >= done) return 0;
    return 1;
  endfunction

  task automatic check_abort_read(input int ring, input longint asked, input logic value);
    int want;
    want = (asked < abort_at[ring]) ? abort_value(prior_at[ring], prior_done[ring], asked) :
                                      abort_value(abort_at[ring], abort_done[ring], asked);
    if (want < 0) return;
    abort_judged++;
    if (abort_done[ring] >= 0 && asked >= abort_at[ring] && (asked + 2 == abort_done[ring] || asked + 1 == abort_done[ring]))
      abort_edges++;
    expect_true(int'(value) == want,
                $sformatf("R%0d_ABORT read at cycle %0d returns %0d, the abort written at cycle %0d %s", ring, asked,
                          value, abort_at[ring],
                          abort_done[ring] >= 0 ? $sformatf("is done at cycle %0d", abort_done[ring]) : "is not done"));
  endtask

  // In an rnd_mix case Rn_ABORT is read now and then during an abort, once
  // right after each abort write, and once on the last cycle that must read
  // one or the first that must read zero, chosen by the parity of the write
  // cycle. That read waits when the register port is in use.
  initial begin
    logic [31:0] v;
    forever begin
      repeat (64 + $urandom % 128) @(posedge clk);
      if (mix_seed == 0 || !rst_n) continue;
      for (int r = 0; r < 2; r++) begin
        if (abort_at[r] < 0 || abort_seen0[r]) continue;
        u_axil.read(r ? 12'h074 : 12'h054, v);
        abort_reads++;
        if (!v[0] && abort_done[r] >= 0) abort_seen0[r] = 1;
      end
    end
  end

  initial begin
    logic [31:0] v;
    longint      target;
    forever begin
      @(negedge clk);
      if (mix_seed == 0 || !rst_n) continue;
      for (int r = 0; r < 2; r++) begin
        if (abort_at[r] < 0) continue;
        if (!start_polled[r]) begin
          start_polled[r] = 1;
          @(posedge clk);
          u_axil.read_now(r ? 12'h074 : 12'h054, v);
          abort_reads++;
        end
        if (abort_done[r] >= 0 && !end_polled[r]) begin
          end_polled[r] = 1;
          target = abort_done[r] - 2 + abort_at[r] % 2;
          while (port_cycle + 1 < target) @(negedge clk);
          @(posedge clk);
          u_axil.read_now(r ? 12'h074 : 12'h054, v);
          abort_reads++;
        end
      end
    end
  end

  // ==========================================================================
  // Aborts placed against the first presentation of an entry
  // ==========================================================================
  // Write responses are held while the ring's next job runs alone. Once it
  // has written every beat, they are released, and its entry is presented
  // a fixed number of cycles later, because nothing else is in flight. A
  // round without an abort measures that delay. Each later round has the
  // abort write taken on the cycle at its offset from the predicted
  // presentation. Cycles here count edges from the release.
  localparam int PLACE_SETTLE = 64;
  localparam int PLACE_LIMIT  = 20000;

  int           place_delay   = -1;
  longint       w_beats       = 0;
  longint       held_beats    = 0;
  int           placed_offset [int];
  int           placed_gap    [int];
  int           placed_exact  = 0;
  int           place_rounds  = 0;
  int           entry_gap     [int];

  always @(posedge clk) if (rst_n && m_axi_wvalid && m_axi_wready) w_beats++;

  task automatic hold_responses();
    u_mem.hold_responses(1);
    held_beats = w_beats;
  endtask

  // Releases the write responses once the ring's next job has written
  // every beat. With place set, one is written to the abort register at
  // addr on the cycle offset from the entry's predicted presentation.
  task automatic release_responses(input logic [11:0] addr, input bit place, input int offset);
    int ring, job, need, target, entry_at, aw_at, w_at, taken_at, n;
    ring = int'(addr[5]);
    if (ring_next[ring] >= ring_jobs[ring].size()) begin
      fail($sformatf("ring %0d has no job left whose entry could be awaited", ring));
      u_mem.hold_responses(0);
      return;
    end
    job  = ring_jobs[ring][ring_next[ring]];
    need = 0;
    for (int k = 0; k < jobs[job].ntasks; k++) need += tasks[jobs[job].first_task + k].nbeats;

    for (n = 0; n < PLACE_LIMIT && w_beats - held_beats < need; n++) @(posedge clk);
    if (w_beats - held_beats < need) begin
      fail($sformatf("ring %0d descriptor %0d: %0d of %0d beats written while write responses were held",
                     ring, jobs[job].index, w_beats - held_beats, need));
      u_mem.hold_responses(0);
      return;
    end
    repeat (PLACE_SETTLE) @(posedge clk);

    target = place_delay + offset;
    if (place && (place_delay < 0 || target < 1)) begin
      fail($sformatf("an abort %0d cycles from a presentation predicted %0d cycles after the release cannot be placed",
                     offset, place_delay));
      place = 0;
    end
    if (place) u_axil.reserve();

    @(negedge clk);
    u_mem.hold_responses(0);
    entry_at = -1;
    aw_at    = -1;
    w_at     = -1;
    fork
      for (int k = 1; k <= PLACE_LIMIT && (entry_at < 0 || (place && (aw_at < 0 || w_at < 0))); k++) begin
        @(posedge clk);
        if (entry_at < 0 && m_axi_awvalid && in_cpl_ring(m_axi_awaddr)) entry_at = k;
        if (aw_at < 0 && s_axil_awvalid && s_axil_awready) aw_at = k;
        if (w_at < 0 && s_axil_wvalid && s_axil_wready) w_at = k;
      end
      if (place) begin
        repeat (target - 1) @(negedge clk);
        u_axil.write_reserved(addr, 32'h1);
      end
    join
    taken_at = (aw_at > w_at) ? aw_at : w_at;

    if (!place) begin
      expect_true(entry_at > 0 && (place_delay < 0 || entry_at == place_delay),
                  $sformatf("ring %0d descriptor %0d: entry presented %0d cycles after the release, earlier rounds %0d",
                            ring, jobs[job].index, entry_at, place_delay));
      if (place_delay < 0) place_delay = entry_at;
      $display("ring %0d descriptor %0d: entry presented %0d cycles after write responses were released", ring,
               jobs[job].index, entry_at);
      return;
    end

    // An entry presented in the cycle of the abort write or earlier cannot
    // depend on it, so those rounds check the prediction itself.
    place_rounds++;
    expect_true(taken_at == target,
                $sformatf("abort of ring %0d taken %0d cycles after the release (AW %0d, W %0d), placed for %0d",
                          ring, taken_at, aw_at, w_at, target));
    if (offset >= 0)
      expect_true(entry_at == place_delay,
                  $sformatf("ring %0d descriptor %0d: entry presented %0d cycles after the release, predicted %0d",
                            ring, jobs[job].index, entry_at, place_delay));
    expect_true(abortable.exists(job),
                $sformatf("abort of ring %0d at offset %0d found descriptor %0d already completed", ring, offset,
                          jobs[job].index));
    placed_offset[job] = offset;
    placed_gap[job]    = taken_at - entry_at;
    if (taken_at == target && (offset < 0 || entry_at == place_delay)) placed_exact++;
    $display("abort of ring %0d placed at offset %0d: taken %0d cycles after the release, entry presented at %0d, predicted %0d",
             ring, offset, taken_at, entry_at, place_delay);
  endtask

  // The gap that the placement saw must be the one the outcome check used.
  task automatic placed_final();
    if (place_rounds == 0) return;
    foreach (placed_gap[job])
      expect_true(entry_gap.exists(job) && entry_gap[job] == placed_gap[job],
                  $sformatf("ring %0d descriptor %0d: abort %0d cycles after the entry at the placement, %0d at the outcome check",
                            jobs[job].ring, jobs[job].index, placed_gap[job], entry_gap.exists(job) ? entry_gap[job] : -999));
    expect_true(placed_exact == place_rounds,
                $sformatf("%0d of %0d placed aborts were taken on their cycle", placed_exact, place_rounds));
    $display("placed aborts: %0d rounds, %0d taken on their cycle", place_rounds, placed_exact);
  endtask

  // ==========================================================================
  // Abort outcome of one completion entry
  // ==========================================================================
  // ABORTED is allowed only for a job rung before the abort and not yet
  // completed, and only if its entry's AW was first presented after the
  // cycle that follows the abort write. Such a job whose entry was presented
  // by then must report its own status. A job whose descriptor read was in
  // flight at the write, or begun by it, must report ABORTED with no task.
  // Its TAG is that of the descriptor, or zero after a failed read, and the
  // entry comparison checks it.
  task automatic check_abort_outcome(input int job, input int status, input int n);
    int          ring;
    logic [39:0] slot;
    longint      presented;
    string       what;
    ring = int'(jobs[job].ring);
    what = $sformatf("ring %0d descriptor %0d", ring, jobs[job].index);
    slot = cpl_base + 40'(64 * ((cpl_written - 1) % cpl_size));
    presented = cpl_aw_at.exists(slot) ? cpl_aw_at[slot] : -1;
    cpl_aw_at.delete(slot);
    if (abortable.exists(job)) entry_gap[job] = int'(abort_at[ring] - presented);
    if (status == `THM_ST_ABORTED) begin
      expect_true(abortable.exists(job), $sformatf("%s: ABORTED without an abort of its ring", what));
      if (abortable.exists(job))
        expect_true(presented > abort_at[ring] + ABORT_KEEP,
                    $sformatf("%s: ABORTED with %0d tasks, entry presented at cycle %0d, by the cycle after the abort at %0d",
                              what, n, presented, abort_at[ring]));
    end else if (abortable.exists(job)) begin
      expect_true(presented >= 0 && presented <= abort_at[ring] + ABORT_KEEP,
                  $sformatf("%s: status %0d with %0d of %0d tasks, entry presented at cycle %0d after the abort at %0d",
                            what, status, n, jobs[job].ntasks, presented, abort_at[ring]));
    end
    if (fetch_aborted.exists(job)) begin
      expect_true(status == `THM_ST_ABORTED && n == 0,
                  $sformatf("%s: status %0d with %0d tasks, its descriptor read was in flight at the abort at cycle %0d",
                            what, status, n, abort_at[ring]));
      fetch_aborted.delete(job);
      fetch_checked++;
    end
    if (placed_offset.exists(job))
      $display("%s: abort placed at offset %0d, taken at offset %0d from the entry's first presentation, status %0d, %0d of %0d tasks",
               what, placed_offset[job], abort_at[ring] - presented, status, n, jobs[job].ntasks);
    entry_at[ring] = port_cycle;

    // A descriptor that was never read is one that the abort completed
    // without reading it.
    if (job == abort_last[ring]) begin
      abort_done[ring] = port_cycle + (desc_read[ring].exists(int'(jobs[job].index)) ? ABORT_END_READ : ABORT_END_SKIPPED);
      $display("abort of ring %0d done at cycle %0d, %0d cycles after the write and %0d after the last entry's response",
               ring, abort_done[ring], abort_done[ring] - abort_at[ring], abort_done[ring] - port_cycle);
    end
  endtask

  // ==========================================================================
  // Bytes of tasks that did not complete
  // ==========================================================================
  // Only beats that a single job writes are checked, because some cases
  // let a feedback job overwrite its first pass's LLRs.
  int           beat_owner  [logic [33:0]];
  bit           owners_made = 0;
  int           partial_n   [int];

  task automatic make_owners();
    foreach (jobs[j])
      for (int k = 0; k < jobs[j].ntasks; k++)
        for (int m = 0; m < tasks[jobs[j].first_task + k].nbeats; m++) begin
          logic [33:0] key;
          key = beats_exp[tasks[jobs[j].first_task + k].first_beat + m].addr[39:6];
          if (!beat_owner.exists(key))   beat_owner[key] = j;
          else if (beat_owner[key] != j) beat_owner[key] = -1;
        end
    owners_made = 1;
  endtask

  task automatic check_unwritten(input int job, input int n);
    beat_t b;
    int    stray;
    if (!owners_made) make_owners();
    stray = 0;
    for (int k = n; k < jobs[job].ntasks; k++)
      for (int m = 0; m < tasks[jobs[job].first_task + k].nbeats; m++) begin
        b = beats_exp[tasks[jobs[job].first_task + k].first_beat + m];
        if (beat_owner[b.addr[39:6]] != job) continue;
        for (int y = 0; y < 64; y++)
          if (b.mask[y] && u_mem.written(b.addr + 40'(y))) begin
            if (stray == 0)
              fail($sformatf("ring %0d descriptor %0d: task %0d wrote byte %h, but %0d of %0d tasks completed",
                             jobs[job].ring, jobs[job].index, k, b.addr + 40'(y), n, jobs[job].ntasks));
            stray++;
          end
      end
    if (stray == 0 && n < jobs[job].ntasks) passed++;
  endtask

  task automatic note_partial(input int job, input int n);
    if (n >= jobs[job].ntasks) return;
    partial_n[job] = n;
    check_unwritten(job, n);
  endtask

  // Late writes of tasks that did not complete would show only now.
  task automatic random_final();
    foreach (partial_n[job]) check_unwritten(job, partial_n[job]);
    placed_final();
    for (int r = 0; r < 2; r++)
      if (abort_at[r] >= 0)
        expect_true(abort_done[r] >= 0, $sformatf("ring %0d: the abort at cycle %0d never finished", r, abort_at[r]));
    if (mix_seed > 0)
      $display("random mix %0d: %0d aborts, %0d jobs with tasks not completed, %0d reads of the abort registers",
               mix_seed, aborts_seen, partial_n.size(), abort_reads);
    if (aborts_seen > 0)
      $display("aborts: %0d descriptor reads presented after their abort write, the latest %0d cycles after it, %0d jobs read across an abort, %0d reads of Rn_ABORT judged, %0d of them next to the end",
               late_reads, late_delay, fetch_checked, abort_judged, abort_edges);
  endtask

  task automatic clear_abort_state();
    abort_at    = '{-1, -1};
    abort_done  = '{-1, -1};
    abort_last  = '{-1, -1};
    abort_seen0 = '{0, 0};
    prior_at    = '{-1, -1};
    prior_done  = '{-1, -1};
    entry_at    = '{-1, -1};
    tail_seen   = '{0, 0};
    abort_read_ok = '{0, 0};
    rung_total  = '{ring_next[0], ring_next[1]};
    abortable.delete();
    fetch_aborted.delete();
    partial_n.delete();
    cpl_aw_at.delete();
  endtask
