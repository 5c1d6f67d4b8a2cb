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

  always @(posedge clk) begin
    if (!rst_n || s_restart) begin
      chain_reg      <= CS_D0;
      chain_col_reg  <= 4'd0;
      chain_item_reg <= 4'd0;
    end else if (s_chain_take) begin
      case (chain_reg)
        CS_D0:   chain_reg <= CS_DN;
        CS_DN: begin
          chain_reg      <= CS_L;
          chain_item_reg <= chain_col_reg + 4'd1;
        end
        CS_L: begin
          chain_item_reg <= chain_item_reg + 4'd1;
          if (chain_item_reg == 4'd15) begin
            chain_reg     <= (chain_col_reg == 4'd14) ? CS_END : CS_DN;
            chain_col_reg <= chain_col_reg + 4'd1;
          end
        end
        default: chain_reg <= CS_END;
      endcase
    end
  end

  always @(*) begin
    m_chain_kind = OP_CL;
    m_chain_row  = chain_item_reg;
    m_chain_col  = chain_col_reg;
    case (chain_reg)
      CS_D0: begin
        m_chain_kind = OP_CD;
        m_chain_row  = 4'd0;
        m_chain_col  = 4'd0;
      end
      CS_DN: begin
        m_chain_kind = OP_CD;
        m_chain_row  = chain_col_reg + 4'd1;
        m_chain_col  = chain_col_reg + 4'd1;
      end
      default: m_chain_kind = OP_CL;
    endcase
  end

  // ==========================================================================
  // t program
  // ==========================================================================
  // t of columns 1 to 14, row by row. The first entry of a column leads to
  // the next pivot.
  reg [3:0] t_row_reg;
  reg [3:0] t_col_reg;
  reg       t_end_reg;

  always @(posedge clk) begin
    if (!rst_n || s_restart) begin
      t_row_reg <= 4'd2;
      t_col_reg <= 4'd1;
      t_end_reg <= 1'b0;
    end else if (s_t_take) begin
      t_row_reg <= t_row_reg + 4'd1;
      if (t_row_reg == 4'd15) begin
        t_col_reg <= t_col_reg + 4'd1;
        t_row_reg <= t_col_reg + 4'd2;
        if (t_col_reg == 4'd14) begin
          t_end_reg <= 1'b1;
        end
      end
    end
  end

  assign m_t_row         = t_row_reg;
  assign m_t_col         = t_col_reg;
  assign m_t_first       = t_row_reg == t_col_reg + 4'd1;
  assign m_t_pending     = s_run & ~t_end_reg;
  assign m_chain_pending = s_run & (chain_reg != CS_END);
  assign m_done          = (chain_reg == CS_END) & t_end_reg;

endmodule
