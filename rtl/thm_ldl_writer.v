// ============================================================================
// thm_ldl_writer.v : LDL parameter word writers
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_writer (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          s_handoff,
    input  wire                          s_acquire,
    input  wire                          s_token_fire,
    input  wire [          `THM_NLW-1:0] s_f_nl,
    input  wire [          `THM_NLW-1:0] s_t_nl,
    input  wire [        `THM_PSETW-1:0] s_f_set,
    input  wire [        `THM_PSETW-1:0] s_t_set,
    input  wire [     `THM_LDL_LOWS-1:0] s_l_valid,
    input  wire [      `THM_LDL_UPS-1:0] s_ta_valid,
    input  wire [           `THM_NL-1:0] s_beta_valid,
    input  wire [           `THM_NL-1:0] s_rb_valid,
    input  wire                          s_t_flag,
    input  wire                          s_t_prec,
    input  wire [        `THM_RCPEW-1:0] s_t_emin,
    output wire [    `THM_LDL_LOWAW-1:0] m_fw_low,
    output wire [     `THM_LDL_UPAW-1:0] m_fw_up,
    input  wire [       `THM_LDL_WB-1:0] s_fw_l_re,
    input  wire [       `THM_LDL_WB-1:0] s_fw_l_im,
    input  wire [      `THM_LDL_TAW-1:0] s_fw_ta_re,
    input  wire [      `THM_LDL_TAW-1:0] s_fw_ta_im,
    output wire [       `THM_LAYERW-1:0] m_tw_layer,
    input  wire [         `THM_RCPW-1:0] s_tw_dm,
    input  wire [       `THM_LDL_BW-1:0] s_tw_beta,
    input  wire [         `THM_RCPW-1:0] s_tw_rb,
    input  wire [        `THM_RCPEW-1:0] s_tw_eb,
    input  wire [        `THM_LEXPW-1:0] s_tw_u,
    input  wire [`THM_NL*`THM_LEXPW-1:0] s_f_u,
    input  wire                          s_u_valid,
    output reg                           m_factor_flag,
    output wire                          m_factor_done,
    output wire                          m_tail_done,
    output wire                          m_tail_go,
    output reg                           m_par_we,
    output reg  [        `THM_PSETW-1:0] m_par_set,
    output reg  [        `THM_PARAW-1:0] m_par_addr,
    output reg  [         `THM_PARW-1:0] m_par_data
);

  `include "thm_ldl_ops.vh"

  localparam signed [22:0] BETA_MIN = 23'sd32;

  // A precoder task takes gm = 2^17 and sh = 19, so that array B gives
  // x = rnd(z, 2).
  localparam [35:0] PREC_BIAS = {12'd0, 6'd19, 18'h20000};

  // parameter word addresses
  localparam [6:0] ADDR_DM = 7'd28;
  localparam [6:0] ADDR_BIAS = 7'd36;
  localparam [6:0] ADDR_T = 7'd44;
  localparam [6:0] ADDR_LAST = 7'd79;

  localparam [1:0] FW_IDLE = 2'd0;
  localparam [1:0] FW_L = 2'd1;
  localparam [1:0] FW_T = 2'd2;
  localparam [1:0] FW_DONE = 2'd3;

  localparam [2:0] TW_IDLE = 3'd0;
  localparam [2:0] TW_DM = 3'd1;
  localparam [2:0] TW_BIAS = 3'd2;
  localparam [2:0] TW_ZERO = 3'd3;
  localparam [2:0] TW_DONE = 3'd4;

  // ==========================================================================
  // Word formats
  // ==========================================================================
  // h = eb - 1 - eD - u_k, with beta in s1.21
  function [35:0] bias_word;
    input signed [22:0] beta;
    input [17:0] rb;
    input [5:0] eb;
    input signed [5:0] ed;
    input signed [`THM_LEXPW-1:0] u;
    reg signed [7:0] excess;
    begin
      excess = $signed({2'd0, eb}) - 8'sd1 - {{2{ed[5]}}, ed} -
          {{(8 - `THM_LEXPW) {u[`THM_LEXPW-1]}}, u};
      if (beta < BETA_MIN) begin
        bias_word = 36'd0;
      end else if (excess < 8'sd0) begin
        bias_word = {12'd0, 6'd0, 18'h3ffff};
      end else begin
        bias_word = {12'd0, excess[5:0], rb};
      end
    end
  endfunction

  function out18;
    input signed [31:0] value;
    begin
      out18 = (value > 32'sd131071) || (value < -32'sd131072);
    end
  endfunction

  `include "thm_ldl_sat18.vh"

  // rnd(v, shift) of both components, saturated to 18 bits
  function [35:0] pack18;
    input signed [28:0] re;
    input signed [28:0] im;
    input [4:0] shift;
    reg signed [31:0] re_r;
    reg signed [31:0] im_r;
    begin
      re_r   = ($signed({{3{re[28]}}, re}) + (32'sd1 <<< (shift - 5'd1))) >>> shift;
      im_r   = ($signed({{3{im[28]}}, im}) + (32'sd1 <<< (shift - 5'd1))) >>> shift;
      pack18 = {sat18(im_r), sat18(re_r)};
    end
  endfunction

  // rnd(l, 7 - u_i + u_j) of both components, saturated to 18 bits, and
  // whether either left the range. The shift is taken one higher on 2 l, so
  // that the shift of -1 becomes 0.
  function [36:0] pack_l;
    input signed [28:0] re;
    input signed [28:0] im;
    input [`THM_LEXPW-1:0] u_row;
    input [`THM_LEXPW-1:0] u_col;
    reg [4:0] shift;
    reg signed [31:0] half;
    reg signed [31:0] re_r;
    reg signed [31:0] im_r;
    begin
      shift  = 5'd8 - {u_row[`THM_LEXPW-1], u_row} + {u_col[`THM_LEXPW-1], u_col};
      half   = (shift == 5'd0) ? 32'sd0 : (32'sd1 <<< (shift - 5'd1));
      re_r   = ($signed({{2{re[28]}}, re, 1'b0}) + half) >>> shift;
      im_r   = ($signed({{2{im[28]}}, im, 1'b0}) + half) >>> shift;
      pack_l = {out18(re_r) | out18(im_r), sat18(im_r), sat18(re_r)};
    end
  endfunction

  // ==========================================================================
  // Factor writer
  // ==========================================================================
  // T words as the Gram entries arrive, L' words as they are formed once u
  // is known, which is after the last T word.
  reg [1:0] fw_state_reg;
  reg [2:0] fw_row_reg;
  reg [2:0] fw_col_reg;
  reg fw_word;
  reg [6:0] fw_addr;
  reg [35:0] fw_data;
  reg fw_out;
  wire fw_go;
  wire [36:0] fw_l_word = pack_l(
      s_fw_l_re,
      s_fw_l_im,
      s_f_u[`THM_LEXPW*fw_row_reg+:`THM_LEXPW],
      s_f_u[`THM_LEXPW*fw_col_reg+:`THM_LEXPW]
  );

  assign m_fw_low = low_index(fw_row_reg, fw_col_reg);
  assign m_fw_up  = up_index(fw_row_reg, fw_col_reg);

  always @(*) begin
    fw_word = 1'b0;
    fw_addr = 7'd0;
    fw_data = 36'd0;
    fw_out  = 1'b0;
    case (fw_state_reg)
      FW_L: begin
        fw_addr = {2'd0, m_fw_low};
        if ({1'b0, fw_row_reg} >= s_f_nl) begin
          fw_word = 1'b1;
        end else begin
          fw_word = s_l_valid[m_fw_low] & s_u_valid;
          fw_data = fw_l_word[35:0];
          fw_out  = fw_l_word[36];
        end
      end
      FW_T: begin
        fw_addr = ADDR_T + {1'b0, m_fw_up};
        if ({1'b0, fw_col_reg} >= s_f_nl) begin
          fw_word = 1'b1;
        end else begin
          fw_word = s_ta_valid[m_fw_up];
          fw_data =
              pack18({{8{s_fw_ta_re[20]}}, s_fw_ta_re}, {{8{s_fw_ta_im[20]}}, s_fw_ta_im}, 5'd3);
        end
      end
      default: fw_word = 1'b0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fw_state_reg <= FW_IDLE;
      fw_row_reg   <= 3'd0;
      fw_col_reg   <= 3'd0;
    end else if (s_handoff) begin
      fw_state_reg <= FW_IDLE;
    end else begin
      case (fw_state_reg)
        FW_IDLE: begin
          if (s_acquire) begin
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

  // ==========================================================================
  // Tail writer
  // ==========================================================================
  // D^-1 and bias words, or zeros for a flagged segment
  reg         [ 2:0] tw_state_reg;
  reg         [ 6:0] tw_index_reg;
  reg                tw_word;
  reg         [ 6:0] tw_addr;
  reg         [35:0] tw_data;
  wire signed [ 5:0] t_eden = 6'sd19 - $signed(s_t_emin);

  assign m_tw_layer = tw_index_reg[2:0];

  always @(*) begin
    tw_word = 1'b0;
    tw_addr = tw_index_reg;
    tw_data = 36'd0;
    case (tw_state_reg)
      TW_DM: begin
        tw_addr = ADDR_DM + {4'd0, m_tw_layer};
        tw_word = 1'b1;
        if ({1'b0, m_tw_layer} < s_t_nl) begin
          tw_data = {14'd0, s_tw_u, s_tw_dm};
        end
      end
      TW_BIAS: begin
        tw_addr = ADDR_BIAS + {4'd0, m_tw_layer};
        if ({1'b0, m_tw_layer} >= s_t_nl) begin
          tw_word = 1'b1;
        end else begin
          tw_word = s_beta_valid[m_tw_layer] &
              (($signed(s_tw_beta) < BETA_MIN) | s_rb_valid[m_tw_layer]);
          tw_data = s_t_prec ? PREC_BIAS : bias_word(s_tw_beta, s_tw_rb, s_tw_eb, t_eden, s_tw_u);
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
      tw_index_reg <= 7'd0;
    end else if (s_handoff) begin
      tw_state_reg <= TW_DM;
      tw_index_reg <= 7'd0;
    end else begin
      case (tw_state_reg)
        TW_DM: begin
          tw_index_reg <= tw_index_reg + 7'd1;
          if (m_tw_layer == 3'd7) begin
            tw_state_reg <= TW_BIAS;
            tw_index_reg <= 7'd0;
          end
        end
        TW_BIAS: begin
          if (tw_word) begin
            tw_index_reg <= tw_index_reg + 7'd1;
            if (m_tw_layer == 3'd7) begin
              tw_state_reg <= s_t_flag ? TW_ZERO : TW_DONE;
              tw_index_reg <= 7'd0;
            end
          end
        end
        TW_ZERO: begin
          tw_index_reg <= tw_index_reg + 7'd1;
          if (tw_index_reg == ADDR_LAST) begin
            tw_state_reg <= TW_DONE;
          end
        end
        TW_DONE: begin
          if (s_token_fire) begin
            tw_state_reg <= TW_IDLE;
          end
        end
        default: tw_state_reg <= TW_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Write port
  // ==========================================================================
  // The tail writer has the port when it has a word.
  wire tw_go = tw_word;
  assign fw_go = fw_word & ~tw_go;

  // An L' word out of range flags the factor task a cycle later, which is
  // still before its hand-off.
  always @(posedge clk) begin
    if (!rst_n) begin
      m_par_we      <= 1'b0;
      m_par_set     <= 2'd0;
      m_factor_flag <= 1'b0;
    end else begin
      m_par_we      <= tw_go | fw_go;
      m_par_set     <= tw_go ? s_t_set : s_f_set;
      m_factor_flag <= fw_go & fw_out;
    end
  end

  always @(posedge clk) begin
    m_par_addr <= tw_go ? tw_addr : fw_addr;
    m_par_data <= tw_go ? tw_data : fw_data;
  end

  assign m_tail_go     = tw_go;
  assign m_factor_done = fw_state_reg == FW_DONE;
  assign m_tail_done   = tw_state_reg == TW_DONE;

endmodule
