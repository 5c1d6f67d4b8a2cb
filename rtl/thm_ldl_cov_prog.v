// ============================================================================
// thm_ldl_cov_prog.v : LDL covariance group and l programs of one context
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_cov_prog (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_restart,
    input  wire                     s_run,
    input  wire                     s_group_take,
    output wire [`THM_COV_IDXW-1:0] m_group_col,
    output wire [`THM_COV_IDXW-1:0] m_group_row,
    output wire                     m_group_pending,
    input  wire                     s_l_take,
    output wire [`THM_COV_IDXW-1:0] m_l_row,
    output wire [`THM_COV_IDXW-1:0] m_l_col,
    output wire                     m_l_pending
);

  // ==========================================================================
  // Group program
  // ==========================================================================
  // Column j holds d_j and the t of rows j + 1 to 15, in groups of two
  // rows from row j. Column 0 copies R's column into W with zero beats.
  reg  [`THM_COV_IDXW-1:0] col_reg;
  reg  [`THM_COV_IDXW-1:0] row_reg;
  reg                      group_end_reg;

  wire                     column_end = row_reg >= 4'd14;

  always @(posedge clk) begin
    if (!rst_n || s_restart) begin
      col_reg       <= 4'd0;
      row_reg       <= 4'd0;
      group_end_reg <= 1'b0;
    end else if (s_group_take) begin
      if (column_end) begin
        col_reg <= col_reg + 4'd1;
        row_reg <= col_reg + 4'd1;
        if (col_reg == 4'd15) begin
          group_end_reg <= 1'b1;
        end
      end else begin
        row_reg <= row_reg + 4'd2;
      end
    end
  end

  // ==========================================================================
  // l program
  // ==========================================================================
  // l of row i, columns 0 to i - 1, rows 1 to 15 in turn
  reg [`THM_COV_IDXW-1:0] l_row_reg;
  reg [`THM_COV_IDXW-1:0] l_col_reg;
  reg                     l_end_reg;

  always @(posedge clk) begin
    if (!rst_n || s_restart) begin
      l_row_reg <= 4'd1;
      l_col_reg <= 4'd0;
      l_end_reg <= 1'b0;
    end else if (s_l_take) begin
      l_col_reg <= l_col_reg + 4'd1;
      if (l_col_reg == l_row_reg - 4'd1) begin
        l_col_reg <= 4'd0;
        l_row_reg <= l_row_reg + 4'd1;
        if (l_row_reg == 4'd15) begin
          l_end_reg <= 1'b1;
        end
      end
    end
  end

  assign m_group_col     = col_reg;
  assign m_group_row     = row_reg;
  assign m_group_pending = s_run & ~group_end_reg;
  assign m_l_row         = l_row_reg;
  assign m_l_col         = l_col_reg;
  assign m_l_pending     = s_run & ~l_end_reg;

endmodule
