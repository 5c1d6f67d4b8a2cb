// ============================================================================
// thm_defs.vh : shared widths, fields and codes
// ============================================================================
`ifndef THM_DEFS_VH
`define THM_DEFS_VH

// ----------------------------------------------------------------------------
// Identification
// ----------------------------------------------------------------------------
`define THM_ID_CODE         16'h544D // block code, ASCII "TM"
`define THM_ID_MAJOR        8'd1     // release 1.1
`define THM_ID_MINOR        8'd1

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
`define THM_RINGS           2       // descriptor rings
`define THM_NOCC            4       // DMRS occasions of a job
`define THM_NRNG            8       // PRB ranges of a job

// ----------------------------------------------------------------------------
// Memory port
// ----------------------------------------------------------------------------
`define THM_AW              40      // byte address
`define THM_DW              512     // data
`define THM_SW              64      // byte strobes
`define THM_IDW             5       // AXI ID
`define THM_LENW            16      // read command length in bytes
`define THM_AXI_LENW        8       // burst length, beats minus one
`define THM_AXI_SIZEW       3       // beat size code
`define THM_AXI_BURSTW      2       // burst type
`define THM_AXI_CACHEW      4       // cache code
`define THM_AXI_PROTW       3       // protection code
`define THM_AXI_RESPW       2       // response code
`define THM_DMA_BLENW       4       // burst length inside the DMA, beats minus one
`define THM_DMA_IDSW        6       // read IDs in flight
`define THM_DMA_BEATSW      5       // beats of a burst inside the DMA, 1 to 16
`define THM_DMA_OFSW        6       // byte within a beat
`define THM_DMA_PAGEW       12      // byte within a 4 KB page

// Register port
`define THM_AXIL_AW         12      // register byte address
`define THM_AXIL_DW         32      // register data
`define THM_AXIL_SW         4       // register byte strobes

// Read streams of the DMA
`define THM_RS_DESC         0
`define THM_RS_CHAN         1
`define THM_RS_Y            2
`define THM_RS_PRI1         3       // priors for the prescan
`define THM_RS_PRI2         4       // priors for Solve and Demap
`define THM_RS_HHY          5       // matched-filter store (feedback)
`define THM_RS_COV          6       // covariance half of an IRC channel record
`define THM_NRS             7
`define THM_RSW             3       // read stream index
// Readers of the read streams (stream 4 has two)
`define THM_RD_DESC         0
`define THM_RD_CHAN         1
`define THM_RD_Y            2
`define THM_RD_PRI1         3
`define THM_RD_PRI2_MU      4       // mapper, Solve side
`define THM_RD_PRI2_DMP     5       // demapper
`define THM_RD_HHY          6
`define THM_RD_COV          7
`define THM_NRD             8

// Write sources of the DMA
`define THM_WS_MF           0       // matched-filter store
`define THM_WS_LLR          1       // output LLRs
`define THM_WS_STAT         2       // statistics records
`define THM_WS_CPL          3       // completion entries
`define THM_NWS             4
`define THM_WSW             2       // write source index

// Write buffers checked against bounds, per context
`define THM_WB_MF           0
`define THM_WB_LLR          1
`define THM_WB_STAT         2
`define THM_NWB             3
`define THM_WBW             2       // write buffer index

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
`define THM_SYMLLRW         64      // LLRs of one layer symbol, bit b at 8b
`define THM_LLRDW           256     // LLR beat, 32 bytes from byte 0
`define THM_LLRCW           6       // LLR bytes in a beat, 1 to 32
`define THM_SINRW           16      // SINR mantissa u1.15
`define THM_SINREW          8       // SINR exponent, signed
`define THM_DBW             16      // SINR in dB, s7.8
`define THM_BEXPW           6       // block exponent
`define THM_LEXPW           4       // layer exponent u_k, two's complement

// Modulation code of a layer
`define THM_QMCW            2
`define THM_QM_2            2'd0
`define THM_QM_4            2'd1
`define THM_QM_6            2'd2
`define THM_QM_8            2'd3

// ----------------------------------------------------------------------------
// Unit ports
// ----------------------------------------------------------------------------
`define THM_NLW             4       // layer count, 1 to 8
`define THM_LAYERW          3       // layer index
`define THM_GRAMW           48      // Gram entry, s1.22 each, I in the low half
`define THM_VARSW           128     // variance per layer, u2.14, layer l at 16l
`define THM_PSETW           2       // parameter set in array B
`define THM_PARAW           7       // parameter word address
`define THM_PARW            36      // parameter word, two 18-bit halves
`define THM_CTXW            2       // job context, ring in the high bit
`define THM_SATW            16      // saturation count of a task

