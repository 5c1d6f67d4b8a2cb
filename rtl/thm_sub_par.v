// ============================================================================
// thm_sub_par.v : array B parameter sets, eight read ports
// ============================================================================
`include "thm_defs.vh"

module thm_sub_par #(
    parameter PORTS = 8,
    parameter SETS  = 3
) (
    input  wire                          clk,
    input  wire                          s_par_we,
    input  wire [        `THM_PSETW-1:0] s_par_set,
    input  wire [        `THM_PARAW-1:0] s_par_addr,
    input  wire [         `THM_PARW-1:0] s_par_data,
    input  wire [  PORTS*`THM_PSETW-1:0] rd_set,
    input  wire [  PORTS*`THM_PARAW-1:0] rd_addr,
    output reg  [   PORTS*`THM_PARW-1:0] rd_data,
    // Layer exponent of one layer, per port
    input  wire [ PORTS*`THM_LAYERW-1:0] rd_layer,
    output reg  [  PORTS*`THM_LEXPW-1:0] rd_exp,
    // Layer exponents of every layer of one set, for the input staging
    input  wire [        `THM_PSETW-1:0] task_set,
    output reg  [`THM_NL*`THM_LEXPW-1:0] task_exp
);

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  // Each set of 80 words is held as words 0 to 63 and words 64 to 79, so that
  // every index covers its whole array and no read can pass an end.
  reg  [35:0] set0_low_reg                                         [0:63];
  reg  [35:0] set1_low_reg                                         [0:63];
  reg  [35:0] set2_low_reg                                         [0:63];
  reg  [35:0] set3_low_reg                                         [0:63];
  reg  [35:0] set0_high_reg                                        [0:15];
  reg  [35:0] set1_high_reg                                        [0:15];
  reg  [35:0] set2_high_reg                                        [0:15];
  reg  [35:0] set3_high_reg                                        [0:15];

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------
  // Writes past word 79 are dropped
  wire        write_low = s_par_we && !s_par_addr[6];
  wire        write_high = s_par_we && (s_par_addr[6:4] == 3'b100);

  always @(posedge clk) begin
    if (write_low) begin
      case (s_par_set)
        2'd0:    set0_low_reg[s_par_addr[5:0]] <= s_par_data;
        2'd1:    set1_low_reg[s_par_addr[5:0]] <= s_par_data;
        2'd2:    set2_low_reg[s_par_addr[5:0]] <= s_par_data;
        default: set3_low_reg[s_par_addr[5:0]] <= s_par_data;
      endcase
    end
    if (write_high) begin
      case (s_par_set)
        2'd0:    set0_high_reg[s_par_addr[3:0]] <= s_par_data;
        2'd1:    set1_high_reg[s_par_addr[3:0]] <= s_par_data;
        2'd2:    set2_high_reg[s_par_addr[3:0]] <= s_par_data;
        default: set3_high_reg[s_par_addr[3:0]] <= s_par_data;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Layer exponents, bits 21 to 18 of words 28 to 35
  // --------------------------------------------------------------------------
  localparam [5:0] ADDR_DM = 6'd28;

  integer       layer;
  reg     [5:0] exp_addr;
  reg     [3:0] exp0;
  reg     [3:0] exp1;
  reg     [3:0] exp2;
  reg     [3:0] exp3;

  always @(*) begin
    for (layer = 0; layer < `THM_NL; layer = layer + 1) begin
      exp_addr = ADDR_DM + {3'd0, layer[2:0]};
      exp0     = set0_low_reg[exp_addr][21:18];
      exp1     = set1_low_reg[exp_addr][21:18];
      exp2     = set2_low_reg[exp_addr][21:18];
      exp3     = set3_low_reg[exp_addr][21:18];
      case (task_set)
        2'd0:    task_exp[4*layer+:4] = exp0;
        2'd1:    task_exp[4*layer+:4] = exp1;
        2'd2:    task_exp[4*layer+:4] = exp2;
        default: task_exp[4*layer+:4] = (SETS > 3) ? exp3 : exp2;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------
  // Addresses 80 to 127 are never issued, and read words 64 to 79 again.
  integer        port;
  reg     [ 1:0] port_set;
  reg            port_high;
  reg     [ 5:0] port_low_addr;
  reg     [ 3:0] port_high_addr;
  reg     [35:0] word0;
  reg     [35:0] word1;
  reg     [35:0] word2;
  reg     [35:0] word3;
  reg     [ 5:0] port_exp_addr;
  reg     [ 3:0] port_exp0;
  reg     [ 3:0] port_exp1;
  reg     [ 3:0] port_exp2;
  reg     [ 3:0] port_exp3;

  always @(*) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      port_set       = rd_set[port*2+:2];
      port_high      = rd_addr[port*7+6];
      port_low_addr  = rd_addr[port*7+:6];
      port_high_addr = rd_addr[port*7+:4];
      word0          = port_high ? set0_high_reg[port_high_addr] : set0_low_reg[port_low_addr];
      word1          = port_high ? set1_high_reg[port_high_addr] : set1_low_reg[port_low_addr];
      word2          = port_high ? set2_high_reg[port_high_addr] : set2_low_reg[port_low_addr];
      word3          = port_high ? set3_high_reg[port_high_addr] : set3_low_reg[port_low_addr];
      case (port_set)
        2'd0:    rd_data[port*36+:36] = word0;
        2'd1:    rd_data[port*36+:36] = word1;
        2'd2:    rd_data[port*36+:36] = word2;
        default: rd_data[port*36+:36] = (SETS > 3) ? word3 : word2;
      endcase
      port_exp_addr = ADDR_DM + {3'd0, rd_layer[port*3+:3]};
      port_exp0 = set0_low_reg[port_exp_addr][21:18];
      port_exp1 = set1_low_reg[port_exp_addr][21:18];
      port_exp2 = set2_low_reg[port_exp_addr][21:18];
      port_exp3 = set3_low_reg[port_exp_addr][21:18];
      case (port_set)
        2'd0:    rd_exp[port*4+:4] = port_exp0;
        2'd1:    rd_exp[port*4+:4] = port_exp1;
        2'd2:    rd_exp[port*4+:4] = port_exp2;
        default: rd_exp[port*4+:4] = (SETS > 3) ? port_exp3 : port_exp2;
      endcase
    end
  end

endmodule
