// ============================================================================
// trv_defs.vh : shared widths, TLP fields and descriptor layouts
// ============================================================================

`ifndef TRV_DEFS_VH
`define TRV_DEFS_VH

// ----------------------------------------------------------------------------
// Datapath
// ----------------------------------------------------------------------------
`define TRV_DATA_W          512
`define TRV_STRB_W          64
`define TRV_DW_PER_BEAT     16
`define TRV_LAST_DW_W       4
`define TRV_BEAT_BYTES      64

// ----------------------------------------------------------------------------
// AXI
// ----------------------------------------------------------------------------
`define TRV_S_ID_W          8
`define TRV_S_ADDR_W        48
`define TRV_M_ID_W          6
`define TRV_M_ADDR_W        64
`define TRV_M_USER_W        16

`define TRV_AXI_RESP_OKAY   2'b00
`define TRV_AXI_RESP_EXOKAY 2'b01
`define TRV_AXI_RESP_SLVERR 2'b10
`define TRV_AXI_RESP_DECERR 2'b11

`define TRV_AXI_BURST_FIXED 2'b00
`define TRV_AXI_BURST_INCR  2'b01
`define TRV_AXI_BURST_WRAP  2'b10

// ----------------------------------------------------------------------------
// APB
// ----------------------------------------------------------------------------
`define TRV_APB_ADDR_W      16
`define TRV_APB_DATA_W      32

// ----------------------------------------------------------------------------
// Sizes
// ----------------------------------------------------------------------------
// Tag index and epoch widths can be set smaller on the command line for the
// formal proofs. The product is built with the values below.
`ifndef TRV_TAG_IDX_W
`define TRV_TAG_IDX_W       5
`endif
`define TRV_TAG_W           8
`define TRV_TAG_GEN_W       (`TRV_TAG_W - `TRV_TAG_IDX_W)
`define TRV_PB_LINES        128
`define TRV_PB_LINE_W       7
`define TRV_PB_NLINES_W     4
`define TRV_CP_LINES        64
`define TRV_CP_LINE_W       6
`define TRV_ROB_LINES       512
`define TRV_ROB_BANK_LINES  256
`define TRV_ROB_BANK_LINE_W 8
`define TRV_ROB_TABLE_W     10
`define TRV_ROB_PORT_LINES  144
`define TRV_ROB_PORT_TOTAL  288
`define TRV_AR_SLOTS        64
`define TRV_AR_SLOT_W       6
`define TRV_AR_PORT_SLOTS   18
`define TRV_AR_PORT_TOTAL   32
`define TRV_LINK_WINDOW     256
`define TRV_LINK_BEATS      128
`define TRV_RD_BEATS_W      10
`define TRV_RD_CREDIT_W     12
`define TRV_RD_CREDIT_MAX   255
`define TRV_RD_CREDIT_MIN   (-1024)
`define TRV_CPL_ENTRIES     64
`define TRV_CPL_ENTRY_W     6
`ifndef TRV_WR_OUTSTANDING
`define TRV_WR_OUTSTANDING  128
`endif
`ifndef TRV_EPOCH_W
`define TRV_EPOCH_W         5
`endif
`define TRV_EPOCHS          (1 << `TRV_EPOCH_W)
`define TRV_STREAMS         4
`define TRV_STREAM_W        2
`define TRV_TXP_LINES       64
`define TRV_TXC_LINES       32
`define TRV_R_BEAT_BUDGET   64

// ----------------------------------------------------------------------------
// Receive credits advertised at link-up
// ----------------------------------------------------------------------------
// A TLP of d data credits can span (4d + 15) / 16 lines rounded up, so 32
// headers and 272 data credits fit the 128-line posted buffer in every case.
`define TRV_ADV_PH          8'd32
`define TRV_ADV_PD          12'd272
`define TRV_ADV_NPH         8'd32
`define TRV_ADV_NPD         12'd64
`define TRV_FC_HDR_W        8
`define TRV_FC_DATA_W       12

// ----------------------------------------------------------------------------
// TLP header DW0 fields (DW value, bit 31 is bit 7 of byte 0)
// ----------------------------------------------------------------------------
`define TRV_H0_FMT          31:29
`define TRV_H0_TYPE         28:24
`define TRV_H0_TC           22:20
`define TRV_H0_ATTR2        18
`define TRV_H0_TH           16
`define TRV_H0_TD           15
`define TRV_H0_EP           14
`define TRV_H0_ATTR10       13:12
`define TRV_H0_AT           11:10
`define TRV_H0_LEN          9:0

// DW1 of requests
`define TRV_H1_RID          31:16
`define TRV_H1_TAG          15:8
`define TRV_H1_LBE          7:4
`define TRV_H1_FBE          3:0

// DW1 and DW2 of completions
`define TRV_H1_CID          31:16
`define TRV_H1_STATUS       15:13
`define TRV_H1_BCM          12
`define TRV_H1_BYTECNT      11:0
`define TRV_H2_RID          31:16
`define TRV_H2_TAG          15:8
`define TRV_H2_LOWADDR      6:0

// DW2 of configuration requests
`define TRV_H2_BUS          31:24
`define TRV_H2_DEV          23:19
`define TRV_H2_FUNC         18:16
`define TRV_H2_REG          11:2

// DW1 of messages
`define TRV_H1_MSGCODE      7:0

// Fmt
`define TRV_FMT_3DW         3'b000
`define TRV_FMT_4DW         3'b001
`define TRV_FMT_3DW_DATA    3'b010
`define TRV_FMT_4DW_DATA    3'b011
`define TRV_FMT_PREFIX      3'b100

// Type
`define TRV_TYPE_MEM        5'b00000
`define TRV_TYPE_MEMLK      5'b00001
`define TRV_TYPE_IO         5'b00010
`define TRV_TYPE_CFG0       5'b00100
`define TRV_TYPE_CFG1       5'b00101
`define TRV_TYPE_CPL        5'b01010
`define TRV_TYPE_CPLLK      5'b01011
`define TRV_TYPE_MSG_MASK   5'b11000
`define TRV_TYPE_MSG        5'b10000
`define TRV_TYPE_FETCHADD   5'b01100
`define TRV_TYPE_SWAP       5'b01101
`define TRV_TYPE_CAS        5'b01110

// Completion status
`define TRV_CPL_SC          3'b000
`define TRV_CPL_UR          3'b001
`define TRV_CPL_CRS         3'b010
`define TRV_CPL_CA          3'b100

// Message codes
`define TRV_MSG_ASSERT_INTA     8'h20
`define TRV_MSG_ASSERT_INTB     8'h21
`define TRV_MSG_ASSERT_INTC     8'h22
`define TRV_MSG_ASSERT_INTD     8'h23
`define TRV_MSG_DEASSERT_INTA   8'h24
`define TRV_MSG_DEASSERT_INTB   8'h25
`define TRV_MSG_DEASSERT_INTC   8'h26
`define TRV_MSG_DEASSERT_INTD   8'h27
`define TRV_MSG_PM_PME          8'h18
`define TRV_MSG_ERR_COR         8'h30
`define TRV_MSG_ERR_NONFATAL    8'h31
`define TRV_MSG_ERR_FATAL       8'h33

// ----------------------------------------------------------------------------
// Inbound descriptor (trv_tlrx to trv_ord and on to the consumers)
// ----------------------------------------------------------------------------
`define TRV_IBD_W               192
`define TRV_IBD_ADDR            63:0
`define TRV_IBD_LEN             73:64
`define TRV_IBD_FBE             77:74
`define TRV_IBD_LBE             81:78
`define TRV_IBD_RID             97:82
`define TRV_IBD_TAG             105:98
`define TRV_IBD_TC              108:106
`define TRV_IBD_RO              109
`define TRV_IBD_IDO             110
`define TRV_IBD_NS              111
`define TRV_IBD_EP              112
`define TRV_IBD_CLASS           114:113
`define TRV_IBD_KIND            117:115
`define TRV_IBD_DEST            120:118
`define TRV_IBD_HEAD            127:121
`define TRV_IBD_NLINES          131:128
`define TRV_IBD_STATUS          134:132
`define TRV_IBD_BYTECNT         147:135
`define TRV_IBD_LOWADDR         154:148
`define TRV_IBD_INTX            157:155
`define TRV_IBD_EPOCH           (157 + `TRV_EPOCH_W):158
`define TRV_IBD_PD              168:163
`define TRV_IBD_TAIL            175:169
`define TRV_IBD_DATA            176
`define TRV_IBD_FINAL           177

