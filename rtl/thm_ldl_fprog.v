// ============================================================================
// thm_ldl_fprog.v : LDL factor program
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_fprog (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_restart,
    input  wire                    s_active,
    input  wire                    s_pass,
    input  wire [    `THM_NLW-1:0] s_nl,
    input  wire                    s_take,
    output reg  [`THM_LDL_OPW-1:0] m_kind,
    output reg  [ `THM_LAYERW-1:0] m_row,
    output reg  [ `THM_LAYERW-1:0] m_cidx,
    output wire                    m_pending,
    output wire                    m_urgent,
    output wire                    m_wait,
    output wire                    m_start,
    output wire                    m_done
);

  `include "thm_ldl_ops.vh"

  // ==========================================================================
  // Stages
  // ==========================================================================
  // DN to T repeat per column j: D(j + 1), the L entries of column j and T
  // of column j + 1. D(j + 1) goes first and waits in its lane for
  // l(j + 1, j) with its other terms summed.
  localparam [3:0] FS_PRI = 4'd0;
  localparam [3:0] FS_D0 = 4'd1;
  localparam [3:0] FS_PRI2 = 4'd2;
  localparam [3:0] FS_DN = 4'd3;
  localparam [3:0] FS_L1 = 4'd4;
  localparam [3:0] FS_LR = 4'd5;
  localparam [3:0] FS_T = 4'd6;
  localparam [3:0] FS_END = 4'd7;

  reg [3:0] stage_reg;
  reg [2:0] col_reg;
  reg [3:0] item_reg;
  reg       start_reg;

  reg [3:0] stage_next;
  reg [2:0] col_next;
  reg [3:0] item_next;

  // items of a stage, first and end
  function [7:0] stage_range;
    input [3:0] stage;
    input [2:0] col;
    input [3:0] nl;
    input pass;
    reg [3:0] low;
    reg [3:0] high;
    reg [3:0] next;
    begin
      low  = 4'd0;
      high = 4'd0;
      next = {1'b0, col} + 4'd1;
      case (stage)
        FS_PRI:  high = pass ? 4'd1 : 4'd0;
        FS_D0:   high = 4'd1;
        FS_PRI2: begin
          low  = 4'd1;
          high = pass ? nl : 4'd0;
        end
        FS_L1: begin
          low  = next;
          high = (next < nl) ? next + 4'd1 : 4'd0;
        end
        FS_LR, FS_T: begin
          low  = next + 4'd1;
          high = nl;
        end
        FS_DN:   high = (next < nl) ? 4'd1 : 4'd0;
        default: high = 4'd0;
      endcase
      stage_range = {low, high};
    end
  endfunction

  // ==========================================================================
  // Next item
  // ==========================================================================
  // Empty stages are skipped in the same cycle. The walk is a fixed chain
  // of nine steps, enough to pass every empty stage of one column.
  reg     [7:0] range_now;
  reg     [7:0] range_try;
  reg     [3:0] try_stage;
  reg     [2:0] try_col;
  reg           found;
  integer       step;

  always @(*) begin
    range_now  = stage_range(stage_reg, col_reg, s_nl, s_pass);
    stage_next = stage_reg;
    col_next   = col_reg;
    item_next  = item_reg + 4'd1;
    found      = item_next < range_now[3:0];
    range_try  = range_now;
    try_stage  = stage_reg;
    try_col    = col_reg;
    for (step = 0; step < 9; step = step + 1) begin
      if (!found) begin
        if (try_stage == FS_T && {1'b0, try_col} + 4'd2 < s_nl) begin
          try_stage = FS_DN;
          try_col   = try_col + 3'd1;
        end else if (try_stage == FS_T) begin
          try_stage = FS_END;
        end else if (try_stage != FS_END) begin
          try_stage = try_stage + 4'd1;
        end
        range_try  = stage_range(try_stage, try_col, s_nl, s_pass);
        stage_next = try_stage;
        col_next   = try_col;
        item_next  = range_try[7:4];
        found      = (range_try[7:4] < range_try[3:0]) || (try_stage == FS_END);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || s_restart) begin
      stage_reg <= FS_PRI;
      col_reg   <= 3'd0;
      item_reg  <= 4'd0;
      start_reg <= 1'b1;
    end else if (s_active && start_reg) begin
      start_reg <= 1'b0;
      if (!s_pass) begin
        stage_reg <= FS_D0;
      end
    end else if (s_take) begin
      stage_reg <= stage_next;
      col_reg   <= col_next;
      item_reg  <= item_next;
    end
  end

  // ==========================================================================
  // Operation at the position
  // ==========================================================================
  always @(*) begin
    m_kind = OP_P;
    m_row  = item_reg[2:0];
    m_cidx = col_reg;
    case (stage_reg)
      FS_D0: begin
        m_kind = OP_D;
        m_row  = 3'd0;
      end
      FS_L1, FS_LR: m_kind = OP_L;
      FS_DN: begin
        m_kind = OP_D;
        m_row  = col_reg + 3'd1;
      end
      FS_T: begin
        m_kind = OP_T;
        m_cidx = col_reg + 3'd1;
      end
      default: m_kind = OP_P;
    endcase
  end

  assign m_start   = start_reg;
  assign m_done    = ~start_reg & (stage_reg == FS_END);
  assign m_pending = s_active & ~start_reg & (stage_reg != FS_END);
  assign m_urgent  = stage_reg != FS_T;
  assign m_wait    = stage_reg == FS_DN;

endmodule
