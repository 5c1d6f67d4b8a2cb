// ============================================================================
// thm_ldl_cov_issue.v : LDL covariance groups and l entries onto lanes
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_cov_issue (
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    input  wire                                                     s_old,
    input  wire [                                `THM_COV_CTXS-1:0] s_group_valid,
    input  wire [                  `THM_COV_CTXS*`THM_COV_IDXW-1:0] s_group_col,
    input  wire [                  `THM_COV_CTXS*`THM_COV_IDXW-1:0] s_group_row,
    input  wire [                                `THM_COV_CTXS-1:0] s_group_ready,
    input  wire [`THM_COV_CTXS*`THM_LDL_ENGS*(`THM_COV_IDXW+1)-1:0] s_beat_avail,
    input  wire [                                `THM_COV_CTXS-1:0] s_l_valid,
    input  wire [                  `THM_COV_CTXS*`THM_COV_IDXW-1:0] s_l_row,
    input  wire [                  `THM_COV_CTXS*`THM_COV_IDXW-1:0] s_l_col,
    input  wire [                               `THM_LDL_LANES-1:0] s_lent_free,
    output wire [                                `THM_COV_CTXS-1:0] m_group_take,
    output wire [                  `THM_COV_CTXS*`THM_LDL_ENGS-1:0] m_read,
    output wire [                  `THM_LDL_ENGS*`THM_COV_IDXW-1:0] m_read_row,
    output wire [                  `THM_LDL_ENGS*`THM_COV_IDXW-1:0] m_read_beat,
    output wire [                  `THM_COV_CTXS*`THM_LDL_ENGS-1:0] m_eng_act,
    output wire [                  `THM_COV_CTXS*`THM_LDL_ENGS-1:0] m_eng_issue,
    output wire [                  `THM_LDL_ENGS*`THM_COV_IDXW-1:0] m_eng_col,
    output wire [                  `THM_LDL_ENGS*`THM_COV_IDXW-1:0] m_eng_row,
    output wire [                  `THM_LDL_ENGS*`THM_COV_IDXW-1:0] m_eng_beat,
    output wire [                                `THM_COV_CTXS-1:0] m_l_take,
    output wire [                                `THM_LDL_ALLW-1:0] m_issue,
    output wire [                  `THM_LDL_ALLW*`THM_LDL_SRCW-1:0] m_src,
    output wire [                 `THM_LDL_ALLW*`THM_LDL_LTAGW-1:0] m_tag,
    output wire [                                `THM_LDL_ALLW-1:0] m_first,
    output wire [                                `THM_LDL_ALLW-1:0] m_last,
    output wire [                 `THM_LDL_ALLW*`THM_LDL_MODEW-1:0] m_mode,
    output wire [                                `THM_LDL_ALLW-1:0] m_re_only,
    output wire [                                `THM_LDL_ALLW-1:0] m_neg,
    output wire [                 `THM_LDL_ALLW*`THM_LDL_INITW-1:0] m_init_scale,
    output wire [                                `THM_LDL_ALLW-1:0] m_zero,
    output wire [                 `THM_LDL_ALLW*`THM_LDL_CMULW-1:0] m_mults
);

  `include "thm_ldl_ops.vh"

  localparam LANES = `THM_LDL_ALLW;
  localparam SHARED = `THM_LDL_LANES;
  localparam ENGS = `THM_LDL_ENGS;
  localparam PAIR = `THM_LDL_PAIR;
  localparam SRCW = `THM_LDL_SRCW;
  localparam TAGW = `THM_LDL_LTAGW;

  // lane sources: row 0 or 1 of a group, then the l entry of context 0 or 1
  localparam [SRCW-1:0] SRC_L0 = 3'd4;
  localparam [SRCW-1:0] SRC_L1 = 3'd5;

  // ==========================================================================
  // Groups in the lanes
  // ==========================================================================
  // Lanes 2 and 3 form engine 0, lanes 4 and 5 engine 1. The two rows of a
  // group issue their beats together on one engine. A group starts once its
  // first beat can issue, and a later beat waits until its l is in.
  reg  [  ENGS-1:0] act_reg;
  reg  [  ENGS-1:0] ctx_reg;
  reg  [       3:0] col_reg    [0:ENGS-1];
  reg  [       3:0] row_reg    [0:ENGS-1];
  reg  [       3:0] beat_reg   [0:ENGS-1];

  wire [  ENGS-1:0] zero;
  wire [  ENGS-1:0] beat_can;
  wire [  ENGS-1:0] beat_ok;
  reg  [  ENGS-1:0] steal;
  reg  [       1:0] starve_reg;
  reg  [  ENGS-1:0] stolen_reg;
  wire [  ENGS-1:0] group_end;
  wire [  ENGS-1:0] pair;
  wire [4*ENGS-1:0] last;

  genvar e;

  generate
    for (e = 0; e < ENGS; e = e + 1) begin : g_engine
      wire [4:0] avail = s_beat_avail[5*(2*ctx_reg[e]+e)+:5];

      assign zero[e]      = col_reg[e] == 4'd0;
      assign last[4*e+:4] = zero[e] ? 4'd0 : col_reg[e] - 4'd1;
      assign pair[e]      = row_reg[e] != 4'd15;
      assign beat_can[e]  = act_reg[e] & (zero[e] | (avail > {1'b0, beat_reg[e]}));
      assign beat_ok[e]   = beat_can[e] & ~steal[e];
      assign group_end[e] = beat_ok[e] & (beat_reg[e] == last[4*e+:4]);
    end
  endgenerate

  // banks of the groups that go on past this cycle, for each context
  function [3:0] rows_banks;
    input [3:0] row;
    begin
      rows_banks = (4'b0001 << row[1:0]) | ((row == 4'd15) ? 4'b0000 : (4'b0001 << (row[1:0] + 2'd1)));
    end
  endfunction

  wire [     3:0] engine_banks[0:ENGS-1];
  wire [     3:0] head_banks  [     0:1];
  wire [ENGS-1:0] engine_free;

  generate
    for (e = 0; e < ENGS; e = e + 1) begin : g_banks
      assign engine_banks[e] = (act_reg[e] & ~group_end[e]) ? rows_banks(row_reg[e]) : 4'b0000;
      assign engine_free[e]  = (~act_reg[e] | group_end[e]) & ~(|starve_reg);
    end
    for (e = 0; e < 2; e = e + 1) begin : g_heads
      assign head_banks[e] = rows_banks(s_group_row[4*e+:4]);
    end
  endgenerate

  // Every loop below runs in full whatever the inputs, so that no reader
  // takes its index for a latch.
  reg     [3:0] busy_banks[0:1];
  integer       engine;

  always @(*) begin
    busy_banks[0] = 4'b0000;
    busy_banks[1] = 4'b0000;
    for (engine = 0; engine < ENGS; engine = engine + 1) begin
      busy_banks[ctx_reg[engine]] = busy_banks[ctx_reg[engine]] | engine_banks[engine];
    end
  end

  // Free engines take the heads, the older context first, one head of a
  // context a cycle.
  reg     [ENGS-1:0] start;
  reg     [ENGS-1:0] start_ctx;
  reg     [     1:0] taken;
  reg                c;
  reg                head_ctx;
  reg                can;
  integer            k;
  integer            turn;

  always @(*) begin
    start     = {ENGS{1'b0}};
    start_ctx = {ENGS{1'b0}};
    taken     = 2'b00;
    head_ctx  = 1'b0;
    can       = 1'b0;
    for (k = 0; k < ENGS; k = k + 1) begin
      for (turn = 0; turn < 2; turn = turn + 1) begin
        head_ctx = (turn == 0) ? s_old : ~s_old;
        can = engine_free[k] & s_group_valid[head_ctx] & s_group_ready[head_ctx] &
            ~taken[head_ctx] & ((head_banks[head_ctx] & busy_banks[head_ctx]) == 4'b0000);
        if (!start[k] && can) begin
          start[k]        = 1'b1;
          start_ctx[k]    = head_ctx;
          taken[head_ctx] = 1'b1;
        end
      end
    end
  end

  integer m;

  always @(posedge clk) begin
    for (m = 0; m < ENGS; m = m + 1) begin
      if (!rst_n) begin
        act_reg[m]  <= 1'b0;
        ctx_reg[m]  <= 1'b0;
        col_reg[m]  <= 4'd0;
        row_reg[m]  <= 4'd0;
        beat_reg[m] <= 4'd0;
      end else if (start[m]) begin
        act_reg[m]  <= 1'b1;
        ctx_reg[m]  <= start_ctx[m];
        col_reg[m]  <= s_group_col[4*start_ctx[m]+:4];
        row_reg[m]  <= s_group_row[4*start_ctx[m]+:4];
        beat_reg[m] <= 4'd0;
      end else if (group_end[m]) begin
        act_reg[m] <= 1'b0;
      end else if (beat_ok[m]) begin
        beat_reg[m] <= beat_reg[m] + 4'd1;
      end
    end
  end

  // The operands of a beat are read in the cycle before it, again in every
  // cycle that it waits, because a bank holds its output for one cycle only.
  generate
    for (e = 0; e < ENGS; e = e + 1) begin : g_read
      wire       start_ctx_e = start_ctx[e];
      wire [3:0] start_col = s_group_col[4*start_ctx_e+:4];
      wire       read_start = start[e] & (start_col != 4'd0);
      wire       read_next = act_reg[e] & ~group_end[e] & ~zero[e];
      wire       read_ctx = start[e] ? start_ctx_e : ctx_reg[e];
      wire       read = read_start | read_next;

      assign m_read[2*0+e] = read & ~read_ctx;
      assign m_read[2*1+e] = read & read_ctx;
      assign m_read_row[4*e+:4] = start[e] ? s_group_row[4*start_ctx_e+:4] : row_reg[e];
      assign m_read_beat[4*e+:4]  = start[e] ? 4'd0 : (beat_ok[e] ? beat_reg[e] + 4'd1 : beat_reg[e]);
      assign m_eng_act[2*0+e] = act_reg[e] & ~ctx_reg[e];
      assign m_eng_act[2*1+e] = act_reg[e] & ctx_reg[e];
      assign m_eng_issue[2*0+e] = beat_ok[e] & ~ctx_reg[e];
      assign m_eng_issue[2*1+e] = beat_ok[e] & ctx_reg[e];
      assign m_eng_col[4*e+:4] = col_reg[e];
      assign m_eng_row[4*e+:4] = row_reg[e];
      assign m_eng_beat[4*e+:4] = beat_reg[e];
    end
  endgenerate

  assign m_group_take = taken;

  // ==========================================================================
  // l entries
  // ==========================================================================
  // Each context issues at most one l a cycle, on a lane that the factor
  // program leaves free or on a covariance lane without a group beat. An l
  // is a single beat, so it also fits a lane whose group waits. An l that
  // found no lane in the cycle before holds a group for one beat, because
  // the l entries lead the pivot chain. The first beat of a group is never held,
  // because the next group reads its initial values over it, and no group
  // is held in two cycles running. An l that found no lane in two cycles
  // keeps the free engines from starting, so that their lanes open.
  reg     [LANES-1:0] lane_l;
  reg     [LANES-1:0] lane_ctx;
  reg     [      1:0] take;
  reg     [LANES-1:0] open;
  reg                 found;
  reg     [      1:0] wait_reg;
  integer             order;
  integer             lane;
  integer             eng;

  always @(*) begin
    lane_l   = {LANES{1'b0}};
    lane_ctx = {LANES{1'b0}};
    take     = 2'b00;
    steal    = {ENGS{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (lane < SHARED) begin
        open[lane] = s_lent_free[lane%SHARED];
      end else begin
        open[lane] = ~(beat_can[(lane-SHARED)/2] & (((lane - SHARED) % 2 == 0) | pair[(lane-SHARED)/2]));
      end
    end
    for (order = 0; order < 2; order = order + 1) begin
      c     = (order == 0) ? s_old : ~s_old;
      found = 1'b0;
      for (lane = 0; lane < SHARED; lane = lane + 1) begin
        if (s_l_valid[c] && !found && open[lane] && !lane_l[lane]) begin
          found          = 1'b1;
          lane_l[lane]   = 1'b1;
          lane_ctx[lane] = c;
        end
      end
      for (lane = LANES - 1; lane >= SHARED; lane = lane - 1) begin
        if (s_l_valid[c] && !found && open[lane] && !lane_l[lane]) begin
          found          = 1'b1;
          lane_l[lane]   = 1'b1;
          lane_ctx[lane] = c;
        end
      end
      for (eng = ENGS - 1; eng >= 0; eng = eng - 1) begin
        if (s_l_valid[c] && !found && wait_reg[c] && beat_can[eng] && beat_reg[eng] != 4'd0 &&
            !steal[eng] && !stolen_reg[eng]) begin
          found                     = 1'b1;
          steal[eng]                = 1'b1;
          lane_l[SHARED+PAIR*eng]   = 1'b1;
          lane_ctx[SHARED+PAIR*eng] = c;
        end
      end
      take[c] = found;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg   <= 2'b00;
      starve_reg <= 2'b00;
      stolen_reg <= {ENGS{1'b0}};
    end else begin
      wait_reg   <= s_l_valid & ~take;
      starve_reg <= wait_reg & s_l_valid & ~take;
      stolen_reg <= steal;
    end
  end

  assign m_l_take = take;

  // ==========================================================================
  // Lane fields
  // ==========================================================================
  genvar g;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      localparam EG = (g < SHARED) ? 0 : (g - SHARED) / 2;
      localparam Y = (g < SHARED) ? 0 : (g - SHARED) % 2;

      wire       grouped = (g >= SHARED) && beat_ok[EG] && (Y == 0 || pair[EG]);
      wire [3:0] group_row = row_reg[EG] + Y[3:0];
      wire       pivot = group_row == col_reg[EG];
      wire       lc = lane_ctx[g];
      wire [3:0] l_row = s_l_row[4*lc+:4];
      wire [3:0] l_col = s_l_col[4*lc+:4];
      wire [3:0] row = grouped ? group_row : l_row;
      wire [3:0] col = grouped ? col_reg[EG] : l_col;
      wire [3:0] kind = grouped ? (pivot ? OP_CD : OP_CT) : OP_CL;
      wire       ctx = grouped ? ctx_reg[EG] : lc;
      wire       zero_beat = grouped & zero[EG];

      assign m_issue[g] = grouped | lane_l[g];
      assign m_src[SRCW*g+:SRCW] = grouped ? Y[SRCW-1:0] : (lc ? SRC_L1 : SRC_L0);
      assign m_tag[TAGW*g+:TAGW] = {ctx, row[3], col[3], kind, row[2:0], col[2:0]};
      assign m_first[g] = grouped ? (beat_reg[EG] == 4'd0) : 1'b1;
      assign m_last[g] = grouped ? (beat_reg[EG] == last[4*EG+:4]) : 1'b1;
      assign m_mode[2*g+:2] = grouped ? MODE_CPLX : MODE_SCALE;
      assign m_re_only[g] = grouped & pivot;
      assign m_neg[g] = grouped;
      assign m_init_scale[2*g+:2] = grouped ? INIT_W : INIT_PLAIN;
      assign m_zero[g] = zero_beat;
      assign m_mults[2*g+:2] = !m_issue[g] ? 2'd0 :
          (grouped ? (zero_beat ? 2'd0 : (pivot ? 2'd2 : 2'd3)) : 2'd2);
    end
  endgenerate

endmodule
