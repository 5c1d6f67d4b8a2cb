// ============================================================================
// thm_ldl_factor_store.v : LDL factor storage, operands and write-back
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_factor_store #(
    parameter TAGW = 10,
    parameter WB   = 29,
    parameter IW   = 30,
    parameter ACCW = 61,
    parameter TAW  = 21,
    parameter PW   = 23,
    parameter QW   = 28,
    parameter OWNW = 25,
    parameter BW   = 23
) (
    input  wire                                             clk,
    input  wire                                             rst_n,
    input  wire                                             s_gram_fire,
    input  wire        [                    `THM_GRAMW-1:0] s_gram_data,
    input  wire        [                   `THM_LAYERW-1:0] s_in_row,
    input  wire        [                   `THM_LAYERW-1:0] s_in_col,
    input  wire                                             s_first_start,
    input  wire        [                       `THM_TW-1:0] s_gram_n0,
    input  wire                                             s_var_fire,
    input  wire        [                    `THM_VARSW-1:0] s_var_data,
    input  wire                                             s_prior_done,
    input  wire                                             s_handoff,
    input  wire        [                      `THM_NLW-1:0] s_f_nl,
    input  wire        [                       `THM_TW-1:0] s_f_n0,
    input  wire        [   `THM_LDL_LANES*`THM_LDL_OPW-1:0] s_lane_kind,
    input  wire        [    `THM_LDL_LANES*`THM_LAYERW-1:0] s_lane_row,
    input  wire        [    `THM_LDL_LANES*`THM_LAYERW-1:0] s_lane_cidx,
    input  wire        [ `THM_LDL_LANES*`THM_LDL_BEATW-1:0] s_lane_beat,
    output wire        [             `THM_LDL_LANES*WB-1:0] m_a_re,
    output wire        [             `THM_LDL_LANES*WB-1:0] m_a_im,
    output wire        [             `THM_LDL_LANES*WB-1:0] m_b_re,
    output wire        [             `THM_LDL_LANES*WB-1:0] m_b_im,
    output wire        [             `THM_LDL_LANES*IW-1:0] m_init_re,
    output wire        [             `THM_LDL_LANES*IW-1:0] m_init_im,
    output wire        [ `THM_LDL_LANES*`THM_LDL_INITW-1:0] m_init_scale,
    output wire        [`THM_LDL_LANES*`THM_LDL_SHIFTW-1:0] m_shift,
    output wire        [ `THM_LDL_LANES*`THM_LDL_MODEW-1:0] m_mode,
    output wire        [                `THM_LDL_LANES-1:0] m_conj,
    output wire        [                `THM_LDL_LANES-1:0] m_re_only,
    output wire        [                `THM_LDL_LANES-1:0] m_neg,
    input  wire        [                `THM_LDL_LANES-1:0] s_done,
    input  wire                                             s_f_flag,
    input  wire        [                       `THM_NL-1:0] s_p_set,
    input  wire        [                 `THM_LDL_LOWS-1:0] s_t_set,
    input  wire        [                 `THM_LDL_LOWS-1:0] s_l_set,
    input  wire        [                 `THM_LDL_LOWS-1:0] s_v_set,
    input  wire        [                 `THM_LDL_LOWS-1:0] s_q_set,
    input  wire        [                          TAGW-1:0] s_tag0,
    input  wire        [                          TAGW-1:0] s_tag1,
    input  wire signed [                          ACCW-1:0] s_re0,
    input  wire signed [                          ACCW-1:0] s_im0,
    input  wire signed [                          ACCW-1:0] s_re1,
    input  wire signed [                          ACCW-1:0] s_im1,
    input  wire                                             s_recip_valid,
    input  wire        [                  `THM_LDL_RQW-1:0] s_recip_kind,
    input  wire        [                   `THM_LAYERW-1:0] s_recip_layer,
    input  wire        [                     `THM_RCPW-1:0] s_recip_r,
    input  wire        [                    `THM_RCPEW-1:0] s_recip_e,
    input  wire        [                   `THM_LAYERW-1:0] s_pick_layer,
    output wire        [                     `THM_VARW-1:0] m_var_pick,
    input  wire        [                `THM_LDL_LOWAW-1:0] s_fw_low,
    input  wire        [                 `THM_LDL_UPAW-1:0] s_fw_up,
    output wire        [                            WB-1:0] m_fw_l_re,
    output wire        [                            WB-1:0] m_fw_l_im,
    output wire        [                           TAW-1:0] m_fw_ta_re,
    output wire        [                           TAW-1:0] m_fw_ta_im,
    output wire        [                    `THM_NL*PW-1:0] m_p,
    output wire        [             `THM_NL*`THM_RCPW-1:0] m_r,
    output wire        [            `THM_NL*`THM_RCPEW-1:0] m_e,
    output wire        [                    `THM_RCPEW-1:0] m_emin,
    output wire        [            `THM_NL*`THM_LEXPW-1:0] m_u,
    output wire                                             m_u_valid,
    output wire        [                    `THM_NL*BW-1:0] m_own,
    output wire        [              `THM_LDL_LOWS*QW-1:0] m_q,
    output wire        [                 `THM_LDL_LOWS-1:0] m_q_valid,
    output wire                                             m_f_flag,
    output wire        [                  `THM_LDL_UPS-1:0] m_ta_valid,
    output wire        [                       `THM_NL-1:0] m_rs_valid,
    output wire        [                       `THM_NL-1:0] m_p_valid,
    output wire        [                       `THM_NL-1:0] m_r_valid,
    output wire        [                 `THM_LDL_LOWS-1:0] m_t_valid,
    output wire        [                 `THM_LDL_LOWS-1:0] m_l_valid,
    output wire        [                 `THM_LDL_LOWS-1:0] m_v_valid,
    output wire                                             m_f_results
);

  `include "thm_ldl_ops.vh"

  localparam NLMAX = 8;
  localparam LOWS = 32;
  localparam UPS = 64;

  // one in s1.21, and the limits of W
  localparam signed [IW-1:0] BETA_ONE = 2097152;
  localparam signed [ACCW-1:0] W_MAX = (1 << (WB - 1)) - 1;
  localparam signed [ACCW-1:0] W_MIN = -(1 << (WB - 1));

  // ==========================================================================
  // Factor context
  // ==========================================================================
  // Every entry is written once per task, and its valid bit orders the reads.
  // Pivots are not kept here. Each goes straight to the reciprocal.
  reg signed [  TAW-1:0] ta_re                                   [  0:UPS-1];
  reg signed [  TAW-1:0] ta_im                                   [  0:UPS-1];
  reg        [  UPS-1:0] ta_valid_reg;

  reg        [     15:0] var_val                                 [0:NLMAX-1];
  reg        [     17:0] rs_val                                  [0:NLMAX-1];
  reg        [      5:0] es_val                                  [0:NLMAX-1];
  reg        [NLMAX-1:0] rs_valid_reg;

  reg        [   PW-1:0] p_val                                   [0:NLMAX-1];
  reg        [NLMAX-1:0] p_valid_reg;

  reg        [     17:0] r_val                                   [0:NLMAX-1];
  reg        [      5:0] e_val                                   [0:NLMAX-1];
  reg        [NLMAX-1:0] r_valid_reg;
  reg        [      5:0] emin_reg;

  reg signed [   WB-1:0] t_re                                    [ 0:LOWS-1];
  reg signed [   WB-1:0] t_im                                    [ 0:LOWS-1];
  reg        [ LOWS-1:0] t_valid_reg;
  reg signed [   WB-1:0] l_re                                    [ 0:LOWS-1];
  reg signed [   WB-1:0] l_im                                    [ 0:LOWS-1];
  reg        [ LOWS-1:0] l_valid_reg;
  reg signed [   WB-1:0] v_re                                    [ 0:LOWS-1];
  reg signed [   WB-1:0] v_im                                    [ 0:LOWS-1];
  reg        [ LOWS-1:0] v_valid_reg;
  reg        [   QW-1:0] q_val                                   [ 0:LOWS-1];
  reg        [ LOWS-1:0] q_valid_reg;
  reg        [NLMAX-1:0] o_valid_reg;
  reg        [ OWNW-1:0] own_val                                 [0:NLMAX-1];
  reg        [NLMAX-1:0] own_sel_reg;
  reg                    f_flag_reg;

  wire       [      5:0] in_index = up_index(s_in_row, s_in_col);
  integer                layer;

  // The conjugate of row 0 goes straight to column 0 of t, negated within
  // the rounding add as -rnd(x, 3) = (3 - x) >> 3. The negated value lies
  // in -2^20 + 1 to 2^20, so it is kept one bit wider than Tw.
  function signed [TAW:0] sat_in;
    input signed [21:0] value;
    input neg;
    begin
      if (!neg && value > 22'sd1048575) begin
        sat_in = 22'sd1048575;
      end else if (neg && value < -22'sd1048575) begin
        sat_in = -22'sd1048575;
      end else begin
        sat_in = value;
      end
    end
  endfunction

  // T~ into W
  wire signed [24:0] in_re_sum = {s_gram_data[23], s_gram_data[23:0]} + 25'sd4;
  wire signed [24:0] in_im_sum = {s_gram_data[47], s_gram_data[47:24]} + 25'sd4;
  wire signed [24:0] in_neg_sum = ~{s_gram_data[47], s_gram_data[47:24]} + 25'sd4;
  wire signed [TAW:0] in_re_wide = sat_in(in_re_sum[24:3], 1'b0);
  wire signed [TAW:0] in_im_wide = sat_in(in_im_sum[24:3], 1'b0);
  wire signed [TAW-1:0] in_re = in_re_wide[TAW-1:0];
  wire signed [TAW-1:0] in_im = in_im_wide[TAW-1:0];
  wire signed [TAW:0] in_im_neg = sat_in(in_neg_sum[24:3], 1'b1);
  wire unused_in = ^{in_re_sum[2:0], in_im_sum[2:0], in_neg_sum[2:0], in_re_wide[TAW],
                     in_im_wide[TAW]};

  always @(posedge clk) begin
    if (s_gram_fire) begin
      ta_re[in_index] <= in_re;
      ta_im[in_index] <= in_im;
    end
    if (s_var_fire) begin
      for (layer = 0; layer < NLMAX; layer = layer + 1) begin
        var_val[layer] <= s_var_data[16*layer+:16];
      end
    end
  end

  // ==========================================================================
  // Layer exponents
  // ==========================================================================
  wire [       `THM_NL*TAW-1:0] diag;
  wire [           `THM_NL-1:0] diag_valid;
  wire [        `THM_NL*PW-1:0] p_flat;
  wire [`THM_NL*`THM_LEXPW-1:0] layer_u;
  wire                          u_valid;

  genvar diag_layer;

  generate
    for (diag_layer = 0; diag_layer < NLMAX; diag_layer = diag_layer + 1) begin : g_diag
      assign diag[TAW*diag_layer+:TAW] = ta_re[up_index(diag_layer, diag_layer)];
      assign diag_valid[diag_layer]    = ta_valid_reg[up_index(diag_layer, diag_layer)];
      assign p_flat[PW*diag_layer+:PW] = p_val[diag_layer];
    end
  endgenerate

  thm_ldl_layer_exp #(
      .TAW(TAW),
      .PW (PW)
  ) u_layer_exp (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_clear     (s_handoff),
      .s_nl        (s_f_nl),
      .s_n0        (s_f_n0),
      .s_diag      (diag),
      .s_diag_valid(diag_valid),
      .s_p         (p_flat),
      .s_p_valid   (p_valid_reg),
      .m_u         (layer_u),
      .m_valid     (u_valid)
  );

  // q_ik = rnd(|v_ik|^2, 19 - 2 (u_i - u_k)), a shift of 3 to 35
  function [5:0] q_shift;
    input [`THM_LEXPW-1:0] u_row;
    input [`THM_LEXPW-1:0] u_col;
    begin
      q_shift = 6'd19 - {u_row[`THM_LEXPW-1], u_row, 1'b0} + {u_col[`THM_LEXPW-1], u_col, 1'b0};
    end
  endfunction

  // ==========================================================================
  // Operands
  // ==========================================================================
  // Operations of the tail program keep the defaults here, because the
  // operand choice takes theirs from the tail store.
  genvar lane;

  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_operand
      wire       [   3:0] kind = s_lane_kind[4*lane+:4];
      wire       [   2:0] row = s_lane_row[3*lane+:3];
      wire       [   2:0] cidx = s_lane_cidx[3*lane+:3];
      wire       [   2:0] beat = s_lane_beat[3*lane+:3];

      reg signed [WB-1:0] a_re;
      reg signed [WB-1:0] a_im;
      reg signed [WB-1:0] b_re;
      reg signed [WB-1:0] b_im;
      reg signed [IW-1:0] init_re;
      reg signed [IW-1:0] init_im;
      reg        [   1:0] init_scale;
      reg        [   5:0] shift;
      reg        [   1:0] mode;
      reg                 conj;
      reg                 re_only;
      reg                 neg;

      reg        [   4:0] ia;
      reg        [   4:0] ib;
      reg        [   4:0] ic;
      reg        [   5:0] iu;
      reg        [   2:0] term;

      always @(*) begin
        a_re       = {WB{1'b0}};
        a_im       = {WB{1'b0}};
        b_re       = {WB{1'b0}};
        b_im       = {WB{1'b0}};
        init_re    = {IW{1'b0}};
        init_im    = {IW{1'b0}};
        init_scale = INIT_PLAIN;
        shift      = 6'd0;
        mode       = MODE_REAL;
        conj       = 1'b1;
        re_only    = 1'b0;
        neg        = 1'b0;
        ia         = 5'd0;
        ib         = 5'd0;
        ic         = 5'd0;
        iu         = 6'd0;
        term       = 3'd0;
        case (kind)
          OP_P: begin
            a_re  = {{(WB - 24) {1'b0}}, s_f_n0};
            b_re  = {{(WB - 18) {1'b0}}, rs_val[row]};
            shift = 6'd7 + {2'b00, es_val[row][3:0]};
          end
          OP_D: begin
            ia = low_index(row, beat);
            iu = up_index(row, row);
            a_re = t_re[ia];
            a_im = t_im[ia];
            b_re = l_re[ia];
            b_im = l_im[ia];
            mode = MODE_CPLX;
            re_only = 1'b1;
            neg = 1'b1;
            init_re    = {{(IW - TAW) {ta_re[iu][TAW-1]}}, ta_re[iu]} + {{(IW - PW) {1'b0}}, p_val[row]};
            init_scale = INIT_W;
          end
          OP_T: begin
            ia         = low_index(row, beat);
            ib         = low_index(cidx, beat);
            iu         = up_index(cidx, row);
            a_re       = t_re[ia];
            a_im       = t_im[ia];
            b_re       = l_re[ib];
            b_im       = l_im[ib];
            mode       = MODE_CPLX;
            neg        = 1'b1;
            init_re    = {{(IW - TAW) {ta_re[iu][TAW-1]}}, ta_re[iu]};
            init_im    = -{{(IW - TAW) {ta_im[iu][TAW-1]}}, ta_im[iu]};
            init_scale = INIT_W;
          end
          OP_V: begin
            term       = cidx + beat + 3'd1;
            ia         = low_index(row, term);
            ib         = low_index(term, cidx);
            ic         = low_index(row, cidx);
            a_re       = l_re[ia];
            a_im       = l_im[ia];
            b_re       = v_re[ib];
            b_im       = v_im[ib];
            mode       = MODE_CPLX;
            conj       = 1'b0;
            neg        = 1'b1;
            init_re    = -{{(IW - WB) {l_re[ic][WB-1]}}, l_re[ic]};
            init_im    = -{{(IW - WB) {l_im[ic][WB-1]}}, l_im[ic]};
            init_scale = INIT_W;
          end
          OP_Q: begin
            ia      = low_index(row, cidx);
            a_re    = v_re[ia];
            a_im    = v_im[ia];
            b_re    = v_re[ia];
            b_im    = v_im[ia];
            mode    = MODE_CPLX;
            re_only = 1'b1;
            shift   = q_shift(layer_u[4*row+:4], layer_u[4*cidx+:4]);
          end
          OP_O: begin
            a_re    = {{(WB - OWNW) {own_val[row][OWNW-1]}}, own_val[row]};
            b_re    = {{(WB - 18) {1'b0}}, r_val[row]};
            shift   = e_val[row] - 6'd3;
            neg     = own_sel_reg[row];
            init_re = own_sel_reg[row] ? BETA_ONE : {IW{1'b0}};
          end
          OP_L: begin
            ia    = low_index(row, cidx);
            a_re  = t_re[ia];
            a_im  = t_im[ia];
            b_re  = {{(WB - 18) {1'b0}}, r_val[cidx]};
            mode  = MODE_SCALE;
            shift = (e_val[cidx] != 6'd0) ? (e_val[cidx] - 6'd1) : 6'd0;
          end
          default: ;
        endcase
      end

      assign m_a_re[WB*lane+:WB]     = a_re;
      assign m_a_im[WB*lane+:WB]     = a_im;
      assign m_b_re[WB*lane+:WB]     = b_re;
      assign m_b_im[WB*lane+:WB]     = b_im;
      assign m_init_re[IW*lane+:IW]  = init_re;
      assign m_init_im[IW*lane+:IW]  = init_im;
      assign m_init_scale[2*lane+:2] = init_scale;
      assign m_shift[6*lane+:6]      = shift;
      assign m_mode[2*lane+:2]       = mode;
      assign m_conj[lane]            = conj;
      assign m_re_only[lane]         = re_only;
      assign m_neg[lane]             = neg;
    end
  endgenerate

  // ==========================================================================
  // Write-back
  // ==========================================================================
  // Results arrive shifted to their binary point.
  `include "thm_ldl_sat.vh"

  // The own term saturates below, as beta does, and replaces its operand.
  function signed [OWNW-1:0] sat_own;
    input signed [ACCW-1:0] value;
    reg signed [BW-1:0] kept;
    begin
      if (value < -$signed({{(ACCW - BW) {1'b0}}, 1'b1, {(BW - 1) {1'b0}}})) begin
        kept = {1'b1, {(BW - 1) {1'b0}}};
      end else begin
        kept = value[BW-1:0];
      end
      sat_own = {{(OWNW - BW) {kept[BW-1]}}, kept};
    end
  endfunction

  function [PW-1:0] usat_p;
    input signed [ACCW-1:0] value;
    begin
      if (value > $signed({{(ACCW - PW) {1'b0}}, {PW{1'b1}}})) begin
        usat_p = {PW{1'b1}};
      end else begin
        usat_p = value[PW-1:0];
      end
    end
  endfunction

  // Column 0 of t is conj(T~) of row 0, and v(r, r-1) is -l(r, r-1). Both
  // are written directly rather than through a lane. v(r, r-1) is negated
  // from the stored l in the cycle after l, so that its add does not follow
  // the accumulator's in one cycle.
  wire       in_first_row = s_gram_fire & (s_in_row == 3'd0) & (s_in_col != 3'd0);
  wire [4:0] in_low = low_index(s_in_col, 3'd0);

  function signed [WB-1:0] neg_w;
    input signed [WB-1:0] value;
    begin
      if (value == {1'b1, {(WB - 1) {1'b0}}}) begin
        neg_w = {1'b0, {(WB - 1) {1'b1}}};
      end else begin
        neg_w = -value;
      end
    end
  endfunction

  wire [1:0] l_next = {
    s_done[1] && (s_tag1[9:6] == OP_L) && (s_tag1[5:3] == s_tag1[2:0] + 3'd1),
    s_done[0] && (s_tag0[9:6] == OP_L) && (s_tag0[5:3] == s_tag0[2:0] + 3'd1)
  };

  reg [1:0] vneg_reg;
  reg [4:0] vneg0_index_reg;
  reg [4:0] vneg1_index_reg;

  always @(posedge clk) begin
    if (!rst_n || s_handoff) begin
      vneg_reg <= 2'b00;
    end else begin
      vneg_reg <= l_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      vneg0_index_reg <= 5'd0;
      vneg1_index_reg <= 5'd0;
    end else begin
      vneg0_index_reg <= low_index(s_tag0[5:3], s_tag0[2:0]);
      vneg1_index_reg <= low_index(s_tag1[5:3], s_tag1[2:0]);
    end
  end

  wire [LOWS-1:0] vneg_set = (vneg_reg[0] ? (32'd1 << vneg0_index_reg) : 32'd0) |
      (vneg_reg[1] ? (32'd1 << vneg1_index_reg) : 32'd0);
  wire [NLMAX-1:0] o_set = ((s_done[0] && (s_tag0[9:6] == OP_O)) ? (8'd1 << s_tag0[5:3]) : 8'd0) |
      ((s_done[1] && (s_tag1[9:6] == OP_O)) ? (8'd1 << s_tag1[5:3]) : 8'd0);

  task store_result;
    input [TAGW-1:0] tag;
    input signed [ACCW-1:0] re;
    input signed [ACCW-1:0] im;
    begin
      case (tag[9:6])
        OP_P:    p_val[tag[5:3]] <= usat_p(re);
        OP_T: begin
          t_re[low_index(tag[5:3], tag[2:0])] <= sat_w(re);
          t_im[low_index(tag[5:3], tag[2:0])] <= sat_w(im);
        end
        OP_V: begin
          v_re[low_index(tag[5:3], tag[2:0])] <= sat_w(re);
          v_im[low_index(tag[5:3], tag[2:0])] <= sat_w(im);
        end
        OP_L: begin
          l_re[low_index(tag[5:3], tag[2:0])] <= sat_w(re);
          l_im[low_index(tag[5:3], tag[2:0])] <= sat_w(im);
        end
        OP_Q:    q_val[low_index(tag[5:3], tag[2:0])] <= re[QW-1:0];
        default: ;
      endcase
    end
  endtask

  integer u;

  // N0~ in W for the first pass
  wire [24:0] n0_sum = {1'b0, s_gram_n0} + 25'd4;
  wire [21:0] n0_w = n0_sum[24:3];
  wire unused_n0 = ^n0_sum[2:0];

  always @(posedge clk) begin
    if (s_first_start) begin
      for (u = 0; u < NLMAX; u = u + 1) begin
        p_val[u] <= {{(PW - 22) {1'b0}}, n0_w};
      end
    end
    if (in_first_row) begin
      t_re[in_low] <= {{(WB - TAW) {in_re[TAW-1]}}, in_re};
      t_im[in_low] <= {{(WB - TAW - 1) {in_im_neg[TAW]}}, in_im_neg};
    end
    if (vneg_reg[0]) begin
      v_re[vneg0_index_reg] <= neg_w(l_re[vneg0_index_reg]);
      v_im[vneg0_index_reg] <= neg_w(l_im[vneg0_index_reg]);
    end
    if (vneg_reg[1]) begin
      v_re[vneg1_index_reg] <= neg_w(l_re[vneg1_index_reg]);
      v_im[vneg1_index_reg] <= neg_w(l_im[vneg1_index_reg]);
    end
    if (s_done[0]) begin
      store_result(s_tag0, s_re0, s_im0);
    end
    if (s_done[1]) begin
      store_result(s_tag1, s_re1, s_im1);
    end
  end

  // ==========================================================================
  // Reciprocal results
  // ==========================================================================
  wire [NLMAX-1:0] recip_mask = s_recip_valid ? (8'd1 << s_recip_layer) : 8'd0;

  always @(posedge clk) begin
    if (s_recip_valid) begin
      case (s_recip_kind)
        RQ_D: begin
          r_val[s_recip_layer] <= s_recip_r;
          e_val[s_recip_layer] <= s_recip_e;
        end
        RQ_SIG: begin
          rs_val[s_recip_layer] <= s_recip_r;
          es_val[s_recip_layer] <= s_recip_e;
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Factor valid bits and flag
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n || s_handoff) begin
      ta_valid_reg <= {UPS{1'b0}};
      p_valid_reg  <= {NLMAX{1'b0}};
      r_valid_reg  <= {NLMAX{1'b0}};
      t_valid_reg  <= {LOWS{1'b0}};
      l_valid_reg  <= {LOWS{1'b0}};
      v_valid_reg  <= {LOWS{1'b0}};
      q_valid_reg  <= {LOWS{1'b0}};
      o_valid_reg  <= {NLMAX{1'b0}};
      f_flag_reg   <= 1'b0;
    end else begin
      if (s_gram_fire) begin
        ta_valid_reg[in_index] <= 1'b1;
      end
      if (s_first_start) begin
        p_valid_reg <= {NLMAX{1'b1}};
      end else begin
        p_valid_reg <= p_valid_reg | s_p_set;
      end
      t_valid_reg <= t_valid_reg | s_t_set | (in_first_row ? (32'd1 << in_low) : 32'd0);
      l_valid_reg <= l_valid_reg | s_l_set;
      v_valid_reg <= v_valid_reg | s_v_set | vneg_set;
      q_valid_reg <= q_valid_reg | s_q_set;
      o_valid_reg <= o_valid_reg | o_set;
      if (s_recip_valid && s_recip_kind == RQ_D) begin
        r_valid_reg <= r_valid_reg | recip_mask;
      end
      if (s_f_flag) begin
        f_flag_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || s_prior_done) begin
      rs_valid_reg <= {NLMAX{1'b0}};
    end else if (s_recip_valid && s_recip_kind == RQ_SIG) begin
      rs_valid_reg <= rs_valid_reg | recip_mask;
    end
  end

  wire [LOWS-1:0] f_low_mask = low_mask(s_f_nl);
  wire [NLMAX-1:0] f_layer_mask = layer_bits(s_f_nl);

  // ==========================================================================
  // Own term operand and emin
  // ==========================================================================
  // The own term of beta takes p_k where 2 p_k <= d_k and d_k - p_k
  // otherwise. The choice is made in the cycle after the pivot is written.
  wire [1:0] pivot_done = {s_done[1] && (s_tag1[9:6] == OP_D), s_done[0] && (s_tag0[9:6] == OP_D)};
  reg own_new_reg;
  reg [2:0] own_layer_reg;
  reg signed [WB-1:0] own_pivot_reg;

  wire [PW-1:0] own_prior = p_val[own_layer_reg];
  wire [OWNW-1:0] own_diff = own_pivot_reg[OWNW-1:0] - {{(OWNW - PW) {1'b0}}, own_prior};
  wire own_small = $signed({{(WB - PW - 1) {1'b0}}, own_prior, 1'b0}) <= own_pivot_reg;

  always @(posedge clk) begin
    if (!rst_n || s_handoff) begin
      own_new_reg <= 1'b0;
    end else begin
      own_new_reg <= |pivot_done;
    end
  end

  always @(posedge clk) begin
    if (pivot_done[1]) begin
      own_layer_reg <= s_tag1[5:3];
      own_pivot_reg <= sat_w(s_re1);
    end else if (pivot_done[0]) begin
      own_layer_reg <= s_tag0[5:3];
      own_pivot_reg <= sat_w(s_re0);
    end
    if (own_new_reg) begin
      own_sel_reg[own_layer_reg] <= own_small;
      own_val[own_layer_reg] <= own_small ? {{(OWNW - PW) {1'b0}}, own_prior} : own_diff;
    end
    if (s_done[0] && (s_tag0[9:6] == OP_O)) begin
      own_val[s_tag0[5:3]] <= sat_own(s_re0);
    end
    if (s_done[1] && (s_tag1[9:6] == OP_O)) begin
      own_val[s_tag1[5:3]] <= sat_own(s_re1);
    end
  end

  // emin = min of e'_k = e_k + 2 u_k. It settles a cycle after the last
  // pivot reciprocal or u, which the hand-off waits for.
  reg     [5:0] emin_next;
  reg     [5:0] balanced;
  reg           emin_done_reg;
  integer       pivot_layer;

  always @(*) begin
    emin_next = 6'h3f;
    balanced  = 6'd0;
    for (pivot_layer = 0; pivot_layer < NLMAX; pivot_layer = pivot_layer + 1) begin
      balanced = e_val[pivot_layer] + {layer_u[4*pivot_layer+3], layer_u[4*pivot_layer+:4], 1'b0};
      if (u_valid && r_valid_reg[pivot_layer] && (pivot_layer < s_f_nl) && (balanced < emin_next)) begin
        emin_next = balanced;
      end
    end
  end

  always @(posedge clk) begin
    emin_reg <= emin_next;
  end

  always @(posedge clk) begin
    if (!rst_n || s_handoff) begin
      emin_done_reg <= 1'b0;
    end else begin
      emin_done_reg <= u_valid && ((r_valid_reg & f_layer_mask) == f_layer_mask);
    end
  end

  assign m_f_results = ((l_valid_reg & f_low_mask) == f_low_mask) && emin_done_reg &&
      ((o_valid_reg & f_layer_mask) == f_layer_mask);

  // ==========================================================================
  // Read ports
  // ==========================================================================
  genvar entry;

  generate
    for (entry = 0; entry < NLMAX; entry = entry + 1) begin : g_layer_out
      assign m_p[PW*entry+:PW] = p_val[entry];
      assign m_r[18*entry+:18] = r_val[entry];
      assign m_e[6*entry+:6] = e_val[entry];
      assign m_own[BW*entry+:BW] = own_val[entry][BW-1:0];
    end
    for (entry = 0; entry < LOWS; entry = entry + 1) begin : g_low_out
      assign m_q[QW*entry+:QW] = q_val[entry];
    end
  endgenerate

  assign m_var_pick = var_val[s_pick_layer];

  assign m_fw_l_re  = l_re[s_fw_low];
  assign m_fw_l_im  = l_im[s_fw_low];
  assign m_fw_ta_re = ta_re[s_fw_up];
  assign m_fw_ta_im = ta_im[s_fw_up];

  assign m_emin     = emin_reg;
  assign m_u        = layer_u;
  assign m_u_valid  = u_valid;
  assign m_q_valid  = q_valid_reg;
  assign m_f_flag   = f_flag_reg;

  assign m_ta_valid = ta_valid_reg;
  assign m_rs_valid = rs_valid_reg;
  assign m_p_valid  = p_valid_reg;
  assign m_r_valid  = r_valid_reg;
  assign m_t_valid  = t_valid_reg;
  assign m_l_valid  = l_valid_reg;
  assign m_v_valid  = v_valid_reg;

endmodule
