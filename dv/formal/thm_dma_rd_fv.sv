// ============================================================================
// thm_dma_rd_fv.sv : proof harness of the DMA read IDs
// ============================================================================
`include "thm_defs.vh"

module thm_dma_rd_fv (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      m_axi_arready,
    input logic                      m_axi_rvalid,
    input logic [      `THM_IDW-1:0] m_axi_rid,
    input logic [               7:0] rdata_low,
    input logic [`THM_AXI_RESPW-1:0] m_axi_rresp
);

  localparam NRS = `THM_NRS;
  localparam BEATW = `THM_AW - 6;

  // Data only passes through, so one byte of it is enough to follow.
  wire [`THM_DW-1:0] m_axi_rdata = {{(`THM_DW - 8) {1'b0}}, rdata_low};

  // Ring depths differ from stream to stream, so a position that wraps at
  // the wrong depth is seen.
  localparam DESC_DEPTH = 3;
  localparam CHAN_DEPTH = 4;
  localparam Y_DEPTH = 2;
  localparam PRI1_DEPTH = 3;
  localparam PRI2_DEPTH = 4;
  localparam HHY_DEPTH = 3;
  localparam COV_DEPTH = 2;

  function [7:0] ring_last;
    input [2:0] stream;
    begin
      case (stream)
        3'd0:    ring_last = DESC_DEPTH - 1;
        3'd1:    ring_last = CHAN_DEPTH - 1;
        3'd2:    ring_last = Y_DEPTH - 1;
        3'd3:    ring_last = PRI1_DEPTH - 1;
        3'd4:    ring_last = PRI2_DEPTH - 1;
        3'd5:    ring_last = HHY_DEPTH - 1;
        default: ring_last = COV_DEPTH - 1;
      endcase
    end
  endfunction

  logic [`THM_IDW-1:0] m_axi_arid;
  logic [ `THM_AW-1:0] m_axi_araddr;
  logic [         7:0] m_axi_arlen;
  logic                m_axi_arvalid;
  logic                m_axi_rready;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  thm_dma_rd #(
      .DESC_DEPTH(DESC_DEPTH),
      .CHAN_DEPTH(CHAN_DEPTH),
      .Y_DEPTH   (Y_DEPTH),
      .PRI1_DEPTH(PRI1_DEPTH),
      .PRI2_DEPTH(PRI2_DEPTH),
      .HHY_DEPTH (HHY_DEPTH),
      .COV_DEPTH (COV_DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rcmd_valid   ({`THM_NRS{1'b0}}),
      .s_rcmd_ready   (),
      .s_rcmd_addr    ({(`THM_NRS * `THM_AW) {1'b0}}),
      .s_rcmd_len     ({(`THM_NRS * `THM_LENW) {1'b0}}),
      .s_rcmd_ctx     ({(`THM_NRS * 2) {1'b0}}),
      .m_rdat_valid   (),
      .m_rdat_ready   ({`THM_NRD{1'b1}}),
      .m_rdat_data    (),
      .m_rdat_err     (),
      .m_rdat_last    (),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_rev_valid    (),
      .m_rev_ctx      (),
      .m_perf_ids     (),
      .m_chk_overrun  (),
      .m_chk_rfifo_ovf()
  );

  // --------------------------------------------------------------------------
  // AR channel
  // --------------------------------------------------------------------------
  logic                started = 1'b0;
  logic                ar_wait_reg;
  logic [`THM_IDW-1:0] ar_id_reg;
  logic [ `THM_AW-1:0] ar_addr_reg;
  logic [         7:0] ar_len_reg;

  wire                 ar_fire = m_axi_arvalid && m_axi_arready;
  wire                 r_fire = m_axi_rvalid && m_axi_rready;

  always @(posedge clk) begin
    if (!rst_n) begin
      started     <= 1'b1;
      ar_wait_reg <= 1'b0;
    end else begin
      ar_wait_reg <= m_axi_arvalid && !m_axi_arready;
      ar_id_reg   <= m_axi_arid;
      ar_addr_reg <= m_axi_araddr;
      ar_len_reg  <= m_axi_arlen;
    end
  end

  // --------------------------------------------------------------------------
  // Requests granted to the streams
  // --------------------------------------------------------------------------
  // An AR shown in the cycle after a grant carries that grant's request.
  logic             granted_reg;
  logic [      2:0] g_stream_reg;
  logic [      7:0] g_slot_reg;
  logic [      3:0] g_len_reg;
  logic             g_final_reg;
  logic [BEATW-1:0] g_beat_reg;
  logic [      2:0] grant_stream;
  logic [      7:0] grant_slot;
  logic [      3:0] grant_len;
  logic             grant_final;
  logic [BEATW-1:0] grant_beat;

  integer s;
  always @(*) begin
    grant_stream = 3'd0;
    grant_slot   = 8'd0;
    grant_len    = 4'd0;
    grant_final  = 1'b0;
    grant_beat   = {BEATW{1'b0}};
    for (s = 0; s < NRS; s = s + 1) begin
      if (dut.grant[s]) begin
        grant_stream = s[2:0];
        grant_slot   = dut.req_slot[s*8+:8];
        grant_len    = dut.req_len[s*4+:4];
        grant_final  = dut.req_final[s];
        grant_beat   = dut.req_beat[s*BEATW+:BEATW];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      granted_reg <= 1'b0;
    end else begin
      granted_reg <= |dut.grant;
    end
    if (|dut.grant) begin
      g_stream_reg <= grant_stream;
      g_slot_reg   <= grant_slot;
      g_len_reg    <= grant_len;
      g_final_reg  <= grant_final;
      g_beat_reg   <= grant_beat;
    end
  end

  // --------------------------------------------------------------------------
  // One watched ID
  // --------------------------------------------------------------------------
  // Beats of the watched ID are followed from the slave to the ring write.
  // The ID is free, so every ID is covered.
  (* anyconst *) wire [`THM_IDW-1:0] watch;

  logic       open_reg;
  logic [4:0] left_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
    end else if (ar_fire && m_axi_arid == watch) begin
      open_reg <= 1'b1;
      left_reg <= m_axi_arlen[3:0] + 5'd1;
    end else if (r_fire && m_axi_rid == watch) begin
      left_reg <= left_reg - 5'd1;
      if (left_reg == 5'd1) open_reg <= 1'b0;
    end
  end

  // The slave answers only open bursts. Its bursts of other IDs are those the
  // table holds past the AR and short of the last beat, which is the same
  // rule, so a fault of the table shows when its ID is the watched one.
  wire [`THM_IDW-1:0] rid = m_axi_rid;
  wire rid_at_ar = m_axi_arvalid && m_axi_arid == rid;
  wire rid_at_end = dut.r1_valid_reg && dut.r1_id_reg == rid && dut.tb_end_reg[rid];

  always @(*) begin
    if (started && rst_n && m_axi_rvalid) begin
      if (rid == watch) begin
        assume (open_reg);
      end else begin
        assume (dut.busy_reg[rid] && !rid_at_ar && !rid_at_end);
      end
    end
  end

  logic       bound_reg;
  logic [2:0] w_stream_reg;
  logic [7:0] w_slot_reg;
  logic [3:0] w_left_reg;
  logic       w_final_reg;
  logic       w_beat_reg;
  logic       w_err_reg;
  logic [7:0] w_data_reg;

  wire        bind_now = granted_reg && m_axi_arvalid && m_axi_arid == watch && !bound_reg;
  wire        w_fire = r_fire && m_axi_rid == watch;
  wire        w_last = w_left_reg == 4'd0;
  wire [7:0]  w_slot_next = (w_slot_reg == ring_last(w_stream_reg)) ? 8'd0 : w_slot_reg + 8'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      bound_reg  <= 1'b0;
      w_beat_reg <= 1'b0;
    end else begin
      w_beat_reg <= w_fire;
      if (bind_now) begin
        bound_reg <= 1'b1;
      end else if (w_beat_reg && w_last) begin
        bound_reg <= 1'b0;
      end
    end
    if (bind_now) begin
      w_stream_reg <= g_stream_reg;
      w_slot_reg   <= g_slot_reg;
      w_left_reg   <= g_len_reg;
      w_final_reg  <= g_final_reg;
    end else if (w_beat_reg) begin
      w_slot_reg <= w_slot_next;
      w_left_reg <= w_left_reg - 4'd1;
    end
    w_err_reg  <= m_axi_rresp != 2'b00;
    w_data_reg <= rdata_low;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  wire [NRS-1:0] w_we = 1 << w_stream_reg;
  wire [`THM_DW+1:0] w_word = {w_final_reg && w_last, w_err_reg, w_err_reg ? {`THM_DW{1'b0}} : {{(`THM_DW - 8) {1'b0}}, w_data_reg}};

  always @(*) begin
    if (started && rst_n) begin
      a_id_free : assert (!(m_axi_arvalid && m_axi_arid == watch) || !open_reg);
      a_issue_free : assert (!dut.issue || !dut.busy_reg[dut.free_id]);
      a_release_busy : assert (!dut.release_id || dut.busy_reg[dut.r1_id_reg]);
      a_ar_request : assert (!granted_reg || (m_axi_arvalid && m_axi_arlen == {4'd0, g_len_reg} &&
                                              m_axi_araddr == {g_beat_reg, 6'd0}));
      a_ring_one : assert ((dut.ring_we & (dut.ring_we - 1'b1)) == 0);
      a_beat_bound : assert (!w_beat_reg || bound_reg);
      a_beat_stream : assert (!w_beat_reg || dut.ring_we == w_we);
      a_beat_slot : assert (!w_beat_reg || dut.ring_slot == w_slot_reg);
      a_beat_word : assert (!w_beat_reg || dut.ring_word == w_word);
    end
    if (started && rst_n && ar_wait_reg) begin
      a_ar_stable : assert (m_axi_arvalid && m_axi_arid == ar_id_reg && m_axi_araddr == ar_addr_reg &&
                            m_axi_arlen == ar_len_reg);
    end
  end

  // --------------------------------------------------------------------------
  // Invariants for the induction
  // --------------------------------------------------------------------------
  // The watched ID is in one place: the AR register, open at the slave, or
  // with its last beat in the R register.
  wire at_ar = m_axi_arvalid && m_axi_arid == watch;
  wire at_r1 = dut.r1_valid_reg && dut.r1_id_reg == watch;
  wire at_end = at_r1 && dut.tb_end_reg[watch];
  wire [3:0] table_left = dut.tb_left_reg[watch];

  always @(*) begin
    if (started && rst_n) begin
      i_busy : assert (dut.busy_reg[watch] == (open_reg || at_ar || at_end));
      i_one_place : assert ((open_reg + at_ar + at_end) <= 1);
      i_r1_place : assert (!at_r1 || open_reg != dut.tb_end_reg[watch]);
      i_end : assert (!dut.busy_reg[watch] || dut.tb_end_reg[watch] == (table_left == 4'd0));
      i_ar_len : assert (!at_ar || table_left == m_axi_arlen[3:0]);
      i_open_left : assert (!open_reg || (left_reg != 5'd0 &&
                            left_reg == {1'b0, table_left} + 5'd1 - {4'd0, at_r1}));
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      i_r1_busy : assert (!dut.r1_valid_reg || dut.busy_reg[dut.r1_id_reg]);
      i_beat : assert (w_beat_reg == (dut.r1_valid_reg && dut.r1_id_reg == watch));
      i_bound : assert (bound_reg == (dut.busy_reg[watch] && !(granted_reg && m_axi_arvalid &&
                                                             m_axi_arid == watch)));
      i_bound_left : assert (!bound_reg || (w_left_reg == dut.tb_left_reg[watch] &&
                                            w_stream_reg == dut.tb_stream_reg[watch] &&
                                            w_slot_reg == dut.tb_slot_reg[watch] &&
                                            w_final_reg == dut.tb_final_reg[watch]));
      i_bound_stream : assert (!bound_reg || (w_stream_reg < NRS && w_slot_reg <= ring_last(w_stream_reg)));
      i_bind : assert (!(granted_reg && m_axi_arvalid && m_axi_arid == watch) ||
                       (g_len_reg == dut.tb_left_reg[watch] && g_stream_reg == dut.tb_stream_reg[watch] &&
                        g_slot_reg == dut.tb_slot_reg[watch] && g_final_reg == dut.tb_final_reg[watch] &&
                        g_stream_reg < NRS && g_slot_reg <= ring_last(g_stream_reg)));
      i_r1_data : assert (!w_beat_reg || (dut.r1_data_reg[7:0] == w_data_reg &&
                                          (dut.r1_resp_reg != 2'b00) == w_err_reg));
    end
  end

endmodule
