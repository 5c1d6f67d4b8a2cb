// ============================================================================
// M39_miter.sv : array B lane against its M39 copy
// ============================================================================

module thm_lane_miter (
    input wire clk,
    input wire rst_n,
    input wire iss_valid,
    input wire iss_first,
    input wire iss_last,
    input wire iss_wh,
    input wire iss_wfirst,
    input wire iss_byp_src,
    input wire iss_byp_init,
    input wire wh_read
);

  localparam ACCW = 40;

  wire            trigger;
  wire            gold_s1_wh;
  wire            gate_s1_wh;
  wire            gold_s2_wh;
  wire            gate_s2_wh;
  wire            gold_s3_wh;
  wire            gate_s3_wh;
  wire [ACCW-1:0] gold_wacc_re;
  wire [ACCW-1:0] gate_wacc_re;
  wire [ACCW-1:0] gold_wacc_im;
  wire [ACCW-1:0] gate_wacc_im;
  wire [ACCW-1:0] gold_acc_new_re;
  wire [ACCW-1:0] gate_acc_new_re;
  wire [ACCW-1:0] gold_acc_new_im;
  wire [ACCW-1:0] gate_acc_new_im;
  wire [ACCW-1:0] gold_base_re;
  wire [ACCW-1:0] gate_base_re;
  wire [ACCW-1:0] gold_base_im;
  wire [ACCW-1:0] gate_base_im;
  wire [    17:0] gold_s5_r_re;
  wire [    17:0] gate_s5_r_re;
  wire [    17:0] gold_s5_r_im;
  wire [    17:0] gate_s5_r_im;
  wire [    35:0] gold_wh_res;
  wire [    35:0] gate_wh_res;
  wire [     1:0] gold_wh_satf;
  wire [     1:0] gate_wh_satf;
  wire [    79:0] gold_wh_acc;
  wire [    79:0] gate_wh_acc;
  wire            s4_valid;
  wire            s5_valid;
  wire            mac_valid;
  wire            mac_conj;
  wire [    17:0] mac_a_re;
  wire [    17:0] mac_a_im;
  wire [    17:0] mac_b_re;
  wire [    17:0] mac_b_im;
  wire            p_valid;
  wire [    37:0] p_re;
  wire [    37:0] p_im;

  // Inputs left open here are driven by free values that both sides share
  thm_lane_equiv u_equiv (
      .in_clk                  (clk),
      .in_rst_n                (rst_n),
      .in_iss_valid            (iss_valid),
      .in_iss_first            (iss_first),
      .in_iss_last             (iss_last),
      .in_iss_wh               (iss_wh),
      .in_iss_wfirst           (iss_wfirst),
      .in_iss_byp_src          (iss_byp_src),
      .in_iss_byp_init         (iss_byp_init),
      .\in_u_cmac.m_valid      (p_valid),
      .\in_u_cmac.m_p_re       (p_re),
      .\in_u_cmac.m_p_im       (p_im),
      .\gold_u_cmac.s_valid    (mac_valid),
      .\gold_u_cmac.s_conj     (mac_conj),
      .\gold_u_cmac.s_a_re     (mac_a_re),
      .\gold_u_cmac.s_a_im     (mac_a_im),
      .\gold_u_cmac.s_b_re     (mac_b_re),
      .\gold_u_cmac.s_b_im     (mac_b_im),
      .gold_s4_valid_reg       (s4_valid),
      .gold_s5_valid_reg       (s5_valid),
      .trigger                 (trigger),
      .\gold.s1_wh_reg         (gold_s1_wh),
      .\gate.s1_wh_reg         (gate_s1_wh),
      .\gold.s2_wh_reg         (gold_s2_wh),
      .\gate.s2_wh_reg         (gate_s2_wh),
      .\gold.s3_wh_reg         (gold_s3_wh),
      .\gate.s3_wh_reg         (gate_s3_wh),
      .\gold.wacc_re_reg       (gold_wacc_re),
      .\gate.wacc_re_reg       (gate_wacc_re),
      .\gold.wacc_im_reg       (gold_wacc_im),
      .\gate.wacc_im_reg       (gate_wacc_im),
      .\gold.acc_new_re_reg    (gold_acc_new_re),
      .\gate.acc_new_re_reg    (gate_acc_new_re),
      .\gold.acc_new_im_reg    (gold_acc_new_im),
      .\gate.acc_new_im_reg    (gate_acc_new_im),
      .\gold.base_re_reg       (gold_base_re),
      .\gate.base_re_reg       (gate_base_re),
      .\gold.base_im_reg       (gold_base_im),
      .\gate.base_im_reg       (gate_base_im),
      .\gold.s5_r_re_reg       (gold_s5_r_re),
      .\gate.s5_r_re_reg       (gate_s5_r_re),
      .\gold.s5_r_im_reg       (gold_s5_r_im),
      .\gate.s5_r_im_reg       (gate_s5_r_im),
      .\gold.wh_res            (gold_wh_res),
      .\gate.wh_res            (gate_wh_res),
      .\gold.wh_satf           (gold_wh_satf),
      .\gate.wh_satf           (gate_wh_satf),
      .\gold.wh_acc            (gold_wh_acc),
      .\gate.wh_acc            (gate_wh_acc)
  );

  // One MAC serves both sides. The miter proves that the two sides give it
  // the same operands in every cycle, so a MAC of their own would return the
  // same products.
  thm_cmac #(
      .AW(18),
      .BW(18)
  ) u_cmac (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(mac_valid),
      .s_conj (mac_conj),
      .s_a_re (mac_a_re),
      .s_a_im (mac_a_im),
      .s_b_re (mac_b_re),
      .s_b_im (mac_b_im),
      .m_valid(p_valid),
      .m_p_re (p_re),
      .m_p_im (p_im)
  );

  // Reset first, from any state that the two sides share
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*) if (init) assume (!rst_n);

  wire wh_same = (gold_s1_wh == gate_s1_wh) && (gold_s2_wh == gate_s2_wh) &&
                 (gold_s3_wh == gate_s3_wh);
  wire wacc_same = (gold_wacc_re == gate_wacc_re) && (gold_wacc_im == gate_wacc_im);
  wire acc_same = (gold_acc_new_re == gate_acc_new_re) && (gold_acc_new_im == gate_acc_new_im);
  wire base_same = (gold_base_re == gate_base_re) && (gold_base_im == gate_base_im);
  wire s5_same = (gold_s5_r_re == gate_s5_r_re) && (gold_s5_r_im == gate_s5_r_im);
  wire out_same = (gold_wh_res == gate_wh_res) && (gold_wh_satf == gate_wh_satf) &&
                  (gold_wh_acc == gate_wh_acc);

  always @(*) begin
    if (init) begin
      assume (!trigger);
      assume (wh_same && wacc_same && acc_same && base_same && s5_same);
    end
  end

  // Reset of the last three cycles. The copy's extra step falls in the
  // third cycle after a reset cycle.
  reg  [2:0] rst_past = 3'b000;
  always @(posedge clk) rst_past <= {rst_past[1:0], rst_n};
  wire extra = !rst_past[2] && rst_past[1] && rst_past[0];

  // Whiten sum loaded by a first step since the last reset
  reg  w1 = 1'b0;
  reg  w2 = 1'b0;
  reg  w3 = 1'b0;
  reg  wseen = 1'b1;

  always @(posedge clk) begin
    w1    <= rst_n && iss_wh && iss_wfirst;
    w2    <= rst_n && w1;
    w3    <= rst_n && w2;
    wseen <= rst_n && (wseen || w3);
  end

  // Slot sums. The sum in acc_new is position par, the one in base the
  // other; a first step two cycles after its issue loads position par.
  reg       par = 1'b0;
  reg       f1 = 1'b0;
  reg       f2 = 1'b0;
  reg [1:0] clean = 2'b11;

  always @(posedge clk) begin
    par <= !par;
    f1  <= iss_first;
    f2  <= f1;
    if (f2) clean[par] <= 1'b1;
    if (extra) clean[!par] <= 1'b0;
  end

  // Group rules. A slot's operation starts with a first step, issued at
  // least two cycles after reset, and its last step reads the sum two turns
  // of the same parity later. The bypass is taken only in the cycle that a
  // last result reaches the rounding stage. The Whiten program reads a
  // lane's result only at the last step of a run that began with a first
  // step in that lane.
  reg [1:0] first_ok = 2'b00;
  reg [1:0] first_ok_d1 = 2'b00;
  reg [1:0] first_ok_d2 = 2'b00;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_ok <= 2'b00;
    end else if (iss_first && rst_past[0]) begin
      first_ok[par] <= 1'b1;
    end
    first_ok_d1 <= first_ok;
    first_ok_d2 <= first_ok_d1;
  end

  always @(*) begin
    if (iss_valid && iss_last) assume (first_ok[par] || (iss_first && rst_n && rst_past[0]));
    if (wh_read) assume (wseen);
    if (iss_byp_src || iss_byp_init) assume (s4_valid);
  end

  // Properties
  always @(*) begin
    if (!init) begin
      assert (!trigger);
      if (rst_past[0]) assert (gold_s1_wh == gate_s1_wh);
      if (rst_past[1] || !rst_past[0]) assert (gold_s2_wh == gate_s2_wh);
      if (!extra) assert (gold_s3_wh == gate_s3_wh);
      if (wseen) assert (wacc_same);
      if (clean[par]) assert (acc_same);
      if (clean[!par]) assert (base_same);
      if (s5_valid) assert (s5_same);
      if (s4_valid) assert (clean[par]);
      if (first_ok_d2[0]) assert (clean[0]);
      if (first_ok_d2[1]) assert (clean[1]);
      if (wh_read) assert (out_same);
    end
  end

endmodule
