// ============================================================================
// thm_pset_fv.sv : parameter-set hand-off between LDL and array B
// ============================================================================
// The LDL unit and array B run as built, with four sets. Their arithmetic
// submodules are cut in the script, so every result, valid bit and progress
// flag they return is free in every cycle.
`include "thm_defs.vh"

module thm_pset_fv (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_gram_valid,
    input logic [          47:0] s_gram_data,
    input logic                  s_gram_last,
    input logic [ `THM_TK_W-1:0] s_gram_tok,
    input logic [          23:0] s_gram_n0,
    input logic [`THM_BEXPW-1:0] s_gram_bexp,
    input logic                  s_var_valid,
    input logic [         127:0] s_var_data,
    input logic                  s_seg_valid,
    input logic [ `THM_REW-1:0]  s_seg_data,
    input logic                  s_hhy_valid,
    input logic                  s_hhy_err,
    input logic                  s_hhy_last,
    input logic                  s_mu_valid,
    input logic [ `THM_REW-1:0]  s_mu_data,
    input logic                  m_tok_ready,
    input logic                  m_x_ready
);

  localparam SETS = 4;

  logic                 par_we;
  logic [          1:0] par_set;
  logic [          6:0] par_addr;
  logic [         35:0] par_data;
  logic                 pfree;
  logic                 tok_valid;
  logic                 tok_ready;
  logic [`THM_SK_W-1:0] tok_data;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  thm_ldl #(
      .SETS(SETS)
  ) u_ldl (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_gram_valid(s_gram_valid),
      .s_gram_ready(),
      .s_gram_data (s_gram_data),
      .s_gram_last (s_gram_last),
      .s_gram_tok  (s_gram_tok),
      .s_gram_n0   (s_gram_n0),
      .s_gram_bexp (s_gram_bexp),
      .s_var_valid (s_var_valid),
      .s_var_ready (),
      .s_var_data  (s_var_data),
      .m_par_we    (par_we),
      .m_par_set   (par_set),
      .m_par_addr  (par_addr),
      .m_par_data  (par_data),
      .s_pfree     (pfree),
      .m_tok_valid (tok_valid),
      .m_tok_ready (tok_ready),
      .m_tok_data  (tok_data),
      .s_gram_cflag(1'b0),
      .s_gram_rsc  ('0),
      .m_tok_cflag (),
      .s_cov_valid (1'b0),
      .s_cov_ready (),
      .s_cov_data  ('0),
      .s_cov_err   (1'b0),
      .s_cov_last  (1'b0),
      .m_wset_we   (),
      .m_wset_set  (),
      .m_wset_addr (),
      .m_wset_data (),
      .s_wfree     (1'b0),
      .m_perf_mul  ()
  );

  thm_sub #(
      .SETS(SETS)
  ) u_sub (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_tok_valid (tok_valid),
      .s_tok_ready (tok_ready),
      .s_tok_data  (tok_data),
      .s_par_we    (par_we),
      .s_par_set   (par_set),
      .s_par_addr  (par_addr),
      .s_par_data  (par_data),
      .m_pfree     (pfree),
      .s_seg_valid (s_seg_valid),
      .s_seg_ready (),
      .s_seg_data  (s_seg_data),
      .s_hhy_valid (s_hhy_valid),
      .s_hhy_ready (),
      .s_hhy_data  ({`THM_DW{1'b0}}),
      .s_hhy_err   (s_hhy_err),
      .s_hhy_last  (s_hhy_last),
      .s_mu_valid  (s_mu_valid),
      .s_mu_ready  (),
      .s_mu_data   (s_mu_data),
      .m_tok_valid (),
      .m_tok_ready (m_tok_ready),
      .m_tok_data  (),
      .m_x_valid   (),
      .m_x_ready   (m_x_ready),
      .m_x_data    (),
      .m_perf_mul  (),
      .m_perf_lanes(),
      .s_wset_we   (1'b0),
      .s_wset_set  ({`THM_WSET_IW{1'b0}}),
      .s_wset_addr ({`THM_WSET_AW{1'b0}}),
      .s_wset_data ({`THM_WSET_DW{1'b0}}),
      .m_wfree     (),
      .s_wh_valid  (1'b0),
      .s_wh_ready  (),
      .s_wh_data   ({`THM_HCOLW{1'b0}}),
      .s_wh_last   (1'b0),
      .s_wslot     (1'b0),
      .m_wx_valid  (),
      .m_wx_ready  (1'b1),
      .m_wx_data   (),
      .m_wx_last   (),
      .m_wx_xexp   (),
      .m_wx_sat    (),
      .m_wx_n0     (),
      .m_wx_bexp   (),
      .m_wx_flag   ()
  );

  // --------------------------------------------------------------------------
  // Sets held by array B
  // --------------------------------------------------------------------------
  // A set is array B's from its Solve token until its release. Sets are
  // handed over and released round robin.
  logic            started = 1'b0;
  logic [SETS-1:0] in_use_reg;
  logic [     1:0] hand_ptr_reg;
  logic [     1:0] free_ptr_reg;

  wire             tok_fire = tok_valid && tok_ready;
  wire [1:0]       tok_set = tok_data[`THM_SK_PSET];

  always @(posedge clk) begin
    if (!rst_n) begin
      started      <= 1'b1;
      in_use_reg   <= {SETS{1'b0}};
      hand_ptr_reg <= 2'd0;
      free_ptr_reg <= 2'd0;
    end else begin
      if (tok_fire) begin
        in_use_reg[tok_set] <= 1'b1;
        hand_ptr_reg        <= hand_ptr_reg + 2'd1;
      end
      if (pfree) begin
        in_use_reg[free_ptr_reg] <= 1'b0;
        free_ptr_reg             <= free_ptr_reg + 2'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Every set is in one place: a credit, Factor, the tail, or array B.
  reg [3:0] held_sets;
  integer   n;

  always @(*) begin
    held_sets = {1'b0, u_ldl.u_out.u_pset.credit_reg} + {3'd0, u_ldl.u_out.u_pset.held_reg} +
                {3'd0, u_ldl.t_active_reg};
    for (n = 0; n < SETS; n = n + 1) begin
      held_sets = held_sets + {3'd0, in_use_reg[n]};
    end
  end

  always @(*) begin
    if (started && rst_n) begin
      a_write_free : assert (!par_we || !in_use_reg[par_set]);
      a_token_order : assert (!tok_fire || (tok_set == hand_ptr_reg && !in_use_reg[tok_set]));
      a_release_once : assert (!pfree || in_use_reg[free_ptr_reg]);
      a_sets_kept : assert (held_sets == SETS);
    end
  end

  // --------------------------------------------------------------------------
  // Invariants for the induction
  // --------------------------------------------------------------------------
  // Sets in array B form a run from the release pointer to the hand-over
  // pointer, queued tasks at its end. Factor and the tail hold the next
  // ones, in that order.
  reg [2:0] use_count;
  integer   q;

  always @(*) begin
    use_count = 3'd0;
    for (q = 0; q < SETS; q = q + 1) begin
      use_count = use_count + {2'd0, in_use_reg[q]};
    end
  end

  wire       f_held = u_ldl.u_out.u_pset.held_reg;
  wire       t_held = u_ldl.t_active_reg;
  wire [1:0] f_set = u_ldl.u_out.u_pset.m_factor_set;
  wire [1:0] t_set = u_ldl.u_out.u_pset.m_tail_set;
  wire [1:0] tail_slot = hand_ptr_reg;
  wire [1:0] factor_slot = hand_ptr_reg + {1'b0, t_held};
  wire [1:0] next_slot = factor_slot + {1'b0, f_held};
  wire [1:0] fw_state = u_ldl.u_out.u_writer.fw_state_reg;
  wire [2:0] tw_state = u_ldl.u_out.u_writer.tw_state_reg;
  wire [1:0] queue_start = hand_ptr_reg - u_sub.u_task_q.cnt_reg;

  genvar set;
  generate
    for (set = 0; set < SETS; set = set + 1) begin : g_set
      wire [1:0] offset = set[1:0] - free_ptr_reg;

      always @(*) begin
        if (started && rst_n) begin
          i_run : assert (in_use_reg[set] == ({1'b0, offset} < use_count));
          i_done : assert (!u_sub.set_done[set] || in_use_reg[set]);
        end
      end
    end
  endgenerate

  genvar word;
  generate
    for (word = 0; word < 2; word = word + 1) begin : g_task
      wire [0:0] age = word[0] - u_sub.u_task_q.rptr_reg;
      wire [1:0] queued_set = u_sub.u_task_q.u_probe.words[word][1:0];

      always @(*) begin
        if (started && rst_n) begin
          i_task_set : assert ({1'b0, age} >= u_sub.u_task_q.cnt_reg ||
                               (in_use_reg[queued_set] && !u_sub.set_done[queued_set] &&
                                queued_set == queue_start + {1'b0, age}));
        end
      end
    end
  endgenerate

  always @(*) begin
    if (started && rst_n) begin
      i_ptrs : assert (hand_ptr_reg == free_ptr_reg + use_count[1:0] && use_count <= SETS);
      i_free_ptr : assert (u_sub.free_ptr == free_ptr_reg + {1'b0, pfree});
      i_stage : assert (!u_sub.stage_full || (in_use_reg[u_sub.stage_set] &&
                                              !u_sub.set_done[u_sub.stage_set]));
      i_stage_order : assert (!u_sub.stage_full ||
                              (u_sub.stage_tlast ? u_sub.stage_set == queue_start - 2'd1 :
                               (u_sub.u_task_q.cnt_reg != 2'd0 && u_sub.stage_set == queue_start)));
      i_task_count : assert (u_sub.u_task_q.cnt_reg <= 2'd2 &&
                             u_sub.u_task_q.wptr_reg == u_sub.u_task_q.rptr_reg + u_sub.u_task_q.cnt_reg[0]);
      i_tail_set : assert (!t_held || t_set == tail_slot);
      i_factor_set : assert (!f_held || f_set == factor_slot);
      i_next_set : assert (u_ldl.u_out.u_pset.set_next_reg == next_slot);
      i_fw : assert (fw_state == 2'd0 || f_held);
      i_tw : assert (tw_state <= 3'd4 && (tw_state == 3'd0 || t_held));
      i_write_last : assert (!u_ldl.u_out.u_token.write_last_reg || t_held || in_use_reg[t_set]);
    end
  end

endmodule
