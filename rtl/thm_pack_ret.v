// ============================================================================
// thm_pack_ret.v : per-job sums, mean SINR and retire reports
// ============================================================================
`include "thm_defs.vh"

module thm_pack_ret (
    input  wire                        clk,
    input  wire                        rst_n,
    // Retired task
    input  wire                        s_valid,
    output wire                        s_ready,
    input  wire [       `THM_CTXW-1:0] s_ctx,
    input  wire                        s_first,
    input  wire                        s_last,
    input  wire                        s_err,
    input  wire                        s_flag,
    input  wire                        s_cflag,
    input  wire [       `THM_SATW-1:0] s_llr_sat,
    input  wire [       `THM_SATW-1:0] s_hhy_sat,
    input  wire [`THM_NL*`THM_DBW-1:0] s_db,
    // Retire report
    output wire                        m_ret_valid,
    input  wire                        m_ret_ready,
    output wire [       `THM_CTXW-1:0] m_ret_ctx,
    output wire                        m_ret_last,
    output wire                        m_ret_err,
    output wire [     `THM_TASKSW-1:0] m_ret_tasks,
    output wire [     `THM_TASKSW-1:0] m_ret_flagged,
    output wire [     `THM_TASKSW-1:0] m_ret_cov,
    output wire [      `THM_JSATW-1:0] m_ret_llr_sat,
    output wire [      `THM_JSATW-1:0] m_ret_hhy_sat,
    output wire [`THM_NL*`THM_DBW-1:0] m_ret_sinr
);

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  localparam R_IDLE = 3'd0;
  localparam R_SUM = 3'd1;
  localparam R_LOAD = 3'd2;
  localparam R_DIV = 3'd3;
  localparam R_ROUND = 3'd4;
  localparam R_SIGN = 3'd5;
  localparam R_OUT = 3'd6;

  // A job has at most 1,092 tasks, so a SINR sum of 16-bit terms fits 27 bits.
  localparam SW = 27;

  reg  [            2:0] state_reg;
  reg  [            3:0] step_reg;

  // --------------------------------------------------------------------------
  // Sums per context
  // --------------------------------------------------------------------------
  reg  [           15:0] tasks_sum_reg                                                   [0:3];
  reg  [           15:0] flagged_sum_reg                                                 [0:3];
  reg  [`THM_TASKSW-1:0] cov_sum_reg                                                     [0:3];
  reg  [           31:0] llr_sum_reg                                                     [0:3];
  reg  [           31:0] hhy_sum_reg                                                     [0:3];
  reg  [           15:0] count_sum_reg                                                   [0:3];
  reg  [       8*SW-1:0] sinr_sum_reg                                                    [0:3];

  reg  [            1:0] ctx_reg;
  reg                    last_reg;
  reg                    err_reg;

  reg  [           15:0] tasks_reg;
  reg  [           15:0] flagged_reg;
  reg  [`THM_TASKSW-1:0] cov_reg;
  reg  [           31:0] llr_reg;
  reg  [           31:0] hhy_reg;
  reg  [           15:0] count_reg;
  reg  [       8*SW-1:0] sinr_reg;

  wire [           15:0] tasks_base = s_first ? 16'd0 : tasks_sum_reg[ctx_reg];
  wire [           15:0] flagged_base = s_first ? 16'd0 : flagged_sum_reg[ctx_reg];
  wire [`THM_TASKSW-1:0] cov_base = s_first ? {`THM_TASKSW{1'b0}} : cov_sum_reg[ctx_reg];
  wire [           31:0] llr_base = s_first ? 32'd0 : llr_sum_reg[ctx_reg];
  wire [           31:0] hhy_base = s_first ? 32'd0 : hhy_sum_reg[ctx_reg];
  wire [           15:0] count_base = s_first ? 16'd0 : count_sum_reg[ctx_reg];
  wire [       8*SW-1:0] sinr_base = s_first ? {8 * SW{1'b0}} : sinr_sum_reg[ctx_reg];

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= R_IDLE;
    end else begin
      case (state_reg)
        R_IDLE:  if (s_valid) state_reg <= R_SUM;
        R_SUM:   state_reg <= R_LOAD;
        R_LOAD:  state_reg <= R_DIV;
        R_DIV:   if (step_reg == 4'd15) state_reg <= R_ROUND;
        R_ROUND: state_reg <= R_SIGN;
        R_SIGN:  state_reg <= R_OUT;
        R_OUT:   if (m_ret_ready) state_reg <= R_IDLE;
        default: state_reg <= R_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_reg <= 4'd0;
    end else if (state_reg == R_DIV) begin
      step_reg <= step_reg + 4'd1;
    end else begin
      step_reg <= 4'd0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_reg  <= 2'd0;
      last_reg <= 1'b0;
      err_reg  <= 1'b0;
    end else if (state_reg == R_IDLE && s_valid) begin
      ctx_reg  <= s_ctx;
      last_reg <= s_last;
      err_reg  <= s_err;
    end
  end

  // --------------------------------------------------------------------------
  // Sum update
  // --------------------------------------------------------------------------
  // The task's fields are read in the cycle after the task is taken, without a
  // copy. The packer changes them only when it takes its next token, at the
  // end of that cycle at the earliest.
  integer layer;

  always @(posedge clk) begin
    if (state_reg == R_SUM) begin
      tasks_reg   <= tasks_base + 16'd1;
      flagged_reg <= flagged_base + {15'd0, s_flag};
      cov_reg     <= cov_base + {{(`THM_TASKSW - 1) {1'b0}}, s_cflag};
      llr_reg     <= llr_base + {16'd0, s_llr_sat};
      hhy_reg     <= hhy_base + {16'd0, s_hhy_sat};
      count_reg   <= count_base + {15'd0, !s_flag};
      for (layer = 0; layer < 8; layer = layer + 1) begin
        sinr_reg[SW*layer+:SW] <= sinr_base[SW*layer+:SW] +
                                  {{(SW - 16) {s_db[16*layer+15]}}, s_db[16*layer+:16]};
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == R_LOAD) begin
      tasks_sum_reg[ctx_reg]   <= tasks_reg;
      flagged_sum_reg[ctx_reg] <= flagged_reg;
      cov_sum_reg[ctx_reg]     <= cov_reg;
      llr_sum_reg[ctx_reg]     <= llr_reg;
      hhy_sum_reg[ctx_reg]     <= hhy_reg;
      count_sum_reg[ctx_reg]   <= count_reg;
      sinr_sum_reg[ctx_reg]    <= sinr_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Mean SINR per layer
  // --------------------------------------------------------------------------
  // Restoring division of |sum| by the unflagged count, one quotient bit a
  // cycle for all eight layers. The quotient is below 2^16 because every term
  // is a 16-bit value, so the top bits of |sum| start as the remainder. Ties
  // round up, so a negative sum rounds its magnitude up only above a half.
  reg [ 16:0] rem_reg  [0:7];
  reg [ 15:0] low_reg  [0:7];
  reg [ 15:0] quo_reg  [0:7];
  reg [  7:0] neg_reg;
  reg [127:0] mean_reg;

  genvar lane;
  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_div
      wire [SW-1:0] sum = sinr_reg[SW*lane+:SW];
      wire [SW-1:0] mag = sum[SW-1] ? -sum : sum;
      wire [  16:0] trial = {rem_reg[lane][15:0], low_reg[lane][15]};
      wire          fits = (trial >= {1'b0, count_reg});
      wire [  16:0] twice = {rem_reg[lane][15:0], 1'b0};
      wire          up = neg_reg[lane] ? (twice > {1'b0, count_reg}) : (twice >= {1'b0, count_reg});
      wire [  15:0] rounded = quo_reg[lane] + {15'd0, up};
      wire [  15:0] limited = (neg_reg[lane] || !rounded[15]) ? rounded : 16'd32767;

      always @(posedge clk) begin
        case (state_reg)
          R_LOAD: begin
            rem_reg[lane] <= {{(33 - SW) {1'b0}}, mag[SW-1:16]};
            low_reg[lane] <= mag[15:0];
            neg_reg[lane] <= sum[SW-1];
          end
          R_DIV: begin
            rem_reg[lane] <= fits ? trial - {1'b0, count_reg} : trial;
            quo_reg[lane] <= {quo_reg[lane][14:0], fits};
            low_reg[lane] <= {low_reg[lane][14:0], 1'b0};
          end
          R_ROUND: quo_reg[lane] <= (count_reg == 16'd0) ? 16'd0 : limited;
          R_SIGN: begin
            mean_reg[16*lane+:16] <= neg_reg[lane] ? 16'd0 - quo_reg[lane] : quo_reg[lane];
          end
          default: ;
        endcase
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign s_ready       = (state_reg == R_IDLE);
  assign m_ret_valid   = (state_reg == R_OUT);
  assign m_ret_ctx     = ctx_reg;
  assign m_ret_last    = last_reg;
  assign m_ret_err     = err_reg;
  assign m_ret_tasks   = tasks_reg;
  assign m_ret_flagged = flagged_reg;
  assign m_ret_cov     = cov_reg;
  assign m_ret_llr_sat = llr_reg;
  assign m_ret_hhy_sat = hhy_reg;
  assign m_ret_sinr    = mean_reg;

endmodule
