// ============================================================================
// thm_ldl_cov.v : LDL covariance program, R into a whitening set
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_cov (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     s_cov_valid,
    output wire                                     s_cov_ready,
    input  wire [                      `THM_DW-1:0] s_cov_data,
    input  wire                                     s_cov_err,
    input  wire                                     s_cov_last,
    output reg                                      m_wset_we,
    output reg  [                 `THM_WSET_IW-1:0] m_wset_set,
    output reg  [                 `THM_WSET_AW-1:0] m_wset_addr,
    output reg  [                 `THM_WSET_DW-1:0] m_wset_data,
    input  wire                                     s_wfree,
    input  wire [               `THM_LDL_LANES-1:0] s_lent_free,
    output wire [                `THM_LDL_ALLW-1:0] m_issue,
    output wire [ `THM_LDL_ALLW*`THM_LDL_LTAGW-1:0] m_tag,
    output wire [                `THM_LDL_ALLW-1:0] m_first,
    output wire [                `THM_LDL_ALLW-1:0] m_last,
    output wire [ `THM_LDL_ALLW*`THM_LDL_MODEW-1:0] m_mode,
    output wire [                `THM_LDL_ALLW-1:0] m_re_only,
    output wire [                `THM_LDL_ALLW-1:0] m_neg,
    output wire [ `THM_LDL_ALLW*`THM_LDL_INITW-1:0] m_init_scale,
    output wire [    `THM_LDL_ALLW*`THM_LDL_WB-1:0] m_a_re,
    output wire [    `THM_LDL_ALLW*`THM_LDL_WB-1:0] m_a_im,
    output wire [    `THM_LDL_ALLW*`THM_LDL_WB-1:0] m_b_re,
    output wire [    `THM_LDL_ALLW*`THM_LDL_WB-1:0] m_b_im,
    output wire [    `THM_LDL_ALLW*`THM_LDL_IW-1:0] m_init_re,
    output wire [    `THM_LDL_ALLW*`THM_LDL_IW-1:0] m_init_im,
    output wire [`THM_LDL_ALLW*`THM_COV_SHIFTW-1:0] m_shift,
    output wire [ `THM_LDL_ALLW*`THM_LDL_CMULW-1:0] m_mults,
    input  wire [                `THM_LDL_ALLW-1:0] s_done,
    input  wire [ `THM_LDL_ALLW*`THM_LDL_LTAGW-1:0] s_tag,
    input  wire [  `THM_LDL_ALLW*`THM_LDL_ACCW-1:0] s_re,
    input  wire [  `THM_LDL_ALLW*`THM_LDL_ACCW-1:0] s_im,
    output wire                                     m_pivot,
    output wire [                  `THM_LDL_WB-1:0] m_pivot_value,
    output wire [               `THM_LDL_CTAGW-1:0] m_pivot_tag,
    input  wire                                     s_pivot_taken,
    input  wire                                     s_recip_valid,
    input  wire [               `THM_LDL_CTAGW-1:0] s_recip_tag,
    input  wire [                    `THM_RCPW-1:0] s_recip_r,
    input  wire [                   `THM_RCPEW-1:0] s_recip_e
);

  `include "thm_ldl_ops.vh"

  localparam LANES = `THM_LDL_ALLW;
  localparam SHARED = `THM_LDL_LANES;
  localparam GROUP = `THM_LDL_COVW;
  localparam ENGS = `THM_LDL_ENGS;
  localparam PAIR = `THM_LDL_PAIR;
  localparam WB = `THM_LDL_WB;
  localparam IW = `THM_LDL_IW;
  localparam SRCW = `THM_LDL_SRCW;

  // ==========================================================================
  // Record input
  // ==========================================================================
  // Records fill the two contexts in turn, and the contexts start, take
  // their whitening sets and finish in the same turn, which is task order.
  reg  [3:0] beat_reg;
  reg        in_ctx_reg;
  reg        start_ctx_reg;
  reg        old_ctx_reg;

  wire [1:0] ctx_free;
  wire [1:0] ctx_loaded;
  wire [1:0] ctx_done;
  wire [1:0] ctx_set;
  wire [1:0] ctx_load_last;
  wire [1:0] ctx_loading;

  wire       cov_fire = s_cov_valid & s_cov_ready;
  wire       record_end = cov_fire & (beat_reg == `THM_COV_BEATS - 1);
  wire       last_unused = s_cov_last;

  // A beat is written into the banks from the port over several cycles,
  // and taken in the cycle of its last words. The ready does not depend on
  // the valid, because the word count of a beat is known from its index.
  wire       load_busy = ctx_loading[in_ctx_reg];
  wire       load_start = s_cov_valid & ~load_busy & ctx_free[in_ctx_reg];

  assign s_cov_ready = ctx_load_last[in_ctx_reg] & (load_busy | ctx_free[in_ctx_reg]);

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg   <= 4'd0;
      in_ctx_reg <= 1'b0;
    end else if (cov_fire) begin
      beat_reg <= record_end ? 4'd0 : beat_reg + 4'd1;
      if (record_end) begin
        in_ctx_reg <= ~in_ctx_reg;
      end
    end
  end

  // ==========================================================================
  // Whitening sets
  // ==========================================================================
  // A context takes the next set before its first operation, and array B
  // releases the sets in the same order.
  reg  [1:0] credit_reg;
  reg        set_next_reg;

  wire       start = ctx_loaded[start_ctx_reg] & (credit_reg != 2'd0);
  wire       finish = |ctx_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg    <= `THM_WSETS;
      set_next_reg  <= 1'b0;
      start_ctx_reg <= 1'b0;
      old_ctx_reg   <= 1'b0;
    end else begin
      credit_reg <= credit_reg - {1'b0, start} + {1'b0, s_wfree};
      if (start) begin
        set_next_reg  <= ~set_next_reg;
        start_ctx_reg <= ~start_ctx_reg;
      end
      if (finish) begin
        old_ctx_reg <= ~old_ctx_reg;
      end
    end
  end

  // ==========================================================================
  // Contexts
  // ==========================================================================
  wire [                1:0] group_valid;
  wire [                7:0] group_col;
  wire [                7:0] group_row;
  wire [                1:0] group_ready;
  wire [                1:0] group_take;
  wire [         2*ENGS-1:0] read;
  wire [         4*ENGS-1:0] read_row;
  wire [         4*ENGS-1:0] read_beat;
  wire [         2*ENGS-1:0] eng_act;
  wire [         2*ENGS-1:0] eng_issue;
  wire [         4*ENGS-1:0] eng_col;
  wire [         4*ENGS-1:0] eng_row;
  wire [         4*ENGS-1:0] eng_beat;
  wire [       2*5*ENGS-1:0] beat_avail;
  wire [                1:0] l_valid;
  wire [                7:0] l_row;
  wire [                7:0] l_col;
  wire [                1:0] l_take;

  wire [       GROUP*WB-1:0] ctx_a_re                                                    [0:1];
  wire [       GROUP*WB-1:0] ctx_a_im                                                    [0:1];
  wire [        ENGS*WB-1:0] ctx_b_re                                                    [0:1];
  wire [        ENGS*WB-1:0] ctx_b_im                                                    [0:1];
  wire [        PAIR*WB-1:0] ctx_init_re                                                 [0:1];
  wire [        PAIR*WB-1:0] ctx_init_im                                                 [0:1];
  wire [             WB-1:0] ctx_l_re                                                    [0:1];
  wire [             WB-1:0] ctx_l_im                                                    [0:1];
  wire [      `THM_RCPW-1:0] ctx_l_r                                                     [0:1];
  wire [`THM_COV_SHIFTW-1:0] ctx_l_shift                                                 [0:1];

  wire [                1:0] pivot;
  wire [           2*WB-1:0] pivot_value;
  wire [                7:0] pivot_index;
  wire [                1:0] word;
  wire [                1:0] word_l;
  wire [ 2*`THM_WSET_AW-1:0] word_addr;
  wire [ 2*`THM_WSET_DW-1:0] word_data;
  wire [                1:0] word_go;
  wire [                1:0] pivot_taken;

  // older context first
  wire                       pivot_ctx = pivot[old_ctx_reg] ? old_ctx_reg : ~old_ctx_reg;

  assign pivot_taken[0] = s_pivot_taken & (pivot_ctx == 1'b0);
  assign pivot_taken[1] = s_pivot_taken & (pivot_ctx == 1'b1);

  // L words go first, because each frees its row buffer, then the older
  // context.
  wire young_ctx = ~old_ctx_reg;
  wire old_l = word[old_ctx_reg] & word_l[old_ctx_reg];
  wire young_l = word[young_ctx] & word_l[young_ctx];
  wire word_ctx = old_l ? old_ctx_reg : (young_l ? young_ctx :
      (word[old_ctx_reg] ? old_ctx_reg : young_ctx));

  assign word_go[0] = word[0] & (word_ctx == 1'b0);
  assign word_go[1] = word[1] & (word_ctx == 1'b1);

  genvar c;

  generate
    for (c = 0; c < 2; c = c + 1) begin : g_ctx
      thm_ldl_cov_ctx #(
          .CTX(c)
      ) u_ctx (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_load         (load_start && in_ctx_reg == c),
          .s_load_beat    (beat_reg),
          .s_load_data    (s_cov_data),
          .s_load_err     (s_cov_err),
          .m_load_last    (ctx_load_last[c]),
          .m_loading      (ctx_loading[c]),
          .m_free         (ctx_free[c]),
          .m_loaded       (ctx_loaded[c]),
          .s_oldest       (old_ctx_reg == c),
          .s_start        (start && start_ctx_reg == c),
          .s_start_set    (set_next_reg),
          .m_done         (ctx_done[c]),
          .m_set          (ctx_set[c]),
          .m_group_valid  (group_valid[c]),
          .m_group_col    (group_col[4*c+:4]),
          .m_group_row    (group_row[4*c+:4]),
          .m_group_ready  (group_ready[c]),
          .s_group_take   (group_take[c]),
          .s_read         (read[ENGS*c+:ENGS]),
          .s_read_row     (read_row),
          .s_read_beat    (read_beat),
          .s_eng_act      (eng_act[ENGS*c+:ENGS]),
          .s_issue        (eng_issue[ENGS*c+:ENGS]),
          .s_eng_col      (eng_col),
          .s_eng_row      (eng_row),
          .s_eng_beat     (eng_beat),
          .m_beat_avail   (beat_avail[5*ENGS*c+:5*ENGS]),
          .m_group_a_re   (ctx_a_re[c]),
          .m_group_a_im   (ctx_a_im[c]),
          .m_group_b_re   (ctx_b_re[c]),
          .m_group_b_im   (ctx_b_im[c]),
          .m_group_init_re(ctx_init_re[c]),
          .m_group_init_im(ctx_init_im[c]),
          .m_l_valid      (l_valid[c]),
          .m_l_row        (l_row[4*c+:4]),
          .m_l_col        (l_col[4*c+:4]),
          .s_l_take       (l_take[c]),
          .m_l_a_re       (ctx_l_re[c]),
          .m_l_a_im       (ctx_l_im[c]),
          .m_l_r          (ctx_l_r[c]),
          .m_l_shift      (ctx_l_shift[c]),
          .s_done         (s_done),
          .s_tag          (s_tag),
          .s_re           (s_re),
          .s_im           (s_im),
          .m_pivot        (pivot[c]),
          .m_pivot_value  (pivot_value[WB*c+:WB]),
          .m_pivot_index  (pivot_index[4*c+:4]),
          .s_pivot_taken  (pivot_taken[c]),
          .s_recip_valid  (s_recip_valid && s_recip_tag[4] == c),
          .s_recip_index  (s_recip_tag[3:0]),
          .s_recip_r      (s_recip_r),
          .s_recip_e      (s_recip_e),
          .m_word         (word[c]),
          .m_word_l       (word_l[c]),
          .m_word_addr    (word_addr[`THM_WSET_AW*c+:`THM_WSET_AW]),
          .m_word_data    (word_data[`THM_WSET_DW*c+:`THM_WSET_DW]),
          .s_word_go      (word_go[c])
      );
    end
  endgenerate

  // ==========================================================================
  // Issue
  // ==========================================================================
  wire [LANES*SRCW-1:0] lane_src;
  wire [     LANES-1:0] lane_zero;

  thm_ldl_cov_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_old        (old_ctx_reg),
      .s_group_valid(group_valid),
      .s_group_col  (group_col),
      .s_group_row  (group_row),
      .s_group_ready(group_ready),
      .s_beat_avail (beat_avail),
      .s_l_valid    (l_valid),
      .s_l_row      (l_row),
      .s_l_col      (l_col),
      .s_lent_free  (s_lent_free),
      .m_group_take (group_take),
      .m_read       (read),
      .m_read_row   (read_row),
      .m_read_beat  (read_beat),
      .m_eng_act    (eng_act),
      .m_eng_issue  (eng_issue),
      .m_eng_col    (eng_col),
      .m_eng_row    (eng_row),
      .m_eng_beat   (eng_beat),
      .m_l_take     (l_take),
      .m_issue      (m_issue),
      .m_src        (lane_src),
      .m_tag        (m_tag),
      .m_first      (m_first),
      .m_last       (m_last),
      .m_mode       (m_mode),
      .m_re_only    (m_re_only),
      .m_neg        (m_neg),
      .m_init_scale (m_init_scale),
      .m_zero       (lane_zero),
      .m_mults      (m_mults)
  );

  // ==========================================================================
  // Lane operands
  // ==========================================================================
  // Lane 2 + 2e + y takes row y of the group on engine e, and any lane
  // takes an l.
  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [SRCW-1:0] src = lane_src[SRCW*lane+:SRCW];
      wire            l_ctx = src == 3'd5;

      if (lane < SHARED) begin : g_shared
        assign m_a_re[WB*lane+:WB] = ctx_l_re[l_ctx];
        assign m_a_im[WB*lane+:WB] = ctx_l_im[l_ctx];
        assign m_b_re[WB*lane+:WB] = {{(WB - `THM_RCPW) {1'b0}}, ctx_l_r[l_ctx]};
        assign m_b_im[WB*lane+:WB] = {WB{1'b0}};
        assign m_init_re[IW*lane+:IW] = {IW{1'b0}};
        assign m_init_im[IW*lane+:IW] = {IW{1'b0}};
        assign m_shift[5*lane+:5] = ctx_l_shift[l_ctx];

        // Lent lanes take l entries alone, which never have a zero beat.
        wire unused_zero = lane_zero[lane];
      end else begin : g_own
        localparam X = lane - SHARED;
        localparam EG = X / PAIR;
        localparam Y = X % PAIR;
        wire          group_ctx = m_tag[`THM_LDL_LTAGW*lane+`THM_LDL_LTAGW-1];
        wire          grouped = ~src[2];
        wire          zero = lane_zero[lane];
        wire [WB-1:0] group_a_re = ctx_a_re[group_ctx][WB*X+:WB];
        wire [WB-1:0] group_a_im = ctx_a_im[group_ctx][WB*X+:WB];
        wire [WB-1:0] group_b_re = ctx_b_re[group_ctx][WB*EG+:WB];
        wire [WB-1:0] group_b_im = ctx_b_im[group_ctx][WB*EG+:WB];
        wire [WB-1:0] init_re = ctx_init_re[group_ctx][WB*Y+:WB];
        wire [WB-1:0] init_im = ctx_init_im[group_ctx][WB*Y+:WB];

        assign m_a_re[WB*lane+:WB] = grouped ? (zero ? {WB{1'b0}} : group_a_re) : ctx_l_re[l_ctx];
        assign m_a_im[WB*lane+:WB] = grouped ? (zero ? {WB{1'b0}} : group_a_im) : ctx_l_im[l_ctx];
        assign m_b_re[WB*lane+:WB] = grouped ? (zero ? {WB{1'b0}} : group_b_re) :
            {{(WB - `THM_RCPW) {1'b0}}, ctx_l_r[l_ctx]};
        assign m_b_im[WB*lane+:WB] = (grouped && !zero) ? group_b_im : {WB{1'b0}};
        assign m_init_re[IW*lane+:IW] = grouped ? {init_re[WB-1], init_re} : {IW{1'b0}};
        assign m_init_im[IW*lane+:IW] = grouped ? {init_im[WB-1], init_im} : {IW{1'b0}};
        assign m_shift[5*lane+:5] = grouped ? 5'd0 : ctx_l_shift[l_ctx];
      end
    end
  endgenerate

  // ==========================================================================
  // Pivots to the reciprocal
  // ==========================================================================
  assign m_pivot       = |pivot;
  assign m_pivot_value = pivot_value[WB*pivot_ctx+:WB];
  assign m_pivot_tag   = {pivot_ctx, pivot_index[4*pivot_ctx+:4]};

  // ==========================================================================
  // Write port and completion
  // ==========================================================================
  // Word 136 is written last and completes the set for array B.
  always @(posedge clk) begin
    if (!rst_n) begin
      m_wset_we  <= 1'b0;
      m_wset_set <= {`THM_WSET_IW{1'b0}};
    end else begin
      m_wset_we  <= |word;
      m_wset_set <= ctx_set[word_ctx];
    end
  end

  always @(posedge clk) begin
    m_wset_addr <= word_addr[`THM_WSET_AW*word_ctx+:`THM_WSET_AW];
    m_wset_data <= word_data[`THM_WSET_DW*word_ctx+:`THM_WSET_DW];
  end

  wire unused = last_unused;

endmodule
