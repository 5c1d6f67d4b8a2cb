// ============================================================================
// thm_fifo.v : flop FIFO with valid/ready on both sides
// ============================================================================
module thm_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter PTRW  = 2,
    parameter CNTW  = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [ CNTW-1:0] count
);

  localparam [PTRW-1:0] LAST = DEPTH[PTRW-1:0] - 1'b1;

  // Storage, pointers and count
  reg  [WIDTH-1:0] mem      [0:DEPTH-1];
  reg  [ PTRW-1:0] wptr_reg;
  reg  [ PTRW-1:0] rptr_reg;
  reg  [ CNTW-1:0] cnt_reg;

  wire             push;
  wire             pop;

  // Flags
  assign s_ready = (cnt_reg != DEPTH[CNTW-1:0]);
  assign m_valid = (cnt_reg != {CNTW{1'b0}});
  assign count   = cnt_reg;
  assign push    = s_valid && s_ready;
  assign pop     = m_valid && m_ready;

  // The read pointer never passes the last entry. Where the depth is no power
  // of two, the clamp lets elaboration see that too.
  generate
    if (DEPTH == (1 << PTRW)) begin : g_read
      assign m_data = mem[rptr_reg];
    end else begin : g_read_clamped
      function [PTRW-1:0] clamp;
        input [PTRW-1:0] index;
        begin
          clamp = (index > LAST) ? LAST : index;
        end
      endfunction

      assign m_data = mem[clamp(rptr_reg)];
    end
  endgenerate

  // Write port
  always @(posedge clk) begin
    if (push) begin
      mem[wptr_reg] <= s_data;
    end
  end

  // Pointer and count update
  always @(posedge clk) begin
    if (!rst_n) begin
      wptr_reg <= {PTRW{1'b0}};
      rptr_reg <= {PTRW{1'b0}};
      cnt_reg  <= {CNTW{1'b0}};
    end else begin
      if (push) begin
        wptr_reg <= (wptr_reg == DEPTH[PTRW-1:0] - 1'b1) ? {PTRW{1'b0}} : wptr_reg + 1'b1;
      end
      if (pop) begin
        rptr_reg <= (rptr_reg == DEPTH[PTRW-1:0] - 1'b1) ? {PTRW{1'b0}} : rptr_reg + 1'b1;
      end
      case ({
        push, pop
      })
        2'b10:   cnt_reg <= cnt_reg + 1'b1;
        2'b01:   cnt_reg <= cnt_reg - 1'b1;
        default: cnt_reg <= cnt_reg;
      endcase
    end
  end

endmodule
