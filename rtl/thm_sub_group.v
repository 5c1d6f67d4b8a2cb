// ============================================================================
// thm_sub_group.v : array B lane group, two slot programs
// ============================================================================
`include "thm_defs.vh"

module thm_sub_group #(
    parameter INDEX = 0
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    turn,
    // Dispatch
    output wire                                    want,
    input  wire                                    grant,
    input  wire                                    bat_pass,
    input  wire [                    `THM_NLW-1:0] bat_nl,
    input  wire [                  `THM_PSETW-1:0] bat_set,
    input  wire [               `THM_SUB_TAGW-1:0] bat_tag,
    input  wire                                    bat_tlast,
    input  wire [`THM_SUB_LANES*`THM_SUB_CREW-1:0] load_c,
    input  wire [     `THM_SUB_LANES*`THM_REW-1:0] load_mu,
    // Batch end, for the set counts
    output wire                                    fin_valid,
    output wire [                  `THM_PSETW-1:0] fin_set,
    // Parameter read
    output wire                                    rd_valid,
    output wire [                  `THM_PSETW-1:0] rd_set,
    output wire [                  `THM_PARAW-1:0] rd_addr,
    input  wire [                   `THM_PARW-1:0] rd_data,
    output wire [                 `THM_LAYERW-1:0] rd_layer,
    input  wire [                  `THM_LEXPW-1:0] rd_exp,
    // Finished x
    output wire [              `THM_SUB_SLOTS-1:0] x_full,
    output wire [`THM_SUB_SLOTS*`THM_SUB_TAGW-1:0] x_tag,
    output wire [     `THM_SUB_SLOTS*`THM_NLW-1:0] x_nl,
    output wire [              `THM_SUB_SLOTS-1:0] x_tlast,
    input  wire                                    x_slot,
    input  wire                                    x_free,
    output wire [     `THM_SUB_LANES*`THM_REW-1:0] x_data,
    // Whiten operation of cycle 0
    input  wire                                    wh_steal,
    input  wire [              `THM_SUB_LANES-1:0] wh_lane,
    input  wire [              `THM_SUB_LANES-1:0] wh_first,
    input  wire [               `THM_WH_KINDW-1:0] wh_kind,
    input  wire                                    wh_pass,
    input  wire [  `THM_SUB_LANES*`THM_WH_OPW-1:0] wh_a,
    input  wire [                 `THM_WH_OPW-1:0] wh_b,
    input  wire [  `THM_SUB_LANES*`THM_WH_OPW-1:0] wh_init,
    input  wire                                    wh_low,
    output wire [  `THM_SUB_LANES*`THM_WH_OPW-1:0] wh_res,
    output wire [ `THM_SUB_LANES*`THM_WH_SATW-1:0] wh_satf,
    output wire [ `THM_SUB_LANES*`THM_WH_ACCW-1:0] wh_acc,
    // Activity
    output reg                                     perf_valid,
    output reg  [              `THM_SUB_LCNTW-1:0] perf_lanes,
    output reg                                     perf_real
);

  localparam KIND_TMU = 3'd0;
  localparam KIND_FWD = 3'd1;
  localparam KIND_SCL = 3'd2;
  localparam KIND_BCK = 3'd3;
  localparam KIND_BIA = 3'd4;

  localparam KIND_WSCL = 2'd1;
  localparam KIND_WTW = 2'd3;

  localparam XS_FREE = 2'd0;
  localparam XS_FILL = 2'd1;
  localparam XS_FULL = 2'd2;

  localparam ADDR_DM = 7'd28;
  localparam ADDR_GM = 7'd36;
  localparam SH_MAX = 6'd36;
  localparam TMU_SHIFT = 6'd15;
  localparam V_SHIFT = 6'd17;

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------
  reg        active_reg                    [0:1];
  reg  [3:0] nl_reg                        [0:1];
  reg  [1:0] set_reg                       [0:1];
  reg  [5:0] tag_reg                       [0:1];
  reg        tlast_reg                     [0:1];
  reg  [2:0] kind_reg                      [0:1];
  reg  [2:0] row_reg                       [0:1];
  reg  [2:0] term_reg                      [0:1];
  reg        pend_reg                      [0:1];
  reg  [2:0] pend_idx_reg                  [0:1];
  reg        byp_reg                       [0:1];
  reg  [2:0] byp_idx_reg                   [0:1];

  reg  [1:0] xs_reg                        [0:1];
  reg  [5:0] xs_tag_reg                    [0:1];
  reg  [3:0] xs_nl_reg                     [0:1];
  reg        xs_tlast_reg                  [0:1];

  wire       cur_active = active_reg[turn];
  wire [3:0] cur_nl = nl_reg[turn];
  wire [2:0] cur_kind = kind_reg[turn];
  wire [2:0] row = row_reg[turn];
  wire [2:0] term = term_reg[turn];
  wire [2:0] nlm1 = cur_nl[2:0] - 3'd1;

  // --------------------------------------------------------------------------
  // Operation of the slot in turn
  // --------------------------------------------------------------------------
  // First word of L row n
  function [6:0] lrow;
    input [2:0] n;
    case (n)
      3'd2: lrow = 7'd1;
      3'd3: lrow = 7'd3;
      3'd4: lrow = 7'd6;
      3'd5: lrow = 7'd10;
      3'd6: lrow = 7'd15;
      3'd7: lrow = 7'd21;
      default: lrow = 7'd0;
    endcase
  endfunction

  // T row n, indexed by column
  function [6:0] trow;
    input [2:0] n;
    case (n)
      3'd0: trow = 7'd44;
      3'd1: trow = 7'd51;
      3'd2: trow = 7'd57;
      3'd3: trow = 7'd62;
      3'd4: trow = 7'd66;
      3'd5: trow = 7'd69;
      3'd6: trow = 7'd71;
      default: trow = 7'd72;
    endcase
  endfunction

  reg [6:0] op_addr;
  reg       op_conj;
  reg       op_real;
  reg       op_src_mu;
  reg [2:0] op_src;
  reg       op_reads_init;
  reg [2:0] op_init;
  reg       op_first;
  reg       op_last;
  reg       op_sub;
  reg [5:0] op_shift;
  reg       op_dest_x;
  reg [2:0] op_dest;
  reg       op_end;
  reg [2:0] nx_kind;
  reg [2:0] nx_row;
  reg [2:0] nx_term;
  reg [2:0] scl_idx;
  reg [2:0] lo;
  reg [2:0] hi;

  always @(*) begin
    op_addr       = 7'd0;
    op_conj       = 1'b0;
    op_real       = 1'b0;
    op_src_mu     = 1'b0;
    op_src        = term;
    op_reads_init = 1'b0;
    op_init       = row;
    op_first      = 1'b1;
    op_last       = 1'b1;
    op_sub        = 1'b1;
    op_shift      = 6'd12;
    op_dest_x     = 1'b0;
    op_dest       = row;
    op_end        = 1'b0;
    nx_kind       = cur_kind;
    nx_row        = row;
    nx_term       = term + 3'd1;
    lo            = (row < term) ? row : term;
    hi            = (row < term) ? term : row;
    if (cur_nl == 4'd1) begin
      scl_idx = 3'd0;
    end else if (term == 3'd0) begin
      scl_idx = nlm1 - 3'd1;
    end else if (term == 3'd1) begin
      scl_idx = nlm1;
    end else begin
      scl_idx = term - 3'd2;
    end
    case (cur_kind)
      KIND_TMU: begin
        op_addr       = trow(lo) + {4'd0, hi};
        op_conj       = (row > term);
        op_src_mu     = 1'b1;
        op_reads_init = (term == 3'd0);
        op_first      = (term == 3'd0);
        op_last       = (term == nlm1);
        op_shift      = TMU_SHIFT - {{2{rd_exp[3]}}, rd_exp};
        if (term == nlm1) begin
          nx_term = 3'd0;
          nx_row  = row + 3'd1;
          if (row == nlm1) begin
            if (cur_nl == 4'd1) begin
              nx_kind = KIND_SCL;
            end else begin
              nx_kind = KIND_FWD;
              nx_row  = 3'd1;
            end
          end
        end
      end
      KIND_FWD: begin
        op_addr       = lrow(row) + {4'd0, term};
        op_reads_init = (term == 3'd0);
        op_first      = (term == 3'd0);
        op_last       = (term == row - 3'd1);
        if (term == row - 3'd1) begin
          nx_term = 3'd0;
          nx_row  = row + 3'd1;
          if (row == nlm1) begin
            nx_kind = KIND_SCL;
          end
        end
      end
      KIND_SCL: begin
        op_addr  = ADDR_DM + {4'd0, scl_idx};
        op_real  = 1'b1;
        op_src   = scl_idx;
        op_sub   = 1'b0;
        op_shift = V_SHIFT;
        op_dest  = scl_idx;
        if (term == nlm1) begin
          if (cur_nl == 4'd1) begin
            nx_kind = KIND_BIA;
            nx_term = 3'd0;
          end else begin
            nx_kind = KIND_BCK;
            nx_row  = nlm1 - 3'd1;
            nx_term = nlm1;
          end
        end
      end
      KIND_BCK: begin
        op_addr       = lrow(term) + {4'd0, row};
        op_conj       = 1'b1;
        op_reads_init = (term == nlm1);
        op_first      = (term == nlm1);
        op_last       = (term == row + 3'd1);
        nx_term       = term - 3'd1;
        if (term == row + 3'd1) begin
          nx_term = nlm1;
          nx_row  = row - 3'd1;
          if (row == 3'd0) begin
            nx_kind = KIND_BIA;
            nx_term = 3'd0;
          end
        end
      end
      default: begin
        op_addr   = ADDR_GM + {4'd0, nlm1 - term};
        op_real   = 1'b1;
        op_src    = nlm1 - term;
        op_sub    = 1'b0;
        op_dest_x = 1'b1;
        op_dest   = nlm1 - term;
        op_end    = (term == nlm1);
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Issue decision
  // --------------------------------------------------------------------------
  // Results land five cycles after the parameter read, and a slot's turns are
  // two cycles apart. An operation that reads the result of the slot's
  // previous turn waits, and one that reads the turn before takes the bypass.
  wire src_is_val = !op_src_mu;
  wire hazard = pend_reg[turn] && ((src_is_val && op_src == pend_idx_reg[turn]) ||
                                   (op_reads_init && op_init == pend_idx_reg[turn]));
  wire byp_src = byp_reg[turn] && src_is_val && (op_src == byp_idx_reg[turn]);
  wire byp_init = byp_reg[turn] && op_reads_init && (op_init == byp_idx_reg[turn]);
  wire x_block = (cur_kind == KIND_BIA) && (term == 3'd0) && (xs_reg[turn] != XS_FREE);
  // A Whiten operation takes the turn, and the slot passes over it as it
  // does on a hazard.
  wire issue = cur_active && !hazard && !x_block && !wh_steal;

  assign want      = !cur_active || (issue && op_end);
  assign fin_valid = issue && op_end;
  assign fin_set   = set_reg[turn];
  assign rd_valid  = issue;
  assign rd_set    = set_reg[turn];
  assign rd_addr   = op_addr;
  assign rd_layer  = row;

  // --------------------------------------------------------------------------
  // Slot state update
  // --------------------------------------------------------------------------
  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < 2; s = s + 1) begin
        active_reg[s] <= 1'b0;
        pend_reg[s]   <= 1'b0;
        byp_reg[s]    <= 1'b0;
      end
    end else begin
      pend_reg[turn] <= issue && op_last && !op_dest_x;
      byp_reg[turn]  <= pend_reg[turn];
      if (grant) begin
        active_reg[turn] <= 1'b1;
      end else if (issue && op_end) begin
        active_reg[turn] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    pend_idx_reg[turn] <= op_dest;
    byp_idx_reg[turn]  <= pend_idx_reg[turn];
    if (grant) begin
      nl_reg[turn]    <= bat_nl;
      set_reg[turn]   <= bat_set;
      tag_reg[turn]   <= bat_tag;
      tlast_reg[turn] <= bat_tlast;
      row_reg[turn]   <= bat_pass ? 3'd0 : 3'd1;
      term_reg[turn]  <= 3'd0;
      if (bat_pass) begin
        kind_reg[turn] <= KIND_TMU;
      end else if (bat_nl == 4'd1) begin
        kind_reg[turn] <= KIND_SCL;
      end else begin
        kind_reg[turn] <= KIND_FWD;
      end
    end else if (issue) begin
      kind_reg[turn] <= nx_kind;
      row_reg[turn]  <= nx_row;
      term_reg[turn] <= nx_term;
    end
  end

  // --------------------------------------------------------------------------
  // x words of each slot
  // --------------------------------------------------------------------------
  // The last x word lands six cycles after its parameter read
  reg     [5:0] done_valid_reg;
  reg           done_slot_reg  [0:5];
  integer       d;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 6'd0;
    end else begin
      done_valid_reg <= {done_valid_reg[4:0], issue && op_end};
    end
  end

  always @(posedge clk) begin
    done_slot_reg[0] <= turn;
    for (d = 1; d < 6; d = d + 1) begin
      done_slot_reg[d] <= done_slot_reg[d-1];
    end
  end

  wire x_start = issue && (cur_kind == KIND_BIA) && (term == 3'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < 2; s = s + 1) begin
        xs_reg[s] <= XS_FREE;
      end
    end else begin
      if (x_start) begin
        xs_reg[turn] <= XS_FILL;
      end
      if (done_valid_reg[5]) begin
        xs_reg[done_slot_reg[5]] <= XS_FULL;
      end
      if (x_free) begin
        xs_reg[x_slot] <= XS_FREE;
      end
    end
  end

  always @(posedge clk) begin
    if (x_start) begin
      xs_tag_reg[turn]   <= tag_reg[turn];
      xs_nl_reg[turn]    <= cur_nl;
      xs_tlast_reg[turn] <= tlast_reg[turn];
    end
  end

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_xs
      assign x_full[g]     = (xs_reg[g] == XS_FULL);
      assign x_tag[6*g+:6] = xs_tag_reg[g];
      assign x_nl[4*g+:4]  = xs_nl_reg[g];
      assign x_tlast[g]    = xs_tlast_reg[g];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Issue registers, shared by the four lanes
  // --------------------------------------------------------------------------
  reg                                  iss_valid_reg;
  reg                                  iss_slot_reg;
  reg [                `THM_PARHW-1:0] iss_a_re_reg;
  reg [                `THM_PARHW-1:0] iss_a_im_reg;
  reg                                  iss_conj_reg;
  reg                                  iss_src_mu_reg;
  reg [               `THM_LAYERW-1:0] iss_src_reg;
  reg [               `THM_LAYERW-1:0] iss_init_reg;
  reg [              `THM_SUB_OPW-1:0] iss_kind_reg;
  reg                                  iss_first_reg;
  reg                                  iss_last_reg;
  reg                                  iss_sub_reg;
  reg                                  iss_high_reg;
  reg [           `THM_SUB_SHIFTW-1:0] iss_shift_reg;
  reg                                  iss_dest_x_reg;
  reg [               `THM_LAYERW-1:0] iss_dest_reg;
  reg                                  iss_byp_src_reg;
  reg                                  iss_byp_init_reg;
  reg                                  load_valid_reg;
  reg                                  load_slot_reg;
  reg                                  iss_wh_reg;
  reg [             `THM_WH_KINDW-1:0] iss_wkind_reg;
  reg [            `THM_SUB_LANES-1:0] iss_wfirst_reg;
  reg [`THM_SUB_LANES*`THM_WH_OPW-1:0] iss_wa_reg;
  reg [               `THM_WH_OPW-1:0] iss_wb_reg;
  reg [`THM_SUB_LANES*`THM_WH_OPW-1:0] iss_winit_reg;
  reg                                  iss_wlow_reg;

  // Lanes of a Gram row below its diagonal do no useful work
  localparam [8:0] ROWS_WIDE = (9'd1 << (INDEX + 1)) - 9'd1;
  localparam [7:0] GROUP_ROWS = ROWS_WIDE[7:0];

  reg [`THM_SUB_LANES-1:0] wh_use;
  reg [`THM_SUB_LCNTW-1:0] wh_count;

  always @(*) begin
    wh_use   = wh_lane;
    wh_count = 3'd0;
    for (s = 0; s < 4; s = s + 1) begin
      if (wh_kind == KIND_WTW && !GROUP_ROWS[{wh_pass, s[1:0]}]) begin
        wh_use[s] = 1'b0;
      end
      wh_count = wh_count + {2'd0, wh_use[s]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      iss_valid_reg  <= 1'b0;
      load_valid_reg <= 1'b0;
      perf_valid     <= 1'b0;
      iss_wh_reg     <= 1'b0;
    end else begin
      iss_valid_reg  <= issue;
      load_valid_reg <= grant;
      perf_valid     <= issue || (wh_steal && wh_use != 4'd0);
      iss_wh_reg     <= wh_steal;
    end
  end

  always @(posedge clk) begin
    perf_lanes     <= wh_steal ? wh_count : 3'd4;
    iss_wkind_reg  <= wh_kind;
    iss_wfirst_reg <= wh_first;
    iss_wb_reg     <= wh_b;
    iss_winit_reg  <= wh_init;
    iss_wlow_reg   <= wh_low;
    for (s = 0; s < 4; s = s + 1) begin
      iss_wa_reg[36*s+:36] <= (wh_steal && wh_use[s]) ? wh_a[36*s+:36] : 36'd0;
    end
  end

  always @(posedge clk) begin
    iss_slot_reg   <= turn;
    iss_a_re_reg   <= issue ? rd_data[17:0] : 18'd0;
    iss_a_im_reg   <= (issue && !op_real) ? rd_data[35:18] : 18'd0;
    iss_conj_reg   <= op_conj;
    iss_src_mu_reg <= op_src_mu;
    iss_src_reg    <= op_src;
    iss_init_reg   <= op_init;
    iss_kind_reg   <= cur_kind;
    iss_first_reg  <= op_first;
    iss_last_reg   <= op_last;
    iss_sub_reg    <= op_sub;
    iss_high_reg   <= rd_data[17];
    if (cur_kind == KIND_BIA) begin
      iss_shift_reg <= (rd_data[23:18] > SH_MAX) ? SH_MAX : rd_data[23:18];
    end else begin
      iss_shift_reg <= op_shift;
    end
    iss_dest_x_reg   <= op_dest_x;
    iss_dest_reg     <= op_dest;
    iss_byp_src_reg  <= byp_src;
    iss_byp_init_reg <= byp_init;
    load_slot_reg    <= turn;
    perf_real        <= wh_steal ? (wh_kind == KIND_WSCL) : op_real;
  end

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_lane
      thm_sub_lane u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .iss_valid   (iss_valid_reg),
          .iss_slot    (iss_slot_reg),
          .iss_a_re    (iss_a_re_reg),
          .iss_a_im    (iss_a_im_reg),
          .iss_conj    (iss_conj_reg),
          .iss_src_mu  (iss_src_mu_reg),
          .iss_src     (iss_src_reg),
          .iss_init    (iss_init_reg),
          .iss_kind    (iss_kind_reg),
          .iss_first   (iss_first_reg),
          .iss_last    (iss_last_reg),
          .iss_sub     (iss_sub_reg),
          .iss_high    (iss_high_reg),
          .iss_shift   (iss_shift_reg),
          .iss_dest_x  (iss_dest_x_reg),
          .iss_dest    (iss_dest_reg),
          .iss_byp_src (iss_byp_src_reg),
          .iss_byp_init(iss_byp_init_reg),
          .load_valid  (load_valid_reg),
          .load_slot   (load_slot_reg),
          .load_c      (load_c[288*g+:288]),
          .load_mu     (load_mu[256*g+:256]),
          .x_slot      (x_slot),
          .x_data      (x_data[256*g+:256]),
          .iss_wh      (iss_wh_reg),
          .iss_wkind   (iss_wkind_reg),
          .iss_wfirst  (iss_wfirst_reg[g]),
          .iss_wa      (iss_wa_reg[36*g+:36]),
          .iss_wb      (iss_wb_reg),
          .iss_winit   (iss_winit_reg[36*g+:36]),
          .iss_wlow    (iss_wlow_reg),
          .wh_res      (wh_res[36*g+:36]),
          .wh_satf     (wh_satf[2*g+:2]),
          .wh_acc      (wh_acc[80*g+:80])
      );
    end
  endgenerate

endmodule
