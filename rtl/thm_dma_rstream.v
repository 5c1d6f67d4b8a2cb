// ============================================================================
// thm_dma_rstream.v : one DMA read stream and its receive ring
// ============================================================================
`include "thm_defs.vh"

module thm_dma_rstream #(
    parameter DEPTH       = 16,
    parameter PTRW        = 4,
    parameter READERS     = 1,
    parameter CMD_DEPTH   = 4,
    parameter RFIFO_DEPTH = 3
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // Command queue
    input  wire                             s_cmd_valid,
    output wire                             s_cmd_ready,
    input  wire [              `THM_AW-1:0] s_cmd_addr,
    input  wire [            `THM_LENW-1:0] s_cmd_len,
    input  wire [            `THM_CTXW-1:0] s_cmd_ctx,
    // Burst offered to the AR arbiter
    output wire                             m_req_valid,
    output wire [`THM_AW-`THM_DMA_OFSW-1:0] m_req_beat,
    output wire [       `THM_DMA_BLENW-1:0] m_req_len,
    output wire                             m_req_final,
    output wire [            `THM_CTXW-1:0] m_req_ctx,
    output wire [                 PTRW-1:0] m_req_slot,
    input  wire                             s_grant,
    // Ring write from the R channel
    input  wire                             s_wr_en,
    input  wire [                 PTRW-1:0] s_wr_slot,
    input  wire [              `THM_DW+1:0] s_wr_word,
    // Reader ports
    output wire [              READERS-1:0] m_rdat_valid,
    input  wire [              READERS-1:0] m_rdat_ready,
    output wire [  READERS*(`THM_DW+2)-1:0] m_rdat_word,
    // Checker taps
    output wire                             m_chk_overrun,
    output wire                             m_chk_rfifo_ovf
);

  localparam OFSW = `THM_DMA_OFSW;
  localparam BLENW = `THM_DMA_BLENW;
  localparam BEATSW = `THM_DMA_BEATSW;
  localparam WORDW = `THM_DW + 2;
  localparam CMDW = `THM_AW + `THM_LENW + `THM_CTXW;
  localparam BEATW = `THM_AW - OFSW;
  localparam PAGEW = `THM_AW - `THM_DMA_PAGEW;
  localparam IDXW = `THM_DMA_PAGEW - OFSW;
  localparam SPANW = `THM_LENW + 1;
  localparam REMW = SPANW - OFSW;
  localparam CUT_PAD = IDXW + 1 - BEATSW;
  localparam REM_PAD = REMW - BEATSW;
  localparam CMD_PTRW = (CMD_DEPTH > 1) ? $clog2(CMD_DEPTH) : 1;
  localparam CMD_CNTW = $clog2(CMD_DEPTH + 1);
  localparam RF_PTRW = (RFIFO_DEPTH > 1) ? $clog2(RFIFO_DEPTH) : 1;
  localparam RF_CNTW = $clog2(RFIFO_DEPTH + 1);
  localparam SPACEW = PTRW + 1;
  localparam LEADW = PTRW + 2;
  localparam integer LAST = DEPTH - 1;
  localparam [PTRW-1:0] LAST_SLOT = LAST[PTRW-1:0];
  localparam [SPACEW-1:0] FULL_SPACE = DEPTH;
  localparam [SPANW-1:0] BEAT_ROUND = (1 << OFSW) - 1;
  localparam [IDXW:0] PAGE_BEATS = 1 << IDXW;
  localparam [REMW-1:0] MAX_REM = 1 << BLENW;
  localparam [BEATSW-1:0] MAX_BEATS = 1 << BLENW;

  // --------------------------------------------------------------------------
  // Command queue
  // --------------------------------------------------------------------------
  wire            cmd_valid;
  wire            cmd_pop;
  wire [CMDW-1:0] cmd_word;
  wire            cmd_in_ready;

  // verilator lint_off PINCONNECTEMPTY
  thm_fifo #(
      .WIDTH(CMDW),
      .DEPTH(CMD_DEPTH),
      .PTRW (CMD_PTRW),
      .CNTW (CMD_CNTW)
  ) u_cmd_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_cmd_valid && rst_n),
      .s_ready(cmd_in_ready),
      .s_data ({s_cmd_ctx, s_cmd_len, s_cmd_addr}),
      .m_valid(cmd_valid),
      .m_ready(cmd_pop),
      .m_data (cmd_word),
      .count  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign s_cmd_ready = cmd_in_ready && rst_n;

  wire [  `THM_AW-1:0] cmd_addr = cmd_word[`THM_AW-1:0];
  wire [`THM_LENW-1:0] cmd_len = cmd_word[`THM_AW+`THM_LENW-1:`THM_AW];
  wire [`THM_CTXW-1:0] cmd_ctx = cmd_word[CMDW-1-:`THM_CTXW];

  // --------------------------------------------------------------------------
  // Burst split
  // --------------------------------------------------------------------------
  // Active command. rem_reg holds the beats still to be cut, 1 to 1,025.
  reg                  act_reg;
  reg  [    PAGEW-1:0] page_reg;
  reg  [     IDXW-1:0] idx_reg;
  reg  [     REMW-1:0] rem_reg;
  reg  [`THM_CTXW-1:0] ctx_reg;

  // Burst offered for issue
  reg                  bv_reg;
  reg  [    BEATW-1:0] bbeat_reg;
  reg  [   BEATSW-1:0] bbeats_reg;
  reg  [    BLENW-1:0] blen_reg;
  reg                  bfinal_reg;
  reg  [`THM_CTXW-1:0] bctx_reg;

  // The low six bits of the span are not needed.
  // verilator lint_off UNUSEDSIGNAL
  wire [    SPANW-1:0] cmd_span = {{REMW{1'b0}}, cmd_addr[OFSW-1:0]} + {1'b0, cmd_len} + BEAT_ROUND;
  // verilator lint_on UNUSEDSIGNAL
  wire [       IDXW:0] to_page = PAGE_BEATS - {1'b0, idx_reg};
  wire [   BEATSW-1:0] cut_rem = (rem_reg < MAX_REM) ? rem_reg[BEATSW-1:0] : MAX_BEATS;
  wire [   BEATSW-1:0] cut = ({{CUT_PAD{1'b0}}, cut_rem} > to_page) ? to_page[BEATSW-1:0] : cut_rem;
  wire [       IDXW:0] idx_sum = {1'b0, idx_reg} + {{CUT_PAD{1'b0}}, cut};
  wire                 cut_final = (rem_reg == {{REM_PAD{1'b0}}, cut});
  wire                 burst_load = act_reg && (!bv_reg || s_grant);

  assign cmd_pop = cmd_valid && !act_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      act_reg <= 1'b0;
      bv_reg  <= 1'b0;
    end else begin
      if (cmd_pop) begin
        act_reg <= 1'b1;
      end else if (burst_load && cut_final) begin
        act_reg <= 1'b0;
      end
      if (burst_load) begin
        bv_reg <= 1'b1;
      end else if (s_grant) begin
        bv_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_pop) begin
      page_reg <= cmd_addr[`THM_AW-1:`THM_DMA_PAGEW];
      idx_reg  <= cmd_addr[`THM_DMA_PAGEW-1:OFSW];
      rem_reg  <= cmd_span[SPANW-1:OFSW];
      ctx_reg  <= cmd_ctx;
    end else if (burst_load) begin
      idx_reg <= idx_sum[IDXW-1:0];
      rem_reg <= rem_reg - {{REM_PAD{1'b0}}, cut};
      if (idx_sum[IDXW]) begin
        page_reg <= page_reg + 1'b1;
      end
    end
    if (burst_load) begin
      bbeat_reg  <= {page_reg, idx_reg};
      bbeats_reg <= cut;
      blen_reg   <= cut[BLENW-1:0] - 1'b1;
      bfinal_reg <= cut_final;
      bctx_reg   <= ctx_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Ring space and reservation
  // --------------------------------------------------------------------------
  reg  [SPACEW-1:0] space_reg;
  reg  [  PTRW-1:0] alloc_reg;
  wire              free_en;
  reg  [    PTRW:0] beats_ext;
  wire [    PTRW:0] alloc_sum = {1'b0, alloc_reg} + beats_ext;
  wire [    PTRW:0] alloc_wrap = alloc_sum - DEPTH[PTRW:0];
  wire [  PTRW-1:0] wr_slot = s_wr_slot;

  always @* begin
    beats_ext             = {(PTRW + 1) {1'b0}};
    beats_ext[BEATSW-1:0] = bbeats_reg;
  end

  assign m_req_valid = bv_reg && (space_reg >= beats_ext);
  assign m_req_beat  = bbeat_reg;
  assign m_req_len   = blen_reg;
  assign m_req_final = bfinal_reg;
  assign m_req_ctx   = bctx_reg;
  assign m_req_slot  = alloc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      space_reg <= FULL_SPACE;
      alloc_reg <= {PTRW{1'b0}};
    end else begin
      case ({
        s_grant, free_en
      })
        2'b10:   space_reg <= space_reg - beats_ext;
        2'b11:   space_reg <= space_reg - beats_ext + 1'b1;
        2'b01:   space_reg <= space_reg + 1'b1;
        default: space_reg <= space_reg;
      endcase
      if (s_grant) begin
        alloc_reg <= alloc_wrap[PTRW] ? alloc_sum[PTRW-1:0] : alloc_wrap[PTRW-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Arrival flags and RAM
  // --------------------------------------------------------------------------
  reg  [  DEPTH-1:0] arr_reg;
  reg  [2**PTRW-1:0] arr_pad;
  reg  [   PTRW-1:0] free_reg;
  wire               rd_en;
  wire [   PTRW-1:0] rd_slot;
  wire [  WORDW-1:0] ram_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      arr_reg  <= {DEPTH{1'b0}};
      free_reg <= {PTRW{1'b0}};
    end else begin
      if (s_wr_en) begin
        arr_reg[wr_slot] <= 1'b1;
      end
      if (free_en) begin
        arr_reg[free_reg] <= 1'b0;
        free_reg          <= (free_reg == LAST_SLOT) ? {PTRW{1'b0}} : free_reg + 1'b1;
      end
    end
  end

  // Padded to a power of two so that a pointer read never leaves the vector.
  always @* begin
    arr_pad            = {(2 ** PTRW) {1'b0}};
    arr_pad[DEPTH-1:0] = arr_reg;
  end

  assign m_chk_overrun = s_wr_en && arr_pad[wr_slot];

  // Two banks by slot parity, so that a run of writes into consecutive slots
  // leaves every other cycle free for the reader.
  reg              bank_reg;
  wire [WORDW-1:0] bank_rdata                 [0:1];
  wire [ PTRW-2:0] wr_row = wr_slot[PTRW-1:1];
  wire [ PTRW-2:0] rd_row = rd_slot[PTRW-1:1];

  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_bank
      wire bank_we = s_wr_en && (wr_slot[0] == k);
      wire bank_re = rd_en && (rd_slot[0] == k);

      thm_ram_sp #(
          .DEPTH((DEPTH + 1 - k) >> 1),
          .WIDTH(WORDW),
          .ADDRW(PTRW - 1)
      ) u_ring (
          .clk  (clk),
          .en   (bank_we || bank_re),
          .we   (bank_we),
          .addr (bank_we ? wr_row : rd_row),
          .wdata(s_wr_word),
          .rdata(bank_rdata[k])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) begin
      bank_reg <= rd_slot[0];
    end
  end

  assign ram_rdata = bank_reg ? bank_rdata[1] : bank_rdata[0];

  // --------------------------------------------------------------------------
  // Readers
  // --------------------------------------------------------------------------
  reg  [READERS-1:0] pend_reg;
  wire [READERS-1:0] take;
  wire [READERS-1:0] fifo_in_ready;
  wire [READERS-1:0] fifo_valid;
  wire [READERS-1:0] room;
  wire [READERS-1:0] rfifo_ovf;

  genvar r;
  generate
    for (r = 0; r < READERS; r = r + 1) begin : g_reader
      wire [RF_CNTW-1:0] fill;

      thm_fifo #(
          .WIDTH(WORDW),
          .DEPTH(RFIFO_DEPTH),
          .PTRW (RF_PTRW),
          .CNTW (RF_CNTW)
      ) u_rfifo (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(pend_reg[r]),
          .s_ready(fifo_in_ready[r]),
          .s_data (ram_rdata),
          .m_valid(fifo_valid[r]),
          .m_ready(m_rdat_ready[r] && rst_n),
          .m_data (m_rdat_word[r*WORDW+:WORDW]),
          .count  (fill)
      );

      assign room[r]         = ({1'b0, fill} + {{RF_CNTW{1'b0}}, pend_reg[r]}) < RFIFO_DEPTH;
      assign m_rdat_valid[r] = fifo_valid[r] && rst_n;
      assign rfifo_ovf[r]    = pend_reg[r] && !fifo_in_ready[r];
    end
  endgenerate

  assign m_chk_rfifo_ovf = |rfifo_ovf;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_reg <= {READERS{1'b0}};
    end else begin
      pend_reg <= take;
    end
  end

  generate
    if (READERS == 1) begin : g_one
      // One reader
      reg [PTRW-1:0] ptr_reg;

      assign take[0] = arr_pad[ptr_reg] && room[0] && !(s_wr_en && (wr_slot[0] == ptr_reg[0]));
      assign rd_en   = take[0];
      assign rd_slot = ptr_reg;
      assign free_en = take[0];

      always @(posedge clk) begin
        if (!rst_n) begin
          ptr_reg <= {PTRW{1'b0}};
        end else if (take[0]) begin
          ptr_reg <= (ptr_reg == LAST_SLOT) ? {PTRW{1'b0}} : ptr_reg + 1'b1;
        end
      end
    end else begin : g_two
      // Reader 0 leads reader 1 by lead_reg words (negative if behind). A
      // reader a whole ring ahead sees the other's unread words flagged as
      // arrived, so it is stopped at the free pointer.
      reg        [ PTRW-1:0] ptr0_reg;
      reg        [ PTRW-1:0] ptr1_reg;
      reg signed [LEADW-1:0] lead_reg;
      reg                    turn_reg;
      wire                   ahead0 = !lead_reg[LEADW-1] && (lead_reg != {LEADW{1'b0}});
      wire                   ahead1 = lead_reg[LEADW-1];
      wire                   can0;
      wire                   can1;

      assign can0    = arr_pad[ptr0_reg] && room[0] && !(s_wr_en && (wr_slot[0] == ptr0_reg[0])) &&
                       !(ahead0 && (ptr0_reg == free_reg));
      assign can1    = arr_pad[ptr1_reg] && room[1] && !(s_wr_en && (wr_slot[0] == ptr1_reg[0])) &&
                       !(ahead1 && (ptr1_reg == free_reg));
      assign take[0] = can0 && (!can1 || !turn_reg);
      assign take[1] = can1 && (!can0 || turn_reg);
      assign rd_en = take[0] || take[1];
      assign rd_slot = take[1] ? ptr1_reg : ptr0_reg;
      assign free_en = (take[0] && ahead1) || (take[1] && ahead0);

      always @(posedge clk) begin
        if (!rst_n) begin
          ptr0_reg <= {PTRW{1'b0}};
          ptr1_reg <= {PTRW{1'b0}};
          lead_reg <= {LEADW{1'b0}};
          turn_reg <= 1'b0;
        end else begin
          if (take[0]) begin
            ptr0_reg <= (ptr0_reg == LAST_SLOT) ? {PTRW{1'b0}} : ptr0_reg + 1'b1;
            lead_reg <= lead_reg + 1'b1;
          end
          if (take[1]) begin
            ptr1_reg <= (ptr1_reg == LAST_SLOT) ? {PTRW{1'b0}} : ptr1_reg + 1'b1;
            lead_reg <= lead_reg - 1'b1;
          end
          if (can0 && can1) begin
            turn_reg <= !turn_reg;
          end
        end
      end
    end
  endgenerate

endmodule
