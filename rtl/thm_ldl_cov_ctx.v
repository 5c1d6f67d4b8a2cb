// ============================================================================
// thm_ldl_cov_ctx.v : LDL covariance context, banked R, t and l
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_cov_ctx #(
    parameter CTX = 0
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       s_load,
    input  wire [                  `THM_COV_IDXW-1:0] s_load_beat,
    input  wire [                        `THM_DW-1:0] s_load_data,
    input  wire                                       s_load_err,
    output wire                                       m_load_last,
    output wire                                       m_free,
    output wire                                       m_loaded,
    input  wire                                       s_oldest,
    input  wire                                       s_start,
    input  wire [                   `THM_WSET_IW-1:0] s_start_set,
    output wire                                       m_done,
    output wire [                   `THM_WSET_IW-1:0] m_set,
    output wire                                       m_group_valid,
    output wire [                  `THM_COV_IDXW-1:0] m_group_col,
    output wire [                  `THM_COV_IDXW-1:0] m_group_row,
    output wire                                       m_group_ready,
    input  wire                                       s_group_take,
    input  wire [                  `THM_LDL_ENGS-1:0] s_read,
    input  wire [    `THM_LDL_ENGS*`THM_COV_IDXW-1:0] s_read_row,
    input  wire [    `THM_LDL_ENGS*`THM_COV_IDXW-1:0] s_read_beat,
    input  wire [                  `THM_LDL_ENGS-1:0] s_eng_act,
    input  wire [                  `THM_LDL_ENGS-1:0] s_issue,
    input  wire [    `THM_LDL_ENGS*`THM_COV_IDXW-1:0] s_eng_col,
    input  wire [    `THM_LDL_ENGS*`THM_COV_IDXW-1:0] s_eng_row,
    input  wire [    `THM_LDL_ENGS*`THM_COV_IDXW-1:0] s_eng_beat,
    output wire [`THM_LDL_ENGS*(`THM_COV_IDXW+1)-1:0] m_beat_avail,
    output wire [      `THM_LDL_COVW*`THM_LDL_WB-1:0] m_group_a_re,
    output wire [      `THM_LDL_COVW*`THM_LDL_WB-1:0] m_group_a_im,
    output wire [      `THM_LDL_ENGS*`THM_LDL_WB-1:0] m_group_b_re,
    output wire [      `THM_LDL_ENGS*`THM_LDL_WB-1:0] m_group_b_im,
    output wire [      `THM_LDL_PAIR*`THM_LDL_WB-1:0] m_group_init_re,
    output wire [      `THM_LDL_PAIR*`THM_LDL_WB-1:0] m_group_init_im,
    output wire                                       m_l_valid,
    output wire [                  `THM_COV_IDXW-1:0] m_l_row,
    output wire [                  `THM_COV_IDXW-1:0] m_l_col,
    input  wire                                       s_l_take,
    output wire [                    `THM_LDL_WB-1:0] m_l_a_re,
    output wire [                    `THM_LDL_WB-1:0] m_l_a_im,
    output wire [                      `THM_RCPW-1:0] m_l_r,
    output wire [                `THM_LDL_SHIFTW-1:0] m_l_shift,
    input  wire [                  `THM_LDL_ALLW-1:0] s_done,
    input  wire [   `THM_LDL_ALLW*`THM_LDL_LTAGW-1:0] s_tag,
    input  wire [    `THM_LDL_ALLW*`THM_LDL_ACCW-1:0] s_re,
    input  wire [    `THM_LDL_ALLW*`THM_LDL_ACCW-1:0] s_im,
    output wire                                       m_pivot,
    output wire [                    `THM_LDL_WB-1:0] m_pivot_value,
    output wire [                  `THM_COV_IDXW-1:0] m_pivot_index,
    input  wire                                       s_pivot_taken,
    input  wire                                       s_recip_valid,
    input  wire [                  `THM_COV_IDXW-1:0] s_recip_index,
    input  wire [                      `THM_RCPW-1:0] s_recip_r,
    input  wire [                     `THM_RCPEW-1:0] s_recip_e,
    output wire                                       m_word,
    output wire                                       m_word_l,
    output wire [                   `THM_WSET_AW-1:0] m_word_addr,
    output wire [                   `THM_WSET_DW-1:0] m_word_data,
    input  wire                                       s_word_go
);

  `include "thm_ldl_ops.vh"

  localparam N = `THM_COV_N;
  localparam WB = `THM_LDL_WB;
  localparam ACCW = `THM_LDL_ACCW;
  localparam TAGW = `THM_LDL_LTAGW;
  localparam LANES = `THM_LDL_ALLW;
  localparam GROUP = `THM_LDL_COVW;
  localparam ENGS = `THM_LDL_ENGS;
  localparam PAIR = `THM_LDL_PAIR;
  localparam BANKS = `THM_COV_BANKS;
  localparam AW = `THM_COV_BANKAW;
  localparam WW = `THM_COV_WORDW;
  localparam WF = WB - 10;
  localparam CW = 17 + WF;

  // pivot threshold theta_R, and the limits of W and of rnd(l, 9) in s7.10
  localparam signed [ACCW-1:0] PIVOT_MIN = 64;
  localparam signed [ACCW-1:0] W_MAX = (1 << (WB - 1)) - 1;
  localparam signed [ACCW-1:0] W_MIN = -(1 << (WB - 1));
  localparam signed [ACCW-1:0] L_HIGH = (1 << 26) - (1 << 8);
  localparam signed [ACCW-1:0] L_LOW = -(1 << 26) - (1 << 8);

  // whitening words
  localparam [`THM_WSET_AW-1:0] ADDR_D = 8'd120;
  localparam [`THM_WSET_AW-1:0] ADDR_EXP = 8'd136;
  localparam [`THM_WSET_AW-1:0] ADDR_L_LAST = 8'd119;

  // context states
  localparam [2:0] CX_FREE = 3'd0;
  localparam [2:0] CX_LOAD = 3'd1;
  localparam [2:0] CX_READY = 3'd2;
  localparam [2:0] CX_RUN = 3'd3;
  localparam [2:0] CX_DONE = 3'd4;

  `include "thm_ldl_sat.vh"

  // ==========================================================================
  // Entry maps
  // ==========================================================================
  // entry (row, col) of the record's row-major upper triangle, col >= row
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

  // Entry (row, col) of the lower triangle with its diagonal lies in bank
  // row mod 4, the rows of a bank one after another.
  function [AW-1:0] bank_addr;
    input [3:0] row;
    input [3:0] col;
    reg [AW-1:0] base;
    begin
      case (row)
        4'd4:    base = 7'd1;
        4'd5:    base = 7'd2;
        4'd6:    base = 7'd3;
        4'd7:    base = 7'd4;
        4'd8:    base = 7'd6;
        4'd9:    base = 7'd8;
        4'd10:   base = 7'd10;
        4'd11:   base = 7'd12;
        4'd12:   base = 7'd15;
        4'd13:   base = 7'd18;
        4'd14:   base = 7'd21;
        4'd15:   base = 7'd24;
        default: base = 7'd0;
      endcase
      bank_addr = base + {{(AW - 4) {1'b0}}, col};
    end
  endfunction

  // Words of each beat that go to each bank, and their addresses, for all
  // sixteen values of the beat count. Entry (r, c) of the record is entry
  // (c, r) of the lower triangle.
  function [16*BANKS*16-1:0] load_masks;
    input integer unused;
    integer row;
    integer col;
    begin
      load_masks = {(16 * BANKS * 16) {1'b0}};
      for (row = 0; row < N; row = row + 1) begin
        for (col = row; col < N; col = col + 1) begin
          load_masks[(up_beat(row, col)*BANKS+col%BANKS)*16+up_word(row, col)] = 1'b1;
        end
      end
    end
  endfunction

  function [16*16*AW-1:0] load_addrs;
    input integer unused;
    integer row;
    integer col;
    begin
      load_addrs = {(16 * 16 * AW) {1'b0}};
      for (row = 0; row < N; row = row + 1) begin
        for (col = row; col < N; col = col + 1) begin
          load_addrs[(up_beat(row, col)*16+up_word(row, col))*AW+:AW] =
              bank_addr(col[3:0], row[3:0]);
        end
      end
    end
  endfunction

  localparam [16*BANKS*16-1:0] LOAD_MASKS = load_masks(0);
  localparam [16*16*AW-1:0] LOAD_ADDRS = load_addrs(0);

  // ==========================================================================
  // Context state
  // ==========================================================================
  reg        [              2:0] state_reg;
  reg        [ `THM_WSET_IW-1:0] set_reg;
  reg        [`THM_COV_EXPW-1:0] exp_reg;
  reg                            flag_reg;
  reg                            last_beat_reg;
  reg                            started_reg;
  reg        [              3:0] run_shift_reg;
  reg        [`THM_COV_EXPW-1:0] run_exp_reg;
  wire                           word_l;
  reg signed [             15:0] gmax_reg;
  reg                            err_reg;

  wire                           load_idle;
  wire                           writer_done;
  wire                           run = state_reg == CX_RUN;
  wire                           finish = run & writer_done & s_oldest;

  // The next record may load while the words after the L words leave,
  // because those no longer read the banks
  wire                           tail;
  wire                           loading;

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
          if (last_beat_reg && load_idle) begin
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
        default: begin
          if (last_beat_reg && load_idle) begin
            state_reg <= CX_READY;
          end else if (started_reg || loading) begin
            state_reg <= CX_LOAD;
          end else begin
            state_reg <= CX_FREE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Record input
  // ==========================================================================
  // Each beat is written into the banks one word per bank and cycle, lowest
  // word first, while the beat waits in its register.
  reg     [     15:0] pending_reg[0:BANKS-1];
  reg     [     15:0] pending_now[0:BANKS-1];
  reg     [      3:0] load_word  [0:BANKS-1];
  reg     [BANKS-1:0] load_we;
  reg     [BANKS-1:0] load_more;
  integer             bank;
  integer             bit_index;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      pending_now[bank] = s_load ? LOAD_MASKS[({28'd0, s_load_beat}*BANKS+bank)*16+:16] :
          pending_reg[bank];
      load_word[bank] = 4'd0;
      for (bit_index = 15; bit_index >= 0; bit_index = bit_index - 1) begin
        if (pending_now[bank][bit_index]) begin
          load_word[bank] = bit_index[3:0];
        end
      end
      load_we[bank]   = |pending_now[bank];
      load_more[bank] = |(pending_now[bank] & (pending_now[bank] - 16'd1));
    end
  end

  always @(posedge clk) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      if (!rst_n) begin
        pending_reg[bank] <= 16'd0;
      end else begin
        pending_reg[bank] <= pending_now[bank] & (pending_now[bank] - 16'd1);
      end
    end
  end

  assign load_idle   = ~|load_we;
  assign loading     = |{pending_reg[0], pending_reg[1], pending_reg[2], pending_reg[3]};
  assign m_load_last = ~|load_more;

  // g_R is searched over the diagonal entries of each beat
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
    if (!rst_n || s_start) begin
      last_beat_reg <= 1'b0;
      started_reg   <= 1'b0;
    end else if (s_load) begin
      started_reg <= 1'b1;
      if (s_load_beat == `THM_COV_BEATS - 1) begin
        last_beat_reg <= 1'b1;
      end
    end
  end


  always @(posedge clk) begin
    if (s_load) begin
      gmax_reg <= beat_max;
      err_reg  <= (err_reg && s_load_beat != 4'd0) || s_load_err;
      if (s_load_beat == `THM_COV_BEATS - 1) begin
        exp_reg <= s_load_data[32*(`THM_COV_ENTRIES%16)+:`THM_COV_EXPW];
      end
    end
  end

  // sR = msb(g_R), and 19 - sR is the shift into W
  wire          gmax_low = gmax_reg <= 16'sd0;
  reg     [3:0] shift_r;
  integer       msb_index;

  always @(*) begin
    shift_r = 4'd0;
    for (msb_index = 0; msb_index < 15; msb_index = msb_index + 1) begin
      if (gmax_reg[msb_index] && !gmax_low) begin
        shift_r = msb_index[3:0];
      end
    end
  end

  // the shift and exponent of the record in the lanes
  always @(posedge clk) begin
    if (s_start) begin
      run_shift_reg <= shift_r;
      run_exp_reg   <= exp_reg;
    end
  end

  wire [4:0] conv_shift = 5'd19 - {1'b0, run_shift_reg};

  // ==========================================================================
  // Programs
  // ==========================================================================
  wire [3:0] head_col;
  wire [3:0] head_row;
  wire       head_pending;
  wire [3:0] l_row;
  wire [3:0] l_col;
  wire       l_pending;

  thm_ldl_cov_prog u_prog (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_restart      (~run),
      .s_run          (run),
      .s_group_take   (s_group_take),
      .m_group_col    (head_col),
      .m_group_row    (head_row),
      .m_group_pending(head_pending),
      .s_l_take       (s_l_take),
      .m_l_row        (l_row),
      .m_l_col        (l_col),
      .m_l_pending    (l_pending)
  );

  wire [           2:0] head_width = (head_row == 4'd15) ? 3'd1 : 3'd2;

  // ==========================================================================
  // Lane results
  // ==========================================================================
  wire [     LANES-1:0] res_mine;
  wire [   4*LANES-1:0] res_kind;
  wire [   4*LANES-1:0] res_row;
  wire [   4*LANES-1:0] res_col;
  wire [ACCW*LANES-1:0] res_re;
  wire [ACCW*LANES-1:0] res_im;

  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_result
      wire        [TAGW-1:0] tag = s_tag[TAGW*lane+:TAGW];
      wire        [     3:0] kind = tag[9:6];
      wire signed [ACCW-1:0] re = s_re[ACCW*lane+:ACCW];
      wire signed [ACCW-1:0] im = s_im[ACCW*lane+:ACCW];

      assign res_mine[lane]          = s_done[lane] & (tag[TAGW-1] == CTX[0]);
      assign res_kind[4*lane+:4]     = kind;
      assign res_row[4*lane+:4]      = {tag[11], tag[5:3]};
      assign res_col[4*lane+:4]      = {tag[10], tag[2:0]};
      assign res_re[ACCW*lane+:ACCW] = (kind == OP_CL) ? re : (re >>> WF);
      assign res_im[ACCW*lane+:ACCW] = (kind == OP_CL) ? im : (im >>> WF);
    end
  endgenerate

  reg        [BANKS-1:0] t_we;
  reg        [   AW-1:0] t_addr          [0:BANKS-1];
  reg        [   WW-1:0] t_data          [0:BANKS-1];
  reg                    t_next;
  reg        [      3:0] t_next_col;
  reg        [   WW-1:0] t_next_value;
  reg                    l_new;
  reg                    l_new_odd;
  reg        [      3:0] l_new_col;
  reg        [   WW-1:0] l_new_value;
  reg                    flag_set;
  reg                    pivot_new;
  reg signed [   WB-1:0] pivot_new_value;
  reg        [      3:0] pivot_new_index;
  reg signed [ ACCW-1:0] value_re;
  reg signed [ ACCW-1:0] value_im;
  reg        [      3:0] row;
  reg        [      3:0] col;
  integer                k;

  always @(*) begin
    t_we            = {BANKS{1'b0}};
    t_next          = 1'b0;
    t_next_col      = 4'd0;
    t_next_value    = {WW{1'b0}};
    l_new           = 1'b0;
    l_new_odd       = 1'b0;
    l_new_col       = 4'd0;
    l_new_value     = {WW{1'b0}};
    flag_set        = 1'b0;
    pivot_new       = 1'b0;
    pivot_new_value = {WB{1'b0}};
    pivot_new_index = 4'd0;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      t_addr[bank] = {AW{1'b0}};
      t_data[bank] = {WW{1'b0}};
    end
    for (k = 0; k < LANES; k = k + 1) begin
      value_re = res_re[ACCW*k+:ACCW];
      value_im = res_im[ACCW*k+:ACCW];
      row      = res_row[4*k+:4];
      col      = res_col[4*k+:4];
      if (res_mine[k]) begin
        case (res_kind[4*k+:4])
          OP_CD: begin
            pivot_new       = 1'b1;
            pivot_new_value = sat_w(value_re);
            pivot_new_index = row;
            if (value_re < PIVOT_MIN) begin
              flag_set = 1'b1;
            end
          end
          OP_CT: begin
            t_we[row[1:0]]   = 1'b1;
            t_addr[row[1:0]] = bank_addr(row, col);
            t_data[row[1:0]] = {sat_w(value_im), sat_w(value_re)};
            if (row == col + 4'd1) begin
              t_next       = 1'b1;
              t_next_col   = col;
              t_next_value = {sat_w(value_im), sat_w(value_re)};
            end
            if (out_w(value_re) || out_w(value_im)) begin
              flag_set = 1'b1;
            end
          end
          OP_CL: begin
            l_new       = 1'b1;
            l_new_odd   = row[0];
            l_new_col   = col;
            l_new_value = {sat_w(value_im), sat_w(value_re)};
            if (out_l(value_re) || out_l(value_im)) begin
              flag_set = 1'b1;
            end
          end
          default: flag_set = flag_set;
        endcase
      end
    end
  end

  // ==========================================================================
  // Pivots and their reciprocals
  // ==========================================================================
  reg [17:0] r_val[0:N-1];
  reg [5:0] e_val[0:N-1];
  reg [N-1:0] r_valid_reg;
  reg [5:0] emin_reg;
  reg pivot_reg;
  reg signed [WB-1:0] pivot_value_reg;
  reg [3:0] pivot_index_reg;

  // A pivot below the threshold is raised to it, so that its shift stays
  // positive. The segment is flagged anyway. The next pivot of the context
  // needs this one's reciprocal, so one register is enough.
  wire signed [WB-1:0] pivot_raised = (pivot_new_value < $signed(
      PIVOT_MIN[WB-1:0]
  )) ? PIVOT_MIN[WB-1:0] : pivot_new_value;

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      r_valid_reg <= {N{1'b0}};
      emin_reg    <= 6'h3f;
      pivot_reg   <= 1'b0;
    end else begin
      if (s_recip_valid) begin
        r_valid_reg[s_recip_index] <= 1'b1;
        if (s_recip_e < emin_reg) begin
          emin_reg <= s_recip_e;
        end
      end
      pivot_reg <= (pivot_reg | pivot_new) & ~s_pivot_taken;
    end
  end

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

  // A reciprocal is used by its l in the cycle it arrives, because it is on
  // the pivot chain.
  wire [N-1:0] r_now = s_recip_valid ? (16'd1 << s_recip_index) : {N{1'b0}};
  wire [N-1:0] r_ready = r_valid_reg | r_now;
  wire [18*N-1:0] r_col;
  wire [5*N-1:0] e_col;

  generate
    for (lane = 0; lane < N; lane = lane + 1) begin : g_recip
      wire [5:0] e = r_valid_reg[lane] ? e_val[lane] : s_recip_e;

      assign r_col[18*lane+:18] = r_valid_reg[lane] ? r_val[lane] : s_recip_r;
      assign e_col[5*lane+:5]   = (e != 6'd0) ? (e[4:0] - 5'd1) : 5'd0;
    end
  endgenerate

  // ==========================================================================
  // Rows of the pivot chain
  // ==========================================================================
  // The first group of column j reads row j + 1 of t beat by beat, and the
  // row is kept from these reads and from t(j + 1, j) for the l of row j + 1.
  // l row i fills one of two row buffers, which column i reads as its b
  // operand while row i + 1 fills the other.
  reg signed [WB-1:0] trow_re[0:N-1];
  reg signed [WB-1:0] trow_im[0:N-1];
  reg signed [WB-1:0] lrow_re[0:1][0:N-1];
  reg signed [WB-1:0] lrow_im[0:1][0:N-1];
  reg [3:0] lrow_row_reg[0:1];
  reg [4:0] lcount_reg[0:1];
  reg [3:0] tcap_row_reg;
  reg [4:0] tcap_count_reg;
  reg [3:0] rcap_row_reg;
  reg [3:0] first_done_reg;
  reg [4:0] wb_row_reg;
  reg [4:0] out_row_reg;
  reg [3:0] wb_col_reg;

  wire [WB-1:0] group_a_re[0:GROUP-1];
  wire [WB-1:0] group_a_im[0:GROUP-1];

  // The first group of a column is on at most one engine
  reg capture;
  reg first_end;
  reg [3:0] capture_col;
  reg [3:0] capture_beat;
  reg [WB-1:0] capture_re;
  reg [WB-1:0] capture_im;
  reg [3:0] eng_col;
  reg [3:0] eng_row;
  reg [3:0] eng_beat;
  integer e;

  always @(*) begin
    capture      = 1'b0;
    first_end    = 1'b0;
    capture_col  = 4'd0;
    capture_beat = 4'd0;
    capture_re   = group_a_re[1];
    capture_im   = group_a_im[1];
    for (e = 0; e < ENGS; e = e + 1) begin
      eng_col  = s_eng_col[4*e+:4];
      eng_row  = s_eng_row[4*e+:4];
      eng_beat = s_eng_beat[4*e+:4];
      if (s_issue[e] && eng_row == eng_col) begin
        capture_col  = eng_col;
        capture_beat = eng_beat;
        capture_re   = group_a_re[PAIR*e+1];
        capture_im   = group_a_im[PAIR*e+1];
        capture      = (eng_col != 4'd0) && (eng_row != 4'd15);
        first_end    = eng_beat == ((eng_col == 4'd0) ? 4'd0 : eng_col - 4'd1);
      end
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      trow_re[capture_beat] <= capture_re;
      trow_im[capture_beat] <= capture_im;
    end
    if (t_next) begin
      trow_re[t_next_col] <= t_next_value[WB-1:0];
      trow_im[t_next_col] <= t_next_value[WW-1:WB];
    end
    if (l_new) begin
      lrow_re[l_new_odd][l_new_col] <= l_new_value[WB-1:0];
      lrow_im[l_new_odd][l_new_col] <= l_new_value[WW-1:WB];
    end
  end

  wire l_first = s_l_take & (l_col == 4'd0);

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      lrow_row_reg[0] <= 4'd0;
      lrow_row_reg[1] <= 4'd0;
      lcount_reg[0]   <= 5'd0;
      lcount_reg[1]   <= 5'd0;
      tcap_row_reg    <= 4'd0;
      tcap_count_reg  <= 5'd0;
      rcap_row_reg    <= 4'd0;
      first_done_reg  <= 4'd0;
    end else begin
      if (l_first) begin
        lrow_row_reg[l_row[0]] <= l_row;
        lcount_reg[l_row[0]]   <= 5'd0;
      end
      if (l_new) begin
        lcount_reg[l_new_odd] <= lcount_reg[l_new_odd] + 5'd1;
      end
      if (capture) begin
        tcap_row_reg   <= capture_col + 4'd1;
        tcap_count_reg <= {1'b0, capture_beat} + 5'd1;
      end
      if (t_next) begin
        rcap_row_reg <= t_next_col + 4'd1;
      end
      if (first_end) begin
        first_done_reg <= capture_col;
      end
    end
  end

  // A beat of column j may issue once its l(j, k) is in
  genvar eg;

  generate
    for (eg = 0; eg < ENGS; eg = eg + 1) begin : g_engine
      wire [3:0] beat_col = s_eng_col[4*eg+:4];
      wire [3:0] beat_index = s_eng_beat[4*eg+:4];

      assign m_beat_avail[5*eg+:5]   = (lrow_row_reg[beat_col[0]] == beat_col) ? lcount_reg[beat_col[0]] : 5'd0;
      assign m_group_b_re[WB*eg+:WB] = lrow_re[beat_col[0]][beat_index];
      assign m_group_b_im[WB*eg+:WB] = lrow_im[beat_col[0]][beat_index];
    end
  endgenerate

  assign m_group_ready = (head_col == 4'd0) ||
      ((lrow_row_reg[head_col[0]] == head_col) && (lcount_reg[head_col[0]] != 5'd0));

  // l row i - 2 leaves its row buffer once the groups of column i - 2 are
  // out of the lanes
  reg column_busy;

  always @(*) begin
    column_busy = 1'b0;
    for (e = 0; e < ENGS; e = e + 1) begin
      if (s_eng_act[e] && s_eng_col[4*e+:4] == l_row - 4'd2) begin
        column_busy = 1'b1;
      end
    end
  end

  // l(i, k) waits for t(i, k) in the row buffer, for 1 / d_k, and for the
  // write-back of row i - 2, whose row buffer it takes
  wire t_kept = (l_col + 4'd1 < l_row) ?
      ((tcap_row_reg > l_row) || (tcap_row_reg == l_row && tcap_count_reg > {1'b0, l_col})) :
      (rcap_row_reg >= l_row);
  wire l_buffer_free = (l_row < 4'd2) ||
      ((wb_row_reg > {1'b0, l_row} - 5'd2) && (out_row_reg > {1'b0, l_row} - 5'd2) && !column_busy);

  assign m_l_valid = l_pending & t_kept & r_ready[l_col] & l_buffer_free;
  assign m_l_row   = l_row;
  assign m_l_col   = l_col;
  assign m_l_a_re  = trow_re[l_col];
  assign m_l_a_im  = trow_im[l_col];
  assign m_l_r     = r_col[18*l_col+:18];
  assign m_l_shift = e_col[5*l_col+:5];

  // ==========================================================================
  // Initial values of the next group
  // ==========================================================================
  // R stays in its raw form until it is read as the initial value of its
  // own operation, and is brought into W on that read. A group takes its
  // initial values in the cycle after it starts, before the next group
  // reads its own.
  reg signed [   WB-1:0] init_re        [ 0:PAIR-1];
  reg signed [   WB-1:0] init_im        [ 0:PAIR-1];
  reg        [ PAIR-1:0] init_valid_reg;
  reg        [ PAIR-1:0] init_read_reg;

  // ==========================================================================
  // Banks
  // ==========================================================================
  // Bank b holds rows b, b + 4, b + 8 and b + 12. A group reads its four rows
  // from four banks in every beat, the initial values of the next group and
  // the L words take the banks that the group leaves, in that order.
  wire       [   WW-1:0] rdata          [0:BANKS-1];
  reg        [BANKS-1:0] bank_group;
  reg        [BANKS-1:0] bank_init;
  reg        [   AW-1:0] read_addr      [0:BANKS-1];
  reg        [BANKS-1:0] init_read;
  reg        [BANKS-1:0] write_en;
  reg        [   AW-1:0] write_addr     [0:BANKS-1];
  reg        [   WW-1:0] write_data     [0:BANKS-1];
  reg        [      1:0] read_row_reg   [ 0:ENGS-1];
  wire                   wb_write;

  reg        [      1:0] offset;
  reg        [      3:0] entry_row;
  reg        [      3:0] read_row;

  always @(*) begin
    entry_row = 4'd0;
    init_read = {BANKS{1'b0}};
    bank_init = {BANKS{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bank_group[bank] = 1'b0;
      read_addr[bank]  = {AW{1'b0}};
      for (e = 0; e < ENGS; e = e + 1) begin
        read_row = s_read_row[4*e+:4];
        offset   = bank[1:0] - read_row[1:0];
        if (s_read[e] && (offset == 2'd0 || (offset == 2'd1 && read_row != 4'd15))) begin
          bank_group[bank] = 1'b1;
          entry_row        = read_row + {2'd0, offset};
          read_addr[bank]  = bank_addr(entry_row, s_read_beat[4*e+:4]);
        end
      end
      offset = bank[1:0] - head_row[1:0];
      init_read[bank] = ({1'b0, offset} < head_width) & ~init_valid_reg[offset[0]] &
          ~init_read_reg[offset[0]] & ~s_group_take;
      bank_init[bank] = run & head_pending & init_read[bank] & ~bank_group[bank];
      if (!bank_group[bank]) begin
        entry_row = head_row + {2'd0, offset};
        read_addr[bank] = bank_addr(entry_row, head_col);
      end
    end
  end

  // Results first, then the write-back of an l row, then the record
  wire [3:0] wb_row = wb_row_reg[3:0];
  wire wb_ready = run & (wb_row_reg <= 5'd15) & (wb_row != 4'd0) & (first_done_reg >= wb_row) &
      ~t_we[wb_row[1:0]];

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      write_en[bank] = t_we[bank] | load_we[bank];
      write_addr[bank] = t_we[bank] ? t_addr[bank] :
          LOAD_ADDRS[({28'd0, s_load_beat}*16+{28'd0, load_word[bank]})*AW+:AW];
      write_data[bank] = t_we[bank] ? t_data[bank] : {
        {(WB - 16) {s_load_data[32*load_word[bank]+31]}},
        s_load_data[32*load_word[bank]+16+:16],
        {(WB - 16) {s_load_data[32*load_word[bank]+15]}},
        s_load_data[32*load_word[bank]+:16]
      };
      if (wb_write && wb_row[1:0] == bank[1:0]) begin
        write_en[bank]   = 1'b1;
        write_addr[bank] = bank_addr(wb_row, wb_col_reg);
        write_data[bank] = {lrow_im[wb_row[0]][wb_col_reg], lrow_re[wb_row[0]][wb_col_reg]};
      end
    end
  end

  genvar b;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      thm_ram_1r1w #(
          .DEPTH(`THM_COV_BANKD),
          .WIDTH(WW),
          .ADDRW(AW)
      ) u_bank (
          .clk  (clk),
          .we   (write_en[b]),
          .waddr(write_addr[b]),
          .wdata(write_data[b]),
          .re   (bank_group[b] | bank_init[b]),
          .raddr(read_addr[b]),
          .rdata(rdata[b])
      );
    end
  endgenerate

  always @(posedge clk) begin
    for (e = 0; e < ENGS; e = e + 1) begin
      if (s_read[e]) begin
        read_row_reg[e] <= s_read_row[4*e+:2];
      end
    end
  end

  // group operands, lane 2e + y on row r + y of engine e
  generate
    for (b = 0; b < GROUP; b = b + 1) begin : g_group
      wire [1:0] source = read_row_reg[b/PAIR] + b[1:0] % PAIR;

      assign group_a_re[b] = rdata[source][WB-1:0];
      assign group_a_im[b] = rdata[source][WW-1:WB];
      assign m_group_a_re[WB*b+:WB] = group_a_re[b];
      assign m_group_a_im[WB*b+:WB] = group_a_im[b];
    end
    for (b = 0; b < PAIR; b = b + 1) begin : g_init
      assign m_group_init_re[WB*b+:WB] = init_re[b];
      assign m_group_init_im[WB*b+:WB] = init_im[b];
    end
  endgenerate

  // ==========================================================================
  // Initial values into W
  // ==========================================================================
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

  function out_c;
    input signed [CW-1:0] value;
    begin
      out_c = value != {{(CW - WB) {value[WB-1]}}, value[WB-1:0]};
    end
  endfunction

  reg        [PAIR-1:0] conv_out;
  reg signed [  WB-1:0] conv_re    [0:PAIR-1];
  reg signed [  WB-1:0] conv_im    [0:PAIR-1];
  reg signed [  CW-1:0] shifted_re;
  reg signed [  CW-1:0] shifted_im;
  reg signed [    16:0] raw_re;
  reg signed [    16:0] raw_im;
  reg        [     1:0] source;
  integer               y;

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      init_valid_reg <= {PAIR{1'b0}};
      init_read_reg  <= {PAIR{1'b0}};
    end else begin
      for (y = 0; y < PAIR; y = y + 1) begin
        init_read_reg[y] <= bank_init[(head_row[1:0]+y[1:0])];
      end
      if (s_group_take) begin
        init_valid_reg <= {PAIR{1'b0}};
      end else begin
        init_valid_reg <= init_valid_reg | init_read_reg;
      end
    end
  end

  // entry (i, j) of the lower triangle is conj(R(j, i)), and a diagonal
  // entry keeps its in-phase part
  always @(*) begin
    conv_out = {PAIR{1'b0}};
    for (y = 0; y < PAIR; y = y + 1) begin
      source      = head_row[1:0] + y[1:0];
      raw_re      = rdata[source][16:0];
      raw_im      = (head_row + y[3:0] == head_col) ? 17'sd0 : -$signed(rdata[source][WB+16:WB]);
      shifted_re  = $signed({{(CW - 17) {raw_re[16]}}, raw_re}) <<< conv_shift;
      shifted_im  = $signed({{(CW - 17) {raw_im[16]}}, raw_im}) <<< conv_shift;
      conv_re[y]  = sat_c(shifted_re);
      conv_im[y]  = sat_c(shifted_im);
      conv_out[y] = init_read_reg[y] & (out_c(shifted_re) | out_c(shifted_im));
    end
  end

  always @(posedge clk) begin
    for (y = 0; y < PAIR; y = y + 1) begin
      if (init_read_reg[y]) begin
        init_re[y] <= conv_re[y];
        init_im[y] <= conv_im[y];
      end
    end
  end

  // ==========================================================================
  // Write-back and flag
  // ==========================================================================
  // Row i of l goes into the words of row i once d_i has read them
  always @(posedge clk) begin
    if (!rst_n || !run) begin
      wb_row_reg <= 5'd1;
      wb_col_reg <= 4'd0;
    end else if (wb_write) begin
      wb_col_reg <= wb_col_reg + 4'd1;
      if (wb_col_reg == wb_row - 4'd1) begin
        wb_col_reg <= 4'd0;
        wb_row_reg <= wb_row_reg + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || state_reg == CX_DONE) begin
      flag_reg <= 1'b0;
    end else if (flag_set || (|conv_out) || (state_reg == CX_READY && (gmax_low || err_reg))) begin
      flag_reg <= 1'b1;
    end
  end

  // ==========================================================================
  // Whitening words
  // ==========================================================================
  // L words in row order as their rows are complete, then the D^-1
  // mantissas over the common exponent, then the exponent word. A flagged
  // segment then writes the words that left before its flag again as zero.
  localparam [2:0] WS_L = 3'd0;
  localparam [2:0] WS_D = 3'd1;
  localparam [2:0] WS_EXP = 3'd2;
  localparam [2:0] WS_ZERO = 3'd3;
  localparam [2:0] WS_DONE = 3'd4;

  reg [2:0] ws_reg;
  reg [7:0] ws_index_reg;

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

  // L words leave in array B's address order from the l row registers,
  // each row once its last l is in
  reg [3:0] out_col_reg;
  reg [6:0] out_index_reg;

  wire out_ready = run & (out_index_reg <= ADDR_L_LAST[6:0]) &
      (lrow_row_reg[out_row_reg[0]] == out_row_reg[3:0]) &
      (lcount_reg[out_row_reg[0]] == out_row_reg);
  wire out_go = s_word_go & (ws_reg == WS_L);

  assign wb_write = wb_ready;

  // the banks are free once every group has left the lanes and every l row
  // is written back
  assign tail = run & ~word_l & ~head_pending & ~(|s_eng_act) & (wb_row_reg > 5'd15);

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      out_row_reg   <= 5'd1;
      out_col_reg   <= 4'd0;
      out_index_reg <= 7'd0;
    end else if (out_go) begin
      out_index_reg <= out_index_reg + 7'd1;
      out_col_reg   <= out_col_reg + 4'd1;
      if (out_col_reg == out_row_reg[3:0] - 4'd1) begin
        out_col_reg <= 4'd0;
        out_row_reg <= out_row_reg + 5'd1;
      end
    end
  end

  // k = sR + e_R - eDR with eDR = 19 - emin, k_x = max(k, 0) and
  // xsh = 1 + max(-k, 0)
  wire signed [6:0] scale_k = $signed(
      {3'd0, run_shift_reg}
  ) + $signed(
      {2'd0, run_exp_reg}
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
        word = out_ready;
        word_addr = {1'b0, out_index_reg};
        word_data = flag_reg ? {`THM_WSET_DW{1'b0}} :
            pack_l(lrow_re[out_row_reg[0]][out_col_reg], lrow_im[out_row_reg[0]][out_col_reg]);
      end
      WS_D: begin
        word = run & (&r_valid_reg);
        word_addr = ADDR_D + {4'd0, ws_index_reg[3:0]};
        word_data = flag_reg ? {`THM_WSET_DW{1'b0}} :
            {18'd0, round_down(r_val[ws_index_reg[3:0]], e_val[ws_index_reg[3:0]] - emin_reg)};
      end
      // Word 136 completes the set for array B, so it waits until this
      // context is the older one
      WS_EXP: begin
        word      = run & (&r_valid_reg) & s_oldest;
        word_addr = ADDR_EXP;
        word_data = flag_reg ? {25'd0, 1'b1, 10'd0} : {25'd0, 1'b0, scale_xsh, scale_kx};
      end
      WS_ZERO: word = 1'b1;
      default: word = 1'b0;
    endcase
  end

  // Words written after the flag rose are zero already, so a flagged set
  // writes again only the words below the last one written before it.
  reg [7:0] written_reg;

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      written_reg <= 8'd0;
    end else if (s_word_go && !flag_reg && (ws_reg == WS_L || ws_reg == WS_D)) begin
      written_reg <= word_addr + 8'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      ws_reg       <= WS_L;
      ws_index_reg <= 8'd0;
    end else if (s_word_go) begin
      case (ws_reg)
        WS_L: begin
          if (out_index_reg == ADDR_L_LAST[6:0]) begin
            ws_reg <= WS_D;
          end
        end
        WS_D: begin
          ws_index_reg <= ws_index_reg + 8'd1;
          if (ws_index_reg == 8'd15) begin
            ws_reg       <= (flag_reg && written_reg != 8'd0) ? WS_ZERO : WS_EXP;
            ws_index_reg <= 8'd0;
          end
        end
        WS_ZERO: begin
          ws_index_reg <= ws_index_reg + 8'd1;
          if (ws_index_reg + 8'd1 == written_reg) begin
            ws_reg <= WS_EXP;
          end
        end
        WS_EXP:  ws_reg <= WS_DONE;
        default: ws_reg <= WS_DONE;
      endcase
    end
  end

  assign writer_done = ws_reg == WS_DONE;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign m_free        = (state_reg == CX_FREE) | (state_reg == CX_LOAD) |
      ((state_reg == CX_DONE || tail) & ~last_beat_reg);
  assign m_loaded = state_reg == CX_READY;
  assign m_done = state_reg == CX_DONE;
  assign m_set = set_reg;
  assign m_group_valid = head_pending & ((init_valid_reg | init_read_reg) == (head_width == 3'd1 ? 2'b01 : 2'b11));
  assign m_group_col = head_col;
  assign m_group_row = head_row;
  assign m_pivot = pivot_reg | pivot_new;
  assign m_pivot_value = pivot_reg ? pivot_value_reg : pivot_raised;
  assign m_pivot_index = pivot_reg ? pivot_index_reg : pivot_new_index;
  assign m_word = word;
  assign m_word_l = word_l;
  assign word_l = ws_reg == WS_L;
  assign m_word_addr = word_addr;
  assign m_word_data = word_data;


endmodule
