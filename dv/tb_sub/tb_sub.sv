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
  logic                      s_wset_we = 1'b0;
  logic [  `THM_WSET_IW-1:0] s_wset_set = '0;
  logic [  `THM_WSET_AW-1:0] s_wset_addr = '0;
  logic [  `THM_WSET_DW-1:0] s_wset_data = '0;
  logic                      m_wfree;
  logic                      s_wh_valid = 1'b0;
  logic                      s_wh_ready;
  logic [    `THM_HCOLW-1:0] s_wh_data = '0;
  logic                      s_wh_last = 1'b0;
  logic                      s_wslot = 1'b0;
  logic                      m_wx_valid;
  logic                      m_wx_ready = 1'b0;
  logic [    `THM_HCOLW-1:0] m_wx_data;
  logic                      m_wx_last;
  logic [    `THM_XEXPW-1:0] m_wx_xexp;
  logic [    `THM_XSATW-1:0] m_wx_sat;
  logic [       `THM_TW-1:0] m_wx_n0;
  logic [    `THM_BEXPW-1:0] m_wx_bexp;
  logic                      m_wx_flag;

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
      .m_perf_lanes(m_perf_lanes),
      .s_wset_we   (s_wset_we),
      .s_wset_set  (s_wset_set),
      .s_wset_addr (s_wset_addr),
      .s_wset_data (s_wset_data),
      .m_wfree     (m_wfree),
      .s_wh_valid  (s_wh_valid),
      .s_wh_ready  (s_wh_ready),
      .s_wh_data   (s_wh_data),
      .s_wh_last   (s_wh_last),
      .s_wslot     (s_wslot),
      .m_wx_valid  (m_wx_valid),
      .m_wx_ready  (m_wx_ready),
      .m_wx_data   (m_wx_data),
      .m_wx_last   (m_wx_last),
      .m_wx_xexp   (m_wx_xexp),
      .m_wx_sat    (m_wx_sat),
      .m_wx_n0     (m_wx_n0),
      .m_wx_bexp   (m_wx_bexp),
      .m_wx_flag   (m_wx_flag)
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
  // Whiten tasks
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  last;
    logic [`THM_XEXPW-1:0] xexp;
    logic [`THM_XSATW-1:0] sat;
    logic [   `THM_TW-1:0] n0;
    logic [`THM_BEXPW-1:0] bexp;
    logic                  flag;
  } wside_t;

  int                    nwh;
  int                    wh_nl    [];
  int                    wx_base  [];
  int                    wx_count [];
  wside_t                wside_v  [];
  logic [          35:0] wset_v   [$];
  logic [`THM_HCOLW-1:0] hcol_v   [$];
  logic [`THM_HCOLW-1:0] wx_v     [$];

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------
  int                     wseq         [ $];
  int                     wfree_sets;
  int                     wx_done;
  int                     wtask_errors     [];
  longint                 wx_done_cycle    [];
  longint                 solve_done_cycle [];
  longint                 wh_lanes;
  longint                 wh_muls;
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

  // The model's Whiten vectors, where the set has them. The testbench's
  // reference must agree with every block.
  task automatic read_whiten(string dir);
    int fin;
    int fout;
    int n;
    int count;
    int count_out;
    int nl;
    int bad = 0;
    logic [`THM_TK_W-1:0] tok;
    logic [`THM_TK_W-1:0] tok_out;
    logic [35:0] word;
    logic [`THM_HCOLW-1:0] beat;
    logic [47:0] entry;
    logic [7:0] kx;
    logic [7:0] bexp;
    logic [23:0] n0;
    logic [3:0] flag;
    logic [15:0] sat_count;
    wside_t side;
    fin = $fopen({dir, "/whiten_in.txt"}, "r");
    if (fin == 0) return;
    fout = $fopen({dir, "/whiten_out.txt"}, "r");
    if (fout == 0) $fatal(1, "whiten_in.txt without whiten_out.txt in %s", dir);
    n = $fscanf(fin, "%h", count);
    expect_fields(n, 1, "the task count of whiten_in.txt");
    n = $fscanf(fout, "%h", count_out);
    expect_fields(n, 1, "the task count of whiten_out.txt");
    if (count != count_out) $fatal(1, "Whiten vector files disagree on the task count");
    if (count == 0) $fatal(1, "no Whiten task in %s", dir);
    for (int t = 0; t < count; t++) begin
      int w = nwh;
      n = $fscanf(fin, "%h", tok);
      expect_fields(n, 1, "a Whiten input token");
      n = $fscanf(fout, "%h %h %h %h %h %h", tok_out, kx, bexp, n0, flag, sat_count);
      expect_fields(n, 6, "a Whiten output header");
      if (tok != tok_out) $fatal(1, "Whiten task %0d: input and output tokens differ", t);
      nl = int'(tok[`THM_TK_NL]);
      wh_nl    = new[w + 1] (wh_nl);
      wx_base  = new[w + 1] (wx_base);
      wx_count = new[w + 1] (wx_count);
      wside_v  = new[w + 1] (wside_v);
      wh_nl[w] = nl;
      for (int a = 0; a < 137; a++) begin
        n = $fscanf(fin, "%h", word);
        expect_fields(n, 1, "a whitening set word");
        wset_v.push_back(word);
      end
      for (int c = 0; c < 8; c++) begin
        beat = '0;
        if (c < nl) begin
          n = $fscanf(fin, "%h", beat);
          expect_fields(n, 1, "a column of H");
        end
        hcol_v.push_back(beat);
      end
      // the reference appends its own beats, which are then replaced
      whiten_expect(w);
      side      = wside_v[w];
      side.xexp = `THM_XEXPW'(kx);
      side.bexp = `THM_BEXPW'(bexp);
      side.n0   = n0;
      side.flag = flag[0];
      side.sat  = `THM_XSATW'(sat_count);
      if (side !== wside_v[w] || 32'(sat_count) != 32'(wside_v[w].sat)) bad++;
      wside_v[w] = side;
      for (int b = 0; b < wx_count[w]; b++) begin
        if (b < nl) begin
          n = $fscanf(fout, "%h", beat);
          expect_fields(n, 1, "a column of X~");
        end else begin
          n = $fscanf(fout, "%h", entry);
          expect_fields(n, 1, "an entry of T~_w");
          beat = {{(`THM_HCOLW - 48) {1'b0}}, entry};
        end
        if (wx_v[wx_base[w]+b] !== beat) bad++;
        wx_v[wx_base[w]+b] = beat;
      end
      nwh++;
    end
    $fclose(fin);
    $fclose(fout);
    $display("%0d Whiten tasks read from %s", count, dir);
    if (bad != 0) begin
      $error("Whiten reference differs from the model in %0d fields", bad);
      errors++;
    end
  endtask

  // Handshakes are sampled at the rising edge and acted on at the falling
  // edge, where every driver of the testbench changes its signals.
  bit                      tok_in_fire;
  bit                      seg_fire;
  bit                      hhy_fire;
  bit                      mu_fire;
  bit                      pfree_seen;
  bit                      tok_out_fire;
  bit                      x_fire;
  logic   [ `THM_SK_W-1:0] tok_out_data;
  logic   [  `THM_REW-1:0] x_out_data;
  bit                      wh_fire;
  bit                      wfree_seen;
  bit                      wx_fire;
  logic   [`THM_HCOLW-1:0] wx_out_data;
  wside_t                  wx_out_side;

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
    wh_fire      <= s_wh_valid && s_wh_ready;
    wfree_seen   <= m_wfree;
    wx_fire      <= m_wx_valid && m_wx_ready;
    wx_out_data  <= m_wx_data;
    wx_out_side  <= '{m_wx_last, m_wx_xexp, m_wx_sat, m_wx_n0, m_wx_bexp, m_wx_flag};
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

  // Whitening set of each Whiten task, word 136 last
  task automatic drive_wset();
    for (int pos = 0; pos < wseq.size() && !stop; pos++) begin
      int w = wseq[pos];
      while (wfree_sets == 0 && !stop) @(negedge clk);
      if (stop) break;
      wfree_sets--;
      for (int a = 0; a < 137 && !stop; a++) begin
        s_wset_we = 1'b0;
        repeat (gap()) @(negedge clk);
        s_wset_we   = 1'b1;
        s_wset_set  = `THM_WSET_IW'(pos % 2);
        s_wset_addr = `THM_WSET_AW'(a);
        s_wset_data = wset_v[137*w+a];
        @(negedge clk);
      end
      s_wset_we = 1'b0;
    end
  endtask

  task automatic drive_wh();
    for (int pos = 0; pos < wseq.size() && !stop; pos++) begin
      int w = wseq[pos];
      for (int c = 0; c < wh_nl[w] && !stop; c++) begin
        s_wh_valid = 1'b0;
        repeat (gap()) @(negedge clk);
        s_wh_valid = 1'b1;
        s_wh_data  = hcol_v[8*w+c];
        s_wh_last  = (c == wh_nl[w] - 1);
        do @(negedge clk); while (!wh_fire && !stop);
      end
      s_wh_valid = 1'b0;
      s_wh_last  = 1'b0;
    end
  endtask

  // Array A's two task slots, each given again once its task has left
  task automatic drive_wslot();
    int given = 0;
    while (!stop && given < wseq.size()) begin
      if (given < wx_done + 2) begin
        repeat (gap()) @(negedge clk);
        s_wslot = 1'b1;
        given++;
      end
      @(negedge clk);
      s_wslot = 1'b0;
    end
    s_wslot = 1'b0;
  endtask

  task automatic watch_wx();
    int pos = 0;
    int beat = 0;
    while (!stop) begin
      m_wx_ready = ($urandom % 100) < ready_pct;
      @(negedge clk);
      if (wfree_seen) wfree_sets++;
      if (wx_fire) begin
        if (pos >= wseq.size()) begin
          $error("Whiten output beyond the end of the run");
          errors++;
        end else begin
          int w = wseq[pos];
          wside_t side = wside_v[w];
          side.last = (beat == wx_count[w] - 1);
          if (wx_out_data !== wx_v[wx_base[w]+beat] || wx_out_side !== side) begin
            if (wtask_errors[pos] < 4) begin
              $error("Whiten task %0d (NL %0d) beat %0d: %h %p, expected %h %p", pos, wh_nl[w],
                     beat, wx_out_data[255:0], wx_out_side, wx_v[wx_base[w]+beat][255:0], side);
            end
            wtask_errors[pos]++;
          end
          beat++;
          if (beat == wx_count[w]) begin
            wx_done_cycle[pos] = cycle;
            beat = 0;
            pos++;
            wx_done = pos;
          end
        end
      end
    end
    m_wx_ready = 1'b0;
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
            solve_done_cycle[xpos] = cycle;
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
    solve_done_cycle = new[seq.size()];
    wfree_sets = 2;
    wx_done = 0;
    wtask_errors = new[wseq.size()];
    wx_done_cycle = new[wseq.size()];
    lanes_expected = 0;
    muls_expected  = 0;
    foreach (seq[i]) begin
      lanes_expected += longint'(nre_v[seq[i]]) * re_lanes(seq[i]);
      muls_expected  += longint'(nre_v[seq[i]]) * re_muls(seq[i]);
    end
    foreach (wseq[i]) begin
      lanes_expected += wh_task_lanes(wseq[i]);
      muls_expected  += wh_task_muls(wseq[i]);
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
      drive_wset();
      drive_wh();
      drive_wslot();
      watch_wx();
      begin
        while (!(x_seen == x_total && tok_seen == seq.size() && wx_done == wseq.size())) begin
          @(negedge clk);
          if (cut != 0 && cycle - start >= cut) begin
            rst_n = 1'b0;
            break;
          end
          if (cycle - start > limit) begin
            $error("watchdog: %0d of %0d x and %0d of %0d Whiten tasks after %0d cycles", x_seen,
                   x_total, wx_done, wseq.size(), cycle - start);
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
    s_wset_we   = 1'b0;
    s_wh_valid  = 1'b0;
    s_wslot     = 1'b0;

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
    if (wseq.size() != 0) begin
      bad = 0;
      foreach (wtask_errors[i]) begin
        if (wtask_errors[i] != 0 || i >= wx_done) bad++;
      end
      passed += wseq.size() - bad;
      failed += bad;
      $display("%s: %0d Whiten tasks, %0d with errors", name, wseq.size(), bad);
    end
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
    // right-hand side, scaled by the layer exponent
    for (int k = 0; k < nl; k++) begin
      int u = int'($signed(par_v[80*t+28+k][21:18]));
      acc_re = longint'($signed(b[32*k+:16]));
      acc_im = longint'($signed(b[32*k+16+:16]));
      if (!pass_v[t]) begin
        c_re[k] = sat(acc_re <<< (2 + u), 18);
        c_im[k] = sat(acc_im <<< (2 + u), 18);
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
      c_re[k] = sat(rnd(acc_re, 15 - u), 18);
      c_im[k] = sat(rnd(acc_im, 15 - u), 18);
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
    // scaling, with one guard bit
    for (int j = 0; j < nl; j++) begin
      g = longint'(par_v[80*t+28+j][17:0]);
      v_re[j] = sat(rnd(g * c_re[j], 17), 18);
      v_im[j] = sat(rnd(g * c_im[j], 17), 18);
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
          if (a - 28 < nl) word = {14'd0, 4'(-2 + int'($urandom % 9)), random_word(0) [17:0]};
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
  // Reference arithmetic of Whiten, checked against the model's vectors
  // --------------------------------------------------------------------------
  function automatic longint h_comp(int w, int n, int c, bit im);
    logic [`THM_HCOLW-1:0] col = hcol_v[8*w+c];
    return longint'($signed(col[32*n+(im?16:0)+:16]));
  endfunction

  function automatic int wh_task_lanes(int w);
    int nl = wh_nl[w];
    if (wset_v[137*w+136][10]) return 0;
    return nl * 256 + 8 * nl * (nl + 1);
  endfunction

  function automatic int wh_task_muls(int w);
    int nl = wh_nl[w];
    if (wset_v[137*w+136][10]) return 0;
    return 3 * (nl * 240 + 8 * nl * (nl + 1)) + 2 * 16 * nl;
  endfunction

  function automatic longint shl(longint v, int n);
    if (n >= 0) return v <<< n;
    return rnd(v, -n);
  endfunction

  function automatic longint sat_count_of(longint v, int width, inout int count);
    longint limited = sat(v, width);
    if (limited != v) count++;
    return limited;
  endfunction

  // Expected beats and side fields of Whiten task w
  task automatic whiten_expect(int w);
    int nl = wh_nl[w];
    logic [35:0] scale = wset_v[137*w+136];
    bit flag = scale[10];
    int kx = int'(scale[5:0]);
    int xsh = int'(scale[9:6]);
    int hs[8];
    int ex = 0;
    longint pmax = 0;
    longint x_re[16][8], x_im[16][8];
    longint a_re[16], a_im[16];
    longint acc_re, acc_im, l_re, l_im, g, t_re, t_im, gmax;
    int sat_count = 0;
    int sw = 0;
    logic [`THM_HCOLW-1:0] beat;
    wside_t side;
    for (int c = 0; c < 8; c++) begin
      for (int n = 0; n < 16; n++) begin
        x_re[n][c] = 0;
        x_im[n][c] = 0;
      end
    end
    // column exponents, from the peak of each column, -4 to 11
    for (int c = 0; c < nl; c++) begin
      longint peak = 1;
      for (int n = 0; n < 16; n++) begin
        for (int im = 0; im < 2; im++) begin
          longint h = h_comp(w, n, c, 1'(im));
          if (h < 0) h = -h;
          if (h > peak) peak = h;
        end
      end
      if (peak > pmax) pmax = peak;
      hs[c] = 11;
      while ((peak >>> (11 - hs[c])) > 1) hs[c]--;
      if (hs[c] == -1) hs[c] = 0;
    end
    // X~ and the unit noise a bit lower for each bit of the peak above 12
    while ((pmax >>> (13 + ex)) > 0) ex++;
    if (ex > kx) ex = kx;
    kx = kx - ex;
    for (int c = 0; c < nl && !flag; c++) begin
      // forward substitution
      for (int i = 0; i < 16; i++) begin
        acc_re = h_comp(w, i, c, 0) <<< (10 + hs[c]);
        acc_im = h_comp(w, i, c, 1) <<< (10 + hs[c]);
        for (int j = 0; j < i; j++) begin
          l_re = comp(wset_v[137*w+i*(i-1)/2+j], 0);
          l_im = comp(wset_v[137*w+i*(i-1)/2+j], 1);
          acc_re -= l_re * a_re[j] - l_im * a_im[j];
          acc_im -= l_re * a_im[j] + l_im * a_re[j];
        end
        a_re[i] = sat_count_of(rnd(acc_re, 10), 18, sat_count);
        a_im[i] = sat_count_of(rnd(acc_im, 10), 18, sat_count);
      end
      // scaling, with one guard bit
      for (int j = 0; j < 16; j++) begin
        g = longint'(wset_v[137*w+120+j][17:0]);
        a_re[j] = sat_count_of(rnd(g * a_re[j], 17), 18, sat_count);
        a_im[j] = sat_count_of(rnd(g * a_im[j], 17), 18, sat_count);
      end
      // back substitution
      for (int i = 14; i >= 0; i--) begin
        acc_re = a_re[i] <<< 10;
        acc_im = a_im[i] <<< 10;
        for (int j = i + 1; j < 16; j++) begin
          l_re = comp(wset_v[137*w+j*(j-1)/2+i], 0);
          l_im = comp(wset_v[137*w+j*(j-1)/2+i], 1);
          acc_re -= l_re * a_re[j] + l_im * a_im[j];
          acc_im -= l_re * a_im[j] - l_im * a_re[j];
        end
        a_re[i] = sat_count_of(rnd(acc_re, 10), 18, sat_count);
        a_im[i] = sat_count_of(rnd(acc_im, 10), 18, sat_count);
      end
      // output shift, to the left where it is negative
      for (int n = 0; n < 16; n++) begin
        x_re[n][c] = sat_count_of(shl(a_re[n], -(xsh + hs[c] + ex)), 16, sat_count);
        x_im[n][c] = sat_count_of(shl(a_im[n], -(xsh + hs[c] + ex)), 16, sat_count);
      end
    end
    wx_base[w]  = wx_v.size();
    wx_count[w] = nl + nl * (nl + 1) / 2;
    for (int c = 0; c < nl; c++) begin
      beat = '0;
      for (int n = 0; n < 16; n++) begin
        beat[32*n+:16]    = 16'(x_re[n][c]);
        beat[32*n+16+:16] = 16'(x_im[n][c]);
      end
      wx_v.push_back(beat);
    end
    // Gram and block exponent
    gmax = longint'(1) <<< kx;
    for (int k = 0; k < nl; k++) begin
      t_re = 0;
      for (int n = 0; n < 16; n++) begin
        t_re += h_comp(w, n, k, 0) * x_re[n][k] + h_comp(w, n, k, 1) * x_im[n][k];
      end
      if (t_re > gmax) gmax = t_re;
    end
    while ((longint'(1) <<< (sw + 1)) <= gmax) sw++;
    for (int i = 0; i < nl; i++) begin
      for (int j = i; j < nl; j++) begin
        t_re = 0;
        t_im = 0;
        for (int n = 0; n < 16; n++) begin
          t_re += h_comp(w, n, i, 0) * x_re[n][j] + h_comp(w, n, i, 1) * x_im[n][j];
          t_im += h_comp(w, n, i, 0) * x_im[n][j] - h_comp(w, n, i, 1) * x_re[n][j];
        end
        if (i == j) t_im = 0;
        beat = '0;
        beat[23:0]  = 24'(sat(shl(t_re, 22 - sw), 24));
        beat[47:24] = 24'(sat(shl(t_im, 22 - sw), 24));
        wx_v.push_back(beat);
      end
    end
    side.last = 1'b0;
    side.xexp = `THM_XEXPW'(kx);
    side.sat  = `THM_XSATW'(sat_count);
    side.n0   = `THM_TW'(sat(shl(longint'(1) <<< kx, 22 - sw), 25));
    side.bexp = `THM_BEXPW'(sw);
    side.flag = flag;
    wside_v[w] = side;
  endtask

  function automatic logic [35:0] random_l_word(int scale);
    logic [17:0] re = 18'($signed(18'($urandom)) >>> scale);
    logic [17:0] im = 18'($signed(18'($urandom)) >>> scale);
    return {im, re};
  endfunction

  // Random Whiten tasks, with the layer count drawn when layers is 0. Most
  // sets have small L_R entries, so that X~ is not all saturated, and a few
  // span the full range.
  task automatic add_whiten(int count, int layers, int flag_pct);
    for (int i = 0; i < count; i++) begin
      int w = nwh;
      int nl = (layers != 0) ? layers : 1 + $urandom % 8;
      int scale = ($urandom % 8 == 0) ? 0 : 5 + $urandom % 6;
      bit flag = ($urandom % 100) < flag_pct;
      logic [`THM_HCOLW-1:0] col;
      logic [35:0] word;
      wh_nl = new[w + 1] (wh_nl);
      wx_base = new[w + 1] (wx_base);
      wx_count = new[w + 1] (wx_count);
      wside_v = new[w + 1] (wside_v);
      wh_nl[w] = nl;
      for (int a = 0; a < 137; a++) begin
        word = '0;
        if (!flag) begin
          if (a < 120) word = random_l_word(scale);
          else if (a < 136) word = {18'd0, 18'($urandom) >> ($urandom % 4)};
          else word = {26'd0, 4'($urandom % 16), 6'($urandom % 46)};
        end else if (a == 136) begin
          word = 36'h400;
        end
        wset_v.push_back(word);
      end
      for (int c = 0; c < 8; c++) begin
        col = '0;
        if (c < nl) begin
          for (int n = 0; n < 16; n++) begin
            col[32*n+:16]    = 16'($signed(16'($urandom)) >>> ($urandom % 10));
            col[32*n+16+:16] = 16'($signed(16'($urandom)) >>> ($urandom % 10));
          end
        end
        hcol_v.push_back(col);
      end
      whiten_expect(w);
      nwh++;
    end
  endtask

  // One Whiten and one first-pass Solve of 72 REs per IRC task, at 8 layers,
  // measured over the middle half of the tasks
  task automatic measure_irc(int tasks);
    int base = ntask + nstress;
    int wbase = nwh;
    longint first;
    longint last;
    add_stress(tasks, 8, 0, 72);
    add_whiten(tasks, 8, 0);
    seq.delete();
    wseq.delete();
    for (int i = 0; i < tasks; i++) begin
      seq.push_back(base + i);
      wseq.push_back(wbase + i);
    end
    gap_pct   = 0;
    ready_pct = 100;
    reset_unit();
    run(0, 200000);
    check_run("IRC first pass, 72 REs");
    first = (wx_done_cycle[tasks/4] > solve_done_cycle[tasks/4]) ? wx_done_cycle[tasks/4] :
                                                                  solve_done_cycle[tasks/4];
    last = (wx_done_cycle[3*tasks/4] > solve_done_cycle[3*tasks/4]) ? wx_done_cycle[3*tasks/4] :
                                                                      solve_done_cycle[3*tasks/4];
    $display("IRC first pass, 72 REs, 8 layers: %0.1f cycles per task of Whiten and Solve",
             real'(last - first) / real'(3 * tasks / 4 - tasks / 4));
    $display("IRC first pass: Whiten task %0d left at cycle %0d, Solve task %0d at cycle %0d",
             3 * tasks / 4, wx_done_cycle[3*tasks/4], 3 * tasks / 4, solve_done_cycle[3*tasks/4]);
    // Array A's Filter of a task takes 288 cycles, and array B must keep up.
    if (last - first > longint'(288 * (3 * tasks / 4 - tasks / 4))) begin
      $error("IRC first pass: array B slower than 288 cycles a task");
      errors++;
    end
    wseq.delete();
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
    read_whiten(dir);

    // all tasks with gaps and backpressure, cut by a reset, and the model's
    // Whiten tasks beside them where the set has them
    for (int t = 0; t < ntask; t++) seq.push_back(t);
    for (int w = 0; w < nwh; w++) wseq.push_back(w);
    if (!$value$plusargs("GAP=%d", gap_pct)) gap_pct = 30;
    if (!$value$plusargs("READY=%d", ready_pct)) ready_pct = 60;
    reset_unit();
    cut = 500 + $urandom % 3000;
    run(cut, 1000000);
    $display("reset after %0d cycles, with %0d REs of x and %0d Whiten tasks out", cut, x_seen,
             wx_done);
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
    wseq.delete();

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

    // Whiten beside Solve, with gaps and backpressure
    add_whiten(32, 0, 10);
    if (nwh == 32) $display("no Whiten vectors in %s, Whiten runs on the random tasks alone", dir);
    seq.delete();
    wseq.delete();
    for (int t = 0; t < ntask; t++) seq.push_back(t);
    for (int w = 0; w < nwh; w++) wseq.push_back(w);
    gap_pct   = 20;
    ready_pct = 70;
    reset_unit();
    run(0, 2000000);
    check_run("Whiten beside Solve");
    wseq.delete();
    measure_irc(24);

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
