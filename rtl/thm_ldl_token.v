// ============================================================================
// thm_ldl_token.v : LDL SINR results and Solve token
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_token #(
    parameter BW  = 23,
    parameter PPW = 41
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_handoff,
    input  wire [  `THM_TK_W-1:0] s_f_tok,
    input  wire [ `THM_BEXPW-1:0] s_f_bexp,
    input  wire [  `THM_RSCW-1:0] s_f_rsc,
    input  wire                   s_t_active,
    input  wire [   `THM_NLW-1:0] s_t_nl,
    input  wire [ `THM_PSETW-1:0] s_t_set,
    input  wire                   s_t_flag,
    input  wire [ `THM_RCPEW-1:0] s_t_emin,
    input  wire                   s_tail_done,
    input  wire                   s_tail_go,
    input  wire [    `THM_NL-1:0] s_pp_valid,
    output wire [`THM_LAYERW-1:0] m_sinr_layer,
    input  wire [        PPW-1:0] s_sinr_prod,
    input  wire [ `THM_RCPEW-1:0] s_sinr_eden,
    input  wire                   s_sinr_den_zero,
    input  wire [         BW-1:0] s_sinr_beta,
    input  wire [ `THM_LEXPW-1:0] s_sinr_u,
    output wire                   m_tok_valid,
    input  wire                   m_tok_ready,
    output reg  [  `THM_SK_W-1:0] m_tok_data,
    output wire                   m_fire
);

  localparam NLMAX = 8;

  // lowest bits of the per-layer SINR fields
  localparam SINRM_LOW = `THM_SK_SINRM_LO;
  localparam SINRE_LOW = `THM_SK_SINRE_LO;
  localparam DB_LOW = `THM_SK_DB_LO;

  // beta clamp, 2^-16 in s1.21
  localparam signed [BW-1:0] BETA_MIN = 32;

  // z of a precoder layer is close to its weights times 2^f, f = BEXP + RSC
  // + emin - 18 - u_k
  localparam EXPW = `THM_SINREW;
  localparam [EXPW-1:0] EXP_OFFSET = 18;

  // ==========================================================================
  // SINR
  // ==========================================================================
  reg [3:0] sinr_feed_reg;
  reg [3:0] sinr_count_reg;
  reg [15:0] sinr_mant[0:NLMAX-1];
  reg [7:0] sinr_exp[0:NLMAX-1];
  reg [15:0] sinr_db[0:NLMAX-1];

  wire sinr_feed = s_t_active && (sinr_feed_reg < s_t_nl) && s_pp_valid[sinr_feed_reg[2:0]];
  wire sinr_valid;
  wire [`THM_LAYERW-1:0] sinr_layer;
  wire [`THM_SINRW-1:0] sinr_mant_out;
  wire [`THM_SINREW-1:0] sinr_exp_out;
  wire [`THM_DBW-1:0] sinr_db_out;

  always @(posedge clk) begin
    if (!rst_n || s_handoff) begin
      sinr_feed_reg  <= 4'd0;
      sinr_count_reg <= 4'd0;
    end else begin
      if (sinr_feed) begin
        sinr_feed_reg <= sinr_feed_reg + 4'd1;
      end
      if (sinr_valid) begin
        sinr_count_reg <= sinr_count_reg + 4'd1;
      end
    end
  end

  thm_ldl_sinr u_sinr (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (sinr_feed),
      .s_layer   (sinr_feed_reg[2:0]),
      .s_prod    (s_sinr_prod),
      .s_emin    (s_t_emin),
      .s_u       (s_sinr_u),
      .s_eden    (s_sinr_eden),
      .s_den_zero(s_sinr_den_zero),
      .s_dead    ($signed(s_sinr_beta) < BETA_MIN),
      .m_valid   (sinr_valid),
      .m_layer   (sinr_layer),
      .m_mant    (sinr_mant_out),
      .m_exp     (sinr_exp_out),
      .m_db      (sinr_db_out)
  );

  // A precoder task keeps its exponent f_k in place of the SINR exponent.
  // It is formed when the layer is fed, while u_k of the layer is read.
  reg [`THM_TK_W-1:0] tok_reg;
  reg [`THM_BEXPW-1:0] bexp_reg;
  reg [`THM_RSCW-1:0] rsc_reg;

  wire t_prec = tok_reg[`THM_TK_PREC];
  wire [EXPW-1:0] bexp_ext = {{(EXPW - `THM_BEXPW) {1'b0}}, bexp_reg};
  wire [EXPW-1:0] rsc_ext = {{(EXPW - `THM_RSCW) {rsc_reg[`THM_RSCW-1]}}, rsc_reg};
  wire [EXPW-1:0] emin_ext = {{(EXPW - `THM_RCPEW) {1'b0}}, s_t_emin};
  wire [EXPW-1:0] u_ext = {{(EXPW - `THM_LEXPW) {s_sinr_u[`THM_LEXPW-1]}}, s_sinr_u};
  wire [EXPW-1:0] prec_exp = bexp_ext + rsc_ext + emin_ext - EXP_OFFSET - u_ext;

  always @(posedge clk) begin
    if (sinr_valid) begin
      sinr_mant[sinr_layer] <= sinr_mant_out;
      sinr_db[sinr_layer]   <= sinr_db_out;
      if (!t_prec) begin
        sinr_exp[sinr_layer] <= sinr_exp_out;
      end
    end
    if (sinr_feed && t_prec) begin
      sinr_exp[sinr_feed_reg[2:0]] <= prec_exp;
    end
  end

  assign m_sinr_layer = sinr_feed_reg[2:0];

  // ==========================================================================
  // Solve token
  // ==========================================================================
  reg write_last_reg;

  always @(posedge clk) begin
    if (s_handoff) begin
      tok_reg  <= s_f_tok;
      bexp_reg <= s_f_bexp;
      rsc_reg  <= s_f_tok[`THM_TK_PREC] ? s_f_rsc : {`THM_RSCW{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_last_reg <= 1'b0;
    end else begin
      write_last_reg <= s_tail_go;
    end
  end

  assign m_tok_valid = s_t_active & s_tail_done & (sinr_count_reg == s_t_nl) & ~write_last_reg;
  assign m_fire      = m_tok_valid & m_tok_ready;

  integer k;

  always @(*) begin
    m_tok_data               = {`THM_SK_W{1'b0}};
    m_tok_data[`THM_SK_TASK] = tok_reg;
    m_tok_data[`THM_SK_PSET] = s_t_set;
    m_tok_data[`THM_SK_FLAG] = s_t_flag;
    m_tok_data[`THM_SK_BEXP] = bexp_reg;
    m_tok_data[`THM_SK_RSC]  = rsc_reg;
    for (k = 0; k < NLMAX; k = k + 1) begin
      if (!s_t_flag && k < s_t_nl) begin
        m_tok_data[SINRE_LOW+`THM_SINREW*k+:`THM_SINREW] = sinr_exp[k];
        if (!t_prec) begin
          m_tok_data[SINRM_LOW+`THM_SINRW*k+:`THM_SINRW] = sinr_mant[k];
          m_tok_data[DB_LOW+`THM_DBW*k+:`THM_DBW] = sinr_db[k];
        end
      end
    end
  end

endmodule
