// ============================================================================
// thm_seq_iss.v : ring choice, read commands and task token
// ============================================================================
`include "thm_defs.vh"

module thm_seq_iss (
    input  wire                                  clk,
    input  wire                                  rst_n,
    // Offers of the two generators, ring r in slice r
    input  wire [                `THM_RINGS-1:0] offer,
    output wire [                `THM_RINGS-1:0] grant,
    input  wire [      `THM_RINGS*`THM_CTXW-1:0] task_ctx,
    input  wire [                `THM_RINGS-1:0] task_pass,
    input  wire [                `THM_RINGS-1:0] task_irc,
    input  wire [                `THM_RINGS-1:0] task_prec,
    input  wire [                `THM_RINGS-1:0] task_norm,
    input  wire [     `THM_RINGS*`THM_RANKW-1:0] task_rank,
    input  wire [                `THM_RINGS-1:0] task_first,
    input  wire [                `THM_RINGS-1:0] task_last,
    input  wire [      `THM_RINGS*`THM_OCCW-1:0] task_occ,
    input  wire [      `THM_RINGS*`THM_PRBW-1:0] task_prb,
    input  wire [       `THM_RINGS*`THM_NLW-1:0] task_nl,
    input  wire [     `THM_RINGS*`THM_NSYMW-1:0] task_nsym,
    input  wire [      `THM_RINGS*`THM_NREW-1:0] task_nre,
    input  wire [       `THM_RINGS*`THM_QMW-1:0] task_qm,
    input  wire [      `THM_RINGS*`THM_BPRW-1:0] task_bpr,
    input  wire [      `THM_RINGS*`THM_SEQW-1:0] task_seq,
    input  wire [      `THM_RINGS*`THM_SYMW-1:0] task_symmask,
    input  wire [`THM_RINGS*`THM_SEQ_BYTESW-1:0] task_bytes,
    input  wire [  `THM_RINGS*`THM_SEQ_BALW-1:0] task_change,
    input  wire [        `THM_RINGS*`THM_AW-1:0] task_chan,
    input  wire [        `THM_RINGS*`THM_AW-1:0] task_cova,
    input  wire [        `THM_RINGS*`THM_AW-1:0] task_ya,
    input  wire [        `THM_RINGS*`THM_AW-1:0] task_pria,
    input  wire [        `THM_RINGS*`THM_AW-1:0] task_mfa,
    input  wire [        `THM_RINGS*`THM_AW-1:0] task_llra,
    input  wire [        `THM_RINGS*`THM_AW-1:0] task_sta,
    // Read commands of streams 1 to 6
    output wire [                  `THM_NRS-1:0] m_rcmd_valid,
    input  wire [                  `THM_NRS-1:0] m_rcmd_ready,
    output wire [                   `THM_AW-1:0] m_rcmd_addr,
    output wire [                 `THM_LENW-1:0] m_rcmd_len,
    output wire [                 `THM_CTXW-1:0] m_rcmd_ctx,
    // Task token
    output wire                                  m_tok_valid,
    input  wire                                  m_tok_ready,
    output wire [                 `THM_TK_W-1:0] m_tok_data,
    output wire                                  issued,
    output wire [                 `THM_CTXW-1:0] issued_ctx
);

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  localparam I_IDLE = 4'd0;
  localparam I_CHAN = 4'd1;
  localparam I_YPICK = 4'd2;
  localparam I_YADD = 4'd3;
  localparam I_Y = 4'd4;
  localparam I_PRI1 = 4'd5;
  localparam I_PRI2 = 4'd6;
  localparam I_HHY = 4'd7;
  localparam I_TOK = 4'd8;
  localparam I_COV = 4'd9;

  localparam TOK_DEPTH = 4;

  localparam signed [16:0] BAL_MAX = 17'sd16383;
  localparam signed [16:0] BAL_MIN = -17'sd16384;

  reg         [              3:0] state_reg;
  reg         [              3:0] state_next;
  wire                            tok_room;
  wire        [              2:0] tok_count;

  // --------------------------------------------------------------------------
  // Balance rule
  // --------------------------------------------------------------------------
  reg signed  [`THM_SEQ_BALW-1:0] balance_reg;
  reg         [              3:0] passed_reg;
  reg                             passed_ring_reg;
  reg                             last_ring_reg;

  wire signed [`THM_SEQ_BALW-1:0] change0 = task_change[0+:`THM_SEQ_BALW];
  wire signed [`THM_SEQ_BALW-1:0] change1 = task_change[`THM_SEQ_BALW+:`THM_SEQ_BALW];

  reg                             pick;

  // A ring passed over eight times in a row is taken next, whatever the
  // balance, so that neither ring waits without bound.
  always @(*) begin
    if (offer == 2'b01) begin
      pick = 1'b0;
    end else if (offer == 2'b10) begin
      pick = 1'b1;
    end else if (passed_reg == 4'd8) begin
      pick = passed_ring_reg;
    end else if (balance_reg == 16'sd0 || change0 == change1) begin
      pick = !last_ring_reg;
    end else if (balance_reg > 16'sd0) begin
      pick = (change1 < change0);
    end else begin
      pick = (change1 > change0);
    end
  end

  // Both sums are formed ahead of the choice to keep the add off its path.
  wire               take = (state_reg == I_IDLE) && (offer != 2'b00);
  wire signed [16:0] balance_sum0 = {balance_reg[15], balance_reg} + {change0[15], change0};
  wire signed [16:0] balance_sum1 = {balance_reg[15], balance_reg} + {change1[15], change1};
  wire signed [16:0] balance_sum = pick ? balance_sum1 : balance_sum0;

  always @(posedge clk) begin
    if (!rst_n) begin
      balance_reg     <= 16'sd0;
      passed_reg      <= 4'd0;
      passed_ring_reg <= 1'b0;
      last_ring_reg   <= 1'b1;
    end else if (take) begin
      last_ring_reg <= pick;
      if (balance_sum > BAL_MAX) begin
        balance_reg <= BAL_MAX[15:0];
      end else if (balance_sum < BAL_MIN) begin
        balance_reg <= BAL_MIN[15:0];
      end else begin
        balance_reg <= balance_sum[15:0];
      end
      if (offer == 2'b11) begin
        passed_ring_reg <= !pick;
        passed_reg      <= (passed_ring_reg == !pick) ? passed_reg + 4'd1 : 4'd1;
      end else begin
        passed_reg <= 4'd0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Task under issue
  // --------------------------------------------------------------------------
  reg [      `THM_CTXW-1:0] ctx_reg;
  reg                       pass_reg;
  reg                       irc_reg;
  reg                       prec_reg;
  reg                       norm_reg;
  reg                       first_reg;
  reg                       last_reg;
  reg [      `THM_OCCW-1:0] occ_reg;
  reg [      `THM_PRBW-1:0] prb_reg;
  reg [       `THM_NLW-1:0] nl_reg;
  reg [     `THM_RANKW-1:0] rank_reg;
  reg [     `THM_NSYMW-1:0] nsym_reg;
  reg [      `THM_NREW-1:0] nre_reg;
  reg [       `THM_QMW-1:0] qm_reg;
  reg [      `THM_BPRW-1:0] bpr_reg;
  reg [      `THM_SEQW-1:0] seq_reg;
  reg [      `THM_SYMW-1:0] ymask_reg;
  reg [`THM_SEQ_BYTESW-1:0] bytes_reg;
  reg [        `THM_AW-1:0] cova_reg;
  reg [        `THM_AW-1:0] ya_reg;
  reg [        `THM_AW-1:0] pria_reg;
  reg [        `THM_AW-1:0] mfa_reg;
  reg [        `THM_AW-1:0] llra_reg;
  reg [        `THM_AW-1:0] sta_reg;
  reg [     `THM_SYMAW-1:0] ysym_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_reg   <= 2'd0;
      pass_reg  <= 1'b0;
      irc_reg   <= 1'b0;
      prec_reg  <= 1'b0;
      norm_reg  <= 1'b0;
      first_reg <= 1'b0;
      last_reg  <= 1'b0;
      ymask_reg <= 14'd0;
    end else if (take) begin
      ctx_reg   <= task_ctx[`THM_CTXW*pick+:`THM_CTXW];
      pass_reg  <= task_pass[pick];
      irc_reg   <= task_irc[pick];
      prec_reg  <= task_prec[pick];
      norm_reg  <= task_norm[pick];
      first_reg <= task_first[pick];
      last_reg  <= task_last[pick];
      ymask_reg <= task_symmask[`THM_SYMW*pick+:`THM_SYMW];
    end else if (state_reg == I_YPICK) begin
      ymask_reg <= ymask_reg & (ymask_reg - 14'd1);
    end
  end

  always @(posedge clk) begin
    if (take) begin
      occ_reg   <= task_occ[`THM_OCCW*pick+:`THM_OCCW];
      prb_reg   <= task_prb[`THM_PRBW*pick+:`THM_PRBW];
      nl_reg    <= task_nl[`THM_NLW*pick+:`THM_NLW];
      rank_reg  <= task_rank[`THM_RANKW*pick+:`THM_RANKW];
      cova_reg  <= task_cova[`THM_AW*pick+:`THM_AW];
      nsym_reg  <= task_nsym[`THM_NSYMW*pick+:`THM_NSYMW];
      nre_reg   <= task_nre[`THM_NREW*pick+:`THM_NREW];
      qm_reg    <= task_qm[`THM_QMW*pick+:`THM_QMW];
      bpr_reg   <= task_bpr[`THM_BPRW*pick+:`THM_BPRW];
      seq_reg   <= task_seq[`THM_SEQW*pick+:`THM_SEQW];
      bytes_reg <= task_bytes[`THM_SEQ_BYTESW*pick+:`THM_SEQ_BYTESW];
      ya_reg    <= task_ya[`THM_AW*pick+:`THM_AW];
      pria_reg  <= task_pria[`THM_AW*pick+:`THM_AW];
      mfa_reg   <= task_mfa[`THM_AW*pick+:`THM_AW];
      llra_reg  <= task_llra[`THM_AW*pick+:`THM_AW];
      sta_reg   <= task_sta[`THM_AW*pick+:`THM_AW];
    end
  end

  // Lowest data symbol still to read
  reg     [3:0] ylow;
  integer       bit_index;

  always @(*) begin
    ylow = 4'd0;
    for (bit_index = 13; bit_index >= 0; bit_index = bit_index - 1) begin
      if (ymask_reg[bit_index]) begin
        ylow = bit_index[3:0];
      end
    end
  end

  function [15:0] times3276;
    input [3:0] s;
    begin
      case (s)
        4'd0:    times3276 = 16'd0;
        4'd1:    times3276 = 16'd3276;
        4'd2:    times3276 = 16'd6552;
        4'd3:    times3276 = 16'd9828;
        4'd4:    times3276 = 16'd13104;
        4'd5:    times3276 = 16'd16380;
        4'd6:    times3276 = 16'd19656;
        4'd7:    times3276 = 16'd22932;
        4'd8:    times3276 = 16'd26208;
        4'd9:    times3276 = 16'd29484;
        4'd10:   times3276 = 16'd32760;
        4'd11:   times3276 = 16'd36036;
        4'd12:   times3276 = 16'd39312;
        default: times3276 = 16'd42588;
      endcase
    end
  endfunction

  // --------------------------------------------------------------------------
  // Command sequence
  // --------------------------------------------------------------------------
  reg  [  `THM_AW-1:0] cmd_addr_reg;
  reg  [`THM_LENW-1:0] cmd_len_reg;
  reg  [ `THM_NRS-1:0] cmd_valid;
  wire                 cmd_done = |(cmd_valid & m_rcmd_ready);

  always @(*) begin
    cmd_valid = {`THM_NRS{1'b0}};
    case (state_reg)
      I_CHAN:  cmd_valid[`THM_RS_CHAN] = 1'b1;
      I_Y:     cmd_valid[`THM_RS_Y] = 1'b1;
      I_PRI1:  cmd_valid[`THM_RS_PRI1] = 1'b1;
      I_PRI2:  cmd_valid[`THM_RS_PRI2] = 1'b1;
      I_HHY:   cmd_valid[`THM_RS_HHY] = 1'b1;
      I_COV:   cmd_valid[`THM_RS_COV] = 1'b1;
      default: ;
    endcase
  end

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      I_IDLE:  if (take) state_next = I_CHAN;
      I_CHAN:  if (cmd_done) state_next = pass_reg ? I_PRI1 : irc_reg ? I_COV : I_YPICK;
      I_COV:   if (cmd_done) state_next = I_YPICK;
      I_YPICK: state_next = (ymask_reg == 14'd0) ? I_TOK : I_YADD;
      I_YADD:  state_next = I_Y;
      I_Y:     if (cmd_done) state_next = I_YPICK;
      I_PRI1:  if (cmd_done) state_next = I_PRI2;
      I_PRI2:  if (cmd_done) state_next = I_HHY;
      I_HHY:   if (cmd_done) state_next = I_TOK;
      I_TOK:   if (tok_room) state_next = I_IDLE;
      default: state_next = I_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= I_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  always @(posedge clk) begin
    case (state_reg)
      I_IDLE: begin
        cmd_addr_reg <= task_chan[`THM_AW*pick+:`THM_AW];
        if (task_irc[pick] && task_pass[pick]) begin
          cmd_len_reg <= `THM_WREC_LEN;
        end else begin
          cmd_len_reg <= {5'd0, {1'b0, task_nl[`THM_NLW*pick+:`THM_NLW]} + 5'd1, 6'd0};
        end
      end
      I_CHAN: begin
        if (cmd_done && irc_reg && !pass_reg) begin
          cmd_addr_reg <= cova_reg;
          cmd_len_reg  <= `THM_COV_LEN;
        end else if (cmd_done) begin
          cmd_addr_reg <= pria_reg;
          cmd_len_reg  <= {2'd0, bytes_reg};
        end
      end
      I_YPICK: ysym_reg <= ylow;
      I_YADD: begin
        cmd_addr_reg <= ya_reg + {18'd0, times3276(ysym_reg), 6'd0};
        cmd_len_reg  <= 16'd768;
      end
      I_PRI2: begin
        if (cmd_done) begin
          cmd_addr_reg <= mfa_reg;
          cmd_len_reg  <= {3'd0, nre_reg, 5'd0};
        end
      end
      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Token
  // --------------------------------------------------------------------------
  reg [`THM_TK_W-1:0] token;

  always @(*) begin
    token                = {`THM_TK_W{1'b0}};
    token[`THM_TK_CTX]   = ctx_reg;
    token[`THM_TK_PASS]  = pass_reg;
    token[`THM_TK_FIRST] = first_reg;
    token[`THM_TK_LAST]  = last_reg;
    token[`THM_TK_ERR]   = 1'b0;
    token[`THM_TK_OCC]   = occ_reg;
    token[`THM_TK_PRB]   = prb_reg;
    token[`THM_TK_NL]    = nl_reg;
    token[`THM_TK_NSYM]  = nsym_reg;
    token[`THM_TK_NRE]   = nre_reg;
    token[`THM_TK_QM]    = qm_reg;
    token[`THM_TK_BPR]   = bpr_reg;
    token[`THM_TK_SEQ]   = seq_reg;
    token[`THM_TK_MFA]   = mfa_reg;
    token[`THM_TK_LLRA]  = llra_reg;
    token[`THM_TK_STA]   = sta_reg;
    token[`THM_TK_IRC]   = irc_reg;
    token[`THM_TK_RANK]  = rank_reg;
    token[`THM_TK_PREC]  = prec_reg;
    token[`THM_TK_NORM]  = norm_reg;
  end

  // Tokens wait in a queue to let the commands of the next tasks go out ahead
  // of them. The prescan of a feedback task then finds its priors already
  // requested instead of waiting a full memory latency.
  thm_fifo #(
      .WIDTH(`THM_TK_W),
      .DEPTH(TOK_DEPTH),
      .PTRW (2),
      .CNTW (3)
  ) u_tok_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(state_reg == I_TOK),
      .s_ready(tok_room),
      .s_data (token),
      .m_valid(m_tok_valid),
      .m_ready(m_tok_ready),
      .m_data (m_tok_data),
      .count  (tok_count)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign grant        = take ? (pick ? 2'b10 : 2'b01) : 2'b00;
  assign m_rcmd_valid = cmd_valid;
  assign m_rcmd_addr  = cmd_addr_reg;
  assign m_rcmd_len   = cmd_len_reg;
  assign m_rcmd_ctx   = ctx_reg;
  assign issued       = take;
  assign issued_ctx   = task_ctx[`THM_CTXW*pick+:`THM_CTXW];

  // The queue's fill level is not needed
  wire unused_ok = &{1'b0, tok_count};

endmodule
