// ============================================================================
// thm_seq_cpl.v : completion entry writer
// ============================================================================
`include "thm_defs.vh"

module thm_seq_cpl (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Configuration
    input  wire [                    `THM_AW-1:0] cfg_cbase,
    input  wire [                 `THM_RINGW-1:0] cfg_csize,
    input  wire [                 `THM_RINGW-1:0] cfg_chead,
    input  wire                                   cfg_creset,
    input  wire                                   cfg_cpl_hold,
    // Entries offered by the rings, ring r in slice r
    input  wire [                 `THM_RINGS-1:0] cand,
    input  wire [       `THM_RINGS*`THM_CTXW-1:0] cand_ctx,
    input  wire [      `THM_RINGS*`THM_JTAGW-1:0] cand_tag,
    input  wire [      `THM_RINGS*`THM_RINGW-1:0] cand_index,
    input  wire [        `THM_RINGS*`THM_STW-1:0] cand_status,
    input  wire [     `THM_RINGS*`THM_TASKSW-1:0] cand_tasks,
    input  wire [     `THM_RINGS*`THM_TASKSW-1:0] cand_flagged,
    input  wire [     `THM_RINGS*`THM_TASKSW-1:0] cand_cov,
    input  wire [      `THM_RINGS*`THM_JSATW-1:0] cand_llr_sat,
    input  wire [      `THM_RINGS*`THM_JSATW-1:0] cand_hhy_sat,
    input  wire [`THM_RINGS*`THM_NL*`THM_DBW-1:0] cand_sinr,
    output wire                                   done,
    output wire                                   done_ring,
    // Completion write
    output wire                                   m_cw_valid,
    input  wire                                   m_cw_ready,
    output wire [                    `THM_AW-1:0] m_cw_addr,
    output wire [                    `THM_DW-1:0] m_cw_data,
    output wire [                    `THM_SW-1:0] m_cw_strb,
    output wire                                   m_cw_last,
    output wire [                  `THM_CTXW-1:0] m_cw_ctx,
    output wire                                   m_cw_abort,
    output wire [                    `THM_AW-1:0] m_cbnd_lo,
    output wire [                    `THM_AW-1:0] m_cbnd_hi,
    input  wire                                   s_cpl_done,
    input  wire                                   s_cpl_fail,
    input  wire                                   s_cpl_aw,
    input  wire                                   ctx_abort,
    output wire [                 `THM_RINGW-1:0] st_ctail,
    output wire                                   ev_cpl_ok,
    output wire                                   ev_cpl_fail
);

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  localparam CW_IDLE = 3'd0;
  localparam CW_SEND = 3'd1;
  localparam CW_WAIT = 3'd2;
  localparam CW_FAIL = 3'd3;
  localparam CW_HOLD = 3'd4;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [`THM_RINGW-1:0] ctail_reg;
  reg last_ring_reg;
  reg ring_reg;

  // Entry fields
  reg [`THM_CTXW-1:0] ctx_reg;
  reg [`THM_JTAGW-1:0] tag_reg;
  reg [`THM_RINGW-1:0] index_reg;
  reg [`THM_STW-1:0] status_reg;
  reg [`THM_TASKSW-1:0] tasks_reg;
  reg [`THM_TASKSW-1:0] flagged_reg;
  reg [`THM_TASKSW-1:0] cov_reg;
  reg [`THM_JSATW-1:0] llr_sat_reg;
  reg [`THM_JSATW-1:0] hhy_sat_reg;
  reg [`THM_NL*`THM_DBW-1:0] sinr_reg;
  reg [`THM_AW-1:0] addr_reg;

  // --------------------------------------------------------------------------
  // Ring full test
  // --------------------------------------------------------------------------
  wire [`THM_RINGW-1:0] ctail_inc = ctail_reg + 16'd1;
  wire [`THM_RINGW-1:0] ctail_next = (ctail_inc == cfg_csize) ? 16'd0 : ctail_inc;
  wire full = (cfg_csize == 16'd0) || (ctail_next == cfg_chead);

  wire pick = (cand == 2'b10) || ((cand == 2'b11) && !last_ring_reg);
  wire start = (state_reg == CW_IDLE) && (cand != 2'b00) && !full && !cfg_cpl_hold;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      CW_IDLE: if (start) state_next = CW_SEND;
      CW_SEND: if (m_cw_ready) state_next = CW_WAIT;
      CW_WAIT: begin
        if (s_cpl_done) begin
          state_next = CW_IDLE;
        end else if (s_cpl_fail) begin
          state_next = CW_FAIL;
        end
      end
      CW_FAIL: state_next = CW_HOLD;
      CW_HOLD: if (!cfg_cpl_hold) state_next = CW_SEND;
      default: state_next = CW_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= CW_IDLE;
      ctail_reg     <= 16'd0;
      last_ring_reg <= 1'b1;
    end else begin
      state_reg <= state_next;
      if (start) begin
        last_ring_reg <= pick;
      end
      if (cfg_creset) begin
        ctail_reg <= 16'd0;
      end else if (ev_cpl_ok) begin
        ctail_reg <= ctail_next;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry capture
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_reg <= 1'b0;
      ctx_reg  <= 2'd0;
    end else if (start) begin
      ring_reg <= pick;
      ctx_reg  <= cand_ctx[`THM_CTXW*pick+:`THM_CTXW];
    end
  end

  always @(posedge clk) begin
    if (start) begin
      tag_reg     <= cand_tag[`THM_JTAGW*pick+:`THM_JTAGW];
      index_reg   <= cand_index[`THM_RINGW*pick+:`THM_RINGW];
      status_reg  <= cand_status[`THM_STW*pick+:`THM_STW];
      tasks_reg   <= cand_tasks[`THM_TASKSW*pick+:`THM_TASKSW];
      flagged_reg <= cand_flagged[`THM_TASKSW*pick+:`THM_TASKSW];
      cov_reg     <= cand_cov[`THM_TASKSW*pick+:`THM_TASKSW];
      llr_sat_reg <= cand_llr_sat[`THM_JSATW*pick+:`THM_JSATW];
      hhy_sat_reg <= cand_hhy_sat[`THM_JSATW*pick+:`THM_JSATW];
      sinr_reg    <= cand_sinr[`THM_NL*`THM_DBW*pick+:`THM_NL*`THM_DBW];
      addr_reg    <= cfg_cbase + {18'd0, ctail_reg, 6'd0};
    end
  end

  reg [`THM_AW-1:0] cbnd_lo_reg;
  reg [`THM_AW-1:0] cbnd_hi_reg;

  always @(posedge clk) begin
    cbnd_lo_reg <= cfg_cbase;
    cbnd_hi_reg <= cfg_cbase + {18'd0, cfg_csize, 6'd0};
  end

  // --------------------------------------------------------------------------
  // Abort at the first AW
  // --------------------------------------------------------------------------
  // The abort mark of the entry's context is sampled in the cycle of the
  // entry's first AW, and the DMA forces STATUS to ABORTED in the beat from
  // it. The mark rises two cycles after the register port takes the abort
  // write. A resend after a failed write keeps the first sample.
  reg begun_reg;
  reg abort_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      begun_reg <= 1'b0;
      abort_reg <= 1'b0;
    end else if (start) begin
      begun_reg <= 1'b0;
      abort_reg <= 1'b0;
    end else if (s_cpl_aw && !begun_reg) begin
      begun_reg <= 1'b1;
      abort_reg <= ctx_abort;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign m_cw_valid = (state_reg == CW_SEND);
  assign m_cw_addr = addr_reg;
  assign m_cw_data = {
    {(224 - `THM_TASKSW) {1'b0}},
    cov_reg,
    sinr_reg,
    hhy_sat_reg,
    llr_sat_reg,
    flagged_reg,
    tasks_reg,
    5'd0,
    status_reg,
    7'd0,
    ring_reg,
    index_reg,
    tag_reg
  };
  assign m_cw_strb = {`THM_SW{1'b1}};
  assign m_cw_last = 1'b1;
  assign m_cw_ctx = ctx_reg;
  assign m_cw_abort = abort_reg;
  assign m_cbnd_lo = cbnd_lo_reg;
  assign m_cbnd_hi = cbnd_hi_reg;
  assign done = ev_cpl_ok;
  assign done_ring = ring_reg;
  assign st_ctail = ctail_reg;
  assign ev_cpl_ok = (state_reg == CW_WAIT) && s_cpl_done;
  assign ev_cpl_fail = (state_reg == CW_WAIT) && !s_cpl_done && s_cpl_fail;

endmodule
