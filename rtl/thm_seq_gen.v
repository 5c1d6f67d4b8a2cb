// ============================================================================
// thm_seq_gen.v : task generator of one job ring
// ============================================================================
`include "thm_defs.vh"

module thm_seq_gen #(
    parameter RING = 0
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // Job of the current slot
    output wire                            slot,
    input  wire                            job_ready,
    input  wire [            `THM_STW-1:0] job_status,
    input  wire                            job_stop,
    input  wire                            job_pass,
    input  wire                            job_irc,
    input  wire                            job_prec,
    input  wire                            job_norm,
    input  wire [            `THM_NLW-1:0] job_nl,
    input  wire [            `THM_QMW-1:0] job_qm,
    input  wire [          `THM_JBPRW-1:0] job_bpr,
    input  wire [          `THM_NRNGW-1:0] job_nrng,
    input  wire [ `THM_NRNG*`THM_PRBW-1:0] job_first,
    input  wire [ `THM_NRNG*`THM_PRBW-1:0] job_last,
    input  wire [ `THM_NOCC*`THM_SYMW-1:0] job_symmask,
    input  wire [`THM_NOCC*`THM_SYMAW-1:0] job_q0,
    input  wire [`THM_NOCC*`THM_NSYMW-1:0] job_nsym,
    input  wire [           `THM_OCCW-1:0] job_omax,
    input  wire [             `THM_AW-1:0] job_chan,
    input  wire [             `THM_AW-1:0] job_mf,
    input  wire [             `THM_AW-1:0] job_aux,
    input  wire [             `THM_AW-1:0] job_llr,
    input  wire [             `THM_AW-1:0] job_stat,
    output wire                            job_take,
    output wire                            job_done,
    // Task offer
    output wire                            offer,
    input  wire                            grant,
    output wire [           `THM_CTXW-1:0] task_ctx,
    output wire                            task_pass,
    output wire                            task_irc,
    output wire                            task_prec,
    output wire                            task_norm,
    output wire [          `THM_RANKW-1:0] task_rank,
    output wire                            task_first,
    output wire                            task_last,
    output wire [           `THM_OCCW-1:0] task_occ,
    output wire [           `THM_PRBW-1:0] task_prb,
    output wire [            `THM_NLW-1:0] task_nl,
    output wire [          `THM_NSYMW-1:0] task_nsym,
    output wire [           `THM_NREW-1:0] task_nre,
    output wire [            `THM_QMW-1:0] task_qm,
    output wire [           `THM_BPRW-1:0] task_bpr,
    output wire [           `THM_SEQW-1:0] task_seq,
    output wire [           `THM_SYMW-1:0] task_symmask,
    output wire [     `THM_SEQ_BYTESW-1:0] task_bytes,
    output wire [       `THM_SEQ_BALW-1:0] task_change,
    output wire [             `THM_AW-1:0] task_chan,
    output wire [             `THM_AW-1:0] task_cova,
    output wire [             `THM_AW-1:0] task_ya,
    output wire [             `THM_AW-1:0] task_pria,
    output wire [             `THM_AW-1:0] task_mfa,
    output wire [             `THM_AW-1:0] task_llra,
    output wire [             `THM_AW-1:0] task_sta
);

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  localparam G_IDLE = 3'd0;
  localparam G_OCC = 3'd1;
  localparam G_MUL = 3'd2;
  localparam G_ADDR = 3'd3;
  localparam G_OFFER = 3'd4;
  localparam G_END = 3'd5;

  // Field widths
  localparam OCCW = `THM_OCCW;
  localparam RNGW = `THM_NRNGW;
  localparam PRBW = `THM_PRBW;
  localparam SEQW = `THM_SEQW;
  localparam SEGW = `THM_SEGW;
  localparam BYTESW = `THM_SEQ_BYTESW;
  localparam NSYMW = `THM_NSYMW;
  localparam SYMAW = `THM_SYMAW;
  localparam SYMW = `THM_SYMW;
  localparam NREW = `THM_NREW;

  reg  [        2:0] state_reg;
  reg  [        2:0] state_next;
  reg                slot_reg;
  reg  [        2:0] step_reg;

  reg  [   OCCW-1:0] occ_reg;
  reg  [   RNGW-1:0] rng_reg;
  reg  [   PRBW-1:0] prb_reg;
  reg  [   SEQW-1:0] seq_reg;
  reg  [   SEGW-1:0] seg_occ_reg;
  reg  [   SEGW-1:0] seg_reg;
  reg  [ BYTESW-1:0] bytes_reg;
  reg  [`THM_AW-1:0] chan_reg;
  reg  [`THM_AW-1:0] cova_reg;
  reg  [`THM_AW-1:0] mfa_reg;
  reg  [`THM_AW-1:0] ya_reg;
  reg  [`THM_AW-1:0] pria_reg;
  reg  [`THM_AW-1:0] llra_reg;
  reg  [`THM_AW-1:0] sta_reg;

  wire [  NSYMW-1:0] nsym = job_nsym[NSYMW*occ_reg+:NSYMW];
  wire [  SYMAW-1:0] q0 = job_q0[SYMAW*occ_reg+:SYMAW];
  wire [   PRBW-1:0] rng_last = job_last[PRBW*rng_reg+:PRBW];
  wire [   RNGW-1:0] next_rng = rng_reg + 3'd1;
  wire [   PRBW-1:0] next_first = job_first[PRBW*next_rng+:PRBW];
  wire               prb_end = (prb_reg == rng_last);
  wire               rng_end = (rng_reg == job_nrng);
  wire               is_last = (occ_reg == job_omax) && rng_end && prb_end;
  wire [       10:0] bpr12 = {1'b0, job_bpr, 3'd0} + {2'b00, job_bpr, 2'd0};
  wire               start_ok = (job_status == `THM_ST_DONE) && !job_stop;
  wire [   NREW-1:0] nre = job_prec ? `THM_PREC_NRE : {1'b0, nsym, 3'd0} + {2'b00, nsym, 2'd0};
  wire               occ_live = job_prec || (nsym != 4'd0);
  wire               addr_step = (state_reg == G_ADDR);

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      G_IDLE:  if (job_ready) state_next = start_ok ? G_OCC : G_END;
      G_OCC: begin
        if (job_stop) begin
          state_next = G_END;
        end else if (occ_live) begin
          state_next = G_MUL;
        end
      end
      G_MUL:   if (step_reg == 3'd3) state_next = G_ADDR;
      G_ADDR:  if (step_reg == 3'd6) state_next = job_stop ? G_END : G_OFFER;
      G_OFFER: begin
        if (job_stop) begin
          state_next = G_END;
        end else if (grant) begin
          state_next = is_last ? G_END : (prb_end && rng_end) ? G_OCC : G_ADDR;
        end
      end
      default: state_next = G_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= G_IDLE;
      slot_reg  <= 1'b0;
      step_reg  <= 3'd0;
    end else begin
      state_reg <= state_next;
      step_reg  <= (state_next != state_reg) ? 3'd0 : step_reg + 3'd1;
      if (state_reg == G_END) begin
        slot_reg <= !slot_reg;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Balance change in quarter cycles, array A less array B
  // --------------------------------------------------------------------------
  // Per data symbol (12 REs), in eighth cycles: Filter takes 4 cycles an RE
  // on array A, and Solve NL (NL + 1) lane operations an RE on the first
  // pass and NL (2 NL + 1) on the feedback pass over 32 lanes of array B.
  // Whiten takes 256 NL + 8 NL (NL + 1) lane operations of array B.
  // A precoder task takes one LDL interval of 16 NL + 32 cycles, at least
  // 80, which is always more than its NL (NL + 1) / 2 cycles of array B.
  reg signed [15:0] first_per_sym;
  reg signed [15:0] fb_per_sym;
  reg        [ 4:0] gram_cycles;
  reg        [10:0] whiten_quarters;
  reg        [ 7:0] ldl_cycles;

  always @(*) begin
    case (job_nl)
      4'd1: begin
        first_per_sym   = 16'sd378;
        fb_per_sym      = -16'sd9;
        gram_cycles     = 5'd4;
        whiten_quarters = 11'd34;
        ldl_cycles      = 8'd80;
      end
      4'd2: begin
        first_per_sym   = 16'sd366;
        fb_per_sym      = -16'sd30;
        gram_cycles     = 5'd6;
        whiten_quarters = 11'd70;
        ldl_cycles      = 8'd80;
      end
      4'd3: begin
        first_per_sym   = 16'sd348;
        fb_per_sym      = -16'sd63;
        gram_cycles     = 5'd10;
        whiten_quarters = 11'd108;
        ldl_cycles      = 8'd80;
      end
      4'd4: begin
        first_per_sym   = 16'sd324;
        fb_per_sym      = -16'sd108;
        gram_cycles     = 5'd10;
        whiten_quarters = 11'd148;
        ldl_cycles      = 8'd96;
      end
      4'd5: begin
        first_per_sym   = 16'sd294;
        fb_per_sym      = -16'sd165;
        gram_cycles     = 5'd14;
        whiten_quarters = 11'd190;
        ldl_cycles      = 8'd112;
      end
      4'd6: begin
        first_per_sym   = 16'sd258;
        fb_per_sym      = -16'sd234;
        gram_cycles     = 5'd14;
        whiten_quarters = 11'd234;
        ldl_cycles      = 8'd128;
      end
      4'd7: begin
        first_per_sym   = 16'sd216;
        fb_per_sym      = -16'sd315;
        gram_cycles     = 5'd18;
        whiten_quarters = 11'd280;
        ldl_cycles      = 8'd144;
      end
      default: begin
        first_per_sym   = 16'sd168;
        fb_per_sym      = -16'sd408;
        gram_cycles     = 5'd18;
        whiten_quarters = 11'd328;
        ldl_cycles      = 8'd160;
      end
    endcase
  end

  // The change is formed from the occasion's NSYM as it stands, so it is
  // final in every cycle of the task's offer.
  wire signed [15:0] per_sym = job_pass ? fb_per_sym : first_per_sym;
  wire signed [15:0] sym_low = (nsym[0] ? per_sym : 16'sd0) + (nsym[1] ? per_sym <<< 1 : 16'sd0);
  wire signed [15:0] sym_high = (nsym[2] ? per_sym <<< 2 : 16'sd0) + (nsym[3] ? per_sym <<< 3 : 16'sd0);
  wire signed [15:0] sym_eighths = sym_low + sym_high;
  wire signed [15:0] gram_quarters = $signed({9'd0, gram_cycles, 2'd0});
  wire signed [15:0] whiten_change = -$signed({5'd0, whiten_quarters});

  // A precoder task counts its LDL interval, the larger of its array B
  // cycles and that interval, so that a run of them cannot hold the LDL
  // unit ahead of array A.
  wire signed [15:0] prec_change = gram_quarters + 16'sd64 - $signed({6'd0, ldl_cycles, 2'd0});

  // Whiten adds to array B on an IRC first pass, and an IRC task has no Gram
  // on array A.
  wire signed [15:0] task_fixed = job_prec ? prec_change :
                                  !job_irc ? gram_quarters : job_pass ? 16'sd0 : whiten_change;

  // --------------------------------------------------------------------------
  // Walk over occasions, ranges and PRBs
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      occ_reg <= 2'd0;
      rng_reg <= 3'd0;
      prb_reg <= 9'd0;
      seq_reg <= 16'd0;
    end else begin
      case (state_reg)
        G_IDLE: begin
          occ_reg  <= 2'd0;
          seq_reg  <= 16'd0;
          llra_reg <= job_llr;
          pria_reg <= job_aux;
          sta_reg  <= job_stat;
        end
        G_OCC: begin
          rng_reg     <= 3'd0;
          prb_reg     <= job_first[PRBW-1:0];
          seg_occ_reg <= {1'b0, occ_reg, 8'd0} + {5'd0, occ_reg, 4'd0} + {9'd0, occ_reg};
          bytes_reg   <= job_prec ? {4'd0, job_nl, 6'd0} : 14'd0;
          if (!occ_live) begin
            occ_reg <= occ_reg + 2'd1;
          end
        end
        G_MUL: begin
          if (nsym[step_reg[1:0]]) begin
            bytes_reg <= bytes_reg + ({3'd0, bpr12} << step_reg[1:0]);
          end
        end
        G_OFFER: begin
          if (grant && !job_stop) begin
            seq_reg  <= seq_reg + 16'd1;
            llra_reg <= llra_reg + {26'd0, bytes_reg};
            pria_reg <= pria_reg + {26'd0, bytes_reg};
            sta_reg  <= sta_reg + 40'd32;
            if (prb_end) begin
              if (rng_end) begin
                occ_reg <= occ_reg + 2'd1;
              end else begin
                rng_reg <= rng_reg + 3'd1;
                prb_reg <= next_first;
              end
            end else begin
              prb_reg <= prb_reg + 9'd1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // Balance change of the task
  reg [`THM_SEQ_BALW-1:0] change_reg;

  always @(posedge clk) begin
    if (state_reg == G_ADDR) begin
      change_reg <= (sym_eighths >>> 1) + task_fixed;
    end
  end

  // --------------------------------------------------------------------------
  // Task addresses, one add a cycle
  // --------------------------------------------------------------------------
  // An IRC segment takes 1,152 bytes of CHAN and 5,376 of MF, and an IRC
  // feedback task reads its whitened Gram record through CHAN.
  localparam [`THM_AW-1:0] WREC_OFFSET = 40'd4992;
  localparam [`THM_AW-1:0] COV_OFFSET = 40'd576;

  always @(posedge clk) begin
    if (addr_step) begin
      case (step_reg)
        3'd0: seg_reg <= seg_occ_reg + {2'd0, prb_reg};
        3'd1: begin
          chan_reg <= job_chan + (job_irc ? {19'd0, seg_reg, 10'd0} : {20'd0, seg_reg, 9'd0});
          mfa_reg  <= job_mf + {17'd0, seg_reg, 12'd0};
          ya_reg   <= job_aux + {22'd0, prb_reg, 9'd0};
        end
        3'd2: begin
          chan_reg <= chan_reg + (job_irc ? {22'd0, seg_reg, 7'd0} : {23'd0, seg_reg, 6'd0});
          mfa_reg  <= mfa_reg + (job_irc ? {19'd0, seg_reg, 10'd0} : {20'd0, seg_reg, 9'd0});
          ya_reg   <= ya_reg + {23'd0, prb_reg, 8'd0};
        end
        3'd3: begin
          mfa_reg  <= mfa_reg + {21'd0, seg_reg, 8'd0};
          cova_reg <= chan_reg + COV_OFFSET;
        end
        3'd4: if (!job_irc) mfa_reg <= mfa_reg + {22'd0, seg_reg, 7'd0};
        3'd5: begin
          mfa_reg <= mfa_reg + {28'd0, q0, 8'd0};
          if (job_irc && job_pass) chan_reg <= mfa_reg + WREC_OFFSET;
        end
        default: mfa_reg <= mfa_reg + {29'd0, q0, 7'd0};
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign slot         = slot_reg;
  assign job_take     = (state_reg == G_IDLE) && job_ready;
  assign job_done     = (state_reg == G_END);
  assign offer        = (state_reg == G_OFFER) && !job_stop;
  assign task_ctx     = {RING[0], slot_reg};
  assign task_pass    = job_pass;
  assign task_irc     = job_irc;
  assign task_prec    = job_prec;
  assign task_norm    = job_norm;
  assign task_rank    = q0;
  assign task_first   = (seq_reg == 16'd0);
  assign task_last    = is_last;
  assign task_occ     = occ_reg;
  assign task_prb     = prb_reg;
  assign task_nl      = job_nl;
  assign task_nsym    = nsym;
  assign task_nre     = nre;
  assign task_qm      = job_qm;
  // The token's BPR field is six bits wide, so a BPR of 64 is sent as 0.
  assign task_bpr     = job_bpr[`THM_BPRW-1:0];
  assign task_seq     = seq_reg;
  assign task_symmask = job_symmask[SYMW*occ_reg+:SYMW];
  assign task_bytes   = bytes_reg;
  assign task_change  = change_reg;
  assign task_chan    = chan_reg;
  assign task_cova    = cova_reg;
  assign task_ya      = ya_reg;
  assign task_pria    = pria_reg;
  assign task_mfa     = job_prec ? {`THM_AW{1'b0}} : mfa_reg;
  assign task_llra    = llra_reg;
  assign task_sta     = sta_reg;

endmodule
