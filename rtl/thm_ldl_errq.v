// ============================================================================
// thm_ldl_errq.v : LDL queue of COV read errors for Solve tokens
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_errq (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 s_cov_valid,
    input  wire                 s_cov_ready,
    input  wire                 s_cov_err,
    input  wire                 s_cov_last,
    input  wire [`THM_SK_W-1:0] s_tok_data,
    input  wire                 m_tok_valid,
    input  wire                 m_tok_ready,
    output reg  [`THM_SK_W-1:0] m_tok_data
);

  // ==========================================================================
  // COV read errors
  // ==========================================================================
  // A failed COV beat zeroes R, which flags the segment, and it must also set
  // ERR in the Solve token of its task. One bit per record is queued in task
  // order and taken by the token of the next IRC first-pass task. The queue
  // is deeper than the tasks that lie between the COV stream and the token,
  // and a record that finds it full is not queued.
  localparam ERRQ = 16;

  reg [ERRQ-1:0] err_queue_reg;
  reg [3:0] err_head_reg;
  reg [3:0] err_tail_reg;
  reg [4:0] err_count_reg;
  reg err_record_reg;

  wire err_full = err_count_reg == 5'd16;
  wire cov_fire = s_cov_valid && s_cov_ready;
  wire err_push = cov_fire && s_cov_last && !err_full;
  wire tok_first_irc = s_tok_data[`THM_TK_IRC] && !s_tok_data[`THM_TK_PASS];
  wire err_pop = m_tok_valid && m_tok_ready && tok_first_irc && (err_count_reg != 5'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      err_head_reg   <= 4'd0;
      err_tail_reg   <= 4'd0;
      err_count_reg  <= 5'd0;
      err_record_reg <= 1'b0;
    end else begin
      if (cov_fire) begin
        err_record_reg <= s_cov_last ? 1'b0 : (err_record_reg | s_cov_err);
      end
      if (err_push) begin
        err_tail_reg <= err_tail_reg + 4'd1;
      end
      if (err_pop) begin
        err_head_reg <= err_head_reg + 4'd1;
      end
      err_count_reg <= err_count_reg + {4'd0, err_push} - {4'd0, err_pop};
    end
  end

  always @(posedge clk) begin
    if (err_push) begin
      err_queue_reg[err_tail_reg] <= err_record_reg | s_cov_err;
    end
  end

  always @(*) begin
    m_tok_data = s_tok_data;
    if (tok_first_irc && err_count_reg != 5'd0 && err_queue_reg[err_head_reg]) begin
      m_tok_data[`THM_TK_ERR] = 1'b1;
    end
  end

  // ==========================================================================

endmodule
