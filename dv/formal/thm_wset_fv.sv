// ============================================================================
// thm_wset_fv.sv : whitening-set hand-off between LDL and array B
// ============================================================================
// The LDL unit and array B run as built, with four parameter sets. Their
// arithmetic, the covariance banks and Whiten's stores are cut in the
// script, so every result, read word and progress flag they return is free
// in every cycle. COV records, H columns, slot pulses and every ready are
// free inputs.
`include "thm_defs.vh"

module thm_wset_fv (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_gram_valid,
    input logic [          47:0] s_gram_data,
    input logic                  s_gram_last,
    input logic [ `THM_TK_W-1:0] s_gram_tok,
    input logic [          23:0] s_gram_n0,
    input logic [`THM_BEXPW-1:0] s_gram_bexp,
    input logic                  s_gram_cflag,
    input logic                  s_var_valid,
    input logic [         127:0] s_var_data,
    input logic                  s_cov_valid,
    input logic [   `THM_DW-1:0] s_cov_data,
    input logic                  s_cov_err,
    input logic                  s_cov_last,
    input logic                  s_seg_valid,
    input logic [ `THM_REW-1:0]  s_seg_data,
    input logic                  s_hhy_valid,
    input logic                  s_hhy_err,
    input logic                  s_hhy_last,
    input logic                  s_mu_valid,
    input logic [ `THM_REW-1:0]  s_mu_data,
    input logic                  m_tok_ready,
    input logic                  m_x_ready,
    input logic                  s_wh_valid,
    input logic [`THM_HCOLW-1:0] s_wh_data,
    input logic                  s_wh_last,
    input logic                  s_wslot,
    input logic                  m_wx_ready,
    input logic [           7:0] watch
);

  localparam SETS = 4;
  localparam [7:0] LAST_WORD = 8'd136;

  logic                    par_we;
  logic [             1:0] par_set;
  logic [             6:0] par_addr;
  logic [            35:0] par_data;
  logic                    pfree;
  logic                    tok_valid;
  logic                    tok_ready;
  logic [   `THM_SK_W-1:0] tok_data;
  logic                    tok_cflag;
  logic                    wset_we;
  logic [`THM_WSET_IW-1:0] wset_set;
  logic [`THM_WSET_AW-1:0] wset_addr;
  logic [`THM_WSET_DW-1:0] wset_data;
  logic                    wfree;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  thm_ldl #(
      .SETS(SETS)
  ) u_ldl (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_gram_valid(s_gram_valid),
      .s_gram_ready(),
      .s_gram_data (s_gram_data),
      .s_gram_last (s_gram_last),
      .s_gram_tok  (s_gram_tok),
      .s_gram_n0   (s_gram_n0),
      .s_gram_bexp (s_gram_bexp),
      .s_var_valid (s_var_valid),
      .s_var_ready (),
      .s_var_data  (s_var_data),
      .m_par_we    (par_we),
      .m_par_set   (par_set),
      .m_par_addr  (par_addr),
      .m_par_data  (par_data),
      .s_pfree     (pfree),
      .m_tok_valid (tok_valid),
      .m_tok_ready (tok_ready),
      .m_tok_data  (tok_data),
      .s_gram_cflag(s_gram_cflag),
      .s_gram_rsc  ('0),
      .m_tok_cflag (tok_cflag),
      .s_cov_valid (s_cov_valid),
      .s_cov_ready (),
      .s_cov_data  (s_cov_data),
      .s_cov_err   (s_cov_err),
      .s_cov_last  (s_cov_last),
      .m_wset_we   (wset_we),
      .m_wset_set  (wset_set),
      .m_wset_addr (wset_addr),
      .m_wset_data (wset_data),
      .s_wfree     (wfree),
      .m_perf_mul  ()
  );

  thm_sub #(
      .SETS(SETS)
  ) u_sub (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_tok_valid (tok_valid),
      .s_tok_ready (tok_ready),
      .s_tok_data  (tok_data),
      .s_par_we    (par_we),
      .s_par_set   (par_set),
      .s_par_addr  (par_addr),
      .s_par_data  (par_data),
      .m_pfree     (pfree),
      .s_seg_valid (s_seg_valid),
      .s_seg_ready (),
      .s_seg_data  (s_seg_data),
      .s_hhy_valid (s_hhy_valid),
      .s_hhy_ready (),
      .s_hhy_data  ({`THM_DW{1'b0}}),
      .s_hhy_err   (s_hhy_err),
      .s_hhy_last  (s_hhy_last),
      .s_mu_valid  (s_mu_valid),
      .s_mu_ready  (),
      .s_mu_data   (s_mu_data),
      .m_tok_valid (),
      .m_tok_ready (m_tok_ready),
      .m_tok_data  (),
      .m_x_valid   (),
      .m_x_ready   (m_x_ready),
      .m_x_data    (),
      .m_perf_mul  (),
      .m_perf_lanes(),
      .s_wset_we   (wset_we),
      .s_wset_set  (wset_set),
      .s_wset_addr (wset_addr),
      .s_wset_data (wset_data),
      .m_wfree     (wfree),
      .s_wh_valid  (s_wh_valid),
      .s_wh_ready  (),
      .s_wh_data   (s_wh_data),
      .s_wh_last   (s_wh_last),
      .s_wslot     (s_wslot),
      .m_wx_valid  (),
      .m_wx_ready  (m_wx_ready),
      .m_wx_data   (),
      .m_wx_last   (),
      .m_wx_xexp   (),
      .m_wx_sat    (),
      .m_wx_n0     (),
      .m_wx_bexp   (),
      .m_wx_flag   ()
  );

  // --------------------------------------------------------------------------
  // Events of the hand-off
  // --------------------------------------------------------------------------
  wire       take = u_ldl.u_cov.start;
  wire       take_set = u_ldl.u_cov.set_next_reg;
  wire       done = wset_we && wset_addr == LAST_WORD;
  wire       use_start = u_sub.u_whiten.start;
  wire       use_set = u_sub.u_whiten.use_set;
  wire [3:0] read = u_sub.u_whiten.rd_en;

  // --------------------------------------------------------------------------
  // Sets as the chapters give them
  // --------------------------------------------------------------------------
  // A set is the LDL unit's from its take to the write of word 136, then
  // array B's until its release. Whiten uses the sets that array B holds.
  logic       started = 1'b0;
  logic       take_ptr;
  logic       done_ptr;
  logic       use_ptr;
  logic       free_ptr;
  logic [1:0] writing;
  logic [1:0] held;
  logic [1:0] used;
  logic [1:0] seen;
  logic [7:0] watch_word;

  // One word, chosen freely at reset, stands for every word below 136
  always @(posedge clk) begin
    if (!rst_n) begin
      watch_word <= watch;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      started  <= 1'b1;
      take_ptr <= 1'b0;
      done_ptr <= 1'b0;
      use_ptr  <= 1'b0;
      free_ptr <= 1'b0;
      writing  <= 2'b00;
      held     <= 2'b00;
      used     <= 2'b00;
      seen     <= 2'b00;
    end else begin
      if (take) begin
        take_ptr          <= !take_ptr;
        writing[take_set] <= 1'b1;
        seen[take_set]    <= 1'b0;
      end
      if (wset_we && wset_addr == watch_word) begin
        seen[wset_set] <= 1'b1;
      end
      if (done) begin
        done_ptr          <= !done_ptr;
        writing[wset_set] <= 1'b0;
        held[wset_set]    <= 1'b1;
      end
      if (use_start) begin
        use_ptr       <= !use_ptr;
        used[use_set] <= 1'b1;
      end
      if (wfree) begin
        free_ptr       <= !free_ptr;
        held[free_ptr] <= 1'b0;
        used[free_ptr] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  wire [1:0] credit = u_ldl.u_cov.credit_reg;
  wire [2:0] sets_kept = {1'b0, credit} + {2'd0, writing[0]} + {2'd0, writing[1]} +
      {2'd0, held[0]} + {2'd0, held[1]};

  always @(*) begin
    if (started && rst_n) begin
      a_take_free : assert (!take || (take_set == take_ptr && !writing[take_set] && !held[take_set]));
      a_write_taken : assert (!wset_we || (writing[wset_set] && wset_addr <= LAST_WORD));
      a_done_order : assert (!done || wset_set == done_ptr);
      a_done_whole : assert (!done || watch_word >= LAST_WORD || seen[wset_set]);
      a_use_done : assert (!use_start || (use_set == use_ptr && held[use_set] && !used[use_set]));
      a_free_used : assert (!wfree || (held[free_ptr] && used[free_ptr]));
      a_sets_kept : assert (sets_kept == 3'd2);
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      wire read_set = u_sub.u_whiten.rd_addr[bank][6];

      always @(*) begin
        if (started && rst_n) begin
          a_read_used : assert (!read[bank] || (held[read_set] && used[read_set]));
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Invariants for the induction
  // --------------------------------------------------------------------------
  // A running context holds the set it took, the older one the set to be
  // completed next. Its words leave in address order: the L words through
  // the read stage and two registers, then dmR, then the rewrites of a
  // flagged set and word 136. Whiten holds at most one set in use, the
  // oldest, from its start to the release.
  wire [1:0] running;
  wire [7:0] next_word       [2];
  wire [1:0] last_pending;

  genvar ctx;
  generate
    for (ctx = 0; ctx < 2; ctx = ctx + 1) begin : g_ctx
      wire [2:0] state = u_ldl.u_cov.g_ctx[ctx].u_ctx.state_reg;
      wire       set = u_ldl.u_cov.g_ctx[ctx].u_ctx.set_reg;
      wire [2:0] phase = u_ldl.u_cov.g_ctx[ctx].u_ctx.u_words.ws_reg;
      wire [7:0] index = u_ldl.u_cov.g_ctx[ctx].u_ctx.u_words.ws_index_reg;
      wire [7:0] written = u_ldl.u_cov.g_ctx[ctx].u_ctx.u_words.written_reg;
      wire [6:0] out_index = u_ldl.u_cov.g_ctx[ctx].u_ctx.u_words.out_index_reg;
      wire       out_read = u_ldl.u_cov.g_ctx[ctx].u_ctx.u_words.out_read_reg;
      wire [1:0] out_count = u_ldl.u_cov.g_ctx[ctx].u_ctx.u_words.out_count_reg;
      wire [6:0] out_addr = u_ldl.u_cov.g_ctx[ctx].u_ctx.u_words.out_addr_reg;
      wire [6:0] out_head = u_ldl.u_cov.g_ctx[ctx].u_ctx.u_words.out_head_reg;
      wire [6:0] out_addr1 = u_ldl.u_cov.g_ctx[ctx].u_ctx.u_words.out_addr1_reg;
      wire [6:0] l_next = out_index - {6'd0, out_read} - {5'd0, out_count};
      wire       reg_word = wset_we && wset_set == set;

      assign running[ctx] = state == 3'd3;
      assign next_word[ctx] = phase == 3'd0 ? {1'b0, l_next} :
          (phase == 3'd1 ? 8'd120 + index : LAST_WORD);
      assign last_pending[ctx] = running[ctx] && phase == 3'd4;

      always @(*) begin
        if (started && rst_n) begin
          i_state : assert (state <= 3'd4 && phase <= 3'd4);
          i_idle : assert (running[ctx] ||
                           (state == 3'd4 ? phase == 3'd4 :
                            phase == 3'd0 && out_index == 7'd0 && !out_read &&
                            out_count == 2'd0 && written == 8'd0));
          i_owned : assert (!running[ctx] || writing[set]);
          i_out : assert (!running[ctx] || phase != 3'd0 ||
                          (out_index <= 7'd120 && {1'b0, out_count} + {1'b0, out_read} <= 2'd2 &&
                           {1'b0, out_count} + {1'b0, out_read} <= out_index &&
                           (!out_read || out_addr == out_index - 7'd1) &&
                           (out_count == 2'd0 || out_head == l_next) &&
                           (out_count != 2'd2 || out_addr1 == l_next + 7'd1)));
          i_index : assert (!running[ctx] || (phase != 3'd0 || index == 8'd0) &&
                            (phase != 3'd1 || index <= 8'd15) &&
                            (phase != 3'd3 || (index < written && written <= LAST_WORD)) &&
                            written <= LAST_WORD);
          i_last_word : assert (!last_pending[ctx] ||
                                (reg_word && wset_addr == LAST_WORD &&
                                 u_ldl.u_cov.old_ctx_reg == ctx));
          i_seen : assert (!running[ctx] || watch_word >= LAST_WORD ||
                           (seen[set] || (reg_word && wset_addr == watch_word)) ==
                           (watch_word < next_word[ctx]));
        end
      end
    end
  endgenerate

  wire [1:0] run_count = {1'b0, running[0]} + {1'b0, running[1]};
  wire [1:0] write_count = {1'b0, writing[0]} + {1'b0, writing[1]};
  wire [1:0] held_count = {1'b0, held[0]} + {1'b0, held[1]};
  // The older context passes its turn in the cycle after it completes
  wire       old_ctx = u_ldl.u_cov.old_ctx_reg ^
      ((u_ldl.u_cov.old_ctx_reg ? g_ctx[1].state : g_ctx[0].state) == 3'd4);
  wire       old_set = old_ctx ? g_ctx[1].set : g_ctx[0].set;
  wire       reg_ctx = (running[1] && g_ctx[1].set == wset_set);
  wire [2:0] whiten_phase = u_sub.u_whiten.phase;
  wire       reading_phase = whiten_phase == 3'd1 || whiten_phase == 3'd2 || whiten_phase == 3'd3;
  wire       in_use = reading_phase || u_sub.u_whiten.release_set || wfree;
  wire [1:0] ready_expect = held & ~(wfree ? (2'b01 << free_ptr) : 2'b00);

  always @(*) begin
    if (started && rst_n) begin
      i_runs : assert (run_count == write_count &&
                       (run_count != 2'd2 || g_ctx[0].set != g_ctx[1].set) &&
                       (run_count == 2'd0 || (running[old_ctx] && old_set == done_ptr)) &&
                       u_ldl.u_cov.start_ctx_reg == (old_ctx ^ (run_count == 2'd1)));
      i_take_ptr : assert (take_ptr == u_ldl.u_cov.set_next_reg &&
                           take_ptr == (done_ptr ^ (write_count == 2'd1)) &&
                           (writing & held) == 2'b00);
      i_reg : assert (!wset_we || (running[reg_ctx] && (reg_ctx ? g_ctx[1].set : g_ctx[0].set) == wset_set &&
                                   (wset_addr != LAST_WORD || last_pending[reg_ctx])));
      i_done_ptr : assert (done_ptr == (free_ptr ^ (held_count == 2'd1)) &&
                           (held_count != 2'd1 || held[free_ptr]));
      i_ready : assert (u_sub.u_whiten.u_sets.set_ready == ready_expect);
      i_use : assert (use_ptr == u_sub.u_whiten.use_set &&
                      (in_use ? used == (2'b01 << free_ptr) && u_sub.u_whiten.cur_set == free_ptr &&
                                use_ptr == !free_ptr && held[free_ptr] :
                                used == 2'b00 && use_ptr == free_ptr) &&
                      (!reading_phase || !(u_sub.u_whiten.release_set || wfree)) &&
                      !(u_sub.u_whiten.release_set && wfree) &&
                      (!in_use || whiten_phase != 3'd0));
    end
  end

endmodule
