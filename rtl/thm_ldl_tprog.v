// ============================================================================
// thm_ldl_tprog.v : LDL tail program, S, beta, den and P
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_tprog (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_restart,
    input  wire                    s_active,
    input  wire [    `THM_NLW-1:0] s_nl,
    input  wire                    s_take,
    output reg  [`THM_LDL_OPW-1:0] m_kind,
    output reg  [ `THM_LAYERW-1:0] m_row,
    output wire                    m_pending
);

  `include "thm_ldl_ops.vh"

  localparam [1:0] TS_S = 2'd0;
  localparam [1:0] TS_BN = 2'd1;
  localparam [1:0] TS_M = 2'd2;
  localparam [1:0] TS_END = 2'd3;

  reg [1:0] stage_reg;
  reg [3:0] item_reg;

  // B and N alternate per layer
  wire [3:0] stage_items = (stage_reg == TS_BN) ? {s_nl[2:0], 1'b0} : s_nl;
  wire       stage_wrap = (item_reg + 4'd1 == stage_items) ||
      ((stage_reg == TS_BN) && (item_reg == 4'd15));

  always @(posedge clk) begin
    if (!rst_n || s_restart) begin
      stage_reg <= TS_S;
      item_reg  <= 4'd0;
    end else if (s_take) begin
      if (stage_wrap) begin
        stage_reg <= stage_reg + 2'd1;
        item_reg  <= 4'd0;
      end else begin
        item_reg <= item_reg + 4'd1;
      end
    end
  end

  always @(*) begin
    m_row = item_reg[2:0];
    case (stage_reg)
      TS_S: m_kind = OP_S;
      TS_BN: begin
        m_kind = item_reg[0] ? OP_N : OP_B;
        m_row  = item_reg[3:1];
      end
      TS_M: m_kind = OP_M;
      default: m_kind = OP_M;
    endcase
  end

  assign m_pending = s_active & (stage_reg != TS_END);

endmodule
