// ============================================================================
// thm_ldl_cov_ctx.v : LDL covariance context, R, t, l and whitening words
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_cov_ctx #(
    parameter CTX    = 0,
    parameter LANES  = 6,
    parameter SHARED = 2,
    parameter TAGW   = 13,
    parameter WB     = 29,
    parameter IW     = 30,
    parameter ACCW   = 61
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_load,
    input  wire [             3:0] s_load_beat,
    input  wire [     `THM_DW-1:0] s_load_data,
    input  wire                    s_load_err,
    output wire                    m_free,
    output wire                    m_loaded,
    input  wire                    s_oldest,
    input  wire                    s_start,
    input  wire [`THM_WSET_IW-1:0] s_start_set,
    output wire                    m_run,
    output wire                    m_done,
    output wire                    m_flag,
    output wire [`THM_WSET_IW-1:0] m_set,
    input  wire [     4*LANES-1:0] s_lane_kind,
    input  wire [     4*LANES-1:0] s_lane_row,
    input  wire [     4*LANES-1:0] s_lane_col,
    input  wire [     4*LANES-1:0] s_lane_beat,
    input  wire [       LANES-1:0] s_lane_zero,
    output wire [    WB*LANES-1:0] m_a_re,
    output wire [    WB*LANES-1:0] m_a_im,
    output wire [    WB*LANES-1:0] m_b_re,
    output wire [    WB*LANES-1:0] m_b_im,
    output wire [    IW*LANES-1:0] m_init_re,
    output wire [    IW*LANES-1:0] m_init_im,
    output wire [     5*LANES-1:0] m_shift,
    input  wire [       LANES-1:0] s_done,
    input  wire [  TAGW*LANES-1:0] s_tag,
    input  wire [  ACCW*LANES-1:0] s_re,
    input  wire [  ACCW*LANES-1:0] s_im,
    output wire                    m_pivot,
    output wire [          WB-1:0] m_pivot_value,
    output wire [             3:0] m_pivot_index,
    input  wire                    s_pivot_taken,
    input  wire                    s_recip_valid,
    input  wire [             3:0] s_recip_index,
    input  wire [            17:0] s_recip_r,
    input  wire [             5:0] s_recip_e,
    output wire [             3:0] m_chain_kind,
    output wire [             3:0] m_chain_row,
    output wire [             3:0] m_chain_col,
    output wire                    m_chain_pending,
    input  wire                    s_chain_take,
    output wire [             3:0] m_t_row,
    output wire [             3:0] m_t_col,
    output wire                    m_t_pending,
    output wire                    m_t_first,
    input  wire                    s_t_take,
    output wire [           127:0] m_t_valid,
    output wire [           127:0] m_l_valid,
    output wire [            15:0] m_r_valid,
    output wire                    m_word,
    output wire [`THM_WSET_AW-1:0] m_word_addr,
    output wire [`THM_WSET_DW-1:0] m_word_data,
    input  wire                    s_word_go
);

  `include "thm_ldl_ops.vh"

  localparam N = 16;
  localparam LOWS = 128;
  localparam LOW_USED = 120;
  localparam WF = WB - 10;

  // pivot threshold theta_R, and the limits of W and of rnd(l, 9) in s7.10
  localparam signed [ACCW-1:0] PIVOT_MIN = 64;
  localparam signed [ACCW-1:0] W_MAX = (1 << (WB - 1)) - 1;
  localparam signed [ACCW-1:0] W_MIN = -(1 << (WB - 1));
  localparam signed [ACCW-1:0] L_HIGH = (1 << 26) - (1 << 8);
  localparam signed [ACCW-1:0] L_LOW = -(1 << 26) - (1 << 8);

  // width of an entry of R shifted into W before its range check
  localparam CW = 17 + WF;

  // whitening words
  localparam [`THM_WSET_AW-1:0] ADDR_D = 8'd120;
  localparam [`THM_WSET_AW-1:0] ADDR_EXP = 8'd136;

  // context states
  localparam [2:0] CX_FREE = 3'd0;
  localparam [2:0] CX_LOAD = 3'd1;
  localparam [2:0] CX_CONV = 3'd2;
  localparam [2:0] CX_READY = 3'd3;
  localparam [2:0] CX_RUN = 3'd4;
  localparam [2:0] CX_DONE = 3'd5;

  // ==========================================================================
  // Upper triangle order of the record
  // ==========================================================================
  // entry (row, col) of the row-major upper triangle, col >= row
  function integer up_entry;
    input integer row;
    input integer col;
    begin
      up_entry = N * row - row * (row - 1) / 2 + col - row;
    end
  endfunction

  function integer up_beat;
    input integer row;
    input integer col;
    begin
      up_beat = up_entry(row, col) / 16;
    end
  endfunction

  function integer up_word;
    input integer row;
    input integer col;
    begin
      up_word = up_entry(row, col) % 16;
    end
  endfunction

  function integer low_of;
    input integer row;
    input integer col;
    begin
      low_of = row * (row - 1) / 2 + col;
    end
  endfunction

  function signed [WB-1:0] raw;
    input signed [16:0] value;
    begin
      raw = {{(WB - 17) {value[16]}}, value};
    end
  endfunction

  // ==========================================================================
  // Context state
  // ==========================================================================
  reg        [              2:0] state_reg;
  reg        [ `THM_WSET_IW-1:0] set_reg;
  reg        [`THM_COV_EXPW-1:0] exp_reg;
  reg                            flag_reg;

  reg signed [           WB-1:0] diag                                                    [   0:N-1];
  reg signed [           WB-1:0] ta_re                                                   [0:LOWS-1];
  reg signed [           WB-1:0] ta_im                                                   [0:LOWS-1];
  reg signed [           WB-1:0] l_re                                                    [0:LOWS-1];
  reg signed [           WB-1:0] l_im                                                    [0:LOWS-1];
  reg        [             17:0] r_val                                                   [   0:N-1];
  reg        [              5:0] e_val                                                   [   0:N-1];
  reg        [         LOWS-1:0] t_valid_reg;
  reg        [         LOWS-1:0] l_valid_reg;
  reg        [            N-1:0] r_valid_reg;
  reg        [              5:0] emin_reg;

  reg                            pivot_reg;
  reg signed [           WB-1:0] pivot_value_reg;
  reg        [              3:0] pivot_index_reg;

  reg        [              3:0] conv_reg;
  reg signed [             15:0] gmax_reg;
  reg                            err_reg;

  wire                           prog_done;
  wire                           writer_done;
  wire                           finish = (state_reg == CX_RUN) & writer_done & s_oldest;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= CX_FREE;
      set_reg   <= {`THM_WSET_IW{1'b0}};
    end else begin
      case (state_reg)
        CX_FREE: begin
          if (s_load) begin
            state_reg <= CX_LOAD;
          end
        end
        CX_LOAD: begin
          if (s_load && s_load_beat == `THM_COV_BEATS - 1) begin
            state_reg <= CX_CONV;
          end
        end
        CX_CONV: begin
          if (conv_reg == `THM_COV_BEATS - 1) begin
            state_reg <= CX_READY;
          end
        end
        CX_READY: begin
          if (s_start) begin
            state_reg <= CX_RUN;
            set_reg   <= s_start_set;
          end
        end
        CX_RUN: begin
          if (finish) begin
            state_reg <= CX_DONE;
          end
        end
        default: state_reg <= CX_FREE;
      endcase
    end
  end

  // ==========================================================================
  // Lane results
  // ==========================================================================
  function signed [WB-1:0] sat_w;
    input signed [ACCW-1:0] value;
    begin
      if (value > W_MAX) begin
        sat_w = W_MAX[WB-1:0];
      end else if (value < W_MIN) begin
        sat_w = W_MIN[WB-1:0];
      end else begin
        sat_w = value[WB-1:0];
      end
    end
  endfunction

  function out_w;
    input signed [ACCW-1:0] value;
    begin
      out_w = (value > W_MAX) || (value < W_MIN);
    end
  endfunction

  function out_l;
    input signed [ACCW-1:0] value;
    begin
      out_l = (value >= L_HIGH) || (value < L_LOW);
    end
  endfunction

  // results of this context at their binary point
  wire [     LANES-1:0] res_mine;
  wire [   4*LANES-1:0] res_kind;
  wire [   7*LANES-1:0] res_index;
  wire [   4*LANES-1:0] res_row;
  wire [ACCW*LANES-1:0] res_re;
  wire [ACCW*LANES-1:0] res_im;

  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_result
      wire        [TAGW-1:0] tag = s_tag[TAGW*lane+:TAGW];
      wire        [     3:0] kind = tag[9:6];
      wire        [     3:0] row = {tag[11], tag[5:3]};
      wire        [     3:0] col = {tag[10], tag[2:0]};
      wire signed [ACCW-1:0] re = s_re[ACCW*lane+:ACCW];
      wire signed [ACCW-1:0] im = s_im[ACCW*lane+:ACCW];

      assign res_mine[lane]          = s_done[lane] & (tag[TAGW-1] == CTX[0]);
      assign res_kind[4*lane+:4]     = kind;
      assign res_row[4*lane+:4]      = row;
      assign res_index[7*lane+:7]    = cov_index(row, col);
      assign res_re[ACCW*lane+:ACCW] = (kind == OP_CL) ? re : (re >>> WF);
      assign res_im[ACCW*lane+:ACCW] = (kind == OP_CL) ? im : (im >>> WF);
    end
  endgenerate

  // ==========================================================================
  // Normalization
  // ==========================================================================
  // The largest diagonal entry g_R sets the shift of R into W, so the
  // record is stored as it arrives and shifted in place once it is all in,
  // the entries of one beat a cycle.
  reg signed [15:0] beat_max;
  integer           diag_index;

  always @(*) begin
    beat_max = (s_load_beat == 4'd0) ? $signed(s_load_data[15:0]) : gmax_reg;
    for (diag_index = 0; diag_index < N; diag_index = diag_index + 1) begin
      if ({28'd0, s_load_beat} == up_beat(
              diag_index, diag_index
          ) && $signed(
              s_load_data[32*up_word(diag_index, diag_index)+:16]
          ) > beat_max) begin
        beat_max = s_load_data[32*up_word(diag_index, diag_index)+:16];
      end
    end
  end

  always @(posedge clk) begin
    if (s_load) begin
      gmax_reg <= beat_max;
      err_reg  <= (err_reg && s_load_beat != 4'd0) || s_load_err;
    end
  end

  // sR = msb(g_R), and 19 - sR is the shift into W
  wire          gmax_low = gmax_reg <= 16'sd0;
  reg     [3:0] shift_r;
  integer       bit_index;

  always @(*) begin
    shift_r = 4'd0;
    for (bit_index = 0; bit_index < 15; bit_index = bit_index + 1) begin
      if (gmax_reg[bit_index] && !gmax_low) begin
        shift_r = bit_index[3:0];
      end
    end
  end

  wire [4:0] conv_shift = 5'd19 - {1'b0, shift_r};

  always @(posedge clk) begin
    if (!rst_n || state_reg != CX_CONV) begin
      conv_reg <= 4'd0;
    end else begin
      conv_reg <= conv_reg + 4'd1;
    end
  end

  // the 16 shifters, entry 16 m + w of the record on shifter w in cycle m
  reg signed [WB-1:0] conv_in_re [0:15];
  reg signed [WB-1:0] conv_in_im [0:15];
  reg signed [WB-1:0] conv_out_re[0:15];
  reg signed [WB-1:0] conv_out_im[0:15];
  reg        [  15:0] conv_out;
  reg signed [CW-1:0] shifted_re;
  reg signed [CW-1:0] shifted_im;
  integer             w;
  integer             conv_row;
  integer             conv_col;

  function signed [WB-1:0] sat_c;
    input signed [CW-1:0] value;
    begin
      if (value > $signed(W_MAX[CW-1:0])) begin
        sat_c = W_MAX[WB-1:0];
      end else if (value < $signed(W_MIN[CW-1:0])) begin
        sat_c = W_MIN[WB-1:0];
      end else begin
        sat_c = value[WB-1:0];
      end
    end
  endfunction

  always @(*) begin
    for (w = 0; w < 16; w = w + 1) begin
      conv_in_re[w] = {WB{1'b0}};
      conv_in_im[w] = {WB{1'b0}};
    end
    for (conv_row = 0; conv_row < N; conv_row = conv_row + 1) begin
      for (conv_col = conv_row; conv_col < N; conv_col = conv_col + 1) begin
        if ({28'd0, conv_reg} == up_beat(conv_row, conv_col)) begin
          if (conv_col == conv_row) begin
            conv_in_re[up_word(conv_row, conv_col)] = diag[conv_row];
          end else begin
            conv_in_re[up_word(conv_row, conv_col)] = ta_re[low_of(conv_col, conv_row)];
            conv_in_im[up_word(conv_row, conv_col)] = ta_im[low_of(conv_col, conv_row)];
          end
        end
      end
    end
    conv_out   = 16'd0;
    shifted_re = {CW{1'b0}};
    shifted_im = {CW{1'b0}};
    for (w = 0; w < 16; w = w + 1) begin
      shifted_re = $signed({{(CW - WB) {conv_in_re[w][WB-1]}}, conv_in_re[w]}) <<< conv_shift;
      shifted_im = $signed({{(CW - WB) {conv_in_im[w][WB-1]}}, conv_in_im[w]}) <<< conv_shift;
      conv_out_re[w] = sat_c(shifted_re);
      conv_out_im[w] = sat_c(shifted_im);
      conv_out[w]    = (shifted_re != {{(CW - WB) {shifted_re[WB-1]}}, shifted_re[WB-1:0]}) ||
          (shifted_im != {{(CW - WB) {shifted_im[WB-1]}}, shifted_im[WB-1:0]});
    end
  end

  wire conv_flag = (state_reg == CX_CONV) && (|conv_out);

  // ==========================================================================
  // Record and results into the store
  // ==========================================================================
  // Column 0 of t is conj(R) of row 0 and is valid once shifted. The other
  // lower entries hold conj(R) until their t is written over them.
  integer result;

  integer load_row;
  integer load_col;

  always @(posedge clk) begin
    if (s_load) begin
      for (load_row = 0; load_row < N; load_row = load_row + 1) begin
        for (load_col = load_row; load_col < N; load_col = load_col + 1) begin
          if ({28'd0, s_load_beat} == up_beat(load_row, load_col)) begin
            if (load_col == load_row) begin
              diag[load_row] <= raw(
                  {
                    s_load_data[32*up_word(load_row, load_col)+15],
                    s_load_data[32*up_word(load_row, load_col)+:16]
                  }
              );
            end else begin
              ta_re[low_of(
                  load_col, load_row
              )] <= raw(
                  {
                    s_load_data[32*up_word(load_row, load_col)+15],
                    s_load_data[32*up_word(load_row, load_col)+:16]
                  }
              );
              ta_im[low_of(
                  load_col, load_row
              )] <= -raw(
                  {
                    s_load_data[32*up_word(load_row, load_col)+31],
                    s_load_data[32*up_word(load_row, load_col)+16+:16]
                  }
              );
            end
          end
        end
      end
      if (s_load_beat == `THM_COV_BEATS - 1) begin
        exp_reg <= s_load_data[32*(`THM_COV_ENTRIES%16)+:`THM_COV_EXPW];
      end
    end
    if (state_reg == CX_CONV) begin
      for (load_row = 0; load_row < N; load_row = load_row + 1) begin
        for (load_col = load_row; load_col < N; load_col = load_col + 1) begin
          if ({28'd0, conv_reg} == up_beat(load_row, load_col)) begin
            if (load_col == load_row) begin
              diag[load_row] <= conv_out_re[up_word(load_row, load_col)];
            end else begin
              ta_re[low_of(load_col, load_row)] <= conv_out_re[up_word(load_row, load_col)];
              ta_im[low_of(load_col, load_row)] <= conv_out_im[up_word(load_row, load_col)];
            end
          end
        end
      end
    end
    for (result = 0; result < LANES; result = result + 1) begin
      if (res_mine[result] && res_kind[4*result+:4] == OP_CT) begin
        ta_re[res_index[7*result+:7]] <= sat_w(res_re[ACCW*result+:ACCW]);
        ta_im[res_index[7*result+:7]] <= sat_w(res_im[ACCW*result+:ACCW]);
      end
      if (res_mine[result] && res_kind[4*result+:4] == OP_CL) begin
        l_re[res_index[7*result+:7]] <= sat_w(res_re[ACCW*result+:ACCW]);
        l_im[res_index[7*result+:7]] <= sat_w(res_im[ACCW*result+:ACCW]);
      end
    end
  end

  // ==========================================================================
  // Valid bits, pivots and flag
  // ==========================================================================
  reg        [LOWS-1:0] t_set;
  reg        [LOWS-1:0] l_set;
  reg                   flag_set;
  reg                   pivot_new;
  reg signed [  WB-1:0] pivot_new_value;
  reg        [     3:0] pivot_new_index;
  reg signed [ACCW-1:0] value_re;
  reg signed [ACCW-1:0] value_im;
  integer               k;

  always @(*) begin
    t_set           = {LOWS{1'b0}};
    l_set           = {LOWS{1'b0}};
    flag_set        = 1'b0;
    pivot_new       = 1'b0;
    pivot_new_value = {WB{1'b0}};
    pivot_new_index = 4'd0;
    value_re        = {ACCW{1'b0}};
    value_im        = {ACCW{1'b0}};
    for (k = 0; k < LANES; k = k + 1) begin
      value_re = res_re[ACCW*k+:ACCW];
      value_im = res_im[ACCW*k+:ACCW];
      if (res_mine[k]) begin
        case (res_kind[4*k+:4])
          OP_CD: begin
            pivot_new       = 1'b1;
            pivot_new_value = sat_w(value_re);
            pivot_new_index = res_row[4*k+:4];
            if (value_re < PIVOT_MIN) begin
              flag_set = 1'b1;
            end
          end
          OP_CT: begin
            t_set[res_index[7*k+:7]] = 1'b1;
            if (out_w(value_re) || out_w(value_im)) begin
              flag_set = 1'b1;
            end
          end
          OP_CL: begin
            l_set[res_index[7*k+:7]] = 1'b1;
            if (out_l(value_re) || out_l(value_im)) begin
              flag_set = 1'b1;
            end
          end
          default: flag_set = flag_set;
        endcase
      end
    end
  end

  // column 0 of t, entries (i, 0) at i (i - 1) / 2
  function [LOWS-1:0] column0;
    input integer unused;
    integer row;
    begin
      column0 = {LOWS{1'b0}};
      for (row = 1; row < N; row = row + 1) begin
        column0[row*(row-1)/2] = 1'b1;
      end
    end
  endfunction

  localparam [LOWS-1:0] COLUMN0 = column0(0);

  always @(posedge clk) begin
    if (!rst_n || state_reg == CX_DONE) begin
      t_valid_reg <= {LOWS{1'b0}};
      l_valid_reg <= {LOWS{1'b0}};
      r_valid_reg <= {N{1'b0}};
      emin_reg    <= 6'h3f;
      flag_reg    <= 1'b0;
      pivot_reg   <= 1'b0;
    end else begin
      t_valid_reg <= t_valid_reg | t_set | ((state_reg == CX_READY) ? COLUMN0 : {LOWS{1'b0}});
      l_valid_reg <= l_valid_reg | l_set;
      if (s_recip_valid) begin
        r_valid_reg[s_recip_index] <= 1'b1;
        if (s_recip_e < emin_reg) begin
          emin_reg <= s_recip_e;
        end
      end
      if (flag_set || conv_flag || (state_reg == CX_READY && (gmax_low || err_reg))) begin
        flag_reg <= 1'b1;
      end
      pivot_reg <= (pivot_reg | pivot_new) & ~s_pivot_taken;
    end
  end

  // A pivot below the threshold is raised to it, so that its shift stays
  // positive. The segment is flagged anyway. A pivot goes to the reciprocal
  // in the cycle it is formed when the reciprocal is free, and waits here
  // otherwise. The next pivot of the context needs this one's reciprocal,
  // so one register is enough.
  wire signed [WB-1:0] pivot_raised = (pivot_new_value < $signed(
      PIVOT_MIN[WB-1:0]
  )) ? PIVOT_MIN[WB-1:0] : pivot_new_value;

  always @(posedge clk) begin
    if (pivot_new) begin
      pivot_value_reg <= pivot_raised;
      pivot_index_reg <= pivot_new_index;
    end
    if (s_recip_valid) begin
      r_val[s_recip_index] <= s_recip_r;
      e_val[s_recip_index] <= s_recip_e;
    end
  end

  // ==========================================================================
  // Program
  // ==========================================================================
  wire prog_end;

  thm_ldl_cov_prog u_prog (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_restart      (state_reg != CX_RUN),
      .s_run          (state_reg == CX_RUN),
      .s_chain_take   (s_chain_take),
      .m_chain_kind   (m_chain_kind),
      .m_chain_row    (m_chain_row),
      .m_chain_col    (m_chain_col),
      .m_chain_pending(m_chain_pending),
      .s_t_take       (s_t_take),
      .m_t_row        (m_t_row),
      .m_t_col        (m_t_col),
      .m_t_pending    (m_t_pending),
      .m_t_first      (m_t_first),
      .m_done         (prog_end)
  );

  // The flag is final once every l and every pivot reciprocal is in
  assign prog_done = prog_end & (&l_valid_reg[LOW_USED-1:0]) & (&r_valid_reg);

  // ==========================================================================
  // Operands
  // ==========================================================================
  // A pivot reciprocal is used in the cycle it arrives, before it is
  // written, because it is on the pivot chain.
  wire [   N-1:0] r_now = s_recip_valid ? (16'd1 << s_recip_index) : {N{1'b0}};
  wire [18*N-1:0] r_col;
  wire [ 5*N-1:0] e_col;

  generate
    for (lane = 0; lane < N; lane = lane + 1) begin : g_recip
      wire [5:0] e = r_valid_reg[lane] ? e_val[lane] : s_recip_e;

      assign r_col[18*lane+:18] = r_valid_reg[lane] ? r_val[lane] : s_recip_r;
      assign e_col[5*lane+:5]   = (e != 6'd0) ? (e[4:0] - 5'd1) : 5'd0;
    end
  endgenerate

  // A lent lane takes the l at the head of the chain program and issues it
  // in the cycle it is taken, so its operands are read from the head's
  // place in that cycle, beside the choice of the lane.
  wire [6:0] chain_index = cov_index(m_chain_row, m_chain_col);
  wire signed [WB-1:0] chain_a_re = ta_re[chain_index];
  wire signed [WB-1:0] chain_a_im = ta_im[chain_index];

  // Lanes below SHARED are lent by the factor program for l entries only
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_operand
      reg signed [WB-1:0] a_re;
      reg signed [WB-1:0] a_im;
      reg signed [WB-1:0] b_re;
      reg signed [WB-1:0] b_im;
      reg signed [IW-1:0] init_re;
      reg signed [IW-1:0] init_im;
      reg        [   4:0] shift;

      if (lane < SHARED) begin : g_shared
        always @(*) begin
          a_re    = chain_a_re;
          a_im    = chain_a_im;
          b_re    = {{(WB - 18) {1'b0}}, r_col[18*m_chain_col+:18]};
          b_im    = {WB{1'b0}};
          init_re = {IW{1'b0}};
          init_im = {IW{1'b0}};
          shift   = e_col[5*m_chain_col+:5];
        end
      end else begin : g_own
        wire [3:0] kind = s_lane_kind[4*lane+:4];
        wire [3:0] row = s_lane_row[4*lane+:4];
        wire [3:0] col = s_lane_col[4*lane+:4];
        wire [3:0] beat = s_lane_beat[4*lane+:4];
        wire       zero = s_lane_zero[lane];
        reg  [6:0] ia;
        reg  [6:0] ib;

        always @(*) begin
          ia      = cov_index(row, beat);
          ib      = cov_index(col, beat);
          a_re    = ta_re[ia];
          a_im    = ta_im[ia];
          b_re    = l_re[ib];
          b_im    = l_im[ib];
          init_re = {IW{1'b0}};
          init_im = {IW{1'b0}};
          shift   = 5'd0;
          case (kind)
            OP_CD: begin
              init_re = {diag[row][WB-1], diag[row]};
            end
            OP_CT: begin
              init_re = {ta_re[cov_index(row, col)][WB-1], ta_re[cov_index(row, col)]};
              init_im = {ta_im[cov_index(row, col)][WB-1], ta_im[cov_index(row, col)]};
            end
            default: begin
              ia    = cov_index(row, col);
              a_re  = ta_re[ia];
              a_im  = ta_im[ia];
              b_re  = {{(WB - 18) {1'b0}}, r_col[18*col+:18]};
              b_im  = {WB{1'b0}};
              shift = e_col[5*col+:5];
            end
          endcase
          if (zero) begin
            a_re = {WB{1'b0}};
            a_im = {WB{1'b0}};
            b_re = {WB{1'b0}};
            b_im = {WB{1'b0}};
          end
        end
      end

      assign m_a_re[WB*lane+:WB]    = a_re;
      assign m_a_im[WB*lane+:WB]    = a_im;
      assign m_b_re[WB*lane+:WB]    = b_re;
      assign m_b_im[WB*lane+:WB]    = b_im;
      assign m_init_re[IW*lane+:IW] = init_re;
      assign m_init_im[IW*lane+:IW] = init_im;
      assign m_shift[5*lane+:5]     = shift;
    end
  endgenerate

  // lent lanes take l entries alone, which need neither kind nor beat
  wire unused_lent = ^{
    s_lane_kind[4*SHARED-1:0],
    s_lane_row[4*SHARED-1:0],
    s_lane_col[4*SHARED-1:0],
    s_lane_beat[4*SHARED-1:0],
    s_lane_zero[SHARED-1:0]
  };

  // ==========================================================================
  // Whitening words
  // ==========================================================================
  // L words in column order as they are formed, then the D^-1 mantissas
  // over the common exponent, then the exponent word. A flagged segment
  // then writes every word before the exponent word again as zero.
  localparam [2:0] WS_L = 3'd0;
  localparam [2:0] WS_D = 3'd1;
  localparam [2:0] WS_EXP = 3'd2;
  localparam [2:0] WS_ZERO = 3'd3;
  localparam [2:0] WS_DONE = 3'd4;

  reg  [2:0] ws_reg;
  reg  [3:0] ws_row_reg;
  reg  [3:0] ws_col_reg;
  reg  [7:0] ws_index_reg;

  wire [6:0] ws_low = cov_index(ws_row_reg, ws_col_reg);

  function [35:0] pack_l;
    input signed [WB-1:0] re;
    input signed [WB-1:0] im;
    reg signed [31:0] re_r;
    reg signed [31:0] im_r;
    begin
      re_r   = ($signed({{(32 - WB) {re[WB-1]}}, re}) + 32'sd256) >>> 9;
      im_r   = ($signed({{(32 - WB) {im[WB-1]}}, im}) + 32'sd256) >>> 9;
      pack_l = {sat18(im_r), sat18(re_r)};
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

  function [17:0] round_down;
    input [17:0] value;
    input [5:0] shift;
    reg [31:0] wide;
    reg [ 4:0] below;
    begin
      wide  = {14'd0, value};
      below = shift[4:0] - 5'd1;
      if (shift == 6'd0) begin
        round_down = value;
      end else if (shift > 6'd18) begin
        round_down = 18'd0;
      end else begin
        round_down = (value >> shift) + {17'd0, wide[below]};
      end
    end
  endfunction

  // k = sR + e_R - eDR with eDR = 19 - emin, k_x = max(k, 0) and
  // xsh = 1 + max(-k, 0)
  wire signed [6:0] scale_k = $signed(
      {3'd0, shift_r}
  ) + $signed(
      {2'd0, exp_reg}
  ) - 7'sd19 + $signed(
      {1'd0, emin_reg}
  );
  wire [5:0] scale_kx = scale_k[6] ? 6'd0 : scale_k[5:0];
  wire [3:0] scale_xsh = scale_k[6] ? 4'd1 - scale_k[3:0] : 4'd1;

  reg word;
  reg [`THM_WSET_AW-1:0] word_addr;
  reg [`THM_WSET_DW-1:0] word_data;

  always @(*) begin
    word      = 1'b0;
    word_addr = ws_index_reg;
    word_data = {`THM_WSET_DW{1'b0}};
    case (ws_reg)
      WS_L: begin
        word      = (state_reg == CX_RUN) & l_valid_reg[ws_low];
        word_addr = {1'b0, ws_low};
        word_data = pack_l(l_re[ws_low], l_im[ws_low]);
      end
      WS_D: begin
        word = (state_reg == CX_RUN) & (&r_valid_reg);
        word_addr = ADDR_D + {4'd0, ws_index_reg[3:0]};
        word_data = {
          18'd0, round_down(r_val[ws_index_reg[3:0]], e_val[ws_index_reg[3:0]] - emin_reg)
        };
      end
      // Word 136 completes the set for array B, so it waits until this
      // context is the older one
      WS_EXP: begin
        word      = prog_done & s_oldest;
        word_addr = ADDR_EXP;
        word_data = flag_reg ? {25'd0, 1'b1, 10'd0} : {25'd0, 1'b0, scale_xsh, scale_kx};
      end
      WS_ZERO: word = 1'b1;
      default: word = 1'b0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || state_reg == CX_DONE || state_reg == CX_FREE) begin
      ws_reg       <= WS_L;
      ws_row_reg   <= 4'd1;
      ws_col_reg   <= 4'd0;
      ws_index_reg <= 8'd0;
    end else if (s_word_go) begin
      case (ws_reg)
        WS_L: begin
          ws_row_reg <= ws_row_reg + 4'd1;
          if (ws_row_reg == 4'd15) begin
            ws_col_reg <= ws_col_reg + 4'd1;
            ws_row_reg <= ws_col_reg + 4'd2;
            if (ws_col_reg == 4'd14) begin
              ws_reg <= WS_D;
            end
          end
        end
        WS_D: begin
          ws_index_reg <= ws_index_reg + 8'd1;
          if (ws_index_reg == 8'd15) begin
            ws_reg       <= flag_reg ? WS_ZERO : WS_EXP;
            ws_index_reg <= 8'd0;
          end
        end
        WS_ZERO: begin
          ws_index_reg <= ws_index_reg + 8'd1;
          if (ws_index_reg == ADDR_EXP - 8'd1) begin
            ws_reg <= WS_EXP;
          end
        end
        WS_EXP:  ws_reg <= WS_DONE;
        default: ws_reg <= WS_DONE;
      endcase
    end
  end

  assign writer_done   = ws_reg == WS_DONE;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign m_free        = (state_reg == CX_FREE) | (state_reg == CX_LOAD);
  assign m_loaded      = state_reg == CX_READY;
  assign m_run         = state_reg == CX_RUN;
  assign m_done        = state_reg == CX_DONE;
  assign m_flag        = flag_reg;
  assign m_set         = set_reg;
  assign m_pivot       = pivot_reg | pivot_new;
  assign m_pivot_value = pivot_reg ? pivot_value_reg : pivot_raised;
  assign m_pivot_index = pivot_reg ? pivot_index_reg : pivot_new_index;
  assign m_t_valid     = t_valid_reg;
  assign m_l_valid     = l_valid_reg;
  assign m_r_valid     = r_valid_reg | r_now;
  assign m_word        = word;
  assign m_word_addr   = word_addr;
  assign m_word_data   = word_data;

endmodule
