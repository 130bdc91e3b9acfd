// ============================================================================
// spk_defs.vh : shared parameters, encodings and records
// ============================================================================
`ifndef SPK_DEFS_VH
`define SPK_DEFS_VH

// ----------------------------------------------------------------------------
// Build sizes
// ----------------------------------------------------------------------------
// The large build is the default. spk_top_small.f defines SPK_SMALL and the
// proofs define SPK_PROOF. Module parameters default to these values.
`ifdef SPK_PROOF
`define SPK_DATA_W          256
`define SPK_SEG_N           1
`define SPK_FUNC_N          2
`define SPK_FUNC_W          1
`define SPK_STREAM_N        2
`define SPK_STREAM_W        1
`define SPK_LANES           2
`define SPK_TAG_N           4
`define SPK_TAG_W           2
`define SPK_CTR_W           4
`elsif SPK_SMALL
`define SPK_DATA_W          256
`define SPK_SEG_N           1
`define SPK_FUNC_N          16
`define SPK_FUNC_W          4
`define SPK_STREAM_N        4
`define SPK_STREAM_W        2
`define SPK_LANES           2
`define SPK_TAG_N           32
`define SPK_TAG_W           5
`define SPK_CTR_W           64
`else
`define SPK_DATA_W          512
`define SPK_SEG_N           2
`define SPK_FUNC_N          64
`define SPK_FUNC_W          6
`define SPK_STREAM_N        16
`define SPK_STREAM_W        4
`define SPK_LANES           4
`define SPK_TAG_N           128
`define SPK_TAG_W           7
`define SPK_CTR_W           64
`endif

// ----------------------------------------------------------------------------
// Fixed widths
// ----------------------------------------------------------------------------
`define SPK_SEG_DW          8
`define SPK_PTR_W           3
`define SPK_AXI_ID_W        4
`define SPK_AXI_USER_W      8
`define SPK_MMIO_ADDR_W     32
`define SPK_MMIO_DATA_W     64
`define SPK_DMA_ADDR_W      64
`define SPK_APB_ADDR_W      16
`define SPK_SUB_N           3
`define SPK_KEYSET_N        2
`define SPK_ROW_BYTES       64
`define SPK_SLOT_BYTES      512
`define SPK_MAX_PAYLOAD     256
`define SPK_MAX_READ        512
`define SPK_VECTOR_W        8

// Key index is {stream, sub-stream, key set}. Sub-stream 3 is never used.
`define SPK_KEY_W(stream_w) ((stream_w) + 3)

// ----------------------------------------------------------------------------
// TLP format and type (header DW0 byte 0)
// ----------------------------------------------------------------------------
`define SPK_FMT_3DW         3'b000
`define SPK_FMT_4DW         3'b001
`define SPK_FMT_3DW_DATA    3'b010
`define SPK_FMT_4DW_DATA    3'b011
`define SPK_FMT_PREFIX      3'b100

`define SPK_TYPE_MEM        5'b00000
`define SPK_TYPE_MEM_LOCK   5'b00001
`define SPK_TYPE_IO         5'b00010
`define SPK_TYPE_CFG0       5'b00100
`define SPK_TYPE_CFG1       5'b00101
`define SPK_TYPE_CPL        5'b01010
`define SPK_TYPE_CPL_LOCK   5'b01011
`define SPK_TYPE_FETCH_ADD  5'b01100
`define SPK_TYPE_SWAP       5'b01101
`define SPK_TYPE_CAS        5'b01110

// Stream prefix DW0 byte 0
`define SPK_PREFIX_TYPE     8'h9E

// ----------------------------------------------------------------------------
// Decoded TLP kind
// ----------------------------------------------------------------------------
`define SPK_KIND_W          4
`define SPK_KIND_MRD        4'd0
`define SPK_KIND_MWR        4'd1
`define SPK_KIND_CFGRD      4'd2
`define SPK_KIND_CFGWR      4'd3
`define SPK_KIND_CPL        4'd4
`define SPK_KIND_CPLD       4'd5
`define SPK_KIND_MSG        4'd6
`define SPK_KIND_MSGD       4'd7
`define SPK_KIND_UNSUP_NP   4'd8
`define SPK_KIND_UNSUP_P    4'd9
`define SPK_KIND_CPL_LOCK   4'd10

// ----------------------------------------------------------------------------
// Completion status
// ----------------------------------------------------------------------------
`define SPK_CPL_SC          3'b000
`define SPK_CPL_UR          3'b001
`define SPK_CPL_CRS         3'b010
`define SPK_CPL_CA          3'b100

// ----------------------------------------------------------------------------
// Sub-streams
// ----------------------------------------------------------------------------
`define SPK_SUB_P           2'd0
`define SPK_SUB_NP          2'd1
`define SPK_SUB_CPL         2'd2

// ----------------------------------------------------------------------------
// Interface states
// ----------------------------------------------------------------------------
`define SPK_IF_W            2
`define SPK_IF_UNLOCKED     2'd0
`define SPK_IF_LOCKED       2'd1
`define SPK_IF_RUN          2'd2
`define SPK_IF_ERROR        2'd3

