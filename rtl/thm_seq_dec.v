// ============================================================================
// thm_seq_dec.v : descriptor fetch, decode and checks
// ============================================================================
`include "thm_defs.vh"

module thm_seq_dec (
    input  wire                            clk,
    input  wire                            rst_n,
    // Fetch request
    input  wire                            start,
    input  wire                            start_ring,
    input  wire                            start_slot,
    input  wire [             `THM_AW-1:0] start_base,
    input  wire [          `THM_RINGW-1:0] start_index,
    output wire                            busy,
    output wire                            fetch_ring,
    output wire                            head_adv,
    // DESC command
    output wire                            m_cmd_valid,
    input  wire                            m_cmd_ready,
    output wire [             `THM_AW-1:0] m_cmd_addr,
    output wire [           `THM_LENW-1:0] m_cmd_len,
    output wire [           `THM_CTXW-1:0] m_cmd_ctx,
    // Descriptor beats
    input  wire                            s_desc_valid,
    output wire                            s_desc_ready,
    input  wire [             `THM_DW-1:0] s_desc_data,
    input  wire                            s_desc_err,
    input  wire                            s_desc_last,
    // Bounds
    output wire                            m_bnd_valid,
    output wire [           `THM_CTXW-1:0] m_bnd_ctx,
    output wire [            `THM_WBW-1:0] m_bnd_buf,
    output wire [             `THM_AW-1:0] m_bnd_lo,
    output wire [             `THM_AW-1:0] m_bnd_hi,
    // Decoded record
    output wire                            rec_we,
    output wire [           `THM_CTXW-1:0] rec_ctx,
    output wire [            `THM_STW-1:0] rec_status,
    output wire                            rec_pass,
    output wire                            rec_irc,
    output wire                            rec_prec,
    output wire                            rec_norm,
    output wire [            `THM_NLW-1:0] rec_nl,
    output wire [            `THM_QMW-1:0] rec_qm,
    output wire [          `THM_JBPRW-1:0] rec_bpr,
    output wire [           `THM_VARW-1:0] rec_floor,
    output wire [          `THM_NRNGW-1:0] rec_nrng,
    output wire [ `THM_NRNG*`THM_PRBW-1:0] rec_first,
    output wire [ `THM_NRNG*`THM_PRBW-1:0] rec_last,
    output wire [ `THM_NOCC*`THM_SYMW-1:0] rec_symmask,
    output wire [`THM_NOCC*`THM_SYMAW-1:0] rec_q0,
    output wire [`THM_NOCC*`THM_NSYMW-1:0] rec_nsym,
    output wire [           `THM_OCCW-1:0] rec_omax,
    output wire [             `THM_AW-1:0] rec_chan,
    output wire [             `THM_AW-1:0] rec_mf,
    output wire [             `THM_AW-1:0] rec_aux,
    output wire [             `THM_AW-1:0] rec_llr,
    output wire [             `THM_AW-1:0] rec_stat,
    output wire [          `THM_JTAGW-1:0] rec_tag,
    output wire [          `THM_RINGW-1:0] rec_index
);

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  localparam D_IDLE = 4'd0;
  localparam D_ADDR = 4'd1;
  localparam D_CMD = 4'd2;
  localparam D_BEAT = 4'd3;
  localparam D_SCANB = 4'd4;
  localparam D_SCANF = 4'd5;
  localparam D_RANGE = 4'd6;
  localparam D_MUL = 4'd7;
  localparam D_SIZE = 4'd8;
  localparam D_CHECK = 4'd9;
  localparam D_VERDICT = 4'd10;
  localparam D_BND = 4'd11;
  localparam D_DONE = 4'd12;
  localparam D_PREP = 4'd13;

  localparam NOSYM = 4'd15;
  localparam MAXPRB = 9'd272;

  reg  [                    3:0] state_reg;
  reg  [                    3:0] state_next;
  reg  [                    3:0] count_reg;
  reg  [                    1:0] phase_reg;
  wire                           count_end;
  reg                            head_adv_reg;
  reg                            rec_we_reg;
  reg                            bnd_valid_reg;

  reg                            ring_reg;
  reg                            slot_reg;
  reg  [         `THM_RINGW-1:0] index_reg;
  reg  [            `THM_AW-1:0] cmd_addr_reg;
  reg                            beat_reg;
  reg                            ferr_reg;
  reg  [           `THM_STW-1:0] status_reg;

  // --------------------------------------------------------------------------
  // Descriptor fields
  // --------------------------------------------------------------------------
  reg  [         `THM_JTAGW-1:0] tag_reg;
  reg                            pass_reg;
  reg                            irc_reg;
  reg                            prec_reg;
  reg                            norm_reg;
  reg  [           `THM_NLW-1:0] nl_reg;
  reg  [         `THM_NRNGW-1:0] nrng_reg;
  reg  [          `THM_VARW-1:0] floor_reg;
  reg  [           `THM_QMW-1:0] qm_reg;
  reg  [          `THM_SYMW-1:0] dmrs_reg;
  reg  [         `THM_SYMAW-1:0] wfirst_reg;
  reg  [         `THM_SYMAW-1:0] wlast_reg;
  reg  [`THM_NRNG*`THM_PRBW-1:0] rfirst_reg;
  reg  [`THM_NRNG*`THM_PRBW-1:0] rlast_reg;
  reg  [            `THM_AW-1:0] base_reg      [0:5];
  reg  [                   31:0] size_reg      [0:5];

  localparam B_Y = 0;
  localparam B_CHAN = 1;
  localparam B_MF = 2;
  localparam B_PRIOR = 3;
  localparam B_LLR = 4;
  localparam B_STAT = 5;

  // Descriptor words within their beat. A buffer's base, base bits 39:32 and
  // size take three words, and the CHAN base spans both beats.
  localparam BEAT_WORDS = `THM_DW / 32;
  localparam W_RANGE = `THM_DESC_RNG;
  localparam W_Y = `THM_DESC_BUF + 3 * B_Y;
  localparam W_CHAN = `THM_DESC_BUF + 3 * B_CHAN;
  localparam W_MF = `THM_DESC_BUF + 3 * B_MF - BEAT_WORDS;
  localparam W_PRIOR = `THM_DESC_BUF + 3 * B_PRIOR - BEAT_WORDS;
  localparam W_LLR = `THM_DESC_BUF + 3 * B_LLR - BEAT_WORDS;
  localparam W_STAT = `THM_DESC_BUF + 3 * B_STAT - BEAT_WORDS;

  function [31:0] word0;
    input [`THM_DW-1:0] data;
    input integer index;
    begin
      word0 = data[32*index+:32];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Scan and job quantities
  // --------------------------------------------------------------------------
  reg [63:0] dist_reg;
  reg [`THM_SYMAW-1:0] near_reg;
  reg near_valid_reg;
  reg [2:0] runs_reg;
  reg runs_err_reg;
  reg [`THM_NOCC*`THM_SYMAW-1:0] rank_reg;
  reg [`THM_NOCC*`THM_SYMW-1:0] symmask_reg;
  reg [`THM_NOCC*`THM_SYMAW-1:0] q0_reg;
  reg [`THM_NOCC*`THM_NSYMW-1:0] nsym_reg;
  reg [`THM_NSYMW-1:0] nd_reg;
  reg [`THM_SYMAW-1:0] smax_reg;
  reg [9:0] nprb_reg;
  reg [`THM_PRBW-1:0] rmax_reg;
  reg range_err_reg;
  reg [`THM_JBPRW-1:0] bpr_reg;

  reg [23:0] mul_a_reg;
  reg [9:0] mul_b_reg;
  reg [23:0] mul_p_reg;
  reg [23:0] llr_need_reg;
  reg [`THM_TASKSW-1:0] nt_reg;

  reg [23:0] acc_reg;
  reg [23:0] chan_need_reg;
  reg [23:0] mf_need_reg;
  reg [23:0] y_need_reg;
  reg [`THM_SEGW-1:0] seg_reg;

  localparam CHECKS = 10;

  reg [CHECKS-1:0] check_reg;

  // Current symbol and its neighbours
  wire [`THM_SYMAW-1:0] sym = count_reg;
  wire [15:0] dmrs_wide = {2'b00, dmrs_reg};
  wire sym_dmrs = dmrs_wide[sym];
  wire prev_dmrs = (sym == 4'd0) ? 1'b0 : dmrs_wide[sym-4'd1];
  wire [3:0] dist_up = dist_reg[4*sym+:4];
  wire [3:0] dist_down = near_valid_reg ? sym - near_reg : NOSYM;
  wire take_down = near_valid_reg && (dist_down <= dist_up);
  wire [2:0] occ_wide = take_down ? runs_reg - 3'd1 : runs_reg;
  wire [`THM_OCCW-1:0] occ = occ_wide[1:0];
  wire occ_ok = !occ_wide[2];
  wire in_window = !prec_reg && (sym >= wfirst_reg) && (sym <= wlast_reg);
  wire [`THM_SYMAW-1:0] occ_rank = rank_reg[`THM_SYMAW*occ+:`THM_SYMAW];
  wire [`THM_NSYMW-1:0] occ_nsym = nsym_reg[`THM_NSYMW*occ+:`THM_NSYMW];

  // Occasions in use
  wire [3:0] occ_used = {
    nsym_reg[15:12] != 4'd0, nsym_reg[11:8] != 4'd0, nsym_reg[7:4] != 4'd0, nsym_reg[3:0] != 4'd0
  };
  wire [`THM_OCCW-1:0] omax = occ_used[3] ? 2'd3 : occ_used[2] ? 2'd2 : occ_used[1] ? 2'd1 : 2'd0;
  wire [ 2:0] nocc = {2'b00, occ_used[0]} + {2'b00, occ_used[1]} +
                     {2'b00, occ_used[2]} + {2'b00, occ_used[3]};

  // Range under scan
  wire [2:0] rix = count_reg[2:0];
  wire [`THM_PRBW-1:0] rng_first = rfirst_reg[`THM_PRBW*rix+:`THM_PRBW];
  wire [`THM_PRBW-1:0] rng_last = rlast_reg[`THM_PRBW*rix+:`THM_PRBW];
  wire [2:0] prev_rix = rix - 3'd1;
  wire [`THM_PRBW-1:0] prev_last = rlast_reg[`THM_PRBW*prev_rix+:`THM_PRBW];
  wire rng_used = (rix <= nrng_reg);
  wire [`THM_QMCW-1:0] layer_qm = qm_reg[`THM_QMCW*rix+:`THM_QMCW];
  wire layer_used = ({1'b0, rix} < nl_reg);

  // --------------------------------------------------------------------------
  // Constant products
  // --------------------------------------------------------------------------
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

  wire [`THM_SYMAW-1:0] qe = q0_reg[`THM_SYMAW*omax+:`THM_SYMAW] +
                             nsym_reg[`THM_NSYMW*omax+:`THM_NSYMW];

  // An IRC job's last segment is read or written to its end
  localparam [23:0] IRC_CHAN_STRIDE = 24'd1152;
  localparam [23:0] IRC_MF_STRIDE = 24'd5376;

  reg [23:0] acc_term;
  reg        acc_clear;

  always @(*) begin
    acc_clear = 1'b0;
    acc_term  = 24'd0;
    case (count_reg)
      4'd0: begin
        acc_clear = 1'b1;
        acc_term  = irc_reg ? {3'd0, seg_reg, 10'd0} : {4'd0, seg_reg, 9'd0};
      end
      4'd1: acc_term = irc_reg ? {6'd0, seg_reg, 7'd0} : {7'd0, seg_reg, 6'd0};
      4'd2: acc_term = irc_reg ? IRC_CHAN_STRIDE : {9'd0, {5'd0, nl_reg} + 9'd1, 6'd0};
      4'd3: begin
        acc_clear = 1'b1;
        acc_term  = {1'b0, seg_reg, 12'd0};
      end
      4'd4: acc_term = irc_reg ? {3'd0, seg_reg, 10'd0} : {4'd0, seg_reg, 9'd0};
      4'd5: acc_term = {5'd0, seg_reg, 8'd0};
      4'd6: acc_term = irc_reg ? 24'd0 : {6'd0, seg_reg, 7'd0};
      4'd7: acc_term = irc_reg ? IRC_MF_STRIDE : {12'd0, qe, 8'd0};
      4'd8: acc_term = irc_reg ? 24'd0 : {13'd0, qe, 7'd0};
      4'd9: begin
        acc_clear = 1'b1;
        acc_term  = {2'd0, times3276(smax_reg), 6'd0};
      end
      4'd10: acc_term = {6'd0, rmax_reg, 9'd0};
      4'd11: acc_term = {7'd0, rmax_reg, 8'd0};
      default: acc_term = 24'd768;
    endcase
  end

  wire [23:0] acc_next = (acc_clear ? 24'd0 : acc_reg) + acc_term;

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  wire beat_take = s_desc_valid && s_desc_ready;

  assign count_end = (state_reg == D_SCANB) ? (count_reg == 4'd0) :
                     (state_reg == D_SCANF) ? (count_reg == 4'd13) :
                     (state_reg == D_RANGE) ? (count_reg == 4'd7) :
                     (state_reg == D_MUL) ? (count_reg == 4'd9) :
                     (state_reg == D_SIZE) ? (count_reg == 4'd12) :
                     (state_reg == D_BND) ? (count_reg == 4'd3) : 1'b1;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      D_IDLE:    if (start) state_next = D_ADDR;
      D_ADDR:    state_next = D_CMD;
      D_CMD:     if (m_cmd_ready) state_next = D_BEAT;
      D_BEAT: begin
        if (beat_take && s_desc_last) begin
          state_next = (ferr_reg || s_desc_err) ? D_DONE : D_SCANB;
        end
      end
      D_SCANB:   if (count_end) state_next = D_SCANF;
      D_SCANF:   if (count_end) state_next = D_RANGE;
      D_RANGE:   if (count_end) state_next = D_PREP;
      D_PREP:    state_next = D_MUL;
      D_MUL:     if (count_end && phase_reg == 2'd2) state_next = D_SIZE;
      D_SIZE:    if (count_end) state_next = D_CHECK;
      D_CHECK:   state_next = D_VERDICT;
      D_VERDICT: state_next = (check_reg != {CHECKS{1'b0}}) ? D_DONE : D_BND;
      D_BND:     if (count_end) state_next = D_DONE;
      default:   state_next = D_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= D_IDLE;
      head_adv_reg  <= 1'b0;
      rec_we_reg    <= 1'b0;
      bnd_valid_reg <= 1'b0;
    end else begin
      state_reg     <= state_next;
      head_adv_reg  <= (state_reg == D_BEAT) && beat_take && s_desc_last;
      rec_we_reg    <= (state_reg == D_DONE);
      bnd_valid_reg <= (state_reg == D_BND) && (count_reg != 4'd3);
    end
  end

  // Step counter
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= 4'd0;
      phase_reg <= 2'd0;
    end else if (state_next != state_reg) begin
      count_reg <= (state_next == D_SCANB) ? 4'd13 : 4'd0;
      phase_reg <= 2'd0;
    end else if (state_reg == D_SCANB) begin
      count_reg <= count_reg - 4'd1;
    end else if (state_reg == D_MUL && count_end) begin
      count_reg <= 4'd0;
      phase_reg <= phase_reg + 2'd1;
    end else begin
      count_reg <= count_reg + 4'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Fetch and capture
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_reg <= 1'b0;
      slot_reg <= 1'b0;
      beat_reg <= 1'b0;
      ferr_reg <= 1'b0;
    end else if (state_reg == D_IDLE && start) begin
      ring_reg <= start_ring;
      slot_reg <= start_slot;
      beat_reg <= 1'b0;
      ferr_reg <= 1'b0;
    end else if (state_reg == D_BEAT && beat_take) begin
      beat_reg <= 1'b1;
      ferr_reg <= ferr_reg || s_desc_err;
    end
  end

  always @(posedge clk) begin
    if (state_reg == D_IDLE && start) begin
      index_reg    <= start_index;
      cmd_addr_reg <= start_base;
    end
    if (state_reg == D_ADDR) begin
      cmd_addr_reg <= cmd_addr_reg + {17'd0, index_reg, 7'd0};
    end
    if (state_reg == D_BEAT && beat_take) begin
      if (!beat_reg) begin
        tag_reg <= s_desc_data[`THM_DESC_TAG];
        pass_reg <= s_desc_data[`THM_DESC_PASS];
        irc_reg <= s_desc_data[`THM_DESC_IRC];
        prec_reg <= s_desc_data[`THM_DESC_PREC];
        norm_reg <= s_desc_data[`THM_DESC_NORM];
        nl_reg <= s_desc_data[`THM_DESC_NL];
        nrng_reg <= s_desc_data[`THM_DESC_NRNG];
        floor_reg <= s_desc_data[`THM_DESC_FLOOR];
        qm_reg <= s_desc_data[`THM_DESC_QM];
        dmrs_reg <= s_desc_data[`THM_DESC_DMRS];
        wfirst_reg <= s_desc_data[`THM_DESC_WFIRST];
        wlast_reg <= s_desc_data[`THM_DESC_WLAST];
        rfirst_reg <= {
          s_desc_data[32*(W_RANGE+7)+:`THM_PRBW],
          s_desc_data[32*(W_RANGE+6)+:`THM_PRBW],
          s_desc_data[32*(W_RANGE+5)+:`THM_PRBW],
          s_desc_data[32*(W_RANGE+4)+:`THM_PRBW],
          s_desc_data[32*(W_RANGE+3)+:`THM_PRBW],
          s_desc_data[32*(W_RANGE+2)+:`THM_PRBW],
          s_desc_data[32*(W_RANGE+1)+:`THM_PRBW],
          s_desc_data[32*W_RANGE+:`THM_PRBW]
        };
        rlast_reg <= {
          s_desc_data[32*(W_RANGE+7)+`THM_DESC_RLAST+:`THM_PRBW],
          s_desc_data[32*(W_RANGE+6)+`THM_DESC_RLAST+:`THM_PRBW],
          s_desc_data[32*(W_RANGE+5)+`THM_DESC_RLAST+:`THM_PRBW],
          s_desc_data[32*(W_RANGE+4)+`THM_DESC_RLAST+:`THM_PRBW],
          s_desc_data[32*(W_RANGE+3)+`THM_DESC_RLAST+:`THM_PRBW],
          s_desc_data[32*(W_RANGE+2)+`THM_DESC_RLAST+:`THM_PRBW],
          s_desc_data[32*(W_RANGE+1)+`THM_DESC_RLAST+:`THM_PRBW],
          s_desc_data[32*W_RANGE+`THM_DESC_RLAST+:`THM_PRBW]
        };
        base_reg[B_Y] <= {s_desc_data[32*(W_Y+1)+:8], word0(s_desc_data, W_Y)};
        size_reg[B_Y] <= word0(s_desc_data, W_Y + 2);
        base_reg[B_CHAN][31:0] <= word0(s_desc_data, W_CHAN);
      end else begin
        base_reg[B_CHAN][39:32] <= s_desc_data[32*(W_CHAN+1-BEAT_WORDS)+:8];
        size_reg[B_CHAN]        <= word0(s_desc_data, W_CHAN + 2 - BEAT_WORDS);
        base_reg[B_MF]          <= {s_desc_data[32*(W_MF+1)+:8], word0(s_desc_data, W_MF)};
        size_reg[B_MF]          <= word0(s_desc_data, W_MF + 2);
        base_reg[B_PRIOR]       <= {s_desc_data[32*(W_PRIOR+1)+:8], word0(s_desc_data, W_PRIOR)};
        size_reg[B_PRIOR]       <= word0(s_desc_data, W_PRIOR + 2);
        base_reg[B_LLR]         <= {s_desc_data[32*(W_LLR+1)+:8], word0(s_desc_data, W_LLR)};
        size_reg[B_LLR]         <= word0(s_desc_data, W_LLR + 2);
        base_reg[B_STAT]        <= {s_desc_data[32*(W_STAT+1)+:8], word0(s_desc_data, W_STAT)};
        size_reg[B_STAT]        <= word0(s_desc_data, W_STAT + 2);
      end
      if (s_desc_last && (ferr_reg || s_desc_err)) begin
        tag_reg <= 32'd0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Occasion scans
  // --------------------------------------------------------------------------
  // The backward scan leaves the distance to the nearest DMRS symbol above in
  // dist_reg. The forward scan then resolves each data symbol's occasion.
  always @(posedge clk) begin
    if (!rst_n || (state_reg == D_BEAT)) begin
      near_valid_reg <= 1'b0;
      runs_reg       <= 3'd0;
      rank_reg       <= 16'd0;
      nd_reg         <= 4'd0;
    end else if (state_reg == D_SCANB) begin
      if (sym_dmrs) begin
        near_valid_reg <= 1'b1;
      end
      if (count_end) begin
        near_valid_reg <= 1'b0;
      end
    end else if (state_reg == D_SCANF) begin
      if (sym_dmrs) begin
        near_valid_reg <= 1'b1;
        if (!prev_dmrs) begin
          runs_reg <= runs_reg + 3'd1;
        end
      end else if (occ_ok) begin
        rank_reg[`THM_SYMAW*occ+:`THM_SYMAW] <= occ_rank + 4'd1;
        if (in_window) begin
          nd_reg <= nd_reg + 4'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (state_reg == D_BEAT) begin
      runs_err_reg <= 1'b0;
      symmask_reg  <= 56'd0;
      q0_reg       <= 16'd0;
      nsym_reg     <= 16'd0;
      smax_reg     <= 4'd0;
    end else if (state_reg == D_SCANB) begin
      if (sym_dmrs) begin
        near_reg <= sym;
      end else begin
        dist_reg[4*sym+:4] <= near_valid_reg ? near_reg - sym : NOSYM;
      end
    end else if (state_reg == D_SCANF) begin
      if (sym_dmrs) begin
        near_reg <= sym;
        if (!prev_dmrs && (runs_reg == 3'd4)) begin
          runs_err_reg <= 1'b1;
        end
      end else if (occ_ok) begin
        if (in_window) begin
          symmask_reg[14*occ+sym] <= 1'b1;
          nsym_reg[4*occ+:4]      <= occ_nsym + 4'd1;
          smax_reg                <= sym;
          if (occ_nsym == 4'd0) begin
            q0_reg[4*occ+:4] <= occ_rank;
          end
        end
      end else begin
        runs_err_reg <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Ranges and bytes per RE
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (state_reg == D_SCANF) begin
      nprb_reg      <= 10'd0;
      range_err_reg <= 1'b0;
      bpr_reg       <= 7'd0;
    end else if (state_reg == D_RANGE) begin
      if (rng_used) begin
        nprb_reg <= nprb_reg + {1'b0, rng_last} - {1'b0, rng_first} + 10'd1;
        rmax_reg <= rng_last;
        if ((rng_last < rng_first) || (rng_last > MAXPRB) ||
            ((rix != 3'd0) && (rng_first <= prev_last))) begin
          range_err_reg <= 1'b1;
        end
      end
      if (layer_used) begin
        bpr_reg <= bpr_reg + {4'd0, layer_qm, 1'b0} + 7'd2;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequential products
  // --------------------------------------------------------------------------
  // Phase 0 forms ND x BPR, phase 1 the LLR bytes as NPRB x 12 x ND x BPR,
  // phase 2 the task count NPRB x NOCC. One multiplier bit a cycle. A
  // precoder job has one task per PRB and 64 NL weight bytes a task.
  always @(posedge clk) begin
    if (state_reg == D_PREP) begin
      mul_a_reg <= prec_reg ? {20'd0, nl_reg} : {17'd0, bpr_reg};
      mul_b_reg <= prec_reg ? 10'd1 : {6'd0, nd_reg};
      mul_p_reg <= 24'd0;
    end else if (state_reg == D_MUL) begin
      if (count_end) begin
        case (phase_reg)
          2'd0: begin
            if (prec_reg) begin
              mul_a_reg <= {mul_p_reg[17:0], 6'd0};
            end else begin
              mul_a_reg <= {mul_p_reg[20:0], 3'd0} + {mul_p_reg[21:0], 2'd0};
            end
            mul_b_reg <= nprb_reg;
          end
          default: begin
            mul_a_reg <= {14'd0, nprb_reg};
            mul_b_reg <= prec_reg ? 10'd1 : {7'd0, nocc};
          end
        endcase
        mul_p_reg <= 24'd0;
        if (phase_reg == 2'd1) llr_need_reg <= mul_p_reg;
        if (phase_reg == 2'd2) nt_reg <= mul_p_reg[15:0];
      end else begin
        if (mul_b_reg[0]) begin
          mul_p_reg <= mul_p_reg + mul_a_reg;
        end
        mul_a_reg <= {mul_a_reg[22:0], 1'b0};
        mul_b_reg <= {1'b0, mul_b_reg[9:1]};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Buffer needs
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (state_reg == D_MUL) begin
      seg_reg <= {1'b0, omax, 8'd0} + {5'd0, omax, 4'd0} + {9'd0, omax} + {2'd0, rmax_reg};
    end
    if (state_reg == D_SIZE) begin
      acc_reg <= acc_next;
      if (count_reg == 4'd2) chan_need_reg <= acc_next;
      if (count_reg == 4'd8) mf_need_reg <= acc_next;
      if (count_reg == 4'd12) y_need_reg <= acc_next;
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // A precoder job uses CHAN, LLR and STAT only, and has no symbol window.
  // Its CHAN need is that of occasion 0, because its scan finds no data
  // symbol.
  wire fb = pass_reg;
  wire chan_used = !(irc_reg && pass_reg);
  wire y_used = !fb && !prec_reg;
  wire mf_used = !prec_reg;

  always @(posedge clk) begin
    if (state_reg == D_CHECK) begin
      check_reg[0] <= (nl_reg == 4'd0) || (nl_reg > 4'd8);
      check_reg[1] <= range_err_reg;
      check_reg[2] <= !prec_reg && ((wlast_reg < wfirst_reg) || (wlast_reg > 4'd13));
      check_reg[3] <= !prec_reg &&
                      ((dmrs_reg == 14'd0) || runs_err_reg || (nd_reg == 4'd0) || (nd_reg > 4'd12));
      check_reg[4] <= (y_used && base_reg[B_Y][5:0] != 6'd0) ||
                      (chan_used && base_reg[B_CHAN][5:0] != 6'd0) ||
                      (mf_used && base_reg[B_MF][5:0] != 6'd0) ||
                      (fb && base_reg[B_PRIOR][5:0] != 6'd0) ||
                      (base_reg[B_LLR][5:0] != 6'd0) ||
                      (base_reg[B_STAT][5:0] != 6'd0);
      check_reg[5] <= (y_used && size_reg[B_Y] < {8'd0, y_need_reg}) ||
                      (chan_used && size_reg[B_CHAN] < {8'd0, chan_need_reg});
      check_reg[6] <= (mf_used && size_reg[B_MF] < {8'd0, mf_need_reg}) ||
                      (fb && size_reg[B_PRIOR] < {8'd0, llr_need_reg});
      check_reg[7] <= (size_reg[B_LLR] < {8'd0, llr_need_reg}) ||
                      (size_reg[B_STAT] < {11'd0, nt_reg, 5'd0});
      check_reg[8] <= fb && (floor_reg == 16'd0);
      check_reg[9] <= prec_reg && (irc_reg || pass_reg);
    end
  end

  always @(posedge clk) begin
    if (state_reg == D_BEAT && beat_take && s_desc_last && (ferr_reg || s_desc_err)) begin
      status_reg <= `THM_ST_FETCH_ERR;
    end else if (state_reg == D_VERDICT) begin
      status_reg <= (check_reg != {CHECKS{1'b0}}) ? `THM_ST_DESC_ERR : `THM_ST_DONE;
    end
  end

  // --------------------------------------------------------------------------
  // Bounds, one buffer a cycle
  // --------------------------------------------------------------------------
  wire [`THM_AW-1:0] bnd_base = (count_reg == 4'd0) ? base_reg[B_MF] :
                                (count_reg == 4'd1) ? base_reg[B_LLR] : base_reg[B_STAT];
  wire [31:0] bnd_size = (count_reg == 4'd0) ? size_reg[B_MF] :
                         (count_reg == 4'd1) ? size_reg[B_LLR] : size_reg[B_STAT];

  reg [`THM_WBW-1:0] bnd_buf_reg;
  reg [`THM_AW-1:0] bnd_lo_reg;
  reg [`THM_AW-1:0] bnd_hi_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bnd_buf_reg <= 2'd0;
    end else if (state_reg == D_BND) begin
      bnd_buf_reg <= count_reg[1:0];
    end
  end

  // A precoder job writes no MF, so its MF bounds are left empty and any
  // such beat is dropped as a write error.
  wire bnd_empty = prec_reg && (count_reg == 4'd0);

  always @(posedge clk) begin
    if (state_reg == D_BND) begin
      bnd_lo_reg <= bnd_empty ? {`THM_AW{1'b0}} : bnd_base;
      bnd_hi_reg <= bnd_empty ? {`THM_AW{1'b0}} : bnd_base + {8'd0, bnd_size};
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign busy         = (state_reg != D_IDLE);
  assign head_adv     = head_adv_reg;
  assign fetch_ring   = ring_reg;
  assign m_cmd_valid  = (state_reg == D_CMD);
  assign m_cmd_addr   = cmd_addr_reg;
  assign m_cmd_len    = `THM_DESC_LEN;
  assign m_cmd_ctx    = {ring_reg, slot_reg};
  assign s_desc_ready = (state_reg == D_BEAT);
  assign m_bnd_valid  = bnd_valid_reg;
  assign m_bnd_ctx    = {ring_reg, slot_reg};
  assign m_bnd_buf    = bnd_buf_reg;
  assign m_bnd_lo     = bnd_lo_reg;
  assign m_bnd_hi     = bnd_hi_reg;

  assign rec_we       = rec_we_reg;
  assign rec_ctx      = {ring_reg, slot_reg};
  assign rec_status   = status_reg;
  assign rec_pass     = pass_reg;
  assign rec_irc      = irc_reg;
  assign rec_prec     = prec_reg;
  assign rec_norm     = norm_reg && prec_reg;
  assign rec_nl       = nl_reg;
  assign rec_qm       = prec_reg ? {`THM_QMW{1'b0}} : qm_reg & ~(16'hffff << {nl_reg, 1'b0});
  assign rec_bpr      = prec_reg ? {`THM_JBPRW{1'b0}} : bpr_reg;
  assign rec_floor    = floor_reg;
  assign rec_nrng     = nrng_reg;
  assign rec_first    = rfirst_reg;
  assign rec_last     = rlast_reg;
  assign rec_symmask  = symmask_reg;
  assign rec_q0       = q0_reg;
  assign rec_nsym     = nsym_reg;
  assign rec_omax     = omax;
  assign rec_chan     = base_reg[B_CHAN];
  assign rec_mf       = base_reg[B_MF];
  assign rec_aux      = pass_reg ? base_reg[B_PRIOR] : base_reg[B_Y];
  assign rec_llr      = base_reg[B_LLR];
  assign rec_stat     = base_reg[B_STAT];
  assign rec_tag      = tag_reg;
  assign rec_index    = index_reg;

endmodule
