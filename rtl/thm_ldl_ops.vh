// ============================================================================
// thm_ldl_ops.vh : LDL operation codes, encodings and index maps
// ============================================================================
// Included inside the LDL modules that name operations or triangle entries.

  // --------------------------------------------------------------------------
  // Operations
  // --------------------------------------------------------------------------
  // The operand choice takes the codes from OP_S to OP_M from the tail
  // store, so the tail operations must keep the codes above the factor's.
  // The covariance operations come above them and reach lanes 0 and 1 only
  // through the covariance operand path. OP_O, the own term of beta of the
  // factor context, sits above the covariance codes, which the result split
  // of the shared lanes and the bound checker fix, so that split names it.
  localparam [3:0] OP_P = 4'd0;
  localparam [3:0] OP_D = 4'd1;
  localparam [3:0] OP_T = 4'd2;
  localparam [3:0] OP_V = 4'd3;
  localparam [3:0] OP_Q = 4'd4;
  localparam [3:0] OP_L = 4'd5;
  localparam [3:0] OP_S = 4'd6;
  localparam [3:0] OP_B = 4'd7;
  localparam [3:0] OP_N = 4'd8;
  localparam [3:0] OP_M = 4'd9;
  localparam [3:0] OP_CD = 4'd10;
  localparam [3:0] OP_CT = 4'd11;
  localparam [3:0] OP_CL = 4'd12;
  localparam [3:0] OP_O = 4'd13;

  // --------------------------------------------------------------------------
  // Lane modes and initial-value scales
  // --------------------------------------------------------------------------
  localparam [1:0] MODE_CPLX  = 2'd0;
  localparam [1:0] MODE_SCALE = 2'd1;
  localparam [1:0] MODE_REAL  = 2'd2;

  localparam [1:0] INIT_PLAIN = 2'd0;
  localparam [1:0] INIT_W     = 2'd1;
  localparam [1:0] INIT_S     = 2'd2;

  // --------------------------------------------------------------------------
  // Reciprocal request kinds
  // --------------------------------------------------------------------------
  localparam [1:0] RQ_D    = 2'd0;
  localparam [1:0] RQ_SIG  = 2'd1;
  localparam [1:0] RQ_DEN  = 2'd2;
  localparam [1:0] RQ_BETA = 2'd3;

  // --------------------------------------------------------------------------
  // Index maps
  // --------------------------------------------------------------------------
  // lower triangle, 28 entries in 32
  function [4:0] low_index;
    input [2:0] row;
    input [2:0] col;
    reg [4:0] base;
    begin
      case (row)
        3'd2: base = 5'd1;
        3'd3: base = 5'd3;
        3'd4: base = 5'd6;
        3'd5: base = 5'd10;
        3'd6: base = 5'd15;
        3'd7: base = 5'd21;
        default: base = 5'd0;
      endcase
      low_index = base + {2'd0, col};
    end
  endfunction

  // entries of the lower triangle below row nl
  function [31:0] low_mask;
    input [3:0] nl;
    begin
      case (nl)
        4'd1: low_mask = 32'h0000000;
        4'd2: low_mask = 32'h0000001;
        4'd3: low_mask = 32'h0000007;
        4'd4: low_mask = 32'h000003f;
        4'd5: low_mask = 32'h00003ff;
        4'd6: low_mask = 32'h0007fff;
        4'd7: low_mask = 32'h01fffff;
        default: low_mask = 32'hfffffff;
      endcase
    end
  endfunction

  // layers below nl
  function [`THM_NL-1:0] layer_bits;
    input [`THM_NLW-1:0] nl;
    begin
      layer_bits = ~({`THM_NL{1'b1}} << nl);
    end
  endfunction

  // upper triangle with its diagonal, 36 entries in 64
  function [5:0] up_index;
    input [2:0] row;
    input [2:0] col;
    reg [5:0] base;
    begin
      case (row)
        3'd1: base = 6'd7;
        3'd2: base = 6'd13;
        3'd3: base = 6'd18;
        3'd4: base = 6'd22;
        3'd5: base = 6'd25;
        3'd6: base = 6'd27;
        3'd7: base = 6'd28;
        default: base = 6'd0;
      endcase
      up_index = base + {3'd0, col};
    end
  endfunction

  // lower triangle of R, 120 entries in 128
  function [6:0] cov_index;
    input [3:0] row;
    input [3:0] col;
    reg [6:0] base;
    begin
      case (row)
        4'd2: base = 7'd1;
        4'd3: base = 7'd3;
        4'd4: base = 7'd6;
        4'd5: base = 7'd10;
        4'd6: base = 7'd15;
        4'd7: base = 7'd21;
        4'd8: base = 7'd28;
        4'd9: base = 7'd36;
        4'd10: base = 7'd45;
        4'd11: base = 7'd55;
        4'd12: base = 7'd66;
        4'd13: base = 7'd78;
        4'd14: base = 7'd91;
        4'd15: base = 7'd105;
        default: base = 7'd0;
      endcase
      cov_index = base + {3'd0, col};
    end
  endfunction

  // Entry (row, col) of the lower triangle with its diagonal lies in bank
  // row mod 4, the rows of a bank one after another.
  function [`THM_COV_BANKAW-1:0] cov_bank_addr;
    input [3:0] row;
    input [3:0] col;
    reg [`THM_COV_BANKAW-1:0] base;
    begin
      case (row)
        4'd4:    base = 7'd1;
        4'd5:    base = 7'd2;
        4'd6:    base = 7'd3;
        4'd7:    base = 7'd4;
        4'd8:    base = 7'd6;
        4'd9:    base = 7'd8;
        4'd10:   base = 7'd10;
        4'd11:   base = 7'd12;
        4'd12:   base = 7'd15;
        4'd13:   base = 7'd18;
        4'd14:   base = 7'd21;
        4'd15:   base = 7'd24;
        default: base = 7'd0;
      endcase
      cov_bank_addr = base + {{(`THM_COV_BANKAW - 4) {1'b0}}, col};
    end
  endfunction
