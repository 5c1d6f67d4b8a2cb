// ============================================================================
// tb_top.sv : top-level testbench driven by model vector files
// ============================================================================
`timescale 1ns/1ps
`include "thm_defs.vh"

module tb_top;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.27 clk = ~clk;

  logic [`THM_AXIL_AW-1:0]    s_axil_awaddr;
  logic [`THM_AXI_PROTW-1:0]  s_axil_awprot;
  logic                       s_axil_awvalid;
  logic                       s_axil_awready;
  logic [`THM_AXIL_DW-1:0]    s_axil_wdata;
  logic [`THM_AXIL_SW-1:0]    s_axil_wstrb;
  logic                       s_axil_wvalid;
  logic                       s_axil_wready;
  logic [`THM_AXI_RESPW-1:0]  s_axil_bresp;
  logic                       s_axil_bvalid;
  logic                       s_axil_bready;
  logic [`THM_AXIL_AW-1:0]    s_axil_araddr;
  logic [`THM_AXI_PROTW-1:0]  s_axil_arprot;
  logic                       s_axil_arvalid;
  logic                       s_axil_arready;
  logic [`THM_AXIL_DW-1:0]    s_axil_rdata;
  logic [`THM_AXI_RESPW-1:0]  s_axil_rresp;
  logic                       s_axil_rvalid;
  logic                       s_axil_rready;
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
  logic                       irq;

  thm_top u_top (.*);

  tb_top_cov u_cov (.*);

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

  thm_axil_master u_axil (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_axil_awaddr  (s_axil_awaddr),
    .m_axil_awprot  (s_axil_awprot),
    .m_axil_awvalid (s_axil_awvalid),
    .m_axil_awready (s_axil_awready),
    .m_axil_wdata   (s_axil_wdata),
    .m_axil_wstrb   (s_axil_wstrb),
    .m_axil_wvalid  (s_axil_wvalid),
    .m_axil_wready  (s_axil_wready),
    .m_axil_bresp   (s_axil_bresp),
    .m_axil_bvalid  (s_axil_bvalid),
    .m_axil_bready  (s_axil_bready),
    .m_axil_araddr  (s_axil_araddr),
    .m_axil_arprot  (s_axil_arprot),
    .m_axil_arvalid (s_axil_arvalid),
    .m_axil_arready (s_axil_arready),
    .m_axil_rdata   (s_axil_rdata),
    .m_axil_rresp   (s_axil_rresp),
    .m_axil_rvalid  (s_axil_rvalid),
    .m_axil_rready  (s_axil_rready)
  );


  // ==========================================================================
  // Registers
  // ==========================================================================
  // ID of release 1.1, interface chapter section 4.2
  localparam logic [31:0] ID_VALUE       = 32'h544D_0101;

  localparam logic [11:0] REG_ID         = 12'h000;
  localparam logic [11:0] REG_CTRL       = 12'h004;
  localparam logic [11:0] REG_STATUS     = 12'h008;
  localparam logic [11:0] REG_ERR        = 12'h00C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] REG_IRQ_COUNT  = 12'h018;
  localparam logic [11:0] REG_IRQ_TIMER  = 12'h01C;
  localparam logic [11:0] REG_R0_HEAD    = 12'h04C;
  localparam logic [11:0] REG_R0_TAIL    = 12'h050;
  localparam logic [11:0] REG_R1_TAIL    = 12'h070;
  localparam logic [11:0] REG_C_BASE_LO  = 12'h080;
  localparam logic [11:0] REG_C_BASE_HI  = 12'h084;
  localparam logic [11:0] REG_C_SIZE     = 12'h088;
  localparam logic [11:0] REG_C_TAIL     = 12'h08C;
  localparam logic [11:0] REG_C_HEAD     = 12'h090;
  localparam logic [11:0] REG_CYCLES_LO  = 12'h100;
  localparam logic [11:0] REG_ABUSY_LO   = 12'h108;
  localparam logic [11:0] REG_BBUSY_LO   = 12'h110;
  localparam logic [11:0] REG_MBUSY_LO   = 12'h118;
  localparam logic [11:0] REG_TASKS      = 12'h120;
  localparam logic [11:0] REG_IDBUSY_LO  = 12'h124;
  localparam logic [11:0] REG_MULTS      = 12'h12C;

  // Real multipliers counted in MBUSY
  localparam int          MULTIPLIERS    = 236;

  // ==========================================================================
  // Test state
  // ==========================================================================
  int           seed;
  string        test_case;
  string        vec_dir;
  int           passed;
  int           failed;
  int           shown;
  longint       cycle;

  // Knobs
  int           latency;
  int           stall_pct;
  int           reset_at;
  int           reset_len;
  int           slot_cycles = 0;
  int           slot_util = 0;
  bit           slot_report = 0;
  int           cpl_ring;
  bit           cpl_fail_test;
  bit           wr_fault_test;

  // Rings as programmed
  logic [39:0]  ring_base     [2];
  int           ring_size     [2];
  bit           desc_read     [2][int];
  logic [39:0]  failed_lo     [$];
  logic [39:0]  failed_hi     [$];
  logic [39:0]  cpl_base;
  int           cpl_size;
  int           cpl_written;
  int           cpl_acked;
  int           cpl_failures;
  int           irq_events;

  // Timing
  longint       perf_start;
  longint       first_doorbell;
  longint       last_completion;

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

  always @(posedge clk) cycle++;

  `include "tb_top_jobs.svh"

  // ==========================================================================
  // Completion monitor
  // ==========================================================================
  typedef struct packed {
    logic [39:0] addr;
    logic [7:0]  len;
  } aw_t;

  aw_t          aw_q      [$];
  logic [39:0]  b_addr_q  [$];
  logic [7:0]   b_len_q   [$];
  logic [511:0] b_data_q  [$];
  bit           b_cpl_q   [$];
  int           w_beat    = 0;

  logic [11:0]  reg_write_addr;
  bit           reg_addr_waits = 0;
  bit           reg_data_waits = 0;

  function automatic bit in_cpl_ring(input logic [39:0] a);
    return cpl_size != 0 && a >= cpl_base && a < cpl_base + 40'(64 * cpl_size);
  endfunction

  always @(posedge clk) begin
    logic [39:0] a;
    if (!rst_n) begin
      aw_q.delete();
      b_addr_q.delete();
      b_len_q.delete();
      b_data_q.delete();
      b_cpl_q.delete();
      w_beat         = 0;
      reg_addr_waits = 0;
      reg_data_waits = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_q.push_back('{m_axi_awaddr, m_axi_awlen});
      if (m_axi_wvalid && m_axi_wready && aw_q.size() != 0) begin
        a = aw_q[0].addr + 40'(64 * w_beat);
        check_unexpected(a, m_axi_wstrb);
        prec_write_beat(a, m_axi_wstrb);
        if (m_axi_wlast) begin
          b_addr_q.push_back(aw_q[0].addr);
          b_len_q.push_back(aw_q[0].len);
          b_data_q.push_back(m_axi_wdata);
          b_cpl_q.push_back(in_cpl_ring(aw_q[0].addr));
          void'(aw_q.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (m_axi_bvalid && m_axi_bready && b_addr_q.size() != 0) begin
        if (b_cpl_q[0]) begin
          if (m_axi_bresp == 2'b00) begin
            expect_true(b_addr_q[0] == cpl_base + 40'(64 * (cpl_written % cpl_size)),
                        $sformatf("completion entry written at %h, expected slot %0d", b_addr_q[0], cpl_written % cpl_size));
            expect_true(cpl_written - cpl_acked < cpl_size,
                        $sformatf("completion written into a full ring (%0d written, %0d acknowledged, size %0d)",
                                  cpl_written, cpl_acked, cpl_size));
            cpl_written++;
            last_completion = cycle;
            check_cpl_retry(b_addr_q[0], b_data_q[0]);
            match_completion(b_data_q[0]);
          end else begin
            cpl_failures++;
            note_cpl_failure(b_addr_q[0], b_data_q[0]);
          end
        end else if (m_axi_bresp != 2'b00) begin
          failed_lo.push_back(b_addr_q[0]);
          failed_hi.push_back(b_addr_q[0] + 40'(64 * (int'(b_len_q[0]) + 1)));
        end
        void'(b_addr_q.pop_front());
        void'(b_len_q.pop_front());
        void'(b_data_q.pop_front());
        void'(b_cpl_q.pop_front());
      end
      if (m_axi_arvalid && m_axi_arready)
        for (int r = 0; r < 2; r++)
          if (ring_size[r] != 0 && m_axi_araddr >= ring_base[r] && m_axi_araddr < ring_base[r] + 40'(128 * ring_size[r]))
            desc_read[r][int'((m_axi_araddr - ring_base[r]) >> 7)] = 1;

      // First doorbell, taken with the later of its AW and W handshakes
      if (s_axil_awvalid && s_axil_awready) begin
        reg_write_addr = s_axil_awaddr;
        reg_addr_waits = 1;
      end
      if (s_axil_wvalid && s_axil_wready) reg_data_waits = 1;
      if (reg_addr_waits && reg_data_waits) begin
        if (first_doorbell < 0 && (reg_write_addr == REG_R0_TAIL || reg_write_addr == REG_R1_TAIL))
          first_doorbell = cycle;
        reg_addr_waits = 0;
        reg_data_waits = 0;
      end
    end
  end

  `include "tb_top_random.svh"
  `include "tb_top_errors.svh"
  `include "tb_top_prec.svh"
  `include "tb_top_regs.svh"

  // ==========================================================================
  // Register program
  // ==========================================================================
  // Completion ring writes are followed so that the monitor knows the ring,
  // and C_SIZE is replaced when the full-ring test asks for a small ring.
  task automatic program_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] value;
    value = data;
    case (addr)
      12'h040, 12'h060: ring_base[addr[5]][31:0]  = data & 32'hFFFF_FF80;
      12'h044, 12'h064: ring_base[addr[5]][39:32] = data[7:0];
      12'h048, 12'h068: ring_size[addr[5]]        = int'(data[15:0]);
      REG_C_BASE_LO: cpl_base[31:0]  = data & 32'hFFFF_FFC0;
      REG_C_BASE_HI: cpl_base[39:32] = data[7:0];
      REG_C_SIZE: begin
        if (cpl_ring > 0) value = cpl_ring;
        cpl_size    = int'(value[15:0]);
        cpl_written = 0;
        cpl_acked   = 0;
        if (cpl_fail_test) u_mem.add_write_error(cpl_base, cpl_base + 40'd64);
      end
      default: ;
    endcase
    u_axil.write(addr, value, 4'hF);
    if (addr == REG_CTRL && value[1] && perf_start < 0) perf_start = cycle;
  endtask

  // Waits for the count of completions the program asks for. The interrupt
  // is served as software would serve it, clearing IRQ_STATUS.CPL and
  // acknowledging every entry through C_HEAD, after a random delay when the
  // full-ring test runs. With a small ring C_TAIL wraps, so the monitor's
  // count ends the wait.
  task automatic wait_completions(input int count);
    logic [31:0] v, err;
    forever begin
      u_axil.read(REG_C_TAIL, v);
      if (cpl_ring > 0 ? cpl_written >= count : v[15:0] == count[15:0]) break;

      if (cpl_fail_test) begin
        u_axil.read(REG_ERR, err);
        if (err[0]) handle_cpl_failure();
      end

      if (cpl_ring > 0 && cpl_written > cpl_acked && $urandom % 4 == 0) acknowledge();

      for (int n = 0; n < 256 && !irq; n++) @(posedge clk);
      if (irq) begin
        irq_events++;
        u_axil.read(REG_IRQ_STATUS, v);
        expect_true(v[1:0] != 2'b00, $sformatf("irq high with IRQ_STATUS %h", v));
        if (v[0]) begin
          u_axil.write(REG_IRQ_STATUS, 32'h1, 4'hF);
          acknowledge();
        end
      end
    end
  endtask

  // Hands every written entry back through C_HEAD, after a random delay
  // when the full-ring test runs so that the ring fills.
  task automatic acknowledge();
    logic [31:0] v;
    if (cpl_ring > 0) repeat ($urandom % 600) @(posedge clk);
    u_axil.read(REG_C_TAIL, v);
    cpl_acked = cpl_acked + int'((v[15:0] + 16'(cpl_size) - 16'(cpl_acked % cpl_size)) % 16'(cpl_size));
    u_axil.write(REG_C_HEAD, v, 4'hF);
  endtask

  // A failed completion write holds C_TAIL until ERR.CPL_WRITE is cleared,
  // and the same entry is then written again.
  task automatic handle_cpl_failure();
    logic [31:0] status, tail_before, tail_after;
    u_axil.read(REG_STATUS, status);
    expect_true(status[3], "STATUS.CPL_HOLD not set after a failed completion write");
    u_axil.read(REG_C_TAIL, tail_before);
    repeat (200) @(posedge clk);
    u_axil.read(REG_C_TAIL, tail_after);
    expect_true(tail_before == tail_after, "C_TAIL moved while CPL_HOLD was set");
    u_mem.clear_errors();
    load_faults(0);
    u_axil.read(REG_IRQ_STATUS, status);
    expect_true(status[1], "IRQ_STATUS.ERR not set while ERR.CPL_WRITE is set");
    u_axil.write(REG_ERR, 32'h1, 4'hF);
    u_axil.read(REG_STATUS, status);
    expect_true(!status[3], "STATUS.CPL_HOLD still set after ERR.CPL_WRITE was cleared");
    $display("completion write failure handled at cycle %0d, C_TAIL %0d", cycle, tail_before[15:0]);
  endtask

  task automatic run_program(input bit stop_at_first_wait);
    logic [31:0] v;
    u_axil.write(REG_IRQ_ENABLE, 32'h3, 4'hF);
    irq_watch = (err_mix > 0);
    for (int i = 0; i < prog.size(); i++) begin
      case (prog[i].op)
        0: program_write(prog[i].addr, prog[i].data);
        1: begin
          if (stop_at_first_wait) return;
          if (err_mix > 0) wait_entries(int'(prog[i].data));
          else             wait_completions(int'(prog[i].data));
          $display("wait: %0d completions at %0d cycles after the first doorbell", prog[i].data,
                   last_completion - first_doorbell);
          report_counters(0);
        end
        2: repeat (prog[i].data) @(posedge clk);
        3: begin
          u_axil.read(prog[i].addr, v);
          expect_true(v == prog[i].data, $sformatf("register %h read %h, expected %h", prog[i].addr, v, prog[i].data));
        end
        4: if (err_mix > 0) errors_reset(int'(prog[i].data));
        else begin
          u_axil.abandon();
          rst_n <= 1'b0;
          repeat (prog[i].data) @(posedge clk);
          rst_n <= 1'b1;
          restart_expectations();
          perf_start = -1;
          $display("reset for %0d cycles at cycle %0d", prog[i].data, cycle);
          u_axil.write(REG_IRQ_ENABLE, 32'h3, 4'hF);
        end
        5: write_descriptor(int'(prog[i].data));
        6: wait_room(prog[i].addr, int'(prog[i].data));
        7: reset_mark = int'(prog[i].data);
        8: hold_responses();
        9: release_responses(prog[i].addr, 0, 0);
        10: release_responses(prog[i].addr, 1, int'(prog[i].data));
        default: fail($sformatf("register program operation %0d unknown", prog[i].op));
      endcase
    end
  endtask

  // ==========================================================================
  // Reset in the middle of traffic
  // ==========================================================================
  // After the reset a doorbell is written in the first cycle the block is
  // out of reset. The ring size is zero then, so the doorbell must be
  // refused with ERR.DOORBELL. The whole program then runs again. After a
  // reset of one cycle an ID read is presented with the doorbell.
  task automatic reset_in_traffic();
    logic [31:0] v;
    int          beats, wr_at, ar_at;
    run_program(1);
    repeat (reset_at) @(posedge clk);
    $display("reset for %0d cycles at cycle %0d", reset_len, cycle);
    u_axil.abandon();
    rst_n <= 1'b0;
    repeat (reset_len) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (reset_len == 1) begin
      u_axil.write_and_read(REG_R0_TAIL, 32'h1, REG_ID, v, wr_at, ar_at);
      expect_true(wr_at == 1, $sformatf("doorbell after reset taken after %0d cycles, expected 1", wr_at));
      expect_true(v == ID_VALUE, $sformatf("ID read with the doorbell after reset returns %h", v));
      $display("doorbell and ID read after reset taken after %0d and %0d cycles", wr_at, ar_at);
    end else begin
      u_axil.write_now(REG_R0_TAIL, 32'h1);
      expect_true(u_axil.taken_cycles == 1,
                  $sformatf("doorbell after reset taken after %0d cycles (AW %0d, W %0d), expected 1",
                            u_axil.taken_cycles, u_axil.aw_cycles, u_axil.w_cycles));
    end
    u_axil.read(REG_ERR, v);
    expect_true(v == 32'h2, $sformatf("ERR reads %h after a doorbell on an empty ring, expected 2", v));
    u_axil.read(REG_ID, v);
    expect_true(v == ID_VALUE, $sformatf("ID reads %h", v));
    u_axil.read(REG_R0_HEAD, v);
    expect_true(v == 32'h0, $sformatf("R0_HEAD reads %h after reset", v));
    u_axil.write(REG_ERR, 32'h2, 4'hF);
    u_axil.read(REG_ERR, v);
    expect_true(v == 32'h0, $sformatf("ERR reads %h after clearing", v));
    restart_expectations();
    u_mem.load_file({vec_dir, "/top_mem.txt"}, beats);
    first_doorbell = -1;
    perf_start     = -1;
  endtask

  // ==========================================================================
  // Register file after reset
  // ==========================================================================
  // Reset values, an unlisted address, byte strobes, a write to an RO
  // register, refused doorbell and head writes, and a write and a read in
  // one cycle, all before the program starts.
  task automatic check_registers();
    logic [31:0] v;
    int          wr_at, ar_at;
    logic [11:0] addr [$];
    logic [31:0] want [$];
    addr = '{12'h000, 12'h004, 12'h008, 12'h00C, 12'h010, 12'h014, 12'h018, 12'h01C,
             12'h040, 12'h044, 12'h048, 12'h04C, 12'h050, 12'h054,
             12'h060, 12'h064, 12'h068, 12'h06C, 12'h070, 12'h074,
             12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h120, 12'h200, 12'hFFC};
    want = '{ID_VALUE, 0, 0, 0, 0, 0, 1, 0,
             0, 0, 0, 0, 0, 0,
             0, 0, 0, 0, 0, 0,
             0, 0, 0, 0, 0, 0, 0, 0};
    foreach (addr[i]) begin
      u_axil.read(addr[i], v);
      expect_true(v == want[i], $sformatf("register %h reads %h after reset, expected %h", addr[i], v, want[i]));
    end

    u_axil.read_pair(REG_ID, REG_IRQ_COUNT, 8, v, want[0]);
    expect_true(v == ID_VALUE && want[0] == 32'h1,
                $sformatf("ID and IRQ_COUNT read back to back return %h and %h", v, want[0]));

    u_axil.write(REG_IRQ_TIMER, 32'hA5C3_9610, 4'hF);
    u_axil.write(REG_IRQ_TIMER, 32'h0000_7700, 4'b0010);
    u_axil.read(REG_IRQ_TIMER, v);
    expect_true(v == 32'h00C3_7710, $sformatf("IRQ_TIMER reads %h after a strobed write, expected 00c37710", v));
    u_axil.write(REG_IRQ_TIMER, 32'h0, 4'hF);
    u_axil.write(12'h200, 32'hFFFF_FFFF, 4'hF);
    u_axil.read(12'h200, v);
    expect_true(v == 0, $sformatf("unlisted register 200 reads %h after a write", v));
    u_axil.write(REG_ID, 32'h0, 4'hF);
    u_axil.read(REG_ID, v);
    expect_true(v == ID_VALUE, $sformatf("ID reads %h after a write", v));
    u_axil.read(REG_MULTS, v);
    expect_true(v == 32'(MULTIPLIERS), $sformatf("MULTS reads %0d, expected %0d", v, MULTIPLIERS));

    // Refused doorbell and completion head
    u_axil.write(12'h048, 32'd4, 4'hF);
    u_axil.write(REG_R0_TAIL, 32'd4, 4'hF);
    u_axil.read(REG_R0_TAIL, v);
    expect_true(v == 0, $sformatf("R0_TAIL reads %0d after a doorbell not below R0_SIZE", v));
    u_axil.write(REG_C_SIZE, 32'd4, 4'hF);
    u_axil.write(REG_C_HEAD, 32'd4, 4'hF);
    u_axil.read(REG_C_HEAD, v);
    expect_true(v == 0, $sformatf("C_HEAD reads %0d after a write not below C_SIZE", v));
    u_axil.read(REG_ERR, v);
    expect_true(v == 32'h6, $sformatf("ERR reads %h, expected DOORBELL and CONFIG", v));
    u_axil.write(REG_IRQ_STATUS, 32'h2, 4'hF);
    u_axil.read(REG_IRQ_STATUS, v);
    expect_true(v == 32'h2, $sformatf("IRQ_STATUS reads %h while ERR is set, expected 2", v));
    u_axil.write(REG_ERR, 32'h6, 4'hF);
    u_axil.write(REG_IRQ_STATUS, 32'h2, 4'hF);
    u_axil.read(REG_IRQ_STATUS, v);
    expect_true(v == 32'h0, $sformatf("IRQ_STATUS reads %h after ERR was cleared", v));
    u_axil.write(12'h048, 32'd0, 4'hF);

    // Write taken in the cycle the read is accepted, the write first
    u_axil.write_and_read(REG_IRQ_TIMER, 32'h0012_3456, REG_IRQ_TIMER, v, wr_at, ar_at);
    if (wr_at == ar_at)
      expect_true(v == 32'h0012_3456, $sformatf("IRQ_TIMER read with its write in one cycle returns %h", v));
    else
      $display("registers: write taken at cycle %0d and read accepted at %0d, not together", wr_at, ar_at);
    u_axil.write(REG_IRQ_TIMER, 32'h0, 4'hF);

    // PERF_CLEAR reads zero
    u_axil.write(12'h004, 32'h4, 4'hF);
    u_axil.read(12'h004, v);
    expect_true(v == 32'h0, $sformatf("CTRL reads %h after PERF_CLEAR", v));
  endtask

  // ==========================================================================
  // Coalescing timer
  // ==========================================================================
  // With one entry unacknowledged and a threshold that is never reached, the
  // interrupt must follow the last C_HEAD write by IRQ_TIMER cycles. The
  // bounds allow for the register port's own latency.
  task automatic check_irq_timer();
    logic [31:0] tail;
    longint      written, rose;
    int          timer;
    if (cpl_size < 2 || cpl_written == 0) return;
    timer = 300 + int'($urandom % 200);
    u_axil.write(REG_IRQ_ENABLE, 32'h1, 4'hF);
    u_axil.write(REG_IRQ_COUNT, 32'hFFFF, 4'hF);
    u_axil.write(REG_IRQ_TIMER, 32'(timer), 4'hF);
    u_axil.read(REG_C_TAIL, tail);
    u_axil.write(REG_C_HEAD, 32'((int'(tail[15:0]) + cpl_size - 1) % cpl_size), 4'hF);
    u_axil.write(REG_IRQ_STATUS, 32'h1, 4'hF);
    written = cycle;
    rose    = -1;
    while (cycle - written < timer + 200) begin
      @(posedge clk);
      if (irq) begin
        rose = cycle;
        break;
      end
    end
    expect_true(rose >= 0 && rose - written >= timer - 24 && rose - written <= timer + 24,
                $sformatf("interrupt %0d cycles after the C_HEAD write with IRQ_TIMER %0d", rose - written, timer));
    u_axil.write(REG_IRQ_TIMER, 32'h0, 4'hF);
    u_axil.write(REG_IRQ_COUNT, 32'h1, 4'hF);
    u_axil.write(REG_C_HEAD, tail, 4'hF);
    u_axil.write(REG_IRQ_STATUS, 32'h1, 4'hF);
  endtask

  // ==========================================================================
  // Performance counters
  // ==========================================================================
  task automatic report_counters(input bit final_check);
    logic [63:0] cycles, abusy, bbusy, mbusy, idbusy;
    logic [31:0] tasks, mults;
    longint      read_at, busy_read_at;
    u_axil.read64(REG_CYCLES_LO, cycles);
    read_at = cycle;
    u_axil.read64(REG_ABUSY_LO, abusy);
    u_axil.read64(REG_BBUSY_LO, bbusy);
    u_axil.read64(REG_MBUSY_LO, mbusy);
    busy_read_at = cycle;
    u_axil.read(REG_TASKS, tasks);
    u_axil.read64(REG_IDBUSY_LO, idbusy);
    u_axil.read(REG_MULTS, mults);
    $display("counters: CYCLES %0d TASKS %0d MULTS %0d MBUSY %0d ABUSY %0d BBUSY %0d IDBUSY %0d",
             cycles, tasks, mults, mbusy, abusy, bbusy, idbusy);
    if (cycles != 0 && mults != 0)
      $display("counters: multiplier utilization %0d.%01d%%, lane utilization A %0d.%01d%% B %0d.%01d%%, read IDs %0d.%01d",
               1000 * mbusy / (mults * cycles) / 10, 1000 * mbusy / (mults * cycles) % 10,
               1000 * abusy / (32 * cycles) / 10, 1000 * abusy / (32 * cycles) % 10,
               1000 * bbusy / (32 * cycles) / 10, 1000 * bbusy / (32 * cycles) % 10,
               10 * idbusy / cycles / 10, 10 * idbusy / cycles % 10);
    if (final_check && perf_start >= 0)
      expect_true(cycles + 64'd64 > 64'(read_at - perf_start) && cycles < 64'(read_at - perf_start) + 64'd64,
                  $sformatf("CYCLES reads %0d, PERF_EN has been set for about %0d cycles", cycles, read_at - perf_start));

    // MBUSY against the lane counts: three real multipliers in every lane of
    // array A, one to three in a busy lane of array B, and at most 44 in the
    // mapper, the LDL unit and the demapper. The counters keep running while
    // they are read one after another, so MULTS per cycle of the reads is
    // allowed on the upper bound.
    if (final_check) begin
      expect_true(mbusy >= 3 * abusy + bbusy,
                  $sformatf("MBUSY reads %0d, below 3 ABUSY + BBUSY = %0d", mbusy, 3 * abusy + bbusy));
      expect_true(mbusy <= 3 * abusy + 3 * bbusy + 44 * cycles + 64'(MULTIPLIERS * (busy_read_at - read_at)),
                  $sformatf("MBUSY reads %0d, above 3 ABUSY + 3 BBUSY + 44 CYCLES = %0d", mbusy,
                            3 * abusy + 3 * bbusy + 44 * cycles));
    end
    if (final_check)
      expect_true(tasks == 32'(total_tasks_done()) || reset_at > 0 || cpl_fail_test || wr_fault_test,
                  $sformatf("TASKS reads %0d, completions report %0d", tasks, total_tasks_done()));

    // Slot targets, over the cycles from the first doorbell to the last completion
    if (final_check && slot_cycles > 0) begin
      longint run;
      run = last_completion - first_doorbell;
      $display("slot: %0d cycles (target %0d), multiplier utilization %0d.%01d%% (target %0d.%01d%%), array A idle %0d cycles",
               run, slot_cycles, 1000 * mbusy / (mults * run) / 10, 1000 * mbusy / (mults * run) % 10,
               slot_util / 10, slot_util % 10, run - abusy / 32);
      expect_true(run <= slot_cycles, $sformatf("slot took %0d cycles, target %0d", run, slot_cycles));
      expect_true(1000 * mbusy >= longint'(slot_util) * mults * run,
                  $sformatf("multiplier utilization over the slot below %0d.%01d%%", slot_util / 10, slot_util % 10));
    end

    // Slot figures without a target, reported only
    if (final_check && slot_cycles == 0 && slot_report) begin
      longint run;
      run = last_completion - first_doorbell;
      $display("slot: %0d cycles (no target), multiplier utilization %0d.%01d%%, lane utilization A %0d.%01d%% B %0d.%01d%%",
               run, 1000 * mbusy / (mults * run) / 10, 1000 * mbusy / (mults * run) % 10,
               1000 * abusy / (32 * run) / 10, 1000 * abusy / (32 * run) % 10,
               1000 * bbusy / (32 * run) / 10, 1000 * bbusy / (32 * run) % 10);
    end
  endtask

  // Every low-half read must load the holding register with the high half
  // of its own counter. A high half moves only after 2^32 counts, so the
  // test deposits a distinct value in each before reading. A carry that
  // lands between the deposit and the read may add one.
`ifndef THM_GATES
  task automatic check_counter_halves();
    logic [11:0] lo_addr [5];
    logic [31:0] lo, hi, base;
    lo_addr = '{REG_CYCLES_LO, REG_ABUSY_LO, REG_BBUSY_LO, REG_MBUSY_LO, REG_IDBUSY_LO};
    base    = 32'h0000_5A10;
    @(negedge clk);
    u_top.u_regs.cnt_hi_reg[0] = base;
    u_top.u_regs.cnt_hi_reg[1] = base + 32'd1;
    u_top.u_regs.cnt_hi_reg[2] = base + 32'd2;
    u_top.u_regs.cnt_hi_reg[3] = base + 32'd3;
    u_top.u_regs.cnt_hi_reg[4] = base + 32'd4;
    foreach (lo_addr[i]) begin
      u_axil.read(lo_addr[i], lo);
      u_axil.read(lo_addr[i] + 12'h4, hi);
      expect_true(hi == base + 32'(i) || hi == base + 32'(i) + 32'd1,
                  $sformatf("register %h reads %h after a read of %h, expected %h", lo_addr[i] + 12'h4, hi,
                            lo_addr[i], base + 32'(i)));
    end
  endtask
`endif

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    int          beats;
    logic [31:0] v, head, tail, count;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CASE=%s", test_case)) test_case = "single_qpsk";
    if (!$value$plusargs("VEC=%s", vec_dir)) vec_dir = {"build/top/", test_case};
    void'($urandom(seed));
    u_mem.set_seed(64'(seed));
    u_mem.set_error_data(0);

    // Memory and stall settings of the case
    latency   = 600;
    stall_pct = (test_case == "reference_slot") ? 2 : 0;
    reset_at  = 0;
    reset_len = 4;
    cpl_ring  = 0;
    void'($value$plusargs("LATENCY=%d", latency));
    void'($value$plusargs("SLOT_CYCLES=%d", slot_cycles));
    void'($value$plusargs("SLOT_UTIL=%d", slot_util));
    slot_report = $test$plusargs("SLOT_REPORT");
    void'($value$plusargs("STALL=%d", stall_pct));
    void'($value$plusargs("RESET_AT=%d", reset_at));
    void'($value$plusargs("RESET_LEN=%d", reset_len));
    void'($value$plusargs("CPL_RING=%d", cpl_ring));
    cpl_fail_test = $test$plusargs("CPL_FAIL");
    wr_fault_test = $test$plusargs("WR_FAULT");
    u_mem.set_read_latency(latency, 64);
    u_mem.set_stalls(stall_pct, (latency >= 600) ? 4 : 8);
    u_axil.set_delay(stall_pct > 0 ? 4 : 1);
    random_setup();
    $display("case %s seed %0d: latency %0d, stalls %0d%%, reset at %0d, completion ring %0d, failed completion %0d, write fault %0d",
             test_case, seed, latency, stall_pct, reset_at, cpl_ring, cpl_fail_test, wr_fault_test);

    passed          = 0;
    failed          = 0;
    shown           = 0;
    cycle           = 0;
    cpl_base        = '0;
    ring_base       = '{default: '0};
    ring_size       = '{default: 0};
    cpl_size        = 0;
    cpl_written     = 0;
    cpl_acked       = 0;
    cpl_failures    = 0;
    irq_events      = 0;
    first_doorbell  = -1;
    perf_start      = -1;
    last_completion = 0;

    // Vectors
    u_mem.load_file({vec_dir, "/top_mem.txt"}, beats);
    load_program({vec_dir, "/top_regs.txt"});
    load_expected({vec_dir, "/top_exp.txt"});
    load_faults(1);
    errors_setup();
    if (wr_fault_test) add_write_fault();
    $display("vectors: %0d memory beats, %0d register operations, %0d jobs, %0d tasks, %0d write beats",
             beats, prog.size(), jobs.size(), tasks.size(), beats_exp.size());
    if ($test$plusargs("PREC_FILES")) begin
      prec_check_files();
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1, "tb_top: %0d checks failed", failed);
      $finish;
    end

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    check_registers();
    if (test_case == "reg_rules") reg_rules();
    if (reset_at > 0) reset_in_traffic();
    run_program(0);

    repeat (200) @(posedge clk);
    check_all_matched();
    random_final();
    errors_final();
    prec_final();
    if (cpl_fail_test) expect_true(cpl_failures >= 1, "no completion write failed");
    if (cpl_written > 0) begin
      u_axil.read(REG_IRQ_STATUS, v);
      u_axil.read(REG_C_HEAD, head);
      u_axil.read(REG_C_TAIL, tail);
      u_axil.read(REG_IRQ_COUNT, count);
      expect_true(irq_events > 0 || irq,
                  $sformatf("no interrupt for any completion (IRQ_STATUS %h, IRQ_COUNT %0d, C_HEAD %0d, C_TAIL %0d)",
                            v, count, head, tail));
    end
`ifndef THM_GATES
    u_top.u_thm_top_chk.check_done();
`endif
    check_irq_timer();
    if (first_doorbell >= 0)
      $display("run: %0d cycles from the first doorbell to the last completion write",
               last_completion - first_doorbell);
    report_counters(1);

    // A netlist has neither the bound checkers nor the counter registers by
    // their RTL names
`ifdef THM_GATES
    failed += u_mem.errors + u_axil.errors;
`else
    check_counter_halves();
    failed += u_mem.errors + u_axil.errors + u_top.u_thm_top_chk.errors;
`endif
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_top: %0d checks failed", failed);
    $finish;
  end

  // Cycle watchdog
  initial begin
    longint      limit;
    logic [31:0] status, tasks, head, tail, err;
    if (!$value$plusargs("TIMEOUT=%d", limit)) limit = 64'd1000000;
    wait (cycle >= limit);
    $display("watchdog: %0d completions written, %0d failed, ring 0 at job %0d of %0d, ring 1 at job %0d of %0d",
             cpl_written, cpl_failures, ring_next[0], ring_jobs[0].size(), ring_next[1], ring_jobs[1].size());
`ifndef THM_GATES
    $display("watchdog: checker saw %0d descriptors read and %0d jobs completed", u_top.u_thm_top_chk.fetched,
             u_top.u_thm_top_chk.completed);
`endif
    u_axil.read(REG_STATUS, status);
    u_axil.read(REG_TASKS, tasks);
    u_axil.read(REG_R0_HEAD, head);
    u_axil.read(REG_C_TAIL, tail);
    u_axil.read(REG_ERR, err);
    $display("watchdog: STATUS %h TASKS %0d R0_HEAD %0d C_TAIL %0d ERR %h", status, tasks, head, tail, err);
    $display("watchdog: memory holds %0d reads and %0d write bursts, RVALID %0d RREADY %0d ARVALID %0d AWVALID %0d WVALID %0d",
             u_mem.reads_open, u_mem.aw_q.size(), m_axi_rvalid, m_axi_rready, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_top: watchdog expired after %0d cycles", limit);
  end

endmodule
