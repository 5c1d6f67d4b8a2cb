// ============================================================================
// thm_dmp_norm.v : precoder weight normalization
// ============================================================================
`include "thm_defs.vh"

module thm_dmp_norm (
    input  wire                                    clk,
    input  wire                                    rst_n,
    // Task
    input  wire                                    start,
    input  wire [                    `THM_NLW-1:0] start_nl,
    input  wire                                    start_norm,
    input  wire                                    start_dead,
    input  wire [         `THM_NL*`THM_SINREW-1:0] start_exp,
    // x of the task
    input  wire                                    s_x_valid,
    output wire                                    s_x_ready,
    input  wire [                    `THM_REW-1:0] s_x_data,
    output wire                                    x_last,
    // Multipliers
    output wire                                    mul_issue,
    output reg  [              `THM_DMP_OPASW-1:0] mul_opa,
    output reg  [              `THM_DMP_OPBSW-1:0] mul_opb,
    output reg  [               `THM_DMP_SHSW-1:0] mul_shift,
    output reg  [              `THM_DMP_LANES-1:0] mul_lanes,
    input  wire [             `THM_DMP_PRODSW-1:0] mul_exact,
    input  wire [`THM_DMP_LANES*`THM_DMP_RNDW-1:0] mul_round,
    // Results
    output wire                                    done,
    output wire                                    res_flag,
    output wire                                    res_znorm,
    output wire [                   `THM_SATW-1:0] res_wsat,
    output wire [            `THM_NL*`THM_DBW-1:0] res_db,
    // Rows to the output queue
    input  wire                                    tok_leave,
    input  wire                                    credit_ok,
    output wire                                    row_issue,
    output wire                                    row_busy,
    output wire                                    m_valid,
    output wire [                  `THM_LLRDW-1:0] m_data,
    output wire [                  `THM_LLRCW-1:0] m_cnt,
    output wire                                    m_last,
    output wire [                   `THM_SATW-1:0] m_sat
);

  localparam ST_IDLE = 3'd0;
  localparam ST_ARRIVE = 3'd1;
  localparam ST_CHECK = 3'd2;
  localparam ST_WALK = 3'd3;
  localparam ST_STEP = 3'd4;
  localparam ST_WEIGHT = 3'd5;
  localparam ST_DONE = 3'd6;

  localparam OP_NONE = 3'd0;
  localparam OP_SQUARE = 3'd1;
  localparam OP_OCTAVE = 3'd2;
  localparam OP_MY = 3'd3;
  localparam OP_EY = 3'd4;
  localparam OP_YD = 3'd5;
  localparam OP_ROOT = 3'd6;
  localparam OP_WEIGHT = 3'd7;

  localparam ROWW = 4;
  localparam ADDRW = `THM_DMP_BUFAW;
  localparam HALFW = `THM_DMP_BUFW;
  localparam PW = 36;
  localparam TOTW = 51;
  localparam NW = 6;
  localparam MW = 18;
  localparam YW = 15;
  localparam JW = 5;
  localparam DW = 3;
  localparam EW = 8;
  localparam [EW-1:0] EXP_NONE = 8'h80;
  localparam GW = 18;
  localparam HW = `THM_DMP_SHW;
  localparam OPAW = `THM_DMP_OPAW;
  localparam OPBW = `THM_DMP_OPBW;
  localparam PRW = `THM_DMP_PRODW;
  localparam RNW = `THM_DMP_RNDW;
  localparam SCW = 5;
  localparam WT_LAT = 6;
  localparam SQ_LAT = 3;

  localparam [PW-1:0] ZNORM_MIN = 36'd4096;
  localparam [OPAW-1:0] DB_OCTAVE = 18'd197283;

  // Schedule of the inverse square root and dB products
  localparam [SCW-1:0] SC_OCTAVE = 5'd0;
  localparam [SCW-1:0] SC_MY = 5'd1;
  localparam [SCW-1:0] SC_OCTAVE_LAND = 5'd3;
  localparam [SCW-1:0] SC_MY_LAND = 5'd4;
  localparam [SCW-1:0] SC_EY = 5'd5;
  localparam [SCW-1:0] SC_EY_LAND = 5'd8;
  localparam [SCW-1:0] SC_YD = 5'd9;
  localparam [SCW-1:0] SC_YD_LAND = 5'd12;
  localparam [SCW-1:0] SC_ROOT = 5'd13;
  localparam [SCW-1:0] SC_ROOT_LAND = 5'd16;

  function [NW-1:0] lead_one;
    input [TOTW-1:0] value;
    integer b;
    begin
      lead_one = {NW{1'b0}};
      for (b = 0; b < TOTW; b = b + 1) begin
        if (value[b]) begin
          lead_one = b[NW-1:0];
        end
      end
    end
  endfunction

  function [OPAW-1:0] magnitude;
    input [OPBW-1:0] value;
    begin
      magnitude = value[OPBW-1] ? {{(OPAW - OPBW) {1'b0}}, ~value} + 1'b1 : {{(OPAW - OPBW) {1'b0}}, value};
    end
  endfunction

  function [OPBW-1:0] neg_magnitude;
    input [OPBW-1:0] value;
    begin
      neg_magnitude = value[OPBW-1] ? value : ~value + 1'b1;
    end
  endfunction

  function [1:0] sat16;
    input signed [RNW-1:0] value;
    begin
      if (value > 28'sd32767) begin
        sat16 = 2'b01;
      end else if (value < -28'sd32768) begin
        sat16 = 2'b10;
      end else begin
        sat16 = 2'b00;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Task state
  // --------------------------------------------------------------------------
  reg  [          2:0] state_reg;
  reg  [          2:0] state_next;
  reg  [ `THM_NLW-1:0] nl_reg;
  reg                  norm_reg;
  reg                  dead_reg;
  reg                  znorm_reg;
  reg                  half_reg;
  reg  [     ROWW-1:0] row_reg;
  reg                  arrived_reg;
  reg  [       EW-1:0] exp_reg                                          [0:7];
  reg  [       DW-1:0] top_reg;
  reg                  done_reg;
  reg  [     ROWW-1:0] wk_reg;
  reg  [      SCW-1:0] sc_reg;
  reg                  wr_done_reg;
  reg  [     ROWW-1:0] wr_row_reg;
  reg                  wr_grp_reg;
  reg  [     ROWW-1:0] wb_row_reg;
  reg                  wb_grp_reg;
  reg  [`THM_SATW-1:0] wsat_reg;

  wire                 two_groups = (nl_reg > 4'd4);

  // Per-layer words
  reg  [       PW-1:0] p_reg                                            [0:7];
  reg  [       MW-1:0] m_reg                                            [0:7];
  reg  [       YW-1:0] y_reg                                            [0:7];
  reg  [       JW-1:0] j_reg                                            [0:7];
  reg  [       DW-1:0] d_reg                                            [0:7];
  reg  [       EW-1:0] e_reg                                            [0:7];
  reg  [       GW-1:0] gdb_reg                                          [0:7];
  reg  [ `THM_DBW-1:0] db_reg                                           [0:7];
  reg  [       HW-1:0] h_reg                                            [0:7];

  // Buffer
  wire                 ram_we;
  wire [    ADDRW-1:0] ram_waddr;
  wire [    HALFW-1:0] ram_wdata;
  wire                 ram_re;
  wire [    ADDRW-1:0] ram_raddr;
  wire [    HALFW-1:0] ram_rdata;

  // --------------------------------------------------------------------------
  // Arrival and squares
  // --------------------------------------------------------------------------
  reg                  xv_reg;
  reg  [ `THM_REW-1:0] x_reg;
  reg                  sq_grp_reg;
  reg  [   SQ_LAT-1:0] sq_v_reg;
  reg  [   SQ_LAT-1:0] sq_grp_pipe_reg;

  wire                 sq_issue = xv_reg;
  wire                 sq_end = sq_issue && (!two_groups || sq_grp_reg);
  wire                 x_take = s_x_valid && s_x_ready;
  reg                  upper_reg;
  reg  [     ROWW-1:0] x_row_reg;

  assign s_x_ready = (state_reg == ST_ARRIVE) && !arrived_reg && (!xv_reg || sq_end);
  assign x_last    = x_take && (row_reg == 4'd15);

  always @(posedge clk) begin
    if (!rst_n) begin
      xv_reg   <= 1'b0;
      sq_v_reg <= {SQ_LAT{1'b0}};
    end else begin
      if (x_take) begin
        xv_reg <= !dead_reg;
      end else if (sq_end) begin
        xv_reg <= 1'b0;
      end
      sq_v_reg <= {sq_v_reg[SQ_LAT-2:0], sq_issue};
    end
  end

  // Layers 4 to 7 are written in the cycle after the take, which never
  // takes an x because the squares of the lower group are issued in it
  always @(posedge clk) begin
    if (!rst_n) begin
      upper_reg <= 1'b0;
    end else begin
      upper_reg <= x_take && two_groups && !dead_reg;
    end
  end

  always @(posedge clk) begin
    if (x_take) begin
      x_reg      <= s_x_data;
      x_row_reg  <= row_reg;
      sq_grp_reg <= 1'b0;
    end else if (sq_issue) begin
      sq_grp_reg <= !sq_grp_reg;
    end
    sq_grp_pipe_reg <= {sq_grp_pipe_reg[SQ_LAT-2:0], sq_grp_reg};
  end

  // Sums of squares, one product pair per layer of the landing group. The
  // pair is added in a stage of its own, because a three-term sum behind
  // the landing select missed the clock by ideal wires.
  wire             sq_land = sq_v_reg[SQ_LAT-1];
  wire             sq_land_grp = sq_grp_pipe_reg[SQ_LAT-1];
  reg              pair_v_reg;
  reg              pair_grp_reg;
  reg     [PW-1:0] pair_reg                                [0:3];
  integer          kp;
  integer          ka;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_v_reg <= 1'b0;
    end else begin
      pair_v_reg <= sq_land;
    end
  end

  always @(posedge clk) begin
    pair_grp_reg <= sq_land_grp;
    for (kp = 0; kp < 4; kp = kp + 1) begin
      pair_reg[kp] <= mul_exact[PRW*(2*kp)+:PW] + mul_exact[PRW*(2*kp+1)+:PW];
    end
  end

  wire sq_empty = (sq_v_reg == {SQ_LAT{1'b0}}) && !pair_v_reg;

  always @(posedge clk) begin
    for (ka = 0; ka < 8; ka = ka + 1) begin
      if (start) begin
        p_reg[ka] <= {PW{1'b0}};
      end else if (pair_v_reg && (ka[2] == pair_grp_reg) && (ka[3:0] < nl_reg)) begin
        p_reg[ka] <= p_reg[ka] - pair_reg[ka[1:0]];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Zero-norm check and the largest layer exponent
  // --------------------------------------------------------------------------
  reg     low_c;
  integer kc;

  always @(*) begin
    low_c = 1'b0;
    for (kc = 0; kc < 8; kc = kc + 1) begin
      if ((kc[3:0] < nl_reg) && (p_reg[kc] < ZNORM_MIN)) begin
        low_c = 1'b1;
      end
    end
  end

  // The largest exponent is formed as a tree of two registered levels while
  // the rows arrive, because a chain of eight compares missed the clock by
  // ideal wires. The exponents and NL stand from the start of the PRB, and
  // Check comes at least 16 cycles after it.
  reg     [EW-1:0] top_pair_reg[0:3];
  reg     [DW-1:0] top_all_reg;
  reg     [EW-1:0] layer_c     [0:7];
  reg     [EW-1:0] pair_c      [0:3];
  reg     [EW-1:0] half_c      [0:1];
  integer          kt;

  always @(*) begin
    for (kt = 0; kt < 8; kt = kt + 1) begin
      layer_c[kt] = (kt[3:0] < nl_reg) ? exp_reg[kt] : EXP_NONE;
    end
    for (kt = 0; kt < 4; kt = kt + 1) begin
      pair_c[kt] = ($signed(layer_c[2*kt+1]) > $signed(layer_c[2*kt])) ? layer_c[2*kt+1] :
          layer_c[2*kt];
    end
    for (kt = 0; kt < 2; kt = kt + 1) begin
      half_c[kt] = ($signed(top_pair_reg[2*kt+1]) > $signed(top_pair_reg[2*kt])) ?
          top_pair_reg[2*kt+1] : top_pair_reg[2*kt];
    end
  end

  always @(posedge clk) begin
    for (kt = 0; kt < 4; kt = kt + 1) begin
      top_pair_reg[kt] <= pair_c[kt];
    end
    top_all_reg <= ($signed(
        half_c[1]
    ) > $signed(
        half_c[0]
    )) ? half_c[1][DW-1:0] : half_c[0][DW-1:0];
  end

  // --------------------------------------------------------------------------
  // Walk: one value a cycle through the normalizer, the layers and then the
  // total of NORM = 1
  // --------------------------------------------------------------------------
  reg  [TOTW-1:0] tot_reg;
  reg             nv_v_reg;
  reg             nv_total_reg;
  reg  [     2:0] nv_layer_reg;
  reg  [TOTW-1:0] nv_reg;
  reg  [TOTW-1:0] nv_term_reg;
  reg             n1_v_reg;
  reg             n1_total_reg;
  reg  [     2:0] n1_layer_reg;
  reg  [TOTW-1:0] n1_reg;
  reg  [  NW-1:0] n1_n_reg;

  wire [ROWW-1:0] wk_end = norm_reg ? nl_reg + 4'd1 : nl_reg - 4'd1;
  wire            walk_layer = (state_reg == ST_WALK) && (wk_reg < nl_reg);
  wire            walk_total = (state_reg == ST_WALK) && norm_reg && (wk_reg == nl_reg + 4'd1);
  wire [  DW-1:0] walk_d = top_reg - exp_reg[wk_reg[2:0]][DW-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      nv_v_reg <= 1'b0;
      n1_v_reg <= 1'b0;
    end else begin
      nv_v_reg <= walk_layer || walk_total;
      n1_v_reg <= nv_v_reg;
    end
  end

  always @(posedge clk) begin
    nv_total_reg <= walk_total;
    nv_layer_reg <= wk_reg[2:0];
    nv_reg       <= walk_total ? tot_reg : {{(TOTW - PW) {1'b0}}, p_reg[wk_reg[2:0]]};
    nv_term_reg  <= {{(TOTW - PW) {1'b0}}, p_reg[wk_reg[2:0]]} << {walk_d, 1'b0};
    if (walk_layer) begin
      d_reg[wk_reg[2:0]] <= walk_d;
    end
    n1_total_reg <= nv_total_reg;
    n1_layer_reg <= nv_layer_reg;
    n1_reg       <= nv_reg;
    n1_n_reg     <= lead_one(nv_reg);
  end

  // Total of NORM = 1, each layer at its own exponent
  always @(posedge clk) begin
    if (state_reg == ST_CHECK) begin
      tot_reg <= {TOTW{1'b0}};
    end else if (nv_v_reg && !nv_total_reg) begin
      tot_reg <= tot_reg + nv_term_reg;
    end
  end

  // One shift puts the leading one at the top. The inverse square root takes
  // M truncated at an even exponent, and the dB conversion takes 16 bits
  // rounded half up, which can carry into bit 16.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TOTW-1:0] n2_top = n1_reg << (6'd50 - n1_n_reg);
  wire [JW-1:0] n2_j = n1_n_reg[NW-1:1];
  wire [MW-1:0] n2_m = n1_n_reg[0] ? n2_top[50:33] : {1'b0, n2_top[50:34]};
  wire [5:0] n2_index = n2_m[MW-1] ? {1'b1, n2_m[16:12]} : {1'b0, n2_m[15:11]};
  wire [YW-1:0] n2_y;

  wire [16:0] n2_db_m = {1'b0, n2_top[50:35]} + {16'd0, n2_top[34]};
  wire n2_carry = n2_db_m[16];
  wire [NW-1:0] n2_db_n = n1_n_reg + {5'd0, n2_carry};
  wire [5:0] n2_db_index = n2_carry ? 6'd0 : n2_db_m[14:9];
  wire [GW-1:0] n2_g;
  wire [9:0] n2_e = {4'd0, n2_db_n} - {exp_reg[n1_layer_reg][EW-1], exp_reg[n1_layer_reg], 1'b0};
  /* verilator lint_on UNUSEDSIGNAL */

  thm_dmp_rsqrt_table u_rsqrt_table (
      .index(n2_index),
      .value(n2_y)
  );

  thm_ldl_db_table u_db_table (
      .index(n2_db_index),
      .value(n2_g)
  );

  always @(posedge clk) begin
    if (n1_v_reg) begin
      if (n1_total_reg) begin
        y_reg[0] <= n2_y;
        j_reg[0] <= n2_j;
      end else begin
        e_reg[n1_layer_reg]   <= n2_e[EW-1:0];
        gdb_reg[n1_layer_reg] <= n2_g;
        if (!norm_reg) begin
          y_reg[n1_layer_reg] <= n2_y;
          j_reg[n1_layer_reg] <= n2_j;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Inverse square root and dB products, at fixed cycles of the schedule
  // --------------------------------------------------------------------------
  wire [OPBW-1:0] root_mant;
  wire            root_shift;

  thm_dmp_root_table u_root_table (
      .nl   (nl_reg),
      .mant (root_mant[YW-1:0]),
      .shift(root_shift)
  );

  assign root_mant[OPBW-1] = 1'b0;

  wire                      in_step = (state_reg == ST_STEP);
  reg signed [       PRW:0] prod_c                           [0:7];
  reg signed [       PRW:0] octave_c                         [0:7];
  reg        [`THM_DBW-1:0] db_c                             [0:7];
  reg signed [       PRW:0] e_c                              [0:7];
  reg signed [       PRW:0] delta_c                          [0:7];
  reg signed [       PRW:0] step_c                           [0:7];
  // The gain is below 2^18
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [       PRW:0] gain_c;
  /* verilator lint_on UNUSEDSIGNAL */
  integer                   kl;

  always @(*) begin
    for (kl = 0; kl < 8; kl = kl + 1) begin
      prod_c[kl]   = $signed({mul_exact[PRW*kl+PRW-1], mul_exact[PRW*kl+:PRW]});
      octave_c[kl] = (prod_c[kl] + $signed({19'd0, gdb_reg[kl]}) + 37'sd128) >>> 8;
      if (octave_c[kl] > 37'sd32767) begin
        db_c[kl] = 16'h7fff;
      end else if (octave_c[kl] < -37'sd32768) begin
        db_c[kl] = 16'h8000;
      end else begin
        db_c[kl] = octave_c[kl][`THM_DBW-1:0];
      end
      e_c[kl]     = (prod_c[kl] + 37'sd16384) >>> 15;
      delta_c[kl] = (37'sh80000000 - prod_c[kl] + 37'sd1024) >>> 11;
      step_c[kl]  = (prod_c[kl] + 37'sd262144) >>> 19;
    end
    gain_c = (prod_c[0] + 37'sd8192) >>> 14;
  end

  // M from the walk, then E, D and the gain in its place
  integer kr;

  always @(posedge clk) begin
    for (kr = 0; kr < 8; kr = kr + 1) begin
      if (n1_v_reg && (n1_total_reg ? (kr == 0) : (!norm_reg && (n1_layer_reg == kr[2:0])))) begin
        m_reg[kr] <= n2_m;
      end
      if (in_step && (sc_reg == SC_OCTAVE_LAND)) begin
        db_reg[kr] <= db_c[kr];
      end
      if (in_step && (sc_reg == SC_MY_LAND)) begin
        m_reg[kr] <= e_c[kr][MW-1:0];
      end
      if (in_step && (sc_reg == SC_EY_LAND)) begin
        m_reg[kr] <= delta_c[kr][MW-1:0];
      end
      if (in_step && (sc_reg == SC_YD_LAND)) begin
        m_reg[kr] <= {1'b0, y_reg[kr], 2'b00} + step_c[kr][MW-1:0];
        h_reg[kr] <= {1'b0, j_reg[kr]} + 6'd3;
      end
      if (in_step && (sc_reg == SC_ROOT_LAND)) begin
        m_reg[kr] <= gain_c[MW-1:0];
        h_reg[kr] <= {1'b0, j_reg[0]} + 6'd3 - {3'd0, d_reg[kr]} - {5'd0, root_shift};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Weights: read each row back, scale it and write it in place
  // --------------------------------------------------------------------------
  reg  [WT_LAT-1:0] wt_v_reg;
  reg  [WT_LAT-1:0] wt_grp_reg;
  reg  [ HALFW-1:0] wx_reg;

  wire              rd_issue = (state_reg == ST_WEIGHT) && !wr_done_reg && !row_busy;
  wire              wt_issue = wt_v_reg[1];
  wire              wt_issue_grp = wt_grp_reg[1];
  wire              wt_land = wt_v_reg[WT_LAT-1];
  wire              wt_land_grp = wt_grp_reg[WT_LAT-1];
  wire              wt_final = wt_land && (wb_row_reg == 4'd15) && (wb_grp_reg || !two_groups);

  always @(posedge clk) begin
    if (!rst_n) begin
      wt_v_reg <= {WT_LAT{1'b0}};
    end else begin
      wt_v_reg <= {wt_v_reg[WT_LAT-2:0], rd_issue};
    end
  end

  // Read data is held for the issue in the next cycle
  always @(posedge clk) begin
    wt_grp_reg <= {wt_grp_reg[WT_LAT-2:0], wr_grp_reg};
    if (wt_v_reg[0]) begin
      wx_reg <= ram_rdata;
    end
  end

  // Saturation of the landing group
  reg     [HALFW-1:0] wt_word;
  reg     [      3:0] wt_sat_count;
  reg     [      1:0] wt_sat;
  reg     [  RNW-1:0] wt_value;
  integer             kw;

  always @(*) begin
    wt_word      = {HALFW{1'b0}};
    wt_sat_count = 4'd0;
    for (kw = 0; kw < 8; kw = kw + 1) begin
      wt_value = mul_round[RNW*kw+:RNW];
      wt_sat   = sat16(wt_value);
      if ({1'b0, wt_land_grp, kw[2:1]} < nl_reg) begin
        case (wt_sat)
          2'b01:   wt_word[16*kw+:16] = 16'h7fff;
          2'b10:   wt_word[16*kw+:16] = 16'h8000;
          default: wt_word[16*kw+:16] = wt_value[15:0];
        endcase
        wt_sat_count = wt_sat_count + {3'd0, wt_sat != 2'b00};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Multiplier operands
  // --------------------------------------------------------------------------
  wire           step_octave = in_step && (sc_reg == SC_OCTAVE);
  wire           step_my = in_step && (sc_reg == SC_MY);
  wire           step_ey = in_step && (sc_reg == SC_EY);
  wire           step_yd = in_step && (sc_reg == SC_YD);
  wire           step_root = in_step && norm_reg && (sc_reg == SC_ROOT);

  reg     [ 2:0] op_kind;
  reg     [15:0] x_re;
  reg     [15:0] x_im;
  reg     [ 2:0] layer;
  integer        ko;

  always @(*) begin
    if (sq_issue) begin
      op_kind = OP_SQUARE;
    end else if (wt_issue) begin
      op_kind = OP_WEIGHT;
    end else if (step_octave) begin
      op_kind = OP_OCTAVE;
    end else if (step_my) begin
      op_kind = OP_MY;
    end else if (step_ey) begin
      op_kind = OP_EY;
    end else if (step_yd) begin
      op_kind = OP_YD;
    end else if (step_root) begin
      op_kind = OP_ROOT;
    end else begin
      op_kind = OP_NONE;
    end

    for (ko = 0; ko < 8; ko = ko + 1) begin
      mul_opa[OPAW*ko+:OPAW] = {OPAW{1'b0}};
      mul_opb[OPBW*ko+:OPBW] = {OPBW{1'b0}};
      mul_shift[HW*ko+:HW]   = 6'd1;
      mul_lanes[ko]          = 1'b0;
      layer                  = ko[2:0];
      x_re                   = 16'd0;
      x_im                   = 16'd0;
      case (op_kind)
        OP_SQUARE: begin
          layer = {sq_grp_reg, ko[2:1]};
          x_re  = x_reg[{layer, 5'd0}+:16];
          x_im  = x_reg[{layer, 5'd16}+:16];
          if (ko[0]) begin
            mul_opa[OPAW*ko+:OPAW] = magnitude(x_im);
            mul_opb[OPBW*ko+:OPBW] = neg_magnitude(x_im);
          end else begin
            mul_opa[OPAW*ko+:OPAW] = magnitude(x_re);
            mul_opb[OPBW*ko+:OPBW] = neg_magnitude(x_re);
          end
          mul_lanes[ko] = ({1'b0, layer} < nl_reg);
        end
        OP_WEIGHT: begin
          layer                  = {wt_issue_grp, ko[2:1]};
          mul_opa[OPAW*ko+:OPAW] = m_reg[layer];
          mul_opb[OPBW*ko+:OPBW] = wx_reg[16*ko+:16];
          mul_shift[HW*ko+:HW]   = h_reg[layer];
          mul_lanes[ko]          = ({1'b0, layer} < nl_reg);
        end
        OP_OCTAVE: begin
          mul_opa[OPAW*ko+:OPAW] = DB_OCTAVE;
          mul_opb[OPBW*ko+:OPBW] = {{(OPBW - EW) {e_reg[ko][EW-1]}}, e_reg[ko]};
          mul_lanes[ko]          = ({1'b0, layer} < nl_reg);
        end
        OP_MY, OP_EY: begin
          mul_opa[OPAW*ko+:OPAW] = m_reg[ko];
          mul_opb[OPBW*ko+:OPBW] = {1'b0, y_reg[ko]};
          mul_lanes[ko]          = norm_reg ? (ko == 0) : ({1'b0, layer} < nl_reg);
        end
        OP_YD: begin
          mul_opa[OPAW*ko+:OPAW] = {3'd0, y_reg[ko]};
          mul_opb[OPBW*ko+:OPBW] = m_reg[ko][OPBW-1:0];
          mul_lanes[ko]          = norm_reg ? (ko == 0) : ({1'b0, layer} < nl_reg);
        end
        OP_ROOT: begin
          mul_opa[OPAW*ko+:OPAW] = m_reg[0];
          mul_opb[OPBW*ko+:OPBW] = root_mant;
          mul_lanes[ko]          = (ko == 0);
        end
        default: begin
        end
      endcase
    end
  end

  assign mul_issue = (op_kind != OP_NONE);

  // --------------------------------------------------------------------------
  // Task control
  // --------------------------------------------------------------------------
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:   if (start) state_next = ST_ARRIVE;
      ST_ARRIVE: if (arrived_reg && !xv_reg && sq_empty) state_next = ST_CHECK;
      ST_CHECK:  state_next = (dead_reg || low_c) ? ST_DONE : ST_WALK;
      ST_WALK:   if (wk_reg == wk_end + 4'd2) state_next = ST_STEP;
      ST_STEP: begin
        if (norm_reg ? (sc_reg == SC_ROOT_LAND) : (sc_reg == SC_YD_LAND)) state_next = ST_WEIGHT;
      end
      ST_WEIGHT: if (wt_final) state_next = ST_DONE;
      ST_DONE:   if (tok_leave) state_next = ST_IDLE;
      default:   state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= ST_IDLE;
      half_reg    <= 1'b0;
      done_reg    <= 1'b0;
      arrived_reg <= 1'b0;
      row_reg     <= 4'd0;
    end else begin
      state_reg <= state_next;
      done_reg  <= (state_next == ST_DONE) && (state_reg != ST_DONE);
      if (state_reg == ST_DONE && tok_leave) begin
        half_reg <= !half_reg;
      end
      if (start) begin
        arrived_reg <= 1'b0;
        row_reg     <= 4'd0;
      end else if (x_take) begin
        arrived_reg <= (row_reg == 4'd15);
        row_reg     <= row_reg + 4'd1;
      end
    end
  end

  integer ks;

  always @(posedge clk) begin
    if (start) begin
      nl_reg    <= start_nl;
      norm_reg  <= start_norm;
      dead_reg  <= start_dead;
      znorm_reg <= 1'b0;
      for (ks = 0; ks < 8; ks = ks + 1) begin
        exp_reg[ks] <= start_exp[EW*ks+:EW];
      end
    end
    if (state_reg == ST_CHECK) begin
      top_reg   <= top_all_reg;
      znorm_reg <= low_c && !dead_reg;
      dead_reg  <= dead_reg || low_c;
    end
    wk_reg <= (state_reg == ST_WALK) ? wk_reg + 4'd1 : 4'd0;
    sc_reg <= in_step ? sc_reg + 5'd1 : 5'd0;

    if (state_reg != ST_WEIGHT) begin
      wr_done_reg <= 1'b0;
      wr_row_reg  <= 4'd0;
      wr_grp_reg  <= 1'b0;
      wb_row_reg  <= 4'd0;
      wb_grp_reg  <= 1'b0;
    end else begin
      if (rd_issue) begin
        if (two_groups && !wr_grp_reg) begin
          wr_grp_reg <= 1'b1;
        end else begin
          wr_grp_reg  <= 1'b0;
          wr_row_reg  <= wr_row_reg + 4'd1;
          wr_done_reg <= (wr_row_reg == 4'd15);
        end
      end
      if (wt_land) begin
        if (two_groups && !wb_grp_reg) begin
          wb_grp_reg <= 1'b1;
        end else begin
          wb_grp_reg <= 1'b0;
          wb_row_reg <= wb_row_reg + 4'd1;
        end
      end
    end

    if (start) begin
      wsat_reg <= {`THM_SATW{1'b0}};
    end else if (wt_land) begin
      wsat_reg <= wsat_reg + {12'd0, wt_sat_count};
    end
  end

  assign done      = done_reg;
  assign res_flag  = dead_reg;
  assign res_znorm = znorm_reg;
  assign res_wsat  = dead_reg ? {`THM_SATW{1'b0}} : wsat_reg;

  genvar lane;
  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_db
      assign res_db[`THM_DBW*lane+:`THM_DBW] = (dead_reg || (lane >= nl_reg)) ? {`THM_DBW{1'b0}} : db_reg[lane];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Two-PRB buffer and the rows out
  // --------------------------------------------------------------------------
  wire arrive_we = x_take && !dead_reg;

  assign ram_we = arrive_we || upper_reg || wt_land;
  assign ram_waddr = arrive_we ? {half_reg, row_reg, 1'b0} :
      upper_reg ? {half_reg, x_row_reg, 1'b1} : {half_reg, wb_row_reg, wb_grp_reg};
  assign ram_wdata = arrive_we ? s_x_data[HALFW-1:0] : upper_reg ? x_reg[`THM_REW-1:HALFW] : wt_word;
  assign ram_re = rd_issue;
  assign ram_raddr = {half_reg, wr_row_reg, wr_grp_reg};

  thm_dmp_rows u_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     ((state_reg == ST_DONE) && tok_leave),
      .start_half(half_reg),
      .start_nl  (nl_reg),
      .start_dead(dead_reg),
      .start_wsat(res_wsat),
      .s_we      (ram_we),
      .s_waddr   (ram_waddr),
      .s_wdata   (ram_wdata),
      .s_re      (ram_re),
      .s_raddr   (ram_raddr),
      .s_rdata   (ram_rdata),
      .credit_ok (credit_ok),
      .row_issue (row_issue),
      .row_busy  (row_busy),
      .m_valid   (m_valid),
      .m_data    (m_data),
      .m_cnt     (m_cnt),
      .m_last    (m_last),
      .m_sat     (m_sat)
  );

endmodule
