// ============================================================================
// tb_ldl.sv : LDL unit testbench against model vectors
// ============================================================================
`include "thm_defs.vh"

module tb_ldl;

`ifdef THM_TB_SETS
  localparam int SETS = `THM_TB_SETS;
`else
  localparam int SETS = 4;
`endif
  localparam MAXT = 512;
  localparam WATCHDOG = 200000;
  localparam TOKEN_BOUND = 1000;
  localparam MAXC = 512;
  localparam WORDS = 137;
  localparam COV_MULTS = 2192;
  localparam MULTS = 20;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;

  logic                     s_gram_valid;
  logic                     s_gram_ready;
  logic [   `THM_GRAMW-1:0] s_gram_data;
  logic                     s_gram_last;
  logic [    `THM_TK_W-1:0] s_gram_tok;
  logic [      `THM_TW-1:0] s_gram_n0;
  logic [   `THM_BEXPW-1:0] s_gram_bexp;
  logic                     s_var_valid;
  logic                     s_var_ready;
  logic [   `THM_VARSW-1:0] s_var_data;
  logic                     m_par_we;
  logic [   `THM_PSETW-1:0] m_par_set;
  logic [   `THM_PARAW-1:0] m_par_addr;
  logic [    `THM_PARW-1:0] m_par_data;
  logic                     s_pfree;
  logic                     m_tok_valid;
  logic                     m_tok_ready;
  logic [    `THM_SK_W-1:0] m_tok_data;
  logic [`THM_LDL_MULW-1:0] m_perf_mul;
  logic                     s_gram_cflag;
  logic [    `THM_RSCW-1:0] s_gram_rsc;
  logic                     m_tok_cflag;
  logic                     s_cov_valid;
  logic                     s_cov_ready;
  logic [      `THM_DW-1:0] s_cov_data;
  logic                     s_cov_err;
  logic                     s_cov_last;
  logic                     m_wset_we;
  logic [ `THM_WSET_IW-1:0] m_wset_set;
  logic [ `THM_WSET_AW-1:0] m_wset_addr;
  logic [ `THM_WSET_DW-1:0] m_wset_data;
  logic                     s_wfree;

  always #5 clk = ~clk;

  thm_ldl #(
      .SETS(SETS)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_gram_valid(s_gram_valid),
      .s_gram_ready(s_gram_ready),
      .s_gram_data (s_gram_data),
      .s_gram_last (s_gram_last),
      .s_gram_tok  (s_gram_tok),
      .s_gram_n0   (s_gram_n0),
      .s_gram_bexp (s_gram_bexp),
      .s_var_valid (s_var_valid),
      .s_var_ready (s_var_ready),
      .s_var_data  (s_var_data),
      .m_par_we    (m_par_we),
      .m_par_set   (m_par_set),
      .m_par_addr  (m_par_addr),
      .m_par_data  (m_par_data),
      .s_pfree     (s_pfree),
      .m_tok_valid (m_tok_valid),
      .m_tok_ready (m_tok_ready),
      .m_tok_data  (m_tok_data),
      .s_gram_cflag(s_gram_cflag),
      .s_gram_rsc  (s_gram_rsc),
      .m_tok_cflag (m_tok_cflag),
      .s_cov_valid (s_cov_valid),
      .s_cov_ready (s_cov_ready),
      .s_cov_data  (s_cov_data),
      .s_cov_err   (s_cov_err),
      .s_cov_last  (s_cov_last),
      .m_wset_we   (m_wset_we),
      .m_wset_set  (m_wset_set),
      .m_wset_addr (m_wset_addr),
      .m_wset_data (m_wset_data),
      .s_wfree     (s_wfree),
      .m_perf_mul  (m_perf_mul)
  );

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  int                    ntask;
  logic  [`THM_TK_W-1:0] in_tok     [MAXT];
  logic  [          5:0] in_bexp    [MAXT];
  logic  [         23:0] in_n0      [MAXT];
  logic  [        127:0] in_var     [MAXT];
  logic  [          4:0] in_rsc     [MAXT];
  logic  [         47:0] in_beat    [MAXT] [36];
  logic  [`THM_SK_W-1:0] exp_stok   [MAXT];
  logic  [         35:0] exp_word   [MAXT] [80];

  logic                  in_cflag   [MAXT];
  logic                  exp_cflag  [MAXT];

  // covariance records and whitening sets
  int                    ncov;
  logic  [`THM_TK_W-1:0] cov_tok    [MAXC];
  logic                  cov_err    [MAXC] [`THM_COV_BEATS];
  logic  [  `THM_DW-1:0] cov_beat   [MAXC] [`THM_COV_BEATS];
  logic                  cov_flag   [MAXC];
  logic  [         35:0] cov_word   [MAXC] [WORDS];

  // records of IRC tokens, one for each IRC first-pass task in task order
  bit                    irc_tokens;
  int                    task_record  [MAXT];
  int                    record_task  [MAXC];
  int                    edge_kind    [MAXT];
  bit                    gram_started [MAXT];

  string                 vec_dir;
  string                 cov_dir;
  bit                    irc;
  bit                    cov_on;
  bit                    cov_cycle;
  bit                    cov_pair;
  int                    seed;
  int                    perf_tail;
  int                    ii_limit;
  int                    perf_first;
  int                    reset_task;
  int                    resume_task = 0;
  int                    stall_max;

  function automatic int task_nl(int t);
    return int'(in_tok[t][`THM_TK_NL]);
  endfunction

  task automatic expect_fields(int code, int fields, string what);
    if (code != fields) $fatal(1, "vector read of %s: %0d of %0d fields", what, code, fields);
  endtask

  task automatic load_vectors();
    int fd_in;
    int fd_out;
    int count;
    int code;
    int nbeats;
    logic [`THM_TK_W-1:0] tok;
    logic [5:0] bexp;
    logic [23:0] n0;
    logic [127:0] var_word;
    logic [47:0] beat;
    logic [`THM_SK_W-1:0] stok;
    logic [35:0] word;
    logic [3:0] flag_field;
    fd_in  = $fopen({vec_dir, "/ldl_in.txt"}, "r");
    fd_out = $fopen({vec_dir, "/ldl_out.txt"}, "r");
    if (fd_in == 0 || fd_out == 0) begin
      $fatal(1, "cannot open vectors in %s", vec_dir);
    end
    code = $fscanf(fd_in, "%h", ntask);
    expect_fields(code, 1, "the task count of ldl_in.txt");
    code = $fscanf(fd_out, "%h", count);
    expect_fields(code, 1, "the task count of ldl_out.txt");
    if (ntask != count || ntask > MAXT || ntask == 0) begin
      $fatal(1, "vector task counts %0d and %0d", ntask, count);
    end
    for (int t = 0; t < ntask; t++) begin
      if (irc) begin
        code = $fscanf(fd_in, "%h %h %h %h %h", tok, bexp, n0, var_word, flag_field);
        expect_fields(code, 5, "a task header");
        in_cflag[t] = flag_field[0];
      end else begin
        code = $fscanf(fd_in, "%h %h %h %h", tok, bexp, n0, var_word);
        expect_fields(code, 4, "a task header");
        in_cflag[t] = 1'b0;
      end
      in_tok[t]  = tok;
      in_bexp[t] = bexp;
      in_n0[t]   = n0;
      in_var[t]  = var_word;
      in_rsc[t]  = '0;
      if (tok[`THM_TK_PREC]) begin
        code = $fscanf(fd_in, "%h", in_rsc[t]);
        expect_fields(code, 1, "the RSC of a precoder task");
      end
      nbeats     = task_nl(t) * (task_nl(t) + 1) / 2;
      for (int b = 0; b < nbeats; b++) begin
        code = $fscanf(fd_in, "%h", beat);
        expect_fields(code, 1, "a Gram entry");
        in_beat[t][b] = beat;
      end
      if (irc) begin
        code = $fscanf(fd_out, "%h %h", stok, flag_field);
        expect_fields(code, 2, "a Solve token and its covariance flag");
        exp_cflag[t] = flag_field[0];
      end else begin
        code = $fscanf(fd_out, "%h", stok);
        expect_fields(code, 1, "a Solve token");
        exp_cflag[t] = 1'b0;
      end
      exp_stok[t] = stok;
      for (int a = 0; a < 80; a++) begin
        code = $fscanf(fd_out, "%h", word);
        expect_fields(code, 1, "a parameter word");
        exp_word[t][a] = word;
      end
    end
    $fclose(fd_in);
    $fclose(fd_out);
  endtask

  // One block per first-pass task: the token, the 9 COV beats with their
  // read errors, then the flag and the 137 words of the whitening set.
  task automatic load_cov_vectors();
    int fd_in;
    int fd_out;
    int count;
    int code;
    logic [`THM_TK_W-1:0] tok;
    logic [`THM_TK_W-1:0] tok_out;
    logic [3:0] err;
    logic [`THM_DW-1:0] beat;
    logic [3:0] flag;
    logic [35:0] word;
    fd_in  = $fopen({cov_dir, "/cov_in.txt"}, "r");
    fd_out = $fopen({cov_dir, "/cov_out.txt"}, "r");
    if (fd_in == 0 || fd_out == 0) begin
      $fatal(1, "cannot open covariance vectors in %s", cov_dir);
    end
    code = $fscanf(fd_in, "%h", ncov);
    expect_fields(code, 1, "the record count of cov_in.txt");
    code = $fscanf(fd_out, "%h", count);
    expect_fields(code, 1, "the record count of cov_out.txt");
    if (ncov != count || ncov > MAXC || ncov == 0) begin
      $fatal(1, "covariance record counts %0d and %0d", ncov, count);
    end
    for (int r = 0; r < ncov; r++) begin
      code = $fscanf(fd_in, "%h", tok);
      expect_fields(code, 1, "a record token");
      cov_tok[r] = tok;
      for (int b = 0; b < `THM_COV_BEATS; b++) begin
        code = $fscanf(fd_in, "%h %h", err, beat);
        expect_fields(code, 2, "a COV beat");
        cov_err[r][b]  = err[0];
        cov_beat[r][b] = beat;
      end
      code = $fscanf(fd_out, "%h %h", tok_out, flag);
      expect_fields(code, 2, "a whitening set header");
      if (tok_out !== tok) $fatal(1, "record %0d: tokens of cov_in.txt and cov_out.txt differ", r);
      cov_flag[r] = flag[0];
      for (int a = 0; a < WORDS; a++) begin
        code = $fscanf(fd_out, "%h", word);
        expect_fields(code, 1, "a whitening word");
        cov_word[r][a] = word;
      end
    end
    $fclose(fd_in);
    $fclose(fd_out);
  endtask

  // Where tokens carry the IRC bit, each IRC first-pass task owns the next
  // record, and ldl_cover.txt gives the pivot kind of each task.
  task automatic map_records();
    int fd;
    int code;
    int count;
    int r;
    logic [3:0] edge_field;
    irc_tokens = 1'b0;
    for (int t = 0; t < ntask; t++) begin
      task_record[t] = -1;
      if (in_tok[t][`THM_TK_IRC]) irc_tokens = 1'b1;
    end
    if (!irc_tokens) return;
    r = 0;
    for (int t = 0; t < ntask; t++) begin
      if (in_tok[t][`THM_TK_IRC] && !in_tok[t][`THM_TK_PASS]) begin
        if (r >= ncov || cov_tok[r] !== in_tok[t]) begin
          $fatal(1, "task %0d: the next covariance record is not its own", t);
        end
        task_record[t] = r;
        record_task[r] = t;
        r++;
      end
    end
    if (r != ncov) $fatal(1, "%0d covariance records for %0d IRC first-pass tasks", ncov, r);
    fd = $fopen({vec_dir, "/ldl_cover.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/ldl_cover.txt", vec_dir);
    code = $fscanf(fd, "%h", count);
    expect_fields(code, 1, "the task count of ldl_cover.txt");
    if (count != ntask) $fatal(1, "ldl_cover.txt holds %0d tasks, expected %0d", count, ntask);
    for (int t = 0; t < ntask; t++) begin
      code = $fscanf(fd, "%h", edge_field);
      expect_fields(code, 1, "a pivot kind");
      edge_kind[t] = int'(edge_field);
    end
    $fclose(fd);
  endtask

  // --------------------------------------------------------------------------
  // Scoreboard state
  // --------------------------------------------------------------------------
  int          passed = 0;
  int          failed = 0;
  int          next_check = 0;
  int          cycle = 0;
  bit          perf_mode = 1'b0;
  logic [35:0] set_copy         [SETS] [80];
  bit          set_busy         [SETS];
  int          free_queue       [   $];
  int          free_after       [   $];
  int          next_pset = 0;
  int          fire_cycle       [MAXT];
  int          last_gram_cycle  [MAXT];
  bit          gram_sent        [MAXT];
  int          token_wait_max = 0;
  int          tok_hold = 0;
  int          wfree_hold = 0;
  int          q_held_cycles = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // multiplier activity over the back-to-back tasks
  longint mul_sum = 0;
  longint mul_cycles = 0;

  always @(posedge clk) begin
    if (perf_mode && next_check > perf_first && next_check < ntask - 1) begin
      mul_sum    <= mul_sum + m_perf_mul;
      mul_cycles <= mul_cycles + 1;
    end
  end

  // Multiplier activity from the last reset, which starts the unit idle
  longint mul_total = 0;
  int     count_from = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      mul_total <= 0;
    end else begin
      mul_total <= mul_total + longint'(m_perf_mul);
      if (m_perf_mul > 5'(MULTS)) begin
        $error("%0d multipliers busy, the unit has %0d", m_perf_mul, MULTS);
        failed++;
      end
    end
  end

  // Multipliers of one task, one beat per product of the sums of the
  // arithmetic: d, l and q take two a beat, t and V three, p, S, the own
  // term of beta, beta, den and P one, and each reciprocal request two.
  // Every layer forms its tail terms and requests its pivot, beta and den
  // reciprocals, clamped or flagged alike, and a feedback task requests all
  // eight variance reciprocals. An operation with no product (d_0, S of the
  // last layer) takes no beat.
  function automatic longint mul_expected(int t);
    longint n = longint'(task_nl(t));
    return 3 * n * (n - 1) + n * (n - 1) * (n - 2) + n * (n - 1) / 2 + 10 * n +
        (in_tok[t][`THM_TK_PASS] ? n + 16 : 0);
  endfunction

  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $error("watchdog: %0d of %0d tasks checked", next_check, ntask);
      $finish;
    end
  end

  // Token within TOKEN_BOUND cycles of the task's last Gram entry
  always @(posedge clk) begin
    if (rst_n && next_check < ntask && gram_sent[next_check] &&
        cycle - last_gram_cycle[next_check] > TOKEN_BOUND) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $error("task %0d: no token %0d cycles after its last Gram entry", next_check, TOKEN_BOUND);
      $finish;
    end
  end

  // parameter writes
  always @(posedge clk) begin
    if (rst_n && m_par_we) begin
      if (set_busy[m_par_set]) begin
        $error("set %0d written while array B holds it", m_par_set);
        failed++;
      end
      set_copy[m_par_set][m_par_addr] <= m_par_data;
    end
  end

  // token checks
  always @(posedge clk) begin
    if (rst_n && m_tok_valid && m_tok_ready) begin
      check_task(next_check, m_tok_data);
      fire_cycle[next_check] = cycle;
      if (cycle - last_gram_cycle[next_check] > token_wait_max) begin
        token_wait_max = cycle - last_gram_cycle[next_check];
      end
      set_busy[m_tok_data[`THM_SK_PSET]] = 1'b1;
      free_queue.push_back(int'(m_tok_data[`THM_SK_PSET]));
      if (stall_max > 0) free_after.push_back(cycle + int'($urandom_range(0, 16 * stall_max)));
      next_check++;
    end
  end

  // The model numbers the sets from its first task. After a reset the unit
  // starts again from set 0, so PSET is checked against the set order alone.
  task automatic check_task(int t, logic [`THM_SK_W-1:0] stok);
    int bad;
    int pset;
    logic [`THM_SK_W-1:0] expected;
    bad = 0;
    expected = exp_stok[t];
    expected[`THM_SK_PSET] = stok[`THM_SK_PSET];
    pset = int'(stok[`THM_SK_PSET]);
    if (pset != next_pset) begin
      $error("task %0d: set %0d, expected %0d", t, pset, next_pset);
      bad++;
    end
    next_pset = (next_pset + 1) % SETS;
    if (stok[`THM_TK_ERR] !== expected[`THM_TK_ERR]) begin
      $error("task %0d: ERR %b, expected %b", t, stok[`THM_TK_ERR], expected[`THM_TK_ERR]);
    end
    if (stok !== expected) begin
      $error("task %0d: Solve token mismatch\n  got %h\n  exp %h", t, stok, expected);
      bad++;
    end
    if (m_tok_cflag !== exp_cflag[t]) begin
      $error("task %0d: covariance cause %b, expected %b", t, m_tok_cflag, exp_cflag[t]);
      bad++;
    end
    for (int a = 0; a < 80; a++) begin
      if (set_copy[pset][a] !== exp_word[t][a]) begin
        if (bad < 6) begin
          $error("task %0d: word %0d got %h exp %h", t, a, set_copy[pset][a], exp_word[t][a]);
        end
        bad++;
      end
    end
    if (irc_tokens) cover_task(t);
    if (bad == 0) begin
      passed++;
    end else begin
      failed++;
    end
  endtask

  // set release, in order, after a random delay
  initial begin
    s_pfree = 1'b0;
    forever begin
      @(posedge clk);
      s_pfree <= 1'b0;
      if (free_queue.size() != 0 && rst_n && (stall_max == 0 || cycle >= free_after[0])) begin
        if (perf_mode || $urandom_range(0, 7) == 0) begin
          set_busy[free_queue[0]] = 1'b0;
          void'(free_queue.pop_front());
          if (stall_max > 0) void'(free_after.pop_front());
          s_pfree <= 1'b1;
        end
      end
    end
  end

  // Bursts of backpressure beside the random ready and delays: up to
  // +STALL cycles on the token and four times that on the release of a
  // whitening set. A burst that runs when the interval tasks start is
  // dropped, because the holds are not counted down in that phase. Array B
  // also keeps each parameter set for up to 16 times +STALL cycles after its
  // token, as it does over the REs of a task, so that it holds all but one
  // set at times.
  function automatic int hold_next(int hold, int longest, int odds);
    if (hold > 0) return hold - 1;
    return ($urandom_range(1, odds) == 1) ? int'($urandom_range(1, longest)) : 0;
  endfunction

  always @(posedge clk) begin
    if (perf_mode) begin
      tok_hold   <= 0;
      wfree_hold <= 0;
    end else if (stall_max > 0) begin
      tok_hold   <= hold_next(tok_hold, stall_max, 16);
      wfree_hold <= hold_next(wfree_hold, 4 * stall_max, 32);
    end
  end

  // token backpressure
  always @(posedge clk) begin
    m_tok_ready <= perf_mode ? 1'b1 : (tok_hold == 0 && $urandom_range(0, 3) != 0);
  end

  // --------------------------------------------------------------------------
  // Covariance records and whitening sets
  // --------------------------------------------------------------------------
  // Records go out in order and are counted from the start of the run, the
  // record of count c being c modulo ncov. After a reset the records from
  // the first one without a checked set are sent again. cov_cycle sends the
  // records again and again until the Gram tasks are done, to load the
  // unit during the interval run.
  int          cov_check = 0;
  int          cov_count_from = 0;
  int          cov_send = 0;
  int          cov_beat_index = 0;
  bit          cov_stop = 1'b0;
  logic [35:0] wset_copy       [`THM_WSETS] [WORDS];
  bit          wset_busy       [`THM_WSETS];
  int          wfree_queue     [         $];
  int          wfree_record    [         $];
  int          wset_next = 0;
  int          wset_cycle      [         $];
  int          cov_start       [      int];
  longint      cov_latency_sum = 0;
  int          cov_latency_count = 0;
  int          cov_latency_max = 0;

  function automatic bit cov_more();
    if (!cov_on) return 1'b0;
    if (cov_beat_index != 0) return 1'b1;
    return cov_cycle ? !cov_stop : (cov_send < ncov);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      s_cov_valid    <= 1'b0;
      cov_send       = cov_check;
      cov_beat_index = 0;
    end else begin
      if (s_cov_valid && s_cov_ready) begin
        if (cov_beat_index == 0) cov_start[cov_send] = cycle;
        if (cov_beat_index == `THM_COV_BEATS - 1) begin
          cov_beat_index = 0;
          cov_send++;
        end else begin
          cov_beat_index++;
        end
      end
      if (!s_cov_valid || s_cov_ready) begin
        if (cov_more() && (perf_mode || $urandom_range(0, 3) != 0)) begin
          s_cov_valid <= 1'b1;
          s_cov_data  <= cov_beat[cov_send%ncov][cov_beat_index];
          s_cov_err   <= cov_err[cov_send%ncov][cov_beat_index];
          s_cov_last  <= (cov_beat_index == `THM_COV_BEATS - 1);
        end else begin
          s_cov_valid <= 1'b0;
          s_cov_data  <= 'x;
          s_cov_err   <= 1'bx;
          s_cov_last  <= 1'bx;
        end
      end
    end
  end

  // A set is complete with its word 136, which the unit writes last
  task automatic check_set(int count, int set);
    int bad;
    int r;
    bad = 0;
    r   = count % ncov;
    if (set != wset_next) begin
      $error("record %0d: whitening set %0d, expected %0d", count, set, wset_next);
      bad++;
    end
    wset_next = (wset_next + 1) % `THM_WSETS;
    if (wset_copy[set][WORDS-1][10] !== cov_flag[r]) begin
      $error("record %0d (vector %0d): covariance flag %b, expected %b", count, r,
             wset_copy[set][WORDS-1][10], cov_flag[r]);
      bad++;
    end
    for (int a = 0; a < WORDS; a++) begin
      if (wset_copy[set][a] !== cov_word[r][a]) begin
        if (bad < 6) begin
          $error("record %0d (vector %0d): whitening word %0d got %h exp %h", count, r, a,
                 wset_copy[set][a], cov_word[r][a]);
        end
        bad++;
      end
    end
    if (bad == 0) begin
      passed++;
    end else begin
      failed++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && m_wset_we) begin
      if (int'(m_wset_set) >= `THM_WSETS || int'(m_wset_addr) >= WORDS) begin
        $error("whitening write to set %0d word %0d", m_wset_set, m_wset_addr);
        failed++;
      end else begin
        if (wset_busy[m_wset_set]) begin
          $error("whitening set %0d written while array B holds it", m_wset_set);
          failed++;
        end
        wset_copy[m_wset_set][m_wset_addr] = m_wset_data;
        if (int'(m_wset_addr) == WORDS - 1) begin
          check_set(cov_check, int'(m_wset_set));
          cov_check++;
          wset_busy[m_wset_set] = 1'b1;
          wfree_queue.push_back(int'(m_wset_set));
          wfree_record.push_back((cov_check - 1) % ncov);
          if (perf_mode && !cov_stop) begin
            wset_cycle.push_back(cycle);
            cov_latency_sum += cycle - cov_start[cov_check-1];
            cov_latency_count++;
            if (cycle - cov_start[cov_check-1] > cov_latency_max) begin
              cov_latency_max = cycle - cov_start[cov_check-1];
            end
          end
        end
      end
    end
  end

  // Whitening set release, in order, after a random delay. With IRC tokens a
  // set is released only once its task's Gram transfer has begun. Array B
  // holds it at least that long in the pipeline, and a free-running COV
  // stream would otherwise fill the unit's queue of record errors.
  initial begin
    s_wfree = 1'b0;
    forever begin
      @(posedge clk);
      s_wfree <= 1'b0;
      if (wfree_queue.size() != 0 && rst_n && wfree_hold == 0 &&
          (!irc_tokens || gram_started[record_task[wfree_record[0]]])) begin
        if (perf_mode || $urandom_range(0, 7) == 0) begin
          wset_busy[wfree_queue[0]] = 1'b0;
          void'(wfree_queue.pop_front());
          void'(wfree_record.pop_front());
          s_wfree <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cover points of the sets with IRC tokens
  // --------------------------------------------------------------------------
  // A point is due when the vectors hold it outside the task cut by the
  // reset, and a due point without a hit fails the run. The points of held
  // outputs are due under +STALL. A word written while array B holds every
  // other set of its kind shows that no set was free.
  typedef enum int {
    ERR_FIRST,
    ERR_MIDDLE,
    ERR_LAST,
    ERR_TWO,
    ERR_KEPT,
    IRC_FEEDBACK,
    PLAIN_TASK,
    EDGE_BELOW,
    EDGE_AT,
    EDGE_ABOVE,
    PLAIN_TO_IRC,
    IRC_TO_PLAIN,
    TOKEN_HELD,
    PSETS_HELD,
    WSETS_HELD,
    POINTS
  } point_e;

  string point_name[POINTS] = '{
      "ERR, first COV beat failed",
      "ERR, a middle COV beat failed",
      "ERR, last COV beat failed",
      "ERR, two COV beats failed",
      "ERR of the Gram token kept",
      "IRC feedback task",
      "task without IRC",
      "pivot of R at 63",
      "pivot of R at 64",
      "pivot of R at 65",
      "IRC first pass after a task without IRC",
      "task without IRC after an IRC first pass",
      "Solve token held",
      "parameter word written, the other sets held",
      "whitening word written, the other set held"
  };
  int point_hits[POINTS];
  bit point_due[POINTS];
  bit task_checked[MAXT];

  // 0 without IRC, 1 IRC first pass, 2 IRC feedback
  function automatic int task_class(int t);
    if (!in_tok[t][`THM_TK_IRC]) return 0;
    return in_tok[t][`THM_TK_PASS] ? 2 : 1;
  endfunction

  function automatic int failed_beats(int r);
    int count = 0;
    for (int b = 0; b < `THM_COV_BEATS; b++) count += int'(cov_err[r][b]);
    return count;
  endfunction

  task automatic task_points(int t, ref int hits[POINTS]);
    int r;
    r = task_record[t];
    if (r >= 0) begin
      if (cov_err[r][0]) hits[ERR_FIRST]++;
      for (int b = 1; b < `THM_COV_BEATS - 1; b++) begin
        if (cov_err[r][b]) begin
          hits[ERR_MIDDLE]++;
          break;
        end
      end
      if (cov_err[r][`THM_COV_BEATS-1]) hits[ERR_LAST]++;
      if (failed_beats(r) >= 2) hits[ERR_TWO]++;
    end
    if (in_tok[t][`THM_TK_ERR]) hits[ERR_KEPT]++;
    if (task_class(t) == 2) hits[IRC_FEEDBACK]++;
    if (task_class(t) == 0) hits[PLAIN_TASK]++;
    if (edge_kind[t] == 1) hits[EDGE_BELOW]++;
    if (edge_kind[t] == 2) hits[EDGE_AT]++;
    if (edge_kind[t] == 3) hits[EDGE_ABOVE]++;
  endtask

  function automatic void pair_points(int earlier, int later, ref int hits[POINTS]);
    if (task_class(earlier) == 0 && task_class(later) == 1) hits[PLAIN_TO_IRC]++;
    if (task_class(earlier) == 1 && task_class(later) == 0) hits[IRC_TO_PLAIN]++;
  endfunction

  task automatic cover_due();
    int due[POINTS];
    for (int p = 0; p < POINTS; p++) due[p] = 0;
    for (int t = 0; t < ntask; t++) begin
      if (t != reset_task) task_points(t, due);
      if (t > 0 && t != reset_task && t - 1 != reset_task) pair_points(t - 1, t, due);
    end
    for (int p = 0; p < POINTS; p++) begin
      point_due[p]  = (due[p] != 0);
      point_hits[p] = 0;
    end
    point_due[TOKEN_HELD] = (stall_max > 0);
    point_due[PSETS_HELD] = (stall_max > 0);
    point_due[WSETS_HELD] = (stall_max > 0);
  endtask

  task automatic cover_task(int t);
    task_points(t, point_hits);
    if (t > 0 && task_checked[t-1]) pair_points(t - 1, t, point_hits);
    task_checked[t] = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n && irc_tokens) begin
      if (m_tok_valid && !m_tok_ready) point_hits[TOKEN_HELD]++;
      if (m_par_we && free_queue.size() == SETS - 1) point_hits[PSETS_HELD]++;
      if (m_wset_we && wfree_queue.size() == `THM_WSETS - 1) point_hits[WSETS_HELD]++;
    end
  end

  task automatic cover_report();
    for (int p = 0; p < POINTS; p++) begin
      if (point_due[p]) begin
        $display("cover %6d  %s", point_hits[p], point_name[p]);
      end else begin
        $display("cover %6d  %s, not due", point_hits[p], point_name[p]);
      end
      if (point_due[p] && point_hits[p] == 0) begin
        $error("cover point \"%s\" not hit", point_name[p]);
        failed++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------
  // Inputs change just after the falling edge, and a transfer is taken
  // when ready is high there, since ready never depends on valid.
  task automatic idle_gap();
    if (!perf_mode) begin
      while ($urandom_range(0, 3) == 0) @(negedge clk);
    end
  endtask

  // In the pipeline the T~_w of an IRC task follows its whitening set, so
  // with cov_pair the Gram entries of task t wait for set t.
  task automatic send_gram(int t);
    int nbeats;
    nbeats = task_nl(t) * (task_nl(t) + 1) / 2;
    if (cov_pair) begin
      while (cov_check <= t) @(negedge clk);
    end
    if (irc_tokens && task_record[t] >= 0) begin
      while (cov_check <= task_record[t]) @(negedge clk);
    end
    gram_started[t] = 1'b1;
    for (int b = 0; b < nbeats; b++) begin
      idle_gap();
      s_gram_valid = 1'b1;
      s_gram_data  = in_beat[t][b];
      s_gram_last  = (b == nbeats - 1);
      s_gram_tok   = in_tok[t];
      s_gram_n0    = in_n0[t];
      s_gram_bexp  = in_bexp[t];
      s_gram_cflag = in_cflag[t];
      s_gram_rsc   = in_rsc[t];
      #1;
      while (!s_gram_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      s_gram_valid = 1'b0;
      s_gram_data  = 48'hx;
    end
    last_gram_cycle[t] = cycle;
    gram_sent[t] = 1'b1;
  endtask

  task automatic send_var(int t);
    idle_gap();
    s_var_valid = 1'b1;
    s_var_data  = in_var[t];
    #1;
    while (!s_var_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    s_var_valid = 1'b0;
    s_var_data  = 128'hx;
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    s_gram_valid = 1'b0;
    s_var_valid = 1'b0;
    // The unit forgets the records it has taken, so with IRC tokens the
    // records are sent again from that of the first task after the reset.
    if (irc_tokens) begin
      cov_check = 0;
      for (int t = 0; t < resume_task; t++) begin
        if (task_record[t] >= 0) cov_check = task_record[t] + 1;
      end
    end
    repeat (cycles) @(negedge clk);
    free_queue.delete();
    free_after.delete();
    for (int s = 0; s < SETS; s++) begin
      set_busy[s] = 1'b0;
    end
    next_pset = 0;
    wfree_queue.delete();
    wfree_record.delete();
    for (int s = 0; s < `THM_WSETS; s++) begin
      wset_busy[s] = 1'b0;
    end
    wset_next = 0;
    cov_count_from = cov_check;
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // variance beats of the feedback tasks, in order
  task automatic var_driver(int first, int last);
    for (int t = first; t <= last; t++) begin
      if (in_tok[t][`THM_TK_PASS]) begin
        send_var(t);
      end
    end
  endtask

  task automatic mul_check();
    longint expected = 0;
    for (int t = count_from; t < ntask; t++) expected += mul_expected(t);
    expected += longint'(cov_check - cov_count_from) * COV_MULTS;
    $display("multiplier products of tasks %0d to %0d and of %0d records: %0d, expected %0d",
             count_from, ntask - 1, cov_check - cov_count_from, mul_total, expected);
    if (mul_total != expected) begin
      $error("multiplier products %0d, expected %0d", mul_total, expected);
      failed++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Main sequence
  // --------------------------------------------------------------------------
  int ii_sum;
  int ii_count;
  int ii_max;

  initial begin
    if (!$value$plusargs("VEC=%s", vec_dir)) begin
      vec_dir = "build/ldl/vec";
    end
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("PERFTAIL=%d", perf_tail)) begin
      perf_tail = 0;
    end
    if (!$value$plusargs("STALL=%d", stall_max)) begin
      stall_max = 0;
    end
    void'($urandom(seed));
    irc = $test$plusargs("IRC");
    cov_cycle = $value$plusargs("COVVEC=%s", cov_dir);
    if (!cov_cycle && irc) cov_dir = vec_dir;
    cov_on = irc || cov_cycle;
    cov_pair = cov_cycle && $test$plusargs("PAIR");
    load_vectors();
    if (cov_on) begin
      load_cov_vectors();
      $display("%0d covariance records from %s%s", ncov, cov_dir, cov_cycle ? ", sent in turn" : "");
    end
    if (irc && !cov_cycle) begin
      map_records();
    end else begin
      irc_tokens = 1'b0;
    end
    $display("%0d tasks, %0d parameter sets%s", ntask, SETS, irc_tokens ? ", IRC tokens" : "");
    perf_first = ntask - perf_tail;
    reset_task = (perf_first >= 8) ? perf_first / 2 : -1;
    if (irc_tokens) cover_due();

    s_gram_valid = 1'b0;
    s_gram_data  = '0;
    s_gram_last  = 1'b0;
    s_gram_tok   = '0;
    s_gram_n0    = '0;
    s_gram_bexp  = '0;
    s_var_valid  = 1'b0;
    s_var_data   = '0;
    s_gram_cflag = 1'b0;
    s_gram_rsc   = '0;
    apply_reset(5);

    // random tasks, with a reset in the middle of one of them
    if (reset_task >= 0) begin
      fork
        var_driver(0, reset_task);
        for (int t = 0; t <= reset_task; t++) send_gram(t);
      join
      // The covariance records slow the factor program, so with them the
      // reset waits for the tasks before its own.
      if (cov_on) wait (next_check >= reset_task);
      repeat ($urandom_range(3, 60)) @(negedge clk);
      if (next_check == reset_task) begin
        resume_task = reset_task + 1;
        apply_reset($urandom_range(1, 4));
        next_check = reset_task + 1;
        count_from = reset_task + 1;
        $display("reset during task %0d", reset_task);
      end
    end
    fork
      var_driver(reset_task + 1, perf_first - 1);
      for (int t = reset_task + 1; t < perf_first; t++) send_gram(t);
    join
    wait (next_check == perf_first);
    @(negedge clk);

    // back-to-back tasks for the initiation interval
    perf_mode = 1'b1;
    fork
      var_driver(perf_first, ntask - 1);
      for (int t = perf_first; t < ntask; t++) send_gram(t);
    join
    wait (next_check == ntask);
    cov_stop = 1'b1;
    if (cov_on) begin
      wait (cov_beat_index == 0 && cov_check == cov_send && (cov_cycle || cov_check == ncov));
    end
    repeat (10) @(posedge clk);

    if (perf_tail > 2) begin
      ii_sum   = 0;
      ii_count = 0;
      ii_max   = 0;
      // The last task is left out, because its token follows the one before
      // without a task behind it to wait for.
      for (int t = perf_first + 1; t < ntask - 1; t++) begin
        $display("task %0d (%s): %0d cycles after the task before", t,
                 in_tok[t][`THM_TK_PASS] ? "feedback" : "first pass",
                 fire_cycle[t] - fire_cycle[t-1]);
        ii_sum += fire_cycle[t] - fire_cycle[t-1];
        ii_count++;
        if (fire_cycle[t] - fire_cycle[t-1] > ii_max) ii_max = fire_cycle[t] - fire_cycle[t-1];
      end
      $display("initiation interval at NL = %0d: mean %0d, max %0d cycles over %0d tasks",
               task_nl(ntask - 1), ii_sum / ii_count, ii_max, ii_count);
      if ($value$plusargs("II_MAX=%d", ii_limit) && (ii_sum / ii_count > ii_limit)) begin
        failed++;
        $error("mean initiation interval %0d cycles, above %0d", ii_sum / ii_count, ii_limit);
      end
      if (cov_on) begin
        // the first set of the window follows a set of the random part
        if (wset_cycle.size() < 3) begin
          failed++;
          $error("%0d whitening sets in the interval window", wset_cycle.size());
        end else begin
          ii_sum = wset_cycle[wset_cycle.size()-1] - wset_cycle[1];
          ii_count = wset_cycle.size() - 2;
          $display("whitening set interval: mean %0d cycles over %0d sets", ii_sum / ii_count,
                   ii_count);
          $display("record latency, first beat to word 136: mean %0d, max %0d cycles",
                   cov_latency_sum / cov_latency_count, cov_latency_max);
          if ($value$plusargs("II_MAX=%d", ii_limit) && (ii_sum / ii_count > ii_limit)) begin
            failed++;
            $error("mean whitening set interval %0d cycles, above %0d", ii_sum / ii_count,
                   ii_limit);
          end
        end
      end
      if (mul_cycles > 0) begin
        $display("multipliers busy: %0d.%02d of %0d on average", mul_sum / mul_cycles,
                 (mul_sum * 100 / mul_cycles) % 100, MULTS);
      end
    end

    mul_check();
    if (irc_tokens) cover_report();
    $display("q operations held for the tail: %0d cycles", q_held_cycles);
    if (dut.u_ldl_q_chk.overwrite_gap >= 0) begin
      $display("shortest time from an S beat to the write of its q entry by the task behind: %0d cycles",
               dut.u_ldl_q_chk.overwrite_gap);
    end
    if ($test$plusargs("QHOLD") && q_held_cycles == 0) begin
      $error("no q operation was held for the tail");
      failed++;
    end

    $display("longest wait for a token: %0d cycles after the last Gram entry", token_wait_max);
    if (passed == 0) begin
      $error("no task was checked");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $error("LDL unit test failed");
    end
    $finish;
  end

  // Cycles in which a q operation of the factor task waits only for S of the
  // tail (checker thm_ldl_sched_chk). +QHOLD fails a run without one. The
  // process stands last, so that the random streams of the processes above
  // stay as they were.
  always @(posedge clk) begin
    if (dut.u_sched.u_ldl_sched_chk.q_held) q_held_cycles <= q_held_cycles + 1;
  end

endmodule
