// ============================================================================
// thm_axi_mem.sv : AXI4 memory model with stalls and errors
// ============================================================================
`timescale 1ns/1ps

module thm_axi_mem #(
  parameter int          MAX_BEATS    = 16,     // longest burst the manager may issue
  parameter int          MAX_IDS      = 32,     // reads the manager may have outstanding
  parameter int          READ_DEPTH   = 64,     // reads the model accepts at once
  parameter int          WRITE_DEPTH  = 8,      // write bursts the model accepts at once
  parameter int          RD_LATENCY   = 40,     // AR accept to first R beat, cycles
  parameter int          RD_JITTER    = 24,     // extra latency per burst, 0 to this
  parameter int          WR_LATENCY   = 6,      // last W beat to B, cycles
  parameter int          STALL_PCT    = 0,      // chance in percent that a stall starts
  parameter int          STALL_MAX    = 6,      // longest stall, cycles
  parameter bit          INTERLEAVE   = 1,      // R beats of different IDs interleave
  parameter bit          UNIQUE_ARID  = 1,      // an ARID may not be reused while in use
  parameter bit          RECORD       = 1,      // keep a record of every write beat
  parameter logic [63:0] SEED         = 64'h9e37_79b9_7f4a_7c15
) (
  input  logic           clk,
  input  logic           rst_n,

  input  logic [4:0]     s_axi_awid,
  input  logic [39:0]    s_axi_awaddr,
  input  logic [7:0]     s_axi_awlen,
  input  logic [2:0]     s_axi_awsize,
  input  logic [1:0]     s_axi_awburst,
  input  logic           s_axi_awvalid,
  output logic           s_axi_awready,
  input  logic [511:0]   s_axi_wdata,
  input  logic [63:0]    s_axi_wstrb,
  input  logic           s_axi_wlast,
  input  logic           s_axi_wvalid,
  output logic           s_axi_wready,
  output logic [4:0]     s_axi_bid,
  output logic [1:0]     s_axi_bresp,
  output logic           s_axi_bvalid,
  input  logic           s_axi_bready,
  input  logic [4:0]     s_axi_arid,
  input  logic [39:0]    s_axi_araddr,
  input  logic [7:0]     s_axi_arlen,
  input  logic [2:0]     s_axi_arsize,
  input  logic [1:0]     s_axi_arburst,
  input  logic           s_axi_arvalid,
  output logic           s_axi_arready,
  output logic [4:0]     s_axi_rid,
  output logic [511:0]   s_axi_rdata,
  output logic [1:0]     s_axi_rresp,
  output logic           s_axi_rlast,
  output logic           s_axi_rvalid,
  input  logic           s_axi_rready
);

  // ==========================================================================
  // Types and state
  // ==========================================================================
  localparam logic [1:0] OKAY   = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  localparam int CH_AR = 0;
  localparam int CH_R  = 1;
  localparam int CH_AW = 2;
  localparam int CH_W  = 3;
  localparam int CH_B  = 4;

  typedef struct packed {
    logic [39:0] addr;
    logic [7:0]  len;
    logic [7:0]  beat;
    logic [63:0] due;
    logic [15:0] err;
  } read_burst_t;

  typedef struct packed {
    logic [4:0]  id;
    logic [39:0] addr;
    logic [7:0]  len;
    logic [7:0]  beat;
    logic        err;
  } write_burst_t;

  typedef struct packed {
    logic [4:0]  id;
    logic [1:0]  resp;
    logic [63:0] due;
  } write_resp_t;

  typedef struct packed {
    logic [39:0]  addr;
    logic [63:0]  strb;
    logic [511:0] data;
    logic [63:0]  cycle;
    logic [1:0]   resp;
  } write_record_t;

  typedef struct packed {
    logic [39:0] lo;
    logic [39:0] hi;
  } range_t;

  logic [511:0]    mem [logic [33:0]];
  logic [63:0]     touched [logic [33:0]];

  read_burst_t     read_q  [32][$];
  write_burst_t    aw_q    [$];
  write_resp_t     b_q     [$];
  write_record_t   wr_log  [$];
  range_t          rd_err  [$];
  range_t          wr_err  [$];
  bit              counted_later [logic [33:0]];
  int              counted_reads [logic [33:0]];

  // Run-time settings, loaded from the parameters
  int              rd_latency  = RD_LATENCY;
  int              rd_jitter   = RD_JITTER;
  int              wr_latency  = WR_LATENCY;
  int              stall_pct [5] = '{default: STALL_PCT};
  int              stall_max   = STALL_MAX;
  bit              interleave  = INTERLEAVE;
  bit              background  = 0;
  bit              b_hold      = 0;
  bit              err_random  = 1;
  logic [63:0]     rng_state   = SEED;

  int              stall_left [5] = '{default: 0};
  longint          cycle      = 0;
  int              reads_open = 0;
  int              r_current  = -1;
  int              errors     = 0;

  // Statistics
  longint          id_cycles  = 0;
  longint          id_sum     = 0;
  int              id_peak    = 0;
  longint          rd_bursts  [1:16] = '{default: 0};
  longint          wr_bursts  [1:16] = '{default: 0};
  longint          rd_beats   = 0;
  longint          wr_beats   = 0;

  // Handshake stability
  logic            ar_wait, aw_wait, w_wait;
  logic [57:0]     ar_hold, aw_hold;
  logic [576:0]    w_hold;

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  // A private xorshift generator keeps the traffic of one seed the same in
  // every simulator.
  function automatic int unsigned rand32();
    logic [63:0] x;
    x = rng_state;
    x = x ^ (x << 13);
    x = x ^ (x >> 7);
    x = x ^ (x << 17);
    rng_state = x;
    return x[63:32];
  endfunction

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(rand32() % (hi - lo + 1));
  endfunction

  function automatic logic [511:0] rand_beat();
    logic [511:0] v;
    for (int k = 0; k < 16; k++) v[32*k +: 32] = rand32();
    return v;
  endfunction

  // ==========================================================================
  // Settings
  // ==========================================================================
  task automatic set_seed(input longint unsigned value);
    rng_state = (value == 0) ? SEED : value ^ SEED;
  endtask

  task automatic set_read_latency(input int latency, input int jitter);
    rd_latency = latency;
    rd_jitter  = jitter;
  endtask

  task automatic set_write_latency(input int latency);
    wr_latency = latency;
  endtask

  task automatic set_stalls(input int pct, input int max_cycles);
    for (int c = 0; c < 5; c++) stall_pct[c] = pct;
    stall_max = max_cycles;
  endtask

  task automatic set_channel_stall(input int channel, input int pct);
    stall_pct[channel] = pct;
  endtask

  // Write responses wait while held, and those due go out one a cycle
  // once released.
  task automatic hold_responses(input bit on);
    b_hold = on;
  endtask

  task automatic set_interleave(input bit on);
    interleave = on;
  endtask

  // ==========================================================================
  // Error injection
  // ==========================================================================
  // Ranges are [lo, hi). A read beat inside one returns SLVERR. A write
  // burst touching one returns SLVERR and leaves memory alone.
  task automatic add_read_error(input logic [39:0] lo, input logic [39:0] hi);
    range_t r;
    r.lo = lo;
    r.hi = hi;
    rd_err.push_back(r);
  endtask

  task automatic add_write_error(input logic [39:0] lo, input logic [39:0] hi);
    range_t r;
    r.lo = lo;
    r.hi = hi;
    wr_err.push_back(r);
  endtask

  // A counted fault fails the first read of a beat only, or every read
  // after the first. Reads are counted when their AR is accepted.
  task automatic add_counted_error(input logic [39:0] addr, input bit later);
    counted_later[addr[39:6]] = later;
    counted_reads[addr[39:6]] = 0;
  endtask

  task automatic remove_read_error(input logic [39:0] lo, input logic [39:0] hi);
    for (int i = rd_err.size() - 1; i >= 0; i--)
      if (rd_err[i].lo >= lo && rd_err[i].hi <= hi) rd_err.delete(i);
  endtask

  task automatic remove_write_error(input logic [39:0] lo, input logic [39:0] hi);
    for (int i = wr_err.size() - 1; i >= 0; i--)
      if (wr_err[i].lo >= lo && wr_err[i].hi <= hi) wr_err.delete(i);
  endtask

  function automatic logic [15:0] counted_mask(input logic [39:0] addr, input logic [7:0] len);
    logic [33:0] b;
    counted_mask = '0;
    for (int k = 0; k <= int'(len) && k < 16; k++) begin
      b = addr[39:6] + 34'(k);
      if (!counted_later.exists(b)) continue;
      counted_reads[b]++;
      counted_mask[k] = counted_later[b] ? (counted_reads[b] > 1) : (counted_reads[b] == 1);
    end
  endfunction

  // Failed read beats carry random data by default, or zero.
  task automatic set_error_data(input bit random);
    err_random = random;
  endtask

  task automatic clear_errors();
    rd_err.delete();
    wr_err.delete();
    counted_later.delete();
    counted_reads.delete();
  endtask

  function automatic bit in_ranges(input logic [39:0] lo, input logic [39:0] hi, input bit is_read);
    if (is_read) begin
      foreach (rd_err[i]) if (lo < rd_err[i].hi && hi > rd_err[i].lo) return 1;
    end else begin
      foreach (wr_err[i]) if (lo < wr_err[i].hi && hi > wr_err[i].lo) return 1;
    end
    return 0;
  endfunction

  // ==========================================================================
  // Backdoor access
  // ==========================================================================
  // Unwritten memory reads as zero, or with the background pattern set as
  // a word that names its own address.
  task automatic set_background(input bit on);
    background = on;
  endtask

  function automatic logic [511:0] peek_beat(input logic [39:0] addr);
    logic [33:0]  key;
    logic [511:0] v;
    key = addr[39:6];
    if (mem.exists(key)) return mem[key];
    v = '0;
    if (background)
      for (int k = 0; k < 16; k++) v[32*k +: 32] = {key[25:0], 4'(k), 2'b01} ^ {8'h5a, key[33:26], 16'h0};
    return v;
  endfunction

  task automatic poke_beat(input logic [39:0] addr, input logic [511:0] data, input logic [63:0] strb);
    logic [33:0]  key;
    logic [511:0] v;
    key = addr[39:6];
    v   = peek_beat(addr);
    for (int b = 0; b < 64; b++) if (strb[b]) v[8*b +: 8] = data[8*b +: 8];
    mem[key] = v;
  endtask

  // Whether the manager has written the byte since the model started
  function automatic bit written(input logic [39:0] addr);
    return touched.exists(addr[39:6]) && touched[addr[39:6]][addr[5:0]];
  endfunction

  function automatic logic [7:0] peek8(input logic [39:0] addr);
    logic [511:0] v;
    v = peek_beat(addr);
    return v[8*addr[5:0] +: 8];
  endfunction

  task automatic poke8(input logic [39:0] addr, input logic [7:0] value);
    logic [511:0] v;
    logic [63:0]  s;
    v = '0;
    s = '0;
    v[8*addr[5:0] +: 8] = value;
    s[addr[5:0]] = 1'b1;
    poke_beat({addr[39:6], 6'd0}, v, s);
  endtask

  function automatic logic [31:0] peek32(input logic [39:0] addr);
    return {peek8(addr + 3), peek8(addr + 2), peek8(addr + 1), peek8(addr)};
  endfunction

  task automatic poke32(input logic [39:0] addr, input logic [31:0] value);
    for (int b = 0; b < 4; b++) poke8(addr + 40'(b), value[8*b +: 8]);
  endtask

  task automatic fill(input logic [39:0] addr, input int bytes, input logic [7:0] value);
    for (int b = 0; b < bytes; b++) poke8(addr + 40'(b), value);
  endtask

  task automatic clear_memory();
    mem.delete();
  endtask

  // ==========================================================================
  // Memory files
  // ==========================================================================
  // The header holds the number of lines, and each line is "addr beat", a
  // 64-byte aligned address and the beat with byte i in bits 8i + 7 to 8i.
  task automatic load_file(input string path, output int beats);
    int           fd, count;
    logic [63:0]  addr;
    logic [511:0] data;

    beats = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      errors++;
      $error("axi memory: %s cannot be opened", path);
      return;
    end
    if ($fscanf(fd, "%h", count) != 1) count = 0;
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h %h", addr, data) != 2) begin
        errors++;
        $error("axi memory: %s ends after %0d of %0d beats", path, i, count);
        break;
      end
      mem[addr[39:6]] = data;
      beats++;
    end
    $fclose(fd);
  endtask

  // Writes the beats of [addr, addr + bytes) in the same format.
  task automatic dump_file(input string path, input logic [39:0] addr, input int bytes);
    int          fd;
    logic [39:0] first, a;
    int          count;
    first = {addr[39:6], 6'd0};
    count = int'((addr + 40'(bytes) + 63 - first) >> 6);
    fd = $fopen(path, "w");
    if (fd == 0) begin
      errors++;
      $error("axi memory: %s cannot be written", path);
      return;
    end
    $fwrite(fd, "%08h\n", count);
    for (int i = 0; i < count; i++) begin
      a = first + 40'(64 * i);
      $fwrite(fd, "%010h %0128h\n", a, peek_beat(a));
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Write record
  // ==========================================================================
  function automatic int log_size();
    return wr_log.size();
  endfunction

  task automatic log_get(input int index, output logic [39:0] addr, output logic [63:0] strb,
                         output logic [511:0] data, output longint at, output logic [1:0] resp);
    addr = wr_log[index].addr;
    strb = wr_log[index].strb;
    data = wr_log[index].data;
    at   = wr_log[index].cycle;
    resp = wr_log[index].resp;
  endtask

  task automatic clear_log();
    wr_log.delete();
  endtask

  // ==========================================================================
  // Statistics
  // ==========================================================================
  task automatic clear_stats();
    id_cycles = 0;
    id_sum    = 0;
    id_peak   = 0;
    rd_beats  = 0;
    wr_beats  = 0;
    for (int k = 1; k <= 16; k++) begin
      rd_bursts[k] = 0;
      wr_bursts[k] = 0;
    end
  endtask

  task automatic report_stats(input string title);
    longint rd_total, wr_total;
    rd_total = 0;
    wr_total = 0;
    for (int k = 1; k <= 16; k++) begin
      rd_total += rd_bursts[k];
      wr_total += wr_bursts[k];
    end
    $display("%s: %0d cycles, read IDs in use %0d.%02d on average, %0d at most", title, id_cycles,
             (id_cycles > 0) ? id_sum / id_cycles : 0,
             (id_cycles > 0) ? (100 * id_sum / id_cycles) % 100 : 0, id_peak);
    $display("%s: %0d read bursts of %0d beats, %0d write bursts of %0d beats", title,
             rd_total, rd_beats, wr_total, wr_beats);
    $display("%s: beats  read bursts  write bursts", title);
    for (int k = 1; k <= 16; k++)
      if (rd_bursts[k] != 0 || wr_bursts[k] != 0)
        $display("%s: %5d  %11d  %12d", title, k, rd_bursts[k], wr_bursts[k]);
  endtask

  // ==========================================================================
  // Checks
  // ==========================================================================
  task automatic violation(input string what);
    errors++;
    $error("axi memory: %s at cycle %0d", what, cycle);
  endtask

  task automatic check_burst(input string ch, input logic [39:0] addr, input logic [7:0] len,
                             input logic [2:0] size, input logic [1:0] burst);
    if (int'(len) + 1 > MAX_BEATS) violation($sformatf("%s burst of %0d beats at %h", ch, len + 1, addr));
    if (size != 3'd6)              violation($sformatf("%s size %0d at %h", ch, size, addr));
    if (burst != 2'b01)            violation($sformatf("%s burst type %0d at %h", ch, burst, addr));
    if (addr[5:0] != 6'd0)         violation($sformatf("%s address %h not 64-byte aligned", ch, addr));
    if (int'(addr[11:0]) + 64 * (int'(len) + 1) > 4096)
                                   violation($sformatf("%s burst at %h of %0d beats crosses 4 KB", ch, addr, len + 1));
  endtask

  function automatic bit next_stall(input int channel);
    if (stall_left[channel] > 0) begin
      stall_left[channel]--;
      return 1;
    end
    if (stall_pct[channel] > 0 && rand_range(0, 99) < stall_pct[channel]) begin
      stall_left[channel] = rand_range(1, stall_max) - 1;
      return 1;
    end
    return 0;
  endfunction

  // ==========================================================================
  // Channel engine
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 32; i++) read_q[i].delete();
      aw_q.delete();
      b_q.delete();
      for (int c = 0; c < 5; c++) stall_left[c] = 0;
      reads_open    = 0;
      r_current     = -1;
      ar_wait       <= 1'b0;
      aw_wait       <= 1'b0;
      w_wait        <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_awready <= 1'b0;
      s_axi_wready  <= 1'b0;
      s_axi_rvalid  <= 1'b0;
      s_axi_bvalid  <= 1'b0;
      s_axi_rid     <= '0;
      s_axi_rdata   <= '0;
      s_axi_rresp   <= OKAY;
      s_axi_rlast   <= 1'b0;
      s_axi_bid     <= '0;
      s_axi_bresp   <= OKAY;
    end else begin
      handle_cycle();
    end
    cycle++;
  end

  task automatic handle_cycle();
    read_burst_t   rb;
    write_burst_t  wb;
    write_resp_t   br;
    write_record_t rec;
    logic [39:0]   a;
    logic [511:0]  v;
    int            cand [$];
    int            pick;
    bit            r_busy, b_busy;

    // ------------------------------------------------------------------------
    // Stability of manager payloads
    // ------------------------------------------------------------------------
    if (ar_wait && (!s_axi_arvalid || ar_hold !== {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}))
      violation("AR dropped or changed before ARREADY");
    if (aw_wait && (!s_axi_awvalid || aw_hold !== {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}))
      violation("AW dropped or changed before AWREADY");
    if (w_wait && (!s_axi_wvalid || w_hold !== {s_axi_wdata, s_axi_wstrb, s_axi_wlast}))
      violation("W dropped or changed before WREADY");
    if ($isunknown({s_axi_arvalid, s_axi_awvalid, s_axi_wvalid, s_axi_rready, s_axi_bready}))
      violation("valid or ready unknown");

    ar_wait <= s_axi_arvalid && !s_axi_arready;
    aw_wait <= s_axi_awvalid && !s_axi_awready;
    w_wait  <= s_axi_wvalid  && !s_axi_wready;
    ar_hold <= {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst};
    aw_hold <= {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst};
    w_hold  <= {s_axi_wdata, s_axi_wstrb, s_axi_wlast};

    // ------------------------------------------------------------------------
    // Read address
    // ------------------------------------------------------------------------
    if (s_axi_arvalid && s_axi_arready) begin
      check_burst("AR", s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst);
      if (UNIQUE_ARID && read_q[s_axi_arid].size() != 0)
        violation($sformatf("ARID %0d reused while in use", s_axi_arid));
      if (reads_open >= MAX_IDS)
        violation($sformatf("more than %0d reads outstanding", MAX_IDS));
      rb.addr = s_axi_araddr;
      rb.len  = s_axi_arlen;
      rb.beat = '0;
      rb.due  = cycle + longint'(rd_latency + rand_range(0, rd_jitter));
      rb.err  = counted_mask(s_axi_araddr, s_axi_arlen);
      read_q[s_axi_arid].push_back(rb);
      reads_open++;
      if (s_axi_arlen < 16) rd_bursts[s_axi_arlen + 1]++;
    end

    // ------------------------------------------------------------------------
    // Read data
    // ------------------------------------------------------------------------
    if (s_axi_rvalid && s_axi_rready) begin
      if (read_q[s_axi_rid].size() == 0) begin
        violation($sformatf("R beat on unused ID %0d", s_axi_rid));
      end else begin
        read_q[s_axi_rid][0].beat++;
        rd_beats++;
        if (s_axi_rlast) begin
          void'(read_q[s_axi_rid].pop_front());
          reads_open--;
          if (r_current == int'(s_axi_rid)) r_current = -1;
        end
      end
    end

    r_busy = s_axi_rvalid && !s_axi_rready;
    if (!r_busy) begin
      if (next_stall(CH_R)) begin
        s_axi_rvalid <= 1'b0;
      end else begin
        if (!interleave && r_current >= 0 && read_q[r_current].size() != 0 && read_q[r_current][0].beat != 0) begin
          pick = r_current;
        end else begin
          for (int i = 0; i < 32; i++)
            if (read_q[i].size() != 0 && read_q[i][0].due <= cycle) cand.push_back(i);
          pick = (cand.size() == 0) ? -1 : cand[rand_range(0, cand.size() - 1)];
        end
        if (pick < 0) begin
          s_axi_rvalid <= 1'b0;
        end else begin
          rb = read_q[pick][0];
          a  = rb.addr + 40'(64 * int'(rb.beat));
          r_current = pick;
          s_axi_rvalid <= 1'b1;
          s_axi_rid    <= 5'(pick);
          s_axi_rlast  <= (rb.beat == rb.len);
          if (in_ranges(a, a + 64, 1) || rb.err[rb.beat[3:0]]) begin
            s_axi_rresp <= SLVERR;
            s_axi_rdata <= err_random ? rand_beat() : '0;
          end else begin
            s_axi_rresp <= OKAY;
            s_axi_rdata <= peek_beat(a);
          end
        end
      end
    end

    // ------------------------------------------------------------------------
    // Write data
    // ------------------------------------------------------------------------
    // The manager never presents W before the AW of its burst, so a W beat
    // with no open burst and no AW on the bus is a violation.
    if (s_axi_wvalid && aw_q.size() == 0 && !s_axi_awvalid)
      violation("W presented before its AW");

    if (s_axi_wvalid && s_axi_wready) begin
      wb = aw_q[0];
      a  = wb.addr + 40'(64 * int'(wb.beat));
      if (s_axi_wlast != (wb.beat == wb.len))
        violation($sformatf("WLAST %0d on beat %0d of a %0d-beat burst at %h", s_axi_wlast, wb.beat, wb.len + 1, wb.addr));
      if (!wb.err) begin
        poke_beat(a, s_axi_wdata, s_axi_wstrb);
        if (touched.exists(a[39:6])) touched[a[39:6]] |= s_axi_wstrb;
        else                         touched[a[39:6]] = s_axi_wstrb;
      end
      if (RECORD) begin
        rec.addr  = a;
        rec.strb  = s_axi_wstrb;
        rec.data  = s_axi_wdata;
        rec.cycle = cycle;
        rec.resp  = wb.err ? SLVERR : OKAY;
        wr_log.push_back(rec);
      end
      wr_beats++;
      if (wb.beat == wb.len) begin
        br.id   = wb.id;
        br.resp = wb.err ? SLVERR : OKAY;
        br.due  = cycle + longint'(wr_latency + rand_range(0, 3));
        b_q.push_back(br);
        void'(aw_q.pop_front());
      end else begin
        aw_q[0].beat++;
      end
    end

    // ------------------------------------------------------------------------
    // Write address
    // ------------------------------------------------------------------------
    if (s_axi_awvalid && s_axi_awready) begin
      check_burst("AW", s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst);
      wb.id   = s_axi_awid;
      wb.addr = s_axi_awaddr;
      wb.len  = s_axi_awlen;
      wb.beat = '0;
      wb.err  = in_ranges(s_axi_awaddr, s_axi_awaddr + 40'(64 * (int'(s_axi_awlen) + 1)), 0);
      aw_q.push_back(wb);
      if (s_axi_awlen < 16) wr_bursts[s_axi_awlen + 1]++;
    end

    // ------------------------------------------------------------------------
    // Write response
    // ------------------------------------------------------------------------
    b_busy = s_axi_bvalid && !s_axi_bready;
    if (!b_busy) begin
      if (!b_hold && !next_stall(CH_B) && b_q.size() != 0 && b_q[0].due <= cycle) begin
        br = b_q.pop_front();
        s_axi_bvalid <= 1'b1;
        s_axi_bid    <= br.id;
        s_axi_bresp  <= br.resp;
      end else begin
        s_axi_bvalid <= 1'b0;
      end
    end

    // ------------------------------------------------------------------------
    // Ready for the next cycle
    // ------------------------------------------------------------------------
    s_axi_arready <= !next_stall(CH_AR) && reads_open < READ_DEPTH;
    s_axi_awready <= !next_stall(CH_AW) && aw_q.size() < WRITE_DEPTH;
    s_axi_wready  <= !next_stall(CH_W)  && aw_q.size() != 0;

    // ------------------------------------------------------------------------
    // Occupancy
    // ------------------------------------------------------------------------
    id_cycles++;
    id_sum += longint'(reads_open);
    if (reads_open > id_peak) id_peak = reads_open;
  endtask

endmodule
