// ============================================================================
// thm_segbuf.v : H^H y ring between array A and array B
// ============================================================================
`include "thm_defs.vh"

module thm_segbuf (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                s_wr_valid,
    output wire                s_wr_ready,
    input  wire [`THM_REW-1:0] s_wr_data,
    output wire                m_rd_valid,
    input  wire                m_rd_ready,
    output wire [`THM_REW-1:0] m_rd_data
);

  // Sizes
  localparam WIDTH = `THM_REW;
  localparam ENTRIES = 2 * `THM_MAX_RE;
  localparam BANK_DEPTH = ENTRIES / 2;
  localparam ADDRW = $clog2(BANK_DEPTH);
  localparam PTRW = $clog2(ENTRIES);
  localparam WR_DEPTH = 2;
  localparam WR_PTRW = $clog2(WR_DEPTH);
  localparam WR_CNTW = $clog2(WR_DEPTH + 1);
  localparam RD_DEPTH = 4;
  localparam RD_PTRW = $clog2(RD_DEPTH);
  localparam RD_CNTW = $clog2(RD_DEPTH + 1);

  // --------------------------------------------------------------------------
  // Write FIFO
  // --------------------------------------------------------------------------
  wire             wq_valid;
  wire [WIDTH-1:0] wq_data;
  wire             do_write;

  // verilator lint_off PINCONNECTEMPTY
  thm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(WR_DEPTH),
      .PTRW (WR_PTRW),
      .CNTW (WR_CNTW)
  ) u_wr_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_wr_valid),
      .s_ready(s_wr_ready),
      .s_data (s_wr_data),
      .m_valid(wq_valid),
      .m_ready(do_write),
      .m_data (wq_data),
      .count  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // --------------------------------------------------------------------------
  // Ring control
  // --------------------------------------------------------------------------
  // Entry e sits in bank e mod 2 at address e / 2. A write and a read of the
  // same bank in one cycle cannot both run, so the read waits.
  reg  [   PTRW-1:0] wptr_reg;
  reg  [   PTRW-1:0] rptr_reg;
  reg  [   PTRW-1:0] count_reg;
  reg                rd_pend_reg;
  reg                rd_bank_reg;

  wire [RD_CNTW-1:0] rq_count;
  wire [RD_CNTW-1:0] rd_claim = rq_count + {{(RD_CNTW - 1) {1'b0}}, rd_pend_reg};
  wire               not_full = (count_reg != ENTRIES[PTRW-1:0]);
  wire               not_empty = (count_reg != {PTRW{1'b0}});
  wire               do_read;

  assign do_write = wq_valid && not_full;
  assign do_read  = not_empty && (rd_claim < RD_DEPTH[RD_CNTW-1:0]) &&
                    !(do_write && (wptr_reg[0] == rptr_reg[0]));

  // Ring pointer step
  function [PTRW-1:0] advance;
    input [PTRW-1:0] ptr;
    begin
      advance = (ptr == ENTRIES[PTRW-1:0] - 1'b1) ? {PTRW{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // Pointers, count and pending read
  always @(posedge clk) begin
    if (!rst_n) begin
      wptr_reg    <= {PTRW{1'b0}};
      rptr_reg    <= {PTRW{1'b0}};
      count_reg   <= {PTRW{1'b0}};
      rd_pend_reg <= 1'b0;
    end else begin
      if (do_write) begin
        wptr_reg <= advance(wptr_reg);
      end
      if (do_read) begin
        rptr_reg <= advance(rptr_reg);
      end
      case ({
        do_write, do_read
      })
        2'b10:   count_reg <= count_reg + 1'b1;
        2'b01:   count_reg <= count_reg - 1'b1;
        default: count_reg <= count_reg;
      endcase
      rd_pend_reg <= do_read;
    end
  end

  // Bank of the read in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_bank_reg <= 1'b0;
    end else begin
      rd_bank_reg <= rptr_reg[0];
    end
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  wire [WIDTH-1:0] bank_rdata[0:1];

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire wr_here = do_write && (wptr_reg[0] == b[0]);
      wire rd_here = do_read && (rptr_reg[0] == b[0]);

      thm_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WIDTH),
          .ADDRW(ADDRW)
      ) u_ram (
          .clk  (clk),
          .en   (wr_here || rd_here),
          .we   (wr_here),
          .addr (wr_here ? wptr_reg[PTRW-1:1] : rptr_reg[PTRW-1:1]),
          .wdata(wq_data),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read FIFO
  // --------------------------------------------------------------------------
  // The RAM word is written here in the cycle after its read. A read is
  // issued only while this FIFO has room for it (rd_claim), so its ready is
  // left open.
  // verilator lint_off PINCONNECTEMPTY
  thm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(RD_DEPTH),
      .PTRW (RD_PTRW),
      .CNTW (RD_CNTW)
  ) u_rd_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rd_pend_reg),
      .s_ready(),
      .s_data (bank_rdata[rd_bank_reg]),
      .m_valid(m_rd_valid),
      .m_ready(m_rd_ready),
      .m_data (m_rd_data),
      .count  (rq_count)
  );
  // verilator lint_on PINCONNECTEMPTY

endmodule
