// ============================================================================
// tb_pack.sv : packer unit test with a byte scoreboard
// ============================================================================
`include "thm_defs.vh"

module tb_pack;

  localparam int NTASK = 400;
  localparam int WATCHDOG = 400000;

  // Job kinds
  localparam int FIRST_PASS = 0;
  localparam int FEEDBACK = 1;
  localparam int PRECODER = 2;

  // Causes of a flagged precoder task
  localparam int PIVOT = 0;
  localparam int ZERO_NORM = 1;
  localparam int READ_FAIL = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // --------------------------------------------------------------------------
  // Clock, reset and the unit
  // --------------------------------------------------------------------------
  logic                        s_tok_valid;
  logic                        s_tok_ready;
  logic [       `THM_SK_W-1:0] s_tok_data;
  logic                        s_llr_valid;
  logic                        s_llr_ready;
  logic [      `THM_LLRDW-1:0] s_llr_data;
  logic [      `THM_LLRCW-1:0] s_llr_cnt;
  logic                        s_llr_last;
  logic [       `THM_SATW-1:0] s_llr_sat;
  logic                        s_fsat_valid;
  logic                        s_fsat_ready;
  logic [       `THM_SATW-1:0] s_fsat_data;
  logic                        m_wl_valid;
  logic                        m_wl_ready;
  logic [         `THM_AW-1:0] m_wl_addr;
  logic [         `THM_DW-1:0] m_wl_data;
  logic [         `THM_SW-1:0] m_wl_strb;
  logic                        m_wl_last;
  logic [       `THM_CTXW-1:0] m_wl_ctx;
  logic                        m_ws_valid;
  logic                        m_ws_ready;
  logic [         `THM_AW-1:0] m_ws_addr;
  logic [         `THM_DW-1:0] m_ws_data;
  logic [         `THM_SW-1:0] m_ws_strb;
  logic                        m_ws_last;
  logic [       `THM_CTXW-1:0] m_ws_ctx;
  logic                        m_ret_valid;
  logic                        m_ret_ready;
  logic [       `THM_CTXW-1:0] m_ret_ctx;
  logic                        m_ret_last;
  logic                        m_ret_err;
  logic [     `THM_TASKSW-1:0] m_ret_tasks;
  logic [     `THM_TASKSW-1:0] m_ret_flagged;
  logic [     `THM_TASKSW-1:0] m_ret_cov;
  logic [      `THM_JSATW-1:0] m_ret_llr_sat;
  logic [      `THM_JSATW-1:0] m_ret_hhy_sat;
  logic [`THM_NL*`THM_DBW-1:0] m_ret_sinr;
  logic [  `THM_PACK_MULW-1:0] m_perf_mul;

  thm_pack dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_tok_valid  (s_tok_valid),
      .s_tok_ready  (s_tok_ready),
      .s_tok_data   (s_tok_data),
      .s_llr_valid  (s_llr_valid),
      .s_llr_ready  (s_llr_ready),
      .s_llr_data   (s_llr_data),
      .s_llr_cnt    (s_llr_cnt),
      .s_llr_last   (s_llr_last),
      .s_llr_sat    (s_llr_sat),
      .s_fsat_valid (s_fsat_valid),
      .s_fsat_ready (s_fsat_ready),
      .s_fsat_data  (s_fsat_data),
      .m_wl_valid   (m_wl_valid),
      .m_wl_ready   (m_wl_ready),
      .m_wl_addr    (m_wl_addr),
      .m_wl_data    (m_wl_data),
      .m_wl_strb    (m_wl_strb),
      .m_wl_last    (m_wl_last),
      .m_wl_ctx     (m_wl_ctx),
      .m_ws_valid   (m_ws_valid),
      .m_ws_ready   (m_ws_ready),
      .m_ws_addr    (m_ws_addr),
      .m_ws_data    (m_ws_data),
      .m_ws_strb    (m_ws_strb),
      .m_ws_last    (m_ws_last),
      .m_ws_ctx     (m_ws_ctx),
      .m_ret_valid  (m_ret_valid),
      .m_ret_ready  (m_ret_ready),
      .m_ret_ctx    (m_ret_ctx),
      .m_ret_last   (m_ret_last),
      .m_ret_err    (m_ret_err),
      .m_ret_tasks  (m_ret_tasks),
      .m_ret_flagged(m_ret_flagged),
      .m_ret_cov    (m_ret_cov),
      .m_ret_llr_sat(m_ret_llr_sat),
      .m_ret_hhy_sat(m_ret_hhy_sat),
      .m_ret_sinr   (m_ret_sinr),
      .m_perf_mul   (m_perf_mul)
  );

  // --------------------------------------------------------------------------
  // Task list
  // --------------------------------------------------------------------------
  logic [`THM_SK_W-1:0] tok_of   [NTASK];
  int                   bytes_of [NTASK];
  logic [         39:0] llra_of  [NTASK];
  logic [         39:0] sta_of   [NTASK];
  logic [         15:0] lsat_of  [NTASK];
  logic [         15:0] fsat_of  [NTASK];
  logic [          7:0] salt_of  [NTASK];
  logic                 prec_of  [NTASK];

  // Expected retire reports
  logic [            1:0] ectx     [NTASK];
  logic                   elast    [NTASK];
  logic                   eerr     [NTASK];
  logic [           15:0] etasks   [NTASK];
  logic [           15:0] eflagged [NTASK];
  logic [`THM_TASKSW-1:0] ecov     [NTASK];
  int                     cov_tasks = 0;
  logic [           31:0] ellr     [NTASK];
  logic [           31:0] ehhy     [NTASK];
  logic [          127:0] esinr    [NTASK];
  logic                   eall_flagged [NTASK];

  int   passed = 0;
  int   failed = 0;

  // Kinds of traffic the run must hold
  int   feedback_tasks = 0;
  int   prec_tasks = 0;
  int   prec_full_layers = 0;
  int   prec_causes[3] = '{0, 0, 0};
  int   all_flagged_jobs = 0;
  int   all_flagged_checked = 0;
  int   prec_beats_held = 0;
  int unsigned seed = 1;

  function automatic logic [7:0] llr_byte(int task_index, int offset);
    return 8'(salt_of[task_index] + offset * 37 + (offset >> 8) * 11);
  endfunction

  // Mean rounded half up, floor((2 sum + count) / (2 count))
  function automatic logic [15:0] mean_of(longint sum, longint count);
    longint num;
    longint q;
    if (count == 0) return 16'd0;
    num = 2 * sum + count;
    q   = num / (2 * count);
    if (num < 0 && q * 2 * count != num) q = q - 1;
    if (q > 32767) q = 32767;
    if (q < -32768) q = -32768;
    return 16'(q);
  endfunction

  task automatic build_tasks();
    int     job_left [4];
    int     job_seq  [4];
    int     job_kind [4];
    int     job_nl   [4];
    logic   job_all_flagged[4];
    logic   prec_seen;
    logic [39:0] next_llr[4];
    logic [39:0] next_sta[4];
    longint tasks   [4];
    longint flagged [4];
    longint covs    [4];
    longint lsum    [4];
    longint hsum    [4];
    longint count   [4];
    longint ssum    [4][8];
    logic [39:0] region;
    region = {8'h0, 32'($urandom) & 32'hff00_0000};
    prec_seen = 1'b0;
    for (int c = 0; c < 4; c++) begin
      job_left[c] = 0;
    end
    for (int t = 0; t < NTASK; t++) begin
      logic [`THM_SK_W-1:0] tok;
      int c;
      int nl;
      int nsym;
      int bpr;
      logic flag;
      logic cflag;
      logic err;
      logic [127:0] db;
      logic znorm;
      logic [15:0] wsat;
      logic prec;
      int cause;
      // Context, and a new job when its last one ended
      c = $urandom_range(0, 3);
      if (job_left[c] == 0) begin
        job_left[c] = $urandom_range(1, 9);
        job_seq[c]  = 0;
        // Each job writes its own 64 KB window to keep jobs from sharing a byte
        region      = region + 40'h10000 + 40'($urandom_range(0, 15) * 40'h10000);
        next_llr[c] = region + 40'($urandom_range(0, 63));
        job_kind[c] = $urandom_range(0, 9) < 4 ? FIRST_PASS : ($urandom_range(0, 9) < 4 ? FEEDBACK : PRECODER);
        job_nl[c]   = ($urandom_range(0, 3) == 0) ? 8 : $urandom_range(1, 8);
        // The first precoder job and one in four after it are flagged on every PRB
        job_all_flagged[c] = (job_kind[c] == PRECODER) && (!prec_seen || $urandom_range(0, 3) == 0);
        if (job_kind[c] == PRECODER) begin
          // Weights of a task fill whole beats from a 64-byte aligned base
          next_llr[c] = region + 40'(64 * $urandom_range(0, 63));
          prec_seen   = 1'b1;
          all_flagged_jobs += job_all_flagged[c];
        end
        next_sta[c] = {8'h1, region[31:0]} + 40'(32 * $urandom_range(0, 1));
        tasks[c]    = 0;
        flagged[c]  = 0;
        covs[c]     = 0;
        lsum[c]     = 0;
        hsum[c]     = 0;
        count[c]    = 0;
        for (int l = 0; l < 8; l++) ssum[c][l] = 0;
      end
      nl   = $urandom_range(1, 8);
      nsym = $urandom_range(1, 3);
      bpr  = 0;
      for (int l = 0; l < nl; l++) bpr += 2 * $urandom_range(1, 4);
      flag = ($urandom_range(0, 4) == 0);
      // A covariance flag always comes with FLAG
      cflag = flag && ($urandom_range(0, 1) == 0);
      err  = ($urandom_range(0, 9) == 0);
      db   = {$urandom, $urandom, $urandom, $urandom};
      prec = (job_kind[c] == PRECODER);
      znorm = 1'b0;
      wsat = '0;
      cause = PIVOT;
      if (prec) begin
        // A flagged precoder task carries zero WSAT and column powers
        nl    = job_nl[c];
        flag  = job_all_flagged[c] || ($urandom_range(0, 3) == 0);
        cause = $urandom_range(PIVOT, READ_FAIL);
        cflag = 1'b0;
        err   = flag && (cause == READ_FAIL);
        znorm = flag && (cause == ZERO_NORM);
        wsat  = flag ? 16'd0 : (($urandom_range(0, 2) == 0) ? 16'd0 : 16'($urandom_range(1, 32 * nl)));
        if (flag) db = '0;
        prec_tasks++;
        prec_full_layers += (nl == 8);
        if (flag) prec_causes[cause]++;
      end
      feedback_tasks += (job_kind[c] == FEEDBACK);

      tok = '0;
      tok[`THM_TK_CTX]   = 2'(c);
      tok[`THM_TK_FIRST] = (job_seq[c] == 0);
      tok[`THM_TK_LAST]  = (job_left[c] == 1);
      tok[`THM_TK_ERR]   = err;
      tok[`THM_TK_PRB]   = 9'($urandom_range(0, 272));
      tok[`THM_TK_NL]    = 4'(nl);
      tok[`THM_TK_SEQ]   = 16'(job_seq[c]);
      tok[`THM_TK_LLRA]  = next_llr[c];
      tok[`THM_TK_STA]   = next_sta[c];
      tok[`THM_SK_FLAG]  = flag;
      tok[`THM_SK_CFLAG] = cflag;
      tok[`THM_SK_DB]    = db;
      tok[`THM_SK_BEXP]  = 6'($urandom);
      if (prec) begin
        tok[`THM_TK_NRE]   = 8'd16;
        tok[`THM_TK_PREC]  = 1'b1;
        tok[`THM_TK_NORM]  = 1'($urandom);
        tok[`THM_SK_SINRE] = {$urandom, $urandom};
        tok[`THM_SK_RSC]   = 5'($urandom);
        tok[`THM_SK_ZNORM] = znorm;
        tok[`THM_SK_WSAT]  = wsat;
      end else begin
        tok[`THM_TK_PASS]  = (job_kind[c] == FEEDBACK);
        tok[`THM_TK_OCC]   = 2'($urandom);
        tok[`THM_TK_NSYM]  = 4'(nsym);
        tok[`THM_TK_NRE]   = 8'(12 * nsym);
        tok[`THM_TK_BPR]   = 6'(bpr);
        tok[`THM_SK_SINRM] = {$urandom, $urandom, $urandom, $urandom};
      end

      tok_of[t]   = tok;
      prec_of[t]  = prec;
      bytes_of[t] = prec ? 64 * nl : 12 * nsym * bpr;
      llra_of[t]  = next_llr[c];
      sta_of[t]   = next_sta[c];
      lsat_of[t]  = prec ? wsat : 16'($urandom);
      fsat_of[t]  = (job_kind[c] == FIRST_PASS) ? 16'($urandom) : 16'd0;
      salt_of[t]  = 8'($urandom);

      // Running sums of the job. A precoder job sums its weight saturations
      // in the LLR word and has no H^H y or covariance counts.
      tasks[c]++;
      flagged[c] += flag;
      if (!prec) begin
        covs[c]   += cflag;
        cov_tasks += cflag;
      end
      lsum[c]    += prec ? longint'(wsat) : longint'(lsat_of[t]);
      if (job_kind[c] == FIRST_PASS) hsum[c] += fsat_of[t];
      if (!flag) begin
        count[c]++;
        for (int l = 0; l < nl; l++) ssum[c][l] += longint'($signed(db[16*l+:16]));
      end
      ectx[t]     = 2'(c);
      elast[t]    = (job_left[c] == 1);
      eerr[t]     = err;
      etasks[t]   = 16'(tasks[c]);
      eflagged[t] = 16'(flagged[c]);
      ecov[t]     = `THM_TASKSW'(covs[c]);
      ellr[t]     = 32'(lsum[c]);
      ehhy[t]     = 32'(hsum[c]);
      for (int l = 0; l < 8; l++) esinr[t][16*l+:16] = mean_of(ssum[c][l], count[c]);
      eall_flagged[t] = job_all_flagged[c];

      next_llr[c] = next_llr[c] + 40'(bytes_of[t]);
      next_sta[c] = next_sta[c] + 40'd32;
      job_seq[c]++;
      job_left[c]--;
    end
  endtask

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------
  task automatic drive_tokens();
    for (int t = 0; t < NTASK; t++) begin
      logic ok;
      repeat ($urandom_range(0, 3)) @(negedge clk);
      s_tok_valid = 1'b1;
      s_tok_data  = tok_of[t];
      do begin
        #1 ok = s_tok_ready;
        @(negedge clk);
      end while (!ok);
      s_tok_valid = 1'b0;
    end
  endtask

  task automatic drive_llr();
    for (int t = 0; t < NTASK; t++) begin
      int sent;
      sent = 0;
      while (sent < bytes_of[t]) begin
        int cnt;
        logic ok;
        logic [255:0] data;
        if (prec_of[t]) begin
          // One beat per antenna, the 4 NL bytes of its row of weights
          cnt = bytes_of[t] / 16;
        end else begin
          cnt = $urandom_range(1, 32);
          if ($urandom_range(0, 3) == 0) cnt = 32;
          if (cnt > bytes_of[t] - sent) cnt = bytes_of[t] - sent;
        end
        data = {8{$urandom}};
        for (int i = 0; i < cnt; i++) data[8*i+:8] = llr_byte(t, sent + i);
        if ($urandom_range(0, 2) == 0) repeat ($urandom_range(1, 4)) @(negedge clk);
        s_llr_valid = 1'b1;
        s_llr_data  = data;
        s_llr_cnt   = 6'(cnt);
        s_llr_last  = (sent + cnt == bytes_of[t]);
        s_llr_sat   = (sent + cnt == bytes_of[t]) ? lsat_of[t] : 16'($urandom);
        do begin
          #1 ok = s_llr_ready;
          @(negedge clk);
        end while (!ok);
        s_llr_valid = 1'b0;
        sent += cnt;
      end
    end
  endtask

  task automatic drive_fsat();
    for (int t = 0; t < NTASK; t++) begin
      logic ok;
      repeat ($urandom_range(0, 20)) @(negedge clk);
      s_fsat_valid = 1'b1;
      s_fsat_data  = fsat_of[t];
      do begin
        #1 ok = s_fsat_ready;
        @(negedge clk);
      end while (!ok);
      s_fsat_valid = 1'b0;
    end
  endtask

  // Backpressure in bursts
  int wl_stall = 0;
  int ws_stall = 0;
  always @(posedge clk) begin
    if (wl_stall > 0) begin
      wl_stall    <= wl_stall - 1;
      m_wl_ready  <= 1'b0;
    end else if ($urandom_range(0, 9) == 0) begin
      wl_stall    <= $urandom_range(1, 12);
      m_wl_ready  <= 1'b0;
    end else begin
      m_wl_ready <= ($urandom_range(0, 3) != 0);
    end
    if (ws_stall > 0) begin
      ws_stall   <= ws_stall - 1;
      m_ws_ready <= 1'b0;
    end else if ($urandom_range(0, 7) == 0) begin
      ws_stall   <= $urandom_range(1, 20);
      m_ws_ready <= 1'b0;
    end else begin
      m_ws_ready <= ($urandom_range(0, 2) != 0);
    end
    m_ret_ready <= ($urandom_range(0, 2) != 0);
  end

  // --------------------------------------------------------------------------
  // Byte scoreboard
  // --------------------------------------------------------------------------
  logic [7:0] image[longint];
  int         writes[longint];
  int         wl_task = 0;
  int         ws_task = 0;
  int         ret_task = 0;
  logic [39:0] wl_next_addr;
  logic        wl_in_task = 1'b0;
  int          errors = 0;

  task automatic fail(string what);
    errors++;
    $error("%s", what);
  endtask

  // Outputs and readies are stable at the falling edge, so a transfer seen
  // there happens at the next rising edge.
  always @(negedge clk) begin
    if (rst_n && m_wl_valid && !m_wl_ready && wl_task < NTASK && prec_of[wl_task]) prec_beats_held++;

    if (rst_n && m_wl_valid && m_wl_ready) begin
      logic [39:0] lo;
      logic [39:0] hi;
      if (wl_task >= NTASK) begin
        fail("LLR beat after the last task");
      end else begin
        lo = llra_of[wl_task];
        hi = llra_of[wl_task] + 40'(bytes_of[wl_task]);
        if (m_wl_ctx != ectx[wl_task]) fail($sformatf("task %0d LLR beat context", wl_task));
        if (!wl_in_task && m_wl_addr != {lo[39:6], 6'd0}) begin
          fail($sformatf("task %0d first LLR beat at %h", wl_task, m_wl_addr));
        end
        if (wl_in_task && m_wl_addr != wl_next_addr) begin
          fail($sformatf("task %0d LLR beat at %h, expected %h", wl_task, m_wl_addr, wl_next_addr));
        end
        for (int i = 0; i < 64; i++) begin
          longint a;
          logic in_range;
          a = longint'(m_wl_addr) + i;
          in_range = (a >= longint'(lo)) && (a < longint'(hi));
          if (m_wl_strb[i] != in_range) begin
            fail($sformatf("task %0d strobe %0d of beat %h is %b", wl_task, i, m_wl_addr, m_wl_strb[i]));
          end
          if (m_wl_strb[i]) begin
            image[a] = m_wl_data[8*i+:8];
            if (writes.exists(a)) writes[a]++;
            else writes[a] = 1;
          end
        end
        if (prec_of[wl_task] && m_wl_strb != {64{1'b1}}) begin
          fail($sformatf("task %0d weight beat %h without every strobe", wl_task, m_wl_addr));
        end
        if (m_wl_last != (longint'(m_wl_addr) + 64 >= longint'(hi))) begin
          fail($sformatf("task %0d last flag %b at %h, bytes %h to %h", wl_task, m_wl_last, m_wl_addr, lo, hi));
        end
        wl_next_addr = m_wl_addr + 40'd64;
        wl_in_task   = !m_wl_last;
        if (m_wl_last) wl_task++;
      end
    end

    if (rst_n && m_ws_valid && m_ws_ready) begin
      if (ws_task >= NTASK) begin
        fail("statistics beat after the last task");
      end else begin
        logic [`THM_SK_W-1:0] tok;
        logic [255:0] rec;
        logic [127:0] db;
        int nl;
        tok = tok_of[ws_task];
        nl  = int'(tok[`THM_TK_NL]);
        db  = '0;
        for (int l = 0; l < 8; l++) begin
          if (l < nl && !tok[`THM_SK_FLAG]) db[16*l+:16] = tok[`THM_SK_DB] >> (16 * l);
        end
        rec = '0;
        rec[8:0]    = tok[`THM_TK_PRB];
        rec[11]     = tok[`THM_SK_FLAG];
        rec[12]     = tok[`THM_TK_ERR];
        rec[29:24]  = tok[`THM_SK_BEXP];
        rec[191:64] = db;
        if (prec_of[ws_task]) begin
          // Occasion 0, no covariance flag, 16 REs, and the weight
          // saturations with no H^H y count in word 1
          rec[14]    = tok[`THM_SK_ZNORM];
          rec[23:16] = 8'd16;
          rec[47:32] = tok[`THM_SK_WSAT];
        end else begin
          rec[10:9]  = tok[`THM_TK_OCC];
          rec[`THM_STAT_COV] = tok[`THM_SK_CFLAG];
          rec[23:16] = tok[`THM_TK_NRE];
          rec[47:32] = lsat_of[ws_task];
          if (!tok[`THM_TK_PASS]) rec[63:48] = fsat_of[ws_task];
        end
        if (m_ws_addr != {sta_of[ws_task][39:6], 6'd0}) fail($sformatf("task %0d record address", ws_task));
        if (m_ws_ctx != ectx[ws_task] || !m_ws_last) fail($sformatf("task %0d record context or last", ws_task));
        if (sta_of[ws_task][5]) begin
          if (m_ws_strb != {{32{1'b1}}, 32'd0} || m_ws_data[511:256] != rec) begin
            fail($sformatf("task %0d record mismatch", ws_task));
          end
        end else begin
          if (m_ws_strb != {32'd0, {32{1'b1}}} || m_ws_data[255:0] != rec) begin
            fail($sformatf("task %0d record mismatch", ws_task));
          end
        end
        ws_task++;
      end
    end

    if (rst_n && m_ret_valid && m_ret_ready) begin
      if (ret_task >= NTASK) begin
        fail("retire report after the last task");
      end else begin
        int t;
        t = ret_task;
        if (wl_task <= t || ws_task <= t) fail($sformatf("task %0d retired before its beats", t));
        if (m_ret_ctx != ectx[t] || m_ret_last != elast[t] || m_ret_err != eerr[t] ||
            m_ret_tasks != etasks[t] || m_ret_flagged != eflagged[t] || m_ret_cov != ecov[t] ||
            m_ret_llr_sat != ellr[t] || m_ret_hhy_sat != ehhy[t] || m_ret_sinr != esinr[t]) begin
          fail($sformatf("task %0d report: ctx %0d tasks %0d sinr %h, expected ctx %0d tasks %0d sinr %h",
                         t, m_ret_ctx, m_ret_tasks, m_ret_sinr, ectx[t], etasks[t], esinr[t]));
        end
        // A precoder job flagged on every PRB reports zero mean column powers
        if (eall_flagged[t]) begin
          if (m_ret_flagged != m_ret_tasks || m_ret_sinr != '0 || m_ret_llr_sat != 32'd0) begin
            fail($sformatf("task %0d of a job flagged on every PRB: flagged %0d of %0d, means %h",
                           t, m_ret_flagged, m_ret_tasks, m_ret_sinr));
          end
          all_flagged_checked += m_ret_last;
        end
        ret_task++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  initial begin
    int cycles;
    int other_errors;
    if ($test$plusargs("TRACE")) begin
      fork
        forever begin
          @(negedge clk);
          if (m_wl_valid && m_wl_ready) $display("%0t wl %h strb %h last %b", $time, m_wl_addr, m_wl_strb, m_wl_last);
        end
      join_none
    end
    if ($value$plusargs("SEED=%d", seed)) begin
      $display("seed %0d", seed);
    end
    void'($urandom(seed));
    s_tok_valid  = 1'b0;
    s_tok_data   = '0;
    s_llr_valid  = 1'b0;
    s_llr_data   = '0;
    s_llr_cnt    = 6'd1;
    s_llr_last   = 1'b0;
    s_llr_sat    = '0;
    s_fsat_valid = 1'b0;
    s_fsat_data  = '0;
    build_tasks();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      drive_tokens();
      drive_llr();
      drive_fsat();
    join_none
    cycles = 0;
    while (ret_task < NTASK && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    repeat (20) @(posedge clk);
    if (cycles >= WATCHDOG) fail($sformatf("watchdog: %0d of %0d tasks retired", ret_task, NTASK));

    // Every byte of every task written once with its value
    other_errors = errors;
    for (int t = 0; t < NTASK; t++) begin
      int bad;
      bad = 0;
      for (int i = 0; i < bytes_of[t]; i++) begin
        longint a;
        a = longint'(llra_of[t]) + i;
        if (!writes.exists(a) || writes[a] != 1 || image[a] != llr_byte(t, i)) bad++;
      end
      if (bad != 0) begin
        fail($sformatf("task %0d: %0d of %0d LLR bytes wrong", t, bad, bytes_of[t]));
        failed++;
      end else begin
        passed++;
      end
    end
    failed += other_errors;
    if (cov_tasks == 0) begin
      fail("no task carried a covariance flag");
      failed++;
    end else begin
      $display("covariance-flagged tasks: %0d of %0d", cov_tasks, NTASK);
      passed++;
    end
    $display("feedback tasks %0d, precoder tasks %0d (%0d at 8 layers), flagged by pivot %0d, zero norm %0d, read error %0d",
             feedback_tasks, prec_tasks, prec_full_layers, prec_causes[PIVOT], prec_causes[ZERO_NORM],
             prec_causes[READ_FAIL]);
    $display("precoder jobs flagged on every PRB: %0d, %0d reported to their end; weight beats held %0d cycles",
             all_flagged_jobs, all_flagged_checked, prec_beats_held);
    if (feedback_tasks == 0 || prec_full_layers == 0 || prec_causes[PIVOT] == 0 || prec_causes[ZERO_NORM] == 0 ||
        prec_causes[READ_FAIL] == 0 || all_flagged_checked == 0 || prec_beats_held == 0) begin
      fail("a kind of feedback or precoder traffic is missing from the run");
      failed++;
    end else begin
      passed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_pack failed");
    $finish;
  end

endmodule
