// ============================================================================
// thm_dma_rd_fv.sv : proof harness of the DMA read IDs
// ============================================================================
`include "thm_defs.vh"

module thm_dma_rd_fv (
    input logic                clk,
    input logic                rst_n,
    input logic                m_axi_arready,
    input logic                m_axi_rvalid,
    input logic [`THM_IDW-1:0] m_axi_rid,
    input logic [         1:0] m_axi_rresp
);

  localparam NID = 32;

  logic [`THM_IDW-1:0] m_axi_arid;
  logic [         7:0] m_axi_arlen;
  logic                m_axi_arvalid;
  logic                m_axi_rready;
  logic [         5:0] m_perf_ids;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  thm_dma_rd #(
      .DESC_DEPTH(4),
      .CHAN_DEPTH(4),
      .Y_DEPTH   (4),
      .PRI1_DEPTH(4),
      .PRI2_DEPTH(4),
      .HHY_DEPTH (4)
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
      .m_axi_araddr   (),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    ({`THM_DW{1'b0}}),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_rev_valid    (),
      .m_rev_ctx      (),
      .m_perf_ids     (m_perf_ids),
      .m_chk_overrun  (),
      .m_chk_rfifo_ovf()
  );

  // --------------------------------------------------------------------------
  // Bursts at the slave
  // --------------------------------------------------------------------------
  logic           started = 1'b0;
  logic [    4:0] left_reg   [0:NID-1];
  logic [NID-1:0] open_reg;
  logic           ar_wait_reg;
  logic [`THM_IDW-1:0] ar_id_reg;
  logic [    7:0] ar_len_reg;

  wire            ar_fire = m_axi_arvalid && m_axi_arready;
  wire            r_fire = m_axi_rvalid && m_axi_rready;

  integer n;
  always @(posedge clk) begin
    if (!rst_n) begin
      started     <= 1'b1;
      open_reg    <= {NID{1'b0}};
      ar_wait_reg <= 1'b0;
    end else begin
      for (n = 0; n < NID; n = n + 1) begin
        if (r_fire && m_axi_rid == n) begin
          left_reg[n] <= left_reg[n] - 5'd1;
          if (left_reg[n] == 5'd1) open_reg[n] <= 1'b0;
        end
        if (ar_fire && m_axi_arid == n) begin
          left_reg[n] <= m_axi_arlen[3:0] + 5'd1;
          open_reg[n] <= 1'b1;
        end
      end
      ar_wait_reg <= m_axi_arvalid && !m_axi_arready;
      ar_id_reg   <= m_axi_arid;
      ar_len_reg  <= m_axi_arlen;
    end
  end

  // Beats come only for open bursts
  always @(*) begin
    if (started && rst_n) begin
      assume (!m_axi_rvalid || open_reg[m_axi_rid]);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  integer   k;
  reg [5:0] busy_count;

  always @(*) begin
    busy_count = 6'd0;
    for (k = 0; k < NID; k = k + 1) begin
      busy_count = busy_count + dut.busy_reg[k];
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      a_id_free : assert (!m_axi_arvalid || !open_reg[m_axi_arid]);
      a_issue_free : assert (!dut.issue || !dut.busy_reg[dut.free_id]);
      a_release_busy : assert (!dut.release_id || dut.busy_reg[dut.r1_id_reg]);
      a_ids_count : assert (m_perf_ids == busy_count);
    end
    if (started && rst_n && ar_wait_reg) begin
      a_ar_stable : assert (m_axi_arvalid && m_axi_arid == ar_id_reg && m_axi_arlen == ar_len_reg);
    end
  end

endmodule
