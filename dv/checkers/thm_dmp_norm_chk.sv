// ============================================================================
// thm_dmp_norm_chk.sv : bound assertions of the precoder normalization
// ============================================================================
`include "thm_defs.vh"

module thm_dmp_norm_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      start,
    input logic [      `THM_NLW-1:0] start_nl,
    input logic                      start_dead,
    input logic [`THM_NL*`THM_SINREW-1:0] start_exp,
    input logic [               2:0] state,
    input logic                      half,
    input logic                      done,
    input logic                      tok_leave,
    input logic                      s_x_ready,
    input logic                      ram_we,
    input logic [`THM_DMP_BUFAW-1:0] ram_waddr,
    input logic                      rd_issue,
    input logic                      row_busy,
    input logic                      weight_issue,
    input logic [ `THM_DMP_SHSW-1:0] mul_shift,
    input logic [`THM_DMP_LANES-1:0] mul_lanes
);

  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_ARRIVE = 3'd1;
  localparam logic [2:0] ST_WEIGHT = 3'd5;
  localparam logic [2:0] ST_DONE = 3'd6;

  // --------------------------------------------------------------------------
  // Buffer use
  // --------------------------------------------------------------------------
  a_write_front_half :
  assert property (@(posedge clk) disable iff (in_reset)
    ram_we |-> (ram_waddr[`THM_DMP_BUFAW-1] == half) && ((state == ST_ARRIVE) || (state == ST_WEIGHT)));
  // The weights read the buffer only while no rows are read out
  a_read_port :
  assert property (@(posedge clk) disable iff (in_reset) rd_issue |-> !row_busy);
  a_done_rows_idle :
  assert property (@(posedge clk) disable iff (in_reset) tok_leave |-> (state == ST_DONE) && !row_busy);
  a_done_once :
  assert property (@(posedge clk) disable iff (in_reset) done |=> !done);
  a_start_idle :
  assert property (@(posedge clk) disable iff (in_reset) start |-> (state == ST_IDLE));
  a_x_arrive :
  assert property (@(posedge clk) disable iff (in_reset) s_x_ready |-> (state == ST_ARRIVE));

  // --------------------------------------------------------------------------
  // Layer exponents of a PRB that is normalized
  // --------------------------------------------------------------------------
  // f_k differs between layers only by the layer exponents, so the walk
  // keeps three bits of F - f_k
  function automatic int exp_spread(input logic [`THM_NL*`THM_SINREW-1:0] exps,
                                    input logic [`THM_NLW-1:0] nl);
    int top = -128;
    int low = 127;
    for (int k = 0; k < `THM_NL; k++) begin
      if (k < int'(nl)) begin
        if (int'($signed(exps[`THM_SINREW*k+:`THM_SINREW])) > top) top = int'($signed(exps[`THM_SINREW*k+:`THM_SINREW]));
        if (int'($signed(exps[`THM_SINREW*k+:`THM_SINREW])) < low) low = int'($signed(exps[`THM_SINREW*k+:`THM_SINREW]));
      end
    end
    return top - low;
  endfunction

  a_exp_spread :
  assert property (@(posedge clk) disable iff (in_reset)
    start && !start_dead |-> (start_nl >= 4'd1) && (start_nl <= 4'd8) && (exp_spread(start_exp, start_nl) <= 6));

  // --------------------------------------------------------------------------
  // Weight products
  // --------------------------------------------------------------------------
  // Stage 4 of the multipliers rounds by shifts of 1 to 40
  for (genvar lane = 0; lane < `THM_DMP_LANES; lane++) begin : g_shift
    a_weight_shift :
    assert property (@(posedge clk) disable iff (in_reset)
      weight_issue && mul_lanes[lane] |->
        (mul_shift[`THM_DMP_SHW*lane+:`THM_DMP_SHW] >= 6'd1) &&
        (mul_shift[`THM_DMP_SHW*lane+:`THM_DMP_SHW] <= 6'd40));
  end

endmodule

bind thm_dmp_norm thm_dmp_norm_chk u_thm_dmp_norm_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .start_nl    (start_nl),
    .start_dead  (start_dead),
    .start_exp   (start_exp),
    .state       (state_reg),
    .half        (half_reg),
    .done        (done_reg),
    .tok_leave   (tok_leave),
    .s_x_ready   (s_x_ready),
    .ram_we      (ram_we),
    .ram_waddr   (ram_waddr),
    .rd_issue    (rd_issue),
    .row_busy    (row_busy),
    .weight_issue(wt_issue),
    .mul_shift   (mul_shift),
    .mul_lanes   (mul_lanes)
);
