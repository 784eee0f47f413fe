// ============================================================================
// trv_obreq.v : outbound requests, tags and completion reassembly
// ============================================================================

`include "trv_defs.vh"

module trv_obreq #(
    parameter NUM_PORTS = 4
) (
    input  wire                                              clk,
    input  wire                                              rst_n,
    input  wire [                NUM_PORTS*`TRV_CFG_W-1:0]   cfg_all,
    input  wire [                                    19:0]   ecam_base,
    input  wire [                           NUM_PORTS-1:0]   port_running,
    input  wire                                              commit_pending,
    output wire                                              quiesce,

    // CPU slave write channels
    input  wire [                         `TRV_S_ID_W-1:0]   s_axi_awid,
    input  wire [                       `TRV_S_ADDR_W-1:0]   s_axi_awaddr,
    input  wire [                                     7:0]   s_axi_awlen,
    input  wire [                                     2:0]   s_axi_awsize,
    input  wire [                                     1:0]   s_axi_awburst,
    input  wire                                              s_axi_awlock,
    input  wire [                                     3:0]   s_axi_awcache,
    input  wire [                                     2:0]   s_axi_awprot,
    input  wire                                              s_axi_awvalid,
    output wire                                              s_axi_awready,
    input  wire [                         `TRV_DATA_W-1:0]   s_axi_wdata,
    input  wire [                         `TRV_STRB_W-1:0]   s_axi_wstrb,
    input  wire                                              s_axi_wlast,
    input  wire                                              s_axi_wvalid,
    output wire                                              s_axi_wready,
    output wire [                         `TRV_S_ID_W-1:0]   s_axi_bid,
    output wire [                                     1:0]   s_axi_bresp,
    output wire                                              s_axi_bvalid,
    input  wire                                              s_axi_bready,

    // CPU slave read channels
    input  wire [                         `TRV_S_ID_W-1:0]   s_axi_arid,
    input  wire [                       `TRV_S_ADDR_W-1:0]   s_axi_araddr,
    input  wire [                                     7:0]   s_axi_arlen,
    input  wire [                                     2:0]   s_axi_arsize,
    input  wire [                                     1:0]   s_axi_arburst,
    input  wire                                              s_axi_arlock,
    input  wire [                                     3:0]   s_axi_arcache,
    input  wire [                                     2:0]   s_axi_arprot,
    input  wire                                              s_axi_arvalid,
    output wire                                              s_axi_arready,
    output wire [                         `TRV_S_ID_W-1:0]   s_axi_rid,
    output wire [                         `TRV_DATA_W-1:0]   s_axi_rdata,
    output wire [                                     1:0]   s_axi_rresp,
    output wire                                              s_axi_rlast,
    output wire                                              s_axi_rvalid,
    input  wire                                              s_axi_rready,

    // Outbound requests toward the transmit queues
    output wire                                              txr_valid,
    input  wire                                              txr_ready,
    output wire [                                     1:0]   txr_port,
    output wire                                              txr_np,
    output wire                                              txr_sop,
    output wire                                              txr_eop,
    output wire [                         `TRV_DATA_W-1:0]   txr_data,
    output wire [                      `TRV_LAST_DW_W-1:0]   txr_last_dw,

    // Completion data from each port
    input  wire [                           NUM_PORTS-1:0]   cpl_wr_valid,
    input  wire [               NUM_PORTS*`TRV_DATA_W-1:0]   cpl_wr_data,
    input  wire [                           NUM_PORTS-1:0]   cpl_end_valid,
    input  wire [                           NUM_PORTS-1:0]   cpl_end_ok,
    input  wire [                NUM_PORTS*`TRV_TAG_W-1:0]   cpl_end_tag,
    output wire [       NUM_PORTS*(1<<`TRV_TAG_IDX_W)-1:0]   tag_pending,
    output wire [NUM_PORTS*(1<<`TRV_TAG_IDX_W)*`TRV_TAG_GEN_W-1:0] tag_gen,

    // Completion release
    input  wire                                              rel_valid,
    output wire                                              rel_ready,
    input  wire [                                     1:0]   rel_port,
    input  wire [                          `TRV_IBD_W-1:0]   rel_desc,

    // Root port configuration headers
    output wire                                              cfg_req_valid,
    input  wire                                              cfg_req_ready,
    output wire                                              cfg_req_write,
    output wire [                                     1:0]   cfg_req_dev,
    output wire [                                     9:0]   cfg_req_reg,
    output wire [                                     3:0]   cfg_req_be,
    output wire [                                    31:0]   cfg_req_data,
    input  wire                                              cfg_rsp_valid,
    input  wire [                                    31:0]   cfg_rsp_data,

    // Containment and events
    input  wire [                           NUM_PORTS-1:0]   flush,
    output wire [                           NUM_PORTS-1:0]   idle,
    output wire [                           NUM_PORTS-1:0]   trig_cto,
    output wire [                           NUM_PORTS-1:0]   ev_cpl_err
);

endmodule
