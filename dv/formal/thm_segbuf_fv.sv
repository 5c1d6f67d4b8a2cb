// ============================================================================
// thm_segbuf_fv.sv : proof harness of the segment buffer
// ============================================================================
// Every word carries its arrival number in its low bits and a set top bit.
// The RAMs are replaced by one-word abstract RAMs at free addresses, so a
// proof holds for a word at any ring entry and so for every word.
module thm_segbuf_fv (
    input logic clk,
    input logic rst_n,
    input logic s_wr_valid,
    input logic m_rd_ready
);

  localparam TAGW = 10;
  localparam ENTRIES = 288;

  logic         s_wr_ready;
  logic         m_rd_valid;
  logic [255:0] m_rd_data;

  logic            started = 1'b0;
  logic [TAGW-1:0] in_tag;
  logic [TAGW-1:0] out_tag;
  logic            hold_reg;
  logic [     2:0] starve_reg;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  thm_segbuf dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_wr_valid(s_wr_valid),
      .s_wr_ready(s_wr_ready),
      .s_wr_data ({1'b1, {(255 - TAGW) {1'b0}}, in_tag}),
      .m_rd_valid(m_rd_valid),
      .m_rd_ready(m_rd_ready),
      .m_rd_data (m_rd_data)
  );

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  wire            push = s_wr_valid && s_wr_ready;
  wire            pop = m_rd_valid && m_rd_ready;
  wire [TAGW-1:0] held = in_tag - out_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      started    <= 1'b1;
      in_tag     <= {TAGW{1'b0}};
      out_tag    <= {TAGW{1'b0}};
      hold_reg   <= 1'b0;
      starve_reg <= 3'd0;
    end else begin
      if (push) in_tag <= in_tag + 1'b1;
      if (pop) out_tag <= out_tag + 1'b1;
      hold_reg <= s_wr_valid && !s_wr_ready;
      if (held != 0 && !m_rd_valid) begin
        starve_reg <= starve_reg + 3'd1;
      end else begin
        starve_reg <= 3'd0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Handshake rule
  // --------------------------------------------------------------------------
  always @(*) begin
    if (started && rst_n && hold_reg) assume (s_wr_valid);
  end

  // --------------------------------------------------------------------------
  // Occupancy along the path
  // --------------------------------------------------------------------------
  wire [     1:0] wq_count = dut.u_wr_fifo.cnt_reg;
  wire [     8:0] ring_count = dut.count_reg;
  wire            pend = dut.rd_pend_reg;
  wire [     2:0] rq_count = dut.u_rd_fifo.cnt_reg;

  wire [TAGW-1:0] pend_tag = out_tag + rq_count;
  wire [TAGW-1:0] ring_tag = pend_tag + pend;
  wire [TAGW-1:0] wq_tag = ring_tag + ring_count;

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(*) begin
    if (started) begin
      a_order : assert (!(m_rd_valid && m_rd_data[255]) || m_rd_data[TAGW-1:0] == out_tag);
      a_conserved : assert (held == wq_tag + wq_count - out_tag && held <= ENTRIES + 7);
      a_no_creation : assert (!m_rd_valid || held != 0);
      a_ring_bound : assert (ring_count <= ENTRIES);
      a_rd_room : assert (!pend || rq_count < 3'd4);
      a_progress : assert (starve_reg < 3'd4);
    end
  end

  // --------------------------------------------------------------------------
  // Invariants of the write FIFO
  // --------------------------------------------------------------------------
  genvar i;
  generate
    for (i = 0; i < 2; i = i + 1) begin : g_wq
      wire [     1:0] slot = (dut.u_wr_fifo.rptr_reg + i) % 2;
      wire [   255:0] word = dut.u_wr_fifo.u_probe.words[slot];
      wire [TAGW-1:0] tag = wq_tag + i;

      always @(*) begin
        if (started && i < wq_count) begin
          a_word : assert (word[255] && word[TAGW-1:0] == tag);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (started) begin
      a_wq_pointers : assert (wq_count <= 2 && dut.u_wr_fifo.wptr_reg == ((dut.u_wr_fifo.rptr_reg + wq_count) % 2));
    end
  end

  // --------------------------------------------------------------------------
  // Invariants of the ring and the banks
  // --------------------------------------------------------------------------
  wire [9:0] ring_end = dut.rptr_reg + ring_count;

  always @(*) begin
    if (started) begin
      a_ring_pointers : assert (dut.rptr_reg < ENTRIES && dut.wptr_reg ==
                                ((ring_end >= ENTRIES) ? ring_end - ENTRIES : ring_end));
      a_rd_bank : assert (!pend || dut.rd_bank_reg != dut.rptr_reg[0]);
    end
  end

  generate
    for (i = 0; i < 2; i = i + 1) begin : g_bank
      wire [     7:0] chosen = dut.g_bank[i].u_ram.chosen;
      wire [     8:0] entry = {chosen, i[0]};
      wire [     9:0] offset = (entry >= dut.rptr_reg) ? entry - dut.rptr_reg : entry + ENTRIES - dut.rptr_reg;
      wire [TAGW-1:0] entry_tag = ring_tag + offset;
      wire [    15:0] stored = dut.g_bank[i].u_ram.word_reg;
      wire [   255:0] rdata = dut.g_bank[i].u_ram.rdata;
      wire            read_chosen = dut.g_bank[i].u_ram.chosen_read_reg;

      always @(*) begin
        if (started && offset < ring_count) begin
          a_stored : assert (stored[TAGW-1:0] == entry_tag);
        end
        if (started && pend && dut.rd_bank_reg == i[0] && read_chosen) begin
          a_read : assert (rdata[TAGW-1:0] == pend_tag);
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Invariants of the read FIFO
  // --------------------------------------------------------------------------
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_rq
      wire [     1:0] slot = dut.u_rd_fifo.rptr_reg + i;
      wire [   255:0] word = dut.u_rd_fifo.u_probe.words[slot];
      wire [TAGW-1:0] tag = out_tag + i;

      always @(*) begin
        if (started && i < rq_count && word[255]) begin
          a_word : assert (word[TAGW-1:0] == tag);
        end
      end
    end
  endgenerate

  wire [1:0] rq_end = dut.u_rd_fifo.rptr_reg + rq_count;

  always @(*) begin
    if (started) begin
      a_rq_pointers : assert (rq_count <= 4 && dut.u_rd_fifo.wptr_reg == rq_end);
    end
  end

endmodule
