// ============================================================================
// thm_dmp.v : max-log demapper with extrinsic output
// ============================================================================
`include "thm_defs.vh"

module thm_dmp (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         s_tok_valid,
    output wire         s_tok_ready,
    input  wire [519:0] s_tok_data,
    input  wire         s_x_valid,
    output wire         s_x_ready,
    input  wire [255:0] s_x_data,
    input  wire         s_pri_valid,
    output wire         s_pri_ready,
    input  wire [511:0] s_pri_data,
    input  wire         s_pri_err,
    input  wire         s_pri_last,
    output wire         m_tok_valid,
    input  wire         m_tok_ready,
    output wire [519:0] m_tok_data,
    output wire         m_llr_valid,
    input  wire         m_llr_ready,
    output wire [255:0] m_llr_data,
    output wire [  5:0] m_llr_cnt,
    output wire         m_llr_last,
    output wire [ 15:0] m_llr_sat,
    output reg  [  3:0] m_perf_mul
);

  localparam ST_IDLE = 3'd0;
  localparam ST_PREP = 3'd1;
  localparam ST_WAIT = 3'd2;
  localparam ST_RUN = 3'd3;

  localparam LDEPTH = 12;
  localparam LW = 256 + 6 + 1;
  localparam SLOT_LAT = 6;

  // Modulation constants
  function [19:0] amp_const;
    input [1:0] qm;
    begin
      case (qm)
        2'd0:    amp_const = 20'd46341;
        2'd1:    amp_const = 20'd20724;
        2'd2:    amp_const = 20'd10112;
        default: amp_const = 20'd5026;
      endcase
    end
  endfunction

  function [19:0] pow_const;
    input [1:0] qm;
    begin
      case (qm)
        2'd0:    pow_const = 20'd524288;
        2'd1:    pow_const = 20'd104858;
        2'd2:    pow_const = 20'd24966;
        default: pow_const = 20'd6168;
      endcase
    end
  endfunction

  // Right shift of a product, capped where every result is already zero
  function [5:0] cap_shift;
    input signed [9:0] value;
    begin
      if (value > 10'sd40) begin
        cap_shift = 6'd40;
      end else begin
        cap_shift = value[5:0];
      end
    end
  endfunction

  function [1:0] count4_low;
    input [3:0] bits;
    begin
      count4_low = {1'b0, bits[0]} + {1'b0, bits[1]} + {1'b0, bits[2]} + {1'b0, bits[3]};
    end
  endfunction

  function [2:0] count4;
    input [3:0] bits;
    begin
      count4 = (bits == 4'hf) ? 3'd4 : {1'b0, count4_low(bits)};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Token fields
  // --------------------------------------------------------------------------
  wire    [  3:0] tok_nl = s_tok_data[`THM_TK_NL];
  wire    [ 15:0] tok_qm = s_tok_data[`THM_TK_QM];
  wire    [  7:0] tok_nre = s_tok_data[`THM_TK_NRE];
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [ 39:0] tok_llra = s_tok_data[`THM_TK_LLRA];
  /* verilator lint_on UNUSEDSIGNAL */
  wire            tok_pass = s_tok_data[`THM_TK_PASS];
  wire            tok_flag = s_tok_data[`THM_SK_FLAG];
  wire    [127:0] tok_sinrm = s_tok_data[`THM_SK_SINRM];
  wire    [ 63:0] tok_sinre = s_tok_data[`THM_SK_SINRE];

  // --------------------------------------------------------------------------
  // Task control
  // --------------------------------------------------------------------------
  reg     [  2:0] state_reg;
  reg     [  2:0] state_next;
  reg             half_reg;
  reg     [  1:0] wait_reg;
  reg     [  7:0] re_reg;
  reg     [  3:0] nl_reg;
  reg     [ 15:0] qm_reg;
  reg     [  7:0] nre_reg;
  reg     [  5:0] skip_reg;
  reg             pass_reg;
  reg             flag_reg;
  reg     [  5:0] psh_reg                                              [0:7];
  reg     [ 17:0] amp_reg                                              [0:7];
  reg     [ 23:0] pow_reg                                              [0:7];

  reg             tok_full_reg;
  wire            lf_valid;
  wire    [  3:0] lf_count;
  reg     [  3:0] inflight_reg;

  wire            up_avail;
  wire    [255:0] up_win;
  /* verilator lint_off UNUSEDSIGNAL */
  wire            up_err;
  wire            up_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // Group of up to four layers
  wire            two_groups = (nl_reg > 4'd4);
  wire            group_last = !two_groups || half_reg;
  wire            task_last = group_last && (re_reg == nre_reg - 8'd1);
  reg     [  3:0] slot_used;
  reg     [  1:0] slot_qm                                              [0:3];
  reg     [  4:0] slot_pre                                             [0:3];
  reg     [  5:0] group_cnt;
  integer         gs;

  always @(*) begin
    group_cnt = 6'd0;
    for (gs = 0; gs < 4; gs = gs + 1) begin
      slot_used[gs] = ({1'b0, half_reg, gs[1:0]} < nl_reg);
      slot_qm[gs]   = qm_reg[{half_reg, gs[1:0], 1'b0}+:2];
      slot_pre[gs]  = group_cnt[4:0];
      if (slot_used[gs]) begin
        group_cnt = group_cnt + {3'd0, slot_qm[gs], 1'b0} + 6'd2;
      end
    end
  end

  wire credit_ok = ({1'b0, inflight_reg} + {1'b0, lf_count}) < LDEPTH;
  wire run_issue = (state_reg == ST_RUN) && s_x_valid && (!pass_reg || up_avail) && credit_ok;
  wire prep_issue = ((state_reg == ST_IDLE) && s_tok_valid && !tok_full_reg) || (state_reg == ST_PREP);
  wire tok_take = (state_reg == ST_PREP);

  assign s_tok_ready = tok_take;
  assign s_x_ready   = run_issue && group_last;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: if (prep_issue) state_next = ST_PREP;
      ST_PREP: state_next = ST_WAIT;
      ST_WAIT: if (wait_reg == 2'd2) state_next = ST_RUN;
      ST_RUN:  if (run_issue && task_last) state_next = ST_IDLE;
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      half_reg  <= 1'b0;
      wait_reg  <= 2'd0;
      re_reg    <= 8'd0;
    end else begin
      state_reg <= state_next;
      wait_reg  <= (state_reg == ST_WAIT) ? wait_reg + 2'd1 : 2'd0;
      if (tok_take) begin
        half_reg <= 1'b0;
        re_reg   <= 8'd0;
      end else if (run_issue) begin
        half_reg <= two_groups && !half_reg;
        if (group_last) begin
          re_reg <= re_reg + 8'd1;
        end
      end
    end
  end

  // Task fields, captured with the token
  always @(posedge clk) begin
    if (tok_take) begin
      nl_reg   <= tok_nl;
      qm_reg   <= tok_qm;
      nre_reg  <= tok_nre;
      skip_reg <= tok_llra[5:0];
      pass_reg <= tok_pass;
      flag_reg <= tok_flag;
    end
  end

  // --------------------------------------------------------------------------
  // Priors
  // --------------------------------------------------------------------------
  thm_map_unpack #(
      .OUTB(32)
  ) u_unpack (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (s_pri_valid),
      .s_ready  (s_pri_ready),
      .s_data   (s_pri_data),
      .s_err    (s_pri_err),
      .s_last   (s_pri_last),
      .req_first((re_reg == 8'd0) && !half_reg),
      .req_skip (skip_reg),
      .req_cnt  ({1'b0, group_cnt}),
      .req_end  (task_last),
      .take     (run_issue && pass_reg),
      .avail    (up_avail),
      .win      (up_win),
      .win_err  (up_err),
      .win_last (up_last)
  );

  // --------------------------------------------------------------------------
  // Stage 1: operands (per-layer terms or x)
  // --------------------------------------------------------------------------
  reg                s1_v_reg;
  reg                s1_prep_reg;
  reg                s1_half_reg;
  reg        [  3:0] s1_used_reg;
  reg        [ 20:0] s1_opa_reg  [0:7];
  reg        [ 16:0] s1_opb_reg  [0:7];
  reg        [  5:0] s1_sh_reg   [0:7];
  reg        [  1:0] s1_qm_reg   [0:3];
  reg        [ 23:0] s1_pow_reg  [0:3];
  reg        [  4:0] s1_pre_reg  [0:3];
  reg        [255:0] s1_win_reg;
  reg        [  5:0] s1_cnt_reg;
  reg                s1_last_reg;
  reg                s1_flag_reg;

  // Operand selection
  reg        [  3:0] used1;
  reg        [ 20:0] opa1        [0:7];
  reg        [ 16:0] opb1        [0:7];
  reg        [  5:0] sh1         [0:7];
  reg        [  5:0] psh1        [0:3];
  reg        [  2:0] layer1;
  reg        [  1:0] code1;
  reg        [ 15:0] mant1;
  reg signed [  7:0] exp1;
  reg signed [  7:0] expc1;
  reg        [ 15:0] x_i1;
  reg        [ 15:0] x_q1;
  integer            k1;

  always @(*) begin
    for (k1 = 0; k1 < 4; k1 = k1 + 1) begin
      if (prep_issue) begin
        layer1 = {(state_reg == ST_PREP), k1[1:0]};
      end else begin
        layer1 = {half_reg, k1[1:0]};
      end
      code1    = tok_qm[{layer1, 1'b0}+:2];
      mant1    = tok_sinrm[{layer1, 4'b0000}+:16];
      exp1     = tok_sinre[{layer1, 3'b000}+:8];
      expc1    = (exp1 > 8'sd12) ? 8'sd12 : exp1;
      x_i1     = s_x_data[{layer1, 5'd0}+:16];
      x_q1     = s_x_data[{layer1, 5'd16}+:16];
      psh1[k1] = cap_shift(10'sd18 - {{2{expc1[7]}}, expc1});
      if (prep_issue) begin
        used1[k1]    = ({1'b0, layer1} < tok_nl);
        opa1[2*k1]   = {1'b0, amp_const(code1)};
        opa1[2*k1+1] = {1'b0, pow_const(code1)};
        opb1[2*k1]   = {1'b0, mant1};
        opb1[2*k1+1] = {1'b0, mant1};
        sh1[2*k1]    = 6'd14;
        sh1[2*k1+1]  = cap_shift(10'sd23 - {{2{expc1[7]}}, expc1});
      end else begin
        used1[k1]    = slot_used[k1];
        opa1[2*k1]   = {3'd0, amp_reg[layer1]};
        opa1[2*k1+1] = {3'd0, amp_reg[layer1]};
        opb1[2*k1]   = {x_i1[15], x_i1};
        opb1[2*k1+1] = {x_q1[15], x_q1};
        sh1[2*k1]    = psh_reg[layer1];
        sh1[2*k1+1]  = psh_reg[layer1];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_v_reg <= 1'b0;
    end else begin
      s1_v_reg <= prep_issue || run_issue;
    end
  end

  always @(posedge clk) begin
    s1_prep_reg <= prep_issue;
    s1_half_reg <= prep_issue ? (state_reg == ST_PREP) : half_reg;
    s1_used_reg <= used1;
    s1_win_reg  <= pass_reg ? up_win : 256'd0;
    s1_cnt_reg  <= group_cnt;
    s1_last_reg <= task_last;
    s1_flag_reg <= flag_reg;
    for (k1 = 0; k1 < 8; k1 = k1 + 1) begin
      s1_opa_reg[k1] <= opa1[k1];
      s1_opb_reg[k1] <= opb1[k1];
      s1_sh_reg[k1]  <= sh1[k1];
    end
    for (k1 = 0; k1 < 4; k1 = k1 + 1) begin
      s1_qm_reg[k1]  <= slot_qm[k1];
      s1_pow_reg[k1] <= pow_reg[{half_reg, k1[1:0]}];
      s1_pre_reg[k1] <= slot_pre[k1];
    end
  end

  // Shift of p per layer, written while the per-layer terms are formed
  integer kp;

  always @(posedge clk) begin
    if (prep_issue) begin
      for (kp = 0; kp < 4; kp = kp + 1) begin
        psh_reg[{(state_reg==ST_PREP), kp[1:0]}] <= psh1[kp];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: products
  // --------------------------------------------------------------------------
  reg               s2_v_reg;
  reg               s2_prep_reg;
  reg               s2_half_reg;
  reg        [ 3:0] s2_used_reg;
  reg signed [29:0] s2_high_reg    [0:7];
  reg signed [29:0] s2_low_reg     [0:7];
  reg        [ 5:0] s2_half_pos_reg[0:7];
  reg        [ 1:0] s2_qm_reg      [0:3];
  reg        [23:0] s2_pow_reg     [0:3];
  reg        [ 4:0] s2_pre_reg     [0:3];
  reg        [63:0] s2_pri_reg     [0:3];
  reg        [ 5:0] s2_cnt_reg;
  reg               s2_last_reg;
  reg               s2_flag_reg;
  integer           k2;

  always @(posedge clk) begin
    if (!rst_n) begin
      s2_v_reg <= 1'b0;
    end else begin
      s2_v_reg <= s1_v_reg;
    end
  end

  // Zeros above the window keep every offset inside the vector
  wire [511:0] win_ext = {256'd0, s1_win_reg};

  always @(posedge clk) begin
    s2_prep_reg <= s1_prep_reg;
    s2_half_reg <= s1_half_reg;
    s2_used_reg <= s1_used_reg;
    s2_cnt_reg  <= s1_cnt_reg;
    s2_last_reg <= s1_last_reg;
    s2_flag_reg <= s1_flag_reg;
    for (k2 = 0; k2 < 8; k2 = k2 + 1) begin
      s2_high_reg[k2] <= $signed(s1_opa_reg[k2]) * $signed(s1_opb_reg[k2][16:8]);
      s2_low_reg[k2] <= $signed(s1_opa_reg[k2]) * $signed({1'b0, s1_opb_reg[k2][7:0]});
      s2_half_pos_reg[k2] <= s1_sh_reg[k2] - 6'd1;
    end
    for (k2 = 0; k2 < 4; k2 = k2 + 1) begin
      s2_qm_reg[k2]  <= s1_qm_reg[k2];
      s2_pow_reg[k2] <= s1_pow_reg[k2];
      s2_pre_reg[k2] <= s1_pre_reg[k2];
      s2_pri_reg[k2] <= win_ext[{1'b0, s1_pre_reg[k2], 3'b000}+:64];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: product sum
  // --------------------------------------------------------------------------
  reg               s3_v_reg;
  reg               s3_prep_reg;
  reg               s3_half_reg;
  reg        [ 3:0] s3_used_reg;
  reg signed [39:0] s3_sum_reg     [0:7];
  reg        [ 5:0] s3_half_pos_reg[0:7];
  reg        [ 1:0] s3_qm_reg      [0:3];
  reg        [23:0] s3_pow_reg     [0:3];
  reg        [ 4:0] s3_pre_reg     [0:3];
  reg        [63:0] s3_pri_reg     [0:3];
  reg        [ 5:0] s3_cnt_reg;
  reg               s3_last_reg;
  reg               s3_flag_reg;
  integer           k3;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_v_reg <= 1'b0;
    end else begin
      s3_v_reg <= s2_v_reg;
    end
  end

  always @(posedge clk) begin
    s3_prep_reg <= s2_prep_reg;
    s3_half_reg <= s2_half_reg;
    s3_used_reg <= s2_used_reg;
    s3_cnt_reg  <= s2_cnt_reg;
    s3_last_reg <= s2_last_reg;
    s3_flag_reg <= s2_flag_reg;
    for (k3 = 0; k3 < 8; k3 = k3 + 1) begin
      s3_sum_reg[k3] <= ({{10{s2_high_reg[k3][29]}}, s2_high_reg[k3]} <<< 8)
                        + {{10{s2_low_reg[k3][29]}}, s2_low_reg[k3]};
      s3_half_pos_reg[k3] <= s2_half_pos_reg[k3];
    end
    for (k3 = 0; k3 < 4; k3 = k3 + 1) begin
      s3_qm_reg[k3]  <= s2_qm_reg[k3];
      s3_pow_reg[k3] <= s2_pow_reg[k3];
      s3_pre_reg[k3] <= s2_pre_reg[k3];
      s3_pri_reg[k3] <= s2_pri_reg[k3];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: rounding shift
  // --------------------------------------------------------------------------
  reg               s4_v_reg;
  reg               s4_prep_reg;
  reg               s4_half_reg;
  reg        [ 3:0] s4_used_reg;
  reg        [27:0] s4_p_reg    [0:7];
  reg        [ 1:0] s4_qm_reg   [0:3];
  reg        [23:0] s4_pow_reg  [0:3];
  reg        [ 4:0] s4_pre_reg  [0:3];
  reg        [63:0] s4_pri_reg  [0:3];
  reg        [ 5:0] s4_cnt_reg;
  reg               s4_last_reg;
  reg               s4_flag_reg;
  integer           k4;
  reg signed [39:0] shifted4;
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [39:0] rounded4    [0:7];
  /* verilator lint_on UNUSEDSIGNAL */

  // Shift to the half LSB, add it, then drop it
  always @(*) begin
    for (k4 = 0; k4 < 8; k4 = k4 + 1) begin
      shifted4     = s3_sum_reg[k4] >>> s3_half_pos_reg[k4];
      rounded4[k4] = (shifted4 + 40'sd1) >>> 1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_v_reg <= 1'b0;
    end else begin
      s4_v_reg <= s3_v_reg;
    end
  end

  always @(posedge clk) begin
    s4_prep_reg <= s3_prep_reg;
    s4_half_reg <= s3_half_reg;
    s4_used_reg <= s3_used_reg;
    s4_cnt_reg  <= s3_cnt_reg;
    s4_last_reg <= s3_last_reg;
    s4_flag_reg <= s3_flag_reg;
    for (k4 = 0; k4 < 8; k4 = k4 + 1) begin
      s4_p_reg[k4] <= rounded4[k4][27:0];
    end
    for (k4 = 0; k4 < 4; k4 = k4 + 1) begin
      s4_qm_reg[k4]  <= s3_qm_reg[k4];
      s4_pow_reg[k4] <= s3_pow_reg[k4];
      s4_pre_reg[k4] <= s3_pre_reg[k4];
      s4_pri_reg[k4] <= s3_pri_reg[k4];
    end
  end

  // Per-layer terms land here
  integer ka;

  always @(posedge clk) begin
    if (s4_v_reg && s4_prep_reg) begin
      for (ka = 0; ka < 4; ka = ka + 1) begin
        amp_reg[{s4_half_reg, ka[1:0]}] <= s4_p_reg[2*ka][17:0];
        pow_reg[{s4_half_reg, ka[1:0]}] <= s4_p_reg[2*ka+1][23:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Layer symbols
  // --------------------------------------------------------------------------
  wire [63:0] slot_llr[0:3];
  wire [ 7:0] slot_sat[0:3];

  genvar sl;
  generate
    for (sl = 0; sl < 4; sl = sl + 1) begin : g_slot
      thm_dmp_slot u_slot (
          .clk  (clk),
          .s_qm (s4_qm_reg[sl]),
          .s_p_i(s4_p_reg[2*sl]),
          .s_p_q(s4_p_reg[2*sl+1]),
          .s_g  (s4_pow_reg[sl]),
          .s_pri(s4_pri_reg[sl]),
          .m_llr(slot_llr[sl]),
          .m_sat(slot_sat[sl])
      );
    end
  endgenerate

  // Group control beside the slots
  reg     [SLOT_LAT-1:0] dl_v_reg;
  reg     [         3:0] dl_used_reg [0:SLOT_LAT-1];
  reg     [        19:0] dl_pre_reg  [0:SLOT_LAT-1];
  reg     [         5:0] dl_cnt_reg  [0:SLOT_LAT-1];
  reg     [SLOT_LAT-1:0] dl_last_reg;
  reg     [SLOT_LAT-1:0] dl_flag_reg;
  integer                kd;

  always @(posedge clk) begin
    if (!rst_n) begin
      dl_v_reg <= {SLOT_LAT{1'b0}};
    end else begin
      dl_v_reg <= {dl_v_reg[SLOT_LAT-2:0], s4_v_reg && !s4_prep_reg};
    end
  end

  always @(posedge clk) begin
    dl_used_reg[0] <= s4_used_reg;
    dl_pre_reg[0]  <= {s4_pre_reg[3], s4_pre_reg[2], s4_pre_reg[1], s4_pre_reg[0]};
    dl_cnt_reg[0]  <= s4_cnt_reg;
    dl_last_reg    <= {dl_last_reg[SLOT_LAT-2:0], s4_last_reg};
    dl_flag_reg    <= {dl_flag_reg[SLOT_LAT-2:0], s4_flag_reg};
    for (kd = 1; kd < SLOT_LAT; kd = kd + 1) begin
      dl_used_reg[kd] <= dl_used_reg[kd-1];
      dl_pre_reg[kd]  <= dl_pre_reg[kd-1];
      dl_cnt_reg[kd]  <= dl_cnt_reg[kd-1];
    end
  end

  // --------------------------------------------------------------------------
  // Packing
  // --------------------------------------------------------------------------
  wire [3:0] pk_used = dl_used_reg[SLOT_LAT-1];
  wire [19:0] pk_pre = dl_pre_reg[SLOT_LAT-1];
  wire pk_flag = dl_flag_reg[SLOT_LAT-1];
  reg [255:0] pk_data;
  reg [5:0] pk_sat;
  integer kk;
  integer kb;

  always @(*) begin
    pk_data = 256'd0;
    pk_sat  = 6'd0;
    for (kk = 0; kk < 4; kk = kk + 1) begin
      if (pk_used[kk] && !pk_flag) begin
        pk_data = pk_data | ({192'd0, slot_llr[kk]} << {pk_pre[5*kk+:5], 3'b000});
        for (kb = 0; kb < 8; kb = kb + 1) begin
          pk_sat = pk_sat + {5'd0, slot_sat[kk][kb]};
        end
      end
    end
  end

  // The packed group goes straight into the output FIFO
  wire        push_v = dl_v_reg[SLOT_LAT-1];
  wire [ 5:0] push_cnt = dl_cnt_reg[SLOT_LAT-1];
  wire        push_last = dl_last_reg[SLOT_LAT-1];
  reg  [15:0] sat_acc_reg;
  wire [15:0] task_sat = sat_acc_reg + {10'd0, pk_sat};

  always @(posedge clk) begin
    if (!rst_n) begin
      sat_acc_reg <= 16'd0;
    end else if (push_v) begin
      sat_acc_reg <= push_last ? 16'd0 : task_sat;
    end
  end

  // Groups in flight between issue and the output FIFO
  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= 4'd0;
    end else begin
      inflight_reg <= inflight_reg + {3'd0, run_issue} - {3'd0, push_v};
    end
  end

  // --------------------------------------------------------------------------
  // Output queues
  // --------------------------------------------------------------------------
  reg           out_tok_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire          lf_ready;
  wire          sf_ready;
  wire          sf_valid;
  wire [   1:0] sf_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  15:0] sf_data;
  wire [LW-1:0] lf_data;
  wire          lf_pop = m_llr_valid && m_llr_ready;
  wire          tf_pop = m_tok_valid && m_tok_ready;

  thm_fifo #(
      .WIDTH(LW),
      .DEPTH(LDEPTH),
      .PTRW (4),
      .CNTW (4)
  ) u_llr_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_v),
      .s_ready(lf_ready),
      .s_data ({push_last, push_cnt, pk_data}),
      .m_valid(lf_valid),
      .m_ready(lf_pop),
      .m_data (lf_data),
      .count  (lf_count)
  );

  // Saturation counts beside the FIFO. Every task has at least 12 beats, so
  // the 12 entries hold the final beats of two tasks at most.
  thm_fifo #(
      .WIDTH(16),
      .DEPTH(2),
      .PTRW (1),
      .CNTW (2)
  ) u_sat_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push_v && push_last),
      .s_ready(sf_ready),
      .s_data (task_sat),
      .m_valid(sf_valid),
      .m_ready(lf_pop && m_llr_last),
      .m_data (sf_data),
      .count  (sf_count)
  );

  // One token is held. The next one is taken only while the LLRs of the
  // task before it drain, which takes far longer than the handshake.
  reg [519:0] tok_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tok_full_reg <= 1'b0;
    end else if (tok_take) begin
      tok_full_reg <= 1'b1;
    end else if (tf_pop) begin
      tok_full_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tok_take) begin
      tok_hold_reg <= s_tok_data;
    end
  end

  assign m_tok_data = tok_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_tok_reg <= 1'b1;
    end else if (tf_pop) begin
      out_tok_reg <= 1'b0;
    end else if (lf_pop && m_llr_last) begin
      out_tok_reg <= 1'b1;
    end
  end

  assign m_tok_valid = out_tok_reg && tok_full_reg;
  assign m_llr_valid = !out_tok_reg && lf_valid;
  assign m_llr_data  = lf_data[255:0];
  assign m_llr_cnt   = lf_data[261:256];
  assign m_llr_last  = lf_data[262];
  assign m_llr_sat   = m_llr_last ? sf_data : 16'd0;

  // --------------------------------------------------------------------------
  // Multiplier activity
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      m_perf_mul <= 4'd0;
    end else if (s1_v_reg && (s1_prep_reg || !s1_flag_reg)) begin
      m_perf_mul <= {count4(s1_used_reg), 1'b0};
    end else begin
      m_perf_mul <= 4'd0;
    end
  end

endmodule
