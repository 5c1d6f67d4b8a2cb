// ============================================================================
// tb_top_cov.sv : cover points of the top-level test plan
// ============================================================================
`timescale 1ns/1ps

module tb_top_cov (
  input  logic         clk,
  input  logic         rst_n,
  input  logic [11:0]  s_axil_awaddr,
  input  logic         s_axil_awvalid,
  input  logic         s_axil_awready,
  input  logic [31:0]  s_axil_wdata,
  input  logic [3:0]   s_axil_wstrb,
  input  logic         s_axil_wvalid,
  input  logic         s_axil_wready,
  input  logic         s_axil_bvalid,
  input  logic         s_axil_bready,
  input  logic         s_axil_arvalid,
  input  logic         s_axil_arready,
  input  logic         s_axil_rvalid,
  input  logic         s_axil_rready,
  input  logic [39:0]  m_axi_awaddr,
  input  logic [7:0]   m_axi_awlen,
  input  logic         m_axi_awvalid,
  input  logic         m_axi_awready,
  input  logic [511:0] m_axi_wdata,
  input  logic [63:0]  m_axi_wstrb,
  input  logic         m_axi_wlast,
  input  logic         m_axi_wvalid,
  input  logic         m_axi_wready,
  input  logic [1:0]   m_axi_bresp,
  input  logic         m_axi_bvalid,
  input  logic         m_axi_bready,
  input  logic [4:0]   m_axi_arid,
  input  logic [39:0]  m_axi_araddr,
  input  logic [7:0]   m_axi_arlen,
  input  logic         m_axi_arvalid,
  input  logic         m_axi_arready,
  input  logic [4:0]   m_axi_rid,
  input  logic [511:0] m_axi_rdata,
  input  logic [1:0]   m_axi_rresp,
  input  logic         m_axi_rlast,
  input  logic         m_axi_rvalid,
  input  logic         m_axi_rready,
  input  logic         irq
);

  // ==========================================================================
  // Names
  // ==========================================================================
  localparam int CH_AW   = 0;
  localparam int CH_W    = 1;
  localparam int CH_B    = 2;
  localparam int CH_AR   = 3;
  localparam int CH_R    = 4;
  localparam int CH_L_AW = 5;
  localparam int CH_L_W  = 6;
  localparam int CH_L_B  = 7;
  localparam int CH_L_AR = 8;
  localparam int CH_L_R  = 9;

  localparam int ABORT_IDLE      = 0;
  localparam int ABORT_FETCHING  = 1;
  localparam int ABORT_IN_FLIGHT = 2;
  localparam int ABORT_UNFETCHED = 3;

  localparam int IRQ_BY_COUNT = 1;
  localparam int IRQ_BY_TIMER = 2;
  localparam int IRQ_BY_BOTH  = 3;

  // Cycles from a cause seen at the ports to the rise of irq, as the
  // interface chapter gives them in section 4.5: from the write response of
  // the entry that reaches the count, and from the timer's start plus
  // IRQ_TIMER. A cause is matched within one cycle of its delay, so "both"
  // means the two fell within a cycle.
  localparam int COUNT_DELAY = 3;
  localparam int TIMER_DELAY = 5;

  // Job modes and pipeline steps of the IRC facts, as the model numbers them
  localparam int MODE_FIRST        = 0;
  localparam int MODE_FEEDBACK     = 1;
  localparam int MODE_IRC_FIRST    = 2;
  localparam int MODE_IRC_FEEDBACK = 3;
  localparam int MODE_PRECODER     = 4;

  localparam int STEP_FETCH      = 0;
  localparam int STEP_COVARIANCE = 1;
  localparam int STEP_LOAD       = 2;
  localparam int STEP_WHITEN     = 3;
  localparam int STEP_FACTOR     = 4;
  localparam int STEP_FILTER     = 5;
  localparam int STEP_SOLVE      = 6;
  localparam int STEP_DEMAP      = 7;
  localparam int STEP_PACK       = 8;

  localparam int IRC_COV_FLAG_FIRST    = 0;
  localparam int IRC_COV_FLAG_FEEDBACK = 1;
  localparam int IRC_COV_READ_ERR      = 2;
  localparam int IRC_RECORD_READ_ERR   = 3;

  // Precoder flag causes and events
  localparam int PREC_BY_PIVOT     = 0;
  localparam int PREC_BY_ZERO_NORM = 1;
  localparam int PREC_BY_READ_ERR  = 2;

  localparam int PREC_LAMBDA_ZERO  = 0;
  localparam int PREC_ZERO_COLUMN  = 1;
  localparam int PREC_ALL_FLAGGED  = 2;
  localparam int PREC_JOB_READ_ERR = 3;
  localparam int PREC_ABORTED      = 4;
  localparam int PREC_ABORT        = 5;
  localparam int PREC_RESET        = 6;

  // Channel record stride of occasion 0
  localparam int CHAN_STRIDE       = 576;

  // ==========================================================================
  // Covergroups
  // ==========================================================================
  covergroup cg_job with function sample (int pass, int layers, int ranges, int occasions);
    cp_pass : coverpoint pass {
      bins first    = {0};
      bins feedback = {1};
    }
    cp_layers : coverpoint layers {
      bins layers[] = {[1:8]};
    }
    cp_ranges : coverpoint ranges {
      bins ranges[] = {[1:8]};
    }
    cp_occasions : coverpoint occasions {
      bins occasions[] = {[1:4]};
    }
  endgroup

  covergroup cg_layer with function sample (int layer, int modulation);
    cp_layer : coverpoint layer {
      bins layer[] = {[0:7]};
    }
    cp_modulation : coverpoint modulation {
      bins qpsk   = {0};
      bins qam16  = {1};
      bins qam64  = {2};
      bins qam256 = {3};
    }
    x_layer_modulation : cross cp_layer, cp_modulation;
  endgroup

  covergroup cg_outcome with function sample (int status, int flagged, int saturated, int floored);
    cp_status : coverpoint status {
      bins done      = {0};
      bins aborted   = {1};
      bins desc_err  = {2};
      bins fetch_err = {3};
      bins read_err  = {4};
      bins write_err = {5};
    }
    cp_flagged : coverpoint flagged {
      bins flagged = {[1:65535]};
    }
    cp_saturated : coverpoint saturated {
      bins all_priors_saturated = {1};
    }
    cp_floored : coverpoint floored {
      bins floor_active = {[1:65535]};
    }
  endgroup

  covergroup cg_abort with function sample (int kind);
    cp_kind : coverpoint kind {
      bins idle_ring       = {ABORT_IDLE};
      bins while_fetching  = {ABORT_FETCHING};
      bins tasks_in_flight = {ABORT_IN_FLIGHT};
      bins unfetched       = {ABORT_UNFETCHED};
    }
  endgroup

  covergroup cg_write_resp with function sample (int completion, int error);
    cp_completion : coverpoint completion {
      bins data       = {0};
      bins completion = {1};
    }
    cp_error : coverpoint error {
      bins okay  = {0};
      bins error = {1};
    }
    x_target_response : cross cp_completion, cp_error;
  endgroup

  covergroup cg_cpl_ring with function sample (int full);
    cp_full : coverpoint full {
      bins full = {1};
    }
  endgroup

  covergroup cg_burst with function sample (int write, int beats);
    cp_direction : coverpoint write {
      bins read  = {0};
      bins write = {1};
    }
    cp_beats : coverpoint beats {
      bins beats[] = {[1:16]};
    }
    x_direction_beats : cross cp_direction, cp_beats;
  endgroup

  covergroup cg_boundary with function sample (int write);
    cp_cut : coverpoint write {
      bins read_cut  = {0};
      bins write_cut = {1};
    }
  endgroup

  covergroup cg_ids with function sample (int in_use);
    cp_in_use : coverpoint in_use {
      bins all_32 = {32};
    }
  endgroup

  covergroup cg_stall with function sample (int channel);
    cp_channel : coverpoint channel {
      bins aw       = {CH_AW};
      bins w        = {CH_W};
      bins b        = {CH_B};
      bins ar       = {CH_AR};
      bins r        = {CH_R};
      bins axil_aw  = {CH_L_AW};
      bins axil_w   = {CH_L_W};
      bins axil_b   = {CH_L_B};
      bins axil_ar  = {CH_L_AR};
      bins axil_r   = {CH_L_R};
    }
  endgroup

  covergroup cg_irq with function sample (int cause);
    cp_cause : coverpoint cause {
      bins count = {IRQ_BY_COUNT};
      bins timer = {IRQ_BY_TIMER};
      bins both  = {IRQ_BY_BOTH};
    }
  endgroup

  covergroup cg_abort_error with function sample (int error);
    cp_error : coverpoint error {
      bins read_err  = {1};
      bins write_err = {2};
    }
  endgroup

  // Cycle of an abort write less the first presentation of an entry of
  // its ring. The bins are named one by one, because Verilator drops a
  // bin array over negative values from its coverage data.
  covergroup cg_abort_edge with function sample (int offset);
    cp_offset : coverpoint offset {
      bins before_6 = {-6};
      bins before_5 = {-5};
      bins before_4 = {-4};
      bins before_3 = {-3};
      bins before_2 = {-2};
      bins before_1 = {-1};
      bins same     = {0};
      bins after_1  = {1};
      bins after_2  = {2};
      bins after_3  = {3};
      bins after_4  = {4};
    }
  endgroup

  // IRC: steps of each IRC mode, sampled as 16 x mode + step
  covergroup cg_irc_step with function sample (int mode_step);
    cp_step : coverpoint mode_step {
      bins first_fetch       = {16 * MODE_IRC_FIRST + STEP_FETCH};
      bins first_covariance  = {16 * MODE_IRC_FIRST + STEP_COVARIANCE};
      bins first_load        = {16 * MODE_IRC_FIRST + STEP_LOAD};
      bins first_whiten      = {16 * MODE_IRC_FIRST + STEP_WHITEN};
      bins first_factor      = {16 * MODE_IRC_FIRST + STEP_FACTOR};
      bins first_filter      = {16 * MODE_IRC_FIRST + STEP_FILTER};
      bins first_solve       = {16 * MODE_IRC_FIRST + STEP_SOLVE};
      bins first_demap       = {16 * MODE_IRC_FIRST + STEP_DEMAP};
      bins first_pack        = {16 * MODE_IRC_FIRST + STEP_PACK};
      bins feedback_fetch    = {16 * MODE_IRC_FEEDBACK + STEP_FETCH};
      bins feedback_factor   = {16 * MODE_IRC_FEEDBACK + STEP_FACTOR};
      bins feedback_solve    = {16 * MODE_IRC_FEEDBACK + STEP_SOLVE};
      bins feedback_demap    = {16 * MODE_IRC_FEEDBACK + STEP_DEMAP};
      bins feedback_pack     = {16 * MODE_IRC_FEEDBACK + STEP_PACK};
    }
  endgroup

  // IRC: mode changes between tasks retired one after the other, sampled
  // as 4 x earlier mode + later mode where either is IRC
  covergroup cg_irc_change with function sample (int change);
    cp_change : coverpoint change {
      bins first_to_irc_first        = {4 * MODE_FIRST + MODE_IRC_FIRST};
      bins first_to_irc_feedback     = {4 * MODE_FIRST + MODE_IRC_FEEDBACK};
      bins feedback_to_irc_first     = {4 * MODE_FEEDBACK + MODE_IRC_FIRST};
      bins feedback_to_irc_feedback  = {4 * MODE_FEEDBACK + MODE_IRC_FEEDBACK};
      bins irc_first_to_first        = {4 * MODE_IRC_FIRST + MODE_FIRST};
      bins irc_first_to_feedback     = {4 * MODE_IRC_FIRST + MODE_FEEDBACK};
      bins irc_first_to_irc_feedback = {4 * MODE_IRC_FIRST + MODE_IRC_FEEDBACK};
      bins irc_feedback_to_first     = {4 * MODE_IRC_FEEDBACK + MODE_FIRST};
      bins irc_feedback_to_feedback  = {4 * MODE_IRC_FEEDBACK + MODE_FEEDBACK};
      bins irc_feedback_to_irc_first = {4 * MODE_IRC_FEEDBACK + MODE_IRC_FIRST};
    }
  endgroup

  // IRC: covariance flags and read errors of the covariance half and of
  // the whitened Gram record
  covergroup cg_irc_flag with function sample (int kind);
    cp_kind : coverpoint kind {
      bins cov_flag_first    = {IRC_COV_FLAG_FIRST};
      bins cov_flag_feedback = {IRC_COV_FLAG_FEEDBACK};
      bins cov_read_err      = {IRC_COV_READ_ERR};
      bins record_read_err   = {IRC_RECORD_READ_ERR};
    }
  endgroup

  // Precoder: normalization and layers of each job that ran tasks
  covergroup cg_prec_job with function sample (int norm, int layers);
    cp_norm : coverpoint norm {
      bins per_layer = {0};
      bins total     = {1};
    }
    cp_layers : coverpoint layers {
      bins nl_1 = {1};
      bins nl_2 = {2};
      bins nl_3 = {3};
      bins nl_4 = {4};
      bins nl_5 = {5};
      bins nl_6 = {6};
      bins nl_7 = {7};
      bins nl_8 = {8};
    }
  endgroup

  // Precoder: steps of the mode, from the model's facts
  covergroup cg_prec_step with function sample (int step);
    cp_step : coverpoint step {
      bins fetch_step  = {STEP_FETCH};
      bins load_step   = {STEP_LOAD};
      bins factor_step = {STEP_FACTOR};
      bins filter_step = {STEP_FILTER};
      bins solve_step  = {STEP_SOLVE};
      bins demap_step  = {STEP_DEMAP};
      bins pack_step   = {STEP_PACK};
    }
  endgroup

  // Precoder: cause of each flagged PRB, from its record at the port
  covergroup cg_prec_flag with function sample (int cause);
    cp_cause : coverpoint cause {
      bins pivot      = {PREC_BY_PIVOT};
      bins zero_norm  = {PREC_BY_ZERO_NORM};
      bins read_error = {PREC_BY_READ_ERR};
    }
  endgroup

  // Precoder: a precoder task next to a task of each other mode, sampled
  // as 8 x earlier mode + later mode
  covergroup cg_prec_meet with function sample (int change);
    cp_change : coverpoint change {
      bins first_to_precoder        = {8 * MODE_FIRST + MODE_PRECODER};
      bins feedback_to_precoder     = {8 * MODE_FEEDBACK + MODE_PRECODER};
      bins irc_first_to_precoder    = {8 * MODE_IRC_FIRST + MODE_PRECODER};
      bins irc_feedback_to_precoder = {8 * MODE_IRC_FEEDBACK + MODE_PRECODER};
      bins precoder_to_first        = {8 * MODE_PRECODER + MODE_FIRST};
      bins precoder_to_feedback     = {8 * MODE_PRECODER + MODE_FEEDBACK};
      bins precoder_to_irc_first    = {8 * MODE_PRECODER + MODE_IRC_FIRST};
      bins precoder_to_irc_feedback = {8 * MODE_PRECODER + MODE_IRC_FEEDBACK};
    }
  endgroup

  // Precoder: inputs and outcomes of a job, and an abort or reset while a
  // precoder job is in flight
  covergroup cg_prec_event with function sample (int kind);
    cp_kind : coverpoint kind {
      bins lambda_zero   = {PREC_LAMBDA_ZERO};
      bins zero_column   = {PREC_ZERO_COLUMN};
      bins all_flagged   = {PREC_ALL_FLAGGED};
      bins read_err_job  = {PREC_JOB_READ_ERR};
      bins aborted_job   = {PREC_ABORTED};
      bins abort_in_job  = {PREC_ABORT};
      bins reset_in_job  = {PREC_RESET};
    }
  endgroup

  cg_job         job_cov         = new();
  cg_layer       layer_cov       = new();
  cg_outcome     outcome_cov     = new();
  cg_abort       abort_cov       = new();
  cg_write_resp  write_resp_cov  = new();
  cg_cpl_ring    cpl_ring_cov    = new();
  cg_burst       burst_cov       = new();
  cg_boundary    boundary_cov    = new();
  cg_ids         ids_cov         = new();
  cg_stall       stall_cov       = new();
  cg_irq         irq_cov         = new();
  cg_abort_error abort_error_cov = new();
  cg_abort_edge  abort_edge_cov  = new();
  cg_irc_step    irc_step_cov    = new();
  cg_irc_change  irc_change_cov  = new();
  cg_irc_flag    irc_flag_cov    = new();
  cg_prec_job    prec_job_cov    = new();
  cg_prec_step   prec_step_cov   = new();
  cg_prec_flag   prec_flag_cov   = new();
  cg_prec_meet   prec_meet_cov   = new();
  cg_prec_event  prec_event_cov  = new();

  // An ABORTED job that met a read (1) or write (2) error, as the
  // testbench judges it from the outcome file of the error mixes
  task automatic abort_met_error(input int error);
    abort_error_cov.sample(error);
  endtask

  // ==========================================================================
  // Facts of the model
  // ==========================================================================
  // Per job, keyed by ring and index: all priors saturated, and the number
  // of tasks with a layer variance at the floor.
  int saturated_of [int];
  int floored_of   [int];

  // Per job of the IRC facts: mode, mask of the steps its tasks run, and
  // the tasks flagged by their covariance, with a failed COV beat and
  // with a failed whitened Gram record
  int mode_of       [int];
  int steps_of      [int];
  int cov_flags_of  [int];
  int cov_errs_of   [int];
  int record_errs_of[int];

  initial begin
    string       vec_dir, test_case, path;
    int          fd, count;
    logic [31:0] ring, index, saturated, floored;
    if (!$value$plusargs("CASE=%s", test_case)) test_case = "single_qpsk";
    if (!$value$plusargs("VEC=%s", vec_dir)) vec_dir = {"build/top/", test_case};
    path = {vec_dir, "/top_cover.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cover: cannot open %s", path);
    end else begin
      if ($fscanf(fd, "%h", count) != 1) $error("cover: %s has no header", path);
      for (int i = 0; i < count; i++) begin
        if ($fscanf(fd, "%h %h %h %h", ring, index, saturated, floored) != 4) begin
          $error("cover: %s ends after %0d jobs", path, i);
          break;
        end
        saturated_of[job_key(ring[0], index[15:0])] = int'(saturated);
        floored_of[job_key(ring[0], index[15:0])]   = int'(floored);
      end
      $fclose(fd);
    end
    read_irc_facts(vec_dir);
  end

  task automatic read_irc_facts(input string vec_dir);
    string       path;
    int          fd, count;
    logic [31:0] ring, index, mode, steps, cov_flags, cov_errs, record_errs;
    path = {vec_dir, "/top_irc_cover.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cover: cannot open %s", path);
      return;
    end
    if ($fscanf(fd, "%h", count) != 1) $error("cover: %s has no header", path);
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h %h %h %h %h %h %h", ring, index, mode, steps, cov_flags, cov_errs, record_errs) != 7) begin
        $error("cover: %s ends after %0d jobs", path, i);
        break;
      end
      mode_of[job_key(ring[0], index[15:0])]        = int'(mode);
      steps_of[job_key(ring[0], index[15:0])]       = int'(steps);
      cov_flags_of[job_key(ring[0], index[15:0])]   = int'(cov_flags);
      cov_errs_of[job_key(ring[0], index[15:0])]    = int'(cov_errs);
      record_errs_of[job_key(ring[0], index[15:0])] = int'(record_errs);
    end
    $fclose(fd);
  endtask

  function automatic int job_key(input logic ring, input logic [15:0] index);
    return {15'd0, ring, index};
  endfunction

  // ==========================================================================
  // Register mirror
  // ==========================================================================
  logic [39:0]  ring_base  [2];
  int           ring_size  [2];
  int           ring_tail  [2];
  int           rung       [2];
  int           retired    [2];
  logic [39:0]  cpl_base;
  int           cpl_size;
  int           cpl_head;
  int           cpl_tail;
  int           irq_count;
  int           irq_timer;

  logic [11:0]  reg_addr_q [$];
  logic [31:0]  reg_data_q [$];
  logic [3:0]   reg_strb_q [$];

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] value;
    value = old;
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b +: 8] = data[8*b +: 8];
    return value;
  endfunction

  function automatic int unacknowledged();
    if (cpl_size == 0) return 0;
    return (cpl_tail - cpl_head + cpl_size) % cpl_size;
  endfunction

  // ==========================================================================
  // Bus state
  // ==========================================================================
  typedef struct {
    logic [39:0] addr;
    int          beat;
    int          ring;
  } read_t;

  read_t        reads      [int];
  logic [511:0] desc_beat  [logic [33:0]];
  bit           desc_asked [int];

  logic [39:0]  aw_addr_q  [$];
  logic [39:0]  b_addr_q   [$];
  logic [511:0] b_data_q   [$];

  // Abort writes and first presentations of entries, as cycle and ring,
  // kept while an offset between them can still be in range
  typedef struct {
    longint at;
    int     ring;
  } mark_t;

  longint       aw_start = -1;
  longint       aw_first_q [$];
  mark_t        abort_marks [$];
  mark_t        entry_marks [$];
  bit           cpl_failed [logic [33:0]];

  logic [39:0]  read_cut_at  [$];
  logic [39:0]  write_cut_at [$];

  // STAT buffer and mode of each job whose descriptor has been read, and
  // the mode of the task whose statistics record was written last
  logic [39:0]  stat_base  [int];
  logic [39:0]  stat_size  [int];
  int           desc_mode  [int];
  int           last_mode = -1;

  // CHAN buffer, layers and normalization of each precoder job whose
  // descriptor has been read
  logic [39:0]  chan_base  [int];
  logic [39:0]  chan_size  [int];
  int           prec_nl    [int];
  int           prec_norm  [int];
  logic         rst_prev = 1'b0;

  longint       cycle;
  longint       last_completion;
  longint       timer_start;
  logic         irq_prev;

  function automatic int ring_of(input logic [39:0] addr);
    for (int r = 0; r < 2; r++)
      if (ring_size[r] != 0 && addr >= ring_base[r] && addr < ring_base[r] + 40'(128 * ring_size[r])) return r;
    return -1;
  endfunction

  function automatic bit in_cpl_ring(input logic [39:0] addr);
    return cpl_size != 0 && addr >= cpl_base && addr < cpl_base + 40'(64 * cpl_size);
  endfunction

  function automatic int fetching(input int ring);
    foreach (reads[id]) if (reads[id].ring == ring) return 1;
    return 0;
  endfunction

  // A burst shorter than 16 beats that ends on a 4 KB boundary is a cut
  // when a later burst starts on that boundary.
  task automatic note_burst(input bit write, input logic [39:0] addr, input logic [7:0] len);
    logic [39:0] next;
    next = addr + 40'(64 * (int'(len) + 1));
    if (write) begin
      foreach (write_cut_at[i])
        if (write_cut_at[i] == addr) begin
          boundary_cov.sample(1);
          write_cut_at.delete(i);
          break;
        end
      if (next[11:0] == 12'd0 && len < 8'd15) write_cut_at.push_back(next);
      if (write_cut_at.size() > 64) void'(write_cut_at.pop_front());
    end else begin
      foreach (read_cut_at[i])
        if (read_cut_at[i] == addr) begin
          boundary_cov.sample(0);
          read_cut_at.delete(i);
          break;
        end
      if (next[11:0] == 12'd0 && len < 8'd15) read_cut_at.push_back(next);
      if (read_cut_at.size() > 64) void'(read_cut_at.pop_front());
    end
    burst_cov.sample(int'(write), int'(len) + 1);
  endtask

  // A statistics record is one burst per task, so consecutive bursts into
  // STAT buffers are adjacent tasks of the pipeline. Returns the key of the
  // job whose STAT buffer holds the address, or -1.
  function automatic int stat_owner(input logic [39:0] addr);
    foreach (stat_base[key])
      if (addr >= stat_base[key] && addr < stat_base[key] + stat_size[key]) return key;
    return -1;
  endfunction

  task automatic note_stat_write(input logic [39:0] addr);
    int key, mode;
    key = stat_owner(addr);
    if (key < 0) return;
    mode = desc_mode[key];
    if (last_mode >= 0 && last_mode != mode && last_mode != MODE_PRECODER && mode != MODE_PRECODER &&
        (last_mode >= MODE_IRC_FIRST || mode >= MODE_IRC_FIRST))
      irc_change_cov.sample(4 * last_mode + mode);
    if (last_mode >= 0 && last_mode != mode && (last_mode == MODE_PRECODER || mode == MODE_PRECODER))
      prec_meet_cov.sample(8 * last_mode + mode);
    last_mode = mode;
  endtask

  // The record of a precoder task is 32 bytes in one half of a beat
  task automatic note_prec_record(input logic [39:0] addr, input logic [511:0] data, input logic [63:0] strb);
    int key;
    logic [31:0] word0;
    key = stat_owner(addr);
    if (key < 0 || desc_mode[key] != MODE_PRECODER) return;
    for (int half = 0; half < 2; half++)
      if (strb[32 * half]) begin
        word0 = data[256 * half +: 32];
        if (word0[11]) prec_flag_cov.sample(word0[12] ? PREC_BY_READ_ERR : word0[14] ? PREC_BY_ZERO_NORM : PREC_BY_PIVOT);
      end
  endtask

  // The N0 beat and the column beats of a precoder job's channel records
  task automatic note_prec_chan(input logic [39:0] addr, input logic [511:0] data);
    int offset;
    foreach (chan_base[key])
      if (addr >= chan_base[key] && addr < chan_base[key] + chan_size[key]) begin
        offset = int'(addr - chan_base[key]) % CHAN_STRIDE;
        if (offset == 0 && data[15:0] == 16'd0) prec_event_cov.sample(PREC_LAMBDA_ZERO);
        if (offset != 0 && offset <= 64 * prec_nl[key] && data == '0) prec_event_cov.sample(PREC_ZERO_COLUMN);
      end
  endtask

  task automatic note_descriptor(input int key, input logic [511:0] lo, input logic [511:0] hi);
    desc_mode[key] = lo[34] ? MODE_PRECODER : 2 * int'(lo[33]) + int'(lo[32]);
    stat_base[key] = {hi[32*(28-16) +: 8], hi[32*(27-16) +: 32]};
    stat_size[key] = 40'(hi[32*(29-16) +: 32]);
    if (lo[34]) begin
      chan_base[key] = {hi[32*(16-16) +: 8], lo[32*15 +: 32]};
      chan_size[key] = 40'(hi[32*(17-16) +: 32]);
      prec_nl[key]   = int'(lo[39:36]);
      prec_norm[key] = int'(lo[35]);
    end
  endtask

  // ==========================================================================
  // Register writes
  // ==========================================================================
  task automatic register_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb);
    int r;
    int value;
    case (addr)
      12'h018: irq_count = int'(merge(32'(irq_count), data, strb) & 32'hFFFF);
      12'h01C: irq_timer = int'(merge(32'(irq_timer), data, strb) & 32'hFF_FFFF);
      12'h040, 12'h060: ring_base[addr[5]][31:0] = merge(ring_base[addr[5]][31:0], data, strb) & 32'hFFFF_FF80;
      12'h044, 12'h064: ring_base[addr[5]][39:32] = merge({24'd0, ring_base[addr[5]][39:32]}, data, strb) & 32'hFF;
      12'h048, 12'h068: begin
        r = int'(addr[5]);
        if (rung[r] == retired[r]) begin
          ring_size[r] = int'(merge(32'(ring_size[r]), data, strb) & 32'hFFFF);
          ring_tail[r] = 0;
        end
      end
      12'h050, 12'h070: begin
        r = int'(addr[5]);
        value = int'(merge(32'(ring_tail[r]), data, strb) & 32'hFFFF);
        if (value < ring_size[r]) begin
          rung[r] += (value - ring_tail[r] + ring_size[r]) % ring_size[r];
          ring_tail[r] = value;
        end
      end
      12'h054, 12'h074: if (data[0] && strb[0]) abort_written(int'(addr[5]));
      12'h080: cpl_base[31:0]  = merge(cpl_base[31:0], data, strb) & 32'hFFFF_FFC0;
      12'h084: cpl_base[39:32] = merge({24'd0, cpl_base[39:32]}, data, strb) & 32'hFF;
      12'h088: begin
        cpl_size = int'(merge(32'(cpl_size), data, strb) & 32'hFFFF);
        cpl_head = 0;
        cpl_tail = 0;
      end
      12'h090: begin
        value = int'(merge(32'(cpl_head), data, strb) & 32'hFFFF);
        // The mirror takes a C_HEAD write a cycle after the block does
        if (value < cpl_size) begin
          cpl_head    = value;
          timer_start = cycle - 1;
        end
      end
      default: ;
    endcase
  endtask

  task automatic abort_written(input int ring);
    bit          in_flight;
    logic [39:0] addr;
    foreach (entry_marks[i])
      if (entry_marks[i].ring == ring && cycle - entry_marks[i].at <= 4)
        abort_edge_cov.sample(int'(cycle - entry_marks[i].at));
    abort_marks.push_back('{cycle, ring});
    if (abort_marks.size() > 8) void'(abort_marks.pop_front());
    if (rung[ring] == retired[ring] && !fetching(ring)) begin
      abort_cov.sample(ABORT_IDLE);
      return;
    end
    if (fetching(ring)) abort_cov.sample(ABORT_FETCHING);
    in_flight = 0;
    foreach (desc_asked[key]) begin
      addr = ring_base[ring] + 40'(128 * (key & 32'hFFFF));
      if (key[16] == ring[0] && desc_beat.exists(addr[39:6] + 34'd1)) in_flight = 1;
    end
    if (in_flight) abort_cov.sample(ABORT_IN_FLIGHT);
    if (prec_in_flight(ring)) prec_event_cov.sample(PREC_ABORT);
  endtask

  // A precoder job of the ring (or of either ring for -1) whose descriptor
  // has been read and whose entry has not been written
  function automatic bit prec_in_flight(input int ring);
    foreach (desc_mode[key])
      if (desc_mode[key] == MODE_PRECODER && (ring < 0 || key[16] == ring[0])) return 1;
    return 0;
  endfunction

  // An entry first presented at a cycle, its ring now known from its data.
  // An entry written again after a failed write keeps its first cycle and
  // is not counted again.
  task automatic entry_presented(input logic [39:0] addr, input longint at, input logic [511:0] entry);
    int ring;
    if (cpl_failed.exists(addr[39:6])) return;
    ring = int'(entry[48]);
    foreach (abort_marks[i])
      if (abort_marks[i].ring == ring && abort_marks[i].at - at >= -6 && abort_marks[i].at - at <= 4)
        abort_edge_cov.sample(int'(abort_marks[i].at - at));
    entry_marks.push_back('{at, ring});
    if (entry_marks.size() > 8) void'(entry_marks.pop_front());
  endtask

  // ==========================================================================
  // Completion entries
  // ==========================================================================
  task automatic completion(input logic [511:0] entry);
    logic        ring;
    logic [15:0] index;
    int          key, status, tasks, flagged, nranges, layers, occasions;
    logic [39:0] addr;
    logic [511:0] lo;
    logic [13:0] mask;
    ring    = entry[48];
    index   = entry[47:32];
    status  = int'(entry[58:56]);
    tasks   = int'(entry[79:64]);
    flagged = int'(entry[95:80]);
    key     = job_key(ring, index);
    retired[ring]++;

    outcome_cov.sample(status, flagged, saturated_of.exists(key) ? saturated_of[key] : 0,
                       floored_of.exists(key) ? floored_of[key] : 0);
    if (status == 1 && tasks == 0 && !desc_asked.exists(key)) abort_cov.sample(ABORT_UNFETCHED);

    // A precoder job ignores the QM codes and the DMRS mask, so it counts
    // only in its own points
    addr = ring_base[ring] + 40'(128 * int'(index));
    if (status != 2 && status != 3 && tasks != 0 && desc_beat.exists(addr[39:6]) && !desc_beat[addr[39:6]][34]) begin
      lo        = desc_beat[addr[39:6]];
      layers    = int'(lo[32+4 +: 4]);
      nranges   = int'(lo[32+8 +: 3]) + 1;
      mask      = lo[96 +: 14];
      occasions = 0;
      for (int s = 0; s < 14; s++)
        if (mask[s] && (s == 0 || !mask[s-1])) occasions++;
      job_cov.sample(int'(lo[32]), layers, nranges, occasions);
      for (int l = 0; l < layers && l < 8; l++) layer_cov.sample(l, int'(lo[64 + 2*l +: 2]));
    end
    irc_outcome(key, entry, status, tasks);
    prec_outcome(key, status, tasks, flagged);
    desc_asked.delete(key);
    stat_base.delete(key);
    stat_size.delete(key);
    desc_mode.delete(key);
    chan_base.delete(key);
    chan_size.delete(key);
    prec_nl.delete(key);
    prec_norm.delete(key);
    desc_beat.delete(addr[39:6]);
    desc_beat.delete(addr[39:6] + 34'd1);
  endtask

  // Steps from the model's facts once a task of the job has completed.
  // Covariance flags are counted in word 9 of the entry, and read errors
  // are taken from the facts where the entry reads READ_ERR.
  task automatic irc_outcome(input int key, input logic [511:0] entry, input int status, input int tasks);
    int mode;
    if (!mode_of.exists(key)) return;
    mode = mode_of[key];
    if (mode < MODE_IRC_FIRST) return;
    if (tasks != 0)
      for (int step = 0; step <= STEP_PACK; step++)
        if (steps_of[key][step]) irc_step_cov.sample(16 * mode + step);
    if (entry[32*9 +: 16] != 16'd0)
      irc_flag_cov.sample(mode == MODE_IRC_FIRST ? IRC_COV_FLAG_FIRST : IRC_COV_FLAG_FEEDBACK);
    if (status == 4 && cov_errs_of[key] != 0) irc_flag_cov.sample(IRC_COV_READ_ERR);
    if (status == 4 && record_errs_of[key] != 0) irc_flag_cov.sample(IRC_RECORD_READ_ERR);
  endtask

  // Precoder jobs by their descriptor as read, and steps from the model's
  // facts once a task of the job has completed
  task automatic prec_outcome(input int key, input int status, input int tasks, input int flagged);
    if (!desc_mode.exists(key) || desc_mode[key] != MODE_PRECODER) return;
    if (tasks != 0) begin
      prec_job_cov.sample(prec_norm[key], prec_nl[key]);
      if (mode_of.exists(key) && mode_of[key] == MODE_PRECODER)
        for (int step = 0; step <= STEP_PACK; step++)
          if (steps_of[key][step]) prec_step_cov.sample(step);
      if (flagged == tasks) prec_event_cov.sample(PREC_ALL_FLAGGED);
    end
    if (status == 4) prec_event_cov.sample(PREC_JOB_READ_ERR);
    if (status == 1 && tasks != 0) prec_event_cov.sample(PREC_ABORTED);
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================
  always @(posedge clk) begin
    logic [39:0] a;
    int          r, cause;
    bit          by_count, by_timer;
    cycle++;
    if (!rst_n && rst_prev && prec_in_flight(-1)) prec_event_cov.sample(PREC_RESET);
    rst_prev = rst_n;
    if (!rst_n) begin
      ring_base = '{default: '0};
      ring_size = '{default: 0};
      ring_tail = '{default: 0};
      rung      = '{default: 0};
      retired   = '{default: 0};
      cpl_base  = '0;
      cpl_size  = 0;
      cpl_head  = 0;
      cpl_tail  = 0;
      irq_count = 1;
      irq_timer = 0;
      reg_addr_q.delete();
      reg_data_q.delete();
      reg_strb_q.delete();
      reads.delete();
      desc_beat.delete();
      desc_asked.delete();
      aw_addr_q.delete();
      b_addr_q.delete();
      b_data_q.delete();
      aw_first_q.delete();
      abort_marks.delete();
      entry_marks.delete();
      cpl_failed.delete();
      aw_start = -1;
      read_cut_at.delete();
      write_cut_at.delete();
      stat_base.delete();
      stat_size.delete();
      desc_mode.delete();
      chan_base.delete();
      chan_size.delete();
      prec_nl.delete();
      prec_norm.delete();
      last_mode       = -1;
      last_completion = -1000;
      timer_start     = 0;
      irq_prev        = 1'b0;
    end else begin
      // Backpressure
      if (m_axi_awvalid && !m_axi_awready)   stall_cov.sample(CH_AW);
      if (m_axi_wvalid && !m_axi_wready)     stall_cov.sample(CH_W);
      if (m_axi_bvalid && !m_axi_bready)     stall_cov.sample(CH_B);
      if (m_axi_arvalid && !m_axi_arready)   stall_cov.sample(CH_AR);
      if (m_axi_rvalid && !m_axi_rready)     stall_cov.sample(CH_R);
      if (s_axil_awvalid && !s_axil_awready) stall_cov.sample(CH_L_AW);
      if (s_axil_wvalid && !s_axil_wready)   stall_cov.sample(CH_L_W);
      if (s_axil_bvalid && !s_axil_bready)   stall_cov.sample(CH_L_B);
      if (s_axil_arvalid && !s_axil_arready) stall_cov.sample(CH_L_AR);
      if (s_axil_rvalid && !s_axil_rready)   stall_cov.sample(CH_L_R);

      // Register writes, address and data paired in order
      if (s_axil_awvalid && s_axil_awready) reg_addr_q.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready) begin
        reg_data_q.push_back(s_axil_wdata);
        reg_strb_q.push_back(s_axil_wstrb);
      end
      while (reg_addr_q.size() != 0 && reg_data_q.size() != 0)
        register_write(reg_addr_q.pop_front(), reg_data_q.pop_front(), reg_strb_q.pop_front());

      // Reads
      if (m_axi_arvalid && m_axi_arready) begin
        r = ring_of(m_axi_araddr);
        reads[int'(m_axi_arid)] = '{m_axi_araddr, 0, r};
        if (r >= 0) desc_asked[job_key(r[0], 16'((m_axi_araddr - ring_base[r]) >> 7))] = 1;
        note_burst(0, m_axi_araddr, m_axi_arlen);
        if (reads.size() >= 32) ids_cov.sample(reads.size());
      end
      if (m_axi_rvalid && m_axi_rready && reads.exists(int'(m_axi_rid))) begin
        a = reads[int'(m_axi_rid)].addr + 40'(64 * reads[int'(m_axi_rid)].beat);
        if (reads[int'(m_axi_rid)].ring >= 0) begin
          desc_beat[a[39:6]] = m_axi_rdata;
          r = reads[int'(m_axi_rid)].ring;
          if (a[6] && desc_beat.exists(a[39:6] - 34'd1))
            note_descriptor(job_key(r[0], 16'((a - ring_base[r]) >> 7)), desc_beat[a[39:6] - 34'd1], m_axi_rdata);
        end else if (m_axi_rresp == 2'b00) begin
          note_prec_chan(a, m_axi_rdata);
        end
        reads[int'(m_axi_rid)].beat++;
        if (m_axi_rlast) reads.delete(int'(m_axi_rid));
      end

      // Writes
      if (m_axi_awvalid && aw_start < 0) aw_start = cycle;
      if (m_axi_awvalid && m_axi_awready) begin
        aw_addr_q.push_back(m_axi_awaddr);
        aw_first_q.push_back(aw_start);
        aw_start = -1;
        note_burst(1, m_axi_awaddr, m_axi_awlen);
        note_stat_write(m_axi_awaddr);
      end
      if (m_axi_wvalid && m_axi_wready && aw_addr_q.size() != 0 && m_axi_wlast) begin
        if (in_cpl_ring(aw_addr_q[0])) entry_presented(aw_addr_q[0], aw_first_q[0], m_axi_wdata);
        else note_prec_record(aw_addr_q[0], m_axi_wdata, m_axi_wstrb);
        b_addr_q.push_back(aw_addr_q.pop_front());
        void'(aw_first_q.pop_front());
        b_data_q.push_back(m_axi_wdata);
      end
      if (m_axi_bvalid && m_axi_bready && b_addr_q.size() != 0) begin
        a = b_addr_q.pop_front();
        write_resp_cov.sample(int'(in_cpl_ring(a)), int'(m_axi_bresp != 2'b00));
        if (in_cpl_ring(a) && m_axi_bresp != 2'b00) cpl_failed[a[39:6]] = 1;
        if (in_cpl_ring(a) && m_axi_bresp == 2'b00) begin
          cpl_failed.delete(a[39:6]);
          if (unacknowledged() == 0) timer_start = cycle;
          cpl_tail = (cpl_tail + 1) % cpl_size;
          last_completion = cycle;
          completion(b_data_q[0]);
          if (unacknowledged() == cpl_size - 1) cpl_ring_cov.sample(1);
        end
        void'(b_data_q.pop_front());
      end

      // Interrupt cause at each rise
      if (irq && !irq_prev) begin
        by_count = unacknowledged() >= ((irq_count == 0) ? 1 : irq_count) &&
                   cycle - last_completion >= COUNT_DELAY - 1 && cycle - last_completion <= COUNT_DELAY + 1;
        by_timer = irq_timer != 0 && unacknowledged() != 0 &&
                   cycle - timer_start - longint'(irq_timer) >= TIMER_DELAY - 1 &&
                   cycle - timer_start - longint'(irq_timer) <= TIMER_DELAY + 1;
        cause = (by_count ? IRQ_BY_COUNT : 0) + (by_timer ? IRQ_BY_TIMER : 0);
        if (cause != 0) irq_cov.sample(cause);
      end
      irq_prev = irq;
    end
  end

endmodule
