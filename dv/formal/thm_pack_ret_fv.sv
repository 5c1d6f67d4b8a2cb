// ============================================================================
// thm_pack_ret_fv.sv : proof harness of the packer's retire reports
// ============================================================================
module thm_pack_ret_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        s_valid,
    input logic [ 1:0] s_ctx,
    input logic        s_first,
    input logic        s_last,
    input logic        s_err,
    input logic        s_flag,
    input logic [15:0] s_llr_sat,
    input logic        m_ret_ready
);

  logic         s_ready;
  logic         m_ret_valid;
  logic [  1:0] m_ret_ctx;
  logic         m_ret_last;
  logic         m_ret_err;
  logic [ 15:0] m_ret_tasks;
  logic [ 15:0] m_ret_flagged;
  logic [ 31:0] m_ret_llr_sat;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  // The mean SINR is arithmetic on the sums and has no part in retirement,
  // so its input is tied off.
  thm_pack_ret dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (s_valid),
      .s_ready      (s_ready),
      .s_ctx        (s_ctx),
      .s_first      (s_first),
      .s_last       (s_last),
      .s_err        (s_err),
      .s_flag       (s_flag),
      .s_cflag      (1'b0),
      .s_llr_sat    (s_llr_sat),
      .s_hhy_sat    (16'd0),
      .s_db         (128'd0),
      .m_ret_valid  (m_ret_valid),
      .m_ret_ready  (m_ret_ready),
      .m_ret_ctx    (m_ret_ctx),
      .m_ret_last   (m_ret_last),
      .m_ret_err    (m_ret_err),
      .m_ret_tasks  (m_ret_tasks),
      .m_ret_flagged(m_ret_flagged),
      .m_ret_llr_sat(m_ret_llr_sat),
      .m_ret_hhy_sat(),
      .m_ret_sinr   ()
  );

  // --------------------------------------------------------------------------
  // Tasks in flight
  // --------------------------------------------------------------------------
  logic        started = 1'b0;
  logic        pend_reg;
  logic        sum_reg;
  logic [ 1:0] ctx_reg;
  logic        first_reg;
  logic        last_reg;
  logic        err_reg;
  logic        flag_reg;
  logic [15:0] llr_reg;
  logic [15:0] tasks_h     [0:3];
  logic [15:0] flagged_h   [0:3];
  logic [31:0] llr_h       [0:3];
  logic [ 3:0] known_reg;

  wire         take = s_valid && s_ready;
  wire         report = m_ret_valid && m_ret_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      started  <= 1'b1;
      pend_reg <= 1'b0;
      sum_reg  <= 1'b0;
    end else begin
      sum_reg <= take;
      if (take) begin
        pend_reg <= 1'b1;
      end else if (report) begin
        pend_reg <= 1'b0;
      end
    end
    if (take) begin
      ctx_reg   <= s_ctx;
      first_reg <= s_first;
      last_reg  <= s_last;
      err_reg   <= s_err;
      flag_reg  <= s_flag;
      llr_reg   <= s_llr_sat;
    end
  end

  // The packer holds a task's fields for the cycle after it is taken
  always @(*) begin
    if (started && rst_n && sum_reg) begin
      assume (s_first == first_reg && s_flag == flag_reg && s_llr_sat == llr_reg);
    end
  end

  // --------------------------------------------------------------------------
  // Job sums, updated at each report
  // --------------------------------------------------------------------------
  // Sums are not reset, so a context's sums are known from its first task on.
  wire [15:0] tasks_exp = (first_reg ? 16'd0 : tasks_h[ctx_reg]) + 16'd1;
  wire [15:0] flagged_exp = (first_reg ? 16'd0 : flagged_h[ctx_reg]) + {15'd0, flag_reg};
  wire [31:0] llr_exp = (first_reg ? 32'd0 : llr_h[ctx_reg]) + {16'd0, llr_reg};

  wire known = first_reg || known_reg[ctx_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      known_reg <= 4'd0;
    end else if (report && first_reg) begin
      known_reg[ctx_reg] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (report) begin
      tasks_h[ctx_reg]   <= tasks_exp;
      flagged_h[ctx_reg] <= flagged_exp;
      llr_h[ctx_reg]     <= llr_exp;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(*) begin
    if (started && rst_n) begin
      a_no_report_idle : assert (!m_ret_valid || pend_reg);
      a_no_take_busy : assert (!s_ready || !pend_reg);
      a_report_task : assert (!m_ret_valid || (m_ret_ctx == ctx_reg && m_ret_last == last_reg &&
                                               m_ret_err == err_reg));
      a_report_sums : assert (!m_ret_valid || !known || (m_ret_tasks == tasks_exp &&
                                               m_ret_flagged == flagged_exp &&
                                               m_ret_llr_sat == llr_exp));
    end
  end

  // --------------------------------------------------------------------------
  // Invariants for the induction
  // --------------------------------------------------------------------------
  wire [2:0] state = dut.state_reg;
  wire       summed = state >= 3'd2 && state <= 3'd6;
  wire       stored = state >= 3'd3 && state <= 3'd6;

  always @(*) begin
    if (started && rst_n) begin
      i_state : assert (state <= 3'd6);
      i_pend : assert (pend_reg == (state != 3'd0));
      i_sum : assert (sum_reg == (state == 3'd1));
      i_fields : assert (!pend_reg || (dut.ctx_reg == ctx_reg && dut.last_reg == last_reg &&
                                       dut.err_reg == err_reg));
      i_regs : assert (!summed || !known || (dut.tasks_reg == tasks_exp && dut.flagged_reg == flagged_exp &&
                                   dut.llr_reg == llr_exp));
    end
  end

  genvar c;
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_ctx
      wire own = stored && ctx_reg == c;

      always @(*) begin
        if (started && rst_n) begin
          i_tasks : assert (!(own ? known : known_reg[c]) || dut.u_probe.tasks[c] == (own ? tasks_exp : tasks_h[c]));
          i_flagged : assert (!(own ? known : known_reg[c]) || dut.u_probe.flagged[c] == (own ? flagged_exp : flagged_h[c]));
          i_llr : assert (!(own ? known : known_reg[c]) || dut.u_probe.llr[c] == (own ? llr_exp : llr_h[c]));
        end
      end
    end
  endgenerate

endmodule

// ============================================================================
// Sum taps
// ============================================================================
module thm_pack_ret_probe (
    input logic [15:0] tasks0,
    input logic [15:0] tasks1,
    input logic [15:0] tasks2,
    input logic [15:0] tasks3,
    input logic [15:0] flagged0,
    input logic [15:0] flagged1,
    input logic [15:0] flagged2,
    input logic [15:0] flagged3,
    input logic [31:0] llr0,
    input logic [31:0] llr1,
    input logic [31:0] llr2,
    input logic [31:0] llr3
);

  wire [15:0] tasks  [0:3];
  wire [15:0] flagged[0:3];
  wire [31:0] llr    [0:3];

  assign tasks[0]   = tasks0;
  assign tasks[1]   = tasks1;
  assign tasks[2]   = tasks2;
  assign tasks[3]   = tasks3;
  assign flagged[0] = flagged0;
  assign flagged[1] = flagged1;
  assign flagged[2] = flagged2;
  assign flagged[3] = flagged3;
  assign llr[0]     = llr0;
  assign llr[1]     = llr1;
  assign llr[2]     = llr2;
  assign llr[3]     = llr3;

endmodule

bind thm_pack_ret thm_pack_ret_probe u_probe (
    .tasks0  (tasks_sum_reg[0]),
    .tasks1  (tasks_sum_reg[1]),
    .tasks2  (tasks_sum_reg[2]),
    .tasks3  (tasks_sum_reg[3]),
    .flagged0(flagged_sum_reg[0]),
    .flagged1(flagged_sum_reg[1]),
    .flagged2(flagged_sum_reg[2]),
    .flagged3(flagged_sum_reg[3]),
    .llr0    (llr_sum_reg[0]),
    .llr1    (llr_sum_reg[1]),
    .llr2    (llr_sum_reg[2]),
    .llr3    (llr_sum_reg[3])
);
