// ============================================================================
// thm_seq_iss_fv.sv : proof harness of the ring choice bound
// ============================================================================
`include "thm_defs.vh"

module thm_seq_iss_fv (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                `THM_RINGS-1:0] offer,
    input logic [  `THM_RINGS*`THM_SEQ_BALW-1:0] task_change,
    input logic [                `THM_RINGS-1:0] task_pass,
    input logic [                `THM_RINGS-1:0] task_irc,
    input logic [                `THM_RINGS-1:0] task_prec,
    input logic [       `THM_RINGS*`THM_NLW-1:0] task_nl,
    input logic [      `THM_RINGS*`THM_SYMW-1:0] task_symmask,
    input logic [                  `THM_NRS-1:0] m_rcmd_ready,
    input logic                                  m_tok_ready
);

  logic [`THM_RINGS-1:0] grant;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  // Offers, balance changes and the fields that steer the command sequence
  // are free. Addresses and the other token fields only ride along.
  thm_seq_iss dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .offer       (offer),
      .grant       (grant),
      .task_ctx    ({2'b10, 2'b00}),
      .task_pass   (task_pass),
      .task_irc    (task_irc),
      .task_prec   (task_prec),
      .task_norm   (2'b00),
      .task_rank   ({(`THM_RINGS * `THM_RANKW) {1'b0}}),
      .task_first  (2'b00),
      .task_last   (2'b00),
      .task_occ    ({(`THM_RINGS * `THM_OCCW) {1'b0}}),
      .task_prb    ({(`THM_RINGS * `THM_PRBW) {1'b0}}),
      .task_nl     (task_nl),
      .task_nsym   ({(`THM_RINGS * `THM_NSYMW) {1'b0}}),
      .task_nre    ({(`THM_RINGS * `THM_NREW) {1'b0}}),
      .task_qm     ({(`THM_RINGS * `THM_QMW) {1'b0}}),
      .task_bpr    ({(`THM_RINGS * `THM_BPRW) {1'b0}}),
      .task_seq    ({(`THM_RINGS * `THM_SEQW) {1'b0}}),
      .task_symmask(task_symmask),
      .task_bytes  ({(`THM_RINGS * `THM_SEQ_BYTESW) {1'b0}}),
      .task_change (task_change),
      .task_chan   ({(`THM_RINGS * `THM_AW) {1'b0}}),
      .task_cova   ({(`THM_RINGS * `THM_AW) {1'b0}}),
      .task_ya     ({(`THM_RINGS * `THM_AW) {1'b0}}),
      .task_pria   ({(`THM_RINGS * `THM_AW) {1'b0}}),
      .task_mfa    ({(`THM_RINGS * `THM_AW) {1'b0}}),
      .task_llra   ({(`THM_RINGS * `THM_AW) {1'b0}}),
      .task_sta    ({(`THM_RINGS * `THM_AW) {1'b0}}),
      .m_rcmd_valid(),
      .m_rcmd_ready(m_rcmd_ready),
      .m_rcmd_addr (),
      .m_rcmd_len  (),
      .m_rcmd_ctx  (),
      .m_tok_valid (),
      .m_tok_ready (m_tok_ready),
      .m_tok_data  (),
      .issued      (),
      .issued_ctx  ()
  );

  // --------------------------------------------------------------------------
  // Runs of passes
  // --------------------------------------------------------------------------
  // A ring that offers at a take and is not granted is passed over, and a
  // take at which it is granted or does not offer ends its run.
  logic started = 1'b0;
  logic [4:0] passed[0:1];

  wire take = dut.take;

  always @(posedge clk) begin
    if (!rst_n) begin
      started   <= 1'b1;
      passed[0] <= 5'd0;
      passed[1] <= 5'd0;
    end else if (take) begin
      passed[0] <= (offer[0] && !grant[0]) ? passed[0] + 5'd1 : 5'd0;
      passed[1] <= (offer[1] && !grant[1]) ? passed[1] + 5'd1 : 5'd0;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // The second property ties the runs to the issue stage's own count, which
  // makes the bound inductive.
  wire [4:0] own0 = (dut.passed_ring_reg == 1'b0) ? {1'b0, dut.passed_reg} : 5'd0;
  wire [4:0] own1 = (dut.passed_ring_reg == 1'b1) ? {1'b0, dut.passed_reg} : 5'd0;

  always @(*) begin
    if (started && rst_n) begin
      a_passed_bound : assert (passed[0] <= 5'd8 && passed[1] <= 5'd8);
      i_passed_count : assert (passed[0] == own0 && passed[1] == own1);
      a_one_grant : assert (grant != 2'b11 && (grant & ~offer) == 2'b00);
    end
  end

endmodule
