// ============================================================================
// thm_seq_cpl_fv.sv : proof harness of the completion writer
// ============================================================================
`include "thm_defs.vh"

module thm_seq_cpl_fv (
    input logic               clk,
    input logic               rst_n,
    input logic [`THM_AW-1:0] cfg_cbase,
    input logic [       15:0] cfg_csize,
    input logic [       15:0] cfg_chead,
    input logic               cfg_creset,
    input logic               cfg_cpl_hold,
    input logic [        1:0] cand,
    input logic [        3:0] cand_ctx,
    input logic [       63:0] cand_tag,
    input logic [       31:0] cand_index,
    input logic [        5:0] cand_status,
    input logic               m_cw_ready,
    input logic               s_cpl_done,
    input logic               s_cpl_fail,
    input logic               s_cpl_aw,
    input logic               ctx_abort
);

  logic               m_cw_valid;
  logic [`THM_AW-1:0] m_cw_addr;
  logic [`THM_DW-1:0] m_cw_data;
  logic [       15:0] st_ctail;
  logic               ev_cpl_ok;
  logic               ev_cpl_fail;
  logic               m_cw_abort;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  // The running sums only ride along in the entry, so they are tied off.
  thm_seq_cpl dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_cbase   (cfg_cbase),
      .cfg_csize   (cfg_csize),
      .cfg_chead   (cfg_chead),
      .cfg_creset  (cfg_creset),
      .cfg_cpl_hold(cfg_cpl_hold),
      .cand        (cand),
      .cand_ctx    (cand_ctx),
      .cand_tag    (cand_tag),
      .cand_index  (cand_index),
      .cand_status (cand_status),
      .cand_tasks  (32'd0),
      .cand_flagged(32'd0),
      .cand_cov    ({(`THM_RINGS * `THM_TASKSW) {1'b0}}),
      .cand_llr_sat(64'd0),
      .cand_hhy_sat(64'd0),
      .cand_sinr   (256'd0),
      .done        (),
      .done_ring   (),
      .m_cw_valid  (m_cw_valid),
      .m_cw_ready  (m_cw_ready),
      .m_cw_addr   (m_cw_addr),
      .m_cw_data   (m_cw_data),
      .m_cw_strb   (),
      .m_cw_last   (),
      .m_cw_ctx    (),
      .m_cw_abort  (m_cw_abort),
      .m_cbnd_lo   (),
      .m_cbnd_hi   (),
      .s_cpl_done  (s_cpl_done),
      .s_cpl_fail  (s_cpl_fail),
      .s_cpl_aw    (s_cpl_aw),
      .ctx_abort   (ctx_abort),
      .st_ctail    (st_ctail),
      .ev_cpl_ok   (ev_cpl_ok),
      .ev_cpl_fail (ev_cpl_fail)
  );

  // --------------------------------------------------------------------------
  // Write tracking
  // --------------------------------------------------------------------------
  logic               started = 1'b0;
  logic               live_reg;
  logic               outstanding_reg;
  logic               retry_reg;
  logic [`THM_AW-1:0] retry_addr_reg;
  logic               wait_reg;
  logic [`THM_AW-1:0] addr_reg;
  logic [`THM_DW-1:0] data_reg;
  logic [       15:0] tail_reg;
  logic [       15:0] csize_reg;
  logic               ok_reg;
  logic               creset_reg;
  logic               begun_reg;
  logic               abort_reg;

  wire                accept = m_cw_valid && m_cw_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      started         <= 1'b1;
      live_reg        <= 1'b0;
      outstanding_reg <= 1'b0;
      retry_reg       <= 1'b0;
    end else begin
      live_reg <= 1'b1;
      if (accept) begin
        outstanding_reg <= 1'b1;
        retry_reg       <= 1'b0;
      end else if (s_cpl_done || s_cpl_fail) begin
        outstanding_reg <= 1'b0;
      end
      if (ev_cpl_fail) begin
        retry_reg      <= 1'b1;
        retry_addr_reg <= m_cw_addr;
      end
    end
  end

  // The entry's first AW, counted over its resends
  always @(posedge clk) begin
    if (accept && !retry_reg) begin
      begun_reg <= 1'b0;
      abort_reg <= 1'b0;
    end else if (s_cpl_aw && !begun_reg) begin
      begun_reg <= 1'b1;
      abort_reg <= ctx_abort;
    end
  end

  always @(posedge clk) begin
    wait_reg   <= m_cw_valid && !m_cw_ready;
    addr_reg   <= m_cw_addr;
    data_reg   <= m_cw_data;
    tail_reg   <= st_ctail;
    csize_reg  <= cfg_csize;
    ok_reg     <= ev_cpl_ok;
    creset_reg <= cfg_creset;
  end

  // --------------------------------------------------------------------------
  // Write channel rules
  // --------------------------------------------------------------------------
  // A response or an AW only follows an accepted write, and OKAY and failure
  // never come together.
  always @(*) begin
    if (started && rst_n) begin
      assume (!(s_cpl_done && s_cpl_fail));
      assume (!(s_cpl_done || s_cpl_fail) || outstanding_reg);
      assume (!s_cpl_aw || outstanding_reg);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  wire [15:0] tail_inc = tail_reg + 16'd1;
  wire [15:0] tail_step = (tail_inc == csize_reg) ? 16'd0 : tail_inc;

  always @(*) begin
    if (started) begin
      a_one_outstanding : assert (!m_cw_valid || !outstanding_reg);
      a_event_matched : assert (!(ev_cpl_ok || ev_cpl_fail) || outstanding_reg);
      a_retry_same : assert (!retry_reg || m_cw_addr == retry_addr_reg);
      a_abort_first_aw : assert (!(outstanding_reg || retry_reg) || m_cw_abort == abort_reg);
    end
    if (started && live_reg && rst_n) begin
      a_cw_stable : assert (!wait_reg || (m_cw_valid && m_cw_addr == addr_reg && m_cw_data == data_reg));
      a_tail_on_okay : assert (st_ctail == tail_reg || ok_reg || creset_reg);
      a_tail_step : assert (!ok_reg || creset_reg || st_ctail == tail_step);
    end
  end

  // --------------------------------------------------------------------------
  // Invariants of the state machine
  // --------------------------------------------------------------------------
  always @(*) begin
    if (started) begin
      a_state : assert (dut.state_reg <= 3'd4);
      a_wait : assert (outstanding_reg == (dut.state_reg == 3'd2));
      a_retry_state : assert (!retry_reg || (dut.state_reg != 3'd0 && dut.state_reg != 3'd2));
      a_begun : assert (!(outstanding_reg || retry_reg) || dut.begun_reg == begun_reg);
      a_hold_retry : assert (!(dut.state_reg == 3'd3 || dut.state_reg == 3'd4) || retry_reg);
      a_begun_first : assert (dut.state_reg != 3'd1 || retry_reg || !dut.begun_reg);
      a_abort_begun : assert (dut.begun_reg || !dut.abort_reg);
    end
  end

endmodule
