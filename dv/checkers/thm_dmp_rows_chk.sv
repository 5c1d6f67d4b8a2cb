// ============================================================================
// thm_dmp_rows_chk.sv : bound assertions of the precoder row readout
// ============================================================================
`include "thm_defs.vh"

module thm_dmp_rows_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      start,
    input logic                      start_half,
    input logic                      s_we,
    input logic [`THM_DMP_BUFAW-1:0] s_waddr,
    input logic                      row_issue,
    input logic                      row_busy,
    input logic                      read,
    input logic [`THM_DMP_BUFAW-1:0] raddr,
    input logic                      m_valid,
    input logic                      m_last
);

  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  // --------------------------------------------------------------------------
  // Halves held from the hand-over of their weights until the 16th row leaves
  // --------------------------------------------------------------------------
  logic [1:0] held;
  logic       out_half;
  logic [4:0] rows_out;
  logic [4:0] pushes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held     <= 2'b00;
      out_half <= 1'b0;
      rows_out <= 5'd0;
      pushes   <= 5'd0;
    end else begin
      if (start) begin
        held[start_half] <= 1'b1;
        out_half         <= start_half;
        rows_out         <= 5'd0;
      end else if (row_issue) begin
        rows_out <= rows_out + 5'd1;
      end
      if (m_valid && m_last) held[out_half] <= 1'b0;
      if (m_valid) pushes <= m_last ? 5'd0 : pushes + 5'd1;
    end
  end

  a_half_not_overwritten :
  assert property (@(posedge clk) disable iff (in_reset) s_we |-> !held[s_waddr[`THM_DMP_BUFAW-1]]);
  a_start_free :
  assert property (@(posedge clk) disable iff (in_reset) start |-> !row_busy && (held == 2'b00));

  // --------------------------------------------------------------------------
  // Every row once, in order
  // --------------------------------------------------------------------------
  a_rows_in_order :
  assert property (@(posedge clk) disable iff (in_reset)
    row_issue |-> read && (raddr == {out_half, rows_out[3:0], 1'b0}) && (rows_out < 5'd16));
  a_rows_once :
  assert property (@(posedge clk) disable iff (in_reset) rows_out <= 5'd16);
  a_rows_all :
  assert property (@(posedge clk) disable iff (in_reset) start |-> (rows_out == 5'd16) || (rows_out == 5'd0));
  a_upper_follows :
  assert property (@(posedge clk) disable iff (in_reset)
    read && raddr[0] |-> (raddr[`THM_DMP_BUFAW-1:1] == {out_half, rows_out[3:0] - 4'd1}));
  a_row_last :
  assert property (@(posedge clk) disable iff (in_reset) m_valid |-> (m_last == (pushes == 5'd15)));
  a_row_count :
  assert property (@(posedge clk) disable iff (in_reset) m_valid && m_last |-> (rows_out == 5'd16));

endmodule

bind thm_dmp_rows thm_dmp_rows_chk u_thm_dmp_rows_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .start_half(start_half),
    .s_we      (s_we),
    .s_waddr   (s_waddr),
    .row_issue (row_issue),
    .row_busy  (row_busy),
    .read      (read),
    .raddr     (read ? {half_reg, row_reg, grp_reg} : s_raddr),
    .m_valid   (m_valid),
    .m_last    (m_last)
);
