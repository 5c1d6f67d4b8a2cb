// ============================================================================
// thm_ram_sp.v : single-port RAM wrapper
// ============================================================================
module thm_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 256,
    parameter ADDRW = 8
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [ADDRW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output reg  [WIDTH-1:0] rdata
);

`ifdef THM_RAM_MACROS
  localparam MACROS = 1;
`else
  localparam MACROS = 0;
`endif

`ifdef THM_RAM_MACROS
  // --------------------------------------------------------------------------
  // Macro table
  // --------------------------------------------------------------------------
  // Footprints are the LEF sizes in units of 0.01 um2.
  localparam MACRO_TYPES = 9;
  localparam WIDEST = 256;

  function integer macro_words;
    input integer id;
    case (id)
      0:       macro_words = 256;
      1:       macro_words = 64;
      2:       macro_words = 2048;
      3:       macro_words = 128;
      4:       macro_words = 256;
      5:       macro_words = 256;
      6:       macro_words = 64;
      7:       macro_words = 64;
      default: macro_words = 64;
    endcase
  endfunction

  function integer macro_bits;
    input integer id;
    case (id)
      0:       macro_bits = 256;
      1:       macro_bits = 256;
      2:       macro_bits = 39;
      3:       macro_bits = 64;
      4:       macro_bits = 32;
      5:       macro_bits = 34;
      6:       macro_bits = 21;
      7:       macro_bits = 25;
      default: macro_bits = 28;
    endcase
  endfunction

  function integer macro_area;
    input integer id;
    case (id)
      0:       macro_area = 279300;
      1:       macro_area = 155610;
      2:       macro_area = 338698;
      3:       macro_area = 36115;
      4:       macro_area = 35112;
      5:       macro_area = 37506;
      6:       macro_area = 6171;
      7:       macro_area = 7866;
      default: macro_area = 8778;
    endcase
  endfunction

  `include "thm_ram_pick.vh"
`endif

  // Arrays of up to 4,096 bits stay in flops
  generate
    if (MACROS && DEPTH * WIDTH > 4096) begin : g_macro
