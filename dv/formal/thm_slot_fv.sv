// ============================================================================
// thm_slot_fv.sv : task slots of array A
// ============================================================================
// Array A runs as built. Its lanes are cut in the script, so every sum that
// reaches the T~ store is free. Every input stream is free.
`include "thm_defs.vh"

module thm_slot_fv (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_tok_valid,
    input logic [ `THM_TK_W-1:0] s_tok_data,
    input logic                  s_ch_valid,
    input logic [   `THM_DW-1:0] s_ch_data,
    input logic                  s_ch_err,
    input logic                  s_ch_last,
    input logic                  s_y_valid,
    input logic [   `THM_DW-1:0] s_y_data,
    input logic                  s_y_err,
    input logic                  s_y_last,
    input logic                  m_gram_ready,
    input logic                  m_seg_ready,
    input logic                  m_wr_ready,
    input logic                  m_fsat_ready,
    input logic                  m_wh_ready,
    input logic                  s_wx_valid,
    input logic [`THM_HCOLW-1:0] s_wx_data,
    input logic                  s_wx_last,
    input logic [`THM_XEXPW-1:0] s_wx_xexp,
    input logic [`THM_XSATW-1:0] s_wx_sat,
    input logic [   `THM_TW-1:0] s_wx_n0,
    input logic [`THM_BEXPW-1:0] s_wx_bexp,
    input logic                  s_wx_flag
);

  logic tok_ready;
  logic wslot;
  logic wh_valid;
  logic wh_last;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  thm_mfg u_mfg (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_tok_valid (s_tok_valid),
      .s_tok_ready (tok_ready),
      .s_tok_data  (s_tok_data),
      .s_ch_valid  (s_ch_valid),
      .s_ch_ready  (),
      .s_ch_data   (s_ch_data),
      .s_ch_err    (s_ch_err),
      .s_ch_last   (s_ch_last),
      .s_y_valid   (s_y_valid),
      .s_y_ready   (),
      .s_y_data    (s_y_data),
      .s_y_err     (s_y_err),
      .s_y_last    (s_y_last),
      .m_gram_valid(),
      .m_gram_ready(m_gram_ready),
      .m_gram_data (),
      .m_gram_last (),
      .m_gram_tok  (),
      .m_gram_n0   (),
      .m_gram_bexp (),
      .m_gram_cflag(),
      .m_gram_rsc  (),
      .m_seg_valid (),
      .m_seg_ready (m_seg_ready),
      .m_seg_data  (),
      .m_wr_valid  (),
      .m_wr_ready  (m_wr_ready),
      .m_wr_addr   (),
      .m_wr_data   (),
      .m_wr_strb   (),
      .m_wr_last   (),
      .m_wr_ctx    (),
      .m_fsat_valid(),
      .m_fsat_ready(m_fsat_ready),
      .m_fsat_data (),
      .m_wh_valid  (wh_valid),
      .m_wh_ready  (m_wh_ready),
      .m_wh_data   (),
      .m_wh_last   (wh_last),
      .m_wslot     (wslot),
      .s_wx_valid  (s_wx_valid),
      .s_wx_ready  (),
      .s_wx_data   (s_wx_data),
      .s_wx_last   (s_wx_last),
      .s_wx_xexp   (s_wx_xexp),
      .s_wx_sat    (s_wx_sat),
      .s_wx_n0     (s_wx_n0),
      .s_wx_bexp   (s_wx_bexp),
      .s_wx_flag   (s_wx_flag),
      .m_perf_mul  (),
      .m_perf_lanes()
  );

  // --------------------------------------------------------------------------
  // Whiten
  // --------------------------------------------------------------------------
  // Array B answers a task on s_wx only once it has the task's H and a slot
  // pulse, as Whiten starts no earlier
  logic [2:0] h_sent;
  logic [2:0] slots_given;
  logic [2:0] answered;

  always @(posedge clk) begin
    if (!rst_n) begin
      h_sent      <= 3'd0;
      slots_given <= 3'd0;
      answered    <= 3'd0;
    end else begin
      h_sent      <= h_sent + {2'd0, wh_valid && m_wh_ready && wh_last};
      slots_given <= slots_given + {2'd0, wslot};
      answered    <= answered + {2'd0, u_mfg.wx_end};
    end
  end

  always @(*) begin
    if (rst_n) begin
      m_whiten_has_h : assume (!s_wx_valid || (h_sent != answered && slots_given != answered));
    end
  end

  // --------------------------------------------------------------------------
  // Events of the slots
  // --------------------------------------------------------------------------
  wire       claim = u_mfg.slot_claim;
  wire [1:0] claim_task = u_mfg.ld_idx;
  wire       claim_whiten = u_mfg.ld_whiten;

  wire       h_write = u_mfg.ld_h;
  wire [1:0] h_task = u_mfg.ld_idx;
  wire       h_slot = u_mfg.slot_reg[h_task];
  wire [2:0] h_col = u_mfg.ld_col;

  wire       x_write = u_mfg.wx_x;
  wire [1:0] x_task = u_mfg.wx_idx;
  wire       x_slot = u_mfg.slot_reg[x_task];
  wire [2:0] x_col = u_mfg.wx_col_reg;

  wire       read = |u_mfg.u_issue.lane_valid || u_mfg.u_issue.rhs_issue;
  wire       release_slot = u_mfg.task_done;
  wire [1:0] array_task = u_mfg.arr_idx;
  wire       array_slot = u_mfg.slot_reg[array_task];

  // Layer count of every task, from its token
  logic [2:0] last_layer[4];

  always @(posedge clk) begin
    if (s_tok_valid && tok_ready) begin
      last_layer[u_mfg.alloc_idx] <= s_tok_data[`THM_TK_NL] - 4'd1;
    end
  end

  function automatic logic [7:0] columns(input logic [2:0] last);
    columns = 8'hff >> (3'd7 - last);
  endfunction

  // --------------------------------------------------------------------------
  // Slots as the chapter gives them
  // --------------------------------------------------------------------------
  // A slot is held from its claim by a task's first channel beat until
  // array A has issued the task's last operation. The harness keeps the
  // owner, which columns have been written from H and from X~, and whether
  // the owner has read the slot.
  logic       started = 1'b0;
  logic       claim_ptr;
  logic       free_ptr;
  logic [1:0] held;
  logic [1:0] owner      [2];
  logic [1:0] whiten;
  logic [1:0] reading;
  logic [7:0] h_cols     [2];
  logic [7:0] x_cols     [2];
  logic [1:0] x_in;
  logic       pulse_due;
  logic [1:0] given;
  logic [1:0] claims;

  wire        x_last = x_write && x_col == last_layer[x_task];

  always @(posedge clk) begin
    if (!rst_n) begin
      started   <= 1'b1;
      claim_ptr <= 1'b0;
      free_ptr  <= 1'b0;
      held      <= 2'b00;
      reading   <= 2'b00;
      x_in      <= 2'b00;
      pulse_due <= 1'b0;
      given     <= 2'd0;
      claims    <= 2'd0;
    end else begin
      pulse_due <= claim && claim_whiten;
      given     <= given + {1'b0, wslot} - {1'b0, x_last};
      if (claim) begin
        claim_ptr          <= !claim_ptr;
        held[claim_ptr]    <= 1'b1;
        owner[claim_ptr]   <= claim_task;
        whiten[claim_ptr]  <= claim_whiten;
        reading[claim_ptr] <= 1'b0;
        h_cols[claim_ptr]  <= 8'd0;
        x_cols[claim_ptr]  <= 8'd0;
        x_in[claim_ptr]    <= 1'b0;
        if (claims != 2'd3) claims <= claims + 2'd1;
      end
      if (h_write) begin
        h_cols[h_slot][h_col] <= 1'b1;
      end
      if (x_write) begin
        x_cols[x_slot][x_col] <= 1'b1;
      end
      if (x_last) begin
        x_in[x_slot] <= 1'b1;
      end
      if (read) begin
        reading[array_slot] <= 1'b1;
      end
      if (release_slot) begin
        held[free_ptr] <= 1'b0;
        free_ptr       <= !free_ptr;
      end
    end
  end

  // Busy bits of the cycle before, and the slot that its task end frees
  logic       stepped = 1'b0;
  logic [1:0] busy_last;
  logic [1:0] done_last;

  always @(posedge clk) begin
    stepped   <= rst_n;
    busy_last <= u_mfg.slot_busy_reg;
    done_last <= release_slot ? 2'b01 << array_slot : 2'b00;
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  wire [7:0] h_need = columns(last_layer[array_task]);
  wire [1:0] waiting = held & whiten & ~x_in;
  wire [1:0] waiting_count = {1'b0, waiting[0]} + {1'b0, waiting[1]};

  always @(*) begin
    if (started && rst_n) begin
      a_claim_turn : assert (!claim || (!held[claim_ptr] && u_mfg.slot_next_reg == claim_ptr));
      a_h_write : assert (!h_write || (held[h_slot] && owner[h_slot] == h_task &&
                                       !whiten[h_slot] && !reading[h_slot] &&
                                       h_col <= last_layer[h_task]));
      a_x_write : assert (!x_write || (held[x_slot] && owner[x_slot] == x_task &&
                                       whiten[x_slot] && !reading[x_slot] &&
                                       x_col <= last_layer[x_task]));
      a_read_filled : assert (!read || (held[array_slot] && owner[array_slot] == array_task &&
                                        (whiten[array_slot] ?
                                         (x_cols[array_slot] & h_need) == h_need &&
                                         h_cols[array_slot] == 8'd0 :
                                         (h_cols[array_slot] & h_need) == h_need &&
                                         x_cols[array_slot] == 8'd0)));
      a_release_turn : assert (!release_slot || (array_slot == free_ptr && held[free_ptr] &&
                                                 owner[free_ptr] == array_task));
      a_busy_clear : assert (!stepped || (busy_last & ~u_mfg.slot_busy_reg & ~done_last) == 2'b00);
      a_wslot_pulse : assert (wslot == pulse_due);
      a_wslot_count : assert (given + {1'b0, pulse_due} == waiting_count);
    end
  end

  // --------------------------------------------------------------------------
  // Invariants for the induction
  // --------------------------------------------------------------------------
  // Ring positions count from the oldest entry. Tasks from the array's
  // position to the loader's hold slots, the loader's own once its first
  // beat is taken. Whiten answers the tasks from its position on.
  wire [2:0] used = u_mfg.alloc_ptr_reg - u_mfg.free_ptr_reg;
  wire [2:0] load_pos = u_mfg.load_ptr_reg - u_mfg.free_ptr_reg;
  wire [2:0] array_pos = u_mfg.arr_ptr_reg - u_mfg.free_ptr_reg;
  wire [2:0] wx_pos = u_mfg.wx_ptr_reg - u_mfg.free_ptr_reg;
  wire [2:0] gram_pos = u_mfg.gram_ptr_reg - u_mfg.free_ptr_reg;
  wire       loading = u_mfg.ld_beat_reg != 4'd0;
  wire       at_bound = !u_mfg.u_issue.filt_reg && !u_mfg.u_issue.rhs_reg &&
      u_mfg.u_issue.round_reg == 3'd0 && u_mfg.u_issue.cyc_reg == 2'd0;

  reg  [1:0] holders;
  reg  [2:0] whiten_loaded;
  reg  [2:0] whiten_claimed;
  reg  [1:0] waiting_tasks;
  integer    t;

  always @(*) begin
    holders        = 2'd0;
    whiten_loaded  = 3'd0;
    whiten_claimed = 3'd0;
    waiting_tasks  = 2'd0;
    for (t = 0; t < 4; t = t + 1) begin : count
      reg [2:0] pos;
      reg       whiten_task;
      reg       record_task;
      reg       claimed;
      pos         = {1'b0, t[1:0] - u_mfg.free_ptr_reg[1:0]};
      whiten_task = u_mfg.irc_reg[t] && !u_mfg.fb_reg[t];
      record_task = u_mfg.irc_reg[t] && u_mfg.fb_reg[t];
      claimed     = pos < load_pos || (pos == load_pos && loading);
      if (pos < used && pos >= array_pos && claimed && !record_task) holders = holders + 2'd1;
      if (pos < used && pos >= wx_pos && pos < load_pos && whiten_task) begin
        whiten_loaded = whiten_loaded + 3'd1;
      end
      if (pos < used && pos >= wx_pos && claimed && whiten_task) begin
        whiten_claimed = whiten_claimed + 3'd1;
        if (!(pos == wx_pos && u_mfg.wx_xdone_reg)) waiting_tasks = waiting_tasks + 2'd1;
      end
    end
  end

  wire [1:0] held_count = {1'b0, held[0]} + {1'b0, held[1]};

  always @(*) begin
    if (started && rst_n) begin
      i_ring : assert (used <= 3'd4 && load_pos <= used && array_pos <= wx_pos &&
                       wx_pos <= load_pos && gram_pos <= array_pos);
      i_load_idle : assert (load_pos < used || !loading);
      i_load_beat : assert (u_mfg.ld_beat_reg <= u_mfg.ld_final);
      i_slot_regs : assert (u_mfg.slot_busy_reg == held && u_mfg.slot_next_reg == (claim_ptr) &&
                            u_mfg.wslot_reg == pulse_due);
      i_holders : assert (holders == held_count &&
                          claim_ptr == (free_ptr ^ (held_count == 2'd1)));
      i_wx_idle : assert ((wx_pos < load_pos || (wx_pos == load_pos && loading &&
                                                 u_mfg.ld_whiten)) &&
                          u_mfg.irc_reg[x_task] && !u_mfg.fb_reg[x_task] ||
                          (u_mfg.wx_col_reg == 3'd0 && !u_mfg.wx_xdone_reg));
      i_wx_col : assert (u_mfg.wx_col_reg <= last_layer[x_task] &&
                         (!u_mfg.wx_xdone_reg || u_mfg.wx_col_reg == 3'd0));
      i_given : assert (h_sent - answered == whiten_loaded &&
                        slots_given - answered == whiten_claimed - {2'd0, pulse_due} &&
                        {1'b0, given} == {1'b0, waiting_tasks} - {1'b0, pulse_due});
      i_array_start : assert (at_bound || (array_pos < load_pos &&
                              !(u_mfg.irc_reg[array_task] && u_mfg.fb_reg[array_task]) &&
                              (!(u_mfg.irc_reg[array_task] && !u_mfg.fb_reg[array_task]) ||
                               (u_mfg.u_issue.filt_reg && array_pos < wx_pos))));
      i_rhs : assert (!(u_mfg.u_issue.rhs_reg && u_mfg.u_issue.filt_reg) &&
                      (u_mfg.u_issue.rhs_reg || u_mfg.u_issue.antenna_reg == 4'd0) &&
                      (!u_mfg.u_issue.rhs_reg || (u_mfg.prec_reg[array_task] &&
                                                  !u_mfg.irc_reg[array_task] &&
                                                  !u_mfg.fb_reg[array_task])));
    end
  end

  genvar task_index;
  generate
    for (task_index = 0; task_index < 4; task_index = task_index + 1) begin : g_task
      wire [2:0] pos = {1'b0, task_index[1:0] - u_mfg.free_ptr_reg[1:0]};
      wire       valid = pos < used;
      wire       whiten_task = u_mfg.irc_reg[task_index] && !u_mfg.fb_reg[task_index];
      wire       record_task = u_mfg.irc_reg[task_index] && u_mfg.fb_reg[task_index];
      wire       claimed = pos < load_pos || (pos == load_pos && loading);
      wire       holds = valid && pos >= array_pos && claimed && !record_task;
      wire       slot = u_mfg.slot_reg[task_index];
      wire [7:0] all = columns(last_layer[task_index]);
      wire [3:0] beat = u_mfg.ld_beat_reg;
      wire [7:0] loaded_cols = pos < load_pos ? all : (8'hff >> (4'd9 - beat));
      wire [7:0] x_expect = pos < wx_pos ? all : (pos > wx_pos ? 8'd0 :
                            (u_mfg.wx_xdone_reg ? all : (8'hff >> (4'd8 - {1'b0, x_col}))));

      always @(*) begin
        if (started && rst_n) begin
          i_last : assert (!valid || last_layer[task_index] == u_mfg.last_reg[task_index]);
          i_owner : assert (!holds || (held[slot] && owner[slot] == task_index &&
                                       whiten[slot] == whiten_task));
          i_cols : assert (!holds || (whiten_task ?
                           h_cols[slot] == 8'd0 && x_cols[slot] == x_expect &&
                           x_in[slot] == (pos < wx_pos || (pos == wx_pos && u_mfg.wx_xdone_reg)) :
                           x_cols[slot] == 8'd0 && h_cols[slot] == loaded_cols));
          i_oldest : assert (!holds || pos != array_pos || slot == free_ptr);
          i_reading : assert (!holds || !reading[slot] || (pos == array_pos && !at_bound));
          i_xready : assert (!valid || !whiten_task || u_mfg.xready_reg[task_index] == (pos < wx_pos));
        end
      end
    end
  endgenerate

  genvar slot_index;
  generate
    for (slot_index = 0; slot_index < 2; slot_index = slot_index + 1) begin : g_slot
      wire [1:0] task_at = owner[slot_index];
      wire [2:0] pos = {1'b0, task_at - u_mfg.free_ptr_reg[1:0]};
      wire       claimed = pos < load_pos || (pos == load_pos && loading);

      always @(*) begin
        if (started && rst_n) begin
          i_held : assert (!held[slot_index] || (pos < used && pos >= array_pos && claimed &&
                                                 u_mfg.slot_reg[task_at] == slot_index &&
                                                 !(u_mfg.irc_reg[task_at] && u_mfg.fb_reg[task_at])));
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Cover
  // --------------------------------------------------------------------------
  wire loader_waits = u_mfg.ld_start && s_ch_valid && u_mfg.load_ptr_reg != u_mfg.alloc_ptr_reg &&
      !u_mfg.ld_record && held[claim_ptr];

  always @(*) begin
    if (started && rst_n) begin
      c_both_held : cover (held == 2'b11);
      c_claim_held_back : cover (loader_waits);
      c_wrap : cover (claim && claims == 2'd2);
      c_two_whiten : cover (given == 2'd2);
      c_whiten_read : cover (read && whiten[array_slot]);
      c_h_read : cover (read && !whiten[array_slot]);
      c_rhs_read : cover (u_mfg.u_issue.rhs_issue);
    end
  end

endmodule
