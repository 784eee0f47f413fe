// ============================================================================
// trv_obreq_defs.vh : outbound request unit internal layouts
// ============================================================================

`ifndef TRV_OBREQ_DEFS_VH
`define TRV_OBREQ_DEFS_VH

// ----------------------------------------------------------------------------
// Decoded s_axi request
// ----------------------------------------------------------------------------
`define TRV_OB_CMD_W            115
`define TRV_OB_CMD_ID           7:0
`define TRV_OB_CMD_KIND         10:8
`define TRV_OB_CMD_PORT         12:11
`define TRV_OB_CMD_ADDR         60:13
`define TRV_OB_CMD_OFFSET       18:13
`define TRV_OB_CMD_LOWADDR      19:13
`define TRV_OB_CMD_LEN          68:61
`define TRV_OB_CMD_SIZE         71:69
`define TRV_OB_CMD_RESP         73:72
`define TRV_OB_CMD_FBE          77:74
`define TRV_OB_CMD_LBE          81:78
`define TRV_OB_CMD_LENDW        89:82
`define TRV_OB_CMD_NBLOCKS      93:90
`define TRV_OB_CMD_NBEATS       102:94
`define TRV_OB_CMD_MPS          104:103
`define TRV_OB_CMD_BYTES        114:105

// Request kind
`define TRV_OB_KIND_W           3
`define TRV_OB_KIND_MEM         3'd0
`define TRV_OB_KIND_CFG0        3'd1
`define TRV_OB_KIND_CFG1        3'd2
`define TRV_OB_KIND_REGS        3'd3
`define TRV_OB_KIND_ONES        3'd4
`define TRV_OB_KIND_ERR         3'd5

// Largest read (bytes) and R beats of one read
`define TRV_OB_MAX_READ_BYTES   512
`define TRV_OB_MAX_READ_BEATS   64

// Completions of a port whose data is in its pool and whose release is due.
// Each is also held in the completion queue of trv_ord, which takes 128.
`define TRV_OB_CHAIN_DEPTH      128
`define TRV_OB_CHAIN_ADDR_W     7

// ----------------------------------------------------------------------------
// Answer state of a tag
// ----------------------------------------------------------------------------
`define TRV_OB_MODE_W           2
`define TRV_OB_MODE_POOL        2'd0
`define TRV_OB_MODE_POOL_DW0    2'd1
`define TRV_OB_MODE_FILL        2'd2

// Read answer behind the head of a port, in one bundle
`define TRV_OB_RQ_W             48
`define TRV_OB_RQ_ID            7:0
`define TRV_OB_RQ_RESP          9:8
`define TRV_OB_RQ_MODE          11:10
`define TRV_OB_RQ_ONES          12
`define TRV_OB_RQ_HEAD          18:13
`define TRV_OB_RQ_TAIL          24:19
`define TRV_OB_RQ_NLINES        31:25
`define TRV_OB_RQ_NBEATS        38:32
`define TRV_OB_RQ_SIZE          41:39
`define TRV_OB_RQ_OFFSET        47:42

// ----------------------------------------------------------------------------
// Response order per ID
// ----------------------------------------------------------------------------
// Destination of a request: port number, then local answers, then posted B
`define TRV_OB_DEST_W           3
`define TRV_OB_BUCKETS          256
`define TRV_OB_BUCKET_W         8

// Side queue of each address channel, and the posted B runs it holds. The
// entries are shared by wait class (each port, then the other destinations):
// every class keeps PARK_OWN entries and the rest are open to all.
`define TRV_OB_PARK_DEPTH       16
`define TRV_OB_PARK_INDEX_W     4
`define TRV_OB_PARK_COUNT_W     5
`define TRV_OB_PARK_OWN         2
`define TRV_OB_PARK_SHARED      6
`define TRV_OB_RUN_W            6
`define TRV_OB_POSTED_DEPTH     32
`define TRV_OB_POSTED_ADDR_W    5

// Kind of a parked write that is not a run of posted B responses
`define TRV_OB_PARK_KIND_W      2
`define TRV_OB_PARK_KIND_PORT   2'd0
`define TRV_OB_PARK_KIND_LOCAL  2'd1
`define TRV_OB_PARK_KIND_REGS   2'd2

// ----------------------------------------------------------------------------
// Posted write segment (strobe scan to TLP emitter)
// ----------------------------------------------------------------------------
`define TRV_OB_SEG_W            80
`define TRV_OB_SEG_TLP          0
`define TRV_OB_SEG_END          1
`define TRV_OB_SEG_FREE_TO      6:2
`define TRV_OB_SEG_PORT         8:7
`define TRV_OB_SEG_IS64         9
`define TRV_OB_SEG_DWADDR       55:10
`define TRV_OB_SEG_SLOT         59:56
`define TRV_OB_SEG_DW           63:60
`define TRV_OB_SEG_LENDW        71:64
`define TRV_OB_SEG_FBE          75:72
`define TRV_OB_SEG_LBE          79:76

`endif