// LDL unit
`define THM_LDL_MULW        5       // multipliers busy in a cycle
`define THM_LDL_LANES       2       // lanes
`define THM_LDL_OPW         4       // operation code
`define THM_LDL_RQW         2       // reciprocal request kind
`define THM_LDL_BEATW       3       // beat of an operation
`define THM_LDL_MULTSW      3       // multipliers of one operation
`define THM_LDL_SHIFTW      6       // lane output shift
`define THM_LDL_MODEW       2       // lane mode
`define THM_LDL_INITW       2       // initial-value scale
`define THM_LDL_LOWS        32      // lower-triangle entries, one bit each
`define THM_LDL_UPS         64      // upper-triangle entries, one bit each
`define THM_LDL_LOWAW       5       // lower-triangle entry index
`define THM_LDL_UPAW        6       // upper-triangle entry index
`define THM_LDL_WB          29      // factor entry, one component
`define THM_LDL_TAW         21      // T entry, one component
`define THM_LDL_BW          23      // bias term beta, s1.21
`define THM_LDL_DENW        52      // SINR denominator
`define THM_LDL_PPW         41      // SINR product
`define THM_RCPW            18      // reciprocal mantissa, u0.18
`define THM_RCPEW           6       // reciprocal exponent
`define THM_TABAW           6       // reciprocal and dB table index
`define THM_TABW            18      // reciprocal and dB table entry

// Array B
`define THM_SUB_MULW        7       // multipliers busy in a cycle
`define THM_SUB_BUSYW       6       // lanes busy in a cycle
`define THM_SUB_LANES       4       // lanes of a group
`define THM_SUB_SLOTS       2       // slot programs of a group
`define THM_SUB_TAGW        6       // batch tag
`define THM_SUB_OPW         3       // operation kind
`define THM_SUB_SHIFTW      6       // lane output shift
`define THM_SUB_CREW        288     // c of one RE, 8 layers of two 18-bit halves
`define THM_PARHW           18      // parameter word, one half
`define THM_SUB_GROUPS      8       // lane groups
`define THM_SUB_LCNTW       3       // lanes of a group busy in a cycle
`define THM_WH_KINDW        2       // Whiten operation kind
`define THM_WH_OPW          36      // Whiten operand or result, I in [17:0]
`define THM_WH_SATW         2       // saturation flags of a Whiten result
`define THM_WH_ACCW         80      // Whiten accumulator, I in [39:0]
`define THM_WH_ROWW         4       // row of the X store
`define THM_WH_XSHW         4       // rounding shift xsh of X~
`define THM_WH_HSW          4       // column exponent hs of H
`define THM_WH_BANKS        4       // whitening set banks
`define THM_WH_BANKW        2       // whitening set bank
`define THM_WH_BANKAW       7       // word address in a bank, set in the top bit

// Array A
`define THM_MFG_MULW        8       // multipliers busy in a cycle
`define THM_MFG_BUSYW       6       // lanes busy in a cycle
`define THM_MFG_GROUPS      8       // lane groups
`define THM_MFG_QUARTERW    2       // quarter of an H row
`define THM_MFG_ROUNDW      3       // Gram round code
`define THM_MFG_ENTRYW      6       // Gram entry, row over column
`define THM_MFG_GRAMAW      6       // T bank entry index
`define THM_MFG_BANKW       2       // T bank
`define THM_MFG_TASKW       2       // task slot
`define THM_MFG_REOCCW      4       // RE buffer count
`define THM_MFG_SHIFTW      6       // normalization shift
`define THM_MFG_N0W         21      // N0 word of the channel header
`define THM_MFG_N0M         15:0    // N0 mantissa in the N0 word
`define THM_MFG_N0E         20:16   // N0 exponent in the N0 word
`define THM_MFG_N0MW        16      // N0 mantissa
`define THM_MFG_RECW        64      // entry of the whitened Gram record, Q in [63:32]
`define THM_MFG_RECCW       32      // one component of a record entry, sign-extended
`define THM_MFG_RECEW       3       // entry of a record beat
`define THM_MFG_REC_N0      279:256 // N0~_w in beat 4 of the record
`define THM_MFG_REC_BEXP    293:288 // s_w in beat 4 of the record
`define THM_MFG_REC_FLAG    296     // COV_FLAG in beat 4 of the record
`define THM_MFG_SATW        3       // saturations of one RE
`define THM_MFG_ANTW        4       // antenna of a precoder right-hand side

