// ============================================================================
// thm_mfg_chk.sv : bound assertions of array A
// ============================================================================
`include "thm_defs.vh"

module thm_mfg_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_tok_valid,
    input logic                  s_tok_ready,
    input logic [ `THM_TK_W-1:0] s_tok_data,
    input logic                  s_ch_valid,
    input logic                  s_ch_ready,
    input logic [   `THM_DW-1:0] s_ch_data,
    input logic                  s_ch_err,
    input logic                  s_ch_last,
    input logic                  s_y_valid,
    input logic                  s_y_ready,
    input logic [   `THM_DW-1:0] s_y_data,
    input logic                  s_y_err,
    input logic                  s_y_last,
    input logic                  m_gram_valid,
    input logic                  m_gram_ready,
    input logic [    `THM_GRAMW-1:0] m_gram_data,
    input logic                  m_gram_last,
    input logic [ `THM_TK_W-1:0] m_gram_tok,
    input logic [   `THM_TW-1:0] m_gram_n0,
    input logic [    `THM_BEXPW-1:0] m_gram_bexp,
    input logic                  m_gram_cflag,
    input logic [ `THM_RSCW-1:0] m_gram_rsc,
    input logic                  m_seg_valid,
    input logic                  m_seg_ready,
    input logic [  `THM_REW-1:0] m_seg_data,
    input logic                  m_wr_valid,
    input logic                  m_wr_ready,
    input logic [   `THM_AW-1:0] m_wr_addr,
    input logic [   `THM_DW-1:0] m_wr_data,
    input logic [   `THM_SW-1:0] m_wr_strb,
    input logic                  m_wr_last,
    input logic [     `THM_CTXW-1:0] m_wr_ctx,
    input logic                  m_fsat_valid,
    input logic                  m_fsat_ready,
    input logic [     `THM_SATW-1:0] m_fsat_data,
    input logic [ `THM_MFG_MULW-1:0] m_perf_mul,
    input logic [`THM_MFG_BUSYW-1:0] m_perf_lanes,
    input logic                  m_wh_valid,
    input logic                  m_wh_ready,
    input logic [`THM_HCOLW-1:0] m_wh_data,
    input logic                  m_wh_last,
    input logic                  m_wslot,
    input logic                  s_wx_valid,
    input logic                  s_wx_ready,
    input logic [`THM_HCOLW-1:0] s_wx_data,
    input logic                  s_wx_last,
    input logic [`THM_XEXPW-1:0] s_wx_xexp,
    input logic [`THM_XSATW-1:0] s_wx_sat,
    input logic [   `THM_TW-1:0] s_wx_n0,
    input logic [`THM_BEXPW-1:0] s_wx_bexp,
    input logic                  s_wx_flag,
    // internal taps
    input logic                  chk_ch_end,
    input logic [`THM_MFG_REOCCW-1:0] chk_re_occ,
    input logic [`THM_MFG_REOCCW-1:0] chk_inflight,
    input logic                  chk_re_push,
    input logic [           2:0] chk_alloc_ptr,
    input logic [           2:0] chk_load_ptr,
    input logic [           2:0] chk_arr_ptr,
    input logic [           2:0] chk_gram_ptr,
    input logic [           2:0] chk_free_ptr,
    input logic [           2:0] chk_tb_ptr,
    input logic [           2:0] chk_wx_ptr,
    input logic                  chk_gram_start,
    input logic                  chk_slot_claim,
    input logic                  chk_slot_free,
    input logic [           7:0] chk_lane_valid,
    input logic                  chk_wx_end,
    input logic                  chk_skip,
    input logic                  chk_slot_next,
    input logic [           3:0] chk_slot,
    input logic [           1:0] chk_slot_busy,
    input logic [           1:0] chk_ld_idx,
    input logic                  chk_ld_whiten,
    input logic                  chk_ld_h,
    input logic [           2:0] chk_ld_col,
    input logic                  chk_wx_x,
    input logic [           2:0] chk_wx_col,
    input logic                  chk_task_done,
    input logic                  chk_rhs_read,
    input logic                  chk_rhs_push,
    input logic [  `THM_REW-1:0] chk_rhs_word,
    input logic                  chk_ld_waits
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  localparam int TKW = `THM_TK_W;
  localparam logic [TKW-1:0] ERR_MASK = TKW'(1) << `THM_TK_ERR;

  wire tok_fire = s_tok_valid && s_tok_ready;
  wire ch_fire = s_ch_valid && s_ch_ready;
  wire gram_fire = m_gram_valid && m_gram_ready;
  wire fsat_fire = m_fsat_valid && m_fsat_ready;

  // --------------------------------------------------------------------------
  // Handshake stability
  // --------------------------------------------------------------------------
  a_tok_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    s_tok_valid && !s_tok_ready |=> s_tok_valid && $stable(
      s_tok_data
  ));
  a_ch_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    s_ch_valid && !s_ch_ready |=> s_ch_valid && $stable(
      {s_ch_data, s_ch_err, s_ch_last}
  ));
  a_y_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    s_y_valid && !s_y_ready |=> s_y_valid && $stable(
      {s_y_data, s_y_err, s_y_last}
  ));
  a_gram_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_gram_valid && !m_gram_ready |=> m_gram_valid &&
      $stable(
      {m_gram_data, m_gram_last, m_gram_tok, m_gram_n0, m_gram_bexp, m_gram_rsc}
  ));
  a_seg_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_seg_valid && !m_seg_ready |=> m_seg_valid && $stable(
      m_seg_data
  ));
  a_wr_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_wr_valid && !m_wr_ready |=> m_wr_valid &&
      $stable(
      {m_wr_addr, m_wr_data, m_wr_strb, m_wr_last, m_wr_ctx}
  ));
  a_wh_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_wh_valid && !m_wh_ready |=> m_wh_valid && $stable(
      {m_wh_data, m_wh_last}
  ));
  a_wx_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    s_wx_valid && !s_wx_ready |=> s_wx_valid && $stable(
      {s_wx_data, s_wx_last}
  ));
  logic in_wx;

  always_ff @(posedge clk) begin
    if (!rst_n) in_wx <= 1'b0;
    else if (s_wx_valid && s_wx_ready) in_wx <= !s_wx_last;
  end

  a_wx_side :
  assert property (@(posedge clk) disable iff (in_reset)
    in_wx || (s_wx_valid && !s_wx_ready) |=> $stable(
      {s_wx_xexp, s_wx_sat, s_wx_n0, s_wx_bexp, s_wx_flag}
  ));
  a_fsat_stable :
  assert property (@(posedge clk) disable iff (in_reset)
    m_fsat_valid && !m_fsat_ready |=> m_fsat_valid && $stable(
      m_fsat_data
  ));

  // --------------------------------------------------------------------------
  // Beat shapes
  // --------------------------------------------------------------------------
  a_ch_last :
  assert property (@(posedge clk) disable iff (in_reset) ch_fire |-> s_ch_last == chk_ch_end);
  a_wh_last :
  assert property (@(posedge clk) disable iff (in_reset)
    m_wh_valid && m_wh_ready |-> m_wh_last == chk_ch_end && ch_fire);
  a_wx_last :
  assert property (@(posedge clk) disable iff (in_reset)
    s_wx_valid && s_wx_ready |-> s_wx_last == chk_wx_end);
  a_wr_aligned :
  assert property (@(posedge clk) disable iff (in_reset) m_wr_valid |-> m_wr_addr[5:0] == 6'd0);
  a_wr_strb :
  assert property (@(posedge clk) disable iff (in_reset)
    m_wr_valid |-> m_wr_strb == '1 || (m_wr_strb == {32'd0, {32{1'b1}}} && m_wr_last));
  a_perf :
  assert property (@(posedge clk) disable iff (in_reset)
    m_perf_mul == 8'(3 * m_perf_lanes) && m_perf_lanes <= 6'd32);

  // --------------------------------------------------------------------------
  // RE buffer
  // --------------------------------------------------------------------------
  a_re_room :
  assert property (@(posedge clk) disable iff (in_reset) 5'(chk_re_occ) + 5'(chk_inflight) <= 5'd8);
  a_re_push :
  assert property (@(posedge clk) disable iff (in_reset)
    chk_re_push |-> chk_re_occ < 4'd8 && chk_inflight != 4'd0);

  // The right-hand sides are formed without saturation, which their scale
  // makes unreachable: every component lies within 2^14 in magnitude.
  function automatic bit rhs_in_range(input logic [`THM_REW-1:0] word);
    for (int part = 0; part < 2 * `THM_NL; part++) begin
      if ($signed(word[16*part+:16]) > 16'sd16384 || $signed(word[16*part+:16]) < -16'sd16384) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_rhs_range :
  assert property (@(posedge clk) disable iff (in_reset) chk_rhs_push |-> rhs_in_range(chk_rhs_word));

  // --------------------------------------------------------------------------
  // Task ring, channel banks and T~ banks
  // --------------------------------------------------------------------------
  wire [2:0] used = chk_alloc_ptr - chk_free_ptr;
  wire [2:0] loaded = chk_load_ptr - chk_free_ptr;
  wire [2:0] issued = chk_arr_ptr - chk_free_ptr;
  wire [2:0] sent = chk_gram_ptr - chk_free_ptr;

  a_ring_order :
  assert property (@(posedge clk) disable iff (in_reset)
    used <= 3'd4 && loaded <= used && issued <= loaded && sent <= issued);
  a_gram_banks :
  assert property (@(posedge clk) disable iff (in_reset) 3'(chk_arr_ptr - chk_gram_ptr) <= 3'd3);

  // Slots and T~ banks are claimed in task order, never past their count
  wire [2:0] claimed = chk_tb_ptr - chk_free_ptr;
  wire [2:0] whitened = chk_wx_ptr - chk_free_ptr;

  a_slot_claim :
  assert property (@(posedge clk) disable iff (in_reset) chk_slot_claim |-> chk_slot_free);
  a_bank_order :
  assert property (@(posedge clk) disable iff (in_reset) chk_gram_start |-> chk_tb_ptr == chk_arr_ptr);
  a_bank_count :
  assert property (@(posedge clk) disable iff (in_reset)
    3'(chk_tb_ptr - chk_gram_ptr) <= 3'd3 && claimed <= used && sent <= claimed);
  a_whiten_order :
  assert property (@(posedge clk) disable iff (in_reset) whitened <= loaded);
  a_skip_issue :
  assert property (@(posedge clk) disable iff (in_reset) chk_skip |-> chk_lane_valid == 8'd0);

  // --------------------------------------------------------------------------
  // Task slots
  // --------------------------------------------------------------------------
  // A slot is held from its claim by the first channel beat of its task
  // until array A issues the task's last operation, and its busy bit clears
  // only then. It takes H or X~ of its own task only, before the task's
  // first operation, which finds every column of its layers written.
  // m_wslot follows the claim of an IRC first-pass task by one cycle, and
  // the pulses given less the X~ returned count the IRC slots that wait for
  // X~.
  logic [2:0] slot_last   [4];
  logic       slot_claim_ptr;
  logic       slot_free_ptr;
  logic [1:0] slot_held;
  logic [1:0] slot_owner  [2];
  logic [1:0] slot_whiten;
  logic [1:0] slot_read;
  logic [7:0] slot_h_cols [2];
  logic [7:0] slot_x_cols [2];
  logic [1:0] slot_x_in;
  logic [1:0] slot_given;
  logic [1:0] slot_claims;

  wire [1:0] wx_idx = chk_wx_ptr[1:0];
  wire [1:0] arr_idx = chk_arr_ptr[1:0];
  wire       h_slot = chk_slot[chk_ld_idx];
  wire       x_slot = chk_slot[wx_idx];
  wire       arr_slot = chk_slot[arr_idx];
  wire       slot_reads = |chk_lane_valid || chk_rhs_read;
  wire       x_last = chk_wx_x && chk_wx_col == slot_last[wx_idx];
  wire [7:0] arr_cols = 8'hff >> (3'd7 - slot_last[arr_idx]);
  wire [1:0] x_waiting = slot_held & slot_whiten & ~slot_x_in;
  wire [1:0] slot_done_mask = chk_task_done ? 2'b01 << arr_slot : 2'b00;

  always_ff @(posedge clk) begin
    if (tok_fire) begin
      slot_last[chk_alloc_ptr[1:0]] <= 3'(s_tok_data[`THM_TK_NL] - 4'd1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_claim_ptr <= 1'b0;
      slot_free_ptr  <= 1'b0;
      slot_held      <= '0;
      slot_read      <= '0;
      slot_x_in      <= '0;
      slot_given     <= 2'd0;
      slot_claims    <= 2'd0;
    end else begin
      slot_given <= slot_given + 2'(m_wslot) - 2'(x_last);
      if (chk_slot_claim) begin
        slot_claim_ptr              <= !slot_claim_ptr;
        slot_held[slot_claim_ptr]   <= 1'b1;
        slot_owner[slot_claim_ptr]  <= chk_ld_idx;
        slot_whiten[slot_claim_ptr] <= chk_ld_whiten;
        slot_read[slot_claim_ptr]   <= 1'b0;
        slot_h_cols[slot_claim_ptr] <= 8'd0;
        slot_x_cols[slot_claim_ptr] <= 8'd0;
        slot_x_in[slot_claim_ptr]   <= 1'b0;
        if (slot_claims != 2'd3) slot_claims <= slot_claims + 2'd1;
      end
      if (chk_ld_h) slot_h_cols[h_slot][chk_ld_col] <= 1'b1;
      if (chk_wx_x) slot_x_cols[x_slot][chk_wx_col] <= 1'b1;
      if (x_last) slot_x_in[x_slot] <= 1'b1;
      if (slot_reads) slot_read[arr_slot] <= 1'b1;
      if (chk_task_done) begin
        slot_held[slot_free_ptr] <= 1'b0;
        slot_free_ptr            <= !slot_free_ptr;
      end
    end
  end

  a_slot_claim_turn :
  assert property (@(posedge clk) disable iff (in_reset)
    chk_slot_claim |-> !slot_held[slot_claim_ptr] && chk_slot_next == slot_claim_ptr);
  a_slot_h_write :
  assert property (@(posedge clk) disable iff (in_reset)
    chk_ld_h |-> slot_held[h_slot] && slot_owner[h_slot] == chk_ld_idx && !slot_whiten[h_slot] &&
      !slot_read[h_slot] && chk_ld_col <= slot_last[chk_ld_idx]);
  a_slot_x_write :
  assert property (@(posedge clk) disable iff (in_reset)
    chk_wx_x |-> slot_held[x_slot] && slot_owner[x_slot] == wx_idx && slot_whiten[x_slot] &&
      !slot_read[x_slot] && chk_wx_col <= slot_last[wx_idx]);
  a_slot_read_filled :
  assert property (@(posedge clk) disable iff (in_reset)
    slot_reads |-> slot_held[arr_slot] && slot_owner[arr_slot] == arr_idx &&
      (slot_whiten[arr_slot] ?
        (slot_x_cols[arr_slot] & arr_cols) == arr_cols && slot_h_cols[arr_slot] == 8'd0 :
        (slot_h_cols[arr_slot] & arr_cols) == arr_cols && slot_x_cols[arr_slot] == 8'd0));
  a_slot_release_turn :
  assert property (@(posedge clk) disable iff (in_reset)
    chk_task_done |-> arr_slot == slot_free_ptr && slot_held[slot_free_ptr] &&
      slot_owner[slot_free_ptr] == arr_idx);
  // The busy bits clear in a reset without a task, and the reset flag has
  // already fallen when the check of the cycle after a short reset runs, so
  // that cycle is left out by hand.
  a_slot_busy_clear :
  assert property (@(posedge clk) disable iff (in_reset)
    !$past(in_reset) |-> ($past(chk_slot_busy) & ~chk_slot_busy & ~$past(slot_done_mask)) == 2'b00);
  a_wslot_claim :
  assert property (@(posedge clk) disable iff (in_reset)
    chk_slot_claim && chk_ld_whiten |=> m_wslot);
  a_wslot_only :
  assert property (@(posedge clk) disable iff (in_reset)
    m_wslot |-> $past(chk_slot_claim && chk_ld_whiten));
  a_wslot_count :
  assert property (@(posedge clk) disable iff (in_reset)
    3'(slot_given) + 3'($past(chk_slot_claim && chk_ld_whiten)) ==
      3'(x_waiting[0]) + 3'(x_waiting[1]));

  c_slot_both_held :
  cover property (@(posedge clk) disable iff (in_reset) slot_held == 2'b11);
  c_slot_claim_held_back :
  cover property (@(posedge clk) disable iff (in_reset) chk_ld_waits && slot_held[slot_claim_ptr]);
  c_slot_wrap :
  cover property (@(posedge clk) disable iff (in_reset) chk_slot_claim && slot_claims == 2'd2);
  c_wslot_two :
  cover property (@(posedge clk) disable iff (in_reset) slot_given == 2'd2);
  c_slot_x_read :
  cover property (@(posedge clk) disable iff (in_reset) slot_reads && slot_whiten[arr_slot]);

  // --------------------------------------------------------------------------
  // One Gram transfer and one saturation beat per token, in order
  // --------------------------------------------------------------------------
  logic [TKW-1:0] tok_q      [8];
  logic [    3:0] tok_count;
  logic [    3:0] gram_count;
  logic [    3:0] fsat_count;
  logic           in_gram;
  logic [TKW-1:0] held_tok;
  logic [   35:0] held_side;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tok_count  <= '0;
      gram_count <= '0;
      fsat_count <= '0;
      in_gram    <= 1'b0;
    end else begin
      if (tok_fire) begin
        tok_q[tok_count[2:0]] <= s_tok_data;
        tok_count             <= tok_count + 4'd1;
      end
      if (gram_fire && m_gram_last) begin
        gram_count <= gram_count + 4'd1;
      end
      if (fsat_fire) begin
        fsat_count <= fsat_count + 4'd1;
      end
      if (gram_fire) begin
        in_gram   <= !m_gram_last;
        held_tok  <= m_gram_tok;
        held_side <= {m_gram_n0, m_gram_bexp, m_gram_cflag, m_gram_rsc};
      end
    end
  end

  a_gram_order :
  assert property (@(posedge clk) disable iff (in_reset)
    m_gram_valid |-> gram_count != tok_count &&
      (m_gram_tok & ~ERR_MASK) == (tok_q[gram_count[2:0]] & ~ERR_MASK));
  a_gram_err :
  assert property (@(posedge clk) disable iff (in_reset)
    m_gram_valid && tok_q[gram_count[2:0]][`THM_TK_ERR] |-> m_gram_tok[`THM_TK_ERR]);
  a_gram_side :
  assert property (@(posedge clk) disable iff (in_reset)
    m_gram_valid && in_gram |-> m_gram_tok == held_tok &&
      {m_gram_n0, m_gram_bexp, m_gram_cflag, m_gram_rsc} == held_side);
  // RSC lies in -4 to 13 on a precoder task and is zero on any other
  a_gram_rsc :
  assert property (@(posedge clk) disable iff (in_reset)
    m_gram_valid |-> m_gram_tok[`THM_TK_PREC] ?
      $signed(m_gram_rsc) >= -5'sd4 && $signed(m_gram_rsc) <= 5'sd13 : m_gram_rsc == '0);
  a_fsat_order :
  assert property (@(posedge clk) disable iff (in_reset) m_fsat_valid |-> fsat_count != tok_count);
  a_tok_room :
  assert property (@(posedge clk) disable iff (in_reset)
    4'(tok_count - gram_count) <= 4'd4 && 4'(tok_count - fsat_count) <= 4'd4);

endmodule

bind thm_mfg thm_mfg_chk u_mfg_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_tok_valid  (s_tok_valid),
    .s_tok_ready  (s_tok_ready),
    .s_tok_data   (s_tok_data),
    .s_ch_valid   (s_ch_valid),
    .s_ch_ready   (s_ch_ready),
    .s_ch_data    (s_ch_data),
    .s_ch_err     (s_ch_err),
    .s_ch_last    (s_ch_last),
    .s_y_valid    (s_y_valid),
    .s_y_ready    (s_y_ready),
    .s_y_data     (s_y_data),
    .s_y_err      (s_y_err),
    .s_y_last     (s_y_last),
    .m_gram_valid (m_gram_valid),
    .m_gram_ready (m_gram_ready),
    .m_gram_data  (m_gram_data),
    .m_gram_last  (m_gram_last),
    .m_gram_tok   (m_gram_tok),
    .m_gram_n0    (m_gram_n0),
    .m_gram_bexp  (m_gram_bexp),
    .m_gram_cflag (m_gram_cflag),
    .m_gram_rsc   (m_gram_rsc),
    .m_seg_valid  (m_seg_valid),
    .m_seg_ready  (m_seg_ready),
    .m_seg_data   (m_seg_data),
    .m_wr_valid   (m_wr_valid),
    .m_wr_ready   (m_wr_ready),
    .m_wr_addr    (m_wr_addr),
    .m_wr_data    (m_wr_data),
    .m_wr_strb    (m_wr_strb),
    .m_wr_last    (m_wr_last),
    .m_wr_ctx     (m_wr_ctx),
    .m_fsat_valid (m_fsat_valid),
    .m_fsat_ready (m_fsat_ready),
    .m_fsat_data  (m_fsat_data),
    .m_perf_mul   (m_perf_mul),
    .m_perf_lanes (m_perf_lanes),
    .m_wh_valid   (m_wh_valid),
    .m_wh_ready   (m_wh_ready),
    .m_wh_data    (m_wh_data),
    .m_wh_last    (m_wh_last),
    .m_wslot      (m_wslot),
    .s_wx_valid   (s_wx_valid),
    .s_wx_ready   (s_wx_ready),
    .s_wx_data    (s_wx_data),
    .s_wx_last    (s_wx_last),
    .s_wx_xexp    (s_wx_xexp),
    .s_wx_sat     (s_wx_sat),
    .s_wx_n0      (s_wx_n0),
    .s_wx_bexp    (s_wx_bexp),
    .s_wx_flag    (s_wx_flag),
    .chk_ch_end   (ch_end),
    .chk_re_occ   (re_occ),
    .chk_inflight (re_inflight),
    .chk_re_push  (re_push || rhs_push),
    .chk_alloc_ptr(alloc_ptr_reg),
    .chk_load_ptr (load_ptr_reg),
    .chk_arr_ptr  (arr_ptr_reg),
    .chk_gram_ptr (gram_ptr_reg),
    .chk_free_ptr (free_ptr_reg),
    .chk_tb_ptr   (tb_ptr_reg),
    .chk_wx_ptr   (wx_ptr_reg),
    .chk_gram_start(gram_start),
    .chk_slot_claim(slot_claim),
    .chk_slot_free(!slot_busy_reg[slot_next_reg]),
    .chk_lane_valid(u_issue.lane_valid),
    .chk_wx_end   (wx_end),
    .chk_skip     (skip),
    .chk_slot_next(slot_next_reg),
    .chk_slot     (slot_reg),
    .chk_slot_busy(slot_busy_reg),
    .chk_ld_idx   (ld_idx),
    .chk_ld_whiten(ld_whiten),
    .chk_ld_h     (ld_h),
    .chk_ld_col   (ld_col),
    .chk_wx_x     (wx_x),
    .chk_wx_col   (wx_col_reg),
    .chk_task_done(task_done),
    .chk_rhs_read (u_issue.rhs_issue),
    .chk_rhs_push (rhs_push),
    .chk_rhs_word (rhs_word),
    .chk_ld_waits (ld_start && s_ch_valid && load_ptr_reg != alloc_ptr_reg && !ld_record)
);

// ============================================================================
// Register slice: order, registered ready and no bubble
// ============================================================================
module thm_skid_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  // Reference copy of the two entries
  logic [WIDTH-1:0] expect_q[2];
  logic [      1:0] in_count;
  logic [      1:0] out_count;

  wire  [      1:0] held = in_count - out_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count  <= '0;
      out_count <= '0;
    end else begin
      if (s_valid && s_ready) begin
        expect_q[in_count[0]] <= s_data;
        in_count <= in_count + 2'd1;
      end
      if (m_valid && m_ready) begin
        out_count <= out_count + 2'd1;
      end
    end
  end

  a_skid_held :
  assert property (@(posedge clk) disable iff (in_reset) held <= 2'd2);
  a_skid_ready_registered :
  assert property (@(posedge clk) disable iff (in_reset) s_ready == (held != 2'd2));
  a_skid_no_bubble :
  assert property (@(posedge clk) disable iff (in_reset) m_valid == (held != 2'd0));
  // Case equality, because a word may carry unknown bits
  a_skid_order :
  assert property (@(posedge clk) disable iff (in_reset) m_valid |-> m_data === expect_q[out_count[0]]);

endmodule

bind thm_skid thm_skid_chk #(
    .WIDTH(WIDTH)
) u_skid_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data)
);
