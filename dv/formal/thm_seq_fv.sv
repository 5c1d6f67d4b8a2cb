// ============================================================================
// thm_seq_fv.sv : proof harness of ring order and retirement
// ============================================================================
`include "thm_defs.vh"

module thm_seq_fv (
    input logic                     clk,
    input logic                     rst_n,
    input logic [      `THM_AW-1:0] cfg_cbase,
    input logic [             15:0] cfg_chead,
    input logic                     cfg_creset,
    input logic [              1:0] cfg_abort,
    input logic                     cfg_cpl_hold,
    input logic [     `THM_NRS-1:0] m_rcmd_ready,
    input logic                     m_cw_ready,
    input logic [    `THM_NCTX-1:0] s_ctx_wbusy,
    input logic                     s_wev_valid,
    input logic [              1:0] s_wev_ctx,
    input logic                     s_rev_valid,
    input logic [              1:0] s_rev_ctx,
    input logic                     s_cpl_done,
    input logic                     s_cpl_fail,
    input logic                     s_cpl_aw,
    input logic                     m_tok_ready,
    input logic                     s_ret_valid,
    input logic                     s_ret_last,
    input logic                     s_ret_err
);

  // Rings of up to three descriptors and a completion ring of four entries.
  // Software rings each doorbell once, at the start.
  (* anyconst *) wire [15:0] size0;
  (* anyconst *) wire [15:0] size1;
  (* anyconst *) wire [15:0] csize;
  (* anyconst *) wire [31:0] cfg_rtail;

  wire [ 31:0] cfg_rsize = {size1, size0};
  wire [  1:0] s_ret_ctx;

  logic               m_cw_valid;
  logic [`THM_DW-1:0] m_cw_data;
  logic [        1:0] m_cw_ctx;
  logic               m_cw_abort;
  logic               ev_cpl_ok;
  logic               ev_cpl_fail;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  thm_seq dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_enable    (1'b1),
      .cfg_rbase     ({(2 * `THM_AW) {1'b0}}),
      .cfg_rsize     (cfg_rsize),
      .cfg_rtail     (cfg_rtail),
      .cfg_rreset    (2'b00),
      .cfg_cbase     (cfg_cbase),
      .cfg_csize     (csize),
      .cfg_chead     (cfg_chead),
      .cfg_creset    (cfg_creset),
      .cfg_abort     (cfg_abort),
      .cfg_cpl_hold  (cfg_cpl_hold),
      .st_rhead      (),
      .st_ctail      (),
      .st_ring_active(),
      .st_abort_busy (),
      .st_busy       (),
      .ev_cpl_ok     (ev_cpl_ok),
      .ev_cpl_fail   (ev_cpl_fail),
      .ev_task       (),
      .m_rcmd_valid  (),
      .m_rcmd_ready  (m_rcmd_ready),
      .m_rcmd_addr   (),
      .m_rcmd_len    (),
      .m_rcmd_ctx    (),
      .s_desc_valid  (1'b0),
      .s_desc_ready  (),
      .s_desc_data   ({`THM_DW{1'b0}}),
      .s_desc_err    (1'b0),
      .s_desc_last   (1'b0),
      .m_bnd_valid   (),
      .m_bnd_ctx     (),
      .m_bnd_buf     (),
      .m_bnd_lo      (),
      .m_bnd_hi      (),
      .m_cbnd_lo     (),
      .m_cbnd_hi     (),
      .m_cw_valid    (m_cw_valid),
      .m_cw_ready    (m_cw_ready),
      .m_cw_addr     (),
      .m_cw_data     (m_cw_data),
      .m_cw_strb     (),
      .m_cw_last     (),
      .m_cw_ctx      (m_cw_ctx),
      .m_cw_abort    (m_cw_abort),
      .s_ctx_wbusy   (s_ctx_wbusy),
      .s_wev_valid   (s_wev_valid),
      .s_wev_ctx     (s_wev_ctx),
      .s_rev_valid   (s_rev_valid),
      .s_rev_ctx     (s_rev_ctx),
      .s_cpl_done    (s_cpl_done),
      .s_cpl_fail    (s_cpl_fail),
      .s_cpl_aw      (s_cpl_aw),
      .m_tok_valid   (),
      .m_tok_ready   (m_tok_ready),
      .m_tok_data    (),
      .s_ret_valid   (s_ret_valid),
      .s_ret_ready   (),
      .s_ret_ctx     (s_ret_ctx),
      .s_ret_last    (s_ret_last),
      .s_ret_err     (s_ret_err),
      .s_ret_tasks   (16'd0),
      .s_ret_flagged (16'd0),
      .s_ret_cov     ({`THM_TASKSW{1'b0}}),
      .s_ret_llr_sat (32'd0),
      .s_ret_hhy_sat (32'd0),
      .s_ret_sinr    (128'd0),
      .m_floor       ()
  );

  // --------------------------------------------------------------------------
  // Ring settings
  // --------------------------------------------------------------------------
  logic started = 1'b0;
  logic cw_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      started     <= 1'b1;
      cw_open_reg <= 1'b0;
    end else if (m_cw_valid && m_cw_ready) begin
      cw_open_reg <= 1'b1;
    end else if (s_cpl_done || s_cpl_fail) begin
      cw_open_reg <= 1'b0;
    end
  end

  // A completion write is answered once, after it is accepted, and its AW
  // comes between the two.
  always @(*) begin
    assume (size0 >= 16'd1 && size0 <= 16'd3);
    assume (size1 >= 16'd1 && size1 <= 16'd3);
    assume (csize >= 16'd2 && csize <= 16'd4);
    assume (cfg_rtail[15:0] < size0 && cfg_rtail[31:16] < size1);
    assume (cfg_chead < csize);
    if (started && rst_n) begin
      assume (!(s_cpl_done && s_cpl_fail));
      assume (!(s_cpl_done || s_cpl_fail) || cw_open_reg);
      assume (!s_cpl_aw || cw_open_reg);
    end
  end

  // --------------------------------------------------------------------------
  // Tasks in the pipeline
  // --------------------------------------------------------------------------
  // The pipeline keeps issue order, so a task retires in the order issued.
  // At most three tasks are in flight, a small size of the pipeline.
  logic [1:0] queue_reg[0:2];
  logic [1:0] queue_count;
  logic [7:0] issued_h [0:3];
  logic [7:0] retired_h[0:3];

  wire        issue = dut.issued;
  wire [1:0]  issue_ctx = dut.issued_ctx;
  wire        fetch = dut.u_dec.start && !dut.u_dec.busy;
  wire [1:0]  fetch_ctx = {dut.u_dec.start_ring, dut.u_dec.start_slot};

  assign s_ret_ctx = queue_reg[0];

  always @(*) begin
    if (started && rst_n) begin
      assume (!issue || queue_count < 2'd3);
      assume (!s_ret_valid || queue_count != 2'd0);
    end
  end

  integer n;
  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= 2'd0;
    end else begin
      if (s_ret_valid) begin
        queue_reg[0] <= queue_reg[1];
        queue_reg[1] <= queue_reg[2];
      end
      if (issue) begin
        queue_reg[queue_count-{1'b0, s_ret_valid}] <= issue_ctx;
      end
      queue_count <= queue_count + {1'b0, issue} - {1'b0, s_ret_valid};
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < 4; n = n + 1) begin
      if (fetch && fetch_ctx == n) begin
        issued_h[n]  <= 8'd0;
        retired_h[n] <= 8'd0;
      end else begin
        if (issue && issue_ctx == n) issued_h[n] <= issued_h[n] + 8'd1;
        if (s_ret_valid && s_ret_ctx == n) retired_h[n] <= retired_h[n] + 8'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Descriptors fetched, per ring
  // --------------------------------------------------------------------------
  // Each ring holds the slots of its fetched jobs in fetch order and the ring
  // position of the next completion entry.
  logic [ 1:0] jobs_reg [0:1];
  logic        first_reg[0:1];
  logic        second_reg[0:1];
  logic [15:0] next_reg [0:1];
  logic        cw_ring_reg;

  wire  [15:0] size [0:1];
  assign size[0] = size0;
  assign size[1] = size1;

  wire        entry_ring = m_cw_data[48];
  wire [15:0] entry_index = m_cw_data[47:32];
  wire [ 2:0] entry_status = m_cw_data[58:56];
  wire [15:0] entry_tasks = m_cw_data[79:64];

  genvar r;
  generate
    for (r = 0; r < 2; r = r + 1) begin : g_ring
      wire fetch_here = fetch && fetch_ctx[1] == r;
      wire done_here = ev_cpl_ok && cw_ring_reg == r;
      wire job_done = done_here && jobs_reg[r] != 2'd0;

      always @(posedge clk) begin
        if (!rst_n) begin
          jobs_reg[r] <= 2'd0;
          next_reg[r] <= 16'd0;
        end else begin
          jobs_reg[r] <= jobs_reg[r] + {1'b0, fetch_here} - {1'b0, job_done};
          if (done_here) begin
            next_reg[r] <= (next_reg[r] + 16'd1 == size[r]) ? 16'd0 : next_reg[r] + 16'd1;
          end
          if (job_done) begin
            first_reg[r] <= second_reg[r];
          end
          if (fetch_here) begin
            if (jobs_reg[r] == 2'd0 || (jobs_reg[r] == 2'd1 && job_done)) begin
              first_reg[r] <= fetch_ctx[0];
            end else begin
              second_reg[r] <= fetch_ctx[0];
            end
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (m_cw_valid) begin
      cw_ring_reg <= entry_ring;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // An entry with no job behind it is a descriptor skipped by an abort.
  wire [1:0] entry_jobs = jobs_reg[entry_ring];
  wire [1:0] entry_ctx = {entry_ring, first_reg[entry_ring]};

  always @(*) begin
    if (started && rst_n) begin
      a_ring_order : assert (!m_cw_valid || entry_index == next_reg[entry_ring]);
      a_job_order : assert (!m_cw_valid || entry_jobs == 2'd0 || m_cw_ctx == entry_ctx);
      a_all_retired : assert (!m_cw_valid || entry_jobs == 2'd0 ||
                              issued_h[entry_ctx] == retired_h[entry_ctx]);
      a_tasks : assert (!m_cw_valid || entry_jobs == 2'd0 ||
                        entry_tasks == {8'd0, retired_h[entry_ctx]});
      a_skip : assert (!m_cw_valid || entry_jobs != 2'd0 ||
                       (entry_status == `THM_ST_ABORTED && entry_tasks == 16'd0));
      a_jobs : assert (jobs_reg[0] <= 2'd2 && jobs_reg[1] <= 2'd2);
      a_abort_marked : assert (!m_cw_valid || !m_cw_abort || dut.abort_reg[m_cw_ctx]);
    end
  end

endmodule
