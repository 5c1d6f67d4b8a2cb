// ============================================================================
// thm_skid.v : two-entry register slice with registered ready
// ============================================================================
module thm_skid #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  // Output and spare entries
  reg              out_valid_reg;
  reg  [WIDTH-1:0] out_data_reg;
  reg              spare_valid_reg;
  reg  [WIDTH-1:0] spare_data_reg;

  wire             s_fire = s_valid && s_ready;
  wire             m_fire = out_valid_reg && m_ready;

  // Ready from the spare entry
  assign s_ready = !spare_valid_reg;
  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;

  // Entry flags
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg   <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else begin
      if (!out_valid_reg || m_fire) begin
        out_valid_reg   <= spare_valid_reg || s_fire;
        spare_valid_reg <= 1'b0;
      end else if (s_fire) begin
        spare_valid_reg <= 1'b1;
      end
    end
  end

  // Entry data
  always @(posedge clk) begin
    if (!out_valid_reg || m_fire) begin
      out_data_reg <= spare_valid_reg ? spare_data_reg : s_data;
    end
    if (s_fire && out_valid_reg && !m_fire) begin
      spare_data_reg <= s_data;
    end
  end

endmodule
