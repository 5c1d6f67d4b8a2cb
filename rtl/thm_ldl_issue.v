// ============================================================================
// thm_ldl_issue.v : LDL lane issue and operand readiness
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_issue (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire [                      `THM_NLW-1:0] s_f_nl,
    input  wire [                      `THM_NLW-1:0] s_t_nl,
    input  wire [                  `THM_LDL_OPW-1:0] s_f_kind,
    input  wire [                   `THM_LAYERW-1:0] s_f_row,
    input  wire [                   `THM_LAYERW-1:0] s_f_cidx,
    input  wire                                      s_f_pending,
    input  wire                                      s_f_urgent,
    input  wire                                      s_f_wait,
    input  wire [                  `THM_LDL_OPW-1:0] s_v_kind,
    input  wire [                   `THM_LAYERW-1:0] s_v_row,
    input  wire [                   `THM_LAYERW-1:0] s_v_cidx,
    input  wire                                      s_v_pending,
    input  wire [                  `THM_LDL_OPW-1:0] s_t_kind,
    input  wire [                   `THM_LAYERW-1:0] s_t_row,
    input  wire                                      s_t_pending,
    input  wire [                  `THM_LDL_UPS-1:0] s_ta_valid,
    input  wire [                       `THM_NL-1:0] s_rs_valid,
    input  wire [                       `THM_NL-1:0] s_p_valid,
    input  wire [                       `THM_NL-1:0] s_r_valid,
    input  wire [                 `THM_LDL_LOWS-1:0] s_t_valid,
    input  wire [                 `THM_LDL_LOWS-1:0] s_l_valid,
    input  wire [                 `THM_LDL_LOWS-1:0] s_v_valid,
    input  wire                                      s_tdm_valid,
    input  wire [                 `THM_LDL_LOWS-1:0] s_tq_valid,
    input  wire [                       `THM_NL-1:0] s_s_valid,
    input  wire [                       `THM_NL-1:0] s_beta_valid,
    input  wire [                       `THM_NL-1:0] s_rd_valid,
    input  wire                                      s_q_open,
    output wire                                      m_f_take,
    output wire                                      m_v_take,
    output wire                                      m_t_take,
    output wire [                `THM_LDL_LANES-1:0] m_issue,
    output wire [   `THM_LDL_LANES*`THM_LDL_OPW-1:0] m_kind,
    output wire [    `THM_LDL_LANES*`THM_LAYERW-1:0] m_row,
    output wire [    `THM_LDL_LANES*`THM_LAYERW-1:0] m_cidx,
    output wire [ `THM_LDL_LANES*`THM_LDL_BEATW-1:0] m_beat,
    output wire [                `THM_LDL_LANES-1:0] m_last,
    output wire [                `THM_LDL_LANES-1:0] m_zero,
    output wire [`THM_LDL_LANES*`THM_LDL_MULTSW-1:0] m_mults,
    output wire                                      m_q_waiting,
    output wire [                `THM_LDL_LANES-1:0] m_lent_free
);

  `include "thm_ldl_ops.vh"

  // ==========================================================================
  // Beats and readiness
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

  // Operands of one beat are ready. V waits for its whole row of L, which
  // the factor program writes in order, so that it never holds a lane that
  // L1 needs.
  function op_ready;
    input [3:0] kind;
    input [2:0] row;
    input [2:0] cidx;
    input [2:0] beat;
    input zero;
    input [63:0] ta_valid;
    input [7:0] rs_valid;
    input [7:0] p_valid;
    input [7:0] r_valid;
    input [31:0] t_valid;
    input [31:0] l_valid;
    input [31:0] v_valid;
    input tdm_valid;
    input [31:0] tq_valid;
    input [7:0] s_valid;
    input [7:0] beta_valid;
    input [7:0] rd_valid;
    input q_open;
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
        OP_Q: op_ready = v_valid[low_index(row, cidx)] & q_open;
        OP_L: op_ready = t_valid[low_index(row, cidx)] & r_valid[cidx];
        OP_S: begin
          term     = row + beat + 3'd1;
          op_ready = tdm_valid & (zero | tq_valid[low_index(term, row)]);
        end
        OP_O: op_ready = r_valid[row];
        OP_B, OP_N: op_ready = s_valid[row];
        OP_M: op_ready = beta_valid[row] & rd_valid[row];
        default: op_ready = 1'b0;
      endcase
    end
  endfunction

  // real multipliers of one beat
  function [2:0] op_mults;
    input [3:0] kind;
    input zero;
    begin
      case (kind)
        OP_D, OP_Q, OP_L: op_mults = 3'd2;
        OP_T, OP_V: op_mults = 3'd3;
        default: op_mults = 3'd1;
      endcase
      if (zero) begin
        op_mults = 3'd0;
      end
    end
  endfunction

  wire [3:0] f_beats = op_beats(s_f_kind, s_f_row, s_f_cidx, s_f_nl);
  wire [3:0] t_beats = op_beats(s_t_kind, s_t_row, 3'd0, s_t_nl);
  wire [3:0] v_beats = op_beats(s_v_kind, s_v_row, s_v_cidx, s_f_nl);

  // D(j + 1) is taken without waiting for its operands.
  wire f_ready = s_f_pending & (s_f_wait | op_ready(
      s_f_kind,
      s_f_row,
      s_f_cidx,
      3'd0,
      f_beats[3],
      s_ta_valid,
      s_rs_valid,
      s_p_valid,
      s_r_valid,
      s_t_valid,
      s_l_valid,
      s_v_valid,
      s_tdm_valid,
      s_tq_valid,
      s_s_valid,
      s_beta_valid,
      s_rd_valid,
      s_q_open
  ));
  wire v_ready = s_v_pending & op_ready(
      s_v_kind,
      s_v_row,
      s_v_cidx,
      3'd0,
      v_beats[3],
      s_ta_valid,
      s_rs_valid,
      s_p_valid,
      s_r_valid,
      s_t_valid,
      s_l_valid,
      s_v_valid,
      s_tdm_valid,
      s_tq_valid,
      s_s_valid,
      s_beta_valid,
      s_rd_valid,
      s_q_open
  );
  wire t_ready = s_t_pending & op_ready(
      s_t_kind,
      s_t_row,
      3'd0,
      3'd0,
      t_beats[3],
      s_ta_valid,
      s_rs_valid,
      s_p_valid,
      s_r_valid,
      s_t_valid,
      s_l_valid,
      s_v_valid,
      s_tdm_valid,
      s_tq_valid,
      s_s_valid,
      s_beta_valid,
      s_rd_valid,
      s_q_open
  );

  // ==========================================================================
  // Own terms of beta
  // ==========================================================================
  // The own term of a layer can issue once its pivot reciprocal is in. The
  // taken bits clear with the reciprocal valid bits at the hand-off.
  reg [`THM_NL-1:0] own_taken_reg;
  wire [`THM_NL-1:0] own_want = s_r_valid & ~own_taken_reg & layer_bits(s_f_nl);
  reg [2:0] o_row;
  wire o_ready = |own_want;
  wire o_take;
  integer pick;

  always @(*) begin
    o_row = 3'd0;
    for (pick = `THM_NL - 1; pick >= 0; pick = pick - 1) begin
      if (own_want[pick]) begin
        o_row = pick[2:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      own_taken_reg <= {`THM_NL{1'b0}};
    end else begin
      own_taken_reg <= (own_taken_reg & s_r_valid) | (o_take ? (8'd1 << o_row) : 8'd0);
    end
  end

  // ==========================================================================
  // Lane choice
  // ==========================================================================
  // The factor program goes first, except that its T operations, which have
  // slack until the next pivot, yield to the inverse program. The tail of
  // the task before comes next, and the own terms take the beats that all
  // of them leave, which keeps them off the pivot chain. A program takes the
  // first free lane when no program above it is ready and the second when
  // exactly one is.
  wire [1:0] lane_busy;
  wire [1:0] lane_q;

  wire f_urgent = f_ready & s_f_urgent;
  wire [1:0] f_above = {1'b0, ~f_urgent & v_ready};
  wire [1:0] v_above = {1'b0, f_urgent};
  wire [1:0] t_above = {1'b0, f_ready} + {1'b0, v_ready};
  wire [1:0] o_above = t_above + {1'b0, t_ready};
  wire f_first = f_ready & (f_above == 2'd0);
  wire v_first = v_ready & (v_above == 2'd0);
  wire o_first = o_ready & (o_above == 2'd0);
  wire t_first = t_ready & (t_above == 2'd0);
  wire f_second = f_ready & (f_above == 2'd1);
  wire v_second = v_ready & (v_above == 2'd1);
  wire o_second = o_ready & (o_above == 2'd1);
  wire t_second = t_ready & (t_above == 2'd1);
  wire both_free = ~lane_busy[0] & ~lane_busy[1];
  wire only1_free = lane_busy[0] & ~lane_busy[1];

  wire lane0_f = ~lane_busy[0] & f_first;
  wire lane0_t = ~lane_busy[0] & t_first;
  wire lane0_v = ~lane_busy[0] & v_first;
  wire lane0_o = ~lane_busy[0] & o_first;
  wire lane1_f = (only1_free & f_first) | (both_free & f_second);
  wire lane1_t = (only1_free & t_first) | (both_free & t_second);
  wire lane1_v = (only1_free & v_first) | (both_free & v_second);
  wire lane1_o = (only1_free & o_first) | (both_free & o_second);

  assign m_f_take = lane0_f | lane1_f;
  assign m_t_take = lane0_t | lane1_t;
  assign m_v_take = lane0_v | lane1_v;
  assign o_take   = lane0_o | lane1_o;

  // ==========================================================================
  // Lane state
  // ==========================================================================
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
      wire       take_o = (lane == 0) ? lane0_o : lane1_o;
      wire       load = take_f | take_t | take_v | take_o;

      // operation of the cycle
      reg  [3:0] kind;
      reg  [2:0] row;
      reg  [2:0] cidx;
      reg  [3:0] beats;

      always @(*) begin
        if (take_f) begin
          kind  = s_f_kind;
          row   = s_f_row;
          cidx  = s_f_cidx;
          beats = f_beats;
        end else if (take_t) begin
          kind  = s_t_kind;
          row   = s_t_row;
          cidx  = 3'd0;
          beats = t_beats;
        end else if (take_v) begin
          kind  = s_v_kind;
          row   = s_v_row;
          cidx  = s_v_cidx;
          beats = v_beats;
        end else if (take_o) begin
          kind  = OP_O;
          row   = o_row;
          cidx  = 3'd0;
          beats = 4'd0;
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
      wire issue = (load | busy_reg) & op_ready(
          kind,
          row,
          cidx,
          beat,
          zero,
          s_ta_valid,
          s_rs_valid,
          s_p_valid,
          s_r_valid,
          s_t_valid,
          s_l_valid,
          s_v_valid,
          s_tdm_valid,
          s_tq_valid,
          s_s_valid,
          s_beta_valid,
          s_rd_valid,
          s_q_open
      );
      wire issue_last = issue & (beat == last);

      always @(posedge clk) begin
        if (!rst_n) begin
          busy_reg <= 1'b0;
        end else begin
          busy_reg <= (busy_reg | load) & ~issue_last;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          kind_reg <= OP_P;
          row_reg  <= 3'd0;
          cidx_reg <= 3'd0;
          last_reg <= 3'd0;
          zero_reg <= 1'b0;
          beat_reg <= 3'd0;
        end else begin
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
      end

      assign lane_busy[lane]    = busy_reg;
      assign m_lent_free[lane]  = ~busy_reg & ~load;
      assign lane_q[lane]       = busy_reg & (kind_reg == OP_Q);
      assign m_issue[lane]      = issue;
      assign m_kind[4*lane+:4]  = kind;
      assign m_row[3*lane+:3]   = row;
      assign m_cidx[3*lane+:3]  = cidx;
      assign m_beat[3*lane+:3]  = beat;
      assign m_last[lane]       = beat == last;
      assign m_zero[lane]       = zero;
      assign m_mults[3*lane+:3] = issue ? op_mults(kind, zero) : 3'd0;
    end
  endgenerate

  // A q entry taken but not yet issued holds the hand-off back.
  assign m_q_waiting = |lane_q;

endmodule