`ifdef THM_RAM_MACROS
      // ----------------------------------------------------------------------
      // Macro tiles
      // ----------------------------------------------------------------------
      genvar column;
      genvar row;

      localparam PICK = macro_pick(DEPTH, WIDTH);
      localparam MAIN = PICK / 16;
      localparam TAIL = PICK % 16;
      localparam MAIN_BITS = macro_bits(MAIN);
      localparam MAIN_COLUMNS = WIDTH / MAIN_BITS;
      localparam TAIL_BITS = WIDTH - MAIN_COLUMNS * MAIN_BITS;
      localparam COLUMNS = MAIN_COLUMNS + ((TAIL_BITS > 0) ? 1 : 0);

      wire [       WIDTH-1:0] macro_rdata;
      // The pad bits of the last column are never stored
      // verilator lint_off UNUSEDSIGNAL
      wire [WIDTH+WIDEST-1:0] wdata_wide = {{WIDEST{1'b0}}, wdata};
      // verilator lint_on UNUSEDSIGNAL

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        localparam ID = (column < MAIN_COLUMNS) ? MAIN : TAIL;
        localparam BITS = macro_bits(ID);
        localparam USED = (column < MAIN_COLUMNS) ? MAIN_BITS : TAIL_BITS;
        localparam WORDS = macro_words(ID);
        localparam WORDW = $clog2(WORDS);
        localparam ROWS = macro_rows(DEPTH, ID);

        wire [ADDRW+WORDW-1:0] addr_wide = {{WORDW{1'b0}}, addr};
        wire [      WORDW-1:0] word = addr_wide[WORDW-1:0];
        wire [      ADDRW-1:0] select = addr_wide[ADDRW+WORDW-1:WORDW];
        wire [       BITS-1:0] column_wdata = wdata_wide[column*MAIN_BITS+:BITS];
        wire [  ROWS*BITS-1:0] row_rdata;
        reg  [      ADDRW-1:0] select_reg;

        // The select is loaded in every cycle without an enable, because the
        // output is defined only in the cycle after a read.
        always @(posedge clk) begin
          select_reg <= select;
        end

        // The pad bits of a narrow tail column are never read
        // verilator lint_off UNUSEDSIGNAL
        reg     [BITS-1:0] column_rdata;
        // verilator lint_on UNUSEDSIGNAL
        integer            index;

        always @* begin
          column_rdata = row_rdata[BITS-1:0];
          for (index = 1; index < ROWS; index = index + 1) begin
            if (select_reg == index[ADDRW-1:0]) begin
              column_rdata = row_rdata[index*BITS+:BITS];
            end
          end
        end

        assign macro_rdata[column*MAIN_BITS+:USED] = column_rdata[USED-1:0];

        for (row = 0; row < ROWS; row = row + 1) begin : g_row
          wire ce = en && (select == row);

          case (ID)
            0: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk    (clk),
                  .ce_in  (ce),
                  .we_in  (we),
                  .addr_in(word),
                  .wd_in  (column_wdata),
                  .rd_out (row_rdata[row*BITS+:BITS])
              );
            end
            1: begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk    (clk),
                  .ce_in  (ce),
                  .we_in  (we),
                  .addr_in(word),
                  .wd_in  (column_wdata),
                  .rd_out (row_rdata[row*BITS+:BITS])
              );
            end
            2: begin : g_2048x39
              fakeram7_2048x39 u_macro (
                  .clk    (clk),
                  .ce_in  (ce),
                  .we_in  (we),
                  .addr_in(word),
                  .wd_in  (column_wdata),
                  .rd_out (row_rdata[row*BITS+:BITS])
              );
            end
            3: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk    (clk),
                  .ce_in  (ce),
                  .we_in  (we),
                  .addr_in(word),
                  .wd_in  (column_wdata),
                  .rd_out (row_rdata[row*BITS+:BITS])
              );
            end
            4: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk    (clk),
                  .ce_in  (ce),
                  .we_in  (we),
                  .addr_in(word),
                  .wd_in  (column_wdata),
                  .rd_out (row_rdata[row*BITS+:BITS])
              );
            end
            5: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk    (clk),
                  .ce_in  (ce),
                  .we_in  (we),
                  .addr_in(word),
                  .wd_in  (column_wdata),
                  .rd_out (row_rdata[row*BITS+:BITS])
              );
            end
            6: begin : g_64x21
              fakeram7_64x21 u_macro (
                  .clk    (clk),
                  .ce_in  (ce),
                  .we_in  (we),
                  .addr_in(word),
                  .wd_in  (column_wdata),
                  .rd_out (row_rdata[row*BITS+:BITS])
              );
            end
            7: begin : g_64x25
              fakeram7_64x25 u_macro (
                  .clk    (clk),
                  .ce_in  (ce),
                  .we_in  (we),
                  .addr_in(word),
                  .wd_in  (column_wdata),
                  .rd_out (row_rdata[row*BITS+:BITS])
              );
            end
            default:
            begin : g_64x28
              fakeram7_64x28 u_macro (
                  .clk    (clk),
                  .ce_in  (ce),
                  .we_in  (we),
                  .addr_in(word),
                  .wd_in  (column_wdata),
                  .rd_out (row_rdata[row*BITS+:BITS])
              );
            end
          endcase
        end
      end

      always @* begin
        rdata = macro_rdata;
      end
`endif
    end else begin : g_array
      // ----------------------------------------------------------------------
      // Flop array
      // ----------------------------------------------------------------------
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wdata;
        end
      end

      // Simulation makes the output unknown after a cycle without a read, as
      // the macros do, so that a reader which counts on a held word fails in
      // the flop build too. The address guard has an if of its own, where
      // elaboration can see the index stay inside a depth that is no power of
      // two.
      always @(posedge clk) begin
`ifndef SYNTHESIS
        rdata <= {WIDTH{1'bx}};
`endif
        if (en && !we) begin
          if ({1'b0, addr} < DEPTH[ADDRW:0]) begin
            rdata <= mem[addr];
          end
        end
      end
    end
  endgenerate

endmodule
