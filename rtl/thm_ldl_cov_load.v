// ============================================================================
// thm_ldl_cov_load.v : LDL covariance record into the banks and into W
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_cov_load (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      s_load,
    input  wire [                 `THM_COV_IDXW-1:0] s_load_beat,
    input  wire [                       `THM_DW-1:0] s_load_data,
    input  wire                                      s_load_err,
    input  wire                                      s_start,
    output wire [                `THM_COV_BANKS-1:0] m_we,
    output reg  [`THM_COV_BANKS*`THM_COV_BANKAW-1:0] m_addr,
    output reg  [ `THM_COV_BANKS*`THM_COV_WORDW-1:0] m_data,
    output wire                                      m_last,
    output wire                                      m_idle,
    output wire                                      m_loading,
    output wire                                      m_last_beat,
    output wire                                      m_started,
    output wire                                      m_flag,
    output wire [                 `THM_COV_IDXW-1:0] m_shift,
    output wire [                 `THM_COV_EXPW-1:0] m_exp,
    input  wire [               `THM_COV_SHIFTW-1:0] s_conv_shift,
    input  wire [ `THM_COV_BANKS*`THM_COV_WORDW-1:0] s_rdata,
    input  wire [                 `THM_COV_IDXW-1:0] s_head_row,
    input  wire [                 `THM_COV_IDXW-1:0] s_head_col,
    input  wire [                 `THM_LDL_PAIR-1:0] s_read,
    output reg  [     `THM_LDL_PAIR*`THM_LDL_WB-1:0] m_conv_re,
    output reg  [     `THM_LDL_PAIR*`THM_LDL_WB-1:0] m_conv_im,
    output reg  [                 `THM_LDL_PAIR-1:0] m_conv_out
);

  `include "thm_ldl_ops.vh"

  localparam N = `THM_COV_N;
  localparam WB = `THM_LDL_WB;
  localparam ACCW = `THM_LDL_ACCW;
  localparam BANKS = `THM_COV_BANKS;
  localparam AW = `THM_COV_BANKAW;
  localparam WW = `THM_COV_WORDW;
  localparam PAIR = `THM_LDL_PAIR;
  localparam WF = WB - 10;
  localparam CW = 17 + WF;

  localparam signed [ACCW-1:0] W_MAX = (1 << (WB - 1)) - 1;
  localparam signed [ACCW-1:0] W_MIN = -(1 << (WB - 1));

  reg        [`THM_COV_EXPW-1:0] exp_reg;
  reg                            last_beat_reg;
  reg                            started_reg;
  reg signed [             15:0] gmax_reg;
  reg                            err_reg;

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
              cov_bank_addr(col[3:0], row[3:0]);
        end
      end
    end
  endfunction

  // Diagonal words of each beat, a used bit and the word per slot
  localparam DIAGS = 3;
  localparam DIAG_ENTRYW = 5;

  function [16*DIAGS*DIAG_ENTRYW-1:0] diag_words;
    input integer unused;
    integer row;
    integer slot;
    integer beat;
    reg [4:0] word;
    begin
      diag_words = {(16 * DIAGS * DIAG_ENTRYW) {1'b0}};
      for (beat = 0; beat < 16; beat = beat + 1) begin
        slot = 0;
        for (row = 0; row < N; row = row + 1) begin
          for (word = 5'd0; word < 5'd16; word = word + 5'd1) begin
            if (up_entry(row, row) == 16 * beat + {27'd0, word}) begin
              diag_words[(beat*DIAGS+slot)*DIAG_ENTRYW+:DIAG_ENTRYW] = {1'b1, word[3:0]};
              slot = slot + 1;
            end
          end
        end
      end
    end
  endfunction

  localparam [16*BANKS*16-1:0] LOAD_MASKS = load_masks(0);
  localparam [16*16*AW-1:0] LOAD_ADDRS = load_addrs(0);
  localparam [16*DIAGS*DIAG_ENTRYW-1:0] DIAG_WORDS = diag_words(0);

  // ==========================================================================
  // Record input
  // ==========================================================================
  // Each beat is written into the banks one word per bank and cycle, lowest
  // word first, while it waits on the port. The last cycle of a beat is
  // known from its index before it arrives.
  reg     [     15:0] pending_reg[0:BANKS-1];
  reg     [     15:0] beat_mask  [0:BANKS-1];
  reg     [     15:0] pending_now[0:BANKS-1];
  reg     [      3:0] load_word  [0:BANKS-1];
  reg     [BANKS-1:0] load_we;
  reg     [BANKS-1:0] first_more;
  reg     [BANKS-1:0] held_more;
  integer             bank;
  integer             bit_index;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      beat_mask[bank]   = LOAD_MASKS[({28'd0, s_load_beat}*BANKS+bank)*16+:16];
      pending_now[bank] = s_load ? beat_mask[bank] : pending_reg[bank];
      load_word[bank]   = 4'd0;
      for (bit_index = 15; bit_index >= 0; bit_index = bit_index - 1) begin
        if (pending_now[bank][bit_index]) begin
          load_word[bank] = bit_index[3:0];
        end
      end
      load_we[bank]    = |pending_now[bank];
      first_more[bank] = |(beat_mask[bank] & (beat_mask[bank] - 16'd1));
      held_more[bank]  = |(pending_reg[bank] & (pending_reg[bank] - 16'd1));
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

  assign m_idle = ~|load_we;
  assign m_we   = load_we;

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      m_addr[AW*bank+:AW] = LOAD_ADDRS[({28'd0, s_load_beat}*16+{28'd0, load_word[bank]})*AW+:AW];
      m_data[WW*bank+:WW] = {
        {(WB - 16) {s_load_data[32*load_word[bank]+31]}},
        s_load_data[32*load_word[bank]+16+:16],
        {(WB - 16) {s_load_data[32*load_word[bank]+15]}},
        s_load_data[32*load_word[bank]+:16]
      };
    end
  end

  assign m_loading = |{pending_reg[0], pending_reg[1], pending_reg[2], pending_reg[3]};
  assign m_last    = m_loading ? ~|held_more : ~|first_more;

  // ==========================================================================
  // Largest diagonal entry
  // ==========================================================================
  // g_R is searched over the diagonal entries of each beat, at most three.
  // They are taken from the port in the first cycle of the beat and
  // compared in the next, because the port leaves no time for the compares.
  reg                       diag_new_reg;
  reg                       diag_first_reg;
  wire       [DIAGS*16-1:0] diag_value;
  wire       [   DIAGS-1:0] diag_used;
  reg signed [        15:0] beat_max;
  integer                   slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      diag_new_reg <= 1'b0;
    end else begin
      diag_new_reg <= s_load;
    end
    if (s_load) begin
      diag_first_reg <= s_load_beat == 4'd0;
    end
  end

  genvar d;

  generate
    for (d = 0; d < DIAGS; d = d + 1) begin : g_diag
      wire [DIAG_ENTRYW-1:0] entry = DIAG_WORDS[({28'd0, s_load_beat}*DIAGS+d)*DIAG_ENTRYW+:DIAG_ENTRYW];
      reg [15:0] value_reg;
      reg used_reg;

      always @(posedge clk) begin
        if (s_load) begin
          used_reg  <= entry[4];
          value_reg <= s_load_data[32*entry[3:0]+:16];
        end
      end

      assign diag_value[16*d+:16] = value_reg;
      assign diag_used[d]         = used_reg;
    end
  endgenerate

  always @(*) begin
    beat_max = diag_first_reg ? $signed(diag_value[15:0]) : gmax_reg;
    for (slot = 0; slot < DIAGS; slot = slot + 1) begin
      if (diag_used[slot] && $signed(diag_value[16*slot+:16]) > beat_max) begin
        beat_max = diag_value[16*slot+:16];
      end
    end
  end

  always @(posedge clk) begin
    if (diag_new_reg) begin
      gmax_reg <= beat_max;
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
      err_reg <= (err_reg && s_load_beat != 4'd0) || s_load_err;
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

  assign m_last_beat = last_beat_reg;
  assign m_started   = started_reg;
  assign m_flag      = gmax_low | err_reg;
  assign m_shift     = shift_r;
  assign m_exp       = exp_reg;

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

  reg signed [CW-1:0] shifted_re;
  reg signed [CW-1:0] shifted_im;
  reg signed [  16:0] raw_re;
  reg signed [  16:0] raw_im;
  reg        [   1:0] source;
  integer             y;

  wire       [WW-1:0] rdata      [0:BANKS-1];

  genvar b;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_rdata
      assign rdata[b] = s_rdata[WW*b+:WW];
    end
  endgenerate

  // entry (i, j) of the lower triangle is conj(R(j, i)), and a diagonal
  // entry keeps its in-phase part
  always @(*) begin
    m_conv_out = {PAIR{1'b0}};
    m_conv_re  = {(PAIR * WB) {1'b0}};
    m_conv_im  = {(PAIR * WB) {1'b0}};
    for (y = 0; y < PAIR; y = y + 1) begin
      source = s_head_row[1:0] + y[1:0];
      raw_re = rdata[source][16:0];
      raw_im = (s_head_row + y[3:0] == s_head_col) ? 17'sd0 : -$signed(rdata[source][WB+16:WB]);
      shifted_re = $signed({{(CW - 17) {raw_re[16]}}, raw_re}) <<< s_conv_shift;
      shifted_im = $signed({{(CW - 17) {raw_im[16]}}, raw_im}) <<< s_conv_shift;
      m_conv_re[WB*y+:WB] = sat_c(shifted_re);
      m_conv_im[WB*y+:WB] = sat_c(shifted_im);
      m_conv_out[y] = s_read[y] & (out_c(shifted_re) | out_c(shifted_im));
    end
  end

endmodule
