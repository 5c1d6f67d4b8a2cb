// ============================================================================
// thm_map_engine.v : soft-symbol moments for two layers a cycle
// ============================================================================
`include "thm_defs.vh"

module thm_map_engine (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    s_valid,
    input  wire [              `THM_MAP_KINDW-1:0] s_kind,
    input  wire [             `THM_MAP_LAYERS-1:0] s_used,
    input  wire [   `THM_MAP_LAYERS*`THM_QMCW-1:0] s_qm,
    input  wire [`THM_MAP_LAYERS*`THM_SYMLLRW-1:0] s_win,
    input  wire [               `THM_MAP_TAGW-1:0] s_tag,
    input  wire [        `THM_NL*`THM_MAP_SRW-1:0] fin_sr,
    input  wire [        `THM_NL*`THM_MAP_CMW-1:0] fin_cm,
    input  wire [     `THM_NL*`THM_MAP_SHIFTW-1:0] fin_shift,
    output wire                                    m_valid,
    output wire [              `THM_MAP_KINDW-1:0] m_kind,
    output wire [             `THM_MAP_LAYERS-1:0] m_used,
    output wire [               `THM_MAP_TAGW-1:0] m_tag,
    output wire [`THM_MAP_LANES*`THM_MAP_VALW-1:0] m_value
);

  localparam KIND_PRE = 2'd1;
  localparam KIND_FIN = 2'd2;
  localparam LAT = 14;

  // Amplitude constant Aq
  function [16:0] amp_const;
    input [1:0] qm;
    begin
      case (qm)
        2'd0:    amp_const = 17'd46341;
        2'd1:    amp_const = 17'd20724;
        2'd2:    amp_const = 17'd10112;
        default: amp_const = 17'd5026;
      endcase
    end
  endfunction

  // --------------------------------------------------------------------------
  // Control pipe
  // --------------------------------------------------------------------------
  reg     [LAT-1:0] valid_reg;
  reg     [    1:0] kind_reg  [0:LAT-1];
  reg     [    1:0] used_reg  [0:LAT-1];
  reg     [    3:0] qm_reg    [0:LAT-1];
  reg     [    2:0] tag_reg   [0:LAT-1];
  integer           kc;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LAT{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LAT-2:0], s_valid};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (kc = 0; kc < LAT; kc = kc + 1) begin
        kind_reg[kc] <= 2'd0;
        used_reg[kc] <= 2'd0;
        tag_reg[kc]  <= 3'd0;
      end
    end else begin
      kind_reg[0] <= s_kind;
      used_reg[0] <= s_used;
      tag_reg[0]  <= s_tag;
      for (kc = 1; kc < LAT; kc = kc + 1) begin
        kind_reg[kc] <= kind_reg[kc-1];
        used_reg[kc] <= used_reg[kc-1];
        tag_reg[kc]  <= tag_reg[kc-1];
      end
    end
  end

  always @(posedge clk) begin
    qm_reg[0] <= s_qm;
    for (kc = 1; kc < LAT; kc = kc + 1) begin
      qm_reg[kc] <= qm_reg[kc-1];
    end
  end

  assign m_valid = valid_reg[LAT-1];
  assign m_kind  = kind_reg[LAT-1];
  assign m_used  = used_reg[LAT-1];
  assign m_tag   = tag_reg[LAT-1];

  // Stage 0, prior bytes
  reg [127:0] win_reg;

  always @(posedge clk) begin
    win_reg <= s_win;
  end

  // --------------------------------------------------------------------------
  // Axis lanes, lane 2s + a for axis a of slot s
  // --------------------------------------------------------------------------
  genvar ln;
  generate
    for (ln = 0; ln < 4; ln = ln + 1) begin : g_lane
      localparam SLOT = ln / 2;
      localparam AXIS = ln % 2;
      localparam [2:0] LANE = ln;

      wire [1:0] qm0 = qm_reg[0][2*SLOT+:2];
      wire [3:0] base = (SLOT == 0) ? 4'd0 : {1'b0, qm_reg[0][1:0], 1'b0} + 4'd2;

      // Stage 1, lane priors and soft value of bit K - 1
      wire [7:0] prior[0:3];

      genvar bt;
      for (bt = 0; bt < 4; bt = bt + 1) begin : g_bit
        localparam [3:0] OFFSET = 2 * bt + AXIS;
        wire [3:0] position = base + OFFSET;
        assign prior[bt] = win_reg[{position, 3'b000}+:8];
      end

      wire signed [`THM_MAP_TAUW-1:0] tau_init;

      thm_map_softbit u_soft_init (
          .prior(prior[qm0]),
          .tau  (tau_init)
      );

      // Soft values one stage ahead of their product
      reg signed [15:0] t_init_reg;
      reg [`THM_LLRW-1:0] p_a1_reg;
      reg [7:0] p_b1_reg;
      reg [7:0] p_c1_reg;

      always @(posedge clk) begin
        t_init_reg <= tau_init;
        p_a1_reg   <= prior[2];
        p_b1_reg   <= prior[1];
        p_c1_reg   <= prior[0];
      end

      // Stage 2, last bit
      wire [1:0] qm2 = qm_reg[1][2*SLOT+:2];
      reg signed [19:0] r2_reg;
      reg signed [23:0] w2_reg;
      reg signed [15:0] t_a2_reg;
      reg [7:0] p_b2_reg;
      reg [7:0] p_c2_reg;
      wire signed [`THM_MAP_TAUW-1:0] tau_a;

      thm_map_softbit u_soft_a (
          .prior(p_a1_reg),
          .tau  (tau_a)
      );

      always @(posedge clk) begin
        if (qm2 == 2'd0) begin
          r2_reg <= 20'sd32768;
          w2_reg <= 24'sd32768;
        end else begin
          r2_reg <= 20'sd65536 - {{4{t_init_reg[15]}}, t_init_reg};
          w2_reg <= 24'sd163840 - ({{8{t_init_reg[15]}}, t_init_reg} <<< 2);
        end
        t_a2_reg <= tau_a;
        p_b2_reg <= p_b1_reg;
        p_c2_reg <= p_c1_reg;
      end

      // Stage 3, product of bit 2
      reg signed [35:0] pa3_reg;
      reg signed [19:0] r3_reg;
      reg signed [23:0] w3_reg;
      reg [7:0] p_b3_reg;
      reg [7:0] p_c3_reg;

      always @(posedge clk) begin
        pa3_reg  <= t_a2_reg * r2_reg;
        r3_reg   <= r2_reg;
        w3_reg   <= w2_reg;
        p_b3_reg <= p_b2_reg;
        p_c3_reg <= p_c2_reg;
      end

      // Stage 4, rounding
      reg signed  [         20:0] qa4_reg;
      reg signed  [         19:0] r4_reg;
      reg signed  [         23:0] w4_reg;
      reg         [`THM_LLRW-1:0] p_b4_reg;
      reg         [          7:0] p_c4_reg;
      // q fits the 21 bits kept because r stays below 15 times 2^15. The bits
      // above are sign copies.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [         35:0] qa_full = (pa3_reg + 36'sd16384) >>> 15;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        qa4_reg  <= qa_full[20:0];
        r4_reg   <= r3_reg;
        w4_reg   <= w3_reg;
        p_b4_reg <= p_b3_reg;
        p_c4_reg <= p_c3_reg;
      end

      // Stage 5, step of bit 2 (256-QAM only)
      wire [1:0] qm5 = qm_reg[4][2*SLOT+:2];
      wire signed [23:0] qa_wide = {{3{qa4_reg[20]}}, qa4_reg};
      reg signed [19:0] r5_reg;
      reg signed [23:0] w5_reg;
      reg signed [15:0] t_b5_reg;
      reg [7:0] p_c5_reg;
      wire signed [`THM_MAP_TAUW-1:0] tau_b;

      thm_map_softbit u_soft_b (
          .prior(p_b4_reg),
          .tau  (tau_b)
      );

      always @(posedge clk) begin
        if (qm5 == 2'd3) begin
          r5_reg <= 20'sd131072 - qa4_reg[19:0];
          w5_reg <= 24'sd524288 - (qa_wide <<< 3) + w4_reg;
        end else begin
          r5_reg <= r4_reg;
          w5_reg <= w4_reg;
        end
        t_b5_reg <= tau_b;
        p_c5_reg <= p_c4_reg;
      end

      // Stage 6, product of bit 1
      reg signed [35:0] pb6_reg;
      reg signed [19:0] r6_reg;
      reg signed [23:0] w6_reg;
      reg [7:0] p_c6_reg;

      always @(posedge clk) begin
        pb6_reg  <= t_b5_reg * r5_reg;
        r6_reg   <= r5_reg;
        w6_reg   <= w5_reg;
        p_c6_reg <= p_c5_reg;
      end

      // Stage 7, rounding
      reg signed  [         20:0] qb7_reg;
      reg signed  [         19:0] r7_reg;
      reg signed  [         23:0] w7_reg;
      reg         [`THM_LLRW-1:0] p_c7_reg;
      // As for qa_full, q fits the 21 bits kept.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [         35:0] qb_full = (pb6_reg + 36'sd16384) >>> 15;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        qb7_reg  <= qb_full[20:0];
        r7_reg   <= r6_reg;
        w7_reg   <= w6_reg;
        p_c7_reg <= p_c6_reg;
      end

      // Stage 8, step of bit 1 (64- and 256-QAM)
      wire [1:0] qm8 = qm_reg[7][2*SLOT+:2];
      wire signed [23:0] qb_wide = {{3{qb7_reg[20]}}, qb7_reg};
      reg signed [19:0] r8_reg;
      reg signed [23:0] w8_reg;
      reg signed [15:0] t_c8_reg;
      wire signed [`THM_MAP_TAUW-1:0] tau_c;

      thm_map_softbit u_soft_c (
          .prior(p_c7_reg),
          .tau  (tau_c)
      );

      always @(posedge clk) begin
        if (qm8 == 2'd3) begin
          r8_reg <= 20'sd262144 - qb7_reg[19:0];
          w8_reg <= 24'sd2097152 - (qb_wide <<< 4) + w7_reg;
        end else if (qm8 == 2'd2) begin
          r8_reg <= 20'sd131072 - qb7_reg[19:0];
          w8_reg <= 24'sd524288 - (qb_wide <<< 3) + w7_reg;
        end else begin
          r8_reg <= r7_reg;
          w8_reg <= w7_reg;
        end
        t_c8_reg <= tau_c;
      end

      // Stage 9, product of bit 0
      reg signed [35:0] pc9_reg;
      reg signed [23:0] w9_reg;

      always @(posedge clk) begin
        pc9_reg <= t_c8_reg * r8_reg;
        w9_reg  <= w8_reg;
      end

      // Stage 10, mean level
      reg signed  [19:0] m10_reg;
      reg signed  [23:0] w10_reg;
      // The mean level is s4.15 and fits the 20 bits kept. The bits above are
      // sign copies.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [35:0] m_full = (pc9_reg + 36'sd16384) >>> 15;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        m10_reg <= m_full[19:0];
        w10_reg <= w9_reg;
      end

      // Stage 11, final product
      wire [1:0] kind10 = kind_reg[10];
      wire [1:0] qm10 = qm_reg[10][2*SLOT+:2];
      wire [2:0] fin_layer = {tag_reg[10][0], LANE[1:0]};
      reg signed [24:0] op_a;
      reg signed [19:0] op_b;
      reg signed [44:0] pd11_reg;
      reg signed [23:0] w11_reg;
      reg [5:0] shift11_reg;

      always @(*) begin
        if (kind10 == KIND_FIN) begin
          op_a = $signed({1'b0, fin_sr[24*fin_layer+:24]});
          op_b = $signed({2'b00, fin_cm[18*fin_layer+:18]});
        end else if (kind10 == KIND_PRE) begin
          op_a = {{5{m10_reg[19]}}, m10_reg};
          op_b = m10_reg;
        end else begin
          // KIND_SOLVE
          op_a = {{5{m10_reg[19]}}, m10_reg};
          op_b = $signed({3'b000, amp_const(qm10)});
        end
      end

      always @(posedge clk) begin
        pd11_reg <= op_a * op_b;
        w11_reg <= w10_reg;
        shift11_reg <= (kind10 == KIND_FIN) ? fin_shift[6*fin_layer+:6] - 6'd6 :
                       (kind10 == KIND_PRE) ? 6'd15 : 6'd18;
      end

      // Stage 12, rounding
      // The mean symbol, m m and V all stay below 2^23, and the 26 bits kept
      // hold every kind.
      /* verilator lint_off UNUSEDSIGNAL */
      reg signed [44:0] rounded12;
      /* verilator lint_on UNUSEDSIGNAL */
      reg signed [25:0] e12_reg;
      reg signed [23:0] w12_reg;

      always @(*) begin
        rounded12 = ((pd11_reg >>> (shift11_reg - 6'd1)) + 45'sd1) >>> 1;
      end

      always @(posedge clk) begin
        e12_reg <= rounded12[25:0];
        w12_reg <= w11_reg;
      end

      // Stage 13, result by kind
      wire [1:0] kind12 = kind_reg[12];
      // Bit 24 of the difference is a copy of its sign because w and m m are
      // both below 2^23.
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [25:0] var_diff = {{2{w12_reg[23]}}, w12_reg} - e12_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [23:0] value13_reg;

      always @(posedge clk) begin
        if (kind12 == KIND_PRE) begin
          value13_reg <= var_diff[25] ? 24'd0 : var_diff[23:0];
        end else if (kind12 == KIND_FIN) begin
          value13_reg <= (e12_reg > 26'sd65535) ? 24'd65535 : e12_reg[23:0];
        end else begin
          value13_reg <= e12_reg[23:0];
        end
      end

      assign m_value[24*ln+:24] = value13_reg;
    end
  endgenerate

endmodule