// Demapper
`define THM_DMP_MULW        4       // multipliers busy in a cycle
`define THM_DMP_SLOTS       4       // symbol slots of a group
`define THM_DMP_PREW        5       // LLR byte position of a slot in its group
`define THM_DMP_SYMW        56      // scaled symbol, I in the low half
`define THM_DMP_GW          24      // symbol gain
`define THM_DMP_AXW         28      // scaled symbol, one axis
`define THM_DMP_SATW        8       // saturation flags of one layer symbol
`define THM_DMP_LANES       8       // multipliers
`define THM_DMP_OPAW        18      // unsigned operand of a precoder product
`define THM_DMP_OPBW        16      // signed operand of a precoder product
`define THM_DMP_SHW         6       // rounding shift of a weight product
`define THM_DMP_PRODW       36      // exact product, signed
`define THM_DMP_RNDW        28      // rounded product, signed
`define THM_DMP_OPASW       144     // unsigned operands of the eight multipliers
`define THM_DMP_OPBSW       128     // signed operands of the eight multipliers
`define THM_DMP_SHSW        48      // weight shifts of the eight multipliers
`define THM_DMP_PRODSW      288     // exact products of the eight multipliers
`define THM_DMP_BUFAW       6       // precoder buffer word address
`define THM_DMP_BUFW        128     // precoder buffer word, half a row

// Mapper
`define THM_MAP_MULW        5       // multipliers busy in a cycle
`define THM_MAP_LAYERS      2       // layers of the engine a cycle
`define THM_MAP_LANES       4       // engine lanes
`define THM_MAP_KINDW       2       // engine operation kind
`define THM_MAP_TAGW        3       // engine operation tag
`define THM_MAP_VALW        24      // engine result of one lane
`define THM_MAP_SRW         24      // sum per layer for the final step
`define THM_MAP_CMW         18      // variance scale mantissa
`define THM_MAP_SHIFTW      6       // variance scale shift
`define THM_MAP_TAUW        16      // soft bit, signed
`define THM_MAP_MAGW        7       // LLR magnitude
`define THM_MAP_TANHW       15      // tanh of half an LLR, u0.15
`define THM_MAP_SKIPW       6       // first byte of a prior window in its beat
`define THM_MAP_CNTW        7       // bytes of a prior window, up to 64

// Packer and totals
`define THM_PACK_MULW       8       // multipliers busy in a cycle
`define THM_MULW            10      // multipliers busy in a cycle, all units

// ----------------------------------------------------------------------------
// Covariance (interference rejection combining)
// ----------------------------------------------------------------------------
`define THM_COV_BEATS       9       // COV beats of one record
`define THM_COV_ENTRIES     136     // upper triangle of R, row-major
`define THM_COV_EXPW        5       // R's exponent, bits [4:0] of word 136
`define THM_LDL_CTAGW       5       // covariance pivot, context and index
`define THM_LDL_ALLW        6       // lanes of the unit, two lent by the factor program
`define THM_LDL_COVW        4       // lanes of the covariance program
`define THM_LDL_ENGS        2       // covariance engines of two lanes
`define THM_LDL_PAIR        2       // rows of a covariance group
`define THM_LDL_LTAGW       13      // lane tag, context, kind, row and column
`define THM_LDL_IW          30      // lane initial value
`define THM_LDL_ACCW        61      // lane accumulator
`define THM_LDL_SRCW        3       // covariance lane source, group lane or l of a context
`define THM_LDL_CMULW       2       // multipliers of one covariance beat
`define THM_COV_N           16      // rows of R
`define THM_COV_CTXS        2       // covariance contexts
`define THM_COV_IDXW        4       // row, column or beat of R
`define THM_COV_SHIFTW      5       // lane output shift of the covariance program
`define THM_COV_BANKS       4       // banks of one context, row mod 4
`define THM_COV_BANKD       128     // words of a bank, 40 used, so that it maps to a macro
`define THM_COV_BANKAW      7       // word address in a bank
`define THM_COV_WORDW       58      // one entry, two W components
`define THM_COV_RAWW        16      // one component of R in the record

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
`define THM_TK_IRC          191     // interference rejection combining
`define THM_TK_RANK         195:192 // rank of the first data symbol, 0 to 11
`define THM_TK_PREC         196     // downlink precoder-weight job
`define THM_TK_NORM         197     // precoder normalization, 0 per layer, 1 total
`define THM_TK_W            198

