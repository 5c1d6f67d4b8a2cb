// ============================================================================
// thm_pack.v : LLR beat packer and statistics records
// ============================================================================
`include "thm_defs.vh"

module thm_pack (
    input  wire                        clk,
    input  wire                        rst_n,
    // Solve token
    input  wire                        s_tok_valid,
    output wire                        s_tok_ready,
    input  wire [       `THM_SK_W-1:0] s_tok_data,
    // LLR bytes
    input  wire                        s_llr_valid,
    output wire                        s_llr_ready,
    input  wire [      `THM_LLRDW-1:0] s_llr_data,
    input  wire [      `THM_LLRCW-1:0] s_llr_cnt,
    input  wire                        s_llr_last,
    input  wire [       `THM_SATW-1:0] s_llr_sat,
    // H^H y saturations
    input  wire                        s_fsat_valid,
    output wire                        s_fsat_ready,
    input  wire [       `THM_SATW-1:0] s_fsat_data,
    // LLR beats (write source 1)
    output wire                        m_wl_valid,
    input  wire                        m_wl_ready,
    output wire [         `THM_AW-1:0] m_wl_addr,
    output wire [         `THM_DW-1:0] m_wl_data,
    output wire [         `THM_SW-1:0] m_wl_strb,
    output wire                        m_wl_last,
    output wire [       `THM_CTXW-1:0] m_wl_ctx,
    // Statistics records (write source 2)
    output wire                        m_ws_valid,
    input  wire                        m_ws_ready,
    output wire [         `THM_AW-1:0] m_ws_addr,
    output wire [         `THM_DW-1:0] m_ws_data,
    output wire [         `THM_SW-1:0] m_ws_strb,
    output wire                        m_ws_last,
    output wire [       `THM_CTXW-1:0] m_ws_ctx,
    // Retire reports
    output wire                        m_ret_valid,
    input  wire                        m_ret_ready,
    output wire [       `THM_CTXW-1:0] m_ret_ctx,
    output wire                        m_ret_last,
    output wire                        m_ret_err,
    output wire [     `THM_TASKSW-1:0] m_ret_tasks,
    output wire [     `THM_TASKSW-1:0] m_ret_flagged,
    output wire [     `THM_TASKSW-1:0] m_ret_cov,
    output wire [      `THM_JSATW-1:0] m_ret_llr_sat,
    output wire [      `THM_JSATW-1:0] m_ret_hhy_sat,
    output wire [`THM_NL*`THM_DBW-1:0] m_ret_sinr,
    output wire [  `THM_PACK_MULW-1:0] m_perf_mul
);

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  localparam P_TOK = 3'd0;
  localparam P_LLR = 3'd1;
  localparam P_FLUSH = 3'd2;
  localparam P_STAT = 3'd3;
  localparam P_DRAIN = 3'd4;
  localparam P_RET = 3'd5;

  reg     [                 2:0] state_reg;
  reg     [                 2:0] state_next;

  // --------------------------------------------------------------------------
  // Task fields
  // --------------------------------------------------------------------------
  reg     [       `THM_CTXW-1:0] ctx_reg;
  reg                            first_reg;
  reg                            last_reg;
  reg                            err_reg;
  reg                            flag_reg;
  reg                            cflag_reg;
  reg                            znorm_reg;
  reg     [                 1:0] occ_reg;
  reg     [                 8:0] prb_reg;
  reg     [                 7:0] nre_reg;
  reg     [                 5:0] bexp_reg;
  reg     [`THM_NL*`THM_DBW-1:0] db_reg;
  reg     [         `THM_AW-1:0] sta_reg;
  reg     [       `THM_SATW-1:0] llr_sat_reg;
  reg     [       `THM_SATW-1:0] fsat_reg;

  wire    [                 3:0] tok_nl = s_tok_data[`THM_TK_NL];
  wire                           tok_flag = s_tok_data[`THM_SK_FLAG];
  wire    [               127:0] tok_db = s_tok_data[`THM_SK_DB];
  wire    [         `THM_AW-1:0] tok_llra = s_tok_data[`THM_TK_LLRA];
  reg     [               127:0] tok_db_used;
  integer                        layer;

  always @(*) begin
    for (layer = 0; layer < 8; layer = layer + 1) begin
      tok_db_used[16*layer+:16] = (!tok_flag && layer < tok_nl) ? tok_db[16*layer+:16] : 16'd0;
    end
  end

  // --------------------------------------------------------------------------
  // Byte placement
  // --------------------------------------------------------------------------
  reg     [        5:0] pos_reg;
  reg     [`THM_AW-1:0] beat_addr_reg;
  reg     [`THM_DW-1:0] cur_data_reg;
  reg     [`THM_SW-1:0] cur_strb_reg;

  wire    [        6:0] end_pos = {1'b0, pos_reg} + {1'b0, s_llr_cnt};
  wire    [       63:0] cnt_mask = ~({64{1'b1}} << s_llr_cnt);

  // Rotate up by pos_reg within one beat
  reg     [`THM_DW-1:0] rot_data;
  reg     [`THM_SW-1:0] rot_mask;
  integer               stage;

  always @(*) begin
    rot_data = {256'd0, s_llr_data};
    rot_mask = cnt_mask;
    for (stage = 0; stage < 6; stage = stage + 1) begin
      if (pos_reg[stage]) begin
        rot_data = (rot_data << (8 << stage)) | (rot_data >> (512 - (8 << stage)));
        rot_mask = (rot_mask << (1 << stage)) | (rot_mask >> (64 - (1 << stage)));
      end
    end
  end

  wire    [`THM_SW-1:0] low_mask = rot_mask & ({64{1'b1}} << pos_reg);
  wire    [`THM_SW-1:0] spill_mask = rot_mask & ~({64{1'b1}} << pos_reg);
  reg     [`THM_DW-1:0] merged_data;
  integer               byte_index;

  always @(*) begin
    for (byte_index = 0; byte_index < 64; byte_index = byte_index + 1) begin
      merged_data[8*byte_index+:8] = low_mask[byte_index] ? rot_data[8*byte_index+:8] :
                                     cur_data_reg[8*byte_index+:8];
    end
  end

  wire [`THM_SW-1:0] merged_strb = cur_strb_reg | low_mask;

  // --------------------------------------------------------------------------
  // Saturation count queue
  // --------------------------------------------------------------------------
  // Counts are taken as array A sends them, because array A frees a task
  // entry only after its count has left.
  wire               fsat_q_valid;
  wire               fsat_q_ready;
  wire [       15:0] fsat_q_data;
  // The queue's ready flag paces array A, so its fill level is not used.
  // verilator lint_off UNUSEDSIGNAL
  wire [        1:0] fsat_q_count;
  // verilator lint_on UNUSEDSIGNAL

  thm_fifo #(
      .WIDTH(16),
      .DEPTH(2),
      .PTRW (1),
      .CNTW (2)
  ) u_fsat_q (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_fsat_valid),
      .s_ready(s_fsat_ready),
      .s_data (s_fsat_data),
      .m_valid(fsat_q_valid),
      .m_ready(fsat_q_ready),
      .m_data (fsat_q_data),
      .count  (fsat_q_count)
  );

  // --------------------------------------------------------------------------
  // Output beats
  // --------------------------------------------------------------------------
  reg                wl_valid_reg;
  reg  [`THM_AW-1:0] wl_addr_reg;
  reg  [`THM_DW-1:0] wl_data_reg;
  reg  [`THM_SW-1:0] wl_strb_reg;
  reg                wl_last_reg;
  reg                ws_valid_reg;

  wire               wl_free = !wl_valid_reg || m_wl_ready;
  wire               ws_free = !ws_valid_reg || m_ws_ready;
  wire               tok_take = s_tok_valid && s_tok_ready;
  wire               llr_take = s_llr_valid && s_llr_ready;
  wire               fsat_take = fsat_q_valid && fsat_q_ready;
  wire               ret_free;
  wire               crosses = end_pos[6];
  wire               spills = crosses && (end_pos[5:0] != 6'd0);
  wire               llr_emit = llr_take && (crosses || s_llr_last);
  wire               flush_emit = (state_reg == P_FLUSH) && wl_free;

  assign s_tok_ready  = (state_reg == P_TOK);
  assign s_llr_ready  = (state_reg == P_LLR) && wl_free;
  assign fsat_q_ready = (state_reg == P_STAT) && ws_free;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      P_TOK:   if (tok_take) state_next = P_LLR;
      P_LLR: begin
        if (llr_take && s_llr_last) begin
          state_next = spills ? P_FLUSH : P_STAT;
        end
      end
      P_FLUSH: if (wl_free) state_next = P_STAT;
      P_STAT:  if (fsat_take) state_next = P_DRAIN;
      P_DRAIN: if (wl_free && ws_free) state_next = P_RET;
      P_RET:   if (ret_free) state_next = P_TOK;
      default: state_next = P_TOK;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= P_TOK;
      wl_valid_reg <= 1'b0;
      ws_valid_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (llr_emit || flush_emit) begin
        wl_valid_reg <= 1'b1;
      end else if (m_wl_ready) begin
        wl_valid_reg <= 1'b0;
      end
      if (fsat_take) begin
        ws_valid_reg <= 1'b1;
      end else if (m_ws_ready) begin
        ws_valid_reg <= 1'b0;
      end
    end
  end

  // Token capture
  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_reg   <= 2'd0;
      first_reg <= 1'b0;
      last_reg  <= 1'b0;
      pos_reg   <= 6'd0;
    end else if (tok_take) begin
      ctx_reg   <= s_tok_data[`THM_TK_CTX];
      first_reg <= s_tok_data[`THM_TK_FIRST];
      last_reg  <= s_tok_data[`THM_TK_LAST];
      pos_reg   <= s_tok_data[`THM_TK_LLRA_OFS];
    end else if (llr_take) begin
      pos_reg <= end_pos[5:0];
    end
  end

  always @(posedge clk) begin
    if (tok_take) begin
      err_reg       <= s_tok_data[`THM_TK_ERR];
      flag_reg      <= tok_flag;
      cflag_reg     <= s_tok_data[`THM_SK_CFLAG];
      znorm_reg     <= s_tok_data[`THM_SK_ZNORM];
      occ_reg       <= s_tok_data[`THM_TK_OCC];
      prb_reg       <= s_tok_data[`THM_TK_PRB];
      nre_reg       <= s_tok_data[`THM_TK_NRE];
      bexp_reg      <= s_tok_data[`THM_SK_BEXP];
      db_reg        <= tok_db_used;
      sta_reg       <= s_tok_data[`THM_TK_STA];
      beat_addr_reg <= {tok_llra[`THM_AW-1:6], 6'd0};
      cur_strb_reg  <= {`THM_SW{1'b0}};
    end else if (llr_take) begin
      if (crosses) begin
        beat_addr_reg <= beat_addr_reg + 40'd64;
        cur_data_reg  <= rot_data;
        cur_strb_reg  <= spill_mask;
      end else begin
        cur_data_reg <= merged_data;
        cur_strb_reg <= merged_strb;
      end
      if (s_llr_last) begin
        llr_sat_reg <= s_llr_sat;
      end
    end
  end

  // LLR beat register
  always @(posedge clk) begin
    if (llr_emit) begin
      wl_addr_reg <= beat_addr_reg;
      wl_data_reg <= merged_data;
      wl_strb_reg <= merged_strb;
      wl_last_reg <= s_llr_last && !spills;
    end else if (flush_emit) begin
      wl_addr_reg <= beat_addr_reg;
      wl_data_reg <= cur_data_reg;
      wl_strb_reg <= cur_strb_reg;
      wl_last_reg <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Statistics record
  // --------------------------------------------------------------------------
  // The record is formed from the task registers, which hold until the beat
  // is accepted. Both halves of the beat carry it and the strobes pick one.
  // A precoder task needs no case of its own in word 1, because its last
  // weight beat carries WSAT as the LLR count and array A sends it a zero
  // H^H y count.
  wire [255:0] record = {
    64'd0,
    db_reg,
    fsat_reg,
    llr_sat_reg,
    2'd0,
    bexp_reg,
    nre_reg,
    1'b0,
    znorm_reg,
    cflag_reg,
    err_reg,
    flag_reg,
    occ_reg,
    prb_reg
  };

  always @(posedge clk) begin
    if (fsat_take) begin
      fsat_reg <= fsat_q_data;
    end
  end

  // --------------------------------------------------------------------------
  // Job sums and retire reports
  // --------------------------------------------------------------------------
  thm_pack_ret u_ret (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_valid      (state_reg == P_RET),
      .s_ready      (ret_free),
      .s_ctx        (ctx_reg),
      .s_first      (first_reg),
      .s_last       (last_reg),
      .s_err        (err_reg),
      .s_flag       (flag_reg),
      .s_cflag      (cflag_reg),
      .s_llr_sat    (llr_sat_reg),
      .s_hhy_sat    (fsat_reg),
      .s_db         (db_reg),
      .m_ret_valid  (m_ret_valid),
      .m_ret_ready  (m_ret_ready),
      .m_ret_ctx    (m_ret_ctx),
      .m_ret_last   (m_ret_last),
      .m_ret_err    (m_ret_err),
      .m_ret_tasks  (m_ret_tasks),
      .m_ret_flagged(m_ret_flagged),
      .m_ret_cov    (m_ret_cov),
      .m_ret_llr_sat(m_ret_llr_sat),
      .m_ret_hhy_sat(m_ret_hhy_sat),
      .m_ret_sinr   (m_ret_sinr)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign m_wl_valid = wl_valid_reg;
  assign m_wl_addr  = wl_addr_reg;
  assign m_wl_data  = wl_data_reg;
  assign m_wl_strb  = wl_strb_reg;
  assign m_wl_last  = wl_last_reg;
  assign m_wl_ctx   = ctx_reg;
  assign m_ws_valid = ws_valid_reg;
  assign m_ws_addr  = {sta_reg[`THM_AW-1:6], 6'd0};
  assign m_ws_data  = {record, record};
  assign m_ws_strb  = sta_reg[5] ? {{32{1'b1}}, 32'd0} : {32'd0, {32{1'b1}}};
  assign m_ws_last  = 1'b1;
  assign m_ws_ctx   = ctx_reg;
  assign m_perf_mul = 8'd0;

  // Token fields used upstream, and address bits below a beat
  wire unused_ok = &{1'b0, s_tok_data[`THM_SK_SINRE], s_tok_data[`THM_SK_SINRM],
                     s_tok_data[`THM_SK_PSET], s_tok_data[`THM_TK_MFA], s_tok_data[`THM_TK_SEQ],
                     s_tok_data[`THM_TK_BPR], s_tok_data[`THM_TK_QM], s_tok_data[`THM_TK_NSYM],
                     s_tok_data[`THM_TK_PASS], s_tok_data[`THM_TK_IRC], s_tok_data[`THM_TK_RANK], sta_reg[4:0],
                     tok_llra[5:0], s_tok_data[`THM_TK_PREC], s_tok_data[`THM_TK_NORM], s_tok_data[`THM_SK_RSC],
                     s_tok_data[`THM_SK_WSAT]};

endmodule
