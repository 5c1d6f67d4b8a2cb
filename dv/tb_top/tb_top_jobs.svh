// ============================================================================
// tb_top_jobs.svh : vector loading and completion scoreboard
// ============================================================================

  // ==========================================================================
  // Expected data
  // ==========================================================================
  typedef struct packed {
    logic [3:0]   op;
    logic [11:0]  addr;
    logic [31:0]  data;
  } prog_op_t;

  typedef struct packed {
    logic         ring;
    logic [15:0]  index;
    int           ntasks;
    int           first_task;
    logic [511:0] cpl;
  } job_t;

  typedef struct packed {
    int           first_beat;
    int           nbeats;
    logic [511:0] part;
  } task_t;

  typedef struct packed {
    logic [39:0]  addr;
    logic [511:0] data;
    logic [63:0]  mask;
  } beat_t;

  prog_op_t      prog       [$];
  job_t          jobs       [$];
  task_t         tasks      [$];
  beat_t         beats_exp  [$];
  logic [63:0]   exp_mask   [logic [33:0]];
  int            ring_jobs  [2][$];
  int            ring_next  [2];
  int            tasks_done;
  int            fault_job  = -1;

  // ==========================================================================
  // Files
  // ==========================================================================
  task automatic open_vector(input string path, output int fd, output int count);
    count = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    if ($fscanf(fd, "%h", count) != 1) fail($sformatf("%s has no header", path));
  endtask

  task automatic load_program(input string path);
    int          fd, count;
    logic [31:0] op, addr, data;
    prog_op_t    p;
    open_vector(path, fd, count);
    if (fd == 0) return;
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h %h %h", op, addr, data) != 3) begin
        fail($sformatf("%s ends after %0d operations", path, i));
        break;
      end
      p.op   = op[3:0];
      p.addr = addr[11:0];
      p.data = data;
      prog.push_back(p);
    end
    $fclose(fd);
  endtask

  task automatic load_expected(input string path);
    int           fd, count;
    logic [31:0]  ring, index, ntasks, nbeats;
    logic [63:0]  addr, mask;
    logic [511:0] data, part;
    job_t         j;
    task_t        t;
    beat_t        b;
    open_vector(path, fd, count);
    if (fd == 0) return;
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h %h %h", ring, index, ntasks) != 3) begin
        fail($sformatf("%s ends after %0d jobs", path, i));
        break;
      end
      j.ring       = ring[0];
      j.index      = index[15:0];
      j.ntasks     = int'(ntasks);
      j.first_task = tasks.size();
      for (int k = 0; k < j.ntasks; k++) begin
        void'($fscanf(fd, "%h %h", nbeats, part));
        t.first_beat = beats_exp.size();
        t.nbeats     = int'(nbeats);
        t.part       = part;
        for (int m = 0; m < t.nbeats; m++) begin
          void'($fscanf(fd, "%h %h %h", addr, data, mask));
          b.addr = addr[39:0];
          b.data = data;
          b.mask = mask;
          beats_exp.push_back(b);
          if (exp_mask.exists(b.addr[39:6])) exp_mask[b.addr[39:6]] |= b.mask;
          else                               exp_mask[b.addr[39:6]] = b.mask;
        end
        tasks.push_back(t);
      end
      void'($fscanf(fd, "%h", data));
      j.cpl = data;
      ring_jobs[j.ring].push_back(jobs.size());
      jobs.push_back(j);
    end
    $fclose(fd);
    ring_next[0] = 0;
    ring_next[1] = 0;
    tasks_done   = 0;
  endtask

  // Kind 1 fails the read beat at the address, kind 2 the write burst that
  // covers it. Kind 3 fails the first read of the beat only, and kind 4
  // every read after the first.
  task automatic load_faults(input bit report);
    int          fd, count;
    logic [31:0] kind;
    logic [63:0] addr;
    open_vector({vec_dir, "/top_faults.txt"}, fd, count);
    if (fd == 0) return;
    for (int i = 0; i < count; i++) begin
      void'($fscanf(fd, "%h %h", kind, addr));
      if (kind == 1) begin
        u_mem.add_read_error({addr[39:6], 6'd0}, {addr[39:6], 6'd0} + 40'd64);
      end else if (kind == 3 || kind == 4) begin
        u_mem.add_counted_error({addr[39:6], 6'd0}, kind == 4);
      end else begin
        u_mem.add_write_error({addr[39:6], 6'd0}, {addr[39:6], 6'd0} + 40'd64);
      end
      if (report) $display("fault: kind %0d at %h", kind, addr[39:0]);
    end
    $fclose(fd);
  endtask

  // Fails the first write beat of the middle task of the first job with
  // tasks. That job must complete with WRITE_ERR.
  task automatic add_write_fault();
    task_t t;
    foreach (jobs[i]) begin
      if (jobs[i].ntasks == 0) continue;
      t = tasks[jobs[i].first_task + jobs[i].ntasks / 2];
      if (t.nbeats == 0) continue;
      fault_job = i;
      u_mem.add_write_error(beats_exp[t.first_beat].addr, beats_exp[t.first_beat].addr + 40'd64);
      $display("fault: write at %h, ring %0d descriptor %0d task %0d", beats_exp[t.first_beat].addr,
               jobs[i].ring, jobs[i].index, jobs[i].ntasks / 2);
      return;
    end
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  task automatic check_unexpected(input logic [39:0] addr, input logic [63:0] strb);
    logic [63:0] allowed;
    if (cpl_size != 0 && addr >= cpl_base && addr < cpl_base + 40'(64 * cpl_size)) return;
    allowed = exp_mask.exists(addr[39:6]) ? exp_mask[addr[39:6]] : 64'd0;
    if ((strb & ~allowed) != 0)
      fail($sformatf("write at %h with strobes %h touches bytes %h that no job writes", addr, strb, strb & ~allowed));
  endtask

  // Bytes of a burst answered with SLVERR are undefined in memory.
  function automatic bit in_failed_burst(input logic [39:0] addr);
    foreach (failed_lo[i])
      if (addr >= failed_lo[i] && addr < failed_hi[i]) return 1;
    return 0;
  endfunction

  // Memory must hold every byte that the first n tasks of the job write.
  task automatic check_task_memory(input int job, input int n);
    task_t        t;
    beat_t        b;
    logic [511:0] got;
    int           wrong;
    logic [39:0]  first_addr;
    logic [7:0]   first_got, first_want;
    for (int k = 0; k < n; k++) begin
      t     = tasks[jobs[job].first_task + k];
      wrong = 0;
      for (int m = 0; m < t.nbeats; m++) begin
        b = beats_exp[t.first_beat + m];
        if (in_failed_burst(b.addr)) continue;
        got = u_mem.peek_beat(b.addr);
        for (int y = 0; y < 64; y++)
          if (b.mask[y] && got[8*y +: 8] !== b.data[8*y +: 8]) begin
            if (wrong == 0) begin
              first_addr = b.addr + 40'(y);
              first_got  = got[8*y +: 8];
              first_want = b.data[8*y +: 8];
            end
            wrong++;
          end
      end
      if (wrong == 0) passed++;
      else fail($sformatf("ring %0d descriptor %0d task %0d: %0d bytes differ, first %h reads %h (%s), expected %h%s",
                          jobs[job].ring, jobs[job].index, k, wrong, first_addr, first_got,
                          u_mem.written(first_addr) ? "written" : "never written", first_want,
                          prec_byte_name(job, first_addr)));
    end
  endtask

  task automatic compare_entry(input logic [511:0] got, input logic [511:0] want, input string what);
    if (got === want) begin
      passed++;
      return;
    end
    fail($sformatf("%s: completion entry differs", what));
    for (int w = 0; w < 16; w++)
      if (got[32*w +: 32] !== want[32*w +: 32])
        $display("  word %0d: %h, expected %h", w, got[32*w +: 32], want[32*w +: 32]);
  endtask

  // A full run must match the job's entry. An aborted or failed job is
  // compared with the entry the model gives after its reported task count.
  task automatic match_completion(input logic [511:0] entry);
    int           ring, index, status, n, job;
    logic [511:0] want;
    string        what;
    ring   = int'(entry[48]);
    index  = int'(entry[47:32]);
    status = int'(entry[58:56]);
    n      = int'(entry[79:64]);
    what   = $sformatf("ring %0d descriptor %0d", ring, index);
    if (ring_next[ring] >= ring_jobs[ring].size()) begin
      fail($sformatf("%s: completion beyond the jobs of the ring", what));
      return;
    end
    job = ring_jobs[ring][ring_next[ring]];
    ring_next[ring]++;
    tasks_done += n;
    if (int'(jobs[job].index) != index) begin
      fail($sformatf("%s: completion out of order, expected descriptor %0d", what, jobs[job].index));
      return;
    end
    check_abort_outcome(job, status, n);
    check_error_outcome(job, status, n);
    prec_check_entry(ring, index, entry, status, n);
    if (job == fault_job)
      expect_true(status == `THM_ST_WRITE_ERR || status == `THM_ST_ABORTED,
                  $sformatf("%s: status %0d after a failed write, expected WRITE_ERR", what, status));

    if (entry === jobs[job].cpl) begin
      passed++;
      check_task_memory(job, jobs[job].ntasks);
      $display("%s: completed at %0d cycles after the first doorbell, status %0d, %0d tasks", what,
               cycle - first_doorbell, status, n);
      desc_read[ring].delete(index);
      return;
    end
    if (n > jobs[job].ntasks || (n < jobs[job].ntasks && status != `THM_ST_ABORTED &&
                                 status != `THM_ST_READ_ERR && !write_fault_job(job))) begin
      fail($sformatf("%s: %0d tasks completed of %0d, status %0d", what, n, jobs[job].ntasks, status));
      return;
    end

    // Timing decides the task count of an aborted or failed job. The entry
    // must then equal the model's entry after that many tasks, with the
    // status of the full run, or ABORTED, or WRITE_ERR after a write fault.
    if (n == 0) begin
      want         = '0;
      want[31:0]   = (desc_read[ring].exists(index)) ? jobs[job].cpl[31:0] : 32'd0;
      want[47:32]  = jobs[job].index;
      want[48]     = jobs[job].ring;
      want[58:56]  = jobs[job].cpl[58:56];
    end else begin
      want = tasks[jobs[job].first_task + n - 1].part;
    end
    if (status == `THM_ST_ABORTED || (write_fault_job(job) && status == `THM_ST_WRITE_ERR))
      want[58:56] = 3'(status);
    compare_entry(entry, want, what);
    check_task_memory(job, n);
    note_partial(job, n);
    desc_read[ring].delete(index);
    $display("%s: completed at %0d cycles after the first doorbell, status %0d, %0d of %0d tasks", what,
             cycle - first_doorbell, status, n, jobs[job].ntasks);
  endtask

  task automatic restart_expectations();
    ring_next[0] = 0;
    ring_next[1] = 0;
    tasks_done   = 0;
    desc_read[0].delete();
    desc_read[1].delete();
    clear_abort_state();
  endtask

  task automatic check_all_matched();
    for (int r = 0; r < 2; r++)
      expect_true(ring_next[r] == ring_jobs[r].size(),
                  $sformatf("ring %0d: %0d of %0d jobs completed", r, ring_next[r], ring_jobs[r].size()));
  endtask

  function automatic int total_tasks_done();
    return tasks_done;
  endfunction
