// ============================================================================
// thm_ldl_rq.v : LDL reciprocal requests and results
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_rq (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [       `THM_NL-1:0] s_pivot,
    input  wire [   `THM_LDL_WB-1:0] s_pivot_value,
    input  wire [       `THM_NL-1:0] s_den,
    input  wire [       `THM_NL-1:0] s_beta,
    input  wire                      s_var,
    output reg  [   `THM_LAYERW-1:0] m_pick_layer,
    input  wire [     `THM_VARW-1:0] s_var_pick,
    input  wire [ `THM_LDL_DENW-1:0] s_den_pick,
    input  wire [   `THM_LDL_BW-1:0] s_beta_pick,
    input  wire                      s_cov_pivot,
    input  wire [   `THM_LDL_WB-1:0] s_cov_value,
    input  wire [`THM_LDL_CTAGW-1:0] s_cov_tag,
    output wire                      m_cov_taken,
    output wire                      m_busy,
    output wire                      m_valid,
    output wire [  `THM_LDL_RQW-1:0] m_kind,
    output wire [   `THM_LAYERW-1:0] m_layer,
    output wire [     `THM_RCPW-1:0] m_r,
    output wire [    `THM_RCPEW-1:0] m_e,
    output wire                      m_cov_valid,
    output wire [`THM_LDL_CTAGW-1:0] m_cov_tag
);

  localparam NLMAX = 8;
  localparam RECIP_STAGES = 5;
  localparam XW = 52;
  localparam signed [28:0] PIVOT_MIN = 29'sd256;

  `include "thm_ldl_ops.vh"

  // ==========================================================================
  // Requests
  // ==========================================================================
  // A pivot goes to the reciprocal in the cycle after it is formed, ahead of
  // every waiting request, because it is on the critical path of the
  // factorization. Two pivots are never formed in one cycle.
  reg     [NLMAX-1:0] sig_pend_reg;
  reg     [NLMAX-1:0] den_pend_reg;
  reg     [NLMAX-1:0] beta_pend_reg;

  reg                 rq_valid_reg;
  reg     [   XW-1:0] rq_x_reg;
  reg     [      4:0] rq_tag_reg;

  reg                 pick;
  reg     [      1:0] pick_kind;
  reg     [NLMAX-1:0] pick_mask;
  wire                bypass = |s_pivot;
  integer             c;

  always @(*) begin
    pick         = 1'b0;
    pick_kind    = RQ_D;
    m_pick_layer = 3'd0;
    for (c = NLMAX - 1; c >= 0; c = c - 1) begin
      if (beta_pend_reg[c]) begin
        pick         = 1'b1;
        pick_kind    = RQ_BETA;
        m_pick_layer = c[2:0];
      end
    end
    for (c = NLMAX - 1; c >= 0; c = c - 1) begin
      if (den_pend_reg[c]) begin
        pick         = 1'b1;
        pick_kind    = RQ_DEN;
        m_pick_layer = c[2:0];
      end
    end
    for (c = NLMAX - 1; c >= 0; c = c - 1) begin
      if (sig_pend_reg[c]) begin
        pick         = 1'b1;
        pick_kind    = RQ_SIG;
        m_pick_layer = c[2:0];
      end
    end
    pick_mask = (pick && !bypass) ? (8'd1 << m_pick_layer) : 8'd0;
  end

  // A covariance pivot takes the cycles that the factor and tail requests
  // leave, because those serve the older task.
  wire cov_pick = s_cov_pivot & ~bypass & ~pick;

  assign m_cov_taken = cov_pick;

  // Zero and negative inputs belong to flagged or clamped cases. They are
  // replaced by 1 so that the result stays defined.
  reg [XW-1:0] pick_x;

  always @(*) begin
    case (pick_kind)
      RQ_SIG: pick_x = (s_var_pick != 16'd0) ? {{(XW - 16) {1'b0}}, s_var_pick} : 52'd1;
      RQ_DEN: pick_x = (s_den_pick != 52'd0) ? s_den_pick : 52'd1;
      default: pick_x = ($signed(s_beta_pick) > 23'sd0) ? {{(XW - 23) {1'b0}}, s_beta_pick} : 52'd1;
    endcase
  end

  reg [2:0] bypass_layer;

  always @(*) begin
    bypass_layer = 3'd0;
    for (c = 0; c < NLMAX; c = c + 1) begin
      if (s_pivot[c]) begin
        bypass_layer = c[2:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_valid_reg  <= 1'b0;
      sig_pend_reg  <= {NLMAX{1'b0}};
      den_pend_reg  <= {NLMAX{1'b0}};
      beta_pend_reg <= {NLMAX{1'b0}};
    end else begin
      rq_valid_reg <= pick | bypass | cov_pick;
      sig_pend_reg  <= (sig_pend_reg & ~((pick_kind == RQ_SIG) ? pick_mask : 8'd0)) |
          (s_var ? 8'hff : 8'd0);
      den_pend_reg <= (den_pend_reg & ~((pick_kind == RQ_DEN) ? pick_mask : 8'd0)) | s_den;
      beta_pend_reg <= (beta_pend_reg & ~((pick_kind == RQ_BETA) ? pick_mask : 8'd0)) | s_beta;
    end
  end

  // A pivot below the threshold is raised to it. Its task is flagged anyway,
  // and the raise keeps e at 8 or more, so the l shift (e - 1) and the beta
  // shift (emin - 2) of the task stay positive.
  wire pivot_low = $signed(s_pivot_value) < PIVOT_MIN;

  always @(posedge clk) begin
    if (bypass) begin
      rq_x_reg <= pivot_low ? {{(XW - 29) {1'b0}}, PIVOT_MIN} : {{(XW - 29) {1'b0}}, s_pivot_value};
    end else if (cov_pick) begin
      rq_x_reg <= {{(XW - 29) {1'b0}}, s_cov_value};
    end else begin
      rq_x_reg <= pick_x;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_tag_reg <= 5'd0;
    end else if (bypass) begin
      rq_tag_reg <= {RQ_D, bypass_layer};
    end else begin
      rq_tag_reg <= {pick_kind, m_pick_layer};
    end
  end

  // ==========================================================================
  // Reciprocal
  // ==========================================================================
  wire recip_valid;

  thm_recip #(
      .XW(XW),
      .EW(6)
  ) u_recip (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rq_valid_reg),
      .s_x    (rq_x_reg),
      .m_valid(recip_valid),
      .m_r    (m_r),
      .m_e    (m_e)
  );

  // Covariance results carry a tag of their own, context and pivot.
  reg [5:0] cov_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cov_tag_reg <= 6'd0;
    end else begin
      cov_tag_reg <= {cov_pick, s_cov_tag};
    end
  end

  reg [4:0] tag_reg[0:RECIP_STAGES-1];
  reg [5:0] ctag_reg[0:RECIP_STAGES-1];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 0; stage < RECIP_STAGES; stage = stage + 1) begin
        tag_reg[stage]  <= 5'd0;
        ctag_reg[stage] <= 6'd0;
      end
    end else begin
      tag_reg[0]  <= rq_tag_reg;
      ctag_reg[0] <= cov_tag_reg;
      for (stage = 1; stage < RECIP_STAGES; stage = stage + 1) begin
        tag_reg[stage]  <= tag_reg[stage-1];
        ctag_reg[stage] <= ctag_reg[stage-1];
      end
    end
  end

  wire cov_result = ctag_reg[RECIP_STAGES-1][5];

  assign m_valid     = recip_valid & ~cov_result;
  assign m_kind      = tag_reg[RECIP_STAGES-1][4:3];
  assign m_layer     = tag_reg[RECIP_STAGES-1][2:0];
  assign m_busy      = rq_valid_reg;
  assign m_cov_valid = recip_valid & cov_result;
  assign m_cov_tag   = ctag_reg[RECIP_STAGES-1][4:0];

endmodule
