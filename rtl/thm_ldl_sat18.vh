// ============================================================================
// thm_ldl_sat18.vh : LDL saturation of an 18-bit word half
// ============================================================================

  function [17:0] sat18;
    input signed [31:0] value;
    begin
      if (value > 32'sd131071) begin
        sat18 = 18'h1ffff;
      end else if (value < -32'sd131072) begin
        sat18 = 18'h20000;
      end else begin
        sat18 = value[17:0];
      end
    end
  endfunction