// ----------------------------------------------------------------------------
// Receive disposition
// ----------------------------------------------------------------------------
`define SPK_DISP_W          2
`define SPK_DISP_DELIVER    2'd0
`define SPK_DISP_UR         2'd1
`define SPK_DISP_CA         2'd2
`define SPK_DISP_DROP       2'd3

// Destination of a delivered TLP
`define SPK_DEST_W          2
`define SPK_DEST_POSTED     2'd0
`define SPK_DEST_NONPOSTED  2'd1
`define SPK_DEST_CPL        2'd2
`define SPK_DEST_CFG        2'd3

// ----------------------------------------------------------------------------
// Write-filter decision
// ----------------------------------------------------------------------------
`define SPK_WF_W            2
`define SPK_WF_ALLOW        2'd0
`define SPK_WF_IGNORE       2'd1
`define SPK_WF_ERROR        2'd2

// ----------------------------------------------------------------------------
// Firmware commands (CMD register) and their status
// ----------------------------------------------------------------------------
`define SPK_OP_W            4
`define SPK_OP_NOP          4'h0
`define SPK_OP_BIND         4'h1
`define SPK_OP_LOCK         4'h2
`define SPK_OP_START        4'h3
`define SPK_OP_STOP         4'h4
`define SPK_OP_UNLOCK       4'h5
`define SPK_OP_FAIL         4'h6
`define SPK_OP_STREAM_ON    4'h8
`define SPK_OP_STREAM_OFF   4'h9
`define SPK_OP_KEYSET       4'hA
`define SPK_OP_ZEROIZE      4'hB

`define SPK_ST_W            4
`define SPK_ST_OK           4'h0
`define SPK_ST_BAD_STATE    4'h1
`define SPK_ST_BAD_ARG      4'h2
`define SPK_ST_BAD_STREAM   4'h3
`define SPK_ST_KEY_INVALID  4'h4
`define SPK_ST_BUSY         4'h5

// Causes of ERROR, reported in IF_STATUS
`define SPK_CAUSE_W         3
`define SPK_CAUSE_NONE      3'd0
`define SPK_CAUSE_LOCKED_WR 3'd1
`define SPK_CAUSE_FLR       3'd2
`define SPK_CAUSE_STREAM    3'd3
`define SPK_CAUSE_LINK      3'd4
`define SPK_CAUSE_PF        3'd5
`define SPK_CAUSE_FW        3'd6

// Causes of a stream failure
`define SPK_SFAIL_W         3
`define SPK_SFAIL_NONE      3'd0
`define SPK_SFAIL_TAG       3'd1
`define SPK_SFAIL_COUNTER   3'd2
`define SPK_SFAIL_EXHAUST   3'd3
`define SPK_SFAIL_INACTIVE  3'd4
`define SPK_SFAIL_KEY       3'd5

// ----------------------------------------------------------------------------
// Header record, parser to router to receive stream engine
// ----------------------------------------------------------------------------
// Raw fields keep wire byte order: wire byte n of a DW group sits at bits
// [8n+7:8n]. Decoded numeric fields are ordinary binary values.
`define SPK_HDR_KIND        3:0
`define SPK_HDR_H4          4
`define SPK_HDR_PFX         5
`define SPK_HDR_BAD         6
`define SPK_HDR_DATA        7
`define SPK_HDR_LEN         17:8
`define SPK_HDR_FBE         21:18
`define SPK_HDR_LBE         25:22
`define SPK_HDR_TC          28:26
`define SPK_HDR_ATTR        31:29
`define SPK_HDR_EP          32
`define SPK_HDR_TD          33
`define SPK_HDR_REQID       49:34
`define SPK_HDR_TAG         57:50
`define SPK_HDR_ADDR        121:58
`define SPK_HDR_CPLID       137:122
`define SPK_HDR_CPLST       140:138
`define SPK_HDR_BCNT        152:141
`define SPK_HDR_LADDR       159:153
`define SPK_HDR_MSGCODE     167:160
`define SPK_HDR_CFGREG      177:168
`define SPK_HDR_STREAM      185:178
`define SPK_HDR_SUB         187:186
`define SPK_HDR_KSET        188
`define SPK_HDR_DISC        189
`define SPK_HDR_CTR         253:190
`define SPK_HDR_RAW         381:254
`define SPK_HDR_PFXRAW      413:382
`define SPK_HDR_TOTAL_DW    424:414
`define SPK_HDR_W           425

// Attribute bits within SPK_HDR_ATTR
`define SPK_ATTR_NS         0
`define SPK_ATTR_RO         1
`define SPK_ATTR_IDO        2

// ----------------------------------------------------------------------------
// Error event lanes into the MSI-X and error unit
// ----------------------------------------------------------------------------
// Lane order: 0 parser, 1 and 2 router segments, 3 receive stream engine,
// 4 DMA unit, 5 MMIO master. Each lane carries valid, function, code and the
// TLP header in header log order (byte 0 of the header in bits [31:24] of
// DW 0), zero when there is no TLP.
`define SPK_EVT_LANES       6
`define SPK_EVT_CODE_W      4
`define SPK_EVT_UR          4'd1
`define SPK_EVT_CA_SENT     4'd2
`define SPK_EVT_UNX_CPL     4'd3
`define SPK_EVT_MALF        4'd4
`define SPK_EVT_POISON      4'd5
`define SPK_EVT_TIMEOUT     4'd6
`define SPK_EVT_IDE         4'd7
`define SPK_EVT_MMIO_WR     4'd8
`define SPK_EVT_RX_UR       4'd9
`define SPK_EVT_RX_CA       4'd10

`endif
