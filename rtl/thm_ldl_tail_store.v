// ============================================================================
// thm_ldl_tail_store.v : LDL tail storage, operands and write-back
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_tail_store #(
    parameter TAGW = 10,
    parameter WB   = 29,
    parameter IW   = 30,
    parameter ACCW = 61,
    parameter BW   = 23,
    parameter DENW = 52,
    parameter PPW  = 41,
    parameter PW   = 23,
    parameter QW   = 28
) (
    input  wire                                             clk,
    input  wire                                             rst_n,
    input  wire                                             s_handoff,
    input  wire        [                      `THM_NLW-1:0] s_f_nl,
    input  wire        [                       `THM_TW-1:0] s_t_n0,
    input  wire        [                    `THM_NL*PW-1:0] s_p,
    input  wire        [             `THM_NL*`THM_RCPW-1:0] s_r,
    input  wire        [            `THM_NL*`THM_RCPEW-1:0] s_e,
    input  wire        [                    `THM_RCPEW-1:0] s_emin,
    input  wire        [            `THM_NL*`THM_LEXPW-1:0] s_u,
    input  wire        [                    `THM_NL*BW-1:0] s_own,
    input  wire        [              `THM_LDL_LOWS*QW-1:0] s_q,
    input  wire        [                 `THM_LDL_LOWS-1:0] s_q_valid,
    input  wire                                             s_f_flag_held,
    input  wire        [   `THM_LDL_LANES*`THM_LDL_OPW-1:0] s_lane_kind,
    input  wire        [    `THM_LDL_LANES*`THM_LAYERW-1:0] s_lane_row,
    input  wire        [ `THM_LDL_LANES*`THM_LDL_BEATW-1:0] s_lane_beat,
    output wire        [             `THM_LDL_LANES*WB-1:0] m_a_re,
    output wire        [             `THM_LDL_LANES*WB-1:0] m_b_re,
    output wire        [             `THM_LDL_LANES*IW-1:0] m_init_re,
    output wire        [ `THM_LDL_LANES*`THM_LDL_INITW-1:0] m_init_scale,
    output wire        [`THM_LDL_LANES*`THM_LDL_SHIFTW-1:0] m_shift,
    output wire        [                `THM_LDL_LANES-1:0] m_neg,
    input  wire        [                `THM_LDL_LANES-1:0] s_done,
    input  wire                                             s_f_flag,
    input  wire                                             s_t_flag,
    input  wire        [                 `THM_LDL_LOWS-1:0] s_q_set,
    input  wire        [                 `THM_LDL_LOWS-1:0] s_tq_set,
    input  wire        [                       `THM_NL-1:0] s_s_set,
    input  wire        [                       `THM_NL-1:0] s_beta_set,
    input  wire        [                       `THM_NL-1:0] s_pp_set,
    input  wire        [                          TAGW-1:0] s_tag0,
    input  wire        [                          TAGW-1:0] s_tag1,
    input  wire signed [                          ACCW-1:0] s_re0,
    input  wire signed [                          ACCW-1:0] s_re1,
    input  wire                                             s_recip_valid,
    input  wire        [                  `THM_LDL_RQW-1:0] s_recip_kind,
    input  wire        [                   `THM_LAYERW-1:0] s_recip_layer,
    input  wire        [                     `THM_RCPW-1:0] s_recip_r,
    input  wire        [                    `THM_RCPEW-1:0] s_recip_e,
    input  wire        [                   `THM_LAYERW-1:0] s_pick_layer,
    output wire        [                          DENW-1:0] m_den_pick,
    output wire        [                            BW-1:0] m_beta_pick,
    input  wire        [                   `THM_LAYERW-1:0] s_tw_layer,
    output wire        [                     `THM_RCPW-1:0] m_tw_dm,
    output wire        [                            BW-1:0] m_tw_beta,
    output wire        [                     `THM_RCPW-1:0] m_tw_rb,
    output wire        [                    `THM_RCPEW-1:0] m_tw_eb,
    output wire        [                    `THM_LEXPW-1:0] m_tw_u,
    input  wire        [                   `THM_LAYERW-1:0] s_sinr_layer,
    output wire        [                           PPW-1:0] m_sinr_prod,
    output wire        [                    `THM_RCPEW-1:0] m_sinr_eden,
    output wire                                             m_sinr_den_zero,
    output wire        [                            BW-1:0] m_sinr_beta,
    output wire        [                    `THM_LEXPW-1:0] m_sinr_u,
    output wire                                             m_tdm_valid,
    output wire        [                 `THM_LDL_LOWS-1:0] m_tq_valid,
    output wire        [                       `THM_NL-1:0] m_s_valid,
    output wire        [                       `THM_NL-1:0] m_beta_valid,
    output wire        [                       `THM_NL-1:0] m_rd_valid,
    output wire        [                       `THM_NL-1:0] m_rb_valid,
    output wire        [                       `THM_NL-1:0] m_pp_valid,
    output wire                                             m_t_flag,
    output wire                                             m_t_flag_now,
    output wire        [                    `THM_RCPEW-1:0] m_t_emin
);

  `include "thm_ldl_ops.vh"

  localparam NLMAX = 8;
  localparam LOWS = 32;

  // ==========================================================================
  // Tail context
  // ==========================================================================
  reg        [      LOWS-1:0] tq_valid_reg;
  reg        [        PW-1:0] tp_val         [0:NLMAX-1];
  reg        [          17:0] tdm_val        [0:NLMAX-1];
  reg        [`THM_LEXPW-1:0] tu_val         [0:NLMAX-1];
  reg signed [        BW-1:0] o_val          [0:NLMAX-1];
  reg        [           5:0] t_emin_reg;
  reg                         tdm_valid_reg;

  reg        [        QW-1:0] s_val          [0:NLMAX-1];
  reg        [     NLMAX-1:0] s_valid_reg;
  reg signed [        BW-1:0] beta_val       [0:NLMAX-1];
  reg        [     NLMAX-1:0] beta_valid_reg;
  reg        [      DENW-1:0] den_val        [0:NLMAX-1];
  reg        [          17:0] rb_val         [0:NLMAX-1];
  reg        [           5:0] eb_val         [0:NLMAX-1];
  reg        [     NLMAX-1:0] rb_valid_reg;
  reg        [          17:0] rd_val         [0:NLMAX-1];
  reg        [           5:0] ed_val         [0:NLMAX-1];
  reg        [     NLMAX-1:0] rd_valid_reg;
  reg        [       PPW-1:0] pp_val         [0:NLMAX-1];
  reg        [     NLMAX-1:0] pp_valid_reg;
  reg                         t_flag_reg;

  function [17:0] round_down;
    input [17:0] value;
    input [5:0] shift;
    reg [17:0] kept;
    reg [31:0] wide;
    reg [4:0] below;
    reg half;
    begin
      wide  = {14'd0, value};
      kept  = 18'd0;
      below = 5'd0;
      half  = 1'b0;
      if (shift == 6'd0) begin
        round_down = value;
      end else if (shift > 6'd18) begin
        round_down = 18'd0;
      end else begin
        kept       = value >> shift;
        below      = shift[4:0] - 5'd1;
        half       = wide[below];
        round_down = kept + {17'd0, half};
      end
    end
  endfunction

  // dm_j = rnd(r_j, e'_j - emin), with e'_j = e_j + 2 u_j
  function [5:0] balanced_gap;
    input [5:0] e;
    input [`THM_LEXPW-1:0] u;
    input [5:0] emin;
    begin
      balanced_gap = e + {u[`THM_LEXPW-1], u, 1'b0} - emin;
    end
  endfunction

  integer h;

  always @(posedge clk) begin
    if (s_handoff) begin
      t_emin_reg <= s_emin;
      for (h = 0; h < NLMAX; h = h + 1) begin
        tp_val[h] <= s_p[PW*h+:PW];
        tu_val[h] <= s_u[`THM_LEXPW*h+:`THM_LEXPW];
        o_val[h] <= s_own[BW*h+:BW];
        tdm_val[h] <= (h < s_f_nl) ? round_down(
            s_r[18*h+:18], balanced_gap(s_e[6*h+:6], s_u[`THM_LEXPW*h+:`THM_LEXPW], s_emin)
        ) : 18'd0;
      end
    end
  end

  // ==========================================================================
  // Operands
  // ==========================================================================
  // p'_k = p_k 2^(2 u_k + 4), below 2^26
  function [WB-1:0] prior_balanced;
    input [PW-1:0] prior;
    input [`THM_LEXPW-1:0] u;
    reg [4:0] shift;
    begin
      shift          = {u, 1'b0} + 5'd4;
      prior_balanced = {{(WB - PW) {1'b0}}, prior} << shift;
    end
  endfunction

  // Only the fields that the tail program sets are driven. The operand
  // choice gives the others the values of a real product.
  genvar lane;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_operand
      wire       [   3:0] kind = s_lane_kind[4*lane+:4];
      wire       [   2:0] row = s_lane_row[3*lane+:3];
      wire       [   2:0] beat = s_lane_beat[3*lane+:3];

      reg signed [WB-1:0] a_re;
      reg signed [WB-1:0] b_re;
      reg signed [IW-1:0] init_re;
      reg        [   1:0] init_scale;
      reg        [   5:0] shift;
      reg                 neg;

      reg        [   4:0] ia;
      reg        [   2:0] term;
      reg        [QW-1:0] other_terms;

      always @(*) begin
        other_terms = {QW{1'b0}};
        a_re        = {WB{1'b0}};
        b_re        = {WB{1'b0}};
        init_re     = {IW{1'b0}};
        init_scale  = INIT_PLAIN;
        shift       = 6'd0;
        neg         = 1'b0;
        ia          = 5'd0;
        term        = 3'd0;
        case (kind)
          OP_S: begin
            term       = row + beat + 3'd1;
            ia         = low_index(term, row);
            a_re       = {1'b0, s_q[QW*ia+:QW]};
            b_re       = {{(WB - 18) {1'b0}}, tdm_val[term]};
            init_re    = {{(IW - 18) {1'b0}}, tdm_val[row]};
            init_scale = INIT_S;
          end
          // S''_k = S_k - 2 dm_k is formed on the read.
          OP_B: begin
            other_terms = s_val[row] - {{(QW - 19) {1'b0}}, tdm_val[row], 1'b0};
            a_re        = prior_balanced(tp_val[row], tu_val[row]);
            b_re        = {1'b0, other_terms};
            shift       = t_emin_reg + 6'd2;
            neg         = 1'b1;
            init_re     = {{(IW - BW) {o_val[row][BW-1]}}, o_val[row]};
          end
          OP_N: begin
            a_re = {{(WB - 24) {1'b0}}, s_t_n0};
            b_re = {1'b0, s_val[row]};
          end
          default: begin
            a_re = {{(WB - BW) {beta_val[row][BW-1]}}, beta_val[row]};
            b_re = {{(WB - 18) {1'b0}}, rd_val[row]};
          end
        endcase
      end

      assign m_a_re[WB*lane+:WB]     = a_re;
      assign m_b_re[WB*lane+:WB]     = b_re;
      assign m_init_re[IW*lane+:IW]  = init_re;
      assign m_init_scale[2*lane+:2] = init_scale;
      assign m_shift[6*lane+:6]      = shift;
      assign m_neg[lane]             = neg;
    end
  endgenerate

  // ==========================================================================
  // Write-back
  // ==========================================================================
  function signed [BW-1:0] sat_beta;
    input signed [ACCW-1:0] value;
    begin
      if (value < -$signed({{(ACCW - BW) {1'b0}}, 1'b1, {(BW - 1) {1'b0}}})) begin
        sat_beta = {1'b1, {(BW - 1) {1'b0}}};
      end else begin
        sat_beta = value[BW-1:0];
      end
    end
  endfunction

  task store_result;
    input [3:0] kind;
    input [2:0] row;
    input signed [ACCW-1:0] re;
    begin
      case (kind)
        OP_S:    s_val[row] <= re[QW-1:0];
        OP_B:    beta_val[row] <= sat_beta(re);
        OP_N:    den_val[row] <= re[DENW-1:0];
        OP_M:    pp_val[row] <= re[PPW-1:0];
        default: ;
      endcase
    end
  endtask

  // The tail stores one result per layer.
  wire unused_column = ^{s_tag0[2:0], s_tag1[2:0]};

  always @(posedge clk) begin
    if (s_done[0]) begin
      store_result(s_tag0[9:6], s_tag0[5:3], s_re0);
    end
    if (s_done[1]) begin
      store_result(s_tag1[9:6], s_tag1[5:3], s_re1);
    end
  end

  // ==========================================================================
  // Reciprocal results
  // ==========================================================================
  wire [NLMAX-1:0] recip_mask = s_recip_valid ? (8'd1 << s_recip_layer) : 8'd0;

  always @(posedge clk) begin
    if (s_recip_valid) begin
      case (s_recip_kind)
        RQ_DEN: begin
          rd_val[s_recip_layer] <= s_recip_r;
          ed_val[s_recip_layer] <= s_recip_e;
        end
        RQ_BETA: begin
          rb_val[s_recip_layer] <= s_recip_r;
          eb_val[s_recip_layer] <= s_recip_e;
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Tail valid bits and flag
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      tdm_valid_reg  <= 1'b0;
      tq_valid_reg   <= {LOWS{1'b0}};
      s_valid_reg    <= {NLMAX{1'b0}};
      beta_valid_reg <= {NLMAX{1'b0}};
      rb_valid_reg   <= {NLMAX{1'b0}};
      rd_valid_reg   <= {NLMAX{1'b0}};
      pp_valid_reg   <= {NLMAX{1'b0}};
      t_flag_reg     <= 1'b0;
    end else if (s_handoff) begin
      tdm_valid_reg  <= 1'b1;
      tq_valid_reg   <= s_q_valid | s_q_set;
      s_valid_reg    <= {NLMAX{1'b0}};
      beta_valid_reg <= {NLMAX{1'b0}};
      rb_valid_reg   <= {NLMAX{1'b0}};
      rd_valid_reg   <= {NLMAX{1'b0}};
      pp_valid_reg   <= {NLMAX{1'b0}};
      t_flag_reg     <= s_f_flag_held | s_f_flag;
    end else begin
      tq_valid_reg   <= tq_valid_reg | s_tq_set;
      s_valid_reg    <= s_valid_reg | s_s_set;
      beta_valid_reg <= beta_valid_reg | s_beta_set;
      pp_valid_reg   <= pp_valid_reg | s_pp_set;
      if (s_recip_valid && s_recip_kind == RQ_DEN) begin
        rd_valid_reg <= rd_valid_reg | recip_mask;
      end
      if (s_recip_valid && s_recip_kind == RQ_BETA) begin
        rb_valid_reg <= rb_valid_reg | recip_mask;
      end
      if (s_t_flag) begin
        t_flag_reg <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read ports
  // ==========================================================================
  assign m_den_pick      = den_val[s_pick_layer];
  assign m_beta_pick     = beta_val[s_pick_layer];

  assign m_tw_dm         = tdm_val[s_tw_layer];
  assign m_tw_beta       = beta_val[s_tw_layer];
  assign m_tw_rb         = rb_val[s_tw_layer];
  assign m_tw_eb         = eb_val[s_tw_layer];
  assign m_tw_u          = tu_val[s_tw_layer];

  assign m_sinr_prod     = pp_val[s_sinr_layer];
  assign m_sinr_eden     = ed_val[s_sinr_layer];
  assign m_sinr_den_zero = den_val[s_sinr_layer] == {DENW{1'b0}};
  assign m_sinr_beta     = beta_val[s_sinr_layer];
  assign m_sinr_u        = tu_val[s_sinr_layer];

  assign m_tdm_valid     = tdm_valid_reg;
  assign m_tq_valid      = tq_valid_reg;
  assign m_s_valid       = s_valid_reg;
  assign m_beta_valid    = beta_valid_reg;
  assign m_rd_valid      = rd_valid_reg;
  assign m_rb_valid      = rb_valid_reg;
  assign m_pp_valid      = pp_valid_reg;
  assign m_t_flag        = t_flag_reg;
  assign m_t_flag_now    = t_flag_reg | s_t_flag;
  assign m_t_emin        = t_emin_reg;

endmodule
