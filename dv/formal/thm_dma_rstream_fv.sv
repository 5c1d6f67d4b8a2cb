// ============================================================================
// thm_dma_rstream_fv.sv : free read stream for the read ID proof
// ============================================================================
// Stands in for thm_dma_rstream. Every request field is free in every cycle,
// which covers any request order a real stream can make. A ring position
// stays inside the ring, as the real stream's allocator keeps it.
`include "thm_defs.vh"

module thm_dma_rstream #(
    parameter DEPTH       = 16,
    parameter PTRW        = 4,
    parameter READERS     = 1,
    parameter CMD_DEPTH   = 4,
    parameter RFIFO_DEPTH = 3
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           s_cmd_valid,
    output wire                           s_cmd_ready,
    input  wire [            `THM_AW-1:0] s_cmd_addr,
    input  wire [          `THM_LENW-1:0] s_cmd_len,
    input  wire [          `THM_CTXW-1:0] s_cmd_ctx,
    output wire                           m_req_valid,
    output wire [            `THM_AW-7:0] m_req_beat,
    output wire [     `THM_DMA_BLENW-1:0] m_req_len,
    output wire                           m_req_final,
    output wire [          `THM_CTXW-1:0] m_req_ctx,
    output wire [               PTRW-1:0] m_req_slot,
    input  wire                           s_grant,
    input  wire                           s_wr_en,
    input  wire [               PTRW-1:0] s_wr_slot,
    input  wire [            `THM_DW+1:0] s_wr_word,
    output wire [            READERS-1:0] m_rdat_valid,
    input  wire [            READERS-1:0] m_rdat_ready,
    output wire [READERS*(`THM_DW+2)-1:0] m_rdat_word,
    output wire                           m_chk_overrun,
    output wire                           m_chk_rfifo_ovf
);

  (* anyseq *) wire       req_valid;
  (* anyseq *) wire [3:0] req_len;
  (* anyseq *) wire [1:0] req_ctx;
  (* anyseq *) wire       req_final;
  (* anyseq *) wire [`THM_AW-7:0] req_beat;
  (* anyseq *) wire [PTRW-1:0] req_slot;

  always @(*) begin
    assume (req_slot < DEPTH);
  end

  assign s_cmd_ready     = 1'b0;
  assign m_req_valid     = req_valid;
  assign m_req_beat      = req_beat;
  assign m_req_len       = req_len;
  assign m_req_final     = req_final;
  assign m_req_ctx       = req_ctx;
  assign m_req_slot      = req_slot;
  assign m_rdat_valid    = {READERS{1'b0}};
  assign m_rdat_word     = {(READERS * (`THM_DW + 2)) {1'b0}};
  assign m_chk_overrun   = 1'b0;
  assign m_chk_rfifo_ovf = 1'b0;

endmodule
