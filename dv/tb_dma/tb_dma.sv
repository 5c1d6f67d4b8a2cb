// ============================================================================
// tb_dma.sv : DMA testbench with stream and write scoreboards
// ============================================================================
`timescale 1ns/1ps
`include "thm_defs.vh"

// Width of every DUT output joined in one vector
`define TB_DMA_OUT_W (2 * (5 + 40 + 8 + 3 + 2 + 4 + 3 + 1) + 512 + 64 + 1 + 1 + 1 + 1 \
                      + `THM_NRS + `THM_NRD * 515 + `THM_NWS + `THM_NCTX + 14)

module tb_dma;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int          NRS        = `THM_NRS;
  localparam int          NRD        = `THM_NRD;
  localparam int          NWS        = `THM_NWS;
  localparam int          NCTX       = `THM_NCTX;
  localparam logic [39:0] WR_BASE    = 40'h20_0000_0000;    // one 1 MB window per source and context
  localparam logic [39:0] RD_ERR     = 40'h30_0000_0000;    // read error windows
  localparam int          WR_ERR_CTX = 2;                    // context whose LLR window fails
  localparam int          WINDOW     = 1 << 20;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.27 clk = ~clk;

  logic [`THM_IDW-1:0]        m_axi_awid;
  logic [`THM_AW-1:0]         m_axi_awaddr;
  logic [`THM_AXI_LENW-1:0]   m_axi_awlen;
  logic [`THM_AXI_SIZEW-1:0]  m_axi_awsize;
  logic [`THM_AXI_BURSTW-1:0] m_axi_awburst;
  logic [`THM_AXI_CACHEW-1:0] m_axi_awcache;
  logic [`THM_AXI_PROTW-1:0]  m_axi_awprot;
  logic                       m_axi_awvalid;
  logic                       m_axi_awready;
  logic [`THM_DW-1:0]         m_axi_wdata;
  logic [`THM_SW-1:0]         m_axi_wstrb;
  logic                       m_axi_wlast;
  logic                       m_axi_wvalid;
  logic                       m_axi_wready;
  logic [`THM_IDW-1:0]        m_axi_bid;
  logic [`THM_AXI_RESPW-1:0]  m_axi_bresp;
  logic                       m_axi_bvalid;
  logic                       m_axi_bready;
  logic [`THM_IDW-1:0]        m_axi_arid;
  logic [`THM_AW-1:0]         m_axi_araddr;
  logic [`THM_AXI_LENW-1:0]   m_axi_arlen;
  logic [`THM_AXI_SIZEW-1:0]  m_axi_arsize;
  logic [`THM_AXI_BURSTW-1:0] m_axi_arburst;
  logic [`THM_AXI_CACHEW-1:0] m_axi_arcache;
  logic [`THM_AXI_PROTW-1:0]  m_axi_arprot;
  logic                       m_axi_arvalid;
  logic                       m_axi_arready;
  logic [`THM_IDW-1:0]        m_axi_rid;
  logic [`THM_DW-1:0]         m_axi_rdata;
  logic [`THM_AXI_RESPW-1:0]  m_axi_rresp;
  logic                       m_axi_rlast;
  logic                       m_axi_rvalid;
  logic                       m_axi_rready;

  logic [NRS-1:0]    rcmd_valid = '0;
  logic [NRS-1:0]    rcmd_ready;
  logic [NRS*40-1:0] rcmd_addr = '0;
  logic [NRS*16-1:0] rcmd_len = '0;
  logic [NRS*2-1:0]  rcmd_ctx = '0;
  logic [NRD-1:0]    rdat_valid;
  logic [NRD-1:0]    rdat_ready = '0;
  logic [NRD*512-1:0] rdat_data;
  logic [NRD-1:0]    rdat_err;
  logic [NRD-1:0]    rdat_last;
  logic [NWS-1:0]    wr_valid = '0;
  logic [NWS-1:0]    wr_ready;
  logic [NWS*40-1:0] wr_addr = '0;
  logic [NWS*512-1:0] wr_data = '0;
  logic [NWS*64-1:0] wr_strb = '0;
  logic [NWS-1:0]    wr_last = '0;
  logic [NWS*2-1:0]  wr_ctx = '0;
  logic              bnd_valid = '0;
  logic [1:0]        bnd_ctx = '0;
  logic [1:0]        bnd_buf = '0;
  logic [39:0]       bnd_lo = '0;
  logic [39:0]       bnd_hi = '0;
  logic [39:0]       cbnd_lo;
  logic [39:0]       cbnd_hi;
  logic [NCTX-1:0]   ctx_wbusy;
  logic              wev_valid;
  logic [1:0]        wev_ctx;
  logic              rev_valid;
  logic [1:0]        rev_ctx;
  logic              cpl_done;
  logic              cpl_fail;
  logic [5:0]        perf_ids;

  // Two DUTs, one with the shipped receive rings and one with every ring at
  // its minimum depth. Only the selected one sees traffic.
  localparam int OUT_W = `TB_DMA_OUT_W;

  logic             use_min = 1'b0;
  logic [OUT_W-1:0] outs_shipped;
  logic [OUT_W-1:0] outs_min;

  tb_dma_dut #(.MIN_RINGS(0)) u_dma     (.active(!use_min), .outs(outs_shipped), .*);
  tb_dma_dut #(.MIN_RINGS(1)) u_dma_min (.active(use_min),  .outs(outs_min),     .*);

  assign {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
          m_axi_awprot, m_axi_awvalid, m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wvalid,
          m_axi_bready, m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
          m_axi_arcache, m_axi_arprot, m_axi_arvalid, m_axi_rready, rcmd_ready, rdat_valid,
          rdat_data, rdat_err, rdat_last, wr_ready, ctx_wbusy, wev_valid, wev_ctx, rev_valid,
          rev_ctx, cpl_done, cpl_fail, perf_ids} = use_min ? outs_min : outs_shipped;

  thm_axi_mem u_mem (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axi_awid     (m_axi_awid),
    .s_axi_awaddr   (m_axi_awaddr),
    .s_axi_awlen    (m_axi_awlen),
    .s_axi_awsize   (m_axi_awsize),
    .s_axi_awburst  (m_axi_awburst),
    .s_axi_awvalid  (m_axi_awvalid),
    .s_axi_awready  (m_axi_awready),
    .s_axi_wdata    (m_axi_wdata),
    .s_axi_wstrb    (m_axi_wstrb),
    .s_axi_wlast    (m_axi_wlast),
    .s_axi_wvalid   (m_axi_wvalid),
    .s_axi_wready   (m_axi_wready),
    .s_axi_bid      (m_axi_bid),
    .s_axi_bresp    (m_axi_bresp),
    .s_axi_bvalid   (m_axi_bvalid),
    .s_axi_bready   (m_axi_bready),
    .s_axi_arid     (m_axi_arid),
    .s_axi_araddr   (m_axi_araddr),
    .s_axi_arlen    (m_axi_arlen),
    .s_axi_arsize   (m_axi_arsize),
    .s_axi_arburst  (m_axi_arburst),
    .s_axi_arvalid  (m_axi_arvalid),
    .s_axi_arready  (m_axi_arready),
    .s_axi_rid      (m_axi_rid),
    .s_axi_rdata    (m_axi_rdata),
    .s_axi_rresp    (m_axi_rresp),
    .s_axi_rlast    (m_axi_rlast),
    .s_axi_rvalid   (m_axi_rvalid),
    .s_axi_rready   (m_axi_rready)
  );

  // ==========================================================================
  // Scoreboard types
  // ==========================================================================
  typedef struct packed {
    logic [39:0] addr;
    logic        err;
    logic        last;
  } read_beat_t;

  typedef struct packed {
    logic [39:0]  addr;
    logic [63:0]  strb;
    logic [511:0] data;
    logic         last;
    logic [1:0]   ctx;
    logic [31:0]  seq;
  } write_beat_t;

  typedef struct packed {
    logic         kept;
    logic [1:0]   ctx;
    logic [39:0]  addr;
  } source_beat_t;

  typedef struct packed {
    logic [1:0]  src;
    logic [1:0]  ctx;
    logic [39:0] addr;
    logic [7:0]  len;
  } burst_t;

  // Kinds of command traffic
  typedef enum int {MIX_RANDOM, MIX_SLOT, MIX_RE144, MIX_IRC} mix_t;

  // ==========================================================================
  // Test state
  // ==========================================================================
  int           seed;
  string        test_case;
  int           passed;
  int           failed;
  int           shown;
  longint       cycle;

  // Knobs of the running phase
  mix_t         mix;
  int           cmd_budget   [NRS];
  int           wr_budget    [NWS];
  int           ready_pct    [NRD];
  int           cmd_gap_pct;
  int           oob_pct;
  int           rd_err_pct;
  int           gate_pri2;                   // 0 free, 1 a whole command behind, 2 a few beats behind

  // Bounds
  logic [39:0]  buf_lo       [NCTX][3];
  logic [39:0]  buf_hi       [NCTX][3];

  // Read scoreboard
  read_beat_t   rd_exp       [NRD][$];
  int           rd_cmds_done [NRD];
  int           rd_beats     [NRD];
  int           rd_errs      [NRD];
  int           rev_count    [NCTX];
  int           rev_cmd_min  [NCTX];
  int           rev_beat_max [NCTX];

  // Write scoreboard
  write_beat_t  wr_exp       [NWS][$];
  burst_t       aw_seen      [$];
  burst_t       b_wait       [$];
  int           w_beat;
  longint       w_first;
  int           w_span;
  int           w_span_beats;
  int           w_ready_low;
  int           pending      [NCTX];
  int           idle_for     [NCTX];
  bit           busy_prev    [NCTX];
  int           wev_count    [NCTX];
  int           wev_min      [NCTX];
  int           wev_max      [NCTX];
  int           dropped      [NCTX];
  longint       last_drop    [NCTX];
  int           cpl_ok_exp;
  int           cpl_fail_exp;
  int           cpl_ok_seen;
  int           cpl_fail_seen;

  // Every accepted beat of a source, by acceptance order
  source_beat_t source_log   [NWS][int];
  int           source_count [NWS];

  // Command generators
  int           cmd_task     [NRS];
  int           cmd_step     [NRS];
  logic [39:0]  cpl_next;

  // Write generators
  int           wr_left      [NWS];
  logic [39:0]  wr_next      [NWS];
  logic [39:0]  wr_end       [NWS];
  logic [1:0]   wr_tctx      [NWS];

  // IRC first pass: the record run of an MF task, then its RE run
  bit           mf_irc;
  bit           wr_nolast    [NWS];
  logic [39:0]  re_next;
  int           re_beats;
  int           mf_records;

  // COV reader paced as the LDL unit takes records, one every COV_PERIOD
  // cycles, and the cycles it waited for a beat once under way
  localparam int COV_PERIOD = 288;
  localparam int COV_FILL   = 4;                             // records in the shipped ring of 36 beats
  bit           cov_paced;
  longint       cov_slot_start;
  int           cov_in_record;
  int           cov_records;
  int           cov_total;
  int           cov_starved;
  int           cov_fill_wait;

  // Reader stability
  bit           rd_wait      [NRD];
  logic [513:0] rd_hold      [NRD];

  // Occupancy
  longint       ids_sum;
  longint       ids_cycles;

  // First cycle after reset
  bit           reset_shot;
  longint       shot_cycle = -1;
  logic         rst_prev;

  // ==========================================================================
  // Common tasks
  // ==========================================================================
  task automatic fail(input string what);
    failed++;
    if (shown < 40) $display("ERROR: [%0d] %s", cycle, what);
    shown++;
  endtask

  task automatic expect_true(input bit cond, input string what);
    if (cond) passed++;
    else      fail(what);
  endtask

  function automatic int rnd(input int lo, input int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic logic [511:0] rnd_beat();
    logic [511:0] v;
    for (int k = 0; k < 16; k++) v[32*k +: 32] = $urandom;
    return v;
  endfunction

  function automatic logic [39:0] window(input int src, input int ctx);
    return WR_BASE + 40'((src * NCTX + ctx) * WINDOW);
  endfunction

  function automatic bit reads_empty();
    for (int j = 0; j < NRD; j++) if (rd_exp[j].size() != 0) return 0;
    return 1;
  endfunction

  function automatic bit writes_empty();
    for (int s = 0; s < NWS; s++) if (wr_exp[s].size() != 0) return 0;
    for (int c = 0; c < NCTX; c++) if (pending[c] != 0) return 0;
    return b_wait.size() == 0 && aw_seen.size() == 0;
  endfunction

  function automatic bit generators_done();
    for (int s = 0; s < NRS; s++) if (cmd_budget[s] != 0 || rcmd_valid[s]) return 0;
    for (int s = 0; s < NWS; s++) if (wr_budget[s] != 0 || wr_left[s] != 0 || wr_valid[s]) return 0;
    return 1;
  endfunction

  // ==========================================================================
  // Read commands
  // ==========================================================================
  // Command shapes of the slot mix follow the per-task commands of the read
  // streams (8 layers of 256-QAM, 72 or 144 REs).
  task automatic next_command(input int s, output logic [39:0] addr, output int len);
    int nre;
    nre = (mix == MIX_RE144) ? 144 : 72;
    if (mix == MIX_RANDOM) begin
      case (rnd(0, 9))
        0:       len = rnd(1, 64);
        1:       len = rnd(60000, 65535);
        2, 3:    len = rnd(1, 20000);
        default: len = rnd(1, 4096);
      endcase
      if (rnd(0, 99) < rd_err_pct) begin
        addr = RD_ERR + 40'(rnd(0, 65535));
      end else begin
        addr = {8'($urandom), 32'($urandom)};
        if (addr > 40'hFF_FFFE_0000) addr = addr - 40'h100_0000;
        if (addr[39:32] == WR_BASE[39:32] || addr[39:32] == RD_ERR[39:32]) addr[39] = ~addr[39];
      end
    end else begin
      case (s)
        `THM_RS_DESC: begin
          addr = 40'h01_0000_0000 + 40'(128 * cmd_task[s]);
          len  = 128;
        end
        `THM_RS_CHAN: begin
          addr = 40'h02_0000_0000 + 40'(((mix == MIX_IRC) ? 1152 : 576) * cmd_task[s]);
          len  = 64 * 9;
        end
        `THM_RS_Y: begin
          addr = 40'h03_0000_0000 + 40'(64 * (3276 * cmd_step[s] + 12 * (cmd_task[s] % 273)));
          len  = 768;
        end
        `THM_RS_PRI1, `THM_RS_PRI2: begin
          addr = 40'h04_0000_0000 + 40'(nre * 64 * cmd_task[s]) + 40'(8 * (cmd_task[s] % 8));
          len  = nre * 64;
        end
        `THM_RS_COV: begin
          addr = 40'h02_0000_0000 + 40'(1152 * cmd_task[s] + 576);
          len  = 576;
        end
        default: begin
          addr = 40'h05_0000_0000 + 40'(4992 * cmd_task[s]);
          len  = nre * 32;
        end
      endcase
      if (rnd(0, 99) < rd_err_pct) addr = RD_ERR + 40'(rnd(0, 65535));
    end
  endtask

  // Expected beats of one accepted command, for each of the stream's readers
  task automatic expect_command(input int s, input logic [39:0] addr, input int len, input logic [1:0] ctx);
    logic [39:0] first, final_beat, a;
    read_beat_t  b;
    int          errs;
    first      = {addr[39:6], 6'd0};
    final_beat = addr + 40'(len - 1);
    final_beat = {final_beat[39:6], 6'd0};
    errs = 0;
    for (a = first; a <= final_beat; a += 64) begin
      b.addr = a;
      b.err  = u_mem.in_ranges(a, a + 64, 1);
      b.last = (a == final_beat);
      errs  += b.err;
      if (s == `THM_RS_PRI2) begin
        rd_exp[`THM_RD_PRI2_MU].push_back(b);
        rd_exp[`THM_RD_PRI2_DMP].push_back(b);
      end else begin
        rd_exp[(s > `THM_RS_PRI2) ? s + 1 : s].push_back(b);
      end
    end
    if (errs != 0) begin
      rev_cmd_min[ctx]++;
      rev_beat_max[ctx] += errs;
    end
  endtask

  // ==========================================================================
  // Write sources
  // ==========================================================================
  // Tasks of one source are runs of consecutive beats with last on the final
  // one. Some runs lie wholly outside the bounds, and on windows whose end is
  // beat aligned some start inside and run past the end.
  task automatic start_write_task(input int s);
    logic [39:0] lo, hi, base;
    int          beats, bytes, ctx;
    int          kind;
    ctx = (s == `THM_WS_CPL) ? 0 : rnd(0, NCTX - 1);
    wr_tctx[s] = 2'(ctx);
    if (s == `THM_WS_CPL) begin
      wr_next[s] = cpl_next;
      wr_end[s]  = cpl_next + 64;
      cpl_next   = (cpl_next + 64 >= cbnd_hi) ? cbnd_lo : cpl_next + 64;
      wr_left[s] = 1;
      return;
    end
    lo    = buf_lo[ctx][s];
    hi    = buf_hi[ctx][s];
    base  = window(s, ctx);
    if (s == `THM_WS_MF && mf_irc) begin
      start_irc_mf_task(ctx, lo, hi);
      return;
    end
    case (s)
      `THM_WS_MF:   bytes = 32 * ((mix == MIX_RE144) ? 144 : rnd(1, 72));
      `THM_WS_LLR:  bytes = (rnd(0, 3) == 0) ? rnd(1, 200) : rnd(1, 144 * 64);
      default:      bytes = 32;
    endcase
    kind = (rnd(0, 99) < oob_pct) ? rnd(1, 3) : 0;
    if (kind == 3 && hi[5:0] != 0) kind = 1;
    case (kind)
      0: begin
        if (s == `THM_WS_STAT) begin
          wr_next[s] = lo + 40'(32 * rnd(0, int'((hi - lo) / 32) - 1));
        end else if (s == `THM_WS_MF) begin
          wr_next[s] = lo + 40'(32 * rnd(0, int'((hi - lo - 40'(bytes)) / 32)));
        end else begin
          wr_next[s] = lo + 40'(rnd(0, int'(hi - lo) - bytes));
        end
      end
      1: wr_next[s] = base + 40'(64 * rnd(0, int'((lo - base) / 64) - 160));
      2: wr_next[s] = {hi[39:6] + 34'd1, 6'd0} + 40'(64 * rnd(0, 500));
      default: wr_next[s] = hi - 40'(64 * rnd(1, 3));
    endcase
    wr_end[s]  = wr_next[s] + 40'(bytes);
    beats      = int'((wr_end[s] - 1) >> 6) - int'(wr_next[s] >> 6) + 1;
    wr_left[s] = beats;
  endtask

  // An IRC first-pass task writes its 6-beat whitened Gram record at
  // 4,992 bytes into its segment of 5,376, without last, and then its REs
  // from the rank of its first symbol, with last on the final beat.
  task automatic start_irc_mf_task(input int ctx, input logic [39:0] lo, input logic [39:0] hi);
    int          segs, seg, rank, nsym;
    logic [39:0] seg_base;
    segs       = int'((hi - lo) / 5376);
    seg        = rnd(0, segs - 1);
    nsym       = rnd(1, 6);
    rank       = rnd(0, 12 - nsym);
    seg_base   = lo + 40'(5376 * seg);
    wr_next[`THM_WS_MF]   = seg_base + 40'd4992;
    wr_end[`THM_WS_MF]    = seg_base + 40'd5376;
    wr_left[`THM_WS_MF]   = 6;
    wr_nolast[`THM_WS_MF] = 1;
    re_next    = seg_base + 40'(384 * rank);
    re_beats   = 6 * nsym;
    mf_records++;
  endtask

  // Drives the next beat of a source's current task
  task automatic drive_write_beat(input int s);
    logic [39:0]  a, beat_addr;
    logic [63:0]  strb;
    beat_addr = {wr_next[s][39:6], 6'd0};
    strb = '0;
    for (int b = 0; b < 64; b++) begin
      a = beat_addr + 40'(b);
      strb[b] = (a >= wr_next[s]) && (a < wr_end[s]);
    end
    wr_valid[s]               <= 1'b1;
    wr_addr[40*s +: 40]       <= beat_addr;
    wr_data[512*s +: 512]     <= rnd_beat();
    wr_strb[64*s +: 64]       <= strb;
    wr_last[s]                <= (wr_left[s] == 1) && !wr_nolast[s];
    wr_ctx[2*s +: 2]          <= wr_tctx[s];
  endtask

  function automatic bit beat_in_bounds(input int s, input logic [1:0] ctx, input logic [39:0] addr);
    if (s == `THM_WS_CPL) return addr >= cbnd_lo && addr < cbnd_hi;
    return addr >= buf_lo[ctx][s] && addr < buf_hi[ctx][s];
  endfunction

  // ==========================================================================
  // Engine
  // ==========================================================================
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      clear_traffic();
      rst_prev <= 1'b0;
    end else begin
      rst_prev <= 1'b1;
      monitor_reads();
      monitor_writes();
      monitor_reports();
      drive_commands();
      drive_writes();
      drive_readers();
      if (!rst_prev && reset_shot) fire_reset_shot();
      for (int c = 0; c < NCTX; c++) busy_prev[c] = pending[c] > 0;
    end
  end

  task automatic clear_traffic();
    for (int j = 0; j < NRD; j++) begin
      rd_exp[j].delete();
      rd_wait[j] = 0;
    end
    for (int s = 0; s < NWS; s++) begin
      wr_exp[s].delete();
      wr_left[s] = 0;
      wr_nolast[s] = 0;
      source_log[s].delete();
      source_count[s] = 0;
    end
    for (int c = 0; c < NCTX; c++) begin
      pending[c]  = 0;
      idle_for[c] = 0;
      busy_prev[c] = 0;
    end
    aw_seen.delete();
    b_wait.delete();
    w_beat     = 0;
    rcmd_valid <= '0;
    wr_valid   <= '0;
    rdat_ready <= '0;
  endtask

  // --------------------------------------------------------------------------
  // Readers
  // --------------------------------------------------------------------------
  task automatic monitor_reads();
    read_beat_t   e;
    logic [511:0] d, want;
    for (int j = 0; j < NRD; j++) begin
      if (rd_wait[j] && (!rdat_valid[j] || rd_hold[j] !== {rdat_data[512*j +: 512], rdat_err[j], rdat_last[j]}))
        fail($sformatf("reader %0d: valid dropped or payload changed before ready", j));
      rd_wait[j] = rdat_valid[j] && !rdat_ready[j];
      rd_hold[j] = {rdat_data[512*j +: 512], rdat_err[j], rdat_last[j]};

      if (rdat_valid[j] && rdat_ready[j]) begin
        d = rdat_data[512*j +: 512];
        if (rd_exp[j].size() == 0) begin
          fail($sformatf("reader %0d: beat with no command outstanding", j));
        end else begin
          e = rd_exp[j].pop_front();
          want = e.err ? '0 : u_mem.peek_beat(e.addr);
          if (d !== want || rdat_err[j] !== e.err || rdat_last[j] !== e.last)
            fail($sformatf("reader %0d beat %h: data %s err %0d last %0d, expected err %0d last %0d",
                           j, e.addr, (d === want) ? "ok" : "wrong", rdat_err[j], rdat_last[j], e.err, e.last));
          else
            passed++;
          rd_beats[j]++;
          rd_errs[j] += rdat_err[j];
          if (e.last) rd_cmds_done[j]++;
        end
      end
    end
  endtask

  task automatic drive_readers();
    logic [NRD-1:0] r;
    for (int j = 0; j < NRD; j++) r[j] = (rnd(0, 99) < ready_pct[j]);
    if (cov_paced) r[`THM_RD_COV] = pace_cov();
    if (gate_pri2 == 1 && rd_cmds_done[`THM_RD_PRI2_DMP] >= rd_cmds_done[`THM_RD_PRI2_MU])
      r[`THM_RD_PRI2_DMP] = 1'b0;
    if (gate_pri2 == 2) begin
      if (rd_beats[`THM_RD_PRI2_DMP] >= rd_beats[`THM_RD_PRI2_MU]) r[`THM_RD_PRI2_DMP] = 1'b0;
      if (rd_beats[`THM_RD_PRI2_MU] - rd_beats[`THM_RD_PRI2_DMP] >= 8) r[`THM_RD_PRI2_MU] = 1'b0;
    end
    rdat_ready <= r;
  endtask

  // A record starts COV_PERIOD cycles after the one before it started, or
  // later if it is not yet in. Every cycle inside a record, and every cycle
  // after a record's start time, without a valid beat counts as a wait. The
  // first COV_FILL records are requested together at the start, where every
  // stream's first bursts share the read IDs and the R channel, so their
  // waits are counted apart. The ring's lead is judged on the records after
  // them, each requested as its ring space frees.
  function automatic bit pace_cov();
    if (rdat_valid[`THM_RD_COV] && rdat_ready[`THM_RD_COV]) begin
      if (cov_in_record == 0) cov_slot_start = cycle + COV_PERIOD;
      cov_in_record++;
      if (cov_in_record == 9) begin
        cov_in_record = 0;
        cov_records++;
      end
    end
    if (cov_in_record == 0 && cycle < cov_slot_start) return 1'b0;
    if (!rdat_valid[`THM_RD_COV] && cov_records > 0 && cov_records < cov_total) begin
      if (cov_records < COV_FILL) cov_fill_wait++;
      else                        cov_starved++;
    end
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  task automatic drive_commands();
    logic [39:0] a;
    int          len;
    logic [1:0]  ctx;
    for (int s = 0; s < NRS; s++) begin
      if (rcmd_valid[s] && rcmd_ready[s]) begin
        expect_command(s, rcmd_addr[40*s +: 40], int'(rcmd_len[16*s +: 16]), rcmd_ctx[2*s +: 2]);
        if (shot_cycle >= 0 && s == `THM_RS_CHAN)
          $display("reset: command presented in the first cycle accepted after %0d cycles", cycle - shot_cycle);
        rcmd_valid[s] <= 1'b0;
        if (mix != MIX_RANDOM) begin
          if (s == `THM_RS_Y && cmd_step[s] < 5) begin
            cmd_step[s]++;
          end else begin
            cmd_step[s] = 0;
            cmd_task[s]++;
          end
        end
      end
      if ((!rcmd_valid[s] || rcmd_ready[s]) && cmd_budget[s] != 0 && rnd(0, 99) >= cmd_gap_pct) begin
        next_command(s, a, len);
        ctx = 2'(rnd(0, NCTX - 1));
        rcmd_valid[s]          <= 1'b1;
        rcmd_addr[40*s +: 40]  <= a;
        rcmd_len[16*s +: 16]   <= 16'(len);
        rcmd_ctx[2*s +: 2]     <= ctx;
        cmd_budget[s]--;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Write sources
  // --------------------------------------------------------------------------
  task automatic drive_writes();
    write_beat_t e;
    logic [1:0]  ctx;
    for (int s = 0; s < NWS; s++) begin
      if (wr_valid[s] && wr_ready[s]) begin
        e.addr = wr_addr[40*s +: 40];
        e.strb = wr_strb[64*s +: 64];
        e.data = wr_data[512*s +: 512];
        e.last = wr_last[s];
        e.ctx  = wr_ctx[2*s +: 2];
        e.seq  = 32'(source_count[s]);
        ctx    = e.ctx;
        source_log[s][source_count[s]] = '{beat_in_bounds(s, ctx, e.addr), ctx, e.addr};
        source_count[s]++;
        if (shot_cycle >= 0 && s == `THM_WS_CPL) begin
          $display("reset: write presented in the first cycle accepted after %0d cycles", cycle - shot_cycle);
          shot_cycle = -1;
        end
        if (beat_in_bounds(s, ctx, e.addr)) begin
          wr_exp[s].push_back(e);
          if (s != `THM_WS_CPL) pending[ctx]++;
        end else begin
          dropped[ctx]++;
          last_drop[ctx] = cycle;
          idle_for[ctx]  = 0;
          wev_min[ctx] = 1;
          wev_max[ctx]++;
        end
        wr_valid[s] <= 1'b0;
        wr_left[s]--;
        wr_next[s] = {wr_next[s][39:6] + 34'd1, 6'd0};
        if (wr_left[s] == 0 && wr_nolast[s]) begin
          wr_nolast[s] = 0;
          wr_next[s]   = re_next;
          wr_end[s]    = re_next + 40'(64 * re_beats);
          wr_left[s]   = re_beats;
        end
      end
      if (!wr_valid[s] || wr_ready[s]) begin
        if (wr_left[s] == 0 && wr_budget[s] != 0 && rnd(0, 99) >= cmd_gap_pct) begin
          start_write_task(s);
          wr_budget[s]--;
        end
        if (wr_left[s] != 0) drive_write_beat(s);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Memory port writes
  // --------------------------------------------------------------------------
  task automatic monitor_writes();
    write_beat_t e;
    burst_t      bu;
    int          w;
    logic [63:0] s;
    if (m_axi_awvalid && m_axi_awready) begin
      bu.addr = m_axi_awaddr;
      bu.len  = m_axi_awlen;
      w = int'((m_axi_awaddr - WR_BASE) >> 20);
      if (m_axi_awaddr < WR_BASE || w >= NWS * NCTX) begin
        fail($sformatf("write burst at %h outside every write window", m_axi_awaddr));
        w = 0;
      end
      bu.src = 2'(w / NCTX);
      bu.ctx = 2'(w % NCTX);
      aw_seen.push_back(bu);
      expect_true(m_axi_awid == 5'd0, "AWID not zero");
      expect_true(m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000, "AWCACHE or AWPROT wrong");
    end
    if (m_axi_arvalid && m_axi_arready)
      expect_true(m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000, "ARCACHE or ARPROT wrong");

    // Span of the last burst on W
    if (!m_axi_wready && w_beat != 0) w_ready_low++;
    if (m_axi_wvalid && m_axi_wready) begin
      if (w_beat == 0) w_first = cycle;
      if (m_axi_wlast) begin
        w_span       = int'(cycle - w_first) + 1;
        w_span_beats = w_beat + 1;
      end
    end

    if (m_axi_wvalid && m_axi_wready && aw_seen.size() != 0) begin
      bu = aw_seen[0];
      if (wr_exp[bu.src].size() == 0) begin
        fail($sformatf("write beat at %h of source %0d not expected", bu.addr + 40'(64 * w_beat), bu.src));
      end else begin
        e = wr_exp[bu.src].pop_front();
        s = m_axi_wstrb;
        if (e.addr !== bu.addr + 40'(64 * w_beat) || s !== e.strb)
          fail($sformatf("source %0d: beat at %h strobes %h, expected %h strobes %h",
                         bu.src, bu.addr + 40'(64 * w_beat), s, e.addr, e.strb));
        else begin
          for (int b = 0; b < 64; b++)
            if (e.strb[b] && m_axi_wdata[8*b +: 8] !== e.data[8*b +: 8]) begin
              fail($sformatf("source %0d: data of beat %h byte %0d", bu.src, e.addr, b));
              break;
            end
          passed++;
        end
        if (e.last && !m_axi_wlast)
          fail($sformatf("source %0d: burst at %h runs past a beat with last", bu.src, bu.addr));
        if (e.ctx != bu.ctx && bu.src != `THM_WS_CPL)
          fail($sformatf("source %0d: beat of context %0d in the window of context %0d", bu.src, e.ctx, bu.ctx));
        if (m_axi_wlast && !e.last && w_beat < 15 && e.addr[11:6] != 6'h3f)
          check_burst_close(int'(bu.src), bu.addr, w_beat + 1, e);
        source_log[bu.src].delete(int'(e.seq));
      end
      if (m_axi_wlast) begin
        b_wait.push_back(aw_seen.pop_front());
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end

    if (m_axi_bvalid && m_axi_bready) begin
      if (b_wait.size() == 0) begin
        fail("write response with no burst outstanding");
      end else begin
        bu = b_wait.pop_front();
        if (bu.src == `THM_WS_CPL) begin
          if (m_axi_bresp == 2'b00) cpl_ok_exp++;
          else                      cpl_fail_exp++;
        end else begin
          pending[bu.ctx] -= int'(bu.len) + 1;
          if (m_axi_bresp != 2'b00) begin
            wev_min[bu.ctx] = 1;
            wev_max[bu.ctx] += int'(bu.len) + 1;
          end
        end
      end
    end
  endtask

  // A burst shorter than 16 beats that neither ends on a beat with last nor
  // at a 4 KB boundary must end because the source's next beat does not
  // follow it or is dropped. That beat is either accepted already or still
  // presented, since the DMA can only see it on the port.
  task automatic check_burst_close(input int s, input logic [39:0] addr, input int beats, input write_beat_t e);
    source_beat_t next;
    logic [1:0]   ctx;
    if (source_log[s].exists(int'(e.seq) + 1)) begin
      next = source_log[s][int'(e.seq) + 1];
    end else if (wr_valid[s]) begin
      ctx  = wr_ctx[2*s +: 2];
      next = '{beat_in_bounds(s, ctx, wr_addr[40*s +: 40]), ctx, wr_addr[40*s +: 40]};
    end else begin
      fail($sformatf("source %0d: burst at %h closed after %0d beats with no beat after it", s, addr, beats));
      return;
    end
    expect_true(!(next.kept && next.ctx == e.ctx && next.addr == e.addr + 40'd64),
                $sformatf("source %0d: burst at %h closed after %0d beats, beat %h follows it", s, addr, beats, next.addr));
  endtask

  // --------------------------------------------------------------------------
  // Reports to the sequencer
  // --------------------------------------------------------------------------
  // A context must show busy in the cycle after its beat is accepted, since
  // the sequencer may retire the job as soon as the busy bit is low. A
  // dropped beat may stay queued behind other beats of its source, so the
  // bit is required to fall only once every write has been answered.
  task automatic monitor_reports();
    for (int c = 0; c < NCTX; c++) begin
      if (busy_prev[c] && !ctx_wbusy[c])
        fail($sformatf("context %0d: wbusy low with %0d beats queued or unanswered", c, pending[c]));
      if (writes_empty()) idle_for[c]++;
      else                idle_for[c] = 0;
      if (idle_for[c] == 32 && ctx_wbusy[c])
        fail($sformatf("context %0d: wbusy still high 32 cycles after the last write response (last drop at %0d)",
                       c, last_drop[c]));
      if (pending[c] < 0) begin
        fail($sformatf("context %0d: more responses than beats", c));
        pending[c] = 0;
      end
    end
    if (wev_valid) wev_count[wev_ctx]++;
    if (rev_valid) rev_count[rev_ctx]++;
    if (cpl_done)  cpl_ok_seen++;
    if (cpl_fail)  cpl_fail_seen++;
    if (cpl_ok_seen > cpl_ok_exp)     fail("m_cpl_done without an OKAY completion response");
    if (cpl_fail_seen > cpl_fail_exp) fail("m_cpl_fail without a failed completion response");
    if (cpl_ok_seen > cpl_ok_exp)     cpl_ok_seen = cpl_ok_exp;
    if (cpl_fail_seen > cpl_fail_exp) cpl_fail_seen = cpl_fail_exp;
    if (perf_ids > 6'd32) fail($sformatf("m_perf_ids %0d above 32", perf_ids));
    ids_sum += longint'(perf_ids);
    ids_cycles++;
  endtask

  // --------------------------------------------------------------------------
  // First cycle after reset
  // --------------------------------------------------------------------------
  // A command on CHAN and a completion write are presented in the first
  // cycle that the DUT is out of reset. The completion bounds are static
  // inputs, so the write needs no bounds load.
  task automatic fire_reset_shot();
    logic [511:0] d;
    reset_shot = 0;
    shot_cycle = cycle;
    rcmd_valid[`THM_RS_CHAN]                <= 1'b1;
    rcmd_addr[40*`THM_RS_CHAN +: 40]        <= 40'h02_0000_0020;
    rcmd_len[16*`THM_RS_CHAN +: 16]         <= 16'd576;
    rcmd_ctx[2*`THM_RS_CHAN +: 2]           <= 2'd1;
    wr_next[`THM_WS_CPL] = cbnd_lo;
    wr_end[`THM_WS_CPL]  = cbnd_lo + 64;
    wr_left[`THM_WS_CPL] = 1;
    wr_tctx[`THM_WS_CPL] = 0;
    drive_write_beat(`THM_WS_CPL);
  endtask

  // ==========================================================================
  // Phase control
  // ==========================================================================
  task automatic load_bounds(input bit unaligned_llr);
    logic [39:0] base;
    int          size;
    for (int c = 0; c < NCTX; c++)
      for (int b = 0; b < 3; b++) begin
        base = window(b, c) + 40'h4_0000;
        size = (b == `THM_WB_STAT) ? 32 * rnd(64, 2048) : 64 * rnd(512, 4096);
        if (b == `THM_WB_LLR && unaligned_llr && c < 2) size += rnd(1, 63);
        buf_lo[c][b] = base + 40'(64 * rnd(0, 64));
        buf_hi[c][b] = buf_lo[c][b] + 40'(size);
        @(posedge clk);
        bnd_valid <= 1'b1;
        bnd_ctx   <= 2'(c);
        bnd_buf   <= 2'(b);
        bnd_lo    <= buf_lo[c][b];
        bnd_hi    <= buf_hi[c][b];
      end
    @(posedge clk);
    bnd_valid <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic clear_counts();
    for (int c = 0; c < NCTX; c++) begin
      rev_count[c]    = 0;
      rev_cmd_min[c]  = 0;
      rev_beat_max[c] = 0;
      wev_count[c]    = 0;
      wev_min[c]      = 0;
      wev_max[c]      = 0;
      dropped[c]      = 0;
    end
    for (int j = 0; j < NRD; j++) begin
      rd_cmds_done[j] = 0;
      rd_beats[j]     = 0;
      rd_errs[j]      = 0;
    end
    for (int s = 0; s < NRS; s++) begin
      cmd_task[s] = 0;
      cmd_step[s] = 0;
    end
    cpl_ok_exp    = 0;
    cpl_fail_exp  = 0;
    cpl_ok_seen   = 0;
    cpl_fail_seen = 0;
    ids_sum       = 0;
    ids_cycles    = 0;
  endtask

  task automatic set_ready(input int pct_low, input int pct_high);
    for (int j = 0; j < NRD; j++) ready_pct[j] = rnd(pct_low, pct_high);
  endtask

  task automatic start_traffic(input int cmds, input int writes);
    for (int s = 0; s < NRS; s++) cmd_budget[s] = cmds;
    for (int s = 0; s < NWS; s++) wr_budget[s] = writes;
  endtask

  // Waits for every generator and scoreboard to drain, then checks the
  // event counts of the phase.
  task automatic finish_phase(input string name, input int limit);
    longint start;
    start = cycle;
    while (!(generators_done() && reads_empty() && writes_empty()) && cycle - start < limit)
      @(posedge clk);
    if (cycle - start >= limit) begin
      fail($sformatf("%s: traffic did not drain within %0d cycles", name, limit));
      for (int j = 0; j < NRD; j++)
        if (rd_exp[j].size() != 0) $display("  reader %0d: %0d beats outstanding", j, rd_exp[j].size());
      for (int s = 0; s < NWS; s++)
        if (wr_exp[s].size() != 0) $display("  source %0d: %0d beats outstanding", s, wr_exp[s].size());
      for (int c = 0; c < NCTX; c++)
        if (pending[c] != 0) $display("  context %0d: %0d beats without response", c, pending[c]);
      return;
    end
    repeat (40) @(posedge clk);
    for (int c = 0; c < NCTX; c++) begin
      expect_true(rev_count[c] >= rev_cmd_min[c] && rev_count[c] <= rev_beat_max[c],
                  $sformatf("%s: context %0d has %0d read error reports, expected %0d to %0d",
                            name, c, rev_count[c], rev_cmd_min[c], rev_beat_max[c]));
      expect_true(wev_count[c] >= wev_min[c] && wev_count[c] <= wev_max[c],
                  $sformatf("%s: context %0d has %0d write error reports, expected %0d to %0d",
                            name, c, wev_count[c], wev_min[c], wev_max[c]));
      expect_true(!ctx_wbusy[c], $sformatf("%s: context %0d busy after drain", name, c));
    end
    expect_true(cpl_ok_seen == cpl_ok_exp && cpl_fail_seen == cpl_fail_exp,
                $sformatf("%s: completion reports %0d done %0d failed, expected %0d and %0d",
                          name, cpl_ok_seen, cpl_fail_seen, cpl_ok_exp, cpl_fail_exp));
    $display("%s: %0d cycles, reader beats %0d %0d %0d %0d %0d %0d %0d %0d, dropped %0d %0d %0d %0d, completions %0d/%0d",
             name, cycle - start, rd_beats[0], rd_beats[1], rd_beats[2], rd_beats[3], rd_beats[4],
             rd_beats[5], rd_beats[6], rd_beats[7], dropped[0], dropped[1], dropped[2], dropped[3], cpl_ok_seen, cpl_fail_seen);
  endtask

  task automatic default_knobs();
    mix         = MIX_RANDOM;
    cmd_gap_pct = 0;
    oob_pct     = 0;
    rd_err_pct  = 0;
    gate_pri2   = 0;
    mf_irc      = 0;
    cov_paced   = 0;
    for (int j = 0; j < NRD; j++) ready_pct[j] = 100;
    u_mem.set_stalls(0, 1);
    u_mem.set_read_latency(40, 24);
    u_mem.clear_errors();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  // Random traffic on every stream at full rate, readers always ready
  task automatic test_full_rate();
    default_knobs();
    clear_counts();
    load_bounds(1);
    start_traffic(60, 80);
    finish_phase("full_rate", 400000);
  endtask

  // One 16-beat MF burst must leave in 16 consecutive cycles while WREADY
  // stays high. The burst starts on a 1 KB boundary, so no 4 KB page cuts it.
  task automatic test_w_rate();
    logic [39:0] lo;
    int          s;
    default_knobs();
    clear_counts();
    load_bounds(0);
    s            = `THM_WS_MF;
    lo           = buf_lo[0][`THM_WB_MF];
    w_span       = 0;
    w_span_beats = 0;
    w_ready_low = 0;
    wr_tctx[s]   = 2'd0;
    wr_next[s]   = {lo[39:10] + 30'd1, 10'd0};
    wr_end[s]    = wr_next[s] + 40'd1024;
    wr_left[s]   = 16;
    finish_phase("w_rate", 4000);
    $display("w_rate: %0d beats in %0d cycles, %0d.%02d beats per cycle", w_span_beats, w_span,
             100 * w_span_beats / (w_span > 0 ? w_span : 1) / 100,
             100 * w_span_beats / (w_span > 0 ? w_span : 1) % 100);
    expect_true(w_ready_low == 0, $sformatf("w_rate: WREADY low in %0d cycles of the burst", w_ready_low));
    expect_true(w_span_beats == 16 && w_span == 16,
                $sformatf("w_rate: %0d-beat burst took %0d cycles on W, expected 16 beats in 16 cycles",
                          w_span_beats, w_span));
  endtask

  // Random reader backpressure, memory stalls and writes out of bounds
  task automatic test_backpressure();
    default_knobs();
    clear_counts();
    set_ready(10, 90);
    cmd_gap_pct = 20;
    oob_pct     = 15;
    u_mem.set_stalls(20, 8);
    u_mem.set_read_latency(60, 120);
    load_bounds(1);
    start_traffic(60, 120);
    finish_phase("backpressure", 800000);
    expect_true(dropped[0] + dropped[1] + dropped[2] + dropped[3] > 0, "backpressure: no beat was dropped");
  endtask

  // Read errors on some commands, write errors on one context's LLR window
  // and on part of the completion ring
  task automatic test_errors();
    default_knobs();
    clear_counts();
    set_ready(50, 100);
    rd_err_pct = 25;
    for (int k = 0; k < 16; k += 2)
      u_mem.add_read_error(RD_ERR + 40'(4096 * k) + 40'(64 * rnd(0, 20)), RD_ERR + 40'(4096 * k + 2048));
    load_bounds(0);
    u_mem.add_write_error(window(`THM_WS_LLR, WR_ERR_CTX), window(`THM_WS_LLR, WR_ERR_CTX) + WINDOW);
    u_mem.add_write_error(cbnd_lo + 40'(64 * 4), cbnd_lo + 40'(64 * 8));
    start_traffic(60, 80);
    finish_phase("errors", 400000);
    expect_true(rev_cmd_min[0] + rev_cmd_min[1] + rev_cmd_min[2] + rev_cmd_min[3] > 0, "errors: no read error injected");
    expect_true(cpl_fail_exp > 0, "errors: no completion write failed");
    expect_true(wev_count[WR_ERR_CTX] > 0, "errors: no write error reported");
    expect_true(rd_errs[`THM_RD_COV] > 0, "errors: no failed beat reached the COV reader");
    u_mem.clear_errors();
  endtask

  // Reset in the middle of traffic, then a command and a write in the first
  // cycle after it
  task automatic test_reset();
    default_knobs();
    clear_counts();
    set_ready(30, 100);
    u_mem.set_stalls(10, 4);
    load_bounds(1);
    start_traffic(1000, 1000);
    repeat (rnd(300, 900)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    start_traffic(0, 0);
    clear_counts();
    reset_shot = 1;
    for (int j = 0; j < NRD; j++) ready_pct[j] = 100;
    rst_n <= 1'b1;
    @(posedge clk);
    @(posedge clk);
    expect_true(rcmd_valid[`THM_RS_CHAN] && wr_valid[`THM_WS_CPL], "reset: first-cycle command and write not presented");
    finish_phase("reset_first_cycle", 20000);
    expect_true(rd_beats[`THM_RD_CHAN] == 10, $sformatf("reset: %0d CHAN beats after reset, expected 10", rd_beats[`THM_RD_CHAN]));
    expect_true(cpl_ok_seen == 1, "reset: completion write after reset not reported done");
    clear_counts();
    load_bounds(1);
    set_ready(30, 100);
    start_traffic(30, 40);
    finish_phase("after_reset", 400000);
  endtask

  // 144-RE tasks with the demapper reader of PRI2 a whole command behind
  // the mapper reader
  task automatic test_re144();
    default_knobs();
    clear_counts();
    mix       = MIX_RE144;
    gate_pri2 = 1;
    u_mem.set_read_latency(600, 16);
    load_bounds(0);
    start_traffic(24, 0);
    for (int s = 0; s < NWS; s++) wr_budget[s] = (s == `THM_WS_CPL) ? 0 : 12;
    finish_phase("re144", 400000);
  endtask

  // The same with every receive ring at its minimum depth of 16 beats and
  // the demapper reader at most eight beats behind the mapper reader
  task automatic test_re144_min();
    default_knobs();
    clear_counts();
    use_min   = 1'b1;
    mix       = MIX_RE144;
    gate_pri2 = 2;
    u_mem.set_read_latency(600, 16);
    load_bounds(0);
    start_traffic(24, 0);
    for (int s = 0; s < NWS; s++) wr_budget[s] = (s == `THM_WS_CPL) ? 0 : 12;
    finish_phase("re144_min", 400000);
    use_min = 1'b0;
  endtask

  // Slot-like mix at 600 cycles of latency, with occupancy and burst report
  task automatic test_mix();
    default_knobs();
    clear_counts();
    mix = MIX_SLOT;
    u_mem.set_read_latency(600, 16);
    u_mem.set_stalls(2, 4);
    load_bounds(0);
    u_mem.clear_stats();
    ids_sum    = 0;
    ids_cycles = 0;
    cmd_budget[`THM_RS_DESC] = 8;
    cmd_budget[`THM_RS_CHAN] = 96;
    cmd_budget[`THM_RS_Y]    = 64 * 6;
    cmd_budget[`THM_RS_PRI1] = 32;
    cmd_budget[`THM_RS_PRI2] = 32;
    cmd_budget[`THM_RS_HHY]  = 32;
    cmd_budget[`THM_RS_COV]  = 0;
    wr_budget[`THM_WS_MF]    = 64;
    wr_budget[`THM_WS_LLR]   = 96;
    wr_budget[`THM_WS_STAT]  = 96;
    wr_budget[`THM_WS_CPL]   = 4;
    finish_phase("mix", 400000);
    u_mem.report_stats("mix");
    $display("mix: m_perf_ids %0d.%02d on average over %0d cycles", ids_sum / (ids_cycles > 0 ? ids_cycles : 1),
             (100 * ids_sum / (ids_cycles > 0 ? ids_cycles : 1)) % 100, ids_cycles);
  endtask

  // IRC first pass at 600 cycles of latency: channel, COV and sample
  // commands of 72-RE tasks, MF tasks with their whitened Gram records, and
  // the COV reader taking one record every 288 cycles. Once the ring has
  // filled, it must keep its reader fed.
  task automatic irc_traffic(input int tasks);
    mix    = MIX_IRC;
    mf_irc = 1;
    u_mem.set_read_latency(600, 16);
    u_mem.set_stalls(2, 4);
    load_bounds(0);
    cmd_budget[`THM_RS_CHAN] = tasks;
    cmd_budget[`THM_RS_COV]  = tasks;
    cmd_budget[`THM_RS_Y]    = tasks * 6;
    wr_budget[`THM_WS_MF]    = tasks;
    wr_budget[`THM_WS_LLR]   = tasks;
    wr_budget[`THM_WS_STAT]  = tasks;
    mf_records     = 0;
    cov_paced      = 1;
    cov_slot_start = cycle;
    cov_in_record  = 0;
    cov_records    = 0;
    cov_total      = tasks;
    cov_starved    = 0;
    cov_fill_wait  = 0;
  endtask

  task automatic test_irc();
    default_knobs();
    clear_counts();
    irc_traffic(48);
    finish_phase("irc", 400000);
    $display("irc: %0d COV records, the COV reader waited %0d cycles in the first %0d and %0d after them, %0d MF records",
             cov_records, cov_fill_wait, COV_FILL, cov_starved, mf_records);
    expect_true(cov_records == 48 && rd_cmds_done[`THM_RD_COV] == 48,
                $sformatf("irc: %0d COV records read, expected 48", cov_records));
    expect_true(cov_starved == 0, $sformatf("irc: COV reader waited %0d cycles inside its records", cov_starved));
    expect_true(mf_records == 48, $sformatf("irc: %0d MF records written, expected 48", mf_records));
  endtask

  // The same beside feedback traffic on PRI1, PRI2 and HHY, so that every
  // stream competes for the read IDs with its ring at its shipped depth
  task automatic test_irc_mix();
    default_knobs();
    clear_counts();
    irc_traffic(48);
    cmd_budget[`THM_RS_PRI1] = 48;
    cmd_budget[`THM_RS_PRI2] = 48;
    cmd_budget[`THM_RS_HHY]  = 48;
    u_mem.clear_stats();
    ids_sum    = 0;
    ids_cycles = 0;
    finish_phase("irc_mix", 400000);
    $display("irc_mix: %0d COV records, the COV reader waited %0d cycles in the first %0d and %0d after them, read IDs %0d.%02d on average",
             cov_records, cov_fill_wait, COV_FILL, cov_starved, ids_sum / (ids_cycles > 0 ? ids_cycles : 1),
             (100 * ids_sum / (ids_cycles > 0 ? ids_cycles : 1)) % 100);
    expect_true(cov_records == 48, $sformatf("irc_mix: %0d COV records read, expected 48", cov_records));
    expect_true(cov_starved == 0, $sformatf("irc_mix: COV reader waited %0d cycles inside its records", cov_starved));
  endtask

  // The same traffic with every receive ring at 16 beats, where the COV
  // ring holds one record and its reader may wait, checked for order only
  task automatic test_irc_min();
    default_knobs();
    clear_counts();
    use_min = 1'b1;
    irc_traffic(24);
    finish_phase("irc_min", 400000);
    $display("irc_min: %0d COV records, the COV reader waited %0d cycles in the first %0d and %0d after them",
             cov_records, cov_fill_wait, COV_FILL, cov_starved);
    expect_true(cov_records == 24, $sformatf("irc_min: %0d COV records read, expected 24", cov_records));
    use_min = 1'b0;
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CASE=%s", test_case)) test_case = "all";
    void'($urandom(seed));
    u_mem.set_seed(64'(seed));
    u_mem.set_background(1);
    passed     = 0;
    failed     = 0;
    shown      = 0;
    cycle      = 0;
    reset_shot = 0;
    cbnd_lo    = window(`THM_WS_CPL, 0) + 40'h1000;
    cbnd_hi    = cbnd_lo + 40'(64 * 16);
    cpl_next   = cbnd_lo;
    for (int s = 0; s < NWS; s++) wr_left[s] = 0;
    for (int s = 0; s < NRS; s++) cmd_budget[s] = 0;
    for (int s = 0; s < NWS; s++) wr_budget[s] = 0;
    default_knobs();
    clear_counts();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    if (test_case == "all" || test_case == "full_rate")    test_full_rate();
    if (test_case == "all" || test_case == "backpressure") test_backpressure();
    if (test_case == "all" || test_case == "errors")       test_errors();
    if (test_case == "all" || test_case == "re144")        test_re144();
    if (test_case == "all" || test_case == "re144_min")    test_re144_min();
    if (test_case == "all" || test_case == "reset")        test_reset();
    if (test_case == "all" || test_case == "mix")          test_mix();
    if (test_case == "all" || test_case == "w_rate")       test_w_rate();
    if (test_case == "all" || test_case == "irc")          test_irc();
    if (test_case == "all" || test_case == "irc_mix")      test_irc_mix();
    if (test_case == "all" || test_case == "irc_min")      test_irc_min();

    failed += u_mem.errors;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dma: %0d checks failed", failed);
    $finish;
  end

  // Cycle watchdog
  initial begin
    longint limit;
    if (!$value$plusargs("TIMEOUT=%d", limit)) limit = 64'd4000000;
    wait (cycle >= limit);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_dma: watchdog expired after %0d cycles", limit);
  end

endmodule

// ============================================================================
// DUT wrapper
// ============================================================================
`define TB_DMA_PORTS \
    .clk            (clk), \
    .rst_n          (rst_n), \
    .m_axi_awid     (awid), \
    .m_axi_awaddr   (awaddr), \
    .m_axi_awlen    (awlen), \
    .m_axi_awsize   (awsize), \
    .m_axi_awburst  (awburst), \
    .m_axi_awcache  (awcache), \
    .m_axi_awprot   (awprot), \
    .m_axi_awvalid  (awvalid), \
    .m_axi_awready  (m_axi_awready && active), \
    .m_axi_wdata    (wdata), \
    .m_axi_wstrb    (wstrb), \
    .m_axi_wlast    (wlast), \
    .m_axi_wvalid   (wvalid), \
    .m_axi_wready   (m_axi_wready && active), \
    .m_axi_bid      (m_axi_bid), \
    .m_axi_bresp    (m_axi_bresp), \
    .m_axi_bvalid   (m_axi_bvalid && active), \
    .m_axi_bready   (bready), \
    .m_axi_arid     (arid), \
    .m_axi_araddr   (araddr), \
    .m_axi_arlen    (arlen), \
    .m_axi_arsize   (arsize), \
    .m_axi_arburst  (arburst), \
    .m_axi_arcache  (arcache), \
    .m_axi_arprot   (arprot), \
    .m_axi_arvalid  (arvalid), \
    .m_axi_arready  (m_axi_arready && active), \
    .m_axi_rid      (m_axi_rid), \
    .m_axi_rdata    (m_axi_rdata), \
    .m_axi_rresp    (m_axi_rresp), \
    .m_axi_rlast    (m_axi_rlast), \
    .m_axi_rvalid   (m_axi_rvalid && active), \
    .m_axi_rready   (rready), \
    .s_rcmd_valid   (rcmd_valid & {`THM_NRS{active}}), \
    .s_rcmd_ready   (rcmd_ready), \
    .s_rcmd_addr    (rcmd_addr), \
    .s_rcmd_len     (rcmd_len), \
    .s_rcmd_ctx     (rcmd_ctx), \
    .m_rdat_valid   (rdat_valid), \
    .m_rdat_ready   (rdat_ready & {`THM_NRD{active}}), \
    .m_rdat_data    (rdat_data), \
    .m_rdat_err     (rdat_err), \
    .m_rdat_last    (rdat_last), \
    .s_wr_valid     (wr_valid & {`THM_NWS{active}}), \
    .s_wr_ready     (wr_ready), \
    .s_wr_addr      (wr_addr), \
    .s_wr_data      (wr_data), \
    .s_wr_strb      (wr_strb), \
    .s_wr_last      (wr_last), \
    .s_wr_ctx       (wr_ctx), \
    .s_bnd_valid    (bnd_valid && active), \
    .s_bnd_ctx      (bnd_ctx), \
    .s_bnd_buf      (bnd_buf), \
    .s_bnd_lo       (bnd_lo), \
    .s_bnd_hi       (bnd_hi), \
    .s_cbnd_lo      (cbnd_lo), \
    .s_cbnd_hi      (cbnd_hi), \
    .m_ctx_wbusy    (ctx_wbusy), \
    .m_wev_valid    (wev_valid), \
    .m_wev_ctx      (wev_ctx), \
    .m_rev_valid    (rev_valid), \
    .m_rev_ctx      (rev_ctx), \
    .m_cpl_done     (cpl_done), \
    .m_cpl_fail     (cpl_fail), \
    .m_cpl_aw       (), \
    .s_cpl_abort    (1'b0), \
    .m_perf_ids     (perf_ids)

module tb_dma_dut #(
  parameter bit MIN_RINGS = 0
) (
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic                               active,
  output logic [`TB_DMA_OUT_W-1:0]          outs,
  input  logic                               m_axi_awready,
  input  logic                               m_axi_wready,
  input  logic [4:0]                         m_axi_bid,
  input  logic [1:0]                         m_axi_bresp,
  input  logic                               m_axi_bvalid,
  input  logic                               m_axi_arready,
  input  logic [4:0]                         m_axi_rid,
  input  logic [511:0]                       m_axi_rdata,
  input  logic [1:0]                         m_axi_rresp,
  input  logic                               m_axi_rlast,
  input  logic                               m_axi_rvalid,
  input  logic [`THM_NRS-1:0]                rcmd_valid,
  input  logic [`THM_NRS*40-1:0]             rcmd_addr,
  input  logic [`THM_NRS*16-1:0]             rcmd_len,
  input  logic [`THM_NRS*2-1:0]              rcmd_ctx,
  input  logic [`THM_NRD-1:0]                rdat_ready,
  input  logic [`THM_NWS-1:0]                wr_valid,
  input  logic [`THM_NWS*40-1:0]             wr_addr,
  input  logic [`THM_NWS*512-1:0]            wr_data,
  input  logic [`THM_NWS*64-1:0]             wr_strb,
  input  logic [`THM_NWS-1:0]                wr_last,
  input  logic [`THM_NWS*2-1:0]              wr_ctx,
  input  logic                               bnd_valid,
  input  logic [1:0]                         bnd_ctx,
  input  logic [1:0]                         bnd_buf,
  input  logic [39:0]                        bnd_lo,
  input  logic [39:0]                        bnd_hi,
  input  logic [39:0]                        cbnd_lo,
  input  logic [39:0]                        cbnd_hi
);

  wire [4:0]                 awid,  arid;
  wire [39:0]                awaddr, araddr;
  wire [7:0]                 awlen, arlen;
  wire [2:0]                 awsize, arsize, awprot, arprot;
  wire [1:0]                 awburst, arburst, wev_ctx, rev_ctx;
  wire [3:0]                 awcache, arcache;
  wire                       awvalid, wvalid, wlast, bready, arvalid, rready;
  wire [511:0]               wdata;
  wire [63:0]                wstrb;
  wire [`THM_NRS-1:0]        rcmd_ready;
  wire [`THM_NRD-1:0]        rdat_valid, rdat_err, rdat_last;
  wire [`THM_NRD*512-1:0]    rdat_data;
  wire [`THM_NWS-1:0]        wr_ready;
  wire [`THM_NCTX-1:0]       ctx_wbusy;
  wire                       wev_valid, rev_valid, cpl_done, cpl_fail;
  wire [5:0]                 perf_ids;

  // The shipped build keeps the DMA's own depths. The minimum build sets
  // every receive ring to 16 beats, the smallest depth the DMA allows.
  generate
    if (MIN_RINGS) begin : g_min
      thm_dma #(
        .DESC_DEPTH (16),
        .CHAN_DEPTH (16),
        .Y_DEPTH    (16),
        .PRI1_DEPTH (16),
        .PRI2_DEPTH (16),
        .HHY_DEPTH  (16),
        .COV_DEPTH  (16)
      ) u_dma (`TB_DMA_PORTS);
    end else begin : g_shipped
      thm_dma u_dma (`TB_DMA_PORTS);
    end
  endgenerate

  assign outs = {awid, awaddr, awlen, awsize, awburst, awcache, awprot, awvalid, wdata, wstrb,
                 wlast, wvalid, bready, arid, araddr, arlen, arsize, arburst, arcache, arprot,
                 arvalid, rready, rcmd_ready, rdat_valid, rdat_data, rdat_err, rdat_last,
                 wr_ready, ctx_wbusy, wev_valid, wev_ctx, rev_valid, rev_ctx, cpl_done,
                 cpl_fail, perf_ids};

endmodule
