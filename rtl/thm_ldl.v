// ============================================================================
// thm_ldl.v : LDL unit, factorization, bias and SINR terms
// ============================================================================
`include "thm_defs.vh"

module thm_ldl #(
    parameter SETS = 3
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  s_gram_valid,
    output wire                  s_gram_ready,
    input  wire [          47:0] s_gram_data,
    input  wire                  s_gram_last,
    input  wire [ `THM_TK_W-1:0] s_gram_tok,
    input  wire [          23:0] s_gram_n0,
    input  wire [`THM_BEXPW-1:0] s_gram_bexp,
    input  wire                  s_var_valid,
    output wire                  s_var_ready,
    input  wire [         127:0] s_var_data,
    output reg                   m_par_we,
    output reg  [           1:0] m_par_set,
    output reg  [           6:0] m_par_addr,
    output reg  [          35:0] m_par_data,
    input  wire                  s_pfree,
    output wire                  m_tok_valid,
    input  wire                  m_tok_ready,
    output wire [ `THM_SK_W-1:0] m_tok_data,
    output reg  [           3:0] m_perf_mul
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam NLMAX = 8;
  // index spaces of the lower triangle (28 entries) and of the upper
  // triangle with its diagonal (36 entries)
  localparam LOWS = 32;
  localparam UPS = 64;
  localparam TAGW = 10;

  localparam signed [31:0] PIVOT_MIN = 32'sd2048;
  localparam signed [31:0] BETA_MIN = 32'sd16384;

  // operations, P to L and Q2 (two entries of Q in one beat) of the factor
  // and inverse programs, S to M of the tail program
  localparam [3:0] OP_P = 4'd0;
  localparam [3:0] OP_D = 4'd1;
  localparam [3:0] OP_T = 4'd2;
  localparam [3:0] OP_V = 4'd3;
  localparam [3:0] OP_Q = 4'd4;
  localparam [3:0] OP_L = 4'd5;
  localparam [3:0] OP_S = 4'd6;
  localparam [3:0] OP_B = 4'd7;
  localparam [3:0] OP_N = 4'd8;
  localparam [3:0] OP_M = 4'd9;
  localparam [3:0] OP_Q2 = 4'd10;

  // factor program stages, DN to T repeat per column. The prior term of
  // layer 0 is formed ahead of D(0) and the others after it. Column j issues
  // D(j + 1), the L entries of column j and T of column j + 1. D(j + 1) goes
  // first and waits in its lane for l(j+1, j) with its other terms summed.
  localparam [3:0] FS_PRI = 4'd0;
  localparam [3:0] FS_D0 = 4'd1;
  localparam [3:0] FS_PRI2 = 4'd2;
  localparam [3:0] FS_DN = 4'd3;
  localparam [3:0] FS_L1 = 4'd4;
  localparam [3:0] FS_LR = 4'd5;
  localparam [3:0] FS_T = 4'd6;
  localparam [3:0] FS_END = 4'd7;

  // inverse program stages, V of row r and Q of row r - 1 per row from row 2
  localparam [1:0] VS_V = 2'd0;
  localparam [1:0] VS_Q = 2'd1;
  localparam [1:0] VS_QL = 2'd2;
  localparam [1:0] VS_END = 2'd3;

  // tail program stages
  localparam [1:0] TS_S = 2'd0;
  localparam [1:0] TS_BN = 2'd1;
  localparam [1:0] TS_M = 2'd2;
  localparam [1:0] TS_END = 2'd3;

  // factor writer
  localparam [1:0] FW_IDLE = 2'd0;
  localparam [1:0] FW_L = 2'd1;
  localparam [1:0] FW_T = 2'd2;
  localparam [1:0] FW_DONE = 2'd3;

  // tail writer
  localparam [2:0] TW_IDLE = 3'd0;
  localparam [2:0] TW_DM = 3'd1;
  localparam [2:0] TW_BIAS = 3'd2;
  localparam [2:0] TW_ZERO = 3'd3;
  localparam [2:0] TW_DONE = 3'd4;

  // reciprocal requests
  localparam [1:0] RQ_D = 2'd0;
  localparam [1:0] RQ_SIG = 2'd1;
  localparam [1:0] RQ_DEN = 2'd2;
  localparam [1:0] RQ_BETA = 2'd3;

  localparam RECIP_STAGES = 5;

  // ==========================================================================
  // Index maps
  // ==========================================================================
  function [4:0] low_index;
    input [2:0] row;
    input [2:0] col;
    reg [4:0] base;
    begin
      case (row)
        3'd2: base = 5'd1;
        3'd3: base = 5'd3;
        3'd4: base = 5'd6;
        3'd5: base = 5'd10;
        3'd6: base = 5'd15;
        3'd7: base = 5'd21;
        default: base = 5'd0;
      endcase
      low_index = base + {2'd0, col};
    end
  endfunction

  function [5:0] up_index;
    input [2:0] row;
    input [2:0] col;
    reg [5:0] base;
    begin
      case (row)
        3'd1: base = 6'd7;
        3'd2: base = 6'd13;
        3'd3: base = 6'd18;
        3'd4: base = 6'd22;
        3'd5: base = 6'd25;
        3'd6: base = 6'd27;
        3'd7: base = 6'd28;
        default: base = 6'd0;
      endcase
      up_index = base + {3'd0, col};
    end
  endfunction

  // entries of the lower triangle below row nl
  function [LOWS-1:0] low_mask;
    input [3:0] nl;
    begin
      case (nl)
        4'd1: low_mask = 32'h0000000;
        4'd2: low_mask = 32'h0000001;
        4'd3: low_mask = 32'h0000007;
        4'd4: low_mask = 32'h000003f;
        4'd5: low_mask = 32'h00003ff;
        4'd6: low_mask = 32'h0007fff;
        4'd7: low_mask = 32'h01fffff;
        default: low_mask = 32'hfffffff;
      endcase
    end
  endfunction

  // ==========================================================================
  // Factor context: task registers and input
  // ==========================================================================
  reg                   f_active_reg;
  reg  [ `THM_TK_W-1:0] f_tok_reg;
  reg  [          23:0] f_n0_reg;
  reg  [`THM_BEXPW-1:0] f_bexp_reg;
  reg  [           3:0] f_nl_reg;
  reg                   f_pass_reg;
  reg                   f_flag_reg;

  reg  [           2:0] in_row_reg;
  reg  [           2:0] in_col_reg;
  reg                   in_done_reg;
  reg                   var_full_reg;
  reg                   var_used_reg;

  wire                  handoff;
  wire                  token_fire;
  wire                  gram_fire = s_gram_valid & s_gram_ready;
  wire                  var_fire = s_var_valid & s_var_ready;
  wire                  task_start = gram_fire & ~f_active_reg;

  wire [           3:0] gram_nl = s_gram_tok[`THM_TK_NL];
  wire [           3:0] nl_now = f_active_reg ? f_nl_reg : gram_nl;
  wire [           3:0] nl_last = nl_now - 4'd1;

  // A variance beat is taken as soon as the buffer is free, which is once
  // the feedback task before has formed its prior terms, so that its
  // reciprocals are ready when its task starts.
  wire                  prior_done;

  assign s_gram_ready = ~in_done_reg;
  assign s_var_ready  = ~var_full_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      var_full_reg <= 1'b0;
      var_used_reg <= 1'b0;
    end else begin
      if (var_fire) begin
        var_full_reg <= 1'b1;
      end else if (prior_done) begin
        var_full_reg <= 1'b0;
      end
      if (handoff) begin
        var_used_reg <= 1'b0;
      end else if (prior_done) begin
        var_used_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || handoff) begin
      f_active_reg <= 1'b0;
      in_row_reg   <= 3'd0;
      in_col_reg   <= 3'd0;
      in_done_reg  <= 1'b0;
    end else begin
      if (gram_fire) begin
        f_active_reg <= 1'b1;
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

  always @(posedge clk) begin
    if (task_start) begin
      f_tok_reg  <= s_gram_tok;
      f_n0_reg   <= s_gram_n0;
      f_bexp_reg <= s_gram_bexp;
      f_nl_reg   <= gram_nl;
      f_pass_reg <= s_gram_tok[`THM_TK_PASS];
    end
  end

  // ==========================================================================
  // Factor storage
  // ==========================================================================
  // Every entry is written once per task, and its valid bit orders the reads.
  // Pivots are not kept, they go straight to the reciprocal.
  reg signed [     23:0] ta_re                                       [  0:UPS-1];
  reg signed [     23:0] ta_im                                       [  0:UPS-1];
  reg        [  UPS-1:0] ta_valid_reg;

  reg        [     15:0] var_val                                     [0:NLMAX-1];
  reg        [     17:0] rs_val                                      [0:NLMAX-1];
  reg        [      5:0] es_val                                      [0:NLMAX-1];
  reg        [NLMAX-1:0] rs_valid_reg;

  reg signed [     31:0] p_val                                       [0:NLMAX-1];
  reg        [NLMAX-1:0] p_valid_reg;

  reg        [     17:0] r_val                                       [0:NLMAX-1];
  reg        [      5:0] e_val                                       [0:NLMAX-1];
  reg        [NLMAX-1:0] r_valid_reg;
  reg        [      5:0] emin_reg;

  reg signed [     31:0] t_re                                        [ 0:LOWS-1];
  reg signed [     31:0] t_im                                        [ 0:LOWS-1];
  reg        [ LOWS-1:0] t_valid_reg;
  reg signed [     31:0] l_re                                        [ 0:LOWS-1];
  reg signed [     31:0] l_im                                        [ 0:LOWS-1];
  reg        [ LOWS-1:0] l_valid_reg;
  reg signed [     31:0] v_re                                        [ 0:LOWS-1];
  reg signed [     31:0] v_im                                        [ 0:LOWS-1];
  reg        [ LOWS-1:0] v_valid_reg;
  reg        [     30:0] q_val                                       [ 0:LOWS-1];
  reg        [ LOWS-1:0] q_valid_reg;

  wire       [      5:0] in_index = up_index(in_row_reg, in_col_reg);
  integer                layer;

  always @(posedge clk) begin
    if (gram_fire) begin
      ta_re[in_index] <= s_gram_data[23:0];
      ta_im[in_index] <= s_gram_data[47:24];
    end
    if (var_fire) begin
      for (layer = 0; layer < NLMAX; layer = layer + 1) begin
        var_val[layer] <= s_var_data[16*layer+:16];
      end
    end
  end

  // ==========================================================================
  // Tail context
  // ==========================================================================
  // Once a task is factored its tail (diagonal of A^-1, bias, SINR and the
  // rest of its parameter set) moves here, and the next task is factored
  // meanwhile.
  reg                          t_active_reg;
  reg         [ `THM_TK_W-1:0] t_tok_reg;
  reg         [          23:0] t_n0_reg;
  reg         [`THM_BEXPW-1:0] t_bexp_reg;
  reg         [           3:0] t_nl_reg;
  reg                          t_flag_reg;
  reg         [           1:0] t_set_reg;
  reg         [           5:0] t_emin_reg;
  reg                          tdm_valid_reg;

  reg         [          30:0] tq_val                                [ 0:LOWS-1];
  reg signed  [          31:0] tp_val                                [0:NLMAX-1];
  reg         [          17:0] tdm_val                               [0:NLMAX-1];

  reg         [          30:0] s_val                                 [0:NLMAX-1];
  reg         [     NLMAX-1:0] s_valid_reg;
  reg signed  [          31:0] beta_val                              [0:NLMAX-1];
  reg         [     NLMAX-1:0] beta_valid_reg;
  reg         [          55:0] den_val                               [0:NLMAX-1];
  reg         [          17:0] rb_val                                [0:NLMAX-1];
  reg         [           5:0] eb_val                                [0:NLMAX-1];
  reg         [     NLMAX-1:0] rb_valid_reg;
  reg         [          17:0] rd_val                                [0:NLMAX-1];
  reg         [           5:0] ed_val                                [0:NLMAX-1];
  reg         [     NLMAX-1:0] rd_valid_reg;
  reg         [          47:0] pp_val                                [0:NLMAX-1];
  reg         [     NLMAX-1:0] pp_valid_reg;

  reg         [          15:0] sinr_mant                             [0:NLMAX-1];
  reg         [           7:0] sinr_exp                              [0:NLMAX-1];
  reg         [          15:0] sinr_db                               [0:NLMAX-1];
  reg         [           3:0] sinr_count_reg;

  wire signed [           5:0] t_eden = 6'sd22 - $signed(t_emin_reg);

  function [17:0] round_down;
    input [17:0] value;
    input [5:0] shift;
    reg [17:0] kept;
    reg [31:0] wide;
    reg [4:0] below;
    reg half;
    begin
      wide  = {14'd0, value};
      kept  = 18'd0;
      below = 5'd0;
      half  = 1'b0;
      if (shift == 6'd0) begin
        round_down = value;
      end else if (shift > 6'd18) begin
        round_down = 18'd0;
      end else begin
        kept       = value >> shift;
        below      = shift[4:0] - 5'd1;
        half       = wide[below];
        round_down = kept + {17'd0, half};
      end
    end
  endfunction

  integer h;

  always @(posedge clk) begin
    if (handoff) begin
      t_tok_reg  <= f_tok_reg;
      t_n0_reg   <= f_n0_reg;
      t_bexp_reg <= f_bexp_reg;
      t_nl_reg   <= f_nl_reg;
      t_emin_reg <= emin_reg;
      for (h = 0; h < LOWS; h = h + 1) begin
        tq_val[h] <= q_val[h];
      end
      for (h = 0; h < NLMAX; h = h + 1) begin
        tp_val[h]  <= p_val[h];
        tdm_val[h] <= (h < f_nl_reg) ? round_down(r_val[h], e_val[h] - emin_reg) : 18'd0;
      end
    end
  end

  // ==========================================================================
  // Factor program
  // ==========================================================================
  reg [3:0] fpc_stage_reg;
  reg [2:0] fpc_col_reg;
  reg [3:0] fpc_item_reg;
  reg       fpc_start_reg;

  reg [3:0] fpc_stage_next;
  reg [2:0] fpc_col_next;
  reg [3:0] fpc_item_next;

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

  // next item, skipping empty stages
  reg     [7:0] range_now;
  reg     [7:0] range_try;
  reg     [3:0] try_stage;
  reg     [2:0] try_col;
  reg           found;
  integer       step;

  always @(*) begin
    range_now      = stage_range(fpc_stage_reg, fpc_col_reg, f_nl_reg, f_pass_reg);
    fpc_stage_next = fpc_stage_reg;
    fpc_col_next   = fpc_col_reg;
    fpc_item_next  = fpc_item_reg + 4'd1;
    found          = fpc_item_next < range_now[3:0];
    range_try      = range_now;
    try_stage      = fpc_stage_reg;
    try_col        = fpc_col_reg;
    for (step = 0; step < 9; step = step + 1) begin
      if (!found) begin
        if (try_stage == FS_T && {1'b0, try_col} + 4'd2 < f_nl_reg) begin
          try_stage = FS_DN;
          try_col   = try_col + 3'd1;
        end else if (try_stage == FS_T) begin
          try_stage = FS_END;
        end else if (try_stage != FS_END) begin
          try_stage = try_stage + 4'd1;
        end
        range_try      = stage_range(try_stage, try_col, f_nl_reg, f_pass_reg);
        fpc_stage_next = try_stage;
        fpc_col_next   = try_col;
        fpc_item_next  = range_try[7:4];
        found          = (range_try[7:4] < range_try[3:0]) || (try_stage == FS_END);
      end
    end
  end

  wire f_take;

  always @(posedge clk) begin
    if (!rst_n || handoff) begin
      fpc_stage_reg <= FS_PRI;
      fpc_col_reg   <= 3'd0;
      fpc_item_reg  <= 4'd0;
      fpc_start_reg <= 1'b1;
    end else if (f_active_reg && fpc_start_reg) begin
      fpc_start_reg <= 1'b0;
      if (!f_pass_reg) begin
        fpc_stage_reg <= FS_D0;
      end
    end else if (f_take) begin
      fpc_stage_reg <= fpc_stage_next;
      fpc_col_reg   <= fpc_col_next;
      fpc_item_reg  <= fpc_item_next;
    end
  end

  // operation at the factor position
  reg [3:0] f_kind;
  reg [2:0] f_row;
  reg [2:0] f_cidx;

  always @(*) begin
    f_kind = OP_P;
    f_row  = fpc_item_reg[2:0];
    f_cidx = fpc_col_reg;
    case (fpc_stage_reg)
      FS_D0: begin
        f_kind = OP_D;
        f_row  = 3'd0;
      end
      FS_L1, FS_LR: f_kind = OP_L;
      FS_DN: begin
        f_kind = OP_D;
        f_row  = fpc_col_reg + 3'd1;
      end
      FS_T: begin
        f_kind = OP_T;
        f_cidx = fpc_col_reg + 3'd1;
      end
      default: f_kind = OP_P;
    endcase
  end

  wire       f_pending = f_active_reg & ~fpc_start_reg & (fpc_stage_reg != FS_END);

  // ==========================================================================
  // Inverse program
  // ==========================================================================
  // V and Q are off the critical path of the factorization and take the
  // lanes that the other programs leave.
  reg  [1:0] vpc_stage_reg;
  reg  [2:0] vpc_row_reg;
  reg  [2:0] vpc_item_reg;
  wire       v_take;

  reg  [1:0] vpc_stage_next;
  reg  [2:0] vpc_row_next;
  reg  [2:0] vpc_item_next;

  wire [3:0] v_row_next = {1'b0, vpc_row_reg} + 4'd1;

  always @(*) begin
    vpc_stage_next = vpc_stage_reg;
    vpc_row_next   = vpc_row_reg;
    vpc_item_next  = vpc_item_reg + 3'd1;
    case (vpc_stage_reg)
      VS_V: begin
        if (vpc_item_reg + 3'd2 == vpc_row_reg) begin
          vpc_item_next  = 3'd0;
          vpc_stage_next = VS_Q;
        end
      end
      VS_Q: begin
        vpc_item_next = vpc_item_reg + 3'd2;
        if ({1'b0, vpc_item_reg} + 4'd3 >= {1'b0, vpc_row_reg}) begin
          vpc_item_next = 3'd0;
          if (v_row_next < f_nl_reg) begin
            vpc_stage_next = VS_V;
            vpc_row_next   = vpc_row_reg + 3'd1;
          end else begin
            vpc_stage_next = VS_QL;
          end
        end
      end
      VS_QL: begin
        vpc_item_next = vpc_item_reg + 3'd2;
        if ({1'b0, vpc_item_reg} + 4'd3 >= f_nl_reg) begin
          vpc_stage_next = VS_END;
        end
      end
      default: vpc_stage_next = VS_END;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || handoff) begin
      vpc_stage_reg <= VS_V;
      vpc_row_reg   <= 3'd2;
      vpc_item_reg  <= 3'd0;
    end else if (f_active_reg && fpc_start_reg) begin
      if (f_nl_reg == 4'd1) begin
        vpc_stage_reg <= VS_END;
      end else if (f_nl_reg == 4'd2) begin
        vpc_stage_reg <= VS_QL;
      end
    end else if (v_take) begin
      vpc_stage_reg <= vpc_stage_next;
      vpc_row_reg   <= vpc_row_next;
      vpc_item_reg  <= vpc_item_next;
    end
  end

  reg [3:0] v_kind;
  reg [2:0] v_row;

  // Q entries go in pairs along a row, the last one alone when the row has
  // an odd count.
  always @(*) begin
    case (vpc_stage_reg)
      VS_V: begin
        v_kind = OP_V;
        v_row  = vpc_row_reg;
      end
      VS_Q: begin
        v_row  = vpc_row_reg - 3'd1;
        v_kind = (vpc_item_reg + 3'd1 < v_row) ? OP_Q2 : OP_Q;
      end
      default: begin
        v_row  = f_nl_reg[2:0] - 3'd1;
        v_kind = (vpc_item_reg + 3'd1 < v_row) ? OP_Q2 : OP_Q;
      end
    endcase
  end

  wire v_pending = f_active_reg & ~fpc_start_reg & (vpc_stage_reg != VS_END);

  // ==========================================================================
  // Tail program
  // ==========================================================================
  reg [1:0] tpc_stage_reg;
  reg [3:0] tpc_item_reg;
  wire t_take;

  wire [3:0] t_stage_items = (tpc_stage_reg == TS_BN) ? {t_nl_reg[2:0], 1'b0} : t_nl_reg;
  wire       t_stage_wrap = (tpc_item_reg + 4'd1 == t_stage_items) ||
      ((tpc_stage_reg == TS_BN) && (tpc_item_reg == 4'd15));

  always @(posedge clk) begin
    if (!rst_n || handoff) begin
      tpc_stage_reg <= TS_S;
      tpc_item_reg  <= 4'd0;
    end else if (t_take) begin
      if (t_stage_wrap) begin
        tpc_stage_reg <= tpc_stage_reg + 2'd1;
        tpc_item_reg  <= 4'd0;
      end else begin
        tpc_item_reg <= tpc_item_reg + 4'd1;
      end
    end
  end

  reg [3:0] t_kind;
  reg [2:0] t_row;

  always @(*) begin
    t_row = tpc_item_reg[2:0];
    case (tpc_stage_reg)
      TS_S: t_kind = OP_S;
      TS_BN: begin
        t_kind = tpc_item_reg[0] ? OP_N : OP_B;
        t_row  = tpc_item_reg[3:1];
      end
      TS_M: t_kind = OP_M;
      default: t_kind = OP_M;
    endcase
  end

  wire t_pending = t_active_reg & (tpc_stage_reg != TS_END);

  // ==========================================================================
  // Operations
  // ==========================================================================
  // beats of an operation, minus one, with bit 3 set for one beat without
  // a product
  function [3:0] op_beats;
    input [3:0] kind;
    input [2:0] row;
    input [2:0] cidx;
    input [3:0] nl;
    reg [3:0] terms;
    begin
      case (kind)
        OP_D: terms = {1'b0, row};
        OP_T: terms = {1'b0, cidx};
        OP_V: terms = {1'b0, row} - {1'b0, cidx} - 4'd1;
        OP_S: terms = nl - {1'b0, row} - 4'd1;
        default: terms = 4'd1;
      endcase
      if (terms == 4'd0) begin
        op_beats = 4'b1000;
      end else begin
        op_beats = {1'b0, terms[2:0] - 3'd1};
      end
    end
  endfunction

  // operands of one beat are ready. V waits for its whole row of L, which
  // the factor program writes in order, so that it never holds a lane that
  // L1 needs.
  function op_ready;
    input [3:0] kind;
    input [2:0] row;
    input [2:0] cidx;
    input [2:0] beat;
    input zero;
    input [UPS-1:0] ta_valid;
    input [NLMAX-1:0] rs_valid;
    input [NLMAX-1:0] p_valid;
    input [NLMAX-1:0] r_valid;
    input [LOWS-1:0] t_valid;
    input [LOWS-1:0] l_valid;
    input [LOWS-1:0] v_valid;
    input tdm_valid;
    input [NLMAX-1:0] s_valid;
    input [NLMAX-1:0] beta_valid;
    input [NLMAX-1:0] rd_valid;
    reg [2:0] term;
    begin
      term = 3'd0;
      case (kind)
        OP_P: op_ready = rs_valid[row];
        OP_D:
        op_ready = ta_valid[up_index(row, row)] & p_valid[row] &
            (zero | (t_valid[low_index(row, beat)] & l_valid[low_index(row, beat)]));
        OP_T:
        op_ready = ta_valid[up_index(cidx, row)] &
            (zero | (t_valid[low_index(row, beat)] & l_valid[low_index(cidx, beat)]));
        OP_V: begin
          term     = cidx + beat + 3'd1;
          op_ready = l_valid[low_index(row, row-3'd1)] & (zero | v_valid[low_index(term, cidx)]);
        end
        OP_Q: op_ready = v_valid[low_index(row, cidx)];
        OP_Q2: op_ready = v_valid[low_index(row, cidx)] & v_valid[low_index(row, cidx+3'd1)];
        OP_L: op_ready = t_valid[low_index(row, cidx)] & r_valid[cidx];
        OP_S: op_ready = tdm_valid;
        OP_B, OP_N: op_ready = s_valid[row];
        OP_M: op_ready = beta_valid[row] & rd_valid[row];
        default: op_ready = 1'b0;
      endcase
    end
  endfunction

  wire [3:0] f_beats = op_beats(f_kind, f_row, f_cidx, f_nl_reg);
  wire [3:0] t_beats = op_beats(t_kind, t_row, 3'd0, t_nl_reg);
  wire [3:0] v_beats = op_beats(v_kind, v_row, vpc_item_reg, f_nl_reg);

  // D(j + 1) is taken without waiting for its operands (see the stages)
  wire f_ready = f_pending & ((fpc_stage_reg == FS_DN) | op_ready(
      f_kind,
      f_row,
      f_cidx,
      3'd0,
      f_beats[3],
      ta_valid_reg,
      rs_valid_reg,
      p_valid_reg,
      r_valid_reg,
      t_valid_reg,
      l_valid_reg,
      v_valid_reg,
      tdm_valid_reg,
      s_valid_reg,
      beta_valid_reg,
      rd_valid_reg
  ));
  wire v_ready = v_pending & op_ready(
      v_kind,
      v_row,
      vpc_item_reg,
      3'd0,
      v_beats[3],
      ta_valid_reg,
      rs_valid_reg,
      p_valid_reg,
      r_valid_reg,
      t_valid_reg,
      l_valid_reg,
      v_valid_reg,
      tdm_valid_reg,
      s_valid_reg,
      beta_valid_reg,
      rd_valid_reg
  );
  wire t_ready = t_pending & op_ready(
      t_kind,
      t_row,
      3'd0,
      3'd0,
      t_beats[3],
      ta_valid_reg,
      rs_valid_reg,
      p_valid_reg,
      r_valid_reg,
      t_valid_reg,
      l_valid_reg,
      v_valid_reg,
      tdm_valid_reg,
      s_valid_reg,
      beta_valid_reg,
      rd_valid_reg
  );

  // ==========================================================================
  // Lanes
  // ==========================================================================
  // A free lane takes a ready operation and issues its first beat in the
  // same cycle. The factor program goes first, except that its T operations,
  // which have slack until the next pivot, yield to the inverse program. The
  // tail of the task before comes last. Each program gives one operation a
  // cycle at most.
  wire [1:0] lane_busy;
  wire [5:0] lane_mults;

  wire f_urgent = f_ready & (fpc_stage_reg != FS_T);
  wire f_first = f_urgent | (f_ready & ~v_ready);
  wire v_first = ~f_urgent & v_ready;
  wire t_first = ~f_ready & ~v_ready & t_ready;
  wire f_second = f_ready & ~f_first;
  wire v_second = v_ready & ~v_first & f_first;
  wire t_second = t_ready & (f_ready ^ v_ready);
  wire both_free = ~lane_busy[0] & ~lane_busy[1];
  wire only1_free = lane_busy[0] & ~lane_busy[1];

  wire lane0_f = ~lane_busy[0] & f_first;
  wire lane0_t = ~lane_busy[0] & t_first;
  wire lane0_v = ~lane_busy[0] & v_first;
  wire lane1_f = (only1_free & f_first) | (both_free & f_second);
  wire lane1_t = (only1_free & t_first) | (both_free & t_second);
  wire lane1_v = (only1_free & v_first) | (both_free & v_second);

  assign f_take = lane0_f | lane1_f;
  assign t_take = lane0_t | lane1_t;
  assign v_take = lane0_v | lane1_v;

  wire [     1:0] lane_done;
  wire [TAGW-1:0] lane0_tag;
  wire [TAGW-1:0] lane1_tag;
  wire [    63:0] lane0_re;
  wire [    63:0] lane0_im;
  wire [    63:0] lane1_re;
  wire [    63:0] lane1_im;

  genvar lane;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      reg        busy_reg;
      reg  [3:0] kind_reg;
      reg  [2:0] row_reg;
      reg  [2:0] cidx_reg;
      reg  [2:0] beat_reg;
      reg  [2:0] last_reg;
      reg        zero_reg;

      wire       take_f = (lane == 0) ? lane0_f : lane1_f;
      wire       take_t = (lane == 0) ? lane0_t : lane1_t;
      wire       take_v = (lane == 0) ? lane0_v : lane1_v;
      wire       load = take_f | take_t | take_v;

      // current operation
      reg  [3:0] kind;
      reg  [2:0] row;
      reg  [2:0] cidx;
      reg  [3:0] beats;

      always @(*) begin
        if (take_f) begin
          kind  = f_kind;
          row   = f_row;
          cidx  = f_cidx;
          beats = f_beats;
        end else if (take_t) begin
          kind  = t_kind;
          row   = t_row;
          cidx  = 3'd0;
          beats = t_beats;
        end else if (take_v) begin
          kind  = v_kind;
          row   = v_row;
          cidx  = vpc_item_reg;
          beats = v_beats;
        end else begin
          kind  = kind_reg;
          row   = row_reg;
          cidx  = cidx_reg;
          beats = 4'd0;
        end
      end

      wire [2:0] beat = load ? 3'd0 : beat_reg;
      wire [2:0] last = load ? beats[2:0] : last_reg;
      wire zero = load ? beats[3] : zero_reg;

      wire ready = (load | busy_reg) & op_ready(
          kind,
          row,
          cidx,
          beat,
          zero,
          ta_valid_reg,
          rs_valid_reg,
          p_valid_reg,
          r_valid_reg,
          t_valid_reg,
          l_valid_reg,
          v_valid_reg,
          tdm_valid_reg,
          s_valid_reg,
          beta_valid_reg,
          rd_valid_reg
      );
      wire issue = ready;
      wire issue_last = issue & (beat == last);

      reg signed [31:0] a_re;
      reg signed [31:0] a_im;
      reg signed [31:0] b_re;
      reg signed [31:0] b_im;
      reg signed [63:0] init_re;
      reg signed [63:0] init_im;
      reg [4:0] shift;
      reg [1:0] sat;
      reg conj;
      reg pair;
      reg neg;
      reg [2:0] mults;

      reg [4:0] ia;
      reg [4:0] ib;
      reg [4:0] ic;
      reg [5:0] iu;
      reg [2:0] term;

      // operands of the current beat
      always @(*) begin
        a_re    = 32'sd0;
        a_im    = 32'sd0;
        b_re    = 32'sd0;
        b_im    = 32'sd0;
        init_re = 64'sd0;
        init_im = 64'sd0;
        shift   = 5'd22;
        sat     = 2'd1;
        conj    = 1'b1;
        pair    = 1'b0;
        neg     = 1'b0;
        mults   = 3'd0;
        ia      = 5'd0;
        ib      = 5'd0;
        ic      = 5'd0;
        iu      = 6'd0;
        term    = 3'd0;
        case (kind)
          OP_P: begin
            a_re  = {8'd0, f_n0_reg};
            b_re  = {14'd0, rs_val[row]};
            shift = 5'd4 + es_val[row][4:0];
            sat   = 2'd2;
            mults = 3'd1;
          end
          OP_D: begin
            ia      = low_index(row, beat);
            iu      = up_index(row, row);
            a_re    = t_re[ia];
            a_im    = t_im[ia];
            b_re    = l_re[ia];
            b_im    = l_im[ia];
            neg     = 1'b1;
            init_re = {{40{ta_re[iu][23]}}, ta_re[iu]} + {{32{p_val[row][31]}}, p_val[row]};
            mults   = zero ? 3'd0 : 3'd2;
          end
          OP_T: begin
            ia      = low_index(row, beat);
            ib      = low_index(cidx, beat);
            iu      = up_index(cidx, row);
            a_re    = t_re[ia];
            a_im    = t_im[ia];
            b_re    = l_re[ib];
            b_im    = l_im[ib];
            neg     = 1'b1;
            init_re = {{40{ta_re[iu][23]}}, ta_re[iu]};
            init_im = -{{40{ta_im[iu][23]}}, ta_im[iu]};
            mults   = zero ? 3'd0 : 3'd4;
          end
          OP_V: begin
            term    = cidx + beat + 3'd1;
            ia      = low_index(row, term);
            ib      = low_index(term, cidx);
            ic      = low_index(row, cidx);
            a_re    = l_re[ia];
            a_im    = l_im[ia];
            b_re    = v_re[ib];
            b_im    = v_im[ib];
            conj    = 1'b0;
            neg     = 1'b1;
            init_re = -{{32{l_re[ic][31]}}, l_re[ic]};
            init_im = -{{32{l_im[ic][31]}}, l_im[ic]};
            mults   = zero ? 3'd0 : 3'd4;
          end
          OP_Q: begin
            ia    = low_index(row, cidx);
            a_re  = v_re[ia];
            a_im  = v_im[ia];
            b_re  = v_re[ia];
            b_im  = v_im[ia];
            sat   = 2'd0;
            mults = 3'd2;
          end
          OP_Q2: begin
            ia    = low_index(row, cidx);
            ib    = low_index(row, cidx + 3'd1);
            a_re  = v_re[ia];
            a_im  = v_im[ia];
            b_re  = v_re[ib];
            b_im  = v_im[ib];
            sat   = 2'd0;
            pair  = 1'b1;
            mults = 3'd4;
          end
          OP_L: begin
            ia    = low_index(row, cidx);
            a_re  = t_re[ia];
            a_im  = t_im[ia];
            b_re  = {14'd0, r_val[cidx]};
            shift = (e_val[cidx] > 6'd4) ? (e_val[cidx][4:0] - 5'd4) : 5'd0;
            mults = 3'd2;
          end
          OP_S: begin
            term    = row + beat + 3'd1;
            ia      = low_index(term, row);
            a_re    = {1'b0, tq_val[ia]};
            b_re    = {14'd0, tdm_val[term]};
            shift   = 5'd18;
            sat     = 2'd0;
            init_re = {42'd0, tdm_val[row], 4'd0};
            mults   = zero ? 3'd0 : 3'd1;
          end
          OP_B: begin
            a_re    = tp_val[row];
            b_re    = {1'b0, s_val[row]};
            shift   = t_emin_reg[4:0] - 5'd8;
            neg     = 1'b1;
            init_re = 64'sd1073741824;
            mults   = 3'd1;
          end
          OP_N: begin
            a_re  = {8'd0, t_n0_reg};
            b_re  = {1'b0, s_val[row]};
            shift = 5'd0;
            sat   = 2'd0;
            mults = 3'd1;
          end
          default: begin
            a_re  = beta_val[row];
            b_re  = {14'd0, rd_val[row]};
            shift = 5'd0;
            sat   = 2'd0;
            mults = 3'd1;
          end
        endcase
        if (zero) begin
          a_re = 32'sd0;
          a_im = 32'sd0;
          b_re = 32'sd0;
          b_im = 32'sd0;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          busy_reg <= 1'b0;
        end else begin
          busy_reg <= (busy_reg | load) & ~issue_last;
        end
      end

      always @(posedge clk) begin
        if (load) begin
          kind_reg <= kind;
          row_reg  <= row;
          cidx_reg <= cidx;
          last_reg <= last;
          zero_reg <= zero;
        end
        if (issue) begin
          beat_reg <= beat + 3'd1;
        end else if (load) begin
          beat_reg <= 3'd0;
        end
      end

      assign lane_busy[lane]       = busy_reg;
      assign lane_mults[3*lane+:3] = issue ? mults : 3'd0;

      wire [TAGW-1:0] tag;
      wire [    63:0] re;
      wire [    63:0] im;

      thm_ldl_lane #(
          .TAGW(TAGW)
      ) u_lane (
          .clk      (clk),
          .rst_n    (rst_n),
          .s_valid  (issue),
          .s_first  (beat == 3'd0),
          .s_last   (beat == last),
          .s_conj   (conj),
          .s_pair   (pair),
          .s_neg    (neg),
          .s_shift  (shift),
          .s_sat    (sat),
          .s_a_re   (a_re),
          .s_a_im   (a_im),
          .s_b_re   (b_re),
          .s_b_im   (b_im),
          .s_init_re(init_re),
          .s_init_im(init_im),
          .s_tag    ({kind, row, cidx}),
          .m_valid  (lane_done[lane]),
          .m_tag    (tag),
          .m_re     (re),
          .m_im     (im)
      );

      if (lane == 0) begin : g_out0
        assign lane0_tag = tag;
        assign lane0_re  = re;
        assign lane0_im  = im;
      end else begin : g_out1
        assign lane1_tag = tag;
        assign lane1_re  = re;
        assign lane1_im  = im;
      end
    end
  endgenerate

  // ==========================================================================
  // Write-back
  // ==========================================================================
  function signed [31:0] sat32;
    input signed [63:0] value;
    begin
      if (value > 64'sh7fff_ffff) begin
        sat32 = 32'sh7fff_ffff;
      end else if (value < -64'sh8000_0000) begin
        sat32 = -32'sh8000_0000;
      end else begin
        sat32 = value[31:0];
      end
    end
  endfunction

  function out32;
    input signed [63:0] value;
    begin
      out32 = (value > 64'sh7fff_ffff) || (value < -64'sh8000_0000);
    end
  endfunction

  // rnd(l, 10) outside s5.12
  function out_l;
    input signed [63:0] value;
    begin
      out_l = (value >= 64'sh7ff_fe00) || (value < -64'sh800_0200);
    end
  endfunction

  reg        [      1:0] f_flag_set;
  reg        [      1:0] t_flag_set;
  reg        [NLMAX-1:0] d_written;
  reg signed [     31:0] d_written_value;
  reg        [NLMAX-1:0] beta_written;
  reg        [NLMAX-1:0] den_written;
  reg        [ LOWS-1:0] t_set;
  reg        [ LOWS-1:0] l_set;
  reg        [ LOWS-1:0] v_set;
  reg        [ LOWS-1:0] q_set;
  reg        [NLMAX-1:0] p_set;
  reg        [NLMAX-1:0] s_set;
  reg        [NLMAX-1:0] pp_set;

  reg        [ TAGW-1:0] wb_tag;
  reg signed [     63:0] wb_re;
  reg signed [     63:0] wb_im;
  reg        [      2:0] wb_row;
  reg        [      4:0] wb_index;
  integer                w;

  always @(*) begin
    f_flag_set      = 2'b00;
    t_flag_set      = 2'b00;
    d_written       = {NLMAX{1'b0}};
    d_written_value = 32'sd0;
    beta_written    = {NLMAX{1'b0}};
    den_written     = {NLMAX{1'b0}};
    t_set           = {LOWS{1'b0}};
    l_set           = {LOWS{1'b0}};
    v_set           = {LOWS{1'b0}};
    q_set           = {LOWS{1'b0}};
    p_set           = {NLMAX{1'b0}};
    s_set           = {NLMAX{1'b0}};
    pp_set          = {NLMAX{1'b0}};
    for (w = 0; w < 2; w = w + 1) begin
      wb_tag   = (w == 0) ? lane0_tag : lane1_tag;
      wb_re    = (w == 0) ? lane0_re : lane1_re;
      wb_im    = (w == 0) ? lane0_im : lane1_im;
      wb_row   = wb_tag[5:3];
      wb_index = low_index(wb_tag[5:3], wb_tag[2:0]);
      if (lane_done[w]) begin
        case (wb_tag[9:6])
          OP_P:    p_set[wb_row] = 1'b1;
          OP_D: begin
            f_flag_set[w]     = sat32(wb_re) < PIVOT_MIN;
            d_written[wb_row] = 1'b1;
            d_written_value   = sat32(wb_re);
          end
          OP_T: begin
            f_flag_set[w]   = out32(wb_re) | out32(wb_im);
            t_set[wb_index] = 1'b1;
          end
          OP_V: begin
            f_flag_set[w]   = out32(wb_re) | out32(wb_im);
            v_set[wb_index] = 1'b1;
          end
          OP_L: begin
            f_flag_set[w]   = out_l(wb_re) | out_l(wb_im);
            l_set[wb_index] = 1'b1;
            if (wb_tag[5:3] == wb_tag[2:0] + 3'd1) begin
              v_set[wb_index] = 1'b1;
            end
          end
          OP_Q: begin
            f_flag_set[w]   = wb_re > 64'sh7fff_ffff;
            q_set[wb_index] = 1'b1;
          end
          OP_Q2: begin
            f_flag_set[w]        = (wb_re > 64'sh7fff_ffff) | (wb_im > 64'sh7fff_ffff);
            q_set[wb_index]      = 1'b1;
            q_set[wb_index+5'd1] = 1'b1;
          end
          OP_S: begin
            t_flag_set[w] = wb_re > 64'sh7fff_ffff;
            s_set[wb_row] = 1'b1;
          end
          OP_B:    beta_written[wb_row] = 1'b1;
          OP_N:    den_written[wb_row] = 1'b1;
          OP_M:    pp_set[wb_row] = 1'b1;
          default: f_flag_set[w] = 1'b0;
        endcase
      end
    end
  end

  // Column 0 of t is conj(T~) of row 0, and v(r, r-1) is -l(r, r-1). Both
  // are written directly rather than through a lane.
  wire       in_first_row = gram_fire & (in_row_reg == 3'd0) & (in_col_reg != 3'd0);
  wire [4:0] in_low = low_index(in_col_reg, 3'd0);

  task store_result;
    input [TAGW-1:0] tag;
    input signed [63:0] re;
    input signed [63:0] im;
    begin
      case (tag[9:6])
        OP_P:    p_val[tag[5:3]] <= re[31:0];
        OP_T: begin
          t_re[low_index(tag[5:3], tag[2:0])] <= sat32(re);
          t_im[low_index(tag[5:3], tag[2:0])] <= sat32(im);
        end
        OP_V: begin
          v_re[low_index(tag[5:3], tag[2:0])] <= sat32(re);
          v_im[low_index(tag[5:3], tag[2:0])] <= sat32(im);
        end
        OP_L: begin
          l_re[low_index(tag[5:3], tag[2:0])] <= re[31:0];
          l_im[low_index(tag[5:3], tag[2:0])] <= im[31:0];
          if (tag[5:3] == tag[2:0] + 3'd1) begin
            v_re[low_index(tag[5:3], tag[2:0])] <= sat32(-re);
            v_im[low_index(tag[5:3], tag[2:0])] <= sat32(-im);
          end
        end
        OP_Q:    q_val[low_index(tag[5:3], tag[2:0])] <= re[30:0];
        OP_Q2: begin
          q_val[low_index(tag[5:3], tag[2:0])]      <= re[30:0];
          q_val[low_index(tag[5:3], tag[2:0])+5'd1] <= im[30:0];
        end
        OP_S:    s_val[tag[5:3]] <= re[30:0];
        OP_B:    beta_val[tag[5:3]] <= sat32(re);
        OP_N:    den_val[tag[5:3]] <= re[55:0];
        OP_M:    pp_val[tag[5:3]] <= re[47:0];
        default: ;
      endcase
    end
  endtask

  integer u;

  always @(posedge clk) begin
    if (task_start && !s_gram_tok[`THM_TK_PASS]) begin
      for (u = 0; u < NLMAX; u = u + 1) begin
        p_val[u] <= {8'd0, s_gram_n0};
      end
    end
    if (in_first_row) begin
      t_re[in_low] <= {{8{s_gram_data[23]}}, s_gram_data[23:0]};
      t_im[in_low] <= -{{8{s_gram_data[47]}}, s_gram_data[47:24]};
    end
    if (lane_done[0]) begin
      store_result(lane0_tag, lane0_re, lane0_im);
    end
    if (lane_done[1]) begin
      store_result(lane1_tag, lane1_re, lane1_im);
    end
  end

  // ==========================================================================
  // Reciprocal
  // ==========================================================================
  // A pivot goes to the reciprocal in the cycle after it is formed, ahead of
  // every waiting request, because it is on the critical path of the
  // factorization. Two pivots are never formed in one cycle.
  reg     [NLMAX-1:0] sig_pend_reg;
  reg     [NLMAX-1:0] den_pend_reg;
  reg     [NLMAX-1:0] beta_pend_reg;

  reg                 rq_valid_reg;
  reg     [     55:0] rq_x_reg;
  reg     [      4:0] rq_tag_reg;

  reg                 pick;
  reg     [      1:0] pick_kind;
  reg     [      2:0] pick_layer;
  reg     [NLMAX-1:0] pick_mask;
  wire                bypass = |d_written;
  integer             c;

  always @(*) begin
    pick       = 1'b0;
    pick_kind  = RQ_D;
    pick_layer = 3'd0;
    for (c = NLMAX - 1; c >= 0; c = c - 1) begin
      if (beta_pend_reg[c]) begin
        pick       = 1'b1;
        pick_kind  = RQ_BETA;
        pick_layer = c[2:0];
      end
    end
    for (c = NLMAX - 1; c >= 0; c = c - 1) begin
      if (den_pend_reg[c]) begin
        pick       = 1'b1;
        pick_kind  = RQ_DEN;
        pick_layer = c[2:0];
      end
    end
    for (c = NLMAX - 1; c >= 0; c = c - 1) begin
      if (sig_pend_reg[c]) begin
        pick       = 1'b1;
        pick_kind  = RQ_SIG;
        pick_layer = c[2:0];
      end
    end
    pick_mask = (pick && !bypass) ? (8'd1 << pick_layer) : 8'd0;
  end

  // zero and negative inputs belong to flagged or clamped cases and are
  // replaced by 1 so that the result stays defined
  reg [55:0] pick_x;

  always @(*) begin
    case (pick_kind)
      RQ_SIG:  pick_x = (var_val[pick_layer] != 16'd0) ? {40'd0, var_val[pick_layer]} : 56'd1;
      RQ_DEN:  pick_x = (den_val[pick_layer] != 56'd0) ? den_val[pick_layer] : 56'd1;
      default: pick_x = (beta_val[pick_layer] > 32'sd0) ? {24'd0, beta_val[pick_layer]} : 56'd1;
    endcase
  end

  reg [2:0] bypass_layer;

  always @(*) begin
    bypass_layer = 3'd0;
    for (c = 0; c < NLMAX; c = c + 1) begin
      if (d_written[c]) begin
        bypass_layer = c[2:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_valid_reg  <= 1'b0;
      sig_pend_reg  <= {NLMAX{1'b0}};
      den_pend_reg  <= {NLMAX{1'b0}};
      beta_pend_reg <= {NLMAX{1'b0}};
    end else begin
      rq_valid_reg <= pick | bypass;
      sig_pend_reg  <= (sig_pend_reg & ~((pick_kind == RQ_SIG) ? pick_mask : 8'd0)) |
          (var_fire ? 8'hff : 8'd0);
      den_pend_reg <= (den_pend_reg & ~((pick_kind == RQ_DEN) ? pick_mask : 8'd0)) | den_written;
      beta_pend_reg <= (beta_pend_reg & ~((pick_kind == RQ_BETA) ? pick_mask : 8'd0)) |
          beta_written;
    end
  end

  always @(posedge clk) begin
    if (bypass) begin
      rq_x_reg   <= (d_written_value > 32'sd0) ? {24'd0, d_written_value} : 56'd1;
      rq_tag_reg <= {RQ_D, bypass_layer};
    end else begin
      rq_x_reg   <= pick_x;
      rq_tag_reg <= {pick_kind, pick_layer};
    end
  end

  wire        recip_valid;
  wire [17:0] recip_r;
  wire [ 5:0] recip_e;

  thm_recip #(
      .XW(56),
      .EW(6)
  ) u_recip (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rq_valid_reg),
      .s_x    (rq_x_reg),
      .m_valid(recip_valid),
      .m_r    (recip_r),
      .m_e    (recip_e)
  );

  reg [4:0] recip_tag_reg[0:RECIP_STAGES-1];
  integer stage;

  always @(posedge clk) begin
    recip_tag_reg[0] <= rq_tag_reg;
    for (stage = 1; stage < RECIP_STAGES; stage = stage + 1) begin
      recip_tag_reg[stage] <= recip_tag_reg[stage-1];
    end
  end

  wire [      1:0] recip_kind = recip_tag_reg[RECIP_STAGES-1][4:3];
  wire [      2:0] recip_layer = recip_tag_reg[RECIP_STAGES-1][2:0];
  wire [NLMAX-1:0] recip_mask = recip_valid ? (8'd1 << recip_layer) : 8'd0;

  always @(posedge clk) begin
    if (recip_valid) begin
      case (recip_kind)
        RQ_D: begin
          r_val[recip_layer] <= recip_r;
          e_val[recip_layer] <= recip_e;
        end
        RQ_SIG: begin
          rs_val[recip_layer] <= recip_r;
          es_val[recip_layer] <= recip_e;
        end
        RQ_DEN: begin
          rd_val[recip_layer] <= recip_r;
          ed_val[recip_layer] <= recip_e;
        end
        default: begin
          rb_val[recip_layer] <= recip_r;
          eb_val[recip_layer] <= recip_e;
        end
      endcase
    end
  end

  // ==========================================================================
  // Factor valid bits, flag and hand-off
  // ==========================================================================
  wire [LOWS-1:0] f_low_mask = low_mask(f_nl_reg);
  wire [NLMAX-1:0] f_layer_mask = ~(8'hff << f_nl_reg);
  wire             f_results = ((q_valid_reg & f_low_mask) == f_low_mask) &&
      ((l_valid_reg & f_low_mask) == f_low_mask) && ((r_valid_reg & f_layer_mask) == f_layer_mask);
  reg [1:0] fw_state_reg;

  assign handoff = f_active_reg & ~fpc_start_reg & (fpc_stage_reg == FS_END) &
      (vpc_stage_reg == VS_END) & f_results &
      (fw_state_reg == FW_DONE) & ~t_active_reg;

  always @(posedge clk) begin
    if (!rst_n || handoff) begin
      ta_valid_reg <= {UPS{1'b0}};
      p_valid_reg  <= {NLMAX{1'b0}};
      r_valid_reg  <= {NLMAX{1'b0}};
      t_valid_reg  <= {LOWS{1'b0}};
      l_valid_reg  <= {LOWS{1'b0}};
      v_valid_reg  <= {LOWS{1'b0}};
      q_valid_reg  <= {LOWS{1'b0}};
      emin_reg     <= 6'h3f;
      f_flag_reg   <= 1'b0;
    end else begin
      if (gram_fire) begin
        ta_valid_reg[in_index] <= 1'b1;
      end
      if (task_start && !s_gram_tok[`THM_TK_PASS]) begin
        p_valid_reg <= {NLMAX{1'b1}};
      end else begin
        p_valid_reg <= p_valid_reg | p_set;
      end
      t_valid_reg <= t_valid_reg | t_set | (in_first_row ? (32'd1 << in_low) : 32'd0);
      l_valid_reg <= l_valid_reg | l_set;
      v_valid_reg <= v_valid_reg | v_set;
      q_valid_reg <= q_valid_reg | q_set;
      if (recip_valid && recip_kind == RQ_D) begin
        r_valid_reg <= r_valid_reg | recip_mask;
        if (recip_e < emin_reg) begin
          emin_reg <= recip_e;
        end
      end
      if (|f_flag_set) begin
        f_flag_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || prior_done) begin
      rs_valid_reg <= {NLMAX{1'b0}};
    end else if (recip_valid && recip_kind == RQ_SIG) begin
      rs_valid_reg <= rs_valid_reg | recip_mask;
    end
  end

  // The buffer is released only after all eight reciprocals have returned,
  // so that no result of an old variance beat lands after the release.
  assign prior_done = f_active_reg & f_pass_reg & ~var_used_reg & (&rs_valid_reg) &
      ((p_valid_reg & f_layer_mask) == f_layer_mask);

  // ==========================================================================
  // Tail valid bits and flag
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      t_active_reg   <= 1'b0;
      tdm_valid_reg  <= 1'b0;
      s_valid_reg    <= {NLMAX{1'b0}};
      beta_valid_reg <= {NLMAX{1'b0}};
      rb_valid_reg   <= {NLMAX{1'b0}};
      rd_valid_reg   <= {NLMAX{1'b0}};
      pp_valid_reg   <= {NLMAX{1'b0}};
      t_flag_reg     <= 1'b0;
    end else if (handoff) begin
      t_active_reg   <= 1'b1;
      tdm_valid_reg  <= 1'b1;
      s_valid_reg    <= {NLMAX{1'b0}};
      beta_valid_reg <= {NLMAX{1'b0}};
      rb_valid_reg   <= {NLMAX{1'b0}};
      rd_valid_reg   <= {NLMAX{1'b0}};
      pp_valid_reg   <= {NLMAX{1'b0}};
      t_flag_reg     <= f_flag_reg | (|f_flag_set);
    end else begin
      if (token_fire) begin
        t_active_reg <= 1'b0;
      end
      s_valid_reg    <= s_valid_reg | s_set;
      beta_valid_reg <= beta_valid_reg | beta_written;
      pp_valid_reg   <= pp_valid_reg | pp_set;
      if (recip_valid && recip_kind == RQ_DEN) begin
        rd_valid_reg <= rd_valid_reg | recip_mask;
      end
      if (recip_valid && recip_kind == RQ_BETA) begin
        rb_valid_reg <= rb_valid_reg | recip_mask;
      end
      if (|t_flag_set) begin
        t_flag_reg <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // SINR
  // ==========================================================================
  reg [3:0] sinr_feed_reg;
  wire sinr_feed = t_active_reg && (sinr_feed_reg < t_nl_reg) && pp_valid_reg[sinr_feed_reg[2:0]];
  wire sinr_valid;
  wire [2:0] sinr_layer;
  wire [15:0] sinr_mant_out;
  wire [7:0] sinr_exp_out;
  wire [15:0] sinr_db_out;

  always @(posedge clk) begin
    if (!rst_n || handoff) begin
      sinr_feed_reg  <= 4'd0;
      sinr_count_reg <= 4'd0;
    end else begin
      if (sinr_feed) begin
        sinr_feed_reg <= sinr_feed_reg + 4'd1;
      end
      if (sinr_valid) begin
        sinr_count_reg <= sinr_count_reg + 4'd1;
      end
    end
  end

  thm_ldl_sinr u_sinr (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (sinr_feed),
      .s_layer   (sinr_feed_reg[2:0]),
      .s_prod    (pp_val[sinr_feed_reg[2:0]]),
      .s_emin    (t_emin_reg),
      .s_eden    (ed_val[sinr_feed_reg[2:0]]),
      .s_den_zero(den_val[sinr_feed_reg[2:0]] == 56'd0),
      .s_dead    (beta_val[sinr_feed_reg[2:0]] < BETA_MIN),
      .m_valid   (sinr_valid),
      .m_layer   (sinr_layer),
      .m_mant    (sinr_mant_out),
      .m_exp     (sinr_exp_out),
      .m_db      (sinr_db_out)
  );

  always @(posedge clk) begin
    if (sinr_valid) begin
      sinr_mant[sinr_layer] <= sinr_mant_out;
      sinr_exp[sinr_layer]  <= sinr_exp_out;
      sinr_db[sinr_layer]   <= sinr_db_out;
    end
  end

  // ==========================================================================
  // Parameter sets
  // ==========================================================================
  localparam integer LAST_SET = SETS - 1;
  localparam [2:0] SET_COUNT = SETS[2:0];
  localparam [1:0] SET_LAST = LAST_SET[1:0];

  reg  [2:0] credit_reg;
  reg  [1:0] set_next_reg;
  reg  [1:0] f_set_reg;
  reg        f_held_reg;

  wire       acquire = f_active_reg & ~f_held_reg & (credit_reg != 3'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg   <= SET_COUNT;
      set_next_reg <= 2'd0;
      f_held_reg   <= 1'b0;
    end else begin
      credit_reg <= credit_reg - {2'b00, acquire} + {2'b00, s_pfree};
      if (acquire) begin
        f_held_reg   <= 1'b1;
        set_next_reg <= (set_next_reg == SET_LAST) ? 2'd0 : set_next_reg + 2'd1;
      end else if (handoff) begin
        f_held_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (acquire) begin
      f_set_reg <= set_next_reg;
    end
    if (handoff) begin
      t_set_reg <= f_set_reg;
    end
  end

  function [35:0] bias_word;
    input signed [31:0] beta;
    input [17:0] rb;
    input [5:0] eb;
    input signed [5:0] ed;
    reg signed [7:0] excess;
    begin
      excess = $signed({2'd0, eb}) - 8'sd11 - {{2{ed[5]}}, ed};
      if (beta < BETA_MIN) begin
        bias_word = 36'd0;
      end else if (excess < 8'sd0) begin
        bias_word = {12'd0, 6'd0, 18'h3ffff};
      end else begin
        bias_word = {12'd0, excess[5:0], rb};
      end
    end
  endfunction

  function [17:0] sat18;
    input signed [31:0] value;
    begin
      if (value > 32'sd131071) begin
        sat18 = 18'h1ffff;
      end else if (value < -32'sd131072) begin
        sat18 = 18'h20000;
      end else begin
        sat18 = value[17:0];
      end
    end
  endfunction

  function [35:0] pack18;
    input signed [31:0] re;
    input signed [31:0] im;
    input [4:0] shift;
    reg signed [31:0] re_r;
    reg signed [31:0] im_r;
    begin
      re_r   = (re + (32'sd1 <<< (shift - 5'd1))) >>> shift;
      im_r   = (im + (32'sd1 <<< (shift - 5'd1))) >>> shift;
      pack18 = {sat18(im_r), sat18(re_r)};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Factor writer: L and T words
  // --------------------------------------------------------------------------
  reg  [ 2:0] fw_row_reg;
  reg  [ 2:0] fw_col_reg;
  reg         fw_word;
  reg  [ 6:0] fw_addr;
  reg  [35:0] fw_data;
  wire        fw_go;

  wire [ 4:0] fw_low = low_index(fw_row_reg, fw_col_reg);
  wire [ 5:0] fw_up = up_index(fw_row_reg, fw_col_reg);

  always @(*) begin
    fw_word = 1'b0;
    fw_addr = 7'd0;
    fw_data = 36'd0;
    case (fw_state_reg)
      FW_L: begin
        fw_addr = {2'd0, fw_low};
        if ({1'b0, fw_row_reg} >= f_nl_reg) begin
          fw_word = 1'b1;
        end else begin
          fw_word = l_valid_reg[fw_low];
          fw_data = pack18(l_re[fw_low], l_im[fw_low], 5'd10);
        end
      end
      FW_T: begin
        fw_addr = 7'd44 + {1'b0, fw_up};
        if ({1'b0, fw_col_reg} >= f_nl_reg) begin
          fw_word = 1'b1;
        end else begin
          fw_word = ta_valid_reg[fw_up];
          fw_data = pack18({{8{ta_re[fw_up][23]}}, ta_re[fw_up]},
                           {{8{ta_im[fw_up][23]}}, ta_im[fw_up]}, 5'd6);
        end
      end
      default: fw_word = 1'b0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || handoff) begin
      fw_state_reg <= FW_IDLE;
    end else begin
      case (fw_state_reg)
        FW_IDLE: begin
          if (acquire) begin
            fw_state_reg <= FW_T;
            fw_row_reg   <= 3'd0;
            fw_col_reg   <= 3'd0;
          end
        end
        FW_T: begin
          if (fw_go) begin
            if (fw_col_reg == 3'd7) begin
              fw_row_reg <= fw_row_reg + 3'd1;
              fw_col_reg <= fw_row_reg + 3'd1;
              if (fw_row_reg == 3'd7) begin
                fw_state_reg <= FW_L;
                fw_row_reg   <= 3'd1;
                fw_col_reg   <= 3'd0;
              end
            end else begin
              fw_col_reg <= fw_col_reg + 3'd1;
            end
          end
        end
        FW_L: begin
          if (fw_go) begin
            if (fw_col_reg + 3'd1 == fw_row_reg) begin
              fw_col_reg <= 3'd0;
              fw_row_reg <= fw_row_reg + 3'd1;
              if (fw_row_reg == 3'd7) begin
                fw_state_reg <= FW_DONE;
              end
            end else begin
              fw_col_reg <= fw_col_reg + 3'd1;
            end
          end
        end
        default: fw_state_reg <= fw_state_reg;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Tail writer: D^-1 and bias words, or zeros for a flagged segment
  // --------------------------------------------------------------------------
  reg  [ 2:0] tw_state_reg;
  reg  [ 6:0] tw_index_reg;
  reg         tw_word;
  reg  [ 6:0] tw_addr;
  reg  [35:0] tw_data;
  wire [ 2:0] tw_layer = tw_index_reg[2:0];

  always @(*) begin
    tw_word = 1'b0;
    tw_addr = tw_index_reg;
    tw_data = 36'd0;
    case (tw_state_reg)
      TW_DM: begin
        tw_addr = 7'd28 + {4'd0, tw_layer};
        tw_word = 1'b1;
        if ({1'b0, tw_layer} < t_nl_reg) begin
          tw_data = {18'd0, tdm_val[tw_layer]};
        end
      end
      TW_BIAS: begin
        tw_addr = 7'd36 + {4'd0, tw_layer};
        if ({1'b0, tw_layer} >= t_nl_reg) begin
          tw_word = 1'b1;
        end else begin
          tw_word = beta_valid_reg[tw_layer] & ((beta_val[tw_layer] < BETA_MIN) | rb_valid_reg[tw_layer]);
          tw_data = bias_word(beta_val[tw_layer], rb_val[tw_layer], eb_val[tw_layer], t_eden);
        end
      end
      TW_ZERO: tw_word = 1'b1;
      default: tw_word = 1'b0;
    endcase
  end

  // The flag is final once every S_k is written, which the bias words wait
  // for through beta.
  always @(posedge clk) begin
    if (!rst_n) begin
      tw_state_reg <= TW_IDLE;
    end else if (handoff) begin
      tw_state_reg <= TW_DM;
      tw_index_reg <= 7'd0;
    end else begin
      case (tw_state_reg)
        TW_DM: begin
          tw_index_reg <= tw_index_reg + 7'd1;
          if (tw_layer == 3'd7) begin
            tw_state_reg <= TW_BIAS;
            tw_index_reg <= 7'd0;
          end
        end
        TW_BIAS: begin
          if (tw_word) begin
            tw_index_reg <= tw_index_reg + 7'd1;
            if (tw_layer == 3'd7) begin
              tw_state_reg <= (t_flag_reg | (|t_flag_set)) ? TW_ZERO : TW_DONE;
              tw_index_reg <= 7'd0;
            end
          end
        end
        TW_ZERO: begin
          tw_index_reg <= tw_index_reg + 7'd1;
          if (tw_index_reg == 7'd79) begin
            tw_state_reg <= TW_DONE;
          end
        end
        TW_DONE: begin
          if (token_fire) begin
            tw_state_reg <= TW_IDLE;
          end
        end
        default: tw_state_reg <= TW_IDLE;
      endcase
    end
  end

  // the tail writer has the port when it has a word
  wire tw_go = tw_word;
  assign fw_go = fw_word & ~tw_go;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_par_we <= 1'b0;
    end else begin
      m_par_we <= tw_go | fw_go;
    end
  end

  always @(posedge clk) begin
    m_par_set  <= tw_go ? t_set_reg : f_set_reg;
    m_par_addr <= tw_go ? tw_addr : fw_addr;
    m_par_data <= tw_go ? tw_data : fw_data;
  end

  // ==========================================================================
  // Solve token
  // ==========================================================================
  reg     [`THM_SK_W-1:0] stok;
  reg                     t_write_last_reg;
  integer                 k;

  always @(posedge clk) begin
    if (!rst_n) begin
      t_write_last_reg <= 1'b0;
    end else begin
      t_write_last_reg <= tw_go;
    end
  end

  always @(*) begin
    stok               = {`THM_SK_W{1'b0}};
    stok[`THM_SK_TASK] = t_tok_reg;
    stok[`THM_SK_PSET] = t_set_reg;
    stok[`THM_SK_FLAG] = t_flag_reg;
    stok[`THM_SK_BEXP] = t_bexp_reg;
    for (k = 0; k < NLMAX; k = k + 1) begin
      if (!t_flag_reg && k < t_nl_reg) begin
        stok[194+16*k+:16] = sinr_mant[k];
        stok[322+8*k+:8]   = sinr_exp[k];
        stok[386+16*k+:16] = sinr_db[k];
      end
    end
  end

  assign m_tok_valid = t_active_reg & (tw_state_reg == TW_DONE) & (sinr_count_reg == t_nl_reg) &
      ~t_write_last_reg;
  assign m_tok_data = stok;
  assign token_fire = m_tok_valid & m_tok_ready;

  // ==========================================================================
  // Multiplier activity
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      m_perf_mul <= 4'd0;
    end else begin
      m_perf_mul <= {1'b0, lane_mults[2:0]} + {1'b0, lane_mults[5:3]} + (rq_valid_reg ? 4'd2 : 4'd0);
    end
  end

endmodule
