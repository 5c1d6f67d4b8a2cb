// ============================================================================
// thm_fifo_fv.sv : proof harness of the flop FIFO
// ============================================================================
// Every word carries its arrival number as data. The FIFO never looks at
// the data, so order, loss and duplication are decided by these tags alone.
module thm_fifo_fv #(
    parameter DEPTH = 3,
    parameter PTRW  = 2,
    parameter CNTW  = 2
) (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic m_ready
);

  localparam TAGW = 4;

  logic            s_ready;
  logic            m_valid;
  logic [TAGW-1:0] m_data;
  logic [CNTW-1:0] count;

  logic            started = 1'b0;
  logic [TAGW-1:0] in_tag;
  logic [TAGW-1:0] out_tag;
  logic            hold_reg;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  thm_fifo #(
      .WIDTH(TAGW),
      .DEPTH(DEPTH),
      .PTRW (PTRW),
      .CNTW (CNTW)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (in_tag),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  wire             push = s_valid && s_ready;
  wire             pop = m_valid && m_ready;
  wire [TAGW-1:0]  held = in_tag - out_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      started  <= 1'b1;
      in_tag   <= {TAGW{1'b0}};
      out_tag  <= {TAGW{1'b0}};
      hold_reg <= 1'b0;
    end else begin
      if (push) in_tag <= in_tag + 1'b1;
      if (pop) out_tag <= out_tag + 1'b1;
      hold_reg <= s_valid && !s_ready;
    end
  end

  // --------------------------------------------------------------------------
  // Handshake rule
  // --------------------------------------------------------------------------
  always @(*) begin
    if (started && rst_n && hold_reg) assume (s_valid);
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always @(*) begin
    if (started) begin
      a_count : assert (count == held[CNTW-1:0] && held <= DEPTH);
      a_no_overflow : assert (s_ready == (held != DEPTH));
      a_no_underflow : assert (m_valid == (held != 0));
      a_order : assert (!m_valid || m_data == out_tag);
    end
  end

  // --------------------------------------------------------------------------
  // Invariants of the storage
  // --------------------------------------------------------------------------
  wire [PTRW:0] wrap_ptr = dut.rptr_reg + dut.cnt_reg;
  wire [PTRW:0] next_wptr = (wrap_ptr >= DEPTH) ? wrap_ptr - DEPTH : wrap_ptr;

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_word
      wire [PTRW:0] slot = ({1'b0, dut.rptr_reg} + i >= DEPTH) ? dut.rptr_reg + i - DEPTH : dut.rptr_reg + i;
      wire [TAGW-1:0] tag = out_tag + i;

      always @(*) begin
        if (started && i < dut.cnt_reg) begin
          a_word : assert (dut.u_probe.words[slot[1:0]] == tag);
        end
      end
    end
  endgenerate

  always @(*) begin
    if (started) begin
      a_pointers : assert (dut.rptr_reg < DEPTH && dut.wptr_reg == next_wptr[PTRW-1:0]);
    end
  end

endmodule
