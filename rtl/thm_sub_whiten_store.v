// ============================================================================
// thm_sub_whiten_store.v : array B Whiten operands, stores and output
// ============================================================================
`include "thm_defs.vh"

module thm_sub_whiten_store (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Task start and its H
    input  wire                                   start,
    input  wire [         `THM_NL*`THM_HCOLW-1:0] h_cols,
    input  wire [        `THM_NL*`THM_WH_HSW-1:0] h_exps,
    // Operation of the decision cycle
    input  wire                                   issue,
    input  wire [              `THM_WH_KINDW-1:0] dec_kind,
    input  wire [             `THM_SUB_LANES-1:0] dec_lane,
    input  wire [             `THM_SUB_LANES-1:0] dec_first,
    input  wire [             `THM_SUB_LANES-1:0] dec_last,
    input  wire [`THM_SUB_LANES*`THM_WH_ROWW-1:0] dec_rows,
    input  wire [               `THM_WH_ROWW-1:0] dec_brow,
    input  wire [              `THM_WH_BANKW-1:0] dec_rot,
    input  wire                                   dec_pass,
    input  wire [ `THM_WH_BANKS*`THM_WSET_DW-1:0] rd_data,
    // Task fields
    input  wire [                   `THM_NLW-1:0] cur_nl,
    input  wire [                 `THM_XEXPW-1:0] cur_kx,
    input  wire [               `THM_WH_OSHW-1:0] cur_xsh,
    input  wire                                   cur_flag,
    // Phases of the program and their ends
    input  wire                                   drain_phase,
    input  wire                                   norm_phase,
    input  wire                                   out_phase,
    output wire                                   pipe_idle,
    output wire                                   norm_done,
    output reg                                    out_done,
    output reg                                    t_active,
    // X~ and T~_w to array A
    output reg                                    m_wx_valid,
    input  wire                                   m_wx_ready,
    output reg  [                 `THM_HCOLW-1:0] m_wx_data,
    output reg                                    m_wx_last,
    output reg  [                 `THM_XEXPW-1:0] m_wx_xexp,
    output reg  [                 `THM_XSATW-1:0] m_wx_sat,
    output reg  [                    `THM_TW-1:0] m_wx_n0,
    output reg  [                 `THM_BEXPW-1:0] m_wx_bexp,
    output reg                                    m_wx_flag,
    // Operation of cycle 0 to the groups
    output reg  [            `THM_SUB_GROUPS-1:0] op_group,
    output reg  [             `THM_SUB_LANES-1:0] op_lane,
    output reg  [             `THM_SUB_LANES-1:0] op_first,
    output reg  [              `THM_WH_KINDW-1:0] op_kind,
    output reg                                    op_pass,
    output reg  [ `THM_SUB_LANES*`THM_WH_OPW-1:0] op_a,
    output reg  [`THM_SUB_GROUPS*`THM_WH_OPW-1:0] op_b,
    output reg  [     `THM_LANES*`THM_WH_OPW-1:0] op_init,
    output reg  [            `THM_SUB_GROUPS-1:0] op_low,
    // Results of cycle 5 from the lanes, lane l of group g at 4 g + l
    input  wire [     `THM_LANES*`THM_WH_OPW-1:0] res_word,
    input  wire [    `THM_LANES*`THM_WH_SATW-1:0] res_sat,
    // The lanes of Gram rows below the diagonal are never kept
    // verilator lint_off UNUSEDSIGNAL
    input  wire [    `THM_LANES*`THM_WH_ACCW-1:0] res_acc
    // verilator lint_on UNUSEDSIGNAL
);

  localparam KIND_FWD = 2'd0;
  localparam KIND_BCK = 2'd2;
  localparam KIND_TW = 2'd3;
  localparam [5:0] X_RIGHT_MAX = 6'd22;

  integer       g;
  integer       l;
  integer       k;
  integer       n;

  // --------------------------------------------------------------------------
  // Cycle 0: operands of the operation
  // --------------------------------------------------------------------------
  reg           c0_valid_reg;
  reg     [1:0] c0_kind_reg;
  reg     [3:0] c0_lane_reg;
  reg     [3:0] c0_first_reg;
  reg     [3:0] c0_last_reg;
  reg     [3:0] c0_row_reg   [0:3];
  reg     [3:0] c0_brow_reg;
  reg     [1:0] c0_rot_reg;
  reg           c0_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c0_valid_reg <= 1'b0;
    end else begin
      c0_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    c0_kind_reg  <= dec_kind;
    c0_lane_reg  <= dec_lane;
    c0_first_reg <= dec_first;
    c0_last_reg  <= dec_last;
    c0_brow_reg  <= dec_brow;
    c0_rot_reg   <= dec_rot;
    c0_pass_reg  <= dec_pass;
    for (l = 0; l < 4; l = l + 1) begin
      c0_row_reg[l] <= dec_rows[4*l+:4];
    end
  end

  // X store, 16 rows of eight columns. Whiten runs the same operation on
  // every column, so a row is read and written for all columns at once.
  // Both stores are plain vectors of flops, not memories, because several
  // words of each are read and written in one cycle.
  reg [128*36-1:0] xs_reg;

  // X~ = sat_16(shl(z, -q)) with q = xsh + hs + ex, from -4 to 18. z is
  // taken with four zero bits below it and shifted right by q + 4 with
  // rounding, which gives the left shift of a negative q exactly and needs
  // no second shifter. X~ is kept in the store as an 18-bit word, with the
  // saturation in bit 18.
  function [18:0] x_round;
    input [17:0] z;
    input [4:0] right;
    reg [22:0] sum;
    reg [22:0] half;
    reg [22:0] shifted;
    begin
      half    = (right == 5'd0) ? 23'd0 : (23'd1 << (right - 5'd1));
      sum     = {z[17], z, 4'd0} + half;
      shifted = $signed(sum) >>> right;
      if (shifted[22:15] == 8'h00 || shifted[22:15] == 8'hff) begin
        x_round = {1'b0, {2{shifted[15]}}, shifted[15:0]};
      end else begin
        x_round = shifted[22] ? 19'h78000 : 19'h47fff;
      end
    end
  endfunction

  // w_0 = rnd(H_0k, -hs) of a column with hs < 0, loaded into row 0 at the
  // start. The other rows of such a column hold H as it came.
  function [17:0] first_w;
    input [15:0] h;
    input [1:0] low_shift;
    reg [17:0] rounded;
    begin
      rounded = ({{2{h[15]}}, h} << low_shift) + 18'd8;
      first_w = $signed(rounded) >>> 4;
    end
  endfunction

  // A forward row of a column with hs < 0 starts from H 2^(hs + 4) + 8,
  // which the lanes take at a shift of 6 in place of 10. That is
  // shl(H, 10 + hs) with the rounding constant 2^9, because 10 + hs is 6 to 8.
  function [17:0] low_init;
    input [17:0] h;
    input [1:0] low_shift;
    begin
      low_init = (h << low_shift) + 18'd8;
    end
  endfunction

  reg [35:0] b_word;
  reg [35:0] init_word;
  reg [18:0] x_re;
  reg [18:0] x_im;
  reg [35:0] h_word;
  reg [31:0] h_entry;
  reg [1:0] a_bank;
  reg [4:0] row_sat;
  reg [5:0] x_right;
  reg [`THM_WH_HSW-1:0] col_exp;
  reg [3:0] a_exp;
  reg [`THM_XSATW-1:0] sat_count_reg;

  always @(*) begin
    op_group = 8'd0;
    op_lane  = c0_lane_reg;
    op_first = c0_first_reg;
    op_kind  = c0_kind_reg;
    op_pass  = c0_pass_reg;
    op_a     = {4 * 36{1'b0}};
    op_b     = {8 * 36{1'b0}};
    op_init  = {32 * 36{1'b0}};
    op_low   = 8'd0;
    row_sat  = 5'd0;
    for (g = 0; g < 8; g = g + 1) begin
      if (c0_valid_reg && g < cur_nl && (c0_kind_reg != KIND_TW || g >= {c0_pass_reg, 2'b00})) begin
        op_group[g] = 1'b1;
      end
      col_exp   = h_exps[`THM_WH_HSW*g+:`THM_WH_HSW];
      op_low[g] = c0_valid_reg && c0_kind_reg == KIND_FWD && col_exp[`THM_WH_HSW-1];
      // q + 4 is 0 to 33. Any q past 18 rounds an 18-bit z to zero, as 18
      // does.
      x_right   = {1'b0, cur_xsh} + {col_exp[`THM_WH_HSW-1], col_exp} + 6'd4;
      if (x_right > X_RIGHT_MAX) begin
        x_right = X_RIGHT_MAX;
      end
      b_word = xs_reg[36*{c0_brow_reg, g[2:0]}+:36];
      x_re   = x_round(b_word[17:0], x_right[4:0]);
      x_im   = x_round(b_word[35:18], x_right[4:0]);
      if (c0_kind_reg == KIND_TW && !c0_pass_reg) begin
        b_word = {x_im[17:0], x_re[17:0]};
        if (g < cur_nl) begin
          row_sat = row_sat + {4'd0, x_re[18]} + {4'd0, x_im[18]};
        end
      end
      op_b[36*g+:36] = b_word;
      for (l = 0; l < 4; l = l + 1) begin
        init_word = xs_reg[36*{c0_row_reg[l], g[2:0]}+:36];
        if (op_low[g]) begin
          init_word = {
            low_init(init_word[35:18], col_exp[1:0]), low_init(init_word[17:0], col_exp[1:0])
          };
        end
        op_init[36*(4*g+l)+:36] = init_word;
      end
    end
    for (l = 0; l < 4; l = l + 1) begin
      case (c0_kind_reg)
        KIND_FWD: a_bank = c0_rot_reg + l[1:0];
        KIND_BCK: a_bank = c0_rot_reg - l[1:0];
        default:  a_bank = l[1:0];
      endcase
      // The buffer holds H shifted by its column exponent where that is
      // positive, and the shift back is exact.
      h_entry = h_cols[512*{c0_pass_reg, l[1:0]}+32*c0_brow_reg+:32];
      col_exp = h_exps[`THM_WH_HSW*{c0_pass_reg, l[1:0]}+:`THM_WH_HSW];
      a_exp = col_exp[`THM_WH_HSW-1] ? 4'd0 : col_exp[3:0];
      h_entry[31:16] = $signed(h_entry[31:16]) >>> a_exp;
      h_entry[15:0] = $signed(h_entry[15:0]) >>> a_exp;
      h_word = {{2{h_entry[31]}}, h_entry[31:16], {2{h_entry[15]}}, h_entry[15:0]};
      op_a[36*l+:36] = (c0_kind_reg == KIND_TW) ? h_word : rd_data[36*a_bank+:36];
    end
  end

  // --------------------------------------------------------------------------
  // Cycles 1 to 5 and the store writes
  // --------------------------------------------------------------------------
  reg [4:0] pipe_valid_reg;
  reg [1:0] p_kind_reg     [1:5];
  reg [3:0] p_last_reg     [1:5];
  reg [3:0] p_row_reg      [1:5] [0:3];
  reg       p_pass_reg     [1:5];

  assign pipe_idle = (pipe_valid_reg == 5'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_reg <= 5'd0;
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[3:0], c0_valid_reg};
    end
  end

  always @(posedge clk) begin
    p_kind_reg[1] <= c0_kind_reg;
    p_last_reg[1] <= c0_last_reg;
    p_pass_reg[1] <= c0_pass_reg;
    for (l = 0; l < 4; l = l + 1) begin
      p_row_reg[1][l] <= c0_row_reg[l];
    end
    for (k = 2; k < 6; k = k + 1) begin
      p_kind_reg[k] <= p_kind_reg[k-1];
      p_last_reg[k] <= p_last_reg[k-1];
      p_pass_reg[k] <= p_pass_reg[k-1];
      for (l = 0; l < 4; l = l + 1) begin
        p_row_reg[k][l] <= p_row_reg[k-1][l];
      end
    end
  end

  // T_w sums, entry (i, j) with i = 4 p + l of lane l in group j
  wire [36*80-1:0] tw;

  // Entry (i, j) of the upper triangle, row-major. The stores select an
  // entry by comparing this index with each of theirs, so that elaboration
  // sees every read stay inside the 36 entries.
  function [5:0] tri_index;
    input [2:0] i;
    input [2:0] j;
    reg [5:0] row_base;
    begin
      case (i)
        3'd0:    row_base = 6'd0;
        3'd1:    row_base = 6'd7;
        3'd2:    row_base = 6'd13;
        3'd3:    row_base = 6'd18;
        3'd4:    row_base = 6'd22;
        3'd5:    row_base = 6'd25;
        3'd6:    row_base = 6'd27;
        default: row_base = 6'd28;
      endcase
      tri_index = row_base + {3'd0, j};
    end
  endfunction

  always @(posedge clk) begin
    if (start) begin
      for (g = 0; g < 8; g = g + 1) begin
        for (n = 0; n < 16; n = n + 1) begin
          xs_reg[36*{n[3:0], g[2:0]}+:36] <= {
            {2{h_cols[512*g+32*n+31]}},
            h_cols[512*g+32*n+16+:16],
            {2{h_cols[512*g+32*n+15]}},
            h_cols[512*g+32*n+:16]
          };
        end
        if (h_exps[`THM_WH_HSW*g+`THM_WH_HSW-1]) begin
          xs_reg[36*g+:36] <= {
            first_w(h_cols[512*g+16+:16], h_exps[`THM_WH_HSW*g+:2]),
            first_w(h_cols[512*g+:16], h_exps[`THM_WH_HSW*g+:2])
          };
        end
      end
    end else begin
      if (c0_valid_reg && c0_kind_reg == KIND_TW && !c0_pass_reg) begin
        for (g = 0; g < 8; g = g + 1) begin
          xs_reg[36*{c0_brow_reg, g[2:0]}+:36] <= op_b[36*g+:36];
        end
      end
      if (pipe_valid_reg[4] && p_kind_reg[5] != KIND_TW) begin
        for (l = 0; l < 4; l = l + 1) begin
          if (p_last_reg[5][l]) begin
            for (g = 0; g < 8; g = g + 1) begin
              xs_reg[36*{p_row_reg[5][l], g[2:0]}+:36] <= res_word[36*(4*g+l)+:36];
            end
          end
        end
      end
    end
  end

  // Entry (i, j) comes from lane i mod 4 of group j in Gram pass i / 4
  wire tw_write = pipe_valid_reg[4] && p_kind_reg[5] == KIND_TW && p_last_reg[5][0];

  genvar ti;
  genvar tj;
  generate
    for (ti = 0; ti < 8; ti = ti + 1) begin : g_tw_row
      for (tj = ti; tj < 8; tj = tj + 1) begin : g_tw_col
        localparam [2:0] ROW = ti;
        localparam [2:0] COL = tj;
        localparam [5:0] ENTRY = tri_index(ROW, COL);
        localparam integer LANE = 4 * tj + ti % 4;
        reg [79:0] sum_reg;

        always @(posedge clk) begin
          if (tw_write && p_pass_reg[5] == ROW[2]) begin
            sum_reg <= res_acc[80*LANE+:80];
          end
        end

        assign tw[80*ENTRY+:80] = sum_reg;
      end
    end
  endgenerate

  // Saturations of w, v and z written in cycle 5, and of X~ in cycle 0. The
  // flags of cycle 5 are registered before they are counted, because they
  // come from every lane of the array.
  reg [63:0] res_flags_reg;
  reg [ 6:0] res_count;

  always @(posedge clk) begin
    for (g = 0; g < 8; g = g + 1) begin
      for (l = 0; l < 4; l = l + 1) begin
        res_flags_reg[2*(4*g+l)+:2] <= (pipe_valid_reg[4] && p_kind_reg[5] != KIND_TW && p_last_reg[5][l] &&
                                    g < cur_nl) ? res_sat[2*(4*g+l)+:2] : 2'b00;
      end
    end
  end

  always @(*) begin
    res_count = 7'd0;
    for (k = 0; k < 64; k = k + 1) begin
      res_count = res_count + {6'd0, res_flags_reg[k]};
    end
  end

  // The counts of a cycle are registered before they are added, to keep the
  // rounding of a row and the add in separate cycles.
  reg [6:0] res_count_reg;
  reg [4:0] row_sat_reg;

  always @(posedge clk) begin
    res_count_reg <= res_count;
    row_sat_reg   <= (c0_valid_reg && c0_kind_reg == KIND_TW && !c0_pass_reg) ? row_sat : 5'd0;
    if (start) begin
      sat_count_reg <= {`THM_XSATW{1'b0}};
    end else begin
      sat_count_reg <= sat_count_reg + {{(`THM_XSATW - 7) {1'b0}}, res_count_reg} +
                   {{(`THM_XSATW - 5) {1'b0}}, row_sat_reg};
    end
  end

  // --------------------------------------------------------------------------
  // Block exponent, one diagonal entry a cycle
  // --------------------------------------------------------------------------
  reg [47:0] g_max_reg;
  reg [ 6:0] n0_exp;
  reg [ 5:0] s_w_reg;
  reg [39:0] diag;
  reg [ 3:0] norm_step_reg;

  assign norm_done = (norm_step_reg == cur_nl);

  always @(*) begin
    diag = tw[39:0];
    for (k = 1; k < 36; k = k + 1) begin
      if (tri_index(norm_step_reg[2:0], norm_step_reg[2:0]) == k[5:0]) begin
        diag = tw[80*k+:40];
      end
    end
    if (cur_flag) begin
      diag = 40'd0;
    end
  end

  function [5:0] msb48;
    input [47:0] v;
    integer i;
    begin
      msb48 = 6'd0;
      for (i = 0; i < 48; i = i + 1) begin
        if (v[i]) msb48 = i[5:0];
      end
    end
  endfunction

  wire norm_compare = norm_phase && (norm_step_reg < cur_nl);

  always @(posedge clk) begin
    if (drain_phase) begin
      norm_step_reg <= 4'd0;
      g_max_reg     <= 48'd1 << cur_kx;
    end else if (norm_compare) begin
      norm_step_reg <= norm_step_reg + 4'd1;
      if ($signed({{8{diag[39]}}, diag}) > $signed(g_max_reg)) begin
        g_max_reg <= {{8{diag[39]}}, diag};
      end
    end
    if (norm_phase) begin
      s_w_reg <= msb48(g_max_reg);
    end
  end

  // --------------------------------------------------------------------------
  // Output: X~ columns, then T~_w entries row-major
  // --------------------------------------------------------------------------
  // sat_24(shl(v, 22 - s)) of a 40-bit sum
  function [23:0] t_norm;
    input [39:0] v;
    input [5:0] s;
    reg [63:0] wide;
    reg [63:0] half;
    begin
      if (s <= 6'd22) begin
        wide = {{24{v[39]}}, v} << (6'd22 - s);
      end else begin
        half = 64'd1 << (s - 6'd23);
        wide = $signed({{24{v[39]}}, v} + half) >>> (s - 6'd22);
      end
      if (&wide[63:23] || !(|wide[63:23])) begin
        t_norm = wide[23:0];
      end else begin
        t_norm = wide[63] ? 24'h800000 : 24'h7fffff;
      end
    end
  endfunction

  reg [           3:0] out_col_reg;
  reg [           2:0] out_i_reg;
  reg [           2:0] out_j_reg;
  reg                  out_started_reg;
  reg [           3:0] t_nl_reg;
  reg                  t_flag_reg;
  reg [          79:0] t_sum;
  reg [`THM_HCOLW-1:0] x_beat;

  // N0~_w = usat_24(shl(2^k_x, 22 - s_w)), where s_w is at least k_x
  always @(*) begin
    n0_exp = {1'b0, cur_kx} + 7'd22 - {1'b0, s_w_reg};
  end

  // The X~ columns leave first, and the next Whiten may start after them.
  // The T~_w entries follow from the Gram store while it runs, and its own
  // Gram step waits for the last of them.
  wire out_room = !m_wx_valid || m_wx_ready;
  wire out_open = out_phase && !out_started_reg && !out_done && !t_active && !m_wx_valid;
  wire x_beat_go = out_phase && out_started_reg && out_room;
  wire x_last = (out_col_reg + 4'd1 == cur_nl);
  wire t_beat_go = t_active && out_room;
  wire t_last = ({1'b0, out_i_reg} == t_nl_reg - 4'd1) && ({1'b0, out_j_reg} + 4'd1 == t_nl_reg);

  always @(*) begin
    t_sum = tw[79:0];
    for (k = 1; k < 36; k = k + 1) begin
      if (tri_index(out_i_reg, out_j_reg) == k[5:0]) begin
        t_sum = tw[80*k+:80];
      end
    end
    if (out_i_reg == out_j_reg) begin
      t_sum[79:40] = 40'd0;
    end
    if (t_flag_reg) begin
      t_sum = 80'd0;
    end
    for (n = 0; n < 16; n = n + 1) begin
      x_beat[32*n+:32] = {
        xs_reg[36*{n[3:0], out_col_reg[2:0]}+18+:16], xs_reg[36*{n[3:0], out_col_reg[2:0]}+:16]
      };
    end
    if (cur_flag) begin
      x_beat = {`THM_HCOLW{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_wx_valid      <= 1'b0;
      out_started_reg <= 1'b0;
      out_done        <= 1'b0;
      t_active        <= 1'b0;
      out_col_reg     <= 4'd0;
      out_i_reg       <= 3'd0;
      out_j_reg       <= 3'd0;
    end else begin
      out_done <= 1'b0;
      if (m_wx_ready) begin
        m_wx_valid <= 1'b0;
      end
      if (out_open) begin
        out_started_reg <= 1'b1;
        out_col_reg     <= 4'd0;
      end
      if (x_beat_go) begin
        m_wx_valid  <= 1'b1;
        out_col_reg <= out_col_reg + 4'd1;
        if (x_last) begin
          out_started_reg <= 1'b0;
          out_done        <= 1'b1;
          t_active        <= 1'b1;
          out_i_reg       <= 3'd0;
          out_j_reg       <= 3'd0;
        end
      end
      if (t_beat_go) begin
        m_wx_valid <= 1'b1;
        out_j_reg  <= out_j_reg + 3'd1;
        if ({1'b0, out_j_reg} + 4'd1 == t_nl_reg) begin
          out_i_reg <= out_i_reg + 3'd1;
          out_j_reg <= out_i_reg + 3'd1;
        end
        if (t_last) begin
          t_active <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (x_beat_go && x_last) begin
      t_nl_reg   <= cur_nl;
      t_flag_reg <= cur_flag;
    end
    if (x_beat_go) begin
      m_wx_data <= x_beat;
      m_wx_last <= 1'b0;
    end
    if (t_beat_go) begin
      m_wx_data <= {
        {(`THM_HCOLW - 48) {1'b0}}, t_norm(t_sum[79:40], s_w_reg), t_norm(t_sum[39:0], s_w_reg)
      };
      m_wx_last <= t_last;
    end
    if (out_open) begin
      m_wx_xexp <= cur_kx;
      m_wx_sat  <= sat_count_reg;
      m_wx_bexp <= s_w_reg;
      m_wx_flag <= cur_flag;
      if (!n0_exp[6]) begin
        m_wx_n0 <= 24'd1 << n0_exp[4:0];
      end else begin
        m_wx_n0 <= (n0_exp == 7'h7f) ? 24'd1 : 24'd0;
      end
    end
  end

endmodule
