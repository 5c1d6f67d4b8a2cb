// ============================================================================
// thm_sub_whiten.v : array B Whiten program and task admission
// ============================================================================
`include "thm_defs.vh"

module thm_sub_whiten (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Whitening set writes from the LDL unit
    input  wire                                   s_wset_we,
    input  wire [               `THM_WSET_IW-1:0] s_wset_set,
    input  wire [               `THM_WSET_AW-1:0] s_wset_addr,
    input  wire [               `THM_WSET_DW-1:0] s_wset_data,
    output reg                                    m_wfree,
    // H columns from array A's loader
    input  wire                                   s_wh_valid,
    output wire                                   s_wh_ready,
    input  wire [                 `THM_HCOLW-1:0] s_wh_data,
    input  wire                                   s_wh_last,
    input  wire                                   s_wslot,
    // X~ and T~_w to array A
    output wire                                   m_wx_valid,
    input  wire                                   m_wx_ready,
    output wire [                 `THM_HCOLW-1:0] m_wx_data,
    output wire                                   m_wx_last,
    output wire [                 `THM_XEXPW-1:0] m_wx_xexp,
    output wire [                 `THM_XSATW-1:0] m_wx_sat,
    output wire [                    `THM_TW-1:0] m_wx_n0,
    output wire [                 `THM_BEXPW-1:0] m_wx_bexp,
    output wire                                   m_wx_flag,
    // Operation of cycle 0 to the groups
    output wire [            `THM_SUB_GROUPS-1:0] op_group,
    output wire [             `THM_SUB_LANES-1:0] op_lane,
    output wire [             `THM_SUB_LANES-1:0] op_first,
    output wire [              `THM_WH_KINDW-1:0] op_kind,
    output wire                                   op_pass,
    output wire [ `THM_SUB_LANES*`THM_WH_OPW-1:0] op_a,
    output wire [`THM_SUB_GROUPS*`THM_WH_OPW-1:0] op_b,
    output wire [     `THM_LANES*`THM_WH_OPW-1:0] op_init,
    output wire [            `THM_SUB_GROUPS-1:0] op_low,
    // Results of cycle 5 from the lanes, lane l of group g at 4 g + l
    input  wire [     `THM_LANES*`THM_WH_OPW-1:0] res_word,
    input  wire [    `THM_LANES*`THM_WH_SATW-1:0] res_sat,
    input  wire [    `THM_LANES*`THM_WH_ACCW-1:0] res_acc
);

  localparam KIND_FWD = 2'd0;
  localparam KIND_SCL = 2'd1;
  localparam KIND_BCK = 2'd2;
  localparam KIND_TW = 2'd3;

  localparam PH_IDLE = 3'd0;
  localparam PH_FWD = 3'd1;
  localparam PH_SCL = 3'd2;
  localparam PH_BCK = 3'd3;
  localparam PH_TW = 3'd4;
  localparam PH_DRAIN = 3'd5;
  localparam PH_NORM = 3'd6;
  localparam PH_OUT = 3'd7;

  // --------------------------------------------------------------------------
  // Whitening sets
  // --------------------------------------------------------------------------
  wire [ 3:0] bank_we;
  wire [ 6:0] bank_waddr;
  reg  [ 3:0] rd_en;
  reg  [ 6:0] rd_addr         [0:3];
  wire [35:0] rd_data         [0:3];
  wire        set_ready;
  wire [ 5:0] set_kx;
  wire [ 3:0] set_xsh;
  wire        set_flag;
  reg         use_set_reg;
  reg         cur_set_reg;
  reg  [ 5:0] cur_kx_reg;
  reg  [ 4:0] cur_xsh_reg;
  reg         cur_flag_reg;
  reg  [ 3:0] cur_nl_reg;
  reg         release_set_reg;

  thm_sub_whiten_sets u_sets (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_wset_we    (s_wset_we),
      .s_wset_set   (s_wset_set),
      .s_wset_addr  (s_wset_addr),
      .s_wset_data  (s_wset_data),
      .bank_we      (bank_we),
      .bank_waddr   (bank_waddr),
      .next_set     (use_set_reg),
      .next_ready   (set_ready),
      .next_kx      (set_kx),
      .next_xsh     (set_xsh),
      .next_flag    (set_flag),
      .release_set  (release_set_reg),
      .release_index(cur_set_reg)
  );

  // The banks are placed here, not in thm_sub_whiten_sets, to keep their
  // instance names. The equivalence check pairs macros by name.
  genvar b;
  generate
    for (b = 0; b < 4; b = b + 1) begin : g_bank
      thm_ram_1r1w #(
          .DEPTH(128),
          .WIDTH(36),
          .ADDRW(7)
      ) u_bank (
          .clk  (clk),
          .we   (bank_we[b]),
          .waddr(bank_waddr),
          .wdata(s_wset_data),
          .re   (rd_en[b]),
          .raddr(rd_addr[b]),
          .rdata(rd_data[b])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // H buffer and task slots
  // --------------------------------------------------------------------------
  reg [ `THM_HCOLW-1:0] h_col_reg     [0:7];
  reg [`THM_WH_HSW-1:0] h_exp_reg     [0:7];
  reg [            2:0] h_count_reg;
  reg                   h_full_reg;
  reg [            3:0] h_nl_reg;
  reg [            1:0] slots_reg;
  reg                   h_release_reg;
  reg                   start;

  assign s_wh_ready = !h_full_reg;

  wire h_take = s_wh_valid && s_wh_ready;

  // Column exponent hs = 11 - msb(max(P, 1)) from the OR of the magnitudes,
  // whose msb is that of the peak P. A peak at bit 12 keeps hs = 0, and
  // peaks at bits 13 to 15 give -2 to -4. Only the left shift of hs >= 0 is
  // applied here. A column with hs < 0 is stored as it came, and Whiten
  // scales it when it loads the X store and forms the forward rows.
  localparam PEAK_BIT = 11;
  localparam [3:0] PEAK_EXP = 4'd11;

  reg     [           16:0] magnitude;
  reg     [           16:0] peak_bits;
  reg     [            3:0] col_shift;
  reg     [`THM_WH_HSW-1:0] col_exp;
  reg     [ `THM_HCOLW-1:0] col_shifted;
  integer                   m;

  always @(*) begin
    peak_bits = 17'd0;
    for (m = 0; m < 2 * `THM_NR; m = m + 1) begin
      magnitude = s_wh_data[16*m+15] ? 17'd0 - {1'b1, s_wh_data[16*m+:16]} :
                                       {1'b0, s_wh_data[16*m+:16]};
      peak_bits = peak_bits | magnitude;
    end
    col_shift = PEAK_EXP;
    for (m = 0; m <= PEAK_BIT; m = m + 1) begin
      if (peak_bits[m]) begin
        col_shift = PEAK_EXP - m[3:0];
      end
    end
    if (|peak_bits[16:PEAK_BIT+1]) begin
      col_shift = 4'd0;
    end
    if (|peak_bits[16:15]) begin
      col_exp = -5'sd4;
    end else if (peak_bits[14]) begin
      col_exp = -5'sd3;
    end else if (peak_bits[13]) begin
      col_exp = -5'sd2;
    end else begin
      col_exp = {1'b0, col_shift};
    end
    // The peak lands below bit 12, so every shifted component keeps 16 bits
    for (m = 0; m < 2 * `THM_NR; m = m + 1) begin
      col_shifted[16*m+:16] = s_wh_data[16*m+:16] << col_shift;
    end
  end

  always @(posedge clk) begin
    if (h_take) begin
      h_col_reg[h_count_reg] <= col_shifted;
      h_exp_reg[h_count_reg] <= col_exp;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      h_count_reg <= 3'd0;
      h_full_reg  <= 1'b0;
      h_nl_reg    <= 4'd0;
      slots_reg   <= 2'd0;
    end else begin
      if (h_take) begin
        h_count_reg <= s_wh_last ? 3'd0 : h_count_reg + 3'd1;
        if (s_wh_last) begin
          h_full_reg <= 1'b1;
          h_nl_reg   <= {1'b0, h_count_reg} + 4'd1;
        end
      end else if (h_release_reg) begin
        h_full_reg <= 1'b0;
      end
      slots_reg <= slots_reg + (s_wslot ? 2'd1 : 2'd0) - (start ? 2'd1 : 2'd0);
    end
  end

  // --------------------------------------------------------------------------
  // Program state
  // --------------------------------------------------------------------------
  integer        l;
  integer        k;

  reg     [ 2:0] phase_reg;
  reg     [ 3:0] blk_reg;
  reg     [ 3:0] term_reg;
  reg     [15:0] pend_reg  [0:4];
  wire           t_active;

  // Four lanes of the operation at the decision cycle
  reg            dec_valid;
  reg     [ 1:0] dec_kind;
  reg     [ 3:0] dec_lane;
  reg     [ 3:0] dec_first;
  reg     [ 3:0] dec_last;
  reg     [ 3:0] dec_row   [0:3];
  reg     [ 3:0] dec_brow;
  reg     [15:0] dec_reads;
  reg     [15:0] dec_dest;
  reg     [ 1:0] dec_rot;
  reg            dec_end;
  reg     [ 4:0] lane_row;
  reg     [ 3:0] low_term;
  reg     [ 3:0] bank_row;
  reg     [ 1:0] bank_lane;

  always @(*) begin
    dec_valid = 1'b0;
    dec_kind  = KIND_FWD;
    dec_lane  = 4'd0;
    dec_first = 4'd0;
    dec_last  = 4'd0;
    dec_brow  = term_reg;
    dec_reads = 16'd0;
    dec_dest  = 16'd0;
    dec_rot   = 2'd0;
    dec_end   = 1'b0;
    low_term  = 4'd0;
    lane_row  = 5'd0;
    for (l = 0; l < 4; l = l + 1) begin
      dec_row[l] = 4'd0;
    end
    case (phase_reg)
      PH_FWD: begin
        dec_valid = 1'b1;
        dec_kind  = KIND_FWD;
        dec_rot   = blk_reg[1:0] + term_reg[1:0];
        dec_reads = 16'd1 << term_reg;
        for (l = 0; l < 4; l = l + 1) begin
          lane_row   = {1'b0, blk_reg} + l[4:0];
          dec_row[l] = lane_row[3:0];
          if (!lane_row[4] && {1'b0, term_reg} < lane_row) begin
            dec_lane[l]  = 1'b1;
            dec_first[l] = (term_reg == 4'd0);
            dec_last[l]  = ({1'b0, term_reg} + 5'd1 == lane_row);
          end
          if (dec_last[l]) begin
            dec_dest = dec_dest | (16'd1 << lane_row[3:0]);
          end
        end
        dec_end = (blk_reg == 4'd13) ? (term_reg == 4'd14) : (term_reg == blk_reg + 4'd2);
      end
      PH_SCL: begin
        dec_valid = 1'b1;
        dec_kind  = KIND_SCL;
        dec_lane  = 4'hf;
        dec_first = 4'hf;
        dec_last  = 4'hf;
        dec_reads = 16'hf << {blk_reg[1:0], 2'b00};
        dec_dest  = dec_reads;
        for (l = 0; l < 4; l = l + 1) begin
          dec_row[l] = {blk_reg[1:0], l[1:0]};
        end
        dec_end = (blk_reg == 4'd3);
      end
      PH_BCK: begin
        dec_valid = 1'b1;
        dec_kind  = KIND_BCK;
        dec_rot   = blk_reg[1:0] + term_reg[1:0];
        dec_reads = 16'd1 << term_reg;
        for (l = 0; l < 4; l = l + 1) begin
          lane_row   = {1'b0, blk_reg} - l[4:0];
          dec_row[l] = lane_row[3:0];
          if (!lane_row[4] && {1'b0, term_reg} > lane_row) begin
            dec_lane[l]  = 1'b1;
            dec_first[l] = (term_reg == 4'd15);
            dec_last[l]  = (lane_row + 5'd1 == {1'b0, term_reg});
          end
          if (dec_first[l]) begin
            dec_reads = dec_reads | (16'd1 << lane_row[3:0]);
          end
          if (dec_last[l]) begin
            dec_dest = dec_dest | (16'd1 << lane_row[3:0]);
          end
        end
        low_term = (blk_reg == 4'd2) ? 4'd1 : blk_reg - 4'd2;
        dec_end  = (term_reg == low_term);
      end
      PH_TW: begin
        dec_valid = !t_active;
        dec_kind  = KIND_TW;
        dec_first = (term_reg == 4'd0) ? 4'hf : 4'd0;
        dec_last  = (term_reg == 4'd15) ? 4'hf : 4'd0;
        dec_reads = 16'd1 << term_reg;
        for (l = 0; l < 4; l = l + 1) begin
          dec_lane[l] = ({1'b0, blk_reg[0], l[1:0]} < cur_nl_reg);
        end
        dec_end = (term_reg == 4'd15);
      end
      default: ;
    endcase
  end

  wire [15:0] pending = pend_reg[0] | pend_reg[1] | pend_reg[2] | pend_reg[3] | pend_reg[4];
  wire        issue = dec_valid && !(|(dec_reads & pending));

  // Bank reads of the decision cycle
  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      rd_en[k]   = issue;
      bank_row   = 4'd0;
      bank_lane  = 2'd0;
      rd_addr[k] = 7'd0;
      case (dec_kind)
        KIND_FWD: begin
          bank_lane  = k[1:0] - dec_rot;
          bank_row   = blk_reg + {2'd0, bank_lane};
          rd_addr[k] = {cur_set_reg, bank_row, term_reg[3:2]};
        end
        KIND_BCK: begin
          bank_lane  = dec_rot - k[1:0];
          bank_row   = blk_reg - {2'd0, bank_lane};
          rd_addr[k] = {cur_set_reg, term_reg, bank_row[3:2]};
        end
        KIND_SCL: begin
          rd_addr[k] = {cur_set_reg, 4'd0, blk_reg[1:0]};
        end
        default: rd_en[k] = 1'b0;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Program sequence
  // --------------------------------------------------------------------------
  wire pipe_idle;
  wire norm_done;
  wire out_done;

  always @(*) begin
    start = (phase_reg == PH_IDLE) && set_ready && h_full_reg && (slots_reg != 2'd0);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg       <= PH_IDLE;
      blk_reg         <= 4'd0;
      term_reg        <= 4'd0;
      use_set_reg     <= 1'b0;
      cur_set_reg     <= 1'b0;
      release_set_reg <= 1'b0;
      h_release_reg   <= 1'b0;
      m_wfree         <= 1'b0;
      for (k = 0; k < 5; k = k + 1) begin
        pend_reg[k] <= 16'd0;
      end
    end else begin
      release_set_reg <= 1'b0;
      h_release_reg   <= 1'b0;
      m_wfree         <= release_set_reg;
      pend_reg[0]     <= issue ? dec_dest : 16'd0;
      for (k = 1; k < 5; k = k + 1) begin
        pend_reg[k] <= pend_reg[k-1];
      end
      case (phase_reg)
        PH_IDLE: begin
          if (start) begin
            use_set_reg <= !use_set_reg;
            cur_set_reg <= use_set_reg;
            if (set_flag) begin
              phase_reg       <= PH_DRAIN;
              release_set_reg <= 1'b1;
              h_release_reg   <= 1'b1;
            end else begin
              phase_reg <= PH_FWD;
              blk_reg   <= 4'd1;
              term_reg  <= 4'd0;
            end
          end
        end
        PH_FWD: begin
          if (issue) begin
            term_reg <= term_reg + 4'd1;
            if (dec_end) begin
              term_reg <= 4'd0;
              blk_reg  <= blk_reg + 4'd4;
              if (blk_reg == 4'd13) begin
                phase_reg <= PH_SCL;
                blk_reg   <= 4'd0;
              end
            end
          end
        end
        PH_SCL: begin
          if (issue) begin
            blk_reg <= blk_reg + 4'd1;
            if (dec_end) begin
              phase_reg <= PH_BCK;
              blk_reg   <= 4'd14;
              term_reg  <= 4'd15;
            end
          end
        end
        PH_BCK: begin
          if (issue) begin
            term_reg <= term_reg - 4'd1;
            if (dec_end) begin
              term_reg <= 4'd15;
              blk_reg  <= blk_reg - 4'd4;
              if (blk_reg == 4'd2) begin
                phase_reg       <= PH_TW;
                blk_reg         <= 4'd0;
                term_reg        <= 4'd0;
                release_set_reg <= 1'b1;
              end
            end
          end
        end
        PH_TW: begin
          if (issue) begin
            term_reg <= term_reg + 4'd1;
            if (dec_end) begin
              if (blk_reg == 4'd0 && cur_nl_reg > 4'd4) begin
                blk_reg <= 4'd1;
              end else begin
                phase_reg     <= PH_DRAIN;
                h_release_reg <= 1'b1;
              end
            end
          end
        end
        PH_DRAIN: begin
          if (pipe_idle && !t_active) begin
            phase_reg <= PH_NORM;
          end
        end
        PH_NORM: begin
          if (norm_done) begin
            phase_reg <= PH_OUT;
          end
        end
        default: begin
          if (out_done) begin
            phase_reg <= PH_IDLE;
          end
        end
      endcase
    end
  end

  // Output exponent ex = min(max(msb(P) - 12, 0), k_x) from the largest
  // peak of the task's columns. A column of hs < 0 has msb(P) - 12 = -1 - hs.
  reg [`THM_WH_EXW-1:0] col_ex;
  reg [`THM_WH_EXW-1:0] peak_ex;
  reg [`THM_WH_EXW-1:0] task_ex;

  always @(*) begin
    peak_ex = {`THM_WH_EXW{1'b0}};
    for (k = 0; k < `THM_NL; k = k + 1) begin
      col_ex = ~h_exp_reg[k][`THM_WH_EXW-1:0];
      if (k[3:0] < h_nl_reg && h_exp_reg[k][`THM_WH_HSW-1] && col_ex > peak_ex) begin
        peak_ex = col_ex;
      end
    end
    task_ex = ({4'd0, peak_ex} > set_kx) ? set_kx[1:0] : peak_ex;
  end

  // The task keeps k_w = k_x - ex as its unit exponent, and xsh + ex as its
  // output shift
  always @(posedge clk) begin
    if (start) begin
      cur_kx_reg   <= set_kx - {4'd0, task_ex};
      cur_xsh_reg  <= {1'b0, set_xsh} + {3'd0, task_ex};
      cur_flag_reg <= set_flag;
      cur_nl_reg   <= h_nl_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Operands, stores and output
  // --------------------------------------------------------------------------
  wire [ `THM_NL*`THM_HCOLW-1:0] h_cols;
  wire [`THM_NL*`THM_WH_HSW-1:0] h_exps;

  genvar c;
  generate
    for (c = 0; c < `THM_NL; c = c + 1) begin : g_h_col
      assign h_cols[`THM_HCOLW*c+:`THM_HCOLW]   = h_col_reg[c];
      assign h_exps[`THM_WH_HSW*c+:`THM_WH_HSW] = h_exp_reg[c];
    end
  endgenerate

  thm_sub_whiten_store u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .h_cols     (h_cols),
      .h_exps     (h_exps),
      .issue      (issue),
      .dec_kind   (dec_kind),
      .dec_lane   (dec_lane),
      .dec_first  (dec_first),
      .dec_last   (dec_last),
      .dec_rows   ({dec_row[3], dec_row[2], dec_row[1], dec_row[0]}),
      .dec_brow   (dec_brow),
      .dec_rot    (dec_rot),
      .dec_pass   (blk_reg[0]),
      .rd_data    ({rd_data[3], rd_data[2], rd_data[1], rd_data[0]}),
      .cur_nl     (cur_nl_reg),
      .cur_kx     (cur_kx_reg),
      .cur_xsh    (cur_xsh_reg),
      .cur_flag   (cur_flag_reg),
      .drain_phase(phase_reg == PH_DRAIN),
      .norm_phase (phase_reg == PH_NORM),
      .out_phase  (phase_reg == PH_OUT),
      .pipe_idle  (pipe_idle),
      .norm_done  (norm_done),
      .out_done   (out_done),
      .t_active   (t_active),
      .m_wx_valid (m_wx_valid),
      .m_wx_ready (m_wx_ready),
      .m_wx_data  (m_wx_data),
      .m_wx_last  (m_wx_last),
      .m_wx_xexp  (m_wx_xexp),
      .m_wx_sat   (m_wx_sat),
      .m_wx_n0    (m_wx_n0),
      .m_wx_bexp  (m_wx_bexp),
      .m_wx_flag  (m_wx_flag),
      .op_group   (op_group),
      .op_lane    (op_lane),
      .op_first   (op_first),
      .op_kind    (op_kind),
      .op_pass    (op_pass),
      .op_a       (op_a),
      .op_b       (op_b),
      .op_init    (op_init),
      .op_low     (op_low),
      .res_word   (res_word),
      .res_sat    (res_sat),
      .res_acc    (res_acc)
  );

endmodule
