// ============================================================================
// thm_ldl_layer_exp.v : LDL layer exponents u_k of one task
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_layer_exp #(
    parameter TAW = 21,
    parameter PW  = 23
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          s_clear,
    input  wire [          `THM_NLW-1:0] s_nl,
    input  wire [           `THM_TW-1:0] s_n0,
    input  wire [       `THM_NL*TAW-1:0] s_diag,
    input  wire [           `THM_NL-1:0] s_diag_valid,
    input  wire [        `THM_NL*PW-1:0] s_p,
    input  wire [           `THM_NL-1:0] s_p_valid,
    output wire [`THM_NL*`THM_LEXPW-1:0] m_u,
    output wire                          m_valid
);

  localparam NLMAX = 8;
  localparam AW = PW + 2;
  localparam signed [6:0] U_MAX = 7'sd6;

  localparam [1:0] LS_SCAN = 2'd0;
  localparam [1:0] LS_SUM = 2'd1;
  localparam [1:0] LS_EXP = 2'd2;
  localparam [1:0] LS_DONE = 2'd3;

  // leading one, 0 for a value of 0 or below
  function [4:0] msb_of;
    input signed [AW-1:0] value;
    integer bit_index;
    begin
      msb_of = 5'd0;
      for (bit_index = 0; bit_index < AW - 1; bit_index = bit_index + 1) begin
        if (value[bit_index] && !value[AW-1]) begin
          msb_of = bit_index[4:0];
        end
      end
    end
  endfunction

  // ==========================================================================
  // Diagonal of A, layer by layer
  // ==========================================================================
  // A layer is taken once its T~ entry and prior term are in, so the scan
  // ends a few cycles after the last diagonal entry.
  reg [1:0] state_reg;
  reg [3:0] scan_reg;
  reg signed [TAW-1:0] max_reg;
  reg signed [AW-1:0] a_reg;
  reg [2:0] a_layer_reg;
  reg a_valid_reg;
  reg [4:0] m_val[0:NLMAX-1];
  reg signed [AW-1:0] sum_reg;
  reg [`THM_LEXPW-1:0] u_val[0:NLMAX-1];

  wire [2:0] layer = scan_reg[2:0];
  wire signed [TAW-1:0] diag = s_diag[TAW*layer+:TAW];
  wire [PW-1:0] prior = s_p[PW*layer+:PW];
  wire                        take = (state_reg == LS_SCAN) && (scan_reg < s_nl) &&
      s_diag_valid[layer] && s_p_valid[layer];
  // NL is not reset and may read 0 before the first task, which must not
  // end the scan, so at least one layer must have been taken.
  wire scanned = (state_reg == LS_SCAN) && (scan_reg == s_nl) && (scan_reg != 4'd0) && !a_valid_reg;

  // rnd(N0~, 3)
  wire [24:0] n0_sum = {1'b0, s_n0} + 25'd4;
  wire [21:0] n0_w = n0_sum[24:3];
  wire unused_n0 = ^n0_sum[2:0];

  always @(posedge clk) begin
    if (!rst_n || s_clear) begin
      state_reg   <= LS_SCAN;
      scan_reg    <= 4'd0;
      a_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= take;
      if (take) begin
        scan_reg <= scan_reg + 4'd1;
      end
      case (state_reg)
        LS_SCAN: begin
          if (scanned) begin
            state_reg <= LS_SUM;
          end
        end
        LS_SUM:  state_reg <= LS_EXP;
        LS_EXP:  state_reg <= LS_DONE;
        default: state_reg <= state_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (take) begin
      a_reg       <= $signed({{(AW - TAW) {diag[TAW-1]}}, diag}) + $signed({2'b00, prior});
      a_layer_reg <= layer;
      if (scan_reg == 4'd0 || diag > max_reg) begin
        max_reg <= diag;
      end
    end
    if (a_valid_reg) begin
      m_val[a_layer_reg] <= msb_of(a_reg);
    end
    if (state_reg == LS_SUM) begin
      sum_reg <= $signed({{(AW - TAW) {max_reg[TAW-1]}}, max_reg}) +
          $signed({{(AW - 22) {1'b0}}, n0_w});
    end
  end

  // ==========================================================================
  // Exponents
  // ==========================================================================
  // u_k = min(floor((E - m_k) / 2), 6), with E = msb(largest Tw_kk + rnd(N0~, 3))
  wire       [           4:0] top = msb_of(sum_reg);
  reg        [`THM_LEXPW-1:0] u_next                [0:NLMAX-1];
  reg signed [           6:0] excess;
  reg signed [           6:0] half_excess;
  integer                     k;

  always @(*) begin
    excess      = 7'sd0;
    half_excess = 7'sd0;
    for (k = 0; k < NLMAX; k = k + 1) begin
      excess      = $signed({2'b00, top}) - $signed({2'b00, m_val[k]});
      half_excess = excess >>> 1;
      if (k >= s_nl) begin
        u_next[k] = {`THM_LEXPW{1'b0}};
      end else if (half_excess > U_MAX) begin
        u_next[k] = U_MAX[`THM_LEXPW-1:0];
      end else begin
        u_next[k] = half_excess[`THM_LEXPW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == LS_EXP) begin
      for (k = 0; k < NLMAX; k = k + 1) begin
        u_val[k] <= u_next[k];
      end
    end
  end

  genvar entry;

  generate
    for (entry = 0; entry < NLMAX; entry = entry + 1) begin : g_out
      assign m_u[`THM_LEXPW*entry+:`THM_LEXPW] = u_val[entry];
    end
  endgenerate

  assign m_valid = state_reg == LS_DONE;

endmodule
