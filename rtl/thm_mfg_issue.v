// ============================================================================
// thm_mfg_issue.v : array A issue, tag pipeline and lanes
// ============================================================================
`include "thm_defs.vh"

module thm_mfg_issue #(
    parameter AW       = 37,
    parameter TAGW     = 13,
    parameter RE_DEPTH = 8
) (
    input  wire                               clk,
    input  wire                               rst_n,
    // Task at the array
    input  wire [         `THM_MFG_TASKW-1:0] arr_idx,
    input  wire [            `THM_LAYERW-1:0] arr_last,
    input  wire                               arr_fb,
    input  wire                               arr_irc,
    input  wire [              `THM_NREW-1:0] arr_nre,
    input  wire                               arr_loaded,
    input  wire                               arr_prec,
    input  wire                               arr_rsc_ok,
    input  wire [              `THM_RSCW-1:0] arr_rsc,
    input  wire                               gram_ok,
    input  wire                               whiten_ok,
    // Samples and the room of the RE buffer
    input  wire                               s_y_valid,
    output wire                               s_y_ready,
    input  wire [                `THM_DW-1:0] s_y_data,
    input  wire [        `THM_MFG_REOCCW-1:0] re_occ,
    input  wire [        `THM_MFG_REOCCW-1:0] re_inflight,
    // Channel bank of the task
    input  wire [`THM_NL*`THM_NR*`THM_CW-1:0] h_bank,
    // Task steps
    output wire                               task_done,
    output wire                               skip,
    output wire                               gram_start,
    output wire                               re_start,
    // Right-hand sides of a precoder task
    output wire                               rhs_push,
    output wire [               `THM_REW-1:0] rhs_word,
    output wire [         `THM_MFG_TASKW-1:0] rhs_task,
    output wire                               rhs_last,
    // Stage tags and lane results
    output wire [                   TAGW-1:0] tag6,
    output wire [                   TAGW-1:0] tag7,
    output wire [                   TAGW-1:0] tag8,
    output wire [                   TAGW-1:0] tag10,
    output wire [                   TAGW-1:0] tag11,
    output wire [                   TAGW-1:0] tag13,
    output wire [     `THM_MFG_GROUPS*AW-1:0] acc_re,
    output wire [     `THM_MFG_GROUPS*AW-1:0] comb_re,
    output wire [     `THM_MFG_GROUPS*AW-1:0] comb_im,
    // Performance
    output wire [          `THM_MFG_MULW-1:0] m_perf_mul,
    output wire [         `THM_MFG_BUSYW-1:0] m_perf_lanes
);

  localparam [2:0] ROUND_DIAG = 3'd0;
  localparam [2:0] ROUND_HALF = 3'd1;
  localparam [2:0] ROUND_R1 = 3'd2;
  localparam [2:0] ROUND_R2 = 3'd3;
  localparam [2:0] ROUND_R3 = 3'd4;
  localparam [2:0] ROUND_END = 3'd7;

  // Tag fields
  localparam T_VALID = 0;
  localparam T_FILT = 1;
  localparam T_FINAL = 7;
  localparam T_ROUND = 2;
  localparam T_CYC = 5;

  integer stage;
  integer group;

  // Table instances leave their unused outputs open
  // verilator lint_off PINCONNECTEMPTY

  // ==========================================================================
  // Issue
  // ==========================================================================
  reg filt_reg;
  reg [`THM_MFG_ROUNDW-1:0] round_reg;
  reg [`THM_MFG_QUARTERW-1:0] cyc_reg;
  reg [7:0] re_reg;
  reg rhs_reg;
  reg [`THM_MFG_ANTW-1:0] antenna_reg;

  // RE buffer room, pipeline included
  wire [4:0] re_claim = {1'b0, re_occ} + {1'b0, re_inflight};
  wire y_ok = s_y_valid && (re_claim < RE_DEPTH);

  // An IRC first-pass task starts in Filter, and an IRC feedback task
  // leaves the array without an operation.
  wire at_bound = !filt_reg && !rhs_reg && (round_reg == ROUND_DIAG) && (cyc_reg == 2'd0);
  wire filt_now = filt_reg || (at_bound && arr_irc && !arr_fb && whiten_ok);
  wire gram_now = !filt_now && !rhs_reg;
  assign skip = at_bound && arr_irc && arr_fb && arr_loaded;
  wire gram_wait = at_bound && (arr_irc ? !filt_now : !gram_ok);
  wire filt_wait = filt_now && (cyc_reg == 2'd0) && !y_ok;

  // A precoder task writes its right-hand sides one RE a cycle once its
  // scale is known. They skip the lanes, so the first waits until every
  // RE of the task before has reached the buffer.
  wire rhs_room = (re_claim < RE_DEPTH) && ((antenna_reg != {`THM_MFG_ANTW{1'b0}}) || (re_inflight == 0));
  wire rhs_wait = rhs_reg && !(arr_rsc_ok && rhs_room);
  wire go = !gram_wait && !filt_wait && !rhs_wait;
  wire iss_go = go && !rhs_reg;

  // A round runs when one of its entries lies inside the task's layers.
  function [2:0] next_round;
    input [2:0] round;
    input [2:0] last;
    begin
      case (round)
        ROUND_DIAG: next_round = (last >= 3'd1) ? ROUND_HALF : ROUND_END;
        ROUND_HALF: next_round = (last >= 3'd2) ? ROUND_R1 : ROUND_END;
        ROUND_R1:   next_round = (last >= 3'd4) ? ROUND_R2 : ROUND_END;
        ROUND_R2:   next_round = (last >= 3'd6) ? ROUND_R3 : ROUND_END;
        default:    next_round = ROUND_END;
      endcase
    end
  endfunction

  wire [2:0] round_after = next_round(round_reg, arr_last);
  wire round_end = (round_reg == ROUND_HALF) ? (cyc_reg == 2'd1) : (cyc_reg == 2'd3);
  wire gram_end = gram_now && round_end && (round_after == ROUND_END);
  wire re_end = filt_now && (cyc_reg == 2'd3);
  wire rhs_end = rhs_reg && (antenna_reg == {`THM_MFG_ANTW{1'b1}});
  wire       task_end = filt_now ? (re_end && (re_reg == arr_nre - 8'd1)) :
                        (rhs_reg ? rhs_end : (gram_end && arr_fb));
  wire rhs_issue = go && rhs_reg;
  assign re_start = (go && filt_now && (cyc_reg == 2'd0)) || rhs_issue;

  always @(posedge clk) begin
    if (!rst_n) begin
      filt_reg    <= 1'b0;
      rhs_reg     <= 1'b0;
      antenna_reg <= {`THM_MFG_ANTW{1'b0}};
      round_reg   <= ROUND_DIAG;
      cyc_reg     <= 2'd0;
      re_reg      <= 8'd0;
    end else if (go) begin
      cyc_reg  <= cyc_reg + 2'd1;
      filt_reg <= filt_now;
      if (task_end) begin
        filt_reg    <= 1'b0;
        rhs_reg     <= 1'b0;
        antenna_reg <= {`THM_MFG_ANTW{1'b0}};
        round_reg   <= ROUND_DIAG;
        cyc_reg     <= 2'd0;
        re_reg      <= 8'd0;
      end else if (gram_end) begin
        filt_reg <= !arr_prec;
        rhs_reg  <= arr_prec;
        cyc_reg  <= 2'd0;
      end else if (rhs_reg) begin
        antenna_reg <= antenna_reg + {{(`THM_MFG_ANTW - 1) {1'b0}}, 1'b1};
        cyc_reg     <= 2'd0;
      end else if (!filt_now && round_end) begin
        round_reg <= round_after;
        cyc_reg   <= 2'd0;
      end else if (re_end) begin
        re_reg <= re_reg + 8'd1;
      end
    end
  end

  // Gram start and task end
  assign gram_start = go && !filt_now && at_bound;
  assign task_done  = go && task_end;

  // Operand control
  wire [`THM_MFG_GROUPS*`THM_LAYERW-1:0] iss_colb;
  wire [`THM_MFG_GROUPS-1:0] iss_active;
  wire [7:0] iss_layer;
  wire [`THM_MFG_GROUPS-1:0] lane_valid;

  thm_mfg_sched u_sched_issue (
      .s_round     (round_reg),
      .s_last_layer(arr_last),
      .m_colb      (iss_colb),
      .m_rev       (),
      .m_active    (iss_active),
      .m_slot_valid(),
      .m_slot_index()
  );

  assign iss_layer  = 8'hFF >> (~arr_last);

  assign lane_valid = {8{iss_go}} & (filt_now ? iss_layer : iss_active);
  assign s_y_ready  = go && re_end;

  wire [`THM_MFG_QUARTERW-1:0] quarter_even = rhs_reg ? antenna_reg[`THM_MFG_ANTW-1-:`THM_MFG_QUARTERW] : cyc_reg;
  wire [`THM_MFG_QUARTERW-1:0] quarter_odd = (!filt_now && (round_reg == ROUND_HALF)) ? cyc_reg + 2'd2 : cyc_reg;
  wire [TAGW-1:0] iss_tag = {
    go && at_bound && filt_now,
    arr_idx,
    go && task_end && filt_now,
    go && gram_end,
    iss_go && (filt_now ? re_end : round_end),
    cyc_reg,
    round_reg,
    filt_now,
    iss_go
  };

  // ==========================================================================
  // Tag pipeline
  // ==========================================================================
  reg [TAGW-1:0] tag_reg[1:13];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (stage = 1; stage <= 13; stage = stage + 1) begin
        tag_reg[stage] <= {TAGW{1'b0}};
      end
    end else begin
      tag_reg[1] <= iss_tag;
      for (stage = 2; stage <= 13; stage = stage + 1) begin
        tag_reg[stage] <= tag_reg[stage-1];
      end
    end
  end

  assign tag6  = tag_reg[6];
  assign tag7  = tag_reg[7];
  assign tag8  = tag_reg[8];
  assign tag10 = tag_reg[10];
  assign tag11 = tag_reg[11];
  assign tag13 = tag_reg[13];

  // ==========================================================================
  // Lanes
  // ==========================================================================
  wire [`THM_LANES-1:0] lane_busy;
  wire [`THM_MFG_GROUPS-1:0] comb_rev;
  wire [`THM_NL*`THM_NR*`THM_CW/4-1:0] row;

  thm_mfg_sched u_sched_comb (
      .s_round     (tag_reg[5][T_ROUND+:3]),
      .s_last_layer(3'd7),
      .m_colb      (),
      .m_rev       (comb_rev),
      .m_active    (),
      .m_slot_valid(),
      .m_slot_index()
  );

  // Accumulate and combine controls, one cycle ahead
  reg                       acc_first_reg;
  reg                       comb_en_reg;
  reg                       comb_half_reg;
  reg [`THM_MFG_GROUPS-1:0] comb_rev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      comb_en_reg <= 1'b0;
    end else begin
      comb_en_reg <= tag_reg[5][T_VALID] && tag_reg[5][T_FINAL];
    end
  end

  always @(posedge clk) begin
    acc_first_reg <= (tag_reg[4][T_CYC+:2] == 2'd0);
    comb_half_reg <= !tag_reg[5][T_FILT] && (tag_reg[5][T_ROUND+:3] == ROUND_HALF);
    comb_rev_reg  <= tag_reg[5][T_FILT] ? 8'd0 : comb_rev;
  end

  thm_mfg_array #(
      .AW(AW)
  ) u_array (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_h           (h_bank),
      .s_y           (s_y_data),
      .s_valid       (lane_valid),
      .s_filter      (filt_now),
      .s_quarter_even(quarter_even),
      .s_quarter_odd (quarter_odd),
      .s_colb        (iss_colb),
      .acc_first     (acc_first_reg),
      .comb_en       (comb_en_reg),
      .comb_half     (comb_half_reg),
      .comb_rev      (comb_rev_reg),
      .m_busy        (lane_busy),
      .m_acc_re      (acc_re),
      .m_comb_re     (comb_re),
      .m_comb_im     (comb_im),
      .m_row         (row)
  );

  // ==========================================================================
  // Right-hand sides
  // ==========================================================================
  thm_mfg_rhs u_rhs (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rhs_issue),
      .s_lane (antenna_reg[`THM_MFG_QUARTERW-1:0]),
      .s_row  (row),
      .s_rsc  (arr_rsc),
      .s_last (arr_last),
      .s_task (arr_idx),
      .s_end  (rhs_end),
      .m_valid(rhs_push),
      .m_word (rhs_word),
      .m_task (rhs_task),
      .m_end  (rhs_last)
  );

  // ==========================================================================
  // Performance
  // ==========================================================================
  reg [5:0] perf_lanes_reg;
  reg [7:0] perf_mul_reg;
  reg [3:0] busy_groups;

  always @(*) begin
    busy_groups = 4'd0;
    for (group = 0; group < 8; group = group + 1) begin
      busy_groups = busy_groups + {3'd0, lane_busy[4*group]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      perf_lanes_reg <= 6'd0;
      perf_mul_reg   <= 8'd0;
    end else begin
      perf_lanes_reg <= {busy_groups, 2'b00};
      perf_mul_reg   <= {1'b0, busy_groups, 3'b000} + {2'b00, busy_groups, 2'b00};
    end
  end

  assign m_perf_lanes = perf_lanes_reg;
  assign m_perf_mul   = perf_mul_reg;

  // verilator lint_on PINCONNECTEMPTY

endmodule
