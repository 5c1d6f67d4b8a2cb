// ============================================================================
// thm_map.v : soft-symbol mapper, prescan variance and Solve means
// ============================================================================
`include "thm_defs.vh"

module thm_map (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           s_tok_valid,
    output wire                           s_tok_ready,
    input  wire [          `THM_TK_W-1:0] s_tok_data,
    input  wire [`THM_NCTX*`THM_VARW-1:0] s_floor,
    output wire                           m_tok_valid,
    input  wire                           m_tok_ready,
    output wire [          `THM_TK_W-1:0] m_tok_data,
    input  wire                           s_pri1_valid,
    output wire                           s_pri1_ready,
    input  wire [            `THM_DW-1:0] s_pri1_data,
    input  wire                           s_pri1_err,
    input  wire                           s_pri1_last,
    output wire                           m_var_valid,
    input  wire                           m_var_ready,
    output wire [         `THM_VARSW-1:0] m_var_data,
    input  wire                           s_pri2_valid,
    output wire                           s_pri2_ready,
    input  wire [            `THM_DW-1:0] s_pri2_data,
    input  wire                           s_pri2_err,
    input  wire                           s_pri2_last,
    output wire                           m_mu_valid,
    input  wire                           m_mu_ready,
    output wire [           `THM_REW-1:0] m_mu_data,
    output reg  [      `THM_MAP_MULW-1:0] m_perf_mul
);

  localparam KIND_SOLVE = 2'd0;
  localparam KIND_PRE = 2'd1;
  localparam KIND_FIN = 2'd2;

  localparam PS_IDLE = 3'd0;
  localparam PS_RUN = 3'd1;
  localparam PS_DRAIN = 3'd2;
  localparam PS_FIN = 3'd3;
  localparam PS_FWAIT = 3'd4;
  localparam PS_VAR = 3'd5;
  localparam PS_TOK = 3'd6;

  localparam QW = 34;
  localparam QUEUE_DEPTH = 8;
  localparam MDEPTH = 8;

  // Bytes of one operation
  function [4:0] op_bytes;
    input [15:0] qm;
    input [3:0] nl;
    input [1:0] op;
    reg [3:0] first;
    reg [3:0] second;
    begin
      first    = {1'b0, qm[{op, 2'b00}+:2], 1'b0} + 4'd2;
      second   = {1'b0, qm[{op, 2'b10}+:2], 1'b0} + 4'd2;
      op_bytes = {1'b0, first} + ((({1'b0, op, 1'b1}) < nl) ? {1'b0, second} : 5'd0);
    end
  endfunction

  // Last operation of an RE
  function [1:0] last_op;
    input [3:0] nl;
    begin
      case (nl)
        4'd1, 4'd2: last_op = 2'd0;
        4'd3, 4'd4: last_op = 2'd1;
        4'd5, 4'd6: last_op = 2'd2;
        default:    last_op = 2'd3;
      endcase
    end
  endfunction

  // Multipliers per layer
  function [4:0] layer_mults;
    input [1:0] qm;
    begin
      case (qm)
        2'd2:    layer_mults = 5'd6;
        2'd3:    layer_mults = 5'd8;
        default: layer_mults = 5'd4;
      endcase
    end
  endfunction

  // --------------------------------------------------------------------------
  // Token stage
  // --------------------------------------------------------------------------
  reg                   tok_v_reg;
  reg  [ `THM_TK_W-1:0] tok_reg;
  reg  [           2:0] ps_state_reg;
  reg  [           2:0] ps_state_next;
  reg                   err_reg;

  wire                  tok_pass = tok_reg[`THM_TK_PASS];
  wire [           1:0] tok_ctx = tok_reg[`THM_TK_CTX];
  wire [           3:0] tok_nl = tok_reg[`THM_TK_NL];
  wire [`THM_NSYMW-1:0] tok_nsym = tok_reg[`THM_TK_NSYM];
  wire [           7:0] tok_nre = tok_reg[`THM_TK_NRE];
  wire [          15:0] tok_qm = tok_reg[`THM_TK_QM];
  wire [           5:0] tok_llra_ofs = tok_reg[`THM_TK_LLRA_OFS];

  wire                  grant_solve;
  wire                  grant_pre;
  wire                  grant_fin;
  wire                  sv_done;
  wire                  q_ready;
  wire                  q_valid;
  wire [        QW-1:0] q_data;
  // The prescan is paced by the queue's ready flag, and the fill level is
  // not read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           3:0] q_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                  first_pass_out = tok_v_reg && !tok_pass && (ps_state_reg == PS_IDLE);
  wire                  start_pre = tok_v_reg && tok_pass && (ps_state_reg == PS_IDLE) && q_ready;
  wire                  tok_out_fire = m_tok_valid && m_tok_ready;

  assign s_tok_ready = !tok_v_reg;
  assign m_tok_valid = first_pass_out || (ps_state_reg == PS_TOK);
  assign m_tok_data = {
    tok_reg[`THM_TK_W-1:`THM_TK_ERR+1],
    tok_reg[`THM_TK_ERR] | (tok_pass && err_reg),
    tok_reg[`THM_TK_ERR-1:0]
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      tok_v_reg <= 1'b0;
    end else if (s_tok_valid && s_tok_ready) begin
      tok_v_reg <= 1'b1;
    end else if (tok_out_fire) begin
      tok_v_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_tok_valid && s_tok_ready) begin
      tok_reg <= s_tok_data;
    end
  end

  // --------------------------------------------------------------------------
  // Solve queue
  // --------------------------------------------------------------------------
  thm_fifo #(
      .WIDTH(QW),
      .DEPTH(QUEUE_DEPTH),
      .PTRW (3),
      .CNTW (4)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(start_pre),
      .s_ready(q_ready),
      .s_data ({tok_llra_ofs, tok_nre, tok_qm, tok_nl}),
      .m_valid(q_valid),
      .m_ready(sv_done),
      .m_data (q_data),
      .count  (q_count)
  );

  // --------------------------------------------------------------------------
  // Engine arbitration
  // --------------------------------------------------------------------------
  // Prescan position
  reg  [  7:0] ps_re_reg;
  reg  [  1:0] ps_op_reg;
  reg          ps_fin_reg;
  reg  [  4:0] ps_inflight_reg;
  reg  [  1:0] fin_back_reg;
  wire [  1:0] ps_last_op = last_op(tok_nl);
  wire         ps_op_last = (ps_op_reg == ps_last_op);
  wire         ps_task_last = ps_op_last && (ps_re_reg == tok_nre - 8'd1);
  wire [  4:0] ps_cnt = op_bytes(tok_qm, tok_nl, ps_op_reg);

  wire         up1_avail;
  wire [127:0] up1_win;
  wire         up1_err;
  // Both last flags are read by the bound checker only. The PRI2 error flag
  // is not needed because PRI2 carries the bytes of PRI1, whose errors
  // already mark the token.
  /* verilator lint_off UNUSEDSIGNAL */
  wire         up1_last;
  wire         up2_err;
  wire         up2_last;
  /* verilator lint_on UNUSEDSIGNAL */

  thm_map_unpack #(
      .OUTB(16)
  ) u_unpack1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (s_pri1_valid),
      .s_ready  (s_pri1_ready),
      .s_data   (s_pri1_data),
      .s_err    (s_pri1_err),
      .s_last   (s_pri1_last),
      .req_first((ps_re_reg == 8'd0) && (ps_op_reg == 2'd0)),
      .req_skip (tok_llra_ofs),
      .req_cnt  ({2'b00, ps_cnt}),
      .req_end  (ps_task_last),
      .take     (grant_pre),
      .avail    (up1_avail),
      .win      (up1_win),
      .win_err  (up1_err),
      .win_last (up1_last)
  );

  // Solve position
  wire [ 3:0] sv_nl;
  wire [15:0] sv_qm;
  wire [ 7:0] sv_nre;
  wire [ 5:0] sv_skip;

  assign {sv_skip, sv_nre, sv_qm, sv_nl} = q_data;

  reg  [  7:0] sv_re_reg;
  reg  [  1:0] sv_op_reg;
  wire [  1:0] sv_last_op = last_op(sv_nl);
  wire         sv_op_last = (sv_op_reg == sv_last_op);
  wire         sv_task_last = sv_op_last && (sv_re_reg == sv_nre - 8'd1);
  wire [  4:0] sv_cnt = op_bytes(sv_qm, sv_nl, sv_op_reg);

  reg  [  4:0] sv_inflight_reg;
  wire [  3:0] mu_count;
  wire         up2_avail;
  wire [127:0] up2_win;

  thm_map_unpack #(
      .OUTB(16)
  ) u_unpack2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (s_pri2_valid),
      .s_ready  (s_pri2_ready),
      .s_data   (s_pri2_data),
      .s_err    (s_pri2_err),
      .s_last   (s_pri2_last),
      .req_first((sv_re_reg == 8'd0) && (sv_op_reg == 2'd0)),
      .req_skip (sv_skip),
      .req_cnt  ({2'b00, sv_cnt}),
      .req_end  (sv_task_last),
      .take     (grant_solve),
      .avail    (up2_avail),
      .win      (up2_win),
      .win_err  (up2_err),
      .win_last (up2_last)
  );

  wire mu_credit = ({1'b0, sv_inflight_reg} + {2'b00, mu_count}) < MDEPTH;

  assign grant_solve = q_valid && up2_avail && ((sv_op_reg != 2'd0) || mu_credit);
  assign grant_pre   = !grant_solve && (ps_state_reg == PS_RUN) && up1_avail;
  assign grant_fin   = !grant_solve && (ps_state_reg == PS_FIN);
  assign sv_done     = grant_solve && sv_task_last;

  // --------------------------------------------------------------------------
  // Prescan control
  // --------------------------------------------------------------------------
  wire                                    eng_valid;
  wire [              `THM_MAP_KINDW-1:0] eng_kind;
  wire [             `THM_MAP_LAYERS-1:0] eng_used;
  wire [               `THM_MAP_TAGW-1:0] eng_tag;
  wire [`THM_MAP_LANES*`THM_MAP_VALW-1:0] eng_value;
  wire                                    pre_result = eng_valid && (eng_kind == KIND_PRE);
  wire                                    fin_result = eng_valid && (eng_kind == KIND_FIN);

  always @(*) begin
    ps_state_next = ps_state_reg;
    case (ps_state_reg)
      PS_IDLE:  if (start_pre) ps_state_next = PS_RUN;
      PS_RUN:   if (grant_pre && ps_task_last) ps_state_next = PS_DRAIN;
      PS_DRAIN: if (ps_inflight_reg == 5'd0) ps_state_next = PS_FIN;
      PS_FIN:   if (grant_fin && ps_fin_reg) ps_state_next = PS_FWAIT;
      PS_FWAIT: if (fin_result && (fin_back_reg == 2'd1)) ps_state_next = PS_VAR;
      PS_VAR:   if (m_var_ready) ps_state_next = PS_TOK;
      PS_TOK:   if (m_tok_ready) ps_state_next = PS_IDLE;
      default:  ps_state_next = PS_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ps_state_reg    <= PS_IDLE;
      ps_re_reg       <= 8'd0;
      ps_op_reg       <= 2'd0;
      ps_fin_reg      <= 1'b0;
      ps_inflight_reg <= 5'd0;
      fin_back_reg    <= 2'd0;
      err_reg         <= 1'b0;
    end else begin
      ps_state_reg    <= ps_state_next;
      ps_inflight_reg <= ps_inflight_reg + {4'd0, grant_pre} - {4'd0, pre_result};
      if (start_pre) begin
        ps_re_reg    <= 8'd0;
        ps_op_reg    <= 2'd0;
        ps_fin_reg   <= 1'b0;
        fin_back_reg <= 2'd0;
        err_reg      <= 1'b0;
      end else begin
        if (grant_pre) begin
          ps_op_reg <= ps_op_last ? 2'd0 : ps_op_reg + 2'd1;
          if (ps_op_last) begin
            ps_re_reg <= ps_re_reg + 8'd1;
          end
          if (up1_err) begin
            err_reg <= 1'b1;
          end
        end
        if (grant_fin) begin
          ps_fin_reg <= 1'b1;
        end
        if (fin_result) begin
          fin_back_reg <= fin_back_reg + 2'd1;
        end
      end
    end
  end

  // Variance sums and scaling
  reg [30:0] acc_reg[0:7];
  reg [23:0] sr_reg[0:7];
  reg [17:0] cm_reg[0:7];
  reg [5:0] xs_reg[0:7];
  reg [15:0] var_reg[0:7];
  wire [17:0] scale_mant[0:7];
  wire [5:0] scale_shift[0:7];
  wire [15:0] floor = s_floor[{tok_ctx, 4'b0000}+:16];
  integer ka;

  genvar sc;
  generate
    for (sc = 0; sc < 8; sc = sc + 1) begin : g_scale
      thm_map_scale_table u_scale (
          .qm   (tok_qm[2*sc+:2]),
          .nsym (tok_nsym),
          .mant (scale_mant[sc]),
          .shift(scale_shift[sc])
      );
    end
  endgenerate

  always @(posedge clk) begin
    for (ka = 0; ka < 8; ka = ka + 1) begin
      if (start_pre) begin
        acc_reg[ka] <= 31'd0;
      end else if (pre_result && (ka[2:1] == eng_tag[1:0]) && eng_used[ka%2]) begin
        acc_reg[ka] <= acc_reg[ka] + {7'd0, eng_value[48*(ka%2)+:24]} + {7'd0, eng_value[48*(ka%2)+24+:24]};
      end
      sr_reg[ka] <= acc_reg[ka][30:7] + {23'd0, acc_reg[ka][6]};
      cm_reg[ka] <= scale_mant[ka];
      xs_reg[ka] <= scale_shift[ka];
      if (fin_result && (ka[2] == eng_tag[0])) begin
        if ({1'b0, ka[2:0]} >= tok_nl) begin
          var_reg[ka] <= 16'd0;
        end else if (eng_value[24*(ka%4)+:16] < floor) begin
          var_reg[ka] <= floor;
        end else begin
          var_reg[ka] <= eng_value[24*(ka%4)+:16];
        end
      end
    end
  end

  assign m_var_valid = (ps_state_reg == PS_VAR);
  assign m_var_data = {
    var_reg[7], var_reg[6], var_reg[5], var_reg[4], var_reg[3], var_reg[2], var_reg[1], var_reg[0]
  };

  // --------------------------------------------------------------------------
  // Solve control
  // --------------------------------------------------------------------------
  wire         solve_result = eng_valid && (eng_kind == KIND_SOLVE);
  wire         mu_push = solve_result && eng_tag[2];
  reg  [255:0] mu_asm_reg;
  reg  [255:0] mu_full;
  // A Solve operation is granted only with a mu credit, which keeps the FIFO
  // from filling. Its ready flag is read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire         mu_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      sv_re_reg       <= 8'd0;
      sv_op_reg       <= 2'd0;
      sv_inflight_reg <= 5'd0;
    end else begin
      sv_inflight_reg <= sv_inflight_reg + {4'd0, grant_solve && (sv_op_reg == 2'd0)} - {4'd0, mu_push};
      if (grant_solve) begin
        sv_op_reg <= sv_op_last ? 2'd0 : sv_op_reg + 2'd1;
        if (sv_task_last) begin
          sv_re_reg <= 8'd0;
        end else if (sv_op_last) begin
          sv_re_reg <= sv_re_reg + 8'd1;
        end
      end
    end
  end

  always @(*) begin
    mu_full = mu_asm_reg;
    mu_full[64*eng_tag[1:0]+:32] = {eng_value[39:24], eng_value[15:0]};
    mu_full[64*eng_tag[1:0]+32+:32] = eng_used[1] ? {eng_value[87:72], eng_value[63:48]} : 32'd0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mu_asm_reg <= 256'd0;
    end else if (solve_result) begin
      mu_asm_reg <= eng_tag[2] ? 256'd0 : mu_full;
    end
  end

  thm_fifo #(
      .WIDTH(256),
      .DEPTH(MDEPTH),
      .PTRW (3),
      .CNTW (4)
  ) u_mu_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(mu_push),
      .s_ready(mu_ready),
      .s_data (mu_full),
      .m_valid(m_mu_valid),
      .m_ready(m_mu_ready),
      .m_data (m_mu_data),
      .count  (mu_count)
  );

  // --------------------------------------------------------------------------
  // Engine
  // --------------------------------------------------------------------------
  wire [`THM_MAP_KINDW-1:0] issue_kind = grant_solve ? KIND_SOLVE : grant_pre ? KIND_PRE : KIND_FIN;
  wire [1:0] issue_op = grant_solve ? sv_op_reg : ps_op_reg;
  wire [3:0] issue_nl = grant_solve ? sv_nl : tok_nl;
  wire [15:0] issue_qm_all = grant_solve ? sv_qm : tok_qm;
  wire [`THM_MAP_LAYERS*`THM_QMCW-1:0] issue_qm = issue_qm_all[{issue_op, 2'b00}+:4];
  wire [`THM_MAP_LAYERS-1:0] issue_used = {({1'b0, issue_op, 1'b1} < issue_nl), 1'b1};
  wire [`THM_MAP_TAGW-1:0] issue_tag = grant_fin ? {2'b00, ps_fin_reg} : {grant_solve && sv_op_last, issue_op};
  wire issue = grant_solve || grant_pre || grant_fin;

  reg [`THM_NL*`THM_MAP_SRW-1:0] fin_sr;
  reg [`THM_NL*`THM_MAP_CMW-1:0] fin_cm;
  reg [`THM_NL*`THM_MAP_SHIFTW-1:0] fin_shift;
  integer kf;

  always @(*) begin
    for (kf = 0; kf < 8; kf = kf + 1) begin
      fin_sr[24*kf+:24]  = sr_reg[kf];
      fin_cm[18*kf+:18]  = cm_reg[kf];
      fin_shift[6*kf+:6] = xs_reg[kf];
    end
  end

  thm_map_engine u_engine (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (issue),
      .s_kind   (issue_kind),
      .s_used   (issue_used),
      .s_qm     (issue_qm),
      .s_win    (grant_solve ? up2_win : up1_win),
      .s_tag    (issue_tag),
      .fin_sr   (fin_sr),
      .fin_cm   (fin_cm),
      .fin_shift(fin_shift),
      .m_valid  (eng_valid),
      .m_kind   (eng_kind),
      .m_used   (eng_used),
      .m_tag    (eng_tag),
      .m_value  (eng_value)
  );

  // --------------------------------------------------------------------------
  // Multiplier activity
  // --------------------------------------------------------------------------
  wire    [2:0] fin_layers = {ps_fin_reg, 2'b00};
  reg     [4:0] perf_next;
  integer       kq;

  always @(*) begin
    perf_next = 5'd0;
    if (grant_fin) begin
      for (kq = 0; kq < 4; kq = kq + 1) begin
        if ({1'b0, fin_layers + kq[2:0]} < tok_nl) begin
          perf_next = perf_next + 5'd1;
        end
      end
    end else if (grant_solve || grant_pre) begin
      perf_next = layer_mults(issue_qm[1:0]) + (issue_used[1] ? layer_mults(issue_qm[3:2]) : 5'd0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_perf_mul <= 5'd0;
    end else begin
      m_perf_mul <= perf_next;
    end
  end

endmodule
