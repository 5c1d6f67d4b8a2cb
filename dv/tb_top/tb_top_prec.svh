// ============================================================================
// tb_top_prec.svh : precoder weights, records and entries by the chapter
// ============================================================================

  // ==========================================================================
  // Precoder jobs
  // ==========================================================================
  localparam int    PREC_RE_COUNT    = 16;
  localparam int    PREC_ANTENNAS    = 16;
  localparam int    CHAN_RECORD      = 576;
  localparam real   WEIGHT_ONE       = 16384.0;

  // Largest relative error of a column power (per layer) or of the PRB's
  // power (total) of unsaturated weights. The rounding of each part to
  // s1.14 and the inverse square root move a unit column's power by at
  // most 6e-4 together.
  localparam real   PREC_POWER_TOL   = 2.0e-3;

  // Largest error of a ratio of two column powers under total
  // normalization against the ratio of the record's column powers. Each dB
  // value is within 0.04 dB and rounded to 1/256 dB, and the weights add
  // their rounding. Columns below 1/64 of the PRB's largest one are left
  // out, because the rounding of their weights then dominates.
  localparam real   PREC_RATIO_TOL   = 0.025;
  localparam real   PREC_RATIO_FLOOR = 1.0 / 64.0;

  // Descriptor fields of a precoder job, as read at the ports
  typedef struct {
    bit          active;
    bit          norm;
    int          nl;
    int          nranges;
    int          first [8];
    int          last  [8];
    logic [39:0] chan_base;
    logic [39:0] llr_base;
    logic [39:0] llr_size;
    logic [39:0] stat_base;
    logic [39:0] stat_size;
  } prec_job_t;

  typedef struct {
    logic [39:0] addr;
    int          beat;
    int          ring;
    bit          bad;
  } prec_read_t;

  prec_job_t    prec_jobs      [int];
  bit           other_jobs     [int];
  prec_read_t   prec_reads     [int];
  logic [511:0] prec_desc_lo   [logic [33:0]];
  bit           prec_lo_bad    [logic [33:0]];
  int           prec_judged    = 0;
  int           prec_reads_judged = 0;
  int           prec_flag_seen [3] = '{0, 0, 0};
  real          prec_worst_power = 0.0;
  real          prec_worst_ratio = 0.0;

  function automatic int prec_key(input int ring, input int index);
    return (ring << 16) | index;
  endfunction

  // PRB of the task with index seq, in range order
  function automatic int prec_prb(input prec_job_t p, input int seq);
    int left;
    left = seq;
    for (int r = 0; r < p.nranges; r++) begin
      if (left <= p.last[r] - p.first[r]) return p.first[r] + left;
      left -= p.last[r] - p.first[r] + 1;
    end
    return -1;
  endfunction

  function automatic int prec_task_count(input prec_job_t p);
    int count;
    count = 0;
    for (int r = 0; r < p.nranges; r++) count += p.last[r] - p.first[r] + 1;
    return count;
  endfunction

  // Returns 1 for a descriptor with PREC set
  function automatic bit prec_decode(input logic [511:0] lo, input logic [511:0] hi, output prec_job_t p);
    p.active  = 1;
    p.norm    = lo[35];
    p.nl      = int'(lo[39:36]);
    p.nranges = int'(lo[42:40]) + 1;
    for (int r = 0; r < 8; r++) begin
      p.first[r] = int'(lo[32*(4+r) +: 9]);
      p.last[r]  = int'(lo[32*(4+r) + 16 +: 9]);
    end
    p.chan_base = {hi[32*(16-16) +: 8], lo[32*15 +: 32]};
    p.llr_base  = {hi[32*(25-16) +: 8], hi[32*(24-16) +: 32]};
    p.llr_size  = 40'(hi[32*(26-16) +: 32]);
    p.stat_base = {hi[32*(28-16) +: 8], hi[32*(27-16) +: 32]};
    p.stat_size = 40'(hi[32*(29-16) +: 32]);
    return lo[34];
  endfunction

  // A beat inside the first 64 (NL + 1) bytes of the channel record of a
  // PRB of a precoder job in flight
  function automatic bit prec_record_beat(input logic [39:0] addr);
    longint offset;
    int     prb;
    foreach (prec_jobs[key])
      if (prec_jobs[key].active && addr >= prec_jobs[key].chan_base) begin
        offset = longint'(addr - prec_jobs[key].chan_base);
        prb    = int'(offset / CHAN_RECORD);
        if (offset % CHAN_RECORD < 64 * (prec_jobs[key].nl + 1))
          for (int r = 0; r < prec_jobs[key].nranges; r++)
            if (prb >= prec_jobs[key].first[r] && prb <= prec_jobs[key].last[r]) return 1;
      end
    return 0;
  endfunction

  function automatic bit prec_any_active();
    foreach (prec_jobs[key]) if (prec_jobs[key].active) return 1;
    return 0;
  endfunction

  function automatic int prec_ring_of(input logic [39:0] addr);
    for (int r = 0; r < 2; r++)
      if (ring_size[r] != 0 && addr >= ring_base[r] && addr < ring_base[r] + 40'(128 * ring_size[r])) return r;
    return -1;
  endfunction

  // ==========================================================================
  // Descriptor reads and weight beats at the ports
  // ==========================================================================
  // A descriptor read with a failed beat, or one without PREC, drops what
  // an earlier job of the same slot left. While only precoder jobs are in
  // flight, every other read must fall inside their channel records
  // (interface chapter, section 5.3).
  always @(posedge clk) begin
    logic [39:0] a;
    int          r, key;
    prec_job_t   p;
    if (!rst_n) begin
      prec_jobs.delete();
      other_jobs.delete();
      prec_reads.delete();
      prec_desc_lo.delete();
      prec_lo_bad.delete();
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        r = prec_ring_of(m_axi_araddr);
        if (r >= 0) begin
          prec_reads[int'(m_axi_arid)] = '{m_axi_araddr, 0, r, 0};
        end else if (other_jobs.size() == 0 && prec_any_active()) begin
          for (int beat = 0; beat <= int'(m_axi_arlen); beat++)
            if (!prec_record_beat(m_axi_araddr + 40'(64 * beat))) begin
              fail($sformatf("read of %h, beat %0d of a burst at %h, outside the channel records of the precoder jobs in flight",
                             m_axi_araddr + 40'(64 * beat), beat, m_axi_araddr));
              break;
            end
          prec_reads_judged++;
        end
      end
      if (m_axi_rvalid && m_axi_rready && prec_reads.exists(int'(m_axi_rid))) begin
        a   = prec_reads[int'(m_axi_rid)].addr + 40'(64 * prec_reads[int'(m_axi_rid)].beat);
        r   = prec_reads[int'(m_axi_rid)].ring;
        key = prec_key(r, int'((a - ring_base[r]) >> 7));
        if (!a[6]) begin
          prec_desc_lo[a[39:6]] = m_axi_rdata;
          prec_lo_bad[a[39:6]]  = (m_axi_rresp != 2'b00);
        end else if (prec_desc_lo.exists(a[39:6] - 34'd1)) begin
          prec_jobs.delete(key);
          other_jobs.delete(key);
          if (!prec_lo_bad[a[39:6] - 34'd1] && m_axi_rresp == 2'b00) begin
            if (prec_decode(prec_desc_lo[a[39:6] - 34'd1], m_axi_rdata, p)) prec_jobs[key] = p;
            else                                                            other_jobs[key] = 1;
          end
          prec_desc_lo.delete(a[39:6] - 34'd1);
          prec_lo_bad.delete(a[39:6] - 34'd1);
        end
        prec_reads[int'(m_axi_rid)].beat++;
        if (m_axi_rlast) prec_reads.delete(int'(m_axi_rid));
      end
    end
  end

  // Every beat of a precoder job's weights is written whole (interface
  // chapter, section 6.5).
  task automatic prec_write_beat(input logic [39:0] addr, input logic [63:0] strb);
    foreach (prec_jobs[key])
      if (prec_jobs[key].active && addr >= prec_jobs[key].llr_base &&
          addr < prec_jobs[key].llr_base + prec_jobs[key].llr_size && strb != '1)
        fail($sformatf("ring %0d descriptor %0d: weight beat at %h written with strobes %h", key >> 16,
                       key & 16'hFFFF, addr, strb));
  endtask

  // ==========================================================================
  // Records and entry of a completed job
  // ==========================================================================
  function automatic int prec_db(input logic [31:0] words [8], input int layer);
    return int'($signed(words[2 + layer / 2][16 * (layer % 2) +: 16]));
  endfunction

  // Mean of the packer, rounded half up
  function automatic int prec_mean(input int total, input int count);
    int numerator, denominator, quotient;
    if (count == 0) return 0;
    numerator   = 2 * total + count;
    denominator = 2 * count;
    quotient    = numerator / denominator;
    if (numerator % denominator != 0 && numerator < 0) quotient--;
    return quotient;
  endfunction

  function automatic bit prec_in_failed(input logic [39:0] addr, input int bytes);
    for (int b = 0; b < bytes; b += 64)
      if (in_failed_burst(addr + 40'(b))) return 1;
    return in_failed_burst(addr + 40'(bytes - 1));
  endfunction

  // The first n tasks of a job, read from memory, and its entry. The model
  // gives every byte too, and these checks add the rules of the interface
  // chapter, sections 6.3 to 6.5, that hold whatever the arithmetic.
  task automatic prec_judge(input prec_job_t p, input logic [511:0] entry, input int status, input int n,
                            input string what);
    logic [31:0] words [8];
    logic [31:0] cpl   [16];
    logic [31:0] weight;
    string       problem;
    int          problems, flagged, read_errs, unflagged, prb, top, sums [8];
    longint      wsat;
    real         power [8];
    real         total, largest, ratio, error, re, im;
    bit          undefined, is_flagged, is_read_err, is_znorm;

    problems  = 0;
    flagged   = 0;
    read_errs = 0;
    unflagged = 0;
    wsat      = 0;
    undefined = 0;
    foreach (sums[l]) sums[l] = 0;
    prec_judged++;

    for (int k = 0; k < n; k++) begin
      logic [39:0] stat, base;
      stat = p.stat_base + 40'(32 * k);
      base = p.llr_base + 40'(64 * p.nl * k);
      if (prec_in_failed(stat, 32)) begin
        undefined = 1;
        continue;
      end
      for (int w = 0; w < 8; w++) words[w] = u_mem.peek32(stat + 40'(4 * w));
      prb         = prec_prb(p, k);
      is_flagged  = words[0][11];
      is_read_err = words[0][12];
      is_znorm    = words[0][14];
      problem     = "";

      // Record fields
      if (int'(words[0][8:0]) != prb) problem = $sformatf("PRB %0d, expected %0d", words[0][8:0], prb);
      else if (words[0][10:9] != 2'd0 || words[0][13] || words[0][15])
        problem = $sformatf("occasion, COV_FLAG or bit 15 set in word 0 %h", words[0]);
      else if (int'(words[0][23:16]) != PREC_RE_COUNT)
        problem = $sformatf("RE count %0d, expected %0d", words[0][23:16], PREC_RE_COUNT);
      else if (words[0][31:30] != 2'd0) problem = $sformatf("bits 31:30 of word 0 %h set", words[0]);
      else if ((is_read_err || is_znorm) && !is_flagged) problem = $sformatf("READ_ERR or ZNORM without FLAGGED, word 0 %h", words[0]);
      else if (is_read_err && is_znorm) problem = $sformatf("ZNORM set with READ_ERR, word 0 %h", words[0]);
      else if (words[1][31:16] != 16'd0) problem = $sformatf("word 1 [31:16] reads %h", words[1][31:16]);
      else if (words[6] != 0 || words[7] != 0) problem = $sformatf("words 6 and 7 read %h %h", words[6], words[7]);
      else if (is_flagged && (words[1] != 0 || words[2] != 0 || words[3] != 0 || words[4] != 0 || words[5] != 0))
        problem = "a flagged PRB with weight saturations or column powers";
      else
        for (int l = p.nl; l < 8; l++)
          if (prec_db(words, l) != 0) problem = $sformatf("column power of layer %0d at or above NL", l);

      // Weights
      if (problem == "" && !prec_in_failed(base, 64 * p.nl)) begin
        foreach (power[l]) power[l] = 0.0;
        for (int m = 0; m < PREC_ANTENNAS; m++)
          for (int l = 0; l < p.nl; l++) begin
            weight = u_mem.peek32(base + 40'(4 * (p.nl * m + l)));
            if (is_flagged && weight != 0)
              problem = $sformatf("a flagged PRB with weight %h at antenna %0d layer %0d", weight, m, l);
            re = real'($signed(weight[15:0])) / WEIGHT_ONE;
            im = real'($signed(weight[31:16])) / WEIGHT_ONE;
            power[l] += re * re + im * im;
          end
        if (!is_flagged && words[1][15:0] == 16'd0) begin
          total   = 0.0;
          largest = 0.0;
          for (int l = 0; l < p.nl; l++) begin
            total += power[l];
            if (power[l] > largest) largest = power[l];
            if (!p.norm) begin
              error = (power[l] > 1.0) ? power[l] - 1.0 : 1.0 - power[l];
              if (error > prec_worst_power) prec_worst_power = error;
              if (error > PREC_POWER_TOL) problem = $sformatf("column %0d has power %f under per-layer normalization", l, power[l]);
            end
          end
          if (p.norm) begin
            error = (total > p.nl) ? (total - p.nl) / p.nl : (p.nl - total) / p.nl;
            if (error > prec_worst_power) prec_worst_power = error;
            if (error > PREC_POWER_TOL) problem = $sformatf("power %f of NL %0d under total normalization", total, p.nl);
            top = 0;
            for (int l = 1; l < p.nl; l++) if (power[l] > power[top]) top = l;
            for (int l = 0; l < p.nl; l++) begin
              if (power[l] < PREC_RATIO_FLOOR * largest || l == top) continue;
              ratio = (power[l] / power[top]) / (10.0 ** (real'(prec_db(words, l) - prec_db(words, top)) / 2560.0));
              error = (ratio > 1.0) ? ratio - 1.0 : 1.0 - ratio;
              if (error > prec_worst_ratio) prec_worst_ratio = error;
              if (error > PREC_RATIO_TOL)
                problem = $sformatf("power of column %0d over column %0d off the record's column powers by %f", l, top, error);
            end
          end
        end
      end

      if (problem == "") passed++;
      else begin
        problems++;
        if (problems <= 4) fail($sformatf("%s task %0d PRB %0d: %s", what, k, prb, problem));
      end

      if (is_flagged) begin
        flagged++;
        prec_flag_seen[is_read_err ? 2 : is_znorm ? 1 : 0]++;
      end else begin
        unflagged++;
        for (int l = 0; l < p.nl; l++) sums[l] += prec_db(words, l);
      end
      read_errs += int'(is_read_err);
      wsat      += longint'(words[1][15:0]);
    end
    if (problems > 4) fail($sformatf("%s: %0d records break the rules in all", what, problems));

    // Entry fields from the records that memory holds
    if (undefined) return;
    for (int w = 0; w < 16; w++) cpl[w] = entry[32*w +: 32];
    problem = "";
    if (int'(cpl[2][15:0]) != n || int'(cpl[2][31:16]) != flagged)
      problem = $sformatf("word 2 reads %h, records give %0d tasks and %0d flagged", cpl[2], n, flagged);
    else if (longint'(cpl[3]) != wsat) problem = $sformatf("word 3 reads %0d, records sum %0d weight saturations", cpl[3], wsat);
    else if (cpl[4] != 0 || cpl[9] != 0) problem = $sformatf("words 4 and 9 read %h %h", cpl[4], cpl[9]);
    else if (status == `THM_ST_DONE && read_errs != 0) problem = $sformatf("DONE with %0d records READ_ERR", read_errs);
    else if (status == `THM_ST_READ_ERR && read_errs == 0) problem = "READ_ERR without a record READ_ERR";
    else
      for (int l = 0; l < 8; l++) begin
        int want, got;
        want = (l < p.nl) ? prec_mean(sums[l], unflagged) : 0;
        got  = int'($signed(cpl[5 + l / 2][16 * (l % 2) +: 16]));
        if (got != want) problem = $sformatf("mean column power of layer %0d reads %0d, records give %0d", l, got, want);
      end
    for (int w = 10; w < 16; w++)
      if (cpl[w] != 0) problem = $sformatf("word %0d reads %h", w, cpl[w]);
    if (problem == "") passed++;
    else fail($sformatf("%s entry: %s", what, problem));
  endtask

  task automatic prec_check_entry(input int ring, input int index, input logic [511:0] entry, input int status,
                                  input int n);
    int key;
    key = prec_key(ring, index);
    other_jobs.delete(key);
    if (!prec_jobs.exists(key)) return;
    prec_jobs[key].active = 0;
    if (status == `THM_ST_DESC_ERR || status == `THM_ST_FETCH_ERR) return;
    prec_judge(prec_jobs[key], entry, status, n, $sformatf("ring %0d descriptor %0d", ring, index));
  endtask

  // Names the field of a precoder job that a differing byte belongs to
  function automatic string prec_byte_name(input int job, input logic [39:0] addr);
    prec_job_t p;
    int        key, offset, seq, inner;
    key = prec_key(int'(jobs[job].ring), int'(jobs[job].index));
    if (!prec_jobs.exists(key)) return "";
    p = prec_jobs[key];
    if (addr >= p.llr_base && addr < p.llr_base + p.llr_size) begin
      offset = int'(addr - p.llr_base);
      seq    = offset / (64 * p.nl);
      inner = offset % (64 * p.nl);
      return $sformatf(", PRB %0d weight of antenna %0d layer %0d, %s part", prec_prb(p, seq), inner / (4 * p.nl),
                       (inner / 4) % p.nl, (inner % 4 < 2) ? "in-phase" : "quadrature");
    end
    if (addr >= p.stat_base && addr < p.stat_base + p.stat_size) begin
      offset = int'(addr - p.stat_base);
      inner = (offset % 32) / 4;
      return $sformatf(", PRB %0d record word %0d (%s)", prec_prb(p, offset / 32), inner,
                       inner == 0 ? "PRB, flags, RE count, block exponent" : inner == 1 ? "weight saturations" :
                       inner < 6 ? $sformatf("column powers of layers %0d and %0d", 2 * inner - 4, 2 * inner - 3) :
                       "zero");
    end
    return "";
  endfunction

  // A case whose model runs precoder tasks must have had a precoder job
  // judged, so that a descriptor missed at the port cannot pass unseen.
  task automatic prec_final();
    int          fd, count, expected;
    logic [31:0] ring, index, mode, steps, flags, cov_errs, record_errs;
    expected = 0;
    open_vector({vec_dir, "/top_irc_cover.txt"}, fd, count);
    if (fd == 0) return;
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h %h %h %h %h %h %h", ring, index, mode, steps, flags, cov_errs, record_errs) != 7) begin
        fail($sformatf("top_irc_cover.txt ends after %0d jobs", i));
        break;
      end
      if (mode == 32'd4 && steps != 0) expected++;
    end
    $fclose(fd);
    if (expected == 0) return;
    $display("precoder: %0d of %0d jobs with tasks judged, %0d reads judged while only precoder jobs ran", prec_judged,
             expected, prec_reads_judged);
    expect_true(prec_judged != 0, "no precoder job was judged, although the model runs precoder tasks");
  endtask

  // ==========================================================================
  // Rules against the model's own files
  // ==========================================================================
  // With +PREC_FILES the testbench runs no job. It places the expected
  // writes of each precoder job in memory, one job at a time, and judges
  // them with the checks above, so that the checks are shown to pass on
  // the model's data before the block is run against them.
  task automatic prec_check_files();
    logic [39:0]  base [2];
    logic [511:0] lo, hi;
    prec_job_t    p;
    beat_t        b;
    task_t        t;
    int           checked;
    base = '{'0, '0};
    foreach (prog[i])
      if (prog[i].op == 0)
        case (prog[i].addr)
          12'h040, 12'h060: base[prog[i].addr[5]][31:0]  = prog[i].data & 32'hFFFF_FF80;
          12'h044, 12'h064: base[prog[i].addr[5]][39:32] = prog[i].data[7:0];
          default: ;
        endcase
    checked = 0;
    foreach (jobs[j]) begin
      if (err_mix > 0) begin
        lo = desc_entries[j].beat0;
        hi = desc_entries[j].beat1;
      end else begin
        lo = u_mem.peek_beat(base[jobs[j].ring] + 40'(128 * int'(jobs[j].index)));
        hi = u_mem.peek_beat(base[jobs[j].ring] + 40'(128 * int'(jobs[j].index)) + 40'd64);
      end
      if (!prec_decode(lo, hi, p) || jobs[j].cpl[58:56] == `THM_ST_DESC_ERR || jobs[j].cpl[58:56] == `THM_ST_FETCH_ERR)
        continue;
      for (int k = 0; k < jobs[j].ntasks; k++) begin
        t = tasks[jobs[j].first_task + k];
        for (int m = 0; m < t.nbeats; m++) begin
          b = beats_exp[t.first_beat + m];
          u_mem.poke_beat(b.addr, b.data, b.mask);
        end
      end
      prec_judge(p, jobs[j].cpl, int'(jobs[j].cpl[58:56]), jobs[j].ntasks,
                 $sformatf("ring %0d descriptor %0d (files)", jobs[j].ring, jobs[j].index));
      checked++;
    end
    expect_true(checked != 0, "no precoder job in the case's files");
    $display("precoder files: %0d jobs judged, flags by pivot %0d, zero norm %0d, read error %0d", checked,
             prec_flag_seen[0], prec_flag_seen[1], prec_flag_seen[2]);
    $display("precoder files: largest power error %f, largest column ratio error %f", prec_worst_power,
             prec_worst_ratio);
  endtask
