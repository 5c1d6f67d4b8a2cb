// ============================================================================
// thm_dmp.v : max-log demapper with extrinsic output
// ============================================================================
`include "thm_defs.vh"

module thm_dmp (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_tok_valid,
    output wire                     s_tok_ready,
    input  wire [    `THM_SK_W-1:0] s_tok_data,
    input  wire                     s_x_valid,
    output wire                     s_x_ready,
    input  wire [     `THM_REW-1:0] s_x_data,
    input  wire                     s_pri_valid,
    output wire                     s_pri_ready,
    input  wire [      `THM_DW-1:0] s_pri_data,
    input  wire                     s_pri_err,
    input  wire                     s_pri_last,
    output wire                     m_tok_valid,
    input  wire                     m_tok_ready,
    output wire [    `THM_SK_W-1:0] m_tok_data,
    output wire                     m_llr_valid,
    input  wire                     m_llr_ready,
    output wire [   `THM_LLRDW-1:0] m_llr_data,
    output wire [   `THM_LLRCW-1:0] m_llr_cnt,
    output wire                     m_llr_last,
    output wire [    `THM_SATW-1:0] m_llr_sat,
    output wire [`THM_DMP_MULW-1:0] m_perf_mul
);

  localparam ST_IDLE = 3'd0;
  localparam ST_PREP = 3'd1;
  localparam ST_WAIT = 3'd2;
  localparam ST_RUN = 3'd3;
  localparam ST_PREC = 3'd4;

  localparam LDEPTH = 12;
  localparam LW = 256 + 6 + 1;
  localparam SLOT_LAT = 6;

  // --------------------------------------------------------------------------
  // Token fields
  // --------------------------------------------------------------------------
  wire    [                    `THM_NLW-1:0] tok_nl = s_tok_data[`THM_TK_NL];
  wire    [                    `THM_QMW-1:0] tok_qm = s_tok_data[`THM_TK_QM];
  wire    [                             7:0] tok_nre = s_tok_data[`THM_TK_NRE];
  wire    [                             5:0] tok_llra_ofs = s_tok_data[`THM_TK_LLRA_OFS];
  wire                                       tok_pass = s_tok_data[`THM_TK_PASS];
  wire                                       tok_flag = s_tok_data[`THM_SK_FLAG];
  wire    [          `THM_NL*`THM_SINRW-1:0] tok_sinrm = s_tok_data[`THM_SK_SINRM];
  wire    [         `THM_NL*`THM_SINREW-1:0] tok_sinre = s_tok_data[`THM_SK_SINRE];
  wire                                       tok_prec = s_tok_data[`THM_TK_PREC];

  // --------------------------------------------------------------------------
  // Task control
  // --------------------------------------------------------------------------
  reg     [                             2:0] state_reg;
  reg     [                             2:0] state_next;
  reg                                        half_reg;
  reg     [                             1:0] wait_reg;
  reg     [                             7:0] re_reg;
  reg     [                             3:0] nl_reg;
  reg     [                            15:0] qm_reg;
  reg     [                             7:0] nre_reg;
  reg     [                             5:0] skip_reg;
  reg                                        pass_reg;
  reg                                        flag_reg;

  reg                                        tok_full_reg;
  wire                                       lf_valid;
  wire    [                             3:0] lf_count;
  reg     [                             3:0] inflight_reg;

  wire                                       nm_x_ready;
  wire                                       nm_x_last;
  wire                                       nm_row_issue;
  wire                                       nm_row_busy;

  wire                                       up_avail;
  wire    [                  `THM_LLRDW-1:0] up_win;
  // The window's error flag is not used because a failed prior read arrives
  // as zeros and the DMA reports it to the sequencer. Its last flag is read by
  // the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                       up_err;
  wire                                       up_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // Group of up to four layers
  wire                                       two_groups = (nl_reg > 4'd4);
  wire                                       group_last = !two_groups || half_reg;
  wire                                       task_last = group_last && (re_reg == nre_reg - 8'd1);
  reg     [              `THM_DMP_SLOTS-1:0] slot_used;
  reg     [    `THM_DMP_SLOTS*`THM_QMCW-1:0] slot_qm;
  reg     [`THM_DMP_SLOTS*`THM_DMP_PREW-1:0] slot_pre;
  reg     [                  `THM_LLRCW-1:0] group_cnt;
  integer                                    gs;

  always @(*) begin
    group_cnt = 6'd0;
    for (gs = 0; gs < 4; gs = gs + 1) begin
      slot_used[gs] = ({1'b0, half_reg, gs[1:0]} < nl_reg);
      slot_qm[2*gs+:2] = qm_reg[{half_reg, gs[1:0], 1'b0}+:2];
      slot_pre[5*gs+:5] = group_cnt[4:0];
      if (slot_used[gs]) begin
        group_cnt = group_cnt + {3'd0, slot_qm[2*gs+:2], 1'b0} + 6'd2;
      end
    end
  end

  wire credit_ok = ({1'b0, inflight_reg} + {1'b0, lf_count}) < LDEPTH;
  // Groups wait while the rows of a precoder PRB are read out, so that they
  // reach the output FIFO behind them
  wire run_issue = (state_reg == ST_RUN) && s_x_valid && (!pass_reg || up_avail) && credit_ok && !nm_row_busy;
  // The lower per-layer terms are formed from the offered token a cycle
  // before it is taken. The handshake rule holds the data until the transfer.
  wire prep_issue = ((state_reg == ST_IDLE) && s_tok_valid && !tok_full_reg) || (state_reg == ST_PREP);
  wire tok_take = (state_reg == ST_PREP);

  assign s_tok_ready = tok_take;
  assign s_x_ready   = (run_issue && group_last) || nm_x_ready;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: if (prep_issue) state_next = ST_PREP;
      ST_PREP: state_next = tok_prec ? ST_PREC : ST_WAIT;
      ST_WAIT: if (wait_reg == 2'd2) state_next = ST_RUN;
      ST_RUN:  if (run_issue && task_last) state_next = ST_IDLE;
      ST_PREC: if (nm_x_last) state_next = ST_IDLE;
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      half_reg  <= 1'b0;
      wait_reg  <= 2'd0;
      re_reg    <= 8'd0;
    end else begin
      state_reg <= state_next;
      wait_reg  <= (state_reg == ST_WAIT) ? wait_reg + 2'd1 : 2'd0;
      if (tok_take) begin
        half_reg <= 1'b0;
        re_reg   <= 8'd0;
      end else if (run_issue) begin
        half_reg <= two_groups && !half_reg;
        if (group_last) begin
          re_reg <= re_reg + 8'd1;
        end
      end
    end
  end

  // Task fields, captured with the token
  always @(posedge clk) begin
    if (tok_take) begin
      nl_reg   <= tok_nl;
      qm_reg   <= tok_qm;
      nre_reg  <= tok_nre;
      skip_reg <= tok_llra_ofs;
      pass_reg <= tok_pass;
      flag_reg <= tok_flag;
    end
  end

  // --------------------------------------------------------------------------
  // Priors
  // --------------------------------------------------------------------------
  thm_map_unpack #(
      .OUTB(32)
  ) u_unpack (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (s_pri_valid),
      .s_ready  (s_pri_ready),
      .s_data   (s_pri_data),
      .s_err    (s_pri_err),
      .s_last   (s_pri_last),
      .req_first((re_reg == 8'd0) && !half_reg),
      .req_skip (skip_reg),
      .req_cnt  ({1'b0, group_cnt}),
      .req_end  (task_last),
      .take     (run_issue && pass_reg),
      .avail    (up_avail),
      .win      (up_win),
      .win_err  (up_err),
      .win_last (up_last)
  );

  // --------------------------------------------------------------------------
  // Per-layer terms and symbol scaling
  // --------------------------------------------------------------------------
  wire                                    s4_valid;
  wire                                    s4_prep;
  wire [              `THM_DMP_SLOTS-1:0] s4_used;
  wire [`THM_DMP_SLOTS*`THM_DMP_SYMW-1:0] s4_p;
  wire [    `THM_DMP_SLOTS*`THM_QMCW-1:0] s4_qm;
  wire [  `THM_DMP_SLOTS*`THM_DMP_GW-1:0] s4_pow;
  wire [ `THM_DMP_SLOTS*`THM_SYMLLRW-1:0] s4_pri;
  wire [`THM_DMP_SLOTS*`THM_DMP_PREW-1:0] s4_pre;
  wire [                  `THM_LLRCW-1:0] s4_cnt;
  wire                                    s4_last;
  wire                                    s4_flag;

  wire                                    nm_issue;
  wire [              `THM_DMP_OPASW-1:0] nm_opa;
  wire [              `THM_DMP_OPBSW-1:0] nm_opb;
  wire [               `THM_DMP_SHSW-1:0] nm_shift;
  wire [              `THM_DMP_LANES-1:0] nm_lanes;
  wire [             `THM_DMP_PRODSW-1:0] s3_exact;

  thm_dmp_term u_term (
      .clk       (clk),
      .rst_n     (rst_n),
      .prep_issue(prep_issue),
      .prep_upper(state_reg == ST_PREP),
      .run_issue (run_issue),
      .half      (half_reg),
      .pass      (pass_reg),
      .flag      (flag_reg),
      .task_last (task_last),
      .group_cnt (group_cnt),
      .slot_used (slot_used),
      .slot_qm   (slot_qm),
      .slot_pre  (slot_pre),
      .tok_nl    (tok_nl),
      .tok_qm    (tok_qm),
      .tok_sinrm (tok_sinrm),
      .tok_sinre (tok_sinre),
      .s_x_data  (s_x_data),
      .up_win    (up_win),
      .prep_quiet(tok_prec),
      .prec_issue(nm_issue),
      .prec_opa  (nm_opa),
      .prec_opb  (nm_opb),
      .prec_shift(nm_shift),
      .prec_lanes(nm_lanes),
      .s3_exact  (s3_exact),
      .s4_valid  (s4_valid),
      .s4_prep   (s4_prep),
      .s4_used   (s4_used),
      .s4_p      (s4_p),
      .s4_qm     (s4_qm),
      .s4_pow    (s4_pow),
      .s4_pri    (s4_pri),
      .s4_pre    (s4_pre),
      .s4_cnt    (s4_cnt),
      .s4_last   (s4_last),
      .s4_flag   (s4_flag),
      .m_perf_mul(m_perf_mul)
  );

  // --------------------------------------------------------------------------
  // Precoder normalization
  // --------------------------------------------------------------------------
  wire                        nm_done;
  wire                        nm_flag;
  wire                        nm_znorm;
  wire [       `THM_SATW-1:0] nm_wsat;
  wire [`THM_NL*`THM_DBW-1:0] nm_db;
  wire                        nm_valid;
  wire [      `THM_LLRDW-1:0] nm_data;
  wire [      `THM_LLRCW-1:0] nm_cnt;
  wire                        nm_last;
  wire [       `THM_SATW-1:0] nm_sat;
  reg                         hold_prec_reg;
  wire                        tok_leave;

  thm_dmp_norm u_norm (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (tok_take && tok_prec),
      .start_nl  (tok_nl),
      .start_norm(s_tok_data[`THM_TK_NORM]),
      .start_dead(tok_flag || s_tok_data[`THM_TK_ERR]),
      .start_exp (tok_sinre),
      .s_x_valid (s_x_valid),
      .s_x_ready (nm_x_ready),
      .s_x_data  (s_x_data),
      .x_last    (nm_x_last),
      .mul_issue (nm_issue),
      .mul_opa   (nm_opa),
      .mul_opb   (nm_opb),
      .mul_shift (nm_shift),
      .mul_lanes (nm_lanes),
      .mul_exact (s3_exact),
      .mul_round (s4_p),
      .done      (nm_done),
      .res_flag  (nm_flag),
      .res_znorm (nm_znorm),
      .res_wsat  (nm_wsat),
      .res_db    (nm_db),
      .tok_leave (tok_leave),
      .credit_ok (credit_ok),
      .row_issue (nm_row_issue),
      .row_busy  (nm_row_busy),
      .m_valid   (nm_valid),
      .m_data    (nm_data),
      .m_cnt     (nm_cnt),
      .m_last    (nm_last),
      .m_sat     (nm_sat)
  );

  // --------------------------------------------------------------------------
  // Layer symbols
  // --------------------------------------------------------------------------
  wire [63:0] slot_llr[0:3];
  wire [ 7:0] slot_sat[0:3];

  genvar sl;
  generate
    for (sl = 0; sl < 4; sl = sl + 1) begin : g_slot
      thm_dmp_slot u_slot (
          .clk  (clk),
          .s_qm (s4_qm[2*sl+:2]),
          .s_p_i(s4_p[56*sl+:28]),
          .s_p_q(s4_p[56*sl+28+:28]),
          .s_g  (s4_pow[24*sl+:24]),
          .s_pri(s4_pri[64*sl+:64]),
          .m_llr(slot_llr[sl]),
          .m_sat(slot_sat[sl])
      );
    end
  endgenerate

  // Group control beside the slots
  reg     [SLOT_LAT-1:0] dl_v_reg;
  reg     [         3:0] dl_used_reg [0:SLOT_LAT-1];
  reg     [        19:0] dl_pre_reg  [0:SLOT_LAT-1];
  reg     [         5:0] dl_cnt_reg  [0:SLOT_LAT-1];
  reg     [SLOT_LAT-1:0] dl_last_reg;
  reg     [SLOT_LAT-1:0] dl_flag_reg;
  integer                kd;

  always @(posedge clk) begin
    if (!rst_n) begin
      dl_v_reg <= {SLOT_LAT{1'b0}};
    end else begin
      dl_v_reg <= {dl_v_reg[SLOT_LAT-2:0], s4_valid && !s4_prep};
    end
  end

  always @(posedge clk) begin
    dl_used_reg[0] <= s4_used;
    dl_pre_reg[0]  <= s4_pre;
    dl_cnt_reg[0]  <= s4_cnt;
    dl_last_reg    <= {dl_last_reg[SLOT_LAT-2:0], s4_last};
    dl_flag_reg    <= {dl_flag_reg[SLOT_LAT-2:0], s4_flag};
    for (kd = 1; kd < SLOT_LAT; kd = kd + 1) begin
      dl_used_reg[kd] <= dl_used_reg[kd-1];
      dl_pre_reg[kd]  <= dl_pre_reg[kd-1];
      dl_cnt_reg[kd]  <= dl_cnt_reg[kd-1];
    end
  end

  // --------------------------------------------------------------------------
  // Packing
  // --------------------------------------------------------------------------
  wire    [  3:0] pk_used = dl_used_reg[SLOT_LAT-1];
  wire    [ 19:0] pk_pre = dl_pre_reg[SLOT_LAT-1];
  wire            pk_flag = dl_flag_reg[SLOT_LAT-1];
  reg     [255:0] pk_data;
  reg     [  5:0] pk_sat;
  integer         kk;
  integer         kb;

  always @(*) begin
    pk_data = 256'd0;
    pk_sat  = 6'd0;
    for (kk = 0; kk < 4; kk = kk + 1) begin
      if (pk_used[kk] && !pk_flag) begin
        pk_data = pk_data | ({192'd0, slot_llr[kk]} << {pk_pre[5*kk+:5], 3'b000});
        for (kb = 0; kb < 8; kb = kb + 1) begin
          pk_sat = pk_sat + {5'd0, slot_sat[kk][kb]};
        end
      end
    end
  end

  // The packed group goes straight into the output FIFO
  wire        push_v = dl_v_reg[SLOT_LAT-1];
  wire [ 5:0] push_cnt = dl_cnt_reg[SLOT_LAT-1];
  wire        push_last = dl_last_reg[SLOT_LAT-1];
  reg  [15:0] sat_acc_reg;
  wire [15:0] task_sat = sat_acc_reg + {10'd0, pk_sat};

  always @(posedge clk) begin
    if (!rst_n) begin
      sat_acc_reg <= 16'd0;
    end else if (push_v) begin
      sat_acc_reg <= push_last ? 16'd0 : task_sat;
    end
  end

  // Rows of a precoder PRB share the FIFO with the groups
  wire          fifo_push = push_v || nm_valid;
  wire [LW-1:0] fifo_data = nm_valid ? {nm_last, nm_cnt, nm_data} : {push_last, push_cnt, pk_data};

  // Groups in flight between issue and the output FIFO
  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= 4'd0;
    end else begin
      inflight_reg <= inflight_reg + {3'd0, run_issue || nm_row_issue} - {3'd0, fifo_push};
    end
  end

  // --------------------------------------------------------------------------
  // Output queues
  // --------------------------------------------------------------------------
  reg           out_tok_reg;
  // Credits keep the LLR FIFO from filling, and only the bound checker reads
  // its ready flag. The saturation FIFO needs no flags or fill level of its
  // own because it is written and read with the last beat of a task.
  /* verilator lint_off UNUSEDSIGNAL */
  wire          lf_ready;
  wire          sf_ready;
  wire          sf_valid;
  wire [   1:0] sf_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  15:0] sf_data;
  wire [LW-1:0] lf_data;
  wire          lf_pop = m_llr_valid && m_llr_ready;
  wire          tf_pop = m_tok_valid && m_tok_ready;

  thm_fifo #(
      .WIDTH(LW),
      .DEPTH(LDEPTH),
      .PTRW (4),
      .CNTW (4)
  ) u_llr_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_push),
      .s_ready(lf_ready),
      .s_data (fifo_data),
      .m_valid(lf_valid),
      .m_ready(lf_pop),
      .m_data (lf_data),
      .count  (lf_count)
  );

  // Saturation counts beside the LLR FIFO. Two entries suffice because every
  // task has at least 12 beats and the LLR FIFO holds 12.
  thm_fifo #(
      .WIDTH(16),
      .DEPTH(2),
      .PTRW (1),
      .CNTW (2)
  ) u_sat_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid((push_v && push_last) || (nm_valid && nm_last)),
      .s_ready(sf_ready),
      .s_data (nm_valid ? nm_sat : task_sat),
      .m_valid(sf_valid),
      .m_ready(lf_pop && m_llr_last),
      .m_data (sf_data),
      .count  (sf_count)
  );

  // One token is held. The next one is taken only while the LLRs of the
  // task before it drain, which takes far longer than the handshake.
  reg [`THM_SK_W-1:0] tok_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tok_full_reg <= 1'b0;
    end else if (tok_take) begin
      tok_full_reg <= 1'b1;
    end else if (tf_pop) begin
      tok_full_reg <= 1'b0;
    end
  end

  // A precoder token waits for its PRB's results, written into its fields
  reg tok_wait_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tok_wait_reg  <= 1'b0;
      hold_prec_reg <= 1'b0;
    end else if (tok_take) begin
      tok_wait_reg  <= tok_prec;
      hold_prec_reg <= tok_prec;
    end else if (nm_done) begin
      tok_wait_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tok_take) begin
      tok_hold_reg <= s_tok_data;
    end else if (nm_done) begin
      tok_hold_reg[`THM_SK_FLAG]  <= nm_flag;
      tok_hold_reg[`THM_SK_ZNORM] <= nm_znorm;
      tok_hold_reg[`THM_SK_WSAT]  <= nm_wsat;
      tok_hold_reg[`THM_SK_DB]    <= nm_db;
    end
  end

  assign tok_leave  = tf_pop && hold_prec_reg;

  assign m_tok_data = tok_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_tok_reg <= 1'b1;
    end else if (tf_pop) begin
      out_tok_reg <= 1'b0;
    end else if (lf_pop && m_llr_last) begin
      out_tok_reg <= 1'b1;
    end
  end

  assign m_tok_valid = out_tok_reg && tok_full_reg && !tok_wait_reg;
  assign m_llr_valid = !out_tok_reg && lf_valid;
  assign m_llr_data  = lf_data[255:0];
  assign m_llr_cnt   = lf_data[261:256];
  assign m_llr_last  = lf_data[262];
  assign m_llr_sat   = m_llr_last ? sf_data : 16'd0;

endmodule
