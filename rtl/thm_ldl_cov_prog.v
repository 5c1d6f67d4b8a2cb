// ============================================================================
// thm_ldl_cov_prog.v : LDL covariance programs of one context
// ============================================================================
module thm_ldl_cov_prog (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       s_restart,
    input  wire       s_run,
    input  wire       s_chain_take,
    output reg  [3:0] m_chain_kind,
    output reg  [3:0] m_chain_row,
    output reg  [3:0] m_chain_col,
    output wire       m_chain_pending,
    input  wire       s_t_take,
    output wire [3:0] m_t_row,
    output wire [3:0] m_t_col,
    output wire       m_t_pending,
    output wire       m_t_first,
    output wire       m_done
);

  `include "thm_ldl_ops.vh"

  // ==========================================================================
  // Chain program
  // ==========================================================================
  // d_0, then per column j: d(j + 1), which waits in its lane for
  // l(j + 1, j), and the l of column j
  localparam [1:0] CS_D0 = 2'd0;
  localparam [1:0] CS_DN = 2'd1;
  localparam [1:0] CS_L = 2'd2;
  localparam [1:0] CS_END = 2'd3;

  reg [1:0] chain_reg;
  reg [3:0] chain_col_reg;
  reg [3:0] chain_item_reg;

  reg [1:0] chain_next;
  reg [3:0] chain_col_next;
  reg [3:0] chain_item_next;

  always @(*) begin
    chain_next      = chain_reg;
    chain_col_next  = chain_col_reg;
    chain_item_next = chain_item_reg;
    case (chain_reg)
      CS_D0:   chain_next = CS_DN;
      CS_DN: begin
        chain_next      = CS_L;
        chain_item_next = chain_col_reg + 4'd1;
      end
      CS_L: begin
        chain_item_next = chain_item_reg + 4'd1;
        if (chain_item_reg == 4'd15) begin
          chain_next     = (chain_col_reg == 4'd14) ? CS_END : CS_DN;
          chain_col_next = chain_col_reg + 4'd1;
        end
      end
      default: chain_next = CS_END;
    endcase
  end

  // The operation at the head is registered with the position, because it
  // starts the lane choice.
  function [11:0] chain_op;
    input [1:0] stage;
    input [3:0] col;
    input [3:0] item;
    begin
      case (stage)
        CS_D0:   chain_op = {OP_CD, 4'd0, 4'd0};
        CS_DN:   chain_op = {OP_CD, col + 4'd1, col + 4'd1};
        default: chain_op = {OP_CL, item, col};
      endcase
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || s_restart) begin
      chain_reg                                <= CS_D0;
      chain_col_reg                            <= 4'd0;
      chain_item_reg                           <= 4'd0;
      {m_chain_kind, m_chain_row, m_chain_col} <= chain_op(CS_D0, 4'd0, 4'd0);
    end else if (s_chain_take) begin
      chain_reg <= chain_next;
      chain_col_reg <= chain_col_next;
      chain_item_reg <= chain_item_next;
      {m_chain_kind, m_chain_row, m_chain_col} <= chain_op(
          chain_next, chain_col_next, chain_item_next
      );
    end
  end

  // ==========================================================================
  // t program
  // ==========================================================================
  // t of columns 1 to 14, row by row. The first entry of a column leads to
  // the next pivot.
  reg [3:0] t_row_reg;
  reg [3:0] t_col_reg;
  reg       t_end_reg;
  reg       t_first_reg;

  always @(posedge clk) begin
    if (!rst_n || s_restart) begin
      t_row_reg   <= 4'd2;
      t_col_reg   <= 4'd1;
      t_end_reg   <= 1'b0;
      t_first_reg <= 1'b1;
    end else if (s_t_take) begin
      t_row_reg   <= t_row_reg + 4'd1;
      t_first_reg <= 1'b0;
      if (t_row_reg == 4'd15) begin
        t_col_reg   <= t_col_reg + 4'd1;
        t_row_reg   <= t_col_reg + 4'd2;
        t_first_reg <= 1'b1;
        if (t_col_reg == 4'd14) begin
          t_end_reg <= 1'b1;
        end
      end
    end
  end

  assign m_t_row         = t_row_reg;
  assign m_t_col         = t_col_reg;
  assign m_t_first       = t_first_reg;
  assign m_t_pending     = s_run & ~t_end_reg;
  assign m_chain_pending = s_run & (chain_reg != CS_END);
  assign m_done          = (chain_reg == CS_END) & t_end_reg;

endmodule
