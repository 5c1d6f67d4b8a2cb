// ============================================================================
// thm_sub.v : array B, substitution and bias correction
// ============================================================================
`include "thm_defs.vh"

module thm_sub #(
    parameter SETS = 3
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // Solve token from the LDL unit
    input  wire                      s_tok_valid,
    output wire                      s_tok_ready,
    input  wire [     `THM_SK_W-1:0] s_tok_data,
    // Parameter sets
    input  wire                      s_par_we,
    input  wire [    `THM_PSETW-1:0] s_par_set,
    input  wire [    `THM_PARAW-1:0] s_par_addr,
    input  wire [     `THM_PARW-1:0] s_par_data,
    output reg                       m_pfree,
    // H^H y of first-pass tasks
    input  wire                      s_seg_valid,
    output wire                      s_seg_ready,
    input  wire [      `THM_REW-1:0] s_seg_data,
    // H^H y of feedback tasks
    input  wire                      s_hhy_valid,
    output wire                      s_hhy_ready,
    input  wire [       `THM_DW-1:0] s_hhy_data,
    // A failed read arrives as zero data, and the RE count comes from NRE,
    // so these two are read by the bound checker alone.
    // verilator lint_off UNUSEDSIGNAL
    input  wire                      s_hhy_err,
    input  wire                      s_hhy_last,
    // verilator lint_on UNUSEDSIGNAL
    // mu of feedback tasks
    input  wire                      s_mu_valid,
    output wire                      s_mu_ready,
    input  wire [      `THM_REW-1:0] s_mu_data,
    // Solve token and x to the demapper
    output wire                      m_tok_valid,
    input  wire                      m_tok_ready,
    output wire [     `THM_SK_W-1:0] m_tok_data,
    output reg                       m_x_valid,
    input  wire                      m_x_ready,
    output reg  [      `THM_REW-1:0] m_x_data,
    // Activity
    output reg  [ `THM_SUB_MULW-1:0] m_perf_mul,
    output reg  [`THM_SUB_BUSYW-1:0] m_perf_lanes,

    // Whitening sets
    input  wire                    s_wset_we,
    input  wire [`THM_WSET_IW-1:0] s_wset_set,
    input  wire [`THM_WSET_AW-1:0] s_wset_addr,
    input  wire [`THM_WSET_DW-1:0] s_wset_data,
    output wire                    m_wfree,
    // H columns and task slots from array A
    input  wire                    s_wh_valid,
    output wire                    s_wh_ready,
    input  wire [  `THM_HCOLW-1:0] s_wh_data,
    input  wire                    s_wh_last,
    input  wire                    s_wslot,
    // X~ and T~_w to array A
    output wire                    m_wx_valid,
    input  wire                    m_wx_ready,
    output wire [  `THM_HCOLW-1:0] m_wx_data,
    output wire                    m_wx_last,
    output wire [  `THM_XEXPW-1:0] m_wx_xexp,
    output wire [  `THM_XSATW-1:0] m_wx_sat,
    output wire [     `THM_TW-1:0] m_wx_n0,
    output wire [  `THM_BEXPW-1:0] m_wx_bexp,
    output wire                    m_wx_flag
);

  localparam GROUPS = 8;
  localparam integer LAST_SET = SETS - 1;
  localparam [1:0] SET_LAST = LAST_SET[1:0];

  // --------------------------------------------------------------------------
  // Token queue and task queue
  // --------------------------------------------------------------------------
  wire                    tok_take = s_tok_valid && s_tok_ready;
  wire                    tok_send = m_tok_valid && m_tok_ready;
  wire                    tq_ready;
  wire                    tq_valid;
  wire                    tq_pop;
  wire [`THM_SUB_TQW-1:0] tq_data;
  // Queue fill levels are read by the bound checker alone
  // verilator lint_off UNUSEDSIGNAL
  wire [             1:0] tq_count;
  // verilator lint_on UNUSEDSIGNAL

  // The token queue holds two entries to take the next task while thm_dmp
  // still waits for the last x of the task before.
  wire                    otq_ready;
  // Read by the bound checker alone
  // verilator lint_off UNUSEDSIGNAL
  wire [             1:0] otq_count;
  // verilator lint_on UNUSEDSIGNAL

  assign s_tok_ready = tq_ready && otq_ready;

  thm_fifo #(
      .WIDTH(`THM_SK_W),
      .DEPTH(2),
      .PTRW (1),
      .CNTW (2)
  ) u_tok_q (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(tok_take),
      .s_ready(otq_ready),
      .s_data (s_tok_data),
      .m_valid(m_tok_valid),
      .m_ready(m_tok_ready),
      .m_data (m_tok_data),
      .count  (otq_count)
  );

  thm_fifo #(
      .WIDTH(`THM_SUB_TQW),
      .DEPTH(2),
      .PTRW (1),
      .CNTW (2)
  ) u_task_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(tok_take),
      .s_ready(tq_ready),
      .s_data({
        s_tok_data[`THM_TK_PASS],
        s_tok_data[`THM_TK_NL],
        s_tok_data[`THM_TK_NRE],
        s_tok_data[`THM_SK_PSET]
      }),
      .m_valid(tq_valid),
      .m_ready(tq_pop),
      .m_data(tq_data),
      .count(tq_count)
  );

  wire                     task_pass = tq_data[`THM_SUB_TQ_PASS];
  wire [     `THM_NLW-1:0] task_nl = tq_data[`THM_SUB_TQ_NL];
  wire [    `THM_NREW-1:0] task_nre = tq_data[`THM_SUB_TQ_NRE];
  wire [   `THM_PSETW-1:0] task_set = tq_data[`THM_SUB_TQ_SET];

  // --------------------------------------------------------------------------
  // Input staging, one batch of four REs
  // --------------------------------------------------------------------------
  reg                      stage_full_reg;
  reg  [              2:0] hhy_count_reg;
  reg  [              2:0] mu_count_reg;
  reg  [              7:0] re_count_reg;
  reg  [`THM_SUB_CREW-1:0] stage_c_reg                           [0:3];
  reg  [            255:0] stage_mu_reg                          [0:3];
  reg                      stage_pass_reg;
  reg  [     `THM_NLW-1:0] stage_nl_reg;
  reg  [   `THM_PSETW-1:0] stage_set_reg;
  reg                      stage_tlast_reg;

  wire                     fill = tq_valid && !stage_full_reg;
  assign s_seg_ready = fill && !task_pass && (hhy_count_reg != 3'd4);
  assign s_hhy_ready = fill && task_pass && (hhy_count_reg != 3'd4);
  assign s_mu_ready  = fill && task_pass && (mu_count_reg != 3'd4);

  wire       seg_take = s_seg_valid && s_seg_ready;
  wire       hhy_take = s_hhy_valid && s_hhy_ready;
  wire       mu_take = s_mu_valid && s_mu_ready;
  wire [2:0] hhy_next = hhy_count_reg + (seg_take ? 3'd1 : 3'd0) + (hhy_take ? 3'd2 : 3'd0);
  wire [2:0] mu_next = mu_count_reg + (mu_take ? 3'd1 : 3'd0);
  wire       batch_in = fill && (hhy_next == 3'd4) && (!task_pass || mu_next == 3'd4);
  wire       task_end = batch_in && (re_count_reg + 8'd4 == task_nre);

  assign tq_pop = task_end;

  // c = sat_18(shl(b, 2 + u)) of one component on the first pass
  function [17:0] first_c;
    input [15:0] b;
    input [3:0] u;
    reg [ 3:0] shift;
    reg [25:0] wide;
    begin
      shift = u + 4'd2;
      wide  = {{10{b[15]}}, b} << shift;
      if ((&wide[25:17]) || !(|wide[25:17])) begin
        first_c = wide[17:0];
      end else begin
        first_c = wide[25] ? 18'h20000 : 18'h1ffff;
      end
    end
  endfunction

  // The feedback pass keeps b in the word, as the initial term of T mu
  function [`THM_SUB_CREW-1:0] feedback_c;
    input [`THM_REW-1:0] b;
    integer k;
    begin
      for (k = 0; k < `THM_NL; k = k + 1) begin
        feedback_c[36*k+:36] = {b[32*k+16+:16], 2'b00, b[32*k+:16], 2'b00};
      end
    end
  endfunction

  wire    [`THM_NL*`THM_LEXPW-1:0] task_exp;
  reg     [     `THM_SUB_CREW-1:0] seg_c;
  integer                          ki;

  always @(*) begin
    for (ki = 0; ki < `THM_NL; ki = ki + 1) begin
      seg_c[36*ki+:18]    = first_c(s_seg_data[32*ki+:16], task_exp[4*ki+:4]);
      seg_c[36*ki+18+:18] = first_c(s_seg_data[32*ki+16+:16], task_exp[4*ki+:4]);
    end
  end

  always @(posedge clk) begin
    if (seg_take) begin
      stage_c_reg[hhy_count_reg[1:0]] <= seg_c;
    end
    if (hhy_take) begin
      stage_c_reg[hhy_count_reg[1:0]]      <= feedback_c(s_hhy_data[255:0]);
      stage_c_reg[hhy_count_reg[1:0]+2'd1] <= feedback_c(s_hhy_data[511:256]);
    end
    if (mu_take) begin
      stage_mu_reg[mu_count_reg[1:0]] <= s_mu_data;
    end
    if (batch_in) begin
      stage_pass_reg  <= task_pass;
      stage_nl_reg    <= task_nl;
      stage_set_reg   <= task_set;
      stage_tlast_reg <= task_end;
    end
  end

  wire grant_any;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_full_reg <= 1'b0;
      hhy_count_reg  <= 3'd0;
      mu_count_reg   <= 3'd0;
      re_count_reg   <= 8'd0;
    end else begin
      if (batch_in) begin
        stage_full_reg <= 1'b1;
        hhy_count_reg  <= 3'd0;
        mu_count_reg   <= 3'd0;
        re_count_reg   <= task_end ? 8'd0 : re_count_reg + 8'd4;
      end else begin
        if (grant_any) begin
          stage_full_reg <= 1'b0;
        end
        hhy_count_reg <= hhy_next;
        mu_count_reg  <= mu_next;
      end
    end
  end

  // Lanes read the staging registers in the cycle after the grant, while a
  // new beat may already be taken. Its write lands one edge later and never
  // reaches the lanes.
  wire [`THM_SUB_LANES*`THM_SUB_CREW-1:0] load_c = {
    stage_c_reg[3], stage_c_reg[2], stage_c_reg[1], stage_c_reg[0]
  };
  wire [`THM_SUB_LANES*`THM_REW-1:0] load_mu =
      stage_pass_reg ? {stage_mu_reg[3], stage_mu_reg[2], stage_mu_reg[1], stage_mu_reg[0]} : 1024'd0;

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------
  reg turn_reg;
  reg [`THM_SUB_TAGW-1:0] tag_reg;
  wire [GROUPS-1:0] want;
  reg [GROUPS-1:0] grant;
  integer gi;

  always @(*) begin
    grant = {GROUPS{1'b0}};
    if (stage_full_reg) begin
      for (gi = GROUPS - 1; gi >= 0; gi = gi - 1) begin
        if (want[gi]) begin
          grant = {GROUPS{1'b0}};
          grant[gi] = 1'b1;
        end
      end
    end
  end

  assign grant_any = |grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg <= 1'b0;
      tag_reg  <= 6'd0;
    end else begin
      turn_reg <= !turn_reg;
      if (grant_any) begin
        tag_reg <= tag_reg + 6'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Whiten
  // --------------------------------------------------------------------------
  wire [                            GROUPS-1:0] wh_steal;
  wire [                    `THM_SUB_LANES-1:0] wh_lane;
  wire [                    `THM_SUB_LANES-1:0] wh_first;
  wire [                     `THM_WH_KINDW-1:0] wh_kind;
  wire                                          wh_pass;
  wire [        `THM_SUB_LANES*`THM_WH_OPW-1:0] wh_a;
  wire [                GROUPS*`THM_WH_OPW-1:0] wh_b;
  wire [ GROUPS*`THM_SUB_LANES*`THM_WH_OPW-1:0] wh_init;
  wire [                            GROUPS-1:0] wh_low;
  wire [ GROUPS*`THM_SUB_LANES*`THM_WH_OPW-1:0] wh_res;
  wire [GROUPS*`THM_SUB_LANES*`THM_WH_SATW-1:0] wh_satf;
  wire [GROUPS*`THM_SUB_LANES*`THM_WH_ACCW-1:0] wh_acc;

  thm_sub_whiten u_whiten (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_wset_we  (s_wset_we),
      .s_wset_set (s_wset_set),
      .s_wset_addr(s_wset_addr),
      .s_wset_data(s_wset_data),
      .m_wfree    (m_wfree),
      .s_wh_valid (s_wh_valid),
      .s_wh_ready (s_wh_ready),
      .s_wh_data  (s_wh_data),
      .s_wh_last  (s_wh_last),
      .s_wslot    (s_wslot),
      .m_wx_valid (m_wx_valid),
      .m_wx_ready (m_wx_ready),
      .m_wx_data  (m_wx_data),
      .m_wx_last  (m_wx_last),
      .m_wx_xexp  (m_wx_xexp),
      .m_wx_sat   (m_wx_sat),
      .m_wx_n0    (m_wx_n0),
      .m_wx_bexp  (m_wx_bexp),
      .m_wx_flag  (m_wx_flag),
      .op_group   (wh_steal),
      .op_lane    (wh_lane),
      .op_first   (wh_first),
      .op_kind    (wh_kind),
      .op_pass    (wh_pass),
      .op_a       (wh_a),
      .op_b       (wh_b),
      .op_init    (wh_init),
      .op_low     (wh_low),
      .res_word   (wh_res),
      .res_sat    (wh_satf),
      .res_acc    (wh_acc)
  );

  // --------------------------------------------------------------------------
  // Groups and parameter sets
  // --------------------------------------------------------------------------
  wire [                             GROUPS-1:0] fin_valid;
  wire [                  GROUPS*`THM_PSETW-1:0] fin_set;
  // Read by the bound checker alone, the store needs no read enable
  // verilator lint_off UNUSEDSIGNAL
  wire [                             GROUPS-1:0] rd_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire [                  GROUPS*`THM_PSETW-1:0] rd_set;
  wire [                  GROUPS*`THM_PARAW-1:0] rd_addr;
  wire [                   GROUPS*`THM_PARW-1:0] rd_data;
  wire [                 GROUPS*`THM_LAYERW-1:0] rd_layer;
  wire [                  GROUPS*`THM_LEXPW-1:0] rd_exp;
  wire [              GROUPS*`THM_SUB_SLOTS-1:0] x_full;
  wire [GROUPS*`THM_SUB_SLOTS*`THM_SUB_TAGW-1:0] x_tag;
  wire [     GROUPS*`THM_SUB_SLOTS*`THM_NLW-1:0] x_nl;
  wire [              GROUPS*`THM_SUB_SLOTS-1:0] x_tlast;
  wire [     GROUPS*`THM_SUB_LANES*`THM_REW-1:0] x_data;
  wire [                             GROUPS-1:0] perf_valid;
  wire [              GROUPS*`THM_SUB_LCNTW-1:0] perf_lanes;
  wire [                             GROUPS-1:0] perf_real;
  reg                                            out_slot_reg;
  reg  [                             GROUPS-1:0] x_free;

  thm_sub_par #(
      .PORTS(GROUPS),
      .SETS (SETS)
  ) u_par (
      .clk       (clk),
      .s_par_we  (s_par_we),
      .s_par_set (s_par_set),
      .s_par_addr(s_par_addr),
      .s_par_data(s_par_data),
      .rd_set    (rd_set),
      .rd_addr   (rd_addr),
      .rd_data   (rd_data),
      .rd_layer  (rd_layer),
      .rd_exp    (rd_exp),
      .task_set  (task_set),
      .task_exp  (task_exp)
  );

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      thm_sub_group #(
          .INDEX(g)
      ) u_group (
          .clk       (clk),
          .rst_n     (rst_n),
          .turn      (turn_reg),
          .want      (want[g]),
          .grant     (grant[g]),
          .bat_pass  (stage_pass_reg),
          .bat_nl    (stage_nl_reg),
          .bat_set   (stage_set_reg),
          .bat_tag   (tag_reg),
          .bat_tlast (stage_tlast_reg),
          .load_c    (load_c),
          .load_mu   (load_mu),
          .fin_valid (fin_valid[g]),
          .fin_set   (fin_set[2*g+:2]),
          .rd_valid  (rd_valid[g]),
          .rd_set    (rd_set[2*g+:2]),
          .rd_addr   (rd_addr[7*g+:7]),
          .rd_data   (rd_data[36*g+:36]),
          .rd_layer  (rd_layer[3*g+:3]),
          .rd_exp    (rd_exp[4*g+:4]),
          .x_full    (x_full[2*g+:2]),
          .x_tag     (x_tag[12*g+:12]),
          .x_nl      (x_nl[8*g+:8]),
          .x_tlast   (x_tlast[2*g+:2]),
          .x_slot    (out_slot_reg),
          .x_free    (x_free[g]),
          .x_data    (x_data[1024*g+:1024]),
          .wh_steal  (wh_steal[g]),
          .wh_lane   (wh_lane),
          .wh_first  (wh_first),
          .wh_kind   (wh_kind),
          .wh_pass   (wh_pass),
          .wh_a      (wh_a),
          .wh_b      (wh_b[36*g+:36]),
          .wh_init   (wh_init[144*g+:144]),
          .wh_low    (wh_low[g]),
          .wh_res    (wh_res[144*g+:144]),
          .wh_satf   (wh_satf[8*g+:8]),
          .wh_acc    (wh_acc[320*g+:320]),
          .perf_valid(perf_valid[g]),
          .perf_lanes(perf_lanes[3*g+:3]),
          .perf_real (perf_real[g])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Set release, in set order
  // --------------------------------------------------------------------------
  reg     [     5:0] set_count_reg[0:SETS-1];
  reg     [SETS-1:0] set_done_reg;
  reg     [     1:0] free_ptr_reg;
  reg     [     3:0] set_fin      [0:SETS-1];
  reg                release_set;
  integer            si;

  always @(*) begin
    release_set = 1'b0;
    for (si = 0; si < SETS; si = si + 1) begin
      set_fin[si] = 4'd0;
      for (gi = 0; gi < GROUPS; gi = gi + 1) begin
        if (fin_valid[gi] && fin_set[2*gi+:2] == si[1:0]) begin
          set_fin[si] = set_fin[si] + 4'd1;
        end
      end
      if (free_ptr_reg == si[1:0] && set_done_reg[si] && set_count_reg[si] == 6'd0) begin
        release_set = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (si = 0; si < SETS; si = si + 1) begin
        set_count_reg[si] <= 6'd0;
      end
      set_done_reg <= {SETS{1'b0}};
      free_ptr_reg <= 2'd0;
      m_pfree <= 1'b0;
    end else begin
      for (si = 0; si < SETS; si = si + 1) begin
        set_count_reg[si] <= set_count_reg[si] - {2'd0, set_fin[si]} +
                         ((grant_any && stage_set_reg == si[1:0]) ? 6'd1 : 6'd0);
        if (grant_any && stage_tlast_reg && stage_set_reg == si[1:0]) begin
          set_done_reg[si] <= 1'b1;
        end else if (release_set && free_ptr_reg == si[1:0]) begin
          set_done_reg[si] <= 1'b0;
        end
      end
      if (release_set) begin
        free_ptr_reg <= (free_ptr_reg == SET_LAST) ? 2'd0 : free_ptr_reg + 2'd1;
      end
      m_pfree <= release_set;
    end
  end

  // --------------------------------------------------------------------------
  // Output in tag order
  // --------------------------------------------------------------------------
  reg           out_active_reg;
  reg     [2:0] out_group_reg;
  reg     [3:0] out_nl_reg;
  reg           out_tlast_reg;
  reg     [1:0] out_beat_reg;
  reg     [5:0] head_tag_reg;
  reg     [4:0] credit_reg;
  reg           found;
  reg     [2:0] found_group;
  reg           found_slot;
  reg     [3:0] found_nl;
  reg           found_tlast;
  integer       sl;

  always @(*) begin
    found       = 1'b0;
    found_group = 3'd0;
    found_slot  = 1'b0;
    found_nl    = 4'd0;
    found_tlast = 1'b0;
    for (gi = GROUPS - 1; gi >= 0; gi = gi - 1) begin
      for (sl = 1; sl >= 0; sl = sl - 1) begin
        if (x_full[2*gi+sl] && x_tag[12*gi+6*sl+:6] == head_tag_reg) begin
          found       = 1'b1;
          found_group = gi[2:0];
          found_slot  = sl[0];
          found_nl    = x_nl[8*gi+4*sl+:4];
          found_tlast = x_tlast[2*gi+sl];
        end
      end
    end
  end

  wire x_room = !m_x_valid || m_x_ready;
  wire x_beat = out_active_reg && (credit_reg != 5'd0) && x_room;
  wire x_done = x_beat && (out_beat_reg == 2'd3);
  wire [1023:0] out_batch = x_data[1024*out_group_reg+:1024];
  wire [255:0] out_re = out_batch[256*out_beat_reg+:256];
  reg [255:0] out_mask;
  integer li;

  always @(*) begin
    for (li = 0; li < 8; li = li + 1) begin
      out_mask[32*li+:32] = (li < out_nl_reg) ? 32'hffffffff : 32'd0;
    end
  end

  always @(*) begin
    x_free = {GROUPS{1'b0}};
    x_free[out_group_reg] = x_done;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_active_reg <= 1'b0;
      out_beat_reg   <= 2'd0;
      head_tag_reg   <= 6'd0;
      credit_reg     <= 5'd0;
      m_x_valid      <= 1'b0;
    end else begin
      if (!out_active_reg && found) begin
        out_active_reg <= 1'b1;
      end else if (x_done) begin
        out_active_reg <= 1'b0;
        head_tag_reg   <= head_tag_reg + 6'd1;
      end
      if (x_beat) begin
        out_beat_reg <= out_beat_reg + 2'd1;
      end
      credit_reg <= credit_reg + (tok_send ? 5'd1 : 5'd0) - ((x_done && out_tlast_reg) ? 5'd1 : 5'd0);
      if (x_beat) begin
        m_x_valid <= 1'b1;
      end else if (m_x_ready) begin
        m_x_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!out_active_reg && found) begin
      out_group_reg <= found_group;
      out_slot_reg  <= found_slot;
      out_nl_reg    <= found_nl;
      out_tlast_reg <= found_tlast;
    end
    if (x_beat) begin
      m_x_data <= out_re & out_mask;
    end
  end

  // --------------------------------------------------------------------------
  // Activity
  // --------------------------------------------------------------------------
  reg [6:0] mul_sum;
  reg [5:0] lane_sum;

  always @(*) begin
    mul_sum  = 7'd0;
    lane_sum = 6'd0;
    for (gi = 0; gi < GROUPS; gi = gi + 1) begin
      if (perf_valid[gi]) begin
        mul_sum  = mul_sum + (perf_real[gi] ? {3'd0, perf_lanes[3*gi+:3], 1'b0} :
                                              {3'd0, perf_lanes[3*gi+:3], 1'b0} +
                                              {4'd0, perf_lanes[3*gi+:3]});
        lane_sum = lane_sum + {3'd0, perf_lanes[3*gi+:3]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_perf_mul   <= 7'd0;
      m_perf_lanes <= 6'd0;
    end else begin
      m_perf_mul   <= mul_sum;
      m_perf_lanes <= lane_sum;
    end
  end

endmodule
