// ============================================================================
// thm_sub_chk.sv : bound assertions of array B
// ============================================================================
`include "thm_defs.vh"

module thm_sub_chk #(
    parameter int SETS = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    // streams
    input logic                 s_tok_valid,
    input logic                 s_tok_ready,
    input logic [`THM_SK_W-1:0] s_tok_data,
    input logic                 s_seg_valid,
    input logic                 s_seg_ready,
    input logic [ `THM_REW-1:0] s_seg_data,
    input logic                 s_hhy_valid,
    input logic                 s_hhy_ready,
    input logic [  `THM_DW-1:0] s_hhy_data,
    input logic                 s_hhy_err,
    input logic                 s_hhy_last,
    input logic                 s_mu_valid,
    input logic                 s_mu_ready,
    input logic [ `THM_REW-1:0] s_mu_data,
    input logic                 m_tok_valid,
    input logic                 m_tok_ready,
    input logic [`THM_SK_W-1:0] m_tok_data,
    input logic                 m_x_valid,
    input logic                 m_x_ready,
    input logic [ `THM_REW-1:0] m_x_data,
    // parameter sets
    input logic                  s_par_we,
    input logic [`THM_PSETW-1:0] s_par_set,
    input logic [`THM_PARAW-1:0] s_par_addr,
    input logic [ `THM_PARW-1:0] s_par_data,
    input logic                  m_pfree,
    input logic [           7:0] rd_valid,
    input logic [          15:0] rd_set,
    // internal queues
    input logic [          1:0] tq_count,
    input logic [          1:0] otq_count,
    input logic [          4:0] credit,
    input logic                 x_beat,
    input logic                 hhy_task_end,
    // Whiten
    input logic                    s_wset_we,
    input logic [`THM_WSET_IW-1:0] s_wset_set,
    input logic [`THM_WSET_AW-1:0] s_wset_addr,
    input logic                    m_wfree,
    input logic                    s_wh_valid,
    input logic                    s_wh_ready,
    input logic [  `THM_HCOLW-1:0] s_wh_data,
    input logic                    s_wh_last,
    input logic                    s_wslot,
    input logic                    m_wx_valid,
    input logic                    m_wx_ready,
    input logic [  `THM_HCOLW-1:0] m_wx_data,
    input logic                    m_wx_last,
    input logic [  `THM_XEXPW-1:0] m_wx_xexp,
    input logic [  `THM_XSATW-1:0] m_wx_sat,
    input logic [     `THM_TW-1:0] m_wx_n0,
    input logic [  `THM_BEXPW-1:0] m_wx_bexp,
    input logic                    m_wx_flag,
    input logic [             2:0] wh_count,
    input logic [             1:0] wh_slots,
    input logic [             7:0] wh_steal,
    input logic [             3:0] wh_nl,
    input logic                    wh_start,
    input logic                    wh_set,
    input logic [             3:0] wh_read,
    input logic [             3:0] wh_read_set
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  // --------------------------------------------------------------------------
  // Handshake stability
  // --------------------------------------------------------------------------
  property p_hold(valid, ready, data);
    @(posedge clk) disable iff (in_reset) valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_tok_in_stable :
  assert property (p_hold(s_tok_valid, s_tok_ready, s_tok_data));
  a_seg_stable :
  assert property (p_hold(s_seg_valid, s_seg_ready, s_seg_data));
  a_hhy_stable :
  assert property (p_hold(s_hhy_valid, s_hhy_ready, {s_hhy_err, s_hhy_last, s_hhy_data}));
  a_mu_stable :
  assert property (p_hold(s_mu_valid, s_mu_ready, s_mu_data));
  a_tok_out_stable :
  assert property (p_hold(m_tok_valid, m_tok_ready, m_tok_data));
  a_x_stable :
  assert property (p_hold(m_x_valid, m_x_ready, m_x_data));

  // --------------------------------------------------------------------------
  // Task queue and token credit
  // --------------------------------------------------------------------------
  a_task_queue_room :
  assert property (@(posedge clk) disable iff (in_reset)
      s_tok_valid && s_tok_ready |-> tq_count != 2'd2);
  a_token_queue_room :
  assert property (@(posedge clk) disable iff (in_reset)
      s_tok_valid && s_tok_ready |-> otq_count != 2'd2);
  a_hhy_err_zero :
  assert property (@(posedge clk) disable iff (in_reset)
      s_hhy_valid && s_hhy_err |-> s_hhy_data == '0);
  a_hhy_last :
  assert property (@(posedge clk) disable iff (in_reset)
      s_hhy_valid && s_hhy_ready |-> s_hhy_last == hhy_task_end);
  a_x_after_token :
  assert property (@(posedge clk) disable iff (in_reset) x_beat |-> credit != 5'd0);

  // --------------------------------------------------------------------------
  // Parameter sets: held from the token to the release, released in order
  // --------------------------------------------------------------------------
  localparam logic [1:0] SET_LAST = 2'(SETS - 1);

  logic [SETS-1:0] held;
  logic [     1:0] free_ptr;
  logic [     1:0] tok_set;

  assign tok_set = s_tok_data[`THM_SK_PSET];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held     <= '0;
      free_ptr <= 2'd0;
    end else begin
      if (s_tok_valid && s_tok_ready) begin
        held[tok_set] <= 1'b1;
      end
      if (m_pfree) begin
        held[free_ptr] <= 1'b0;
        free_ptr <= (free_ptr == SET_LAST) ? 2'd0 : free_ptr + 2'd1;
      end
    end
  end

  a_token_set_free :
  assert property (@(posedge clk) disable iff (in_reset)
      s_tok_valid && s_tok_ready |-> 32'(tok_set) < SETS && !held[tok_set]);
  a_release_once :
  assert property (@(posedge clk) disable iff (in_reset) m_pfree |-> held[free_ptr]);
  a_write_free_set :
  assert property (@(posedge clk) disable iff (in_reset)
      s_par_we |-> 32'(s_par_set) < SETS && !(held[s_par_set] && !(m_pfree && free_ptr == s_par_set)));

  // The staging and the T mu rounding take u of -2 to 6 alone
  a_layer_exp_range :
  assert property (@(posedge clk) disable iff (in_reset)
      s_par_we && s_par_addr >= `THM_PARAW'(28) && s_par_addr < `THM_PARAW'(36) |->
      $signed(s_par_data[21:18]) >= -4'sd2 && $signed(s_par_data[21:18]) <= 4'sd6);

  // --------------------------------------------------------------------------
  // Whiten: set hand-off, H columns, task slots and output
  // --------------------------------------------------------------------------
  a_wh_stable :
  assert property (p_hold(s_wh_valid, s_wh_ready, {s_wh_last, s_wh_data}));
  a_wx_stable :
  assert property (p_hold(m_wx_valid, m_wx_ready, {
    m_wx_last, m_wx_data, m_wx_xexp, m_wx_sat, m_wx_n0, m_wx_bexp, m_wx_flag
  }));

  logic [1:0] wset_held;
  logic       wfree_ptr;
  logic       wx_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wset_held <= '0;
      wfree_ptr <= 1'b0;
      wx_open   <= 1'b0;
    end else begin
      if (s_wset_we && s_wset_addr == `THM_WSET_AW'(136)) begin
        wset_held[s_wset_set] <= 1'b1;
      end
      if (m_wfree) begin
        wset_held[wfree_ptr] <= 1'b0;
        wfree_ptr <= !wfree_ptr;
      end
      if (m_wx_valid && m_wx_ready) begin
        wx_open <= !m_wx_last;
      end
    end
  end

  // Whiten takes the complete sets in the order written, reads only the set
  // it has taken, and array B releases a set only after Whiten has taken it.
  // Complete means that every word below 136 has been written since the
  // set's release, before word 136.
  logic [           1:0] wset_used;
  logic                  wuse_ptr;
  logic                  wdone_ptr;
  logic [         135:0] wset_words[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wset_used     <= '0;
      wuse_ptr      <= 1'b0;
      wdone_ptr     <= 1'b0;
      wset_words[0] <= '0;
      wset_words[1] <= '0;
    end else begin
      if (s_wset_we && s_wset_addr < `THM_WSET_AW'(136)) begin
        wset_words[s_wset_set][s_wset_addr] <= 1'b1;
      end
      if (s_wset_we && s_wset_addr == `THM_WSET_AW'(136)) begin
        wdone_ptr <= !wdone_ptr;
      end
      if (wh_start) begin
        wset_used[wh_set] <= 1'b1;
        wuse_ptr          <= !wuse_ptr;
      end
      if (m_wfree) begin
        wset_used[wfree_ptr]  <= 1'b0;
        wset_words[wfree_ptr] <= '0;
      end
    end
  end

  a_wset_whole :
  assert property (@(posedge clk) disable iff (in_reset)
      s_wset_we && s_wset_addr == `THM_WSET_AW'(136) |-> &wset_words[s_wset_set] &&
      s_wset_set == wdone_ptr);
  a_wset_start_done :
  assert property (@(posedge clk) disable iff (in_reset)
      wh_start |-> wh_set == wuse_ptr && wset_held[wh_set] && !wset_used[wh_set]);
  a_wfree_used :
  assert property (@(posedge clk) disable iff (in_reset) m_wfree |-> wset_used[wfree_ptr]);

  for (genvar bank = 0; bank < 4; bank++) begin : g_wset_read
    a_wset_read_used :
    assert property (@(posedge clk) disable iff (in_reset)
        wh_read[bank] |-> wset_held[wh_read_set[bank]] && wset_used[wh_read_set[bank]]);
  end

  c_wset_both_held :
  cover property (@(posedge clk) disable iff (in_reset) wset_held == 2'b11);
  c_wset_start_second :
  cover property (@(posedge clk) disable iff (in_reset) wh_start && wh_set);
  c_wslot_two :
  cover property (@(posedge clk) disable iff (in_reset) wh_slots == 2'd2);

  a_wset_write_free :
  assert property (@(posedge clk) disable iff (in_reset)
      s_wset_we |-> !wset_held[s_wset_set] && s_wset_addr <= `THM_WSET_AW'(136));
  a_wfree_held :
  assert property (@(posedge clk) disable iff (in_reset) m_wfree |-> wset_held[wfree_ptr]);
  a_wh_columns :
  assert property (@(posedge clk) disable iff (in_reset)
      s_wh_valid && s_wh_ready && wh_count == 3'd7 |-> s_wh_last);
  a_wslot_room :
  assert property (@(posedge clk) disable iff (in_reset) s_wslot |-> wh_slots != 2'd3);
  a_wslot_held :
  assert property (@(posedge clk) disable iff (in_reset) wh_start |-> wh_slots != 2'd0);
  a_steal_columns :
  assert property (@(posedge clk) disable iff (in_reset)
      wh_steal != 8'd0 |-> (wh_steal >> wh_nl) == 8'd0);
  a_wx_side_stable :
  assert property (@(posedge clk) disable iff (in_reset)
      wx_open |-> $stable({m_wx_xexp, m_wx_sat, m_wx_n0, m_wx_bexp, m_wx_flag}));

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_read
      a_read_held_set :
      assert property (@(posedge clk) disable iff (in_reset) rd_valid[g] |-> held[rd_set[2*g+:2]]);
    end
  endgenerate

endmodule

// ============================================================================
// Reorder entries of one lane group
// ============================================================================
module thm_sub_group_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       turn,
    input logic       x_start,
    input logic [1:0] xs0,
    input logic [1:0] xs1,
    input logic       x_write,
    input logic       x_write_slot,
    input logic       x_free,
    input logic       x_slot
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  localparam logic [1:0] XS_FREE = 2'd0;
  localparam logic [1:0] XS_FILL = 2'd1;
  localparam logic [1:0] XS_FULL = 2'd2;

  logic [1:0] xs_turn;
  logic [1:0] xs_write;
  logic [1:0] xs_out;

  assign xs_turn  = turn ? xs1 : xs0;
  assign xs_write = x_write_slot ? xs1 : xs0;
  assign xs_out   = x_slot ? xs1 : xs0;

  a_no_overflow :
  assert property (@(posedge clk) disable iff (in_reset) x_start |-> xs_turn == XS_FREE);
  a_write_own_entry :
  assert property (@(posedge clk) disable iff (in_reset) x_write |-> xs_write == XS_FILL);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (in_reset) x_free |-> xs_out == XS_FULL);

endmodule

// ============================================================================
// Whitening set banks, one read and one write port each
// ============================================================================
module thm_sub_whiten_chk (
    input logic                    clk,
    input logic                    rst_n,
    // Set writes and the bank writes made of them
    input logic                    s_wset_we,
    input logic [`THM_WSET_IW-1:0] s_wset_set,
    input logic [`THM_WSET_AW-1:0] s_wset_addr,
    input logic [             3:0] bank_we,
    input logic [             6:0] bank_waddr,
    // Operation of the decision cycle and the bank reads made for it
    input logic                    issue,
    input logic [             1:0] dec_kind,
    input logic [             3:0] dec_lane,
    input logic [            15:0] dec_rows,
    input logic [             3:0] term,
    input logic                    set,
    input logic [             3:0] rd_en,
    input logic [            27:0] rd_addr,
    input logic [           143:0] rd_data,
    // Operands of cycle 0
    input logic [           143:0] op_a
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  localparam logic [1:0] KIND_FWD = 2'd0;
  localparam logic [1:0] KIND_SCL = 2'd1;
  localparam logic [1:0] KIND_BCK = 2'd2;

  // --------------------------------------------------------------------------
  // Claims on the banks
  // --------------------------------------------------------------------------
  // L_R,ij lies in bank (i + j) mod 4 at {set, i, j / 4}, and dmR_j in bank
  // j mod 4 at {set, 0, j / 4}. A write claims the bank of its word, and
  // each lane of an operation claims the bank of the word it multiplies.
  logic       write_claim;
  logic [1:0] write_bank;
  logic [6:0] write_addr;

  always_comb begin
    write_claim = 1'b0;
    write_bank  = 2'd0;
    write_addr  = 7'd0;
    for (int i = 1; i < 16; i++) begin
      for (int j = 0; j < i; j++) begin
        if (s_wset_addr == `THM_WSET_AW'(i * (i - 1) / 2 + j)) begin
          write_claim = s_wset_we;
          write_bank  = 2'(i + j);
          write_addr  = {s_wset_set, 4'(i), 2'(j / 4)};
        end
      end
    end
    for (int j = 0; j < 16; j++) begin
      if (s_wset_addr == `THM_WSET_AW'(120 + j)) begin
        write_claim = s_wset_we;
        write_bank  = 2'(j);
        write_addr  = {s_wset_set, 4'd0, 2'(j / 4)};
      end
    end
  end

  logic [3:0] read_claim;
  logic [1:0] read_bank  [4];
  logic [6:0] read_addr  [4];
  logic [2:0] read_count [4];

  always_comb begin
    for (int l = 0; l < 4; l++) begin
      logic [3:0] row;
      row           = dec_rows[4*l+:4];
      read_claim[l] = 1'b0;
      read_bank[l]  = 2'd0;
      read_addr[l]  = 7'd0;
      case (dec_kind)
        KIND_FWD: begin
          read_claim[l] = issue && dec_lane[l];
          read_bank[l]  = row[1:0] + term[1:0];
          read_addr[l]  = {set, row, term[3:2]};
        end
        KIND_BCK: begin
          read_claim[l] = issue && dec_lane[l];
          read_bank[l]  = term[1:0] + row[1:0];
          read_addr[l]  = {set, term, row[3:2]};
        end
        KIND_SCL: begin
          read_claim[l] = issue;
          read_bank[l]  = row[1:0];
          read_addr[l]  = {set, 4'd0, row[3:2]};
        end
        default: ;
      endcase
    end
    for (int b = 0; b < 4; b++) begin
      read_count[b] = 3'd0;
      for (int l = 0; l < 4; l++) begin
        read_count[b] += 3'(read_claim[l] && read_bank[l] == 2'(b));
      end
    end
  end

  // The bank data reaches the lanes' operands one cycle after the read
  logic [3:0] read_claim_q;
  logic [1:0] read_bank_q  [4];

  always_ff @(posedge clk) begin
    read_claim_q <= read_claim;
    read_bank_q  <= read_bank;
  end

  // --------------------------------------------------------------------------
  // At most one write and one read a bank, each at its claim's address
  // --------------------------------------------------------------------------
  for (genvar bank = 0; bank < 4; bank++) begin : g_bank
    a_wbank_write_one :
    assert property (@(posedge clk) disable iff (in_reset)
        bank_we[bank] |-> write_claim && write_bank == 2'(bank) && bank_waddr == write_addr);
    a_wbank_write_taken :
    assert property (@(posedge clk) disable iff (in_reset)
        write_claim && write_bank == 2'(bank) |-> bank_we[bank]);
    a_wbank_read_one :
    assert property (@(posedge clk) disable iff (in_reset) read_count[bank] <= 3'd1);
  end

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    a_wbank_read_addr :
    assert property (@(posedge clk) disable iff (in_reset)
        read_claim[lane] |-> rd_en[read_bank[lane]] &&
        rd_addr[7*read_bank[lane]+:7] == read_addr[lane]);
    a_wbank_read_route :
    assert property (@(posedge clk) disable iff (in_reset)
        read_claim_q[lane] |-> op_a[36*lane+:36] === rd_data[36*read_bank_q[lane]+:36]);
  end

endmodule

bind thm_sub thm_sub_chk #(
    .SETS(SETS)
) u_thm_sub_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_tok_valid (s_tok_valid),
    .s_tok_ready (s_tok_ready),
    .s_tok_data  (s_tok_data),
    .s_seg_valid (s_seg_valid),
    .s_seg_ready (s_seg_ready),
    .s_seg_data  (s_seg_data),
    .s_hhy_valid (s_hhy_valid),
    .s_hhy_ready (s_hhy_ready),
    .s_hhy_data  (s_hhy_data),
    .s_hhy_err   (s_hhy_err),
    .s_hhy_last  (s_hhy_last),
    .s_mu_valid  (s_mu_valid),
    .s_mu_ready  (s_mu_ready),
    .s_mu_data   (s_mu_data),
    .m_tok_valid (m_tok_valid),
    .m_tok_ready (m_tok_ready),
    .m_tok_data  (m_tok_data),
    .m_x_valid   (m_x_valid),
    .m_x_ready   (m_x_ready),
    .m_x_data    (m_x_data),
    .s_par_we    (s_par_we),
    .s_par_set   (s_par_set),
    .s_par_addr  (s_par_addr),
    .s_par_data  (s_par_data),
    .m_pfree     (m_pfree),
    .rd_valid    (rd_valid),
    .rd_set      (rd_set),
    .tq_count    (tq_count),
    .otq_count   (otq_count),
    .credit      (credit_reg),
    .x_beat      (x_beat),
    .hhy_task_end(re_count_reg + {5'd0, hhy_count_reg} + 8'd2 == task_nre),
    .s_wset_we   (s_wset_we),
    .s_wset_set  (s_wset_set),
    .s_wset_addr (s_wset_addr),
    .m_wfree     (m_wfree),
    .s_wh_valid  (s_wh_valid),
    .s_wh_ready  (s_wh_ready),
    .s_wh_data   (s_wh_data),
    .s_wh_last   (s_wh_last),
    .s_wslot     (s_wslot),
    .m_wx_valid  (m_wx_valid),
    .m_wx_ready  (m_wx_ready),
    .m_wx_data   (m_wx_data),
    .m_wx_last   (m_wx_last),
    .m_wx_xexp   (m_wx_xexp),
    .m_wx_sat    (m_wx_sat),
    .m_wx_n0     (m_wx_n0),
    .m_wx_bexp   (m_wx_bexp),
    .m_wx_flag   (m_wx_flag),
    .wh_count    (u_whiten.h_count_reg),
    .wh_slots    (u_whiten.slots_reg),
    .wh_steal    (wh_steal),
    .wh_nl       (u_whiten.cur_nl_reg),
    .wh_start    (u_whiten.start),
    .wh_set      (u_whiten.use_set_reg),
    .wh_read     (u_whiten.rd_en),
    .wh_read_set ({
      u_whiten.rd_addr[3][6], u_whiten.rd_addr[2][6], u_whiten.rd_addr[1][6], u_whiten.rd_addr[0][6]
    })
);

bind thm_sub_group thm_sub_group_chk u_thm_sub_group_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .turn        (turn),
    .x_start     (x_start),
    .xs0         (xs_reg[0]),
    .xs1         (xs_reg[1]),
    .x_write     (g_lane[0].u_lane.s5_valid_reg),
    .x_write_slot(g_lane[0].u_lane.s5_slot_reg),
    .x_free      (x_free),
    .x_slot      (x_slot)
);

bind thm_sub_whiten thm_sub_whiten_chk u_thm_sub_whiten_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_wset_we  (s_wset_we),
    .s_wset_set (s_wset_set),
    .s_wset_addr(s_wset_addr),
    .bank_we    (bank_we),
    .bank_waddr (bank_waddr),
    .issue      (issue),
    .dec_kind   (dec_kind),
    .dec_lane   (dec_lane),
    .dec_rows   ({dec_row[3], dec_row[2], dec_row[1], dec_row[0]}),
    .term       (term_reg),
    .set        (cur_set_reg),
    .rd_en      (rd_en),
    .rd_addr    ({rd_addr[3], rd_addr[2], rd_addr[1], rd_addr[0]}),
    .rd_data    ({rd_data[3], rd_data[2], rd_data[1], rd_data[0]}),
    .op_a       (op_a)
);
