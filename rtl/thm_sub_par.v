// ============================================================================
// thm_sub_par.v : array B parameter sets, eight read ports
// ============================================================================
module thm_sub_par #(
    parameter PORTS = 8,
    parameter SETS  = 3
) (
    input  wire                clk,
    input  wire                s_par_we,
    input  wire [         1:0] s_par_set,
    input  wire [         6:0] s_par_addr,
    input  wire [        35:0] s_par_data,
    input  wire [ PORTS*2-1:0] rd_set,
    input  wire [ PORTS*7-1:0] rd_addr,
    output reg  [PORTS*36-1:0] rd_data
);

  localparam WORDS = 80;

  // Storage
  reg [35:0] set0[0:WORDS-1];
  reg [35:0] set1[0:WORDS-1];
  reg [35:0] set2[0:WORDS-1];
  reg [35:0] set3[0:WORDS-1];

  always @(posedge clk) begin
    if (s_par_we) begin
      case (s_par_set)
        2'd0:    set0[s_par_addr] <= s_par_data;
        2'd1:    set1[s_par_addr] <= s_par_data;
        2'd2:    set2[s_par_addr] <= s_par_data;
        default: set3[s_par_addr] <= s_par_data;
      endcase
    end
  end

  // Read ports
  integer port;
  reg [1:0] port_set;
  reg [6:0] port_addr;

  always @(*) begin
    for (port = 0; port < PORTS; port = port + 1) begin
      port_set  = rd_set[port*2+:2];
      port_addr = rd_addr[port*7+:7];
      case (port_set)
        2'd0:    rd_data[port*36+:36] = set0[port_addr];
        2'd1:    rd_data[port*36+:36] = set1[port_addr];
        2'd2:    rd_data[port*36+:36] = set2[port_addr];
        default: rd_data[port*36+:36] = (SETS > 3) ? set3[port_addr] : set2[port_addr];
      endcase
    end
  end

endmodule
