// ============================================================================
// thm_ldl_pset.v : LDL parameter-set credits and hand-off
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_pset #(
    parameter SETS = 3
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  s_active,
    input  wire                  s_handoff,
    input  wire                  s_pfree,
    output wire                  m_acquire,
    output reg  [`THM_PSETW-1:0] m_factor_set,
    output reg  [`THM_PSETW-1:0] m_tail_set
);

  localparam integer LAST_SET = SETS - 1;
  localparam [2:0] SET_COUNT = SETS[2:0];
  localparam [1:0] SET_LAST = LAST_SET[1:0];

  // ==========================================================================
  // Credits
  // ==========================================================================
  // A task takes the next set round robin once one is free, and keeps it
  // until the hand-off passes it on to the tail.
  reg [2:0] credit_reg;
  reg [1:0] set_next_reg;
  reg       held_reg;

  assign m_acquire = s_active & ~held_reg & (credit_reg != 3'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg   <= SET_COUNT;
      set_next_reg <= 2'd0;
      held_reg     <= 1'b0;
    end else begin
      credit_reg <= credit_reg - {2'b00, m_acquire} + {2'b00, s_pfree};
      if (m_acquire) begin
        held_reg     <= 1'b1;
        set_next_reg <= (set_next_reg == SET_LAST) ? 2'd0 : set_next_reg + 2'd1;
      end else if (s_handoff) begin
        held_reg <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Set numbers
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      m_factor_set <= 2'd0;
      m_tail_set   <= 2'd0;
    end else begin
      if (m_acquire) begin
        m_factor_set <= set_next_reg;
      end
      if (s_handoff) begin
        m_tail_set <= m_factor_set;
      end
    end
  end

endmodule
