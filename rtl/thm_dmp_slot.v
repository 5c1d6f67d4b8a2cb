// ============================================================================
// thm_dmp_slot.v : max-log search for one layer symbol
// ============================================================================
`include "thm_defs.vh"

module thm_dmp_slot (
    input  wire                     clk,
    input  wire [    `THM_QMCW-1:0] s_qm,
    input  wire [ `THM_DMP_AXW-1:0] s_p_i,
    input  wire [ `THM_DMP_AXW-1:0] s_p_q,
    input  wire [  `THM_DMP_GW-1:0] s_g,
    input  wire [ `THM_SYMLLRW-1:0] s_pri,
    output reg  [ `THM_SYMLLRW-1:0] m_llr,
    output reg  [`THM_DMP_SATW-1:0] m_sat
);

  localparam MW = 30;
  localparam EW = 31;
  localparam signed [MW-1:0] NEG = {1'b1, {(MW - 1) {1'b0}}};

  // Magnitude index (n - 1) / 2 of code (c1, c2, c3) per modulation
  function [2:0] level_index;
    input [1:0] qm;
    input [2:0] code;
    begin
      case (qm)
        2'd0: level_index = 3'd0;
        2'd1: level_index = code[2] ? 3'd1 : 3'd0;
        2'd2:
        case (code[2:1])
          2'b00:   level_index = 3'd1;
          2'b01:   level_index = 3'd0;
          2'b10:   level_index = 3'd2;
          default: level_index = 3'd3;
        endcase
        default:
        case (code)
          3'b000:  level_index = 3'd2;
          3'b001:  level_index = 3'd3;
          3'b010:  level_index = 3'd1;
          3'b011:  level_index = 3'd0;
          3'b100:  level_index = 3'd5;
          3'b101:  level_index = 3'd4;
          3'b110:  level_index = 3'd6;
          default: level_index = 3'd7;
        endcase
      endcase
    end
  endfunction

  function code_used;
    input [1:0] qm;
    input [2:0] code;
    begin
      case (qm)
        2'd0:    code_used = (code == 3'b000);
        2'd1:    code_used = (code[1:0] == 2'b00);
        2'd2:    code_used = (code[0] == 1'b0);
        default: code_used = 1'b1;
      endcase
    end
  endfunction

  function signed [MW-1:0] max2;
    input signed [MW-1:0] a;
    input signed [MW-1:0] b;
    begin
      max2 = (a > b) ? a : b;
    end
  endfunction

  // Posterior minus own prior, rounded from 2^-12 to 1/4 units
  function signed [EW-11:0] extrinsic;
    input signed [MW-1:0] best0;
    input signed [MW-1:0] best1;
    input signed [7:0] prior;
    reg signed [EW-1:0] a;
    reg signed [EW-1:0] b;
    reg signed [EW-1:0] c;
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [EW-1:0] e;  // ten bits below the output LSB dropped
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      a = {best0[MW-1], best0};
      b = {best1[MW-1], best1};
      c = {{(EW - 8) {prior[7]}}, prior};
      e = a - b - (c <<< 10) + 512;
      extrinsic = e[EW-1:10];
    end
  endfunction

  // Modulation pipe
  reg [1:0] qm1_reg;
  reg [1:0] qm2_reg;
  reg [1:0] qm3_reg;
  reg [1:0] qm4_reg;
  reg [1:0] qm5_reg;

  always @(posedge clk) begin
    qm1_reg <= s_qm;
    qm2_reg <= qm1_reg;
    qm3_reg <= qm2_reg;
    qm4_reg <= qm3_reg;
    qm5_reg <= qm4_reg;
  end

  // --------------------------------------------------------------------------
  // Level multiples of g, shared by both axes
  // --------------------------------------------------------------------------
  wire signed [MW-1:0] g = {{(MW - 24) {1'b0}}, s_g};
  wire signed [MW-1:0] mg                            [0:7];
  reg signed  [MW-1:0] mgs_reg                       [0:7];
  reg         [   7:0] used_reg;
  integer              kg;

  assign mg[0] = g;
  assign mg[1] = (g <<< 3) + g;
  assign mg[2] = (g <<< 4) + (g <<< 3) + g;
  assign mg[3] = (g <<< 5) + (g <<< 4) + g;
  assign mg[4] = (g <<< 6) + (g <<< 4) + g;
  assign mg[5] = (g <<< 7) - (g <<< 3) + g;
  assign mg[6] = (g <<< 7) + (g <<< 5) + (g <<< 3) + g;
  assign mg[7] = (g <<< 8) - (g <<< 5) + g;

  // Stage 1 picks the level of each code (c1 c2 c3) right after the sums
  always @(posedge clk) begin
    for (kg = 0; kg < 8; kg = kg + 1) begin
      mgs_reg[kg]  <= mg[level_index(s_qm, kg[2:0])];
      used_reg[kg] <= code_used(s_qm, kg[2:0]);
    end
  end

  // --------------------------------------------------------------------------
  // Both axes
  // --------------------------------------------------------------------------
  genvar ax;
  generate
    for (ax = 0; ax < 2; ax = ax + 1) begin : g_axis

      // Axis inputs, unused prior bits cleared
      wire signed [  27:0] p = (ax == 0) ? s_p_i : s_p_q;
      wire signed [   7:0] pri0 = s_pri[8*ax+7:8*ax];
      wire signed [   7:0] pri1 = (s_qm >= 2'd1) ? s_pri[8*ax+23:8*ax+16] : 8'sd0;
      wire signed [   7:0] pri2 = (s_qm >= 2'd2) ? s_pri[8*ax+39:8*ax+32] : 8'sd0;
      wire signed [   7:0] pri3 = (s_qm == 2'd3) ? s_pri[8*ax+55:8*ax+48] : 8'sd0;
      wire signed [MW-1:0] pw = {{(MW - 28) {p[27]}}, p};

      // Stage 1, level multiples of p and prior pair sums
      wire signed [MW-1:0] mp                                                     [0:7];
      reg signed  [MW-1:0] lin_reg                                                [0:7];
      reg signed  [   8:0] sum01_reg;
      reg signed  [   8:0] dif01_reg;
      reg signed  [   8:0] sum23_reg;
      reg signed  [   8:0] dif23_reg;
      reg signed  [   7:0] pri1_reg                                               [0:3];
      integer              k1;

      assign mp[0] = pw;
      assign mp[1] = (pw <<< 1) + pw;
      assign mp[2] = (pw <<< 2) + pw;
      assign mp[3] = (pw <<< 3) - pw;
      assign mp[4] = (pw <<< 3) + pw;
      assign mp[5] = (pw <<< 3) + (pw <<< 1) + pw;
      assign mp[6] = (pw <<< 3) + (pw <<< 2) + pw;
      assign mp[7] = (pw <<< 4) - pw;

      always @(posedge clk) begin
        for (k1 = 0; k1 < 8; k1 = k1 + 1) begin
          lin_reg[k1] <= mp[level_index(s_qm, k1[2:0])] <<< 1;
        end
        sum01_reg   <= pri0 + pri1;
        dif01_reg   <= pri0 - pri1;
        sum23_reg   <= pri2 + pri3;
        dif23_reg   <= pri2 - pri3;
        pri1_reg[0] <= pri0;
        pri1_reg[1] <= pri1;
        pri1_reg[2] <= pri2;
        pri1_reg[3] <= pri3;
      end

      // Stage 2, metric of every code, index 8 c0 + 4 c1 + 2 c2 + c3
      reg signed [MW-1:0] leaf_reg[0:15];
      reg signed [   7:0] pri2_reg[0:3];
      wire signed [9:0] sum01 = {sum01_reg[8], sum01_reg};
      wire signed [9:0] dif01 = {dif01_reg[8], dif01_reg};
      wire signed [9:0] sum23 = {sum23_reg[8], sum23_reg};
      wire signed [9:0] dif23 = {dif23_reg[8], dif23_reg};

      genvar cd;
      for (cd = 0; cd < 16; cd = cd + 1) begin : g_leaf
        localparam [3:0] CODE = cd;
        wire signed [9:0] pair01 = (CODE[3] == CODE[2]) ? (CODE[3] ? -sum01 : sum01) : (CODE[3] ? -dif01 : dif01);
        wire signed [9:0] pair23 = (CODE[1] == CODE[0]) ? (CODE[1] ? -sum23 : sum23) : (CODE[1] ? -dif23 : dif23);
        wire signed [MW-1:0] prior = {{(MW - 10) {pair01[9]}}, pair01} + {{(MW - 10) {pair23[9]}}, pair23};

        always @(posedge clk) begin
          // No negation sits ahead of the sum, as the level's sign is fixed per code
          if (!used_reg[CODE[2:0]]) begin
            leaf_reg[cd] <= NEG;
          end else if (CODE[3]) begin
            leaf_reg[cd] <= (prior <<< 9) - mgs_reg[CODE[2:0]] - lin_reg[CODE[2:0]];
          end else begin
            leaf_reg[cd] <= (prior <<< 9) - mgs_reg[CODE[2:0]] + lin_reg[CODE[2:0]];
          end
        end
      end

      always @(posedge clk) begin
        pri2_reg[0] <= pri1_reg[0];
        pri2_reg[1] <= pri1_reg[1];
        pri2_reg[2] <= pri1_reg[2];
        pri2_reg[3] <= pri1_reg[3];
      end

      // Stage 3, pairs over c3 and over c2
      reg signed [MW-1:0] n3_reg  [0:7];
      reg signed [MW-1:0] r3_reg  [0:7];
      reg signed [   7:0] pri3_reg[0:3];
      integer k3;

      always @(posedge clk) begin
        for (k3 = 0; k3 < 8; k3 = k3 + 1) begin
          n3_reg[k3] <= max2(leaf_reg[2*k3], leaf_reg[2*k3+1]);
        end
        // r3 index is 2 (c0 c1) + c3
        for (k3 = 0; k3 < 4; k3 = k3 + 1) begin
          r3_reg[2*k3]   <= max2(leaf_reg[4*k3], leaf_reg[4*k3+2]);
          r3_reg[2*k3+1] <= max2(leaf_reg[4*k3+1], leaf_reg[4*k3+3]);
        end
        for (k3 = 0; k3 < 4; k3 = k3 + 1) begin
          pri3_reg[k3] <= pri2_reg[k3];
        end
      end

      // Stage 4, over c2 (n2), over c1 for bits 2 and 3
      reg signed [MW-1:0] n2_reg  [0:3];
      reg signed [MW-1:0] t2_reg  [0:3];
      reg signed [MW-1:0] t3_reg  [0:3];
      reg signed [   7:0] pri4_reg[0:3];
      integer k4;

      always @(posedge clk) begin
        for (k4 = 0; k4 < 4; k4 = k4 + 1) begin
          n2_reg[k4] <= max2(n3_reg[2*k4], n3_reg[2*k4+1]);
        end
        // t2 index is 2 c0 + c2, t3 index is 2 c0 + c3
        for (k4 = 0; k4 < 2; k4 = k4 + 1) begin
          t2_reg[2*k4]   <= max2(n3_reg[4*k4], n3_reg[4*k4+2]);
          t2_reg[2*k4+1] <= max2(n3_reg[4*k4+1], n3_reg[4*k4+3]);
          t3_reg[2*k4]   <= max2(r3_reg[4*k4], r3_reg[4*k4+2]);
          t3_reg[2*k4+1] <= max2(r3_reg[4*k4+1], r3_reg[4*k4+3]);
        end
        for (k4 = 0; k4 < 4; k4 = k4 + 1) begin
          pri4_reg[k4] <= pri3_reg[k4];
        end
      end

      // Stage 5, best metric with each bit at 0 and at 1
      reg signed [MW-1:0] best0_reg[0:3];
      reg signed [MW-1:0] best1_reg[0:3];
      reg signed [   7:0] pri5_reg [0:3];
      integer k5;

      always @(posedge clk) begin
        best0_reg[0] <= max2(n2_reg[0], n2_reg[1]);
        best1_reg[0] <= max2(n2_reg[2], n2_reg[3]);
        best0_reg[1] <= max2(n2_reg[0], n2_reg[2]);
        best1_reg[1] <= max2(n2_reg[1], n2_reg[3]);
        best0_reg[2] <= max2(t2_reg[0], t2_reg[2]);
        best1_reg[2] <= max2(t2_reg[1], t2_reg[3]);
        best0_reg[3] <= max2(t3_reg[0], t3_reg[2]);
        best1_reg[3] <= max2(t3_reg[1], t3_reg[3]);
        for (k5 = 0; k5 < 4; k5 = k5 + 1) begin
          pri5_reg[k5] <= pri4_reg[k5];
        end
      end

      // Stage 6, extrinsic LLR rounded, saturated and masked above K
      reg signed [EW-11:0] rounded6[0:3];
      integer k6;

      always @(*) begin
        for (k6 = 0; k6 < 4; k6 = k6 + 1) begin
          rounded6[k6] = extrinsic(best0_reg[k6], best1_reg[k6], pri5_reg[k6]);
        end
      end

      always @(posedge clk) begin
        for (k6 = 0; k6 < 4; k6 = k6 + 1) begin
          if (k6 > qm5_reg) begin
            m_llr[16*k6+8*ax+:8] <= 8'd0;
            m_sat[2*k6+ax]       <= 1'b0;
          end else if (rounded6[k6] > 21'sd127) begin
            m_llr[16*k6+8*ax+:8] <= 8'd127;
            m_sat[2*k6+ax]       <= 1'b1;
          end else if (rounded6[k6] < -21'sd127) begin
            m_llr[16*k6+8*ax+:8] <= 8'h81;
            m_sat[2*k6+ax]       <= 1'b1;
          end else begin
            m_llr[16*k6+8*ax+:8] <= rounded6[k6][7:0];
            m_sat[2*k6+ax]       <= 1'b0;
          end
        end
      end

    end
  endgenerate

endmodule
