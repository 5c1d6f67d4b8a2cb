// ============================================================================
// thm_dmp_term.v : demapper per-layer terms and symbol scaling
// ============================================================================
`include "thm_defs.vh"

module thm_dmp_term (
    input  wire                                    clk,
    input  wire                                    rst_n,
    // Issue
    input  wire                                    prep_issue,
    input  wire                                    prep_upper,
    input  wire                                    run_issue,
    input  wire                                    half,
    input  wire                                    pass,
    input  wire                                    flag,
    input  wire                                    task_last,
    input  wire [                  `THM_LLRCW-1:0] group_cnt,
    input  wire [              `THM_DMP_SLOTS-1:0] slot_used,
    input  wire [    `THM_DMP_SLOTS*`THM_QMCW-1:0] slot_qm,
    input  wire [`THM_DMP_SLOTS*`THM_DMP_PREW-1:0] slot_pre,
    // Token fields and operands
    input  wire [                    `THM_NLW-1:0] tok_nl,
    input  wire [                    `THM_QMW-1:0] tok_qm,
    input  wire [          `THM_NL*`THM_SINRW-1:0] tok_sinrm,
    input  wire [         `THM_NL*`THM_SINREW-1:0] tok_sinre,
    input  wire [                    `THM_REW-1:0] s_x_data,
    input  wire [                  `THM_LLRDW-1:0] up_win,
    // Precoder products
    input  wire                                    prep_quiet,
    input  wire                                    prec_issue,
    input  wire [              `THM_DMP_OPASW-1:0] prec_opa,
    input  wire [              `THM_DMP_OPBSW-1:0] prec_opb,
    input  wire [               `THM_DMP_SHSW-1:0] prec_shift,
    input  wire [              `THM_DMP_LANES-1:0] prec_lanes,
    output wire [             `THM_DMP_PRODSW-1:0] s3_exact,
    // Stage 4
    output wire                                    s4_valid,
    output wire                                    s4_prep,
    output wire [              `THM_DMP_SLOTS-1:0] s4_used,
    output wire [`THM_DMP_SLOTS*`THM_DMP_SYMW-1:0] s4_p,
    output wire [    `THM_DMP_SLOTS*`THM_QMCW-1:0] s4_qm,
    output wire [  `THM_DMP_SLOTS*`THM_DMP_GW-1:0] s4_pow,
    output wire [ `THM_DMP_SLOTS*`THM_SYMLLRW-1:0] s4_pri,
    output wire [`THM_DMP_SLOTS*`THM_DMP_PREW-1:0] s4_pre,
    output wire [                  `THM_LLRCW-1:0] s4_cnt,
    output wire                                    s4_last,
    output wire                                    s4_flag,
    output reg  [               `THM_DMP_MULW-1:0] m_perf_mul
);

  // SINR limit of the per-layer terms
  localparam signed [`THM_SINREW-1:0] EXP_MAX = 8'sd12;
  localparam [`THM_SINRW-1:0] MANT_MAX = 16'hffff;

  // Modulation constants
  function [19:0] amp_const;
    input [1:0] qm;
    begin
      case (qm)
        2'd0:    amp_const = 20'd46341;
        2'd1:    amp_const = 20'd20724;
        2'd2:    amp_const = 20'd10112;
        default: amp_const = 20'd5026;
      endcase
    end
  endfunction

  function [19:0] pow_const;
    input [1:0] qm;
    begin
      case (qm)
        2'd0:    pow_const = 20'd524288;
        2'd1:    pow_const = 20'd104858;
        2'd2:    pow_const = 20'd24966;
        default: pow_const = 20'd6168;
      endcase
    end
  endfunction

  // Right shift of a product, capped where every result is already zero
  function [5:0] cap_shift;
    input signed [9:0] value;
    begin
      if (value > 10'sd40) begin
        cap_shift = 6'd40;
      end else begin
        cap_shift = value[5:0];
      end
    end
  endfunction

  function [1:0] count4_low;
    input [3:0] bits;
    begin
      count4_low = {1'b0, bits[0]} + {1'b0, bits[1]} + {1'b0, bits[2]} + {1'b0, bits[3]};
    end
  endfunction

  function [2:0] count4;
    input [3:0] bits;
    begin
      count4 = (bits == 4'hf) ? 3'd4 : {1'b0, count4_low(bits)};
    end
  endfunction

  function [3:0] count8;
    input [7:0] bits;
    begin
      count8 = {1'b0, count4(bits[3:0])} + {1'b0, count4(bits[7:4])};
    end
  endfunction

  reg        [  5:0] psh_reg      [0:7];
  reg        [ 17:0] amp_reg      [0:7];
  reg        [ 23:0] pow_reg      [0:7];

  // --------------------------------------------------------------------------
  // Stage 1, operands (per-layer terms or x)
  // --------------------------------------------------------------------------
  reg                s1_v_reg;
  reg                s1_prep_reg;
  reg                s1_half_reg;
  reg        [  3:0] s1_used_reg;
  reg        [ 20:0] s1_opa_reg   [0:7];
  reg        [ 16:0] s1_opb_reg   [0:7];
  reg        [  5:0] s1_sh_reg    [0:7];
  reg        [  1:0] s1_qm_reg    [0:3];
  reg        [ 23:0] s1_pow_reg   [0:3];
  reg        [  4:0] s1_pre_reg   [0:3];
  reg        [255:0] s1_win_reg;
  reg        [  5:0] s1_cnt_reg;
  reg                s1_last_reg;
  reg                s1_flag_reg;
  reg                s1_quiet_reg;
  reg                s1_prec_reg;
  reg        [  7:0] s1_lanes_reg;

  // Operand selection
  reg        [  3:0] used1;
  reg        [ 20:0] opa1         [0:7];
  reg        [ 16:0] opb1         [0:7];
  reg        [  5:0] sh1          [0:7];
  reg        [  5:0] psh1         [0:3];
  reg        [  2:0] layer1;
  reg        [  1:0] code1;
  reg        [ 15:0] mant1;
  reg signed [  7:0] exp1;
  reg signed [  7:0] expc1;
  reg                over1;
  reg        [ 15:0] mantc1;
  reg        [ 15:0] x_i1;
  reg        [ 15:0] x_q1;
  integer            k1;

  always @(*) begin
    for (k1 = 0; k1 < 4; k1 = k1 + 1) begin
      if (prep_issue) begin
        layer1 = {prep_upper, k1[1:0]};
      end else begin
        layer1 = {half, k1[1:0]};
      end
      code1    = tok_qm[{layer1, 1'b0}+:2];
      mant1    = tok_sinrm[{layer1, 4'b0000}+:16];
      exp1     = tok_sinre[{layer1, 3'b000}+:8];
      over1    = (exp1 > EXP_MAX);
      expc1    = over1 ? EXP_MAX : exp1;
      mantc1   = (over1 && (mant1 != 16'd0)) ? MANT_MAX : mant1;
      x_i1     = s_x_data[{layer1, 5'd0}+:16];
      x_q1     = s_x_data[{layer1, 5'd16}+:16];
      psh1[k1] = cap_shift(10'sd18 - {{2{expc1[7]}}, expc1});
      if (prep_issue) begin
        used1[k1]    = ({1'b0, layer1} < tok_nl);
        opa1[2*k1]   = {1'b0, amp_const(code1)};
        opa1[2*k1+1] = {1'b0, pow_const(code1)};
        opb1[2*k1]   = {1'b0, mantc1};
        opb1[2*k1+1] = {1'b0, mantc1};
        sh1[2*k1]    = 6'd14;
        sh1[2*k1+1]  = cap_shift(10'sd23 - {{2{expc1[7]}}, expc1});
      end else begin
        used1[k1]    = slot_used[k1];
        opa1[2*k1]   = {3'd0, amp_reg[layer1]};
        opa1[2*k1+1] = {3'd0, amp_reg[layer1]};
        opb1[2*k1]   = {x_i1[15], x_i1};
        opb1[2*k1+1] = {x_q1[15], x_q1};
        sh1[2*k1]    = psh_reg[layer1];
        sh1[2*k1+1]  = psh_reg[layer1];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_v_reg    <= 1'b0;
      s1_prec_reg <= 1'b0;
    end else begin
      s1_v_reg    <= prep_issue || run_issue;
      s1_prec_reg <= prec_issue;
    end
  end

  always @(posedge clk) begin
    s1_prep_reg  <= prep_issue;
    s1_half_reg  <= prep_issue ? prep_upper : half;
    s1_used_reg  <= used1;
    s1_win_reg   <= pass ? up_win : 256'd0;
    s1_cnt_reg   <= group_cnt;
    s1_last_reg  <= task_last;
    s1_flag_reg  <= flag;
    s1_quiet_reg <= prep_issue && prep_quiet;
    s1_lanes_reg <= prec_lanes;
    // Precoder operands take the multipliers in cycles without a group
    for (k1 = 0; k1 < 8; k1 = k1 + 1) begin
      if (prec_issue) begin
        s1_opa_reg[k1] <= {3'd0, prec_opa[`THM_DMP_OPAW*k1+:`THM_DMP_OPAW]};
        s1_opb_reg[k1] <= {
          prec_opb[`THM_DMP_OPBW*k1+`THM_DMP_OPBW-1], prec_opb[`THM_DMP_OPBW*k1+:`THM_DMP_OPBW]
        };
        s1_sh_reg[k1] <= prec_shift[`THM_DMP_SHW*k1+:`THM_DMP_SHW];
      end else begin
        s1_opa_reg[k1] <= opa1[k1];
        s1_opb_reg[k1] <= opb1[k1];
        s1_sh_reg[k1]  <= sh1[k1];
      end
    end
    for (k1 = 0; k1 < 4; k1 = k1 + 1) begin
      s1_qm_reg[k1]  <= slot_qm[2*k1+:2];
      s1_pow_reg[k1] <= pow_reg[{half, k1[1:0]}];
      s1_pre_reg[k1] <= slot_pre[5*k1+:5];
    end
  end

  // Shift of p per layer, written while the per-layer terms are formed
  integer kp;

  always @(posedge clk) begin
    if (prep_issue) begin
      for (kp = 0; kp < 4; kp = kp + 1) begin
        psh_reg[{prep_upper, kp[1:0]}] <= psh1[kp];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2, products
  // --------------------------------------------------------------------------
  reg               s2_v_reg;
  reg               s2_prep_reg;
  reg               s2_half_reg;
  reg        [ 3:0] s2_used_reg;
  reg signed [29:0] s2_high_reg    [0:7];
  reg signed [29:0] s2_low_reg     [0:7];
  reg        [ 5:0] s2_half_pos_reg[0:7];
  reg        [ 1:0] s2_qm_reg      [0:3];
  reg        [23:0] s2_pow_reg     [0:3];
  reg        [ 4:0] s2_pre_reg     [0:3];
  reg        [63:0] s2_pri_reg     [0:3];
  reg        [ 5:0] s2_cnt_reg;
  reg               s2_last_reg;
  reg               s2_flag_reg;
  integer           k2;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_v_reg <= 1'b0;
    end else begin
      s2_v_reg <= s1_v_reg;
    end
  end

  // Zeros above the window keep every offset inside the vector
  wire [511:0] win_ext = {256'd0, s1_win_reg};

  always @(posedge clk) begin
    s2_prep_reg <= s1_prep_reg;
    s2_half_reg <= s1_half_reg;
    s2_used_reg <= s1_used_reg;
    s2_cnt_reg  <= s1_cnt_reg;
    s2_last_reg <= s1_last_reg;
    s2_flag_reg <= s1_flag_reg;
    for (k2 = 0; k2 < 8; k2 = k2 + 1) begin
      s2_high_reg[k2] <= $signed(s1_opa_reg[k2]) * $signed(s1_opb_reg[k2][16:8]);
      s2_low_reg[k2] <= $signed(s1_opa_reg[k2]) * $signed({1'b0, s1_opb_reg[k2][7:0]});
      s2_half_pos_reg[k2] <= s1_sh_reg[k2] - 6'd1;
    end
    for (k2 = 0; k2 < 4; k2 = k2 + 1) begin
      s2_qm_reg[k2]  <= s1_qm_reg[k2];
      s2_pow_reg[k2] <= s1_pow_reg[k2];
      s2_pre_reg[k2] <= s1_pre_reg[k2];
      s2_pri_reg[k2] <= win_ext[{1'b0, s1_pre_reg[k2], 3'b000}+:64];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3, product sum
  // --------------------------------------------------------------------------
  reg               s3_v_reg;
  reg               s3_prep_reg;
  reg               s3_half_reg;
  reg        [ 3:0] s3_used_reg;
  reg signed [39:0] s3_sum_reg     [0:7];
  reg        [ 5:0] s3_half_pos_reg[0:7];
  reg        [ 1:0] s3_qm_reg      [0:3];
  reg        [23:0] s3_pow_reg     [0:3];
  reg        [ 4:0] s3_pre_reg     [0:3];
  reg        [63:0] s3_pri_reg     [0:3];
  reg        [ 5:0] s3_cnt_reg;
  reg               s3_last_reg;
  reg               s3_flag_reg;
  integer           k3;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_v_reg <= 1'b0;
    end else begin
      s3_v_reg <= s2_v_reg;
    end
  end

  always @(posedge clk) begin
    s3_prep_reg <= s2_prep_reg;
    s3_half_reg <= s2_half_reg;
    s3_used_reg <= s2_used_reg;
    s3_cnt_reg  <= s2_cnt_reg;
    s3_last_reg <= s2_last_reg;
    s3_flag_reg <= s2_flag_reg;
    for (k3 = 0; k3 < 8; k3 = k3 + 1) begin
      s3_sum_reg[k3] <= ({{10{s2_high_reg[k3][29]}}, s2_high_reg[k3]} <<< 8)
                        + {{10{s2_low_reg[k3][29]}}, s2_low_reg[k3]};
      s3_half_pos_reg[k3] <= s2_half_pos_reg[k3];
    end
    for (k3 = 0; k3 < 4; k3 = k3 + 1) begin
      s3_qm_reg[k3]  <= s2_qm_reg[k3];
      s3_pow_reg[k3] <= s2_pow_reg[k3];
      s3_pre_reg[k3] <= s2_pre_reg[k3];
      s3_pri_reg[k3] <= s2_pri_reg[k3];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4, rounding shift
  // --------------------------------------------------------------------------
  reg               s4_v_reg;
  reg               s4_prep_reg;
  reg               s4_half_reg;
  reg        [ 3:0] s4_used_reg;
  reg        [27:0] s4_p_reg    [0:7];
  reg        [ 1:0] s4_qm_reg   [0:3];
  reg        [23:0] s4_pow_reg  [0:3];
  reg        [ 4:0] s4_pre_reg  [0:3];
  reg        [63:0] s4_pri_reg  [0:3];
  reg        [ 5:0] s4_cnt_reg;
  reg               s4_last_reg;
  reg               s4_flag_reg;
  integer           k4;
  reg signed [39:0] shifted4;
  // The bits above the 28 kept are not used because p has at most 28 bits
  // and a and g fewer.
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [39:0] rounded4    [0:7];
  /* verilator lint_on UNUSEDSIGNAL */

  // Shift to the half LSB, add it, then drop it
  always @(*) begin
    for (k4 = 0; k4 < 8; k4 = k4 + 1) begin
      shifted4     = s3_sum_reg[k4] >>> s3_half_pos_reg[k4];
      rounded4[k4] = (shifted4 + 40'sd1) >>> 1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_v_reg <= 1'b0;
    end else begin
      s4_v_reg <= s3_v_reg;
    end
  end

  always @(posedge clk) begin
    s4_prep_reg <= s3_prep_reg;
    s4_half_reg <= s3_half_reg;
    s4_used_reg <= s3_used_reg;
    s4_cnt_reg  <= s3_cnt_reg;
    s4_last_reg <= s3_last_reg;
    s4_flag_reg <= s3_flag_reg;
    for (k4 = 0; k4 < 8; k4 = k4 + 1) begin
      s4_p_reg[k4] <= rounded4[k4][27:0];
    end
    for (k4 = 0; k4 < 4; k4 = k4 + 1) begin
      s4_qm_reg[k4]  <= s3_qm_reg[k4];
      s4_pow_reg[k4] <= s3_pow_reg[k4];
      s4_pre_reg[k4] <= s3_pre_reg[k4];
      s4_pri_reg[k4] <= s3_pri_reg[k4];
    end
  end

  // Per-layer terms land here
  integer ka;

  always @(posedge clk) begin
    if (s4_v_reg && s4_prep_reg) begin
      for (ka = 0; ka < 4; ka = ka + 1) begin
        amp_reg[{s4_half_reg, ka[1:0]}] <= s4_p_reg[2*ka][17:0];
        pow_reg[{s4_half_reg, ka[1:0]}] <= s4_p_reg[2*ka+1][23:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Multiplier activity
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      m_perf_mul <= 4'd0;
    end else if (s1_prec_reg) begin
      m_perf_mul <= count8(s1_lanes_reg);
    end else if (s1_v_reg && (s1_prep_reg ? !s1_quiet_reg : !s1_flag_reg)) begin
      m_perf_mul <= {count4(s1_used_reg), 1'b0};
    end else begin
      m_perf_mul <= 4'd0;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4 outputs
  // --------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_p
      assign s4_p[28*lane+:28] = s4_p_reg[lane];
      assign s3_exact[`THM_DMP_PRODW*lane+:`THM_DMP_PRODW] = s3_sum_reg[lane][`THM_DMP_PRODW-1:0];
    end
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_slot
      assign s4_qm[2*lane+:2] = s4_qm_reg[lane];
      assign s4_pow[24*lane+:24] = s4_pow_reg[lane];
      assign s4_pri[64*lane+:64] = s4_pri_reg[lane];
      assign s4_pre[5*lane+:5] = s4_pre_reg[lane];
    end
  endgenerate

  assign s4_valid = s4_v_reg;
  assign s4_prep  = s4_prep_reg;
  assign s4_used  = s4_used_reg;
  assign s4_cnt   = s4_cnt_reg;
  assign s4_last  = s4_last_reg;
  assign s4_flag  = s4_flag_reg;

endmodule
