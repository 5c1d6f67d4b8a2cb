// ============================================================================
// thm_ldl_chk.sv : LDL unit assertions
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_chk #(
    parameter int SETS = 3
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_gram_valid,
    input logic                      s_gram_ready,
    input logic [    `THM_GRAMW-1:0] s_gram_data,
    input logic                      s_gram_last,
    input logic [     `THM_TK_W-1:0] s_gram_tok,
    input logic [       `THM_TW-1:0] s_gram_n0,
    input logic [    `THM_BEXPW-1:0] s_gram_bexp,
    input logic [     `THM_RSCW-1:0] s_gram_rsc,
    input logic                      s_var_valid,
    input logic                      s_var_ready,
    input logic [    `THM_VARSW-1:0] s_var_data,
    input logic                      m_par_we,
    input logic [    `THM_PSETW-1:0] m_par_set,
    input logic                      s_pfree,
    input logic [               2:0] set_credit,
    input logic                      set_held,
    input logic                      tail_active,
    input logic                      m_tok_valid,
    input logic                      m_tok_ready,
    input logic [     `THM_SK_W-1:0] m_tok_data,
    input logic                      handoff,
    input logic [`THM_LDL_LANES-1:0] lane_done,
    input logic [  `THM_LDL_OPW-1:0] lane0_kind,
    input logic [  `THM_LDL_OPW-1:0] lane1_kind,
    input logic [               5:0] lane0_entry,
    input logic [               5:0] lane1_entry,
    input logic                      late,
    input logic [ `THM_LDL_LOWS-1:0] tq_valid,
    input logic [              60:0] lane0_re,
    input logic [              60:0] lane1_re
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  localparam logic [3:0] OP_D = 4'd1;
  localparam logic [3:0] OP_Q = 4'd4;
  // a pivot below 2^-11 in s9.19, on the accumulator before its 19-bit shift
  localparam logic signed [60:0] PIVOT_MIN = 61'sd256 <<< 19;

  // --------------------------------------------------------------------------
  // Handshake stability
  // --------------------------------------------------------------------------
  gram_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      s_gram_valid && !s_gram_ready |=> s_gram_valid && $stable(
      s_gram_data
  ) && $stable(
      s_gram_last
  ) && $stable(
      s_gram_tok
  ) && $stable(
      s_gram_n0
  ) && $stable(
      s_gram_bexp
  ) && $stable(
      s_gram_rsc
  ));

  var_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      s_var_valid && !s_var_ready |=> s_var_valid && $stable(
      s_var_data
  ));

  tok_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      m_tok_valid && !m_tok_ready |=> m_tok_valid && $stable(
      m_tok_data
  ));

  // --------------------------------------------------------------------------
  // Parameter sets
  // --------------------------------------------------------------------------
  // Tokens name the sets round robin, and array B releases them in the same
  // order. in_use marks the sets that array B holds, and no write may reach
  // one of them.
  localparam logic [1:0] SET_LAST = 2'(SETS - 1);

  logic [     1:0] token_set;
  logic [     1:0] release_set;
  logic [SETS-1:0] in_use;
  logic [     2:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_set   <= 2'd0;
      release_set <= 2'd0;
      in_use      <= '0;
      held        <= 3'd0;
    end else begin
      if (m_tok_valid && m_tok_ready) begin
        token_set <= (token_set == SET_LAST) ? 2'd0 : token_set + 2'd1;
      end
      if (s_pfree) begin
        release_set <= (release_set == SET_LAST) ? 2'd0 : release_set + 2'd1;
      end
      in_use <= (in_use | ((m_tok_valid && m_tok_ready) ? (SETS'(1) << token_set) : '0)) &
          ~(s_pfree ? (SETS'(1) << release_set) : '0);
      held <= held + {2'b00, m_tok_valid && m_tok_ready} - {2'b00, s_pfree};
    end
  end

  set_free :
  assert property (@(posedge clk) disable iff (in_reset) m_par_we |-> !in_use[m_par_set]);

  set_index :
  assert property (@(posedge clk) disable iff (in_reset) m_par_we |-> 32'(m_par_set) < SETS);

  token_order :
  assert property (@(posedge clk) disable iff (in_reset)
      m_tok_valid |-> m_tok_data[`THM_SK_PSET] == token_set);

  pfree_bound :
  assert property (@(posedge clk) disable iff (in_reset) s_pfree |-> held != 3'd0);

  // Every set is a credit, Factor's, the tail's or array B's
  sets_kept :
  assert property (@(posedge clk) disable iff (in_reset)
      32'(set_credit) + 32'(set_held) + 32'(tail_active) + $countones(in_use) == SETS)
  else $error("%0d credits, %0d held, %0d in the tail, %0d in array B", set_credit, set_held,
              tail_active, $countones(in_use));

  // --------------------------------------------------------------------------
  // Pivot invariant
  // --------------------------------------------------------------------------
  // Tracks the pivots of the task being factored, independently of the
  // unit's own flag logic, and hands the result on with the task.
  logic pivot_new;
  logic factor_low;
  logic tail_low;

  assign pivot_new = (lane_done[0] && lane0_kind == OP_D && $signed(
      lane0_re
  ) < PIVOT_MIN) || (lane_done[1] && lane1_kind == OP_D && $signed(
      lane1_re
  ) < PIVOT_MIN);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      factor_low <= 1'b0;
      tail_low   <= 1'b0;
    end else if (handoff) begin
      factor_low <= 1'b0;
      tail_low   <= factor_low || pivot_new;
    end else if (pivot_new) begin
      factor_low <= 1'b1;
    end
  end

  pivot_flagged :
  assert property (@(posedge clk) disable iff (in_reset)
      m_tok_valid && tail_low |-> m_tok_data[`THM_SK_FLAG]);

  // --------------------------------------------------------------------------
  // Late q entries
  // --------------------------------------------------------------------------
  // A q entry that lands in the four cycles after the hand-off belongs to
  // the task in the tail and fills one of its missing entries.
  function automatic logic [4:0] low_index(logic [2:0] row, logic [2:0] col);
    return 5'(row * (row - 1) / 2) + 5'(col);
  endfunction

  late_q_lane0 :
  assert property (@(posedge clk) disable iff (in_reset)
      late && lane_done[0] && lane0_kind == OP_Q |-> !tq_valid[low_index(
      lane0_entry[5:3], lane0_entry[2:0]
  )]);

  late_q_lane1 :
  assert property (@(posedge clk) disable iff (in_reset)
      late && lane_done[1] && lane1_kind == OP_Q |-> !tq_valid[low_index(
      lane1_entry[5:3], lane1_entry[2:0]
  )]);

  flagged_silent :
  assert property (@(posedge clk) disable iff (in_reset)
      m_tok_valid && m_tok_data[`THM_SK_FLAG] |-> m_tok_data[`THM_SK_DB] == '0
      && m_tok_data[`THM_SK_SINRM] == '0 && m_tok_data[`THM_SK_SINRE] == '0);

  // A precoder token carries f_k in SINRE alone, and only a precoder token
  // carries RSC
  precoder_fields :
  assert property (@(posedge clk) disable iff (in_reset)
      m_tok_valid |-> (m_tok_data[`THM_TK_PREC] ?
      m_tok_data[`THM_SK_DB] == '0 && m_tok_data[`THM_SK_SINRM] == '0 :
      m_tok_data[`THM_SK_RSC] == '0));

endmodule

bind thm_ldl thm_ldl_chk #(
    .SETS(SETS)
) u_ldl_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_gram_valid(s_gram_valid),
    .s_gram_ready(s_gram_ready),
    .s_gram_data (s_gram_data),
    .s_gram_last (s_gram_last),
    .s_gram_tok  (s_gram_tok),
    .s_gram_n0   (s_gram_n0),
    .s_gram_bexp (s_gram_bexp),
    .s_gram_rsc  (s_gram_rsc),
    .s_var_valid (s_var_valid),
    .s_var_ready (s_var_ready),
    .s_var_data  (s_var_data),
    .m_par_we    (m_par_we),
    .m_par_set   (m_par_set),
    .s_pfree     (s_pfree),
    .set_credit  (u_out.u_pset.credit_reg),
    .set_held    (u_out.u_pset.held_reg),
    .tail_active (t_active_reg),
    .m_tok_valid (m_tok_valid),
    .m_tok_ready (m_tok_ready),
    .m_tok_data  (m_tok_data),
    .handoff     (handoff),
    .lane_done   (lane_done),
    .lane0_kind  (lane0_tag[9:6]),
    .lane1_kind  (lane1_tag[9:6]),
    .lane0_entry (lane0_tag[5:0]),
    .lane1_entry (lane1_tag[5:0]),
    .late        (late),
    .tq_valid    (tq_valid),
    .lane0_re    (lane0_re),
    .lane1_re    (lane1_re)
);

// ============================================================================
// q of the tail
// ============================================================================
module thm_ldl_q_chk (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         handoff,
    input logic                         tail_active,
    input logic [         `THM_NLW-1:0] tail_nl,
    input logic [          `THM_NL-1:0] s_valid,
    input logic [   `THM_LDL_LANES-1:0] lane_issue,
    input logic [ `THM_LDL_LANES*4-1:0] lane_kind,
    input logic [ `THM_LDL_LANES*3-1:0] lane_row,
    input logic [ `THM_LDL_LANES*3-1:0] lane_cidx,
    input logic [ `THM_LDL_LANES*3-1:0] lane_beat,
    input logic [   `THM_LDL_LANES-1:0] lane_zero,
    input logic [   `THM_LDL_LANES-1:0] lane_done,
    input logic [                  9:0] lane0_tag,
    input logic [                  9:0] lane1_tag
);

  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  localparam logic [3:0] OP_Q = 4'd4;
  localparam logic [3:0] OP_S = 4'd6;
  localparam int LANES = `THM_LDL_LANES;

  function automatic logic [4:0] low_index(logic [2:0] row, logic [2:0] col);
    return 5'(row * (row - 1) / 2) + 5'(col);
  endfunction

  // Tasks are numbered at the hand-off. A q operation belongs to the task in
  // the factor context when it issues, and its entry takes that number when
  // the result lands, which may be after the hand-off.
  logic [          7:0] factor_task;
  logic [          7:0] issue_task    [32];
  logic [          7:0] entry_task    [32];
  logic [         31:0] entry_written;

  wire  [          7:0] tail_task = factor_task - 8'd1;
  wire  [`THM_NL-1:0] tail_layers = `THM_NL'((9'd1 << tail_nl) - 9'd1);

  // The shortest time from an S beat to the write of its q entry by the
  // task behind, for the LDL testbench to print
  int   cycle = 0;
  int   read_cycle [32];
  logic [          7:0] read_task     [32];
  logic [         31:0] entry_read;
  int   overwrite_gap = -1;

  always_ff @(posedge clk) cycle <= cycle + 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      factor_task   <= 8'd0;
      entry_written <= '0;
      entry_read    <= '0;
    end else begin
      if (handoff) factor_task <= factor_task + 8'd1;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [4:0] entry;
        if (lane_issue[lane] && lane_kind[4*lane+:4] == OP_Q) begin
          issue_task[low_index(lane_row[3*lane+:3], lane_cidx[3*lane+:3])] <= factor_task;
        end
        if (lane_issue[lane] && lane_kind[4*lane+:4] == OP_S && !lane_zero[lane]) begin
          entry = low_index(3'(lane_row[3*lane+:3] + lane_beat[3*lane+:3] + 3'd1), lane_row[3*lane+:3]);
          read_task[entry]  <= tail_task;
          read_cycle[entry] <= cycle;
          entry_read[entry] <= 1'b1;
        end
        if (lane_done[lane] && (lane ? lane1_tag[9:6] : lane0_tag[9:6]) == OP_Q) begin
          entry = lane ? low_index(lane1_tag[5:3], lane1_tag[2:0]) : low_index(lane0_tag[5:3], lane0_tag[2:0]);
          entry_task[entry]    <= issue_task[entry];
          entry_written[entry] <= 1'b1;
          if (entry_read[entry] && issue_task[entry] == read_task[entry] + 8'd1 &&
              (overwrite_gap < 0 || cycle - read_cycle[entry] < overwrite_gap)) begin
            overwrite_gap <= cycle - read_cycle[entry];
          end
        end
      end
    end
  end

  // Every beat of S_k reads q of its own task, never one that the younger
  // task in the factor context has written over (LDL chapter, section 4.4)
  for (genvar lane = 0; lane < LANES; lane++) begin : g_s
    wire       s_beat = lane_issue[lane] && lane_kind[4*lane+:4] == OP_S && !lane_zero[lane];
    wire [2:0] s_row = lane_row[3*lane+:3];
    wire [4:0] s_entry = low_index(3'(s_row + lane_beat[3*lane+:3] + 3'd1), s_row);

    tail_q_own :
    assert property (@(posedge clk) disable iff (in_reset)
        s_beat |-> tail_active && entry_written[s_entry] && entry_task[s_entry] == tail_task)
    else $error("S_%0d reads q entry %0d of task %0d, the tail is task %0d", $sampled(s_row),
                $sampled(s_entry), $sampled(entry_task[s_entry]), $sampled(tail_task));

    // The scheduler's wait that keeps the property above whatever the order
    // of the programs
    q_after_tail_s :
    assert property (@(posedge clk) disable iff (in_reset)
        lane_issue[lane] && lane_kind[4*lane+:4] == OP_Q && tail_active |->
        (s_valid | ~tail_layers) == '1);
  end

endmodule

bind thm_ldl thm_ldl_q_chk u_ldl_q_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .handoff    (handoff),
    .tail_active(t_active_reg),
    .tail_nl    (t_nl_reg),
    .s_valid    (s_valid),
    .lane_issue (lane_issue),
    .lane_kind  (lane_kind),
    .lane_row   (lane_row),
    .lane_cidx  (lane_cidx),
    .lane_beat  (lane_beat),
    .lane_zero  (lane_zero),
    .lane_done  (lane_done),
    .lane0_tag  (lane0_tag),
    .lane1_tag  (lane1_tag)
);

// ============================================================================
// Wait of q for the tail
// ============================================================================
module thm_ldl_sched_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        u_valid,
    input logic        tail_active,
    input logic        tail_q_done,
    input logic        q_open,
    input logic        v_pending,
    input logic [ 3:0] v_kind,
    input logic [ 2:0] v_row,
    input logic [ 2:0] v_cidx,
    input logic [31:0] v_valid
);

  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  localparam logic [3:0] OP_Q = 4'd4;

  function automatic logic [4:0] low_index(logic [2:0] row, logic [2:0] col);
    return 5'(row * (row - 1) / 2) + 5'(col);
  endfunction

  // A q operation whose operand and u are in is kept back only by the wait
  // for S of the tail. The LDL testbench counts these cycles.
  wire q_held = !in_reset && u_valid && tail_active && !tail_q_done && !q_open && v_pending &&
      v_kind == OP_Q && v_valid[low_index(v_row, v_cidx)];

  c_q_held :
  cover property (@(posedge clk) q_held);

endmodule

bind thm_ldl_sched thm_ldl_sched_chk u_ldl_sched_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .u_valid    (s_u_valid),
    .tail_active(s_t_active),
    .tail_q_done(tail_q_done),
    .q_open     (q_open),
    .v_pending  (v_pending),
    .v_kind     (v_kind),
    .v_row      (v_row),
    .v_cidx     (v_cidx),
    .v_valid    (s_v_valid)
);

// ============================================================================
// Parameter-set credits
// ============================================================================
module thm_ldl_set_chk #(
    parameter int SETS = 3
) (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] credit,
    input logic       acquire,
    input logic       s_pfree
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  a_set_credit_range :
  assert property (@(posedge clk) disable iff (in_reset) 32'(credit) <= SETS);
  a_set_acquire_credit :
  assert property (@(posedge clk) disable iff (in_reset) acquire |-> credit != 3'd0);
  a_set_pfree_room :
  assert property (@(posedge clk) disable iff (in_reset) s_pfree |-> 32'(credit) < SETS);

endmodule

bind thm_ldl_pset thm_ldl_set_chk #(
    .SETS(SETS)
) u_ldl_set_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .credit (credit_reg),
    .acquire(m_acquire),
    .s_pfree(s_pfree)
);

// ============================================================================
// Covariance program
// ============================================================================
module thm_ldl_cov_chk #(
    parameter int LANES  = 6,
    parameter int SHARED = 2,
    parameter int TAGW   = 13,
    parameter int ACCW   = 61
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_cov_valid,
    input logic                     s_cov_ready,
    input logic [      `THM_DW-1:0] s_cov_data,
    input logic                     s_cov_err,
    input logic                     s_cov_last,
    input logic                     m_wset_we,
    input logic [ `THM_WSET_IW-1:0] m_wset_set,
    input logic [ `THM_WSET_AW-1:0] m_wset_addr,
    input logic [ `THM_WSET_DW-1:0] m_wset_data,
    input logic                     s_wfree,
    input logic                     take,
    input logic [ `THM_WSET_IW-1:0] take_set,
    input logic [              1:0] credit,
    input logic                     take_waits,
    input logic [       SHARED-1:0] s_lent_free,
    input logic [        LANES-1:0] m_issue,
    input logic [        LANES-1:0] s_done,
    input logic [   TAGW*LANES-1:0] s_tag,
    input logic [   ACCW*LANES-1:0] s_re
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  localparam logic [3:0] OP_CD = 4'd10;
  localparam int LAST_WORD = 136;
  // theta_R, 2^-13 in s9.19
  localparam logic signed [ACCW-1:0] PIVOT_MIN = 61'sd64 <<< 19;

  // --------------------------------------------------------------------------
  // COV stream
  // --------------------------------------------------------------------------
  logic [3:0] beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= 4'd0;
    end else if (s_cov_valid && s_cov_ready) begin
      beat <= (beat == 4'(`THM_COV_BEATS - 1)) ? 4'd0 : beat + 4'd1;
    end
  end

  cov_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      s_cov_valid && !s_cov_ready |=> s_cov_valid && $stable(
      s_cov_data
  ) && $stable(
      s_cov_err
  ) && $stable(
      s_cov_last
  ));

  cov_last :
  assert property (@(posedge clk) disable iff (in_reset)
      s_cov_valid |-> s_cov_last == (beat == 4'(`THM_COV_BEATS - 1)));

  // --------------------------------------------------------------------------
  // Whitening sets
  // --------------------------------------------------------------------------
  // A set passes to array B with its word 136, the sets go round in turn,
  // and array B releases them in the same order.
  logic [`THM_WSET_IW-1:0] done_set;
  logic [`THM_WSET_IW-1:0] free_set;
  logic [  `THM_WSETS-1:0] in_use;
  logic [             1:0] held;
  wire                     set_done = m_wset_we && m_wset_addr == 8'(LAST_WORD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_set <= '0;
      free_set <= '0;
      in_use   <= '0;
      held     <= 2'd0;
    end else begin
      if (set_done) done_set <= done_set + 1'b1;
      if (s_wfree) free_set <= free_set + 1'b1;
      in_use <= (in_use | (set_done ? (`THM_WSETS'(1) << m_wset_set) : '0)) &
          ~(s_wfree ? (`THM_WSETS'(1) << free_set) : '0);
      held <= held + {1'b0, set_done} - {1'b0, s_wfree};
    end
  end

  wset_free :
  assert property (@(posedge clk) disable iff (in_reset) m_wset_we |-> !in_use[m_wset_set]);

  wset_addr :
  assert property (@(posedge clk) disable iff (in_reset) m_wset_we |-> m_wset_addr <= 8'(LAST_WORD));

  wset_order :
  assert property (@(posedge clk) disable iff (in_reset) set_done |-> m_wset_set == done_set);

  wfree_bound :
  assert property (@(posedge clk) disable iff (in_reset) s_wfree |-> held != 2'd0);

  // A context takes a free set in turn when it starts and writes only that
  // set, every word of it before word 136. Credits, sets being written and
  // sets that array B holds add up to the two sets.
  logic [`THM_WSET_IW-1:0] take_next;
  logic [ `THM_WSETS-1:0] writing;
  logic [LAST_WORD-1:0]    words    [`THM_WSETS];
  logic [             1:0] takes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_next <= '0;
      writing   <= '0;
      takes     <= 2'd0;
    end else begin
      if (take) begin
        take_next         <= take_next + 1'b1;
        writing[take_set] <= 1'b1;
        words[take_set]   <= '0;
        if (takes != 2'd3) takes <= takes + 2'd1;
      end
      if (m_wset_we && m_wset_addr < 8'(LAST_WORD)) begin
        words[m_wset_set][m_wset_addr] <= 1'b1;
      end
      if (set_done) begin
        writing[m_wset_set] <= 1'b0;
      end
    end
  end

  wset_take_free :
  assert property (@(posedge clk) disable iff (in_reset)
      take |-> take_set == take_next && !writing[take_set] && !in_use[take_set]);

  wset_taken :
  assert property (@(posedge clk) disable iff (in_reset) m_wset_we |-> writing[m_wset_set]);

  wset_whole :
  assert property (@(posedge clk) disable iff (in_reset) set_done |-> &words[m_wset_set]);

  wset_credit :
  assert property (@(posedge clk) disable iff (in_reset)
      3'(credit) + 3'(writing[0]) + 3'(writing[1]) + 3'(in_use[0]) + 3'(in_use[1]) == 3'd2);

  c_wset_both_written :
  cover property (@(posedge clk) disable iff (in_reset) writing == 2'b11);
  c_wset_both_held :
  cover property (@(posedge clk) disable iff (in_reset) in_use == 2'b11);
  c_wset_take_held_back :
  cover property (@(posedge clk) disable iff (in_reset) take_waits && credit == 2'd0);
  c_wset_wrap :
  cover property (@(posedge clk) disable iff (in_reset) take && takes == 2'd2);

  // --------------------------------------------------------------------------
  // Lanes lent by the factor program
  // --------------------------------------------------------------------------
  for (genvar lane = 0; lane < SHARED; lane++) begin : g_lent
    lent_priority :
    assert property (@(posedge clk) disable iff (in_reset) m_issue[lane] |-> s_lent_free[lane]);
  end

  // --------------------------------------------------------------------------
  // Covariance pivot invariant
  // --------------------------------------------------------------------------
  // Tracks the pivots of each context independently of the unit's flag
  // logic. The contexts complete their sets in turn.
  logic [1:0] low;
  logic [1:0] low_new;
  logic       done_ctx;

  always_comb begin
    low_new = 2'b00;
    for (int lane = 0; lane < LANES; lane++) begin
      if (s_done[lane] && s_tag[TAGW*lane+6+:4] == OP_CD &&
          $signed(s_re[ACCW*lane+:ACCW]) < PIVOT_MIN) begin
        low_new[s_tag[TAGW*lane+TAGW-1]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low      <= 2'b00;
      done_ctx <= 1'b0;
    end else begin
      low <= (low | low_new) & ~(set_done ? (2'b01 << done_ctx) : 2'b00);
      if (set_done) done_ctx <= ~done_ctx;
    end
  end

  cov_pivot_flagged :
  assert property (@(posedge clk) disable iff (in_reset)
      set_done && low[done_ctx] |-> m_wset_data[10]);

endmodule

bind thm_ldl_cov thm_ldl_cov_chk #(
    .LANES (`THM_LDL_ALLW),
    .SHARED(`THM_LDL_LANES),
    .TAGW  (`THM_LDL_LTAGW),
    .ACCW  (`THM_LDL_ACCW)
) u_ldl_cov_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_cov_valid(s_cov_valid),
    .s_cov_ready(s_cov_ready),
    .s_cov_data (s_cov_data),
    .s_cov_err  (s_cov_err),
    .s_cov_last (s_cov_last),
    .m_wset_we  (m_wset_we),
    .m_wset_set (m_wset_set),
    .m_wset_addr(m_wset_addr),
    .m_wset_data(m_wset_data),
    .s_wfree    (s_wfree),
    .take       (start),
    .take_set   (set_next_reg),
    .credit     (credit_reg),
    .take_waits (ctx_loaded[start_ctx_reg]),
    .s_lent_free(s_lent_free),
    .m_issue    (m_issue),
    .s_done     (s_done),
    .s_tag      (s_tag),
    .s_re       (s_re)
);

// ============================================================================
// Covariance banks
// ============================================================================
module thm_ldl_cov_bank_chk #(
    parameter int CTX   = 0,
    parameter int LANES = 6,
    parameter int TAGW  = 13,
    parameter int ENGS  = 2,
    parameter int BANKS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [     LANES-1:0] s_done,
    input logic [TAGW*LANES-1:0] s_tag,
    input logic                  wb_write,
    input logic [           3:0] wb_row,
    input logic [     BANKS-1:0] load_we,
    input logic [      ENGS-1:0] s_read,
    input logic [    4*ENGS-1:0] s_read_row,
    input logic [     BANKS-1:0] bank_init,
    input logic [     BANKS-1:0] bank_out
);

  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  localparam logic [3:0] OP_CT = 4'd11;

  // The write and read ports of a bank are chosen in loops in which a later
  // claim on the bank silently replaces an earlier one. The program order
  // must keep every bank to one claim of each kind a cycle.
  int results [BANKS];
  int groups  [BANKS];
  int writes  [BANKS];
  int reads   [BANKS];

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      results[bank] = 0;
      groups[bank]  = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (s_done[lane] && s_tag[TAGW*lane+TAGW-1] == 1'(CTX) && s_tag[TAGW*lane+6+:4] == OP_CT &&
            32'(s_tag[TAGW*lane+3+:2]) == bank) begin
          results[bank]++;
        end
      end
      for (int engine = 0; engine < ENGS; engine++) begin
        logic [3:0] row;
        logic [1:0] offset;
        row    = s_read_row[4*engine+:4];
        offset = 2'(bank) - row[1:0];
        if (s_read[engine] && (offset == 2'd0 || (offset == 2'd1 && row != 4'd15))) begin
          groups[bank]++;
        end
      end
      writes[bank] = int'(results[bank] != 0) + int'(wb_write && 32'(wb_row[1:0]) == bank) +
          int'(load_we[bank]);
      reads[bank] = int'(groups[bank] != 0) + int'(bank_init[bank]) + int'(bank_out[bank]);
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    cov_bank_result :
    assert property (@(posedge clk) disable iff (in_reset) results[bank] <= 1)
    else $error("context %0d bank %0d: %0d lane results in one cycle", CTX, bank, $sampled(results[bank]));

    cov_bank_write :
    assert property (@(posedge clk) disable iff (in_reset) writes[bank] <= 1)
    else $error("context %0d bank %0d: lane result %0d, write-back %0d and record %0d in one cycle",
                CTX, bank, $sampled(results[bank] != 0),
                $sampled(wb_write && 32'(wb_row[1:0]) == bank), $sampled(load_we[bank]));

    cov_bank_group :
    assert property (@(posedge clk) disable iff (in_reset) groups[bank] <= 1)
    else $error("context %0d bank %0d: read by %0d groups in one cycle", CTX, bank, $sampled(groups[bank]));

    cov_bank_read :
    assert property (@(posedge clk) disable iff (in_reset) reads[bank] <= 1)
    else $error("context %0d bank %0d: group %0d, initial value %0d and output %0d reads in one cycle",
                CTX, bank, $sampled(groups[bank] != 0), $sampled(bank_init[bank]),
                $sampled(bank_out[bank]));
  end

endmodule

bind thm_ldl_cov_ctx thm_ldl_cov_bank_chk #(
    .CTX  (CTX),
    .LANES(`THM_LDL_ALLW),
    .TAGW (`THM_LDL_LTAGW),
    .ENGS (`THM_LDL_ENGS),
    .BANKS(`THM_COV_BANKS)
) u_ldl_cov_bank_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .s_done    (s_done),
    .s_tag     (s_tag),
    .wb_write  (wb_write),
    .wb_row    (wb_row),
    .load_we   (load_we),
    .s_read    (s_read),
    .s_read_row(s_read_row),
    .bank_init (bank_init),
    .bank_out  (bank_out)
);

// ============================================================================
// Covariance issue
// ============================================================================
module thm_ldl_cov_issue_chk #(
    parameter int ENGS = 2
) (
    input logic            clk,
    input logic            rst_n,
    input logic [     1:0] s_l_valid,
    input logic [     1:0] m_l_take,
    input logic [ENGS-1:0] beat_can,
    input logic [ENGS-1:0] beat_ok,
    input logic            s_old,
    input logic [     1:0] s_group_valid,
    input logic [     1:0] s_group_ready,
    input logic [     7:0] s_group_row,
    input logic [     3:0] busy_banks0,
    input logic [     3:0] busy_banks1,
    input logic [     1:0] m_group_take
);

  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  // Bounds proved by thm_cov_issue. An offered l issues by its fifth cycle,
  // and a ready beat is never held two cycles running.
  for (genvar c = 0; c < 2; c++) begin : g_l
    cov_l_bound :
    assert property (@(posedge clk) disable iff (in_reset)
        (s_l_valid[c] && !m_l_take[c]) [* 4] |=> !(s_l_valid[c] && !m_l_take[c]));
  end

  for (genvar e = 0; e < ENGS; e++) begin : g_engine
    cov_beat_held :
    assert property (@(posedge clk) disable iff (in_reset)
        beat_can[e] && !beat_ok[e] |=> beat_ok[e] || !beat_can[e]);
  end

  // Older context first
  function automatic logic [3:0] group_banks(logic [3:0] row);
    return (4'b0001 << row[1:0]) | ((row == 4'd15) ? 4'b0000 : (4'b0001 << 2'(row[1:0] + 2'd1)));
  endfunction

  wire       young = !s_old;
  wire [3:0] old_row = s_group_row[4*s_old+:4];
  wire [3:0] old_busy = s_old ? busy_banks1 : busy_banks0;
  wire       old_can = s_group_valid[s_old] && s_group_ready[s_old] &&
      (group_banks(old_row) & old_busy) == 4'b0000;

  cov_older_first :
  assert property (@(posedge clk) disable iff (in_reset)
      m_group_take[young] && !m_group_take[s_old] |-> !old_can);

endmodule

bind thm_ldl_cov_issue thm_ldl_cov_issue_chk #(
    .ENGS(`THM_LDL_ENGS)
) u_ldl_cov_issue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_l_valid    (s_l_valid),
    .m_l_take     (m_l_take),
    .beat_can     (beat_can),
    .beat_ok      (beat_ok),
    .s_old        (s_old),
    .s_group_valid(s_group_valid),
    .s_group_ready(s_group_ready),
    .s_group_row  (s_group_row),
    .busy_banks0  (busy_banks[0]),
    .busy_banks1  (busy_banks[1]),
    .m_group_take (m_group_take)
);

// ============================================================================
// COV read errors
// ============================================================================
module thm_ldl_errq_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       s_cov_valid,
    input logic       s_cov_ready,
    input logic       s_cov_last,
    input logic       tok_first_irc,
    input logic       m_tok_valid,
    input logic [4:0] err_count
);

  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  // At most 10 records lie between the COV stream and the Solve tokens of
  // their tasks (LDL chapter, section 4.10), so the last beat of a record
  // never finds the queue of 16 full. The unit testbench sends its records
  // beside tasks of its own vector sets, which need not be IRC first-pass
  // tasks (+IRC, +COVVEC), so the property is checked in the top-level runs.
  bit unit_records;

  initial unit_records = $test$plusargs("IRC") || $test$plusargs("COVVEC");

  cov_err_room :
  assert property (@(posedge clk) disable iff (in_reset || unit_records)
      s_cov_valid && s_cov_ready && s_cov_last |-> err_count < 5'd16);

  // The bit of an IRC first-pass task is queued before its Solve token is
  // offered, or the token would take the bit of a later task
  cov_err_waiting :
  assert property (@(posedge clk) disable iff (in_reset || unit_records)
      m_tok_valid && tok_first_irc |-> err_count != 5'd0);

endmodule

bind thm_ldl_errq thm_ldl_errq_chk u_ldl_errq_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_cov_valid  (s_cov_valid),
    .s_cov_ready  (s_cov_ready),
    .s_cov_last   (s_cov_last),
    .tok_first_irc(tok_first_irc),
    .m_tok_valid  (m_tok_valid),
    .err_count    (err_count_reg)
);
