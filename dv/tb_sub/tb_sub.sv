// ============================================================================
// tb_sub.sv : array B testbench against the model's vectors
// ============================================================================
`include "thm_defs.vh"

module tb_sub;

`ifdef THM_TB_SETS
  localparam int SETS = `THM_TB_SETS;
`else
  localparam int SETS = 4;
`endif

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                      s_tok_valid = 1'b0;
  logic                      s_tok_ready;
  logic [     `THM_SK_W-1:0] s_tok_data = '0;
  logic                      s_par_we = 1'b0;
  logic [    `THM_PSETW-1:0] s_par_set = '0;
  logic [    `THM_PARAW-1:0] s_par_addr = '0;
  logic [     `THM_PARW-1:0] s_par_data = '0;
  logic                      m_pfree;
  logic                      s_seg_valid = 1'b0;
  logic                      s_seg_ready;
  logic [      `THM_REW-1:0] s_seg_data = '0;
  logic                      s_hhy_valid = 1'b0;
  logic                      s_hhy_ready;
  logic [       `THM_DW-1:0] s_hhy_data = '0;
  logic                      s_hhy_err = 1'b0;
  logic                      s_hhy_last = 1'b0;
  logic                      s_mu_valid = 1'b0;
  logic                      s_mu_ready;
  logic [      `THM_REW-1:0] s_mu_data = '0;
  logic                      m_tok_valid;
  logic                      m_tok_ready = 1'b0;
  logic [     `THM_SK_W-1:0] m_tok_data;
  logic                      m_x_valid;
  logic                      m_x_ready = 1'b0;
  logic [      `THM_REW-1:0] m_x_data;
  logic [ `THM_SUB_MULW-1:0] m_perf_mul;
  logic [`THM_SUB_BUSYW-1:0] m_perf_lanes;

  thm_sub #(
      .SETS(SETS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_tok_valid (s_tok_valid),
      .s_tok_ready (s_tok_ready),
      .s_tok_data  (s_tok_data),
      .s_par_we    (s_par_we),
      .s_par_set   (s_par_set),
      .s_par_addr  (s_par_addr),
      .s_par_data  (s_par_data),
      .m_pfree     (m_pfree),
      .s_seg_valid (s_seg_valid),
      .s_seg_ready (s_seg_ready),
      .s_seg_data  (s_seg_data),
      .s_hhy_valid (s_hhy_valid),
      .s_hhy_ready (s_hhy_ready),
      .s_hhy_data  (s_hhy_data),
      .s_hhy_err   (s_hhy_err),
      .s_hhy_last  (s_hhy_last),
      .s_mu_valid  (s_mu_valid),
      .s_mu_ready  (s_mu_ready),
      .s_mu_data   (s_mu_data),
      .m_tok_valid (m_tok_valid),
      .m_tok_ready (m_tok_ready),
      .m_tok_data  (m_tok_data),
      .m_x_valid   (m_x_valid),
      .m_x_ready   (m_x_ready),
      .m_x_data    (m_x_data),
      .m_perf_mul  (m_perf_mul),
      .m_perf_lanes(m_perf_lanes)
  );

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  int                   ntask;
  logic [`THM_SK_W-1:0] tok_v [];
  int                   nre_v [];
  int                   nl_v  [];
  bit                   pass_v[];
  int                   base_v[];
  logic [         35:0] par_v [$ ];
  logic [ `THM_REW-1:0] hhy_v [$ ];
  logic [ `THM_REW-1:0] mu_v  [$ ];
  logic [ `THM_REW-1:0] x_v   [$ ];

  task automatic expect_fields(int code, int fields, string what);
    if (code != fields) $fatal(1, "vector read of %s: %0d of %0d fields", what, code, fields);
  endtask

  task automatic read_vectors(string dir);
    int fin;
    int fout;
    int n;
    int count;
    logic [`THM_SK_W-1:0] tok;
    logic [`THM_SK_W-1:0] tok_out;
    logic [35:0] word;
    logic [`THM_REW-1:0] vec_a;
    logic [`THM_REW-1:0] vec_b;
    fin  = $fopen({dir, "/sub_in.txt"}, "r");
    fout = $fopen({dir, "/sub_out.txt"}, "r");
    if (fin == 0 || fout == 0) $fatal(1, "cannot open the vectors in %s", dir);
    n = $fscanf(fin, "%h", count);
    expect_fields(n, 1, "the task count of sub_in.txt");
    n = $fscanf(fout, "%h", ntask);
    expect_fields(n, 1, "the task count of sub_out.txt");
    if (count != ntask) $fatal(1, "vector files disagree on the task count");
    if (ntask == 0) $fatal(1, "no task in %s", dir);
    tok_v  = new[ntask];
    nre_v  = new[ntask];
    nl_v   = new[ntask];
    pass_v = new[ntask];
    base_v = new[ntask];
    for (int t = 0; t < ntask; t++) begin
      n = $fscanf(fin, "%h", tok);
      expect_fields(n, 1, "an input token");
      n = $fscanf(fout, "%h", tok_out);
      expect_fields(n, 1, "an output token");
      if (tok != tok_out) $fatal(1, "task %0d: input and output tokens differ", t);
      tok_v[t]  = tok;
      nre_v[t]  = int'(tok[`THM_TK_NRE]);
      nl_v[t]   = int'(tok[`THM_TK_NL]);
      pass_v[t] = tok[`THM_TK_PASS];
      base_v[t] = hhy_v.size();
      for (int a = 0; a < 80; a++) begin
        n = $fscanf(fin, "%h", word);
        expect_fields(n, 1, "a parameter word");
        par_v.push_back(word);
      end
      for (int r = 0; r < nre_v[t]; r++) begin
        n = $fscanf(fin, "%h %h", vec_a, vec_b);
        expect_fields(n, 2, "an H^H y and mu pair");
        hhy_v.push_back(vec_a);
        mu_v.push_back(vec_b);
        n = $fscanf(fout, "%h", vec_a);
        expect_fields(n, 1, "an x vector");
        x_v.push_back(vec_a);
      end
    end
    $fclose(fin);
    $fclose(fout);
  endtask

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------
  int                     seq          [ $];
  int                     nstress;
  bit                     stop;
  int                     gap_pct;
  int                     ready_pct;
  int                     free_sets;
  int                     tok_seen;
  int                     x_seen;
  int                     x_total;
  int                     task_errors  [];
  int                     errors;
  longint                 cycle;
  longint                 q1_cycle;
  longint                 q3_cycle;
  longint                 q1_ops;
  longint                 q1_busy;
  longint                 q3_busy;
  longint                 lane_busy;
  longint                 mul_busy;
  longint                 q3_ops;
  longint                 ops_seen;
  longint                 last_x_cycle;

  // Handshakes are sampled at the rising edge and acted on at the falling
  // edge, where every driver of the testbench changes its signals.
  bit                     tok_in_fire;
  bit                     seg_fire;
  bit                     hhy_fire;
  bit                     mu_fire;
  bit                     pfree_seen;
  bit                     tok_out_fire;
  bit                     x_fire;
  logic   [`THM_SK_W-1:0] tok_out_data;
  logic   [ `THM_REW-1:0] x_out_data;

  always @(posedge clk) begin
    cycle        <= cycle + 1;
    lane_busy    <= lane_busy + longint'(m_perf_lanes);
    mul_busy     <= mul_busy + longint'(m_perf_mul);
    tok_in_fire  <= s_tok_valid && s_tok_ready;
    seg_fire     <= s_seg_valid && s_seg_ready;
    hhy_fire     <= s_hhy_valid && s_hhy_ready;
    mu_fire      <= s_mu_valid && s_mu_ready;
    pfree_seen   <= m_pfree;
    tok_out_fire <= m_tok_valid && m_tok_ready;
    x_fire       <= m_x_valid && m_x_ready;
    tok_out_data <= m_tok_data;
    x_out_data   <= m_x_data;
  end

  function automatic logic [`THM_SK_W-1:0] seq_token(int pos);
    logic [`THM_SK_W-1:0] tok;
    tok = tok_v[seq[pos]];
    tok[`THM_SK_PSET] = 2'(pos % SETS);
    return tok;
  endfunction

  function automatic int gap();
    if (gap_pct != 0 && ($urandom % 100) < gap_pct) return 1 + $urandom % 4;
    return 0;
  endfunction

  // Parameter set and token of each task
  task automatic drive_ldl();
    for (int pos = 0; pos < seq.size() && !stop; pos++) begin
      int t = seq[pos];
      while (free_sets == 0 && !stop) @(negedge clk);
      if (stop) break;
      free_sets--;
      for (int a = 0; a < 80 && !stop; a++) begin
        s_par_we = 1'b0;
        repeat (gap()) @(negedge clk);
        s_par_we   = 1'b1;
        s_par_set  = 2'(pos % SETS);
        s_par_addr = 7'(a);
        s_par_data = par_v[80*t+a];
        @(negedge clk);
      end
      s_par_we = 1'b0;
      repeat (gap()) @(negedge clk);
      s_tok_valid = 1'b1;
      s_tok_data  = seq_token(pos);
      do @(negedge clk); while (!tok_in_fire && !stop);
      s_tok_valid = 1'b0;
    end
  endtask

  task automatic drive_seg();
    for (int pos = 0; pos < seq.size() && !stop; pos++) begin
      int t = seq[pos];
      if (pass_v[t]) continue;
      for (int r = 0; r < nre_v[t] && !stop; r++) begin
        s_seg_valid = 1'b0;
        repeat (gap()) @(negedge clk);
        s_seg_valid = 1'b1;
        s_seg_data  = hhy_v[base_v[t]+r];
        do @(negedge clk); while (!seg_fire && !stop);
      end
      s_seg_valid = 1'b0;
    end
  endtask

  task automatic drive_hhy();
    for (int pos = 0; pos < seq.size() && !stop; pos++) begin
      int t = seq[pos];
      if (!pass_v[t]) continue;
      for (int r = 0; r < nre_v[t] && !stop; r += 2) begin
        s_hhy_valid = 1'b0;
        repeat (gap()) @(negedge clk);
        s_hhy_valid = 1'b1;
        s_hhy_data  = {hhy_v[base_v[t]+r+1], hhy_v[base_v[t]+r]};
        s_hhy_last  = (r + 2 >= nre_v[t]);
        do @(negedge clk); while (!hhy_fire && !stop);
      end
      s_hhy_valid = 1'b0;
      s_hhy_last  = 1'b0;
    end
  endtask

  task automatic drive_mu();
    for (int pos = 0; pos < seq.size() && !stop; pos++) begin
      int t = seq[pos];
      if (!pass_v[t]) continue;
      for (int r = 0; r < nre_v[t] && !stop; r++) begin
        s_mu_valid = 1'b0;
        repeat (gap()) @(negedge clk);
        s_mu_valid = 1'b1;
        s_mu_data  = mu_v[base_v[t]+r];
        do @(negedge clk); while (!mu_fire && !stop);
      end
      s_mu_valid = 1'b0;
    end
  endtask

  // Output checks, with backpressure
  task automatic watch_outputs();
    int pos = 0;
    int r = 0;
    int xpos = 0;
    while (!stop) begin
      m_tok_ready = ($urandom % 100) < ready_pct;
      m_x_ready   = ($urandom % 100) < ready_pct;
      @(negedge clk);
      if (pfree_seen) free_sets++;
      if (tok_out_fire) begin
        if (pos >= seq.size()) begin
          $error("token beyond the end of the run");
          errors++;
        end else begin
          if (tok_out_data !== seq_token(pos)) begin
            $error("task %0d: token differs", pos);
            task_errors[pos]++;
          end
          pos++;
          tok_seen = pos;
        end
      end
      if (x_fire) begin
        if (xpos >= seq.size()) begin
          $error("x beyond the end of the run");
          errors++;
        end else begin
          int t = seq[xpos];
          if (xpos >= tok_seen) begin
            $error("task %0d: x before its token", xpos);
            task_errors[xpos]++;
          end
          if (x_out_data !== x_v[base_v[t]+r]) begin
            if (task_errors[xpos] < 4) begin
              $error("task %0d (NL %0d, pass %0d) RE %0d: x %h, expected %h", xpos, nl_v[t],
                     pass_v[t], r, x_out_data, x_v[base_v[t]+r]);
            end
            task_errors[xpos]++;
          end
          x_seen++;
          ops_seen += pass_v[t] ? 136 : 72;
          last_x_cycle = cycle;
          if (x_seen == x_total / 4) begin
            q1_cycle = cycle;
            q1_ops   = ops_seen;
            q1_busy  = lane_busy;
          end
          if (x_seen == 3 * x_total / 4) begin
            q3_cycle = cycle;
            q3_ops   = ops_seen;
            q3_busy  = lane_busy;
          end
          r++;
          if (r == nre_v[t]) begin
            r = 0;
            xpos++;
          end
        end
      end
    end
    m_tok_ready = 1'b0;
    m_x_ready   = 1'b0;
  endtask

  // Lane operations and multipliers of one RE. Every program operation is
  // one lane busy for one cycle. Forward and back substitution and T mu are
  // complex (three multipliers), scaling and bias real (two).
  function automatic longint re_lanes(int t);
    int nl = nl_v[t];
    return longint'(nl * (nl - 1) + 2 * nl + (pass_v[t] ? nl * nl : 0));
  endfunction

  function automatic longint re_muls(int t);
    int nl = nl_v[t];
    return longint'(3 * nl * (nl - 1) + 4 * nl + (pass_v[t] ? 3 * nl * nl : 0));
  endfunction

  // Busy counts, checked every cycle against the size of the array
  always @(posedge clk) begin
    if (rst_n && (m_perf_lanes > 6'd32 || m_perf_mul > 7'(3 * m_perf_lanes) ||
                  m_perf_mul < 7'(2 * m_perf_lanes))) begin
      $error("busy counts out of range: %0d lanes, %0d multipliers", m_perf_lanes, m_perf_mul);
      errors++;
    end
  end

  // One run of the sequence, stopped after cut cycles unless cut is zero
  task automatic run(int cut, longint limit);
    longint start;
    longint lanes_start;
    longint muls_start;
    longint lanes_expected;
    longint muls_expected;
    stop      = 0;
    free_sets = SETS;
    tok_seen  = 0;
    x_seen    = 0;
    ops_seen  = 0;
    x_total   = 0;
    foreach (seq[i]) x_total += nre_v[seq[i]];
    task_errors = new[seq.size()];
    lanes_expected = 0;
    muls_expected  = 0;
    foreach (seq[i]) begin
      lanes_expected += longint'(nre_v[seq[i]]) * re_lanes(seq[i]);
      muls_expected  += longint'(nre_v[seq[i]]) * re_muls(seq[i]);
    end
    @(negedge clk);
    start       = cycle;
    lanes_start = lane_busy;
    muls_start  = mul_busy;
    fork
      drive_ldl();
      drive_seg();
      drive_hhy();
      drive_mu();
      watch_outputs();
      begin
        while (!(x_seen == x_total && tok_seen == seq.size())) begin
          @(negedge clk);
          if (cut != 0 && cycle - start >= cut) begin
            rst_n = 1'b0;
            break;
          end
          if (cycle - start > limit) begin
            $error("watchdog: %0d of %0d x after %0d cycles", x_seen, x_total, cycle - start);
            errors++;
            break;
          end
        end
        repeat (20) @(negedge clk);
        stop = 1;
      end
    join
    s_tok_valid = 1'b0;
    s_seg_valid = 1'b0;
    s_hhy_valid = 1'b0;
    s_mu_valid  = 1'b0;
    s_par_we    = 1'b0;

    // A run cut by a reset leaves no exact count
    if (cut == 0) begin
      $display("lanes busy %0d, expected %0d; multipliers busy %0d, expected %0d",
               lane_busy - lanes_start, lanes_expected, mul_busy - muls_start, muls_expected);
      if (lane_busy - lanes_start != lanes_expected || mul_busy - muls_start != muls_expected) begin
        $error("busy counts of the run differ from the program of its tasks");
        errors++;
      end
    end
  endtask

  task automatic reset_unit();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Throughput
  // --------------------------------------------------------------------------
  // Tasks of 8 layers go back to back and are measured over the middle half
  // of the output. A zero RE count takes 36, 72 and 144 in turn.
  task automatic measure(string name, int first_pass, int feedback, int res, bit at_bound);
    int base = ntask + nstress;
    int made = first_pass + feedback;
    for (int i = 0; i < first_pass; i++) add_stress(1, 8, 0, (res != 0) ? res : 36 << (i % 3));
    for (int i = 0; i < feedback; i++) add_stress(1, 8, 1, (res != 0) ? res : 36 << (i % 3));
    seq.delete();
    for (int i = 0; i < 96; i++) begin
      if (first_pass == 0 || feedback == 0) seq.push_back(base + i % made);
      else seq.push_back(base + (i % 2) * first_pass + (i / 2) % first_pass);
    end
    gap_pct   = 0;
    ready_pct = 100;
    reset_unit();
    run(0, 200000);
    check_run(name);
    $display("%s, 8 layers: %0.3f cycles per RE, lane bound %0.3f, lanes %0.1f%% busy", name,
             real'(q3_cycle - q1_cycle) / real'(3 * x_total / 4 - x_total / 4),
             real'(q3_ops - q1_ops) / 32.0 / real'(3 * x_total / 4 - x_total / 4),
             100.0 * real'(q3_busy - q1_busy) / 32.0 / real'(q3_cycle - q1_cycle));
    if (at_bound && 32 * (q3_cycle - q1_cycle) > q3_ops - q1_ops) begin
      $error("%s: %0d cycles for %0d REs, slower than the lane bound of %0d cycles", name,
             q3_cycle - q1_cycle, 3 * x_total / 4 - x_total / 4, (q3_ops - q1_ops) / 32);
      errors++;
    end
  endtask

  int passed;
  int failed;

  task automatic report_mix();
    int by_nl[9];
    int fb = 0;
    int n36 = 0;
    int n72 = 0;
    int n144 = 0;
    for (int t = 0; t < ntask; t++) begin
      by_nl[nl_v[t]]++;
      fb += pass_v[t];
      n36 += (nre_v[t] == 36);
      n72 += (nre_v[t] == 72);
      n144 += (nre_v[t] == 144);
    end
    $display("tasks: %0d feedback, %0d first pass; 36, 72 and 144 REs: %0d, %0d, %0d", fb,
             ntask - fb, n36, n72, n144);
    $display("tasks by NL 1 to 8: %0d %0d %0d %0d %0d %0d %0d %0d", by_nl[1], by_nl[2], by_nl[3],
             by_nl[4], by_nl[5], by_nl[6], by_nl[7], by_nl[8]);
  endtask

  task automatic check_run(string name);
    int bad = 0;
    foreach (task_errors[i]) begin
      if (task_errors[i] != 0) bad++;
    end
    if (x_seen != x_total) bad += seq.size() - bad;
    passed += seq.size() - bad;
    failed += bad;
    $display("%s: %0d tasks, %0d with errors", name, seq.size(), bad);
  endtask

  // --------------------------------------------------------------------------
  // Reference arithmetic for the stress tasks, checked against the vectors
  // --------------------------------------------------------------------------
  function automatic longint rnd(longint v, int n);
    if (n == 0) return v;
    return (v + (longint'(1) <<< (n - 1))) >>> n;
  endfunction

  function automatic longint sat(longint v, int w);
    longint hi = (longint'(1) <<< (w - 1)) - 1;
    longint lo = -(longint'(1) <<< (w - 1));
    if (v > hi) return hi;
    if (v < lo) return lo;
    return v;
  endfunction

  function automatic longint comp(logic [35:0] word, bit im);
    return im ? longint'($signed(word[35:18])) : longint'($signed(word[17:0]));
  endfunction

  function automatic logic [`THM_REW-1:0] reference_x(int t, logic [`THM_REW-1:0] b,
                                                      logic [`THM_REW-1:0] mu);
    int nl = nl_v[t];
    longint c_re[8], c_im[8], v_re[8], v_im[8], m_re[8], m_im[8];
    longint acc_re, acc_im, t_re, t_im, l_re, l_im, g;
    logic [`THM_REW-1:0] x = '0;
    logic [35:0] word;
    for (int k = 0; k < nl; k++) begin
      m_re[k] = pass_v[t] ? longint'($signed(mu[32*k+:16])) : 0;
      m_im[k] = pass_v[t] ? longint'($signed(mu[32*k+16+:16])) : 0;
    end
    // right-hand side
    for (int k = 0; k < nl; k++) begin
      acc_re = longint'($signed(b[32*k+:16]));
      acc_im = longint'($signed(b[32*k+16+:16]));
      if (!pass_v[t]) begin
        c_re[k] = acc_re <<< 2;
        c_im[k] = acc_im <<< 2;
        continue;
      end
      acc_re = acc_re <<< 17;
      acc_im = acc_im <<< 17;
      for (int j = 0; j < nl; j++) begin
        int lo = (k < j) ? k : j;
        int hi = (k < j) ? j : k;
        word = par_v[80*t+44+8*lo-lo*(lo-1)/2+hi-lo];
        t_re = comp(word, 0);
        t_im = (k > j) ? -comp(word, 1) : comp(word, 1);
        acc_re -= t_re * m_re[j] - t_im * m_im[j];
        acc_im -= t_re * m_im[j] + t_im * m_re[j];
      end
      c_re[k] = sat(rnd(acc_re, 15), 18);
      c_im[k] = sat(rnd(acc_im, 15), 18);
    end
    // forward substitution, in place
    for (int i = 1; i < nl; i++) begin
      acc_re = c_re[i] <<< 12;
      acc_im = c_im[i] <<< 12;
      for (int j = 0; j < i; j++) begin
        word = par_v[80*t+i*(i-1)/2+j];
        l_re = comp(word, 0);
        l_im = comp(word, 1);
        acc_re -= l_re * c_re[j] - l_im * c_im[j];
        acc_im -= l_re * c_im[j] + l_im * c_re[j];
      end
      c_re[i] = sat(rnd(acc_re, 12), 18);
      c_im[i] = sat(rnd(acc_im, 12), 18);
    end
    // scaling
    for (int j = 0; j < nl; j++) begin
      g = longint'(par_v[80*t+28+j][17:0]);
      v_re[j] = sat(rnd(g * c_re[j], 18), 18);
      v_im[j] = sat(rnd(g * c_im[j], 18), 18);
    end
    // back substitution, in place
    for (int i = nl - 2; i >= 0; i--) begin
      acc_re = v_re[i] <<< 12;
      acc_im = v_im[i] <<< 12;
      for (int j = i + 1; j < nl; j++) begin
        word = par_v[80*t+j*(j-1)/2+i];
        l_re = comp(word, 0);
        l_im = comp(word, 1);
        acc_re -= l_re * v_re[j] + l_im * v_im[j];
        acc_im -= l_re * v_im[j] - l_im * v_re[j];
      end
      v_re[i] = sat(rnd(acc_re, 12), 18);
      v_im[i] = sat(rnd(acc_im, 12), 18);
    end
    // bias
    for (int k = 0; k < nl; k++) begin
      word = par_v[80*t+36+k];
      g = longint'(word[17:0]);
      x[32*k+:16]    = 16'(sat(m_re[k] + rnd(g * v_re[k], int'(word[23:18])), 16));
      x[32*k+16+:16] = 16'(sat(m_im[k] + rnd(g * v_im[k], int'(word[23:18])), 16));
    end
    return x;
  endfunction

  // Full-range random sets and inputs drive every saturation

  function automatic logic [35:0] random_word(bit complex_word);
    logic [17:0] re = 18'($signed(18'($urandom)) >>> ($urandom % 14));
    logic [17:0] im = 18'($signed(18'($urandom)) >>> ($urandom % 14));
    if (!complex_word) return {18'd0, 18'($urandom) >> ($urandom % 8)};
    return {im, re};
  endfunction

  // A zero layer count or RE count, or a pass of -1, is drawn at random.
  task automatic add_stress(int count, int layers, int pass, int res);
    int nre_list[3] = '{36, 72, 144};
    for (int n = 0; n < count; n++) begin
      int t = ntask + nstress;
      int nl = (layers != 0) ? layers : 1 + $urandom % 8;
      int nre = (res != 0) ? res : nre_list[n%3];
      logic [`THM_SK_W-1:0] tok = '0;
      logic [`THM_REW-1:0] b;
      logic [`THM_REW-1:0] mu;
      tok[`THM_TK_PASS] = (pass >= 0) ? 1'(pass) : 1'($urandom % 2);
      tok[`THM_TK_NL] = 4'(nl);
      tok[`THM_TK_NRE] = 8'(nre);
      tok[`THM_TK_NSYM] = 4'(nre / 12);
      tok[`THM_TK_SEQ] = 16'(n);
      tok_v = new[t + 1] (tok_v);
      nre_v = new[t + 1] (nre_v);
      nl_v = new[t + 1] (nl_v);
      pass_v = new[t + 1] (pass_v);
      base_v = new[t + 1] (base_v);
      tok_v[t] = tok;
      nre_v[t] = nre;
      nl_v[t] = nl;
      pass_v[t] = tok[`THM_TK_PASS];
      base_v[t] = hhy_v.size();
      for (int a = 0; a < 80; a++) begin
        logic [35:0] word = '0;
        if (a < 28) begin
          if (a < nl * (nl - 1) / 2) word = random_word(1);
        end else if (a < 36) begin
          if (a - 28 < nl) word = random_word(0);
        end else if (a < 44) begin
          if (a - 36 < nl) word = {12'd0, 6'($urandom % 64), random_word(0) [17:0]};
        end else begin
          int r = 0;
          int e = a - 44;
          while (e >= 8 - r) begin
            e -= 8 - r;
            r++;
          end
          if (r + e < nl) word = random_word(1);
        end
        par_v.push_back(word);
      end
      for (int r = 0; r < nre_v[t]; r++) begin
        b  = '0;
        mu = '0;
        for (int k = 0; k < nl; k++) begin
          b[32*k+:16]    = 16'($signed(16'($urandom)) >>> ($urandom % 8));
          b[32*k+16+:16] = 16'($signed(16'($urandom)) >>> ($urandom % 8));
          if (pass_v[t]) mu[32*k+:32] = $urandom;
        end
        hhy_v.push_back(b);
        mu_v.push_back(mu);
        x_v.push_back(reference_x(t, b, mu));
      end
      nstress++;
    end
  endtask

  // The reference must agree with the model on every vector
  task automatic check_reference();
    int bad = 0;
    for (int t = 0; t < ntask; t++) begin
      for (int r = 0; r < nre_v[t]; r++) begin
        if (reference_x(t, hhy_v[base_v[t]+r], mu_v[base_v[t]+r]) !== x_v[base_v[t]+r]) bad++;
      end
    end
    if (bad != 0) begin
      $error("reference arithmetic differs from the model on %0d REs", bad);
      errors++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  initial begin
    string dir;
    int seed;
    int cut;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("VEC=%s", dir)) $fatal(1, "+VEC=<directory> is required");
    void'($urandom(seed));
    read_vectors(dir);
    $display("%0d tasks read from %s, %0d parameter sets", ntask, dir, SETS);
    report_mix();
    cycle = 0;
    lane_busy = 0;
    mul_busy = 0;
    errors = 0;
    passed = 0;
    failed = 0;

    // all tasks with gaps and backpressure, cut by a reset
    for (int t = 0; t < ntask; t++) seq.push_back(t);
    if (!$value$plusargs("GAP=%d", gap_pct)) gap_pct = 30;
    if (!$value$plusargs("READY=%d", ready_pct)) ready_pct = 60;
    reset_unit();
    cut = 500 + $urandom % 3000;
    run(cut, 1000000);
    $display("reset after %0d cycles, with %0d REs of x out", cut, x_seen);
    reset_unit();

    // all tasks again from the reset
    run(0, 2000000);
    check_run("gaps and backpressure");

    // all tasks without gaps
    gap_pct   = 0;
    ready_pct = 100;
    reset_unit();
    run(0, 2000000);
    check_run("full rate");

    // full-range sets and inputs
    check_reference();
    nstress = 0;
    add_stress(48, 0, -1, 0);
    seq.delete();
    for (int t = ntask; t < ntask + nstress; t++) seq.push_back(t);
    gap_pct   = 20;
    ready_pct = 70;
    reset_unit();
    run(0, 2000000);
    check_run("full-range stress");

    // Single passes run at the lane bound. Mixed passes lose turns to the
    // staging buffer and the parameter sets, and are only printed.
    measure("first pass, 72 REs", 6, 0, 72, 1'b1);
    measure("feedback pass, 72 REs", 0, 6, 72, 1'b1);
    measure("both passes alternating, 72 REs", 6, 6, 72, 1'b0);
    measure("first pass, 36, 72 and 144 REs", 6, 0, 0, 1'b1);
    measure("both passes alternating, 36, 72 and 144 REs", 6, 6, 0, 1'b0);

    failed += errors;
    if (passed == 0) begin
      $error("no task was checked");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("array B test failed");
    $finish;
  end

endmodule
