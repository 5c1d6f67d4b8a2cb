// ============================================================================
// thm_regs.v : AXI4-Lite registers, ring pointers, interrupt
// ============================================================================
`include "thm_defs.vh"

module thm_regs #(
    parameter        MULTS = 0,
    parameter [31:0] ID    = {`THM_ID_CODE, `THM_ID_MAJOR, `THM_ID_MINOR}
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite subordinate and interrupt
    input  wire [  `THM_AXIL_AW-1:0] s_axil_awaddr,
    input  wire                      s_axil_awvalid,
    output wire                      s_axil_awready,
    input  wire [  `THM_AXIL_DW-1:0] s_axil_wdata,
    input  wire [  `THM_AXIL_SW-1:0] s_axil_wstrb,
    input  wire                      s_axil_wvalid,
    output wire                      s_axil_wready,
    output wire [`THM_AXI_RESPW-1:0] s_axil_bresp,
    output wire                      s_axil_bvalid,
    input  wire                      s_axil_bready,
    input  wire [  `THM_AXIL_AW-1:0] s_axil_araddr,
    input  wire                      s_axil_arvalid,
    output wire                      s_axil_arready,
    output wire [  `THM_AXIL_DW-1:0] s_axil_rdata,
    output wire [`THM_AXI_RESPW-1:0] s_axil_rresp,
    output wire                      s_axil_rvalid,
    input  wire                      s_axil_rready,
    output wire                      irq,

    // Configuration to the sequencer
    output wire                             cfg_enable,
    output wire [   `THM_RINGS*`THM_AW-1:0] cfg_rbase,
    output wire [`THM_RINGS*`THM_RINGW-1:0] cfg_rsize,
    output wire [`THM_RINGS*`THM_RINGW-1:0] cfg_rtail,
    output wire [           `THM_RINGS-1:0] cfg_rreset,
    output wire [              `THM_AW-1:0] cfg_cbase,
    output wire [           `THM_RINGW-1:0] cfg_csize,
    output wire [           `THM_RINGW-1:0] cfg_chead,
    output wire                             cfg_creset,
    output wire [           `THM_RINGS-1:0] cfg_abort,
    output wire                             cfg_cpl_hold,

    // Status from the sequencer
    input wire [`THM_RINGS*`THM_RINGW-1:0] st_rhead,
    input wire [           `THM_RINGW-1:0] st_ctail,
    input wire [           `THM_RINGS-1:0] st_ring_active,
    input wire [           `THM_RINGS-1:0] st_abort_busy,
    input wire                             st_busy,
    input wire                             ev_cpl_ok,
    input wire                             ev_cpl_fail,
    input wire                             ev_task,

    // Performance inputs
    input wire [`THM_MFG_BUSYW-1:0] perf_alanes,
    input wire [`THM_SUB_BUSYW-1:0] perf_blanes,
    input wire [`THM_MULW-1:0] perf_mul,
    input wire [`THM_DMA_IDSW-1:0] perf_ids
);

  // --------------------------------------------------------------------------
  // Register offsets
  // --------------------------------------------------------------------------
  localparam [11:0] A_ID = 12'h000;
  localparam [11:0] A_CTRL = 12'h004;
  localparam [11:0] A_STATUS = 12'h008;
  localparam [11:0] A_ERR = 12'h00C;
  localparam [11:0] A_IRQ_STATUS = 12'h010;
  localparam [11:0] A_IRQ_ENABLE = 12'h014;
  localparam [11:0] A_IRQ_COUNT = 12'h018;
  localparam [11:0] A_IRQ_TIMER = 12'h01C;
  localparam [11:0] A_R0 = 12'h040;
  localparam [11:0] A_R1 = 12'h060;
  localparam [4:0] R_BASE_LO = 5'h00;
  localparam [4:0] R_BASE_HI = 5'h04;
  localparam [4:0] R_SIZE = 5'h08;
  localparam [4:0] R_HEAD = 5'h0C;
  localparam [4:0] R_TAIL = 5'h10;
  localparam [4:0] R_ABORT = 5'h14;
  localparam [11:0] A_C_BASE_LO = 12'h080;
  localparam [11:0] A_C_BASE_HI = 12'h084;
  localparam [11:0] A_C_SIZE = 12'h088;
  localparam [11:0] A_C_TAIL = 12'h08C;
  localparam [11:0] A_C_HEAD = 12'h090;
  localparam [11:0] A_CYCLES_LO = 12'h100;
  localparam [11:0] A_CYCLES_HI = 12'h104;
  localparam [11:0] A_ABUSY_LO = 12'h108;
  localparam [11:0] A_ABUSY_HI = 12'h10C;
  localparam [11:0] A_BBUSY_LO = 12'h110;
  localparam [11:0] A_BBUSY_HI = 12'h114;
  localparam [11:0] A_MBUSY_LO = 12'h118;
  localparam [11:0] A_MBUSY_HI = 12'h11C;
  localparam [11:0] A_TASKS = 12'h120;
  localparam [11:0] A_IDBUSY_LO = 12'h124;
  localparam [11:0] A_IDBUSY_HI = 12'h128;
  localparam [11:0] A_MULTS = 12'h12C;

  localparam ERR_CPL_WRITE = 0;
  localparam ERR_DOORBELL = 1;
  localparam ERR_CONFIG = 2;
  localparam [15:0] CPL_SIZE_MIN = 16'd2;
  localparam NCNT = 5;
  localparam CNT_CYCLES = 0;
  localparam CNT_ABUSY = 1;
  localparam CNT_BBUSY = 2;
  localparam CNT_MBUSY = 3;
  localparam CNT_IDBUSY = 4;

  // --------------------------------------------------------------------------
  // Write channel
  // --------------------------------------------------------------------------
  // AW and W are accepted apart, each while its ready register is set, and
  // the one that comes first waits in a holding register. A write is taken
  // in the cycle of the later handshake, on the held or the present address
  // and data. After a write is taken, no address or data is accepted until
  // its response has been. The readys leave registers, gated by rst_n alone,
  // so no input of the port reaches an output between clock edges.
  reg         awready_reg;
  reg         wready_reg;
  reg         aw_held_reg;
  reg         w_held_reg;
  reg  [11:0] aw_addr_reg;
  reg  [31:0] w_data_reg;
  reg  [ 3:0] w_strb_reg;
  reg         bvalid_reg;
  wire        aw_hs;
  wire        w_hs;
  wire        wr_take;
  wire        aw_held_next;
  wire        w_held_next;
  wire        bvalid_next;
  wire [11:0] wr_addr;
  wire [31:0] wr_data;
  wire [ 3:0] wr_strb;

  assign aw_hs          = s_axil_awready && s_axil_awvalid;
  assign w_hs           = s_axil_wready && s_axil_wvalid;
  assign wr_take        = (aw_held_reg || aw_hs) && (w_held_reg || w_hs);
  assign aw_held_next   = (aw_held_reg || aw_hs) && !wr_take;
  assign w_held_next    = (w_held_reg || w_hs) && !wr_take;
  assign bvalid_next    = wr_take || (bvalid_reg && !s_axil_bready);
  assign s_axil_awready = rst_n && awready_reg;
  assign s_axil_wready  = rst_n && wready_reg;
  assign s_axil_bresp   = 2'b00;
  assign s_axil_bvalid  = rst_n && bvalid_reg;
  assign wr_addr        = aw_held_reg ? aw_addr_reg : {s_axil_awaddr[11:2], 2'b00};
  assign wr_data        = w_held_reg ? w_data_reg : s_axil_wdata;
  assign wr_strb        = w_held_reg ? w_strb_reg : s_axil_wstrb;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready_reg <= 1'b1;
      wready_reg  <= 1'b1;
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
    end else begin
      awready_reg <= !aw_held_next && !bvalid_next;
      wready_reg  <= !w_held_next && !bvalid_next;
      aw_held_reg <= aw_held_next;
      w_held_reg  <= w_held_next;
      bvalid_reg  <= bvalid_next;
    end
  end

  always @(posedge clk) begin
    if (aw_hs) begin
      aw_addr_reg <= {s_axil_awaddr[11:2], 2'b00};
    end
    if (w_hs) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strb;
    integer lane;
    begin
      for (lane = 0; lane < 4; lane = lane + 1) begin
        merge[8*lane+:8] = strb[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Control and ring registers
  // --------------------------------------------------------------------------
  reg  [ 2:0] ctrl_reg;
  reg  [ 2:0] err_reg;
  reg         irq_cpl_reg;
  reg  [ 1:0] irq_en_reg;
  reg  [15:0] irq_count_reg;
  reg  [23:0] irq_timer_reg;
  reg  [39:0] rbase_reg     [0:1];
  reg  [15:0] rsize_reg     [0:1];
  reg  [15:0] rtail_reg     [0:1];
  reg  [ 1:0] rreset_reg;
  reg  [ 1:0] abort_reg;
  reg  [39:0] cbase_reg;
  reg  [15:0] csize_reg;
  reg  [15:0] chead_reg;
  reg         creset_reg;
  reg         chead_wr_reg;

  wire        ring_busy     [0:1];
  wire        any_ring_busy;
  wire [ 4:0] ring_offset;
  wire        ring_sel;
  wire        ring_hit;

  assign ring_busy[0]  = st_ring_active[0] || st_abort_busy[0];
  assign ring_busy[1]  = st_ring_active[1] || st_abort_busy[1];
  assign any_ring_busy = ring_busy[0] || ring_busy[1];
  assign ring_sel      = (wr_addr[11:5] == A_R1[11:5]);
  assign ring_hit      = (wr_addr[11:5] == A_R0[11:5]) || ring_sel;
  assign ring_offset   = wr_addr[4:0];

  // Merged write values
  wire [31:0] ring_word_old;
  wire [31:0] ring_word_new;
  wire [31:0] cpl_word_old;
  wire [31:0] cpl_word_new;

  assign ring_word_old = (ring_offset == R_BASE_LO) ? {rbase_reg[ring_sel][31:7], 7'd0} :
                         (ring_offset == R_BASE_HI) ? {24'd0, rbase_reg[ring_sel][39:32]} :
                         (ring_offset == R_SIZE)    ? {16'd0, rsize_reg[ring_sel]} :
                         (ring_offset == R_TAIL)    ? {16'd0, rtail_reg[ring_sel]} : 32'd0;
  assign ring_word_new = merge(ring_word_old, wr_data, wr_strb);
  assign cpl_word_old  = (wr_addr == A_C_BASE_LO) ? {cbase_reg[31:6], 6'd0} :
                         (wr_addr == A_C_BASE_HI) ? {24'd0, cbase_reg[39:32]} :
                         (wr_addr == A_C_SIZE)    ? {16'd0, csize_reg} :
                         (wr_addr == A_C_HEAD)    ? {16'd0, chead_reg} : 32'd0;
  assign cpl_word_new = merge(cpl_word_old, wr_data, wr_strb);

  // Write decode
  wire [31:0] ctrl_new = merge({30'd0, ctrl_reg[1:0]}, wr_data, wr_strb);
  wire [31:0] irq_en_new = merge({30'd0, irq_en_reg}, wr_data, wr_strb);
  wire [1:0] irq_en_next = (wr_take && (wr_addr == A_IRQ_ENABLE)) ? irq_en_new[1:0] : irq_en_reg;
  wire [31:0] irq_count_new = merge({16'd0, irq_count_reg}, wr_data, wr_strb);
  wire [31:0] irq_timer_new = merge({8'd0, irq_timer_reg}, wr_data, wr_strb);
  wire [31:0] w1c_word   = wr_data & {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  wire wr_ring = wr_take && ring_hit;
  wire        wr_rconfig = wr_ring && ((ring_offset == R_BASE_LO) || (ring_offset == R_BASE_HI) ||
                                       (ring_offset == R_SIZE));
  wire wr_rtail = wr_ring && (ring_offset == R_TAIL);
  wire wr_rabort = wr_ring && (ring_offset == R_ABORT) && wr_strb[0] && wr_data[0];
  wire        wr_cconfig = wr_take && ((wr_addr == A_C_BASE_LO) || (wr_addr == A_C_BASE_HI) ||
                                       (wr_addr == A_C_SIZE));
  wire wr_chead = wr_take && (wr_addr == A_C_HEAD);
  wire rcfg_bad = wr_rconfig && ring_busy[ring_sel];
  // A completion ring below two entries is always full, so doorbells wait
  // for one and no such size is taken.
  wire cpl_small = (csize_reg < CPL_SIZE_MIN);
  wire rtail_bad = wr_rtail && ((ring_word_new[15:0] >= rsize_reg[ring_sel]) || cpl_small);
  wire ccfg_bad = wr_cconfig && (any_ring_busy ||
                                 ((wr_addr == A_C_SIZE) && (cpl_word_new[15:0] < CPL_SIZE_MIN)));
  wire chead_bad = wr_chead && (cpl_word_new[15:0] >= csize_reg);

  integer ring;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg      <= 3'd0;
      irq_en_reg    <= 2'd0;
      irq_count_reg <= 16'd1;
      irq_timer_reg <= 24'd0;
      for (ring = 0; ring < 2; ring = ring + 1) begin
        rbase_reg[ring] <= 40'd0;
        rsize_reg[ring] <= 16'd0;
        rtail_reg[ring] <= 16'd0;
      end
      rreset_reg   <= 2'b00;
      abort_reg    <= 2'b00;
      cbase_reg    <= 40'd0;
      csize_reg    <= 16'd0;
      chead_reg    <= 16'd0;
      creset_reg   <= 1'b0;
      chead_wr_reg <= 1'b0;
    end else begin
      rreset_reg   <= 2'b00;
      abort_reg    <= 2'b00;
      creset_reg   <= 1'b0;
      chead_wr_reg <= 1'b0;
      ctrl_reg[2]  <= 1'b0;

      // Control
      if (wr_take && (wr_addr == A_CTRL)) begin
        ctrl_reg <= {w1c_word[2], ctrl_new[1:0]};
      end
      irq_en_reg <= irq_en_next;
      if (wr_take && (wr_addr == A_IRQ_COUNT)) begin
        irq_count_reg <= irq_count_new[15:0];
      end
      if (wr_take && (wr_addr == A_IRQ_TIMER)) begin
        irq_timer_reg <= irq_timer_new[23:0];
      end

      // Job rings
      if (wr_rconfig && !rcfg_bad) begin
        case (ring_offset)
          R_BASE_LO: rbase_reg[ring_sel][31:7] <= ring_word_new[31:7];
          R_BASE_HI: rbase_reg[ring_sel][39:32] <= ring_word_new[7:0];
          default: begin
            rsize_reg[ring_sel]  <= ring_word_new[15:0];
            rtail_reg[ring_sel]  <= 16'd0;
            rreset_reg[ring_sel] <= 1'b1;
          end
        endcase
      end
      if (wr_rtail && !rtail_bad) begin
        rtail_reg[ring_sel] <= ring_word_new[15:0];
      end
      if (wr_rabort && st_ring_active[ring_sel] && !st_abort_busy[ring_sel]) begin
        abort_reg[ring_sel] <= 1'b1;
      end

      // Completion ring
      if (wr_cconfig && !ccfg_bad) begin
        if (wr_addr == A_C_BASE_LO) begin
          cbase_reg[31:6] <= cpl_word_new[31:6];
        end else if (wr_addr == A_C_BASE_HI) begin
          cbase_reg[39:32] <= cpl_word_new[7:0];
        end else begin
          csize_reg  <= cpl_word_new[15:0];
          chead_reg  <= 16'd0;
          creset_reg <= 1'b1;
        end
      end
      if (wr_chead && !chead_bad) begin
        chead_reg    <= cpl_word_new[15:0];
        chead_wr_reg <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Error status
  // --------------------------------------------------------------------------
  wire       wr_err = wr_take && (wr_addr == A_ERR);
  wire [2:0] err_next;

  assign err_next[ERR_CPL_WRITE] = ev_cpl_fail ||
                                   (err_reg[ERR_CPL_WRITE] && !(wr_err && w1c_word[ERR_CPL_WRITE]));
  assign err_next[ERR_DOORBELL]  = rtail_bad ||
                                   (err_reg[ERR_DOORBELL] && !(wr_err && w1c_word[ERR_DOORBELL]));
  assign err_next[ERR_CONFIG]    = rcfg_bad || ccfg_bad || chead_bad ||
                                   (err_reg[ERR_CONFIG] && !(wr_err && w1c_word[ERR_CONFIG]));

  always @(posedge clk) begin
    if (!rst_n) begin
      err_reg <= 3'd0;
    end else begin
      err_reg <= err_next;
    end
  end

  // --------------------------------------------------------------------------
  // Completion interrupt and coalescing
  // --------------------------------------------------------------------------
  // The threshold is tested one cycle after the tail moves or IRQ_COUNT is
  // written, so the test sees the new tail and the new threshold.
  reg [15:0] pending_reg;
  reg count_test_reg;
  reg [23:0] timer_reg;
  reg timer_fired_reg;
  reg pending_zero_reg;

  wire [16:0] pending_wrap = {1'b0, st_ctail} + {1'b0, csize_reg} - {1'b0, chead_reg};
  wire [15:0] pending_next = (st_ctail >= chead_reg) ? (st_ctail - chead_reg) : pending_wrap[15:0];
  wire [15:0] threshold = (irq_count_reg == 16'd0) ? 16'd1 : irq_count_reg;
  wire count_hit = count_test_reg && (pending_next >= threshold);
  wire        timer_hit    = (irq_timer_reg != 24'd0) && !pending_zero_reg && !timer_fired_reg &&
                             (timer_reg >= irq_timer_reg);
  wire timer_restart = chead_wr_reg || (pending_zero_reg && (pending_reg != 16'd0));
  wire wr_irq_status = wr_take && (wr_addr == A_IRQ_STATUS);

  // Status bit, set wins over clear
  wire irq_cpl_next = count_hit || timer_hit || (irq_cpl_reg && !(wr_irq_status && w1c_word[0]));

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg      <= 16'd0;
      count_test_reg   <= 1'b0;
      timer_reg        <= 24'd0;
      timer_fired_reg  <= 1'b0;
      pending_zero_reg <= 1'b1;
      irq_cpl_reg      <= 1'b0;
    end else begin
      pending_reg      <= pending_next;
      count_test_reg   <= ev_cpl_ok || (wr_take && (wr_addr == A_IRQ_COUNT));
      pending_zero_reg <= (pending_reg == 16'd0);

      // Timer
      if (timer_restart || (pending_reg == 16'd0)) begin
        timer_reg       <= 24'd0;
        timer_fired_reg <= 1'b0;
      end else if (timer_hit) begin
        timer_fired_reg <= 1'b1;
      end else if (!timer_fired_reg && (timer_reg != 24'hFF_FFFF)) begin
        timer_reg <= timer_reg + 24'd1;
      end

      irq_cpl_reg <= irq_cpl_next;
    end
  end

  // --------------------------------------------------------------------------
  // Interrupt
  // --------------------------------------------------------------------------
  // The interrupt controller samples irq on its own clock, so irq leaves a
  // flip-flop. Its next value is formed from the next status, enable and ERR
  // bits, so irq changes in the cycle in which they do.
  reg  irq_reg;
  wire irq_err = |err_reg;
  wire irq_next = (irq_cpl_next && irq_en_next[0]) || ((|err_next) && irq_en_next[1]);

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_reg <= 1'b0;
    end else begin
      irq_reg <= irq_next;
    end
  end

  assign irq = irq_reg;

  // --------------------------------------------------------------------------
  // Performance counters
  // --------------------------------------------------------------------------
  // Each 64-bit counter adds into its low word and carries into the high
  // word one cycle later, so no stage holds a 64-bit add.
  reg  [31:0] cnt_lo_reg             [0:NCNT-1];
  reg  [31:0] cnt_hi_reg             [0:NCNT-1];
  reg         cnt_carry_reg          [0:NCNT-1];
  reg  [31:0] tasks_reg;
  wire [31:0] cnt_inc                [0:NCNT-1];
  wire        perf_run = ctrl_reg[1];
  wire        perf_clr = ctrl_reg[2];

  assign cnt_inc[CNT_CYCLES] = 32'd1;
  assign cnt_inc[CNT_ABUSY]  = {26'd0, perf_alanes};
  assign cnt_inc[CNT_BBUSY]  = {26'd0, perf_blanes};
  assign cnt_inc[CNT_MBUSY]  = {22'd0, perf_mul};
  assign cnt_inc[CNT_IDBUSY] = {26'd0, perf_ids};

  integer counter;

  always @(posedge clk) begin
    if (!rst_n || perf_clr) begin
      for (counter = 0; counter < NCNT; counter = counter + 1) begin
        cnt_lo_reg[counter]    <= 32'd0;
        cnt_hi_reg[counter]    <= 32'd0;
        cnt_carry_reg[counter] <= 1'b0;
      end
      tasks_reg <= 32'd0;
    end else begin
      for (counter = 0; counter < NCNT; counter = counter + 1) begin
        if (perf_run) begin
          {cnt_carry_reg[counter], cnt_lo_reg[counter]} <= {1'b0, cnt_lo_reg[counter]} +
                                                           {1'b0, cnt_inc[counter]};
        end else begin
          cnt_carry_reg[counter] <= 1'b0;
        end
        if (cnt_carry_reg[counter]) begin
          cnt_hi_reg[counter] <= cnt_hi_reg[counter] + 32'd1;
        end
      end
      if (perf_run && ev_task) begin
        tasks_reg <= tasks_reg + 32'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read channel
  // --------------------------------------------------------------------------
  // A read is sampled a cycle after it is taken and sees a write of that cycle.
  reg         ar_pend_reg;
  reg  [11:0] ar_addr_reg;
  reg         rvalid_reg;
  reg  [31:0] rdata_reg;
  reg  [31:0] hold_hi_reg;
  reg  [31:0] read_word;
  reg  [31:0] read_hold;
  reg         read_snap;

  // ARREADY leaves a register that is set while no read is pending or
  // waits for RREADY.
  reg         arready_reg;
  wire        rd_take = s_axil_arready && s_axil_arvalid;

  assign s_axil_arready = rst_n && arready_reg;
  assign s_axil_rvalid  = rst_n && rvalid_reg;
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = 2'b00;

  wire [4:0] rd_ring_offset = ar_addr_reg[4:0];
  wire       rd_ring_sel = (ar_addr_reg[11:5] == A_R1[11:5]);
  wire       rd_ring_hit = (ar_addr_reg[11:5] == A_R0[11:5]) || rd_ring_sel;

  always @(*) begin
    read_word = 32'd0;
    read_snap = 1'b0;
    read_hold = 32'd0;
    if (rd_ring_hit) begin
      case (rd_ring_offset)
        R_BASE_LO: read_word = {rbase_reg[rd_ring_sel][31:7], 7'd0};
        R_BASE_HI: read_word = {24'd0, rbase_reg[rd_ring_sel][39:32]};
        R_SIZE:    read_word = {16'd0, rsize_reg[rd_ring_sel]};
        R_HEAD:    read_word = {16'd0, st_rhead[16*rd_ring_sel+:16]};
        R_TAIL:    read_word = {16'd0, rtail_reg[rd_ring_sel]};
        R_ABORT:   read_word = {31'd0, st_abort_busy[rd_ring_sel]};
        default:   read_word = 32'd0;
      endcase
    end else begin
      case (ar_addr_reg)
        A_ID: read_word = ID;
        A_CTRL: read_word = {29'd0, 1'b0, ctrl_reg[1:0]};
        A_STATUS: read_word = {28'd0, err_reg[ERR_CPL_WRITE], st_ring_active, st_busy};
        A_ERR: read_word = {29'd0, err_reg};
        A_IRQ_STATUS: read_word = {30'd0, irq_err, irq_cpl_reg};
        A_IRQ_ENABLE: read_word = {30'd0, irq_en_reg};
        A_IRQ_COUNT: read_word = {16'd0, irq_count_reg};
        A_IRQ_TIMER: read_word = {8'd0, irq_timer_reg};
        A_C_BASE_LO: read_word = {cbase_reg[31:6], 6'd0};
        A_C_BASE_HI: read_word = {24'd0, cbase_reg[39:32]};
        A_C_SIZE: read_word = {16'd0, csize_reg};
        A_C_TAIL: read_word = {16'd0, st_ctail};
        A_C_HEAD: read_word = {16'd0, chead_reg};
        A_CYCLES_LO: begin
          read_word = cnt_lo_reg[CNT_CYCLES];
          read_snap = 1'b1;
          read_hold = cnt_hi_reg[CNT_CYCLES] + {31'd0, cnt_carry_reg[CNT_CYCLES]};
        end
        A_ABUSY_LO: begin
          read_word = cnt_lo_reg[CNT_ABUSY];
          read_snap = 1'b1;
          read_hold = cnt_hi_reg[CNT_ABUSY] + {31'd0, cnt_carry_reg[CNT_ABUSY]};
        end
        A_BBUSY_LO: begin
          read_word = cnt_lo_reg[CNT_BBUSY];
          read_snap = 1'b1;
          read_hold = cnt_hi_reg[CNT_BBUSY] + {31'd0, cnt_carry_reg[CNT_BBUSY]};
        end
        A_MBUSY_LO: begin
          read_word = cnt_lo_reg[CNT_MBUSY];
          read_snap = 1'b1;
          read_hold = cnt_hi_reg[CNT_MBUSY] + {31'd0, cnt_carry_reg[CNT_MBUSY]};
        end
        A_IDBUSY_LO: begin
          read_word = cnt_lo_reg[CNT_IDBUSY];
          read_snap = 1'b1;
          read_hold = cnt_hi_reg[CNT_IDBUSY] + {31'd0, cnt_carry_reg[CNT_IDBUSY]};
        end
        A_CYCLES_HI, A_ABUSY_HI, A_BBUSY_HI, A_MBUSY_HI, A_IDBUSY_HI: read_word = hold_hi_reg;
        A_TASKS: read_word = tasks_reg;
        A_MULTS: read_word = MULTS;
        default: read_word = 32'd0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      arready_reg <= 1'b1;
      ar_pend_reg <= 1'b0;
      rvalid_reg  <= 1'b0;
      hold_hi_reg <= 32'd0;
    end else begin
      arready_reg <= !rd_take && !ar_pend_reg && !(rvalid_reg && !s_axil_rready);
      if (rd_take) begin
        ar_pend_reg <= 1'b1;
      end else if (ar_pend_reg) begin
        ar_pend_reg <= 1'b0;
        rvalid_reg  <= 1'b1;
        if (read_snap) begin
          hold_hi_reg <= read_hold;
        end
      end else if (rvalid_reg && s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_take) begin
      ar_addr_reg <= {s_axil_araddr[11:2], 2'b00};
    end
    if (ar_pend_reg) begin
      rdata_reg <= read_word;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs to the sequencer
  // --------------------------------------------------------------------------
  assign cfg_enable   = ctrl_reg[0];
  assign cfg_rbase    = {rbase_reg[1][39:7], 7'd0, rbase_reg[0][39:7], 7'd0};
  assign cfg_rsize    = {rsize_reg[1], rsize_reg[0]};
  assign cfg_rtail    = {rtail_reg[1], rtail_reg[0]};
  assign cfg_rreset   = rreset_reg;
  assign cfg_cbase    = {cbase_reg[39:6], 6'd0};
  assign cfg_csize    = csize_reg;
  assign cfg_chead    = chead_reg;
  assign cfg_creset   = creset_reg;
  assign cfg_abort    = abort_reg;
  assign cfg_cpl_hold = err_reg[ERR_CPL_WRITE];

endmodule