// Class
`define TRV_CLASS_P             2'd0
`define TRV_CLASS_NP            2'd1
`define TRV_CLASS_CPL           2'd2

// Posted kind
`define TRV_PK_MEM              3'd0
`define TRV_PK_MSI              3'd1
`define TRV_PK_PEER             3'd2
`define TRV_PK_INTX             3'd3

// Non-posted kind
`define TRV_NK_MRD              3'd0
`define TRV_NK_UR               3'd1
`define TRV_NK_DROP             3'd2

// Destination: bit 2 set for a peer port, else the master number
`define TRV_DEST_PEER_BIT       2

// INTx field: {assert, pin[1:0]}
`define TRV_INTX_ASSERT_BIT     2

// ----------------------------------------------------------------------------
// Per-port active configuration bundle (trv_regs to every unit)
// ----------------------------------------------------------------------------
`define TRV_CFG_W               320
`define TRV_CFG_SEC_BUS         7:0
`define TRV_CFG_SUB_BUS         15:8
`define TRV_CFG_MEM_BASE        27:16
`define TRV_CFG_MEM_LIMIT       39:28
`define TRV_CFG_PREF_BASE       83:40
`define TRV_CFG_PREF_LIMIT      127:84
`define TRV_CFG_MSI_BASE        179:128
`define TRV_CFG_MSI_LIMIT       231:180
`define TRV_CFG_CPL_TIMEOUT     263:232
`define TRV_CFG_STALL_TIMEOUT   295:264
`define TRV_CFG_MPS             298:296
`define TRV_CFG_RCB             299
`define TRV_CFG_ERR_MODE        300
`define TRV_CFG_RELAXED         301
`define TRV_CFG_P2P_EN          302
`define TRV_CFG_TRIG_EN         307:303
`define TRV_CFG_MEM_EN          308
`define TRV_CFG_BME             309

// Maximum payload size encoding
`define TRV_MPS_128             3'd0
`define TRV_MPS_256             3'd1
`define TRV_MPS_512             3'd2

