// ============================================================================
// thm_defs.vh : shared widths, fields and codes
// ============================================================================
`ifndef THM_DEFS_VH
`define THM_DEFS_VH

// ----------------------------------------------------------------------------
// Identification
// ----------------------------------------------------------------------------
`define THM_ID_CODE         16'h544D // block code, ASCII "TM"
`define THM_ID_MAJOR        8'd1     // release 1.0
`define THM_ID_MINOR        8'd0

// ----------------------------------------------------------------------------
// Sizes of the build
// ----------------------------------------------------------------------------
`define THM_NR              16      // receive streams
`define THM_NL              8       // layers
`define THM_NPRB            273     // resource blocks
`define THM_NSC             3276    // subcarriers
`define THM_MAX_RE          144     // REs in the largest segment
`define THM_NCTX            4       // job contexts (two per ring)
`define THM_LANES           32      // complex MAC lanes per array

// ----------------------------------------------------------------------------
// Memory port
// ----------------------------------------------------------------------------
`define THM_AW              40      // byte address
`define THM_DW              512     // data
`define THM_SW              64      // byte strobes
`define THM_IDW             5       // AXI ID
`define THM_LENW            16      // read command length in bytes

// read streams of the DMA
`define THM_RS_DESC         0
`define THM_RS_CHAN         1
`define THM_RS_Y            2
`define THM_RS_PRI1         3       // priors for the prescan
`define THM_RS_PRI2         4       // priors for Solve and Demap
`define THM_RS_HHY          5       // matched-filter store (feedback)
`define THM_NRS             6
// readers of the read streams (stream 4 has two)
`define THM_RD_DESC         0
`define THM_RD_CHAN         1
`define THM_RD_Y            2
`define THM_RD_PRI1         3
`define THM_RD_PRI2_MU      4       // mapper, Solve side
`define THM_RD_PRI2_DMP     5       // demapper
`define THM_RD_HHY          6
`define THM_NRD             7

// write sources of the DMA
`define THM_WS_MF           0       // matched-filter store
`define THM_WS_LLR          1       // output LLRs
`define THM_WS_STAT         2       // statistics records
`define THM_WS_CPL          3       // completion entries
`define THM_NWS             4

// write buffers checked against bounds, per context
`define THM_WB_MF           0
`define THM_WB_LLR          1
`define THM_WB_STAT         2
`define THM_NWB             3

// ----------------------------------------------------------------------------
// Sample and layer-domain formats
// ----------------------------------------------------------------------------
`define THM_IQW             16      // y, H, H^H y, x, mu: one component
`define THM_CW              32      // one complex value, I in the low half
`define THM_REW             256     // one RE of 8 layers (H^H y, x, mu)
`define THM_TW              24      // T and N0 to the LDL unit, s1.22
`define THM_TF              22
`define THM_VARW            16      // segment variance, u2.14
`define THM_LLRW            8       // one LLR
`define THM_SINRW           16      // SINR mantissa u1.15
`define THM_SINREW          8       // SINR exponent, signed
`define THM_DBW             16      // SINR in dB, s7.8
`define THM_BEXPW           6       // block exponent

// modulation code of a layer
`define THM_QM_2            2'd0
`define THM_QM_4            2'd1
`define THM_QM_6            2'd2
`define THM_QM_8            2'd3

// ----------------------------------------------------------------------------
// Task token
// ----------------------------------------------------------------------------
`define THM_TK_CTX          1:0     // job context, ring in bit 1
`define THM_TK_PASS         2       // 0 first pass, 1 feedback
`define THM_TK_FIRST        3       // first task of its job
`define THM_TK_LAST         4       // last task of its job
`define THM_TK_ERR          5       // a read of this task failed
`define THM_TK_OCC          7:6     // DMRS occasion
`define THM_TK_PRB          16:8
`define THM_TK_NL           20:17   // layers, 1 to 8
`define THM_TK_NSYM         24:21   // data symbols, 1 to 12
`define THM_TK_NRE          32:25   // REs, 12 to 144
`define THM_TK_QM           48:33   // 2-bit code per layer, layer l at 2l
`define THM_TK_BPR          54:49   // LLR bytes per RE (sum of Qm)
`define THM_TK_SEQ          70:55   // task index within its job
`define THM_TK_MFA          110:71  // matched-filter store address of the first RE
`define THM_TK_LLRA         150:111 // output LLR address of the first byte
`define THM_TK_LLRA_OFS     116:111 // its byte offset within a 64-byte beat
`define THM_TK_STA          190:151 // statistics record address
`define THM_TK_W            191

// ----------------------------------------------------------------------------
// Solve token: task token plus the terms that travel from Factor onward
// ----------------------------------------------------------------------------
`define THM_SK_TASK         190:0
`define THM_SK_PSET         192:191 // parameter set in array B
`define THM_SK_FLAG         193     // segment flagged by the LDL unit
`define THM_SK_SINRM        321:194 // SINR mantissa per layer, u1.15, layer l at 16l
`define THM_SK_SINRE        385:322 // SINR exponent per layer, signed, layer l at 8l
`define THM_SK_DB           513:386 // SINR in dB per layer, s7.8
`define THM_SK_BEXP         519:514 // block exponent
`define THM_SK_W            520

// ----------------------------------------------------------------------------
// Whitening (interference rejection combining)
// ----------------------------------------------------------------------------
`define THM_WSETS           2       // whitening sets in array B
`define THM_WSET_IW         1       // whitening set index
`define THM_WSET_AW         8       // word address, 0 to 136
`define THM_WSET_DW         36      // one word, I in [17:0], Q in [35:18]
`define THM_HCOLW           512     // one column of H or X, stream n at 32n
`define THM_XEXPW           6       // k_x, the exponent of X
`define THM_XSATW           10      // saturated components of w, v, z and X~ in a task
`define THM_TWW             48      // one entry of T~_w, I in [23:0]

// ----------------------------------------------------------------------------
// Descriptor and completion codes
// ----------------------------------------------------------------------------
`define THM_ST_DONE         3'd0
`define THM_ST_ABORTED      3'd1
`define THM_ST_DESC_ERR     3'd2
`define THM_ST_FETCH_ERR    3'd3
`define THM_ST_READ_ERR     3'd4
`define THM_ST_WRITE_ERR    3'd5

`endif
