// ============================================================================
// thm_skid_fv.sv : proof harness of the register slice
// ============================================================================
// Every word carries its arrival number as data. The slice never looks at
// the data, so order, loss and duplication are decided by these tags alone.
module thm_skid_fv (
    input logic clk,
    input logic rst_n,
    input logic s_valid,
    input logic m_ready
);

  localparam TAGW = 3;

  logic            s_ready;
  logic            m_valid;
  logic [TAGW-1:0] m_data;

  logic            started = 1'b0;
  logic [TAGW-1:0] in_tag;
  logic [TAGW-1:0] out_tag;
  logic            hold_reg;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  thm_skid #(
      .WIDTH(TAGW)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (in_tag),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data)
  );

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  wire            push = s_valid && s_ready;
  wire            pop = m_valid && m_ready;
  wire [TAGW-1:0] held = in_tag - out_tag;
  wire [TAGW-1:0] next_tag = out_tag + 1'b1;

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
  // Ready is compared with the scoreboard, which holds no input of this
  // cycle, so a match shows that ready does not follow m_ready.
  always @(*) begin
    if (started) begin
      a_held : assert (held <= 2);
      a_ready_registered : assert (s_ready == (held != 2));
      a_no_bubble : assert (m_valid == (held != 0));
      a_order : assert (!m_valid || m_data == out_tag);
    end
  end

  // --------------------------------------------------------------------------
  // Invariants of the entries
  // --------------------------------------------------------------------------
  always @(*) begin
    if (started) begin
      a_spare_behind : assert (!dut.spare_valid_reg || dut.out_valid_reg);
      a_spare_tag : assert (!dut.spare_valid_reg || dut.spare_data_reg == next_tag);
    end
  end

endmodule
