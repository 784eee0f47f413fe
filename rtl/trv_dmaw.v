// ============================================================================
// trv_dmaw.v : inbound posted write engine for both masters
// ============================================================================

`include "trv_defs.vh"

module trv_dmaw #(
    parameter NUM_PORTS = 4
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    // Posted issue, master 0
    input  wire [                 NUM_PORTS-1:0]  wr0_valid,
    output wire [                 NUM_PORTS-1:0]  wr0_ready,
    input  wire [      NUM_PORTS*`TRV_IBD_W-1:0]  wr0_desc,

    // Posted issue, master 1
    input  wire [                 NUM_PORTS-1:0]  wr1_valid,
    output wire [                 NUM_PORTS-1:0]  wr1_ready,
    input  wire [      NUM_PORTS*`TRV_IBD_W-1:0]  wr1_desc,

    // Posted buffer reads
    output wire [                 NUM_PORTS-1:0]  pb_rd_en,
    output wire [ NUM_PORTS*`TRV_PB_LINE_W-1:0]   pb_rd_line,
    input  wire [     NUM_PORTS*`TRV_DATA_W-1:0]  pb_rd_data,
    input  wire [ NUM_PORTS*`TRV_PB_LINE_W-1:0]   pb_rd_next,

    // Disposal
    output wire [                 NUM_PORTS-1:0]  dw_free_valid,
    output wire [ NUM_PORTS*`TRV_PB_LINE_W-1:0]   dw_free_head,
    output wire [ NUM_PORTS*`TRV_PB_LINE_W-1:0]   dw_free_tail,
    output wire [NUM_PORTS*`TRV_PB_NLINES_W-1:0]  dw_free_nlines,
    output wire [               NUM_PORTS*6-1:0]  dw_free_pd,

    // Write completions
    output wire                                   wc0_valid,
    output wire [                           1:0]  wc0_port,
    output wire [              `TRV_EPOCH_W-1:0]  wc0_epoch,
    output wire [             `TRV_STREAM_W-1:0]  wc0_stream,
    output wire                                   wc1_valid,
    output wire [                           1:0]  wc1_port,
    output wire [              `TRV_EPOCH_W-1:0]  wc1_epoch,
    output wire [             `TRV_STREAM_W-1:0]  wc1_stream,
    output wire [                 NUM_PORTS-1:0]  bresp_err,

    // Master 0 write channels
    output wire [               `TRV_M_ID_W-1:0]  m_axi0_awid,
    output wire [             `TRV_M_ADDR_W-1:0]  m_axi0_awaddr,
    output wire [                           7:0]  m_axi0_awlen,
    output wire [                           2:0]  m_axi0_awsize,
    output wire [                           1:0]  m_axi0_awburst,
    output wire [                           3:0]  m_axi0_awcache,
    output wire [                           2:0]  m_axi0_awprot,
    output wire [             `TRV_M_USER_W-1:0]  m_axi0_awuser,
    output wire                                   m_axi0_awvalid,
    input  wire                                   m_axi0_awready,
    output wire [               `TRV_DATA_W-1:0]  m_axi0_wdata,
    output wire [               `TRV_STRB_W-1:0]  m_axi0_wstrb,
    output wire                                   m_axi0_wlast,
    output wire                                   m_axi0_wvalid,
    input  wire                                   m_axi0_wready,
    input  wire [               `TRV_M_ID_W-1:0]  m_axi0_bid,
    input  wire [                           1:0]  m_axi0_bresp,
    input  wire                                   m_axi0_bvalid,
    output wire                                   m_axi0_bready,

    // Master 1 write channels
    output wire [               `TRV_M_ID_W-1:0]  m_axi1_awid,
    output wire [             `TRV_M_ADDR_W-1:0]  m_axi1_awaddr,
    output wire [                           7:0]  m_axi1_awlen,
    output wire [                           2:0]  m_axi1_awsize,
    output wire [                           1:0]  m_axi1_awburst,
    output wire [                           3:0]  m_axi1_awcache,
    output wire [                           2:0]  m_axi1_awprot,
    output wire [             `TRV_M_USER_W-1:0]  m_axi1_awuser,
    output wire                                   m_axi1_awvalid,
    input  wire                                   m_axi1_awready,
    output wire [               `TRV_DATA_W-1:0]  m_axi1_wdata,
    output wire [               `TRV_STRB_W-1:0]  m_axi1_wstrb,
    output wire                                   m_axi1_wlast,
    output wire                                   m_axi1_wvalid,
    input  wire                                   m_axi1_wready,
    input  wire [               `TRV_M_ID_W-1:0]  m_axi1_bid,
    input  wire [                           1:0]  m_axi1_bresp,
    input  wire                                   m_axi1_bvalid,
    output wire                                   m_axi1_bready
);

endmodule
