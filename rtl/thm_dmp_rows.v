// ============================================================================
// thm_dmp_rows.v : precoder weight buffer and row readout
// ============================================================================
`include "thm_defs.vh"

module thm_dmp_rows (
    input  wire                      clk,
    input  wire                      rst_n,
    // PRB handed over after its token
    input  wire                      start,
    input  wire                      start_half,
    input  wire [      `THM_NLW-1:0] start_nl,
    input  wire                      start_dead,
    input  wire [     `THM_SATW-1:0] start_wsat,
    // Normalization port
    input  wire                      s_we,
    input  wire [`THM_DMP_BUFAW-1:0] s_waddr,
    input  wire [ `THM_DMP_BUFW-1:0] s_wdata,
    input  wire                      s_re,
    input  wire [`THM_DMP_BUFAW-1:0] s_raddr,
    output wire [ `THM_DMP_BUFW-1:0] s_rdata,
    // Rows to the output queue
    input  wire                      credit_ok,
    output wire                      row_issue,
    output wire                      row_busy,
    output wire                      m_valid,
    output wire [    `THM_LLRDW-1:0] m_data,
    output wire [    `THM_LLRCW-1:0] m_cnt,
    output wire                      m_last,
    output wire [     `THM_SATW-1:0] m_sat
);

  localparam ROWW = 4;
  localparam ADDRW = `THM_DMP_BUFAW;
  localparam WORDS = 64;
  localparam HALFW = `THM_DMP_BUFW;

  reg                  busy_reg;
  reg                  half_reg;
  reg  [     ROWW-1:0] row_reg;
  reg                  grp_reg;
  reg  [ `THM_NLW-1:0] nl_reg;
  reg                  dead_reg;
  reg  [`THM_SATW-1:0] wsat_reg;
  reg                  lo_v_reg;
  reg                  v_reg;
  reg                  last_reg;
  reg  [    HALFW-1:0] lo_reg;
  wire [    HALFW-1:0] rdata;

  // A row takes its credit with its lower half, and its upper half is read
  // in the next cycle whatever the credit
  wire                 two_groups = (nl_reg > 4'd4);
  wire                 read = row_issue || grp_reg;
  wire                 row_end = read && (grp_reg || !two_groups);

  assign row_issue = busy_reg && !grp_reg && credit_ok;
  assign row_busy  = busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      grp_reg  <= 1'b0;
      v_reg    <= 1'b0;
      lo_v_reg <= 1'b0;
    end else begin
      if (start) begin
        busy_reg <= 1'b1;
      end else if (row_end && (row_reg == 4'd15)) begin
        busy_reg <= 1'b0;
      end
      grp_reg  <= row_issue && two_groups;
      v_reg    <= row_end;
      lo_v_reg <= row_issue && two_groups;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      half_reg <= start_half;
      row_reg  <= 4'd0;
      nl_reg   <= start_nl;
      dead_reg <= start_dead;
      wsat_reg <= start_wsat;
    end else if (row_end) begin
      row_reg <= row_reg + 4'd1;
    end
    last_reg <= row_end && (row_reg == 4'd15);
    if (lo_v_reg) begin
      lo_reg <= rdata;
    end
  end

  assign m_valid = v_reg;
  assign m_data  = dead_reg ? {`THM_LLRDW{1'b0}} : (two_groups ? {rdata, lo_reg} : {{HALFW{1'b0}}, rdata});
  assign m_cnt = {nl_reg, 2'b00};
  assign m_last = last_reg;
  assign m_sat = wsat_reg;
  assign s_rdata = rdata;

  // --------------------------------------------------------------------------
  // Buffer, one half of a row in each word
  // --------------------------------------------------------------------------
  thm_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(HALFW),
      .ADDRW(ADDRW)
  ) u_buffer (
      .clk  (clk),
      .we   (s_we),
      .waddr(s_waddr),
      .wdata(s_wdata),
      .re   (read || s_re),
      .raddr(read ? {half_reg, row_reg, grp_reg} : s_raddr),
      .rdata(rdata)
  );

endmodule
