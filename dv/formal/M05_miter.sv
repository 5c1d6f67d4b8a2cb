// ============================================================================
// M05_miter.sv : task generator against its M05 copy
// ============================================================================
`include "thm_defs.vh"

module thm_seq_gen_miter (
    input wire               clk,
    input wire               rst_n,
    input wire               job_ready,
    input wire [        2:0] job_status,
    input wire               job_stop,
    input wire               job_pass,
    input wire               job_irc,
    input wire               job_prec,
    input wire               job_norm,
    input wire [        3:0] job_nl,
    input wire [       15:0] job_qm,
    input wire [        6:0] job_bpr,
    input wire [        2:0] job_nrng,
    input wire [       71:0] job_first,
    input wire [       71:0] job_last,
    input wire [       55:0] job_symmask,
    input wire [       15:0] job_q0,
    input wire [       15:0] job_nsym,
    input wire [        1:0] job_omax,
    input wire [`THM_AW-1:0] job_chan,
    input wire [`THM_AW-1:0] job_mf,
    input wire [`THM_AW-1:0] job_aux,
    input wire [`THM_AW-1:0] job_llr,
    input wire [`THM_AW-1:0] job_stat,
    input wire               grant
);

  localparam G_IDLE = 3'd0;

  wire        gold_offer;
  wire        gate_offer;
  wire [15:0] gold_change;
  wire [15:0] gate_change;
  wire [ 2:0] gold_state,  gate_state;
  wire [ 2:0] gold_step,   gate_step;
  wire [ 1:0] gold_occ,    gate_occ;
  wire [ 2:0] gold_rng,    gate_rng;
  wire [ 8:0] gold_prb,    gate_prb;

  thm_seq_gen u_gold (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_ready  (job_ready),
      .job_status (job_status),
      .job_stop   (job_stop),
      .job_pass   (job_pass),
      .job_irc    (job_irc),
      .job_prec   (job_prec),
      .job_norm   (job_norm),
      .job_nl     (job_nl),
      .job_qm     (job_qm),
      .job_bpr    (job_bpr),
      .job_nrng   (job_nrng),
      .job_first  (job_first),
      .job_last   (job_last),
      .job_symmask(job_symmask),
      .job_q0     (job_q0),
      .job_nsym   (job_nsym),
      .job_omax   (job_omax),
      .job_chan   (job_chan),
      .job_mf     (job_mf),
      .job_aux    (job_aux),
      .job_llr    (job_llr),
      .job_stat   (job_stat),
      .grant      (grant),
      .offer      (gold_offer),
      .task_change(gold_change),
      .state_reg  (gold_state),
      .step_reg   (gold_step),
      .occ_reg    (gold_occ),
      .rng_reg    (gold_rng),
      .prb_reg    (gold_prb)
  );

  thm_seq_gen_gate u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_ready  (job_ready),
      .job_status (job_status),
      .job_stop   (job_stop),
      .job_pass   (job_pass),
      .job_irc    (job_irc),
      .job_prec   (job_prec),
      .job_norm   (job_norm),
      .job_nl     (job_nl),
      .job_qm     (job_qm),
      .job_bpr    (job_bpr),
      .job_nrng   (job_nrng),
      .job_first  (job_first),
      .job_last   (job_last),
      .job_symmask(job_symmask),
      .job_q0     (job_q0),
      .job_nsym   (job_nsym),
      .job_omax   (job_omax),
      .job_chan   (job_chan),
      .job_mf     (job_mf),
      .job_aux    (job_aux),
      .job_llr    (job_llr),
      .job_stat   (job_stat),
      .grant      (grant),
      .offer      (gate_offer),
      .task_change(gate_change),
      .state_reg  (gate_state),
      .step_reg   (gate_step),
      .occ_reg    (gate_occ),
      .rng_reg    (gate_rng),
      .prb_reg    (gate_prb)
  );

  // Reset first, from one start state on both sides
  reg init = 1'b1;
  always @(posedge clk) init <= 1'b0;
  always @(*)
    if (init)
      assume (!rst_n && gold_state == gate_state && gold_step == gate_step && gold_occ == gate_occ && gold_rng == gate_rng &&
              gold_prb == gate_prb);

  // The sequencer writes a context's record only while the context is free,
  // and frees it only after the generator has left the job. So the record
  // can change only in a cycle where the generator is idle.
  always @(posedge clk)
    if (!init && $past(gold_state) != G_IDLE && gold_state != G_IDLE)
      assume (job_pass == $past(job_pass) && job_irc == $past(job_irc) && job_prec == $past(job_prec) &&
              job_nl == $past(job_nl) && job_nsym == $past(job_nsym));

  // Walk, offers and the balance change of every offered task. The walk
  // registers are the same logic on both sides, and asserting them equal
  // keeps the induction to states that both sides can share.
  always @(*)
    if (!init) begin
      assert (gold_state == gate_state && gold_step == gate_step && gold_occ == gate_occ &&
              gold_rng == gate_rng && gold_prb == gate_prb);
      assert (gold_offer == gate_offer);
      if (gold_offer) assert (gold_change == gate_change);
    end

endmodule