// Containment trigger bits
`define TRV_TRIG_FATAL          0
`define TRV_TRIG_NONFATAL       1
`define TRV_TRIG_CTO            2
`define TRV_TRIG_MALFORMED      3
`define TRV_TRIG_TXSTALL        4
`define TRV_TRIG_LINKDOWN       5
`define TRV_TRIG_W              6

// ----------------------------------------------------------------------------
// Error and log events (per port, one-cycle pulses to trv_regs)
// ----------------------------------------------------------------------------
`define TRV_EV_W                16
`define TRV_EV_MALFORMED        0
`define TRV_EV_UNSUP_REQ        1
`define TRV_EV_UNEXP_CPL        2
`define TRV_EV_POISONED         3
`define TRV_EV_BUS_RANGE        4
`define TRV_EV_P2P_DROP         5
`define TRV_EV_MSG_OTHER        6
`define TRV_EV_PME              7
`define TRV_EV_ERR_COR          8
`define TRV_EV_ERR_NONFATAL     9
`define TRV_EV_ERR_FATAL        10
`define TRV_EV_CPL_TIMEOUT      11
`define TRV_EV_BRESP_ERR        12
`define TRV_EV_RRESP_ERR        13
`define TRV_EV_TX_STALL         14
`define TRV_EV_CPL_ERR          15

// ----------------------------------------------------------------------------
// Containment state
// ----------------------------------------------------------------------------
`define TRV_CTN_STATE_W         2
`define TRV_CTN_CONTAINED       2'd0
`define TRV_CTN_RUNNING         2'd1
`define TRV_CTN_CONTAINING      2'd2

`endif
