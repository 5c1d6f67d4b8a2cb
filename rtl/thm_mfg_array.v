// ============================================================================
// thm_mfg_array.v : array A lanes, group sums and combine
// ============================================================================
`include "thm_defs.vh"

module thm_mfg_array #(
    parameter AW = 37
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Issue
    input  wire [    `THM_NL*`THM_NR*`THM_CW-1:0] s_h,
    input  wire [            `THM_NR*`THM_CW-1:0] s_y,
    input  wire [            `THM_MFG_GROUPS-1:0] s_valid,
    input  wire                                   s_filter,
    input  wire [          `THM_MFG_QUARTERW-1:0] s_quarter_even,
    input  wire [          `THM_MFG_QUARTERW-1:0] s_quarter_odd,
    input  wire [`THM_MFG_GROUPS*`THM_LAYERW-1:0] s_colb,
    // Accumulate, five cycles after issue
    input  wire                                   acc_first,
    // Combine, after the last accumulation
    input  wire                                   comb_en,
    input  wire                                   comb_half,
    input  wire [            `THM_MFG_GROUPS-1:0] comb_rev,
    output wire [                 `THM_LANES-1:0] m_busy,
    output wire [         `THM_MFG_GROUPS*AW-1:0] m_acc_re,
    output wire [         `THM_MFG_GROUPS*AW-1:0] m_comb_re,
    output wire [         `THM_MFG_GROUPS*AW-1:0] m_comb_im,
    // Even stream quarter of every column, for the right-hand sides
    output wire [  `THM_NL*`THM_NR*`THM_CW/4-1:0] m_row
);

  localparam PW = 34;

  genvar g;
  genvar m;

  // --------------------------------------------------------------------------
  // Stream quarters of the channel bank
  // --------------------------------------------------------------------------
  // The odd groups take a quarter of their own, which differs from that of
  // the even groups only in the half round.
  wire [1023:0] row_even;
  wire [1023:0] row_odd;

  generate
    for (g = 0; g < 8; g = g + 1) begin : g_row
      assign row_even[128*g+:128] = s_h[512*g+128*s_quarter_even+:128];
      assign row_odd[128*g+:128]  = s_h[512*g+128*s_quarter_odd+:128];
    end
  endgenerate

  wire [127:0] y_quarter = s_y[128*s_quarter_even+:128];

  assign m_row = row_even;

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  wire [32*PW-1:0] prod_re;
  wire [32*PW-1:0] prod_im;

  generate
    for (g = 0; g < 8; g = g + 1) begin : g_group
      wire [1023:0] row = (g % 2 == 1) ? row_odd : row_even;
      wire [   2:0] colb = s_colb[3*g+:3];
      wire [ 127:0] a_quarter = row[128*g+:128];
      wire [ 127:0] b_quarter = s_filter ? y_quarter : row[128*colb+:128];

      for (m = 0; m < 4; m = m + 1) begin : g_lane
        wire [31:0] a = a_quarter[32*m+:32];
        wire [31:0] b = b_quarter[32*m+:32];

        thm_cmac #(
            .AW(16),
            .BW(16),
            .PW(PW)
        ) u_cmac (
            .clk    (clk),
            .rst_n  (rst_n),
            .s_valid(s_valid[g]),
            .s_conj (1'b1),
            .s_a_re (a[15:0]),
            .s_a_im (a[31:16]),
            .s_b_re (b[15:0]),
            .s_b_im (b[31:16]),
            .m_valid(m_busy[4*g+m]),
            .m_p_re (prod_re[PW*(4*g+m)+:PW]),
            .m_p_im (prod_im[PW*(4*g+m)+:PW])
        );
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Group sums and accumulation
  // --------------------------------------------------------------------------
  // A product of 16-bit parts is at most 2^31 in magnitude, so a pair sum
  // fits 34 bits, a group sum 35 and the sum over 16 streams 37 without loss.
  reg signed [PW-1:0] pair_re_reg [0:15];
  reg signed [PW-1:0] pair_im_reg [0:15];
  reg signed [  PW:0] group_re_reg[ 0:7];
  reg signed [  PW:0] group_im_reg[ 0:7];
  reg signed [AW-1:0] acc_re_reg  [ 0:7];
  reg signed [AW-1:0] acc_im_reg  [ 0:7];

  generate
    for (g = 0; g < 16; g = g + 1) begin : g_pair
      wire signed [PW-1:0] re0 = prod_re[PW*(2*g)+:PW];
      wire signed [PW-1:0] re1 = prod_re[PW*(2*g+1)+:PW];
      wire signed [PW-1:0] im0 = prod_im[PW*(2*g)+:PW];
      wire signed [PW-1:0] im1 = prod_im[PW*(2*g+1)+:PW];

      always @(posedge clk) begin
        pair_re_reg[g] <= re0 + re1;
        pair_im_reg[g] <= im0 + im1;
      end
    end

    for (g = 0; g < 8; g = g + 1) begin : g_acc
      wire signed [PW-1:0] re0 = pair_re_reg[2*g];
      wire signed [PW-1:0] re1 = pair_re_reg[2*g+1];
      wire signed [PW-1:0] im0 = pair_im_reg[2*g];
      wire signed [PW-1:0] im1 = pair_im_reg[2*g+1];
      wire signed [AW-1:0] sum_re = {{(AW - PW - 1) {group_re_reg[g][PW]}}, group_re_reg[g]};
      wire signed [AW-1:0] sum_im = {{(AW - PW - 1) {group_im_reg[g][PW]}}, group_im_reg[g]};

      always @(posedge clk) begin
        group_re_reg[g] <= {re0[PW-1], re0} + {re1[PW-1], re1};
        group_im_reg[g] <= {im0[PW-1], im0} + {im1[PW-1], im1};
        acc_re_reg[g]   <= acc_first ? sum_re : acc_re_reg[g] + sum_re;
        acc_im_reg[g]   <= acc_first ? sum_im : acc_im_reg[g] + sum_im;
      end

      assign m_acc_re[AW*g+:AW] = acc_re_reg[g];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Combine
  // --------------------------------------------------------------------------
  // A full round conjugates where the group owns the larger index. In the
  // half round slot p takes group 2p plus the conjugate of group 2p + 1.
  reg signed [AW-1:0] comb_re_reg[0:7];
  reg signed [AW-1:0] comb_im_reg[0:7];

  generate
    for (g = 0; g < 8; g = g + 1) begin : g_comb
      wire pair_mode = comb_half && (g < 4);
      wire signed [AW-1:0] zero = {AW{1'b0}};
      wire signed [AW-1:0] xr = pair_mode ? acc_re_reg[(2*g)%8] : acc_re_reg[g];
      wire signed [AW-1:0] yr = pair_mode ? acc_re_reg[(2*g+1)%8] : zero;
      wire signed [AW-1:0] xi = pair_mode ? acc_im_reg[(2*g)%8] : (comb_rev[g] ? zero : acc_im_reg[g]);
      wire signed [AW-1:0] yi = pair_mode ? acc_im_reg[(2*g+1)%8] : (comb_rev[g] ? acc_im_reg[g] : zero);

      always @(posedge clk) begin
        if (comb_en && (pair_mode || !comb_half)) begin
          comb_re_reg[g] <= xr + yr;
          comb_im_reg[g] <= xi - yi;
        end
      end

      assign m_comb_re[AW*g+:AW] = comb_re_reg[g];
      assign m_comb_im[AW*g+:AW] = comb_im_reg[g];
    end
  endgenerate

endmodule
