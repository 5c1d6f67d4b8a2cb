// ============================================================================
// thm_ldl_input.v : LDL Gram and variance input, factor task registers
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_input (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_gram_valid,
    output wire                   s_gram_ready,
    input  wire                   s_gram_last,
    input  wire [  `THM_TK_W-1:0] s_gram_tok,
    input  wire [    `THM_TW-1:0] s_gram_n0,
    input  wire [ `THM_BEXPW-1:0] s_gram_bexp,
    input  wire                   s_gram_cflag,
    input  wire [  `THM_RSCW-1:0] s_gram_rsc,
    input  wire                   s_var_valid,
    output wire                   s_var_ready,
    input  wire                   s_handoff,
    input  wire [    `THM_NL-1:0] s_rs_valid,
    input  wire [    `THM_NL-1:0] s_p_valid,
    output wire                   m_gram_fire,
    output wire                   m_var_fire,
    output wire                   m_first_start,
    output wire                   m_prior_done,
    output wire                   m_active,
    output wire [  `THM_TK_W-1:0] m_tok,
    output wire [    `THM_TW-1:0] m_n0,
    output wire [ `THM_BEXPW-1:0] m_bexp,
    output wire                   m_cflag,
    output wire [  `THM_RSCW-1:0] m_rsc,
    output wire [   `THM_NLW-1:0] m_nl,
    output wire                   m_pass,
    output wire [`THM_LAYERW-1:0] m_in_row,
    output wire [`THM_LAYERW-1:0] m_in_col
);

  `include "thm_ldl_ops.vh"

  localparam NLMAX = 8;

  reg                   active_reg;
  reg  [ `THM_TK_W-1:0] tok_reg;
  reg  [          23:0] n0_reg;
  reg  [`THM_BEXPW-1:0] bexp_reg;
  reg                   cflag_reg;
  reg  [ `THM_RSCW-1:0] rsc_reg;
  reg  [           3:0] nl_reg;
  reg                   pass_reg;

  reg  [           2:0] in_row_reg;
  reg  [           2:0] in_col_reg;
  reg                   in_done_reg;
  reg                   var_full_reg;
  reg                   var_used_reg;

  wire                  gram_fire = s_gram_valid & s_gram_ready;
  wire                  var_fire = s_var_valid & s_var_ready;
  wire                  task_start = gram_fire & ~active_reg;

  wire [           3:0] gram_nl = s_gram_tok[`THM_TK_NL];
  wire [           3:0] nl_now = active_reg ? nl_reg : gram_nl;
  wire [           3:0] nl_last = nl_now - 4'd1;
  wire [     NLMAX-1:0] layer_mask = layer_bits(nl_reg);

  // ==========================================================================
  // Variance buffer
  // ==========================================================================
  // A variance beat is taken as soon as the buffer is free, which is once
  // the feedback task before has formed its prior terms, so that its
  // reciprocals are ready when its task starts.
  assign s_var_ready = ~var_full_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      var_full_reg <= 1'b0;
      var_used_reg <= 1'b0;
    end else begin
      if (var_fire) begin
        var_full_reg <= 1'b1;
      end else if (m_prior_done) begin
        var_full_reg <= 1'b0;
      end
      if (s_handoff) begin
        var_used_reg <= 1'b0;
      end else if (m_prior_done) begin
        var_used_reg <= 1'b1;
      end
    end
  end

  // The buffer is released only after all eight reciprocals have returned,
  // so that no result of an old variance beat lands after the release.
  assign m_prior_done = active_reg & pass_reg & ~var_used_reg & (&s_rs_valid) &
      ((s_p_valid & layer_mask) == layer_mask);

  // ==========================================================================
  // Gram entries
  // ==========================================================================
  assign s_gram_ready = ~in_done_reg;

  always @(posedge clk) begin
    if (!rst_n || s_handoff) begin
      active_reg  <= 1'b0;
      in_row_reg  <= 3'd0;
      in_col_reg  <= 3'd0;
      in_done_reg <= 1'b0;
    end else begin
      if (gram_fire) begin
        active_reg <= 1'b1;
        if ({1'b0, in_col_reg} == nl_last) begin
          in_row_reg <= in_row_reg + 3'd1;
          in_col_reg <= in_row_reg + 3'd1;
        end else begin
          in_col_reg <= in_col_reg + 3'd1;
        end
        if (s_gram_last) begin
          in_done_reg <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Task registers
  // ==========================================================================
  always @(posedge clk) begin
    if (task_start) begin
      tok_reg <= s_gram_tok;
      n0_reg <= s_gram_n0;
      bexp_reg <= s_gram_bexp;
      cflag_reg <= s_gram_cflag;
      rsc_reg <= s_gram_rsc;
      nl_reg <= gram_nl;
      pass_reg <= s_gram_tok[`THM_TK_PASS];
    end
  end

  assign m_gram_fire   = gram_fire;
  assign m_var_fire    = var_fire;
  assign m_first_start = task_start & ~s_gram_tok[`THM_TK_PASS];
  assign m_active      = active_reg;
  assign m_tok         = tok_reg;
  assign m_n0          = n0_reg;
  assign m_bexp        = bexp_reg;
  assign m_cflag       = cflag_reg;
  assign m_rsc         = rsc_reg;
  assign m_nl          = nl_reg;
  assign m_pass        = pass_reg;
  assign m_in_row      = in_row_reg;
  assign m_in_col      = in_col_reg;

endmodule
