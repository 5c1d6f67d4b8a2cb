// ============================================================================
// thm_ldl_cov_ctx.v : LDL covariance context, banked R, t and l
// ============================================================================
`include "thm_defs.vh"

module thm_ldl_cov_ctx #(
    parameter CTX = 0
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       s_load,
    input  wire [                  `THM_COV_IDXW-1:0] s_load_beat,
    input  wire [                        `THM_DW-1:0] s_load_data,
    input  wire                                       s_load_err,
    output wire                                       m_load_last,
    output wire                                       m_loading,
    output wire                                       m_free,
    output wire                                       m_loaded,
    input  wire                                       s_oldest,
    input  wire                                       s_start,
    input  wire [                   `THM_WSET_IW-1:0] s_start_set,
    output wire                                       m_done,
    output wire [                   `THM_WSET_IW-1:0] m_set,
    output wire                                       m_group_valid,
    output wire [                  `THM_COV_IDXW-1:0] m_group_col,
    output wire [                  `THM_COV_IDXW-1:0] m_group_row,
    output wire                                       m_group_ready,
    input  wire                                       s_group_take,
    input  wire [                  `THM_LDL_ENGS-1:0] s_read,
    input  wire [    `THM_LDL_ENGS*`THM_COV_IDXW-1:0] s_read_row,
    input  wire [    `THM_LDL_ENGS*`THM_COV_IDXW-1:0] s_read_beat,
    input  wire [                  `THM_LDL_ENGS-1:0] s_eng_act,
    input  wire [                  `THM_LDL_ENGS-1:0] s_issue,
    input  wire [    `THM_LDL_ENGS*`THM_COV_IDXW-1:0] s_eng_col,
    input  wire [    `THM_LDL_ENGS*`THM_COV_IDXW-1:0] s_eng_row,
    input  wire [    `THM_LDL_ENGS*`THM_COV_IDXW-1:0] s_eng_beat,
    output wire [`THM_LDL_ENGS*(`THM_COV_IDXW+1)-1:0] m_beat_avail,
    output wire [      `THM_LDL_COVW*`THM_LDL_WB-1:0] m_group_a_re,
    output wire [      `THM_LDL_COVW*`THM_LDL_WB-1:0] m_group_a_im,
    output wire [      `THM_LDL_ENGS*`THM_LDL_WB-1:0] m_group_b_re,
    output wire [      `THM_LDL_ENGS*`THM_LDL_WB-1:0] m_group_b_im,
    output wire [      `THM_LDL_PAIR*`THM_LDL_WB-1:0] m_group_init_re,
    output wire [      `THM_LDL_PAIR*`THM_LDL_WB-1:0] m_group_init_im,
    output wire                                       m_l_valid,
    output wire [                  `THM_COV_IDXW-1:0] m_l_row,
    output wire [                  `THM_COV_IDXW-1:0] m_l_col,
    input  wire                                       s_l_take,
    output wire [                    `THM_LDL_WB-1:0] m_l_a_re,
    output wire [                    `THM_LDL_WB-1:0] m_l_a_im,
    output wire [                      `THM_RCPW-1:0] m_l_r,
    output wire [                `THM_COV_SHIFTW-1:0] m_l_shift,
    input  wire [                  `THM_LDL_ALLW-1:0] s_done,
    input  wire [   `THM_LDL_ALLW*`THM_LDL_LTAGW-1:0] s_tag,
    input  wire [    `THM_LDL_ALLW*`THM_LDL_ACCW-1:0] s_re,
    input  wire [    `THM_LDL_ALLW*`THM_LDL_ACCW-1:0] s_im,
    output wire                                       m_pivot,
    output wire [                    `THM_LDL_WB-1:0] m_pivot_value,
    output wire [                  `THM_COV_IDXW-1:0] m_pivot_index,
    input  wire                                       s_pivot_taken,
    input  wire                                       s_recip_valid,
    input  wire [                  `THM_COV_IDXW-1:0] s_recip_index,
    input  wire [                      `THM_RCPW-1:0] s_recip_r,
    input  wire [                     `THM_RCPEW-1:0] s_recip_e,
    output wire                                       m_word,
    output wire                                       m_word_l,
    output wire [                   `THM_WSET_AW-1:0] m_word_addr,
    output wire [                   `THM_WSET_DW-1:0] m_word_data,
    input  wire                                       s_word_go
);

  `include "thm_ldl_ops.vh"

  localparam N = `THM_COV_N;
  localparam WB = `THM_LDL_WB;
  localparam ACCW = `THM_LDL_ACCW;
  localparam GROUP = `THM_LDL_COVW;
  localparam ENGS = `THM_LDL_ENGS;
  localparam PAIR = `THM_LDL_PAIR;
  localparam BANKS = `THM_COV_BANKS;
  localparam AW = `THM_COV_BANKAW;
  localparam WW = `THM_COV_WORDW;

  // pivot threshold theta_R
  localparam signed [ACCW-1:0] PIVOT_MIN = 64;

  // context states
  localparam [2:0] CX_FREE = 3'd0;
  localparam [2:0] CX_LOAD = 3'd1;
  localparam [2:0] CX_READY = 3'd2;
  localparam [2:0] CX_RUN = 3'd3;
  localparam [2:0] CX_DONE = 3'd4;

  // record input and words
  wire [              4:0] out_row;
  wire [              3:0] out_col;
  wire                     out_want;
  wire [        BANKS-1:0] load_we;
  wire [     BANKS*AW-1:0] load_addr;
  wire [     BANKS*WW-1:0] load_data;
  wire                     load_idle;
  wire                     loading;
  wire                     last_beat;
  wire                     started;
  wire                     load_flag;
  wire [              3:0] shift_r;
  wire [`THM_COV_EXPW-1:0] exp_value;
  wire [         PAIR-1:0] conv_out;
  wire [      PAIR*WB-1:0] conv_re;
  wire [      PAIR*WB-1:0] conv_im;

  // ==========================================================================
  // Context state
  // ==========================================================================
  reg  [              2:0] state_reg;
  reg  [ `THM_WSET_IW-1:0] set_reg;
  reg                      flag_reg;
  reg  [              3:0] run_shift_reg;
  reg  [`THM_COV_EXPW-1:0] run_exp_reg;
  wire                     word_l;

  wire                     writer_done;
  wire                     run = state_reg == CX_RUN;
  wire                     finish = run & writer_done & s_oldest;

  // The next record may load while the last words of the set leave, once
  // the banks are out of use.
  wire                     tail;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= CX_FREE;
      set_reg   <= {`THM_WSET_IW{1'b0}};
    end else begin
      case (state_reg)
        CX_FREE: begin
          if (s_load) begin
            state_reg <= CX_LOAD;
          end
        end
        CX_LOAD: begin
          if (last_beat && load_idle) begin
            state_reg <= CX_READY;
          end
        end
        CX_READY: begin
          if (s_start) begin
            state_reg <= CX_RUN;
            set_reg   <= s_start_set;
          end
        end
        CX_RUN: begin
          if (finish) begin
            state_reg <= CX_DONE;
          end
        end
        default: begin
          if (last_beat && load_idle) begin
            state_reg <= CX_READY;
          end else if (started || loading) begin
            state_reg <= CX_LOAD;
          end else begin
            state_reg <= CX_FREE;
          end
        end
      endcase
    end
  end

  // record shift and exponent
  always @(posedge clk) begin
    if (s_start) begin
      run_shift_reg <= shift_r;
      run_exp_reg   <= exp_value;
    end
  end

  wire [4:0] conv_shift = 5'd19 - {1'b0, run_shift_reg};

  // ==========================================================================
  // Programs
  // ==========================================================================
  wire [3:0] head_col;
  wire [3:0] head_row;
  wire       head_pending;
  wire [3:0] l_row;
  wire [3:0] l_col;
  wire       l_pending;

  thm_ldl_cov_prog u_prog (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_restart      (~run),
      .s_run          (run),
      .s_group_take   (s_group_take),
      .m_group_col    (head_col),
      .m_group_row    (head_row),
      .m_group_pending(head_pending),
      .s_l_take       (s_l_take),
      .m_l_row        (l_row),
      .m_l_col        (l_col),
      .m_l_pending    (l_pending)
  );

  wire        [         2:0] head_width = (head_row == 4'd15) ? 3'd1 : 3'd2;

  // ==========================================================================
  // Lane results
  // ==========================================================================
  wire        [   BANKS-1:0] t_we;
  wire        [BANKS*AW-1:0] t_addr_flat;
  wire        [BANKS*WW-1:0] t_data_flat;
  wire                       t_next;
  wire        [         3:0] t_next_col;
  wire        [      WW-1:0] t_next_value;
  wire                       l_new;
  wire                       l_new_odd;
  wire        [         3:0] l_new_col;
  wire        [      WW-1:0] l_new_value;
  wire                       flag_set;
  wire                       pivot_new;
  wire signed [      WB-1:0] pivot_new_value;
  wire        [         3:0] pivot_new_index;

  thm_ldl_cov_retire #(
      .CTX(CTX)
  ) u_retire (
      .s_done        (s_done),
      .s_tag         (s_tag),
      .s_re          (s_re),
      .s_im          (s_im),
      .m_t_we        (t_we),
      .m_t_addr      (t_addr_flat),
      .m_t_data      (t_data_flat),
      .m_t_next      (t_next),
      .m_t_next_col  (t_next_col),
      .m_t_next_value(t_next_value),
      .m_l_new       (l_new),
      .m_l_new_odd   (l_new_odd),
      .m_l_new_col   (l_new_col),
      .m_l_new_value (l_new_value),
      .m_flag        (flag_set),
      .m_pivot       (pivot_new),
      .m_pivot_value (pivot_new_value),
      .m_pivot_index (pivot_new_index)
  );

  // ==========================================================================
  // Pivots and their reciprocals
  // ==========================================================================
  reg [17:0] r_val[0:N-1];
  reg [5:0] e_val[0:N-1];
  reg [N-1:0] r_valid_reg;
  reg pivot_reg;
  reg signed [WB-1:0] pivot_value_reg;
  reg [3:0] pivot_index_reg;

  // A pivot below the threshold is raised to it, so that its shift stays
  // positive. The segment is flagged anyway. The next pivot of the context
  // needs this one's reciprocal, so one register is enough.
  wire signed [WB-1:0] pivot_raised = (pivot_new_value < $signed(
      PIVOT_MIN[WB-1:0]
  )) ? PIVOT_MIN[WB-1:0] : pivot_new_value;

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      r_valid_reg <= {N{1'b0}};
      pivot_reg   <= 1'b0;
    end else begin
      if (s_recip_valid) begin
        r_valid_reg[s_recip_index] <= 1'b1;
      end
      pivot_reg <= (pivot_reg | pivot_new) & ~s_pivot_taken;
    end
  end

  always @(posedge clk) begin
    if (pivot_new) begin
      pivot_value_reg <= pivot_raised;
      pivot_index_reg <= pivot_new_index;
    end
    if (s_recip_valid) begin
      r_val[s_recip_index] <= s_recip_r;
      e_val[s_recip_index] <= s_recip_e;
    end
  end

  // A reciprocal is used by its l in the cycle it arrives, because it is on
  // the pivot chain.
  wire [N-1:0] r_now = s_recip_valid ? (16'd1 << s_recip_index) : {N{1'b0}};
  wire [N-1:0] r_ready = r_valid_reg | r_now;
  wire [18*N-1:0] r_col;
  wire [5*N-1:0] e_col;

  genvar pivot;

  generate
    for (pivot = 0; pivot < N; pivot = pivot + 1) begin : g_recip
      wire [5:0] e = r_valid_reg[pivot] ? e_val[pivot] : s_recip_e;

      assign r_col[18*pivot+:18] = r_valid_reg[pivot] ? r_val[pivot] : s_recip_r;
      assign e_col[5*pivot+:5]   = (e != 6'd0) ? (e[4:0] - 5'd1) : 5'd0;
    end
  endgenerate

  // ==========================================================================
  // Rows of the pivot chain
  // ==========================================================================
  // The first group of column j reads row j + 1 of t beat by beat, and the
  // row is kept from these reads and from t(j + 1, j) for the l of row j + 1.
  // l row i fills one of two row buffers, which column i reads as its b
  // operand while row i + 1 fills the other.
  reg signed [WB-1:0] trow_re[0:N-1];
  reg signed [WB-1:0] trow_im[0:N-1];
  reg signed [WB-1:0] lrow_re[0:1][0:N-1];
  reg signed [WB-1:0] lrow_im[0:1][0:N-1];
  reg [3:0] lrow_row_reg[0:1];
  reg [4:0] lcount_reg[0:1];
  reg [3:0] tcap_row_reg;
  reg [4:0] tcap_count_reg;
  reg [3:0] rcap_row_reg;
  reg [3:0] first_done_reg;
  reg [4:0] wb_row_reg;
  reg [3:0] wb_col_reg;

  wire [WB-1:0] group_a_re[0:GROUP-1];
  wire [WB-1:0] group_a_im[0:GROUP-1];

  // The first group of a column is on at most one engine.
  reg capture;
  reg first_end;
  reg [3:0] capture_col;
  reg [3:0] capture_beat;
  reg [WB-1:0] capture_re;
  reg [WB-1:0] capture_im;
  reg [3:0] eng_col;
  reg [3:0] eng_row;
  reg [3:0] eng_beat;
  integer e;

  always @(*) begin
    capture      = 1'b0;
    first_end    = 1'b0;
    capture_col  = 4'd0;
    capture_beat = 4'd0;
    capture_re   = group_a_re[1];
    capture_im   = group_a_im[1];
    for (e = 0; e < ENGS; e = e + 1) begin
      eng_col  = s_eng_col[4*e+:4];
      eng_row  = s_eng_row[4*e+:4];
      eng_beat = s_eng_beat[4*e+:4];
      if (s_issue[e] && eng_row == eng_col) begin
        capture_col  = eng_col;
        capture_beat = eng_beat;
        capture_re   = group_a_re[PAIR*e+1];
        capture_im   = group_a_im[PAIR*e+1];
        capture      = (eng_col != 4'd0) && (eng_row != 4'd15);
        first_end    = eng_beat == ((eng_col == 4'd0) ? 4'd0 : eng_col - 4'd1);
      end
    end
  end

  always @(posedge clk) begin
    if (capture) begin
      trow_re[capture_beat] <= capture_re;
      trow_im[capture_beat] <= capture_im;
    end
    if (t_next) begin
      trow_re[t_next_col] <= t_next_value[WB-1:0];
      trow_im[t_next_col] <= t_next_value[WW-1:WB];
    end
    if (l_new) begin
      lrow_re[l_new_odd][l_new_col] <= l_new_value[WB-1:0];
      lrow_im[l_new_odd][l_new_col] <= l_new_value[WW-1:WB];
    end
  end

  wire l_first = s_l_take & (l_col == 4'd0);

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      lrow_row_reg[0] <= 4'd0;
      lrow_row_reg[1] <= 4'd0;
      lcount_reg[0]   <= 5'd0;
      lcount_reg[1]   <= 5'd0;
      tcap_row_reg    <= 4'd0;
      tcap_count_reg  <= 5'd0;
      rcap_row_reg    <= 4'd0;
      first_done_reg  <= 4'd0;
    end else begin
      if (l_first) begin
        lrow_row_reg[l_row[0]] <= l_row;
        lcount_reg[l_row[0]]   <= 5'd0;
      end
      if (l_new) begin
        lcount_reg[l_new_odd] <= lcount_reg[l_new_odd] + 5'd1;
      end
      if (capture) begin
        tcap_row_reg   <= capture_col + 4'd1;
        tcap_count_reg <= {1'b0, capture_beat} + 5'd1;
      end
      if (t_next) begin
        rcap_row_reg <= t_next_col + 4'd1;
      end
      if (first_end) begin
        first_done_reg <= capture_col;
      end
    end
  end

  // A beat of column j may issue once its l(j, k) is in.
  genvar eg;

  generate
    for (eg = 0; eg < ENGS; eg = eg + 1) begin : g_engine
      wire [3:0] beat_col = s_eng_col[4*eg+:4];
      wire [3:0] beat_index = s_eng_beat[4*eg+:4];

      assign m_beat_avail[5*eg+:5]   = (lrow_row_reg[beat_col[0]] == beat_col) ? lcount_reg[beat_col[0]] : 5'd0;
      assign m_group_b_re[WB*eg+:WB] = lrow_re[beat_col[0]][beat_index];
      assign m_group_b_im[WB*eg+:WB] = lrow_im[beat_col[0]][beat_index];
    end
  endgenerate

  assign m_group_ready = (head_col == 4'd0) ||
      ((lrow_row_reg[head_col[0]] == head_col) && (lcount_reg[head_col[0]] != 5'd0));

  // l row i - 2 leaves its row buffer once the groups of column i - 2 are
  // out of the lanes.
  reg column_busy;

  always @(*) begin
    column_busy = 1'b0;
    for (e = 0; e < ENGS; e = e + 1) begin
      if (s_eng_act[e] && s_eng_col[4*e+:4] == l_row - 4'd2) begin
        column_busy = 1'b1;
      end
    end
  end

  // l(i, k) waits for t(i, k) in the row buffer, for 1 / d_k, and for the
  // write-back of row i - 2, whose row buffer it takes.
  wire t_kept = (l_col + 4'd1 < l_row) ?
      ((tcap_row_reg > l_row) || (tcap_row_reg == l_row && tcap_count_reg > {1'b0, l_col})) :
      (rcap_row_reg >= l_row);
  wire l_buffer_free = (l_row < 4'd2) || ((wb_row_reg > {1'b0, l_row} - 5'd2) && !column_busy);

  assign m_l_valid = l_pending & t_kept & r_ready[l_col] & l_buffer_free;
  assign m_l_row   = l_row;
  assign m_l_col   = l_col;
  assign m_l_a_re  = trow_re[l_col];
  assign m_l_a_im  = trow_im[l_col];
  assign m_l_r     = r_col[18*l_col+:18];
  assign m_l_shift = e_col[5*l_col+:5];

  // ==========================================================================
  // Initial values of the next group
  // ==========================================================================
  // R stays in its raw form until it is read as the initial value of its
  // own operation, and is brought into W on that read. A group takes its
  // initial values in the cycle after it starts, before the next group
  // reads its own.
  reg signed [      WB-1:0] init_re        [ 0:PAIR-1];
  reg signed [      WB-1:0] init_im        [ 0:PAIR-1];
  reg        [    PAIR-1:0] init_valid_reg;
  reg        [    PAIR-1:0] init_read_reg;

  // ==========================================================================
  // Banks
  // ==========================================================================
  // Bank b holds rows b, b + 4, b + 8 and b + 12. A group reads its two rows
  // from two banks in every beat, and the initial values of the next group
  // take the banks that the groups leave.
  wire       [      WW-1:0] rdata          [0:BANKS-1];
  wire       [BANKS*WW-1:0] rdata_flat;
  reg        [   BANKS-1:0] bank_group;
  reg        [   BANKS-1:0] bank_init;
  reg        [   BANKS-1:0] bank_out;
  reg        [      AW-1:0] read_addr      [0:BANKS-1];
  reg        [   BANKS-1:0] init_read;
  reg        [   BANKS-1:0] write_en;
  reg        [      AW-1:0] write_addr     [0:BANKS-1];
  reg        [      WW-1:0] write_data     [0:BANKS-1];
  reg        [         1:0] read_row_reg   [ 0:ENGS-1];
  wire                      wb_write;

  reg        [         1:0] offset;
  reg        [         3:0] entry_row;
  reg        [         3:0] read_row;
  integer                   bank;

  always @(*) begin
    entry_row = 4'd0;
    init_read = {BANKS{1'b0}};
    bank_init = {BANKS{1'b0}};
    bank_out  = {BANKS{1'b0}};
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      bank_group[bank] = 1'b0;
      read_addr[bank]  = {AW{1'b0}};
      for (e = 0; e < ENGS; e = e + 1) begin
        read_row = s_read_row[4*e+:4];
        offset   = bank[1:0] - read_row[1:0];
        if (s_read[e] && (offset == 2'd0 || (offset == 2'd1 && read_row != 4'd15))) begin
          bank_group[bank] = 1'b1;
          entry_row        = read_row + {2'd0, offset};
          read_addr[bank]  = cov_bank_addr(entry_row, s_read_beat[4*e+:4]);
        end
      end
      offset = bank[1:0] - head_row[1:0];
      init_read[bank] = ({1'b0, offset} < head_width) & ~init_valid_reg[offset[0]] &
          ~init_read_reg[offset[0]] & ~s_group_take;
      bank_init[bank] = run & head_pending & init_read[bank] & ~bank_group[bank];
      bank_out[bank] = out_want & (out_row[1:0] == bank[1:0]) & ~bank_group[bank] &
          ~bank_init[bank];
      if (!bank_group[bank]) begin
        entry_row = head_row + {2'd0, offset};
        read_addr[bank] = bank_init[bank] ? cov_bank_addr(entry_row, head_col) :
            cov_bank_addr(out_row[3:0], out_col);
      end
    end
  end

  // Results go first, then the write-back of an l row, then the record.
  wire [3:0] wb_row = wb_row_reg[3:0];
  wire wb_ready = run & (wb_row_reg <= 5'd15) & (wb_row != 4'd0) & (first_done_reg >= wb_row) &
      ~t_we[wb_row[1:0]];

  always @(*) begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      write_en[bank]   = t_we[bank] | load_we[bank];
      write_addr[bank] = t_we[bank] ? t_addr_flat[AW*bank+:AW] : load_addr[AW*bank+:AW];
      write_data[bank] = t_we[bank] ? t_data_flat[WW*bank+:WW] : load_data[WW*bank+:WW];
      if (wb_write && wb_row[1:0] == bank[1:0]) begin
        write_en[bank]   = 1'b1;
        write_addr[bank] = cov_bank_addr(wb_row, wb_col_reg);
        write_data[bank] = {lrow_im[wb_row[0]][wb_col_reg], lrow_re[wb_row[0]][wb_col_reg]};
      end
    end
  end

  genvar b;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      thm_ram_1r1w #(
          .DEPTH(`THM_COV_BANKD),
          .WIDTH(WW),
          .ADDRW(AW)
      ) u_bank (
          .clk  (clk),
          .we   (write_en[b]),
          .waddr(write_addr[b]),
          .wdata(write_data[b]),
          .re   (bank_group[b] | bank_init[b] | bank_out[b]),
          .raddr(read_addr[b]),
          .rdata(rdata[b])
      );

      assign rdata_flat[WW*b+:WW] = rdata[b];
    end
  endgenerate

  always @(posedge clk) begin
    for (e = 0; e < ENGS; e = e + 1) begin
      if (s_read[e]) begin
        read_row_reg[e] <= s_read_row[4*e+:2];
      end
    end
  end

  // group operands, lane 2e + y on row r + y of engine e
  generate
    for (b = 0; b < GROUP; b = b + 1) begin : g_group
      wire [1:0] source = read_row_reg[b/PAIR] + b[1:0] % PAIR;

      assign group_a_re[b] = rdata[source][WB-1:0];
      assign group_a_im[b] = rdata[source][WW-1:WB];
      assign m_group_a_re[WB*b+:WB] = group_a_re[b];
      assign m_group_a_im[WB*b+:WB] = group_a_im[b];
    end
    for (b = 0; b < PAIR; b = b + 1) begin : g_init
      assign m_group_init_re[WB*b+:WB] = init_re[b];
      assign m_group_init_im[WB*b+:WB] = init_im[b];
    end
  endgenerate

  // ==========================================================================
  // Initial values into W
  // ==========================================================================
  integer y;

  always @(posedge clk) begin
    if (!rst_n || !run) begin
      init_valid_reg <= {PAIR{1'b0}};
      init_read_reg  <= {PAIR{1'b0}};
    end else begin
      for (y = 0; y < PAIR; y = y + 1) begin
        init_read_reg[y] <= bank_init[(head_row[1:0]+y[1:0])];
      end
      if (s_group_take) begin
        init_valid_reg <= {PAIR{1'b0}};
      end else begin
        init_valid_reg <= init_valid_reg | init_read_reg;
      end
    end
  end

  always @(posedge clk) begin
    for (y = 0; y < PAIR; y = y + 1) begin
      if (init_read_reg[y]) begin
        init_re[y] <= conv_re[WB*y+:WB];
        init_im[y] <= conv_im[WB*y+:WB];
      end
    end
  end

  // ==========================================================================
  // Write-back and flag
  // ==========================================================================
  // Row i of l goes into the words of row i once d_i has read them.
  always @(posedge clk) begin
    if (!rst_n || !run) begin
      wb_row_reg <= 5'd1;
      wb_col_reg <= 4'd0;
    end else if (wb_write) begin
      wb_col_reg <= wb_col_reg + 4'd1;
      if (wb_col_reg == wb_row - 4'd1) begin
        wb_col_reg <= 4'd0;
        wb_row_reg <= wb_row_reg + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || state_reg == CX_DONE) begin
      flag_reg <= 1'b0;
    end else if (flag_set || (|conv_out) || (state_reg == CX_READY && load_flag)) begin
      flag_reg <= 1'b1;
    end
  end

  // ==========================================================================
  // Whitening words
  // ==========================================================================
  wire [3:0] d_index;
  wire       out_read = |bank_out;
  reg  [1:0] out_bank_reg;

  always @(posedge clk) begin
    if (out_read) begin
      out_bank_reg <= out_row[1:0];
    end
  end

  assign wb_write = wb_ready;

  // The banks are free once every group has left the lanes and every l row
  // is written back.
  assign tail = run & ~word_l & ~head_pending & ~(|s_eng_act) & (wb_row_reg > 5'd15);

  thm_ldl_cov_words u_words (
      .clk(clk),
      .rst_n(rst_n),
      .s_run(run),
      .s_oldest(s_oldest),
      .s_flag(flag_reg),
      .s_recip_all(&r_valid_reg),
      .s_recip_valid(s_recip_valid),
      .s_recip_e(s_recip_e),
      .s_shift(run_shift_reg),
      .s_exp(run_exp_reg),
      .m_l_row(out_row),
      .m_l_col(out_col),
      .s_l_written(wb_row_reg > out_row),
      .m_out_want(out_want),
      .s_out_read(out_read),
      .s_l_re(rdata[out_bank_reg][WB-1:0]),
      .s_l_im(rdata[out_bank_reg][WW-1:WB]),
      .m_d_index(d_index),
      .s_d_r(r_val[d_index]),
      .s_d_e(e_val[d_index]),
      .s_word_go(s_word_go),
      .m_word(m_word),
      .m_word_l(word_l),
      .m_word_addr(m_word_addr),
      .m_word_data(m_word_data),
      .m_done(writer_done)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign m_free        = (state_reg == CX_FREE) | (state_reg == CX_LOAD) |
      ((state_reg == CX_DONE || tail) & ~last_beat);
  assign m_loaded = state_reg == CX_READY;
  assign m_loading = loading;
  assign m_done = state_reg == CX_DONE;
  assign m_set = set_reg;
  assign m_group_valid = head_pending & ((init_valid_reg | init_read_reg) == (head_width == 3'd1 ? 2'b01 : 2'b11));
  assign m_group_col = head_col;
  assign m_group_row = head_row;
  assign m_pivot = pivot_reg | pivot_new;
  assign m_pivot_value = pivot_reg ? pivot_value_reg : pivot_raised;
  assign m_pivot_index = pivot_reg ? pivot_index_reg : pivot_new_index;
  assign m_word_l = word_l;


  // ==========================================================================
  // Record input
  // ==========================================================================
  thm_ldl_cov_load u_load (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_load      (s_load),
      .s_load_beat (s_load_beat),
      .s_load_data (s_load_data),
      .s_load_err  (s_load_err),
      .s_start     (s_start),
      .m_we        (load_we),
      .m_addr      (load_addr),
      .m_data      (load_data),
      .m_last      (m_load_last),
      .m_idle      (load_idle),
      .m_loading   (loading),
      .m_last_beat (last_beat),
      .m_started   (started),
      .m_flag      (load_flag),
      .m_shift     (shift_r),
      .m_exp       (exp_value),
      .s_conv_shift(conv_shift),
      .s_rdata     (rdata_flat),
      .s_head_row  (head_row),
      .s_head_col  (head_col),
      .s_read      (init_read_reg),
      .m_conv_re   (conv_re),
      .m_conv_im   (conv_im),
      .m_conv_out  (conv_out)
  );

endmodule
