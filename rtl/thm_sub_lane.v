// ============================================================================
// thm_sub_lane.v : array B lane, operand registers and accumulators
// ============================================================================
`include "thm_defs.vh"

module thm_sub_lane (
    input  wire                       clk,
    input  wire                       rst_n,
    // Operation issue
    input  wire                       iss_valid,
    input  wire                       iss_slot,
    input  wire [     `THM_PARHW-1:0] iss_a_re,
    input  wire [     `THM_PARHW-1:0] iss_a_im,
    input  wire                       iss_conj,
    input  wire                       iss_src_mu,
    input  wire [    `THM_LAYERW-1:0] iss_src,
    input  wire [    `THM_LAYERW-1:0] iss_init,
    input  wire [   `THM_SUB_OPW-1:0] iss_kind,
    input  wire                       iss_first,
    input  wire                       iss_last,
    input  wire                       iss_sub,
    input  wire                       iss_high,
    input  wire [`THM_SUB_SHIFTW-1:0] iss_shift,
    input  wire                       iss_dest_x,
    input  wire [    `THM_LAYERW-1:0] iss_dest,
    input  wire                       iss_byp_src,
    input  wire                       iss_byp_init,
    // Batch load
    input  wire                       load_valid,
    input  wire                       load_slot,
    input  wire [  `THM_SUB_CREW-1:0] load_c,
    input  wire [       `THM_REW-1:0] load_mu,
    // x read
    input  wire                       x_slot,
    output wire [       `THM_REW-1:0] x_data,
    // Whiten operation
    input  wire                       iss_wh,
    input  wire [  `THM_WH_KINDW-1:0] iss_wkind,
    input  wire                       iss_wfirst,
    input  wire [    `THM_WH_OPW-1:0] iss_wa,
    input  wire [    `THM_WH_OPW-1:0] iss_wb,
    input  wire [    `THM_WH_OPW-1:0] iss_winit,
    input  wire                       iss_wlow,
    output wire [    `THM_WH_OPW-1:0] wh_res,
    output wire [   `THM_WH_SATW-1:0] wh_satf,
    output wire [   `THM_WH_ACCW-1:0] wh_acc
);

  localparam KIND_TMU = 3'd0;
  localparam KIND_FWD = 3'd1;
  localparam KIND_SCL = 3'd2;
  localparam KIND_BCK = 3'd3;

  // Fraction bits of L_R, and the shift of Whiten's scaling step
  localparam LR_FRAC = 10;
  localparam LOW_SHIFT = 6;
  localparam V_SHIFT = 17;

  localparam WKIND_SCL = 2'd1;
  localparam WKIND_BCK = 2'd2;
  localparam WKIND_TW = 2'd3;

  // Shifts of the results kept in the slot registers: T mu takes 9 to 17,
  // the substitutions 12 and scaling 17
  localparam integer FIRST_SHIFT = 9;
  localparam [5:0] SHIFT_LOW = FIRST_SHIFT[5:0];
  localparam SHIFTS = 9;

  localparam DW = 18;
  localparam PW = 38;
  localparam ACCW = 40;
  localparam [ACCW-1:0] ONE = 1;

  // --------------------------------------------------------------------------
  // Slot registers of two REs
  // --------------------------------------------------------------------------
  reg [35:0] val_reg[0:15];
  reg [31:0] mu_reg[0:15];
  reg [31:0] x_reg[0:15];

  // A result of the slot's turn before last is still in the rounding stage
  // when it is read, so it is taken from there.
  wire [15:0] res_re;
  wire [15:0] res_im;
  wire [17:0] byp_re;
  wire [17:0] byp_im;
  wire [35:0] src_val = iss_byp_src ? {byp_im, byp_re} : val_reg[{iss_slot, iss_src}];
  wire [35:0] init_val = iss_byp_init ? {byp_im, byp_re} : val_reg[{iss_slot, iss_init}];
  wire [31:0] src_mu = mu_reg[{iss_slot, iss_src}];

  wire signed [DW-1:0] b_re = iss_src_mu ? {{2{src_mu[15]}}, src_mu[15:0]} : src_val[17:0];
  wire signed [DW-1:0] b_im = iss_src_mu ? {{2{src_mu[31]}}, src_mu[31:16]} : src_val[35:18];

  // Whiten takes the multiplier in its own cycles. Scaling multiplies the
  // row's own word, the other steps the word that the group sends to all
  // four lanes.
  wire [35:0] wh_b = (iss_wkind == WKIND_SCL) ? iss_winit : iss_wb;
  wire mac_conj = iss_wh ? (iss_wkind == WKIND_BCK || iss_wkind == WKIND_TW) : iss_conj;
  wire signed [DW-1:0] mac_a_re = iss_wh ? iss_wa[17:0] : iss_a_re;
  wire signed [  DW-1:0] mac_a_im = iss_wh ? ((iss_wkind == WKIND_SCL) ? 18'd0 : iss_wa[35:18]) :
                                             iss_a_im;
  wire signed [DW-1:0] mac_b_re = iss_wh ? wh_b[17:0] : b_re;
  wire signed [DW-1:0] mac_b_im = iss_wh ? wh_b[35:18] : b_im;

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_x
      assign x_data[32*g+:32] = x_reg[{x_slot, g[2:0]}];
    end
  endgenerate

  // Whiten stages
  reg                    s1_wh_reg;
  reg         [     1:0] s1_wkind_reg;
  reg                    s1_wfirst_reg;
  reg                    s1_wlow_reg;
  reg                    s1_whigh_reg;
  reg         [    35:0] s1_winit_reg;
  reg                    s2_wh_reg;
  reg         [     1:0] s2_wkind_reg;
  reg                    s2_wfirst_reg;
  reg                    s2_wlow_reg;
  reg                    s2_whigh_reg;
  reg         [    35:0] s2_winit_reg;
  reg                    s3_wh_reg;
  reg         [     1:0] s3_wkind_reg;
  reg                    s3_wfirst_reg;
  reg                    s3_wlow_reg;
  reg                    s3_whigh_reg;
  reg         [    35:0] s3_winit_reg;
  reg         [     1:0] s4_wkind_reg;
  reg         [ACCW-1:0] wacc_re_reg;
  reg         [ACCW-1:0] wacc_im_reg;

  // --------------------------------------------------------------------------
  // MAC
  // --------------------------------------------------------------------------
  wire                   p_valid;
  wire signed [  PW-1:0] p_re;
  wire signed [  PW-1:0] p_im;

  thm_cmac #(
      .AW(DW),
      .BW(DW)
  ) u_cmac (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(iss_valid),
      .s_conj (mac_conj),
      .s_a_re (mac_a_re),
      .s_a_im (mac_a_im),
      .s_b_re (mac_b_re),
      .s_b_im (mac_b_im),
      .m_valid(p_valid),
      .m_p_re (p_re),
      .m_p_im (p_im)
  );

  // --------------------------------------------------------------------------
  // Initial term, beside the MAC
  // --------------------------------------------------------------------------
  reg        s1_slot_reg;
  reg [ 2:0] s1_kind_reg;
  reg        s1_first_reg;
  reg        s1_last_reg;
  reg        s1_sub_reg;
  reg        s1_high_reg;
  reg [ 5:0] s1_shift_reg;
  reg        s1_dest_x_reg;
  reg [ 2:0] s1_dest_reg;
  reg [35:0] s1_b_reg;
  reg [35:0] s1_init_reg;
  reg [31:0] s1_mu_reg;

  always @(posedge clk) begin
    s1_slot_reg   <= iss_slot;
    s1_kind_reg   <= iss_kind;
    s1_first_reg  <= iss_first;
    s1_last_reg   <= iss_last;
    s1_sub_reg    <= iss_sub;
    s1_high_reg   <= iss_high;
    s1_shift_reg  <= iss_shift;
    s1_dest_x_reg <= iss_dest_x;
    s1_dest_reg   <= iss_dest;
    s1_b_reg      <= {b_im, b_re};
    s1_init_reg   <= init_val;
    s1_mu_reg     <= src_mu;
  end

  function [ACCW-1:0] init_term;
    input [2:0] kind;
    input high;
    input [5:0] shift;
    input [17:0] b;
    input [17:0] init;
    reg [ACCW-1:0] b_ext;
    reg [ACCW-1:0] init_ext;
    reg [ACCW-1:0] sign_term;
    reg [ACCW-1:0] half;
    begin
      b_ext     = {{(ACCW - 18) {b[17]}}, b};
      init_ext  = {{(ACCW - 18) {init[17]}}, init};
      sign_term = high ? (b_ext << 18) : {ACCW{1'b0}};
      half      = (shift == 6'd0) ? {ACCW{1'b0}} : (ONE << (shift - 6'd1));
      case (kind)
        KIND_TMU:           init_term = ~((init_ext << 15) | half);
        KIND_FWD, KIND_BCK: init_term = ~((init_ext << 12) | (ONE << 11));
        KIND_SCL:           init_term = sign_term | half;
        default:            init_term = sign_term + half;  // bias
      endcase
    end
  endfunction

  reg            s2_slot_reg;
  reg            s2_first_reg;
  reg            s2_last_reg;
  reg            s2_sub_reg;
  reg [    31:0] s2_mu_reg;
  reg [     5:0] s2_shift_reg;
  reg            s2_dest_x_reg;
  reg [     2:0] s2_dest_reg;
  reg [ACCW-1:0] s2_init_re_reg;
  reg [ACCW-1:0] s2_init_im_reg;

  always @(posedge clk) begin
    s2_slot_reg <= s1_slot_reg;
    s2_first_reg <= s1_first_reg;
    s2_last_reg <= s1_last_reg;
    s2_sub_reg <= s1_sub_reg;
    s2_mu_reg <= s1_mu_reg;
    s2_shift_reg <= s1_shift_reg;
    s2_dest_x_reg <= s1_dest_x_reg;
    s2_dest_reg <= s1_dest_reg;
    s2_init_re_reg <= init_term(
        s1_kind_reg, s1_high_reg, s1_shift_reg, s1_b_reg[17:0], s1_init_reg[17:0]
    );
    s2_init_im_reg <= init_term(
        s1_kind_reg, s1_high_reg, s1_shift_reg, s1_b_reg[35:18], s1_init_reg[35:18]
    );
  end

  reg        s3_slot_reg;
  reg        s3_last_reg;
  reg        s3_sub_reg;
  reg [31:0] s3_mu_reg;
  reg [ 5:0] s3_shift_reg;
  reg        s3_dest_x_reg;
  reg [ 2:0] s3_dest_reg;

  always @(posedge clk) begin
    s3_slot_reg   <= s2_slot_reg;
    s3_last_reg   <= s2_last_reg;
    s3_sub_reg    <= s2_sub_reg;
    s3_mu_reg     <= s2_mu_reg;
    s3_shift_reg  <= s2_shift_reg;
    s3_dest_x_reg <= s2_dest_x_reg;
    s3_dest_reg   <= s2_dest_reg;
  end

  // --------------------------------------------------------------------------
  // Accumulate
  // --------------------------------------------------------------------------
  // The two slots reach this stage on alternate cycles, and their sums rotate
  // through base and acc_new instead of being indexed. A sum that subtracts
  // its products is kept inverted, because ~(s - p) = ~s + p lets every cycle
  // add. A skipped turn multiplies by a zero word and carries the sum on.
  reg [ACCW-1:0] acc_new_re_reg;
  reg [ACCW-1:0] acc_new_im_reg;
  reg [ACCW-1:0] base_re_reg;
  reg [ACCW-1:0] base_im_reg;

  // The upper half is formed for both carries to keep the add off one ripple
  // chain at any synthesis effort.
  localparam LOW = ACCW / 2;

  function [ACCW-1:0] split_add;
    input [ACCW-1:0] a;
    input [ACCW-1:0] b;
    reg [LOW:0] low;
    reg [ACCW-LOW-1:0] high0;
    reg [ACCW-LOW-1:0] high1;
    begin
      low       = {1'b0, a[LOW-1:0]} + {1'b0, b[LOW-1:0]};
      high0     = a[ACCW-1:LOW] + b[ACCW-1:LOW];
      high1     = a[ACCW-1:LOW] + b[ACCW-1:LOW] + 1'b1;
      split_add = {low[LOW] ? high1 : high0, low[LOW-1:0]};
    end
  endfunction

  always @(posedge clk) begin
    base_re_reg <= s2_first_reg ? s2_init_re_reg : acc_new_re_reg;
    base_im_reg <= s2_first_reg ? s2_init_im_reg : acc_new_im_reg;
    acc_new_re_reg <= split_add(
        base_re_reg, s3_wh_reg ? {ACCW{1'b0}} : {{(ACCW - PW) {p_re[PW-1]}}, p_re}
    );
    acc_new_im_reg <= split_add(
        base_im_reg, s3_wh_reg ? {ACCW{1'b0}} : {{(ACCW - PW) {p_im[PW-1]}}, p_im}
    );
  end

  reg                  s4_valid_reg;
  reg                  s4_slot_reg;
  reg                  s4_inv_reg;
  reg     [SHIFTS-1:0] s4_pick_reg;
  integer              pi;
  reg     [      31:0] s4_mu_reg;
  reg     [       5:0] s4_shift_reg;
  reg                  s4_dest_x_reg;
  reg     [       2:0] s4_dest_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= p_valid && s3_last_reg;
    end
  end

  always @(posedge clk) begin
    s4_slot_reg  <= s3_slot_reg;
    s4_mu_reg    <= s3_mu_reg;
    s4_shift_reg <= s3_shift_reg;
    s4_inv_reg   <= s3_sub_reg;
    for (pi = 0; pi < SHIFTS; pi = pi + 1) begin
      s4_pick_reg[pi] <= (s3_shift_reg == SHIFT_LOW + pi[5:0]);
    end
    s4_dest_x_reg <= s3_dest_x_reg;
    s4_dest_reg   <= s3_dest_reg;
  end

  // --------------------------------------------------------------------------
  // Shift and saturate
  // --------------------------------------------------------------------------
  // Bias results add mu one stage after the shift, which keeps the variable
  // shift and the add apart. For a 16-bit mu, sat_16(mu + sat_18(r)) equals
  // sat_16(mu + r).
  function [17:0] shift_sat;
    input [ACCW-1:0] acc;
    input [5:0] shift;
    reg [ACCW-1:0] shifted;
    begin
      shifted = $signed(acc) >>> shift;
      if ((&shifted[ACCW-1:17]) || !(|shifted[ACCW-1:17])) begin
        shift_sat = shifted[17:0];
      end else begin
        shift_sat = shifted[ACCW-1] ? 18'h20000 : 18'h1ffff;
      end
    end
  endfunction

  function [15:0] add_sat;
    input [17:0] r;
    input [15:0] mu;
    reg [18:0] x;
    begin
      x = {r[17], r} + {{3{mu[15]}}, mu};
      if (x[18:15] == 4'b0000 || x[18:15] == 4'b1111) begin
        add_sat = x[15:0];
      end else begin
        add_sat = x[18] ? 16'h8000 : 16'h7fff;
      end
    end
  endfunction

  // The saturation tests run on the stored sum, before it is inverted back,
  // to keep the bypass into the MAC pre-add short. Inversion does not change
  // the outcome of the test. The shift arrives one-hot and selects by AND-OR,
  // so the nine shifts of T mu add no priority chain.
  function [17:0] bypass_sat;
    input [ACCW-1:0] acc;
    input [SHIFTS-1:0] pick;
    input inv;
    reg [17:0] limit;
    reg [17:0] bits;
    reg fits;
    reg [ACCW-1:0] upper;
    integer p;
    begin
      limit = (acc[ACCW-1] ^ inv) ? 18'h20000 : 18'h1ffff;
      bits  = 18'd0;
      fits  = 1'b0;
      for (p = 0; p < SHIFTS; p = p + 1) begin
        upper = $signed(acc) >>> (FIRST_SHIFT + p + 17);
        fits  = fits | (pick[p] & ((&upper) | !(|upper)));
        bits  = bits | ({18{pick[p]}} & acc[FIRST_SHIFT+p+:18]);
      end
      bypass_sat = fits ? (bits ^ {18{inv}}) : limit;
    end
  endfunction

  // Bias results, which are never inverted, take the variable shift.
  reg        s5_valid_reg;
  reg        s5_slot_reg;
  reg [ 2:0] s5_dest_reg;
  reg [31:0] s5_mu_reg;
  reg [17:0] s5_r_re_reg;
  reg [17:0] s5_r_im_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg && s4_dest_x_reg;
    end
  end

  always @(posedge clk) begin
    s5_slot_reg <= s4_slot_reg;
    s5_dest_reg <= s4_dest_reg;
    s5_mu_reg   <= s4_mu_reg;
    s5_r_re_reg <= shift_sat(acc_new_re_reg, s4_shift_reg);
    s5_r_im_reg <= shift_sat(acc_new_im_reg, s4_shift_reg);
  end

  assign res_re = add_sat(s5_r_re_reg, s5_mu_reg[15:0]);
  assign res_im = add_sat(s5_r_im_reg, s5_mu_reg[31:16]);
  assign byp_re = bypass_sat(acc_new_re_reg, s4_pick_reg, s4_inv_reg);
  assign byp_im = bypass_sat(acc_new_im_reg, s4_pick_reg, s4_inv_reg);

  // --------------------------------------------------------------------------
  // Register writes
  // --------------------------------------------------------------------------
  integer i;

  // A load and the last result of the batch before can meet in one slot. The
  // load wins, because the bypass has already passed that result on.
  always @(posedge clk) begin
    if (s4_valid_reg && !s4_dest_x_reg) begin
      val_reg[{s4_slot_reg, s4_dest_reg}] <= {byp_im, byp_re};
    end
    if (load_valid) begin
      for (i = 0; i < 8; i = i + 1) begin
        val_reg[{load_slot, i[2:0]}] <= load_c[36*i+:36];
        mu_reg[{load_slot, i[2:0]}]  <= load_mu[32*i+:32];
      end
    end
  end

  always @(posedge clk) begin
    if (s5_valid_reg) begin
      x_reg[{s5_slot_reg, s5_dest_reg}] <= {res_im, res_re};
    end
  end

  // --------------------------------------------------------------------------
  // Whiten sums
  // --------------------------------------------------------------------------
  // Substitution sums subtract their products and are kept inverted, as the
  // slot sums are. Scaling adds the same sign term as the slot scaling, and a
  // Gram sum is kept exact for the normalization after it.
  always @(posedge clk) begin
    if (!rst_n) begin
      s1_wh_reg <= 1'b0;
      s2_wh_reg <= 1'b0;
      s3_wh_reg <= 1'b0;
    end else begin
      s1_wh_reg <= iss_wh;
      s2_wh_reg <= s1_wh_reg;
      s3_wh_reg <= s2_wh_reg;
    end
  end

  function [ACCW-1:0] wh_term;
    input [1:0] kind;
    input high;
    input low;
    input [17:0] init;
    reg [ACCW-1:0] init_ext;
    begin
      init_ext = {{(ACCW - 18) {init[17]}}, init};
      case (kind)
        WKIND_SCL: wh_term = (high ? (init_ext << 18) : {ACCW{1'b0}}) | (ONE << (V_SHIFT - 1));
        WKIND_TW: wh_term = {ACCW{1'b0}};
        default:
        wh_term = low ? ~(init_ext << LOW_SHIFT) : ~((init_ext << LR_FRAC) | (ONE << (LR_FRAC - 1)));
      endcase
    end
  endfunction

  // The initial term is only wiring, inversion and a select, so it is formed
  // in the accumulate stage and the word travels instead of the 40-bit term.
  wire [ACCW-1:0] wterm_re = wh_term(s3_wkind_reg, s3_whigh_reg, s3_wlow_reg, s3_winit_reg[17:0]);
  wire [ACCW-1:0] wterm_im = wh_term(s3_wkind_reg, s3_whigh_reg, s3_wlow_reg, s3_winit_reg[35:18]);

  always @(posedge clk) begin
    s1_wkind_reg  <= iss_wkind;
    s1_wfirst_reg <= iss_wfirst;
    s1_whigh_reg  <= iss_wa[17];
    s1_wlow_reg   <= iss_wlow;
    s1_winit_reg  <= iss_winit;
    s2_wkind_reg  <= s1_wkind_reg;
    s2_wfirst_reg <= s1_wfirst_reg;
    s2_whigh_reg  <= s1_whigh_reg;
    s2_wlow_reg   <= s1_wlow_reg;
    s2_winit_reg  <= s1_winit_reg;
    s3_wkind_reg  <= s2_wkind_reg;
    s3_wfirst_reg <= s2_wfirst_reg;
    s3_whigh_reg  <= s2_whigh_reg;
    s3_wlow_reg   <= s2_wlow_reg;
    s3_winit_reg  <= s2_winit_reg;
    s4_wkind_reg  <= s3_wkind_reg;
    if (s3_wh_reg) begin
      wacc_re_reg <= split_add(
          s3_wfirst_reg ? wterm_re : wacc_re_reg, {{(ACCW - PW) {p_re[PW-1]}}, p_re}
      );
      wacc_im_reg <= split_add(
          s3_wfirst_reg ? wterm_im : wacc_im_reg, {{(ACCW - PW) {p_im[PW-1]}}, p_im}
      );
    end
  end

  wire wh_inv = (s4_wkind_reg != WKIND_SCL);

  // Rounded word with its saturation in bit 18
  function [18:0] wh_sat;
    input [ACCW-1:0] acc;
    input inv;
    input scale;
    reg [17:0] limit;
    reg [17:0] bits;
    reg fits;
    begin
      limit = (acc[ACCW-1] ^ inv) ? 18'h20000 : 18'h1ffff;
      if (scale) begin
        fits = (&acc[ACCW-1:V_SHIFT+17]) || !(|acc[ACCW-1:V_SHIFT+17]);
        bits = acc[V_SHIFT+17:V_SHIFT];
      end else begin
        fits = (&acc[ACCW-1:LR_FRAC+17]) || !(|acc[ACCW-1:LR_FRAC+17]);
        bits = acc[LR_FRAC+17:LR_FRAC];
      end
      wh_sat = fits ? {1'b0, bits ^ {18{inv}}} : {1'b1, limit};
    end
  endfunction

  wire [18:0] wh_re = wh_sat(wacc_re_reg, wh_inv, !wh_inv);
  wire [18:0] wh_im = wh_sat(wacc_im_reg, wh_inv, !wh_inv);

  assign wh_res  = {wh_im[17:0], wh_re[17:0]};
  assign wh_satf = {wh_im[18], wh_re[18]};
  assign wh_acc  = {wacc_im_reg, wacc_re_reg};

endmodule
