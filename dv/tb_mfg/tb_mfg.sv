// ============================================================================
// tb_mfg.sv : unit testbench of array A
// ============================================================================
`include "thm_defs.vh"

module tb_mfg;

  localparam int TKW = `THM_TK_W;
  localparam int WATCHDOG = 400000;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic                      s_tok_valid;
  logic                      s_tok_ready;
  logic [           TKW-1:0] s_tok_data;
  logic                      s_ch_valid;
  logic                      s_ch_ready;
  logic [       `THM_DW-1:0] s_ch_data;
  logic                      s_ch_err;
  logic                      s_ch_last;
  logic                      s_y_valid;
  logic                      s_y_ready;
  logic [       `THM_DW-1:0] s_y_data;
  logic                      s_y_err;
  logic                      s_y_last;
  logic                      m_gram_valid;
  logic                      m_gram_ready;
  logic [    `THM_GRAMW-1:0] m_gram_data;
  logic                      m_gram_last;
  logic [           TKW-1:0] m_gram_tok;
  logic [       `THM_TW-1:0] m_gram_n0;
  logic [    `THM_BEXPW-1:0] m_gram_bexp;
  logic                      m_gram_cflag;
  logic [     `THM_RSCW-1:0] m_gram_rsc;
  logic                      m_seg_valid;
  logic                      m_seg_ready;
  logic [      `THM_REW-1:0] m_seg_data;
  logic                      m_wr_valid;
  logic                      m_wr_ready;
  logic [       `THM_AW-1:0] m_wr_addr;
  logic [       `THM_DW-1:0] m_wr_data;
  logic [       `THM_SW-1:0] m_wr_strb;
  logic                      m_wr_last;
  logic [     `THM_CTXW-1:0] m_wr_ctx;
  logic                      m_fsat_valid;
  logic                      m_fsat_ready;
  logic [     `THM_SATW-1:0] m_fsat_data;
  logic [ `THM_MFG_MULW-1:0] m_perf_mul;
  logic [`THM_MFG_BUSYW-1:0] m_perf_lanes;

  logic                  m_wh_valid;
  logic                  m_wh_ready;
  logic [`THM_HCOLW-1:0] m_wh_data;
  logic                  m_wh_last;
  logic                  m_wslot;
  logic                  s_wx_valid;
  logic                  s_wx_ready;
  logic [`THM_HCOLW-1:0] s_wx_data;
  logic                  s_wx_last;
  logic [`THM_XEXPW-1:0] s_wx_xexp;
  logic [`THM_XSATW-1:0] s_wx_sat;
  logic [   `THM_TW-1:0] s_wx_n0;
  logic [`THM_BEXPW-1:0] s_wx_bexp;
  logic                  s_wx_flag;

  thm_mfg u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_tok_valid (s_tok_valid),
      .s_tok_ready (s_tok_ready),
      .s_tok_data  (s_tok_data),
      .s_ch_valid  (s_ch_valid),
      .s_ch_ready  (s_ch_ready),
      .s_ch_data   (s_ch_data),
      .s_ch_err    (s_ch_err),
      .s_ch_last   (s_ch_last),
      .s_y_valid   (s_y_valid),
      .s_y_ready   (s_y_ready),
      .s_y_data    (s_y_data),
      .s_y_err     (s_y_err),
      .s_y_last    (s_y_last),
      .m_gram_valid(m_gram_valid),
      .m_gram_ready(m_gram_ready),
      .m_gram_data (m_gram_data),
      .m_gram_last (m_gram_last),
      .m_gram_tok  (m_gram_tok),
      .m_gram_n0   (m_gram_n0),
      .m_gram_bexp (m_gram_bexp),
      .m_gram_cflag(m_gram_cflag),
      .m_gram_rsc  (m_gram_rsc),
      .m_seg_valid (m_seg_valid),
      .m_seg_ready (m_seg_ready),
      .m_seg_data  (m_seg_data),
      .m_wr_valid  (m_wr_valid),
      .m_wr_ready  (m_wr_ready),
      .m_wr_addr   (m_wr_addr),
      .m_wr_data   (m_wr_data),
      .m_wr_strb   (m_wr_strb),
      .m_wr_last   (m_wr_last),
      .m_wr_ctx    (m_wr_ctx),
      .m_fsat_valid(m_fsat_valid),
      .m_fsat_ready(m_fsat_ready),
      .m_fsat_data (m_fsat_data),
      .m_wh_valid  (m_wh_valid),
      .m_wh_ready  (m_wh_ready),
      .m_wh_data   (m_wh_data),
      .m_wh_last   (m_wh_last),
      .m_wslot     (m_wslot),
      .s_wx_valid  (s_wx_valid),
      .s_wx_ready  (s_wx_ready),
      .s_wx_data   (s_wx_data),
      .s_wx_last   (s_wx_last),
      .s_wx_xexp   (s_wx_xexp),
      .s_wx_sat    (s_wx_sat),
      .s_wx_n0     (s_wx_n0),
      .s_wx_bexp   (s_wx_bexp),
      .s_wx_flag   (s_wx_flag),
      .m_perf_mul  (m_perf_mul),
      .m_perf_lanes(m_perf_lanes)
  );

  // --------------------------------------------------------------------------
  // Stimulus and expected transfers
  // --------------------------------------------------------------------------
  logic [TKW-1:0] in_tok     [$];
  logic [  513:0] in_ch      [$];  // last, err, beat
  logic [  513:0] in_y       [$];
  int             y_first    [$];  // index of each task's first sample beat

  logic [TKW-1:0] exp_gtok   [$];
  logic [   29:0] exp_side   [$];  // n0, bexp
  int             exp_gcount [$];
  logic [   47:0] exp_t      [$];
  logic [   15:0] exp_fsat   [$];
  logic [  255:0] exp_vec    [$];
  logic [   39:0] exp_waddr  [$];
  logic [  511:0] exp_wdata  [$];
  logic [   63:0] exp_wstrb  [$];
  logic           exp_wlast  [$];
  logic [    1:0] exp_wctx   [$];
  logic           exp_cflag  [$];
  logic [    4:0] exp_rsc    [$];
  longint         exp_lanes;
  bit             check_gram;
  bit             check_hhy;

  // Whiten responder: per IRC first-pass task, its H columns as expected on
  // m_wh, and its X columns and T~_w entries with their side values
  logic [  511:0] wh_exp     [$];
  int             wh_count   [$];
  logic [  511:0] wx_beats   [$];
  int             wx_count   [$];
  logic [   46:0] wx_side    [$];  // k_x, Whiten saturations, N0~_w, s_w, flag
  int             wx_delay;

  int             passed = 0;
  int             failed = 0;

  function automatic bit chance(input int pct);
    return int'($urandom_range(0, 99)) < pct;
  endfunction

  task automatic clear_sets();
    in_tok.delete();
    in_ch.delete();
    in_y.delete();
    y_first.delete();
    exp_gtok.delete();
    exp_side.delete();
    exp_gcount.delete();
    exp_t.delete();
    exp_fsat.delete();
    exp_vec.delete();
    exp_waddr.delete();
    exp_wdata.delete();
    exp_wstrb.delete();
    exp_wlast.delete();
    exp_wctx.delete();
    exp_cflag.delete();
    exp_rsc.delete();
    wh_exp.delete();
    wh_count.delete();
    wx_beats.delete();
    wx_count.delete();
    wx_side.delete();
    exp_lanes = 0;
  endtask

  // Lane products of one task: 16 streams for every Gram entry of the upper
  // triangle, and 16 streams for every layer of every RE in Filter. An IRC
  // task has no Gram, an IRC feedback task no operation at all, and a
  // precoder task writes its right-hand sides without the lanes.
  function automatic longint task_lanes(input int nl, input int nre, input bit feedback,
                                        input bit irc = 1'b0, input bit prec = 1'b0);
    return (irc ? 64'd0 : 64'(16 * nl * (nl + 1) / 2)) +
        ((feedback || prec) ? 64'd0 : 64'(16 * nl * nre));
  endfunction

  // Whitened Gram record of an IRC first-pass task, ahead of its REs
  task automatic add_record(input logic [TKW-1:0] tok, input logic [39:0] addr,
                            input logic [511:0] beats[$]);
    for (int b = 0; b < `THM_WREC_BEATS; b++) begin
      exp_waddr.push_back(40'(addr + 40'(64 * b)));
      exp_wctx.push_back(tok[`THM_TK_CTX]);
      exp_wdata.push_back(beats[b]);
      exp_wstrb.push_back({64{1'b1}});
      exp_wlast.push_back(1'b0);
    end
  endtask

  // Store beats of a first-pass task, two REs a beat
  task automatic add_store(input logic [TKW-1:0] tok, input logic [255:0] vecs[$]);
    int nre;
    nre = vecs.size();
    for (int m = 0; 2 * m < nre; m++) begin
      exp_waddr.push_back(40'(tok[`THM_TK_MFA] + 40'(64 * m)));
      exp_wctx.push_back(tok[`THM_TK_CTX]);
      if (2 * m + 1 < nre) begin
        exp_wdata.push_back({vecs[2*m+1], vecs[2*m]});
        exp_wstrb.push_back({64{1'b1}});
        exp_wlast.push_back(2 * m + 2 == nre);
      end else begin
        exp_wdata.push_back({256'd0, vecs[2*m]});
        exp_wstrb.push_back({32'd0, {32{1'b1}}});
        exp_wlast.push_back(1'b1);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Model vectors
  // --------------------------------------------------------------------------
  task automatic expect_fields(input int code, input int fields, input string what);
    if (code != fields) $fatal(1, "vector read of %s: %0d of %0d fields", what, code, fields);
  endtask

  // inject_pct is the share of tasks given a failed read on one of their
  // beats. The beat keeps its data, so only the token's ERR bit changes,
  // except on an IRC feedback task, whose failed record beat zeroes the
  // whole record.
  task automatic load_vectors(input string dir, input int inject_pct);
    int fin, fgram, fhhy, firc;
    int ntask, n2, n3, n4, code;
    logic [    3:0] kind;
    logic [    0:0] cflag;
    logic [    5:0] side_xexp;
    logic [    9:0] side_sat;
    logic [   23:0] side_n0;
    logic [    5:0] side_bexp;
    logic [    0:0] side_flag;
    logic [   39:0] rec_addr;
    logic [  511:0] rec_beats [$];
    int nch;
    logic [TKW-1:0] tok;
    logic [TKW-1:0] gtok;
    logic [    5:0] bexp;
    logic [   23:0] n0;
    logic [    4:0] rsc;
    logic [   15:0] fsat;
    logic [    7:0] nvec;
    logic [    0:0] err;
    logic           rec_zero;
    logic [  511:0] beat;
    logic [   47:0] t;
    logic [  255:0] vec;
    logic [  255:0] vecs [$];
    int nl, nre;
    int ch_at, y_at, hit;

    clear_sets();
    check_gram = 1'b1;
    check_hhy = 1'b1;
    fin = $fopen({dir, "/mfg_in.txt"}, "r");
    fgram = $fopen({dir, "/mfg_gram.txt"}, "r");
    fhhy = $fopen({dir, "/mfg_hhy.txt"}, "r");
    if (fin == 0 || fgram == 0 || fhhy == 0) begin
      $fatal(1, "cannot open the vector files in %s", dir);
    end
    code = $fscanf(fin, "%h", ntask);
    expect_fields(code, 1, "the task count of mfg_in.txt");
    code = $fscanf(fgram, "%h", n2);
    expect_fields(code, 1, "the task count of mfg_gram.txt");
    code = $fscanf(fhhy, "%h", n3);
    expect_fields(code, 1, "the task count of mfg_hhy.txt");
    if (n2 != ntask || n3 != ntask) begin
      $fatal(1, "vector files disagree on the task count");
    end

    // The IRC set has a fourth file
    firc = $fopen({dir, "/mfg_irc.txt"}, "r");
    if (firc != 0) begin
      code = $fscanf(firc, "%h", n4);
      expect_fields(code, 1, "the task count of mfg_irc.txt");
      if (n4 != ntask) $fatal(1, "mfg_irc.txt disagrees on the task count");
    end
    if (ntask == 0) $fatal(1, "no task in %s", dir);

    for (int i = 0; i < ntask; i++) begin
      code  = $fscanf(fin, "%h", tok);
      expect_fields(code, 1, "a token");
      nl    = int'(tok[`THM_TK_NL]);
      nre   = int'(tok[`THM_TK_NRE]);
      ch_at = in_ch.size();
      y_at  = in_y.size();
      in_tok.push_back(tok);
      nch = (tok[`THM_TK_IRC] && tok[`THM_TK_PASS]) ? `THM_WREC_BEATS : nl + 1;
      if (tok[`THM_TK_IRC] && !tok[`THM_TK_PASS]) wh_count.push_back(nl);
      for (int b = 0; b < nch; b++) begin
        code = $fscanf(fin, "%h %h", err, beat);
        expect_fields(code, 2, "a channel beat");
        in_ch.push_back({b == nch - 1, err, beat});
        if (tok[`THM_TK_IRC] && !tok[`THM_TK_PASS] && b > 0) wh_exp.push_back(beat);
      end
      if (!tok[`THM_TK_PASS] && !tok[`THM_TK_PREC]) begin
        y_first.push_back(in_y.size());
        for (int r = 0; r < nre; r++) begin
          code = $fscanf(fin, "%h %h", err, beat);
          expect_fields(code, 2, "a sample beat");
          in_y.push_back({r % 12 == 11, err, beat});
        end
      end

      code = $fscanf(fgram, "%h %h %h", gtok, bexp, n0);
      expect_fields(code, 3, "a Gram token");
      rsc = '0;
      if (gtok[`THM_TK_PREC]) begin
        code = $fscanf(fgram, "%h", rsc);
        expect_fields(code, 1, "the RSC of a precoder task");
      end
      exp_rsc.push_back(rsc);
      rec_zero = 1'b0;
      if (chance(inject_pct)) begin
        hit = $urandom_range(0, in_ch.size() + in_y.size() - ch_at - y_at - 1);
        if (hit < in_ch.size() - ch_at) begin
          in_ch[ch_at+hit][512] = 1'b1;
          rec_zero = tok[`THM_TK_IRC] && tok[`THM_TK_PASS];
        end else begin
          in_y[y_at+hit-(in_ch.size()-ch_at)][512] = 1'b1;
        end
        gtok[`THM_TK_ERR] = 1'b1;
      end
      exp_gtok.push_back(gtok);
      exp_side.push_back(rec_zero ? '0 : {n0, bexp});
      exp_gcount.push_back(nl * (nl + 1) / 2);
      exp_lanes += task_lanes(nl, nre, tok[`THM_TK_PASS], tok[`THM_TK_IRC], tok[`THM_TK_PREC]);
      for (int e = 0; e < nl * (nl + 1) / 2; e++) begin
        code = $fscanf(fgram, "%h", t);
        expect_fields(code, 1, "a Gram entry");
        exp_t.push_back(rec_zero ? '0 : t);
      end

      // Kind, covariance flag and Whiten's answer
      cflag = 1'b0;
      rec_beats.delete();
      if (firc != 0) begin
        code = $fscanf(firc, "%h %h", kind, cflag);
        expect_fields(code, 2, "the kind of an IRC task");
        if (tok[`THM_TK_IRC] && !tok[`THM_TK_PASS]) begin
          code = $fscanf(firc, "%h %h %h %h %h", side_xexp, side_sat, side_n0, side_bexp, side_flag);
          expect_fields(code, 5, "the side values of Whiten");
          wx_side.push_back({side_xexp, side_sat, side_n0, side_bexp, side_flag});
          wx_count.push_back(nl + nl * (nl + 1) / 2);
          for (int b = 0; b < nl; b++) begin
            code = $fscanf(firc, "%h", beat);
            expect_fields(code, 1, "an X column");
            wx_beats.push_back(beat);
          end
          for (int e = 0; e < nl * (nl + 1) / 2; e++) begin
            code = $fscanf(firc, "%h", t);
            expect_fields(code, 1, "a T~_w entry");
            wx_beats.push_back({464'd0, t});
          end
          code = $fscanf(firc, "%h", rec_addr);
          expect_fields(code, 1, "a record address");
          for (int b = 0; b < `THM_WREC_BEATS; b++) begin
            code = $fscanf(firc, "%h", beat);
            expect_fields(code, 1, "a record beat");
            rec_beats.push_back(beat);
          end
        end
      end else if (tok[`THM_TK_IRC]) begin
        $fatal(1, "IRC task without mfg_irc.txt");
      end
      exp_cflag.push_back(cflag && !rec_zero);

      code = $fscanf(fhhy, "%h %h", fsat, nvec);
      expect_fields(code, 2, "a saturation count");
      exp_fsat.push_back(fsat);
      vecs.delete();
      for (int r = 0; r < int'(nvec); r++) begin
        code = $fscanf(fhhy, "%h", vec);
        expect_fields(code, 1, "an H^H y vector");
        exp_vec.push_back(vec);
        vecs.push_back(vec);
      end
      if (!tok[`THM_TK_PASS] && !tok[`THM_TK_PREC]) begin
        if (tok[`THM_TK_IRC]) add_record(tok, rec_addr, rec_beats);
        add_store(tok, vecs);
      end
    end
    $fclose(fin);
    $fclose(fgram);
    $fclose(fhhy);
    if (firc != 0) $fclose(firc);
    $display("loaded %0d tasks, %0d sample beats, %0d Gram entries", ntask, in_y.size(),
             exp_t.size());
  endtask

  // --------------------------------------------------------------------------
  // Rate set of 72-RE tasks at NL = 8, values not checked. Of every period
  // tasks, the first first_pass are first-pass tasks and the rest feedback.
  // --------------------------------------------------------------------------
  task automatic make_rate_set(input int ntask, input int period, input int first_pass);
    logic [TKW-1:0] tok;
    logic [  255:0] vecs [$];
    logic [  511:0] beat;

    clear_sets();
    check_gram = 1'b0;
    check_hhy  = 1'b0;
    for (int i = 0; i < ntask; i++) begin
      tok = '0;
      for (int w = 0; w < TKW; w += 32) begin
        tok[w+:32] = $urandom;
      end
      tok[`THM_TK_PASS] = (period != 0) && (i % period >= first_pass);
      tok[`THM_TK_ERR]  = 1'b0;
      tok[`THM_TK_IRC]  = 1'b0;
      tok[`THM_TK_PREC] = 1'b0;
      tok[`THM_TK_NL]   = 4'd8;
      tok[`THM_TK_NSYM] = 4'd6;
      tok[`THM_TK_NRE]  = 8'd72;
      tok[`THM_TK_MFA]  = {8'($urandom_range(0, 255)), 26'($urandom_range(0, (1 << 26) - 1)), 6'd0};
      in_tok.push_back(tok);
      exp_gtok.push_back(tok);
      exp_side.push_back('0);
      exp_gcount.push_back(36);
      exp_cflag.push_back(1'b0);
      exp_rsc.push_back('0);
      exp_lanes += task_lanes(8, 72, tok[`THM_TK_PASS]);
      exp_fsat.push_back('0);
      for (int b = 0; b <= 8; b++) begin
        for (int w = 0; w < 512; w += 32) beat[w+:32] = $urandom;
        if (b == 0) beat = {491'd0, 5'd3, 16'($urandom)};
        in_ch.push_back({b == 8, 1'b0, beat});
      end
      if (tok[`THM_TK_PASS]) continue;
      y_first.push_back(in_y.size());
      vecs.delete();
      for (int r = 0; r < 72; r++) begin
        for (int w = 0; w < 512; w += 32) beat[w+:32] = $urandom;
        in_y.push_back({r % 12 == 11, 1'b0, beat});
        exp_vec.push_back('0);
        vecs.push_back('0);
      end
      add_store(tok, vecs);
    end
  endtask

  // --------------------------------------------------------------------------
  // IRC rate set of 72-RE tasks at NL = 8, values not checked. Task i is an
  // IRC first-pass task when i is even or others is 0, and otherwise an IRC
  // feedback task (others 1) or a first-pass task without IRC (others 2).
  // --------------------------------------------------------------------------
  task automatic make_irc_rate_set(input int ntask, input int others);
    logic [TKW-1:0] tok;
    logic [  255:0] vecs     [$];
    logic [  511:0] beat;
    logic [  511:0] rec_beats[$];
    logic [   39:0] rec_addr;
    bit irc, feedback;

    clear_sets();
    check_gram = 1'b0;
    check_hhy  = 1'b0;
    for (int i = 0; i < ntask; i++) begin
      irc      = (others != 2) || (i % 2 == 0);
      feedback = (others == 1) && (i % 2 == 1);
      tok      = '0;
      for (int w = 0; w < TKW; w += 32) tok[w+:32] = $urandom;
      tok[`THM_TK_PASS] = feedback;
      tok[`THM_TK_IRC]  = irc;
      tok[`THM_TK_PREC] = 1'b0;
      tok[`THM_TK_ERR]  = 1'b0;
      tok[`THM_TK_NL]   = 4'd8;
      tok[`THM_TK_NSYM] = 4'd6;
      tok[`THM_TK_NRE]  = 8'd72;
      tok[`THM_TK_RANK] = 4'($urandom_range(0, 6));
      tok[`THM_TK_MFA]  = {8'($urandom_range(0, 255)), 26'($urandom_range(0, (1 << 26) - 1)), 6'd0};
      rec_addr          = 40'(tok[`THM_TK_MFA] - 40'(384 * tok[`THM_TK_RANK]) + 40'd4992);
      in_tok.push_back(tok);
      exp_gtok.push_back(tok);
      exp_side.push_back('0);
      exp_cflag.push_back(1'b0);
      exp_rsc.push_back('0);
      exp_gcount.push_back(36);
      exp_lanes += task_lanes(8, 72, feedback, irc);
      exp_fsat.push_back('0);

      // Channel record, or the whitened Gram record of a feedback task
      for (int b = 0; b < ((irc && feedback) ? `THM_WREC_BEATS : 9); b++) begin
        for (int w = 0; w < 512; w += 32) beat[w+:32] = $urandom;
        in_ch.push_back({b == ((irc && feedback) ? `THM_WREC_BEATS - 1 : 8), 1'b0, beat});
        if (irc && !feedback && b > 0) wh_exp.push_back(beat);
      end
      if (feedback) continue;

      // Whiten's answer
      rec_beats.delete();
      if (irc) begin
        wh_count.push_back(8);
        wx_count.push_back(8 + 36);
        wx_side.push_back({6'($urandom), 10'($urandom), 24'($urandom), 6'($urandom_range(0, 46)), 1'b0});
        for (int b = 0; b < 8 + 36; b++) begin
          for (int w = 0; w < 512; w += 32) beat[w+:32] = $urandom;
          wx_beats.push_back(b < 8 ? beat : {464'd0, beat[47:0]});
        end
        for (int b = 0; b < `THM_WREC_BEATS; b++) rec_beats.push_back('0);
        add_record(tok, rec_addr, rec_beats);
      end

      y_first.push_back(in_y.size());
      vecs.delete();
      for (int r = 0; r < 72; r++) begin
        for (int w = 0; w < 512; w += 32) beat[w+:32] = $urandom;
        in_y.push_back({r % 12 == 11, 1'b0, beat});
        exp_vec.push_back('0);
        vecs.push_back('0);
      end
      add_store(tok, vecs);
    end
  endtask

  // --------------------------------------------------------------------------
  // Precoder rate set, values not checked. Every task writes its 16
  // right-hand sides and no store beat.
  // --------------------------------------------------------------------------
  task automatic make_prec_rate_set(input int ntask, input int nl);
    logic [TKW-1:0] tok;
    logic [  511:0] beat;

    clear_sets();
    check_gram = 1'b0;
    check_hhy  = 1'b0;
    for (int i = 0; i < ntask; i++) begin
      tok = '0;
      for (int w = 0; w < TKW; w += 32) tok[w+:32] = $urandom;
      tok[`THM_TK_PASS] = 1'b0;
      tok[`THM_TK_ERR]  = 1'b0;
      tok[`THM_TK_IRC]  = 1'b0;
      tok[`THM_TK_PREC] = 1'b1;
      tok[`THM_TK_NL]   = 4'(nl);
      tok[`THM_TK_NRE]  = 8'd16;
      in_tok.push_back(tok);
      exp_gtok.push_back(tok);
      exp_side.push_back('0);
      exp_gcount.push_back(nl * (nl + 1) / 2);
      exp_cflag.push_back(1'b0);
      exp_rsc.push_back('0);
      exp_lanes += task_lanes(nl, 16, 1'b0, 1'b0, 1'b1);
      exp_fsat.push_back('0);
      for (int b = 0; b <= nl; b++) begin
        for (int w = 0; w < 512; w += 32) beat[w+:32] = $urandom;
        if (b == 0) beat = {491'd0, 5'd3, 16'($urandom)};
        in_ch.push_back({b == nl, 1'b0, beat});
      end
      for (int m = 0; m < 16; m++) exp_vec.push_back('0);
    end
  endtask

  // --------------------------------------------------------------------------
  // Odd RE counts with zero samples. H^H y~ and the count are then zero
  // whatever the channel, and Gram values are not checked.
  // --------------------------------------------------------------------------
  task automatic make_odd_set(input int ntask);
    logic [TKW-1:0] tok;
    logic [  255:0] vecs [$];
    logic [  511:0] beat;
    int nl, nre;

    clear_sets();
    check_gram = 1'b0;
    check_hhy  = 1'b1;
    for (int i = 0; i < ntask; i++) begin
      nl  = $urandom_range(1, 8);
      nre = 2 * $urandom_range(0, 20) + (i % 2 == 0 ? 1 : 2);
      tok = '0;
      for (int w = 0; w < TKW; w += 32) begin
        tok[w+:32] = $urandom;
      end
      tok[`THM_TK_PASS] = 1'b0;
      tok[`THM_TK_ERR]  = 1'b0;
      tok[`THM_TK_IRC]  = 1'b0;
      tok[`THM_TK_PREC] = 1'b0;
      tok[`THM_TK_NL]   = 4'(nl);
      tok[`THM_TK_NRE]  = 8'(nre);
      tok[`THM_TK_MFA]  = {8'($urandom_range(0, 255)), 26'($urandom_range(0, (1 << 26) - 1)), 6'd0};
      in_tok.push_back(tok);
      exp_gtok.push_back(tok);
      exp_side.push_back('0);
      exp_gcount.push_back(nl * (nl + 1) / 2);
      exp_cflag.push_back(1'b0);
      exp_rsc.push_back('0);
      exp_lanes += task_lanes(nl, nre, 1'b0);
      exp_fsat.push_back('0);
      for (int b = 0; b <= nl; b++) begin
        for (int w = 0; w < 512; w += 32) beat[w+:32] = $urandom;
        if (b == 0) beat = {491'd0, 5'($urandom_range(0, 31)), 16'($urandom)};
        in_ch.push_back({b == nl, 1'b0, beat});
      end
      y_first.push_back(in_y.size());
      vecs.delete();
      for (int r = 0; r < nre; r++) begin
        in_y.push_back({r == nre - 1, 1'b0, 512'd0});
        exp_vec.push_back('0);
        vecs.push_back('0);
      end
      add_store(tok, vecs);
    end
  endtask

  // --------------------------------------------------------------------------
  // Extreme values with results known in closed form
  // --------------------------------------------------------------------------
  // With H and y all -32768 in both parts and N0 = 1, every T_ij is 2^35,
  // s = 35, T~ = 2^22, N0~ = 0 and every b_k is 2^35, so b~ = 2^12. With
  // H = 1, N0 = 0 and y at full scale, T_ij = 16, s = 4, T~ = 2^22, and b~
  // saturates to -32768 in both parts of every layer.
  task automatic add_extreme(input bit full_scale, input int nl, input int nre);
    logic [TKW-1:0] tok;
    logic [  255:0] vec;
    logic [  255:0] vecs[$];
    logic [   31:0] h;

    tok = '0;
    for (int w = 0; w < TKW; w += 32) tok[w+:32] = $urandom;
    tok[`THM_TK_PASS] = 1'b0;
    tok[`THM_TK_ERR] = 1'b0;
    tok[`THM_TK_IRC] = 1'b0;
    tok[`THM_TK_PREC] = 1'b0;
    tok[`THM_TK_NL] = 4'(nl);
    tok[`THM_TK_NRE] = 8'(nre);
    tok[`THM_TK_MFA] = {8'($urandom_range(0, 255)), 26'($urandom_range(0, (1 << 26) - 1)), 6'd0};
    h = full_scale ? 32'h8000_8000 : 32'h0000_0001;
    in_tok.push_back(tok);
    exp_gtok.push_back(tok);
    exp_side.push_back({24'd0, full_scale ? 6'd35 : 6'd4});
    exp_gcount.push_back(nl * (nl + 1) / 2);
    exp_cflag.push_back(1'b0);
    exp_rsc.push_back('0);
    exp_lanes += task_lanes(nl, nre, 1'b0);
    for (int e = 0; e < nl * (nl + 1) / 2; e++) exp_t.push_back(48'h000000_400000);
    exp_fsat.push_back(full_scale ? 16'd0 : 16'(2 * nl * nre));
    in_ch.push_back({1'b0, 1'b0, 480'd0, full_scale ? 32'd1 : 32'd0});
    for (int b = 1; b <= nl; b++) in_ch.push_back({b == nl, 1'b0, {16{h}}});
    y_first.push_back(in_y.size());
    vec = '0;
    for (int l = 0; l < nl; l++) vec[32*l+:32] = full_scale ? 32'h0000_1000 : 32'h8000_8000;
    vecs.delete();
    for (int r = 0; r < nre; r++) begin
      in_y.push_back({r == nre - 1, 1'b0, {16{32'h8000_8000}}});
      exp_vec.push_back(vec);
      vecs.push_back(vec);
    end
    add_store(tok, vecs);
  endtask

  task automatic make_extreme_set();
    clear_sets();
    check_gram = 1'b1;
    check_hhy  = 1'b1;
    for (int i = 0; i < 8; i++) begin
      add_extreme(i % 2 == 0, $urandom_range(1, 8), 12 * $urandom_range(1, 3));
    end
  endtask

  // --------------------------------------------------------------------------
  // Drivers with random gaps
  // --------------------------------------------------------------------------
  int tok_pos, ch_pos, y_pos;
  longint cycle = 0;
  longint y_start[$];
  longint lane_mark[$];
  longint lane_sum;
  longint mul_sum;
  longint busy_first;
  longint busy_last;
  longint busy_count;
  int gap_pct;
  int ready_pct;
  bit run;

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      s_tok_valid <= 1'b0;
      s_ch_valid  <= 1'b0;
      s_y_valid   <= 1'b0;
    end else begin
      if (s_tok_valid && s_tok_ready) tok_pos++;
      if (!s_tok_valid || s_tok_ready) begin
        s_tok_valid <= (tok_pos < in_tok.size()) && !chance(gap_pct);
        if (tok_pos < in_tok.size()) s_tok_data <= in_tok[tok_pos];
      end

      if (s_ch_valid && s_ch_ready) ch_pos++;
      if (!s_ch_valid || s_ch_ready) begin
        s_ch_valid <= (ch_pos < in_ch.size()) && !chance(gap_pct);
        if (ch_pos < in_ch.size()) {s_ch_last, s_ch_err, s_ch_data} <= in_ch[ch_pos];
      end

      if (s_y_valid && s_y_ready) begin
        if (y_start.size() < y_first.size() && y_pos == y_first[y_start.size()]) begin
          y_start.push_back(cycle);
          lane_mark.push_back(lane_sum);
        end
        y_pos++;
      end
      if (!s_y_valid || s_y_ready) begin
        s_y_valid <= (y_pos < in_y.size()) && !chance(gap_pct);
        if (y_pos < in_y.size()) {s_y_last, s_y_err, s_y_data} <= in_y[y_pos];
      end
    end
  end

  // Output ready, with an occasional long hold on one output
  int hold_left;
  int hold_which;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_gram_ready <= 1'b0;
      m_seg_ready  <= 1'b0;
      m_wr_ready   <= 1'b0;
      m_fsat_ready <= 1'b0;
      hold_left = 0;
    end else begin
      if (hold_left > 0) begin
        hold_left--;
      end else if (ready_pct < 100 && chance(1)) begin
        hold_left  = $urandom_range(20, 200);
        hold_which = $urandom_range(0, 3);
      end
      m_gram_ready <= chance(ready_pct) && !(hold_left > 0 && hold_which == 0);
      m_seg_ready  <= chance(ready_pct) && !(hold_left > 0 && hold_which == 1);
      m_wr_ready   <= chance(ready_pct) && !(hold_left > 0 && hold_which == 2);
      m_fsat_ready <= chance(ready_pct) && !(hold_left > 0 && hold_which == 3);
    end
  end

  // --------------------------------------------------------------------------
  // Whiten responder
  // --------------------------------------------------------------------------
  // It holds one task's H, as array B does, and answers wx_delay cycles after
  // both the task's last H column and its slot pulse.
  int wh_task, wh_col, wh_pos;
  int wx_task, wx_beat, wx_pos;
  int slot_count;
  bit wx_active;
  longint wx_start_at;
  longint wh_done_at[$];
  longint slot_at[$];
  longint wx_first_at[$];
  longint wx_done_at[$];

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      m_wh_ready <= 1'b0;
      s_wx_valid <= 1'b0;
      wh_task = 0;
      wh_col = 0;
      wh_pos = 0;
      wx_task = 0;
      wx_beat = 0;
      wx_pos = 0;
      slot_count = 0;
      wx_active = 1'b0;
      wh_done_at.delete();
      slot_at.delete();
      wx_first_at.delete();
      wx_done_at.delete();
    end else begin
      if (m_wslot) begin
        slot_count++;
        slot_at.push_back(cycle);
      end

      if (m_wh_valid && m_wh_ready) begin
        if (wh_task >= wh_count.size()) begin
          check(1'b0, "extra H column");
        end else begin
          check(m_wh_data == wh_exp[wh_pos], "H column to Whiten");
          check(m_wh_last == (wh_col == wh_count[wh_task] - 1), "H last");
          wh_pos++;
          if (wh_col == wh_count[wh_task] - 1) begin
            wh_col = 0;
            wh_task++;
            wh_done_at.push_back(cycle);
          end else begin
            wh_col++;
          end
        end
      end
      m_wh_ready <= (wh_task == wx_task) && chance(ready_pct);

      if (s_wx_valid && s_wx_ready) begin
        if (wx_beat == 0) wx_first_at.push_back(cycle);
        wx_pos++;
        wx_beat++;
        if (wx_beat == wx_count[wx_task]) begin
          wx_done_at.push_back(cycle);
          wx_beat = 0;
          wx_task++;
          wx_active = 1'b0;
        end
      end
      if (!wx_active && wx_task < wh_task && slot_count > wx_task) begin
        wx_active   = 1'b1;
        wx_start_at = ((wh_done_at[wx_task] > slot_at[wx_task]) ? wh_done_at[wx_task] : slot_at[wx_task]) +
            longint'(wx_delay);
        {s_wx_xexp, s_wx_sat, s_wx_n0, s_wx_bexp, s_wx_flag} <= wx_side[wx_task];
      end
      if (!s_wx_valid || s_wx_ready) begin
        s_wx_valid <= wx_active && (cycle >= wx_start_at) && !chance(gap_pct);
        if (wx_active) begin
          s_wx_data <= wx_beats[wx_pos];
          s_wx_last <= (wx_beat == wx_count[wx_task] - 1);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  int g_task, g_entry, g_flat, f_task, s_pos, w_pos;
  int report_left = 20;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (report_left > 0) begin
        report_left--;
        $error("%s mismatch at cycle %0d", what, cycle);
      end
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (rst_n && run) begin
      lane_sum += longint'(m_perf_lanes);
      mul_sum  += longint'(m_perf_mul);
      if (m_perf_lanes > 6'd32 || m_perf_mul != 8'(3 * m_perf_lanes)) begin
        check(1'b0, "multiplier and lane counts");
      end
      if (m_perf_lanes != 6'd0) begin
        if (busy_count == 0) busy_first = cycle;
        busy_last = cycle;
        busy_count++;
      end

      if (m_gram_valid && m_gram_ready) begin
        if (g_task >= exp_gtok.size()) begin
          check(1'b0, "extra Gram beat");
        end else begin
          check(m_gram_tok == exp_gtok[g_task], "Gram token");
          if (check_gram || !m_gram_tok[`THM_TK_PREC]) check(m_gram_rsc == exp_rsc[g_task], "Gram RSC");
          if (check_gram) begin
            check(m_gram_data == exp_t[g_flat], "Gram entry");
            check({m_gram_n0, m_gram_bexp} == exp_side[g_task], "Gram N0 and exponent");
            check(m_gram_cflag == exp_cflag[g_task], "Gram covariance flag");
          end
          check(m_gram_last == (g_entry == exp_gcount[g_task] - 1), "Gram last");
          g_flat++;
          if (g_entry == exp_gcount[g_task] - 1) begin
            g_entry = 0;
            g_task++;
          end else begin
            g_entry++;
          end
        end
      end

      if (m_fsat_valid && m_fsat_ready) begin
        if (f_task >= exp_fsat.size()) begin
          check(1'b0, "extra saturation beat");
        end else begin
          if (check_hhy) check(m_fsat_data == exp_fsat[f_task], "saturation count");
          f_task++;
        end
      end

      if (m_seg_valid && m_seg_ready) begin
        if (s_pos >= exp_vec.size()) begin
          check(1'b0, "extra segment beat");
        end else begin
          if (check_hhy) check(m_seg_data == exp_vec[s_pos], "segment RE");
          s_pos++;
        end
      end

      if (m_wr_valid && m_wr_ready) begin
        if (w_pos >= exp_waddr.size()) begin
          check(1'b0, "extra store beat");
        end else begin
          check(m_wr_addr == exp_waddr[w_pos], "store address");
          check(m_wr_strb == exp_wstrb[w_pos], "store strobes");
          check(m_wr_last == exp_wlast[w_pos], "store last");
          check(m_wr_ctx == exp_wctx[w_pos], "store context");
          if (check_hhy) check(m_wr_data == exp_wdata[w_pos], "store data");
          w_pos++;
        end
      end
    end
  end

  function automatic bit all_done();
    return g_task == exp_gtok.size() && f_task == exp_fsat.size() && s_pos == exp_vec.size() &&
        w_pos == exp_waddr.size();
  endfunction

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  task automatic restart(input int cycles_low);
    run   = 1'b0;
    rst_n = 1'b0;
    repeat (cycles_low) @(posedge clk);
    tok_pos  = 0;
    ch_pos   = 0;
    y_pos    = 0;
    g_task   = 0;
    g_entry  = 0;
    g_flat   = 0;
    f_task   = 0;
    s_pos    = 0;
    w_pos    = 0;
    lane_sum    = 0;
    mul_sum     = 0;
    busy_count  = 0;
    y_start.delete();
    lane_mark.delete();
    @(negedge clk);
    rst_n = 1'b1;
    run   = 1'b1;
  endtask

  task automatic run_to_end(input string name);
    longint start;
    start = cycle;
    while (!all_done()) begin
      @(posedge clk);
      if (cycle - start > longint'(WATCHDOG)) begin
        $error("%s: watchdog, Gram %0d/%0d, fsat %0d/%0d, seg %0d/%0d, store %0d/%0d", name,
               g_task, exp_gtok.size(), f_task, exp_fsat.size(), s_pos, exp_vec.size(), w_pos,
               exp_waddr.size());
        failed++;
        return;
      end
    end
    repeat (50) @(posedge clk);
    check(!m_gram_valid && !m_fsat_valid && !m_seg_valid && !m_wr_valid, "idle after the set");
    check(slot_count == wh_count.size() && wh_task == wh_count.size() && wx_task == wx_count.size(),
          "slots, H columns and Whiten answers of the set");
    $display("%s: done in %0d cycles, %0d lane products, expected %0d", name, cycle - start,
             lane_sum, exp_lanes);
    check(lane_sum == exp_lanes, "lane products of the set");
    check(mul_sum == 3 * exp_lanes, "multiplier products of the set");
  endtask

  // Array A at NL = 8 keeps all 32 lanes busy in every issue cycle, so the
  // busy cycles count the issue cycles. The mix must issue without a gap.
  task automatic check_mix(input string name, input longint issue_cycles);
    $display("%s: array issued in %0d of %0d cycles from its first to its last issue, expected %0d",
             name, busy_count, busy_last - busy_first + 1, issue_cycles);
    check(busy_count == issue_cycles, "issue cycles of the mix");
    check(busy_last - busy_first + 1 <= issue_cycles, "gaps in the issue of the mix");
  endtask

  // Array A's idle cycles between its first and last issue. A limit below
  // zero reports the figure without a check.
  task automatic report_idle(input string name, input longint issue_cycles, input int limit);
    longint idle;
    idle = busy_last - busy_first + 1 - busy_count;
    $display("%s: array issued in %0d of %0d cycles, %0d idle cycles between tasks%s", name,
             busy_count, busy_last - busy_first + 1, idle, (limit < 0) ? " (not checked)" : "");
    check(busy_count == issue_cycles, "issue cycles of the IRC set");
    if (limit >= 0) check(idle <= longint'(limit), "idle cycles of the IRC set");
  endtask

  // Gram cycles of a task and the cycles of a precoder task, by NL
  localparam int GRAM_CYCLES[8] = '{4, 6, 10, 10, 14, 14, 18, 18};
  localparam int PREC_CYCLES[8] = '{27, 27, 27, 27, 30, 30, 34, 34};

  // Whiten answer delays of the IRC rate runs, and the longest that Filter
  // of the task before covers
  localparam int IRC_DELAYS[3] = '{120, 200, 300};
  localparam int IRC_DELAY_HELD = 200;

  string  vec_dir;
  int     seed;
  longint rate_cycles;
  int     last_task;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("VEC=%s", vec_dir))
      $fatal(1, "+VEC=<directory> of the mfg vectors is needed");
    void'($urandom(seed));
    run = 1'b0;

    // Model vectors, reset in the middle of the run
    load_vectors(vec_dir, 0);
    gap_pct   = 30;
    ready_pct = 70;
    restart(5);
    repeat ($urandom_range(200, 3000)) @(posedge clk);
    $display("reset after %0d Gram transfers and %0d segment REs", g_task, s_pos);

    // Same set again from reset with failed reads, then with heavy backpressure
    load_vectors(vec_dir, 15);
    restart(3);
    run_to_end("vectors, 30% gaps, 70% ready");
    load_vectors(vec_dir, 0);
    gap_pct   = 10;
    ready_pct = 25;
    restart(3);
    run_to_end("vectors, 10% gaps, 25% ready");
    gap_pct   = 0;
    ready_pct = 100;
    restart(3);
    run_to_end("vectors, no gaps, always ready");

    // Full-scale values and saturation
    make_extreme_set();
    gap_pct   = 20;
    ready_pct = 60;
    restart(3);
    run_to_end("extreme values");

    // Odd RE counts end with a half beat
    make_odd_set(30);
    gap_pct   = 20;
    ready_pct = 60;
    restart(3);
    run_to_end("odd RE counts");

    // Cycles per 72-RE first-pass task at NL = 8
    gap_pct   = 0;
    ready_pct = 100;
    make_rate_set(12, 0, 0);
    restart(3);
    run_to_end("rate set");
    last_task   = y_start.size() - 1;
    rate_cycles = (y_start[last_task] - y_start[2]) / (longint'(last_task) - 64'sd2);
    $display(
        "cycles per 72-RE first-pass task at NL = 8: %0d, lane utilization %0d%%", rate_cycles,
        100 * (lane_mark[last_task] - lane_mark[2]) / (32 * (y_start[last_task] - y_start[2])));
    check(rate_cycles <= 306, "cycles per task");
    check(lane_mark[last_task] - lane_mark[2] == 32 * (y_start[last_task] - y_start[2]),
          "lane utilization of the rate set");

    // Two first-pass tasks and one feedback task, repeated: 10 tasks of 306
    // issue cycles and 5 of 18
    make_rate_set(15, 3, 2);
    restart(3);
    run_to_end("mixed rate set, two first-pass tasks to one feedback task");
    check_mix("two first-pass tasks to one feedback task", 10 * 306 + 5 * 18);

    // One first-pass task and two feedback tasks, repeated: 5 tasks of 306
    // issue cycles and 10 of 18
    make_rate_set(15, 3, 1);
    restart(3);
    run_to_end("mixed rate set, one first-pass task to two feedback tasks");
    check_mix("one first-pass task to two feedback tasks", 5 * 306 + 10 * 18);

    // Precoder tasks: Gram, then 16 right-hand sides from the cycle after RSC
    // is in, 11 cycles after the first Gram cycle. The lanes are busy in the
    // Gram cycles only, so the span from the first to the last busy cycle
    // holds 11 whole tasks and one Gram.
    for (int nl = 1; nl <= 8; nl++) begin
      make_prec_rate_set(12, nl);
      restart(3);
      run_to_end($sformatf("precoder rate set at NL = %0d", nl));
      $display("precoder tasks at NL = %0d: %0d cycles a task", nl,
               (busy_last - busy_first + 1 - GRAM_CYCLES[nl-1]) / 11);
      check(busy_count == 12 * GRAM_CYCLES[nl-1], "Gram cycles of the precoder rate set");
      check(busy_last - busy_first + 1 <= 11 * PREC_CYCLES[nl-1] + GRAM_CYCLES[nl-1],
            "cycles per precoder task");
    end

    // IRC first-pass tasks, Whiten answering a stated time after its H and
    // slot. Array A must not idle between tasks while Whiten ends within the
    // Filter of the task before.
    foreach (IRC_DELAYS[d]) begin
      wx_delay = IRC_DELAYS[d];
      make_irc_rate_set(12, 0);
      restart(3);
      run_to_end($sformatf("IRC rate set, Whiten answering after %0d cycles", wx_delay));
      report_idle($sformatf("IRC first-pass tasks, Whiten answering after %0d cycles", wx_delay),
                  12 * 288, (wx_delay <= IRC_DELAY_HELD) ? 0 : -1);
    end

    // IRC first-pass tasks between IRC feedback tasks, each of which passes
    // the array in one cycle, and between first-pass tasks without IRC
    wx_delay = IRC_DELAYS[0];
    make_irc_rate_set(12, 1);
    restart(3);
    run_to_end("IRC first-pass and IRC feedback tasks");
    report_idle("IRC first-pass and IRC feedback tasks", 6 * 288, 6);
    make_irc_rate_set(12, 2);
    restart(3);
    run_to_end("IRC first-pass tasks and first-pass tasks without IRC");
    report_idle("IRC first-pass tasks and first-pass tasks without IRC", 6 * 288 + 6 * 306, 0);

    if (passed == 0) begin
      $error("no check was made");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mfg failed");
    $finish;
  end

  initial begin
    #(2 * 4000000);
    $fatal(1, "global watchdog");
  end

endmodule
