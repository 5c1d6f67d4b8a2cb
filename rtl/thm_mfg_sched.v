// ============================================================================
// thm_mfg_sched.v : Gram round table of array A
// ============================================================================
`include "thm_defs.vh"

module thm_mfg_sched (
    input wire [`THM_MFG_ROUNDW-1:0] s_round,
    input wire [`THM_LAYERW-1:0] s_last_layer,
    output reg [`THM_MFG_GROUPS*`THM_LAYERW-1:0] m_colb,
    output reg [`THM_MFG_GROUPS-1:0] m_rev,
    output reg [`THM_MFG_GROUPS-1:0] m_active,
    output reg [`THM_MFG_GROUPS-1:0] m_slot_valid,
    output reg [`THM_MFG_GROUPS*`THM_MFG_ENTRYW-1:0] m_slot_index
);

  // Round codes
  localparam [2:0] ROUND_DIAG = 3'd0;
  localparam [2:0] ROUND_HALF = 3'd1;
  localparam [2:0] ROUND_R1 = 3'd2;
  localparam [2:0] ROUND_R2 = 3'd3;

  // --------------------------------------------------------------------------
  // Entry (i, j) of group g, i in [5:3], j in [2:0]
  // --------------------------------------------------------------------------
  function [5:0] entry;
    input [2:0] round;
    input [2:0] group;
    begin
      if (round == ROUND_DIAG) begin
        entry = {group, group};
      end else if (round == ROUND_HALF) begin
        entry = {group[2:1], 1'b0, group[2:1], 1'b1};
      end else if (round == ROUND_R1) begin
        case (group)
          3'd0:    entry = {3'd0, 3'd2};
          3'd1:    entry = {3'd1, 3'd3};
          3'd2:    entry = {3'd1, 3'd2};
          3'd3:    entry = {3'd0, 3'd3};
          3'd4:    entry = {3'd1, 3'd4};
          3'd5:    entry = {3'd0, 3'd5};
          3'd6:    entry = {3'd3, 3'd6};
          default: entry = {3'd1, 3'd7};
        endcase
      end else if (round == ROUND_R2) begin
        case (group)
          3'd0:    entry = {3'd0, 3'd4};
          3'd1:    entry = {3'd1, 3'd5};
          3'd2:    entry = {3'd2, 3'd4};
          3'd3:    entry = {3'd3, 3'd5};
          3'd4:    entry = {3'd3, 3'd4};
          3'd5:    entry = {3'd2, 3'd5};
          3'd6:    entry = {3'd5, 3'd6};
          default: entry = {3'd2, 3'd7};
        endcase
      end else begin
        case (group)
          3'd0:    entry = {3'd0, 3'd7};
          3'd1:    entry = {3'd1, 3'd6};
          3'd2:    entry = {3'd2, 3'd6};
          3'd3:    entry = {3'd3, 3'd7};
          3'd4:    entry = {3'd4, 3'd6};
          3'd5:    entry = {3'd5, 3'd7};
          3'd6:    entry = {3'd0, 3'd6};
          default: entry = {3'd4, 3'd7};
        endcase
      end
    end
  endfunction

  // Upper-triangle index 7i - i(i-1)/2 + j
  function [5:0] tri_index;
    input [2:0] row;
    input [2:0] col;
    reg [5:0] offset;
    begin
      case (row)
        3'd0:    offset = 6'd0;
        3'd1:    offset = 6'd7;
        3'd2:    offset = 6'd13;
        3'd3:    offset = 6'd18;
        3'd4:    offset = 6'd22;
        3'd5:    offset = 6'd25;
        3'd6:    offset = 6'd27;
        default: offset = 6'd28;
      endcase
      tri_index = offset + {3'd0, col};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Per group and per combine slot
  // --------------------------------------------------------------------------
  integer       g;
  reg     [5:0] pair;
  reg     [2:0] row;
  reg     [2:0] col;

  always @(*) begin
    m_colb       = 24'd0;
    m_rev        = 8'd0;
    m_active     = 8'd0;
    m_slot_valid = 8'd0;
    m_slot_index = 48'd0;
    for (g = 0; g < 8; g = g + 1) begin
      pair = entry(s_round, g[2:0]);
      row  = pair[5:3];
      col  = pair[2:0];

      // Conjugate where the group owns the larger index
      if (row == g[2:0]) begin
        m_colb[3*g+:3] = col;
      end else begin
        m_colb[3*g+:3] = row;
        m_rev[g]       = 1'b1;
      end
      m_active[g] = (col <= s_last_layer);

      // Half round sums in slots 0 to 3
      if (s_round == ROUND_HALF) begin
        if (g < 4) begin
          m_slot_valid[g]      = ({g[1:0], 1'b1} <= s_last_layer);
          m_slot_index[6*g+:6] = tri_index({g[1:0], 1'b0}, {g[1:0], 1'b1});
        end
      end else begin
        m_slot_valid[g]      = m_active[g];
        m_slot_index[6*g+:6] = tri_index(row, col);
      end
    end
  end

endmodule
