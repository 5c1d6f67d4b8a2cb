// ============================================================================
// thm_dmp_rows_fv.sv : proof harness of the precoder row readout
// ============================================================================
// The writer is free but keeps off the half being read out, as the
// normalization must. Each hand-over must then give 16 beats, rows 0 to 15
// of its half in order, and the beat of the chosen row carries the chosen
// word from its own group.
`include "thm_defs.vh"

module thm_dmp_rows_fv (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      start,
    input logic                      start_half,
    input logic [      `THM_NLW-1:0] start_nl,
    input logic                      start_dead,
    input logic [     `THM_SATW-1:0] start_wsat,
    input logic                      s_we,
    input logic [`THM_DMP_BUFAW-1:0] s_waddr,
    input logic [ `THM_DMP_BUFW-1:0] s_wdata,
    input logic                      s_re,
    input logic [`THM_DMP_BUFAW-1:0] s_raddr,
    input logic                      credit_ok
);

  localparam HALFW = `THM_DMP_BUFW;

  logic [        HALFW-1:0] s_rdata;
  logic                     row_issue;
  logic                     row_busy;
  logic                     m_valid;
  logic [  `THM_LLRDW-1:0] m_data;
  logic [  `THM_LLRCW-1:0] m_cnt;
  logic                     m_last;
  logic [   `THM_SATW-1:0] m_sat;

  logic                     started = 1'b0;
  logic                     active;
  logic                     cur_half;
  logic [    `THM_NLW-1:0] cur_nl;
  logic                     cur_dead;
  logic [   `THM_SATW-1:0] cur_wsat;
  logic [               4:0] issued;
  logic [               4:0] pushes;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  thm_dmp_rows dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .start_half(start_half),
      .start_nl  (start_nl),
      .start_dead(start_dead),
      .start_wsat(start_wsat),
      .s_we      (s_we),
      .s_waddr   (s_waddr),
      .s_wdata   (s_wdata),
      .s_re      (s_re),
      .s_raddr   (s_raddr),
      .s_rdata   (s_rdata),
      .credit_ok (credit_ok),
      .row_issue (row_issue),
      .row_busy  (row_busy),
      .m_valid   (m_valid),
      .m_data    (m_data),
      .m_cnt     (m_cnt),
      .m_last    (m_last),
      .m_sat     (m_sat)
  );

  // --------------------------------------------------------------------------
  // Scoreboard of the PRB being read out
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
      active  <= 1'b0;
      issued  <= 5'd0;
      pushes  <= 5'd0;
    end else begin
      if (start) begin
        active   <= 1'b1;
        cur_half <= start_half;
        cur_nl   <= start_nl;
        cur_dead <= start_dead;
        cur_wsat <= start_wsat;
        issued   <= 5'd0;
        pushes   <= 5'd0;
      end else begin
        if (row_issue) issued <= issued + 5'd1;
        if (m_valid) pushes <= pushes + 5'd1;
        if (m_valid && m_last) active <= 1'b0;
      end
    end
  end

  wire       two = (cur_nl > 4'd4);
  wire [4:0] rows_done = issued - {4'd0, dut.grp_reg};
  wire [5:0] chosen = dut.u_buffer.chosen;
  wire [15:0] word = dut.u_buffer.word_reg;
  wire       lo_hit = (chosen == {cur_half, pushes[3:0], 1'b0});
  wire       hi_hit = (chosen == {cur_half, pushes[3:0], 1'b1});
  wire       read_hit = (chosen == {cur_half, pushes[3:0], two});
  wire       lower_hit = (chosen == {cur_half, rows_done[3:0], 1'b0});

  // --------------------------------------------------------------------------
  // Rules of the normalization
  // --------------------------------------------------------------------------
  always @(*) begin
    if (started && rst_n) begin
      if (start) assume (!active && (start_nl >= 4'd1) && (start_nl <= 4'd8));
      if (s_re) assume (!row_busy);
      if (s_we) assume (!((start || active) && (s_waddr[`THM_DMP_BUFAW-1] == (start ? start_half : cur_half))));
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(*) begin
    if (started && rst_n) begin
      a_beat_active : assert (!m_valid || active);
      a_last : assert (!m_valid || (m_last == (pushes == 5'd15)));
      a_fields : assert (!m_valid || (m_cnt == {cur_nl, 2'b00} && m_sat == cur_wsat));
      a_credit : assert (!row_issue || (credit_ok && active && issued < 5'd16));
      a_dead : assert (!(m_valid && cur_dead) || m_data == {`THM_LLRDW{1'b0}});
      a_lower : assert (!(m_valid && !cur_dead) ||
                        (m_data[HALFW-1] == lo_hit && (!lo_hit || m_data[15:0] == word)));
      a_upper : assert (!(m_valid && !cur_dead) || (two ?
                        (m_data[2*HALFW-1] == hi_hit && (!hi_hit || m_data[HALFW+15:HALFW] == word)) :
                        (m_data[2*HALFW-1:HALFW] == {HALFW{1'b0}})));
    end
  end

  // A whole PRB of each width reaches its last beat with the chosen word
  always @(*) begin
    if (started && rst_n) begin
      c_last_two : cover (m_valid && m_last && two && !cur_dead && hi_hit);
      c_last_one : cover (m_valid && m_last && !two && !cur_dead && lo_hit);
    end
  end

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  always @(*) begin
    if (started && rst_n) begin
      i_idle : assert (active || (!dut.busy_reg && !dut.grp_reg && !dut.v_reg));
      i_counts : assert (!active || (issued <= 5'd16 && pushes <= 5'd15 && rows_done == pushes + dut.v_reg));
      i_busy : assert (!active || (dut.busy_reg == (rows_done < 5'd16)));
      i_fields : assert (!active || (dut.half_reg == cur_half && dut.nl_reg == cur_nl &&
                         dut.dead_reg == cur_dead && dut.wsat_reg == cur_wsat && dut.row_reg == rows_done[3:0]));
      i_upper : assert (!dut.grp_reg || (two && dut.busy_reg && dut.lo_v_reg));
      i_lower_wait : assert (dut.lo_v_reg == dut.grp_reg);
      i_last : assert (!dut.v_reg || (dut.last_reg == (pushes == 5'd15)));
      i_read : assert (!(active && dut.v_reg) ||
                       (dut.rdata[HALFW-1] == read_hit && (!read_hit || dut.rdata[15:0] == word)));
      i_lower_read : assert (!(active && dut.lo_v_reg) ||
                             (dut.rdata[HALFW-1] == lower_hit && (!lower_hit || dut.rdata[15:0] == word)));
      i_lower_held : assert (!(active && dut.v_reg && two) ||
                             (dut.lo_reg[HALFW-1] == lo_hit && (!lo_hit || dut.lo_reg[15:0] == word)));
    end
  end

endmodule
