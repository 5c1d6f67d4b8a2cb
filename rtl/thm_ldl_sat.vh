// ============================================================================
// thm_ldl_sat.vh : LDL saturation and range functions of a lane result
// ============================================================================
// Included inside a module that defines WB, ACCW, W_MAX and W_MIN.

  function signed [WB-1:0] sat_w;
    input signed [ACCW-1:0] value;
    begin
      if (value > W_MAX) begin
        sat_w = W_MAX[WB-1:0];
      end else if (value < W_MIN) begin
        sat_w = W_MIN[WB-1:0];
      end else begin
        sat_w = value[WB-1:0];
      end
    end
  endfunction

  function out_w;
    input signed [ACCW-1:0] value;
    begin
      out_w = (value > W_MAX) || (value < W_MIN);
    end
  endfunction
