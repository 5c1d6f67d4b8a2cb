// ============================================================================
// thm_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================
module thm_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter ADDRW = 6
) (
    input  wire             clk,
    input  wire             we,
    input  wire [ADDRW-1:0] waddr,
    input  wire [WIDTH-1:0] wdata,
    input  wire             re,
    input  wire [ADDRW-1:0] raddr,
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
  localparam MACRO_TYPES = 3;
  localparam WIDEST = 64;

  function integer macro_words;
    input integer id;
    case (id)
      0:       macro_words = 128;
      1:       macro_words = 64;
      default: macro_words = 32;
    endcase
  endfunction

  function integer macro_bits;
    input integer id;
    case (id)
      0:       macro_bits = 64;
      1:       macro_bits = 64;
      default: macro_bits = 46;
    endcase
  endfunction

  function integer macro_area;
    input integer id;
    case (id)
      0:       macro_area = 28090;
      1:       macro_area = 23408;
      default: macro_area = 10214;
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

      wire [WIDTH-1:0] macro_rdata;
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

        wire [ADDRW+WORDW-1:0] waddr_wide = {{WORDW{1'b0}}, waddr};
        wire [ADDRW+WORDW-1:0] raddr_wide = {{WORDW{1'b0}}, raddr};
        wire [WORDW-1:0] write_word = waddr_wide[WORDW-1:0];
        wire [WORDW-1:0] read_word = raddr_wide[WORDW-1:0];
        wire [ADDRW-1:0] write_select = waddr_wide[ADDRW+WORDW-1:WORDW];
        wire [ADDRW-1:0] read_select = raddr_wide[ADDRW+WORDW-1:WORDW];
        wire [BITS-1:0] column_wdata = wdata_wide[column*MAIN_BITS+:BITS];
        wire [ROWS*BITS-1:0] row_rdata;
        reg [ADDRW-1:0] select_reg;

        // The select is loaded in every cycle without an enable, because the
        // output is defined only in the cycle after a read.
        always @(posedge clk) begin
          select_reg <= read_select;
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
          wire write = we && (write_select == row);
          wire read = re && (read_select == row);

          case (ID)
            0: begin : g_128x64
              fakeregfile_128x64 u_macro (
                  .wclk     (clk),
                  .wen_in   (write),
                  .waddr_in (write_word),
                  .wdata_in (column_wdata),
                  .wmask_in ({BITS{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (read),
                  .raddr_in (read_word),
                  .rdata_out(row_rdata[row*BITS+:BITS])
              );
            end
            1: begin : g_64x64
              fakeregfile_64x64 u_macro (
                  .wclk     (clk),
                  .wen_in   (write),
                  .waddr_in (write_word),
                  .wdata_in (column_wdata),
                  .wmask_in ({BITS{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (read),
                  .raddr_in (read_word),
                  .rdata_out(row_rdata[row*BITS+:BITS])
              );
            end
            default:
            begin : g_32x46
              fakeregfile_32x46 u_macro (
                  .wclk     (clk),
                  .wen_in   (write),
                  .waddr_in (write_word),
                  .wdata_in (column_wdata),
                  .wmask_in ({BITS{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (read),
                  .raddr_in (read_word),
                  .rdata_out(row_rdata[row*BITS+:BITS])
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
        if (we) begin
          mem[waddr] <= wdata;
        end
      end

      // A read of the address written at the same edge returns the old word.
      // Simulation makes the output unknown after a cycle without a read, as
      // the macros do, so that a reader which counts on a held word fails in
      // the flop build too.
      always @(posedge clk) begin
`ifndef SYNTHESIS
        rdata <= {WIDTH{1'bx}};
`endif
        if (re) begin
          rdata <= mem[raddr];
        end
      end
    end
  endgenerate

endmodule
