// ============================================================================
// thm_ldl_sinr.v : SINR mantissa, exponent and dB of one layer
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_sinr (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    s_valid,
    input  wire [ `THM_LAYERW-1:0] s_layer,
    input  wire [`THM_LDL_PPW-1:0] s_prod,
    input  wire [  `THM_RCPEW-1:0] s_emin,
    input  wire [  `THM_LEXPW-1:0] s_u,
    input  wire [  `THM_RCPEW-1:0] s_eden,
    input  wire                    s_den_zero,
    input  wire                    s_dead,
    output wire                    m_valid,
    output reg  [ `THM_LAYERW-1:0] m_layer,
    output reg  [  `THM_SINRW-1:0] m_mant,
    output reg  [ `THM_SINREW-1:0] m_exp,
    output reg  [    `THM_DBW-1:0] m_db
);

  localparam signed [9:0] EXP_CAP = 10'sd20;
  localparam signed [18:0] DB_PER_OCTAVE = 19'sd197283;

  // ==========================================================================
  // Leading one
  // ==========================================================================
  reg [5:0] lead;
  integer bit_index;

  always @(*) begin
    lead = 6'd0;
    for (bit_index = 0; bit_index < 41; bit_index = bit_index + 1) begin
      if (s_prod[bit_index]) begin
        lead = bit_index[5:0];
      end
    end
  end

  reg [40:0] prod1_reg;
  reg [ 5:0] lead1_reg;
  reg [ 2:0] layer1_reg;
  reg [ 5:0] emin1_reg;
  reg [ 3:0] u1_reg;
  reg [ 5:0] eden1_reg;
  reg        den_zero1_reg;
  reg        dead1_reg;

  always @(posedge clk) begin
    prod1_reg     <= s_prod;
    lead1_reg     <= lead;
    emin1_reg     <= s_emin;
    u1_reg        <= s_u;
    eden1_reg     <= s_eden;
    den_zero1_reg <= s_den_zero;
    dead1_reg     <= s_dead;
  end

  // ==========================================================================
  // Mantissa rounding
  // ==========================================================================
  // The leading one is at bit 22 or above for a live layer, so the shift is
  // at least 7.
  wire [ 5:0] drop = (lead1_reg > 6'd15) ? (lead1_reg - 6'd15) : 6'd0;
  wire [41:0] half = (drop == 6'd0) ? 42'd0 : (42'd1 << (drop - 6'd1));
  wire [41:0] rounded = ({1'b0, prod1_reg} + half) >> drop;
  wire [16:0] rounded_mant = rounded[16:0];
  wire        unused_rounded = ^rounded[41:17];

  reg  [16:0] mant2_reg;
  reg  [ 5:0] lead2_reg;
  reg  [ 2:0] layer2_reg;
  reg  [ 5:0] emin2_reg;
  reg  [ 3:0] u2_reg;
  reg  [ 5:0] eden2_reg;
  reg         den_zero2_reg;
  reg         dead2_reg;

  always @(posedge clk) begin
    mant2_reg     <= rounded_mant;
    lead2_reg     <= lead1_reg;
    emin2_reg     <= emin1_reg;
    u2_reg        <= u1_reg;
    eden2_reg     <= eden1_reg;
    den_zero2_reg <= den_zero1_reg;
    dead2_reg     <= dead1_reg;
  end

  // ==========================================================================
  // Exponent and clamps
  // ==========================================================================
  wire carry = mant2_reg[16];
  wire signed [9:0] exp_raw = $signed(
      {4'd0, lead2_reg}
  ) + $signed(
      {9'd0, carry}
  ) + $signed(
      {4'd0, emin2_reg}
  ) - 10'sd17 - $signed(
      {4'd0, eden2_reg}
  ) - $signed(
      {{5{u2_reg[3]}}, u2_reg, 1'b0}
  );
  wire [15:0] mant_raw = carry ? 16'h8000 : mant2_reg[15:0];

  reg [15:0] mant3_reg;
  reg signed [9:0] exp3_reg;
  reg [2:0] layer3_reg;
  reg dead3_reg;

  always @(posedge clk) begin
    if (dead2_reg) begin
      mant3_reg <= 16'd0;
      exp3_reg  <= 10'sd0;
    end else if (den_zero2_reg || (exp_raw >= EXP_CAP)) begin
      mant3_reg <= 16'h8000;
      exp3_reg  <= EXP_CAP;
    end else begin
      mant3_reg <= mant_raw;
      exp3_reg  <= exp_raw;
    end
    dead3_reg <= dead2_reg;
  end

  // ==========================================================================
  // dB
  // ==========================================================================
  wire [`THM_TABW-1:0] fraction_db;

  thm_ldl_db_table u_db_table (
      .index(mant3_reg[14:9]),
      .value(fraction_db)
  );

  // The table value joins the octave product in the next stage, with the
  // rounding constant, so that the multiply has a stage of its own and the
  // latency stays five cycles.
  reg signed [28:0] db_octave_reg;
  reg        [17:0] fraction_reg;
  reg        [15:0] mant4_reg;
  reg        [ 7:0] exp4_reg;
  reg        [ 2:0] layer4_reg;
  reg               dead4_reg;

  always @(posedge clk) begin
    db_octave_reg <= exp3_reg * DB_PER_OCTAVE;
    fraction_reg  <= fraction_db;
    mant4_reg     <= mant3_reg;
    exp4_reg      <= exp3_reg[7:0];
    dead4_reg     <= dead3_reg;
  end

  wire signed [28:0] db_sum = db_octave_reg + $signed({11'd0, fraction_reg}) + 29'sd128;
  wire signed [28:0] db_round = db_sum >>> 8;

  always @(posedge clk) begin
    if (dead4_reg) begin
      m_db <= 16'h8000;
    end else if (db_round > 29'sd32767) begin
      m_db <= 16'h7fff;
    end else if (db_round < -29'sd32768) begin
      m_db <= 16'h8000;
    end else begin
      m_db <= db_round[15:0];
    end
    m_mant <= mant4_reg;
    m_exp  <= exp4_reg;
  end

  // Layer numbers
  always @(posedge clk) begin
    if (!rst_n) begin
      layer1_reg <= 3'd0;
      layer2_reg <= 3'd0;
      layer3_reg <= 3'd0;
      layer4_reg <= 3'd0;
      m_layer    <= 3'd0;
    end else begin
      layer1_reg <= s_layer;
      layer2_reg <= layer1_reg;
      layer3_reg <= layer2_reg;
      layer4_reg <= layer3_reg;
      m_layer    <= layer4_reg;
    end
  end

  // valid pipe
  reg [4:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 5'd0;
    end else begin
      valid_reg <= {valid_reg[3:0], s_valid};
    end
  end

  assign m_valid = valid_reg[4];

endmodule
