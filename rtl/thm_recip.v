// ============================================================================
// thm_recip.v : reciprocal by table and one Newton-Raphson step
// ============================================================================
`include "thm_defs.vh"

module thm_recip #(
    parameter XW = 32,
    parameter EW = 6
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 s_valid,
    input  wire [       XW-1:0] s_x,
    output wire                 m_valid,
    output reg  [`THM_RCPW-1:0] m_r,
    output reg  [       EW-1:0] m_e
);

  localparam STAGES = 5;

  // --------------------------------------------------------------------------
  // Normalize to u1.17
  // --------------------------------------------------------------------------
  // s_x must be nonzero and must come straight from a register, because the
  // leading-one search and the shift take this whole stage.
  reg     [EW-1:0] lead;
  integer          bit_index;

  always @(*) begin
    lead = {EW{1'b0}};
    for (bit_index = 0; bit_index < XW; bit_index = bit_index + 1) begin
      if (s_x[bit_index]) begin
        lead = bit_index[EW-1:0];
      end
    end
  end

  // Only the low 18 bits of the shifted words are kept
  wire [XW+17:0] x_wide = {18'd0, s_x};
  wire [XW+17:0] x_up = x_wide << (17 - lead);
  wire [XW+17:0] x_down = x_wide >> (lead - 17);
  wire           unused_x = ^{x_up[XW+17:18], x_down[XW+17:18]};

  reg  [   17:0] mant_reg;
  reg  [ EW-1:0] e1_reg;

  always @(posedge clk) begin
    mant_reg <= (lead < 17) ? x_up[17:0] : x_down[17:0];
    e1_reg   <= lead;
  end

  // --------------------------------------------------------------------------
  // Seed and P = M C
  // --------------------------------------------------------------------------
  // The table read leaves too little of the cycle for an 18 by 18 product,
  // so P is formed as two products of 18 by 9 bits, summed in the next stage.
  wire [`THM_TABW-1:0] seed;
  reg  [         26:0] prod_hi_reg;
  reg  [         26:0] prod_lo_reg;
  reg  [         17:0] seed2_reg;
  reg  [       EW-1:0] e2_reg;

  thm_recip_table u_table (
      .index(mant_reg[16:11]),
      .value(seed)
  );

  always @(posedge clk) begin
    prod_hi_reg <= mant_reg * seed[17:9];
    prod_lo_reg <= mant_reg * seed[8:0];
    seed2_reg   <= seed;
    e2_reg      <= e1_reg;
  end

  // --------------------------------------------------------------------------
  // E = rnd(2^36 - P, 17)
  // --------------------------------------------------------------------------
  // E is close to 2^18, so bits 37 and 36 are always zero.
  wire [  37:0] err_full = 38'h10_0000_0000 - {2'b00, prod_hi_reg, 9'd0} - {11'd0, prod_lo_reg} +
      38'h1_0000;
  wire unused_err = ^{err_full[37:36], err_full[16:0]};
  reg [18:0] err_reg;
  reg [17:0] seed3_reg;
  reg [EW-1:0] e3_reg;

  always @(posedge clk) begin
    err_reg   <= err_full[35:17];
    seed3_reg <= seed2_reg;
    e3_reg    <= e2_reg;
  end

  // --------------------------------------------------------------------------
  // r = usat_18(rnd(C E, 18))
  // --------------------------------------------------------------------------
  reg [  36:0] refine_reg;
  reg [EW-1:0] e4_reg;

  always @(posedge clk) begin
    refine_reg <= seed3_reg * err_reg;
    e4_reg     <= e3_reg;
  end

  // Round and saturate
  wire [37:0] refine_rnd = {1'b0, refine_reg} + 38'h2_0000;
  wire        unused_refine = ^refine_rnd[17:0];

  always @(posedge clk) begin
    m_r <= (refine_rnd[37:18] > 20'h3_ffff) ? 18'h3_ffff : refine_rnd[35:18];
    m_e <= e4_reg;
  end

  // --------------------------------------------------------------------------
  // Valid pipe
  // --------------------------------------------------------------------------
  reg [STAGES-1:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-2:0], s_valid};
    end
  end

  assign m_valid = valid_reg[STAGES-1];

endmodule
