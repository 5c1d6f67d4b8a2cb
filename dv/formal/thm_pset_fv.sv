// ============================================================================
// thm_pset_fv.sv : parameter-set hand-off between LDL and array B
// ============================================================================
// Both units are too large to prove whole, so this harness carries their
// set bookkeeping as written in thm_ldl and thm_sub and drives the rest
// freely. A set passes from Factor to the tail writer at the hand-off, to
// array B with the Solve token, and back to Factor with m_pfree.
module thm_pset_fv #(
    parameter SETS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic f_active,
    input logic handoff_req,
    input logic front_write,
    input logic tail_write,
    input logic tok_req,
    input logic tok_ready,
    input logic done_req
);

  // --------------------------------------------------------------------------
  // LDL side, as in thm_ldl
  // --------------------------------------------------------------------------
  localparam [2:0] SET_COUNT = SETS;
  localparam [1:0] SET_LAST = SETS - 1;

  logic [2:0] credit_reg;
  logic [1:0] set_next_reg;
  logic [1:0] f_set_reg;
  logic       f_held_reg;
  logic [1:0] t_set_reg;
  logic       t_held_reg;
  logic       s_pfree;
  logic       started = 1'b0;
  logic [SETS-1:0] in_use;
  logic [1:0] release_seen;

  wire        acquire = f_active & ~f_held_reg & (credit_reg != 3'd0);
  wire        handoff = handoff_req && f_held_reg && !t_held_reg;
  wire        tok_valid = t_held_reg && tok_req;
  wire        tok_fire = tok_valid && tok_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg   <= SET_COUNT;
      set_next_reg <= 2'd0;
      f_held_reg   <= 1'b0;
      t_held_reg   <= 1'b0;
    end else begin
      credit_reg <= credit_reg - {2'b00, acquire} + {2'b00, s_pfree};
      if (acquire) begin
        f_held_reg   <= 1'b1;
        set_next_reg <= (set_next_reg == SET_LAST) ? 2'd0 : set_next_reg + 2'd1;
      end else if (handoff) begin
        f_held_reg <= 1'b0;
      end
      if (handoff) begin
        t_held_reg <= 1'b1;
      end else if (tok_fire) begin
        t_held_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (acquire) f_set_reg <= set_next_reg;
    if (handoff) t_set_reg <= f_set_reg;
  end

  // The tail writer has the port when it has a word
  wire       tw_go = tail_write && t_held_reg;
  wire       fw_go = front_write && f_held_reg && !tw_go;
  wire       par_we = tw_go || fw_go;
  wire [1:0] par_set = tw_go ? t_set_reg : f_set_reg;

  // --------------------------------------------------------------------------
  // Array B side, as in thm_sub
  // --------------------------------------------------------------------------
  // Tasks finish in token order, so a set is done once its task is done.
  logic [SETS-1:0] set_done;
  logic [1:0] free_ptr;
  logic [1:0] tok_set_reg;

  wire        release_set = set_done[free_ptr];

  always @(posedge clk) begin
    if (!rst_n) begin
      set_done    <= {SETS{1'b0}};
      free_ptr    <= 2'd0;
      s_pfree     <= 1'b0;
      tok_set_reg <= 2'd0;
    end else begin
      if (tok_fire) begin
        tok_set_reg <= (tok_set_reg == SET_LAST) ? 2'd0 : tok_set_reg + 2'd1;
      end
      if (release_set) begin
        set_done[free_ptr] <= 1'b0;
        free_ptr <= (free_ptr == SET_LAST) ? 2'd0 : free_ptr + 2'd1;
      end
      if (done_req && in_use[free_ptr] && !set_done[free_ptr]) begin
        set_done[free_ptr] <= 1'b1;
      end
      s_pfree <= release_set;
    end
  end

  // --------------------------------------------------------------------------
  // Ownership
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      started      <= 1'b1;
      in_use       <= {SETS{1'b0}};
      release_seen <= 2'd0;
    end else begin
      if (tok_fire) in_use[t_set_reg] <= 1'b1;
      if (s_pfree) begin
        in_use[release_seen] <= 1'b0;
        release_seen <= (release_seen == SET_LAST) ? 2'd0 : release_seen + 2'd1;
      end
    end
  end

  integer   n;
  reg [2:0] held_sets;

  always @(*) begin
    held_sets = credit_reg + f_held_reg + t_held_reg;
    for (n = 0; n < SETS; n = n + 1) begin
      held_sets = held_sets + in_use[n];
    end
  end

  always @(*) begin
    if (started) begin
      a_write_free : assert (!par_we || !in_use[par_set]);
      a_set_index : assert (!par_we || par_set <= SET_LAST);
      a_token_order : assert (!tok_valid || t_set_reg == tok_set_reg);
      a_credit : assert (held_sets == SET_COUNT);
      a_pfree_room : assert (!s_pfree || credit_reg < SET_COUNT);
    end
  end

endmodule
