// ============================================================================
// thm_ldl_retire.v : LDL lane results, entry valid bits and flag terms
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_retire #(
    parameter TAGW = 10,
    parameter WB   = 29,
    parameter ACCW = 61
) (
    input  wire        [`THM_LDL_LANES-1:0] s_done,
    input  wire                             s_late,
    input  wire                             s_l_flag,
    input  wire        [          TAGW-1:0] s_tag0,
    input  wire        [          TAGW-1:0] s_tag1,
    input  wire signed [          ACCW-1:0] s_re0,
    input  wire signed [          ACCW-1:0] s_im0,
    input  wire signed [          ACCW-1:0] s_re1,
    input  wire signed [          ACCW-1:0] s_im1,
    output wire signed [          ACCW-1:0] m_re0,
    output wire signed [          ACCW-1:0] m_im0,
    output wire signed [          ACCW-1:0] m_re1,
    output wire signed [          ACCW-1:0] m_im1,
    output wire                             m_f_flag,
    output wire                             m_t_flag,
    output wire        [       `THM_NL-1:0] m_pivot,
    output wire        [            WB-1:0] m_pivot_value,
    output wire        [       `THM_NL-1:0] m_beta,
    output wire        [       `THM_NL-1:0] m_den,
    output wire        [       `THM_NL-1:0] m_p,
    output wire        [ `THM_LDL_LOWS-1:0] m_t,
    output wire        [ `THM_LDL_LOWS-1:0] m_l,
    output wire        [ `THM_LDL_LOWS-1:0] m_v,
    output wire        [ `THM_LDL_LOWS-1:0] m_q,
    output wire        [ `THM_LDL_LOWS-1:0] m_tq,
    output wire        [       `THM_NL-1:0] m_s,
    output wire        [       `THM_NL-1:0] m_pp
);

  `include "thm_ldl_ops.vh"

  localparam NLMAX = 8;
  localparam LOWS = 32;

  localparam WF = WB - 10;

  // pivot threshold 2^-11, and the limits of W and of q and S. The range of
  // L' depends on u and is checked by the factor writer.
  localparam signed [ACCW-1:0] PIVOT_MIN = 256;
  localparam signed [ACCW-1:0] W_MAX = (1 << (WB - 1)) - 1;
  localparam signed [ACCW-1:0] W_MIN = -(1 << (WB - 1));

  // ==========================================================================
  // Binary point
  // ==========================================================================
  // Sums rounded once at the end carry their rounding constant already, so
  // the shift is wiring. q is rounded in the lane, by a shift that depends
  // on u.
  function signed [ACCW-1:0] point;
    input [3:0] kind;
    input signed [ACCW-1:0] value;
    begin
      case (kind)
        OP_D, OP_T, OP_V: point = value >>> WF;
        OP_S: point = value >>> 18;
        default: point = value;
      endcase
    end
  endfunction

  assign m_re0 = point(s_tag0[9:6], s_re0);
  assign m_im0 = point(s_tag0[9:6], s_im0);
  assign m_re1 = point(s_tag1[9:6], s_re1);
  assign m_im1 = point(s_tag1[9:6], s_im1);

  `include "thm_ldl_sat.vh"

  // ==========================================================================
  // Results of the cycle
  // ==========================================================================
  reg        [      1:0] f_flag_set;
  reg        [      1:0] t_flag_set;
  reg        [NLMAX-1:0] d_written;
  reg signed [   WB-1:0] d_written_value;
  reg        [NLMAX-1:0] beta_written;
  reg        [NLMAX-1:0] den_written;
  reg        [ LOWS-1:0] t_set;
  reg        [ LOWS-1:0] l_set;
  reg        [ LOWS-1:0] v_set;
  reg        [ LOWS-1:0] q_set;
  reg        [ LOWS-1:0] tq_set;
  reg        [NLMAX-1:0] p_set;
  reg        [NLMAX-1:0] s_set;
  reg        [NLMAX-1:0] pp_set;

  reg        [ TAGW-1:0] wb_tag;
  reg signed [ ACCW-1:0] wb_re;
  reg signed [ ACCW-1:0] wb_im;
  reg        [      2:0] wb_row;
  reg        [      4:0] wb_index;
  integer                w;

  always @(*) begin
    f_flag_set      = 2'b00;
    t_flag_set      = 2'b00;
    d_written       = {NLMAX{1'b0}};
    d_written_value = {WB{1'b0}};
    beta_written    = {NLMAX{1'b0}};
    den_written     = {NLMAX{1'b0}};
    t_set           = {LOWS{1'b0}};
    l_set           = {LOWS{1'b0}};
    v_set           = {LOWS{1'b0}};
    q_set           = {LOWS{1'b0}};
    tq_set          = {LOWS{1'b0}};
    p_set           = {NLMAX{1'b0}};
    s_set           = {NLMAX{1'b0}};
    pp_set          = {NLMAX{1'b0}};
    for (w = 0; w < 2; w = w + 1) begin
      wb_tag   = (w == 0) ? s_tag0 : s_tag1;
      wb_re    = (w == 0) ? m_re0 : m_re1;
      wb_im    = (w == 0) ? m_im0 : m_im1;
      wb_row   = wb_tag[5:3];
      wb_index = low_index(wb_tag[5:3], wb_tag[2:0]);
      if (s_done[w]) begin
        case (wb_tag[9:6])
          OP_P:    p_set[wb_row] = 1'b1;
          OP_D: begin
            f_flag_set[w]     = wb_re < PIVOT_MIN;
            d_written[wb_row] = 1'b1;
            d_written_value   = sat_w(wb_re);
          end
          OP_T: begin
            f_flag_set[w]   = out_w(wb_re) | out_w(wb_im);
            t_set[wb_index] = 1'b1;
          end
          OP_V: begin
            f_flag_set[w]   = out_w(wb_re) | out_w(wb_im);
            v_set[wb_index] = 1'b1;
          end
          OP_L:    l_set[wb_index] = 1'b1;
          OP_Q: begin
            if (s_late) begin
              t_flag_set[w]    = wb_re > W_MAX;
              tq_set[wb_index] = 1'b1;
            end else begin
              f_flag_set[w]   = wb_re > W_MAX;
              q_set[wb_index] = 1'b1;
            end
          end
          OP_S: begin
            t_flag_set[w] = wb_re > W_MAX;
            s_set[wb_row] = 1'b1;
          end
          OP_B:    beta_written[wb_row] = 1'b1;
          OP_N:    den_written[wb_row] = 1'b1;
          OP_M:    pp_set[wb_row] = 1'b1;
          default: f_flag_set[w] = 1'b0;
        endcase
      end
    end
  end

  // The factor writer checks the range of L', which needs u, and its flag
  // joins the lanes' here.
  assign m_f_flag      = |f_flag_set | s_l_flag;
  assign m_t_flag      = |t_flag_set;
  assign m_pivot       = d_written;
  assign m_pivot_value = d_written_value;
  assign m_beta        = beta_written;
  assign m_den         = den_written;
  assign m_p           = p_set;
  assign m_t           = t_set;
  assign m_l           = l_set;
  assign m_v           = v_set;
  assign m_q           = q_set;
  assign m_tq          = tq_set;
  assign m_s           = s_set;
  assign m_pp          = pp_set;

endmodule
