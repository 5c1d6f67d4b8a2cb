// ============================================================================
// thm_mfg.v : array A, Gram and matched filter
// ============================================================================
`include "thm_defs.vh"

module thm_mfg (
    input  wire                      clk,
    input  wire                      rst_n,
    // Task tokens
    input  wire                      s_tok_valid,
    output wire                      s_tok_ready,
    input  wire [     `THM_TK_W-1:0] s_tok_data,
    // Channel records, reader 1
    input  wire                      s_ch_valid,
    output wire                      s_ch_ready,
    input  wire [       `THM_DW-1:0] s_ch_data,
    input  wire                      s_ch_err,
    // Channel beats are counted from NL, and the bound checker compares the
    // last flag with that count.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      s_ch_last,
    /* verilator lint_on UNUSEDSIGNAL */
    // Samples, reader 2
    input  wire                      s_y_valid,
    output wire                      s_y_ready,
    input  wire [       `THM_DW-1:0] s_y_data,
    input  wire                      s_y_err,
    // Sample beats are counted per RE from the token, so their last flag is
    // not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      s_y_last,
    /* verilator lint_on UNUSEDSIGNAL */
    // Gram entries to the LDL unit
    output wire                      m_gram_valid,
    input  wire                      m_gram_ready,
    output wire [    `THM_GRAMW-1:0] m_gram_data,
    output wire                      m_gram_last,
    output wire [     `THM_TK_W-1:0] m_gram_tok,
    output wire [       `THM_TW-1:0] m_gram_n0,
    output wire [    `THM_BEXPW-1:0] m_gram_bexp,
    output wire                      m_gram_cflag,
    output wire [     `THM_RSCW-1:0] m_gram_rsc,
    // H^H y to the segment buffer
    output wire                      m_seg_valid,
    input  wire                      m_seg_ready,
    output wire [      `THM_REW-1:0] m_seg_data,
    // Matched-filter store, write source 0
    output wire                      m_wr_valid,
    input  wire                      m_wr_ready,
    output wire [       `THM_AW-1:0] m_wr_addr,
    output wire [       `THM_DW-1:0] m_wr_data,
    output wire [       `THM_SW-1:0] m_wr_strb,
    output wire                      m_wr_last,
    output wire [     `THM_CTXW-1:0] m_wr_ctx,
    // Saturation count to the packer
    output wire                      m_fsat_valid,
    input  wire                      m_fsat_ready,
    output wire [     `THM_SATW-1:0] m_fsat_data,
    // H columns to array B's Whiten
    output wire                      m_wh_valid,
    input  wire                      m_wh_ready,
    output wire [    `THM_HCOLW-1:0] m_wh_data,
    output wire                      m_wh_last,
    output wire                      m_wslot,
    // X columns, then T~_w entries, from Whiten
    input  wire                      s_wx_valid,
    output wire                      s_wx_ready,
    input  wire [    `THM_HCOLW-1:0] s_wx_data,
    // The entries are counted from NL, and the bound checker compares the
    // last flag with that count. Filter takes s_w alone, and the record
    // carries no k_x.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      s_wx_last,
    input  wire [    `THM_XEXPW-1:0] s_wx_xexp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    `THM_XSATW-1:0] s_wx_sat,
    input  wire [       `THM_TW-1:0] s_wx_n0,
    input  wire [    `THM_BEXPW-1:0] s_wx_bexp,
    input  wire                      s_wx_flag,
    // Performance
    output wire [ `THM_MFG_MULW-1:0] m_perf_mul,
    output wire [`THM_MFG_BUSYW-1:0] m_perf_lanes
);

  localparam TKW = `THM_TK_W;
  localparam AW = 37;
  localparam TAGW = 13;
  localparam [3:0] REC_FINAL = `THM_WREC_BEATS - 1;
  localparam [6:0] REC_OFS = `THM_WREC_OFS;
  localparam [3:0] REC_ENTRY_BEATS = 4'd5;
  localparam RECW = `THM_MFG_RECW;
  localparam RECCW = `THM_MFG_RECCW;
  localparam SUBW = `THM_MFG_RECEW;
  localparam [SUBW-1:0] SIDE_LAST = 3;
  localparam RE_DEPTH = 8;

  // Tag fields
  localparam T_VALID = 0;
  localparam T_FILT = 1;
  localparam T_GLAST = 8;
  localparam T_RLAST = 9;
  localparam T_TASK = 10;

  integer       fsat_index;
  integer       flag_index;

  // ==========================================================================
  // Task ring
  // ==========================================================================
  reg     [3:0] fb_reg;
  reg     [3:0] irc_reg;
  reg     [3:0] prec_reg;
  reg     [3:0] rsc_ok_reg;
  reg     [3:0] err_reg;
  reg     [3:0] rec_err_reg;
  reg     [3:0] wdone_reg;
  reg     [3:0] tready_reg;
  reg     [3:0] fready_reg;
  reg     [3:0] xready_reg;
  reg     [3:0] slot_reg;

  // Task pointers with a wrap bit
  reg     [2:0] alloc_ptr_reg;
  reg     [2:0] load_ptr_reg;
  reg     [2:0] arr_ptr_reg;
  reg     [2:0] tb_ptr_reg;
  reg     [2:0] wx_ptr_reg;
  reg     [2:0] gram_ptr_reg;
  reg     [2:0] fsat_ptr_reg;
  reg     [2:0] free_ptr_reg;

  wire    [2:0] ring_used = alloc_ptr_reg - free_ptr_reg;
  wire    [1:0] alloc_idx = alloc_ptr_reg[1:0];
  wire          tok_fire = s_tok_valid && s_tok_ready;

  // NL - 1 fits the three bits kept because NL is 1 to 8.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [3:0] tok_last = s_tok_data[`THM_TK_NL] - 4'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_tok_ready = (ring_used < 3'd4);

  reg [         TKW-1:0] tok_reg [0:3];
  reg [             2:0] last_reg[0:3];
  reg [`THM_MFG_N0W-1:0] n0_reg  [0:3];
  reg [            15:0] fsat_reg[0:3];

  always @(posedge clk) begin
    if (tok_fire) begin
      tok_reg[alloc_idx]  <= s_tok_data;
      last_reg[alloc_idx] <= tok_last[2:0];
    end
  end

  // ==========================================================================
  // Channel loader
  // ==========================================================================
  // H goes to a free slot, or to Whiten on an IRC first pass, and the
  // whitened Gram record of an IRC feedback task goes to its T~ bank. An IRC
  // task claims its bank before its first beat. A record beat is held while
  // its entries enter the bank one a cycle. Whiten's entries take the bank
  // port while they are due, whatever s_wx_valid, to keep s_wx_valid off the
  // path to s_ch_ready.
  reg  [     3:0] ld_beat_reg;
  reg  [SUBW-1:0] ld_sub_reg;
  wire            wx_t;
  wire            wx_entries;
  reg  [     1:0] slot_busy_reg;
  reg             slot_next_reg;
  reg             wslot_reg;

  wire [     1:0] ld_idx = load_ptr_reg[1:0];
  wire            ld_irc = irc_reg[ld_idx];
  wire            ld_record = ld_irc && fb_reg[ld_idx];
  wire            ld_whiten = ld_irc && !fb_reg[ld_idx];
  wire            ld_start = (ld_beat_reg == 4'd0);
  wire [     2:0] ld_tlead = load_ptr_reg - gram_ptr_reg;
  wire            ld_bank_ok = (tb_ptr_reg == load_ptr_reg) && (ld_tlead < 3'd3);
  wire            ld_slot_ok = ld_record || !slot_busy_reg[slot_next_reg];
  wire            ld_claim_ok = ld_slot_ok && (!ld_irc || ld_bank_ok);
  wire            ld_active = (load_ptr_reg != alloc_ptr_reg) && (!ld_start || ld_claim_ok);
  wire            ld_pass = ld_whiten && !ld_start;
  wire            ld_entries = ld_record && (ld_beat_reg < REC_ENTRY_BEATS);
  wire [SUBW-1:0] ld_sub_last = (ld_beat_reg == REC_ENTRY_BEATS - 4'd1) ? SIDE_LAST : {SUBW{1'b1}};
  wire            ld_ent_we = s_ch_valid && ld_active && ld_entries && !wx_entries;
  wire            ld_ent_done = ld_entries && !wx_entries && (ld_sub_reg == ld_sub_last);
  wire            ld_hold = (ld_pass && !m_wh_ready) || (ld_entries && !ld_ent_done);
  wire            ch_fire = s_ch_valid && ld_active && !ld_hold;
  wire [     3:0] ld_final = ld_record ? REC_FINAL : {1'b0, last_reg[ld_idx]} + 4'd1;
  wire            ch_end = ch_fire && (ld_beat_reg == ld_final);
  wire [     2:0] ld_col = ld_beat_reg[2:0] - 3'd1;
  wire            ld_claim = ch_fire && ld_start;
  wire            slot_claim = ld_claim && !ld_record;
  wire            ld_slot = slot_reg[ld_idx];
  wire            ld_h = ch_fire && !ld_start && !ld_irc;

  assign s_ch_ready = ld_active && !ld_hold;
  assign m_wh_valid = s_ch_valid && ld_active && ld_pass;
  assign m_wh_data  = s_ch_data;
  assign m_wh_last  = (ld_beat_reg == ld_final);
  assign m_wslot    = wslot_reg;

  reg [511:0] h0_reg[0:7];
  reg [511:0] h1_reg[0:7];

  always @(posedge clk) begin
    if (ch_fire && ld_start) begin
      n0_reg[ld_idx] <= s_ch_data[`THM_MFG_N0W-1:0];
    end
  end

  // ==========================================================================
  // Whiten output
  // ==========================================================================
  // X columns go to the task's slot and T~_w entries to its T~ bank, both
  // claimed by the loader before H left, so Whiten never waits on array A.
  reg  [2:0] wx_col_reg;
  reg        wx_xdone_reg;
  reg  [2:0] wx_row_reg;
  reg  [2:0] wx_ent_reg;

  wire [1:0] wx_idx = wx_ptr_reg[1:0];
  wire [2:0] wx_last = last_reg[wx_idx];
  wire       wx_here = (wx_ptr_reg != alloc_ptr_reg);
  wire       wx_whiten = irc_reg[wx_idx] && !fb_reg[wx_idx];
  wire       wx_claimed = (wx_ptr_reg != load_ptr_reg) || !ld_start;
  wire       wx_open = wx_here && wx_whiten && wx_claimed;
  wire       wx_skip = wx_here && !wx_whiten && (wx_ptr_reg != load_ptr_reg);
  wire       wx_fire = s_wx_valid && wx_open;
  wire       wx_x = wx_fire && !wx_xdone_reg;
  wire       wx_end = wx_t && (wx_row_reg == wx_last) && (wx_ent_reg == wx_last);
  wire       wx_slot = slot_reg[wx_idx];

  assign s_wx_ready = wx_open;
  assign wx_t       = wx_fire && wx_xdone_reg;
  assign wx_entries = wx_open && wx_xdone_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wx_col_reg   <= 3'd0;
      wx_xdone_reg <= 1'b0;
      wx_row_reg   <= 3'd0;
      wx_ent_reg   <= 3'd0;
    end else if (wx_x) begin
      wx_col_reg <= wx_col_reg + 3'd1;
      if (wx_col_reg == wx_last) begin
        wx_col_reg   <= 3'd0;
        wx_xdone_reg <= 1'b1;
      end
    end else if (wx_t) begin
      if (wx_end) begin
        wx_xdone_reg <= 1'b0;
        wx_row_reg   <= 3'd0;
        wx_ent_reg   <= 3'd0;
      end else if (wx_ent_reg == wx_last) begin
        wx_row_reg <= wx_row_reg + 3'd1;
        wx_ent_reg <= wx_row_reg + 3'd1;
      end else begin
        wx_ent_reg <= wx_ent_reg + 3'd1;
      end
    end
  end

  // Slot writes: H from the loader, X from Whiten
  always @(posedge clk) begin
    if (ld_h && !ld_slot) h0_reg[ld_col] <= s_ch_data;
    if (ld_h && ld_slot) h1_reg[ld_col] <= s_ch_data;
    if (wx_x && !wx_slot) h0_reg[wx_col_reg] <= s_wx_data;
    if (wx_x && wx_slot) h1_reg[wx_col_reg] <= s_wx_data;
  end

  // ==========================================================================
  // Issue
  // ==========================================================================
  wire [                        1:0] arr_idx = arr_ptr_reg[1:0];
  wire [            `THM_LAYERW-1:0] arr_last = last_reg[arr_idx];
  wire                               arr_fb = fb_reg[arr_idx];
  wire                               arr_irc = irc_reg[arr_idx];
  wire [                        7:0] arr_nre = tok_reg[arr_idx][`THM_TK_NRE];
  wire [                        2:0] arr_lead = arr_ptr_reg - gram_ptr_reg;
  wire                               arr_loaded = (arr_ptr_reg != load_ptr_reg);
  wire                               gram_ok = arr_loaded && (arr_lead < 3'd3);
  wire                               whiten_ok = arr_loaded && xready_reg[arr_idx];

  wire [        `THM_MFG_REOCCW-1:0] re_occ;
  wire [        `THM_MFG_REOCCW-1:0] re_inflight;
  wire [`THM_NL*`THM_NR*`THM_CW-1:0] h_bank;
  wire                               task_done;
  wire                               skip;
  wire                               gram_start;
  wire                               re_start;
  wire                               rhs_push;
  wire [               `THM_REW-1:0] rhs_word;
  wire [         `THM_MFG_TASKW-1:0] rhs_task;
  wire                               rhs_last;
  wire [              `THM_RSCW-1:0] arr_rsc;
  wire [                   TAGW-1:0] tag6;
  wire [                   TAGW-1:0] tag7;
  wire [                   TAGW-1:0] tag8;
  wire [                   TAGW-1:0] tag10;
  wire [                   TAGW-1:0] tag11;
  wire [                   TAGW-1:0] tag13;
  wire [     `THM_MFG_GROUPS*AW-1:0] acc_re;
  wire [     `THM_MFG_GROUPS*AW-1:0] comb_re;
  wire [     `THM_MFG_GROUPS*AW-1:0] comb_im;

  thm_mfg_issue #(
      .AW      (AW),
      .TAGW    (TAGW),
      .RE_DEPTH(RE_DEPTH)
  ) u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .arr_idx     (arr_idx),
      .arr_last    (arr_last),
      .arr_fb      (arr_fb),
      .arr_irc     (arr_irc),
      .arr_nre     (arr_nre),
      .arr_loaded  (arr_loaded),
      .arr_prec    (prec_reg[arr_idx]),
      .arr_rsc_ok  (rsc_ok_reg[arr_idx]),
      .arr_rsc     (arr_rsc),
      .gram_ok     (gram_ok),
      .whiten_ok   (whiten_ok),
      .s_y_valid   (s_y_valid),
      .s_y_ready   (s_y_ready),
      .s_y_data    (s_y_data),
      .re_occ      (re_occ),
      .re_inflight (re_inflight),
      .h_bank      (h_bank),
      .task_done   (task_done),
      .skip        (skip),
      .gram_start  (gram_start),
      .re_start    (re_start),
      .rhs_push    (rhs_push),
      .rhs_word    (rhs_word),
      .rhs_task    (rhs_task),
      .rhs_last    (rhs_last),
      .tag6        (tag6),
      .tag7        (tag7),
      .tag8        (tag8),
      .tag10       (tag10),
      .tag11       (tag11),
      .tag13       (tag13),
      .acc_re      (acc_re),
      .comb_re     (comb_re),
      .comb_im     (comb_im),
      .m_perf_mul  (m_perf_mul),
      .m_perf_lanes(m_perf_lanes)
  );

  // The three T~ banks are claimed in turn and in task order, by Gram or by
  // the loader of an IRC task.
  wire       bank_claim = gram_start || (ld_claim && ld_irc);
  wire [1:0] claim_idx = gram_start ? arr_idx : ld_idx;
  reg  [1:0] tbank_next_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbank_next_reg <= 2'd0;
    end else if (bank_claim) begin
      tbank_next_reg <= (tbank_next_reg == 2'd2) ? 2'd0 : tbank_next_reg + 2'd1;
    end
  end

  reg [1:0] tbank_reg[0:3];

  always @(posedge clk) begin
    if (bank_claim) begin
      tbank_reg[claim_idx] <= tbank_next_reg;
    end
  end

  // Channel bank of the task at the array
  genvar gi;

  generate
    for (gi = 0; gi < 8; gi = gi + 1) begin : g_bank
      assign h_bank[512*gi+:512] = slot_reg[arr_idx] ? h1_reg[gi] : h0_reg[gi];
    end
  endgenerate

  // ==========================================================================
  // Block exponent, normalization and T~ banks
  // ==========================================================================
  wire [1:0] idx6 = tag6[T_TASK+:2];
  wire [1:0] idx8 = tag8[T_TASK+:2];
  wire [`THM_MFG_TASKW-1:0] idx13 = tag13[T_TASK+:2];
  wire [`THM_LAYERW-1:0] last13 = last_reg[idx13];
  wire wr_gram = tag13[T_VALID] && !tag13[T_FILT];
  wire wr_filt = tag13[T_VALID] && tag13[T_FILT];
  wire re_push;
  wire [`THM_REW-1:0] re_word;
  wire rsc_we;
  wire [`THM_MFG_TASKW-1:0] rsc_idx;
  wire [`THM_RSCW-1:0] store_gram_rsc;
  wire [`THM_MFG_SATW-1:0] sat_count;
  wire [`THM_MFG_TASKW-1:0] gr_idx = gram_ptr_reg[1:0];
  wire [`THM_MFG_BANKW-1:0] gr_bank = tbank_reg[gr_idx];
  wire [`THM_MFG_GRAMAW-1:0] gr_index;
  wire [`THM_MFG_TASKW-1:0] head_task;
  wire [2:0] rec_beat;
  wire [`THM_DW-1:0] rec_data;
  wire rec_we = ch_fire && ld_record && (ld_beat_reg == REC_ENTRY_BEATS - 4'd1);
  wire [1:0] rec_bank = ld_start ? tbank_next_reg : tbank_reg[ld_idx];
  // The sign extension of a record entry is not stored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RECW-1:0] rec_entry = s_ch_data[RECW*ld_sub_reg+:RECW];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`THM_TWW-1:0] rec_tw = {rec_entry[RECCW+:`THM_TW], rec_entry[0+:`THM_TW]};
  wire [`THM_MFG_GRAMAW-1:0] rec_index = {ld_beat_reg[`THM_WREC_BEATW-1:0], ld_sub_reg};

  // A failed beat of a whitened Gram record zeroes the whole record, so the
  // Gram transfer of that task sends zeros in place of the bank's entries.
  wire [`THM_GRAMW-1:0] store_gram_data;
  wire [`THM_TW-1:0] store_gram_n0;
  wire [`THM_BEXPW-1:0] store_gram_bexp;
  wire store_gram_cflag;
  wire gram_zero = rec_err_reg[gr_idx];

  assign m_gram_data  = gram_zero ? {`THM_GRAMW{1'b0}} : store_gram_data;
  assign m_gram_n0    = gram_zero ? {`THM_TW{1'b0}} : store_gram_n0;
  assign m_gram_bexp  = gram_zero ? {`THM_BEXPW{1'b0}} : store_gram_bexp;
  assign m_gram_cflag = !gram_zero && store_gram_cflag;
  assign m_gram_rsc   = prec_reg[gr_idx] ? store_gram_rsc : {`THM_RSCW{1'b0}};

  thm_mfg_tstore #(
      .AW  (AW),
      .TAGW(TAGW)
  ) u_tstore (
      .clk         (clk),
      .tag6        (tag6),
      .tag7        (tag7),
      .tag8        (tag8),
      .tag10       (tag10),
      .tag11       (tag11),
      .tag13       (tag13),
      .last6       (last_reg[idx6]),
      .n0_word6    (n0_reg[idx6]),
      .n0_word8    (n0_reg[idx8]),
      .last13      (last13),
      .bank13      (tbank_reg[idx13]),
      .acc_re      (acc_re),
      .comb_re     (comb_re),
      .comb_im     (comb_im),
      .re_push     (re_push),
      .re_word     (re_word),
      .sat_count   (sat_count),
      .gr_idx      (gr_idx),
      .gr_bank     (gr_bank),
      .gr_index    (gr_index),
      .rec_we      (rec_we),
      .rec_idx     (ld_idx),
      .rec_n0      (s_ch_data[`THM_MFG_REC_N0]),
      .rec_bexp    (s_ch_data[`THM_MFG_REC_BEXP]),
      .rec_flag    (s_ch_data[`THM_MFG_REC_FLAG]),
      .ent_we      (wx_t || ld_ent_we),
      .ent_bank    (wx_t ? tbank_reg[wx_idx] : rec_bank),
      .ent_index   (wx_t ? row_offset(wx_row_reg) + {3'd0, wx_ent_reg} : rec_index),
      .ent_data    (wx_t ? s_wx_data[`THM_TWW-1:0] : rec_tw),
      .side_we     (wx_end),
      .side_idx    (wx_idx),
      .side_n0     (s_wx_n0),
      .side_bexp   (s_wx_bexp),
      .side_flag   (s_wx_flag),
      .rd_bank     (tbank_reg[head_task]),
      .rd_idx      (head_task),
      .rd_beat     (rec_beat),
      .rd_last     (last_reg[head_task]),
      .rd_data     (rec_data),
      .m_gram_data (store_gram_data),
      .m_gram_n0   (store_gram_n0),
      .m_gram_bexp (store_gram_bexp),
      .m_gram_cflag(store_gram_cflag),
      .rsc_we      (rsc_we),
      .rsc_idx     (rsc_idx),
      .arr_idx     (arr_idx),
      .arr_rsc     (arr_rsc),
      .m_gram_rsc  (store_gram_rsc)
  );

  // ==========================================================================
  // RE buffer and store
  // ==========================================================================
  wire               wr_done;

  // Record address, segment base plus 4,992 bytes
  wire [        3:0] head_rank = tok_reg[head_task][`THM_TK_RANK];
  wire [        6:0] rec_offset = REC_OFS - ({1'b0, head_rank, 2'b00} + {2'b00, head_rank, 1'b0});
  wire [`THM_AW-1:0] head_mfa = tok_reg[head_task][`THM_TK_MFA];
  wire [`THM_AW-1:0] head_rec_addr = head_mfa + {{(`THM_AW - 13) {1'b0}}, rec_offset, 6'd0};

  thm_mfg_rebuf #(
      .RE_DEPTH(RE_DEPTH)
  ) u_rebuf (
      .clk        (clk),
      .rst_n      (rst_n),
      .re_start   (re_start),
      .re_push    (re_push || rhs_push),
      .re_word    (rhs_push ? rhs_word : re_word),
      .re_task    (rhs_push ? rhs_task : idx13),
      .re_last    (rhs_push ? rhs_last : tag13[T_RLAST]),
      .re_store   (!rhs_push),
      .re_occ     (re_occ),
      .re_inflight(re_inflight),
      .head_task  (head_task),
      .head_ctx   (tok_reg[head_task][`THM_TK_CTX]),
      .head_mfa   (head_mfa),
      .head_irc   (irc_reg[head_task]),
      .head_rec   (head_rec_addr),
      .rec_beat   (rec_beat),
      .rec_data   (rec_data),
      .wr_done    (wr_done),
      .m_seg_valid(m_seg_valid),
      .m_seg_ready(m_seg_ready),
      .m_seg_data (m_seg_data),
      .m_wr_valid (m_wr_valid),
      .m_wr_ready (m_wr_ready),
      .m_wr_addr  (m_wr_addr),
      .m_wr_data  (m_wr_data),
      .m_wr_strb  (m_wr_strb),
      .m_wr_last  (m_wr_last),
      .m_wr_ctx   (m_wr_ctx)
  );

  // ==========================================================================
  // Gram output
  // ==========================================================================
  function [5:0] row_offset;
    input [2:0] row;
    begin
      case (row)
        3'd0:    row_offset = 6'd0;
        3'd1:    row_offset = 6'd7;
        3'd2:    row_offset = 6'd13;
        3'd3:    row_offset = 6'd18;
        3'd4:    row_offset = 6'd22;
        3'd5:    row_offset = 6'd25;
        3'd6:    row_offset = 6'd27;
        default: row_offset = 6'd28;
      endcase
    end
  endfunction

  reg  [2:0] gr_row_reg;
  reg  [2:0] gr_col_reg;

  wire [2:0] gr_last_row = last_reg[gr_idx];
  assign gr_index = row_offset(gr_row_reg) + {3'd0, gr_col_reg};
  wire gram_fire = m_gram_valid && m_gram_ready;

  assign m_gram_valid = tready_reg[gr_idx] && (gram_ptr_reg != arr_ptr_reg);
  assign m_gram_last  = (gr_row_reg == gr_last_row);

  localparam [TKW-1:0] ERR_MASK = {{(TKW - 1) {1'b0}}, 1'b1} << `THM_TK_ERR;

  assign m_gram_tok = (tok_reg[gr_idx] & ~ERR_MASK) | (err_reg[gr_idx] ? ERR_MASK : {TKW{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      gr_row_reg <= 3'd0;
      gr_col_reg <= 3'd0;
    end else if (gram_fire) begin
      if (m_gram_last) begin
        gr_row_reg <= 3'd0;
        gr_col_reg <= 3'd0;
      end else if (gr_col_reg == gr_last_row) begin
        gr_row_reg <= gr_row_reg + 3'd1;
        gr_col_reg <= gr_row_reg + 3'd1;
      end else begin
        gr_col_reg <= gr_col_reg + 3'd1;
      end
    end
  end

  // ==========================================================================
  // Saturation count output
  // ==========================================================================
  wire fsat_fire = m_fsat_valid && m_fsat_ready;

  assign m_fsat_valid = fready_reg[fsat_ptr_reg[1:0]] && (fsat_ptr_reg != alloc_ptr_reg);
  assign m_fsat_data  = fsat_reg[fsat_ptr_reg[1:0]];

  // ==========================================================================
  // Ring bookkeeping
  // ==========================================================================
  wire [1:0] free_idx = free_ptr_reg[1:0];
  wire free_go = (free_ptr_reg != alloc_ptr_reg) && (gram_ptr_reg != free_ptr_reg) &&
                 (fsat_ptr_reg != free_ptr_reg) && wdone_reg[free_idx];
  wire gdone_step = wr_gram && tag13[T_GLAST];
  wire fdone_step = (gdone_step && (fb_reg[idx13] || prec_reg[idx13])) || (wr_filt && tag13[T_RLAST]);

  // Whiten's X~ saturations join the count of its task
  always @(posedge clk) begin
    for (fsat_index = 0; fsat_index < 4; fsat_index = fsat_index + 1) begin
      if (tok_fire && (alloc_idx == fsat_index[1:0])) begin
        fsat_reg[fsat_index] <= 16'd0;
      end else if (wr_filt && (idx13 == fsat_index[1:0])) begin
        fsat_reg[fsat_index] <= fsat_reg[fsat_index] + {13'd0, sat_count};
      end else if (wx_end && (wx_idx == fsat_index[1:0])) begin
        fsat_reg[fsat_index] <= fsat_reg[fsat_index] + {{(16 - `THM_XSATW) {1'b0}}, s_wx_sat};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_reg <= 3'd0;
      load_ptr_reg  <= 3'd0;
      arr_ptr_reg   <= 3'd0;
      tb_ptr_reg    <= 3'd0;
      wx_ptr_reg    <= 3'd0;
      gram_ptr_reg  <= 3'd0;
      fsat_ptr_reg  <= 3'd0;
      free_ptr_reg  <= 3'd0;
      ld_beat_reg   <= 4'd0;
      ld_sub_reg    <= {SUBW{1'b0}};
      err_reg       <= 4'd0;
      rec_err_reg   <= 4'd0;
      fb_reg        <= 4'd0;
      irc_reg       <= 4'd0;
      prec_reg      <= 4'd0;
      rsc_ok_reg    <= 4'd0;
      wdone_reg     <= 4'd0;
      tready_reg    <= 4'd0;
      fready_reg    <= 4'd0;
      xready_reg    <= 4'd0;
      slot_reg      <= 4'd0;
      slot_busy_reg <= 2'd0;
      slot_next_reg <= 1'b0;
      wslot_reg     <= 1'b0;
    end else begin
      if (tok_fire) begin
        alloc_ptr_reg <= alloc_ptr_reg + 3'd1;
      end
      if (ch_fire) begin
        ld_beat_reg <= ch_end ? 4'd0 : ld_beat_reg + 4'd1;
      end
      if (ld_ent_we) begin
        ld_sub_reg <= ld_ent_done ? {SUBW{1'b0}} : ld_sub_reg + {{(SUBW - 1) {1'b0}}, 1'b1};
      end
      if (ch_end) begin
        load_ptr_reg <= load_ptr_reg + 3'd1;
      end
      if (task_done || skip) begin
        arr_ptr_reg <= arr_ptr_reg + 3'd1;
      end
      if (bank_claim) begin
        tb_ptr_reg <= tb_ptr_reg + 3'd1;
      end
      if (wx_end || wx_skip) begin
        wx_ptr_reg <= wx_ptr_reg + 3'd1;
      end

      // Slots, claimed in task order and freed by the end of their task
      wslot_reg <= slot_claim && ld_whiten;
      if (task_done) begin
        slot_busy_reg[slot_reg[arr_idx]] <= 1'b0;
      end
      if (slot_claim) begin
        slot_busy_reg[slot_next_reg] <= 1'b1;
        slot_next_reg                <= !slot_next_reg;
      end
      if (gram_fire && m_gram_last) begin
        gram_ptr_reg <= gram_ptr_reg + 3'd1;
      end
      if (fsat_fire) begin
        fsat_ptr_reg <= fsat_ptr_reg + 3'd1;
      end
      if (free_go) begin
        free_ptr_reg <= free_ptr_reg + 3'd1;
      end

      // Error and store-done flags
      for (flag_index = 0; flag_index < 4; flag_index = flag_index + 1) begin
        if (tok_fire && (alloc_idx == flag_index[1:0])) begin
          fb_reg[flag_index]      <= s_tok_data[`THM_TK_PASS];
          irc_reg[flag_index]     <= s_tok_data[`THM_TK_IRC];
          prec_reg[flag_index]    <= s_tok_data[`THM_TK_PREC];
          rsc_ok_reg[flag_index]  <= 1'b0;
          err_reg[flag_index]     <= s_tok_data[`THM_TK_ERR];
          rec_err_reg[flag_index] <= 1'b0;
          wdone_reg[flag_index]   <= s_tok_data[`THM_TK_PASS] || s_tok_data[`THM_TK_PREC];
          tready_reg[flag_index]  <= 1'b0;
          fready_reg[flag_index]  <= 1'b0;
          xready_reg[flag_index]  <= 1'b0;
        end else begin
          if (slot_claim && (ld_idx == flag_index[1:0])) begin
            slot_reg[flag_index] <= slot_next_reg;
          end
          if ((gdone_step && (idx13 == flag_index[1:0])) || (wx_end && (wx_idx == flag_index[1:0])) ||
              (ch_end && ld_record && (ld_idx == flag_index[1:0]))) begin
            tready_reg[flag_index] <= 1'b1;
          end
          if ((fdone_step && (idx13 == flag_index[1:0])) || (skip && (arr_idx == flag_index[1:0]))) begin
            fready_reg[flag_index] <= 1'b1;
          end
          if (wx_end && (wx_idx == flag_index[1:0])) begin
            xready_reg[flag_index] <= 1'b1;
          end
          if (rsc_we && (rsc_idx == flag_index[1:0])) begin
            rsc_ok_reg[flag_index] <= 1'b1;
          end
          if ((ch_fire && s_ch_err && (ld_idx == flag_index[1:0])) || (s_y_ready && s_y_valid && s_y_err && (arr_idx == flag_index[1:0]))) begin
            err_reg[flag_index] <= 1'b1;
          end
          if (ch_fire && s_ch_err && ld_record && (ld_idx == flag_index[1:0])) begin
            rec_err_reg[flag_index] <= 1'b1;
          end
          if (wr_done && (head_task == flag_index[1:0])) begin
            wdone_reg[flag_index] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
