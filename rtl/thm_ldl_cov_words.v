// ============================================================================
// thm_ldl_cov_words.v : LDL covariance words of a whitening set
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_cov_words (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_run,
    input  wire                     s_oldest,
    input  wire                     s_flag,
    input  wire                     s_recip_all,
    input  wire                     s_recip_valid,
    input  wire [   `THM_RCPEW-1:0] s_recip_e,
    input  wire [`THM_COV_IDXW-1:0] s_shift,
    input  wire [`THM_COV_EXPW-1:0] s_exp,
    output wire [  `THM_COV_IDXW:0] m_l_row,
    output wire [`THM_COV_IDXW-1:0] m_l_col,
    input  wire                     s_l_written,
    output wire                     m_out_want,
    input  wire                     s_out_read,
    input  wire [  `THM_LDL_WB-1:0] s_l_re,
    input  wire [  `THM_LDL_WB-1:0] s_l_im,
    output wire [`THM_COV_IDXW-1:0] m_d_index,
    input  wire [    `THM_RCPW-1:0] s_d_r,
    input  wire [   `THM_RCPEW-1:0] s_d_e,
    input  wire                     s_word_go,
    output wire                     m_word,
    output wire                     m_word_l,
    output wire [ `THM_WSET_AW-1:0] m_word_addr,
    output wire [ `THM_WSET_DW-1:0] m_word_data,
    output wire                     m_done
);

  localparam WB = `THM_LDL_WB;

  // whitening words
  localparam [`THM_WSET_AW-1:0] ADDR_D = 8'd120;
  localparam [`THM_WSET_AW-1:0] ADDR_EXP = 8'd136;
  localparam [`THM_WSET_AW-1:0] ADDR_L_LAST = 8'd119;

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

  `include "thm_ldl_sat18.vh"

  // common exponent of the D^-1 mantissas, the least e_j
  reg [`THM_RCPEW-1:0] emin_reg;

  always @(posedge clk) begin
    if (!rst_n || !s_run) begin
      emin_reg <= 6'h3f;
    end else if (s_recip_valid && s_recip_e < emin_reg) begin
      emin_reg <= s_recip_e;
    end
  end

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

  // L words are read from the banks in array B's address order, each row
  // once it is written back, into two registers, so that a word can be read
  // in every cycle while the port takes one.
  reg  [ 4:0] out_row_reg;
  reg  [ 3:0] out_col_reg;
  reg  [ 6:0] out_index_reg;
  reg         out_read_reg;
  reg  [ 1:0] out_count_reg;
  reg  [ 6:0] out_addr_reg;
  reg  [ 6:0] out_head_reg;
  reg  [35:0] out_data_reg;
  reg  [ 6:0] out_addr1_reg;
  reg  [35:0] out_data1_reg;

  wire        out_go = s_word_go & (ws_reg == WS_L);
  wire [ 1:0] out_after = out_count_reg + {1'b0, out_read_reg} - {1'b0, out_go};

  assign m_out_want = s_run & (ws_reg == WS_L) & (out_index_reg <= ADDR_L_LAST[6:0]) &
      s_l_written & (out_after < 2'd2);

  always @(posedge clk) begin
    if (!rst_n || !s_run) begin
      out_row_reg   <= 5'd1;
      out_col_reg   <= 4'd0;
      out_index_reg <= 7'd0;
      out_read_reg  <= 1'b0;
      out_count_reg <= 2'd0;
    end else begin
      out_read_reg  <= s_out_read;
      out_count_reg <= out_after;
      if (s_out_read) begin
        out_index_reg <= out_index_reg + 7'd1;
        out_col_reg   <= out_col_reg + 4'd1;
        if (out_col_reg == out_row_reg[3:0] - 4'd1) begin
          out_col_reg <= 4'd0;
          out_row_reg <= out_row_reg + 5'd1;
        end
      end
    end
  end

  // The word in flight goes to the head when the head leaves or is empty.
  wire out_to_head = out_read_reg & ((out_count_reg == 2'd0) | ((out_count_reg == 2'd1) & out_go));
  wire [35:0] out_word = pack_l(s_l_re, s_l_im);

  always @(posedge clk) begin
    if (s_out_read) begin
      out_addr_reg <= out_index_reg;
    end
    if (out_to_head) begin
      out_data_reg <= out_word;
      out_head_reg <= out_addr_reg;
    end else if (out_go) begin
      out_data_reg <= out_data1_reg;
      out_head_reg <= out_addr1_reg;
    end
    if (out_read_reg && !out_to_head) begin
      out_data1_reg <= out_word;
      out_addr1_reg <= out_addr_reg;
    end
  end

  // k = sR + e_R - eDR with eDR = 19 - emin, k_x = max(k, 0) and
  // xsh = 1 + max(-k, 0)
  wire signed [6:0] scale_k = $signed(
      {3'd0, s_shift}
  ) + $signed(
      {2'd0, s_exp}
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
        word = s_run & (out_count_reg != 2'd0);
        word_addr = {1'b0, out_head_reg};
        word_data = s_flag ? {`THM_WSET_DW{1'b0}} : out_data_reg;
      end
      WS_D: begin
        word = s_run & s_recip_all;
        word_addr = ADDR_D + {4'd0, ws_index_reg[3:0]};
        word_data = s_flag ? {`THM_WSET_DW{1'b0}} : {18'd0, round_down(s_d_r, s_d_e - emin_reg)};
      end
      // Word 136 completes the set for array B, so it waits until this
      // context is the older one.
      WS_EXP: begin
        word      = s_run & s_recip_all & s_oldest;
        word_addr = ADDR_EXP;
        word_data = s_flag ? {25'd0, 1'b1, 10'd0} : {25'd0, 1'b0, scale_xsh, scale_kx};
      end
      WS_ZERO: word = 1'b1;
      default: word = 1'b0;
    endcase
  end

  // Words written after the flag rose are zero already, so a flagged set
  // writes again only the words below the last one written before it.
  reg [7:0] written_reg;

  always @(posedge clk) begin
    if (!rst_n || !s_run) begin
      written_reg <= 8'd0;
    end else if (s_word_go && !s_flag && (ws_reg == WS_L || ws_reg == WS_D)) begin
      written_reg <= word_addr + 8'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !s_run) begin
      ws_reg       <= WS_L;
      ws_index_reg <= 8'd0;
    end else if (s_word_go) begin
      case (ws_reg)
        WS_L: begin
          if (out_head_reg == ADDR_L_LAST[6:0]) begin
            ws_reg <= WS_D;
          end
        end
        WS_D: begin
          ws_index_reg <= ws_index_reg + 8'd1;
          if (ws_index_reg == 8'd15) begin
            ws_reg       <= (s_flag && written_reg != 8'd0) ? WS_ZERO : WS_EXP;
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

  assign m_done      = ws_reg == WS_DONE;
  assign m_word_l    = ws_reg == WS_L;
  assign m_l_row     = out_row_reg;
  assign m_l_col     = out_col_reg;
  assign m_d_index   = ws_index_reg[3:0];
  assign m_word      = word;
  assign m_word_addr = word_addr;
  assign m_word_data = word_data;

endmodule
