// ============================================================================
// thm_dma_rd.v : DMA read side, AR issue and outstanding-read table
// ============================================================================
`include "thm_defs.vh"

module thm_dma_rd #(
    parameter DESC_DEPTH  = 16,
    parameter CHAN_DEPTH  = 40,
    parameter Y_DEPTH     = 152,
    parameter PRI1_DEPTH  = 196,
    parameter PRI2_DEPTH  = 196,
    parameter HHY_DEPTH   = 106,
    parameter COV_DEPTH   = 36,
    parameter CMD_DEPTH   = 4,
    parameter Y_CMD_DEPTH = 12,
    parameter RFIFO_DEPTH = 3
) (
    input  wire                          clk,
    input  wire                          rst_n,
    // Read commands
    input  wire [          `THM_NRS-1:0] s_rcmd_valid,
    output wire [          `THM_NRS-1:0] s_rcmd_ready,
    input  wire [  `THM_NRS*`THM_AW-1:0] s_rcmd_addr,
    input  wire [`THM_NRS*`THM_LENW-1:0] s_rcmd_len,
    input  wire [`THM_NRS*`THM_CTXW-1:0] s_rcmd_ctx,
    // Readers
    output wire [          `THM_NRD-1:0] m_rdat_valid,
    input  wire [          `THM_NRD-1:0] m_rdat_ready,
    output wire [  `THM_NRD*`THM_DW-1:0] m_rdat_data,
    output wire [          `THM_NRD-1:0] m_rdat_err,
    output wire [          `THM_NRD-1:0] m_rdat_last,
    // AR channel
    output wire [          `THM_IDW-1:0] m_axi_arid,
    output wire [           `THM_AW-1:0] m_axi_araddr,
    output wire [     `THM_AXI_LENW-1:0] m_axi_arlen,
    output wire                          m_axi_arvalid,
    input  wire                          m_axi_arready,
    // R channel
    input  wire [          `THM_IDW-1:0] m_axi_rid,
    input  wire [           `THM_DW-1:0] m_axi_rdata,
    input  wire [    `THM_AXI_RESPW-1:0] m_axi_rresp,
    input  wire                          m_axi_rvalid,
    output wire                          m_axi_rready,
    // Reports
    output wire                          m_rev_valid,
    output wire [         `THM_CTXW-1:0] m_rev_ctx,
    output wire [     `THM_DMA_IDSW-1:0] m_perf_ids,
    // Checker taps
    output wire                          m_chk_overrun,
    output wire                          m_chk_rfifo_ovf
);

  localparam SLOTW = 8;
  localparam NID = 32;
  localparam WORDW = `THM_DW + 2;
  localparam BEATW = `THM_AW - `THM_DMA_OFSW;
  localparam NRS = `THM_NRS;

  // Last ring position of a stream
  function [SLOTW-1:0] last_slot;
    input [`THM_RSW-1:0] stream;
    begin
      case (stream)
        3'd0:    last_slot = DESC_DEPTH - 1;
        3'd1:    last_slot = CHAN_DEPTH - 1;
        3'd2:    last_slot = Y_DEPTH - 1;
        3'd3:    last_slot = PRI1_DEPTH - 1;
        3'd4:    last_slot = PRI2_DEPTH - 1;
        3'd5:    last_slot = HHY_DEPTH - 1;
        default: last_slot = COV_DEPTH - 1;
      endcase
    end
  endfunction

  // --------------------------------------------------------------------------
  // Streams
  // --------------------------------------------------------------------------
  wire [               NRS-1:0] req_valid;
  wire [         NRS*BEATW-1:0] req_beat;
  wire [NRS*`THM_DMA_BLENW-1:0] req_len;
  wire [               NRS-1:0] req_final;
  wire [     NRS*`THM_CTXW-1:0] req_ctx;
  wire [         NRS*SLOTW-1:0] req_slot;
  wire [               NRS-1:0] grant;
  wire [               NRS-1:0] ring_we;
  wire [             SLOTW-1:0] ring_slot;
  wire [             WORDW-1:0] ring_word;
  wire [               NRS-1:0] overrun;
  wire [               NRS-1:0] rfifo_ovf;
  wire [    `THM_NRD*WORDW-1:0] rdat_word;

  genvar s;
  generate
    for (s = 0; s < NRS; s = s + 1) begin : g_stream
      localparam DEPTH = (s == 0) ? DESC_DEPTH : (s == 1) ? CHAN_DEPTH : (s == 2) ? Y_DEPTH :
                         (s == 3) ? PRI1_DEPTH : (s == 4) ? PRI2_DEPTH : (s == 5) ? HHY_DEPTH :
                         COV_DEPTH;
      localparam READERS = (s == `THM_RS_PRI2) ? 2 : 1;
      localparam QDEPTH = (s == `THM_RS_Y) ? Y_CMD_DEPTH : CMD_DEPTH;
      localparam FIRST = (s > `THM_RS_PRI2) ? s + 1 : s;
      localparam PTRW = $clog2(DEPTH);
      wire [PTRW-1:0] slot;

      assign req_slot[s*SLOTW+:PTRW] = slot;
      if (PTRW < SLOTW) begin : g_pad
        assign req_slot[s*SLOTW+PTRW+:SLOTW-PTRW] = {(SLOTW - PTRW) {1'b0}};
      end

      thm_dma_rstream #(
          .DEPTH      (DEPTH),
          .PTRW       (PTRW),
          .READERS    (READERS),
          .CMD_DEPTH  (QDEPTH),
          .RFIFO_DEPTH(RFIFO_DEPTH)
      ) u_stream (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_cmd_valid    (s_rcmd_valid[s]),
          .s_cmd_ready    (s_rcmd_ready[s]),
          .s_cmd_addr     (s_rcmd_addr[s*`THM_AW+:`THM_AW]),
          .s_cmd_len      (s_rcmd_len[s*`THM_LENW+:`THM_LENW]),
          .s_cmd_ctx      (s_rcmd_ctx[s*`THM_CTXW+:`THM_CTXW]),
          .m_req_valid    (req_valid[s]),
          .m_req_beat     (req_beat[s*BEATW+:BEATW]),
          .m_req_len      (req_len[s*`THM_DMA_BLENW+:`THM_DMA_BLENW]),
          .m_req_final    (req_final[s]),
          .m_req_ctx      (req_ctx[s*`THM_CTXW+:`THM_CTXW]),
          .m_req_slot     (slot),
          .s_grant        (grant[s]),
          .s_wr_en        (ring_we[s]),
          .s_wr_slot      (ring_slot[PTRW-1:0]),
          .s_wr_word      (ring_word),
          .m_rdat_valid   (m_rdat_valid[FIRST+:READERS]),
          .m_rdat_ready   (m_rdat_ready[FIRST+:READERS]),
          .m_rdat_word    (rdat_word[FIRST*WORDW+:READERS*WORDW]),
          .m_chk_overrun  (overrun[s]),
          .m_chk_rfifo_ovf(rfifo_ovf[s])
      );
    end
  endgenerate

  genvar j;
  generate
    for (j = 0; j < `THM_NRD; j = j + 1) begin : g_reader
      assign m_rdat_data[j*`THM_DW+:`THM_DW] = rdat_word[j*WORDW+:`THM_DW];
      assign m_rdat_err[j]                   = rdat_word[j*WORDW+`THM_DW];
      assign m_rdat_last[j]                  = rdat_word[j*WORDW+`THM_DW+1];
    end
  endgenerate

  assign m_chk_overrun   = |overrun;
  assign m_chk_rfifo_ovf = |rfifo_ovf;

  // --------------------------------------------------------------------------
  // Stream arbiter, round robin
  // --------------------------------------------------------------------------
  reg     [     NRS-1:0] last_grant_reg;
  reg     [     NRS-1:0] after_mask;
  reg     [`THM_RSW-1:0] pick;
  reg                    pick_any;
  wire    [     NRS-1:0] req_after;
  integer                i;

  always @* begin
    after_mask = {NRS{1'b0}};
    for (i = 1; i < NRS; i = i + 1) begin
      after_mask[i] = after_mask[i-1] | last_grant_reg[i-1];
    end
  end

  assign req_after = req_valid & after_mask;

  always @* begin
    pick     = {`THM_RSW{1'b0}};
    pick_any = 1'b0;
    for (i = NRS - 1; i >= 0; i = i - 1) begin
      if (req_valid[i]) begin
        pick     = i[`THM_RSW-1:0];
        pick_any = 1'b1;
      end
    end
    for (i = NRS - 1; i >= 0; i = i - 1) begin
      if (req_after[i]) begin
        pick = i[`THM_RSW-1:0];
      end
    end
  end

  // Payload of the winner
  reg [         BEATW-1:0] pick_beat;
  reg [`THM_DMA_BLENW-1:0] pick_len;
  reg [         SLOTW-1:0] pick_slot;
  reg [     `THM_CTXW-1:0] pick_ctx;
  reg                      pick_final;

  always @* begin
    pick_beat  = {BEATW{1'b0}};
    pick_len   = {`THM_DMA_BLENW{1'b0}};
    pick_slot  = {SLOTW{1'b0}};
    pick_ctx   = {`THM_CTXW{1'b0}};
    pick_final = 1'b0;
    for (i = 0; i < NRS; i = i + 1) begin
      if (pick == i[`THM_RSW-1:0]) begin
        pick_beat  = req_beat[i*BEATW+:BEATW];
        pick_len   = req_len[i*`THM_DMA_BLENW+:`THM_DMA_BLENW];
        pick_slot  = req_slot[i*SLOTW+:SLOTW];
        pick_ctx   = req_ctx[i*`THM_CTXW+:`THM_CTXW];
        pick_final = req_final[i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Free ID, lowest first
  // --------------------------------------------------------------------------
  reg [     NID-1:0] busy_reg;
  reg [`THM_IDW-1:0] free_id;
  reg                free_any;

  always @* begin
    free_id  = {`THM_IDW{1'b0}};
    free_any = 1'b0;
    for (i = NID - 1; i >= 0; i = i - 1) begin
      if (!busy_reg[i]) begin
        free_id  = i[`THM_IDW-1:0];
        free_any = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // AR register
  // --------------------------------------------------------------------------
  reg                       ar_valid_reg;
  reg  [      `THM_IDW-1:0] ar_id_reg;
  reg  [         BEATW-1:0] ar_beat_reg;
  reg  [`THM_DMA_BLENW-1:0] ar_len_reg;
  wire                      ar_load = !ar_valid_reg || m_axi_arready;
  wire                      issue = rst_n && ar_load && pick_any && free_any;

  genvar g;
  generate
    for (g = 0; g < NRS; g = g + 1) begin : g_grant
      assign grant[g] = issue && (pick == g);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg   <= 1'b0;
      last_grant_reg <= {{(NRS - 1) {1'b0}}, 1'b1};
    end else begin
      if (issue) begin
        ar_valid_reg   <= 1'b1;
        last_grant_reg <= grant;
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      ar_id_reg   <= free_id;
      ar_beat_reg <= pick_beat;
      ar_len_reg  <= pick_len;
    end
  end

  assign m_axi_arvalid = ar_valid_reg && rst_n;
  assign m_axi_arid    = ar_id_reg;
  assign m_axi_araddr  = {ar_beat_reg, {`THM_DMA_OFSW{1'b0}}};
  assign m_axi_arlen   = {{(`THM_AXI_LENW - `THM_DMA_BLENW) {1'b0}}, ar_len_reg};

  // --------------------------------------------------------------------------
  // R stage 1, beat register
  // --------------------------------------------------------------------------
  reg                      rready_reg;
  reg                      r1_valid_reg;
  reg [      `THM_IDW-1:0] r1_id_reg;
  reg [`THM_AXI_RESPW-1:0] r1_resp_reg;
  reg [       `THM_DW-1:0] r1_data_reg;

  assign m_axi_rready = rready_reg && rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      rready_reg   <= 1'b0;
      r1_valid_reg <= 1'b0;
    end else begin
      rready_reg   <= 1'b1;
      r1_valid_reg <= m_axi_rvalid && m_axi_rready;
    end
  end

  always @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      r1_id_reg   <= m_axi_rid;
      r1_resp_reg <= m_axi_rresp;
      r1_data_reg <= m_axi_rdata;
    end
  end

  // --------------------------------------------------------------------------
  // Outstanding-read table
  // --------------------------------------------------------------------------
  // tb_end_reg marks an entry whose next beat ends its burst.
  reg  [      `THM_RSW-1:0] tb_stream_reg                                     [0:NID-1];
  reg  [         SLOTW-1:0] tb_slot_reg                                       [0:NID-1];
  reg  [     `THM_CTXW-1:0] tb_ctx_reg                                        [0:NID-1];
  reg                       tb_final_reg                                      [0:NID-1];
  reg  [`THM_DMA_BLENW-1:0] tb_left_reg                                       [0:NID-1];
  reg                       tb_end_reg                                        [0:NID-1];
  reg  [ `THM_DMA_IDSW-1:0] ids_reg;

  wire [      `THM_RSW-1:0] hit_stream = tb_stream_reg[r1_id_reg];
  wire [         SLOTW-1:0] hit_slot = tb_slot_reg[r1_id_reg];
  wire [     `THM_CTXW-1:0] hit_ctx = tb_ctx_reg[r1_id_reg];
  wire                      hit_final = tb_final_reg[r1_id_reg];
  wire [`THM_DMA_BLENW-1:0] hit_left = tb_left_reg[r1_id_reg];
  wire                      hit_end = tb_end_reg[r1_id_reg];
  wire                      hit_wrap = (hit_slot == last_slot(hit_stream));
  wire                      hit_err = (r1_resp_reg != {`THM_AXI_RESPW{1'b0}});
  wire                      release_id = r1_valid_reg && hit_end;

  always @(posedge clk) begin
    if (issue) begin
      tb_stream_reg[free_id] <= pick;
      tb_slot_reg[free_id]   <= pick_slot;
      tb_ctx_reg[free_id]    <= pick_ctx;
      tb_final_reg[free_id]  <= pick_final;
      tb_left_reg[free_id]   <= pick_len;
      tb_end_reg[free_id]    <= (pick_len == {`THM_DMA_BLENW{1'b0}});
    end
    if (r1_valid_reg) begin
      tb_slot_reg[r1_id_reg] <= hit_wrap ? {SLOTW{1'b0}} : hit_slot + 1'b1;
      tb_left_reg[r1_id_reg] <= hit_left - 1'b1;
      tb_end_reg[r1_id_reg]  <= (hit_left == {{(`THM_DMA_BLENW - 1) {1'b0}}, 1'b1});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {NID{1'b0}};
      ids_reg  <= {`THM_DMA_IDSW{1'b0}};
    end else begin
      if (issue) begin
        busy_reg[free_id] <= 1'b1;
      end
      if (release_id) begin
        busy_reg[r1_id_reg] <= 1'b0;
      end
      case ({
        issue, release_id
      })
        2'b10:   ids_reg <= ids_reg + 1'b1;
        2'b01:   ids_reg <= ids_reg - 1'b1;
        default: ids_reg <= ids_reg;
      endcase
    end
  end

  assign m_perf_ids = ids_reg;

  // --------------------------------------------------------------------------
  // R stage 2, ring write
  // --------------------------------------------------------------------------
  generate
    for (g = 0; g < NRS; g = g + 1) begin : g_ring_we
      assign ring_we[g] = r1_valid_reg && (hit_stream == g);
    end
  endgenerate

  assign ring_slot = hit_slot;
  assign ring_word = {hit_final && hit_end, hit_err, hit_err ? {`THM_DW{1'b0}} : r1_data_reg};

  // --------------------------------------------------------------------------
  // Read error report
  // --------------------------------------------------------------------------
  reg                 rev_valid_reg;
  reg [`THM_CTXW-1:0] rev_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rev_valid_reg <= 1'b0;
    end else begin
      rev_valid_reg <= r1_valid_reg && hit_err;
    end
  end

  always @(posedge clk) begin
    if (r1_valid_reg) begin
      rev_ctx_reg <= hit_ctx;
    end
  end

  assign m_rev_valid = rev_valid_reg && rst_n;
  assign m_rev_ctx   = rev_ctx_reg;

endmodule
