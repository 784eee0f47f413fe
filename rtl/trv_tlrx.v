// ============================================================================
// trv_tlrx.v : inbound TLP parser, checker and router
// ============================================================================

`include "trv_defs.vh"

module trv_tlrx #(
    parameter NUM_PORTS = 4,
    parameter PORT_ID   = 0
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    // Receive stream
    input  wire                                   s_rx_valid,
    output wire                                   s_rx_ready,
    input  wire                                   s_rx_sop,
    input  wire                                   s_rx_eop,
    input  wire [              `TRV_DATA_W-1:0]   s_rx_data,
    input  wire [           `TRV_LAST_DW_W-1:0]   s_rx_last_dw,

    // Configuration and state
    input  wire [NUM_PORTS*`TRV_CFG_W-1:0]        cfg_all,
    input  wire [NUM_PORTS-1:0]                   port_running,
    input  wire                                   discard,
    input  wire                                   commit_pending,
    output wire                                   quiesce,

    // Descriptor to ordering
    output wire                                   ibd_valid,
    input  wire                                   ibd_ready,
    output wire [               `TRV_IBD_W-1:0]   ibd,

    // Posted buffer read, write engine
    input  wire                                   pb_rd_en,
    input  wire [            `TRV_PB_LINE_W-1:0]  pb_rd_line,
    output wire [              `TRV_DATA_W-1:0]   pb_rd_data,
    output wire [            `TRV_PB_LINE_W-1:0]  pb_rd_next,

    // Posted buffer read, peer copy
    input  wire                                   pb_peer_rd_en,
    input  wire [            `TRV_PB_LINE_W-1:0]  pb_peer_rd_line,
    output wire                                   pb_peer_rd_grant,
    output wire [            `TRV_PB_LINE_W-1:0]  pb_peer_rd_next,

    // Disposal, write engine
    input  wire                                   dw_free_valid,
    input  wire [            `TRV_PB_LINE_W-1:0]  dw_free_head,
    input  wire [            `TRV_PB_LINE_W-1:0]  dw_free_tail,
    input  wire [          `TRV_PB_NLINES_W-1:0]  dw_free_nlines,
    input  wire [                          5:0]   dw_free_pd,

    // Disposal, peer copy
    input  wire                                   pc_free_valid,
    input  wire [            `TRV_PB_LINE_W-1:0]  pc_free_head,
    input  wire [            `TRV_PB_LINE_W-1:0]  pc_free_tail,
    input  wire [          `TRV_PB_NLINES_W-1:0]  pc_free_nlines,
    input  wire [                          5:0]   pc_free_pd,

    // Completion data to the completion pool
    output wire                                   cpl_wr_valid,
    output wire [              `TRV_DATA_W-1:0]   cpl_wr_data,
    output wire                                   cpl_end_valid,
    output wire                                   cpl_end_ok,
    output wire [                `TRV_TAG_W-1:0]  cpl_end_tag,
    input  wire [       (1<<`TRV_TAG_IDX_W)-1:0]  tag_pending,
    input  wire [(1<<`TRV_TAG_IDX_W)*`TRV_TAG_GEN_W-1:0] tag_gen,

    // Posted credits returned
    output wire [                          1:0]   ret_ph,
    output wire [                          7:0]   ret_pd,

    // Events and triggers
    output wire [                `TRV_EV_W-1:0]   ev,
    output wire [                        127:0]   ev_hdr,
    output wire [                         15:0]   ev_src_id,
    output wire                                   trig_fatal,
    output wire                                   trig_nonfatal,
    output wire                                   trig_malformed,
    output wire                                   idle
);

endmodule
