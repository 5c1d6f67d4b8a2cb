// ============================================================================
// tb_dmp.sv : demapper testbench against the model's vectors
// ============================================================================
`timescale 1ns / 1ps
`include "thm_defs.vh"

module tb_dmp;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                     s_tok_valid = 1'b0;
  logic                     s_tok_ready;
  logic [    `THM_SK_W-1:0] s_tok_data = '0;
  logic                     s_x_valid = 1'b0;
  logic                     s_x_ready;
  logic [     `THM_REW-1:0] s_x_data = '0;
  logic                     s_pri_valid = 1'b0;
  logic                     s_pri_ready;
  logic [      `THM_DW-1:0] s_pri_data = '0;
  logic                     s_pri_err = 1'b0;
  logic                     s_pri_last = 1'b0;
  logic                     m_tok_valid;
  logic                     m_tok_ready = 1'b0;
  logic [    `THM_SK_W-1:0] m_tok_data;
  logic                     m_llr_valid;
  logic                     m_llr_ready = 1'b0;
  logic [   `THM_LLRDW-1:0] m_llr_data;
  logic [   `THM_LLRCW-1:0] m_llr_cnt;
  logic                     m_llr_last;
  logic [    `THM_SATW-1:0] m_llr_sat;
  logic [`THM_DMP_MULW-1:0] m_perf_mul;

  thm_dmp dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_tok_valid(s_tok_valid),
      .s_tok_ready(s_tok_ready),
      .s_tok_data (s_tok_data),
      .s_x_valid  (s_x_valid),
      .s_x_ready  (s_x_ready),
      .s_x_data   (s_x_data),
      .s_pri_valid(s_pri_valid),
      .s_pri_ready(s_pri_ready),
      .s_pri_data (s_pri_data),
      .s_pri_err  (s_pri_err),
      .s_pri_last (s_pri_last),
      .m_tok_valid(m_tok_valid),
      .m_tok_ready(m_tok_ready),
      .m_tok_data (m_tok_data),
      .m_llr_valid(m_llr_valid),
      .m_llr_ready(m_llr_ready),
      .m_llr_data (m_llr_data),
      .m_llr_cnt  (m_llr_cnt),
      .m_llr_last (m_llr_last),
      .m_llr_sat  (m_llr_sat),
      .m_perf_mul (m_perf_mul)
  );

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  localparam MAXT = 512;

  int                           seed = 1;
  string                        vec_dir = "build/dmpmap/vec_dmp";
  string                        dump_path = "";
  int                           ntask = 0;
  logic         [`THM_SK_W-1:0] tok_mem                          [MAXT];
  logic         [`THM_SK_W-1:0] exp_tok_mem                      [MAXT];
  int                           nre_mem                          [MAXT];
  int                           bpr_mem                          [MAXT];
  int                           x_base                           [MAXT];
  int                           exp_base                         [MAXT];
  int                           exp_sat                          [MAXT];
  logic         [ `THM_REW-1:0] x_mem                            [   $];
  byte unsigned                 exp_bytes                        [   $];
  logic         [  `THM_DW-1:0] pri_beat                         [   $];
  logic                         pri_last_q                       [   $];

  function automatic int qm_bytes(input logic [15:0] qm, input int nl);
    int total = 0;
    for (int l = 0; l < nl; l++) total += 2 * (qm[2*l+:2] + 1);
    return total;
  endfunction

  task automatic expect_fields(int code, int fields, string what);
    if (code != fields) $fatal(1, "vector read of %s: %0d of %0d fields", what, code, fields);
  endtask

  task automatic load_vectors();
    int fin;
    int fout;
    int count;
    int check;
    int code;
    logic [`THM_SK_W-1:0] tok;
    logic [`THM_REW-1:0] x;
    logic [511:0] pri;
    logic [511:0] outb;
    logic [15:0] sat;
    int nre;
    int bpr;
    int skip;
    byte unsigned pri_bytes[$];
    logic [511:0] beat;
    int pos;

    fin  = $fopen({vec_dir, "/dmp_in.txt"}, "r");
    fout = $fopen({vec_dir, "/dmp_out.txt"}, "r");
    if (fin == 0 || fout == 0) $fatal(1, "cannot open vectors in %s", vec_dir);
    code = $fscanf(fin, "%h", count);
    expect_fields(code, 1, "the task count of dmp_in.txt");
    code = $fscanf(fout, "%h", check);
    expect_fields(code, 1, "the task count of dmp_out.txt");
    if (count != check || count > MAXT || count == 0) begin
      $fatal(1, "bad vector headers %0d %0d", count, check);
    end
    ntask = count;
    for (int t = 0; t < count; t++) begin
      code = $fscanf(fin, "%h", tok);
      expect_fields(code, 1, "a Solve token");
      tok_mem[t] = tok;
      nre = int'(tok[`THM_TK_NRE]);
      // A precoder task has 4 NL weight bytes per antenna
      if (tok[`THM_TK_PREC]) bpr = 4 * int'(tok[`THM_TK_NL]);
      else bpr = qm_bytes(tok[`THM_TK_QM], int'(tok[`THM_TK_NL]));
      nre_mem[t] = nre;
      bpr_mem[t] = bpr;
      x_base[t] = x_mem.size();
      pri_bytes.delete();
      for (int r = 0; r < nre; r++) begin
        code = $fscanf(fin, "%h %h", x, pri);
        expect_fields(code, 2, "an x and prior pair");
        x_mem.push_back(x);
        for (int b = 0; b < bpr; b++) pri_bytes.push_back(pri[8*b+:8]);
      end
      if (tok[`THM_TK_PASS]) begin
        skip = int'(tok[`THM_TK_LLRA] & 40'h3f);
        beat = '0;
        pos  = 0;
        for (int b = 0; b < skip; b++) begin
          beat[8*pos+:8] = $urandom();
          pos++;
        end
        for (int b = 0; b < pri_bytes.size(); b++) begin
          beat[8*pos+:8] = pri_bytes[b];
          pos++;
          if (pos == 64 && b != pri_bytes.size() - 1) begin
            pri_beat.push_back(beat);
            pri_last_q.push_back(1'b0);
            pos = 0;
          end
        end
        while (pos < 64) begin
          beat[8*pos+:8] = $urandom();
          pos++;
        end
        pri_beat.push_back(beat);
        pri_last_q.push_back(1'b1);
      end
      code = $fscanf(fout, "%h %h", tok, sat);
      expect_fields(code, 2, "an output token and saturation count");
      if (tok != tok_mem[t] && !tok_mem[t][`THM_TK_PREC]) begin
        $fatal(1, "token %0d differs between input and expected files", t);
      end
      exp_tok_mem[t] = tok;
      exp_sat[t]  = int'(sat);
      exp_base[t] = exp_bytes.size();
      for (int r = 0; r < nre; r++) begin
        code = $fscanf(fout, "%h", outb);
        expect_fields(code, 1, "an LLR beat");
        for (int b = 0; b < bpr; b++) exp_bytes.push_back(outb[8*b+:8]);
      end
    end
    $fclose(fin);
    $fclose(fout);
  endtask

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------
  int gap_pct = 30;
  int stall_pct = 30;
  int tok_index = 0;
  int x_index = 0;
  int pri_index = 0;

  function automatic bit chance(input int pct);
    return ($urandom_range(99) < pct);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      s_tok_valid <= 1'b0;
      s_x_valid   <= 1'b0;
      s_pri_valid <= 1'b0;
      m_tok_ready <= 1'b0;
      m_llr_ready <= 1'b0;
      tok_index = 0;
      x_index   = 0;
      pri_index = 0;
    end else begin
      if (s_tok_valid && s_tok_ready) tok_index++;
      if (s_x_valid && s_x_ready) x_index++;
      if (s_pri_valid && s_pri_ready) pri_index++;

      if (!s_tok_valid || s_tok_ready) begin
        s_tok_valid <= (tok_index < ntask) && !chance(gap_pct);
        s_tok_data  <= (tok_index < ntask) ? tok_mem[tok_index] : 'x;
      end
      if (!s_x_valid || s_x_ready) begin
        s_x_valid <= (x_index < x_mem.size()) && !chance(gap_pct);
        s_x_data  <= (x_index < x_mem.size()) ? x_mem[x_index] : 'x;
      end
      if (!s_pri_valid || s_pri_ready) begin
        s_pri_valid <= (pri_index < pri_beat.size()) && !chance(gap_pct);
        s_pri_data  <= (pri_index < pri_beat.size()) ? pri_beat[pri_index] : 'x;
        s_pri_last  <= (pri_index < pri_beat.size()) ? pri_last_q[pri_index] : 1'b0;
      end
      m_tok_ready <= !chance(stall_pct);
      m_llr_ready <= !chance(stall_pct);
    end
  end

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;
  int out_task = 0;
  int got_tok = 0;
  byte unsigned got_bytes[$];
  int dump_fd = 0;
  bit task_bad;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_task = 0;
      got_tok  = 0;
      got_bytes.delete();
    end else begin
      if (m_tok_valid && m_tok_ready) begin
        if (got_tok != 0) begin
          $error("task %0d: second token before the LLRs", out_task);
          failed++;
        end
        if (out_task >= ntask || m_tok_data !== exp_tok_mem[out_task]) begin
          $error("task %0d: token mismatch", out_task);
          failed++;
        end
        got_tok = 1;
      end
      if (m_llr_valid && m_llr_ready) begin
        if (got_tok == 0) begin
          $error("task %0d: LLR beat before its token", out_task);
          failed++;
        end
        if (m_llr_cnt == 0 || m_llr_cnt > 32) begin
          $error("task %0d: LLR count %0d", out_task, m_llr_cnt);
          failed++;
        end
        if (out_task < ntask && tok_mem[out_task][`THM_TK_PREC] &&
            int'(m_llr_cnt) != bpr_mem[out_task]) begin
          $error("task %0d: precoder beat of %0d bytes, expected one row of %0d", out_task, m_llr_cnt,
                 bpr_mem[out_task]);
          failed++;
        end
        for (int b = 0; b < m_llr_cnt; b++) got_bytes.push_back(m_llr_data[8*b+:8]);
        if (m_llr_last) begin
          task_bad = 0;
          if (got_bytes.size() != nre_mem[out_task] * bpr_mem[out_task]) begin
            $error("task %0d: %0d LLR bytes, expected %0d", out_task, got_bytes.size(),
                   nre_mem[out_task] * bpr_mem[out_task]);
            task_bad = 1;
          end else begin
            for (int b = 0; b < got_bytes.size(); b++) begin
              if (got_bytes[b] != exp_bytes[exp_base[out_task]+b] && !task_bad) begin
                $error("task %0d: byte %0d (RE %0d) is %02x, expected %02x", out_task, b,
                       b / bpr_mem[out_task], got_bytes[b], exp_bytes[exp_base[out_task]+b]);
                task_bad = 1;
              end
            end
          end
          if (int'(m_llr_sat) != exp_sat[out_task]) begin
            $error("task %0d: saturation count %0d, expected %0d", out_task, m_llr_sat,
                   exp_sat[out_task]);
            task_bad = 1;
          end
          if (task_bad) failed++;
          else passed++;
          if (dump_fd != 0) begin
            $fwrite(dump_fd, "%0d %0d", out_task, got_bytes.size());
            foreach (got_bytes[b]) $fwrite(dump_fd, " %02x", got_bytes[b]);
            $fwrite(dump_fd, "\n");
          end
          got_bytes.delete();
          got_tok = 0;
          out_task++;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  int cycle = 0;
  int start_cycle = 0;
  int reset_at = 0;
  int rate_max = 0;

  always @(posedge clk) cycle++;

  // Multiplier activity over the full run
  longint perf_sum = 0;

  always @(posedge clk) begin
    if (!rst_n) perf_sum <= 0;
    else perf_sum <= perf_sum + longint'(m_perf_mul);
  end

  // A precoder PRB counts its squares, and unless it is flagged its dB,
  // inverse square root and weight products. Its token's terms count none.
  function automatic longint perf_expected();
    longint total = 0;
    int nl;
    for (int t = 0; t < ntask; t++) begin
      nl = int'(tok_mem[t][`THM_TK_NL]);
      if (tok_mem[t][`THM_TK_PREC]) begin
        if (tok_mem[t][`THM_SK_FLAG] || tok_mem[t][`THM_TK_ERR]) continue;
        total += 2 * nl * nre_mem[t];
        if (exp_tok_mem[t][`THM_SK_ZNORM]) continue;
        total += nl + 2 * nl * nre_mem[t];
        if (tok_mem[t][`THM_TK_NORM]) total += 4;
        else total += 3 * nl;
      end else begin
        total += 2 * nl;
        if (!tok_mem[t][`THM_SK_FLAG]) total += 2 * nl * nre_mem[t];
      end
    end
    return total;
  endfunction

  initial begin
    if ($value$plusargs("SEED=%d", seed)) begin
    end
    if ($value$plusargs("VEC=%s", vec_dir)) begin
    end
    if ($value$plusargs("GAP=%d", gap_pct)) begin
    end
    if ($value$plusargs("STALL=%d", stall_pct)) begin
    end
    if ($value$plusargs("DUMP=%s", dump_path)) begin
    end
    if ($value$plusargs("RATE_MAX=%d", rate_max)) begin
    end
    void'($urandom(seed));
    load_vectors();
    $display("tb_dmp: %0d tasks, %0d x beats, %0d prior beats, seed %0d", ntask, x_mem.size(),
             pri_beat.size(), seed);

    // A first run cut short by reset
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    reset_at = 200 + $urandom_range(600);
    repeat (reset_at) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    passed = 0;
    failed = 0;

    // The full run, dumped for the sign check
    if (dump_path != "") dump_fd = $fopen(dump_path, "w");
    rst_n <= 1'b1;
    start_cycle = cycle;
    while (out_task < ntask) begin
      @(posedge clk);
      if (cycle > 400000 + 2000 * ntask) begin
        $error("watchdog: %0d of %0d tasks done", out_task, ntask);
        failed++;
        break;
      end
    end
    $display("%s: full run took %0d cycles", "tb_dmp", cycle - start_cycle);
    // Rate check: the whole run, fill included, within RATE_MAX cycles a task
    if (rate_max != 0) begin
      $display("tb_dmp: %0.1f cycles a task, limit %0d", real'(cycle - start_cycle) / ntask, rate_max);
      if (cycle - start_cycle > rate_max * ntask) begin
        $error("rate: %0d cycles for %0d tasks", cycle - start_cycle, ntask);
        failed++;
      end
    end
    repeat (20) @(posedge clk);
    if (perf_sum != perf_expected()) begin
      $error("multiplier activity %0d, expected %0d", perf_sum, perf_expected());
      failed++;
    end
    if (m_llr_valid || m_tok_valid) begin
      $error("output beyond the last task");
      failed++;
    end
    if (dump_fd != 0) $fclose(dump_fd);
    if (passed == 0) begin
      $error("no task was checked");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dmp failed");
    $finish;
  end

endmodule
