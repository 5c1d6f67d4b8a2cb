// ============================================================================
// thm_mfg_tstore.v : array A block exponent, normalization and T~ banks
// ============================================================================
`include "thm_defs.vh"

module thm_mfg_tstore #(
    parameter AW   = 37,
    parameter TAGW = 13
) (
    input  wire                          clk,
    // Stage tags
    input  wire [              TAGW-1:0] tag6,
    input  wire [              TAGW-1:0] tag7,
    input  wire [              TAGW-1:0] tag8,
    input  wire [              TAGW-1:0] tag10,
    input  wire [              TAGW-1:0] tag11,
    input  wire [              TAGW-1:0] tag13,
    // Task fields at stages 6, 8 and 13
    input  wire [       `THM_LAYERW-1:0] last6,
    input  wire [      `THM_MFG_N0W-1:0] n0_word6,
    input  wire [      `THM_MFG_N0W-1:0] n0_word8,
    input  wire [       `THM_LAYERW-1:0] last13,
    input  wire [    `THM_MFG_BANKW-1:0] bank13,
    // Lane results
    input  wire [`THM_MFG_GROUPS*AW-1:0] acc_re,
    input  wire [`THM_MFG_GROUPS*AW-1:0] comb_re,
    input  wire [`THM_MFG_GROUPS*AW-1:0] comb_im,
    // RE words and saturation counts
    output wire                          re_push,
    output wire [          `THM_REW-1:0] re_word,
    output wire [     `THM_MFG_SATW-1:0] sat_count,
    // Gram read
    input  wire [    `THM_MFG_TASKW-1:0] gr_idx,
    input  wire [    `THM_MFG_BANKW-1:0] gr_bank,
    input  wire [   `THM_MFG_GRAMAW-1:0] gr_index,
    // Side values of a whitened Gram record, from its beat 4
    input  wire                          rec_we,
    input  wire [    `THM_MFG_TASKW-1:0] rec_idx,
    input  wire [           `THM_TW-1:0] rec_n0,
    input  wire [        `THM_BEXPW-1:0] rec_bexp,
    input  wire                          rec_flag,
    // T~_w entries of Whiten or of a record, and Whiten's side values
    input  wire                          ent_we,
    input  wire [    `THM_MFG_BANKW-1:0] ent_bank,
    input  wire [   `THM_MFG_GRAMAW-1:0] ent_index,
    input  wire [          `THM_TWW-1:0] ent_data,
    input  wire                          side_we,
    input  wire [    `THM_MFG_TASKW-1:0] side_idx,
    input  wire [           `THM_TW-1:0] side_n0,
    input  wire [        `THM_BEXPW-1:0] side_bexp,
    input  wire                          side_flag,
    // Record beats toward the store
    input  wire [    `THM_MFG_BANKW-1:0] rd_bank,
    input  wire [    `THM_MFG_TASKW-1:0] rd_idx,
    input  wire [   `THM_WREC_BEATW-1:0] rd_beat,
    input  wire [   `THM_WREC_BEATW-1:0] rd_last,
    output reg  [           `THM_DW-1:0] rd_data,
    output reg  [        `THM_GRAMW-1:0] m_gram_data,
    output wire [           `THM_TW-1:0] m_gram_n0,
    output wire [        `THM_BEXPW-1:0] m_gram_bexp,
    output wire                          m_gram_cflag,
    // Right-hand-side scale of a precoder task
    output wire                          rsc_we,
    output wire [    `THM_MFG_TASKW-1:0] rsc_idx,
    input  wire [    `THM_MFG_TASKW-1:0] arr_idx,
    output wire [         `THM_RSCW-1:0] arr_rsc,
    output wire [         `THM_RSCW-1:0] m_gram_rsc
);

  localparam [5:0] T_LAST = 6'd35;

  // Tag fields
  localparam T_VALID = 0;
  localparam T_FILT = 1;
  localparam T_FINAL = 7;
  localparam T_ROUND = 2;
  localparam T_CYC = 5;
  localparam T_TASK = 10;
  localparam T_XLOAD = 12;

  localparam [2:0] ROUND_DIAG = 3'd0;

  integer k;
  integer e;
  genvar gi;

  // Table instances leave their unused outputs open
  // verilator lint_off PINCONNECTEMPTY

  reg [`THM_BEXPW-1:0] bexp_reg [0:3];
  reg [   `THM_TW-1:0] n0n_reg  [0:3];
  reg                  cflag_reg[0:3];
  reg [ `THM_RSCW-1:0] rsc_reg  [0:3];

  // Last cycle of a diagonal round
  function is_diag_final;
    input [TAGW-1:0] tag;
    begin
      is_diag_final = tag[T_VALID] && !tag[T_FILT] && tag[T_FINAL] && (tag[T_ROUND+:3] == ROUND_DIAG);
    end
  endfunction

  // ==========================================================================
  // Block exponent
  // ==========================================================================
  function [5:0] msb_of;
    input [AW-1:0] value;
    integer b;
    begin
      msb_of = 6'd0;
      for (b = 0; b < AW; b = b + 1) begin
        if (value[b]) begin
          msb_of = b[5:0];
        end
      end
    end
  endfunction

  reg  [  53:0] msb_reg;
  reg  [   5:0] exp_reg;

  wire [   1:0] idx8 = tag8[T_TASK+:2];

  // Diagonal and N0 msb, zero for idle groups and for N0 = 0
  wire [AW-1:0] n0_mant6 = {{(AW - `THM_MFG_N0MW) {1'b0}}, n0_word6[`THM_MFG_N0M]};
  wire [   5:0] n0_msb = msb_of(n0_mant6) + {1'b0, n0_word6[`THM_MFG_N0E]};

  always @(posedge clk) begin
    if (is_diag_final(tag6)) begin
      for (k = 0; k < 8; k = k + 1) begin
        msb_reg[6*k+:6] <= (k[2:0] <= last6) ? msb_of(acc_re[AW*k+:AW]) : 6'd0;
      end
      msb_reg[48+:6] <= (n0_word6[`THM_MFG_N0M] == {`THM_MFG_N0MW{1'b0}}) ? 6'd0 : n0_msb;
    end
  end

  // Largest of the nine, as a tree
  function [5:0] larger;
    input [5:0] a;
    input [5:0] b;
    begin
      larger = (a > b) ? a : b;
    end
  endfunction

  wire [5:0] max01 = larger(msb_reg[0+:6], msb_reg[6+:6]);
  wire [5:0] max23 = larger(msb_reg[12+:6], msb_reg[18+:6]);
  wire [5:0] max45 = larger(msb_reg[24+:6], msb_reg[30+:6]);
  wire [5:0] max67 = larger(msb_reg[36+:6], msb_reg[42+:6]);
  wire [5:0] peak = larger(larger(max01, max23), larger(max45, max67));
  wire [5:0] exp_next = larger(peak, msb_reg[48+:6]);

  // RSC = floor((27 - t) / 2) = 13 - floor(t / 2), with t the msb of the
  // largest diagonal entry alone, so that a large lambda does not lower the
  // right-hand sides.
  localparam [`THM_RSCW-1:0] RSC_TOP = 5'd13;

  wire [1:0] idx7 = tag7[T_TASK+:2];

  assign rsc_we  = is_diag_final(tag7);
  assign rsc_idx = idx7;

  always @(posedge clk) begin
    if (rsc_we) begin
      rsc_reg[idx7] <= RSC_TOP - peak[`THM_RSCW:1];
    end
  end

  assign arr_rsc    = rsc_reg[arr_idx];
  assign m_gram_rsc = rsc_reg[gr_idx];

  // Filter of an IRC task takes s_w from its first operation on, which
  // reaches the shift stage in the cycle after this one.
  wire [1:0] idx10 = tag10[T_TASK+:2];

  always @(posedge clk) begin
    if (is_diag_final(tag7)) begin
      exp_reg <= exp_next;
    end else if (tag10[T_VALID] && tag10[T_XLOAD]) begin
      exp_reg <= bexp_reg[idx10];
    end
  end

  // N0~ = usat_24(shl(N0, 22 - s)), right shift s - e of N0 2^23
  wire [`THM_MFG_SHIFTW-1:0] n0_amount = (n0_word8[`THM_MFG_N0M] == {`THM_MFG_N0MW{1'b0}}) ? 6'd0 :
                                          exp_reg - {1'b0, n0_word8[`THM_MFG_N0E]};
  wire [`THM_TW:0] n0_norm;

  thm_mfg_norm #(
      .VW(`THM_MFG_N0MW + 1),
      .WA(`THM_TW + 1),
      .WB(`THM_TW + 1),
      .OW(`THM_TW + 1)
  ) u_norm_n0 (
      .clk     (clk),
      .s_value ({1'b0, n0_word8[`THM_MFG_N0M]}),
      .s_amount(n0_amount),
      .s_mode  (1'b0),
      .m_value (n0_norm),
      .m_sat   ()
  );

  always @(posedge clk) begin
    if (is_diag_final(tag8)) begin
      bexp_reg[idx8] <= exp_reg;
    end
    if (is_diag_final(tag10)) begin
      n0n_reg[tag10[T_TASK+:2]]   <= n0_norm[`THM_TW] ? {`THM_TW{1'b1}} : n0_norm[`THM_TW-1:0];
      cflag_reg[tag10[T_TASK+:2]] <= 1'b0;
    end

    // Side values of IRC tasks
    if (side_we) begin
      bexp_reg[side_idx]  <= side_bexp;
      n0n_reg[side_idx]   <= side_n0;
      cflag_reg[side_idx] <= side_flag;
    end
    if (rec_we) begin
      n0n_reg[rec_idx]   <= rec_n0;
      bexp_reg[rec_idx]  <= rec_bexp;
      cflag_reg[rec_idx] <= rec_flag;
    end
  end

  // ==========================================================================
  // Select and normalize, two entries a cycle
  // ==========================================================================
  reg  [AW-1:0] sel_re_reg[0:1];
  reg  [AW-1:0] sel_im_reg[0:1];

  wire [   1:0] sel_pair = tag10[T_CYC+:2];

  always @(posedge clk) begin
    sel_re_reg[0] <= comb_re[AW*{sel_pair, 1'b0}+:AW];
    sel_im_reg[0] <= comb_im[AW*{sel_pair, 1'b0}+:AW];
    sel_re_reg[1] <= comb_re[AW*{sel_pair, 1'b1}+:AW];
    sel_im_reg[1] <= comb_im[AW*{sel_pair, 1'b1}+:AW];
  end

  // Gram shifts by 22 - s and Filter by 12 - s
  wire [`THM_MFG_SHIFTW-1:0] norm_amount = tag11[T_FILT] ? exp_reg + 6'd10 : exp_reg;
  wire [23:0] norm_re[0:1];
  wire [23:0] norm_im[0:1];
  wire [1:0] sat_re;
  wire [1:0] sat_im;

  generate
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_norm
      thm_mfg_norm #(
          .VW(AW),
          .WA(`THM_TW),
          .WB(`THM_IQW),
          .OW(`THM_TW)
      ) u_norm_re (
          .clk     (clk),
          .s_value (sel_re_reg[gi]),
          .s_amount(norm_amount),
          .s_mode  (tag11[T_FILT]),
          .m_value (norm_re[gi]),
          .m_sat   (sat_re[gi])
      );

      thm_mfg_norm #(
          .VW(AW),
          .WA(`THM_TW),
          .WB(`THM_IQW),
          .OW(`THM_TW)
      ) u_norm_im (
          .clk     (clk),
          .s_value (sel_im_reg[gi]),
          .s_amount(norm_amount),
          .s_mode  (tag11[T_FILT]),
          .m_value (norm_im[gi]),
          .m_sat   (sat_im[gi])
      );
    end
  endgenerate

  // ==========================================================================
  // T~ banks, RE words and saturation counts
  // ==========================================================================
  reg  [                              191:0] re_word_reg;

  wire [                                1:0] pair13 = tag13[T_CYC+:2];
  wire                                       wr_gram = tag13[T_VALID] && !tag13[T_FILT];
  wire                                       wr_filt = tag13[T_VALID] && tag13[T_FILT];
  wire [                `THM_MFG_GROUPS-1:0] slot_valid;
  wire [`THM_MFG_GROUPS*`THM_MFG_ENTRYW-1:0] slot_index;

  thm_mfg_sched u_sched_write (
      .s_round     (tag13[T_ROUND+:3]),
      .s_last_layer(last13),
      .m_colb      (),
      .m_rev       (),
      .m_active    (),
      .m_slot_valid(slot_valid),
      .m_slot_index(slot_index)
  );

  wire [ 1:0] layer_valid;
  wire [63:0] layer_pair;

  generate
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_layer_out
      assign layer_valid[gi] = ({pair13, gi[0]} <= last13);
      assign layer_pair[32*gi+:32] = layer_valid[gi] ? {norm_im[gi][15:0], norm_re[gi][15:0]} : 32'd0;
    end
  endgenerate

  wire [5:0] tidx0 = slot_index[6*{pair13, 1'b0}+:6];
  wire [5:0] tidx1 = slot_index[6*{pair13, 1'b1}+:6];
  wire       tval0 = wr_gram && slot_valid[{pair13, 1'b0}];
  wire       tval1 = wr_gram && slot_valid[{pair13, 1'b1}];

  assign sat_count = {2'b00, sat_re[0] & layer_valid[0]} + {2'b00, sat_im[0] & layer_valid[0]} +
                     {2'b00, sat_re[1] & layer_valid[1]} + {2'b00, sat_im[1] & layer_valid[1]};

  reg [`THM_TWW-1:0] t0_mem[0:35];
  reg [`THM_TWW-1:0] t1_mem[0:35];
  reg [`THM_TWW-1:0] t2_mem[0:35];

  always @(posedge clk) begin
    if (tval0 && (bank13 == 2'd0)) t0_mem[tidx0] <= {norm_im[0], norm_re[0]};
    if (tval0 && (bank13 == 2'd1)) t1_mem[tidx0] <= {norm_im[0], norm_re[0]};
    if (tval0 && (bank13 == 2'd2)) t2_mem[tidx0] <= {norm_im[0], norm_re[0]};
    if (tval1 && (bank13 == 2'd0)) t0_mem[tidx1] <= {norm_im[1], norm_re[1]};
    if (tval1 && (bank13 == 2'd1)) t1_mem[tidx1] <= {norm_im[1], norm_re[1]};
    if (tval1 && (bank13 == 2'd2)) t2_mem[tidx1] <= {norm_im[1], norm_re[1]};

    if (ent_we && (ent_bank == 2'd0)) t0_mem[ent_index] <= ent_data;
    if (ent_we && (ent_bank == 2'd1)) t1_mem[ent_index] <= ent_data;
    if (ent_we && (ent_bank == 2'd2)) t2_mem[ent_index] <= ent_data;
  end

  // The fourth pair goes straight into the RE buffer with the other three
  always @(posedge clk) begin
    if (wr_filt) begin
      case (pair13)
        2'd0:    re_word_reg[0+:64] <= layer_pair;
        2'd1:    re_word_reg[64+:64] <= layer_pair;
        2'd2:    re_word_reg[128+:64] <= layer_pair;
        default: re_word_reg <= re_word_reg;
      endcase
    end
  end

  assign re_push = wr_filt && (pair13 == 2'd3);
  assign re_word = {layer_pair, re_word_reg};

  // ==========================================================================
  // Gram read
  // ==========================================================================
  function [5:0] clamp;
    input [5:0] index;
    begin
      clamp = (index > T_LAST) ? T_LAST : index;
    end
  endfunction

  // The index never passes the last entry, and the clamp lets elaboration see
  // that the reads stay inside the banks.
  always @(*) begin
    case (gr_bank)
      2'd0:    m_gram_data = t0_mem[clamp(gr_index)];
      2'd1:    m_gram_data = t1_mem[clamp(gr_index)];
      default: m_gram_data = t2_mem[clamp(gr_index)];
    endcase
  end

  assign m_gram_n0    = n0n_reg[gr_idx];
  assign m_gram_bexp  = bexp_reg[gr_idx];
  assign m_gram_cflag = cflag_reg[gr_idx];

  // ==========================================================================
  // Whitened Gram record read
  // ==========================================================================
  // Entries sign-extended to 32 bits, N0~_w, s_w and the flag in beat 4,
  // beat 5 zero. A bank keeps the entries of an earlier task beyond NL, so
  // those are cleared.
  function [2:0] column_of;
    input integer index;
    integer row;
    integer rest;
    begin
      rest = index;
      column_of = 3'd0;
      for (row = 0; row < 8; row = row + 1) begin
        if ((rest >= 0) && (rest < 8 - row)) column_of = row[2:0] + rest[2:0];
        rest = rest - (8 - row);
      end
    end
  endfunction

  localparam EXTW = `THM_MFG_RECCW - `THM_TW;

  reg [`THM_TWW-1:0] rd_entry;

  always @(*) begin
    rd_data = {`THM_DW{1'b0}};
    for (e = 0; e < 36; e = e + 1) begin
      case (rd_bank)
        2'd0:    rd_entry = t0_mem[e];
        2'd1:    rd_entry = t1_mem[e];
        default: rd_entry = t2_mem[e];
      endcase
      if (({29'd0, rd_beat} == e / 8) && (column_of(e) <= rd_last)) begin
        rd_data[`THM_MFG_RECW*(e%8)+:`THM_MFG_RECW] = {
          {EXTW{rd_entry[`THM_TWW-1]}},
          rd_entry[`THM_TWW-1:`THM_TW],
          {EXTW{rd_entry[`THM_TW-1]}},
          rd_entry[`THM_TW-1:0]
        };
      end
    end
    if (rd_beat == 3'd4) begin
      rd_data[`THM_MFG_REC_N0]   = n0n_reg[rd_idx];
      rd_data[`THM_MFG_REC_BEXP] = bexp_reg[rd_idx];
      rd_data[`THM_MFG_REC_FLAG] = cflag_reg[rd_idx];
    end
  end

  // verilator lint_on PINCONNECTEMPTY

endmodule
