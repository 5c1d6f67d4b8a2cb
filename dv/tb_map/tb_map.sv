// ============================================================================
// tb_map.sv : soft-symbol mapper testbench against the model's vectors
// ============================================================================
`timescale 1ns / 1ps
`include "thm_defs.vh"

module tb_map;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                           s_tok_valid = 1'b0;
  logic                           s_tok_ready;
  logic [          `THM_TK_W-1:0] s_tok_data = '0;
  logic [`THM_NCTX*`THM_VARW-1:0] s_floor = '0;
  logic                           m_tok_valid;
  logic                           m_tok_ready = 1'b0;
  logic [          `THM_TK_W-1:0] m_tok_data;
  logic                           s_pri1_valid = 1'b0;
  logic                           s_pri1_ready;
  logic [            `THM_DW-1:0] s_pri1_data = '0;
  logic                           s_pri1_err = 1'b0;
  logic                           s_pri1_last = 1'b0;
  logic                           m_var_valid;
  logic                           m_var_ready = 1'b0;
  logic [         `THM_VARSW-1:0] m_var_data;
  logic                           s_pri2_valid = 1'b0;
  logic                           s_pri2_ready;
  logic [            `THM_DW-1:0] s_pri2_data = '0;
  logic                           s_pri2_err = 1'b0;
  logic                           s_pri2_last = 1'b0;
  logic                           m_mu_valid;
  logic                           m_mu_ready = 1'b0;
  logic [           `THM_REW-1:0] m_mu_data;
  logic [      `THM_MAP_MULW-1:0] m_perf_mul;

  thm_map dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_tok_valid (s_tok_valid),
      .s_tok_ready (s_tok_ready),
      .s_tok_data  (s_tok_data),
      .s_floor     (s_floor),
      .m_tok_valid (m_tok_valid),
      .m_tok_ready (m_tok_ready),
      .m_tok_data  (m_tok_data),
      .s_pri1_valid(s_pri1_valid),
      .s_pri1_ready(s_pri1_ready),
      .s_pri1_data (s_pri1_data),
      .s_pri1_err  (s_pri1_err),
      .s_pri1_last (s_pri1_last),
      .m_var_valid (m_var_valid),
      .m_var_ready (m_var_ready),
      .m_var_data  (m_var_data),
      .s_pri2_valid(s_pri2_valid),
      .s_pri2_ready(s_pri2_ready),
      .s_pri2_data (s_pri2_data),
      .s_pri2_err  (s_pri2_err),
      .s_pri2_last (s_pri2_last),
      .m_mu_valid  (m_mu_valid),
      .m_mu_ready  (m_mu_ready),
      .m_mu_data   (m_mu_data),
      .m_perf_mul  (m_perf_mul)
  );

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  localparam MAXT = 512;

  int                    seed = 1;
  string                 vec_dir = "build/dmpmap/vec_map";
  int                    ntask = 0;
  logic  [`THM_TK_W-1:0] tok_in                           [MAXT];
  logic  [`THM_TK_W-1:0] tok_exp                          [MAXT];
  logic  [         15:0] floor_mem                        [MAXT];
  bit                    bad                              [MAXT];
  logic  [        127:0] var_exp                          [   $];
  int                    var_task                         [   $];
  logic  [ `THM_REW-1:0] mu_exp                           [   $];
  int                    mu_task                          [   $];
  logic  [  `THM_DW-1:0] pri1_beat                        [   $];
  logic                  pri1_err_q                       [   $];
  logic                  pri1_last_q                      [   $];
  logic  [  `THM_DW-1:0] pri2_beat                        [   $];
  logic                  pri2_last_q                      [   $];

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
    logic [`THM_TK_W-1:0] tok;
    logic [15:0] floor;
    logic [7:0] fail;
    logic [127:0] var_value;
    logic [511:0] pri;
    logic [255:0] mu;
    int nre;
    int bpr;
    int skip;
    int beats;
    byte unsigned pri_bytes[$];
    logic [511:0] beat;
    int pos;

    fin  = $fopen({vec_dir, "/map_in.txt"}, "r");
    fout = $fopen({vec_dir, "/map_out.txt"}, "r");
    if (fin == 0 || fout == 0) $fatal(1, "cannot open vectors in %s", vec_dir);
    code = $fscanf(fin, "%h", count);
    expect_fields(code, 1, "the task count of map_in.txt");
    code = $fscanf(fout, "%h", check);
    expect_fields(code, 1, "the task count of map_out.txt");
    if (count != check || count > MAXT || count == 0) begin
      $fatal(1, "bad vector headers %0d %0d", count, check);
    end
    ntask = count;
    for (int t = 0; t < count; t++) begin
      code = $fscanf(fin, "%h %h %h", tok, floor, fail);
      expect_fields(code, 3, "a task header");
      tok_in[t]    = tok;
      floor_mem[t] = floor;
      bad[t]       = 0;
      code = $fscanf(fout, "%h %h", tok, var_value);
      expect_fields(code, 2, "an output token and variance beat");
      tok_exp[t] = tok;
      if (tok_in[t][`THM_TK_PASS]) begin
        var_exp.push_back(var_value);
        var_task.push_back(t);
        nre = int'(tok_in[t][`THM_TK_NRE]);
        bpr = qm_bytes(tok_in[t][`THM_TK_QM], int'(tok_in[t][`THM_TK_NL]));
        pri_bytes.delete();
        for (int r = 0; r < nre; r++) begin
          code = $fscanf(fin, "%h", pri);
          expect_fields(code, 1, "a prior beat");
          for (int b = 0; b < bpr; b++) pri_bytes.push_back(pri[8*b+:8]);
          code = $fscanf(fout, "%h", mu);
          expect_fields(code, 1, "a mu beat");
          mu_exp.push_back(mu);
          mu_task.push_back(t);
        end
        skip  = int'(tok_in[t][`THM_TK_LLRA] & 40'h3f);
        beats = 0;
        beat  = '0;
        pos   = 0;
        for (int b = 0; b < skip; b++) begin
          beat[8*pos+:8] = $urandom();
          pos++;
        end
        for (int b = 0; b < pri_bytes.size(); b++) begin
          beat[8*pos+:8] = pri_bytes[b];
          pos++;
          if (pos == 64 && b != pri_bytes.size() - 1) begin
            pri2_beat.push_back(beat);
            pri2_last_q.push_back(1'b0);
            pri1_beat.push_back((beats == int'(fail) - 1) ? '0 : beat);
            pri1_err_q.push_back(beats == int'(fail) - 1);
            pri1_last_q.push_back(1'b0);
            beats++;
            pos = 0;
          end
        end
        while (pos < 64) begin
          beat[8*pos+:8] = $urandom();
          pos++;
        end
        pri2_beat.push_back(beat);
        pri2_last_q.push_back(1'b1);
        pri1_beat.push_back((beats == int'(fail) - 1) ? '0 : beat);
        pri1_err_q.push_back(beats == int'(fail) - 1);
        pri1_last_q.push_back(1'b1);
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
  int pri1_index = 0;
  int pri2_index = 0;

  function automatic bit chance(input int pct);
    return ($urandom_range(99) < pct);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      s_tok_valid  <= 1'b0;
      s_pri1_valid <= 1'b0;
      s_pri2_valid <= 1'b0;
      m_tok_ready  <= 1'b0;
      m_var_ready  <= 1'b0;
      m_mu_ready   <= 1'b0;
      tok_index  = 0;
      pri1_index = 0;
      pri2_index = 0;
    end else begin
      // The unit holds one token at a time, so the floor of its context is
      // that of the token it took last.
      if (s_tok_valid && s_tok_ready) begin
        s_floor[16*s_tok_data[`THM_TK_CTX]+:16] <= floor_mem[tok_index];
        tok_index++;
      end
      if (s_pri1_valid && s_pri1_ready) pri1_index++;
      if (s_pri2_valid && s_pri2_ready) pri2_index++;

      if (!s_tok_valid || s_tok_ready) begin
        s_tok_valid <= (tok_index < ntask) && !chance(gap_pct);
        s_tok_data  <= (tok_index < ntask) ? tok_in[tok_index] : 'x;
      end
      if (!s_pri1_valid || s_pri1_ready) begin
        s_pri1_valid <= (pri1_index < pri1_beat.size()) && !chance(gap_pct);
        s_pri1_data  <= (pri1_index < pri1_beat.size()) ? pri1_beat[pri1_index] : 'x;
        s_pri1_err   <= (pri1_index < pri1_beat.size()) ? pri1_err_q[pri1_index] : 1'b0;
        s_pri1_last  <= (pri1_index < pri1_beat.size()) ? pri1_last_q[pri1_index] : 1'b0;
      end
      if (!s_pri2_valid || s_pri2_ready) begin
        s_pri2_valid <= (pri2_index < pri2_beat.size()) && !chance(gap_pct);
        s_pri2_data  <= (pri2_index < pri2_beat.size()) ? pri2_beat[pri2_index] : 'x;
        s_pri2_last  <= (pri2_index < pri2_beat.size()) ? pri2_last_q[pri2_index] : 1'b0;
      end
      m_tok_ready <= !chance(stall_pct);
      m_var_ready <= !chance(stall_pct);
      m_mu_ready  <= !chance(stall_pct);
    end
  end

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  int out_tok = 0;
  int out_var = 0;
  int out_mu = 0;
  int feedback_out = 0;
  int stray = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_tok = 0;
      out_var = 0;
      out_mu = 0;
      feedback_out = 0;
    end else begin
      if (m_var_valid && m_var_ready) begin
        if (out_var >= var_exp.size()) begin
          $error("variance beat beyond the last feedback task");
          stray++;
        end else begin
          if (m_var_data !== var_exp[out_var]) begin
            $error("task %0d: variance %032x, expected %032x", var_task[out_var], m_var_data,
                   var_exp[out_var]);
            bad[var_task[out_var]] = 1;
          end
          out_var++;
        end
      end
      if (m_tok_valid && m_tok_ready) begin
        if (out_tok >= ntask) begin
          $error("token beyond the last task");
          stray++;
        end else begin
          if (m_tok_data !== tok_exp[out_tok]) begin
            $error("task %0d: token mismatch", out_tok);
            bad[out_tok] = 1;
          end
          if (tok_exp[out_tok][`THM_TK_PASS]) begin
            feedback_out++;
            if (feedback_out != out_var) begin
              $error("task %0d: token passed without its variance beat", out_tok);
              bad[out_tok] = 1;
            end
          end
          out_tok++;
        end
      end
      if (m_mu_valid && m_mu_ready) begin
        if (out_mu >= mu_exp.size()) begin
          $error("mu beat beyond the last feedback task");
          stray++;
        end else begin
          if (m_mu_data !== mu_exp[out_mu]) begin
            $error("task %0d: mu %064x, expected %064x", mu_task[out_mu], m_mu_data,
                   mu_exp[out_mu]);
            bad[mu_task[out_mu]] = 1;
          end
          out_mu++;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  int cycle = 0;
  int start_cycle = 0;
  int passed = 0;
  int failed = 0;

  always @(posedge clk) cycle++;

  // Multiplier activity over the full run
  longint perf_sum = 0;

  always @(posedge clk) begin
    if (!rst_n) perf_sum <= 0;
    else perf_sum <= perf_sum + longint'(m_perf_mul);
  end

  function automatic longint perf_expected();
    longint total = 0;
    int nl;
    int per_re;
    int code;
    for (int t = 0; t < ntask; t++) begin
      if (!tok_in[t][`THM_TK_PASS]) continue;
      nl = int'(tok_in[t][`THM_TK_NL]);
      per_re = 0;
      for (int l = 0; l < nl; l++) begin
        code = int'(tok_in[t][`THM_TK_QM] >> (2 * l)) & 3;
        per_re += (code == 3) ? 8 : (code == 2) ? 6 : 4;
      end
      total += 2 * per_re * int'(tok_in[t][`THM_TK_NRE]) + nl;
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
    void'($urandom(seed));
    load_vectors();
    $display("tb_map: %0d tasks, %0d feedback, %0d mu beats, seed %0d", ntask, var_exp.size(),
             mu_exp.size(), seed);

    // A first run cut short by reset
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (200 + $urandom_range(800)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    for (int t = 0; t < ntask; t++) bad[t] = 0;

    rst_n <= 1'b1;
    start_cycle = cycle;
    while (out_tok < ntask || out_var < var_exp.size() || out_mu < mu_exp.size()) begin
      @(posedge clk);
      if (cycle > 400000 + 4000 * ntask) begin
        $error("watchdog: %0d tokens, %0d variances, %0d mu beats", out_tok, out_var, out_mu);
        stray++;
        break;
      end
    end
    $display("%s: full run took %0d cycles", "tb_map", cycle - start_cycle);
    repeat (20) @(posedge clk);
    if (perf_sum != perf_expected()) begin
      $error("multiplier activity %0d, expected %0d", perf_sum, perf_expected());
      stray++;
    end
    if (m_tok_valid || m_var_valid || m_mu_valid) begin
      $error("output beyond the last task");
      failed++;
    end
    for (int t = 0; t < ntask; t++) begin
      if (bad[t] || t >= out_tok) failed++;
      else passed++;
    end
    failed += stray;
    if (passed == 0) begin
      $error("no task was checked");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_map failed");
    $finish;
  end

endmodule
