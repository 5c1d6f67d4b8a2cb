// ============================================================================
// thm_sub_whiten_sets.v : array B whitening set writes and scale words
// ============================================================================
`include "thm_defs.vh"

module thm_sub_whiten_sets (
    input  wire                      clk,
    input  wire                      rst_n,
    // Whitening set writes from the LDL unit
    input  wire                      s_wset_we,
    input  wire [  `THM_WSET_IW-1:0] s_wset_set,
    input  wire [  `THM_WSET_AW-1:0] s_wset_addr,
    // Only the fields of word 136 are kept here, the banks take the rest
    // verilator lint_off UNUSEDSIGNAL
    input  wire [  `THM_WSET_DW-1:0] s_wset_data,
    // verilator lint_on UNUSEDSIGNAL
    // Bank writes
    output wire [ `THM_WH_BANKS-1:0] bank_we,
    output wire [`THM_WH_BANKAW-1:0] bank_waddr,
    // Scale word of the set to be used next
    input  wire [  `THM_WSET_IW-1:0] next_set,
    output wire                      next_ready,
    output wire [    `THM_XEXPW-1:0] next_kx,
    output wire [  `THM_WH_XSHW-1:0] next_xsh,
    output wire                      next_flag,
    // Release of the set in use
    input  wire                      release_set,
    input  wire [  `THM_WSET_IW-1:0] release_index
);

  localparam [`THM_WSET_AW-1:0] ADDR_DM = 8'd120;
  localparam [`THM_WSET_AW-1:0] ADDR_SCALE = 8'd136;

  // --------------------------------------------------------------------------
  // Bank writes
  // --------------------------------------------------------------------------
  // L_R,ij is held in bank (i + j) mod 4 at {set, i, j / 4}, and dmR_j in
  // bank j mod 4 at {set, 0, j / 4}. Four rows of one column, four columns of
  // one row and four consecutive dmR each lie in four different banks, so
  // every operation reads its four words in one cycle.
  function [3:0] l_row;
    input [6:0] addr;
    begin
      if (addr >= 7'd105) l_row = 4'd15;
      else if (addr >= 7'd91) l_row = 4'd14;
      else if (addr >= 7'd78) l_row = 4'd13;
      else if (addr >= 7'd66) l_row = 4'd12;
      else if (addr >= 7'd55) l_row = 4'd11;
      else if (addr >= 7'd45) l_row = 4'd10;
      else if (addr >= 7'd36) l_row = 4'd9;
      else if (addr >= 7'd28) l_row = 4'd8;
      else if (addr >= 7'd21) l_row = 4'd7;
      else if (addr >= 7'd15) l_row = 4'd6;
      else if (addr >= 7'd10) l_row = 4'd5;
      else if (addr >= 7'd6) l_row = 4'd4;
      else if (addr >= 7'd3) l_row = 4'd3;
      else if (addr >= 7'd1) l_row = 4'd2;
      else l_row = 4'd1;
    end
  endfunction

  // First word of L_R row i, modulo 16
  function [3:0] l_base;
    input [3:0] row;
    case (row)
      4'd2:    l_base = 4'd1;
      4'd3:    l_base = 4'd3;
      4'd4:    l_base = 4'd6;
      4'd5:    l_base = 4'd10;
      4'd6:    l_base = 4'd15;
      4'd7:    l_base = 4'd5;
      4'd8:    l_base = 4'd12;
      4'd9:    l_base = 4'd4;
      4'd10:   l_base = 4'd13;
      4'd11:   l_base = 4'd7;
      4'd12:   l_base = 4'd2;
      4'd13:   l_base = 4'd14;
      4'd14:   l_base = 4'd11;
      4'd15:   l_base = 4'd9;
      default: l_base = 4'd0;
    endcase
  endfunction

  wire       wr_dm = s_wset_addr >= ADDR_DM && s_wset_addr < ADDR_SCALE;
  wire       wr_l = s_wset_addr < ADDR_DM;
  wire [3:0] wr_lrow = l_row(s_wset_addr[6:0]);
  wire [3:0] wr_lcol = s_wset_addr[3:0] - l_base(wr_lrow);
  wire [3:0] wr_dmcol = s_wset_addr[3:0] - ADDR_DM[3:0];
  wire [3:0] wr_row = wr_dm ? 4'd0 : wr_lrow;
  wire [3:0] wr_col = wr_dm ? wr_dmcol : wr_lcol;
  wire [1:0] wr_bank = wr_row[1:0] + wr_col[1:0];
  wire [6:0] wr_baddr = {s_wset_set, wr_row, wr_col[3:2]};
  wire       wr_word = s_wset_we && (wr_dm || wr_l);

  genvar b;
  generate
    for (b = 0; b < `THM_WH_BANKS; b = b + 1) begin : g_bank_we
      assign bank_we[b] = wr_word && wr_bank == b[1:0];
    end
  endgenerate

  assign bank_waddr = wr_baddr;

  // --------------------------------------------------------------------------
  // Scale words and ready flags, in set order
  // --------------------------------------------------------------------------
  reg  [`THM_WSETS-1:0] set_ready_reg;
  reg  [           5:0] set_kx_reg                                        [0:1];
  reg  [           3:0] set_xsh_reg                                       [0:1];
  reg  [`THM_WSETS-1:0] set_flag_reg;

  wire                  wr_scale = s_wset_we && s_wset_addr == ADDR_SCALE;

  always @(posedge clk) begin
    if (wr_scale) begin
      set_kx_reg[s_wset_set]   <= s_wset_data[5:0];
      set_xsh_reg[s_wset_set]  <= s_wset_data[9:6];
      set_flag_reg[s_wset_set] <= s_wset_data[10];
    end
  end

  // The write of word 136 completes a set
  always @(posedge clk) begin
    if (!rst_n) begin
      set_ready_reg <= 2'd0;
    end else begin
      if (wr_scale) begin
        set_ready_reg[s_wset_set] <= 1'b1;
      end
      if (release_set) begin
        set_ready_reg[release_index] <= 1'b0;
      end
    end
  end

  assign next_ready = set_ready_reg[next_set];
  assign next_kx    = set_kx_reg[next_set];
  assign next_xsh   = set_xsh_reg[next_set];
  assign next_flag  = set_flag_reg[next_set];

endmodule
