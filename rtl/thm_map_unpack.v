// ============================================================================
// thm_map_unpack.v : byte window over a 64-byte beat stream
// ============================================================================
`include "thm_defs.vh"

module thm_map_unpack #(
    parameter OUTB = 32
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_valid,
    output wire                      s_ready,
    input  wire [       `THM_DW-1:0] s_data,
    input  wire                      s_err,
    input  wire                      s_last,
    input  wire                      req_first,
    input  wire [`THM_MAP_SKIPW-1:0] req_skip,
    input  wire [ `THM_MAP_CNTW-1:0] req_cnt,
    input  wire                      req_end,
    input  wire                      take,
    output wire                      avail,
    output wire [        OUTB*8-1:0] win,
    output wire                      win_err,
    output wire                      win_last
);

  // Two-beat buffer
  reg  [ 511:0] cur_reg;
  reg  [ 511:0] nxt_reg;
  reg           cur_err_reg;
  reg           nxt_err_reg;
  reg           cur_last_reg;
  reg           nxt_last_reg;
  reg           cur_v_reg;
  reg           nxt_v_reg;
  reg  [   5:0] off_reg;

  wire [   5:0] off = req_first ? req_skip : off_reg;
  wire [   6:0] sum = {1'b0, off} + req_cnt;
  wire          span = (sum > 7'd64);
  wire          push = s_valid && s_ready;

  wire [1023:0] pair = {nxt_reg, cur_reg};

  assign s_ready  = !nxt_v_reg;
  assign avail    = cur_v_reg && (!span || nxt_v_reg);
  assign win      = pair[{1'b0, off, 3'b000}+:OUTB*8];
  assign win_err  = cur_err_reg || (span && nxt_err_reg);
  assign win_last = span ? nxt_last_reg : cur_last_reg;

  // Beats released by this take
  wire drop1 = take && ((sum >= 7'd64) || req_end);
  wire drop2 = take && req_end && span;

  // Offset
  always @(posedge clk) begin
    if (!rst_n) begin
      off_reg <= 6'd0;
    end else if (take) begin
      off_reg <= req_end ? 6'd0 : sum[5:0];
    end
  end

  // Valid flags
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_v_reg <= 1'b0;
      nxt_v_reg <= 1'b0;
    end else begin
      if (drop2) begin
        cur_v_reg <= push;
        nxt_v_reg <= 1'b0;
      end else if (drop1) begin
        cur_v_reg <= nxt_v_reg || push;
        nxt_v_reg <= 1'b0;
      end else begin
        cur_v_reg <= cur_v_reg || push;
        nxt_v_reg <= nxt_v_reg || (cur_v_reg && push);
      end
    end
  end

  // Beat data
  always @(posedge clk) begin
    if (drop2) begin
      if (push) begin
        cur_reg      <= s_data;
        cur_err_reg  <= s_err;
        cur_last_reg <= s_last;
      end
    end else if (drop1) begin
      if (nxt_v_reg) begin
        cur_reg      <= nxt_reg;
        cur_err_reg  <= nxt_err_reg;
        cur_last_reg <= nxt_last_reg;
      end else if (push) begin
        cur_reg      <= s_data;
        cur_err_reg  <= s_err;
        cur_last_reg <= s_last;
      end
    end else if (push) begin
      if (cur_v_reg) begin
        nxt_reg      <= s_data;
        nxt_err_reg  <= s_err;
        nxt_last_reg <= s_last;
      end else begin
        cur_reg      <= s_data;
        cur_err_reg  <= s_err;
        cur_last_reg <= s_last;
      end
    end
  end

endmodule
