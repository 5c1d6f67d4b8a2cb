// ============================================================================
// thm_seq_ring.v : job ring heads, abort control and fetch choice
// ============================================================================
`include "thm_defs.vh"

module thm_seq_ring (
    input  wire                             clk,
    input  wire                             rst_n,
    // Registers
    input  wire                             cfg_enable,
    input  wire [`THM_RINGS*`THM_RINGW-1:0] cfg_rsize,
    input  wire [`THM_RINGS*`THM_RINGW-1:0] cfg_rtail,
    input  wire [           `THM_RINGS-1:0] cfg_rreset,
    input  wire [           `THM_RINGS-1:0] cfg_abort,
    output wire [`THM_RINGS*`THM_RINGW-1:0] st_rhead,
    output wire [           `THM_RINGS-1:0] st_ring_active,
    // Contexts, decoder and completion writer
    input  wire [            `THM_NCTX-1:0] busy,
    input  wire                             dec_busy,
    input  wire                             dec_ring,
    input  wire                             head_adv,
    input  wire                             cpl_done,
    input  wire                             cpl_ring,
    output wire [           `THM_RINGS-1:0] abort_busy,
    output wire [           `THM_RINGS-1:0] skip_pending,
    // Fetch start
    output wire                             fetch_start,
    output wire                             fetch_pick,
    output wire [            `THM_CTXW-1:0] fetch_ctx
);

  localparam A_IDLE = 2'd0;
  localparam A_DRAIN = 2'd1;
  localparam A_SKIP = 2'd2;

  genvar ring;

  reg  [`THM_RINGW-1:0] head_reg       [0:`THM_RINGS-1];
  reg  [`THM_RINGS-1:0] fetch_slot_reg;
  reg                   fetch_last_reg;
  reg  [           1:0] abort_state_reg[0:`THM_RINGS-1];
  reg  [`THM_RINGW-1:0] abort_tail_reg [0:`THM_RINGS-1];
  wire [`THM_RINGS-1:0] fetch_ok;

  // --------------------------------------------------------------------------
  // Ring heads and abort control
  // --------------------------------------------------------------------------
  function [`THM_RINGW-1:0] wrap_inc;
    input [`THM_RINGW-1:0] value;
    input [`THM_RINGW-1:0] size;
    begin
      wrap_inc = (value + 16'd1 == size) ? 16'd0 : value + 16'd1;
    end
  endfunction

  generate
    for (ring = 0; ring < `THM_RINGS; ring = ring + 1) begin : g_ring
      wire [`THM_RINGW-1:0] size = cfg_rsize[`THM_RINGW*ring+:`THM_RINGW];
      wire [`THM_RINGW-1:0] tail = cfg_rtail[`THM_RINGW*ring+:`THM_RINGW];
      wire                  ring_busy = busy[2*ring] || busy[2*ring+1];

      assign abort_busy[ring] = (abort_state_reg[ring] != A_IDLE);
      assign skip_pending[ring] = (abort_state_reg[ring] == A_SKIP) &&
                                  (head_reg[ring] != abort_tail_reg[ring]);
      // A resize clears TAIL one cycle ahead of HEAD, so no fetch starts
      // while HEAD still holds its old value.
      assign fetch_ok[ring] = cfg_enable && (size != 16'd0) && (head_reg[ring] != tail) &&
                              !cfg_rreset[ring] && !abort_busy[ring] && !cfg_abort[ring] &&
                              !busy[{ring[0], fetch_slot_reg[ring]}];
      assign st_ring_active[ring] = (head_reg[ring] != tail) || ring_busy || abort_busy[ring];
      assign st_rhead[`THM_RINGW*ring+:`THM_RINGW] = head_reg[ring];

      // Head pointer
      always @(posedge clk) begin
        if (!rst_n) begin
          head_reg[ring] <= 16'd0;
        end else if (cfg_rreset[ring]) begin
          head_reg[ring] <= 16'd0;
        end else if ((head_adv && dec_ring == ring) ||
                     (cpl_done && cpl_ring == ring && skip_pending[ring])) begin
          head_reg[ring] <= wrap_inc(head_reg[ring], size);
        end
      end

      // Abort control
      always @(posedge clk) begin
        if (!rst_n) begin
          abort_state_reg[ring] <= A_IDLE;
          abort_tail_reg[ring]  <= 16'd0;
        end else begin
          case (abort_state_reg[ring])
            A_IDLE: begin
              if (cfg_abort[ring] && st_ring_active[ring]) begin
                abort_state_reg[ring] <= A_DRAIN;
                abort_tail_reg[ring]  <= tail;
              end
            end
            A_DRAIN:
            if (!ring_busy && !(dec_busy && dec_ring == ring)) abort_state_reg[ring] <= A_SKIP;
            default: begin
              if (head_reg[ring] == abort_tail_reg[ring]) begin
                abort_state_reg[ring] <= A_IDLE;
              end
            end
          endcase
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Fetch start
  // --------------------------------------------------------------------------
  assign fetch_start = !dec_busy && (fetch_ok != 2'b00);
  assign fetch_pick  = (fetch_ok == 2'b10) || ((fetch_ok == 2'b11) && !fetch_last_reg);
  assign fetch_ctx   = {fetch_pick, fetch_slot_reg[fetch_pick]};

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_slot_reg <= 2'b00;
      fetch_last_reg <= 1'b1;
    end else if (fetch_start) begin
      fetch_slot_reg[fetch_pick] <= !fetch_slot_reg[fetch_pick];
      fetch_last_reg             <= fetch_pick;
    end
  end

endmodule
