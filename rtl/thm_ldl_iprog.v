// ============================================================================
// thm_ldl_iprog.v : LDL inverse program, V and q
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_iprog (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_restart,
    input  wire                    s_active,
    input  wire                    s_start,
    input  wire [    `THM_NLW-1:0] s_nl,
    input  wire                    s_take,
    output reg  [`THM_LDL_OPW-1:0] m_kind,
    output reg  [ `THM_LAYERW-1:0] m_row,
    output wire [ `THM_LAYERW-1:0] m_cidx,
    output wire                    m_pending,
    output wire                    m_done
);

  `include "thm_ldl_ops.vh"

  // ==========================================================================
  // Stages
  // ==========================================================================
  // V of row r and Q of row r - 1 per row from row 2, then Q of the last row
  localparam [1:0] VS_V = 2'd0;
  localparam [1:0] VS_Q = 2'd1;
  localparam [1:0] VS_QL = 2'd2;
  localparam [1:0] VS_END = 2'd3;

  reg  [1:0] stage_reg;
  reg  [2:0] row_reg;
  reg  [2:0] item_reg;

  reg  [1:0] stage_next;
  reg  [2:0] row_next;
  reg  [2:0] item_next;

  wire [3:0] row_after = {1'b0, row_reg} + 4'd1;

  always @(*) begin
    stage_next = stage_reg;
    row_next   = row_reg;
    item_next  = item_reg + 3'd1;
    case (stage_reg)
      VS_V: begin
        if (item_reg + 3'd2 == row_reg) begin
          item_next  = 3'd0;
          stage_next = VS_Q;
        end
      end
      VS_Q: begin
        if ({1'b0, item_reg} + 4'd2 >= {1'b0, row_reg}) begin
          item_next = 3'd0;
          if (row_after < s_nl) begin
            stage_next = VS_V;
            row_next   = row_reg + 3'd1;
          end else begin
            stage_next = VS_QL;
          end
        end
      end
      VS_QL: begin
        if ({1'b0, item_reg} + 4'd2 >= s_nl) begin
          stage_next = VS_END;
        end
      end
      default: stage_next = VS_END;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || s_restart) begin
      stage_reg <= VS_V;
      row_reg   <= 3'd2;
      item_reg  <= 3'd0;
    end else if (s_active && s_start) begin
      if (s_nl == 4'd1) begin
        stage_reg <= VS_END;
      end else if (s_nl == 4'd2) begin
        stage_reg <= VS_QL;
      end
    end else if (s_take) begin
      stage_reg <= stage_next;
      row_reg   <= row_next;
      item_reg  <= item_next;
    end
  end

  // ==========================================================================
  // Operation at the position
  // ==========================================================================
  // one entry of Q a beat
  always @(*) begin
    case (stage_reg)
      VS_V: begin
        m_kind = OP_V;
        m_row  = row_reg;
      end
      VS_Q: begin
        m_kind = OP_Q;
        m_row  = row_reg - 3'd1;
      end
      default: begin
        m_kind = OP_Q;
        m_row  = s_nl[2:0] - 3'd1;
      end
    endcase
  end

  assign m_cidx    = item_reg;
  assign m_pending = s_active & ~s_start & (stage_reg != VS_END);
  assign m_done    = stage_reg == VS_END;

endmodule
