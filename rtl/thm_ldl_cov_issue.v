// ============================================================================
// thm_ldl_cov_issue.v : LDL covariance lane issue and operand readiness
// ============================================================================
module thm_ldl_cov_issue #(
    parameter LANES  = 6,
    parameter SHARED = 2
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               s_old,
    input  wire [        7:0] s_chain_kind,
    input  wire [        7:0] s_chain_row,
    input  wire [        7:0] s_chain_col,
    input  wire [        1:0] s_chain_pending,
    input  wire [        7:0] s_t_row,
    input  wire [        7:0] s_t_col,
    input  wire [        1:0] s_t_pending,
    input  wire [        1:0] s_t_first,
    input  wire [      255:0] s_t_valid,
    input  wire [      255:0] s_l_valid,
    input  wire [       31:0] s_r_valid,
    input  wire [ SHARED-1:0] s_lent_free,
    output wire [        1:0] m_chain_take,
    output wire [        1:0] m_t_take,
    output wire [  LANES-1:0] m_issue,
    output wire [4*LANES-1:0] m_kind,
    output wire [  LANES-1:0] m_ctx,
    output wire [4*LANES-1:0] m_row,
    output wire [4*LANES-1:0] m_col,
    output wire [4*LANES-1:0] m_beat,
    output wire [  LANES-1:0] m_last,
    output wire [  LANES-1:0] m_zero,
    output wire [2*LANES-1:0] m_mults
);

  `include "thm_ldl_ops.vh"

  // ==========================================================================
  // Beats and readiness
  // ==========================================================================
  // beats of an operation, minus one, with bit 4 set for one beat without a
  // product
  function [4:0] op_beats;
    input [3:0] kind;
    input [3:0] row;
    input [3:0] col;
    reg [3:0] terms;
    begin
      case (kind)
        OP_CD:   terms = row;
        OP_CT:   terms = col;
        default: terms = 4'd1;
      endcase
      if (terms == 4'd0) begin
        op_beats = 5'b10000;
      end else begin
        op_beats = {1'b0, terms - 4'd1};
      end
    end
  endfunction

  function op_ready;
    input [3:0] kind;
    input [3:0] row;
    input [3:0] col;
    input [3:0] beat;
    input zero;
    input [127:0] t_valid;
    input [127:0] l_valid;
    input [15:0] r_valid;
    begin
      case (kind)
        OP_CD:   op_ready = zero | (t_valid[cov_index(row, beat)] & l_valid[cov_index(row, beat)]);
        OP_CT:   op_ready = t_valid[cov_index(row, beat)] & l_valid[cov_index(col, beat)];
        default: op_ready = t_valid[cov_index(row, col)] & r_valid[col];
      endcase
    end
  endfunction

  // every beat of t(row, col) ready
  function all_ready;
    input [3:0] row;
    input [3:0] col;
    input [127:0] t_valid;
    input [127:0] l_valid;
    integer k;
    begin
      all_ready = 1'b1;
      for (k = 0; k < 15; k = k + 1) begin
        if (k < col) begin
          all_ready = all_ready & t_valid[cov_index(row, k[3:0])] & l_valid[cov_index(col, k[3:0])];
        end
      end
    end
  endfunction

  function [1:0] op_mults;
    input [3:0] kind;
    input zero;
    begin
      case (kind)
        OP_CT:   op_mults = 2'd3;
        default: op_mults = 2'd2;
      endcase
      if (zero) begin
        op_mults = 2'd0;
      end
    end
  endfunction

  // ==========================================================================
  // Heads
  // ==========================================================================
  // Heads 0 and 1 are the chain programs of contexts 0 and 1, and heads 2
  // and 3 their t programs. A head that may wait in its lane (d,
  // and the first t of a column, which leads to the next pivot) is taken
  // as soon as it is reached. Any other t is taken once all its operands
  // are in, and an l once its operands are in, so neither holds a lane
  // idle.
  wire [ 3:0] head_ctx = 4'b1010;
  wire [ 3:0] head_pending;
  wire [ 3:0] head_ready;
  wire [ 3:0] head_wait;
  wire [ 3:0] head_short;
  wire [15:0] head_kind;
  wire [15:0] head_row;
  wire [15:0] head_col;
  wire [19:0] head_beats;

  genvar h;

  generate
    for (h = 0; h < 4; h = h + 1) begin : g_head
      wire ctx = head_ctx[h];
      wire [3:0] kind = (h < 2) ? s_chain_kind[4*ctx+:4] : OP_CT;
      wire [3:0] row = (h < 2) ? s_chain_row[4*ctx+:4] : s_t_row[4*ctx+:4];
      wire [3:0] col = (h < 2) ? s_chain_col[4*ctx+:4] : s_t_col[4*ctx+:4];
      wire [4:0] beats = op_beats(kind, row, col);
      wire [127:0] t_valid = s_t_valid[128*ctx+:128];
      wire [127:0] l_valid = s_l_valid[128*ctx+:128];
      wire first_ready = op_ready(
          kind, row, col, 4'd0, beats[4], t_valid, l_valid, s_r_valid[16*ctx+:16]
      );

      if (h < 2) begin : g_chain
        assign head_pending[h] = s_chain_pending[ctx];
        assign head_wait[h]    = kind == OP_CD;
        // d(j + 1) waits in its lane for l(j + 1, j), which needs the first
        // t of column j, so d(j + 1) is taken only after that t
        wire t_passed = ~s_t_pending[ctx] || (s_t_col[4*ctx+:4] > row - 4'd1) ||
            (s_t_col[4*ctx+:4] == row - 4'd1 && s_t_row[4*ctx+:4] > row);

        assign head_ready[h] = (kind == OP_CD) ? (row <= 4'd1 || t_passed) : first_ready;
      end else begin : g_t
        assign head_pending[h] = s_t_pending[ctx];
        assign head_wait[h] = s_t_first[ctx];
        assign head_ready[h] = s_t_first[ctx] ? first_ready : all_ready(row, col, t_valid, l_valid);
      end

      assign head_short[h]      = kind == OP_CL;
      assign head_kind[4*h+:4]  = kind;
      assign head_row[4*h+:4]   = row;
      assign head_col[4*h+:4]   = col;
      assign head_beats[5*h+:5] = beats;
    end
  endgenerate

  // ==========================================================================
  // Lane choice
  // ==========================================================================
  // Lanes of the covariance program are tried before the lanes lent by the
  // factor program, which take single l entries only, so that the factor
  // program never waits on them. Operations that may wait hold at most all
  // but one of the program's own lanes, so that the operation they wait
  // for always finds one.
  wire    [  LANES-1:0] lane_busy;
  reg     [  LANES-1:0] load;
  reg     [2*LANES-1:0] load_head;
  reg     [  LANES-1:0] claimed;
  reg     [        3:0] take;
  reg     [        1:0] pick;
  reg                   found;
  wire    [  LANES-1:0] lane_wait;
  integer               waiting;
  integer               pass;
  integer               step;
  integer               lane_index;

  always @(*) begin
    load       = {LANES{1'b0}};
    load_head  = {(2 * LANES) {1'b0}};
    claimed    = {LANES{1'b0}};
    take       = 4'd0;
    found      = 1'b0;
    lane_index = 0;
    waiting    = 0;
    for (step = SHARED; step < LANES; step = step + 1) begin
      if (lane_wait[step]) begin
        waiting = waiting + 1;
      end
    end
    // the chain heads first, then the t heads, the older context first
    pick = 2'd0;
    for (pass = 0; pass < 4; pass = pass + 1) begin
      found = 1'b0;
      pick  = {pass[1], pass[0] ^ s_old};
      if (head_pending[pick] && head_ready[pick] && (!head_wait[pick] || waiting < LANES - SHARED - 1)) begin
        for (step = 0; step < LANES; step = step + 1) begin
          lane_index = (step + SHARED) % LANES;
          if (!found && !claimed[lane_index] && !lane_busy[lane_index] &&
              (lane_index >= SHARED ? 1'b1 :
               (s_lent_free[lane_index%SHARED] && head_short[pick]))) begin
            found                      = 1'b1;
            claimed[lane_index]        = 1'b1;
            load[lane_index]           = 1'b1;
            load_head[2*lane_index+:2] = pick;
            take[pick]                 = 1'b1;
            if (head_wait[pick]) begin
              waiting = waiting + 1;
            end
          end
        end
      end
    end
  end

  assign m_chain_take = take[1:0];
  assign m_t_take     = take[3:2];

  // ==========================================================================
  // Lane state
  // ==========================================================================
  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg busy_reg;
      reg [3:0] kind_reg;
      reg ctx_reg;
      reg [3:0] row_reg;
      reg [3:0] col_reg;
      reg [3:0] beat_reg;
      reg [3:0] last_reg;
      reg zero_reg;
      reg wait_reg;

      wire [1:0] head = load_head[2*lane+:2];
      wire [4:0] beats = head_beats[5*head+:5];
      wire [3:0] kind = load[lane] ? head_kind[4*head+:4] : kind_reg;
      wire op_ctx = load[lane] ? head_ctx[head] : ctx_reg;
      wire [3:0] row = load[lane] ? head_row[4*head+:4] : row_reg;
      wire [3:0] col = load[lane] ? head_col[4*head+:4] : col_reg;
      wire [3:0] beat = load[lane] ? 4'd0 : beat_reg;
      wire [3:0] last = load[lane] ? beats[3:0] : last_reg;
      wire zero = load[lane] ? beats[4] : zero_reg;
      wire issue = (load[lane] | busy_reg) & op_ready(
          kind,
          row,
          col,
          beat,
          zero,
          s_t_valid[128*op_ctx+:128],
          s_l_valid[128*op_ctx+:128],
          s_r_valid[16*op_ctx+:16]
      );
      wire issue_last = issue & (beat == last);

      always @(posedge clk) begin
        if (!rst_n) begin
          busy_reg <= 1'b0;
          kind_reg <= OP_CD;
          ctx_reg  <= 1'b0;
          row_reg  <= 4'd0;
          col_reg  <= 4'd0;
          beat_reg <= 4'd0;
          last_reg <= 4'd0;
          zero_reg <= 1'b0;
          wait_reg <= 1'b0;
        end else begin
          busy_reg <= (busy_reg | load[lane]) & ~issue_last;
          if (load[lane]) begin
            kind_reg <= kind;
            ctx_reg  <= op_ctx;
            row_reg  <= row;
            col_reg  <= col;
            last_reg <= last;
            zero_reg <= zero;
            wait_reg <= head_wait[head];
          end
          if (issue) begin
            beat_reg <= beat + 4'd1;
          end else if (load[lane]) begin
            beat_reg <= 4'd0;
          end
        end
      end

      assign lane_busy[lane]    = busy_reg;
      assign lane_wait[lane]    = busy_reg & wait_reg;
      assign m_issue[lane]      = issue;
      assign m_kind[4*lane+:4]  = kind;
      assign m_ctx[lane]        = op_ctx;
      assign m_row[4*lane+:4]   = row;
      assign m_col[4*lane+:4]   = col;
      assign m_beat[4*lane+:4]  = beat;
      assign m_last[lane]       = beat == last;
      assign m_zero[lane]       = zero;
      assign m_mults[2*lane+:2] = issue ? op_mults(kind, zero) : 2'd0;
    end
  endgenerate

endmodule
