// ============================================================================
// thm_top_chk.sv : job completion and write bounds invariants
// ============================================================================
`timescale 1ns/1ps
`include "thm_defs.vh"

module thm_top_chk (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic [`THM_AXIL_AW-1:0]    s_axil_awaddr,
  input  logic                       s_axil_awvalid,
  input  logic                       s_axil_awready,
  input  logic [`THM_AXIL_DW-1:0]    s_axil_wdata,
  input  logic [`THM_AXIL_SW-1:0]    s_axil_wstrb,
  input  logic                       s_axil_wvalid,
  input  logic                       s_axil_wready,
  input  logic [`THM_AXI_RESPW-1:0]  s_axil_bresp,
  input  logic                       s_axil_bvalid,
  input  logic                       s_axil_bready,
  input  logic                       s_axil_arready,
  input  logic [`THM_AXIL_DW-1:0]    s_axil_rdata,
  input  logic [`THM_AXI_RESPW-1:0]  s_axil_rresp,
  input  logic                       s_axil_rvalid,
  input  logic                       s_axil_rready,
  input  logic [`THM_IDW-1:0]        m_axi_awid,
  input  logic [`THM_AW-1:0]         m_axi_awaddr,
  input  logic [`THM_AXI_LENW-1:0]   m_axi_awlen,
  input  logic [`THM_AXI_SIZEW-1:0]  m_axi_awsize,
  input  logic [`THM_AXI_BURSTW-1:0] m_axi_awburst,
  input  logic [`THM_AXI_CACHEW-1:0] m_axi_awcache,
  input  logic [`THM_AXI_PROTW-1:0]  m_axi_awprot,
  input  logic                       m_axi_awvalid,
  input  logic                       m_axi_awready,
  input  logic [`THM_DW-1:0]         m_axi_wdata,
  input  logic [`THM_SW-1:0]         m_axi_wstrb,
  input  logic                       m_axi_wlast,
  input  logic                       m_axi_wvalid,
  input  logic                       m_axi_wready,
  input  logic [`THM_AXI_RESPW-1:0]  m_axi_bresp,
  input  logic                       m_axi_bvalid,
  input  logic                       m_axi_bready,
  input  logic [`THM_IDW-1:0]        m_axi_arid,
  input  logic [`THM_AW-1:0]         m_axi_araddr,
  input  logic [`THM_AXI_LENW-1:0]   m_axi_arlen,
  input  logic [`THM_AXI_SIZEW-1:0]  m_axi_arsize,
  input  logic [`THM_AXI_BURSTW-1:0] m_axi_arburst,
  input  logic [`THM_AXI_CACHEW-1:0] m_axi_arcache,
  input  logic [`THM_AXI_PROTW-1:0]  m_axi_arprot,
  input  logic                       m_axi_arvalid,
  input  logic                       m_axi_arready,
  input  logic [`THM_IDW-1:0]        m_axi_rid,
  input  logic [`THM_DW-1:0]         m_axi_rdata,
  input  logic [`THM_AXI_RESPW-1:0]  m_axi_rresp,
  input  logic                       m_axi_rlast,
  input  logic                       m_axi_rvalid,
  input  logic                       m_axi_rready
);

  // Properties resume one edge after reset, so that none samples across the
  // edge of a reset of one cycle
  logic rst_n_q;
  wire  in_reset = !rst_n || !rst_n_q;

  always @(posedge clk) rst_n_q <= rst_n;

  // ==========================================================================
  // State
  // ==========================================================================
  localparam int ST_ABORTED = 1;

  typedef struct packed {
    logic [39:0] base;
    logic [39:0] size;
  } region_t;

  // One job per ring and descriptor index, from its descriptor read to its
  // completion entry. Buffers 0 to 5 are Y, CHAN, MF, PRIOR, LLR and STAT.
  typedef struct {
    bit          fetched;
    bit          pass;
    bit          fetch_err;
    region_t     buffers [6];
  } job_t;

  typedef struct packed {
    logic [39:0] addr;
    logic        cpl;
  } wburst_t;

  logic [39:0]   ring_base  [2];
  logic [15:0]   ring_size  [2];
  logic [39:0]   cpl_base;
  logic [15:0]   cpl_size;

  job_t          jobs       [int];
  logic [511:0]  desc_lo    [int];
  bit            desc_half  [int];
  bit            desc_bad   [int];

  logic [39:0]   rd_addr    [32];
  bit            rd_open    [32];
  int            rd_beat    [32];

  wburst_t       aw_q       [$];
  wburst_t       b_q        [$];
  logic [511:0]  entry_q    [$];
  int            w_beat;

  logic [11:0]   axil_aw_q  [$];
  logic [35:0]   axil_w_q   [$];

  int            errors;
  int            completed;
  int            fetched;

  initial begin
    errors    = 0;
    completed = 0;
    fetched   = 0;
    clear_state();
  end

  function automatic int key(input int ring, input int index);
    return ring * 65536 + index;
  endfunction

  task automatic violation(input string what);
    errors++;
    $error("thm_top_chk: %s", what);
  endtask

  task automatic clear_state();
    jobs.delete();
    desc_lo.delete();
    desc_half.delete();
    desc_bad.delete();
    for (int i = 0; i < 32; i++) begin
      rd_open[i] = 0;
      rd_beat[i] = 0;
    end
    aw_q.delete();
    b_q.delete();
    entry_q.delete();
    axil_aw_q.delete();
    axil_w_q.delete();
    w_beat       = 0;
    ring_base[0] = '0;
    ring_base[1] = '0;
    ring_size[0] = '0;
    ring_size[1] = '0;
    cpl_base     = '0;
    cpl_size     = '0;
  endtask

  function automatic int running_of(input int ring);
    int n;
    n = 0;
    foreach (jobs[k]) if (k / 65536 == ring) n++;
    return n;
  endfunction

  // ==========================================================================
  // Register writes
  // ==========================================================================
  // Ring and completion registers are followed as software writes them. A
  // write while the checker holds a job of the ring is ignored, as the
  // block ignores it while the ring is active.
  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data, input logic [3:0] strb);
    logic [31:0] v;
    v = old;
    for (int b = 0; b < 4; b++) if (strb[b]) v[8*b +: 8] = data[8*b +: 8];
    return v;
  endfunction

  task automatic register_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb);
    int ring;
    case (addr)
      12'h040, 12'h044, 12'h048, 12'h060, 12'h064, 12'h068: begin
        ring = (addr >= 12'h060) ? 1 : 0;
        if (running_of(ring) == 0) begin
          case (addr[3:0])
            4'h0: ring_base[ring][31:0]  = merge(ring_base[ring][31:0], data, strb) & 32'hFFFF_FF80;
            4'h4: ring_base[ring][39:32] = 8'(merge({24'd0, ring_base[ring][39:32]}, data, strb));
            default: ring_size[ring]     = 16'(merge({16'd0, ring_size[ring]}, data, strb));
          endcase
        end
      end
      12'h080, 12'h084, 12'h088: begin
        if (running_of(0) == 0 && running_of(1) == 0) begin
          case (addr)
            12'h080: cpl_base[31:0]  = merge(cpl_base[31:0], data, strb) & 32'hFFFF_FFC0;
            12'h084: cpl_base[39:32] = 8'(merge({24'd0, cpl_base[39:32]}, data, strb));
            default: cpl_size        = 16'(merge({16'd0, cpl_size}, data, strb));
          endcase
        end
      end
      default: ;
    endcase
  endtask

  // ==========================================================================
  // Descriptor reads
  // ==========================================================================
  task automatic descriptor_beat(input logic [39:0] addr, input logic [511:0] data, input logic [1:0] resp);
    int           ring, index, k;
    logic [39:0]  offset;
    logic [1023:0] desc;
    job_t         job;
    ring = -1;
    for (int r = 0; r < 2; r++)
      if (ring_size[r] != 0 && addr >= ring_base[r] && addr < ring_base[r] + 40'(128 * int'(ring_size[r])))
        ring = r;
    if (ring < 0) return;
    offset = addr - ring_base[ring];
    index  = int'(offset >> 7);
    k      = key(ring, index);

    if (!offset[6]) begin
      desc_lo[k]   = data;
      desc_half[k] = 1;
      desc_bad[k]  = (resp != 2'b00);
      return;
    end
    if (!desc_half.exists(k) || !desc_half[k]) begin
      violation($sformatf("ring %0d descriptor %0d: second beat read without the first", ring, index));
      return;
    end
    desc_half[k] = 0;
    if (jobs.exists(k))
      violation($sformatf("ring %0d descriptor %0d read again before its completion", ring, index));

    desc = {data, desc_lo[k]};
    job.fetched   = 1;
    job.fetch_err = desc_bad[k] || resp != 2'b00;
    job.pass      = desc[32];
    for (int b = 0; b < 6; b++) begin
      job.buffers[b].base = {desc[32*(13 + 3*b) +: 8], desc[32*(12 + 3*b) +: 32]};
      job.buffers[b].size = 40'(desc[32*(14 + 3*b) +: 32]);
    end
    jobs[k] = job;
    fetched++;
  endtask

  // ==========================================================================
  // Write bounds
  // ==========================================================================
  // A first-pass job may write MF, LLR and STAT, a feedback job LLR and STAT.
  function automatic bit byte_allowed(input logic [39:0] a);
    if (cpl_size != 0 && a >= cpl_base && a < cpl_base + 40'(64 * int'(cpl_size))) return 1;
    foreach (jobs[k]) begin
      if (jobs[k].fetch_err) continue;
      for (int b = 2; b < 6; b++) begin
        if (b == 3) continue;
        if (b == 2 && jobs[k].pass) continue;
        if (a >= jobs[k].buffers[b].base && a < jobs[k].buffers[b].base + jobs[k].buffers[b].size) return 1;
      end
    end
    return 0;
  endfunction

  function automatic bit in_cpl_ring(input logic [39:0] a);
    return cpl_size != 0 && a >= cpl_base && a < cpl_base + 40'(64 * int'(cpl_size));
  endfunction

  task automatic check_write_beat(input logic [39:0] addr, input logic [63:0] strb);
    for (int b = 0; b < 64; b++)
      if (strb[b] && !byte_allowed(addr + 40'(b))) begin
        violation($sformatf("write of byte %h is outside the buffers of every running job", addr + 40'(b)));
        break;
      end
  endtask

  // ==========================================================================
  // Completions
  // ==========================================================================
  task automatic completion(input logic [511:0] entry);
    int ring, index, k;
    ring  = int'(entry[48]);
    index = int'(entry[47:32]);
    k     = key(ring, index);
    if (jobs.exists(k)) begin
      jobs.delete(k);
      completed++;
    end else if (int'(entry[58:56]) == ST_ABORTED && entry[79:64] == 16'd0) begin
      completed++;
    end else begin
      violation($sformatf("completion for ring %0d descriptor %0d, which is not running", ring, index));
    end
  endtask

  // Every job read since reset must have completed by now.
  task automatic check_done();
    foreach (jobs[k])
      violation($sformatf("ring %0d descriptor %0d has no completion", k / 65536, k % 65536));
  endtask

  // ==========================================================================
  // Monitor
  // ==========================================================================
  always @(posedge clk) begin
    logic [39:0] a;
    wburst_t     wb;
    logic [11:0] ra;
    logic [35:0] rw;

    if (!rst_n) begin
      clear_state();
    end else begin

      // Register writes, AW and W paired in order
      if (s_axil_awvalid && s_axil_awready) axil_aw_q.push_back(s_axil_awaddr);
      if (s_axil_wvalid && s_axil_wready)   axil_w_q.push_back({s_axil_wstrb, s_axil_wdata});
      while (axil_aw_q.size() != 0 && axil_w_q.size() != 0) begin
        ra = axil_aw_q.pop_front();
        rw = axil_w_q.pop_front();
        register_write(ra, rw[31:0], rw[35:32]);
      end

      // Reads
      if (m_axi_arvalid && m_axi_arready) begin
        if (rd_open[m_axi_arid])
          violation($sformatf("ARID %0d issued while in use", m_axi_arid));
        rd_open[m_axi_arid] = 1;
        rd_addr[m_axi_arid] = m_axi_araddr;
        rd_beat[m_axi_arid] = 0;
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (!rd_open[m_axi_rid]) begin
          violation($sformatf("R beat on ID %0d with no read outstanding", m_axi_rid));
        end else begin
          a = rd_addr[m_axi_rid] + 40'(64 * rd_beat[m_axi_rid]);
          descriptor_beat(a, m_axi_rdata, m_axi_rresp);
          rd_beat[m_axi_rid]++;
          if (m_axi_rlast) rd_open[m_axi_rid] = 0;
        end
      end

      // Writes
      if (m_axi_awvalid && m_axi_awready) begin
        wb.addr = m_axi_awaddr;
        wb.cpl  = in_cpl_ring(m_axi_awaddr);
        aw_q.push_back(wb);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (aw_q.size() == 0) begin
          violation("W beat before its AW");
        end else begin
          a = aw_q[0].addr + 40'(64 * w_beat);
          check_write_beat(a, m_axi_wstrb);
          if (aw_q[0].cpl) entry_q.push_back(m_axi_wdata);
          if (m_axi_wlast) begin
            b_q.push_back(aw_q.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (b_q.size() == 0) begin
          violation("write response with no burst outstanding");
        end else begin
          wb = b_q.pop_front();
          if (wb.cpl) begin
            if (m_axi_bresp == 2'b00) completion(entry_q[0]);
            void'(entry_q.pop_front());
          end
        end
      end
    end
  end

  // ==========================================================================
  // Port rules
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n && m_axi_awvalid) begin
      if (m_axi_awid != 5'd0 || m_axi_awsize != 3'd6 || m_axi_awburst != 2'b01 ||
          m_axi_awcache != 4'b0011 || m_axi_awprot != 3'b000 || m_axi_awlen > 8'd15)
        violation($sformatf("AW fields id %0d size %0d burst %0d cache %b prot %b len %0d", m_axi_awid,
                            m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot, m_axi_awlen));
    end
    if (rst_n && m_axi_arvalid) begin
      if (m_axi_arsize != 3'd6 || m_axi_arburst != 2'b01 || m_axi_arcache != 4'b0011 ||
          m_axi_arprot != 3'b000 || m_axi_arlen > 8'd15)
        violation($sformatf("AR fields size %0d burst %0d cache %b prot %b len %0d", m_axi_arsize,
                            m_axi_arburst, m_axi_arcache, m_axi_arprot, m_axi_arlen));
    end
  end

  // Port handshakes are gated by rst_n itself, so they are low in every
  // cycle of reset
  property p_quiet_in_reset;
    @(posedge clk) !rst_n |->
      !(m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_bready || m_axi_rready ||
        s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid);
  endproperty
  a_quiet_in_reset: assert property (p_quiet_in_reset)
    else violation("valid or ready high during reset");

  // Register port responses held until taken
  property p_b_held;
    @(posedge clk) disable iff (in_reset)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp);
  endproperty
  a_b_held: assert property (p_b_held) else violation("register B response dropped or changed before BREADY");

  property p_r_held;
    @(posedge clk) disable iff (in_reset)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable({s_axil_rdata, s_axil_rresp});
  endproperty
  a_r_held: assert property (p_r_held) else violation("register R response dropped or changed before RREADY");

  property p_aw_held;
    @(posedge clk) disable iff (in_reset)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable({m_axi_awaddr, m_axi_awlen});
  endproperty
  a_aw_held: assert property (p_aw_held) else violation("AW dropped or changed before AWREADY");

  property p_w_held;
    @(posedge clk) disable iff (in_reset)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast});
  endproperty
  a_w_held: assert property (p_w_held) else violation("W dropped or changed before WREADY");

  property p_ar_held;
    @(posedge clk) disable iff (in_reset)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable({m_axi_arid, m_axi_araddr, m_axi_arlen});
  endproperty
  a_ar_held: assert property (p_ar_held) else violation("AR dropped or changed before ARREADY");

endmodule

bind thm_top thm_top_chk u_thm_top_chk (.*);