// Field widths of the task token
`define THM_OCCW            2       // DMRS occasion
`define THM_PRBW            9       // resource block index
`define THM_NSYMW           4       // data symbols, 1 to 12
`define THM_NREW            8       // REs, 12 to 144
`define THM_QMW             16      // 2-bit code per layer, layer l at 2l
`define THM_BPRW            6       // LLR bytes per RE
`define THM_SEQW            16      // task index within its job
`define THM_RANKW           4       // rank of a data symbol, 0 to 11
`define THM_RSCW            5       // precoder right-hand-side scale, -4 to 13

// ----------------------------------------------------------------------------
// Solve token: task token plus the terms that travel from Factor onward
// ----------------------------------------------------------------------------
`define THM_SK_TASK         197:0
`define THM_SK_PSET         199:198 // parameter set in array B
`define THM_SK_FLAG         200     // segment flagged by the LDL unit
`define THM_SK_SINRM        328:201 // SINR mantissa per layer, u1.15, layer l at 16l
`define THM_SK_SINRE        392:329 // SINR exponent per layer, signed, layer l at 8l
`define THM_SK_DB           520:393 // SINR in dB per layer, s7.8
`define THM_SK_BEXP         526:521 // block exponent
`define THM_SK_CFLAG        527     // FLAG caused by the covariance
`define THM_SK_RSC          532:528 // precoder right-hand-side scale, signed
`define THM_SK_ZNORM        533     // precoder column below the zero-norm threshold
`define THM_SK_WSAT         549:534 // precoder weight saturations of the PRB
`define THM_SK_W            550
`define THM_SK_SINRM_LO     201     // low bits of the per-layer fields
`define THM_SK_SINRE_LO     329
`define THM_SK_DB_LO        393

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

// Whitened Gram record in the matched-filter store
`define THM_WREC_BEATS      6       // beats of a record
`define THM_WREC_BEATW      3       // beat of a record
`define THM_WREC_OFS        78      // beat offset of the record in a segment

// ----------------------------------------------------------------------------
// Descriptor and completion codes
// ----------------------------------------------------------------------------
`define THM_ST_DONE         3'd0
`define THM_ST_ABORTED      3'd1
`define THM_ST_DESC_ERR     3'd2
`define THM_ST_FETCH_ERR    3'd3
`define THM_ST_READ_ERR     3'd4
`define THM_ST_WRITE_ERR    3'd5
`define THM_STW             3       // completion status
`define THM_CPL_ST          58:56   // STATUS in the completion entry's beat

// Descriptor fields and job sums
`define THM_RINGW           16      // ring index and size in entries
`define THM_JTAGW           32      // job tag
`define THM_JBPRW           7       // LLR bytes per RE of the job
`define THM_NRNGW           3       // PRB range count
`define THM_SYMW            14      // symbols of the slot, one bit each
`define THM_SYMAW           4       // symbol index
`define THM_TASKSW          16      // tasks of a job
`define THM_JSATW           32      // saturation count of a job
`define THM_SEQ_BYTESW      14      // LLR bytes of a task
`define THM_SEQ_BALW        16      // balance change, quarter cycles
`define THM_SEGW            11      // segment index, 273 o + r
`define THM_DESC_LEN        16'd128 // bytes of a descriptor

// Descriptor fields of beat 0, and words of the ranges and buffers
`define THM_DESC_TAG        31:0
`define THM_DESC_PASS       32
`define THM_DESC_NL         39:36
`define THM_DESC_NRNG       42:40   // NRANGES minus one
`define THM_DESC_FLOOR      63:48   // VAR_FLOOR
`define THM_DESC_QM         79:64
`define THM_DESC_DMRS       109:96
`define THM_DESC_WFIRST     115:112 // first symbol of the window
`define THM_DESC_WLAST      119:116 // last symbol of the window
`define THM_DESC_RNG        4       // word of PRB range 0, one word a range
`define THM_DESC_RLAST      16      // last PRB in a range word
`define THM_DESC_BUF        12      // word of the Y base, three words a buffer
`define THM_DESC_PREC       34      // precoder job (word 1 bit 2)
`define THM_DESC_NORM       35      // precoder normalization (word 1 bit 3)
`define THM_PREC_NRE        8'd16   // REs of a precoder task, one per antenna

// ----------------------------------------------------------------------------
// IRC fields of descriptors, reads and records
// ----------------------------------------------------------------------------
`define THM_DESC_IRC        33      // IRC bit of descriptor beat 0 (word 1 bit 1)
`define THM_COV_LEN         16'd576 // bytes of the covariance half of a record
`define THM_WREC_LEN        16'd384 // bytes of a whitened Gram record
`define THM_STAT_COV        13      // COV_FLAG in word 0 of a statistics record

`endif
