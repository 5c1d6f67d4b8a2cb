// ============================================================================
// thm_ldl_cov.v : LDL covariance program, R into a whitening set
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_cov #(
    parameter LANES  = 6,
    parameter SHARED = 2,
    parameter TAGW   = 13,
    parameter WB     = 29,
    parameter IW     = 30,
    parameter ACCW   = 61
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_cov_valid,
    output wire                      s_cov_ready,
    input  wire [       `THM_DW-1:0] s_cov_data,
    input  wire                      s_cov_err,
    input  wire                      s_cov_last,
    output reg                       m_wset_we,
    output reg  [  `THM_WSET_IW-1:0] m_wset_set,
    output reg  [  `THM_WSET_AW-1:0] m_wset_addr,
    output reg  [  `THM_WSET_DW-1:0] m_wset_data,
    input  wire                      s_wfree,
    input  wire [        SHARED-1:0] s_lent_free,
    output wire [         LANES-1:0] m_issue,
    output wire [    TAGW*LANES-1:0] m_tag,
    output wire [         LANES-1:0] m_first,
    output wire [         LANES-1:0] m_last,
    output wire [       2*LANES-1:0] m_mode,
    output wire [         LANES-1:0] m_re_only,
    output wire [         LANES-1:0] m_neg,
    output wire [       2*LANES-1:0] m_init_scale,
    output wire [      WB*LANES-1:0] m_a_re,
    output wire [      WB*LANES-1:0] m_a_im,
    output wire [      WB*LANES-1:0] m_b_re,
    output wire [      WB*LANES-1:0] m_b_im,
    output wire [      IW*LANES-1:0] m_init_re,
    output wire [      IW*LANES-1:0] m_init_im,
    output wire [       5*LANES-1:0] m_shift,
    output wire [       2*LANES-1:0] m_mults,
    input  wire [         LANES-1:0] s_done,
    input  wire [    TAGW*LANES-1:0] s_tag,
    input  wire [    ACCW*LANES-1:0] s_re,
    input  wire [    ACCW*LANES-1:0] s_im,
    output wire                      m_pivot,
    output wire [            WB-1:0] m_pivot_value,
    output wire [`THM_LDL_CTAGW-1:0] m_pivot_tag,
    input  wire                      s_pivot_taken,
    input  wire                      s_recip_valid,
    input  wire [`THM_LDL_CTAGW-1:0] s_recip_tag,
    input  wire [              17:0] s_recip_r,
    input  wire [               5:0] s_recip_e
);

  `include "thm_ldl_ops.vh"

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
  wire [1:0] ctx_run;
  wire [1:0] ctx_done;
  wire [1:0] ctx_flag;
  wire [1:0] ctx_set;

  wire       cov_fire = s_cov_valid & s_cov_ready;
  wire       record_end = cov_fire & (beat_reg == `THM_COV_BEATS - 1);
  wire       last_unused = s_cov_last;

  assign s_cov_ready = ctx_free[in_ctx_reg];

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

  // A beat is registered before it reaches its context, because the
  // largest diagonal entry is searched over it in the next cycle. Its
  // context still counts as free, so it takes the beat.
  reg               load_reg;
  reg               load_ctx_reg;
  reg [        3:0] load_beat_reg;
  reg [`THM_DW-1:0] load_data_reg;
  reg               load_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_reg <= 1'b0;
    end else begin
      load_reg <= cov_fire;
    end
  end

  always @(posedge clk) begin
    if (cov_fire) begin
      load_ctx_reg  <= in_ctx_reg;
      load_beat_reg <= beat_reg;
      load_data_reg <= s_cov_data;
      load_err_reg  <= s_cov_err;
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
  wire [               7:0] chain_kind;
  wire [               7:0] chain_row;
  wire [               7:0] chain_col;
  wire [               1:0] chain_pending;
  wire [               1:0] chain_take;
  wire [               7:0] t_row;
  wire [               7:0] t_col;
  wire [               1:0] t_pending;
  wire [               1:0] t_first;
  wire [               1:0] t_take;
  wire [             255:0] t_valid;
  wire [             255:0] l_valid;
  wire [              31:0] r_valid;

  wire [       4*LANES-1:0] lane_kind;
  wire [         LANES-1:0] lane_ctx;
  wire [       4*LANES-1:0] lane_row;
  wire [       4*LANES-1:0] lane_col;
  wire [       4*LANES-1:0] lane_beat;
  wire [         LANES-1:0] lane_zero;

  wire [      WB*LANES-1:0] ctx_a_re                                                    [0:1];
  wire [      WB*LANES-1:0] ctx_a_im                                                    [0:1];
  wire [      WB*LANES-1:0] ctx_b_re                                                    [0:1];
  wire [      WB*LANES-1:0] ctx_b_im                                                    [0:1];
  wire [      IW*LANES-1:0] ctx_init_re                                                 [0:1];
  wire [      IW*LANES-1:0] ctx_init_im                                                 [0:1];
  wire [       5*LANES-1:0] ctx_shift                                                   [0:1];

  wire [               1:0] pivot;
  wire [          2*WB-1:0] pivot_value;
  wire [               7:0] pivot_index;
  wire [               1:0] word;
  wire [2*`THM_WSET_AW-1:0] word_addr;
  wire [2*`THM_WSET_DW-1:0] word_data;
  wire [               1:0] word_go;
  wire [               1:0] pivot_taken;

  // the pivot of the older context goes first
  wire                      pivot_ctx = pivot[old_ctx_reg] ? old_ctx_reg : ~old_ctx_reg;

  assign pivot_taken[0] = s_pivot_taken & (pivot_ctx == 1'b0);
  assign pivot_taken[1] = s_pivot_taken & (pivot_ctx == 1'b1);

  // the older context has the write port when it has a word
  wire word_ctx = word[old_ctx_reg] ? old_ctx_reg : ~old_ctx_reg;

  assign word_go[0] = word[0] & (word_ctx == 1'b0);
  assign word_go[1] = word[1] & (word_ctx == 1'b1);

  genvar c;

  generate
    for (c = 0; c < 2; c = c + 1) begin : g_ctx
      thm_ldl_cov_ctx #(
          .CTX   (c),
          .LANES (LANES),
          .SHARED(SHARED),
          .TAGW  (TAGW),
          .WB    (WB),
          .IW    (IW),
          .ACCW  (ACCW)
      ) u_ctx (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_load         (load_reg && load_ctx_reg == c),
          .s_load_beat    (load_beat_reg),
          .s_load_data    (load_data_reg),
          .s_load_err     (load_err_reg),
          .m_free         (ctx_free[c]),
          .m_loaded       (ctx_loaded[c]),
          .s_oldest       (old_ctx_reg == c),
          .s_start        (start && start_ctx_reg == c),
          .s_start_set    (set_next_reg),
          .m_run          (ctx_run[c]),
          .m_done         (ctx_done[c]),
          .m_flag         (ctx_flag[c]),
          .m_set          (ctx_set[c]),
          .s_lane_kind    (lane_kind),
          .s_lane_row     (lane_row),
          .s_lane_col     (lane_col),
          .s_lane_beat    (lane_beat),
          .s_lane_zero    (lane_zero),
          .m_a_re         (ctx_a_re[c]),
          .m_a_im         (ctx_a_im[c]),
          .m_b_re         (ctx_b_re[c]),
          .m_b_im         (ctx_b_im[c]),
          .m_init_re      (ctx_init_re[c]),
          .m_init_im      (ctx_init_im[c]),
          .m_shift        (ctx_shift[c]),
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
          .m_chain_kind   (chain_kind[4*c+:4]),
          .m_chain_row    (chain_row[4*c+:4]),
          .m_chain_col    (chain_col[4*c+:4]),
          .m_chain_pending(chain_pending[c]),
          .s_chain_take   (chain_take[c]),
          .m_t_row        (t_row[4*c+:4]),
          .m_t_col        (t_col[4*c+:4]),
          .m_t_pending    (t_pending[c]),
          .m_t_first      (t_first[c]),
          .s_t_take       (t_take[c]),
          .m_t_valid      (t_valid[128*c+:128]),
          .m_l_valid      (l_valid[128*c+:128]),
          .m_r_valid      (r_valid[16*c+:16]),
          .m_word         (word[c]),
          .m_word_addr    (word_addr[`THM_WSET_AW*c+:`THM_WSET_AW]),
          .m_word_data    (word_data[`THM_WSET_DW*c+:`THM_WSET_DW]),
          .s_word_go      (word_go[c])
      );
    end
  endgenerate

  // ==========================================================================
  // Issue
  // ==========================================================================
  thm_ldl_cov_issue #(
      .LANES (LANES),
      .SHARED(SHARED)
  ) u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_old          (old_ctx_reg),
      .s_chain_kind   (chain_kind),
      .s_chain_row    (chain_row),
      .s_chain_col    (chain_col),
      .s_chain_pending(chain_pending),
      .s_t_row        (t_row),
      .s_t_col        (t_col),
      .s_t_pending    (t_pending),
      .s_t_first      (t_first),
      .s_t_valid      (t_valid),
      .s_l_valid      (l_valid),
      .s_r_valid      (r_valid),
      .s_lent_free    (s_lent_free),
      .m_chain_take   (chain_take),
      .m_t_take       (t_take),
      .m_issue        (m_issue),
      .m_kind         (lane_kind),
      .m_ctx          (lane_ctx),
      .m_row          (lane_row),
      .m_col          (lane_col),
      .m_beat         (lane_beat),
      .m_last         (m_last),
      .m_zero         (lane_zero),
      .m_mults        (m_mults)
  );

  // ==========================================================================
  // Lane fields
  // ==========================================================================
  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [3:0] kind = lane_kind[4*lane+:4];
      wire [3:0] row = lane_row[4*lane+:4];
      wire [3:0] col = lane_col[4*lane+:4];
      wire       ctx = lane_ctx[lane];
      wire       scale = kind == OP_CL;

      assign m_tag[TAGW*lane+:TAGW] = {ctx, row[3], col[3], kind, row[2:0], col[2:0]};
      assign m_first[lane] = lane_beat[4*lane+:4] == 4'd0;
      assign m_mode[2*lane+:2] = scale ? MODE_SCALE : MODE_CPLX;
      assign m_re_only[lane] = kind == OP_CD;
      assign m_neg[lane] = ~scale;
      assign m_init_scale[2*lane+:2] = scale ? INIT_PLAIN : INIT_W;
      assign m_a_re[WB*lane+:WB] = ctx ? ctx_a_re[1][WB*lane+:WB] : ctx_a_re[0][WB*lane+:WB];
      assign m_a_im[WB*lane+:WB] = ctx ? ctx_a_im[1][WB*lane+:WB] : ctx_a_im[0][WB*lane+:WB];
      assign m_b_re[WB*lane+:WB] = ctx ? ctx_b_re[1][WB*lane+:WB] : ctx_b_re[0][WB*lane+:WB];
      assign m_b_im[WB*lane+:WB] = ctx ? ctx_b_im[1][WB*lane+:WB] : ctx_b_im[0][WB*lane+:WB];
      assign m_init_re[IW*lane+:IW] = ctx ? ctx_init_re[1][IW*lane+:IW] :
          ctx_init_re[0][IW*lane+:IW];
      assign m_init_im[IW*lane+:IW] = ctx ? ctx_init_im[1][IW*lane+:IW] :
          ctx_init_im[0][IW*lane+:IW];
      assign m_shift[5*lane+:5] = ctx ? ctx_shift[1][5*lane+:5] : ctx_shift[0][5*lane+:5];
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
  // Word 136 is written last and completes the set for array B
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

  wire unused = ^{ctx_run, ctx_flag, last_unused};

endmodule
