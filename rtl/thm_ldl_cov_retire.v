// ============================================================================
// thm_ldl_cov_retire.v : LDL covariance lane results of one context
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_cov_retire #(
    parameter CTX = 0
) (
    input  wire [                 `THM_LDL_ALLW-1:0] s_done,
    input  wire [  `THM_LDL_ALLW*`THM_LDL_LTAGW-1:0] s_tag,
    input  wire [   `THM_LDL_ALLW*`THM_LDL_ACCW-1:0] s_re,
    input  wire [   `THM_LDL_ALLW*`THM_LDL_ACCW-1:0] s_im,
    output reg  [                `THM_COV_BANKS-1:0] m_t_we,
    output reg  [`THM_COV_BANKS*`THM_COV_BANKAW-1:0] m_t_addr,
    output reg  [ `THM_COV_BANKS*`THM_COV_WORDW-1:0] m_t_data,
    output reg                                       m_t_next,
    output reg  [                 `THM_COV_IDXW-1:0] m_t_next_col,
    output reg  [                `THM_COV_WORDW-1:0] m_t_next_value,
    output reg                                       m_l_new,
    output reg                                       m_l_new_odd,
    output reg  [                 `THM_COV_IDXW-1:0] m_l_new_col,
    output reg  [                `THM_COV_WORDW-1:0] m_l_new_value,
    output reg                                       m_flag,
    output reg                                       m_pivot,
    output reg  [                   `THM_LDL_WB-1:0] m_pivot_value,
    output reg  [                 `THM_COV_IDXW-1:0] m_pivot_index
);

  `include "thm_ldl_ops.vh"

  localparam WB = `THM_LDL_WB;
  localparam ACCW = `THM_LDL_ACCW;
  localparam TAGW = `THM_LDL_LTAGW;
  localparam LANES = `THM_LDL_ALLW;
  localparam BANKS = `THM_COV_BANKS;
  localparam AW = `THM_COV_BANKAW;
  localparam WW = `THM_COV_WORDW;
  localparam WF = WB - 10;

  // pivot threshold theta_R, and the limits of W and of rnd(l, 9) in s7.10
  localparam signed [ACCW-1:0] PIVOT_MIN = 64;
  localparam signed [ACCW-1:0] W_MAX = (1 << (WB - 1)) - 1;
  localparam signed [ACCW-1:0] W_MIN = -(1 << (WB - 1));
  localparam signed [ACCW-1:0] L_HIGH = (1 << 26) - (1 << 8);
  localparam signed [ACCW-1:0] L_LOW = -(1 << 26) - (1 << 8);

  `include "thm_ldl_sat.vh"

  function out_l;
    input signed [ACCW-1:0] value;
    begin
      out_l = (value >= L_HIGH) || (value < L_LOW);
    end
  endfunction

  integer                  bank;

  wire    [     LANES-1:0] res_mine;
  wire    [   4*LANES-1:0] res_kind;
  wire    [   4*LANES-1:0] res_row;
  wire    [   4*LANES-1:0] res_col;
  wire    [ACCW*LANES-1:0] res_re;
  wire    [ACCW*LANES-1:0] res_im;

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

  reg signed [ACCW-1:0] value_re;
  reg signed [ACCW-1:0] value_im;
  reg        [     3:0] row;
  reg        [     3:0] col;
  integer               k;

  always @(*) begin
    m_t_we         = {BANKS{1'b0}};
    m_t_next       = 1'b0;
    m_t_next_col   = 4'd0;
    m_t_next_value = {WW{1'b0}};
    m_l_new        = 1'b0;
    m_l_new_odd    = 1'b0;
    m_l_new_col    = 4'd0;
    m_l_new_value  = {WW{1'b0}};
    m_flag         = 1'b0;
    m_pivot        = 1'b0;
    m_pivot_value  = {WB{1'b0}};
    m_pivot_index  = 4'd0;
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      m_t_addr[AW*bank+:AW] = {AW{1'b0}};
      m_t_data[WW*bank+:WW] = {WW{1'b0}};
    end
    for (k = 0; k < LANES; k = k + 1) begin
      value_re = res_re[ACCW*k+:ACCW];
      value_im = res_im[ACCW*k+:ACCW];
      row      = res_row[4*k+:4];
      col      = res_col[4*k+:4];
      if (res_mine[k]) begin
        case (res_kind[4*k+:4])
          OP_CD: begin
            m_pivot       = 1'b1;
            m_pivot_value = sat_w(value_re);
            m_pivot_index = row;
            if (value_re < PIVOT_MIN) begin
              m_flag = 1'b1;
            end
          end
          OP_CT: begin
            m_t_we[row[1:0]] = 1'b1;
            m_t_addr[AW*row[1:0]+:AW] = cov_bank_addr(row, col);
            m_t_data[WW*row[1:0]+:WW] = {sat_w(value_im), sat_w(value_re)};
            if (row == col + 4'd1) begin
              m_t_next       = 1'b1;
              m_t_next_col   = col;
              m_t_next_value = {sat_w(value_im), sat_w(value_re)};
            end
            if (out_w(value_re) || out_w(value_im)) begin
              m_flag = 1'b1;
            end
          end
          OP_CL: begin
            m_l_new       = 1'b1;
            m_l_new_odd   = row[0];
            m_l_new_col   = col;
            m_l_new_value = {sat_w(value_im), sat_w(value_re)};
            if (out_l(value_re) || out_l(value_im)) begin
              m_flag = 1'b1;
            end
          end
          default: m_flag = m_flag;
        endcase
      end
    end
  end

endmodule
